`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txmm_top: TX MAC merge (IEEE 802.3 Clause 99 transmit side). Merges the express
// (tx_e_*) and preemptable (tx_p_*) streams, the VERIFY/RESPOND mPackets (vg_txmm_verify)
// and the PAUSE/PFC frames (vg_txmm_fcgen) onto the mac_* stream of the framer.
// vg_txmm_pmac labels the preemptable beats and cuts a frame into fragments when an
// express or MAC control frame waits (or a hold is in force) and the fragment size rules
// allow it. A registered grant selects the source whose ready is raised: at the end of an
// mPacket it moves to a waiting MAC control frame, else to a waiting express frame;
// between mPackets the order is MAC control, express, VERIFY/RESPOND, preemptable. While a
// hold is in force no preemptable mPacket starts. A first beat that may not go is not
// taken, is passed over and causes no cut: any source's while cfg_tx_en_i is low, a data
// frame's while its class is paused (fc_pause_i). To the selector: the open preemptable
// frame, its yield octets, preemption active, holdAdvance and releaseAdvance.
// Latency: 1 cycle from a tx_e_*/tx_p_* beat to mac_* (output register slice); an express
// frame waiting behind a preemptable mPacket is taken the cycle after the cut beat. A first
// beat is taken in cycle t only if cfg_tx_en_i was high in t-1 and, for a data frame, its
// class was not paused in all of t-64..t-1; while a class is held, a first beat that
// arrives waits one cycle. Handshake: AXI4-Stream on all three streams; tx_e_ready_o and
// tx_p_ready_o are ANDs of registers (grant, slice space, go); mac_valid_o is a register.
// Clock domain: clk_core_i. Reset: asynchronous, active low; empty, grant on express.
// Parameters: NUM_CLASSES 2..8 (classes of fc_pause_i; the class field selects its bit).
module vg_txmm_top #(
    parameter integer NUM_CLASSES = 8
) (
    // clock and reset
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // express stream from the queue manager
    input  wire                      tx_e_valid_i,
    output wire                      tx_e_ready_o,
    input  wire [              63:0] tx_e_data_i,
    input  wire [               3:0] tx_e_bytes_i,
    input  wire                      tx_e_sof_i,
    input  wire                      tx_e_eof_i,
    input  wire [               2:0] tx_e_cls_i,
    input  wire                      tx_e_tsreq_i,
    input  wire [               7:0] tx_e_tsid_i,
    input  wire [              13:0] tx_e_len_i,
    input  wire                      tx_e_err_i,
    // preemptable stream from the queue manager
    input  wire                      tx_p_valid_i,
    output wire                      tx_p_ready_o,
    input  wire [              63:0] tx_p_data_i,
    input  wire [               3:0] tx_p_bytes_i,
    input  wire                      tx_p_sof_i,
    input  wire                      tx_p_eof_i,
    input  wire [               2:0] tx_p_cls_i,
    input  wire                      tx_p_tsreq_i,
    input  wire [               7:0] tx_p_tsid_i,
    input  wire [              13:0] tx_p_len_i,
    input  wire                      tx_p_err_i,
    // merged stream towards the framer
    output wire                      mac_valid_o,
    input  wire                      mac_ready_i,
    output wire [              63:0] mac_data_o,
    output wire [               3:0] mac_bytes_o,
    output wire                      mac_sof_o,
    output wire                      mac_eof_o,
    output wire [               2:0] mac_cls_o,
    output wire                      mac_tsreq_o,
    output wire [               7:0] mac_tsid_o,
    output wire [              13:0] mac_len_o,
    output wire                      mac_err_o,
    output wire [               2:0] mac_kind_o,
    output wire [               1:0] mac_smd_idx_o,
    output wire [               1:0] mac_frag_cnt_o,
    output wire                      mac_final_o,
    // MAC merge configuration and status
    input  wire                      cfg_pmac_en_i,
    input  wire                      cfg_preempt_en_i,
    input  wire                      cfg_verify_en_i,
    input  wire [               1:0] cfg_add_frag_i,
    input  wire [              15:0] cfg_verify_time_i,
    input  wire [              19:0] cfg_ms_cycles_i,          // core cycles per ms (verify timer)
    input  wire                      cfg_rate_25g_i,           // line rate 25G, else 10G (level)
    // link status from the reconciliation sublayer (level): no local or remote fault
    input  wire                      link_ok_i,
    // hold and release (level), received verify/respond mPackets (pulses)
    input  wire                      hold_req_i,
    input  wire                      rx_verify_i,
    input  wire                      rx_respond_i,
    // class pause from the RX MAC's MAC control decode (level): a data frame's first beat
    // is not taken once its class has been paused for 64 cycles (MAC control,
    // VERIFY/RESPOND and the continuation of a preempted frame are not held)
    input  wire [   NUM_CLASSES-1:0] fc_pause_i,
    // transmit enable (MAC_CTRL.TX_EN, level): while it is low no first beat of a frame or
    // mPacket is taken from any source (a CONT and the beats after a first beat go on)
    input  wire                      cfg_tx_en_i,
    // status, counters, events
    output wire [               2:0] sts_verify_o,
    output wire                      sts_tx_active_o,
    output wire                      evt_verify_done_o,
    output wire                      evt_mm_verify_restart_o,  // restarted on a link failure
    // to the selector (registers): preemptable frame in transmission, the line octets it
    // still occupies before an express frame could start, preemption active, holdAdvance and
    // releaseAdvance in core cycles and (register file) in ns
    output wire                      mm_pre_busy_o,
    output wire [              13:0] mm_pre_yield_octets_o,
    output wire                      mm_preempt_active_o,
    output wire [               7:0] mm_hold_adv_cycles_o,
    output wire [               7:0] mm_rel_adv_cycles_o,
    output wire [              15:0] sts_mm_hold_adv_ns_o,
    output wire [              15:0] sts_mm_rel_adv_ns_o,
    // MAC merge events for the statistics unit: continuation sent, hold request while
    // preemption is active
    output reg                       evt_mm_frag_tx_o,
    output reg                       evt_mm_hold_o,
    // idle: no beat at the inputs or the output, no mPacket in progress, verification at
    // rest, the hold request copied, no MAC control frame waiting and no RX class in XOFF
    // (its refresh timer runs) (power control)
    output wire                      sts_idle_o,
    // flow control: PAUSE/PFC generation (see vg_txmm_fcgen)
    input  wire                      cfg_fc_tx_en_i,
    input  wire                      cfg_fc_tx_mode_i,
    input  wire [             127:0] cfg_fc_quanta_i,
    input  wire [              15:0] cfg_fc_refresh_i,
    input  wire [NUM_CLASSES*16-1:0] cfg_fc_xoff_cells_i,
    input  wire [NUM_CLASSES*16-1:0] cfg_fc_xon_cells_i,
    input  wire [              23:0] cfg_pcp_map_i,
    input  wire [              47:0] cfg_mac_addr_i,
    input  wire                      fc_sw_req_i,
    input  wire [               7:0] cfg_fc_sw_vector_i,
    input  wire [NUM_CLASSES*16-1:0] sts_rx_q_cells_i,
    output wire                      fc_pending_o,
    output wire [   NUM_CLASSES-1:0] sts_fc_xoff_o
);

  `include "vg_mac.vh"

  // ---- elaboration checks ----
  generate
    if ((NUM_CLASSES < 2) || (NUM_CLASSES > VG_MAX_CLASSES)) begin : g_bad_classes
      initial begin
        $display("vg_txmm_top: NUM_CLASSES must be 2..8");
        $finish;
      end
    end
  endgenerate

  // ---- class pause after the reaction time, eight bits (this cycle and the next) ----
  wire [VG_MAX_CLASSES-1:0] held;
  wire [VG_MAX_CLASSES-1:0] held_nx;
  // ---- transmit enable of the cycle before (MAC_CTRL.TX_EN, registered) ----
  reg                       txen_q;
  // ---- per class, a data frame's first beat may not go: held, or transmit disabled ----
  wire [VG_MAX_CLASSES-1:0] stop;
  wire [VG_MAX_CLASSES-1:0] stop_nx;

  // ---- fields of the output slice: queue manager fields, then merge labels ----
  localparam integer F_DATA_LSB = 0;
  localparam integer F_BYTES_LSB = 64;
  localparam integer F_SOF = 68;
  localparam integer F_EOF = 69;
  localparam integer F_CLS_LSB = 70;
  localparam integer F_TSREQ = 73;
  localparam integer F_TSID_LSB = 74;
  localparam integer F_LEN_LSB = 82;
  localparam integer F_ERR = 96;
  localparam integer M_KIND_LSB = 97;
  localparam integer M_SMD_LSB = 100;
  localparam integer M_FRAG_LSB = 102;
  localparam integer M_FINAL = 104;
  localparam integer M_W = 105;

  // ---- sources of the output ----
  localparam integer GR_W = 2;
  localparam [GR_W-1:0] GR_E = 2'd0;  // express input
  localparam [GR_W-1:0] GR_P = 2'd1;  // preemptable input
  localparam [GR_W-1:0] GR_M = 2'd2;  // VERIFY and RESPOND mPackets
  localparam [GR_W-1:0] GR_F = 2'd3;  // MAC control (PAUSE/PFC) frames
  localparam [2:0] FC_CLS = 3'd7;  // class label of a MAC control frame
  localparam [13:0] MPK_LEN = VG_MIN_PAYLOAD[13:0];

  // ---- preemptable MAC labels ----
  wire [     2:0] p_kind;
  wire [     1:0] p_smd_idx;
  wire [     1:0] p_frag_cnt;
  wire            p_final;
  wire            p_msof;
  wire            p_end;
  wire            p_evt_cont;
  // ---- verify and respond ----
  wire            m_valid;
  wire            m_want;  // a VERIFY/RESPOND beat waits that may be granted
  wire            m_fire;
  wire [     2:0] m_kind;
  wire            m_sof;
  wire            m_eof;
  wire [     3:0] m_bytes;
  wire            active;
  wire            verify_idle;
  wire            link_ok_q;  // the link status the verify state machine last sampled
  // ---- hold ----
  reg             hold_q;
  reg             hold_eff_q;  // hold in force: requested while preemption is active
  wire            hold_eff_d;
  // ---- arbiter ----
  reg  [GR_W-1:0] grant_q;
  reg  [GR_W-1:0] grant_d;
  reg             busy_q;  // an mPacket has started and its end has not passed
  reg             busy_d;
  wire            arb_ready;  // output slice has space (register)
  reg             e_go_q;  // the express input may move a beat (see "class pause")
  wire            e_go_d;
  reg             p_go_q;  // the preemptable input may move a beat
  wire            p_go_d;
  wire            e_paused;  // the express beat is the first beat of a held class
  wire            p_paused;  // the preemptable beat is the first beat of a held class
  wire            e_want;  // an express beat waits that may be granted
  wire            p_want;  // a preemptable beat waits that may be granted
  wire            e_want_nx;  // the same for the next cycle, should the beat still wait
  wire            p_want_nx;
  wire            e_fire;
  wire            p_fire;
  reg             arb_valid;
  wire            arb_fire;
  reg             arb_end;
  reg  [ M_W-1:0] arb_word;
  wire [ M_W-1:0] e_word;
  wire [ M_W-1:0] p_word;
  wire [ M_W-1:0] m_word;
  wire [ M_W-1:0] f_word;
  // ---- MAC control frames ----
  wire            f_valid;
  wire            f_want;  // a MAC control beat waits that may be granted
  wire            f_ready;
  wire            f_fire;
  wire [    63:0] f_data;
  wire [     3:0] f_bytes;
  wire            f_sof;
  wire            f_eof;
  wire            e_wait;  // an express or MAC control frame waits: cut the preemptable one
  wire [ M_W-1:0] mac_word;

  vg_txmm_pmac u_pmac (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_ni),
      .p_fire_i     (p_fire),
      .p_sof_i      (tx_p_sof_i),
      .p_eof_i      (tx_p_eof_i),
      .p_len_i      (tx_p_len_i),
      .e_wait_i     (e_wait),
      .hold_i       (hold_eff_q),
      .hold_nx_i    (hold_eff_d),
      .active_i     (active),
      .add_frag_i   (cfg_add_frag_i),
      .pm_kind_o    (p_kind),
      .pm_smd_idx_o (p_smd_idx),
      .pm_frag_cnt_o(p_frag_cnt),
      .pm_final_o   (p_final),
      .pm_sof_o     (p_msof),
      .pm_end_o     (p_end),
      .evt_cont_o   (p_evt_cont),
      .pre_busy_o   (mm_pre_busy_o),
      .pre_yield_o  (mm_pre_yield_octets_o)
  );

  vg_txmm_verify u_verify (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .cfg_pmac_en_i    (cfg_pmac_en_i),
      .cfg_preempt_en_i (cfg_preempt_en_i),
      .cfg_verify_en_i  (cfg_verify_en_i),
      .cfg_verify_time_i(cfg_verify_time_i),
      .cfg_ms_cycles_i  (cfg_ms_cycles_i),
      .link_ok_i        (link_ok_i),
      .rx_verify_i      (rx_verify_i),
      .rx_respond_i     (rx_respond_i),
      .m_valid_o        (m_valid),
      .m_fire_i         (m_fire),
      .m_kind_o         (m_kind),
      .m_sof_o          (m_sof),
      .m_eof_o          (m_eof),
      .m_bytes_o        (m_bytes),
      .sts_verify_o     (sts_verify_o),
      .sts_tx_active_o  (active),
      .evt_verify_done_o(evt_verify_done_o),
      .evt_restart_o    (evt_mm_verify_restart_o),
      .sts_link_ok_o    (link_ok_q),
      .sts_idle_o       (verify_idle)
  );

  vg_txmm_adv u_adv (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_ni),
      .cfg_rate_25g_i(cfg_rate_25g_i),
      .cfg_add_frag_i(cfg_add_frag_i),
      .hold_adv_cyc_o(mm_hold_adv_cycles_o),
      .rel_adv_cyc_o (mm_rel_adv_cycles_o),
      .hold_adv_ns_o (sts_mm_hold_adv_ns_o),
      .rel_adv_ns_o  (sts_mm_rel_adv_ns_o)
  );

  vg_txmm_fcgen #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_fcgen (
      .clk_core_i         (clk_core_i),
      .rst_core_ni        (rst_core_ni),
      .cfg_fc_tx_en_i     (cfg_fc_tx_en_i),
      .cfg_fc_tx_mode_i   (cfg_fc_tx_mode_i),
      .cfg_fc_quanta_i    (cfg_fc_quanta_i),
      .cfg_fc_refresh_i   (cfg_fc_refresh_i),
      .cfg_fc_xoff_cells_i(cfg_fc_xoff_cells_i),
      .cfg_fc_xon_cells_i (cfg_fc_xon_cells_i),
      .cfg_pcp_map_i      (cfg_pcp_map_i),
      .cfg_mac_addr_i     (cfg_mac_addr_i),
      .fc_sw_req_i        (fc_sw_req_i),
      .cfg_fc_sw_vector_i (cfg_fc_sw_vector_i),
      .sts_rx_q_cells_i   (sts_rx_q_cells_i),
      .fc_valid_o         (f_valid),
      .fc_ready_i         (f_ready),
      .fc_data_o          (f_data),
      .fc_bytes_o         (f_bytes),
      .fc_sof_o           (f_sof),
      .fc_eof_o           (f_eof),
      .fc_pending_o       (fc_pending_o),
      .sts_fc_xoff_o      (sts_fc_xoff_o)
  );

  // ---- class pause ----
  // A class paused for the reaction time is held: a first beat of it is passed over, the
  // grant does not move to it and it causes no cut. The readies cannot look at the beat's
  // class in the cycle it arrives (no input reaches a ready), so the go registers carry
  // the check for the next cycle: a source may move a beat inside an mPacket, or when no
  // class will be held, or when the beat that waits at its input (a waiting beat does not
  // change) will not be the first beat of a held class. A first beat that arrives while
  // some class is held therefore waits one cycle to be seen.
  vg_txmm_pause #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_pause (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .fc_pause_i(fc_pause_i),
      .held_o    (held),
      .held_nx_o (held_nx)
  );

  // ---- transmit enable ----
  // MAC_CTRL.TX_EN low holds every first beat: a data frame's through the go registers,
  // exactly as a held class (stop, stop_nx: the class vector OR the disable, so the class
  // select that feeds the grant and the cut is as deep as before), a MAC control frame's
  // and a VERIFY/RESPOND mPacket's by the registered copy txen_q (their beats come from
  // registers). The beats after a first beat and a CONT (no sof of the frame) are not held:
  // a frame or mPacket that has started finishes.
  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      txen_q <= 1'b0;
    end else begin
      txen_q <= cfg_tx_en_i;
    end
  end

  assign stop = held | {VG_MAX_CLASSES{~txen_q}};
  assign stop_nx = held_nx | {VG_MAX_CLASSES{~cfg_tx_en_i}};

  assign e_paused = tx_e_sof_i & stop[tx_e_cls_i];
  assign p_paused = tx_p_sof_i & stop[tx_p_cls_i];
  assign e_want = tx_e_valid_i & ~e_paused;
  assign p_want = tx_p_valid_i & ~p_paused;
  assign e_want_nx = tx_e_valid_i & ~(tx_e_sof_i & stop_nx[tx_e_cls_i]);
  assign p_want_nx = tx_p_valid_i & ~(tx_p_sof_i & stop_nx[tx_p_cls_i]);
  assign f_want = f_valid & (txen_q | ~f_sof);
  assign m_want = m_valid & (txen_q | ~m_sof);

  assign e_wait = e_want | f_want;

  // Express frames: SFD and FCS, one piece.
  assign e_word = {
    1'b1,
    2'd0,
    2'd0,
    VG_MM_KIND_EXPRESS,
    tx_e_err_i,
    tx_e_len_i,
    tx_e_tsid_i,
    tx_e_tsreq_i,
    tx_e_cls_i,
    tx_e_eof_i,
    tx_e_sof_i,
    tx_e_bytes_i,
    tx_e_data_i
  };
  // Preemptable beats: sof and eof are those of the mPacket (fragment).
  assign p_word = {
    p_final,
    p_frag_cnt,
    p_smd_idx,
    p_kind,
    tx_p_err_i,
    tx_p_len_i,
    tx_p_tsid_i,
    tx_p_tsreq_i,
    tx_p_cls_i,
    p_end,
    p_msof,
    tx_p_bytes_i,
    tx_p_data_i
  };
  // VERIFY and RESPOND: 60 zero octets, ended by the mCRC, no class.
  assign m_word = {
    1'b0,
    2'd0,
    2'd0,
    m_kind,
    1'b0,
    MPK_LEN,
    8'd0,
    1'b0,
    3'd0,
    m_eof,
    m_sof,
    m_bytes,
    {VG_DATA_W{1'b0}}
  };

  // MAC control frames: 60 octets in express format, class 7, no timestamp request.
  assign f_word = {
    1'b1,
    2'd0,
    2'd0,
    VG_MM_KIND_EXPRESS,
    1'b0,
    MPK_LEN,
    8'd0,
    1'b0,
    FC_CLS,
    f_eof,
    f_sof,
    f_bytes,
    f_data
  };

  // ---- hold: registered request, in force only while preemption is active ----
  assign hold_eff_d = hold_q & active;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      hold_q     <= 1'b0;
      hold_eff_q <= 1'b0;
    end else begin
      hold_q     <= hold_req_i;
      hold_eff_q <= hold_eff_d;
    end
  end

  // ---- MAC merge events for the statistics unit ----
  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      evt_mm_hold_o    <= 1'b0;
      evt_mm_frag_tx_o <= 1'b0;
    end else begin
      evt_mm_hold_o    <= hold_eff_d & ~hold_eff_q;
      evt_mm_frag_tx_o <= p_evt_cont;
    end
  end

  // ---- arbiter ----
  // The readies are ANDs of registers: no input valid reaches a ready in the same cycle.
  // A preemptable mPacket starts only while no hold is in force; once started it runs to
  // its end beat, which the preemptable MAC places at the next allowed boundary.
  assign tx_e_ready_o = arb_ready & (grant_q == GR_E) & e_go_q;
  assign tx_p_ready_o = arb_ready & (grant_q == GR_P) & p_go_q;
  assign m_fire       = arb_ready & (grant_q == GR_M) & m_want;
  assign f_ready      = arb_ready & (grant_q == GR_F) & (txen_q | ~f_sof);
  assign f_fire       = f_valid & f_ready;
  assign e_fire       = tx_e_valid_i & tx_e_ready_o;
  assign p_fire       = tx_p_valid_i & tx_p_ready_o;
  assign arb_fire     = e_fire | p_fire | m_fire | f_fire;

  always @* begin
    case (grant_q)
      GR_P: begin
        arb_valid = tx_p_valid_i & p_go_q;
        arb_word  = p_word;
        arb_end   = p_end;
      end
      GR_M: begin
        arb_valid = m_want;
        arb_word  = m_word;
        arb_end   = m_eof;
      end
      GR_F: begin
        arb_valid = f_want;
        arb_word  = f_word;
        arb_end   = f_eof;
      end
      default: begin
        arb_valid = tx_e_valid_i & e_go_q;
        arb_word  = e_word;
        arb_end   = tx_e_eof_i;
      end
    endcase
  end

  // Next grant: kept inside an mPacket; at its end a waiting MAC control frame takes it,
  // else a waiting express frame (the valid of either is its waiting sof beat whenever
  // another source has the grant); between mPackets it moves to the first source with a
  // beat: MAC control, express, VERIFY/RESPOND, preemptable (not while a hold is in force).
  // A first beat that may not go (a paused class, transmit disabled) counts as no beat.
  always @* begin
    busy_d  = busy_q;
    grant_d = grant_q;
    if (arb_fire) begin
      busy_d = ~arb_end;
      if (arb_end & (grant_q != GR_F) & f_want) begin
        grant_d = GR_F;
      end else if (arb_end & (grant_q != GR_E) & e_want) begin
        grant_d = GR_E;
      end
    end else if (~busy_q) begin
      if (f_want) begin
        grant_d = GR_F;
      end else if (e_want) begin
        grant_d = GR_E;
      end else if (m_want) begin
        grant_d = GR_M;
      end else if (p_want & ~hold_eff_q) begin
        grant_d = GR_P;
      end
    end
  end

  // Go registers for the cycle after: inside an mPacket, with transmit enabled and no class
  // held then, or for the beat that waits now (not taken) when it will not be a first beat
  // that may not go; the preemptable input also not while a hold is in force outside an
  // mPacket. After a cut beat the preemptable input's next beat is a continuation, never a
  // first beat.
  assign e_go_d = busy_d | ~|stop_nx | (e_want_nx & ~e_fire);
  assign p_go_d = busy_d |
      (~hold_eff_d & (~|stop_nx | (p_want_nx & ~p_fire) | (p_fire & ~tx_p_eof_i)));

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      busy_q  <= 1'b0;
      grant_q <= GR_E;
      e_go_q  <= 1'b0;
      p_go_q  <= 1'b0;
    end else begin
      busy_q  <= busy_d;
      grant_q <= grant_d;
      e_go_q  <= e_go_d;
      p_go_q  <= p_go_d;
    end
  end

  assign sts_tx_active_o     = active;
  assign mm_preempt_active_o = active;

  // ---- output slice ----
  vg_reg_slice #(
      .WIDTH(M_W)
  ) u_out_slice (
      .clk_i    (clk_core_i),
      .rst_ni   (rst_core_ni),
      .s_valid_i(arb_valid),
      .s_ready_o(arb_ready),
      .s_data_i (arb_word),
      .m_valid_o(mac_valid_o),
      .m_ready_i(mac_ready_i),
      .m_data_o (mac_word)
  );

  assign mac_data_o     = mac_word[F_DATA_LSB+:VG_DATA_W];
  assign mac_bytes_o    = mac_word[F_BYTES_LSB+:VG_BYTES_W];
  assign mac_sof_o      = mac_word[F_SOF];
  assign mac_eof_o      = mac_word[F_EOF];
  assign mac_cls_o      = mac_word[F_CLS_LSB+:VG_CLS_W];
  assign mac_tsreq_o    = mac_word[F_TSREQ];
  assign mac_tsid_o     = mac_word[F_TSID_LSB+:VG_TSID_W];
  assign mac_len_o      = mac_word[F_LEN_LSB+:VG_LEN_W];
  assign mac_err_o      = mac_word[F_ERR];
  assign mac_kind_o     = mac_word[M_KIND_LSB+:VG_MM_KIND_W];
  assign mac_smd_idx_o  = mac_word[M_SMD_LSB+:2];
  assign mac_frag_cnt_o = mac_word[M_FRAG_LSB+:2];
  assign mac_final_o    = mac_word[M_FINAL];

  // ---- power control: registered idle ----
  reg idle_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_idle_q
    if (!rst_core_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= ~tx_e_valid_i & ~tx_p_valid_i & ~busy_q & ~mac_valid_o & verify_idle &
          (hold_q == hold_req_i) & (hold_eff_q == hold_eff_d) & ~p_evt_cont &
          ~fc_pending_o & ~|sts_fc_xoff_o;
    end
  end

  // A change of the link status or of the transmit enable wakes the merge at once (the
  // idle register does not run while the clock is gated): the verify state machine must
  // see a link failure, and txen_q and the go registers follow MAC_CTRL.TX_EN before a
  // beat arrives.
  assign sts_idle_o = idle_q & (link_ok_q == link_ok_i) & (txen_q == cfg_tx_en_i);

endmodule
`resetall
