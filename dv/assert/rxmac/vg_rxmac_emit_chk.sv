// vg_rxmac_emit_chk: assertions for the RX MAC end-of-frame and FCS-strip stage, bound by
// module name. A held beat that is not the last sees a word of its own frame next; a held
// beat is full unless it is the last; the late FCS path is used only on eof beats; the
// eof beat of a cut frame waits only while the frame goes on (no delivered word, no start)
// and only as a held eof.
module vg_rxmac_emit_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       w_vld_i,
    input logic       w_done_i,
    input logic       w_sof_i,
    input logic       h_vld_q,
    input logic       h_eof_q,
    input logic       h_wait_q,
    input logic [3:0] h_bytes_q,
    input logic       e_vld_q,
    input logic       e_eof_q,
    input logic       e_late_q
);

  a_hold_sees_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      h_vld_q && !h_eof_q |-> (w_vld_i || w_done_i) && !w_sof_i)
  else $error("vg_rxmac_emit_chk: held beat without a following word of its frame");

  a_hold_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_vld_q && !h_eof_q |-> h_bytes_q == 4'd8)
  else $error("vg_rxmac_emit_chk: partial beat held as not last");

  a_wait_no_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      h_wait_q |-> h_vld_q && h_eof_q && !w_vld_i)
  else $error("vg_rxmac_emit_chk: delivered word while a cut frame's last beat waits");

  a_late_on_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_vld_q && e_late_q |-> e_eof_q)
  else $error("vg_rxmac_emit_chk: late FCS result on a beat that is not eof");

endmodule
