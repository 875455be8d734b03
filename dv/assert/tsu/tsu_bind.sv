// Binds the time-stamp unit checker to its module, by module name.
bind vg_tsu_top vg_tsu_top_chk u_vg_tsu_top_chk (
    .clk_core_i         (clk_core_i),
    .rst_core_ni        (rst_core_ni),
    .clk_host_i         (clk_host_i),
    .rst_host_ni        (rst_host_ni),
    .cfg_en_i           (cfg_en_i),
    .cfg_incr_ns_i      (cfg_incr_ns_i),
    .set_i              (set_i),
    .set_sec_i          (set_sec_i),
    .set_ns_i           (set_ns_i),
    .adj_i              (adj_i),
    .adj_ns_i           (adj_ns_i),
    .ptp_sec_o          (ptp_sec_o),
    .ptp_ns_o           (ptp_ns_o),
    .ptp_step_o         (ptp_step_o),
    .cfg_pps_en_i       (cfg_pps_en_i),
    .cfg_pps_width_i    (cfg_pps_width_i),
    .cfg_per_en_i       (cfg_per_en_i),
    .cfg_per_start_sec_i(cfg_per_start_sec_i),
    .cfg_per_start_ns_i (cfg_per_start_ns_i),
    .ptp_pps_o          (ptp_pps_o),
    .evt_pps_o          (evt_pps_o),
    .cap_valid_o        (cap_valid_o),
    .cap_sec_o          (cap_sec_o),
    .cap_ns_o           (cap_ns_o),
    .cap_pop_i          (cap_pop_i),
    .sts_cap_overflow_o (sts_cap_overflow_o),
    .evt_capture_o      (evt_capture_o),
    .cfg_egress_lat_ns_i(cfg_egress_lat_ns_i),
    .evt_sfd_i          (evt_sfd_i),
    .sfd_tsreq_i        (sfd_tsreq_i),
    .sfd_lane_i         (sfd_lane_i),
    .tx_delay_i         (tx_delay_i),
    .tx_delay_valid_i   (tx_delay_valid_i),
    .evt_ts_err_i       (evt_ts_err_i),
    .ts_err_code_i      (ts_err_code_i),
    .ts_err_tsid_i      (ts_err_tsid_i),
    .ts_err_cls_i       (ts_err_cls_i),
    .sfd_tsid_i         (sfd_tsid_i),
    .sfd_cls_i          (sfd_cls_i),
    .sfd_kind_i         (sfd_kind_i),
    .m_axis_ts_tdata_o  (m_axis_ts_tdata_o),
    .m_axis_ts_tvalid_o (m_axis_ts_tvalid_o),
    .m_axis_ts_tready_i (m_axis_ts_tready_i),
    .evt_ts_avail_o     (evt_ts_avail_o),
    .cpl_drop_i         (u_txts.evt_cpl_drop_o)
);

// Binds the error-completion queue checker to its module, by module name.
bind vg_tsu_errq vg_tsu_errq_chk #(
    .DEPTH(DEPTH)
) u_vg_tsu_errq_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .evt_sfd_i    (evt_sfd_i),
    .a_valid_i    (a_valid_i),
    .a_code_i     (a_code_i),
    .a_tsid_i     (a_tsid_i),
    .a_cls_i      (a_cls_i),
    .b_valid_i    (b_valid_i),
    .b_code_i     (b_code_i),
    .b_tsid_i     (b_tsid_i),
    .b_cls_i      (b_cls_i),
    .b_ready_o    (b_ready_o),
    .evt_ts_err_o (evt_ts_err_o),
    .ts_err_code_o(ts_err_code_o),
    .ts_err_tsid_o(ts_err_tsid_o),
    .ts_err_cls_o (ts_err_cls_o)
);

// Binds the early egress time checker (one-step) to its module, by module name.
bind vg_tsu_txtime vg_tsu_txtime_chk u_vg_tsu_txtime_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .evt_sof_i      (evt_sof_i),
    .tx_time_valid_o(tx_time_valid_o),
    .tx_time_ns_o   (tx_time_ns_o)
);
