rtl/common/generic/vg_ram_1p.v
rtl/common/generic/vg_ram_2c.v
rtl/common/generic/vg_clk_gate.v
rtl/common/generic/vg_clk_mux2.v
rtl/common/generic/vg_sync_bit.v
rtl/common/generic/vg_rst_sync.v
rtl/common/generic/vg_sync_pulse.v
rtl/common/generic/vg_sync_bus.v
rtl/common/generic/vg_gray_cnt.v
rtl/common/generic/vg_gray_sync.v
rtl/common/generic/vg_fifo_async.v
rtl/common/generic/vg_fifo_sync.v
rtl/common/generic/vg_reg_slice.v
rtl/common/generic/vg_arb_rr.v
rtl/common/generic/vg_prio_enc.v
rtl/common/generic/vg_high_for.v
rtl/common/generic/vg_crc32_d64_next.v
rtl/common/generic/vg_crc32_d64.v
