// vg_rxmac_stat_chk: assertions for the RX MAC frame record, bound by module name. A
// record of a frame without a beat that waits for a free cycle is never overwritten by
// another before it is sent; every eof beat with octets gives a record in the next cycle;
// a record has at most one of oversize, jabber, undersize and fragment.
module vg_rxmac_stat_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       eof_beat,
    input logic       zero_rec,
    input logic       pend_q,
    input logic       stat_rx_valid_o,
    input logic [3:0] size_flags        // oversize, jabber, undersize, fragment
);

  a_pend_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q |-> !(eof_beat && zero_rec))
  else $error("vg_rxmac_stat_chk: a waiting record would be overwritten");

  a_eof_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eof_beat |=> stat_rx_valid_o)
  else $error("vg_rxmac_stat_chk: eof beat without a record");

  a_size_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_rx_valid_o |-> $countones(
      size_flags
  ) <= 1)
  else $error("vg_rxmac_stat_chk: more than one size class in a record");

endmodule
