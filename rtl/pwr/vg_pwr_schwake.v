`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_pwr_schwake: schedule wake of the selector's clock gate (architecture, "Power and
// control", gating with a running schedule). Compares the PTP time with the selector's wake
// time in every cycle; sched_sleep_o (to vg_pwr_ctl: treat the selector as idle) while the
// selector reports sched_idle_i and the time is before the wake time, and not in the
// STEP_HOLD cycles after a PTP time step. A time step that finds the selector stopped is
// held for it (sel_ptp_step_o) until its clock runs, so that it retimes its schedule.
// Latency: the 78-bit compare in 2 stages (seconds in two 24-bit halves and nanoseconds,
// then the combination): PTP time at or after the wake time in cycle t -> sched_sleep_o
// low in cycle t+2 -> gate open (vg_pwr_ctl) in t+3. ptp_step_i -> sched_sleep_o low in the
// next cycle; sel_ptp_step_o is ptp_step_i in a cycle with the selector clocked, else high
// from the next cycle until one in which it is clocked.
// Handshake: none. Clock: clk_core_i, never gated. Reset: rst_core_ni, active-low
// asynchronous: no sleep, no step held.
// Parameters: STEP_HOLD 4..15 (covers the selector's view of the step: taken, retimed).
module vg_pwr_schwake #(
    parameter integer STEP_HOLD = 8
) (
    // core clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // PTP time (registered by the time-stamp unit) and its step pulse
    input  wire [47:0] ptp_sec_i,
    input  wire [29:0] ptp_ns_i,
    input  wire        ptp_step_i,
    // the selector: idle but for its schedule, and its wake time (its registers)
    input  wire        sel_sched_idle_i,
    input  wire [47:0] sel_wake_sec_i,
    input  wire [29:0] sel_wake_ns_i,
    // the selector's clock-gate enable (the clock runs in this cycle)
    input  wire        sel_cg_en_i,
    // time step toward the selector
    output wire        sel_ptp_step_o,
    // to vg_pwr_ctl: the selector may be gated
    output wire        sched_sleep_o
);

  localparam integer HW = 4;

  // ---- elaboration checks ----
  generate
    if (STEP_HOLD < 4 || STEP_HOLD > 15) begin : g_bad_hold
      initial begin
        $display("vg_pwr_schwake: STEP_HOLD 4..15");
        $finish;
      end
    end
  endgenerate

  localparam [HW-1:0] HOLD_CYC = STEP_HOLD[HW-1:0];

  // ---- S1: part compares; S2: the time is at or after the wake time ----
  reg hi_gt_s1_q;
  reg hi_eq_s1_q;
  reg lo_gt_s1_q;
  reg lo_eq_s1_q;
  reg ns_ge_s1_q;
  reg reached_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_cmp_q
    if (!rst_core_ni) begin
      hi_gt_s1_q <= 1'b0;
      hi_eq_s1_q <= 1'b0;
      lo_gt_s1_q <= 1'b0;
      lo_eq_s1_q <= 1'b0;
      ns_ge_s1_q <= 1'b0;
      reached_q  <= 1'b1;
    end else begin
      hi_gt_s1_q <= ptp_sec_i[47:24] > sel_wake_sec_i[47:24];
      hi_eq_s1_q <= ptp_sec_i[47:24] == sel_wake_sec_i[47:24];
      lo_gt_s1_q <= ptp_sec_i[23:0] > sel_wake_sec_i[23:0];
      lo_eq_s1_q <= ptp_sec_i[23:0] == sel_wake_sec_i[23:0];
      ns_ge_s1_q <= ptp_ns_i >= sel_wake_ns_i;
      reached_q  <= hi_gt_s1_q | (hi_eq_s1_q & (lo_gt_s1_q | (lo_eq_s1_q & ns_ge_s1_q)));
    end
  end

  // ---- time step: hold count, and the step kept for a stopped selector ----
  reg [HW-1:0] hold_q;
  reg [HW-1:0] hold_d;
  reg          step_pend_q;
  reg          step_pend_d;

  always @* begin : p_hold
    hold_d = hold_q;
    if (ptp_step_i) begin
      hold_d = HOLD_CYC;
    end else if (hold_q != {HW{1'b0}}) begin
      hold_d = hold_q - 1'b1;
    end
  end

  always @* begin : p_step_pend
    step_pend_d = step_pend_q;
    if (sel_cg_en_i) begin
      step_pend_d = 1'b0;
    end else if (ptp_step_i && sel_sched_idle_i) begin
      step_pend_d = 1'b1;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_step_q
    if (!rst_core_ni) begin
      hold_q      <= {HW{1'b0}};
      step_pend_q <= 1'b0;
    end else begin
      hold_q      <= hold_d;
      step_pend_q <= step_pend_d;
    end
  end

  // a stale comparison is that of an earlier, smaller wake time (the wake time only moves
  // forward while the selector stays idle), so it never lets the selector sleep too long
  assign sched_sleep_o  = sel_sched_idle_i & ~reached_q & ~ptp_step_i & (hold_q == {HW{1'b0}});
  assign sel_ptp_step_o = ptp_step_i | step_pend_q;

endmodule
`resetall
