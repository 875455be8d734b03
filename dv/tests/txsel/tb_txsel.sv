`timescale 1ns / 1ps
// tb_txsel: unit test top of vg_txsel_top (gateway parameters: 8 classes, 256 list entries,
// 4 shapers; with TXSEL_SP defined the sensor-port ones: 2 classes, 8 entries, 1 shaper).
// Core clock 390.625 MHz (25G), or 156.25 MHz with +rate10g (10G, the selector's
// cfg_line_25g_i low); the PTP time advances one core period per cycle from
// vif.t0_ps (registered, as the time-stamp unit delivers it). The test is chosen with
// +TEST=<name>; a cycle watchdog ends a hung test as a failure.
module tb_txsel;
  import txsel_pkg::*;
`ifdef TXSEL_SP
  // sensor-port parameters
  localparam int P_NC = 2;
  localparam int P_GCL = 8;
  localparam int P_NS = 1;
`else
  localparam int P_NC = 8;
  localparam int P_GCL = 256;
  localparam int P_NS = 4;
`endif

  txsel_if vif ();
  logic [P_NC-1:0] dut_gates;

  initial begin
    vif.nc        = P_NC;
    vif.gcl_depth = P_GCL;
    vif.ns        = P_NS;
  end
  // classes above NUM_CLASSES read as open
  assign vif.sts_tas_gates = {{(8 - P_NC) {1'b1}}, dut_gates};

  initial begin
    vif.line_25g = !$test$plusargs("rate10g");
    vif.cyc_ps   = vif.line_25g ? 2560 : 6400;
    vif.clk      = 1'b0;
    forever #(vif.cyc_ps * 0.5ps) vif.clk = ~vif.clk;
  end
  initial begin
    vif.cyc   = 0;
    vif.t0_ps = 64'd100_000_000_000_000;  // 100 s
  end
  always @(posedge vif.clk) vif.cyc <= vif.cyc + 1;
  // PTP time of the current cycle
  always @(posedge vif.clk) begin
    longint t;
    t = vif.t0_ps + (vif.cyc + 1) * vif.cyc_ps;
    vif.now_ps  <= t;
    vif.ptp_sec <= 48'(t / 64'd1_000_000_000_000);
    vif.ptp_ns  <= 30'((t % 64'd1_000_000_000_000) / 1000);
  end

  vg_txsel_top #(
      .NUM_CLASSES(P_NC),
      .GCL_DEPTH  (P_GCL),
      .NUM_SHAPERS(P_NS)
  ) dut (
      .clk_core_i          (vif.clk),
      .rst_core_ni         (vif.rst_n),
      .q_nonempty_i        (vif.q_nonempty[P_NC-1:0]),
      .q_head_len_i        (vif.q_head_len[P_NC*14-1:0]),
      .cfg_tx_en_i         (vif.cfg_tx_en),
      .cfg_preempt_map_i   (vif.cfg_preempt_map[P_NC-1:0]),
      .cfg_ipg_bytes_i     (vif.cfg_ipg_bytes),
      .cfg_line_25g_i      (vif.line_25g),
      .ptp_sec_i           (vif.ptp_sec),
      .ptp_ns_i            (vif.ptp_ns),
      .ptp_step_i          (vif.ptp_step),
      .pause_i             (vif.pause[P_NC-1:0]),
      .fc_pending_i        (1'b0),
      // MAC merge status from the test's line model (by default no preemptable frame on
      // the line, preemption active, no holdAdvance or releaseAdvance)
      .mm_pre_busy_i        (vif.mm_pre_busy),
      .mm_pre_yield_octets_i(vif.mm_pre_yield_octets),
      .mm_preempt_active_i  (vif.mm_preempt_active),
      .mm_hold_adv_cycles_i (vif.mm_hold_adv_cycles),
      .mm_rel_adv_cycles_i  (vif.mm_rel_adv_cycles),
      .cfg_tas_en_i        (vif.cfg_tas_en),
      .cfg_tas_change_i    (vif.cfg_tas_change),
      .cfg_tas_base_sec_i  (vif.cfg_tas_base_sec),
      .cfg_tas_base_ns_i   (vif.cfg_tas_base_ns),
      .cfg_tas_cycle_i     (vif.cfg_tas_cycle),
      .cfg_tas_ext_i       (vif.cfg_tas_ext),
      .cfg_tas_len_i       (vif.cfg_tas_len),
      .sts_tas_pending_o   (vif.sts_tas_pending),
      .sts_tas_oper_en_o   (vif.sts_tas_oper_en),
      .sts_tas_gates_o     (dut_gates),
      .sts_tas_oper_len_o  (vif.sts_tas_oper_len),
      .sts_tas_change_sec_o(vif.sts_tas_change_sec),
      .sts_tas_change_ns_o (vif.sts_tas_change_ns),
      .cnt_tas_change_err_o(vif.cnt_tas_change_err),
      .cnt_tas_overrun_o   (vif.cnt_tas_overrun),
      .evt_gcl_switch_o    (vif.evt_gcl_switch),
      .evt_tas_restep_o    (vif.evt_tas_restep),
      .evt_tas_overrun_o   (vif.evt_tas_overrun),
      .gcl_req_i           (vif.gcl_req),
      .gcl_write_i         (vif.gcl_write),
      .gcl_oper_i          (vif.gcl_oper),
      .gcl_idx_i           (vif.gcl_idx),
      .gcl_word_i          (vif.gcl_word),
      .gcl_wdata_i         (vif.gcl_wdata),
      .gcl_wstrb_i         (vif.gcl_wstrb),
      .gcl_ack_o           (vif.gcl_ack),
      .gcl_rdata_o         (vif.gcl_rdata),
      .cfg_cbs_idle_i      (vif.cfg_cbs_idle[P_NS*32-1:0]),
      .cfg_cbs_hi_i        (vif.cfg_cbs_hi[P_NS*32-1:0]),
      .cfg_cbs_lo_i        (vif.cfg_cbs_lo[P_NS*32-1:0]),
      .cfg_cbs_en_i        (vif.cfg_cbs_en[P_NS-1:0]),
      .cfg_cbs_class_i     (vif.cfg_cbs_class[P_NS*3-1:0]),
      .line_beat_i         (vif.line_beat),
      .line_sof_i          (vif.line_sof),
      .line_eof_i          (vif.line_eof),
      .line_cls_i          (vif.line_cls),
      .line_kind_i         (vif.line_kind),
      .stat_ovr_valid_o    (vif.stat_ovr_valid),
      .stat_ovr_class_o    (vif.stat_ovr_class),
      .hold_o              (vif.hold),
      .deq_e_valid_o       (vif.deq_e_valid),
      .deq_e_ready_i       (vif.deq_e_ready),
      .deq_e_class_o       (vif.deq_e_class),
      .deq_p_valid_o       (vif.deq_p_valid),
      .deq_p_ready_i       (vif.deq_p_ready),
      .deq_p_class_o       (vif.deq_p_class)
  );

  initial begin
    string          test_name;
    txsel_test_base test;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "txsel_gates";
    case (test_name)
      "txsel_gates": begin
        txsel_test_gates t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_switch": begin
        txsel_test_switch t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_guard": begin
        txsel_test_guard t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_cbs": begin
        txsel_test_cbs t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_hold": begin
        txsel_test_hold t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_reset": begin
        txsel_test_reset t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_step": begin
        txsel_test_step t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_overrun": begin
        txsel_test_overrun t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_guard_span": begin
        txsel_test_guard_span t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_cbs_gate": begin
        txsel_test_cbs_gate t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_rate": begin
        txsel_test_rate t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_cbs_tc": begin
        txsel_test_cbs_tc t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_cbs_clamp": begin
        txsel_test_cbs_clamp t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_guard_edge": begin
        txsel_test_guard_edge t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_guard_pre": begin
        txsel_test_guard_pre t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_hold_adv": begin
        txsel_test_hold_adv t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_step_rand": begin
        txsel_test_step_rand t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_chg_mult": begin
        txsel_test_chg_mult t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_ovr_stat": begin
        txsel_test_ovr_stat t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_prio": begin
        txsel_test_prio t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_window": begin
        txsel_test_window t;
        t    = new(test_name, vif);
        test = t;
      end
      "txsel_guard_drift": begin
        txsel_test_guard_drift t;
        t    = new(test_name, vif);
        test = t;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
    // a run of a test in another clock plan reports under its own name
    if ($value$plusargs("NAME=%s", test_name)) test.name = test_name;
    test.run();
    test.report();
    $finish;
  end

  // watchdog: 4 M cycles at 10G (+WATCHDOG_MS=<n>: n ms)
  initial begin
    int ms;
    if (!$value$plusargs("WATCHDOG_MS=%d", ms)) ms = 26;
    #(ms * 1ms);
    $display("FAIL: watchdog");
    $finish;
  end
endmodule
