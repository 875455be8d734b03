// Binds the RX classifier and buffer checkers to their modules, by module name.
bind vg_rxcb_top vg_rxcb_top_chk #(
    .HOST_DATA_W(HOST_DATA_W),
    .NUM_CLASSES(NUM_CLASSES),
    .WF_DEPTH   (WF_DEPTH)
) u_vg_rxcb_top_chk (
    .clk_core_i     (clk_core_i),
    .rst_core_ni    (rst_core_ni),
    .clk_host_i     (clk_host_i),
    .rst_host_ni    (rst_host_ni),
    .rx_valid_i     (rx_valid_i),
    .rx_ctx_i       (rx_ctx_i),
    .rx_bytes_i     (rx_bytes_i),
    .rx_stat_i      (rx_stat_i),
    .rx_sof_i       (rx_sof_i),
    .rx_eof_i       (rx_eof_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tdest_o (m_axis_tdest_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .cl_valid       (cl_valid),
    .cl_eof         (cl_eof),
    .pk_valid       (pk_valid),
    .wf_level       (wf_level),
    .pk_evt_filter  (pk_evt_filter),
    .pk_evt_bad     (pk_evt_bad),
    .pk_evt_tail    (pk_evt_tail),
    .bw_valid       (bw_valid),
    .bw_ctx         (bw_ctx),
    .bw_ready       (bw_ready),
    .bw_data        (bw_data),
    .bw_eof         (bw_eof),
    .bw_commit      (bw_commit),
    .bw_queue       (bw_queue),
    .bw_desc        (bw_desc),
    .cm_evt_bad     (cm_evt_bad),
    .cm_evt_tail    (cm_evt_tail),
    .q_nonempty     (q_nonempty),
    .rq_valid       (rq_valid),
    .rq_ready       (rq_ready),
    .rq_queue       (rq_queue),
    .rw_valid       (rw_valid),
    .rw_ready       (rw_ready),
    .rw_data        (rw_data),
    .rw_eof         (rw_eof),
    .rw_desc        (rw_desc),
    .buf_underflow  (buf_underflow)
);

bind vg_rxcb_commit vg_rxcb_commit_chk u_vg_rxcb_commit_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .hd_valid_i (hd_valid_i),
    .hd_ready_o (hd_ready_o),
    .hd_ctx_i   (hd_ctx_i),
    .hd_eof_i   (hd_eof_i),
    .hd_abort_i (hd_abort_i),
    .wr_valid_o (wr_valid_o),
    .wr_ctx_o   (wr_ctx_o),
    .wr_ready_i (wr_ready_i),
    .wr_eof_o   (wr_eof_o),
    .wr_commit_o(wr_commit_o),
    .cut_q      (cut_q),
    .first_q    (first_q),
    .refused    (refused),
    .skip       (skip),
    .evt_bad_o  (evt_bad_o),
    .evt_tail_o (evt_tail_o)
);

bind vg_rxcb_pack vg_rxcb_pack_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .LW        (LW)
) u_vg_rxcb_pack_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fifo_level_i(fifo_level_i),
    .push_valid_o(push_valid_o),
    .push_ctx_o  (push_ctx_o),
    .push_eof_o  (push_eof_o),
    .push_abort_o(push_abort_o),
    .wp_valid_q  (wp_valid_q),
    .wp_eof_q    (wp_eof_q),
    .fr_pushed_q (fr_pushed_q),
    .keep_q      (keep_q),
    .evt_filter_o(evt_filter_o),
    .evt_bad_o   (evt_bad_o),
    .evt_tail_o  (evt_tail_o)
);

bind vg_rxcb_unpack vg_rxcb_unpack_chk #(
    .BIW(BIW)
) u_vg_rxcb_unpack_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wd_valid_i(wd_valid_i),
    .wd_ready_o(wd_ready_o),
    .bidx_q    (bidx_q),
    .last_idx  (last_idx),
    .beat_last (beat_last)
);

bind vg_rxcb_rd vg_rxcb_rd_chk #(
    .CW     (CW),
    .FW_W   (FW_W),
    .FIFO_LW(FIFO_LW)
) u_vg_rxcb_rd_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hold_i        (hold_i),
    .sts_quiet_o   (sts_quiet_o),
    .rd_req_valid_o(rd_req_valid_o),
    .pop           (pop),
    .pick_q        (pick_q),
    .pick_d        (pick_d),
    .cmt_low       (cmt_low),
    .fifo_wr       (fifo_wr),
    .rd_eof_i      (rd_eof_i),
    .wr_q          (wr_q),
    .infl_q        (infl_q),
    .req_words_q   (req_words_q),
    .lvl_q         (lvl_q)
);
