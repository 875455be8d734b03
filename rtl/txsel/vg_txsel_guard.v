`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txsel_guard: length-aware guard band of the transmission selector. A class fits when
// its head frame, popped now, would end on the line before its gate closes: octets to the
// end of the current gate states, plus the entry's close octets of the class (vg_txsel_prep),
// plus the next cycle's first close where it wraps; no later than a pending change (lim_*).
// Line model in octets, 8 per core cycle: backlog = octets still to send of the frames
// popped, at least LAT_OCT from a pop to the line; a frame counts max(len, 60) + 12 +
// cfg_ipg_bytes_i octets, plus PRE_OCT for a preemptable class (one more fragment), which
// the line corrects: removed at the frame's end on the line unless it was cut, added again
// for every cut beyond the first. Express classes behind a
// preemptable frame on the line (pre_busy_i, preemption active) wait only pre_yield_i
// octets; a preemptable frame whose window closes at the current entry's end, with
// Set-And-Hold-MAC next, need only start holdAdvance before the close. fit = start + frame
// + AGE_OCT <= octets to the close (AGE_OCT: the decision's age and the DIC). Time to octets
// x 3.125 (25G) or x 1.25 (10G), shift-and-add. No fit for 5 cycles after act_i. While
// fc_pending_i a MAC control frame (FC_OCT) counts ahead of every frame. Overrun: a gate
// closes while the line (data frames only) carries a frame of its class: cnt_overrun_o,
// evt_overrun_o, and one stat_ovr_* record per class. oct_o: line octets of each head;
// quiet_o: no backlog, no frame on the line. Latency: view and lengths -> fit_o 4 cycles;
// a pop -> backlog 1 cycle. Clock: clk_core_i. Reset: rst_core_ni, active-low async.
// Parameters: NUM_CLASSES 2..8. cfg_line_25g_i: line rate 25G (else 10G), quasi-static.
module vg_txsel_guard #(
    parameter integer NUM_CLASSES = 8
) (
    // clock and reset
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // the schedule's view (vg_txsel_sched)
    input  wire                      on_i,
    input  wire                      act_i,
    input  wire [   NUM_CLASSES-1:0] gates_i,
    input  wire [              31:0] off_i,
    input  wire [              30:0] cur_end_i,
    input  wire                      cls_on_i,
    input  wire [NUM_CLASSES*13-1:0] close_i,
    input  wire [NUM_CLASSES*12-1:0] f0_i,
    input  wire [               1:0] lim_i,
    input  wire [              31:0] lim_off_i,
    // head frames and configuration
    input  wire [NUM_CLASSES*14-1:0] len_i,
    input  wire [   NUM_CLASSES-1:0] preempt_i,
    input  wire [               4:0] cfg_ipg_bytes_i,
    input  wire                      cfg_line_25g_i,
    // pops: the engines' pick masks (registers) and their requests
    input  wire [   NUM_CLASSES-1:0] pick_e_i,
    input  wire [   NUM_CLASSES-1:0] pick_p_i,
    input  wire                      fire_e_i,
    input  wire                      fire_p_i,
    // line: beats of data frames the framer takes (valid and ready), with their mPacket
    // boundaries, class and kind (EXPRESS, START or CONT)
    input  wire                      line_beat_i,
    input  wire                      line_sof_i,
    input  wire                      line_eof_i,
    input  wire [               2:0] line_cls_i,
    input  wire [               2:0] line_kind_i,
    // a MAC control frame waits or is on the line (level)
    input  wire                      fc_pending_i,
    // MAC merge: a preemptable frame is on the line, the octets it still takes before an
    // express frame could start, preemption active, holdAdvance in core cycles
    input  wire                      pre_busy_i,
    input  wire [              13:0] pre_yield_i,
    input  wire                      pre_active_i,
    input  wire [               7:0] hold_adv_i,
    // schedule: the next gate states come with Set-And-Hold-MAC, and the hold request now
    input  wire                      hold_next_i,
    input  wire                      hold_now_i,
    // results
    output wire [   NUM_CLASSES-1:0] fit_o,
    output wire [NUM_CLASSES*16-1:0] oct_o,
    output wire [              31:0] cnt_overrun_o,
    output wire                      evt_overrun_o,
    // one overrun record per class and gate close (statistics unit), one per cycle
    output wire                      stat_ovr_valid_o,
    output wire [               2:0] stat_ovr_class_o,
    // power control: no frame in the line model or on the line
    output wire                      quiet_o
);

  `include "vg_mac.vh"
  `include "vg_txsel.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer BW = 20;  // octet counts
  localparam integer RW = 18;  // remaining ns, saturated (262 us)
  localparam integer OW = 20;  // octets to a close (below 2^20 with RW)
  localparam [BW-1:0] LAT_OCT = 20'd192;  // pop to line: 24 cycles
  localparam [BW-1:0] AGE_OCT = 20'd67;  // time sample age at the pop (8 cycles), DIC 3
  localparam [15:0] PRE_OCT = 16'd24;
  localparam [BW-1:0] PRE_BL = 20'd24;  // PRE_OCT in the backlog's width
  localparam [15:0] FC_OCT = 16'd84;  // minimum frame, preamble and SFD, minimum gap
  localparam [BW-1:0] OCT_CYC = 20'd8;
  localparam [RW-1:0] REM_MAX = {RW{1'b1}};
  localparam [OW-1:0] OCT_MAX = {OW{1'b1}};
  localparam integer SETTLE = 4;  // cycles after an action before the view is used
  localparam [11:0] PRE_START_OCT = 12'd8;  // a frame has started: its preamble is out

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_bad
      initial begin
        $display("vg_txsel_guard: NUM_CLASSES 2..8");
        $finish;
      end
    end
  endgenerate

  // ns from now to an offset, 0 if past, saturated
  function automatic [RW-1:0] rem_ns;
    input [31:0] to;
    input [31:0] now;
    reg [32:0] d;
    begin
      d = {to[31], to} - {now[31], now};
      if (d[32]) begin
        rem_ns = {RW{1'b0}};
      end else if (d[31:RW] != 0) begin
        rem_ns = REM_MAX;
      end else begin
        rem_ns = d[RW-1:0];
      end
    end
  endfunction

  function automatic [OW-1:0] to_oct;
    input [RW-1:0] ns;
    input r25;
    begin
      if (r25) begin
        to_oct = {1'b0, ns, 1'b0} + {2'd0, ns} + {5'd0, ns[RW-1:3]};
      end else begin
        to_oct = {2'd0, ns} + {4'd0, ns[RW-1:2]};
      end
    end
  endfunction

  // ---- G1: ns to the end of the current gate states and to the limit ----
  reg [RW-1:0] ra_q;
  reg [RW-1:0] rl_q;
  reg [   1:0] lim_g1_q;
  reg          cls_g1_q;
  reg          cls_g2_q;

  always @(posedge clk_core_i) begin : p_g1_q
    ra_q     <= rem_ns({1'b0, cur_end_i}, off_i);
    rl_q     <= rem_ns(lim_off_i, off_i);
    lim_g1_q <= lim_i;
    cls_g1_q <= cls_on_i;
    cls_g2_q <= cls_g1_q;
  end

  // ---- G2: octets ----
  reg [OW-1:0] oa_q;
  reg [OW-1:0] ol_q;

  always @(posedge clk_core_i) begin : p_g2_q
    oa_q <= to_oct(ra_q, cfg_line_25g_i);
    ol_q <= (lim_g1_q == VG_TXSEL_LIM_NONE) ? OCT_MAX : (lim_g1_q == VG_TXSEL_LIM_AT) ? to_oct(
        rl_q, cfg_line_25g_i
    ) : {OW{1'b0}};
  end

  // ---- G3: octets to the close of each class's window ----
  reg [NC*OW-1:0] oc_q;
  reg [   OW-1:0] ol3_q;
  // cut_q[c]: a preemptable class whose window closes at the end of the current gate states
  // where Set-And-Hold-MAC follows, with preemption active: the hold, issued holdAdvance
  // ahead, cuts a frame that has started by then, so the frame need only start in time
  reg [   NC-1:0] cut_q;
  reg             hnext_q;
  reg             hnow_q;
  reg             active_q;
  reg [     11:0] hcut_q;  // holdAdvance in octets, and the preamble
  reg             adv_ok_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_hold_view_q
    if (!rst_core_ni) begin
      hnext_q  <= 1'b0;
      hnow_q   <= 1'b0;
      active_q <= 1'b0;
      hcut_q   <= PRE_START_OCT;
      adv_ok_q <= 1'b0;
    end else begin
      hnext_q  <= hold_next_i;
      hnow_q   <= hold_now_i;
      active_q <= pre_active_i;
      hcut_q   <= {1'b0, hold_adv_i, 3'b000} + PRE_START_OCT;
      // a holdAdvance of 0 is not a latency the merge can meet: no cut is relied on then
      adv_ok_q <= hold_adv_i != 8'd0;
    end
  end

  always @(posedge clk_core_i) begin : p_g3_q
    integer                        c;
    reg     [VG_TXSEL_CLOSE_W-1:0] cl;
    reg     [   VG_TXSEL_F0_W-1:0] f0;
    for (c = 0; c < NC; c = c + 1) begin
      cl = close_i[VG_TXSEL_CLOSE_W*c+:VG_TXSEL_CLOSE_W];
      f0 = cl[VG_TXSEL_CLOSE_WRAP] ? f0_i[VG_TXSEL_F0_W*c+:VG_TXSEL_F0_W] : {VG_TXSEL_F0_W{1'b0}};
      // close and f0 in line cycles: 8 octets each
      oc_q[OW*c+:OW] <= !cls_g2_q ? OCT_MAX :
          oa_q + {{(OW - 15) {1'b0}}, cl[11:0], 3'b000} + {{(OW - 15) {1'b0}}, f0, 3'b000};
      cut_q[c] <= cls_g2_q & preempt_i[c] & active_q & adv_ok_q & hnext_q & ~hnow_q &
          (cl == {VG_TXSEL_CLOSE_W{1'b0}});
    end
    ol3_q <= ol_q;
  end

  // ---- frame octets per class ----
  // foct_q: line octets of each head frame, for the backlog; ffit_q: the same plus a waiting
  // MAC control frame, for the fit only (registered, off the pop path)
  reg [NC*16-1:0] foct_q;
  reg [NC*16-1:0] ffit_q;
  reg             fc_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_fc_q
    if (!rst_core_ni) begin
      fc_q <= 1'b0;
    end else begin
      fc_q <= fc_pending_i;
    end
  end

  always @(posedge clk_core_i) begin : p_foct_q
    integer        c;
    reg     [13:0] l;
    reg     [15:0] f;
    for (c = 0; c < NC; c = c + 1) begin
      l = len_i[14*c+:14];
      f = ((l < 14'd60) ? 16'd60 : {2'b00, l}) + 16'd12 + {11'd0, cfg_ipg_bytes_i} +
          (preempt_i[c] ? PRE_OCT : 16'd0);
      foct_q[16*c+:16] <= f;
      ffit_q[16*c+:16] <= f + (fc_q ? FC_OCT : 16'd0);
    end
  end

  // ---- line correction of the preemptable allowance ----
  // Every preemptable frame is charged PRE_OCT at its pop (it may be cut once). Its
  // mPackets on the line are in order, one frame at a time. The end of a START or CONT
  // mPacket is the frame's end when no frame is open at the merge (pre_busy_i low: a cut
  // frame stays open until its last beat has passed the merge, after its continuation has
  // started on the line); otherwise it waits (pend_q) for the next preemptable mPacket: a
  // CONT start (it was a cut) or a START start (it was the frame's end), or for pre_busy_i
  // low. At the frame's end the allowance is removed unless a continuation used it (used_q);
  // a continuation after the first adds PRE_OCT (a further fragment). A preemptable class
  // sent whole as EXPRESS (preemption not active) gives its allowance back at its end.
  reg           pend_q;  // a START/CONT mPacket has ended: the frame's end or a cut
  reg           pend_d;
  reg           used_q;  // the frame on the line has a continuation: its allowance is used
  reg           used_d;
  reg           refund;  // remove PRE_OCT from the backlog (next cycle)
  reg           recharge;  // add PRE_OCT (next cycle)
  reg  [BW-1:0] adj_dec_q;
  reg           adj_rch_q;
  reg  [BW-1:0] adj_lat_q;
  reg  [BW-1:0] adj_ofs_q;
  reg  [BW-1:0] adj_age_q;
  wire          k_exp = line_kind_i == VG_MM_KIND_EXPRESS;
  wire          k_start = line_kind_i == VG_MM_KIND_START;
  wire          k_cont = line_kind_i == VG_MM_KIND_CONT;
  wire          cls_pre = |(preempt_i & ({{(NC - 1) {1'b0}}, 1'b1} << line_cls_i));

  always @* begin : p_allow
    pend_d   = pend_q;
    used_d   = used_q;
    refund   = 1'b0;
    recharge = 1'b0;
    if (line_beat_i && line_sof_i && k_cont) begin
      // a continuation: the end before it was a cut
      pend_d   = 1'b0;
      used_d   = 1'b1;
      recharge = used_q;
    end else if (line_beat_i && line_sof_i && k_start) begin
      // a new frame: the one before it ended whole or with its continuations
      pend_d = 1'b0;
      used_d = 1'b0;
      refund = pend_q & ~used_q;
    end else if (line_beat_i && line_eof_i && (k_start || k_cont)) begin
      if (!pre_busy_i) begin
        used_d = 1'b0;
        refund = ~used_q;
      end else begin
        pend_d = 1'b1;
      end
    end else if (line_beat_i && line_eof_i && k_exp && cls_pre) begin
      refund = 1'b1;
    end else if (!line_beat_i && pend_q && !pre_busy_i) begin
      pend_d = 1'b0;
      used_d = 1'b0;
      refund = ~used_q;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_allow_q
    if (!rst_core_ni) begin
      pend_q    <= 1'b0;
      used_q    <= 1'b0;
      adj_dec_q <= OCT_CYC;
      adj_rch_q <= 1'b0;
      adj_lat_q <= LAT_OCT;
      adj_ofs_q <= -OCT_CYC;
      adj_age_q <= AGE_OCT - OCT_CYC;
    end else begin
      pend_q    <= pend_d;
      used_q    <= used_d;
      adj_rch_q <= recharge;
      if (refund) begin
        adj_dec_q <= OCT_CYC + PRE_BL;
        adj_lat_q <= LAT_OCT + PRE_BL;
        adj_ofs_q <= -(OCT_CYC + PRE_BL);
        adj_age_q <= AGE_OCT - (OCT_CYC + PRE_BL);
      end else if (recharge) begin
        adj_dec_q <= OCT_CYC;
        adj_lat_q <= LAT_OCT - PRE_BL;
        adj_ofs_q <= PRE_BL - OCT_CYC;
        adj_age_q <= AGE_OCT + (PRE_BL - OCT_CYC);
      end else begin
        adj_dec_q <= OCT_CYC;
        adj_lat_q <= LAT_OCT;
        adj_ofs_q <= -OCT_CYC;
        adj_age_q <= AGE_OCT - OCT_CYC;
      end
    end
  end

  // ---- line model: backlog and per-class frame ends ----
  reg [   BW-1:0] backlog_q;
  reg [NC*BW-1:0] cend_q;
  reg [   NC-1:0] gates_prev_q;
  reg [     31:0] ovr_cnt_q;
  reg             ovr_evt_q;
  reg [   BW-1:0] base_q;

  // line octets of each engine's picked head (pick masks are registers)
  reg [     15:0] oct_e;
  reg [     15:0] oct_p;

  always @* begin : p_pick_oct
    integer c;
    oct_e = 16'd0;
    oct_p = 16'd0;
    for (c = 0; c < NC; c = c + 1) begin
      oct_e = oct_e | (foct_q[16*c+:16] & {16{pick_e_i[c]}});
      oct_p = oct_p | (foct_q[16*c+:16] & {16{pick_p_i[c]}});
    end
  end

  // Backlog after a pop, for each combination of the requests, from registers only: the
  // requests (fire_*_i, late in the cycle) select. A pop leaves more than LAT_OCT octets.
  // This cycle's correction from the line (adj_*_q, registered: PRE_OCT removed or added)
  // enters as register operands, so the depth is that of the uncorrected model: without a
  // pop the backlog falls by adj_dec_q (8, or 8 + PRE_OCT) or, on adj_rch_q, rises by
  // PRE_OCT - 8; the latency floor of a pop is adj_lat_q (max(backlog - PRE_OCT, LAT_OCT)
  // is max(backlog, LAT_OCT + PRE_OCT) - PRE_OCT), and the pop's sum adds adj_ofs_q (-8,
  // -8 - PRE_OCT or PRE_OCT - 8) or adj_age_q = AGE_OCT + adj_ofs_q, modulo 2^BW: the
  // results stay positive (a pop leaves more than LAT_OCT - PRE_OCT).
  wire [BW-1:0] bl_dec = adj_rch_q ? backlog_q + (PRE_BL - OCT_CYC) :
      (backlog_q > adj_dec_q) ? backlog_q - adj_dec_q : {BW{1'b0}};
  wire [BW-1:0] bl_lat = (backlog_q > adj_lat_q) ? backlog_q : adj_lat_q;
  wire [BW-1:0] bl_e = bl_lat + {4'd0, oct_e} + adj_ofs_q;
  wire [BW-1:0] bl_p = bl_lat + {4'd0, oct_p} + adj_ofs_q;
  wire [BW-1:0] bl_ep = bl_lat + {4'd0, oct_e} + {4'd0, oct_p} + adj_ofs_q;
  wire [BW-1:0] base_idle = ((bl_dec > LAT_OCT) ? bl_dec : LAT_OCT) + AGE_OCT;
  wire [BW-1:0] base_e = bl_lat + {4'd0, oct_e} + adj_age_q;
  wire [BW-1:0] base_p = bl_lat + {4'd0, oct_p} + adj_age_q;
  wire [BW-1:0] base_ep = bl_lat + {4'd0, oct_e} + {4'd0, oct_p} + adj_age_q;
  wire [NC-1:0] pop = (pick_e_i & {NC{fire_e_i}}) | (pick_p_i & {NC{fire_p_i}});
  reg [BW-1:0] backlog_d;
  reg [BW-1:0] base_d;

  // Express frames behind a preemptable frame on the line (preemption active): they wait
  // only for its next allowed cut (pre_yield_i, registered), not for its whole remainder.
  // e_end_q: octets from now to the end of the last express frame popped; ahead: octets
  // before an express frame popped now could start. Without a preemptable frame on the
  // line, ahead is the whole backlog, as for every class.
  reg [BW-1:0] e_end_q;
  reg [BW-1:0] y_q;
  reg pb_q;
  reg [BW-1:0] e_end_d;
  reg [BW-1:0] base_e_d;
  reg [BW-1:0] base_e_q;
  wire [BW-1:0] e_dec = (e_end_q > OCT_CYC) ? e_end_q - OCT_CYC : {BW{1'b0}};
  wire [BW-1:0] e_ahead = (e_dec > y_q) ? e_dec : y_q;
  wire [BW-1:0] e_ahead_lat = (e_ahead > LAT_OCT) ? e_ahead : LAT_OCT;

  always @* begin : p_express
    if (!pb_q) begin
      // no preemptable frame on the line: the express model is the common one
      e_end_d  = fire_e_i ? backlog_d : e_dec;
      base_e_d = base_d;
    end else if (fire_e_i) begin
      e_end_d  = e_ahead_lat + {4'd0, oct_e};
      base_e_d = e_ahead_lat + {4'd0, oct_e} + AGE_OCT;
    end else begin
      e_end_d  = e_dec;
      base_e_d = e_ahead_lat + AGE_OCT;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_express_q
    if (!rst_core_ni) begin
      e_end_q  <= {BW{1'b0}};
      y_q      <= {BW{1'b0}};
      pb_q     <= 1'b0;
      base_e_q <= LAT_OCT;
    end else begin
      e_end_q  <= e_end_d;
      y_q      <= {6'd0, pre_yield_i};
      pb_q     <= pre_busy_i & pre_active_i;
      base_e_q <= base_e_d;
    end
  end

  always @* begin : p_backlog
    case ({
      fire_e_i, fire_p_i
    })
      2'b10: begin
        backlog_d = bl_e;
        base_d    = base_e;
      end
      2'b01: begin
        backlog_d = bl_p;
        base_d    = base_p;
      end
      2'b11: begin
        backlog_d = bl_ep;
        base_d    = base_ep;
      end
      default: begin
        backlog_d = bl_dec;
        base_d    = base_idle;
      end
    endcase
  end

  // frames on the line per class: from a sof beat to its eof beat
  reg [NC-1:0] on_line_q;
  reg [NC-1:0] on_line_d;
  reg [NC-1:0] ovr_c;

  always @* begin : p_on_line
    integer c;
    for (c = 0; c < NC; c = c + 1) begin
      on_line_d[c] = on_line_q[c];
      if (line_beat_i && line_cls_i == c[2:0]) begin
        on_line_d[c] = ~line_eof_i & (on_line_q[c] | line_sof_i);
      end
      ovr_c[c] = on_i & gates_prev_q[c] & ~gates_i[c] & (on_line_q[c] | on_line_d[c]);
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_line_q
    integer c;
    if (!rst_core_ni) begin
      backlog_q    <= {BW{1'b0}};
      cend_q       <= {(NC * BW) {1'b0}};
      gates_prev_q <= {NC{1'b1}};
      on_line_q    <= {NC{1'b0}};
      ovr_cnt_q    <= 32'd0;
      ovr_evt_q    <= 1'b0;
      base_q       <= LAT_OCT;
    end else begin
      backlog_q    <= backlog_d;
      gates_prev_q <= gates_i;
      on_line_q    <= on_line_d;
      base_q       <= base_d;
      for (c = 0; c < NC; c = c + 1) begin
        if (pop[c]) begin
          cend_q[BW*c+:BW] <= backlog_d;
        end else if (cend_q[BW*c+:BW] > OCT_CYC) begin
          cend_q[BW*c+:BW] <= cend_q[BW*c+:BW] - OCT_CYC;
        end else begin
          cend_q[BW*c+:BW] <= {BW{1'b0}};
        end
      end
      ovr_evt_q <= ovr_c != {NC{1'b0}};
      if (ovr_c != {NC{1'b0}}) begin
        ovr_cnt_q <= ovr_cnt_q + 1'b1;
      end
    end
  end

  // ---- G4: fit per class, once the view has settled after the last action ----
  reg  [    NC-1:0] fit_q;
  reg  [SETTLE-1:0] act_hist_q;

  // need: octets from now to the end of the head frame popped now (express classes after
  // the express line model); need_cut: to the start of a preemptable frame, with the hold
  // ahead of the close
  wire [    OW-1:0] need_cut = base_q + {{(OW - 12) {1'b0}}, hcut_q};

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_fit_q
    integer          c;
    reg     [OW-1:0] need;
    if (!rst_core_ni) begin
      fit_q      <= {NC{1'b0}};
      act_hist_q <= {SETTLE{1'b1}};
    end else begin
      act_hist_q <= {act_hist_q[SETTLE-2:0], act_i};
      for (c = 0; c < NC; c = c + 1) begin
        need = (preempt_i[c] ? base_q : base_e_q) + {{(OW - 16) {1'b0}}, ffit_q[16*c+:16]};
        fit_q[c] <= ~on_i | (~act_i & (act_hist_q == {SETTLE{1'b0}}) & (need <= ol3_q) &
            ((need <= oc_q[OW*c+:OW]) | (cut_q[c] & (need_cut <= oc_q[OW*c+:OW]))));
      end
    end
  end

  reg [NC-1:0] busy_w;

  always @* begin : p_busy
    integer c;
    for (c = 0; c < NC; c = c + 1) begin
      busy_w[c] = cend_q[BW*c+:BW] != {BW{1'b0}};
    end
  end

  assign fit_o = fit_q;
  assign oct_o = foct_q;
  // ---- overrun records: every class whose gate closed on its frame, one per cycle (highest
  // class first); a class closes at most once per entry, so the pending set drains ----
  reg [NC-1:0] ovr_pend_q;
  reg          srec_vld_q;
  reg [   2:0] srec_cls_q;
  reg [NC-1:0] ovr_all;
  reg [NC-1:0] ovr_pick;
  reg [   2:0] ovr_pick_cls;

  always @* begin : p_ovr_pick
    integer c;
    ovr_all      = ovr_pend_q | ovr_c;
    ovr_pick     = {NC{1'b0}};
    ovr_pick_cls = 3'd0;
    for (c = 0; c < NC; c = c + 1) begin
      if (ovr_all[c]) begin
        ovr_pick     = {NC{1'b0}};
        ovr_pick[c]  = 1'b1;
        ovr_pick_cls = c[2:0];
      end
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_ovr_rec_q
    if (!rst_core_ni) begin
      ovr_pend_q <= {NC{1'b0}};
      srec_vld_q <= 1'b0;
      srec_cls_q <= 3'd0;
    end else begin
      ovr_pend_q <= ovr_all & ~ovr_pick;
      srec_vld_q <= ovr_all != {NC{1'b0}};
      srec_cls_q <= ovr_pick_cls;
    end
  end

  assign cnt_overrun_o = ovr_cnt_q;
  assign evt_overrun_o = ovr_evt_q;
  assign stat_ovr_valid_o = srec_vld_q;
  assign stat_ovr_class_o = srec_cls_q;
  assign quiet_o = (backlog_q == {BW{1'b0}}) & (on_line_q == {NC{1'b0}}) & (busy_w == {NC{1'b0}});

endmodule
`resetall
