// vg_txfr_sof_chk: assertions on the framer's early start-of-frame event, bound to
// vg_txfr_top by module name. Contract toward the time-stamp unit: evt_sof_o comes 2
// cycles before evt_sfd_o at lane offset 0 (sof_off4_o low, /S/ on lane 0) and 3 cycles
// before it at offset 4 (/S/ on lane 4); every evt_sfd_o has its early event.
module vg_txfr_sof_chk (
    input logic       clk_core_i,
    input logic       rst_core_ni,
    input logic       evt_sof_o,
    input logic       sof_off4_o,
    input logic       evt_sfd_o,
    input logic [2:0] sfd_lane_o
);

  a_sof_then_sfd0 :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      evt_sof_o && !sof_off4_o |-> ##2 evt_sfd_o && sfd_lane_o == 3'd0)
  else $error("vg_txfr_sof_chk: no SFD event at lane 0 two cycles after the early event");

  a_sof_then_sfd4 :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      evt_sof_o && sof_off4_o |-> ##3 evt_sfd_o && sfd_lane_o == 3'd4)
  else $error("vg_txfr_sof_chk: no SFD event at lane 4 three cycles after the early event");

  a_sfd_has_sof :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) evt_sfd_o |-> ($past(
      evt_sof_o, 2
  ) && !$past(
      sof_off4_o, 2
  )) || ($past(
      evt_sof_o, 3
  ) && $past(
      sof_off4_o, 3
  )))
  else $error("vg_txfr_sof_chk: SFD event without its early start-of-frame event");

endmodule
