`timescale 1ns / 1ps
// tb_rxmac_mpkt: unit test top of vg_rxmac_top for the MAC merge (mPacket) tests, with the
// merge ports connected. Core clock 2.56 ns. The test is chosen with +TEST=<name>; a cycle
// watchdog ends a hung test as a failure.
module tb_rxmac_mpkt;
  import rxmac_test_mpkt_pkg::*;

  rxmac_test_mpkt_if vif ();

  initial begin
    vif.clk = 1'b0;
    forever #(1.28ns) vif.clk = ~vif.clk;
  end
  initial vif.cyc = 0;
  always @(posedge vif.clk) vif.cyc <= vif.cyc + 1;

  wire [1:0] evt_assy_err;
  wire [1:0] evt_smd_err;
  wire       evt_assy_ok;
  wire       evt_frag_rx;
  wire       evt_reasm_tmo;

  vg_rxmac_top dut (
      .clk_core_i         (vif.clk),
      .rst_core_ni        (vif.rst_n),
      .xgmii_rxd_i        (vif.rxd),
      .xgmii_rxc_i        (vif.rxc),
      .cfg_rx_en_i        (vif.rx_en),
      .cfg_max_frame_len_i(vif.max_len),
      .cfg_fcs_strip_i    (vif.strip),
      .cfg_pmac_en_i      (vif.pmac_en),
      .rs_fault_i         (vif.rs_fault),
      .cfg_reasm_tmo_i    (vif.reasm_tmo),
      .qsc_reasm_close_i  (vif.reasm_close),
      .xgmii_rx_tag_i     (13'd0),
      .evt_rx_sfd_o       (),
      .rx_sfd_ctx_o       (),
      .rx_sfd_tag_o       (),
      .rx_ts_valid_i      (1'b0),
      .rx_ts_ctx_i        (1'b0),
      .rx_ts_sec_i        (32'd0),
      .rx_ts_ns_i         (30'd0),
      .rx_ts_sec_o        (),
      .rx_ts_ns_o         (),
      .rx_valid_o         (vif.rx_valid),
      .rx_data_o          (vif.rx_data),
      .rx_bytes_o         (vif.rx_bytes),
      .rx_sof_o           (vif.rx_sof),
      .rx_eof_o           (vif.rx_eof),
      .rx_len_o           (vif.rx_len),
      .rx_stat_o          (vif.rx_stat),
      .rx_ctx_o           (vif.rx_ctx),
      .evt_rx_verify_o    (vif.evt_verify),
      .evt_rx_respond_o   (vif.evt_respond),
      .cnt_rx_ok_o        (vif.cnt_ok),
      .cnt_rx_fcs_err_o   (vif.cnt_fcs),
      .cnt_rx_runt_o      (vif.cnt_runt),
      .cnt_rx_oversize_o  (vif.cnt_over),
      .cnt_rx_phy_err_o   (vif.cnt_phy),
      .evt_mm_assy_err_o  (evt_assy_err),
      .evt_mm_smd_err_o   (evt_smd_err),
      .evt_mm_assy_ok_o   (evt_assy_ok),
      .evt_mm_frag_rx_o   (evt_frag_rx),
      .evt_reasm_tmo_o    (evt_reasm_tmo),
      .stat_rx_valid_o    (vif.stat_valid),
      .stat_rx_len_o      (vif.stat_len),
      .stat_rx_flags_o    (vif.stat_flags),
      .rx_drop_o            (),
      .cfg_fc_rx_pause_en_i (1'b0),
      .cfg_fc_rx_pfc_en_i   (8'd0),
      .cfg_fc_prio_class_i  (24'd0),
      .cfg_fc_ctrl_deliver_i(1'b1),
      .cfg_mac_addr_i       (48'd0),
      .fc_pause_o           (),
      .sts_fc_paused_o      (),
      .evt_fc_pause_o       (),
      .stat_rx_ctrl_o       (),
      .stat_rx_pause_o      (),
      .stat_rx_unsup_o      ()
  );

  // The MAC merge events, counted here as the statistics unit counts them.
  always @(posedge vif.clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.cnt_assy_err <= 32'd0;
      vif.cnt_smd_err  <= 32'd0;
      vif.cnt_assy_ok  <= 32'd0;
      vif.cnt_frag_rx  <= 32'd0;
      vif.cnt_reasm_tmo <= 32'd0;
    end else begin
      vif.cnt_reasm_tmo <= vif.cnt_reasm_tmo + 32'(evt_reasm_tmo);
      vif.cnt_assy_err <= vif.cnt_assy_err + 32'(evt_assy_err);
      vif.cnt_smd_err  <= vif.cnt_smd_err + 32'(evt_smd_err);
      vif.cnt_assy_ok  <= vif.cnt_assy_ok + 32'(evt_assy_ok);
      vif.cnt_frag_rx  <= vif.cnt_frag_rx + 32'(evt_frag_rx);
    end
  end

  // the cycle of the last reassembly time-out or quiesce close event
  always @(posedge vif.clk) if (evt_reasm_tmo) vif.last_reasm_cyc <= vif.cyc;

  initial begin
    string                    test_name;
    rxmac_test_mpkt_base      test;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rxmac_mpkt_good";
    test = rxmac_test_mpkt_factory::create(test_name, vif);
    if (test == null) begin
      $display("FAIL %s: unknown test", test_name);
      $fatal(1);
    end
    test.run();
  end

  longint watchdog_cycles;
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400000;
    wait (vif.cyc >= watchdog_cycles);
    $display("FAIL watchdog: %0d core cycles", vif.cyc);
    $fatal(1);
  end
endmodule
