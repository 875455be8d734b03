// vg_txfr_onestep_chk: assertions for vg_txfr_onestep, bound by module name. Its contract:
// only the beats of a frame's first mPacket (EXPRESS or START) that started with one-step
// enabled can change, and only in correctionField and originTimestamp lanes (beat 2 lanes
// 6-7, beat 3, beat 4 lanes 0-1, beat 6, beat 7 lanes 0-5; untagged and tagged together);
// every other frame, mPacket and beat passes unchanged. Its neighbour's contract: the egress
// time of such a frame is on tx_time_*_i in the cycle of its beat 2.
module vg_txfr_onestep_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cfg_onestep_en_i,
    input logic        s1_pre_i,
    input logic        s1_dat_i,
    input logic [ 2:0] s1_kind_i,
    input logic [63:0] s1_data_i,
    input logic        tx_time_valid_i,
    input logic [63:0] s1_data_o
);

  localparam logic [2:0] KIND_EXPRESS = 3'd0;
  localparam logic [2:0] KIND_START = 3'd1;

  logic       en_q;  // the frame in s1 started with one-step enabled, EXPRESS or START
  int         beat_q;
  logic [7:0] allowed;  // lanes that may change in this beat

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q   <= 1'b0;
      beat_q <= 0;
    end else if (s1_pre_i) begin
      en_q   <= cfg_onestep_en_i && (s1_kind_i == KIND_EXPRESS || s1_kind_i == KIND_START);
      beat_q <= 0;
    end else if (s1_dat_i) begin
      beat_q <= beat_q + 1;
    end
  end

  always_comb begin
    case (beat_q)
      2:       allowed = 8'hC0;
      3:       allowed = 8'hFF;
      4:       allowed = 8'h03;
      6:       allowed = 8'hFF;
      7:       allowed = 8'h3F;
      default: allowed = 8'h00;
    endcase
    if (!en_q) allowed = 8'h00;
  end

  function automatic logic [7:0] changed(logic [63:0] a, logic [63:0] b);
    for (int l = 0; l < 8; l++) changed[l] = (a[8*l+:8] != b[8*l+:8]);
  endfunction

  a_no_change_outside_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (changed(
      s1_data_i, s1_data_o
  ) & ~(s1_dat_i && !s1_pre_i ? allowed : 8'h00)) == 8'h00)
  else $error("vg_txfr_onestep_chk: data changed outside the one-step fields");

  a_time_with_beat2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_dat_i && en_q && beat_q == 2 |-> tx_time_valid_i)
  else $error("vg_txfr_onestep_chk: no egress time with beat 2 of a one-step frame");

endmodule
