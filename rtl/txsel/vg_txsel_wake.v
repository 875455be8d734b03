`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txsel_wake: the selector's wake time for clock gating with a running schedule
// (architecture, "Power and control", gating with a running schedule). wake_sec_o/ns_o =
// the PTP time of the schedule's next action (cycle base + cur_end_i, the next entry start
// or the cycle end) less the preparation time PREP_NS (25G or 10G core clock, by
// cfg_line_25g_i): the selector must be clocked again by then. sched_idle_o: idle_i (every
// idle condition of the selector but the running schedule) and the rate have held for
// SETTLE cycles, so that the wake time is that of the current entry.
// Latency: base or cur_end_i -> wake time 3 cycles (sum, less the preparation time,
// second normalized); idle_i falling -> sched_idle_o low the next cycle; idle_i rising ->
// sched_idle_o high SETTLE + 1 cycles later. Handshake: none.
// Clock: clk_core_i (the selector's gated clock: the outputs hold while it is stopped).
// Reset: rst_core_ni, active-low asynchronous; sched_idle_o low.
// Parameters: none; cur_end_i is below one second (cycle times up to 999,999,999 ns).
module vg_txsel_wake (
    // clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // line rate 25G (else 10G): the core clock the preparation time is counted in
    input  wire        cfg_line_25g_i,
    // the schedule's cycle base and the offset of its next action
    input  wire [47:0] base_sec_i,
    input  wire [29:0] base_ns_i,
    input  wire [30:0] cur_end_i,
    // idle but for the running schedule, settled (vg_txsel_top)
    input  wire        idle_i,
    // to power control (registers)
    output wire        sched_idle_o,
    output wire [47:0] wake_sec_o,
    output wire [29:0] wake_ns_o
);

  // Preparation time: 8 core cycles (2.56 ns at 25G, 6.4 ns at 10G), rounded up. Power
  // control opens the gate 3 cycles after the PTP time reaches the wake time, and the
  // selector must take its first edge in the cycle whose time reaches the entry start
  // (its compares are then fresh when the entry starts): 5 cycles of margin.
  localparam [31:0] PREP_NS_25G = 32'd21;
  localparam [31:0] PREP_NS_10G = 32'd52;
  localparam [32:0] NS_PER_SEC = 33'd1_000_000_000;
  localparam [2:0] SETTLE = 3'd5;

  // ---- S1: base plus the offset (below two seconds), the neighbouring seconds ----
  reg  [31:0] sum_s1_q;
  reg  [47:0] sec_s1_q;
  reg  [31:0] prep_s1_q;
  // ---- S2: less the preparation time (signed: may fall into the previous second) ----
  reg  [32:0] ns_s2_q;
  reg  [47:0] sec_s2_q;
  // ---- S3: normalized wake time ----
  reg  [47:0] wake_sec_q;
  reg  [29:0] wake_ns_q;
  wire [32:0] ns_dn = ns_s2_q + NS_PER_SEC;
  wire [32:0] ns_up = ns_s2_q - NS_PER_SEC;
  wire        ns_neg = ns_s2_q[32];
  wire        ns_over = !ns_s2_q[32] && (ns_s2_q >= NS_PER_SEC);
  // the normalized nanoseconds are below one second: their upper bits are zero
  wire        unused_ns_hi = ^{ns_dn[32:30], ns_up[32:30]};

  always @(posedge clk_core_i) begin : p_time_q
    sum_s1_q  <= {2'b00, base_ns_i} + {1'b0, cur_end_i};
    sec_s1_q  <= base_sec_i;
    prep_s1_q <= cfg_line_25g_i ? PREP_NS_25G : PREP_NS_10G;
    ns_s2_q   <= {1'b0, sum_s1_q} - {1'b0, prep_s1_q};
    sec_s2_q  <= sec_s1_q;
    if (ns_neg) begin
      wake_sec_q <= sec_s2_q - 48'd1;
      wake_ns_q  <= ns_dn[29:0];
    end else if (ns_over) begin
      wake_sec_q <= sec_s2_q + 48'd1;
      wake_ns_q  <= ns_up[29:0];
    end else begin
      wake_sec_q <= sec_s2_q;
      wake_ns_q  <= ns_s2_q[29:0];
    end
  end

  // ---- settle count: the wake time follows the schedule state 3 cycles late ----
  reg [2:0] settle_q;
  reg [2:0] settle_d;
  reg       sched_idle_q;
  reg       line_q;  // the rate of the preparation time in use

  always @* begin : p_settle
    settle_d = settle_q;
    if (!idle_i || (cfg_line_25g_i != line_q)) begin
      settle_d = SETTLE;
    end else if (settle_q != 3'd0) begin
      settle_d = settle_q - 3'd1;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_settle_q
    if (!rst_core_ni) begin
      settle_q     <= SETTLE;
      sched_idle_q <= 1'b0;
      line_q       <= 1'b0;
    end else begin
      settle_q     <= settle_d;
      sched_idle_q <= idle_i & (settle_q == 3'd0) & (cfg_line_25g_i == line_q);
      line_q       <= cfg_line_25g_i;
    end
  end

  assign sched_idle_o = sched_idle_q;
  assign wake_sec_o   = wake_sec_q;
  assign wake_ns_o    = wake_ns_q;

endmodule
`resetall
