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
  localparam integer PAUSE_REACT = 64;

  wire [NCLS-1:0] pause8;

  generate
    if (NUM_CLASSES < NCLS) begin : g_pause_ext
      assign pause8 = {{(NCLS - NUM_CLASSES) {1'b0}}, fc_pause_i};
    end else begin : g_pause_all
      assign pause8 = fc_pause_i[NCLS-1:0];
    end
  endgenerate

  vg_high_for #(
      .WIDTH (NCLS),
      .CYCLES(PAUSE_REACT)
  ) u_react (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lvl_i    (pause8),
      .long_o   (held_o),
      .long_nx_o(held_nx_o)
  );

endmodule
`resetall
