// Top-level testbench: clock plan, the design vg_mac_top connected by name to the
// testbench interfaces, the test selected by +test=<name>, and the cycle watchdog.
// Clocks (periods from the architecture, "Clocks and resets"): host 250 MHz; core
// 156.25 MHz (10G) or 390.625 MHz (+rate25g); TX PMA exactly 66/64 of the core clock,
// both edges computed from one time origin so that the two never drift; RX PMA the TX
// PMA clock (line or PCS loopback) or, in far-end mode (+far), a separate generated clock
// offset by ctl.rx_ppm (+ppm=<real>, changeable at run time).
// Plusargs: +test=<name> +rate25g +far +ppm=<real> +max_cycles=<core cycles>.
// The probe interface gives the tests the hierarchical state the architecture names.
`timescale 1ps / 1fs
module vg_tb_top;
  import vg_tb_pkg::*;
  import vg_top_tests_pkg::*;

  `include "vg_cfg.vh"
  localparam int HW = `VG_CFG_HOST_DATA_W;
  localparam int NC = `VG_CFG_NUM_CLASSES;
  localparam real HOST_PERIOD_PS = 4000.0;
  localparam real CORE_10G_PS = 6400.0;
  localparam real CORE_25G_PS = 2560.0;

  logic clk_host = 1'b0;
  logic clk_core = 1'b0;
  logic clk_txpma = 1'b0;
  logic clk_rxgen = 1'b0;
  wire  clk_rxpma;
  bit   plan_done = 1'b0;  // the clock plan is set (no event race at time 0)

  vg_ctl_if ctl (
      .clk_host(clk_host),
      .clk_core(clk_core)
  );
  vg_axis_tx_if txif (.clk(clk_host));
  vg_axis_rx_if rxif (.clk(clk_host));
  vg_axis_rx_if tsif (.clk(clk_host));
  vg_apb_if apbif (.clk(clk_host));
  vg_pma_if pmaif (
      .clk_tx(clk_txpma),
      .clk_rx(clk_rxpma)
  );

  assign clk_rxpma = ctl.far_mode ? clk_rxgen : clk_txpma;

  // ---- clock plan ----
  initial begin
    real ppm;
    $timeformat(-9, 3, " ns", 0);
    ctl.rate_25g       = $test$plusargs("rate25g");
    ctl.far_mode       = $test$plusargs("far");
    ctl.core_period_ps = ctl.rate_25g ? CORE_25G_PS : CORE_10G_PS;
    ctl.pma_period_ps  = ctl.core_period_ps * 64.0 / 66.0;
    ppm                = 0.0;
    void'($value$plusargs("ppm=%f", ppm));
    ctl.rx_ppm      = ppm;
`ifdef VG_GLS
    // Gate-level netlist: the power-on reset starts in test mode (see the power-on reset).
    ctl.dft_test_en = 1'b1;
`else
    ctl.dft_test_en = 1'b0;
`endif
    ctl.quiesce_req = 1'b0;
    ctl.ptp_capture = 1'b0;
    plan_done       = 1'b1;
  end

  // Power-on reset: every reset input falls before the first clock edge (an edge, so that
  // every asynchronous reset sees it whatever the random initial state), and stays low
  // until the test releases it. Assertions are enabled once every domain has had eight
  // clock edges in reset: an internal reset that is the AND of a reset input with a flop
  // of random initial value can be low from time 0 without an edge, and its synchronizer
  // then clears only at its first clock edge, where a checker would sample the random
  // state. The test releases the reset only after ctl.por_done.
  initial begin
    $assertoff;
    ctl.por_done = 1'b0;
    wait (plan_done);
    #1000;
    fork
      repeat (8) @(posedge clk_host);
      repeat (8) @(posedge clk_core);
      repeat (8) @(posedge clk_txpma);
      repeat (8) @(posedge clk_rxpma);
    join
`ifdef VG_GLS
    // A netlist flop resets on the falling edge of its reset or on a clock edge while the
    // reset is low. Behind a clock gate of the synthesis flow (closed by the bank's load
    // enable) and with its synchronized reset low since time 0, it gets neither and keeps
    // its random start, which the level-sensitive reset of the cell clears in silicon. So
    // the netlist's power-on reset starts in test mode, where every reset synchronizer
    // passes the reset inputs (their fall is the edge) and every clock gate is open; the
    // block leaves test mode still in reset, each synchronizer's output already low.
    ctl.dft_test_en = 1'b0;
    #1000;
`endif
    // The RX PCS reset is the AND of reset inputs with the loopback hold, a flop: low since
    // time 0 when that flop started at 0, it had no falling edge, and its clock is stopped
    // while the RX PCS clock multiplexer is in reset, so its synchronizer keeps its random
    // state. Now that the hold flop is reset, a 1 ns high pulse of every reset input (shorter
    // than any clock period, so no synchronized reset is released) gives it the edge.
    {ctl.rst_host_n, ctl.rst_core_n, ctl.rst_txpma_n, ctl.rst_rxpma_n} = 4'hF;
    #1000;
    {ctl.rst_host_n, ctl.rst_core_n, ctl.rst_txpma_n, ctl.rst_rxpma_n} = 4'h0;
    $asserton;
    ctl.por_done = 1'b1;
  end

  initial begin
    ctl.rst_host_n  = 1'b1;
    ctl.rst_core_n  = 1'b1;
    ctl.rst_txpma_n = 1'b1;
    ctl.rst_rxpma_n = 1'b1;
    #500;
    ctl.rst_host_n  = 1'b0;
    ctl.rst_core_n  = 1'b0;
    ctl.rst_txpma_n = 1'b0;
    ctl.rst_rxpma_n = 1'b0;
  end

  initial begin : g_host_clk
    #(HOST_PERIOD_PS / 2.0);
    forever begin
      clk_host = ~clk_host;
      #(HOST_PERIOD_PS / 2.0);
    end
  end

  // Core and TX PMA clocks: edge n at n * half period from one origin (no drift).
  initial begin : g_core_clk
    longint n;
    real half_fs, t_fs;
    wait (plan_done);
    half_fs = ctl.core_period_ps * 500.0;
    n       = 1;
    forever begin
      t_fs = real'(n) * half_fs + 1000.0;
      #((t_fs - $realtime * 1000.0) / 1000.0);
      clk_core = ~clk_core;
      n++;
    end
  end

  initial begin : g_txpma_clk
    longint n;
    real half_fs, t_fs;
    wait (plan_done);
    half_fs = ctl.pma_period_ps * 500.0;
    n       = 1;
    forever begin
      t_fs = real'(n) * half_fs + 1000.0;
      #((t_fs - $realtime * 1000.0) / 1000.0);
      clk_txpma = ~clk_txpma;
      n++;
    end
  end

  // Recovered RX clock of the far end: the nominal PMA period scaled by the ppm offset,
  // read every half period so a test can change it while running.
  initial begin : g_rxpma_clk
    wait (plan_done);
    #(ctl.pma_period_ps * 0.37);
    forever begin
      #(ctl.pma_period_ps / (2.0 * (1.0 + ctl.rx_ppm * 1.0e-6)));
      clk_rxgen = ~clk_rxgen;
      // a stopped recovered clock (the SerDes lost the line): held low until released
      if (ctl.rx_clk_hold && !clk_rxgen) wait (!ctl.rx_clk_hold);
    end
  end

  // ---- design under test ----
  wire [  HW-1:0] rx_tdata;
  wire [HW/8-1:0] rx_tkeep;
  wire [   127:0] ts_tdata;

  assign rxif.tdata = 128'(rx_tdata);
  assign rxif.tkeep = 16'(rx_tkeep);
  assign tsif.tdata = ts_tdata;
  assign tsif.tkeep = '1;
  assign tsif.tlast = 1'b1;
  assign tsif.tdest = '0;
  assign tsif.tuser = '0;

  wire [NC-1:0] tx_class_ready;  // host-domain room of each TX class

  vg_mac_top u_dut (
      // clocks and resets
      .clk_host_i          (clk_host),
      .rst_host_ni         (ctl.rst_host_n),
      .clk_core_i          (clk_core),
      .rst_core_ni         (ctl.rst_core_n),
      .clk_txpma_i         (clk_txpma),
      .rst_txpma_ni        (ctl.rst_txpma_n),
      .clk_rxpma_i         (clk_rxpma),
      .rst_rxpma_ni        (ctl.rst_rxpma_n),
      .dft_test_en_i       (ctl.dft_test_en),
      .scan_en_i           (1'b0),
      // host TX
      .s_axis_tx_tdata_i   (txif.tdata[HW-1:0]),
      .s_axis_tx_tkeep_i   (txif.tkeep[HW/8-1:0]),
      .s_axis_tx_tvalid_i  (txif.tvalid),
      .s_axis_tx_tready_o  (txif.tready),
      .s_axis_tx_tlast_i   (txif.tlast),
      .s_axis_tx_tdest_i   (txif.tdest),
      .s_axis_tx_tuser_i   (txif.tuser),
      .s_axis_tx_class_ready_o(tx_class_ready),
      // host RX
      .m_axis_rx_tdata_o   (rx_tdata),
      .m_axis_rx_tkeep_o   (rx_tkeep),
      .m_axis_rx_tvalid_o  (rxif.tvalid),
      .m_axis_rx_tready_i  (rxif.tready),
      .m_axis_rx_tlast_o   (rxif.tlast),
      .m_axis_rx_tdest_o   (rxif.tdest),
      .m_axis_rx_tuser_o   (rxif.tuser),
      // timestamp completions
      .m_axis_ts_tdata_o   (ts_tdata),
      .m_axis_ts_tvalid_o  (tsif.tvalid),
      .m_axis_ts_tready_i  (tsif.tready),
      // APB4
      .apb_psel_i          (apbif.psel),
      .apb_penable_i       (apbif.penable),
      .apb_pwrite_i        (apbif.pwrite),
      .apb_paddr_i         (apbif.paddr),
      .apb_pwdata_i        (apbif.pwdata),
      .apb_pstrb_i         (apbif.pstrb),
      .apb_pprot_i         (apbif.pprot),
      .apb_pready_o        (apbif.pready),
      .apb_prdata_o        (apbif.prdata),
      .apb_pslverr_o       (apbif.pslverr),
      .irq_o               (ctl.irq),
      // PMA
      .tx_pma_data_o       (pmaif.tx_data),
      .rx_pma_data_i       (pmaif.rx_data),
      .rx_pma_signal_ok_i  (pmaif.signal_ok),
      // power and timing
      .pwr_quiesce_req_i   (ctl.quiesce_req),
      .pwr_quiesce_accept_o(ctl.quiesce_accept),
      .pwr_quiesce_deny_o  (ctl.quiesce_deny),
      .pwr_wake_o          (ctl.wake),
      .ptp_pps_o           (ctl.pps),
      .ptp_capture_i       (ctl.ptp_capture)
  );

  assign txif.class_ready = 8'(tx_class_ready);

  // ---- hierarchical probes (vg_probe_if) ----
  // Undriven in a gate-level build (VG_GLS): the tests that read them do not run on a netlist.
  vg_probe_if probe (.clk_core(clk_core));
`ifndef VG_GLS
  assign probe.scr_vld       = u_dut.u_pcs_tx.scr_vld_q;
  assign probe.scr_blk       = u_dut.u_pcs_tx.scr_blk_q;
  assign probe.rx_valid      = u_dut.rx_valid;
  assign probe.rx_sof        = u_dut.rx_sof;
  assign probe.rx_eof        = u_dut.rx_eof;
  assign probe.rx_bytes      = u_dut.rx_bytes;
  assign probe.txb_free      = u_dut.u_txq.u_buf.sts_free_cells_o;
  assign probe.txb_q_cells   = 128'(u_dut.u_txq.u_buf.sts_q_cells_o);
  assign probe.txb_q_reserve = 128'(u_dut.u_txq.u_buf.cfg_q_reserve_i);
  assign probe.rxb_free      = u_dut.u_rxcb.u_buf.sts_free_cells_o;
  assign probe.rxb_q_cells   = 128'(u_dut.u_rxcb.u_buf.sts_q_cells_o);
  assign probe.rxb_q_reserve = 128'(u_dut.u_rxcb.u_buf.cfg_q_reserve_i);
  // power and control
  assign probe.pwr_idle      = u_dut.pwr_idle;
  assign probe.pwr_cg_en     = u_dut.pwr_cg_en;
  assign probe.tas_gates     = 8'(u_dut.sts_tas_gates);
  assign probe.ptp_sec       = u_dut.ptp_sec;
  assign probe.ptp_ns        = u_dut.ptp_ns;
  assign probe.sched_sleep   = u_dut.sched_sleep;
  assign probe.sched_step    = u_dut.sched_ptp_step;
`endif

`ifdef VG_TRACE
  // Switching activity (make activity): the design's nets to a VCD file, written only in the
  // windows where the test turns the dump on.
  initial begin
    string vcd;
    if (!$value$plusargs("vcd=%s", vcd)) vcd = "activity.vcd";
    $dumpfile(vcd);
    $dumpvars(0, u_dut);
    $dumpoff;
  end
`endif

  // ---- design events of the coverage monitor (vg_cov_if) ----
  // The queue manager's discard records (length, TKEEP, TDEST), counted per reason for the
  // coverage monitor, which samples the increments. A gate-level build (VG_GLS: a flattened
  // netlist has none of these internal names) leaves the design events undriven and clocks
  // the monitor's RX PCS side from the RX PMA clock.
`ifndef VG_GLS
  logic [31:0] txq_drop_cnt[3] = '{0, 0, 0};
  always @(posedge clk_core) begin
    if (u_dut.stat_txq_valid && u_dut.stat_txq_reason < 3'd3)
      txq_drop_cnt[u_dut.stat_txq_reason] <= txq_drop_cnt[u_dut.stat_txq_reason] + 1;
  end

  vg_cov_if covif (
      .clk_host (clk_host),
      .clk_core (clk_core),
      .clk_rxpcs(u_dut.clk_rxpcs)
  );
  assign covif.tx_blk_vld     = u_dut.u_pcs_tx.enc_vld;
  assign covif.tx_blk         = u_dut.u_pcs_tx.enc_blk;
  assign covif.rx_blk_vld     = u_dut.u_pcs_rx.gbx_vld;
  assign covif.rx_blk         = u_dut.u_pcs_rx.descr_blk_q;
  assign covif.block_lock     = u_dut.pcsrx_block_lock;
  assign covif.hi_ber         = u_dut.pcsrx_hi_ber;
  assign covif.signal_ok      = u_dut.rxpcs_signal_ok;
  assign covif.cnt_bad_sh     = u_dut.pcsrx_cnt_bad_sh;
  assign covif.cnt_err_blocks = u_dut.pcsrx_cnt_err_blocks;
  assign covif.cnt_drop_len   = txq_drop_cnt[0];
  assign covif.cnt_drop_keep  = txq_drop_cnt[1];
  assign covif.cnt_drop_dest  = txq_drop_cnt[2];
  assign covif.cnt_fcs_err    = u_dut.rxmac_cnt_fcs_err;
`else
  vg_cov_if covif (
      .clk_host (clk_host),
      .clk_core (clk_core),
      .clk_rxpcs(clk_rxpma)
  );
`endif
  assign covif.tx_tvalid      = txif.tvalid;
  assign covif.tx_tready      = txif.tready;
  assign covif.rx_tvalid      = rxif.tvalid;
  assign covif.rx_tready      = rxif.tready;
  assign covif.rst_n          = {ctl.rst_rxpma_n, ctl.rst_txpma_n, ctl.rst_core_n, ctl.rst_host_n};

  // Logs go to files: flush them regularly so that a hung or slow run shows its progress.
  always @(posedge clk_core) if (ctl.core_cycles % 4096 == 0) $fflush();

  // ---- test ----
  initial begin
    string       name;
    longint      max_cycles;
    vg_test_base t;
    if (!$value$plusargs("test=%s", name)) name = "top_gw10_loopback";
    max_cycles = 2000000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (plan_done);
    t = vg_test_factory::create(name);
    if (t == null) begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test %s", name);
    end
    t.setup(txif, rxif, tsif, apbif, pmaif, ctl, NC, HW / 8, `VG_CFG_RX_BUF_BYTES,
            `VG_CFG_CELL_BYTES);
    t.cfg_rate_25g     = `VG_CFG_RATE_25G;
    t.cfg_tx_buf_bytes = `VG_CFG_TX_BUF_BYTES;
    t.cfg_rx_buf_bytes = `VG_CFG_RX_BUF_BYTES;
    t.cfg_num_shapers  = `VG_CFG_NUM_SHAPERS;
    t.cfg_cell_bytes   = `VG_CFG_CELL_BYTES;
    t.probe            = probe;
    t.covif            = covif;
    fork
      begin
        wait (ctl.core_cycles >= max_cycles);
        $display("[%0t] ERROR watchdog: %0d core cycles without the test ending", $realtime,
                 max_cycles);
        t.report_and_finish(1, "watchdog expired (hung test)");
      end
    join_none
    t.run();
    t.report_and_finish(0, "");
  end
endmodule
