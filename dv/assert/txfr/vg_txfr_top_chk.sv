// vg_txfr_top_chk: assertions for vg_txfr_top, bound by module name.
// Input stream: AXI4-Stream hold rule, legal byte counts, one frame at a time (sof only
// after an eof). XGMII output: known, /S/ only on lane 0 or 4 and at most one per word,
// /S/ and /T/ alternate (one frame at a time), only /E/ or /T/ as control inside a frame,
// at least five gap octets from /T/ to the next /S/ (cfg_ipg_bytes_i of 8 less a deficit
// of 3), and five preamble octets 0x55 after /S/ (then SMD-C or preamble, then SFD/SMD).
// Error ends: the word after a word that holds /E/ (an error block for the PCS, which
// would send an S block after it as EBLOCK_T) carries no /S/. Class pause: no first beat of
// a data frame (EXPRESS or START, other than the merge's MAC control frames) is taken
// while its class has been paused for the framer's reaction time (96 cycles) before the
// start slot.
module vg_txfr_top_chk (
    input logic        clk_core_i,
    input logic        rst_core_ni,
    input logic        mac_valid_i,
    input logic        mac_ready_o,
    input logic [63:0] mac_data_i,
    input logic [ 3:0] mac_bytes_i,
    input logic        mac_sof_i,
    input logic        mac_eof_i,
    input logic        mac_err_i,
    input logic [ 2:0] mac_cls_i,
    input logic [ 2:0] mac_kind_i,
    input logic [ 7:0] fc_pause_i,
    input logic [63:0] xgmii_txd_o,
    input logic [ 7:0] xgmii_txc_o
);

  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERM = 8'hFD;
  localparam logic [7:0] ERROR = 8'hFE;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam int MIN_GAP = 5;
  localparam logic [2:0] KIND_EXPRESS = 3'd0;
  localparam logic [2:0] KIND_START = 3'd1;
  localparam logic [2:0] CTRL_CLS = 3'd7;  // the merge's label of a MAC control frame
  localparam logic [47:0] CTRL_DA = 48'h01_00_00_C2_80_01;  // 01-80-C2-00-00-01
  // the framer's stated pause reaction: a class paused in each of the 96 cycles before the
  // start slot (the cycle before the first beat is taken) has no first beat taken
  localparam int PAUSE_REACT = 96;

  // ---- input stream ----
  a_in_hold :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_i && !mac_ready_o |=> mac_valid_i && $stable(
      {mac_data_i, mac_bytes_i, mac_sof_i, mac_eof_i, mac_err_i, mac_kind_i}
  ))
  else $error("vg_txfr_top_chk: mac beat changed or vanished while not taken");

  a_in_bytes :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_i |-> (mac_eof_i ? (mac_bytes_i >= 4'd1 && mac_bytes_i <= 4'd8)
                                 : (mac_bytes_i == 4'd8)))
  else $error("vg_txfr_top_chk: illegal byte count %0d", mac_bytes_i);

  a_ready_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(mac_ready_o))
  else $error("vg_txfr_top_chk: unknown mac_ready_o");

  logic in_frame_q;  // an input frame has started and its eof not yet taken
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) in_frame_q <= 1'b0;
    else if (mac_valid_i && mac_ready_o) in_frame_q <= !mac_eof_i;
  end

  a_in_one_frame :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_i && in_frame_q |-> !mac_sof_i)
  else $error("vg_txfr_top_chk: sof inside a frame on the input stream");

  // ---- XGMII output: walk the eight lanes of the word in order ----
  logic       line_frame_q;  // between /S/ and /T/ on the line
  logic       line_frame_d;
  logic [7:0] gap_q;  // octets since /T/, saturating
  logic [7:0] gap_d;
  logic [3:0] pre_left_q;  // preamble octets still to come after /S/
  logic [3:0] pre_left_d;
  logic       bad_lane;
  logic       two_starts;
  logic       bad_order;
  logic       bad_ctrl;
  logic       short_gap;
  logic       bad_pre;

  always_comb begin
    int         nstart;
    logic [7:0] d;
    logic       c;
    line_frame_d = line_frame_q;
    gap_d        = gap_q;
    pre_left_d   = pre_left_q;
    nstart       = 0;
    bad_lane     = 1'b0;
    bad_order    = 1'b0;
    bad_ctrl     = 1'b0;
    short_gap    = 1'b0;
    bad_pre      = 1'b0;
    for (int l = 0; l < 8; l++) begin
      d = xgmii_txd_o[8*l+:8];
      c = xgmii_txc_o[l];
      if (c && d == START) begin
        nstart++;
        if (l != 0 && l != 4) bad_lane = 1'b1;
        if (line_frame_d) bad_order = 1'b1;
        if (gap_d < 8'(MIN_GAP)) short_gap = 1'b1;
        line_frame_d = 1'b1;
        pre_left_d   = 4'd7;
      end else if (line_frame_d) begin
        if (pre_left_d != 4'd0) begin
          if (c || (pre_left_d > 4'd2 && d != PREAMBLE)) bad_pre = 1'b1;
          pre_left_d = pre_left_d - 4'd1;
        end else if (c && d == TERM) begin
          line_frame_d = 1'b0;
          gap_d        = 8'd1;
        end else if (c && d != ERROR) begin
          bad_ctrl = 1'b1;
        end
      end else begin
        if (c && d == TERM) bad_order = 1'b1;
        if (gap_d != 8'hFF) gap_d = gap_d + 8'd1;
      end
    end
    two_starts = (nstart > 1);
  end

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      line_frame_q <= 1'b0;
      gap_q        <= 8'hFF;
      pre_left_q   <= 4'd0;
    end else begin
      line_frame_q <= line_frame_d;
      gap_q        <= gap_d;
      pre_left_q   <= pre_left_d;
    end
  end

  a_xgmii_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(
      {xgmii_txd_o, xgmii_txc_o}
  ))
  else $error("vg_txfr_top_chk: unknown XGMII output");

  a_start_lane :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_lane)
  else $error("vg_txfr_top_chk: /S/ outside lanes 0 and 4");

  a_one_start :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !two_starts)
  else $error("vg_txfr_top_chk: two /S/ in one word");

  a_one_frame :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_order)
  else $error("vg_txfr_top_chk: /S/ inside a frame or /T/ outside one");

  a_frame_ctrl :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_ctrl)
  else $error("vg_txfr_top_chk: control character other than /E/ or /T/ inside a frame");

  a_min_gap :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !short_gap)
  else $error("vg_txfr_top_chk: fewer than %0d gap octets before /S/", MIN_GAP);

  // ---- error ends: no /S/ in the word after a word that holds /E/ ----
  logic has_err;
  logic has_start;
  logic prev_err_q;

  always_comb begin
    has_err   = 1'b0;
    has_start = 1'b0;
    for (int l = 0; l < 8; l++) begin
      if (xgmii_txc_o[l] && xgmii_txd_o[8*l+:8] == ERROR) has_err = 1'b1;
      if (xgmii_txc_o[l] && xgmii_txd_o[8*l+:8] == START) has_start = 1'b1;
    end
  end

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) prev_err_q <= 1'b0;
    else prev_err_q <= has_err;
  end

  a_no_start_after_err :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) prev_err_q |-> !has_start)
  else $error("vg_txfr_top_chk: /S/ in the word after a word that holds /E/");

  // ---- class pause: cycles each class has been paused, up to and including this one ----
  int   paused_run_q [8];
  int   run_at_slot_q[8];  // the count of the cycle before (the start slot's view)
  logic first_beat;
  logic data_frame;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      foreach (paused_run_q[c]) begin
        paused_run_q[c]  <= 0;
        run_at_slot_q[c] <= 0;
      end
    end else begin
      foreach (paused_run_q[c]) begin
        paused_run_q[c] <= fc_pause_i[c] ? ((paused_run_q[c] < 1000) ? paused_run_q[c] + 1 : 1000)
                                         : 0;
        run_at_slot_q[c] <= paused_run_q[c];
      end
    end
  end

  // paused_run_q of cycle u counts the pause up to cycle u-1; run_at_slot_q up to u-2, the
  // cycle before the start slot u-1 of a first beat taken in cycle u
  assign first_beat = mac_valid_i && mac_ready_o && mac_sof_i;
  assign data_frame = (mac_kind_i == KIND_START) || (mac_kind_i == KIND_EXPRESS &&
      !(mac_cls_i == CTRL_CLS && mac_data_i[47:0] == CTRL_DA));

  a_pause_start :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      first_beat && data_frame |-> run_at_slot_q[mac_cls_i] < PAUSE_REACT)
  else
    $error(
        "vg_txfr_top_chk: class %0d frame started after %0d cycles of pause",
        mac_cls_i,
        run_at_slot_q[mac_cls_i]
    );

  a_preamble :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_pre)
  else $error("vg_txfr_top_chk: preamble octets after /S/ are not data 0x55");

endmodule
