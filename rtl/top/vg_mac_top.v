`resetall
`timescale 1ns / 1ps
`default_nettype none
`include "vg_cfg.vh"
// vg_mac_top: Volga-MAC block top level, a 10/25 Gb/s MAC with a 64b/66b BASE-R PCS.
// TX: host AXI4-Stream -> queue manager (vg_txq_top) -> selector (vg_txsel_top) -> MAC merge
// (vg_txmm_top) -> framer (vg_txfr_top) -> PCS transmit (vg_pcs_tx_top) -> TX PMA.
// RX: RX PMA (or TX PMA in near-end loopback) -> PCS receive (vg_pcs_rx_top) -> rate adapter
// (vg_rxra_top) -> RX MAC (vg_rxmac_top) -> classifier and buffer (vg_rxcb_top) -> host.
// Registers: APB4 bridge (vg_pwr_apb) and register file (vg_pwr_regs); loopback control
// (vg_pwr_lpbk) with the glitch-free RX PCS clock multiplexer (vg_clk_mux2).
// Latency: see the units; the top adds no pipeline stage on any data path.
// Handshakes: AXI4-Stream on the host ports, APB4 on the register port.
// Clocks: host, core, TX PMA, RX PMA (inputs) and the internal RX PCS clock (RX PMA clock,
// or TX PMA clock in loopback). Resets: every input active-low asynchronous; each domain
// has its own vg_rst_sync. Host and core reset together (any of their inputs resets both),
// each crossing's two sides reset together (see the integration guide).
// Power: one vg_clk_gate per gated unit on clk_core_i, enabled by vg_pwr_ctl; quiesce
// sequencer vg_pwr_qsc; wake sources vg_pwr_rxact (RX activity) and the host TX port.
// Test: dft_test_en_i (static) opens every clock gate and bypasses every reset synchronizer;
// scan_en_i opens the gates while the scan chains shift. Both 0 in functional use.
// Parameters (defaults from vg_cfg.vh of the configuration): HOST_DATA_W 64 or 128,
// NUM_CLASSES 2..8, TX_BUF_BYTES and RX_BUF_BYTES 4096..65536 (powers of two), CELL_BYTES
// 64 or 256, GCL_DEPTH 8..256, NUM_SHAPERS 1..4, RATE_25G 0 or 1.
module vg_mac_top #(
    parameter integer HOST_DATA_W  = `VG_CFG_HOST_DATA_W,
    parameter integer NUM_CLASSES  = `VG_CFG_NUM_CLASSES,
    parameter integer TX_BUF_BYTES = `VG_CFG_TX_BUF_BYTES,
    parameter integer RX_BUF_BYTES = `VG_CFG_RX_BUF_BYTES,
    parameter integer CELL_BYTES   = `VG_CFG_CELL_BYTES,
    parameter integer GCL_DEPTH    = `VG_CFG_GCL_DEPTH,
    parameter integer NUM_SHAPERS  = `VG_CFG_NUM_SHAPERS,
    parameter integer RATE_25G     = `VG_CFG_RATE_25G
) (
    // ---- clocks and resets (resets active low, asynchronous) ----
    input  wire                     clk_host_i,               // host bus and APB clock
    input  wire                     rst_host_ni,
    input  wire                     clk_core_i,               // MAC core clock
    input  wire                     rst_core_ni,
    input  wire                     clk_txpma_i,              // TX PMA clock
    input  wire                     rst_txpma_ni,
    input  wire                     clk_rxpma_i,              // recovered RX PMA clock
    input  wire                     rst_rxpma_ni,
    // ---- test ----
    input  wire                     dft_test_en_i,            // static test mode; see header
    input  wire                     scan_en_i,                // scan shift; forces gates open
    // ---- host TX AXI4-Stream (host domain) ----
    input  wire [  HOST_DATA_W-1:0] s_axis_tx_tdata_i,
    input  wire [HOST_DATA_W/8-1:0] s_axis_tx_tkeep_i,        // contiguous from lane 0
    input  wire                     s_axis_tx_tvalid_i,
    output wire                     s_axis_tx_tready_o,
    input  wire                     s_axis_tx_tlast_i,
    input  wire [              2:0] s_axis_tx_tdest_i,        // traffic class
    input  wire [              8:0] s_axis_tx_tuser_i,        // [0] timestamp request, [8:1] ID
    output wire [  NUM_CLASSES-1:0] s_axis_tx_class_ready_o,  // class has room for a frame
    // ---- host RX AXI4-Stream (host domain) ----
    output wire [  HOST_DATA_W-1:0] m_axis_rx_tdata_o,
    output wire [HOST_DATA_W/8-1:0] m_axis_rx_tkeep_o,
    output wire                     m_axis_rx_tvalid_o,
    input  wire                     m_axis_rx_tready_i,
    output wire                     m_axis_rx_tlast_o,
    output wire [              2:0] m_axis_rx_tdest_o,        // traffic class
    output wire [             95:0] m_axis_rx_tuser_o,        // RX status and timestamp, on TLAST
    // ---- TX timestamp completion AXI4-Stream (host domain) ----
    output wire [            127:0] m_axis_ts_tdata_o,
    output wire                     m_axis_ts_tvalid_o,
    input  wire                     m_axis_ts_tready_i,
    // ---- APB4 slave (host domain) ----
    input  wire                     apb_psel_i,
    input  wire                     apb_penable_i,
    input  wire                     apb_pwrite_i,
    input  wire [             15:0] apb_paddr_i,              // byte address, word aligned
    input  wire [             31:0] apb_pwdata_i,
    input  wire [              3:0] apb_pstrb_i,
    input  wire [              2:0] apb_pprot_i,              // accepted, not checked
    output wire                     apb_pready_o,
    output wire [             31:0] apb_prdata_o,
    output wire                     apb_pslverr_o,            // undefined or locked address
    // ---- interrupt (host domain) ----
    output wire                     irq_o,                    // level interrupt
    // ---- PMA interfaces ----
    output wire [             63:0] tx_pma_data_o,            // TX PMA domain, bit 0 first
    input  wire [             63:0] rx_pma_data_i,            // RX PMA domain, bit 0 first
    input  wire                     rx_pma_signal_ok_i,       // PMA signal detect
    // ---- power controller (host domain) ----
    input  wire                     pwr_quiesce_req_i,        // quiesce request (level)
    output wire                     pwr_quiesce_accept_o,     // quiesce accepted (level)
    output wire                     pwr_quiesce_deny_o,       // quiesce denied (level)
    output wire                     pwr_wake_o,               // wake request
    // ---- time synchronization ----
    output wire                     ptp_pps_o,                // core domain, pulse per second
    input  wire                     ptp_capture_i             // asynchronous capture strobe
);

  // ---- elaboration checks ----
  generate
    if (HOST_DATA_W != 64 && HOST_DATA_W != 128) begin : g_bad_host_w
      initial begin
        $display("vg_mac_top: HOST_DATA_W must be 64 or 128");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_host_w u_elab_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_bad_classes
      initial begin
        $display("vg_mac_top: NUM_CLASSES must be 2..8");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_classes u_elab_error ();
    end
    if (TX_BUF_BYTES < 4096 || TX_BUF_BYTES > 65536 || (TX_BUF_BYTES & (TX_BUF_BYTES - 1)) != 0 ||
        RX_BUF_BYTES < 4096 || RX_BUF_BYTES > 65536 || (RX_BUF_BYTES & (RX_BUF_BYTES - 1)) != 0)
    begin : g_bad_buf
      initial begin
        $display("vg_mac_top: TX_BUF_BYTES and RX_BUF_BYTES must be powers of two, 4096..65536");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_buf u_elab_error ();
    end
    if (CELL_BYTES != 64 && CELL_BYTES != 256) begin : g_bad_cell
      initial begin
        $display("vg_mac_top: CELL_BYTES must be 64 or 256");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_cell u_elab_error ();
    end
    if (GCL_DEPTH < 8 || GCL_DEPTH > 256 || NUM_SHAPERS < 1 || NUM_SHAPERS > 4) begin : g_bad_sched
      initial begin
        $display("vg_mac_top: GCL_DEPTH must be 8..256 and NUM_SHAPERS 1..4");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_sched u_elab_error ();
    end
    if (RATE_25G != 0 && RATE_25G != 1) begin : g_bad_rate
      initial begin
        $display("vg_mac_top: RATE_25G must be 0 or 1");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_mac_top_bad_rate u_elab_error ();
    end
  endgenerate

  localparam integer NC = NUM_CLASSES;

  // ===================================================================================
  // Clocks and resets
  // ===================================================================================
  // Raw reset requests, combined from the reset inputs only (so that every one falls when
  // an input falls): host and core always together; the PCS transmit FIFO with host, core
  // and TX PMA; the receive path (PCS receiver, both sides of the rate adapter FIFO) with
  // host, core and both PMA resets; the RX PCS clock multiplexer with both PMA resets.
  // The loopback hold request of vg_pwr_lpbk (a core-domain flop output, so free of
  // glitches) joins the receive-path request before its synchronizer: no logic follows a
  // reset synchronizer.
  wire rst_hc_raw_n;
  wire rst_tx_raw_n;
  wire rst_rx_raw_n;
  wire rst_pma_raw_n;
  wire rst_hold_raw_n;
  wire rst_rxpcs_raw_n;
  // synchronized resets, one per domain and crossing side
  wire rst_host_n;
  wire rst_core_n;
  wire rst_txpma_n;
  wire rst_pcstx_core_n;
  wire rst_rxpcs_base_n;
  wire rst_rxpcs_n;
  wire rst_rxra_core_n;
  // core-side requests of the two PMA crossings, asserted and released in the core clock
  wire txpma_run_core;
  wire rxpcs_run_core;
  wire rst_pcstx_core_raw_n;
  wire rst_rxra_core_raw_n;
  // RX PCS clock and loopback select
  wire clk_rxpcs;
  wire lpbk_sel;

  assign rst_hc_raw_n    = rst_host_ni & rst_core_ni;
  assign rst_tx_raw_n    = rst_hc_raw_n & rst_txpma_ni;
  assign rst_pma_raw_n   = rst_rxpma_ni & rst_txpma_ni;
  assign rst_rx_raw_n    = rst_hc_raw_n & rst_pma_raw_n;
  // Test mode (dft_test_en_i): the terms that come from flops (the loopback hold and the
  // two run flags below) are masked and every synchronizer is bypassed, so that each
  // internal asynchronous reset is an AND of reset inputs, controllable during scan test.
  assign rst_rxpcs_raw_n = rst_rx_raw_n & (rst_hold_raw_n | dft_test_en_i);

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_host (
      .clk_i    (clk_host_i),
      .rst_ni   (rst_hc_raw_n),
      .rst_no   (rst_host_n),
      .test_en_i(dft_test_en_i)
  );

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_core (
      .clk_i    (clk_core_i),
      .rst_ni   (rst_hc_raw_n),
      .rst_no   (rst_core_n),
      .test_en_i(dft_test_en_i)
  );

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_txpma (
      .clk_i    (clk_txpma_i),
      .rst_ni   (rst_tx_raw_n),
      .rst_no   (rst_txpma_n),
      .test_en_i(dft_test_en_i)
  );

  // Core side of the PCS transmit FIFO: its flops feed core logic that only the core reset
  // clears (the register file's status and interrupt causes), so a TX PMA reset must reach
  // them synchronously to the core clock. The TX PMA side's synchronized reset passes a
  // synchronizer into the core domain (txpma_run_core, low while the TX PMA side is in
  // reset), and the core-side request is that flag with the host and core inputs: a TX PMA
  // reset asserts the core side 2 core cycles after the TX PMA side, just after a core clock
  // edge, and releases it 2 core cycles after the TX PMA side has left reset (so the core
  // side never writes into the FIFO while its reader is held). Host and core resets still
  // assert it at once, as they do every core flop.
  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_txpma_run (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .d_i   (rst_txpma_n),
      .q_o   (txpma_run_core)
  );

  assign rst_pcstx_core_raw_n = rst_hc_raw_n & (txpma_run_core | dft_test_en_i);

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_pcstx_core (
      .clk_i    (clk_core_i),
      .rst_ni   (rst_pcstx_core_raw_n),
      .rst_no   (rst_pcstx_core_n),
      .test_en_i(dft_test_en_i)
  );

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_rxpcs_base (
      .clk_i    (clk_rxpcs),
      .rst_ni   (rst_pma_raw_n),
      .rst_no   (rst_rxpcs_base_n),
      .test_en_i(dft_test_en_i)
  );

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_rxpcs (
      .clk_i    (clk_rxpcs),
      .rst_ni   (rst_rxpcs_raw_n),
      .rst_no   (rst_rxpcs_n),
      .test_en_i(dft_test_en_i)
  );

  // The core side of the receive path (rate adapter read side, the register file's PCS
  // status crossing) feeds core logic that only the core reset clears (framer remote-fault
  // input, RX MAC aligner, interrupt causes), so an RX PMA or TX PMA reset or the loopback
  // hold must reach it synchronously to the core clock. It is released only after the RX
  // PCS side: the RX PCS clock is stopped while its multiplexer is in reset, so the RX PCS
  // flops may see their first reset clock edge late, and the core side must not sample
  // their pointers before. The RX PCS reset passes a synchronizer into the core domain
  // (rxpcs_run_core); the core-side request is that flag with the host and core inputs: it
  // asserts 2 core cycles after the RX PCS side, just after a core clock edge, and releases
  // 2 core cycles after the RX PCS side has left reset.
  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_rxpcs_run (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .d_i   (rst_rxpcs_n),
      .q_o   (rxpcs_run_core)
  );

  assign rst_rxra_core_raw_n = rst_hc_raw_n & (rxpcs_run_core | dft_test_en_i);

  vg_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_rxra_core (
      .clk_i    (clk_core_i),
      .rst_ni   (rst_rxra_core_raw_n),
      .rst_no   (rst_rxra_core_n),
      .test_en_i(dft_test_en_i)
  );

  // RX PCS clock: RX PMA clock (select 0) or, in near-end loopback, TX PMA clock (select 1).
  // Scan mode forces the RX PMA clock through.
  vg_clk_mux2 u_clk_mux_rxpcs (
      .clk0_i   (clk_rxpma_i),
      .clk1_i   (clk_txpma_i),
      .rst_ni   (rst_pma_raw_n),
      .sel_i    (lpbk_sel),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_rxpcs)
  );

  // RX PCS clock activity seen from the core domain: a stopped RX PMA clock (or an RX PCS
  // side held in reset) is reported by PCS_STATUS.RX_CLK_STOP and each change of it by the
  // RX_CLK_LOSS interrupt cause, instead of the receiver's last status staying frozen. The
  // monitor's core side runs on the core reset, so it keeps watching while the receive
  // path is in reset.
  wire rx_clk_stop;
  wire rx_clk_change;

  vg_pwr_clkmon #(
      .STOP_CYCLES(128)
  ) u_rx_clkmon (
      .clk_mon_i    (clk_rxpcs),
      .rst_mon_ni   (rst_rxpcs_n),
      .clk_core_i   (clk_core_i),
      .rst_core_ni  (rst_core_n),
      .sts_stopped_o(rx_clk_stop),
      .evt_change_o (rx_clk_change)
  );

  // ===================================================================================
  // Power and control: wires, and one clock gate per gated unit on the core clock
  // ===================================================================================
  `include "vg_pwr_pkg.vh"

  wire [PWR_NUM_UNITS-1:0] pwr_idle;  // sts_idle_o of each gated unit
  wire [PWR_NUM_UNITS-1:0] pwr_cg_en;  // clock-gate enables from vg_pwr_ctl
  wire [PWR_NUM_UNITS-1:0] sts_pwr_gated;
  wire                     cfg_pwr_gate_en;
  wire                     cfg_pwr_qsc_en;
  wire                     cfg_pwr_qsc_drain;
  wire [              5:0] cfg_pwr_idle_cycles;
  wire [PWR_NUM_UNITS-1:0] cfg_pwr_force_on;
  wire [             23:0] cfg_pwr_qsc_limit;
  wire                     sts_pwr_quiesced;
  wire                     sts_pwr_qsc_busy;
  wire [              1:0] sts_pwr_deny_reason;
  wire                     qsc_stop;
  wire                     qsc_hold;
  wire                     qsc_gate;
  wire                     sts_qsc_stopped;
  wire                     txq_host_busy;  // host domain
  wire                     evt_quiesce;
  wire                     evt_wake;
  wire                     evt_apb_timeout;
  // gated core clocks; the host-domain sides of the queue manager and the classifier stay
  // on clk_host_i, and each unit's buffer is clocked with its unit
  wire                     clk_txq;
  wire                     clk_txsel;
  wire                     clk_txmm;
  wire                     clk_txfr;
  wire                     clk_rxmac;
  wire                     clk_rxcb;

  // Quiesce: received frames kept in the RX buffer under the hold. The classifier counts
  // as busy while its copy of the hold differs from the sequencer's, so that it is
  // clocked to see the hold rise and, at the release, fall (its stored frames then go to
  // the host).
  wire                     rxcb_idle;
  wire                     rxcb_qsc_hold;

  vg_clk_gate u_cg_txq (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_TXQ]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_txq)
  );

  vg_clk_gate u_cg_txsel (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_TXSEL]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_txsel)
  );

  vg_clk_gate u_cg_txmm (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_TXMM]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_txmm)
  );

  vg_clk_gate u_cg_txfr (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_TXFR]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_txfr)
  );

  vg_clk_gate u_cg_rxmac (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_RXMAC]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_rxmac)
  );

  vg_clk_gate u_cg_rxcb (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_RXCB]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_rxcb)
  );

  // ===================================================================================
  // Interconnect
  // ===================================================================================
  // register file to the units (core domain unless noted)
  wire             cfg_tx_en;
  wire             cfg_rx_en;
  wire             cfg_fcs_strip;
  wire             cfg_pad_en;
  wire             cfg_promisc;
  wire             cfg_bcast_en;
  wire             cfg_deliver_bad;
  wire [     13:0] cfg_max_frame_len;
  wire [      4:0] cfg_ipg_bytes;
  wire             cfg_pcs_loopback;
  wire             cfg_test_pattern;
  wire [      7:0] cfg_ber_thresh;  // RX PCS domain
  wire [     19:0] cfg_ber_timer;  // RX PCS domain
  wire [   NC-1:0] cfg_preempt_map;
  wire             cfg_pmac_en;
  wire             cfg_preempt_en;
  wire             cfg_verify_en;
  wire [      1:0] cfg_add_frag;
  wire [     15:0] cfg_verify_time;
  wire [      2:0] cfg_default_class;
  wire [     23:0] cfg_pcp_map;
  wire [     15:0] cfg_rx_reasm_tmo;
  wire [    255:0] cfg_mcast_hash;
  wire [    767:0] cfg_ucast_addr;
  wire [     15:0] cfg_ucast_valid;
  // APB bridge to register file (core domain)
  wire             reg_req_valid;
  wire             reg_req_write;
  wire [     15:0] reg_req_addr;
  wire [     31:0] reg_req_wdata;
  wire [      3:0] reg_req_strb;
  wire             reg_rsp_valid;
  wire             reg_rsp_ready;
  wire [     31:0] reg_rsp_rdata;
  wire             reg_rsp_err;
  wire             irq_core;
  // TX queue manager <-> transmission selector
  wire [   NC-1:0] txq_q_nonempty;
  wire [NC*14-1:0] txq_q_head_len;
  wire             deq_e_valid;
  wire             deq_e_ready;
  wire [      2:0] deq_e_class;
  wire             deq_p_valid;
  wire             deq_p_ready;
  wire [      2:0] deq_p_class;
  // TX queue manager -> MAC merge, express (e) and preemptable (p) streams
  wire             tx_e_valid;
  wire             tx_e_ready;
  wire [     63:0] tx_e_data;
  wire [      3:0] tx_e_bytes;
  wire             tx_e_sof;
  wire             tx_e_eof;
  wire [      2:0] tx_e_cls;
  wire             tx_e_tsreq;
  wire [      7:0] tx_e_tsid;
  wire [     13:0] tx_e_len;
  wire             tx_e_err;
  wire             tx_p_valid;
  wire             tx_p_ready;
  wire [     63:0] tx_p_data;
  wire [      3:0] tx_p_bytes;
  wire             tx_p_sof;
  wire             tx_p_eof;
  wire [      2:0] tx_p_cls;
  wire             tx_p_tsreq;
  wire [      7:0] tx_p_tsid;
  wire [     13:0] tx_p_len;
  wire             tx_p_err;
  // MAC merge -> framer
  wire             mac_valid;
  wire             mac_ready;
  wire [     63:0] mac_data;
  wire [      3:0] mac_bytes;
  wire             mac_sof;
  wire             mac_eof;
  wire [      2:0] mac_cls;
  wire             mac_tsreq;
  wire [      7:0] mac_tsid;
  wire [     13:0] mac_len;
  wire             mac_err;
  wire [      2:0] mac_kind;
  wire [      1:0] mac_smd_idx;
  wire [      1:0] mac_frag_cnt;
  wire             mac_final;
  // framer -> PCS transmit (XGMII)
  wire [     63:0] xgmii_txd;
  wire [      7:0] xgmii_txc;
  // PCS transmit -> PMA and loopback (TX PMA domain)
  wire [     63:0] tx_pma_data;
  // loopback select -> PCS receive (RX PCS domain)
  wire [     63:0] rxpcs_pma_data;
  wire             rxpcs_signal_ok;
  // PCS receive -> rate adapter (RX PCS domain)
  wire [     63:0] pcs_rxd;
  wire [      7:0] pcs_rxc;
  wire             pcs_rx_valid;
  // rate adapter -> RX MAC (core domain)
  wire [     63:0] xgmii_rxd;
  wire [      7:0] xgmii_rxc;
  // reconciliation sublayer -> framer
  wire             rs_tx_rf;
  wire             rs_tx_idle;
  // RX MAC -> classifier and buffer
  wire             rx_valid;
  wire [     63:0] rx_data;
  wire [      3:0] rx_bytes;
  wire             rx_sof;
  wire             rx_eof;
  wire [     13:0] rx_len;
  wire [      8:0] rx_stat;
  // status, counters and events to the register file
  wire [     15:0] txq_free_cells;
  wire [NC*16-1:0] txq_q_frames;
  wire             txq_evt_drop;
  wire [      2:0] mm_sts_verify;
  wire [      5:0] pcstx_gbx_phase;
  wire [      4:0] pcstx_fifo_level;
  wire             pcstx_evt_fifo_err;
  wire             pcsrx_block_lock;  // RX PCS domain, to the end of this group
  wire             pcsrx_hi_ber;
  wire [      6:0] pcsrx_slip;
  wire [     31:0] pcsrx_cnt_err_blocks;
  wire [     31:0] pcsrx_cnt_bad_sh;
  wire [     31:0] pcsrx_cnt_lock_loss;
  wire [     31:0] pcsrx_cnt_hi_ber;
  wire [      1:0] rxra_link_fault;
  wire [      5:0] rxra_fifo_level;
  wire             rxra_col_shift;
  wire             rxra_evt_fault_change;
  wire             rxra_evt_fifo_err;
  wire [     31:0] rxmac_cnt_ok;
  wire [     31:0] rxmac_cnt_fcs_err;
  wire [     31:0] rxmac_cnt_runt;
  wire [     31:0] rxmac_cnt_oversize;
  wire [     31:0] rxmac_cnt_phy_err;
  wire [NC*20-1:0] rxcb_q_bytes;
  wire             rxcb_evt_drop;
  // loopback hold state (a status for the checker and the debugger, not a register)
  wire             unused_lpbk_switching;

  // ===================================================================================
  // Transmit path
  // ===================================================================================
  // Statistics unit: register window, commands and status between the register file and
  // the unit, and the frame records and events of the units (architecture, "Statistics
  // unit vg_stat_top"); declared here because the units above u_regs drive them; the unit is
  // instantiated after u_regs.
  wire             stat_req;
  wire [      7:0] stat_idx;
  wire             stat_snap;
  wire             stat_ack;
  wire [     63:0] stat_rdata;
  wire [      3:0] cfg_stat_cor;
  wire             stat_cmd_snapshot;
  wire             stat_cmd_clear;
  wire             sts_stat_snap_busy;
  wire             sts_stat_clear_busy;
  wire [     31:0] stat_pcs_err_blocks;
  wire [     31:0] stat_pcs_bad_sh;
  wire [     31:0] stat_pcs_lock_loss;
  wire [     31:0] stat_pcs_hi_ber;
  wire             sts_stat_idle;
  wire             clk_stat;  // gated core clock of the statistics unit
  // the rate adapter's idle-column events, delayed two cycles by the clock-gate controller
  // for the gated statistics unit
  wire [      1:0] ra_idle_ins_d2;
  wire [      1:0] ra_idle_del_d2;
  wire             stat_evt_snap;
  wire             stat_len_chk_drop;
  wire             stat_tx_valid;
  wire [     13:0] stat_tx_len;
  wire [      2:0] stat_tx_cls;
  wire [      6:0] stat_tx_flags;
  wire             stat_rx_valid;
  wire [     13:0] stat_rx_len;
  wire [     14:0] stat_rx_flags;
  wire             stat_rxq_valid;
  wire [      2:0] stat_rxq_cls;
  wire [     13:0] stat_rxq_len;
  wire [      1:0] stat_rxq_reason;
  wire             stat_txq_valid;
  wire [      2:0] stat_txq_cls;
  wire [      2:0] stat_txq_reason;
  wire [      1:0] evt_mm_assy_err;
  wire [      1:0] evt_mm_smd_err;
  wire             evt_mm_assy_ok;
  wire             evt_mm_frag_rx;
  // RX reassembly closed by its time-out or the quiesce accept (statistics port event)
  wire             rxmac_evt_reasm_tmo;
  // quiesce accept: close an open RX reassembly (the quiesce sequencer drives it)
  wire             qsc_reasm_close;
  wire             evt_mm_frag_tx;
  wire             evt_mm_hold;
  wire [      1:0] evt_ra_idle_ins;
  wire [      1:0] evt_ra_idle_del;

  // Queue manager configuration from the register file (u_regs), declared here because the
  // queue manager comes first in this file.
  wire [   NC-1:0] cfg_txq_ct_en;
  wire [      3:0] cfg_txq_ct_start;
  wire [   NC-1:0] cfg_txq_admit_drop;
  wire [NC*16-1:0] cfg_txq_quota;
  wire [NC*16-1:0] cfg_txq_reserve;
  wire [NC*14-1:0] cfg_txq_max_sdu;
  // Queue manager status, counters and events to the register file.
  wire [   NC-1:0] sts_txq_class_room;
  wire [NC*16-1:0] sts_txq_q_cells;
  wire             evt_txq_ct_err;
  // a requesting frame discarded by the queue manager, to an error completion
  // (VG_TS_ERR_DISCARD) through the error-completion queue in front of the time-stamp unit
  wire             txq_evt_ts_disc;
  wire [      7:0] txq_ts_disc_tsid;
  wire [      2:0] txq_ts_disc_cls;
  wire             tsu_ts_disc_ready;

  vg_txq_top #(
      .HOST_DATA_W(HOST_DATA_W),
      .NUM_CLASSES(NUM_CLASSES),
      .BUF_BYTES  (TX_BUF_BYTES),
      .CELL_BYTES (CELL_BYTES)
  ) u_txq (
      .clk_host_i             (clk_host_i),
      .rst_host_ni            (rst_host_n),
      .clk_core_i             (clk_txq),
      .rst_core_ni            (rst_core_n),
      .s_axis_tdata_i         (s_axis_tx_tdata_i),
      .s_axis_tkeep_i         (s_axis_tx_tkeep_i),
      .s_axis_tvalid_i        (s_axis_tx_tvalid_i),
      .s_axis_tready_o        (s_axis_tx_tready_o),
      .s_axis_tlast_i         (s_axis_tx_tlast_i),
      .s_axis_tdest_i         (s_axis_tx_tdest_i),
      .s_axis_tuser_i         (s_axis_tx_tuser_i),
      .s_axis_tx_class_ready_o(s_axis_tx_class_ready_o),
      .cfg_max_frame_len_i    (cfg_max_frame_len),
      .cfg_preempt_map_i      (cfg_preempt_map),
      .cfg_ct_en_i            (cfg_txq_ct_en),
      .cfg_ct_start_i         (cfg_txq_ct_start),
      .cfg_max_sdu_i          (cfg_txq_max_sdu),
      .cfg_q_quota_i          (cfg_txq_quota),
      .cfg_q_reserve_i        (cfg_txq_reserve),
      .cfg_admit_drop_i       (cfg_txq_admit_drop),
      .q_nonempty_o           (txq_q_nonempty),
      .q_head_len_o           (txq_q_head_len),
      .deq_e_valid_i          (deq_e_valid),
      .deq_e_ready_o          (deq_e_ready),
      .deq_e_class_i          (deq_e_class),
      .deq_p_valid_i          (deq_p_valid),
      .deq_p_ready_o          (deq_p_ready),
      .deq_p_class_i          (deq_p_class),
      .tx_e_valid_o           (tx_e_valid),
      .tx_e_ready_i           (tx_e_ready),
      .tx_e_data_o            (tx_e_data),
      .tx_e_bytes_o           (tx_e_bytes),
      .tx_e_sof_o             (tx_e_sof),
      .tx_e_eof_o             (tx_e_eof),
      .tx_e_cls_o             (tx_e_cls),
      .tx_e_tsreq_o           (tx_e_tsreq),
      .tx_e_tsid_o            (tx_e_tsid),
      .tx_e_len_o             (tx_e_len),
      .tx_e_err_o             (tx_e_err),
      .tx_p_valid_o           (tx_p_valid),
      .tx_p_ready_i           (tx_p_ready),
      .tx_p_data_o            (tx_p_data),
      .tx_p_bytes_o           (tx_p_bytes),
      .tx_p_sof_o             (tx_p_sof),
      .tx_p_eof_o             (tx_p_eof),
      .tx_p_cls_o             (tx_p_cls),
      .tx_p_tsreq_o           (tx_p_tsreq),
      .tx_p_tsid_o            (tx_p_tsid),
      .tx_p_len_o             (tx_p_len),
      .tx_p_err_o             (tx_p_err),
      .sts_free_cells_o       (txq_free_cells),
      .sts_q_frames_o         (txq_q_frames),
      .sts_q_cells_o          (sts_txq_q_cells),
      .sts_class_room_o       (sts_txq_class_room),
      .evt_drop_o             (txq_evt_drop),
      .evt_ct_err_o           (evt_txq_ct_err),
      .evt_ts_disc_o          (txq_evt_ts_disc),
      .ts_disc_tsid_o         (txq_ts_disc_tsid),
      .ts_disc_cls_o          (txq_ts_disc_cls),
      .ts_disc_ready_i        (tsu_ts_disc_ready),
      .qsc_stop_i             (qsc_stop),
      .qsc_hold_i             (qsc_hold),
      .sts_qsc_stopped_o      (sts_qsc_stopped),
      .sts_idle_o             (pwr_idle[PWR_U_TXQ]),
      .sts_host_busy_o        (txq_host_busy),
      .stat_txq_valid_o       (stat_txq_valid),
      .stat_txq_cls_o         (stat_txq_cls),
      .stat_txq_reason_o      (stat_txq_reason)
  );

  // Transmission selector: scheduled traffic and shaper registers (driven by u_regs), list
  // window, and the hold request of Set-And-Hold-MAC.
  wire                      cfg_tas_en;
  wire                      cfg_tas_line_25g;
  // line rate of RATE_CTRL (the merge's holdAdvance and releaseAdvance)
  wire                      cfg_rate_25g;
  wire                      cfg_tas_change;
  wire [              47:0] cfg_tas_base_sec;
  wire [              29:0] cfg_tas_base_ns;
  wire [              29:0] cfg_tas_cycle;
  wire [              29:0] cfg_tas_ext;
  wire [               8:0] cfg_tas_len;
  wire                      sts_tas_pending;
  wire                      sts_tas_oper_en;
  wire                      sts_tas_hold;
  wire [            NC-1:0] sts_tas_gates;
  wire [               8:0] sts_tas_oper_len;
  wire [              47:0] sts_tas_change_sec;
  wire [              29:0] sts_tas_change_ns;
  wire [              31:0] cnt_tas_change_err;
  wire [              31:0] cnt_tas_overrun;
  wire                      evt_gcl_switch;
  wire                      evt_tas_overrun;
  // schedule re-anchored after a PTP step: for the statistics unit's port event TAS_RESTEP
  // (stat_pevt_i bit 2), connected when that input exists; not read yet
  wire                      txsel_tas_restep;
  // MAC merge to selector: the preemptable frame's yield, preemption state, hold and
  // release advance (the merge is instantiated after the selector)
  wire                      txmm_pre_busy;
  wire [              13:0] txmm_pre_yield;
  wire                      txmm_preempt_active;
  wire [               7:0] txmm_hold_adv_cyc;
  wire [               7:0] txmm_rel_adv_cyc;
  // transmission overrun records per class for the statistics unit's class bank
  // (VG_STAT_CLS_TX_OVERRUN_BASE + c), connected when that input exists; not read yet
  wire                      txsel_ovr_valid;
  wire [               2:0] txsel_ovr_class;
  // MAC merge to selector: preemption active is the merge's status; a preemptable frame on
  // the line, its yield and the advances are not exported by the merge yet (tied: no yield
  // model, no advance; the integrator connects mm_pre_busy_o, mm_pre_yield_octets_o,
  // mm_hold_adv_cycles_o and mm_rel_adv_cycles_o)
  wire                      sts_mm_tx_active;
  wire                      gcl_req;
  wire                      gcl_write;
  wire                      gcl_oper;
  wire [               7:0] gcl_idx;
  wire                      gcl_word;
  wire [              31:0] gcl_wdata;
  wire [               3:0] gcl_wstrb;
  wire                      gcl_ack;
  wire [              31:0] gcl_rdata;
  wire [NUM_SHAPERS*32-1:0] cfg_cbs_idle;
  wire [NUM_SHAPERS*32-1:0] cfg_cbs_hi;
  wire [NUM_SHAPERS*32-1:0] cfg_cbs_lo;
  wire [   NUM_SHAPERS-1:0] cfg_cbs_en;
  wire [ NUM_SHAPERS*3-1:0] cfg_cbs_class;

  // Gating with a running schedule: the selector's idle between two gate control entries
  // and its wake time to the schedule wake (u_pwr_schwake), which passes the PTP time step
  // on to the selector (held for it while its clock is stopped)
  wire                      txsel_sched_idle;
  wire [              47:0] txsel_wake_sec;
  wire [              29:0] txsel_wake_ns;
  wire                      sched_ptp_step;
  wire                      sched_sleep;
  // Register accesses wake only the gated units they need (u_regs decode)
  wire                      reg_wake_req;
  wire [ PWR_NUM_UNITS-1:0] reg_wake_units;

  // PTP time for the selector: the time-stamp unit's wires are declared further down
  wire [              47:0] txsel_ptp_sec;
  wire [              29:0] txsel_ptp_ns;
  wire                      txsel_ptp_step;
  // beats the framer takes: the selector counts a gate closing on a frame (overrun)
  wire                      txsel_line_beat = mac_valid & mac_ready;

  // Flow control (802.3x PAUSE, 802.1Qbb PFC): the RX MAC's decode pauses selector classes;
  // the merge's generator sends PAUSE/PFC on the RX classifier's queue occupancy (declared
  // here, driven by u_rxcb) and tells the selector's guard band that a frame waits.
  wire [         NC*16-1:0] sts_rx_q_cells;
  wire [               7:0] rxmac_fc_pause;  // eight classes; those from NUM_CLASSES on are unused
  wire [            NC-1:0] fc_pause;
  wire                      fc_pending;
  wire [               7:0] sts_fc_paused;
  wire [            NC-1:0] sts_fc_xoff;
  wire                      fc_evt_pause;
  wire                      rx_drop;
  wire                      stat_rx_ctrl;
  wire                      stat_rx_pause;
  wire                      stat_rx_unsup;
  wire                      cfg_len_chk_drop;
  wire [              47:0] cfg_mac_addr;
  wire                      cfg_fc_rx_pause_en;
  wire [               7:0] cfg_fc_rx_pfc_en;
  wire [              23:0] cfg_fc_prio_class;
  wire                      cfg_fc_ctrl_deliver;
  wire                      cfg_fc_tx_en;
  wire                      cfg_fc_tx_mode;
  wire [             127:0] cfg_fc_quanta;
  wire [              15:0] cfg_fc_refresh;
  wire [         NC*16-1:0] cfg_fc_xoff_cells;
  wire [         NC*16-1:0] cfg_fc_xon_cells;
  wire                      fc_sw_req;
  wire [               7:0] cfg_fc_sw_vector;
  // The statistics flags of the decode go to the statistics unit's RX frame record.
  wire                      unused_fc_stat = &{1'b0, stat_rx_ctrl, stat_rx_pause, stat_rx_unsup};

  assign fc_pause = rxmac_fc_pause[NC-1:0];
  // a paused class holds queued frames: the quiesce sequencer's deny reason 2 when draining
  wire qsc_paused = |(fc_pause & txq_q_nonempty);

  // the decode's bits from NUM_CLASSES on are not used (no such class)
  generate
    if (NC < 8) begin : g_fc_pause_unused
      wire unused_fc_pause = &{1'b0, rxmac_fc_pause[7:NC]};
    end
  endgenerate

  vg_txsel_top #(
      .NUM_CLASSES(NUM_CLASSES),
      .GCL_DEPTH  (GCL_DEPTH),
      .NUM_SHAPERS(NUM_SHAPERS)
  ) u_txsel (
      .clk_core_i           (clk_txsel),
      .rst_core_ni          (rst_core_n),
      .q_nonempty_i         (txq_q_nonempty),
      .q_head_len_i         (txq_q_head_len),
      .cfg_tx_en_i          (cfg_tx_en),
      .cfg_preempt_map_i    (cfg_preempt_map),
      .cfg_ipg_bytes_i      (cfg_ipg_bytes),
      .cfg_line_25g_i       (cfg_tas_line_25g),
      // PTP time from the time-stamp unit (assigned below u_tsu's wires)
      .ptp_sec_i            (txsel_ptp_sec),
      .ptp_ns_i             (txsel_ptp_ns),
      .ptp_step_i           (txsel_ptp_step),
      // pause from the RX MAC's MAC control decode; a waiting PAUSE/PFC frame
      .pause_i              (fc_pause),
      .fc_pending_i         (fc_pending),
      // MAC merge: see the wires above
      .mm_pre_busy_i        (txmm_pre_busy),
      .mm_pre_yield_octets_i(txmm_pre_yield),
      .mm_preempt_active_i  (txmm_preempt_active),
      .mm_hold_adv_cycles_i (txmm_hold_adv_cyc),
      .mm_rel_adv_cycles_i  (txmm_rel_adv_cyc),
      .cfg_tas_en_i         (cfg_tas_en),
      .cfg_tas_change_i     (cfg_tas_change),
      .cfg_tas_base_sec_i   (cfg_tas_base_sec),
      .cfg_tas_base_ns_i    (cfg_tas_base_ns),
      .cfg_tas_cycle_i      (cfg_tas_cycle),
      .cfg_tas_ext_i        (cfg_tas_ext),
      .cfg_tas_len_i        (cfg_tas_len),
      .sts_tas_pending_o    (sts_tas_pending),
      .sts_tas_oper_en_o    (sts_tas_oper_en),
      .sts_tas_gates_o      (sts_tas_gates),
      .sts_tas_oper_len_o   (sts_tas_oper_len),
      .sts_tas_change_sec_o (sts_tas_change_sec),
      .sts_tas_change_ns_o  (sts_tas_change_ns),
      .cnt_tas_change_err_o (cnt_tas_change_err),
      .cnt_tas_overrun_o    (cnt_tas_overrun),
      .evt_gcl_switch_o     (evt_gcl_switch),
      .evt_tas_overrun_o    (evt_tas_overrun),
      .evt_tas_restep_o     (txsel_tas_restep),
      .stat_ovr_valid_o     (txsel_ovr_valid),
      .stat_ovr_class_o     (txsel_ovr_class),
      .gcl_req_i            (gcl_req),
      .gcl_write_i          (gcl_write),
      .gcl_oper_i           (gcl_oper),
      .gcl_idx_i            (gcl_idx),
      .gcl_word_i           (gcl_word),
      .gcl_wdata_i          (gcl_wdata),
      .gcl_wstrb_i          (gcl_wstrb),
      .gcl_ack_o            (gcl_ack),
      .gcl_rdata_o          (gcl_rdata),
      .cfg_cbs_idle_i       (cfg_cbs_idle),
      .cfg_cbs_hi_i         (cfg_cbs_hi),
      .cfg_cbs_lo_i         (cfg_cbs_lo),
      .cfg_cbs_en_i         (cfg_cbs_en),
      .cfg_cbs_class_i      (cfg_cbs_class),
      .line_beat_i          (txsel_line_beat),
      .line_sof_i           (mac_sof),
      .line_eof_i           (mac_eof),
      .line_cls_i           (mac_cls),
      .line_kind_i          (mac_kind),
      .hold_o               (sts_tas_hold),
      .deq_e_valid_o        (deq_e_valid),
      .deq_e_ready_i        (deq_e_ready),
      .deq_e_class_o        (deq_e_class),
      .deq_p_valid_o        (deq_p_valid),
      .deq_p_ready_i        (deq_p_ready),
      .deq_p_class_o        (deq_p_class),
      .sts_idle_o           (pwr_idle[PWR_U_TXSEL]),
      .sts_sched_idle_o     (txsel_sched_idle),
      .sts_wake_sec_o       (txsel_wake_sec),
      .sts_wake_ns_o        (txsel_wake_ns)
  );

  // selector outputs for the statistics unit, not read yet (see their wires)

  // MAC merge: register file wires of the merge (declared here, before their first use),
  // and the verify/respond events of the RX MAC
  wire        cfg_mm_hold;
  wire [19:0] cfg_mm_ms_cycles;
  wire        evt_mm_verify;
  wire        txmm_rx_verify;
  wire        txmm_rx_respond;
  // link status for the merge's verification: no local or remote fault at the
  // reconciliation sublayer (the framer's rs_tx_* inputs); the restart event, the selector
  // outputs and holdAdvance/releaseAdvance in cycles are not connected yet (statistics
  // port event and guard band)
  wire        txmm_link_ok = ~(rs_tx_rf | rs_tx_idle);
  wire        txmm_evt_verify_restart;
  wire [15:0] sts_mm_hold_adv_ns;
  wire [15:0] sts_mm_rel_adv_ns;

  vg_txmm_top #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_txmm (
      .clk_core_i             (clk_txmm),
      .rst_core_ni            (rst_core_n),
      .tx_e_valid_i           (tx_e_valid),
      .tx_e_ready_o           (tx_e_ready),
      .tx_e_data_i            (tx_e_data),
      .tx_e_bytes_i           (tx_e_bytes),
      .tx_e_sof_i             (tx_e_sof),
      .tx_e_eof_i             (tx_e_eof),
      .tx_e_cls_i             (tx_e_cls),
      .tx_e_tsreq_i           (tx_e_tsreq),
      .tx_e_tsid_i            (tx_e_tsid),
      .tx_e_len_i             (tx_e_len),
      .tx_e_err_i             (tx_e_err),
      .tx_p_valid_i           (tx_p_valid),
      .tx_p_ready_o           (tx_p_ready),
      .tx_p_data_i            (tx_p_data),
      .tx_p_bytes_i           (tx_p_bytes),
      .tx_p_sof_i             (tx_p_sof),
      .tx_p_eof_i             (tx_p_eof),
      .tx_p_cls_i             (tx_p_cls),
      .tx_p_tsreq_i           (tx_p_tsreq),
      .tx_p_tsid_i            (tx_p_tsid),
      .tx_p_len_i             (tx_p_len),
      .tx_p_err_i             (tx_p_err),
      .mac_valid_o            (mac_valid),
      .mac_ready_i            (mac_ready),
      .mac_data_o             (mac_data),
      .mac_bytes_o            (mac_bytes),
      .mac_sof_o              (mac_sof),
      .mac_eof_o              (mac_eof),
      .mac_cls_o              (mac_cls),
      .mac_tsreq_o            (mac_tsreq),
      .mac_tsid_o             (mac_tsid),
      .mac_len_o              (mac_len),
      .mac_err_o              (mac_err),
      .mac_kind_o             (mac_kind),
      .mac_smd_idx_o          (mac_smd_idx),
      .mac_frag_cnt_o         (mac_frag_cnt),
      .mac_final_o            (mac_final),
      .cfg_pmac_en_i          (cfg_pmac_en),
      .cfg_preempt_en_i       (cfg_preempt_en),
      .cfg_verify_en_i        (cfg_verify_en),
      .cfg_add_frag_i         (cfg_add_frag),
      .cfg_verify_time_i      (cfg_verify_time),
      .cfg_ms_cycles_i        (cfg_mm_ms_cycles),
      .cfg_rate_25g_i         (cfg_rate_25g),
      .link_ok_i              (txmm_link_ok),
      .hold_req_i             (cfg_mm_hold | sts_tas_hold),
      .rx_verify_i            (txmm_rx_verify),
      .rx_respond_i           (txmm_rx_respond),
      .fc_pause_i             (fc_pause),
      .cfg_tx_en_i            (cfg_tx_en),
      .sts_verify_o           (mm_sts_verify),
      .sts_tx_active_o        (sts_mm_tx_active),
      .evt_verify_done_o      (evt_mm_verify),
      .evt_mm_verify_restart_o(txmm_evt_verify_restart),
      .mm_pre_busy_o          (txmm_pre_busy),
      .mm_pre_yield_octets_o  (txmm_pre_yield),
      .mm_preempt_active_o    (txmm_preempt_active),
      .mm_hold_adv_cycles_o   (txmm_hold_adv_cyc),
      .mm_rel_adv_cycles_o    (txmm_rel_adv_cyc),
      .sts_mm_hold_adv_ns_o   (sts_mm_hold_adv_ns),
      .sts_mm_rel_adv_ns_o    (sts_mm_rel_adv_ns),
      .evt_mm_frag_tx_o       (evt_mm_frag_tx),
      .evt_mm_hold_o          (evt_mm_hold),
      .sts_idle_o             (pwr_idle[PWR_U_TXMM]),
      // flow control
      .cfg_fc_tx_en_i         (cfg_fc_tx_en),
      .cfg_fc_tx_mode_i       (cfg_fc_tx_mode),
      .cfg_fc_quanta_i        (cfg_fc_quanta),
      .cfg_fc_refresh_i       (cfg_fc_refresh),
      .cfg_fc_xoff_cells_i    (cfg_fc_xoff_cells),
      .cfg_fc_xon_cells_i     (cfg_fc_xon_cells),
      .cfg_pcp_map_i          (cfg_pcp_map),
      .cfg_mac_addr_i         (cfg_mac_addr),
      .fc_sw_req_i            (fc_sw_req),
      .cfg_fc_sw_vector_i     (cfg_fc_sw_vector),
      .sts_rx_q_cells_i       (sts_rx_q_cells),
      .fc_pending_o           (fc_pending),
      .sts_fc_xoff_o          (sts_fc_xoff)
  );

  // framer start-of-frame event, for the time-stamp unit (not connected yet)
  wire        txfr_evt_sfd;
  wire [ 2:0] txfr_sfd_lane;
  wire        txfr_sfd_tsreq;
  wire [ 7:0] txfr_sfd_tsid;
  wire [ 2:0] txfr_sfd_cls;
  wire [ 2:0] txfr_sfd_kind;

  // One-step Sync: the framer's early start-of-frame event and the fraction of the egress
  // time (the time returns 3 cycles after the event, with the frame's beat 2 in the framer)
  wire        txfr_evt_sof;
  wire        txfr_sof_off4;
  wire [15:0] tsu_tx_time_frac;

  // Time stamping: one-step Sync, the egress time of every start-of-frame event to the framer
  wire        cfg_ptp_onestep_en;
  wire        tsu_tx_time_valid;
  wire [47:0] tsu_tx_time_sec;
  wire [29:0] tsu_tx_time_ns;
  // and a requesting frame dropped on a link fault, to an error completion (VG_TS_ERR_FAULT)
  localparam [2:0] TS_ERR_FAULT = 3'd3;
  localparam [2:0] TS_ERR_DISCARD = 3'd1;
  wire       txfr_evt_ts_drop;
  wire [7:0] txfr_ts_drop_tsid;
  wire [2:0] txfr_ts_drop_cls;
  // both merged, in event order, into the time-stamp unit's error event
  wire       tsu_evt_ts_err;
  wire [2:0] tsu_ts_err_code;
  wire [7:0] tsu_ts_err_tsid;
  wire [2:0] tsu_ts_err_cls;
  wire       unused_ts_errq_empty;
  // Time stamping, completions held to the frame end: the framer's end of every frame or
  // mPacket on the line (or of a continuation lost on a link fault), to the time-stamp
  // unit and, as a taken slot, to the error-completion queue
  wire       txfr_evt_tx_end;
  wire       txfr_tx_end_psel;
  wire       txfr_tx_end_final;
  wire       txfr_tx_end_err;
  wire       txfr_tx_end_lost;

  vg_txfr_top u_txfr (
      .clk_core_i      (clk_txfr),
      .rst_core_ni     (rst_core_n),
      .mac_valid_i     (mac_valid),
      .mac_ready_o     (mac_ready),
      .mac_data_i      (mac_data),
      .mac_bytes_i     (mac_bytes),
      .mac_sof_i       (mac_sof),
      .mac_eof_i       (mac_eof),
      .mac_cls_i       (mac_cls),
      .mac_tsreq_i     (mac_tsreq),
      .mac_tsid_i      (mac_tsid),
      .mac_len_i       (mac_len),
      .mac_err_i       (mac_err),
      .mac_kind_i      (mac_kind),
      .mac_smd_idx_i   (mac_smd_idx),
      .mac_frag_cnt_i  (mac_frag_cnt),
      .mac_final_i     (mac_final),
      .xgmii_txd_o     (xgmii_txd),
      .xgmii_txc_o     (xgmii_txc),
      .cfg_pad_en_i    (cfg_pad_en),
      .cfg_ipg_bytes_i (cfg_ipg_bytes),
      .cfg_onestep_en_i(cfg_ptp_onestep_en),
      .tx_time_valid_i (tsu_tx_time_valid),
      .tx_time_sec_i   (tsu_tx_time_sec),
      .tx_time_ns_i    (tsu_tx_time_ns),
      .tx_time_frac_i  (tsu_tx_time_frac),
      .rs_tx_rf_i      (rs_tx_rf),
      .rs_tx_idle_i    (rs_tx_idle),
      .evt_sfd_o       (txfr_evt_sfd),
      .sfd_lane_o      (txfr_sfd_lane),
      .sfd_tsreq_o     (txfr_sfd_tsreq),
      .sfd_tsid_o      (txfr_sfd_tsid),
      .sfd_cls_o       (txfr_sfd_cls),
      .sfd_kind_o      (txfr_sfd_kind),
      .evt_sof_o       (txfr_evt_sof),
      .sof_off4_o      (txfr_sof_off4),
      .sts_idle_o      (pwr_idle[PWR_U_TXFR]),
      .evt_ts_drop_o   (txfr_evt_ts_drop),
      .ts_drop_tsid_o  (txfr_ts_drop_tsid),
      .ts_drop_cls_o   (txfr_ts_drop_cls),
      .evt_tx_end_o    (txfr_evt_tx_end),
      .tx_end_psel_o   (txfr_tx_end_psel),
      .tx_end_final_o  (txfr_tx_end_final),
      .tx_end_err_o    (txfr_tx_end_err),
      .tx_end_lost_o   (txfr_tx_end_lost),
      .stat_tx_valid_o (stat_tx_valid),
      .stat_tx_len_o   (stat_tx_len),
      .stat_tx_cls_o   (stat_tx_cls),
      .stat_tx_flags_o (stat_tx_flags)
  );

  // Time stamping: the egress delay measured by the PCS transmitter, to the time-stamp unit
  wire [11:0] pcstx_tx_delay;
  wire        pcstx_tx_delay_valid;

  vg_pcs_tx_top u_pcs_tx (
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_pcstx_core_n),
      .clk_txpma_i         (clk_txpma_i),
      .rst_txpma_ni        (rst_txpma_n),
      .xgmii_txd_i         (xgmii_txd),
      .xgmii_txc_i         (xgmii_txc),
      .cfg_test_pattern_i  (cfg_test_pattern),
      .tx_pma_data_o       (tx_pma_data),
      .sts_gbx_phase_o     (pcstx_gbx_phase),
      .sts_fifo_level_o    (pcstx_fifo_level),
      .evt_fifo_err_o      (pcstx_evt_fifo_err),
      .sts_tx_delay_o      (pcstx_tx_delay),
      .sts_tx_delay_valid_o(pcstx_tx_delay_valid)
  );

  assign tx_pma_data_o = tx_pma_data;

  // ===================================================================================
  // Receive path
  // ===================================================================================
  // Time stamping: block time tags from the PCS receiver through the rate adapter to the
  // RX MAC, its start events to the time-stamp unit and the times back (RX timestamps)
  wire [ 5:0] ptp_cyc_gray;
  wire        cfg_ptp_rx_en;
  wire [15:0] cfg_ptp_ingress_lat;
  wire [31:0] cfg_ptp_pps_offset;
  wire [11:0] pcsrx_rx_tag;
  wire [12:0] rxra_rx_tag;
  wire [31:0] rxmac_rx_ts_sec;
  wire [29:0] rxmac_rx_ts_ns;
  wire        rxmac_evt_rx_sfd;
  wire        rxmac_rx_sfd_ctx;
  wire [12:0] rxmac_rx_sfd_tag;
  wire        tsu_rx_ts_valid;
  wire        tsu_rx_ts_ctx;
  wire [47:0] tsu_rx_ts_sec;
  wire [29:0] tsu_rx_ts_ns;
  wire [15:0] unused_rx_ts_sec_hi = tsu_rx_ts_sec[47:32];
  vg_pwr_lpbk u_lpbk (
      .clk_core_i       (clk_core_i),
      .rst_core_ni      (rst_core_n),
      .cfg_loopback_i   (cfg_pcs_loopback),
      .lpbk_sel_o       (lpbk_sel),
      .sts_switching_o  (unused_lpbk_switching),
      .rst_hold_no      (rst_hold_raw_n),
      .clk_rxpcs_i      (clk_rxpcs),
      .rst_rxpcs_base_ni(rst_rxpcs_base_n),
      .tx_pma_data_i    (tx_pma_data),
      .rx_pma_data_i    (rx_pma_data_i),
      .rx_signal_ok_i   (rx_pma_signal_ok_i),
      .rxpcs_data_o     (rxpcs_pma_data),
      .rxpcs_signal_ok_o(rxpcs_signal_ok)
  );

  vg_pcs_rx_top u_pcs_rx (
      .clk_rxpcs_i     (clk_rxpcs),
      .rst_rxpcs_ni    (rst_rxpcs_n),
      .rx_pma_data_i   (rxpcs_pma_data),
      .rx_signal_ok_i  (rxpcs_signal_ok),
      .cfg_ber_thresh_i(cfg_ber_thresh),
      .cfg_ber_timer_i (cfg_ber_timer),
      .xgmii_rxd_o     (pcs_rxd),
      .xgmii_rxc_o     (pcs_rxc),
      .xgmii_rx_valid_o(pcs_rx_valid),
      .xgmii_rx_tag_o  (pcsrx_rx_tag),
      .ptp_cyc_gray_i  (ptp_cyc_gray),
      .sts_block_lock_o(pcsrx_block_lock),
      .sts_hi_ber_o    (pcsrx_hi_ber),
      .sts_slip_o      (pcsrx_slip),
      .cnt_err_blocks_o(pcsrx_cnt_err_blocks),
      .cnt_bad_sh_o    (pcsrx_cnt_bad_sh),
      .cnt_lock_loss_o (pcsrx_cnt_lock_loss),
      .cnt_hi_ber_o    (pcsrx_cnt_hi_ber)
  );

  vg_rxra_top u_rxra (
      .clk_rxpcs_i       (clk_rxpcs),
      .rst_rxpcs_ni      (rst_rxpcs_n),
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_rxra_core_n),
      .xgmii_rxd_i       (pcs_rxd),
      .xgmii_rxc_i       (pcs_rxc),
      .xgmii_rx_valid_i  (pcs_rx_valid),
      .xgmii_rx_tag_i    (pcsrx_rx_tag),
      .xgmii_rx_tag_o    (rxra_rx_tag),
      .xgmii_rxd_o       (xgmii_rxd),
      .xgmii_rxc_o       (xgmii_rxc),
      .rs_tx_rf_o        (rs_tx_rf),
      .rs_tx_idle_o      (rs_tx_idle),
      .sts_link_fault_o  (rxra_link_fault),
      .sts_fifo_level_o  (rxra_fifo_level),
      .sts_col_shift_o   (rxra_col_shift),
      .evt_fault_change_o(rxra_evt_fault_change),
      .evt_fifo_err_o    (rxra_evt_fifo_err),
      .evt_idle_ins_o    (evt_ra_idle_ins),
      .evt_idle_del_o    (evt_ra_idle_del)
  );

  // RX MAC: frame context of each beat, verify/respond events to the transmit merge and
  // the MAC merge counters to the register file
  wire rx_ctx;
  wire rxmac_evt_rx_verify;
  wire rxmac_evt_rx_respond;
  wire rxmac_rs_fault;

  `include "vg_xgmii.vh"

  // a local or remote fault: the PCS sends Local Fault while block lock is lost or hi_ber
  assign rxmac_rs_fault = (rxra_link_fault != VG_LF_OK);

  vg_rxmac_top u_rxmac (
      .clk_core_i           (clk_rxmac),
      .rst_core_ni          (rst_core_n),
      .xgmii_rxd_i          (xgmii_rxd),
      .xgmii_rxc_i          (xgmii_rxc),
      .cfg_rx_en_i          (cfg_rx_en),
      .cfg_max_frame_len_i  (cfg_max_frame_len),
      .cfg_fcs_strip_i      (cfg_fcs_strip),
      .cfg_pmac_en_i        (cfg_pmac_en),
      .rs_fault_i           (rxmac_rs_fault),
      .cfg_reasm_tmo_i      (cfg_rx_reasm_tmo),
      .qsc_reasm_close_i    (qsc_reasm_close),
      .xgmii_rx_tag_i       (rxra_rx_tag),
      .evt_rx_sfd_o         (rxmac_evt_rx_sfd),
      .rx_sfd_ctx_o         (rxmac_rx_sfd_ctx),
      .rx_sfd_tag_o         (rxmac_rx_sfd_tag),
      .rx_ts_valid_i        (tsu_rx_ts_valid),
      .rx_ts_ctx_i          (tsu_rx_ts_ctx),
      .rx_ts_sec_i          (tsu_rx_ts_sec[31:0]),
      .rx_ts_ns_i           (tsu_rx_ts_ns),
      .rx_valid_o           (rx_valid),
      .rx_ctx_o             (rx_ctx),
      .rx_data_o            (rx_data),
      .rx_bytes_o           (rx_bytes),
      .rx_sof_o             (rx_sof),
      .rx_eof_o             (rx_eof),
      .rx_len_o             (rx_len),
      .rx_stat_o            (rx_stat),
      .rx_ts_sec_o          (rxmac_rx_ts_sec),
      .rx_ts_ns_o           (rxmac_rx_ts_ns),
      .cnt_rx_ok_o          (rxmac_cnt_ok),
      .cnt_rx_fcs_err_o     (rxmac_cnt_fcs_err),
      .cnt_rx_runt_o        (rxmac_cnt_runt),
      .cnt_rx_oversize_o    (rxmac_cnt_oversize),
      .cnt_rx_phy_err_o     (rxmac_cnt_phy_err),
      .evt_rx_verify_o      (rxmac_evt_rx_verify),
      .evt_rx_respond_o     (rxmac_evt_rx_respond),
      .sts_idle_o           (pwr_idle[PWR_U_RXMAC]),
      // flow control
      .rx_drop_o            (rx_drop),
      .cfg_fc_rx_pause_en_i (cfg_fc_rx_pause_en),
      .cfg_fc_rx_pfc_en_i   (cfg_fc_rx_pfc_en),
      .cfg_fc_prio_class_i  (cfg_fc_prio_class),
      .cfg_fc_ctrl_deliver_i(cfg_fc_ctrl_deliver),
      .cfg_mac_addr_i       (cfg_mac_addr),
      .fc_pause_o           (rxmac_fc_pause),
      .sts_fc_paused_o      (sts_fc_paused),
      .evt_fc_pause_o       (fc_evt_pause),
      .stat_rx_ctrl_o       (stat_rx_ctrl),
      .stat_rx_pause_o      (stat_rx_pause),
      .stat_rx_unsup_o      (stat_rx_unsup),
      .stat_rx_valid_o      (stat_rx_valid),
      .stat_rx_len_o        (stat_rx_len),
      .stat_rx_flags_o      (stat_rx_flags),
      .evt_mm_assy_err_o    (evt_mm_assy_err),
      .evt_mm_smd_err_o     (evt_mm_smd_err),
      .evt_mm_assy_ok_o     (evt_mm_assy_ok),
      .evt_mm_frag_rx_o     (evt_mm_frag_rx),
      .evt_reasm_tmo_o      (rxmac_evt_reasm_tmo)
  );

  // a good SMD-V or SMD-R mPacket received: to the transmit merge's verification
  assign txmm_rx_verify  = rxmac_evt_rx_verify;
  assign txmm_rx_respond = rxmac_evt_rx_respond;

  // RX classifier and buffer: per-class admission in cells from the register file
  // (RX_QUOTA, RX_RESERVE) and the buffer's cell status back to it
  wire [NC*16-1:0] cfg_rx_quota;
  wire [NC*16-1:0] cfg_rx_reserve;
  wire [     15:0] sts_rx_free_cells;

  vg_rxcb_top #(
      .HOST_DATA_W(HOST_DATA_W),
      .NUM_CLASSES(NUM_CLASSES),
      .BUF_BYTES  (RX_BUF_BYTES),
      .CELL_BYTES (CELL_BYTES)
  ) u_rxcb (
      .clk_core_i         (clk_rxcb),
      .rst_core_ni        (rst_core_n),
      .clk_host_i         (clk_host_i),
      .rst_host_ni        (rst_host_n),
      .rx_valid_i         (rx_valid),
      .rx_ctx_i           (rx_ctx),
      .rx_data_i          (rx_data),
      .rx_bytes_i         (rx_bytes),
      .rx_sof_i           (rx_sof),
      .rx_eof_i           (rx_eof),
      .rx_len_i           (rx_len),
      .rx_stat_i          (rx_stat),
      .rx_drop_i          (rx_drop),
      .cfg_len_chk_drop_i (cfg_len_chk_drop),
      .rx_ts_sec_i        (rxmac_rx_ts_sec),
      .rx_ts_ns_i         (rxmac_rx_ts_ns),
      .cfg_promisc_i      (cfg_promisc),
      .cfg_bcast_en_i     (cfg_bcast_en),
      .cfg_deliver_bad_i  (cfg_deliver_bad),
      .cfg_default_class_i(cfg_default_class),
      .cfg_pcp_map_i      (cfg_pcp_map),
      .cfg_mcast_hash_i   (cfg_mcast_hash),
      .cfg_ucast_addr_i   (cfg_ucast_addr),
      .cfg_ucast_valid_i  (cfg_ucast_valid),
      .cfg_q_quota_i      (cfg_rx_quota),
      .cfg_q_reserve_i    (cfg_rx_reserve),
      .m_axis_tdata_o     (m_axis_rx_tdata_o),
      .m_axis_tkeep_o     (m_axis_rx_tkeep_o),
      .m_axis_tvalid_o    (m_axis_rx_tvalid_o),
      .m_axis_tready_i    (m_axis_rx_tready_i),
      .m_axis_tlast_o     (m_axis_rx_tlast_o),
      .m_axis_tdest_o     (m_axis_rx_tdest_o),
      .m_axis_tuser_o     (m_axis_rx_tuser_o),
      .sts_q_bytes_o      (rxcb_q_bytes),
      .sts_q_cells_o      (sts_rx_q_cells),
      .sts_free_cells_o   (sts_rx_free_cells),
      .evt_drop_o         (rxcb_evt_drop),
      .qsc_hold_i         (qsc_hold),
      .sts_qsc_hold_o     (rxcb_qsc_hold),
      .sts_idle_o         (rxcb_idle),
      .stat_rxq_valid_o   (stat_rxq_valid),
      .stat_rxq_cls_o     (stat_rxq_cls),
      .stat_rxq_len_o     (stat_rxq_len),
      .stat_rxq_reason_o  (stat_rxq_reason)
  );

  assign pwr_idle[PWR_U_RXCB] = rxcb_idle & (rxcb_qsc_hold == qsc_hold);

  // ===================================================================================
  // Registers and interrupt
  // ===================================================================================
  vg_pwr_apb u_apb (
      .clk_host_i       (clk_host_i),
      .rst_host_ni      (rst_host_n),
      .clk_core_i       (clk_core_i),
      .rst_core_ni      (rst_core_n),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .req_valid_o      (reg_req_valid),
      .req_write_o      (reg_req_write),
      .req_addr_o       (reg_req_addr),
      .req_wdata_o      (reg_req_wdata),
      .req_strb_o       (reg_req_strb),
      .rsp_valid_i      (reg_rsp_valid),
      .rsp_ready_o      (reg_rsp_ready),
      .rsp_rdata_i      (reg_rsp_rdata),
      .rsp_err_i        (reg_rsp_err),
      .irq_i            (irq_core),
      .irq_o            (irq_o),
      .evt_apb_timeout_o(evt_apb_timeout)
  );

  // Register file ports of the TSN features (architecture, "Registers added"), named after
  // the ports. Configuration wires that no unit takes are marked unused (lint/pwr.vlt).
  // Interrupt causes of the crossing, flow control and statistics units.
  wire evt_rx_clk_loss;
  wire evt_fc_pause;
  wire evt_stat_snap;
  assign evt_rx_clk_loss = rx_clk_change;
  assign evt_fc_pause    = fc_evt_pause;
  assign evt_stat_snap   = stat_evt_snap;
  // TX queue manager, TX and RX MAC merge and RX admission wires: declared above u_txq,
  // u_txmm, u_rxmac and u_rxcb
  // time-stamp unit
  wire        cfg_ptp_en;
  wire        cfg_ptp_pps_en;
  wire        cfg_ptp_per_en;
  wire        cfg_ptp_cap_en;
  wire [ 7:0] cfg_ptp_incr_ns;
  wire [31:0] cfg_ptp_incr_frac;
  wire [23:0] cfg_ptp_pps_width;
  wire [29:0] cfg_ptp_per_start_ns;
  wire [47:0] cfg_ptp_per_start_sec;
  wire [29:0] cfg_ptp_per_period_ns;
  wire [15:0] cfg_ptp_egress_lat;
  wire        ptp_set;
  wire [47:0] ptp_set_sec;
  wire [29:0] ptp_set_ns;
  wire        ptp_adj;
  wire [31:0] ptp_adj_ns;
  wire [47:0] ptp_sec;
  wire [29:0] ptp_ns;
  wire        ptp_cap_valid;
  wire [31:0] ptp_cap_sec;
  wire [29:0] ptp_cap_ns;
  wire        ptp_cap_overflow;
  wire        ptp_cap_pop;
  wire        evt_ts_avail;
  wire        evt_ptp_capture;
  wire        evt_ptp_pps;


  vg_pwr_regs #(
      .HOST_DATA_W (HOST_DATA_W),
      .NUM_CLASSES (NUM_CLASSES),
      .TX_BUF_BYTES(TX_BUF_BYTES),
      .RX_BUF_BYTES(RX_BUF_BYTES),
      .NUM_SHAPERS (NUM_SHAPERS),
      .GCL_DEPTH   (GCL_DEPTH),
      .RATE_25G    (RATE_25G),
      .CELL_BYTES  (CELL_BYTES)
  ) u_regs (
      .clk_core_i             (clk_core_i),
      .rst_core_ni            (rst_core_n),
      .req_valid_i            (reg_req_valid),
      .req_write_i            (reg_req_write),
      .req_addr_i             (reg_req_addr),
      .req_wdata_i            (reg_req_wdata),
      .req_strb_i             (reg_req_strb),
      .reg_wake_req_o         (reg_wake_req),
      .reg_wake_units_o       (reg_wake_units),
      .rsp_valid_o            (reg_rsp_valid),
      .rsp_ready_i            (reg_rsp_ready),
      .rsp_rdata_o            (reg_rsp_rdata),
      .rsp_err_o              (reg_rsp_err),
      .irq_o                  (irq_core),
      .cfg_tx_en_o            (cfg_tx_en),
      .cfg_rx_en_o            (cfg_rx_en),
      .cfg_fcs_strip_o        (cfg_fcs_strip),
      .cfg_pad_en_o           (cfg_pad_en),
      .cfg_promisc_o          (cfg_promisc),
      .cfg_bcast_en_o         (cfg_bcast_en),
      .cfg_deliver_bad_o      (cfg_deliver_bad),
      .cfg_max_frame_len_o    (cfg_max_frame_len),
      .cfg_ipg_bytes_o        (cfg_ipg_bytes),
      .cfg_pcs_loopback_o     (cfg_pcs_loopback),
      .cfg_test_pattern_o     (cfg_test_pattern),
      .sts_gbx_phase_i        (pcstx_gbx_phase),
      .sts_tx_fifo_level_i    (pcstx_fifo_level),
      .evt_tx_fifo_err_i      (pcstx_evt_fifo_err),
      .clk_rxpcs_i            (clk_rxpcs),
      .rst_rxpcs_ni           (rst_rxpcs_n),
      .rst_rxpcs_core_ni      (rst_rxra_core_n),
      .rxpcs_ber_thresh_o     (cfg_ber_thresh),
      .rxpcs_ber_timer_o      (cfg_ber_timer),
      .rxpcs_block_lock_i     (pcsrx_block_lock),
      .rxpcs_hi_ber_i         (pcsrx_hi_ber),
      .rxpcs_slip_i           (pcsrx_slip),
      .rxpcs_err_blocks_i     (pcsrx_cnt_err_blocks),
      .rxpcs_bad_sh_i         (pcsrx_cnt_bad_sh),
      .rxpcs_lock_loss_i      (pcsrx_cnt_lock_loss),
      .rxpcs_hi_ber_cnt_i     (pcsrx_cnt_hi_ber),
      .sts_signal_ok_i        (rx_pma_signal_ok_i),
      .sts_rx_clk_stop_i      (rx_clk_stop),
      .sts_link_fault_i       (rxra_link_fault),
      .sts_ra_fifo_level_i    (rxra_fifo_level),
      .sts_col_shift_i        (rxra_col_shift),
      .evt_fault_change_i     (rxra_evt_fault_change),
      .evt_rx_fifo_err_i      (rxra_evt_fifo_err),
      .sts_free_cells_i       (txq_free_cells),
      .sts_q_frames_i         (txq_q_frames),
      .evt_tx_drop_i          (txq_evt_drop),
      .cfg_txq_ct_en_o        (cfg_txq_ct_en),
      .cfg_txq_ct_start_o     (cfg_txq_ct_start),
      .cfg_txq_admit_drop_o   (cfg_txq_admit_drop),
      .cfg_txq_quota_o        (cfg_txq_quota),
      .cfg_txq_reserve_o      (cfg_txq_reserve),
      .cfg_txq_max_sdu_o      (cfg_txq_max_sdu),
      .sts_txq_class_room_i   (sts_txq_class_room),
      .sts_txq_q_cells_i      (sts_txq_q_cells),
      .evt_txq_ct_err_i       (evt_txq_ct_err),
      .cfg_preempt_map_o      (cfg_preempt_map),
      .cfg_tas_en_o           (cfg_tas_en),
      .cfg_tas_line_25g_o     (cfg_tas_line_25g),
      .cfg_rate_25g_o         (cfg_rate_25g),
      .cfg_tas_change_o       (cfg_tas_change),
      .cfg_tas_base_sec_o     (cfg_tas_base_sec),
      .cfg_tas_base_ns_o      (cfg_tas_base_ns),
      .cfg_tas_cycle_o        (cfg_tas_cycle),
      .cfg_tas_ext_o          (cfg_tas_ext),
      .cfg_tas_len_o          (cfg_tas_len),
      .sts_tas_pending_i      (sts_tas_pending),
      .sts_tas_oper_en_i      (sts_tas_oper_en),
      .sts_tas_hold_i         (sts_tas_hold),
      .sts_tas_gates_i        (sts_tas_gates),
      .sts_tas_oper_len_i     (sts_tas_oper_len),
      .sts_tas_change_sec_i   (sts_tas_change_sec),
      .sts_tas_change_ns_i    (sts_tas_change_ns),
      .cnt_tas_change_err_i   (cnt_tas_change_err),
      .cnt_tas_overrun_i      (cnt_tas_overrun),
      .evt_gcl_switch_i       (evt_gcl_switch),
      .evt_tas_overrun_i      (evt_tas_overrun),
      .gcl_req_o              (gcl_req),
      .gcl_write_o            (gcl_write),
      .gcl_oper_o             (gcl_oper),
      .gcl_idx_o              (gcl_idx),
      .gcl_word_o             (gcl_word),
      .gcl_wdata_o            (gcl_wdata),
      .gcl_wstrb_o            (gcl_wstrb),
      .gcl_ack_i              (gcl_ack),
      .gcl_rdata_i            (gcl_rdata),
      .cfg_cbs_idle_o         (cfg_cbs_idle),
      .cfg_cbs_hi_o           (cfg_cbs_hi),
      .cfg_cbs_lo_o           (cfg_cbs_lo),
      .cfg_cbs_en_o           (cfg_cbs_en),
      .cfg_cbs_class_o        (cfg_cbs_class),
      .cfg_pmac_en_o          (cfg_pmac_en),
      .cfg_preempt_en_o       (cfg_preempt_en),
      .cfg_verify_en_o        (cfg_verify_en),
      .cfg_add_frag_o         (cfg_add_frag),
      .cfg_verify_time_o      (cfg_verify_time),
      .sts_verify_i           (mm_sts_verify),
      .cfg_mm_hold_o          (cfg_mm_hold),
      .cfg_mm_ms_cycles_o     (cfg_mm_ms_cycles),
      .sts_mm_tx_active_i     (sts_mm_tx_active),
      .evt_mm_verify_i        (evt_mm_verify),
      .sts_mm_hold_adv_ns_i   (sts_mm_hold_adv_ns),
      .sts_mm_rel_adv_ns_i    (sts_mm_rel_adv_ns),
      .cfg_default_class_o    (cfg_default_class),
      .cfg_pcp_map_o          (cfg_pcp_map),
      .cfg_rx_reasm_tmo_o     (cfg_rx_reasm_tmo),
      .cfg_mcast_hash_o       (cfg_mcast_hash),
      .cfg_ucast_addr_o       (cfg_ucast_addr),
      .cfg_ucast_valid_o      (cfg_ucast_valid),
      .cfg_rx_quota_o         (cfg_rx_quota),
      .cfg_rx_reserve_o       (cfg_rx_reserve),
      .sts_q_bytes_i          (rxcb_q_bytes),
      .sts_rx_free_cells_i    (sts_rx_free_cells),
      .sts_rx_q_cells_i       (sts_rx_q_cells),
      .evt_rx_drop_i          (rxcb_evt_drop),
      .cfg_ptp_en_o           (cfg_ptp_en),
      .cfg_ptp_pps_en_o       (cfg_ptp_pps_en),
      .cfg_ptp_per_en_o       (cfg_ptp_per_en),
      .cfg_ptp_cap_en_o       (cfg_ptp_cap_en),
      .cfg_ptp_incr_ns_o      (cfg_ptp_incr_ns),
      .cfg_ptp_incr_frac_o    (cfg_ptp_incr_frac),
      .cfg_ptp_pps_width_o    (cfg_ptp_pps_width),
      .cfg_ptp_per_start_ns_o (cfg_ptp_per_start_ns),
      .cfg_ptp_per_start_sec_o(cfg_ptp_per_start_sec),
      .cfg_ptp_per_period_ns_o(cfg_ptp_per_period_ns),
      .cfg_ptp_egress_lat_o   (cfg_ptp_egress_lat),
      .cfg_ptp_rx_en_o        (cfg_ptp_rx_en),
      .cfg_ptp_onestep_en_o   (cfg_ptp_onestep_en),
      .cfg_ptp_ingress_lat_o  (cfg_ptp_ingress_lat),
      .cfg_ptp_pps_offset_o   (cfg_ptp_pps_offset),
      .ptp_set_o              (ptp_set),
      .ptp_set_sec_o          (ptp_set_sec),
      .ptp_set_ns_o           (ptp_set_ns),
      .ptp_adj_o              (ptp_adj),
      .ptp_adj_ns_o           (ptp_adj_ns),
      .ptp_sec_i              (ptp_sec),
      .ptp_ns_i               (ptp_ns),
      .ptp_cap_valid_i        (ptp_cap_valid),
      .ptp_cap_sec_i          (ptp_cap_sec),
      .ptp_cap_ns_i           (ptp_cap_ns),
      .ptp_cap_overflow_i     (ptp_cap_overflow),
      .ptp_cap_pop_o          (ptp_cap_pop),
      .evt_ts_avail_i         (evt_ts_avail),
      .evt_ptp_capture_i      (evt_ptp_capture),
      .evt_ptp_pps_i          (evt_ptp_pps),
      .evt_quiesce_i          (evt_quiesce),
      .evt_wake_i             (evt_wake),
      .evt_apb_timeout_i      (evt_apb_timeout),
      .evt_rx_clk_loss_i      (evt_rx_clk_loss),
      .evt_fc_pause_i         (evt_fc_pause),
      .evt_stat_snap_i        (evt_stat_snap),
      .cfg_pwr_gate_en_o      (cfg_pwr_gate_en),
      .cfg_pwr_qsc_en_o       (cfg_pwr_qsc_en),
      .cfg_pwr_qsc_drain_o    (cfg_pwr_qsc_drain),
      .cfg_pwr_idle_cycles_o  (cfg_pwr_idle_cycles),
      .cfg_pwr_force_on_o     (cfg_pwr_force_on),
      .cfg_pwr_qsc_limit_o    (cfg_pwr_qsc_limit),
      .sts_pwr_gated_i        (sts_pwr_gated),
      .sts_pwr_quiesced_i     (sts_pwr_quiesced),
      .sts_pwr_qsc_busy_i     (sts_pwr_qsc_busy),
      .sts_pwr_deny_reason_i  (sts_pwr_deny_reason),
      // flow control
      .cfg_len_chk_drop_o     (cfg_len_chk_drop),
      .cfg_mac_addr_o         (cfg_mac_addr),
      .cfg_fc_rx_pause_en_o   (cfg_fc_rx_pause_en),
      .cfg_fc_rx_pfc_en_o     (cfg_fc_rx_pfc_en),
      .cfg_fc_prio_class_o    (cfg_fc_prio_class),
      .cfg_fc_ctrl_deliver_o  (cfg_fc_ctrl_deliver),
      .sts_fc_paused_i        (sts_fc_paused),
      .cfg_fc_tx_en_o         (cfg_fc_tx_en),
      .cfg_fc_tx_mode_o       (cfg_fc_tx_mode),
      .cfg_fc_quanta_o        (cfg_fc_quanta),
      .cfg_fc_refresh_o       (cfg_fc_refresh),
      .cfg_fc_xoff_cells_o    (cfg_fc_xoff_cells),
      .cfg_fc_xon_cells_o     (cfg_fc_xon_cells),
      .fc_sw_req_o            (fc_sw_req),
      .cfg_fc_sw_vector_o     (cfg_fc_sw_vector),
      .sts_fc_xoff_i          (sts_fc_xoff),
      .stat_req_o             (stat_req),
      .stat_idx_o             (stat_idx),
      .stat_snap_o            (stat_snap),
      .stat_ack_i             (stat_ack),
      .stat_rdata_i           (stat_rdata),
      .cfg_stat_cor_o         (cfg_stat_cor),
      .stat_cmd_snapshot_o    (stat_cmd_snapshot),
      .stat_cmd_clear_o       (stat_cmd_clear),
      .sts_stat_snap_busy_i   (sts_stat_snap_busy),
      .sts_stat_clear_busy_i  (sts_stat_clear_busy),
      .sts_pcs_err_blocks_o   (stat_pcs_err_blocks),
      .sts_pcs_bad_sh_o       (stat_pcs_bad_sh),
      .sts_pcs_lock_loss_o    (stat_pcs_lock_loss),
      .sts_pcs_hi_ber_o       (stat_pcs_hi_ber)
  );

  // ===================================================================================
  // Statistics unit (gated core clock clk_stat; sts_idle_o to the power unit)
  // ===================================================================================
  // The length-error discard count follows MAC_CTRL.LEN_CHK_DROP.
  assign stat_len_chk_drop = cfg_len_chk_drop;
  // The RX MAC's own 32-bit frame counters left the register map with the statistics unit;
  // its unit tests still read them (they also count bad starts, which have no record).
  wire unused_unit_cnt = ^{
    rxmac_cnt_ok,
    rxmac_cnt_fcs_err,
    rxmac_cnt_runt,
    rxmac_cnt_oversize,
    rxmac_cnt_phy_err
  };

  `include "vg_stat_pkg.vh"

  // Port events of the statistics unit (one bit per VG_STAT_PEVT_*): the merge's
  // verification restarts, the RX MAC's closed reassemblies, the selector's re-anchors.
  wire [VG_STAT_PEVT_W-1:0] stat_pevt = {
    txsel_tas_restep, rxmac_evt_reasm_tmo, txmm_evt_verify_restart
  };

  vg_stat_top u_stat (
      .clk_core_i        (clk_stat),
      .rst_core_ni       (rst_core_n),
      .rst_pcs_cnt_ni    (rst_rxra_core_n),
      .cfg_len_chk_drop_i(stat_len_chk_drop),
      .cfg_cor_i         (cfg_stat_cor),
      .cmd_snapshot_i    (stat_cmd_snapshot),
      .cmd_clear_i       (stat_cmd_clear),
      .stat_req_i        (stat_req),
      .stat_idx_i        (stat_idx),
      .stat_snap_i       (stat_snap),
      .stat_ack_o        (stat_ack),
      .stat_rdata_o      (stat_rdata),
      .sts_snap_busy_o   (sts_stat_snap_busy),
      .sts_clear_busy_o  (sts_stat_clear_busy),
      .evt_snap_o        (stat_evt_snap),
      .sts_idle_o        (sts_stat_idle),
      .stat_tx_valid_i   (stat_tx_valid),
      .stat_tx_len_i     (stat_tx_len),
      .stat_tx_cls_i     (stat_tx_cls),
      .stat_tx_flags_i   (stat_tx_flags),
      .stat_rx_valid_i   (stat_rx_valid),
      .stat_rx_len_i     (stat_rx_len),
      .stat_rx_flags_i   (stat_rx_flags),
      .stat_rxq_valid_i  (stat_rxq_valid),
      .stat_rxq_cls_i    (stat_rxq_cls),
      .stat_rxq_len_i    (stat_rxq_len),
      .stat_rxq_reason_i (stat_rxq_reason),
      .stat_txq_valid_i  (stat_txq_valid),
      .stat_txq_cls_i    (stat_txq_cls),
      .stat_txq_reason_i (stat_txq_reason),
      .stat_ovr_valid_i  (txsel_ovr_valid),
      .stat_ovr_class_i  (txsel_ovr_class),
      .stat_pevt_i       (stat_pevt),
      .evt_mm_assy_err_i (evt_mm_assy_err),
      .evt_mm_smd_err_i  (evt_mm_smd_err),
      .evt_mm_assy_ok_i  (evt_mm_assy_ok),
      .evt_mm_frag_rx_i  (evt_mm_frag_rx),
      .evt_mm_frag_tx_i  (evt_mm_frag_tx),
      .evt_mm_hold_i     (evt_mm_hold),
      .evt_idle_ins_i    (ra_idle_ins_d2),
      .evt_idle_del_i    (ra_idle_del_d2),
      .pcs_err_blocks_i  (stat_pcs_err_blocks),
      .pcs_bad_sh_i      (stat_pcs_bad_sh),
      .pcs_lock_loss_i   (stat_pcs_lock_loss),
      .pcs_hi_ber_i      (stat_pcs_hi_ber)
  );

  // ===================================================================================
  // Time-stamp unit (core clock, never gated; completions in the host domain)
  // ===================================================================================
  // The time, capture head and events drive the register file's wires declared above
  // u_regs (ptp_sec ... evt_ptp_pps); the register file reads the low 32 bits of the
  // capture seconds (PTP_CAP_SEC_LO).
  wire        ptp_step;
  wire [15:0] unused_ptp_cap_sec_hi;
  // The transmission selector takes the time and the step.
  assign txsel_ptp_sec  = ptp_sec;
  assign txsel_ptp_ns   = ptp_ns;
  assign txsel_ptp_step = sched_ptp_step;

  // Error completions: the framer's link-fault drops and the queue manager's discards of
  // requesting frames, queued in event order into the adder slots without a start event.
  vg_tsu_errq #(
      .DEPTH(4)
  ) u_ts_errq (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .evt_sfd_i    (txfr_evt_sfd),
      .evt_end_i    (txfr_evt_tx_end),
      .a_valid_i    (txfr_evt_ts_drop),
      .a_code_i     (TS_ERR_FAULT),
      .a_tsid_i     (txfr_ts_drop_tsid),
      .a_cls_i      (txfr_ts_drop_cls),
      .b_valid_i    (txq_evt_ts_disc),
      .b_code_i     (TS_ERR_DISCARD),
      .b_tsid_i     (txq_ts_disc_tsid),
      .b_cls_i      (txq_ts_disc_cls),
      .b_ready_o    (tsu_ts_disc_ready),
      .evt_ts_err_o (tsu_evt_ts_err),
      .ts_err_code_o(tsu_ts_err_code),
      .ts_err_tsid_o(tsu_ts_err_tsid),
      .ts_err_cls_o (tsu_ts_err_cls),
      .sts_empty_o  (unused_ts_errq_empty)
  );

  vg_tsu_top #(
      .CAP_DEPTH(4),
      .CPL_DEPTH(16)
  ) u_tsu (
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_core_n),
      .clk_host_i          (clk_host_i),
      .rst_host_ni         (rst_host_n),
      .cfg_en_i            (cfg_ptp_en),
      .cfg_incr_ns_i       (cfg_ptp_incr_ns),
      .cfg_incr_frac_i     (cfg_ptp_incr_frac),
      .set_i               (ptp_set),
      .set_sec_i           (ptp_set_sec),
      .set_ns_i            (ptp_set_ns),
      .adj_i               (ptp_adj),
      .adj_ns_i            (ptp_adj_ns),
      .ptp_sec_o           (ptp_sec),
      .ptp_ns_o            (ptp_ns),
      .ptp_step_o          (ptp_step),
      .cfg_pps_en_i        (cfg_ptp_pps_en),
      .cfg_pps_width_i     (cfg_ptp_pps_width),
      .cfg_pps_offset_i    (cfg_ptp_pps_offset),
      .cfg_per_en_i        (cfg_ptp_per_en),
      .cfg_per_start_sec_i (cfg_ptp_per_start_sec),
      .cfg_per_start_ns_i  (cfg_ptp_per_start_ns),
      .cfg_per_period_ns_i (cfg_ptp_per_period_ns),
      .ptp_pps_o           (ptp_pps_o),
      .evt_pps_o           (evt_ptp_pps),
      .cfg_cap_en_i        (cfg_ptp_cap_en),
      .ptp_capture_i       (ptp_capture_i),
      .cap_valid_o         (ptp_cap_valid),
      .cap_sec_o           ({unused_ptp_cap_sec_hi, ptp_cap_sec}),
      .cap_ns_o            (ptp_cap_ns),
      .cap_pop_i           (ptp_cap_pop),
      .sts_cap_overflow_o  (ptp_cap_overflow),
      .evt_capture_o       (evt_ptp_capture),
      .cfg_egress_lat_ns_i (cfg_ptp_egress_lat),
      .evt_sfd_i           (txfr_evt_sfd),
      .sfd_lane_i          (txfr_sfd_lane),
      .sfd_tsreq_i         (txfr_sfd_tsreq),
      .sfd_tsid_i          (txfr_sfd_tsid),
      .sfd_cls_i           (txfr_sfd_cls),
      .sfd_kind_i          (txfr_sfd_kind),
      .evt_tx_end_i        (txfr_evt_tx_end),
      .tx_end_psel_i       (txfr_tx_end_psel),
      .tx_end_final_i      (txfr_tx_end_final),
      .tx_end_err_i        (txfr_tx_end_err),
      .tx_end_lost_i       (txfr_tx_end_lost),
      .evt_ts_err_i        (tsu_evt_ts_err),
      .ts_err_code_i       (tsu_ts_err_code),
      .ts_err_tsid_i       (tsu_ts_err_tsid),
      .ts_err_cls_i        (tsu_ts_err_cls),
      .m_axis_ts_tdata_o   (m_axis_ts_tdata_o),
      .m_axis_ts_tvalid_o  (m_axis_ts_tvalid_o),
      .m_axis_ts_tready_i  (m_axis_ts_tready_i),
      .evt_ts_avail_o      (evt_ts_avail),
      .tx_time_valid_o     (tsu_tx_time_valid),
      .tx_time_sec_o       (tsu_tx_time_sec),
      .tx_time_ns_o        (tsu_tx_time_ns),
      .evt_sof_i           (txfr_evt_sof),
      .sof_off4_i          (txfr_sof_off4),
      .tx_time_frac_o      (tsu_tx_time_frac),
      .tx_delay_i          (pcstx_tx_delay),
      .tx_delay_valid_i    (pcstx_tx_delay_valid),
      .cfg_rx_en_i         (cfg_ptp_rx_en),
      .cfg_ingress_lat_ns_i(cfg_ptp_ingress_lat),
      .ptp_cyc_gray_o      (ptp_cyc_gray),
      .evt_rx_sfd_i        (rxmac_evt_rx_sfd),
      .rx_sfd_ctx_i        (rxmac_rx_sfd_ctx),
      .rx_sfd_tag_i        (rxmac_rx_sfd_tag),
      .rx_ts_valid_o       (tsu_rx_ts_valid),
      .rx_ts_ctx_o         (tsu_rx_ts_ctx),
      .rx_ts_sec_o         (tsu_rx_ts_sec),
      .rx_ts_ns_o          (tsu_rx_ts_ns)
  );

  // ===================================================================================
  // Power and control: idle detection, clock-gate enables, quiesce sequencer, wake
  // ===================================================================================
  // Wake sources into the core domain: the host TX port busy (host domain, from the queue
  // manager) through vg_sync_bit; RX activity from the rate adapter's write side (RX PCS
  // domain) through vg_pwr_rxact; link fault signalling of the reconciliation sublayer
  // (core domain, for the framer); a register access (vg_pwr_ctl, from the bridge's
  // request to the response).
  wire host_busy_core;
  wire rx_activity;
  wire pwr_wake_fault = rs_tx_rf | rs_tx_idle;
  wire reg_rsp_done = reg_rsp_valid & reg_rsp_ready;

  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_host_busy (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .d_i   (txq_host_busy),
      .q_o   (host_busy_core)
  );

  vg_pwr_rxact #(
      .STRETCH_CYC(40)
  ) u_pwr_rxact (
      .clk_rxpcs_i     (clk_rxpcs),
      .rst_rxpcs_ni    (rst_rxpcs_n),
      .xgmii_rxd_i     (pcs_rxd),
      .xgmii_rxc_i     (pcs_rxc),
      .xgmii_rx_valid_i(pcs_rx_valid),
      .clk_core_i      (clk_core_i),
      .rst_core_ni     (rst_rxra_core_n),
      .rx_activity_o   (rx_activity)
  );

  // Statistics unit (gate 6): its idle, and its clock gate. The rate adapter, never gated,
  // reports idle columns inserted or deleted at any time: each event wakes the statistics
  // unit and reaches it two cycles late (u_pwr_ctl: ra_idle_*_d2), after its clock has
  // resumed.
  assign pwr_idle[PWR_U_STAT] = sts_stat_idle;

  vg_clk_gate u_cg_stat (
      .clk_i    (clk_core_i),
      .en_i     (pwr_cg_en[PWR_U_STAT]),
      .test_en_i(dft_test_en_i),
      .scan_en_i(scan_en_i),
      .clk_o    (clk_stat)
  );

  // Schedule wake of the selector (never gated): the selector counts as idle between two
  // gate control entries until its wake time; a PTP time step wakes it.
  vg_pwr_schwake #(
      .STEP_HOLD(8)
  ) u_pwr_schwake (
      .clk_core_i      (clk_core_i),
      .rst_core_ni     (rst_core_n),
      .ptp_sec_i       (ptp_sec),
      .ptp_ns_i        (ptp_ns),
      .ptp_step_i      (ptp_step),
      .sel_sched_idle_i(txsel_sched_idle),
      .sel_wake_sec_i  (txsel_wake_sec),
      .sel_wake_ns_i   (txsel_wake_ns),
      .sel_cg_en_i     (pwr_cg_en[PWR_U_TXSEL]),
      .sel_ptp_step_o  (sched_ptp_step),
      .sched_sleep_o   (sched_sleep)
  );

  // The queue manager stays clocked while its quiesce report differs from the request, so
  // that it can report the stop and, after the request, its release. The quiesce close
  // step clocks the RX units while the sequencer closes an open reassembly; the sequencer
  // takes a cycle as final for its accept only when no closed gate opens in the next.
  wire pwr_ungate;
  wire qsc_wake_close;

  vg_pwr_ctl #(
      .NUM_UNITS(PWR_NUM_UNITS)
  ) u_pwr_ctl (
      .clk_core_i       (clk_core_i),
      .rst_core_ni      (rst_core_n),
      .cfg_gate_en_i    (cfg_pwr_gate_en),
      .cfg_idle_cycles_i(cfg_pwr_idle_cycles),
      .cfg_force_on_i   (cfg_pwr_force_on),
      .qsc_gate_i       (qsc_gate),
      .idle_i           (pwr_idle),
      .wake_host_i      (host_busy_core),
      .wake_rx_i        (rx_activity),
      .wake_fault_i     (pwr_wake_fault),
      .wake_qsc_i       (qsc_stop ^ sts_qsc_stopped),
      .wake_close_i     (qsc_wake_close),
      .reg_req_i        (reg_wake_req),
      .reg_wake_units_i (reg_wake_units),
      .reg_rsp_done_i   (reg_rsp_done),
      .sched_sleep_i    (sched_sleep),
      .evt_ra_idle_ins_i(evt_ra_idle_ins),
      .evt_ra_idle_del_i(evt_ra_idle_del),
      .evt_ra_idle_ins_o(ra_idle_ins_d2),
      .evt_ra_idle_del_o(ra_idle_del_d2),
      .cg_en_o          (pwr_cg_en),
      .sts_gated_o      (sts_pwr_gated),
      .sts_ungate_o     (pwr_ungate)
  );

  // Quiesce sequencer; paused_i: a class paused by flow control holds queued frames.
  vg_pwr_qsc #(
      .NUM_UNITS(PWR_NUM_UNITS)
  ) u_pwr_qsc (
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_core_n),
      .clk_host_i          (clk_host_i),
      .rst_host_ni         (rst_host_n),
      .pwr_quiesce_req_i   (pwr_quiesce_req_i),
      .pwr_quiesce_accept_o(pwr_quiesce_accept_o),
      .pwr_quiesce_deny_o  (pwr_quiesce_deny_o),
      .pwr_wake_o          (pwr_wake_o),
      .cfg_qsc_en_i        (cfg_pwr_qsc_en),
      .cfg_qsc_drain_i     (cfg_pwr_qsc_drain),
      .cfg_qsc_limit_i     (cfg_pwr_qsc_limit),
      .qsc_stop_o          (qsc_stop),
      .qsc_hold_o          (qsc_hold),
      .sts_qsc_stopped_i   (sts_qsc_stopped),
      .paused_i            (qsc_paused),
      .qsc_gate_o          (qsc_gate),
      .sts_gated_i         (sts_pwr_gated),
      .sts_ungate_i        (pwr_ungate),
      .qsc_wake_close_o    (qsc_wake_close),
      .qsc_reasm_close_o   (qsc_reasm_close),
      .wake_rx_i           (rx_activity),
      .reg_req_i           (reg_req_valid),
      .reg_write_i         (reg_req_valid & reg_req_write),
      .sts_quiesced_o      (sts_pwr_quiesced),
      .sts_busy_o          (sts_pwr_qsc_busy),
      .sts_deny_reason_o   (sts_pwr_deny_reason),
      .evt_quiesce_o       (evt_quiesce),
      .evt_wake_o          (evt_wake)
  );

endmodule
`resetall
