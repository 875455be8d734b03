// vg_rxmac_track_chk: assertions for the RX MAC frame tracker, bound by module name.
// A start finds the frame in progress ending in the same word; a frame is never
// collected and past its cut at once; s3 words carry 1..8 octets and a partial word ends
// the frame; a frame never exceeds the maximum length sampled at its start.
module vg_rxmac_track_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] ctl_pos_i,
    input logic        start_i,
    input logic        in_frame_q,
    input logic        ext_q,
    input logic        w_vld_o,
    input logic [ 3:0] w_bytes_o,
    input logic        w_done_o,
    input logic [13:0] rem_q
);

  a_start_ends_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && in_frame_q |-> ctl_pos_i != 4'd8)
  else $error("vg_rxmac_track_chk: start while a frame continues");

  a_pos_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_pos_i <= 4'd8)
  else $error("vg_rxmac_track_chk: control lane position %0d", ctl_pos_i);

  a_state_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_frame_q && ext_q))
  else $error("vg_rxmac_track_chk: collecting and past a cut at once");

  a_word_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_vld_o |-> w_bytes_o >= 4'd1 && w_bytes_o <= 4'd8)
  else $error("vg_rxmac_track_chk: word with %0d octets", w_bytes_o);

  a_partial_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_vld_o && w_bytes_o != 4'd8 |-> w_done_o)
  else $error("vg_rxmac_track_chk: partial word inside a frame");

  // rem_q counts down from the maximum; a wrap would mean octets past the maximum
  a_rem_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame_q && $past(
      in_frame_q
  ) && !$past(
      start_i
  ) |-> rem_q <= $past(
      rem_q
  ))
  else $error("vg_rxmac_track_chk: remaining length wrapped");

endmodule
