`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_high_for: per bit, detects a level held high for a number of cycles.
// Function: bit i counts the consecutive cycles lvl_i[i] has been high, saturating at
// CYCLES; long_o[i] is high while lvl_i[i] has been high in each of the last CYCLES cycles,
// long_nx_o[i] is its value of the next cycle (for a register that must follow it without
// delay). A low cycle clears the count.
// Latency: lvl_i high in cycles t-CYCLES..t-1 sets long_o in cycle t; lvl_i low in cycle t
// clears it in cycle t+1 (long_nx_o in cycle t).
// Handshake: none.
// Clock domain: clk_i. Reset: asynchronous, active low; every count 0.
// Parameters: WIDTH 1..64 bits, CYCLES 1..255.
module vg_high_for #(
    parameter integer WIDTH  = 8,
    parameter integer CYCLES = 64
) (
    // clock and reset
    input  wire             clk_i,
    input  wire             rst_ni,
    // levels, bit i independent of the others
    input  wire [WIDTH-1:0] lvl_i,
    // held high for CYCLES cycles: this cycle, and the next
    output wire [WIDTH-1:0] long_o,
    output wire [WIDTH-1:0] long_nx_o
);

  localparam integer CNT_W = (CYCLES < 2) ? 1 : $clog2(CYCLES + 1);
  localparam [CNT_W-1:0] CNT_MAX = CYCLES[CNT_W-1:0];

  generate
    if ((WIDTH < 1) || (WIDTH > 64) || (CYCLES < 1) || (CYCLES > 255)) begin : g_bad_param
      initial begin
        $display("vg_high_for: WIDTH must be 1..64 and CYCLES 1..255");
        $finish;
      end
      vg_high_for_bad_param u_bad ();
    end
  endgenerate

  reg [WIDTH*CNT_W-1:0] cnt_q;
  reg [WIDTH*CNT_W-1:0] cnt_d;
  reg [      WIDTH-1:0] long_q;
  reg [      WIDTH-1:0] long_d;

  // next count per bit: cleared by a low cycle, held at CNT_MAX, else one more
  always @* begin : p_cnt
    integer i;
    for (i = 0; i < WIDTH; i = i + 1) begin
      if (!lvl_i[i]) begin
        cnt_d[CNT_W*i+:CNT_W] = {CNT_W{1'b0}};
      end else if (long_q[i]) begin
        cnt_d[CNT_W*i+:CNT_W] = CNT_MAX;
      end else begin
        cnt_d[CNT_W*i+:CNT_W] = cnt_q[CNT_W*i+:CNT_W] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      long_d[i] = (cnt_d[CNT_W*i+:CNT_W] == CNT_MAX);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= {(WIDTH * CNT_W) {1'b0}};
      long_q <= {WIDTH{1'b0}};
    end else begin
      cnt_q  <= cnt_d;
      long_q <= long_d;
    end
  end

  assign long_o    = long_q;
  assign long_nx_o = long_d;

endmodule
`resetall
