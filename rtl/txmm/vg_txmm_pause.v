`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txmm_pause: class pause of the TX MAC merge after its reaction time.
// Function: per class, counts the consecutive cycles fc_pause_i has been high, saturating at
// PAUSE_REACT. held_o[c] is set while class c has been paused in each of the last
// PAUSE_REACT cycles; the merge then takes no first beat of class c. A frame that the
// selector popped before the pause and that flows on reaches the merge well within that
// time and goes (its class's other frames stop at the selector); a frame that was held
// meanwhile (the quiesce hold, a long frame of the other input) waits until the pause ends.
// held_nx_o is the value of the next cycle, for the merge's go registers.
// Latency: a pause high in cycles t-PAUSE_REACT..t-1 sets held_o in cycle t; a pause low in
// cycle t clears it in cycle t+1.
// Handshake: none.
// Clock domain: clk_i. Reset: asynchronous, active low; no class held.
// Parameters: NUM_CLASSES 2..8 (checked by vg_txmm_top).
module vg_txmm_pause #(
    parameter integer NUM_CLASSES = 8
) (
    // clock and reset
    input  wire                   clk_i,
    input  wire                   rst_ni,
    // class pause from the RX MAC (level, bit c = class c)
    input  wire [NUM_CLASSES-1:0] fc_pause_i,
    // class paused for the reaction time: in this cycle (register) and in the next one
    output wire [            7:0] held_o,
    output wire [            7:0] held_nx_o
);

  localparam integer NCLS = 8;
  localparam integer CNT_W = 7;
  // reaction time in core cycles: more than the pop of a frame to its first beat at the
  // merge while nothing holds it (selector, read engine, the rest of the frame ahead of it
  // in the engine's output), well inside the pause reaction allowance of IEEE 802.3 Annex 31B
  localparam [CNT_W-1:0] PAUSE_REACT = 7'd64;

  wire [      NCLS-1:0] pause8;
  reg  [NCLS*CNT_W-1:0] cnt_q;
  reg  [NCLS*CNT_W-1:0] cnt_d;
  reg  [      NCLS-1:0] held_q;
  reg  [      NCLS-1:0] held_d;

  generate
    if (NUM_CLASSES < NCLS) begin : g_pause_ext
      assign pause8 = {{(NCLS - NUM_CLASSES) {1'b0}}, fc_pause_i};
    end else begin : g_pause_all
      assign pause8 = fc_pause_i[NCLS-1:0];
    end
  endgenerate

  // ---- consecutive paused cycles per class ----
  always @* begin : p_cnt
    integer c;
    for (c = 0; c < NCLS; c = c + 1) begin
      if (!pause8[c]) begin
        cnt_d[CNT_W*c+:CNT_W] = {CNT_W{1'b0}};
      end else if (held_q[c]) begin
        cnt_d[CNT_W*c+:CNT_W] = PAUSE_REACT;
      end else begin
        cnt_d[CNT_W*c+:CNT_W] = cnt_q[CNT_W*c+:CNT_W] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      held_d[c] = (cnt_d[CNT_W*c+:CNT_W] == PAUSE_REACT);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= {NCLS * CNT_W{1'b0}};
      held_q <= {NCLS{1'b0}};
    end else begin
      cnt_q  <= cnt_d;
      held_q <= held_d;
    end
  end

  assign held_o    = held_q;
  assign held_nx_o = held_d;

endmodule
`resetall
