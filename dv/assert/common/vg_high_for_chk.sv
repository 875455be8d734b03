// vg_high_for_chk: assertions for vg_high_for, bound by module name.
// Per bit, from a window of the last CYCLES input samples (a shift register, not a
// count): long_o is high exactly when the input was high in each of the last CYCLES cycles
// since reset, and long_nx_o is the value long_o takes in the next cycle.
module vg_high_for_chk #(
    parameter int WIDTH  = 8,
    parameter int CYCLES = 64
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] lvl_i,
    input logic [WIDTH-1:0] long_o,
    input logic [WIDTH-1:0] long_nx_o
);

  // win_q[i][k]: lvl_i[i] k + 1 cycles ago; seen_q: cycles since reset, saturating
  logic        [CYCLES-1:0] win_q  [WIDTH];
  int unsigned              seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WIDTH; i++) win_q[i] <= '0;
      seen_q <= 0;
    end else begin
      for (int i = 0; i < WIDTH; i++) win_q[i] <= {win_q[i][CYCLES-2:0], lvl_i[i]};
      if (seen_q < CYCLES) seen_q <= seen_q + 1;
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    a_long :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        long_o[i] == ((seen_q >= CYCLES) && (&win_q[i])))
    else
      $error(
          "vg_high_for_chk: bit %0d long_o %b against the last %0d samples", i, long_o[i], CYCLES
      );

    a_long_nx :
    assert property (@(posedge clk_i) disable iff (!rst_ni) long_nx_o[i] |=> long_o[i])
    else $error("vg_high_for_chk: bit %0d long_nx_o not followed by long_o", i);

    a_long_nx_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !long_nx_o[i] |=> !long_o[i])
    else $error("vg_high_for_chk: bit %0d long_o high after long_nx_o low", i);
  end

endmodule
