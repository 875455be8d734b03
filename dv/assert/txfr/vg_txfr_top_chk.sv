// vg_txfr_top_chk: assertions for vg_txfr_top, bound by module name.
// Input stream: AXI4-Stream hold rule, legal byte counts, one frame at a time (sof only
// after an eof). XGMII output: known, /S/ only on lane 0 or 4 and at most one per word,
// /S/ and /T/ alternate (one frame at a time), only /E/ or /T/ as control inside a frame,
// at least five gap octets from /T/ to the next /S/ (cfg_ipg_bytes_i of 8 less a deficit
// of 3), and five preamble octets 0x55 after /S/ (then SMD-C or preamble, then SFD/SMD).
// Error ends: the word after a word that holds /E/ (an error block for the PCS, which
// would send an S block after it as EBLOCK_T) carries no /S/. Start: the framer starts
// every frame the merge hands over at its start slot, whatever the class pause and
// MAC_CTRL.TX_EN: a first beat waits at the input at most for the pad, gap and preamble
// slots of the frame before it (16 cycles).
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
    input logic [63:0] xgmii_txd_o,
    input logic [ 7:0] xgmii_txc_o
);

  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERM = 8'hFD;
  localparam logic [7:0] ERROR = 8'hFE;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam int MIN_GAP = 5;
  // the longest wait of a first beat: a one-beat frame ahead of it padded to 60 octets,
  // then the longest gap (cfg_ipg_bytes_i 31) and its own preamble slot
  localparam int MAX_START_WAIT = 16;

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

  // ---- start: a first beat that waits is taken within MAX_START_WAIT cycles ----
  int sof_wait_q;  // consecutive cycles a first beat has waited, up to the cycle before

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) sof_wait_q <= 0;
    else if (mac_valid_i && mac_sof_i && !mac_ready_o)
      sof_wait_q <= (sof_wait_q < 1000) ? sof_wait_q + 1 : 1000;
    else sof_wait_q <= 0;
  end

  a_start_wait :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) sof_wait_q <= MAX_START_WAIT)
  else
    $error(
        "vg_txfr_top_chk: first beat (kind %0d, class %0d) waits %0d cycles for its start",
        mac_kind_i,
        mac_cls_i,
        sof_wait_q
    );

  a_preamble :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_pre)
  else $error("vg_txfr_top_chk: preamble octets after /S/ are not data 0x55");

endmodule
