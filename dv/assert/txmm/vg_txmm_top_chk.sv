// vg_txmm_top_chk: assertions for vg_txmm_top, bound by module name.
// Streams: the AXI4-Stream hold rule on all three (inputs as the producer's duty, the output
// as the merge's); legal byte counts and kinds; one mPacket at a time on the output; the
// grant kept inside an mPacket, moved to a waiting MAC control frame, else to a waiting
// express frame, at an mPacket end and between mPackets; one source at a time; mPackets
// neither lost nor invented. A MAC control frame (PAUSE/PFC) is 60 octets of EXPRESS kind,
// class 7, FCS, and cuts a preemptable frame as an express frame does.
// MAC merge (IEEE 802.3 Clause 99): EXPRESS ends with the FCS and VERIFY/RESPOND with the
// mCRC (60 octets); a non-final fragment holds at least 64 x (1 + addFragSize) octets with
// its mCRC and the final one at least 64 with its FCS; a frame's fragments are START, then
// CONT with the same SMD frame count and fragment counts 0, 1, 2, ... mod 4; a fragment is
// ended as soon as the size rules allow while an express frame waits; no START while held
// or not active, no CONT while held, no cut while not active; RESPOND mPackets never
// outnumber the verifies received; VERIFY only while verifying, at most verifyLimit per
// verification; the preemptable MAC is active only with both enables and a verified or
// disabled verification. Link failure: preemption ends 2 cycles after the link fails in a
// succeeded verification, the restart event comes with the initial status. To the
// selector: no yield octets while no preemptable frame is open, none while open except
// for a held continuation, at most a minimum fragment plus the final fragment rule while
// active; preemption active as sts_tx_active_o; holdAdvance known and from the table's
// range. Class pause: no data frame's first beat (express or preemptable input) is taken
// once its class has been paused in each of the 64 cycles before (the merge's reaction
// time); such a first beat neither takes the grant nor causes a cut, and a held express
// frame does not keep the grant from a preemptable frame that may go. MAC_CTRL.TX_EN: no
// first beat of a frame or mPacket of any source (express, START or express-format
// preemptable, MAC control frame, VERIFY, RESPOND; a CONT is none) is taken unless
// cfg_tx_en_i was high TXEN_LAT cycles before (1, or 2 where the merge registers it
// twice); the grant rules above hold while it has been high for that long.
module vg_txmm_top_chk #(
    parameter int NUM_CLASSES = 8,
    parameter int TXEN_LAT    = 1
) (
    input logic                   clk_core_i,
    input logic                   rst_core_ni,
    input logic                   tx_e_valid_i,
    input logic                   tx_e_ready_o,
    input logic [           63:0] tx_e_data_i,
    input logic [            3:0] tx_e_bytes_i,
    input logic                   tx_e_sof_i,
    input logic                   tx_e_eof_i,
    input logic [            2:0] tx_e_cls_i,
    input logic                   tx_p_valid_i,
    input logic                   tx_p_ready_o,
    input logic [           63:0] tx_p_data_i,
    input logic [            3:0] tx_p_bytes_i,
    input logic                   tx_p_sof_i,
    input logic                   tx_p_eof_i,
    input logic [           13:0] tx_p_len_i,
    input logic [            2:0] tx_p_cls_i,
    input logic [NUM_CLASSES-1:0] fc_pause_i,
    input logic                   cfg_tx_en_i,
    input logic                   mac_valid_o,
    input logic                   mac_ready_i,
    input logic [           63:0] mac_data_o,
    input logic [            3:0] mac_bytes_o,
    input logic                   mac_sof_o,
    input logic                   mac_eof_o,
    input logic [            2:0] mac_cls_o,
    input logic [            2:0] mac_kind_o,
    input logic [            1:0] mac_smd_idx_o,
    input logic [            1:0] mac_frag_cnt_o,
    input logic                   mac_final_o,
    input logic                   cfg_pmac_en_i,
    input logic                   cfg_preempt_en_i,
    input logic                   cfg_verify_en_i,
    input logic [            1:0] cfg_add_frag_i,
    input logic                   rx_verify_i,
    input logic [            2:0] sts_verify_o,
    input logic                   sts_tx_active_o,
    input logic                   evt_verify_done_o,
    input logic                   link_ok_i,
    input logic                   evt_mm_verify_restart_o,
    input logic                   mm_pre_busy_o,
    input logic [           13:0] mm_pre_yield_octets_o,
    input logic                   mm_preempt_active_o,
    input logic [            7:0] mm_hold_adv_cycles_o,
    input logic [            7:0] mm_rel_adv_cycles_o,
    // internal state of the merge
    input logic                   busy_q,
    input logic [            1:0] grant_q,
    input logic                   arb_fire,
    input logic                   arb_end,
    input logic                   hold_eff_q,
    input logic                   p_fire,
    input logic                   p_msof,
    input logic                   p_end,
    input logic                   p_final,
    input logic [            2:0] p_kind,
    input logic                   m_valid,
    input logic                   m_fire,
    input logic                   m_sof,
    input logic [            2:0] m_kind,
    input logic                   f_valid,
    input logic                   f_fire,
    input logic                   f_sof,
    input logic                   f_eof,
    input logic [            3:0] f_bytes
);

  localparam logic [2:0] KIND_EXPRESS = 3'd0;
  localparam logic [2:0] KIND_START = 3'd1;
  localparam logic [2:0] KIND_CONT = 3'd2;
  localparam logic [2:0] KIND_VERIFY = 3'd3;
  localparam logic [2:0] KIND_RESPOND = 3'd4;
  localparam logic [1:0] GR_E = 2'd0;
  localparam logic [1:0] GR_P = 2'd1;
  localparam logic [1:0] GR_M = 2'd2;
  localparam logic [1:0] GR_F = 2'd3;
  localparam logic [2:0] STS_INITIAL = 3'd1;
  localparam logic [2:0] STS_VERIFYING = 3'd2;
  localparam logic [2:0] STS_SUCCEEDED = 3'd3;
  localparam logic [2:0] STS_FAILED = 3'd4;
  localparam logic [2:0] STS_DISABLED = 3'd5;
  localparam int MPK_OCTETS = 60;  // VERIFY/RESPOND data, and the final fragment minimum
  localparam int VERIFY_LIMIT = 3;
  localparam int MAX_INFLIGHT = 3;

  // mirror of the RTL elaboration check
  initial begin
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) $fatal(1, "vg_txmm_top_chk: NUM_CLASSES 2..8");
    if (TXEN_LAT < 1 || TXEN_LAT > 2) $fatal(1, "vg_txmm_top_chk: TXEN_LAT 1..2");
  end

  // ---- MAC_CTRL.TX_EN: first beats only TXEN_LAT cycles after it was high ----
  // txen_past_q[k-1]: cfg_tx_en_i k cycles before (sampled in reset as well: the input's
  // history, as $past keeps it)
  logic [TXEN_LAT:0] txen_past_q;
  logic              txen_ok;  // high now and in each of the TXEN_LAT cycles before
  logic              first_take;  // a first beat of a frame or mPacket other than CONT taken

  always_ff @(posedge clk_core_i) txen_past_q <= {txen_past_q[TXEN_LAT-1:0], cfg_tx_en_i};

  assign txen_ok = cfg_tx_en_i && (&txen_past_q[TXEN_LAT-1:0]);
  assign first_take = (tx_e_valid_i && tx_e_ready_o && tx_e_sof_i) ||
      (tx_p_valid_i && tx_p_ready_o && tx_p_sof_i) || (m_fire && m_sof) || (f_fire && f_sof);

  a_txen_first :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      first_take |-> txen_past_q[TXEN_LAT-1])
  else $error("vg_txmm_top_chk: first beat taken %0d cycles after cfg_tx_en_i was low", TXEN_LAT);

  // ---- class pause: a first beat of a class paused for the reaction time is held ----
  // paused_run_q[c]: consecutive cycles up to the cycle before in which class c was paused
  localparam int PAUSE_REACT = 64;  // the merge's stated reaction time in core cycles
  int         paused_run_q                                                                [8];
  logic [7:0] held;  // paused in each of the PAUSE_REACT cycles before this one
  logic       e_wait;  // an express beat waits that is not the first beat of a held class
  logic       p_wait;  // the same at the preemptable input

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      foreach (paused_run_q[c]) paused_run_q[c] <= 0;
    end else begin
      foreach (paused_run_q[c]) begin
        if (c >= NUM_CLASSES || !fc_pause_i[c]) paused_run_q[c] <= 0;
        else if (paused_run_q[c] < PAUSE_REACT) paused_run_q[c] <= paused_run_q[c] + 1;
      end
    end
  end

  always_comb foreach (held[c]) held[c] = (paused_run_q[c] >= PAUSE_REACT);

  assign e_wait = tx_e_valid_i && !(tx_e_sof_i && held[tx_e_cls_i]);
  assign p_wait = tx_p_valid_i && !(tx_p_sof_i && held[tx_p_cls_i]);

  a_e_pause :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      tx_e_valid_i && tx_e_ready_o && tx_e_sof_i |-> !held[tx_e_cls_i])
  else $error("vg_txmm_top_chk: express first beat of paused class %0d taken", tx_e_cls_i);

  a_p_pause :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire && tx_p_sof_i |-> !held[tx_p_cls_i])
  else $error("vg_txmm_top_chk: preemptable first beat of paused class %0d taken", tx_p_cls_i);

  // a paused express frame at the input leaves the grant to a preemptable frame that may go
  // (between mPackets, no MAC control frame or VERIFY/RESPOND waiting, no hold in force)
  a_p_not_blocked :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && !busy_q && !arb_fire && !f_valid && !e_wait && !m_valid && p_wait &&
      !hold_eff_q |=> grant_q == GR_P)
  else $error("vg_txmm_top_chk: preemptable frame kept from the grant");

  // ---- stream rules ----
  a_e_hold :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      tx_e_valid_i && !tx_e_ready_o |=> tx_e_valid_i && $stable(
      {tx_e_data_i, tx_e_bytes_i, tx_e_sof_i, tx_e_eof_i}
  ))
  else $error("vg_txmm_top_chk: express input beat changed while not taken");

  a_p_hold :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      tx_p_valid_i && !tx_p_ready_o |=> tx_p_valid_i && $stable(
      {tx_p_data_i, tx_p_bytes_i, tx_p_sof_i, tx_p_eof_i, tx_p_len_i}
  ))
  else $error("vg_txmm_top_chk: preemptable input beat changed while not taken");

  a_mac_hold :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_o && !mac_ready_i |=> mac_valid_o && $stable(
      {
        mac_data_o,
        mac_bytes_o,
        mac_sof_o,
        mac_eof_o,
        mac_cls_o,
        mac_kind_o,
        mac_smd_idx_o,
        mac_frag_cnt_o,
        mac_final_o
      }
  ))
  else $error("vg_txmm_top_chk: output beat changed or vanished while not taken");

  a_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(
      {
        tx_e_ready_o,
        tx_p_ready_o,
        mac_valid_o,
        busy_q,
        grant_q,
        m_fire,
        sts_verify_o,
        sts_tx_active_o,
        evt_verify_done_o
      }
  ))
  else $error("vg_txmm_top_chk: unknown handshake, arbiter or verify state");

  a_mac_bytes :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_o |-> (mac_eof_o ? (mac_bytes_o >= 4'd1 && mac_bytes_o <= 4'd8)
                                 : (mac_bytes_o == 4'd8)))
  else $error("vg_txmm_top_chk: output byte count %0d illegal", mac_bytes_o);

  a_mac_kind :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_o |-> mac_kind_o <= KIND_RESPOND)
  else $error("vg_txmm_top_chk: output kind %0d undefined", mac_kind_o);

  // ---- one source at a time; the grant ----
  a_one_source :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) $onehot0(
      {tx_e_ready_o, tx_p_ready_o, m_fire, f_fire}
  ))
  else $error("vg_txmm_top_chk: more than one source moves a beat");

  a_owner_kept :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      busy_q && !(arb_fire && arb_end) |=> $stable(
      grant_q
  ))
  else $error("vg_txmm_top_chk: source switched inside an mPacket");

  a_express_at_end :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && arb_fire && arb_end && grant_q != GR_E && e_wait &&
      !(f_valid && grant_q != GR_F) |=> grant_q == GR_E)
  else $error("vg_txmm_top_chk: waiting express frame lost the grant at an mPacket end");

  a_express_between :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && !busy_q && !arb_fire && e_wait && !f_valid |=> grant_q == GR_E)
  else $error("vg_txmm_top_chk: waiting express frame lost the grant between mPackets");

  a_fc_at_end :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && arb_fire && arb_end && grant_q != GR_F && f_valid |=> grant_q == GR_F)
  else $error("vg_txmm_top_chk: waiting MAC control frame lost the grant at an mPacket end");

  a_fc_between :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && !busy_q && !arb_fire && f_valid |=> grant_q == GR_F)
  else $error("vg_txmm_top_chk: waiting MAC control frame lost the grant between mPackets");

  a_fc_granted :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) f_fire |-> grant_q == GR_F)
  else $error("vg_txmm_top_chk: MAC control beat without the grant");

  a_fc_hold :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      f_valid && !f_fire |=> f_valid && $stable(
      {f_sof, f_eof, f_bytes}
  ))
  else $error("vg_txmm_top_chk: MAC control beat changed while waiting");

  a_fc_bytes :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      f_valid |-> f_bytes == (f_eof ? 4'd4 : 4'd8))
  else $error("vg_txmm_top_chk: MAC control beat of %0d octets", f_bytes);

  a_m_granted :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) m_fire |-> grant_q == GR_M)
  else $error("vg_txmm_top_chk: VERIFY/RESPOND beat without the grant");

  // ---- output mPackets: one at a time, CRC kind, sizes, fragment order ----
  logic       out_open_q;  // an output mPacket has started and not ended
  int         out_oct_q;  // octets of the output mPacket before this beat
  logic       frm_open_q;  // a preemptable frame has a non-final fragment out
  logic [1:0] frm_idx_q;
  logic [1:0] frm_frag_q;  // fragment count the next CONT must carry
  logic       out_fire;
  int         out_oct;

  assign out_fire = mac_valid_o && mac_ready_i;
  assign out_oct  = (mac_sof_o ? 0 : out_oct_q) + int'(mac_bytes_o);

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      out_open_q <= 1'b0;
      out_oct_q  <= 0;
      frm_open_q <= 1'b0;
      frm_idx_q  <= 2'd0;
      frm_frag_q <= 2'd0;
    end else if (out_fire) begin
      out_open_q <= !mac_eof_o;
      out_oct_q  <= out_oct;
      if (mac_eof_o && (mac_kind_o == KIND_START || mac_kind_o == KIND_CONT)) begin
        frm_open_q <= !mac_final_o;
        frm_idx_q  <= mac_smd_idx_o;
        frm_frag_q <= (mac_kind_o == KIND_START) ? 2'd0 : mac_frag_cnt_o + 2'd1;
      end
    end
  end

  a_out_one_mpacket :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mac_valid_o |-> (out_open_q ? !mac_sof_o : mac_sof_o))
  else $error("vg_txmm_top_chk: output sof inside an mPacket or beat outside one");

  a_express_fcs :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_eof_o && mac_kind_o == KIND_EXPRESS |-> mac_final_o)
  else $error("vg_txmm_top_chk: EXPRESS frame ends with an mCRC");

  a_vr_mcrc :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_eof_o && (mac_kind_o == KIND_VERIFY || mac_kind_o == KIND_RESPOND)
      |-> !mac_final_o && out_oct == MPK_OCTETS)
  else $error("vg_txmm_top_chk: VERIFY/RESPOND not 60 octets with an mCRC (%0d)", out_oct);

  a_frag_min :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_eof_o && !mac_final_o && (mac_kind_o == KIND_START ||
      mac_kind_o == KIND_CONT) |-> out_oct + 4 >= 64 * (1 + int'(cfg_add_frag_i)))
  else $error("vg_txmm_top_chk: non-final fragment of %0d octets with its mCRC", out_oct + 4);

  a_final_frag_min :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_eof_o && mac_final_o && mac_kind_o == KIND_CONT |-> out_oct >= MPK_OCTETS)
  else $error("vg_txmm_top_chk: final fragment of %0d octets with its FCS", out_oct + 4);

  a_start_not_open :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_sof_o && mac_kind_o == KIND_START |-> !frm_open_q)
  else $error("vg_txmm_top_chk: START while the previous preemptable frame is unfinished");

  a_cont_in_order :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      out_fire && mac_sof_o && mac_kind_o == KIND_CONT |-> frm_open_q &&
      mac_smd_idx_o == frm_idx_q && mac_frag_cnt_o == frm_frag_q)
  else
    $error(
        "vg_txmm_top_chk: CONT out of order (frame %0d count %0d)", mac_smd_idx_o, mac_frag_cnt_o
    );

  // ---- preemption rules at the merge input ----
  // octets of the current preemptable mPacket before the input beat, and of the frame
  // after it, counted from the queue manager's length
  int   in_frag_oct_q;
  int   in_rest_q;
  logic in_mpk_q;  // the frame at the preemptable input goes as mPackets
  int   in_rest;
  int   in_frag_oct;
  logic cut;

  assign in_rest     = tx_p_sof_i ? int'(tx_p_len_i) - 8 : in_rest_q;
  assign in_frag_oct = (tx_p_sof_i ? 0 : in_frag_oct_q) + 8;
  assign cut         = p_fire && p_end && !tx_p_eof_i;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      in_frag_oct_q <= 0;
      in_rest_q     <= 0;
      in_mpk_q      <= 1'b0;
    end else if (p_fire) begin
      in_frag_oct_q <= cut ? 0 : in_frag_oct;
      in_rest_q     <= in_rest - 8;
      if (tx_p_sof_i) in_mpk_q <= (p_kind != KIND_EXPRESS);
    end
  end

  a_cut_rules :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      cut |-> in_mpk_q && sts_tx_active_o && in_rest >= MPK_OCTETS &&
      in_frag_oct + 4 >= 64 * (1 + int'(cfg_add_frag_i)))
  else
    $error(
        "vg_txmm_top_chk: fragment cut against the rules (%0d sent, %0d left)", in_frag_oct, in_rest
    );

  a_cut_asap :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      txen_ok && p_fire && !tx_p_sof_i && !tx_p_eof_i && in_mpk_q && sts_tx_active_o &&
      (e_wait || f_valid) &&
      in_rest >= MPK_OCTETS && in_frag_oct + 4 >= 64 * (1 + int'(cfg_add_frag_i)) |-> p_end)
  else $error("vg_txmm_top_chk: express frame waits although the fragment may end");

  a_no_cut_paused :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      cut |-> e_wait || f_valid || hold_eff_q)
  else $error("vg_txmm_top_chk: fragment cut with no express frame that may go");

  a_mcrc_nonfinal :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire && p_end |-> p_final == tx_p_eof_i)
  else $error("vg_txmm_top_chk: preemptable mPacket end with the wrong CRC kind");

  a_start_allowed :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire && p_msof && p_kind == KIND_START |-> sts_tx_active_o && !hold_eff_q)
  else $error("vg_txmm_top_chk: START mPacket while held or not active");

  a_cont_allowed :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire && p_msof && p_kind == KIND_CONT |-> !hold_eff_q)
  else $error("vg_txmm_top_chk: CONT mPacket while held");

  a_express_fmt_inactive :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire && tx_p_sof_i && !sts_tx_active_o |-> p_kind == KIND_EXPRESS)
  else $error("vg_txmm_top_chk: preemptable frame in mPacket format while not active");

  // ---- mPacket conservation ----
  int   inflight_q;
  logic sof_in;
  assign sof_in = (tx_e_valid_i && tx_e_ready_o && tx_e_sof_i) || (p_fire && p_msof) ||
      (m_fire && m_sof) || (f_fire && f_sof);

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) inflight_q <= 0;
    else inflight_q <= inflight_q + int'(sof_in) - int'(out_fire && mac_sof_o);
  end

  a_conserve :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      inflight_q >= 0 && inflight_q <= MAX_INFLIGHT)
  else $error("vg_txmm_top_chk: %0d mPackets inside the merge", inflight_q);

  // ---- verify and respond ----
  int unsigned verify_rx_q;
  int unsigned respond_tx_q;
  int          verify_tx_q;  // VERIFY mPackets of the current verification
  logic        resp_start;
  logic        verify_start;

  assign resp_start   = m_fire && m_sof && m_kind == KIND_RESPOND;
  assign verify_start = m_fire && m_sof && m_kind == KIND_VERIFY;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      verify_rx_q  <= 0;
      respond_tx_q <= 0;
      verify_tx_q  <= 0;
    end else begin
      verify_rx_q  <= verify_rx_q + int'(rx_verify_i);
      respond_tx_q <= respond_tx_q + int'(resp_start);
      if (sts_verify_o != STS_VERIFYING) verify_tx_q <= 0;
      else verify_tx_q <= verify_tx_q + int'(verify_start);
    end
  end

  a_respond_per_verify :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) respond_tx_q <= verify_rx_q)
  else $error("vg_txmm_top_chk: more RESPOND mPackets than verifies received");

  a_verify_only_verifying :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      verify_start |-> sts_verify_o == STS_VERIFYING)
  else $error("vg_txmm_top_chk: VERIFY mPacket while not verifying");

  a_verify_limit :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) verify_tx_q <= VERIFY_LIMIT)
  else $error("vg_txmm_top_chk: more than %0d VERIFY mPackets", VERIFY_LIMIT);

  a_status_code :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      sts_verify_o >= 3'd1 && sts_verify_o <= STS_DISABLED)
  else $error("vg_txmm_top_chk: verify status %0d undefined", sts_verify_o);

  a_done_status :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      evt_verify_done_o |-> sts_verify_o == STS_SUCCEEDED || sts_verify_o == STS_FAILED)
  else $error("vg_txmm_top_chk: verify-done event without a final status");

  a_active_rule :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      sts_tx_active_o |-> (sts_verify_o == STS_SUCCEEDED || sts_verify_o == STS_DISABLED) &&
      $past(
      cfg_pmac_en_i && cfg_preempt_en_i, 2
  ))
  else $error("vg_txmm_top_chk: preemption active without the enables or a verification");

  // ---- link failure ----
  a_link_fail_inactive :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      !link_ok_i && sts_verify_o == STS_SUCCEEDED && cfg_verify_en_i ##1 cfg_verify_en_i |=>
      !sts_tx_active_o)
  else $error("vg_txmm_top_chk: preemption still active 2 cycles after a link failure");

  a_restart_initial :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      evt_mm_verify_restart_o |-> sts_verify_o == STS_INITIAL && !sts_tx_active_o)
  else $error("vg_txmm_top_chk: verify restart event without the initial status");

  // ---- outputs to the selector ----
  a_active_out :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mm_preempt_active_o == sts_tx_active_o)
  else $error("vg_txmm_top_chk: mm_preempt_active_o differs from sts_tx_active_o");

  a_yield_idle :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      !mm_pre_busy_o |-> mm_pre_yield_octets_o == 14'd0)
  else $error("vg_txmm_top_chk: yield octets while no preemptable frame is open");

  a_yield_zero_held :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mm_pre_busy_o && mm_pre_yield_octets_o == 14'd0 |-> hold_eff_q)
  else $error("vg_txmm_top_chk: no yield octets for an open preemptable frame, not held");

  // while active and the frame goes as mPackets: at most a minimum fragment, the 60 octets
  // the final fragment rule may add, the mCRC/FCS, the gap and a continuation's preamble
  a_yield_bound :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      mm_pre_busy_o && in_mpk_q && sts_tx_active_o |->
      int'(mm_pre_yield_octets_o) <= 64 * (1 + int'(cfg_add_frag_i)) + 60 + 4 + 12 + 8)
  else $error("vg_txmm_top_chk: yield octets %0d over the fragment rules", mm_pre_yield_octets_o);

  a_adv_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(
      {mm_pre_busy_o, mm_pre_yield_octets_o, mm_preempt_active_o,
                   evt_mm_verify_restart_o, mm_hold_adv_cycles_o, mm_rel_adv_cycles_o}
  ) && mm_hold_adv_cycles_o >= 8'd25 && mm_hold_adv_cycles_o <= 8'd49 &&
      mm_rel_adv_cycles_o != 8'd0)
  else $error("vg_txmm_top_chk: selector outputs unknown or holdAdvance out of its table");

endmodule
