// Binds the common-cell checkers to every instance of their cells, by module name.
bind vg_fifo_sync vg_fifo_sync_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LW   (LW)
) u_vg_fifo_sync_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .level_o   (level_o)
);

bind vg_fifo_async vg_fifo_async_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LW   (LW)
) u_vg_fifo_async_chk (
    .clk_wr_i  (clk_wr_i),
    .rst_wr_ni (rst_wr_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .wr_level_o(wr_level_o),
    .clk_rd_i  (clk_rd_i),
    .rst_rd_ni (rst_rd_ni),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .rd_level_o(rd_level_o)
);

bind vg_reg_slice vg_reg_slice_chk #(
    .WIDTH(WIDTH)
) u_vg_reg_slice_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .s_valid_i   (s_valid_i),
    .s_ready_o   (s_ready_o),
    .s_data_i    (s_data_i),
    .m_valid_o   (m_valid_o),
    .m_ready_i   (m_ready_i),
    .m_data_o    (m_data_o),
    .skid_valid_q(skid_valid_q)
);

bind vg_arb_rr vg_arb_rr_chk #(
    .N (N),
    .IW(IW)
) u_vg_arb_rr_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (advance_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o)
);

bind vg_prio_enc vg_prio_enc_chk #(
    .N (N),
    .IW(IW)
) u_vg_prio_enc_chk (
    .req_i      (req_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .any_o      (any_o)
);

bind vg_sync_bus vg_sync_bus_chk #(
    .WIDTH(WIDTH)
) u_vg_sync_bus_chk (
    .clk_src_i  (clk_src_i),
    .rst_src_ni (rst_src_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_q (src_data_q),
    .clk_dst_i  (clk_dst_i),
    .rst_dst_ni (rst_dst_ni),
    .dst_valid_o(dst_valid_o)
);

bind vg_sync_pulse vg_sync_pulse_chk u_vg_sync_pulse_chk (
    .clk_src_i (clk_src_i),
    .rst_src_ni(rst_src_ni),
    .pulse_i   (pulse_i),
    .busy      (busy),
    .pend_q    (pend_q),
    .clk_dst_i (clk_dst_i),
    .rst_dst_ni(rst_dst_ni),
    .pulse_o   (pulse_o)
);

bind vg_clk_mux2 vg_clk_mux2_chk u_vg_clk_mux2_chk (
    .clk0_i(clk0_i),
    .clk1_i(clk1_i),
    .rst0_n(rst0_n),
    .rst1_n(rst1_n),
    .on0_q (on0_q),
    .on1_q (on1_q)
);

bind vg_crc32_d64 vg_crc32_d64_chk u_vg_crc32_d64_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .init_i (init_i),
    .bytes_i(bytes_i)
);

bind vg_ram_1p vg_ram_1p_chk #(
    .DEPTH(DEPTH),
    .AW   (AW)
) u_vg_ram_1p_chk (
    .clk_i (clk_i),
    .cs_i  (cs_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);

bind vg_ram_2c vg_ram_2c_chk #(
    .DEPTH(DEPTH),
    .AW   (AW)
) u_vg_ram_2c_chk (
    .wclk_i (wclk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .rclk_i (rclk_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);

bind vg_gray_cnt vg_gray_cnt_chk #(
    .WIDTH(WIDTH)
) u_vg_gray_cnt_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cnt_o (cnt_o),
    .gray_o(gray_o)
);

bind vg_gray_sync vg_gray_sync_chk #(
    .WIDTH(WIDTH)
) u_vg_gray_sync_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .bin_o (bin_o)
);

bind vg_high_for vg_high_for_chk #(
    .WIDTH (WIDTH),
    .CYCLES(CYCLES)
) u_vg_high_for_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .lvl_i    (lvl_i),
    .long_o   (long_o),
    .long_nx_o(long_nx_o)
);
