`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txq_eng: one TX queue manager output engine (256-bit buffer words to 64-bit beats).
// Function: splits each buffer word into up to four 64-bit beats, lane 0 first; the frame's
// last word ends at the beat that holds byte len-1 (len from the descriptor of that word,
// the final one for a cut-through frame), bytes = ((len-1) mod 8) + 1. Sideband (class,
// timestamp request and ID, length) is taken from the first word and held for the frame
// (the length of an open cut-through frame is its provisional one). A buffer word with
// rd_err_i (the writer aborted an open frame) becomes one eof beat with err. Underrun: once
// the first beat of a cut-through frame (descriptor CT) has left, a cycle with no beat for
// it before its end loads an eof beat with err; the buffer drops the frame (rd_drop_o)
// while it is still open at its writer (open_i) and the last one popped, else the engine
// discards its later words up to its last. Under hold_i (quiesce) no first beat is loaded:
// a popped frame waits at the buffer output, a frame already started finishes.
// Latency: 1 cycle from a buffer word to its first beat (output register).
// Handshake: AXI4-Stream rules on both sides; the buffer word is taken with its last beat;
// rd_ready_o and rd_drop_o depend on tx_ready_i and registers, never on rd_valid_i for
// rd_ready_o. pop_block_o (from registers) is high from a pop until the frame's first word
// has arrived, and while an open cut-through frame's last word has not arrived: no second
// pop is in flight behind a frame that the buffer may still have to drop.
// Reset: asynchronous, active low; no beat pending, no frame.
// Parameters: DESC_W 27 (layout in vg_txq_pkg.vh).
module vg_txq_eng #(
    parameter integer DESC_W = 27
) (
    // clock and reset
    input  wire              clk_i,
    input  wire              rst_ni,
    // quiesce hold: no frame starts on the output
    input  wire              hold_i,
    // pops of this engine (accepted dequeue requests) and the pop block
    input  wire              pop_i,
    output wire              pop_block_o,
    // buffer word stream of one read engine
    input  wire              rd_valid_i,
    output wire              rd_ready_o,
    input  wire [     255:0] rd_data_i,
    input  wire              rd_sof_i,
    input  wire              rd_eof_i,
    input  wire              rd_err_i,
    input  wire [DESC_W-1:0] rd_desc_i,
    output wire              rd_drop_o,
    input  wire              open_i,
    // 64-bit frame stream
    output wire              tx_valid_o,
    input  wire              tx_ready_i,
    output wire [      63:0] tx_data_o,
    output wire [       3:0] tx_bytes_o,
    output wire              tx_sof_o,
    output wire              tx_eof_o,
    output wire [       2:0] tx_cls_o,
    output wire              tx_tsreq_o,
    output wire [       7:0] tx_tsid_o,
    output wire [      13:0] tx_len_o,
    output wire              tx_err_o,
    // a frame ended in error (one cycle)
    output wire              evt_ct_err_o,
    // idle: no pop pending, no frame on the output, and none at the buffer output unless
    // held there (power control)
    output wire              sts_idle_o
);

  `include "vg_mac.vh"
  `include "vg_txq_pkg.vh"

  // Frame sideband: {len, tsid, tsreq, cls}.
  localparam integer SB_CLS_LSB = 0;
  localparam integer SB_TSREQ = SB_CLS_LSB + VG_CLS_W;
  localparam integer SB_TSID_LSB = SB_TSREQ + 1;
  localparam integer SB_LEN_LSB = SB_TSID_LSB + VG_TSID_W;
  localparam integer SB_W = SB_LEN_LSB + VG_LEN_W;
  localparam [1:0] SLOT_LAST = 2'd3;
  localparam [VG_BYTES_W-1:0] BYTES_FULL = 4'd8;
  localparam [VG_BYTES_W-1:0] BYTES_ERR = 4'd1;  // an error beat carries one unused byte

  if (DESC_W != TXQ_DESC_W) begin : g_bad_param
    initial begin
      $display("vg_txq_eng: DESC_W must be 27");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Beat of the current buffer word
  // ---------------------------------------------------------------------------------------
  reg pend_q;  // a pop whose first word has not arrived yet
  reg [1:0] slot_q;  // 64-bit slot of the current word
  reg [1:0] slot_d;
  wire [VG_LEN_W-1:0] len = rd_desc_i[TXQ_DESC_LEN_LSB+:VG_LEN_W];
  // (len - 1) mod 32: byte offset of the last byte inside its 256-bit word.
  wire [4:0] len_m1 = len[4:0] - 1'b1;
  wire [1:0] last_slot = len_m1[4:3];
  wire [VG_BYTES_W-1:0] last_bytes = {1'b0, len_m1[2:0]} + 1'b1;
  wire beat_eof = rd_eof_i & (rd_err_i | (slot_q == last_slot) | (slot_q == SLOT_LAST));
  wire word_end = beat_eof | (slot_q == SLOT_LAST);
  wire beat_sof = rd_sof_i & (slot_q == 2'd0);
  wire [SB_W-1:0] desc_sb = {
    len,
    rd_desc_i[TXQ_DESC_TSID_LSB+:VG_TSID_W],
    rd_desc_i[TXQ_DESC_TSREQ],
    rd_desc_i[TXQ_DESC_CLS_LSB+:VG_CLS_W]
  };

  // ---------------------------------------------------------------------------------------
  // Output register load: a beat of the word, or the error beat of an underrun
  // ---------------------------------------------------------------------------------------
  reg ob_valid_q;
  reg ob_valid_d;
  reg frm_q;  // a frame is on the output: first beat loaded, last one not
  reg frm_d;
  reg ct_q;  // that frame opened before its end (it can underrun)
  reg ct_d;
  reg [SB_W-1:0] side_q;  // sideband of that frame

  reg skip_q;  // after an underrun without a drop: the frame's later words are discarded
  reg skip_d;
  wire ld = ~ob_valid_q | tx_ready_i;
  // a frame's first word waits at the buffer output while the quiesce hold is set
  wire sof_held = hold_i & rd_sof_i & (slot_q == 2'd0) & ~skip_q;
  wire take_beat = ld & rd_valid_i & ~skip_q & ~sof_held;
  wire underrun = ld & frm_q & ct_q & ~rd_valid_i & ~skip_q;
  wire err_beat = take_beat & rd_err_i;

  // The buffer drops the frame only while it is the last one popped and still open.
  assign rd_ready_o = skip_q | (ld & word_end & ~sof_held);
  assign rd_drop_o  = underrun & open_i & ~pend_q;

  always @* begin
    skip_d = skip_q;
    if (underrun & ~rd_drop_o) begin
      skip_d = 1'b1;
    end else if (rd_valid_i & rd_eof_i) begin
      skip_d = 1'b0;
    end
  end

  always @* begin
    slot_d = slot_q;
    if (take_beat) begin
      slot_d = word_end ? 2'd0 : slot_q + 1'b1;
    end
  end

  always @* begin
    ob_valid_d = ob_valid_q;
    frm_d      = frm_q;
    ct_d       = ct_q;
    if (take_beat) begin
      ob_valid_d = 1'b1;
      frm_d      = ~beat_eof;
      if (beat_sof) begin
        ct_d = rd_desc_i[TXQ_DESC_CT];
      end
    end else if (underrun) begin
      ob_valid_d = 1'b1;
      frm_d      = 1'b0;
    end else if (tx_ready_i) begin
      ob_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pop block: from a pop until its first word arrives; while a cut-through frame's last
  // word has not arrived
  // ---------------------------------------------------------------------------------------
  reg  pend_d;
  reg  wait_eof_q;
  reg  wait_eof_d;
  reg  head_seen_q;  // the word at the buffer output has been seen (its arrival counted)
  reg  head_seen_d;
  // A first word arriving: a sof word at the buffer output that was not there before (a
  // sof word can wait there while the output register still holds the previous frame).
  wire arrive_sof = rd_valid_i & rd_sof_i & ~head_seen_q;

  always @* begin
    head_seen_d = head_seen_q;
    if (rd_valid_i & rd_ready_o) begin
      head_seen_d = 1'b0;
    end else if (rd_valid_i) begin
      head_seen_d = 1'b1;
    end
  end

  always @* begin
    pend_d = pend_q;
    if (pop_i) begin
      pend_d = 1'b1;
    end else if (arrive_sof) begin
      pend_d = 1'b0;
    end
  end

  always @* begin
    wait_eof_d = wait_eof_q;
    if (rd_valid_i & rd_eof_i) begin
      wait_eof_d = 1'b0;
    end else if (arrive_sof) begin
      wait_eof_d = rd_desc_i[TXQ_DESC_CT];
    end else if (underrun) begin
      wait_eof_d = 1'b0;
    end
  end

  reg evt_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= 2'd0;
      skip_q      <= 1'b0;
      ob_valid_q  <= 1'b0;
      frm_q       <= 1'b0;
      ct_q        <= 1'b0;
      pend_q      <= 1'b0;
      wait_eof_q  <= 1'b0;
      head_seen_q <= 1'b0;
      evt_q       <= 1'b0;
    end else begin
      slot_q      <= slot_d;
      skip_q      <= skip_d;
      ob_valid_q  <= ob_valid_d;
      frm_q       <= frm_d;
      ct_q        <= ct_d;
      pend_q      <= pend_d;
      wait_eof_q  <= wait_eof_d;
      head_seen_q <= head_seen_d;
      evt_q       <= underrun | err_beat;
    end
  end

  assign pop_block_o  = pend_q | (wait_eof_q & open_i);
  assign evt_ct_err_o = evt_q;

  // ---- power control: idle also with a popped frame held at the buffer output ----
  wire out_quiet = ~pend_q & ~frm_q & ~ob_valid_q & ~skip_q & ~evt_q;
  wire idle_w = out_quiet & ((~wait_eof_q & ~rd_valid_i) | (rd_valid_i & sof_held));

  assign sts_idle_o = idle_w;

  // ---------------------------------------------------------------------------------------
  // Datapath registers: frame sideband and the output beat
  // ---------------------------------------------------------------------------------------
  reg [ VG_DATA_W-1:0] ob_data_q;
  reg [VG_BYTES_W-1:0] ob_bytes_q;
  reg                  ob_sof_q;
  reg                  ob_eof_q;
  reg                  ob_err_q;
  reg [      SB_W-1:0] ob_sb_q;

  always @(posedge clk_i) begin
    if (take_beat && beat_sof) begin
      side_q <= desc_sb;
    end
    if (take_beat) begin
      ob_data_q  <= rd_err_i ? {VG_DATA_W{1'b0}} : rd_data_i[slot_q*64+:64];
      ob_bytes_q <= rd_err_i ? BYTES_ERR : (beat_eof ? last_bytes : BYTES_FULL);
      ob_sb_q    <= beat_sof ? desc_sb : side_q;
    end else if (underrun) begin
      ob_data_q  <= {VG_DATA_W{1'b0}};
      ob_bytes_q <= BYTES_ERR;
      ob_sb_q    <= side_q;
    end
  end

  // Output beat marks: start, end and error (control, reset).
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_sof_q <= 1'b0;
      ob_eof_q <= 1'b0;
      ob_err_q <= 1'b0;
    end else if (take_beat) begin
      ob_sof_q <= beat_sof;
      ob_eof_q <= beat_eof;
      ob_err_q <= rd_err_i;
    end else if (underrun) begin
      ob_sof_q <= 1'b0;
      ob_eof_q <= 1'b1;
      ob_err_q <= 1'b1;
    end
  end

  assign tx_valid_o = ob_valid_q;
  assign tx_data_o  = ob_data_q;
  assign tx_bytes_o = ob_bytes_q;
  assign tx_sof_o   = ob_sof_q;
  assign tx_eof_o   = ob_eof_q;
  assign tx_err_o   = ob_err_q;
  assign tx_cls_o   = ob_sb_q[SB_CLS_LSB+:VG_CLS_W];
  assign tx_tsreq_o = ob_sb_q[SB_TSREQ];
  assign tx_tsid_o  = ob_sb_q[SB_TSID_LSB+:VG_TSID_W];
  assign tx_len_o   = ob_sb_q[SB_LEN_LSB+:VG_LEN_W];

endmodule
`resetall
