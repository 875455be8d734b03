`timescale 1ns / 1ps
// tb_txmm: unit test top of vg_txmm_top (gateway parameters, eight classes), fed by an
// express and a preemptable stream, its output taken by a framer-like sink with
// back-pressure and a verify/respond responder stub. Core clock 2.56 ns. The test is chosen
// with +TEST=<name>; a cycle watchdog ends a hung test as a failure.
module tb_txmm;
  import txmm_pkg::*;

  txmm_if vif ();

  initial begin
    vif.clk = 1'b0;
    forever #(1.28ns) vif.clk = ~vif.clk;
  end
  initial vif.cyc = 0;
  always @(posedge vif.clk) vif.cyc <= vif.cyc + 1;

  wire [7:0] mac_tsid;
  wire       mac_tsreq;
  wire [13:0] mac_len;
  wire        evt_frag_tx;
  wire        evt_hold;

  vg_txmm_top #(
      .NUM_CLASSES(8)
  ) dut (
      .clk_core_i       (vif.clk),
      .rst_core_ni      (vif.rst_n),
      .tx_e_valid_i     (vif.e_valid),
      .tx_e_ready_o     (vif.e_ready),
      .tx_e_data_i      (vif.e_data),
      .tx_e_bytes_i     (vif.e_bytes),
      .tx_e_sof_i       (vif.e_sof),
      .tx_e_eof_i       (vif.e_eof),
      .tx_e_cls_i       (vif.e_cls),
      .tx_e_tsreq_i     (1'b0),
      .tx_e_tsid_i      (8'd0),
      .tx_e_len_i       (vif.e_len),
      .tx_e_err_i       (1'b0),
      .tx_p_valid_i     (vif.p_valid),
      .tx_p_ready_o     (vif.p_ready),
      .tx_p_data_i      (vif.p_data),
      .tx_p_bytes_i     (vif.p_bytes),
      .tx_p_sof_i       (vif.p_sof),
      .tx_p_eof_i       (vif.p_eof),
      .tx_p_cls_i       (vif.p_cls),
      .tx_p_tsreq_i     (1'b0),
      .tx_p_tsid_i      (8'd0),
      .tx_p_len_i       (vif.p_len),
      .tx_p_err_i       (1'b0),
      .mac_valid_o      (vif.mac_valid),
      .mac_ready_i      (vif.mac_ready),
      .mac_data_o       (vif.mac_data),
      .mac_bytes_o      (vif.mac_bytes),
      .mac_sof_o        (vif.mac_sof),
      .mac_eof_o        (vif.mac_eof),
      .mac_cls_o        (vif.mac_cls),
      .mac_tsreq_o      (mac_tsreq),
      .mac_tsid_o       (mac_tsid),
      .mac_len_o        (mac_len),
      .mac_err_o        (vif.mac_err),
      .mac_kind_o       (vif.mac_kind),
      .mac_smd_idx_o    (vif.mac_smd_idx),
      .mac_frag_cnt_o   (vif.mac_frag_cnt),
      .mac_final_o      (vif.mac_final),
      .cfg_pmac_en_i    (vif.pmac_en),
      .cfg_preempt_en_i (vif.preempt_en),
      .cfg_verify_en_i  (vif.verify_en),
      .cfg_add_frag_i   (vif.add_frag),
      .cfg_verify_time_i(vif.verify_time),
      .cfg_ms_cycles_i  (vif.ms_cycles),
      .cfg_rate_25g_i   (vif.rate_25g),
      .link_ok_i        (vif.link_ok),
      .hold_req_i       (vif.hold_req),
      .rx_verify_i      (vif.rx_verify),
      .rx_respond_i     (vif.rx_respond),
      .fc_pause_i       (vif.fc_pause),
      .cfg_tx_en_i      (vif.cfg_tx_en),
      .sts_verify_o     (vif.sts_verify),
      .sts_tx_active_o  (vif.sts_tx_active),
      .evt_verify_done_o(vif.evt_verify_done),
      .evt_mm_verify_restart_o(vif.evt_verify_restart),
      .mm_pre_busy_o          (vif.pre_busy),
      .mm_pre_yield_octets_o  (vif.pre_yield),
      .mm_preempt_active_o    (vif.preempt_active),
      .mm_hold_adv_cycles_o   (vif.hold_adv_cyc),
      .mm_rel_adv_cycles_o    (vif.rel_adv_cyc),
      .sts_mm_hold_adv_ns_o   (vif.hold_adv_ns),
      .sts_mm_rel_adv_ns_o    (vif.rel_adv_ns),
      .evt_mm_frag_tx_o (evt_frag_tx),
      .evt_mm_hold_o    (evt_hold),
      .cfg_fc_tx_en_i     (vif.fc_tx_en),
      .cfg_fc_tx_mode_i   (vif.fc_tx_mode),
      .cfg_fc_quanta_i    (vif.fc_quanta),
      .cfg_fc_refresh_i   (vif.fc_refresh),
      .cfg_fc_xoff_cells_i(vif.fc_xoff_cells),
      .cfg_fc_xon_cells_i (vif.fc_xon_cells),
      .cfg_pcp_map_i      (vif.pcp_map),
      .cfg_mac_addr_i     (vif.mac_addr),
      .fc_sw_req_i        (vif.fc_sw_req),
      .cfg_fc_sw_vector_i (vif.fc_sw_vector),
      .sts_rx_q_cells_i   (vif.rx_q_cells),
      .fc_pending_o       (vif.fc_pending),
      .sts_fc_xoff_o      (vif.fc_xoff)
  );

  // The statistics events, counted here as the statistics unit counts them
  // (MACMergeFragCountTx, MACMergeHoldCount).
  always @(posedge vif.clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.cnt_frag_tx <= 32'd0;
      vif.cnt_hold    <= 32'd0;
    end else begin
      vif.cnt_frag_tx <= vif.cnt_frag_tx + 32'(evt_frag_tx);
      vif.cnt_hold    <= vif.cnt_hold + 32'(evt_hold);
    end
  end

  initial begin
    string         test_name;
    txmm_test_base test;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "txmm_merge";
    test = txmm_factory::create(test_name, vif);
    if (test == null) begin
      $display("FAIL %s: unknown test", test_name);
      $fatal(1);
    end
    test.run();
  end

  longint watchdog_cycles;
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 600000;
    wait (vif.cyc >= watchdog_cycles);
    $display("FAIL watchdog: %0d core cycles", vif.cyc);
    $fatal(1);
  end
endmodule
