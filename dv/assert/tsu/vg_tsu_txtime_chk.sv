// vg_tsu_txtime_chk: assertions for vg_tsu_txtime, bound by module name. Its contract
// toward the framer's one-step rewrite: every early start-of-frame event gets its egress
// time exactly 3 cycles later, and no time comes without an event; the nanoseconds are
// normalized (below 10^9).
module vg_tsu_txtime_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        evt_sof_i,
    input logic        tx_time_valid_o,
    input logic [29:0] tx_time_ns_o
);

  a_time_after_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_sof_i |-> ##3 tx_time_valid_o)
  else $error("vg_tsu_txtime_chk: no egress time 3 cycles after an early event");

  a_no_time_without_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_time_valid_o |-> $past(evt_sof_i, 3))
  else $error("vg_tsu_txtime_chk: egress time without an early event");

  a_ns_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_time_valid_o |-> tx_time_ns_o < 30'd1_000_000_000)
  else $error("vg_tsu_txtime_chk: egress time ns not normalized");

endmodule
