`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxmac_merge: MAC merge receive side (IEEE 802.3 Clause 99): routes each mPacket and
// reassembles preemptable frames.
// Function: express frames pass on context 0. SMD-S opens a preemptable frame on context 1,
// each SMD-C continues it when its frame count matches and its fragment count is the next
// one (0, 1, 2, 3, 0, ...); the octets of each fragment (its last 4 octets removed by
// vg_rxmac_emit) are appended at the octet where the frame stopped, so context 1 carries
// the frame as one stream. A fragment whose CRC is a good mCRC keeps the frame open; a good
// FCS completes it (the FCS put back unless stripped); anything else (neither, a PHY error,
// a cut, a non-final or SMD-C fragment under 64 octets), SMD-S while open, a wrong count,
// rs_fault_i or cfg_pmac_en_i low while open, the reassembly time-out (cfg_reasm_tmo_i x
// 1024 cycles without a beat of the open frame; 0 = off) and qsc_reasm_close_i end the frame
// with VG_RX_STAT_REASM_ERR (an eof beat of 0 octets if some of it was delivered, with
// rx_undelivered_o the octets taken in but not delivered); the last two also pulse
// evt_reasm_tmo_o. SMD-S/SMD-C while cfg_pmac_en_i is low and SMD-C with no open frame are
// discarded as SMD errors, with unknown SMD values (bad_smd_i). SMD-V/SMD-R of 60 zero
// octets with a good mCRC pulse evt_rx_*_o. Counters: the Linux MAC merge set.
// Latency: 1 cycle, s5 beat to rx_*_o (s6); a completed frame may take 2 more cycles for
// its last octets (free cycles: an mPacket is followed by at least its /T/ and preamble).
// Handshake: none. Clock domain: clk_i (core). Reset: asynchronous, active low; no frame
// open, counters clear; datapath registers are not reset.
module vg_rxmac_merge (
    // clock and reset (core domain)
    input  wire        clk_i,
    input  wire        rst_ni,
    // configuration and link state
    input  wire        cfg_pmac_en_i,
    input  wire        cfg_fcs_strip_i,    // sampled at SMD-S: the FCS of the frame is removed
    input  wire        rs_fault_i,
    input  wire [15:0] cfg_reasm_tmo_i,    // time-out in units of 1024 cycles, 0 = off
    input  wire        qsc_reasm_close_i,  // pulse: close the open frame (quiesce accept)
    // s5 mPacket beats from vg_rxmac_emit, CRC results of this cycle
    input  wire        i_vld_i,
    input  wire [63:0] i_data_i,
    input  wire [ 3:0] i_bytes_i,
    input  wire        i_sof_i,
    input  wire        i_eof_i,
    input  wire [13:0] i_len_i,
    input  wire [ 7:0] i_stat_i,
    input  wire [ 7:0] i_mp_i,             // {verify shape, frag, fnum, kind}
    input  wire        i_mcrc_ok_i,
    input  wire [31:0] i_tail_i,
    input  wire        i_nxt_start_i,      // an SMD-S sof beat arrives in the next cycle
    // mPacket that ended without an octet (from vg_rxmac_emit, 1 cycle before s5 time)
    input  wire        zero_i,
    input  wire [ 2:0] zero_kind_i,
    // unknown SMD values (a start with a good preamble), lane 0 [0] and lane 4 [1]
    input  wire [ 1:0] bad_smd_i,
    // output stream (s6)
    output wire        rx_valid_o,
    output wire        rx_ctx_o,
    output wire [63:0] rx_data_o,
    output wire [ 3:0] rx_bytes_o,
    output wire        rx_sof_o,
    output wire        rx_eof_o,
    output wire [13:0] rx_len_o,
    output wire [ 7:0] rx_stat_o,
    // on the eof beat of a discarded reassembly: the octets it took in but did not deliver
    // (the kept octets and those of the ending beat), 0 on every other eof beat
    output wire [ 3:0] rx_undelivered_o,
    // to the transmit merge
    output wire        evt_rx_verify_o,
    output wire        evt_rx_respond_o,
    // MAC merge events for the statistics unit (counts of the cycle before)
    output wire [ 1:0] evt_mm_assy_err_o,
    output wire [ 1:0] evt_mm_smd_err_o,
    output wire        evt_mm_assy_ok_o,
    output wire        evt_mm_frag_rx_o,
    output wire        evt_reasm_tmo_o,    // the open frame closed by the time-out or quiesce
    // idle: no mPacket or octets in flight, no close pending, no event, and no reassembly
    // open while the time-out runs (power control)
    output wire        sts_idle_o
);

  `include "vg_mac.vh"

  localparam integer LW = 14;
  localparam integer ACC_W = 152;  // 7 octets kept + 8 octets of a beat + 4 octets of FCS
  localparam integer FL_W = 88;  // octets beyond the first beat of a completed frame
  localparam [3:0] FULL_B = 4'd8;
  localparam [4:0] FULL_B5 = 5'd8;
  localparam [4:0] FCS_B5 = 5'd4;
  localparam integer MP_KIND = 0;
  localparam integer MP_FNUM = 3;
  localparam integer MP_FRAG = 5;
  localparam integer MP_VR = 7;
  localparam [7:0] STAT_CUT = (8'd1 << VG_RX_STAT_PHY_ERR) | (8'd1 << VG_RX_STAT_OVERSIZE);
  localparam [7:0] STAT_REASM = 8'd1 << VG_RX_STAT_REASM_ERR;
  localparam [7:0] STAT_RUNT = 8'd1 << VG_RX_STAT_RUNT;
  // route of the mPacket in progress
  localparam [1:0] M_EXP = 2'd0;  // express frame, context 0
  localparam [1:0] M_PM = 2'd1;  // fragment of the open preemptable frame, context 1
  localparam [1:0] M_DROP = 2'd2;  // discarded (verify, respond, SMD error, wrong count)
  // reassembly time-out: cycles since the open frame's last beat, 1024 per unit
  localparam integer TMO_PRE_W = 10;
  localparam integer TMO_W = 16;
  localparam integer TMO_CNT_W = TMO_W + TMO_PRE_W;

  // ---- inputs by mPacket kind ----
  wire [2:0] i_kind = i_mp_i[MP_KIND+:3];
  wire k_exp = (i_kind == VG_MM_KIND_EXPRESS);
  wire k_start = (i_kind == VG_MM_KIND_START);
  wire k_cont = (i_kind == VG_MM_KIND_CONT);
  wire k_vr = (i_kind == VG_MM_KIND_VERIFY) || (i_kind == VG_MM_KIND_RESPOND);

  // zero-octet mPackets, delayed one cycle so that the beats before them come first
  reg z1_q;
  reg [2:0] z1_kind_q;
  wire z_start = z1_q && (z1_kind_q == VG_MM_KIND_START) && cfg_pmac_en_i;
  wire z_cont = z1_q && (z1_kind_q == VG_MM_KIND_CONT);
  wire       z_smd = z1_q && !cfg_pmac_en_i &&
      ((z1_kind_q == VG_MM_KIND_START) || (z1_kind_q == VG_MM_KIND_CONT));

  // ---- reassembly state ----
  reg open_q;  // a preemptable frame is open on context 1
  reg open_d;
  reg sent_q;  // a beat of the open frame has been delivered
  reg sent_d;
  reg fault_q;  // the open frame is to be ended: link fault, pMAC disabled, time-out, quiesce
  reg tmo_q;  // the pending end is a time-out or a quiesce close
  reg [TMO_CNT_W-1:0] tmo_cnt_q;  // cycles without a beat of the open frame
  reg [TMO_CNT_W-1:0] tmo_cnt_d;
  reg [1:0] fnum_q;  // frame count of the open frame's SMD-S
  reg [1:0] nfrag_q;  // fragment count expected in the next SMD-C
  reg [1:0] nfrag_d;
  reg strip_q;  // the open frame's FCS is removed
  reg [1:0] mode_q;  // route of the mPacket in progress (after its sof beat)
  reg [1:0] mode;  // route of this cycle's beat
  reg in_mp_q;  // between the sof and eof beats of an mPacket
  reg [2:0] cnt_q;  // octets kept for context 1 (0..7)
  reg [2:0] cnt_d;
  reg [LW-1:0] tot_q;  // octets of the open frame so far
  reg [LW-1:0] tot_d;
  reg [55:0] res_q;  // the kept octets, octet 0 in [7:0]
  reg [55:0] res_d;
  reg [3:0] fl_cnt_q;  // octets still to deliver of a completed frame (0..11)
  reg [3:0] fl_cnt_d;
  reg [FL_W-1:0] fl_q;
  reg [FL_W-1:0] fl_d;
  reg [LW-1:0] fl_len_q;
  reg [LW-1:0] fl_len_d;
  reg [7:0] fl_stat_q;
  reg [7:0] fl_stat_d;

  // ---- sof decision ----
  wire cont_match = (i_mp_i[MP_FNUM+:2] == fnum_q) && (i_mp_i[MP_FRAG+:2] == nfrag_q);
  reg sof_close;  // this sof ends the open frame in error (its own beat is dropped)
  reg sof_smd;  // SMD error
  reg sof_frag;  // an SMD-C mPacket is received
  reg [1:0] sof_mode;

  always @* begin
    sof_close = 1'b0;
    sof_smd   = 1'b0;
    sof_frag  = 1'b0;
    sof_mode  = M_DROP;
    if (k_exp) begin
      sof_mode = M_EXP;
    end else if (k_start) begin
      sof_smd  = !cfg_pmac_en_i;
      sof_mode = cfg_pmac_en_i ? M_PM : M_DROP;
    end else if (k_cont) begin
      sof_frag = cfg_pmac_en_i;
      if (!cfg_pmac_en_i || !open_q) begin
        sof_smd = 1'b1;
      end else if (!cont_match || fault_q) begin
        sof_close = 1'b1;
      end else begin
        sof_mode = M_PM;
      end
    end
  end

  always @* begin
    mode = (i_sof_i && i_vld_i) ? sof_mode : mode_q;
  end

  // ---- context 1 datapath: the beat (with the FCS put back) appended to the kept octets ----
  wire beat_pm = i_vld_i && (mode == M_PM);
  wire start_sof = beat_pm && i_sof_i && k_start;
  wire        final_ok = !i_stat_i[VG_RX_STAT_FCS_ERR] && !(|(i_stat_i & STAT_CUT)) &&
      !(k_cont && |(i_stat_i & STAT_RUNT));
  wire frag_ok = i_mcrc_ok_i && !(|(i_stat_i & STAT_CUT)) && !(|(i_stat_i & STAT_RUNT));
  wire end_err = fault_q || !(final_ok || frag_ok);
  wire strip_now = start_sof ? cfg_fcs_strip_i : strip_q;
  wire put_fcs = i_eof_i && final_ok && !end_err && !strip_now;
  wire [2:0] cnt_in = start_sof ? 3'd0 : cnt_q;
  wire [55:0] res_in = start_sof ? 56'd0 : res_q;
  wire [LW-1:0] tot_in = start_sof ? {LW{1'b0}} : tot_q;
  wire [4:0] in_n = {1'b0, i_bytes_i} + (put_fcs ? FCS_B5 : 5'd0);  // 1..12
  wire [4:0] n_tot = {2'b00, cnt_in} + in_n;  // 1..19
  wire [3:0] n_over = n_tot[3:0] - FULL_B;  // octets beyond one beat (mod 16) when > 8
  reg [63:0] data_m;  // beat octets, the rest zero
  reg [95:0] in_w;  // beat octets and the FCS after them
  reg [ACC_W-1:0] comb;
  integer b;

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      data_m[8*b+:8] = (b < i_bytes_i) ? i_data_i[8*b+:8] : 8'd0;
    end
    in_w = {32'd0, data_m};
    if (put_fcs) begin
      in_w = in_w | ({64'd0, i_tail_i} << (8 * i_bytes_i));
    end
    comb = {{(ACC_W - 56) {1'b0}}, res_in} | ({{(ACC_W - 96) {1'b0}}, in_w} << (8 * cnt_in));
  end

  // ---- cycle decision: output beat, state updates, counter events ----
  reg o_vld_d;
  reg o_ctx_d;
  reg [63:0] o_data_d;
  reg [3:0] o_bytes_d;
  reg o_sof_d;
  reg o_eof_d;
  reg [LW-1:0] o_len_d;
  reg [7:0] o_stat_d;
  reg [3:0] o_undel_d;
  reg close_now;  // end the open frame in error in this cycle
  reg [1:0] ev_assy_err;
  reg ev_assy_ok;
  reg [1:0] ev_smd;
  reg ev_frag;
  reg ev_verify;
  reg ev_respond;
  reg ev_reasm_tmo;
  wire flushing = (fl_cnt_q != 4'd0);
  wire       vr_good = i_vld_i && i_eof_i && (mode == M_DROP) && k_vr && cfg_pmac_en_i &&
      i_mp_i[MP_VR] && i_mcrc_ok_i && !(|(i_stat_i & STAT_CUT));

  // A fault closes the open frame in a free cycle outside any mPacket: the eof beat of a
  // cut express frame may wait for the frame's line end, and a context-1 beat must not
  // come between the beats of an express frame.
  always @* begin
    close_now = open_q && ((i_nxt_start_i) || (i_vld_i && i_sof_i && sof_close) ||
                           z_start || z_cont ||
                           (fault_q && !in_mp_q && !i_vld_i && !flushing));
  end

  always @* begin
    o_vld_d = 1'b0;
    o_ctx_d = 1'b0;
    o_data_d = i_data_i;
    o_bytes_d = i_bytes_i;
    o_sof_d = i_sof_i;
    o_eof_d = i_eof_i;
    o_len_d = i_len_i;
    o_stat_d = i_stat_i;
    o_undel_d = 4'd0;
    open_d = open_q;
    sent_d = sent_q;
    nfrag_d = nfrag_q;
    cnt_d = cnt_q;
    res_d = res_q;
    tot_d = tot_q;
    fl_cnt_d = fl_cnt_q;
    fl_d = fl_q;
    fl_len_d = fl_len_q;
    fl_stat_d = fl_stat_q;
    ev_assy_err = 2'd0;
    ev_assy_ok = 1'b0;
    ev_smd      = {1'b0, (i_vld_i && i_sof_i && sof_smd) || z_smd ||
                         (z_cont && cfg_pmac_en_i && !open_q)} + {1'b0, bad_smd_i[0]} +
        {1'b0, bad_smd_i[1]};
    ev_frag = (i_vld_i && i_sof_i && sof_frag) || (z_cont && cfg_pmac_en_i);
    ev_verify = vr_good && (i_kind == VG_MM_KIND_VERIFY);
    ev_respond = vr_good && (i_kind == VG_MM_KIND_RESPOND);
    if (flushing) begin
      // last octets of a completed frame; no other beat arrives in these cycles
      o_vld_d   = 1'b1;
      o_ctx_d   = 1'b1;
      o_data_d  = fl_q[63:0];
      o_sof_d   = 1'b0;
      o_eof_d   = (fl_cnt_q <= FULL_B);
      o_bytes_d = (fl_cnt_q <= FULL_B) ? fl_cnt_q : FULL_B;
      o_len_d   = fl_len_q;
      o_stat_d  = fl_stat_q;
      fl_d      = {64'd0, fl_q[FL_W-1:64]};
      fl_cnt_d  = (fl_cnt_q <= FULL_B) ? 4'd0 : fl_cnt_q - FULL_B;
    end else if (close_now) begin
      // error end of the open frame: an eof beat of 0 octets if any of it was delivered
      o_vld_d     = sent_q;
      o_ctx_d     = 1'b1;
      o_sof_d     = 1'b0;
      o_eof_d     = 1'b1;
      o_bytes_d   = 4'd0;
      o_len_d     = tot_q - {11'd0, cnt_q};
      o_undel_d   = {1'b0, cnt_q};
      o_stat_d    = STAT_REASM;
      open_d      = 1'b0;
      ev_assy_err = 2'd1;
    end else if (i_vld_i && mode == M_EXP) begin
      o_vld_d = 1'b1;
    end
    // a zero-octet SMD-S starts and ends a frame in error
    if (z_start) begin
      ev_assy_err = ev_assy_err + 2'd1;
    end
    if (beat_pm) begin
      if (start_sof) begin
        open_d  = 1'b1;
        sent_d  = 1'b0;
        nfrag_d = 2'd0;
      end
      tot_d = tot_in + {9'd0, in_n};
      if (i_eof_i && end_err) begin
        o_vld_d     = sent_q && !start_sof;
        o_ctx_d     = 1'b1;
        o_sof_d     = 1'b0;
        o_eof_d     = 1'b1;
        o_bytes_d   = 4'd0;
        o_len_d     = tot_in - {11'd0, cnt_in};
        o_undel_d   = {1'b0, cnt_in} + i_bytes_i;
        o_stat_d    = i_stat_i | STAT_REASM;
        open_d      = 1'b0;
        ev_assy_err = ev_assy_err + 2'd1;
      end else if (i_eof_i && final_ok) begin
        o_vld_d    = 1'b1;
        o_ctx_d    = 1'b1;
        o_data_d   = comb[63:0];
        o_sof_d    = !sent_q || start_sof;
        o_eof_d    = (n_tot <= FULL_B5);
        o_bytes_d  = (n_tot <= FULL_B5) ? n_tot[3:0] : FULL_B;
        o_len_d    = tot_in + {9'd0, in_n};
        o_stat_d   = i_stat_i;
        open_d     = 1'b0;
        ev_assy_ok = k_cont;
        fl_d       = comb[ACC_W-1:64];
        fl_cnt_d   = (n_tot <= FULL_B5) ? 4'd0 : n_over;
        fl_len_d   = tot_in + {9'd0, in_n};
        fl_stat_d  = i_stat_i;
      end else begin
        // octets of a fragment: a full beat leaves, the rest waits for the next fragment
        if (n_tot >= FULL_B5) begin
          o_vld_d   = 1'b1;
          o_ctx_d   = 1'b1;
          o_data_d  = comb[63:0];
          o_bytes_d = FULL_B;
          o_sof_d   = !sent_q || start_sof;
          o_eof_d   = 1'b0;
          sent_d    = 1'b1;
          res_d     = comb[119:64];
          cnt_d     = n_tot[2:0];
        end else begin
          res_d = comb[55:0];
          cnt_d = n_tot[2:0];
        end
        if (i_eof_i && k_cont) begin
          nfrag_d = nfrag_q + 2'd1;  // the first SMD-C after SMD-S carries count 0
        end
      end
    end
  end

  // A time-out or quiesce close ends the open frame like a link fault; every end of a frame
  // with such a close pending is an error end (end_err), counted once here.
  always @* begin
    ev_reasm_tmo = tmo_q && open_q && !open_d;
  end

  // ---- reassembly time-out: counts the cycles in which the open frame gets no beat, from
  // its last beat (the eof beat of a cut fragment may wait long in the emit stage: the
  // mPacket is in progress and the count stays clear); 0 = off ----
  wire tmo_on = (cfg_reasm_tmo_i != {TMO_W{1'b0}});
  wire tmo_clr = !open_q || beat_pm || (in_mp_q && (mode_q == M_PM));
  wire tmo_hit = tmo_on && (tmo_cnt_q[TMO_CNT_W-1:TMO_PRE_W] >= cfg_reasm_tmo_i);
  wire tmo_set = tmo_hit || qsc_reasm_close_i;

  always @* begin
    tmo_cnt_d = tmo_clr ? {TMO_CNT_W{1'b0}} : tmo_cnt_q + {{(TMO_CNT_W - 1) {1'b0}}, 1'b1};
  end

  // ---- control registers ----
  reg       o_vld_q;
  reg       o_sof_q;
  reg       o_eof_q;
  reg       evt_verify_q;
  reg       evt_respond_q;
  reg [1:0] mm_assy_err_q;
  reg [1:0] mm_smd_err_q;
  reg       mm_assy_ok_q;
  reg       mm_frag_rx_q;
  reg       mm_reasm_tmo_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z1_q          <= 1'b0;
      open_q        <= 1'b0;
      sent_q        <= 1'b0;
      fault_q       <= 1'b0;
      tmo_q         <= 1'b0;
      tmo_cnt_q     <= {TMO_CNT_W{1'b0}};
      nfrag_q       <= 2'd0;
      mode_q        <= M_EXP;
      in_mp_q       <= 1'b0;
      cnt_q         <= 3'd0;
      fl_cnt_q      <= 4'd0;
      o_vld_q       <= 1'b0;
      o_sof_q       <= 1'b0;
      o_eof_q       <= 1'b0;
      evt_verify_q  <= 1'b0;
      evt_respond_q <= 1'b0;
    end else begin
      z1_q      <= zero_i && (zero_kind_i != VG_MM_KIND_EXPRESS);
      open_q    <= open_d;
      sent_q    <= open_d && (sent_d || (o_vld_d && o_ctx_d && !o_eof_d));
      fault_q   <= open_d && (fault_q || rs_fault_i || !cfg_pmac_en_i || tmo_set);
      tmo_q     <= open_d && (tmo_q || tmo_set);
      tmo_cnt_q <= tmo_cnt_d;
      nfrag_q   <= nfrag_d;
      mode_q    <= mode;
      if (i_vld_i) begin
        in_mp_q <= !i_eof_i;
      end
      cnt_q         <= cnt_d;
      fl_cnt_q      <= fl_cnt_d;
      o_vld_q       <= o_vld_d;
      o_sof_q       <= o_vld_d && o_sof_d;
      o_eof_q       <= o_vld_d && o_eof_d;
      evt_verify_q  <= ev_verify;
      evt_respond_q <= ev_respond;
    end
  end

  // ---- MAC merge events for the statistics unit ----
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mm_assy_err_q  <= 2'd0;
      mm_smd_err_q   <= 2'd0;
      mm_assy_ok_q   <= 1'b0;
      mm_frag_rx_q   <= 1'b0;
      mm_reasm_tmo_q <= 1'b0;
    end else begin
      mm_assy_err_q  <= ev_assy_err;
      mm_smd_err_q   <= ev_smd;
      mm_assy_ok_q   <= ev_assy_ok;
      mm_frag_rx_q   <= ev_frag;
      mm_reasm_tmo_q <= ev_reasm_tmo;
    end
  end

  // ---- datapath registers ----
  reg [  63:0] o_data_q;
  reg [   3:0] o_bytes_q;
  reg          o_ctx_q;
  reg [LW-1:0] o_len_q;
  reg [   7:0] o_stat_q;
  reg [   3:0] o_undel_q;

  always @(posedge clk_i) begin
    z1_kind_q <= zero_kind_i;
    if (start_sof) begin
      fnum_q  <= i_mp_i[MP_FNUM+:2];
      strip_q <= cfg_fcs_strip_i;
    end
    if (beat_pm) begin
      res_q <= res_d;
      tot_q <= tot_d;
    end
    if (flushing || beat_pm) begin
      fl_q      <= fl_d;
      fl_len_q  <= fl_len_d;
      fl_stat_q <= fl_stat_d;
    end
    if (o_vld_d) begin
      o_data_q  <= o_data_d;
      o_bytes_q <= o_bytes_d;
      o_ctx_q   <= o_ctx_d;
      o_len_q   <= o_len_d;
      o_stat_q  <= o_stat_d;
      o_undel_q <= o_undel_d;
    end
  end

  assign rx_valid_o        = o_vld_q;
  assign rx_ctx_o          = o_ctx_q;
  assign rx_data_o         = o_data_q;
  assign rx_bytes_o        = o_bytes_q;
  assign rx_sof_o          = o_sof_q;
  assign rx_eof_o          = o_eof_q;
  assign rx_len_o          = o_len_q;
  assign rx_stat_o         = o_stat_q;
  assign rx_undelivered_o  = o_undel_q;
  assign evt_rx_verify_o   = evt_verify_q;
  assign evt_rx_respond_o  = evt_respond_q;

  assign evt_mm_assy_err_o = mm_assy_err_q;
  assign evt_mm_smd_err_o  = mm_smd_err_q;
  assign evt_mm_assy_ok_o  = mm_assy_ok_q;
  assign evt_mm_frag_rx_o  = mm_frag_rx_q;
  assign evt_reasm_tmo_o   = mm_reasm_tmo_q;

  // ---- power control: an open frame alone does not keep the unit clocked (its state holds
  // while gated; the next mPacket wakes the unit), unless its time-out must run ----
  wire idle_w = ~in_mp_q & (fl_cnt_q == 4'd0) & ~o_vld_q & ~evt_verify_q & ~evt_respond_q &
      ~fault_q & ~(open_q & tmo_on);

  assign sts_idle_o = idle_w;

endmodule
`resetall
