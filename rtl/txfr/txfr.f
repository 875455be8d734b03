+incdir+rtl/stat
rtl/txfr/vg_txfr_slot.v
rtl/txfr/vg_txfr_onestep.v
rtl/txfr/vg_txfr_fcs.v
rtl/txfr/vg_txfr_xgmii.v
rtl/txfr/vg_txfr_sfd.v
rtl/txfr/vg_txfr_end.v
rtl/txfr/vg_txfr_stat.v
rtl/txfr/vg_txfr_top.v
