// vg_txq_eng_chk: assertions for vg_txq_eng, bound by module name.
// Both sides follow the AXI4-Stream hold rule; output beats carry 1..8 bytes, 8 except on
// eof; frames are whole (sof after eof) with constant sideband; inside a frame the output
// has a beat in every cycle: a stored frame's words always come in time, and a cut-through
// frame that runs dry ends with an eof beat carrying err instead; err only on an eof beat
// and only on a cut-through frame; a good frame's byte count equals its length field (at
// most the provisional length for a cut-through frame);
// every pop gives exactly one eof beat; no pop while the engine blocks pops; a drop is
// followed by the error beat, and the buffer sends no word between a drop and the next pop.
// Under the quiesce hold no frame starts: a first beat appears only if it was there before.
module vg_txq_eng_chk #(
    parameter int DESC_W = 27
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              hold_i,
    input logic              pop_i,
    input logic              pop_block_o,
    input logic              rd_valid_i,
    input logic              rd_ready_o,
    input logic [     255:0] rd_data_i,
    input logic              rd_sof_i,
    input logic              rd_eof_i,
    input logic              rd_err_i,
    input logic [DESC_W-1:0] rd_desc_i,
    input logic              rd_drop_o,
    input logic              tx_valid_o,
    input logic              tx_ready_i,
    input logic [      63:0] tx_data_o,
    input logic [       3:0] tx_bytes_o,
    input logic              tx_sof_o,
    input logic              tx_eof_o,
    input logic [       2:0] tx_cls_o,
    input logic              tx_tsreq_o,
    input logic [       7:0] tx_tsid_o,
    input logic [      13:0] tx_len_o,
    input logic              tx_err_o,
    input logic              evt_ct_err_o,
    // the engine's label of the frame on its output: it opened before its end
    input logic              ct_q
);

  logic        fire;
  logic        in_frame_q;
  logic [14:0] bytes_q;  // bytes of the frame before this beat
  logic [25:0] side_q;  // {cls, tsreq, tsid, len} of the frame
  logic [25:0] side;
  logic [ 2:0] pending_q;  // frames popped whose eof beat has not left
  logic        dropped_q;  // a drop was given and no pop followed yet

  assign fire = tx_valid_o && tx_ready_i;
  assign side = {tx_cls_o, tx_tsreq_o, tx_tsid_o, tx_len_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      bytes_q    <= '0;
      side_q     <= '0;
      pending_q  <= '0;
      dropped_q  <= 1'b0;
    end else begin
      if (fire) begin
        in_frame_q <= !tx_eof_o;
        bytes_q    <= tx_eof_o ? 15'd0 : bytes_q + 15'(tx_bytes_o);
        if (tx_sof_o) side_q <= side;
      end
      pending_q <= pending_q + 3'(pop_i) - 3'(fire && tx_eof_o);
      if (pop_i) dropped_q <= 1'b0;
      else if (rd_drop_o) dropped_q <= 1'b1;
    end
  end

  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && !rd_ready_o |=> rd_valid_i && $stable(
      {rd_data_i, rd_sof_i, rd_eof_i, rd_err_i, rd_desc_i}
  ))
  else $error("vg_txq_eng_chk: buffer word changed while not taken");

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
      {tx_data_o, tx_bytes_o, tx_sof_o, tx_eof_o, side, tx_err_o}
  ))
  else $error("vg_txq_eng_chk: output beat changed while not taken");

  a_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o |-> tx_bytes_o >= 4'd1 && tx_bytes_o <= 4'd8 && (tx_eof_o || tx_bytes_o == 4'd8))
  else $error("vg_txq_eng_chk: illegal byte count %0d", tx_bytes_o);

  a_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> tx_sof_o == !in_frame_q)
  else $error("vg_txq_eng_chk: sof out of place");

  a_side_const :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire && !tx_sof_o |-> side == side_q)
  else $error("vg_txq_eng_chk: frame sideband changed inside a frame");

  a_no_gap_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame_q && !ct_q |-> tx_valid_o)
  else $error("vg_txq_eng_chk: no beat inside a stored frame (its next word came late)");

  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame_q && ct_q |-> tx_valid_o)
  else $error("vg_txq_eng_chk: no beat inside a cut-through frame (an underrun must end it)");

  a_err_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_o && tx_err_o |-> tx_eof_o)
  else $error("vg_txq_eng_chk: err on a beat that is not the frame's last");

  a_err_ct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_o && tx_err_o |-> ct_q)
  else $error("vg_txq_eng_chk: err on a store-and-forward frame");

  a_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && tx_eof_o && !tx_err_o && !ct_q |-> bytes_q + 15'(tx_bytes_o) == 15'(tx_len_o))
  else $error("vg_txq_eng_chk: frame byte count differs from its length field");

  a_len_ct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && tx_eof_o && !tx_err_o && ct_q |-> bytes_q + 15'(tx_bytes_o) <= 15'(tx_len_o))
  else $error("vg_txq_eng_chk: cut-through frame longer than its provisional length");

  a_eof_of_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire && tx_eof_o |-> pending_q != 3'd0)
  else $error("vg_txq_eng_chk: an eof beat without a popped frame");

  // At most: one frame whose eof beat waits on the output, one in the prefetch, one popped.
  a_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= 3'd3)
  else $error("vg_txq_eng_chk: more than three popped frames without their eof beat");

  a_pop_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !pop_block_o)
  else $error("vg_txq_eng_chk: pop while the engine blocks pops");

  a_drop_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_drop_o |=> tx_valid_o && tx_eof_o && tx_err_o)
  else $error("vg_txq_eng_chk: a drop not followed by the error beat");

  a_hold_no_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i && !(tx_valid_o && tx_sof_o) |=> !(tx_valid_o && tx_sof_o))
  else $error("vg_txq_eng_chk: a frame started on the output under the quiesce hold");

  a_drop_no_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_q |-> !rd_valid_i)
  else $error("vg_txq_eng_chk: buffer word of a dropped frame");

endmodule
