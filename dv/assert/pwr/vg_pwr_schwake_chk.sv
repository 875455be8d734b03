// vg_pwr_schwake_chk: assertions for vg_pwr_schwake, bound by module name: the contract of
// the schedule wake toward the clock-gate controller and the selector (architecture,
// "Power and control", gating with a running schedule). The selector is let sleep only
// while it reports idle but for its schedule; the sleep ends at most 2 cycles after the
// PTP time reaches the wake time; never in the cycle of a time step or the one after; a
// step that finds the selector stopped is delivered in its first clocked cycle and then
// dropped; outputs known.
module vg_pwr_schwake_chk (
    input logic        clk_core_i,
    input logic        rst_core_ni,
    input logic [47:0] ptp_sec_i,
    input logic [29:0] ptp_ns_i,
    input logic        ptp_step_i,
    input logic        sel_sched_idle_i,
    input logic [47:0] sel_wake_sec_i,
    input logic [29:0] sel_wake_ns_i,
    input logic        sel_cg_en_i,
    input logic        sel_ptp_step_o,
    input logic        sched_sleep_o
);

  logic reached;
  assign reached = {ptp_sec_i, ptp_ns_i} >= {sel_wake_sec_i, sel_wake_ns_i};

  a_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(
      {sel_ptp_step_o, sched_sleep_o}
  ))
  else $error("vg_pwr_schwake_chk: output unknown");

  a_sleep_idle :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      sched_sleep_o |-> sel_sched_idle_i)
  else $error("vg_pwr_schwake_chk: selector let sleep while it has work");

  a_wake_in_time :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) reached |-> ##2 !sched_sleep_o)
  else $error("vg_pwr_schwake_chk: selector still asleep 2 cycles after its wake time");

  a_step_wakes :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      ptp_step_i |-> !sched_sleep_o ##1 !sched_sleep_o)
  else $error("vg_pwr_schwake_chk: selector asleep at a PTP time step");

  a_step_kept :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      ptp_step_i && !sel_cg_en_i && sel_sched_idle_i |=> sel_ptp_step_o)
  else $error("vg_pwr_schwake_chk: a step to a stopped selector was lost");

  a_step_once :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      sel_ptp_step_o && sel_cg_en_i |=> !sel_ptp_step_o || ptp_step_i)
  else $error("vg_pwr_schwake_chk: a delivered step repeated");

  a_step_cause :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      sel_ptp_step_o |-> ptp_step_i || $past(
      sel_ptp_step_o
  ) || $past(
      ptp_step_i
  ))
  else $error("vg_pwr_schwake_chk: a step to the selector without a PTP time step");

  c_sleep :
  cover property (@(posedge clk_core_i) disable iff (!rst_core_ni) $rose(sched_sleep_o));
  c_step_kept :
  cover property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      ptp_step_i && !sel_cg_en_i && sel_sched_idle_i);

endmodule
