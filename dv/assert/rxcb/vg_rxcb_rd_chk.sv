// vg_rxcb_rd_chk: assertions for vg_rxcb_rd, bound by module name.
// The count of words committed toward the host: a word is written to the host FIFO only
// while it is counted; when the one frame in flight ends, exactly its eof word is left;
// every popped frame has 1..512 words. A pop happens only two cycles after a pick that saw
// at most CMT_MAX committed words. Under the quiesce hold no new pop request rises once the
// hold has been seen for a cycle; quiet means no pick, request or word in flight. All state
// is known.
module vg_rxcb_rd_chk #(
    parameter int CW      = 12,
    parameter int FW_W    = 10,
    parameter int FIFO_LW = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               hold_i,
    input logic               sts_quiet_o,
    input logic               rd_req_valid_o,
    input logic               pop,
    input logic               pick_q,
    input logic               pick_d,
    input logic               cmt_low,
    input logic               fifo_wr,
    input logic               rd_eof_i,
    input logic               wr_q,
    input logic [     CW-1:0] infl_q,
    input logic [   FW_W-1:0] req_words_q,
    input logic [FIFO_LW-1:0] lvl_q
);

  // Frames popped and not yet ended at the host FIFO (checker model, counted by frames).
  int unsigned frames_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frames_q <= 0;
    else frames_q <= frames_q + (pop ? 1 : 0) - ((fifo_wr && rd_eof_i) ? 1 : 0);
  end

  a_hold_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && $past(
      hold_i
  ) && !rd_req_valid_o |=> !rd_req_valid_o)
  else $error("vg_rxcb_rd_chk: pop request under the quiesce hold");

  a_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_quiet_o |-> !rd_req_valid_o && !fifo_wr && frames_q == 0)
  else $error("vg_rxcb_rd_chk: quiet with a request or a frame in flight");

  a_wr_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_q |-> infl_q != '0)
  else $error("vg_rxcb_rd_chk: host FIFO write of a word not counted as in flight");

  a_wr_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_wr |-> frames_q != 0)
  else $error("vg_rxcb_rd_chk: host FIFO write outside a popped frame");

  // infl_q holds the writes up to two cycles back; the write of the previous cycle is in
  // wr_q. With one frame in flight, its eof word is the last word counted.
  a_eof_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_wr && rd_eof_i && frames_q == 1 |-> infl_q - CW'(wr_q) == CW'(1))
  else $error("vg_rxcb_rd_chk: %0d words in flight at the eof of the last frame", infl_q);

  a_words_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> req_words_q != '0 && req_words_q <= FW_W'(512))
  else $error("vg_rxcb_rd_chk: popped frame of %0d words", req_words_q);

  a_pick_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_d |-> cmt_low)
  else $error("vg_rxcb_rd_chk: pick with more than the allowed words toward the host");

  a_pop_after_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> $past(pick_q))
  else $error("vg_rxcb_rd_chk: pop not preceded by a pick");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {infl_q, wr_q, lvl_q, pick_q}
  ))
  else $error("vg_rxcb_rd_chk: counter state unknown");

endmodule
