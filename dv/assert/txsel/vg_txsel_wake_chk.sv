// vg_txsel_wake_chk: assertions for vg_txsel_wake, bound by module name: the contract of the
// selector's schedule idle and wake time toward power control. sched_idle_o rises only
// after idle_i has held for the settle time and falls the cycle after idle_i falls; while
// it is high the wake time holds (power control compares a settled value); outputs known.
module vg_txsel_wake_chk (
    input logic        clk_core_i,
    input logic        rst_core_ni,
    input logic        idle_i,
    input logic        sched_idle_o,
    input logic [47:0] wake_sec_o,
    input logic [29:0] wake_ns_o
);

  a_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(sched_idle_o))
  else $error("vg_txsel_wake_chk: schedule idle unknown");

  a_settled :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) $rose(
      sched_idle_o
  ) |-> $past(
      idle_i, 1
  ) && $past(
      idle_i, 2
  ) && $past(
      idle_i, 3
  ) && $past(
      idle_i, 4
  ) && $past(
      idle_i, 5
  ) && $past(
      idle_i, 6
  ))
  else $error("vg_txsel_wake_chk: schedule idle before the wake time settled");

  a_falls :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !idle_i |=> !sched_idle_o)
  else $error("vg_txsel_wake_chk: schedule idle held after the selector had work");

  a_wake_stable :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) sched_idle_o && $past(
      sched_idle_o
  ) |-> $stable(
      {wake_sec_o, wake_ns_o}
  ) && !$isunknown(
      {wake_sec_o, wake_ns_o}
  ))
  else $error("vg_txsel_wake_chk: wake time changed while reported idle");

endmodule
