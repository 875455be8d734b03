+incdir+rtl/tsu
rtl/tsu/vg_tsu_clk.v
rtl/tsu/vg_tsu_tadd.v
rtl/tsu/vg_tsu_pps.v
rtl/tsu/vg_tsu_cap.v
rtl/tsu/vg_tsu_mul.v
rtl/tsu/vg_tsu_errq.v
rtl/tsu/vg_tsu_txoff.v
rtl/tsu/vg_tsu_txtime.v
rtl/tsu/vg_tsu_txts.v
rtl/tsu/vg_tsu_rxts.v
rtl/tsu/vg_tsu_top.v
