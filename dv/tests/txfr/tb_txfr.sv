`timescale 1ns / 1ps
// tb_txfr: unit test top of vg_txfr_top, with vg_rxmac_top on the framer's XGMII output
// for the MAC-level loopback test (its output is checked only by that test) and, with
// +TXMM, vg_txmm_top in front of the framer (express stream only). Core clock
// 2.56 ns. The test is chosen with +TEST=<name>; a cycle watchdog ends a hung test as a
// failure.
module tb_txfr;
  import rxmac_pkg::*;
  import txfr_pkg::*;

  txfr_if vif ();
  rxmac_if rvif ();

  initial begin
    vif.clk = 1'b0;
    forever #(1.28ns) vif.clk = ~vif.clk;
  end
  initial vif.cyc = 0;
  always @(posedge vif.clk) vif.cyc <= vif.cyc + 1;

  // The framer takes the driver's stream directly, or (test txfr_txmm) through the TX MAC
  // merge, the driver then standing for the queue manager's express engine.
  logic        use_txmm;
  logic        mm_e_ready;
  logic        mm_p_ready;
  logic        mm_valid;
  logic [63:0] mm_data;
  logic [ 3:0] mm_bytes;
  logic        mm_sof;
  logic        mm_eof;
  logic [ 2:0] mm_cls;
  logic        mm_tsreq;
  logic [ 7:0] mm_tsid;
  logic [13:0] mm_len;
  logic        mm_err;
  logic [ 2:0] mm_kind;
  logic [ 1:0] mm_smd_idx;
  logic [ 1:0] mm_frag_cnt;
  logic        mm_final;
  logic [ 2:0] mm_sts_verify;
  logic        fr_ready;
  initial use_txmm = $test$plusargs("TXMM");
  assign vif.mac_ready = use_txmm ? mm_e_ready : fr_ready;

  vg_txmm_top #(
      .NUM_CLASSES(8)
  ) u_txmm (
      .clk_core_i       (vif.clk),
      .rst_core_ni      (vif.rst_n),
      .tx_e_valid_i     (vif.mac_valid & use_txmm),
      .tx_e_ready_o     (mm_e_ready),
      .tx_e_data_i      (vif.mac_data),
      .tx_e_bytes_i     (vif.mac_bytes),
      .tx_e_sof_i       (vif.mac_sof),
      .tx_e_eof_i       (vif.mac_eof),
      .tx_e_cls_i       (vif.mac_cls),
      .tx_e_tsreq_i     (vif.mac_tsreq),
      .tx_e_tsid_i      (vif.mac_tsid),
      .tx_e_len_i       (vif.mac_len),
      .tx_e_err_i       (vif.mac_err),
      .tx_p_valid_i     (1'b0),
      .tx_p_ready_o     (mm_p_ready),
      .tx_p_data_i      (64'd0),
      .tx_p_bytes_i     (4'd8),
      .tx_p_sof_i       (1'b0),
      .tx_p_eof_i       (1'b0),
      .tx_p_cls_i       (3'd0),
      .tx_p_tsreq_i     (1'b0),
      .tx_p_tsid_i      (8'd0),
      .tx_p_len_i       (14'd0),
      .tx_p_err_i       (1'b0),
      .mac_valid_o      (mm_valid),
      .mac_ready_i      (fr_ready),
      .mac_data_o       (mm_data),
      .mac_bytes_o      (mm_bytes),
      .mac_sof_o        (mm_sof),
      .mac_eof_o        (mm_eof),
      .mac_cls_o        (mm_cls),
      .mac_tsreq_o      (mm_tsreq),
      .mac_tsid_o       (mm_tsid),
      .mac_len_o        (mm_len),
      .mac_err_o        (mm_err),
      .mac_kind_o       (mm_kind),
      .mac_smd_idx_o    (mm_smd_idx),
      .mac_frag_cnt_o   (mm_frag_cnt),
      .mac_final_o      (mm_final),
      .cfg_pmac_en_i    (1'b0),
      .cfg_preempt_en_i (1'b0),
      .cfg_verify_en_i  (1'b0),
      .cfg_add_frag_i   (2'd0),
      .cfg_verify_time_i(16'd0),
      .fc_pause_i       (vif.fc_pause),
      .cfg_tx_en_i      (vif.tx_en),
      .sts_verify_o     (mm_sts_verify),
      // flow control: the PAUSE/PFC generator stays idle
      .cfg_fc_tx_en_i     (1'b0),
      .cfg_fc_tx_mode_i   (1'b0),
      .cfg_fc_quanta_i    (128'd0),
      .cfg_fc_refresh_i   (16'd0),
      .cfg_fc_xoff_cells_i(128'd0),
      .cfg_fc_xon_cells_i (128'd0),
      .cfg_pcp_map_i      (24'd0),
      .cfg_mac_addr_i     (48'd0),
      .fc_sw_req_i        (1'b0),
      .cfg_fc_sw_vector_i (8'd0),
      .sts_rx_q_cells_i   (128'd0),
      .fc_pending_o       (),
      .sts_fc_xoff_o      ()
  );

  wire        st_valid;
  wire [13:0] st_len;
  wire [ 6:0] st_flags;

  vg_txfr_top dut (
      .clk_core_i         (vif.clk),
      .rst_core_ni        (vif.rst_n),
      .mac_valid_i        (use_txmm ? mm_valid : vif.mac_valid),
      .mac_ready_o        (fr_ready),
      .mac_data_i         (use_txmm ? mm_data : vif.mac_data),
      .mac_bytes_i        (use_txmm ? mm_bytes : vif.mac_bytes),
      .mac_sof_i          (use_txmm ? mm_sof : vif.mac_sof),
      .mac_eof_i          (use_txmm ? mm_eof : vif.mac_eof),
      .mac_cls_i          (use_txmm ? mm_cls : vif.mac_cls),
      .mac_tsreq_i        (use_txmm ? mm_tsreq : vif.mac_tsreq),
      .mac_tsid_i         (use_txmm ? mm_tsid : vif.mac_tsid),
      .mac_len_i          (use_txmm ? mm_len : vif.mac_len),
      .mac_err_i          (use_txmm ? mm_err : vif.mac_err),
      .mac_kind_i         (use_txmm ? mm_kind : vif.mac_kind),
      .mac_smd_idx_i      (use_txmm ? mm_smd_idx : vif.mac_smd_idx),
      .mac_frag_cnt_i     (use_txmm ? mm_frag_cnt : vif.mac_frag_cnt),
      .mac_final_i        (use_txmm ? mm_final : vif.mac_final),
      .xgmii_txd_o        (vif.txd),
      .xgmii_txc_o        (vif.txc),
      .cfg_pad_en_i       (vif.pad_en),
      .cfg_ipg_bytes_i    (vif.ipg),
      .cfg_onestep_en_i   (vif.onestep_en),
      .tx_time_valid_i    (vif.time_valid),
      .tx_time_sec_i      (vif.time_sec),
      .tx_time_ns_i       (vif.time_ns),
      .tx_time_frac_i     (vif.time_frac),
      .evt_sof_o          (vif.evt_sof),
      .sof_off4_o         (vif.sof_off4),
      .rs_tx_rf_i         (vif.rs_rf),
      .rs_tx_idle_i       (vif.rs_idle),
      .stat_tx_valid_o    (st_valid),
      .stat_tx_len_o      (st_len),
      .stat_tx_cls_o      (),
      .stat_tx_flags_o    (st_flags)
  );

  // Time-stamp unit stand-in for one-step: the egress time of the n-th early start-of-frame
  // event since reset is txfr_os_time(n), returned 3 cycles after the event as the unit's
  // interface specifies.
  logic [2:0] sof_pipe;
  int unsigned sof_n;

  always @(posedge vif.clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      sof_pipe <= 3'd0;
      sof_n    <= 0;
    end else begin
      sof_pipe <= {sof_pipe[1:0], vif.evt_sof};
      if (sof_pipe[2]) sof_n <= sof_n + 1;
    end
  end

  always_comb begin
    vif.time_valid = sof_pipe[2];
    txfr_os_time(sof_n, vif.time_sec, vif.time_ns, vif.time_frac);
  end

  // The statistics records, counted here as the statistics unit counts them: frames sent
  // OK and their octets, link-fault discards (flags: [0] ERR, [6] FAULT_DROP).
  always @(posedge vif.clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.cnt_frames <= 32'd0;
      vif.cnt_bytes  <= 32'd0;
      vif.cnt_drop   <= 32'd0;
    end else if (st_valid) begin
      if (st_flags[6]) begin
        vif.cnt_drop <= vif.cnt_drop + 32'd1;
      end else if (!st_flags[0]) begin
        vif.cnt_frames <= vif.cnt_frames + 32'd1;
        vif.cnt_bytes  <= vif.cnt_bytes + 32'(st_len);
      end
    end
  end

  // MAC-level loopback: framer XGMII out to RX MAC XGMII in.
  assign rvif.clk   = vif.clk;
  assign rvif.rst_n = vif.rst_n;
  assign rvif.cyc   = vif.cyc;
  assign rvif.rxd   = vif.txd;
  assign rvif.rxc   = vif.txc;
  initial begin
    rvif.rx_en   = 1'b1;
    rvif.max_len = 14'd1518;
    rvif.strip   = 1'b0;
  end

  vg_rxmac_top u_rxmac (
      .clk_core_i         (rvif.clk),
      .rst_core_ni        (rvif.rst_n),
      .xgmii_rxd_i        (rvif.rxd),
      .xgmii_rxc_i        (rvif.rxc),
      .cfg_rx_en_i        (rvif.rx_en),
      .cfg_max_frame_len_i(rvif.max_len),
      .cfg_fcs_strip_i    (rvif.strip),
      .cfg_pmac_en_i      (1'b0),
      .rs_fault_i         (1'b0),
      .cfg_reasm_tmo_i    (16'd0),
      .qsc_reasm_close_i  (1'b0),
      .xgmii_rx_tag_i     (13'd0),
      .rx_ts_valid_i      (1'b0),
      .rx_ts_ctx_i        (1'b0),
      .rx_ts_sec_i        (32'd0),
      .rx_ts_ns_i         (30'd0),
      .rx_valid_o         (rvif.rx_valid),
      .rx_data_o          (rvif.rx_data),
      .rx_bytes_o         (rvif.rx_bytes),
      .rx_sof_o           (rvif.rx_sof),
      .rx_eof_o           (rvif.rx_eof),
      .rx_len_o           (rvif.rx_len),
      .rx_stat_o          (rvif.rx_stat),
      .cnt_rx_ok_o        (rvif.cnt_ok),
      .cnt_rx_fcs_err_o   (rvif.cnt_fcs),
      .cnt_rx_runt_o      (rvif.cnt_runt),
      .cnt_rx_oversize_o  (rvif.cnt_over),
      .cnt_rx_phy_err_o   (rvif.cnt_phy),
      .rx_drop_o            (rvif.rx_drop),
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

  initial begin
    string         test_name;
    txfr_test_base test;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "txfr_basic";
    case (test_name)
      "txfr_basic": begin
        txfr_test_basic t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_nopad": begin
        txfr_test_nopad t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_err": begin
        txfr_test_err t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_ipg": begin
        txfr_test_ipg t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_linerate": begin
        txfr_test_linerate t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_fault": begin
        txfr_test_fault t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_txen": begin
        txfr_test_txen t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_reset": begin
        txfr_test_reset t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_txmm": begin
        txfr_test_txmm t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_mpkt": begin
        txfr_test_mpkt t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_onestep": begin
        txfr_test_onestep t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_onestep_mpkt": begin
        txfr_test_onestep_mpkt t;
        t    = new(test_name, vif);
        test = t;
      end
      "txfr_loopback": begin
        txfr_test_loopback t;
        t    = new(test_name, vif, rvif);
        test = t;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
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
