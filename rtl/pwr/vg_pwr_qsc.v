`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_pwr_qsc: quiesce sequencer (architecture, "Power and control").
// Function: pwr_quiesce_req_i (host domain) is synchronized into the core domain. A request
// with PWR_CTRL.QUIESCE_EN clear is denied (reason 1). Otherwise the sequence raises
// qsc_stop_o to the TX queue manager (no host frame after the one in progress), qsc_hold_o
// while PWR_CTRL.QSC_DRAIN (sampled at the request) is clear (queued frames stay in the
// buffer) and qsc_gate_o (every idle unit is gated whatever PWR_CTRL.GATE_EN). Once the
// queue manager reports sts_qsc_stopped_i and every gate is closed, in a cycle with no
// gate about to open and no register access or RX activity, it closes an open RX
// reassembly (close step: the RX units clocked, qsc_reasm_close_o) and accepts at the next
// such cycle; RX activity after the close repeats it. It denies when, draining, a paused
// class holds queued frames (reason 2), or at PWR_QSC_LIMIT core cycles (reason 3). Accept
// and deny hold until the request falls; a deny releases the stop at once, an accept when
// the request falls. pwr_wake_o (until the request falls): RX activity or a register write
// while accepted, or a register write during the stop (it rises with the accept).
// Latency: request to the core 2..3 core cycles; accept, deny and wake to the host 2..3
// host cycles; evt_quiesce_o, evt_wake_o one-cycle core pulses. Handshake: four-phase on
// the request and accept or deny (levels); after the request falls, a new sequence starts
// only once sts_qsc_stopped_i has fallen.
// Clocks: clk_core_i, clk_host_i (output synchronizers); never gated. Resets: rst_core_ni,
// rst_host_ni, active-low asynchronous, asserted together; idle. Parameters: NUM_UNITS 7.
module vg_pwr_qsc #(
    parameter integer NUM_UNITS = 7
) (
    // clocks and resets
    input  wire                 clk_core_i,
    input  wire                 rst_core_ni,
    input  wire                 clk_host_i,
    input  wire                 rst_host_ni,
    // power controller handshake (host domain)
    input  wire                 pwr_quiesce_req_i,
    output wire                 pwr_quiesce_accept_o,
    output wire                 pwr_quiesce_deny_o,
    output wire                 pwr_wake_o,
    // configuration (core domain)
    input  wire                 cfg_qsc_en_i,
    input  wire                 cfg_qsc_drain_i,
    input  wire [         23:0] cfg_qsc_limit_i,
    // TX queue manager
    output wire                 qsc_stop_o,
    output wire                 qsc_hold_o,
    input  wire                 sts_qsc_stopped_i,
    // a paused class holds queued frames (flow control)
    input  wire                 paused_i,
    // clock-gate controller: gating, the gates, a closed gate opening in the next cycle,
    // and the wake of the RX units for the close step
    output wire                 qsc_gate_o,
    input  wire [NUM_UNITS-1:0] sts_gated_i,
    input  wire                 sts_ungate_i,
    output wire                 qsc_wake_close_o,
    // RX MAC: close an open reassembly with the error discard (one cycle, RX MAC clocked)
    output wire                 qsc_reasm_close_o,
    // wake events: RX activity (level), register request and write request (one cycle)
    input  wire                 wake_rx_i,
    input  wire                 reg_req_i,
    input  wire                 reg_write_i,
    // status and interrupt events
    output wire                 sts_quiesced_o,
    output wire                 sts_busy_o,
    output wire [          1:0] sts_deny_reason_o,
    output wire                 evt_quiesce_o,
    output wire                 evt_wake_o
);

  `include "vg_pwr_pkg.vh"

  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;  // no request
  localparam [ST_W-1:0] ST_STOP = 3'd1;  // stopping, draining and gating
  localparam [ST_W-1:0] ST_ACCEPT = 3'd2;  // accepted until the request falls
  localparam [ST_W-1:0] ST_DENY = 3'd3;  // denied until the request falls
  localparam [ST_W-1:0] ST_RELEASE = 3'd4;  // request fell: wait for the stop to clear
  localparam [ST_W-1:0] ST_CLOSE = 3'd5;  // RX units clocked, reassembly close sent
  localparam [NUM_UNITS-1:0] ALL_GATED = {NUM_UNITS{1'b1}};
  // close step: the RX MAC, classifier and statistics unit are woken in its first cycle
  // (their gates open in the next), the close pulse goes out in its second cycle, and the
  // wake holds CLOSE_CYC cycles in all, so that the RX MAC's idle has fallen (at most two
  // cycles after the pulse, its contract) before the gates may close again
  localparam [2:0] CLOSE_CYC = 3'd4;
  localparam [2:0] CLOSE_PULSE = 3'd1;

  // ---- elaboration checks ----
  generate
    if (NUM_UNITS != PWR_NUM_UNITS) begin : g_bad_units
      initial begin
        $display("vg_pwr_qsc: NUM_UNITS must be 7 (the gated units of the architecture)");
        $finish;
      end
    end
  endgenerate

  // ---- request into the core domain ----
  wire req_core;

  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_req (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (pwr_quiesce_req_i),
      .q_o   (req_core)
  );

  // ---- sequence ----
  reg  [ST_W-1:0] st_q;
  reg  [ST_W-1:0] st_d;
  reg             hold_q;  // queued frames stay: QSC_DRAIN clear at the request
  reg             hold_d;
  reg  [    23:0] tmr_q;  // core cycles since the request
  reg  [    23:0] tmr_d;
  reg  [     1:0] reason_q;
  reg  [     1:0] reason_d;
  reg             wake_q;
  reg             wake_d;
  reg             wpend_q;  // a register write came during the stop
  reg             wpend_d;
  reg             closed_q;  // the close step ran with no RX activity since
  reg             closed_d;
  reg  [     2:0] ccnt_q;  // cycles in the close step
  reg  [     2:0] ccnt_d;
  reg             close_q;  // close pulse register
  reg             evt_q_q;
  reg             evt_w_q;
  // outputs to the host synchronizers come straight from flops: the accept, the deny and
  // the stop (qsc_stop_o, synchronized in the TX queue manager's host domain)
  reg             accept_q;
  reg             deny_q;
  reg             stop_q;
  wire            all_gated = (sts_gated_i == ALL_GATED);
  wire            limit_hit = (tmr_q >= cfg_qsc_limit_i);
  // A cycle in which the gates can be taken as final: no gate opens in the next cycle, no
  // register access starts (its wake reaches the controller a cycle later) and no RX
  // activity is seen. An event after this cycle finds the sequencer accepted (it wakes).
  wire            quiet = all_gated & ~sts_ungate_i & ~reg_req_i & ~reg_write_i & ~wake_rx_i;
  wire            wake_evt = reg_write_i | wake_rx_i;

  always @* begin : p_state
    st_d     = st_q;
    hold_d   = hold_q;
    reason_d = reason_q;
    case (st_q)
      ST_IDLE: begin
        if (req_core) begin
          if (!cfg_qsc_en_i) begin
            reason_d = PWR_DENY_DISABLED;
            st_d     = ST_DENY;
          end else begin
            hold_d = ~cfg_qsc_drain_i;
            st_d   = ST_STOP;
          end
        end
      end
      ST_STOP: begin
        if (!req_core) begin
          st_d = ST_RELEASE;
        end else if (sts_qsc_stopped_i && quiet && closed_q) begin
          reason_d = PWR_DENY_NONE;
          st_d     = ST_ACCEPT;
        end else if (sts_qsc_stopped_i && quiet) begin
          st_d = ST_CLOSE;
        end else if (!hold_q && paused_i) begin
          reason_d = PWR_DENY_PAUSED;
          st_d     = ST_DENY;
        end else if (limit_hit) begin
          reason_d = PWR_DENY_LIMIT;
          st_d     = ST_DENY;
        end
      end
      ST_CLOSE: begin
        if (!req_core) begin
          st_d = ST_RELEASE;
        end else if (ccnt_q == CLOSE_CYC - 3'd1) begin
          st_d = ST_STOP;
        end
      end
      ST_ACCEPT, ST_DENY: begin
        if (!req_core) begin
          st_d = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        if (!sts_qsc_stopped_i) begin
          st_d = ST_IDLE;
        end
      end
      default: begin
        st_d = ST_IDLE;
      end
    endcase
  end

  // time limit counter: runs while stopping (close step included), saturates at the limit
  always @* begin : p_tmr
    tmr_d = 24'd0;
    if (st_q == ST_STOP || st_q == ST_CLOSE) begin
      tmr_d = limit_hit ? tmr_q : tmr_q + 24'd1;
    end
  end

  // close step: cycle count, the pulse in its second cycle (the RX MAC's gate is open from
  // the cycle after the wake), and whether it ran with no RX activity since (a frame that
  // came later may have opened a new reassembly)
  always @* begin : p_close
    ccnt_d   = (st_q == ST_CLOSE) ? ccnt_q + 3'd1 : 3'd0;
    closed_d = closed_q;
    if (st_q == ST_CLOSE && ccnt_q == CLOSE_PULSE) begin
      closed_d = 1'b1;
    end
    if (wake_rx_i || st_q == ST_IDLE) begin
      closed_d = 1'b0;
    end
  end

  // wake while accepted, held until the request falls; a register write during the stop
  // is kept and raises the wake with the accept
  always @* begin : p_wake
    wpend_d = 1'b0;
    if (st_q == ST_STOP || st_q == ST_CLOSE) begin
      wpend_d = wpend_q | reg_write_i;
    end
    wake_d = 1'b0;
    if (st_q == ST_ACCEPT && req_core) begin
      wake_d = wake_q | wake_evt;
    end
    if (st_q == ST_STOP && st_d == ST_ACCEPT) begin
      wake_d = wpend_q;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_q
    if (!rst_core_ni) begin
      st_q     <= ST_IDLE;
      hold_q   <= 1'b0;
      tmr_q    <= 24'd0;
      reason_q <= PWR_DENY_NONE;
      wake_q   <= 1'b0;
      wpend_q  <= 1'b0;
      closed_q <= 1'b0;
      ccnt_q   <= 3'd0;
      close_q  <= 1'b0;
      evt_q_q  <= 1'b0;
      evt_w_q  <= 1'b0;
      accept_q <= 1'b0;
      deny_q   <= 1'b0;
      stop_q   <= 1'b0;
    end else begin
      st_q     <= st_d;
      hold_q   <= hold_d;
      tmr_q    <= tmr_d;
      reason_q <= reason_d;
      wake_q   <= wake_d;
      wpend_q  <= wpend_d;
      closed_q <= closed_d;
      ccnt_q   <= ccnt_d;
      close_q  <= (st_q == ST_CLOSE) && (ccnt_d == CLOSE_PULSE) && req_core;
      evt_q_q  <= (st_d != st_q) && (st_d == ST_ACCEPT || st_d == ST_DENY);
      evt_w_q  <= wake_d & ~wake_q;
      accept_q <= (st_d == ST_ACCEPT);
      deny_q   <= (st_d == ST_DENY);
      stop_q   <= (st_d == ST_STOP) || (st_d == ST_CLOSE) || (st_d == ST_ACCEPT);
    end
  end

  wire accept_core = accept_q;
  wire deny_core = deny_q;
  wire stopping = (st_q == ST_STOP) || (st_q == ST_CLOSE);

  // stop_q is high exactly while st_q is ST_STOP, ST_CLOSE or ST_ACCEPT (it is loaded from
  // st_d in the same edge as st_q), the cycles of the decode it replaces, but as one flop it
  // cannot pulse low at the step from ST_STOP to ST_ACCEPT, when two flops change at once
  assign qsc_stop_o        = stop_q;
  assign qsc_hold_o        = stop_q & hold_q;
  assign qsc_gate_o        = stop_q;
  assign sts_quiesced_o    = accept_core;
  assign sts_busy_o        = stopping;
  assign sts_deny_reason_o = reason_q;
  assign evt_quiesce_o     = evt_q_q;
  assign evt_wake_o        = evt_w_q;
  assign qsc_wake_close_o  = (st_q == ST_CLOSE);
  assign qsc_reasm_close_o = close_q;

  // ---- accept, deny and wake to the host domain ----
  vg_sync_bit #(
      .WIDTH    (3),
      .STAGES   (2),
      .RESET_VAL(3'b000)
  ) u_sync_out (
      .clk_i (clk_host_i),
      .rst_ni(rst_host_ni),
      .d_i   ({wake_q, deny_core, accept_core}),
      .q_o   ({pwr_wake_o, pwr_quiesce_deny_o, pwr_quiesce_accept_o})
  );

endmodule
`resetall
