`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_slot: slot scheduler of the TX framer (first pipeline stage).
// Function: every cycle is one slot of the frame-aligned word stream (one XGMII word, at
// lane offset 0 or 4): a preamble slot, a frame beat, a pad beat, or a gap slot. The
// number of gap slots after the last word comes from the deficit idle count, so that /S/
// lands on lane 0 or 4 of the earliest slot allowed by the average gap; after a frame that
// ends with /E/ no /S/ goes into the word after the last word that holds /E/. Frames that
// start while a link fault is signalled are taken and discarded whole; a beat missing inside
// a frame ends it as an abort word (/E/) and the rest of the frame is discarded. Every
// other frame the merge hands over starts in the first start slot (transmit enable and
// class pause act at the merge).
// Latency: 1 cycle (decision to s1_* registers).
// Handshake: mac_ready_o is a register, high only in beat slots and while discarding. A
// frame starts when mac_valid_i and mac_sof_i are seen with mac_ready_o low in a start
// slot; its first beat is taken in the next cycle.
// Clock domain: clk_i. Reset: asynchronous, active low; waits for a frame, no deficit.
// Parameters: none. cfg_ipg_bytes_i below 8 acts as 8.
module vg_txfr_slot (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // frame stream from the MAC merge
    input  wire        mac_valid_i,
    output wire        mac_ready_o,
    input  wire [63:0] mac_data_i,
    input  wire [ 3:0] mac_bytes_i,
    input  wire        mac_sof_i,
    input  wire        mac_eof_i,
    input  wire        mac_err_i,
    input  wire [ 2:0] mac_cls_i,
    input  wire        mac_tsreq_i,
    input  wire [ 7:0] mac_tsid_i,
    input  wire [ 2:0] mac_kind_i,
    input  wire [ 1:0] mac_smd_idx_i,
    input  wire [ 1:0] mac_frag_cnt_i,
    input  wire        mac_final_i,
    // configuration and reconciliation sublayer requests
    input  wire        cfg_pad_en_i,
    input  wire [ 4:0] cfg_ipg_bytes_i,
    input  wire        rs_tx_rf_i,
    input  wire        rs_tx_idle_i,
    // slot towards the FCS stage (registered)
    output wire        s1_frm_o,          // slot holds frame content (preamble, beat, abort)
    output wire        s1_pre_o,          // preamble word
    output wire        s1_dat_o,          // frame or pad beat: feeds the CRC
    output wire        s1_last_o,         // last word of the frame: FCS or /E/ follows
    output wire        s1_init_o,         // first beat: CRC starts from its initial value
    output wire        s1_psel_o,         // preemptable frame (START or CONT beat)
    output wire        s1_cont_o,         // preamble slot of a CONT: restore the frame's CRC
    output wire        s1_err_o,          // with s1_last_o: end with /E/
    output wire        s1_final_o,        // with s1_last_o: FCS (1) or mCRC (0)
    output wire        s1_off4_o,         // the slot sits at lane offset 4
    output wire [ 3:0] s1_bytes_o,        // valid octets from lane 0 (0 on an abort word)
    output wire [63:0] s1_data_o,         // octets, zero beyond s1_bytes_o
    output wire        rf_o,              // registered remote fault request
    // sideband of the frame that starts in the s1 preamble slot (held to the next start)
    output wire        s1_tsreq_o,        // timestamp request (EXPRESS and START only)
    output wire [ 7:0] s1_tsid_o,
    output wire [ 2:0] s1_cls_o,
    output wire [ 2:0] s1_kind_o,
    // frame or fragment end for the statistics record (registered, with or without error)
    output wire        evt_end_o,         // the last word of a frame or fragment
    output wire        evt_end_err_o,     // it ends with /E/
    output wire        evt_end_final_o,   // the frame's last fragment (or a whole frame)
    output wire        evt_end_psel_o,    // preemptable MAC (SMD-S or SMD-C)
    output wire [14:0] evt_end_len_o,     // its octets with the FCS or mCRC
    // link-fault discard event (registered)
    output wire        evt_fault_drop_o,  // a frame is discarded for a link fault
    // with evt_fault_drop_o: the dropped frame's timestamp request, ID and class
    output wire        drop_tsreq_o,
    output wire [ 7:0] drop_tsid_o,
    output wire [ 2:0] drop_cls_o
);

  `include "vg_mac.vh"
  `include "vg_xgmii.vh"

  // ---- slot states ----
  localparam integer ST_W = 2;
  localparam [ST_W-1:0] ST_WAIT = 2'd0;  // start slot: look for a sof beat
  localparam [ST_W-1:0] ST_DATA = 2'd1;  // one frame beat per slot
  localparam [ST_W-1:0] ST_PAD = 2'd2;  // zero beats up to 60 octets
  localparam [ST_W-1:0] ST_GAP = 2'd3;  // FCS tail and idle up to the earliest start slot

  localparam [4:0] IPG_MIN_BYTES = 5'd8;
  localparam [3:0] BEAT_BYTES = 4'd8;
  localparam [3:0] PAD_LAST_IDX = 4'd7;  // 60 octets: beats 0..6 full, beat 7 of 4 octets
  localparam [3:0] PAD_LAST_BYTES = 4'd4;
  localparam [3:0] BIDX_SAT = 4'd8;
  localparam [3:0] ABORT_BYTES = 4'd0;  // an abort word carries /E/ from lane 0
  localparam [2:0] SLOTS_ONE = 3'd1;

  // ---- registered configuration and requests ----
  reg         rf_q;
  reg         idle_q;
  reg         pad_en_q;
  reg  [ 4:0] ipg_q;
  reg  [ 4:0] ipg_d;

  // ---- slot control ----
  reg  [ 1:0] st_q;
  reg  [ 1:0] st_d;
  reg         ready_q;
  reg         ready_d;
  reg         drain_q;
  reg         drain_d;
  reg         early_q;  // this start slot is the earliest one after the gap
  reg         early_d;
  reg         nxt_off4_q;  // offset of a start in the earliest slot
  reg         nxt_off4_d;
  reg  [ 1:0] nxt_dic_q;  // deficit after a start in the earliest slot
  reg  [ 1:0] nxt_dic_d;
  reg         off4_q;  // offset of the current frame and of its gap slots
  reg         off4_d;
  reg  [ 1:0] dic_q;  // deficit in front of the current frame
  reg  [ 1:0] dic_d;
  reg  [ 2:0] gap_cnt_q;  // gap slots left after this one
  reg  [ 2:0] gap_cnt_d;
  reg  [ 3:0] bidx_q;  // beats of the frame so far, saturating
  reg  [ 3:0] bidx_d;
  reg  [ 2:0] kind_q;
  reg  [ 2:0] kind_d;

  // ---- frame attributes (datapath) ----
  reg  [13:0] len_q;  // octets in the beats before this one
  reg  [13:0] len_d;
  reg         len_en;
  reg         fr_err_q;  // eof attributes kept for the pad beats
  reg         fr_final_q;
  wire        fr_en;

  // ---- s1 slot registers ----
  reg         s1_frm_q;
  reg         s1_pre_q;
  reg         s1_dat_q;
  reg         s1_last_q;
  reg         s1_off4_q;
  reg         s1_cont_q;
  reg         s1_frm_d;
  reg         s1_pre_d;
  reg         s1_dat_d;
  reg         s1_last_d;
  reg         s1_init_q;
  reg         s1_psel_q;
  reg         s1_err_q;
  reg         s1_final_q;
  reg  [ 3:0] s1_bytes_q;
  reg  [63:0] s1_data_q;
  reg         s1_init_d;
  reg         s1_err_d;
  reg         s1_final_d;
  reg  [ 3:0] s1_bytes_d;
  reg  [63:0] s1_data_d;
  wire        s1_en;
  reg         s1_tsreq_q;
  reg  [ 7:0] s1_tsid_q;
  reg  [ 2:0] s1_cls_q;
  reg  [ 2:0] s1_kind_q;

  // ---- events ----
  reg         evt_drop_q;
  reg         evt_drop_d;
  reg  [14:0] evt_len_d;

  // ---- slot decode ----
  wire        fault;
  wire        wait_slot;
  wire        sof_seen;
  wire        start;
  wire        drop;
  wire        stray;
  wire        dat_slot;
  wire        dat_beat;
  wire        underrun;
  wire        eof_beat;
  wire        pad_slot;
  wire        pad_frame;
  wire        pad_more;
  wire        pad_tail;
  wire        kind_psel;
  wire        kind_counted;
  reg  [ 3:0] beat_bytes;
  reg         last_word;  // this slot holds the last word of the frame
  reg  [ 3:0] last_bytes;
  reg         last_err;
  reg         last_final;
  reg  [63:0] pre_word;
  reg  [ 7:0] pre_lane6;
  reg  [ 7:0] pre_lane7;

  // ---- deficit idle count ----
  reg  [ 5:0] dic_base_q;  // 4 * offset + 4 + ipg + deficit of the current frame
  reg  [ 5:0] dic_base_d;
  reg  [ 5:0] dic_sum;  // the same plus the octets of the last word
  wire [ 2:0] slots_rel;  // slots from the last slot to the earliest start slot
  // ---- error end ----
  reg  [ 4:0] term_oct;  // octet of /T/ counted from lane 0 of the last slot's output word
  wire [ 2:0] err_slots;  // slots to lane 0 of the second word after the /T/ word
  wire        err_push;  // an /E/ end would put /S/ into the word after an error word
  wire [ 2:0] slots;  // slots from the last slot to the earliest start slot, all rules

  // lane_mask(n): ones in the octets below n
  function automatic [63:0] lane_mask;
    input [3:0] n;
    integer l;
    begin
      for (l = 0; l < 8; l = l + 1) begin
        lane_mask[8*l+:8] = (l[3:0] < n) ? 8'hFF : 8'h00;
      end
    end
  endfunction

  always @* begin
    ipg_d = (cfg_ipg_bytes_i < IPG_MIN_BYTES) ? IPG_MIN_BYTES : cfg_ipg_bytes_i;
  end

  // ---- slot decode ----
  assign fault = rf_q | idle_q;
  assign wait_slot = (st_q == ST_WAIT) & ~drain_q;
  assign sof_seen = mac_valid_i & mac_sof_i;
  // a link fault discards a waiting frame
  assign start = wait_slot & sof_seen & ~fault;
  assign drop = wait_slot & sof_seen & fault;
  // a beat without sof where a frame must start is discarded up to its eof
  assign stray = wait_slot & mac_valid_i & ~mac_sof_i;
  assign dat_slot = (st_q == ST_DATA);
  assign dat_beat = dat_slot & mac_valid_i;
  assign underrun = dat_slot & ~mac_valid_i;
  assign eof_beat = dat_beat & mac_eof_i;
  assign pad_slot = (st_q == ST_PAD);
  assign kind_psel = (kind_q == VG_MM_KIND_START) | (kind_q == VG_MM_KIND_CONT);
  assign kind_counted = (kind_q == VG_MM_KIND_EXPRESS) | kind_psel;
  // Whole frames are padded (express, a preemptable frame in one fragment); fragments are
  // not, and the verify and respond mPackets arrive as 60 octets.
  assign pad_frame = pad_en_q & mac_final_i &
      ((kind_q == VG_MM_KIND_EXPRESS) | (kind_q == VG_MM_KIND_START));
  assign pad_more = pad_frame & (bidx_q < PAD_LAST_IDX);
  assign pad_tail = pad_frame & (bidx_q == PAD_LAST_IDX) & (mac_bytes_i < PAD_LAST_BYTES);

  always @* begin
    beat_bytes = mac_eof_i ? mac_bytes_i : BEAT_BYTES;
    if (mac_eof_i & pad_more) begin
      beat_bytes = BEAT_BYTES;
    end else if (mac_eof_i & pad_tail) begin
      beat_bytes = PAD_LAST_BYTES;
    end
  end

  always @* begin
    last_word  = 1'b0;
    last_bytes = beat_bytes;
    last_err   = mac_err_i;
    last_final = mac_final_i;
    if (underrun) begin
      last_word  = 1'b1;
      last_bytes = ABORT_BYTES;
      last_err   = 1'b1;
      last_final = 1'b1;
    end else if (pad_slot) begin
      last_word  = (bidx_q == PAD_LAST_IDX);
      last_bytes = last_word ? PAD_LAST_BYTES : BEAT_BYTES;
      last_err   = fr_err_q;
      last_final = fr_final_q;
    end else if (eof_beat & ~pad_more) begin
      last_word = 1'b1;
    end
  end

  // ---- preamble word: /S/, preamble octets, then SFD or SMD (and fragment count) ----
  always @* begin
    pre_lane6 = VG_XGMII_PREAMBLE;
    pre_lane7 = VG_XGMII_SFD;
    case (mac_kind_i)
      VG_MM_KIND_START:   pre_lane7 = VG_MM_SMD_S[8*mac_smd_idx_i+:8];
      VG_MM_KIND_CONT: begin
        pre_lane6 = VG_MM_SMD_C[8*mac_smd_idx_i+:8];
        pre_lane7 = VG_MM_FRAG_CNT[8*mac_frag_cnt_i+:8];
      end
      VG_MM_KIND_VERIFY:  pre_lane7 = VG_MM_SMD_V;
      VG_MM_KIND_RESPOND: pre_lane7 = VG_MM_SMD_R;
      default:            pre_lane7 = VG_XGMII_SFD;
    endcase
    pre_word = {pre_lane7, pre_lane6, {5{VG_XGMII_PREAMBLE}}, VG_XGMII_START};
  end

  // ---- deficit idle count ----
  // /T/ sits at octet T = 4 * off4 + last_bytes + 4 of the last slot (after the FCS); the
  // target start is P = T + ipg. With r = P mod 4, /S/ goes to column floor(P / 4) while
  // deficit + r stays at most 3 (the deficit becomes deficit + r), else one column later
  // (the deficit becomes deficit + r - 4). Both are floor((P + deficit) / 4) with the new
  // deficit (P + deficit) mod 4, so one add of last_bytes to a registered base gives the
  // column (dic_sum[5:2]), the next offset (its parity) and the slot distance (dic_sum[5:3]).
  always @* begin
    dic_base_d = {3'd0, off4_d, 2'b00} + 6'd4 + {1'b0, ipg_q} + {4'd0, dic_d};
    dic_sum    = dic_base_q + {2'd0, last_bytes};
  end
  assign slots_rel = dic_sum[5:3];

  // ---- error end ----
  // The four /E/ sit right before /T/. When /T/ is on lanes 1-7 of its output word, that
  // word holds /E/ and is an error block; the PCS transmit state machine is then in TX_E
  // for the next block and sends an S block as EBLOCK_T, so /S/ must not be in the word
  // right after it. Such a start moves to lane 0 of the word after that one with no deficit
  // (a late start: the gap is at least 4 octets longer than the deficit idle count's, which
  // repays any deficit). /T/ on lane 0 makes a T block: the deficit idle count stands.
  always @* begin
    term_oct = {2'd0, off4_q, 2'b00} + {1'b0, last_bytes} + 5'd4;
  end
  assign err_slots = {1'b0, term_oct[4:3]} + 3'd2;
  assign err_push  = last_err & (term_oct[2:0] != 3'd0) & (slots_rel < err_slots);
  assign slots     = err_push ? err_slots : slots_rel;

  // ---- slot state machine ----
  always @* begin
    st_d       = st_q;
    early_d    = early_q;
    nxt_off4_d = nxt_off4_q;
    nxt_dic_d  = nxt_dic_q;
    off4_d     = off4_q;
    dic_d      = dic_q;
    gap_cnt_d  = gap_cnt_q;
    kind_d     = kind_q;
    case (st_q)
      ST_WAIT: begin
        // a start after the earliest slot is on lane 0 with no deficit: the extra gap of
        // at least four octets pays any deficit
        early_d = 1'b0;
        if (start) begin
          st_d   = ST_DATA;
          off4_d = early_q & nxt_off4_q;
          dic_d  = early_q ? nxt_dic_q : 2'd0;
          kind_d = mac_kind_i;
        end
      end
      ST_DATA: begin
        if (eof_beat & pad_more) begin
          st_d = ST_PAD;
        end
      end
      ST_PAD: begin
        st_d = ST_PAD;
      end
      ST_GAP: begin
        if (gap_cnt_q == 3'd0) begin
          st_d    = ST_WAIT;
          early_d = 1'b1;
        end else begin
          gap_cnt_d = gap_cnt_q - 3'd1;
        end
      end
      default: begin
        st_d = ST_WAIT;
      end
    endcase
    if (last_word) begin
      nxt_off4_d = ~err_push & dic_sum[2];
      nxt_dic_d  = err_push ? 2'd0 : dic_sum[1:0];
      if (slots == SLOTS_ONE) begin
        st_d    = ST_WAIT;
        early_d = 1'b1;
      end else begin
        st_d      = ST_GAP;
        gap_cnt_d = slots - 3'd2;
      end
    end
  end

  // ---- handshake and discard ----
  always @* begin
    drain_d = drain_q;
    if (drain_q & mac_valid_i & ready_q & mac_eof_i) begin
      drain_d = 1'b0;
    end
    if (underrun | drop | stray) begin
      drain_d = 1'b1;
    end
    // beat slots follow the preamble slot and continue up to the eof beat or an underrun
    ready_d = start | (dat_beat & ~mac_eof_i) | drain_d;
  end

  // ---- beat index and length ----
  always @* begin
    bidx_d = bidx_q;
    len_d  = len_q;
    len_en = 1'b0;
    if (start) begin
      bidx_d = 4'd0;
      len_d  = 14'd0;
      len_en = 1'b1;
    end else if ((dat_beat | pad_slot) & ~last_word) begin
      bidx_d = (bidx_q == BIDX_SAT) ? bidx_q : bidx_q + 4'd1;
      len_d  = len_q + {10'd0, BEAT_BYTES};
      len_en = 1'b1;
    end
  end

  assign fr_en = eof_beat;

  // ---- s1 slot ----
  always @* begin
    s1_frm_d   = 1'b0;
    s1_pre_d   = 1'b0;
    s1_dat_d   = 1'b0;
    s1_last_d  = last_word;
    s1_init_d  = 1'b0;
    s1_err_d   = last_err;
    s1_final_d = last_final;
    s1_bytes_d = last_bytes;
    s1_data_d  = {VG_DATA_W{1'b0}};
    if (start) begin
      s1_frm_d   = 1'b1;
      s1_pre_d   = 1'b1;
      s1_last_d  = 1'b0;
      s1_bytes_d = BEAT_BYTES;
      s1_data_d  = pre_word;
    end else if (underrun) begin
      s1_frm_d = 1'b1;
    end else if (dat_beat | pad_slot) begin
      s1_frm_d  = 1'b1;
      s1_dat_d  = 1'b1;
      s1_init_d = (bidx_q == 4'd0) & (kind_q != VG_MM_KIND_CONT);
      if (dat_beat) begin
        s1_data_d = mac_data_i & lane_mask(mac_eof_i ? mac_bytes_i : BEAT_BYTES);
      end
    end
  end

  assign s1_en = s1_frm_d;

  // ---- events for the counters ----
  always @* begin
    evt_len_d  = {1'b0, len_q} + {11'd0, last_bytes} + {11'd0, VG_FCS_BYTES[3:0]};
    evt_drop_d = drop;
  end

  // ---- control registers ----
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_q       <= 1'b0;
      idle_q     <= 1'b0;
      pad_en_q   <= 1'b0;
      ipg_q      <= VG_IPG_DFLT[4:0];
      st_q       <= ST_WAIT;
      ready_q    <= 1'b0;
      drain_q    <= 1'b0;
      early_q    <= 1'b0;
      nxt_off4_q <= 1'b0;
      nxt_dic_q  <= 2'd0;
      off4_q     <= 1'b0;
      dic_q      <= 2'd0;
      dic_base_q <= 6'd4 + VG_IPG_DFLT[5:0];
      gap_cnt_q  <= 3'd0;
      bidx_q     <= 4'd0;
      kind_q     <= VG_MM_KIND_EXPRESS;
      s1_frm_q   <= 1'b0;
      s1_pre_q   <= 1'b0;
      s1_dat_q   <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_off4_q  <= 1'b0;
      s1_cont_q  <= 1'b0;
      evt_drop_q <= 1'b0;
    end else begin
      rf_q       <= rs_tx_rf_i;
      idle_q     <= rs_tx_idle_i;
      pad_en_q   <= cfg_pad_en_i;
      ipg_q      <= ipg_d;
      st_q       <= st_d;
      ready_q    <= ready_d;
      drain_q    <= drain_d;
      early_q    <= early_d;
      nxt_off4_q <= nxt_off4_d;
      nxt_dic_q  <= nxt_dic_d;
      off4_q     <= off4_d;
      dic_q      <= dic_d;
      dic_base_q <= dic_base_d;
      gap_cnt_q  <= gap_cnt_d;
      bidx_q     <= bidx_d;
      kind_q     <= kind_d;
      s1_frm_q   <= s1_frm_d;
      s1_pre_q   <= s1_pre_d;
      s1_dat_q   <= s1_dat_d;
      s1_last_q  <= s1_frm_d & s1_last_d;
      s1_off4_q  <= off4_d;
      s1_cont_q  <= start & (mac_kind_i == VG_MM_KIND_CONT);
      evt_drop_q <= evt_drop_d;
    end
  end

  // ---- s1 control flags: CRC start, CRC select, error and final mark (reset) ----
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_init_q  <= 1'b0;
      s1_psel_q  <= 1'b0;
      s1_err_q   <= 1'b0;
      s1_final_q <= 1'b0;
    end else if (s1_en) begin
      s1_init_q  <= s1_init_d;
      s1_psel_q  <= kind_psel;
      s1_err_q   <= s1_err_d;
      s1_final_q <= s1_final_d;
    end
  end

  // ---- datapath registers (not reset) ----
  always @(posedge clk_i) begin
    if (s1_en) begin
      s1_bytes_q <= s1_bytes_d;
      s1_data_q  <= s1_data_d;
    end
  end

  // Sideband of a frame dropped on a link fault (its sof beat is on mac_* with drop), so
  // that its timestamp request still gets a completion.
  reg       drop_tsreq_q;
  reg [7:0] drop_tsid_q;
  reg [2:0] drop_cls_q;

  always @(posedge clk_i) begin
    if (drop) begin
      drop_tsreq_q <= mac_tsreq_i &
          ((mac_kind_i == VG_MM_KIND_EXPRESS) | (mac_kind_i == VG_MM_KIND_START));
      drop_tsid_q <= mac_tsid_i;
      drop_cls_q <= mac_cls_i;
    end
  end

  assign drop_tsreq_o = drop_tsreq_q;
  assign drop_tsid_o  = drop_tsid_q;
  assign drop_cls_o   = drop_cls_q;

  // Start-of-frame sideband for the time-stamp unit: only the first mPacket of a frame
  // carries its timestamp request (a control flag, reset).
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_tsreq_q <= 1'b0;
    end else if (start) begin
      s1_tsreq_q <= mac_tsreq_i &
          ((mac_kind_i == VG_MM_KIND_EXPRESS) | (mac_kind_i == VG_MM_KIND_START));
    end
  end

  always @(posedge clk_i) begin
    if (start) begin
      s1_tsid_q <= mac_tsid_i;
      s1_cls_q  <= mac_cls_i;
      s1_kind_q <= mac_kind_i;
    end
  end

  always @(posedge clk_i) begin
    if (len_en) begin
      len_q <= len_d;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_err_q   <= 1'b0;
      fr_final_q <= 1'b0;
    end else if (fr_en) begin
      fr_err_q   <= mac_err_i;
      fr_final_q <= mac_final_i;
    end
  end

  // ---- frame or fragment end, every one, for the statistics record ----
  reg         end_q;
  reg         end_err_q;
  reg         end_final_q;
  reg         end_psel_q;
  reg  [14:0] end_len_q;
  wire        end_d = last_word & kind_counted;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
    end else begin
      end_q <= end_d;
    end
  end

  always @(posedge clk_i) begin
    if (end_d) begin
      end_err_q   <= last_err;
      end_final_q <= last_final;
      end_psel_q  <= kind_psel;
      end_len_q   <= evt_len_d;
    end
  end

  assign evt_end_o        = end_q;
  assign evt_end_err_o    = end_err_q;
  assign evt_end_final_o  = end_final_q;
  assign evt_end_psel_o   = end_psel_q;
  assign evt_end_len_o    = end_len_q;

  assign mac_ready_o      = ready_q;
  assign s1_frm_o         = s1_frm_q;
  assign s1_pre_o         = s1_pre_q;
  assign s1_dat_o         = s1_dat_q;
  assign s1_last_o        = s1_last_q;
  assign s1_init_o        = s1_init_q;
  assign s1_psel_o        = s1_psel_q;
  assign s1_cont_o        = s1_cont_q;
  assign s1_err_o         = s1_err_q;
  assign s1_final_o       = s1_final_q;
  assign s1_off4_o        = s1_off4_q;
  assign s1_bytes_o       = s1_bytes_q;
  assign s1_data_o        = s1_data_q;
  assign rf_o             = rf_q;
  assign s1_tsreq_o       = s1_tsreq_q;
  assign s1_tsid_o        = s1_tsid_q;
  assign s1_cls_o         = s1_cls_q;
  assign s1_kind_o        = s1_kind_q;
  assign evt_fault_drop_o = evt_drop_q;

endmodule
`resetall
