`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_tsu_txoff: TX egress offsets of the two /S/ lanes, {ns[31:0], fraction[31:0]}.
// Function: off_l0_o = (N_LANE0 + TX delay) x increment / 64 + cfg_egress_lat_ns_i, and
// off_l4_o likewise with N_LANE4, the counts in 1/64 core cycle (the TX delay counts as 0
// without tx_delay_valid_i). Every input is quasi-static, so one vg_tsu_mul serves both
// lanes on alternate cycles and each offset is rebuilt every 4 cycles.
// Latency: an input change shows on both offsets within 5 cycles.
// Handshake: none. Clock domain: clk_i (core).
// Reset: asynchronous, active low; lane toggle and offsets clear (offsets valid 4 cycles
// after reset).
// Parameters: N_LANE0, N_LANE4 in 0 .. 2^14 - 4096 (room for the 12-bit delay).
module vg_tsu_txoff #(
    parameter integer N_LANE0 = 0,
    parameter integer N_LANE4 = 0
) (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // quasi-static operands
    input  wire [ 7:0] incr_ns_i,
    input  wire [31:0] incr_frac_i,
    input  wire [15:0] cfg_egress_lat_ns_i,
    input  wire [11:0] tx_delay_i,           // 1/64 core cycle, scr_blk_q to the PMA
    input  wire        tx_delay_valid_i,
    // offsets per lane
    output wire [63:0] off_l0_o,
    output wire [63:0] off_l4_o
);

  `include "vg_tstag.vh"

  localparam integer N_W = 14;  // multiplier count, 1/64 core cycle
  localparam integer N_MAX = (1 << N_W) - (1 << VG_TS_DLY_W);
  localparam [N_W-1:0] N_L0 = N_LANE0[N_W-1:0];
  localparam [N_W-1:0] N_L4 = N_LANE4[N_W-1:0];

  // ---- elaboration checks ----
  generate
    if (N_LANE0 < 0 || N_LANE0 > N_MAX || N_LANE4 < 0 || N_LANE4 > N_MAX) begin : g_bad_n
      initial begin
        $display("vg_tsu_txoff: N_LANE0 and N_LANE4 must be 0 .. 2^14 - 4096");
        $finish;
      end
    end
  endgenerate

  reg            lane_sel_q;  // lane of the operands entering the multiplier
  reg            lane_s1_q;
  reg            lane_s2_q;
  reg  [   63:0] off_l0_q;
  reg  [   63:0] off_l4_q;
  reg  [N_W-1:0] n_sel;
  wire [N_W-1:0] n_dly;
  wire           mul_valid;
  wire [   63:0] mul_prod;

  assign n_dly = tx_delay_valid_i ? {{(N_W - VG_TS_DLY_W) {1'b0}}, tx_delay_i} : {N_W{1'b0}};

  always @* begin
    n_sel = n_dly + (lane_sel_q ? N_L4 : N_L0);
  end

  vg_tsu_mul #(
      .N_W(N_W)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (1'b1),
      .n_i        (n_sel),
      .incr_ns_i  (incr_ns_i),
      .incr_frac_i(incr_frac_i),
      .lat_ns_i   (cfg_egress_lat_ns_i),
      .valid_o    (mul_valid),
      .prod_o     (mul_prod)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sel_q <= 1'b0;
      lane_s1_q  <= 1'b0;
      lane_s2_q  <= 1'b0;
      off_l0_q   <= 64'd0;
      off_l4_q   <= 64'd0;
    end else begin
      lane_sel_q <= ~lane_sel_q;
      lane_s1_q  <= lane_sel_q;
      lane_s2_q  <= lane_s1_q;
      if (mul_valid && !lane_s2_q) begin
        off_l0_q <= mul_prod;
      end
      if (mul_valid && lane_s2_q) begin
        off_l4_q <= mul_prod;
      end
    end
  end

  assign off_l0_o = off_l0_q;
  assign off_l4_o = off_l4_q;

endmodule
`resetall
