rtl/txmm/vg_txmm_pmac.v
rtl/txmm/vg_txmm_verify.v
rtl/txmm/vg_txmm_fcgen.v
rtl/txmm/vg_txmm_adv.v
rtl/txmm/vg_txmm_pause.v
rtl/txmm/vg_txmm_top.v
