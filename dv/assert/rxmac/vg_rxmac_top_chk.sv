// vg_rxmac_top_chk: assertions on the RX MAC output stream, bound by module name.
// Per context (rx_ctx_o: 0 express, 1 preemptable) each frame is well formed: its first
// beat and only it has sof, a new sof follows only that context's eof, bytes is 1..8 and
// below 8 only on eof (an eof of 0 octets only for a discarded reassembly), and the
// length on eof equals the octets delivered in that context and stays within the maximum
// (4 octets more with an 802.1Q tag) once cfg_max_frame_len_i has been stable for longer
// than a frame. Express frames are on consecutive cycles (only the eof beat of a frame cut
// at the maximum waits for the frame's end on the line), so the contexts interleave only
// between express frames, at preemptable fragment boundaries. The reassembly status is
// only on context 1. Controls are known, and length and status on every eof beat.
module vg_rxmac_top_chk (
    input logic        clk_core_i,
    input logic        rst_core_ni,
    input logic [13:0] cfg_max_frame_len_i,
    input logic        rx_valid_o,
    input logic        rx_ctx_o,
    input logic [ 3:0] rx_bytes_o,
    input logic        rx_sof_o,
    input logic        rx_eof_o,
    input logic [13:0] rx_len_o,
    input logic [ 8:0] rx_stat_o
);

  localparam int STABLE_CYCLES = 4095;  // longer than a 16383-octet frame and the latency
  localparam int STAT_REASM = 4;
  localparam int STAT_VLAN = 5;

  logic [1:0] in_frame_q;  // per context: a sof beat was seen and its eof not yet
  logic [13:0] octets_q[2];  // per context: octets of the frame before this beat
  logic [11:0] stable_q;  // cycles since cfg_max_frame_len_i changed, saturating
  logic [13:0] max_q;
  logic [13:0] max_sof_q;  // cfg_max_frame_len_i at the express frame's sof beat
  logic in_cur;
  logic [13:0] oct_cur;

  assign in_cur  = in_frame_q[rx_ctx_o];
  assign oct_cur = octets_q[rx_ctx_o];

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      in_frame_q  <= '0;
      octets_q[0] <= '0;
      octets_q[1] <= '0;
      stable_q    <= '0;
      max_q       <= '0;
      max_sof_q   <= '0;
    end else begin
      if (rx_valid_o && !$isunknown(rx_ctx_o)) begin
        in_frame_q[rx_ctx_o] <= !rx_eof_o;
        octets_q[rx_ctx_o]   <= rx_eof_o ? 14'd0 : (rx_sof_o ? 14'd0 : oct_cur) + 14'(rx_bytes_o);
      end
      max_q <= cfg_max_frame_len_i;
      if (rx_valid_o && rx_sof_o && !rx_ctx_o) max_sof_q <= cfg_max_frame_len_i;
      stable_q <= (cfg_max_frame_len_i != max_q) ? '0 :
          (stable_q == 12'(STABLE_CYCLES) ? stable_q : stable_q + 12'd1);
    end
  end

  a_valid_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(rx_valid_o))
  else $error("vg_rxmac_top_chk: unknown rx_valid_o");

  a_ctrl_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) rx_valid_o |-> !$isunknown(
      {rx_ctx_o, rx_sof_o, rx_eof_o, rx_bytes_o}
  ))
  else $error("vg_rxmac_top_chk: unknown ctx, sof, eof or bytes on a beat");

  a_status_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o && rx_eof_o |-> !$isunknown(
      {rx_len_o, rx_stat_o}
  ))
  else $error("vg_rxmac_top_chk: unknown length or status on an eof beat");

  a_bytes_range :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o |-> (rx_bytes_o >= 4'd1 && rx_bytes_o <= 4'd8) ||
      (rx_bytes_o == 4'd0 && rx_eof_o && rx_ctx_o && !rx_sof_o && rx_stat_o[STAT_REASM]))
  else $error("vg_rxmac_top_chk: bytes %0d outside 1..8", rx_bytes_o);

  a_partial_only_eof :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o && rx_bytes_o != 4'd8 |-> rx_eof_o)
  else $error("vg_rxmac_top_chk: partial beat without eof");

  a_sof_outside :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o |-> (rx_sof_o == !in_cur))
  else
    $error(
        "vg_rxmac_top_chk: sof inside a frame or missing at a frame start (context %0d)", rx_ctx_o
    );

  // a gap is allowed only before the last beat of a frame cut at the maximum (the beat
  // that holds the maximum's last octet, 4 more with a tag; the maximum as at the sof beat)
  a_express_no_gap :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      in_frame_q[0] && octets_q[0] + 14'd12 < max_sof_q |-> rx_valid_o && !rx_ctx_o)
  else $error("vg_rxmac_top_chk: gap or preemptable beat inside an express frame");

  a_reasm_ctx1 :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o && rx_eof_o && !rx_ctx_o |-> !rx_stat_o[STAT_REASM])
  else $error("vg_rxmac_top_chk: reassembly status on an express frame");

  a_len_octets :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o && rx_eof_o |->
      rx_len_o == (rx_sof_o ? 14'd0 : oct_cur) + 14'(rx_bytes_o))
  else $error("vg_rxmac_top_chk: length %0d differs from the octets delivered", rx_len_o);

  a_len_max :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      rx_valid_o && rx_eof_o && stable_q == 12'(STABLE_CYCLES) |->
      rx_len_o <= cfg_max_frame_len_i + (rx_stat_o[STAT_VLAN] ? 14'd4 : 14'd0))
  else $error("vg_rxmac_top_chk: length %0d above the maximum", rx_len_o);

endmodule
