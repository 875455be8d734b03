`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txq_wr: host frame validation, admission and packing into 256-bit buffer words.
// Function: checks every host beat (TDEST below NUM_CLASSES and room in its class on the
// first beat; TKEEP all ones before TLAST, contiguous from lane 0 and not zero on TLAST;
// running length at most the class limit lim_i), packs beats lane 0 first into 256-bit
// words for the buffer write port. The TLAST word commits the frame with its descriptor;
// a cut-through frame (class in cfg_ct_en_i, not in cfg_preempt_map_i) opens to its queue
// with word cfg_ct_start_i (0 acts as 1) under a provisional descriptor (length = class
// limit). A failing frame is discarded: words already handed over are aborted (one abort
// word; an open frame then ends in error on the line), the rest is consumed and dropped,
// and at TLAST one counter (TDEST, room, TKEEP, length, in that order) and evt_drop_o.
// A discarded frame that requested a timestamp raises evt_ts_disc_o with its ID and class
// if it never opened, or if it opened and the buffer took it off its queue (evt_q_abort_i,
// the cycle after it took the abort word); a popped one ends in error on the line instead.
// Latency: a word leaves in the cycle after its last beat is taken; it waits in the
// output register until the buffer takes it.
// Handshake: in_ready_o = output register empty or being emptied, and not the first beat
// of a cut-through frame held for room (class without room, cfg_admit_drop_i clear), nor a
// first beat while ts_disc_ready_i is low or an open frame's abort is not yet answered;
// never depends on in_valid_i. Reset: asynchronous, active low; no frame, counters zero.
// Parameters: HOST_DATA_W 64 or 128, NUM_CLASSES 2..8, DESC_W 27.
module vg_txq_wr #(
    parameter integer HOST_DATA_W = 128,
    parameter integer NUM_CLASSES = 8,
    parameter integer DESC_W      = 27
) (
    // clock and reset
    input  wire                      clk_i,
    input  wire                      rst_ni,
    // host beats from the clock-crossing FIFO
    input  wire                      in_valid_i,
    output wire                      in_ready_o,
    input  wire [   HOST_DATA_W-1:0] in_data_i,
    input  wire [ HOST_DATA_W/8-1:0] in_keep_i,
    input  wire                      in_last_i,
    input  wire [               2:0] in_dest_i,
    input  wire [               8:0] in_user_i,
    // configuration and per-class limits (vg_txq_lim)
    input  wire [   NUM_CLASSES-1:0] cfg_ct_en_i,
    input  wire [   NUM_CLASSES-1:0] cfg_preempt_map_i,
    input  wire [               3:0] cfg_ct_start_i,
    input  wire [   NUM_CLASSES-1:0] cfg_admit_drop_i,
    input  wire [NUM_CLASSES*15-1:0] lim_i,
    // room of each class for one maximum frame, from the buffer
    input  wire [   NUM_CLASSES-1:0] q_room_i,
    // buffer write port (one write context)
    output wire                      wr_valid_o,
    input  wire                      wr_ready_i,
    output wire [             255:0] wr_data_o,
    output wire                      wr_sof_o,
    output wire                      wr_eof_o,
    output wire                      wr_commit_o,
    output wire                      wr_open_o,
    output wire [               2:0] wr_queue_o,
    output wire [        DESC_W-1:0] wr_desc_o,
    // discard event
    output wire                      evt_drop_o,
    // discard of a requesting frame that never opened: an error completion (VG_TS_ERR_*)
    output wire                      evt_ts_disc_o,
    output wire [               7:0] ts_disc_tsid_o,
    output wire [               2:0] ts_disc_cls_o,
    input  wire                      ts_disc_ready_i,    // a frame may start
    // the buffer took the open frame off its queue (the cycle after its abort word)
    input  wire                      evt_q_abort_i,
    // discard record for the statistics unit (one cycle per discarded frame)
    output wire                      stat_txq_valid_o,
    output wire [               2:0] stat_txq_cls_o,
    output wire [               2:0] stat_txq_reason_o,
    // power control: idle at a frame boundary with no word in the output register; a host
    // frame waiting for room (a first beat held, or a word the buffer refused in two
    // cycles in a row: only frames sent on the line can free cells for it)
    output wire                      sts_idle_o,
    output wire                      sts_room_wait_o
);

  `include "vg_mac.vh"
  `include "vg_txq_pkg.vh"

  localparam integer KW = HOST_DATA_W / 8;  // TKEEP bits
  localparam integer BPW = 256 / HOST_DATA_W;  // beats per buffer word
  localparam integer BIW = $clog2(BPW);
  localparam integer LW = 15;  // running length, one bit above the largest limit
  localparam integer CIW = $clog2(NUM_CLASSES);  // class index width
  localparam integer WNW = 4;  // words handed over, saturating at 15
  localparam [BIW-1:0] BIDX_LAST = {BIW{1'b1}};
  localparam [3:0] NC_C = NUM_CLASSES[3:0];
  localparam [WNW-1:0] WN_MAX = {WNW{1'b1}};
  // Discard reasons.
  localparam integer RW = 3;
  localparam [RW-1:0] DROP_NONE = 3'd0;
  localparam [RW-1:0] DROP_DEST = 3'd1;
  localparam [RW-1:0] DROP_QUOTA = 3'd2;
  localparam [RW-1:0] DROP_KEEP = 3'd3;
  localparam [RW-1:0] DROP_LEN = 3'd4;

  if (((HOST_DATA_W != 64) && (HOST_DATA_W != 128)) || (NUM_CLASSES < 2) ||
      (NUM_CLASSES > 8) || (DESC_W != TXQ_DESC_W)) begin : g_bad_param
    initial begin
      $display("vg_txq_wr: HOST_DATA_W must be 64 or 128, NUM_CLASSES 2..8, DESC_W 27");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cut-through start word: cfg_ct_start_i - 1, with 0 acting as 1 (quasi-static)
  // ---------------------------------------------------------------------------------------
  reg     [     WNW-1:0] start_m1_q;
  wire    [     WNW-1:0] start_m1_d = (cfg_ct_start_i == 4'd0) ? 4'd0 : cfg_ct_start_i - 4'd1;

  // ---------------------------------------------------------------------------------------
  // Beat checks
  // ---------------------------------------------------------------------------------------
  reg                    first_q;  // next beat is the first of a frame
  reg                    first_d;
  reg                    disc_q;  // rest of the frame is dropped
  reg                    disc_d;
  reg     [      RW-1:0] reason_q;  // discard reason of the frame
  reg     [      RW-1:0] reason_d;
  reg                    sent_q;  // words of this frame are in the buffer or the output
  reg                    sent_d;
  reg     [     BIW-1:0] bidx_q;  // beat slot in the word being packed
  reg     [     BIW-1:0] bidx_d;
  reg     [      LW-1:0] len_q;  // bytes of the frame so far
  reg     [      LW-1:0] len_d;
  reg     [      LW-1:0] room_q;  // bytes the frame may still add (limit minus len_q)
  reg     [      LW-1:0] room_d;
  reg                    ct_q;  // the frame may open before its end (cut-through class)
  reg                    ct_d;
  reg                    open_q;  // the frame is open in its queue
  reg                    open_d;
  reg     [     WNW-1:0] wn_q;  // data words of the frame handed over (saturating)
  reg     [     WNW-1:0] wn_d;
  reg     [         2:0] dest_q;
  reg     [         8:0] user_q;
  reg     [VG_LEN_W-1:0] plim_q;  // class limit of the frame: its provisional length
  reg     [       255:0] pack_q;  // word being packed

  wire                   beat = in_valid_i & in_ready_o;
  wire                   keep_full = &in_keep_i;
  wire    [      KW-1:0] keep_inc = in_keep_i + 1'b1;
  wire                   keep_contig = ((keep_inc & in_keep_i) == {KW{1'b0}}) & (|in_keep_i);
  wire                   keep_bad = in_last_i ? ~keep_contig : ~keep_full;
  wire                   dest_ok = ({1'b0, in_dest_i} < NC_C);
  wire                   dest_bad = first_q & ~dest_ok;
  // Class of the first beat, as an index that stays inside the per-class vectors.
  wire    [     CIW-1:0] cidx = dest_ok ? in_dest_i[CIW-1:0] : {CIW{1'b0}};
  wire    [      LW-1:0] cls_lim = lim_i[LW*cidx+:LW];
  // Admission at the first beat, for a class without room: with cfg_admit_drop_i the frame
  // is discarded whole (nothing of it reaches the buffer); else a cut-through frame waits
  // here until its class has room (it must not stall once open), and a store-and-forward
  // frame goes on and waits wherever the buffer refuses a word (cell back-pressure).
  wire                   ct_cls = cfg_ct_en_i[cidx] & ~cfg_preempt_map_i[cidx];
  wire                   no_room = first_q & dest_ok & ~q_room_i[cidx];
  wire                   hold = no_room & ~cfg_admit_drop_i[cidx] & ct_cls;
  wire                   quota_bad = no_room & cfg_admit_drop_i[cidx];

  // Bytes of this beat: KW before TLAST, the count of set TKEEP bits on TLAST.
  reg     [         4:0] beat_bytes;
  integer                ki;
  always @* begin
    beat_bytes = 5'd0;
    for (ki = 0; ki < KW; ki = ki + 1) begin
      beat_bytes = beat_bytes + {4'd0, in_keep_i[ki]};
    end
  end

  // The length check compares this beat's bytes with the room left, not the running sum
  // with the limit, so that no add precedes the compare in this cycle.
  wire [LW-1:0] beat_bytes_w = {{(LW - 5) {1'b0}}, beat_bytes};
  wire [LW-1:0] len_new = len_q + beat_bytes_w;
  wire [LW-1:0] room = first_q ? cls_lim : room_q;
  wire          len_bad = (beat_bytes_w > room);
  wire          err_now = ~disc_q & (dest_bad | quota_bad | keep_bad | len_bad);
  wire          drop_beat = disc_q | err_now;
  wire [   2:0] dest = first_q ? in_dest_i : dest_q;
  wire [   8:0] user = first_q ? in_user_i : user_q;

  always @* begin
    reason_d = reason_q;
    if (err_now) begin
      if (dest_bad) begin
        reason_d = DROP_DEST;
      end else if (quota_bad) begin
        reason_d = DROP_QUOTA;
      end else if (keep_bad) begin
        reason_d = DROP_KEEP;
      end else begin
        reason_d = DROP_LEN;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Packing and frame state
  // ---------------------------------------------------------------------------------------
  reg          wo_valid_q;
  reg          wo_valid_d;
  reg          wo_load;  // output register takes a data or abort word
  reg          wo_eof_d;
  reg          wo_commit_d;
  reg          wo_open_d;
  reg  [255:0] pack_merged;  // packed word with this beat in its slot, upper slots cleared
  wire         wo_take = wo_valid_q & wr_ready_i;
  wire         word_done = in_last_i | (bidx_q == BIDX_LAST);
  wire         ct_frame = first_q ? ct_cls : ct_q;
  // This data word opens the frame: a cut-through frame reaching its start word before
  // its last word (a frame that ends sooner is committed whole).
  wire         opening = ct_frame & ~open_q & ~in_last_i & (wn_q >= start_m1_q);

  // A frame starts only while the error-completion queue can take its discard event, and
  // not before the buffer has answered the abort of an open frame (its event comes then).
  reg          ab_wait_q;  // the abort word of an open frame is in the output register
  reg          ab_ans_q;  // it was taken in the last cycle: the buffer's answer is on evt_q_abort_i
  wire         ts_gate = ts_disc_ready_i & ~ab_wait_q & ~ab_ans_q;
  assign in_ready_o = (~wo_valid_q | wr_ready_i) & ~hold & (~first_q | ts_gate);

  integer si;
  always @* begin
    pack_merged = pack_q;
    for (si = 0; si < BPW; si = si + 1) begin
      if (bidx_q == si[BIW-1:0]) begin
        pack_merged[si*HOST_DATA_W+:HOST_DATA_W] = in_data_i;
      end else if (in_last_i && (si[BIW-1:0] > bidx_q)) begin
        pack_merged[si*HOST_DATA_W+:HOST_DATA_W] = {HOST_DATA_W{1'b0}};
      end
    end
  end

  always @* begin
    first_d     = first_q;
    disc_d      = disc_q;
    sent_d      = sent_q;
    bidx_d      = bidx_q;
    len_d       = len_q;
    room_d      = room_q;
    ct_d        = ct_q;
    open_d      = open_q;
    wn_d        = wn_q;
    wo_load     = 1'b0;
    wo_eof_d    = 1'b0;
    wo_commit_d = 1'b0;
    wo_open_d   = 1'b0;
    if (beat) begin
      first_d = in_last_i;
      len_d   = in_last_i ? {LW{1'b0}} : len_new;
      room_d  = room - beat_bytes_w;
      ct_d    = ct_frame;
      if (in_last_i) begin
        open_d = 1'b0;
        wn_d   = {WNW{1'b0}};
      end
      if (err_now) begin
        // Abort the part already handed to the buffer; drop the rest of the frame.
        wo_load  = sent_q;
        wo_eof_d = 1'b1;
        disc_d   = ~in_last_i;
        sent_d   = 1'b0;
        bidx_d   = {BIW{1'b0}};
      end else if (disc_q) begin
        disc_d = ~in_last_i;
      end else begin
        bidx_d = word_done ? {BIW{1'b0}} : bidx_q + 1'b1;
        if (word_done) begin
          wo_load     = 1'b1;
          wo_eof_d    = in_last_i;
          wo_commit_d = in_last_i;
          wo_open_d   = opening;
          sent_d      = ~in_last_i;
          if (!in_last_i) begin
            open_d = open_q | opening;
            wn_d   = (wn_q == WN_MAX) ? wn_q : wn_q + 1'b1;
          end
        end
      end
    end
  end

  always @* begin
    wo_valid_d = wo_valid_q;
    if (wo_load) begin
      wo_valid_d = 1'b1;
    end else if (wo_take) begin
      wo_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Discard event and statistics record: one per discarded frame, at its TLAST beat
  // ---------------------------------------------------------------------------------------
  reg        evt_q;
  reg        refused_q;  // the output word was not taken in the last cycle
  wire       drop_end = beat & in_last_i & drop_beat;
  // discard record: the reason in the statistics unit's encoding (vg_stat_pkg.vh)
  reg  [2:0] stat_reason_d;
  reg  [2:0] stat_reason_q;
  reg  [2:0] stat_cls_q;
  // error completion of a requesting frame discarded before it opened
  wire       ts_disc = drop_end & user[VG_TX_TUSER_TSREQ] & ~open_q;
  reg        ts_disc_q;
  reg  [7:0] ts_disc_tsid_q;
  reg  [2:0] ts_disc_cls_q;
  // ... or after it opened, taken off its queue by the buffer before any engine popped it
  // (a popped frame reaches the framer, whose end event gives its completion). The first
  // beat gate above keeps the next frame's discard event after this one.
  wire       ab_load = beat & err_now & sent_q & open_q;
  reg        ab_tsreq_q;
  reg  [7:0] ab_tsid_q;
  reg  [2:0] ab_cls_q;
  wire       ts_abort = ab_ans_q & evt_q_abort_i & ab_tsreq_q;
  reg        ab_wait_d;

  always @* begin
    ab_wait_d = ab_wait_q;
    if (ab_load) begin
      ab_wait_d = 1'b1;
    end else if (wo_take) begin
      ab_wait_d = 1'b0;
    end
  end

  always @* begin
    case (reason_d)
      DROP_KEEP:  stat_reason_d = 3'd1;
      DROP_DEST:  stat_reason_d = 3'd2;
      DROP_QUOTA: stat_reason_d = 3'd3;
      default:    stat_reason_d = 3'd0;
    endcase
  end

  always @(posedge clk_i) begin
    if (drop_end) begin
      stat_reason_q <= stat_reason_d;
      stat_cls_q    <= dest;
    end
    if (ab_load) begin
      ab_tsreq_q <= user[VG_TX_TUSER_TSREQ];
      ab_tsid_q  <= user[VG_TX_TUSER_TSID_LSB+:VG_TSID_W];
      ab_cls_q   <= dest;
    end
    if (ts_disc) begin
      ts_disc_tsid_q <= user[VG_TX_TUSER_TSID_LSB+:VG_TSID_W];
      ts_disc_cls_q  <= dest;
    end else if (ts_abort) begin
      ts_disc_tsid_q <= ab_tsid_q;
      ts_disc_cls_q  <= ab_cls_q;
    end
  end

  assign stat_txq_valid_o  = evt_q;
  assign stat_txq_cls_o    = stat_cls_q;
  assign stat_txq_reason_o = stat_reason_q;
  assign evt_ts_disc_o     = ts_disc_q;
  assign ts_disc_tsid_o    = ts_disc_tsid_q;
  assign ts_disc_cls_o     = ts_disc_cls_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_m1_q <= {WNW{1'b0}};
      first_q    <= 1'b1;
      disc_q     <= 1'b0;
      reason_q   <= DROP_NONE;
      sent_q     <= 1'b0;
      bidx_q     <= {BIW{1'b0}};
      len_q      <= {LW{1'b0}};
      room_q     <= {LW{1'b0}};
      ct_q       <= 1'b0;
      open_q     <= 1'b0;
      wn_q       <= {WNW{1'b0}};
      wo_valid_q <= 1'b0;
      evt_q      <= 1'b0;
      refused_q  <= 1'b0;
      ts_disc_q  <= 1'b0;
      ab_wait_q  <= 1'b0;
      ab_ans_q   <= 1'b0;
    end else begin
      start_m1_q <= start_m1_d;
      first_q    <= first_d;
      disc_q     <= disc_d;
      reason_q   <= reason_d;
      sent_q     <= sent_d;
      bidx_q     <= bidx_d;
      len_q      <= len_d;
      room_q     <= room_d;
      ct_q       <= ct_d;
      open_q     <= open_d;
      wn_q       <= wn_d;
      wo_valid_q <= wo_valid_d;
      evt_q      <= drop_end;
      refused_q  <= wo_valid_q & ~wr_ready_i;
      ts_disc_q  <= ts_disc | ts_abort;
      ab_wait_q  <= ab_wait_d;
      ab_ans_q   <= ab_wait_q & wo_take;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers: frame sideband, packed word, output word
  // ---------------------------------------------------------------------------------------
  reg  [       255:0] wo_data_q;
  reg                 wo_sof_q;
  reg                 wo_eof_q;
  reg                 wo_commit_q;
  reg                 wo_open_q;
  reg  [         2:0] wo_queue_q;
  reg  [  DESC_W-1:0] wo_desc_q;

  // Descriptor of the frame, field by field (layout in vg_txq_pkg.vh): the final one on
  // the last word, else the provisional one (length = class limit) that an opening word
  // gives; CT marks a frame that opened (or opens) before its end.
  wire [VG_LEN_W-1:0] plim = first_q ? cls_lim[VG_LEN_W-1:0] : plim_q;
  reg  [  DESC_W-1:0] desc_new;
  always @* begin
    desc_new                               = {DESC_W{1'b0}};
    desc_new[TXQ_DESC_LEN_LSB+:VG_LEN_W]   = in_last_i ? len_new[VG_LEN_W-1:0] : plim;
    desc_new[TXQ_DESC_TSREQ]               = user[VG_TX_TUSER_TSREQ];
    desc_new[TXQ_DESC_TSID_LSB+:VG_TSID_W] = user[VG_TX_TUSER_TSID_LSB+:VG_TSID_W];
    desc_new[TXQ_DESC_CLS_LSB+:VG_CLS_W]   = dest;
    desc_new[TXQ_DESC_CT]                  = open_q | opening;
  end

  always @(posedge clk_i) begin
    if (beat && first_q) begin
      dest_q <= in_dest_i;
      user_q <= in_user_i;
      plim_q <= cls_lim[VG_LEN_W-1:0];
    end
    if (beat && !drop_beat) begin
      pack_q <= pack_merged;
    end
    if (wo_load) begin
      wo_data_q  <= pack_merged;
      wo_queue_q <= dest;
      wo_desc_q  <= desc_new;
    end
  end

  // Output word marks: start, end, commit and cut-through open (control, reset).
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wo_sof_q    <= 1'b0;
      wo_eof_q    <= 1'b0;
      wo_commit_q <= 1'b0;
      wo_open_q   <= 1'b0;
    end else if (wo_load) begin
      wo_sof_q    <= ~sent_q;
      wo_eof_q    <= wo_eof_d;
      wo_commit_q <= wo_commit_d;
      wo_open_q   <= wo_open_d;
    end
  end

  assign wr_valid_o      = wo_valid_q;
  assign wr_data_o       = wo_data_q;
  assign wr_sof_o        = wo_sof_q;
  assign wr_eof_o        = wo_eof_q;
  assign wr_commit_o     = wo_commit_q;
  assign wr_open_o       = wo_open_q;
  assign wr_queue_o      = wo_queue_q;
  assign wr_desc_o       = wo_desc_q;
  assign evt_drop_o      = evt_q;
  assign sts_idle_o      = first_q & ~wo_valid_q & ~evt_q & ~ab_ans_q & ~ts_disc_q;
  assign sts_room_wait_o = (in_valid_i & hold) | (wo_valid_q & ~wr_ready_i & refused_q);

endmodule
`resetall
