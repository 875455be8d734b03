// Binds the TX framer checkers to their modules, by module name.
`default_nettype none
bind vg_txfr_top vg_txfr_top_chk u_vg_txfr_top_chk (
    .clk_core_i (clk_core_i),
    .rst_core_ni(rst_core_ni),
    .mac_valid_i(mac_valid_i),
    .mac_ready_o(mac_ready_o),
    .mac_data_i (mac_data_i),
    .mac_bytes_i(mac_bytes_i),
    .mac_sof_i  (mac_sof_i),
    .mac_eof_i  (mac_eof_i),
    .mac_err_i  (mac_err_i),
    .mac_cls_i  (mac_cls_i),
    .mac_kind_i (mac_kind_i),
    .xgmii_txd_o(xgmii_txd_o),
    .xgmii_txc_o(xgmii_txc_o)
);

bind vg_txfr_slot vg_txfr_slot_chk u_vg_txfr_slot_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .st_q       (st_q),
    .ready_q    (ready_q),
    .drain_q    (drain_q),
    .start      (start),
    .mac_valid_i(mac_valid_i),
    .mac_sof_i  (mac_sof_i),
    .s1_frm_q   (s1_frm_q),
    .s1_pre_q   (s1_pre_q),
    .s1_dat_q   (s1_dat_q),
    .s1_last_q  (s1_last_q),
    .gap_cnt_q  (gap_cnt_q)
);

bind vg_txfr_fcs vg_txfr_fcs_chk u_vg_txfr_fcs_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .s2_frm_q   (s2_frm_q),
    .s2_pre_q   (s2_pre_q),
    .s2_last_q  (s2_last_q),
    .spill_vld_q(spill_vld_q),
    .s2_bytes_q (s2_bytes_q)
);

bind vg_txfr_top vg_txfr_sfd_chk u_vg_txfr_sfd_chk (
    .clk_core_i (clk_core_i),
    .rst_core_ni(rst_core_ni),
    .xgmii_txd_o(xgmii_txd_o),
    .xgmii_txc_o(xgmii_txc_o),
    .evt_sfd_o  (evt_sfd_o),
    .sfd_lane_o (sfd_lane_o),
    .sfd_tsreq_o(sfd_tsreq_o),
    .sfd_kind_o (sfd_kind_o)
);

bind vg_txfr_onestep vg_txfr_onestep_chk u_vg_txfr_onestep_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_onestep_en_i(cfg_onestep_en_i),
    .s1_pre_i        (s1_pre_i),
    .s1_dat_i        (s1_dat_i),
    .s1_kind_i       (s1_kind_i),
    .s1_data_i       (s1_data_i),
    .tx_time_valid_i (tx_time_valid_i),
    .s1_data_o       (s1_data_o)
);

bind vg_txfr_top vg_txfr_sof_chk u_vg_txfr_sof_chk (
    .clk_core_i (clk_core_i),
    .rst_core_ni(rst_core_ni),
    .evt_sof_o  (evt_sof_o),
    .sof_off4_o (sof_off4_o),
    .evt_sfd_o  (evt_sfd_o),
    .sfd_lane_o (sfd_lane_o)
);

// The framer's end events for the time-stamp unit (completions held to the frame end).
bind vg_txfr_top vg_txfr_end_chk u_vg_txfr_end_chk (
    .clk_core_i      (clk_core_i),
    .rst_core_ni     (rst_core_ni),
    .evt_end_i       (evt_end),
    .evt_end_err_i   (evt_end_err),
    .evt_end_final_i (evt_end_final),
    .evt_end_psel_i  (evt_end_psel),
    .evt_fault_drop_i(evt_fault_drop),
    .mac_kind_i      (mac_kind_i),
    .xgmii_txd_o     (xgmii_txd_o),
    .xgmii_txc_o     (xgmii_txc_o),
    .evt_tx_end_o    (evt_tx_end_o),
    .tx_end_psel_o   (tx_end_psel_o),
    .tx_end_final_o  (tx_end_final_o),
    .tx_end_err_o    (tx_end_err_o),
    .tx_end_lost_o   (tx_end_lost_o)
);
`default_nettype wire
