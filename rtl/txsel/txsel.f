rtl/txsel/vg_txsel_prep.v
rtl/txsel/vg_txsel_gcl.v
rtl/txsel/vg_txsel_cct.v
rtl/txsel/vg_txsel_sched.v
rtl/txsel/vg_txsel_guard.v
rtl/txsel/vg_txsel_slope.v
rtl/txsel/vg_txsel_cbs.v
rtl/txsel/vg_txsel_wake.v
rtl/txsel/vg_txsel_top.v
