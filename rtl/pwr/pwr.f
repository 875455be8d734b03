+incdir+rtl/pwr
rtl/pwr/vg_pwr_irq.v
rtl/pwr/vg_pwr_clkmon.v
rtl/pwr/vg_pwr_pcs_sync.v
rtl/pwr/vg_pwr_lpbk.v
rtl/pwr/vg_pwr_dec.v
rtl/pwr/vg_pwr_cfg.v
rtl/pwr/vg_pwr_qcfg.v
rtl/pwr/vg_pwr_ptp.v
rtl/pwr/vg_pwr_tas.v
rtl/pwr/vg_pwr_pm.v
rtl/pwr/vg_pwr_ctl.v
rtl/pwr/vg_pwr_schwake.v
rtl/pwr/vg_pwr_qsc.v
rtl/pwr/vg_pwr_rxact.v
rtl/pwr/vg_pwr_fc.v
rtl/pwr/vg_pwr_stat.v
rtl/pwr/vg_pwr_regs.v
rtl/pwr/vg_pwr_apb.v
