`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txsel_top: transmission selector. Picks the next frame for each dequeue engine.
// Function: a class is eligible when its queue is non-empty, its gate is open (802.1Qbv,
// vg_txsel_sched on the list in vg_txsel_gcl), its head frame fits before the gate closes
// (guard band, vg_txsel_guard), its credit is not negative (802.1Qav, vg_txsel_cbs), it is
// not paused (pause_i) and, for a preemptable class, no Set-And-Hold-MAC is in force. Among
// the eligible express classes (cfg_preempt_map_i = 0) the highest is requested on deq_e,
// among the preemptable ones on deq_p (vg_prio_enc). hold_o: Set-And-Hold-MAC in force.
// Pipeline: S1 registers the queue status and configuration, S2 the eligibility, S3 picks
// the highest candidate per engine in every cycle; a request is raised only while the
// engine is ready and its class's gate is open, and is taken in that cycle. A popped class
// is masked until q_nonempty_i has shown its pop. While a schedule runs (guard band on),
// only one request is raised per cycle (express first) and none in the 2 cycles after a
// pop, so that every decision sees the line model of every earlier pop.
// Latency: q_nonempty_i rising -> pick 3 cycles later (4 with the guard band on);
// deq_*_valid_o = pick AND gate AND deq_*_ready_i. cfg_tx_en_i low stops new requests 3
// cycles later. Register window: see vg_txsel_gcl. Clock domains: clk_core_i only.
// MAC merge inputs: levels.
// Reset: asynchronous, active low; no request, no schedule (gates open), credits zero.
// Power control: sts_idle_o, and sts_sched_idle_o with the wake time (vg_txsel_wake).
// Parameters: NUM_CLASSES 2..8; GCL_DEPTH 8..256 (power of two); NUM_SHAPERS 1..4.
module vg_txsel_top #(
    parameter integer NUM_CLASSES = 8,
    parameter integer GCL_DEPTH   = 256,
    parameter integer NUM_SHAPERS = 4
) (
    // clock and reset
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // queue status from the queue manager
    input  wire [   NUM_CLASSES-1:0] q_nonempty_i,
    input  wire [NUM_CLASSES*14-1:0] q_head_len_i,
    // configuration
    input  wire                      cfg_tx_en_i,
    input  wire [   NUM_CLASSES-1:0] cfg_preempt_map_i,
    input  wire [               4:0] cfg_ipg_bytes_i,
    input  wire                      cfg_line_25g_i,
    // PTP time from the time-stamp unit
    input  wire [              47:0] ptp_sec_i,
    input  wire [              29:0] ptp_ns_i,
    input  wire                      ptp_step_i,
    // flow control: class paused
    input  wire [   NUM_CLASSES-1:0] pause_i,
    // flow control: a MAC control frame waits or is sent (the guard band counts one)
    input  wire                      fc_pending_i,
    // MAC merge (levels): a preemptable frame is in transmission, the line octets it still
    // takes before an express frame popped now could start, preemption active, holdAdvance
    // and releaseAdvance in core cycles
    input  wire                      mm_pre_busy_i,
    input  wire [              13:0] mm_pre_yield_octets_i,
    input  wire                      mm_preempt_active_i,
    input  wire [               7:0] mm_hold_adv_cycles_i,
    input  wire [               7:0] mm_rel_adv_cycles_i,
    // scheduled traffic: admin values from the register file
    input  wire                      cfg_tas_en_i,
    input  wire                      cfg_tas_change_i,
    input  wire [              47:0] cfg_tas_base_sec_i,
    input  wire [              29:0] cfg_tas_base_ns_i,
    input  wire [              29:0] cfg_tas_cycle_i,
    input  wire [              29:0] cfg_tas_ext_i,
    input  wire [               8:0] cfg_tas_len_i,
    // scheduled traffic: status, counters and events to the register file
    output wire                      sts_tas_pending_o,
    output wire                      sts_tas_oper_en_o,
    output wire [   NUM_CLASSES-1:0] sts_tas_gates_o,
    output wire [               8:0] sts_tas_oper_len_o,
    output wire [              47:0] sts_tas_change_sec_o,
    output wire [              29:0] sts_tas_change_ns_o,
    output wire [              31:0] cnt_tas_change_err_o,
    output wire [              31:0] cnt_tas_overrun_o,
    output wire                      evt_gcl_switch_o,
    output wire                      evt_tas_overrun_o,
    // the operational schedule re-anchored after a PTP time step (statistics unit)
    output wire                      evt_tas_restep_o,
    // transmission overrun of a data frame of a class (statistics unit; never a MAC control
    // frame), one record per class and gate close
    output wire                      stat_ovr_valid_o,
    output wire [               2:0] stat_ovr_class_o,
    // gate control list register window
    input  wire                      gcl_req_i,
    input  wire                      gcl_write_i,
    input  wire                      gcl_oper_i,
    input  wire [               7:0] gcl_idx_i,
    input  wire                      gcl_word_i,
    input  wire [              31:0] gcl_wdata_i,
    input  wire [               3:0] gcl_wstrb_i,
    output wire                      gcl_ack_o,
    output wire [              31:0] gcl_rdata_o,
    // credit-based shapers (tc cbs units)
    input  wire [NUM_SHAPERS*32-1:0] cfg_cbs_idle_i,
    input  wire [NUM_SHAPERS*32-1:0] cfg_cbs_hi_i,
    input  wire [NUM_SHAPERS*32-1:0] cfg_cbs_lo_i,
    input  wire [   NUM_SHAPERS-1:0] cfg_cbs_en_i,
    input  wire [ NUM_SHAPERS*3-1:0] cfg_cbs_class_i,
    // line: the framer's input stream handshake, frame boundaries, class and kind (overrun
    // count; verify and respond mPackets carry no class and are not counted)
    input  wire                      line_beat_i,
    input  wire                      line_sof_i,
    input  wire                      line_eof_i,
    input  wire [               2:0] line_cls_i,
    input  wire [               2:0] line_kind_i,
    // hold request to the MAC merge (Set-And-Hold-MAC)
    output wire                      hold_o,
    // dequeue requests, express engine
    output wire                      deq_e_valid_o,
    input  wire                      deq_e_ready_i,
    output wire [               2:0] deq_e_class_o,
    // dequeue requests, preemptable engine
    output wire                      deq_p_valid_o,
    input  wire                      deq_p_ready_i,
    output wire [               2:0] deq_p_class_o,
    // idle: no class queued or picked, no schedule enabled, pending or running, every
    // credit zero, no event pending (power control)
    output wire                      sts_idle_o,
    // idle but for a running schedule, and the PTP time by which the selector must be
    // clocked again (power control: gating with a running schedule)
    output wire                      sts_sched_idle_o,
    output wire [              47:0] sts_wake_sec_o,
    output wire [              29:0] sts_wake_ns_o
);

  `include "vg_mac.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer IW = $clog2(NC);

  generate
    if ((NUM_CLASSES < 2) || (NUM_CLASSES > VG_MAX_CLASSES) || (GCL_DEPTH < 8) ||
        (GCL_DEPTH > 256) || (NUM_SHAPERS < 1) || (NUM_SHAPERS > 4)) begin : g_bad_param
      initial begin
        $display("vg_txsel_top: NUM_CLASSES 2..8, GCL_DEPTH 8..256, NUM_SHAPERS 1..4");
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // S1: queue status and configuration registers
  // ---------------------------------------------------------------------------------------
  reg [NC-1:0] ne_s1_q;
  reg [NC-1:0] ne_s2_q;  // one more sample: the guard band's fit lags by one
  reg [NC-1:0] pause_s1_q;
  reg [NC-1:0] map_s1_q;
  reg          tx_en_s1_q;
  reg          mm_active_s1_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      ne_s1_q        <= {NC{1'b0}};
      ne_s2_q        <= {NC{1'b0}};
      pause_s1_q     <= {NC{1'b0}};
      map_s1_q       <= {NC{1'b0}};
      tx_en_s1_q     <= 1'b0;
      mm_active_s1_q <= 1'b0;
    end else begin
      ne_s1_q        <= q_nonempty_i;
      ne_s2_q        <= ne_s1_q;
      pause_s1_q     <= pause_i;
      map_s1_q       <= cfg_preempt_map_i;
      tx_en_s1_q     <= cfg_tx_en_i;
      mm_active_s1_q <= mm_preempt_active_i;
    end
  end


  // ---------------------------------------------------------------------------------------
  // Schedule, list storage, guard band and shapers
  // ---------------------------------------------------------------------------------------
  wire             copy_start;
  wire [      8:0] copy_len;
  wire             copy_bank;
  wire [     29:0] copy_cycle;
  wire             copy_done;
  wire [      7:0] e0_gates;
  wire [      1:0] e0_op;
  wire [     29:0] e0_iv;
  wire [NC*13-1:0] e0_close;
  wire [NC*12-1:0] f0_prep;
  wire [NC*30-1:0] open_prep;
  wire [     29:0] oper_cycle;
  wire             oper_bank;
  wire             fetch_req;
  wire [      7:0] fetch_idx;
  wire             fetch_vld;
  wire [      7:0] fetch_gates;
  wire [      1:0] fetch_op;
  wire [     29:0] fetch_iv;
  wire [NC*13-1:0] fetch_close;
  wire             oper_en;
  wire             guard_on;
  wire [   NC-1:0] gates;
  wire             hold;
  wire             sched_act;
  wire [     31:0] sched_off;
  wire [     30:0] cur_end;
  wire             cls_on;
  wire [NC*13-1:0] cur_close;
  wire [NC*12-1:0] f0_oper;
  wire             hold_next;
  wire [      1:0] lim;
  wire [     31:0] lim_off;
  wire [   NC-1:0] fit;
  wire [NC*16-1:0] head_oct;
  wire [   NC-1:0] credit_ok;
  wire [   NC-1:0] pop_now;
  wire [   NC-1:0] e_pick;
  wire [   NC-1:0] p_pick;
  wire             e_fire;
  wire             p_fire;
  wire             cbs_idle;
  wire [     47:0] sched_base_sec;
  wire [     29:0] sched_base_ns;
  wire             sched_quiet;
  wire             guard_quiet;

  vg_txsel_gcl #(
      .NUM_CLASSES(NUM_CLASSES),
      .GCL_DEPTH  (GCL_DEPTH)
  ) u_gcl (
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_ni),
      .gcl_req_i      (gcl_req_i),
      .gcl_write_i    (gcl_write_i),
      .gcl_oper_i     (gcl_oper_i),
      .gcl_idx_i      (gcl_idx_i),
      .gcl_word_i     (gcl_word_i),
      .gcl_wdata_i    (gcl_wdata_i),
      .gcl_wstrb_i    (gcl_wstrb_i),
      .gcl_ack_o      (gcl_ack_o),
      .gcl_rdata_o    (gcl_rdata_o),
      .copy_start_i   (copy_start),
      .copy_len_i     (copy_len),
      .copy_bank_i    (copy_bank),
      .copy_cycle_i   (copy_cycle),
      .copy_line_25g_i(cfg_line_25g_i),
      .copy_done_o    (copy_done),
      .e0_gates_o     (e0_gates),
      .e0_op_o        (e0_op),
      .e0_iv_o        (e0_iv),
      .e0_close_o     (e0_close),
      .f0_o           (f0_prep),
      .open_o         (open_prep),
      .oper_bank_i    (oper_bank),
      .fetch_req_i    (fetch_req),
      .fetch_idx_i    (fetch_idx),
      .fetch_vld_o    (fetch_vld),
      .fetch_gates_o  (fetch_gates),
      .fetch_op_o     (fetch_op),
      .fetch_iv_o     (fetch_iv),
      .fetch_close_o  (fetch_close)
  );

  vg_txsel_sched #(
      .NUM_CLASSES(NUM_CLASSES),
      .GCL_DEPTH  (GCL_DEPTH)
  ) u_sched (
      .clk_core_i      (clk_core_i),
      .rst_core_ni     (rst_core_ni),
      .ptp_sec_i       (ptp_sec_i),
      .ptp_ns_i        (ptp_ns_i),
      .ptp_step_i      (ptp_step_i),
      .cfg_en_i        (cfg_tas_en_i),
      .cfg_change_i    (cfg_tas_change_i),
      .cfg_base_sec_i  (cfg_tas_base_sec_i),
      .cfg_base_ns_i   (cfg_tas_base_ns_i),
      .cfg_cycle_i     (cfg_tas_cycle_i),
      .cfg_ext_i       (cfg_tas_ext_i),
      .cfg_len_i       (cfg_tas_len_i),
      .cfg_line_25g_i  (cfg_line_25g_i),
      .hold_adv_i      (mm_hold_adv_cycles_i),
      .rel_adv_i       (mm_rel_adv_cycles_i),
      .copy_start_o    (copy_start),
      .copy_len_o      (copy_len),
      .copy_bank_o     (copy_bank),
      .copy_cycle_o    (copy_cycle),
      .copy_done_i     (copy_done),
      .e0_gates_i      (e0_gates),
      .e0_op_i         (e0_op),
      .e0_iv_i         (e0_iv),
      .e0_close_i      (e0_close),
      .f0_i            (f0_prep),
      .oper_bank_o     (oper_bank),
      .fetch_req_o     (fetch_req),
      .fetch_idx_o     (fetch_idx),
      .fetch_vld_i     (fetch_vld),
      .fetch_gates_i   (fetch_gates),
      .fetch_op_i      (fetch_op),
      .fetch_iv_i      (fetch_iv),
      .fetch_close_i   (fetch_close),
      .oper_en_o       (oper_en),
      .gates_o         (gates),
      .hold_o          (hold),
      .pending_o       (sts_tas_pending_o),
      .oper_len_o      (sts_tas_oper_len_o),
      .oper_cycle_o    (oper_cycle),
      .chg_sec_o       (sts_tas_change_sec_o),
      .chg_ns_o        (sts_tas_change_ns_o),
      .cnt_change_err_o(cnt_tas_change_err_o),
      .evt_switch_o    (evt_gcl_switch_o),
      .evt_restep_o    (evt_tas_restep_o),
      .guard_on_o      (guard_on),
      .act_o           (sched_act),
      .off_o           (sched_off),
      .cur_end_o       (cur_end),
      .cls_on_o        (cls_on),
      .close_o         (cur_close),
      .f0_o            (f0_oper),
      .hold_next_o     (hold_next),
      .lim_o           (lim),
      .lim_off_o       (lim_off),
      .base_sec_o      (sched_base_sec),
      .base_ns_o       (sched_base_ns),
      .quiet_o         (sched_quiet)
  );

  // a beat of a data frame of line_cls_i: express, or a preemptable fragment (not a verify or
  // respond mPacket, not a MAC control frame)
  wire line_data = (line_kind_i == VG_MM_KIND_EXPRESS) | (line_kind_i == VG_MM_KIND_START) |
      (line_kind_i == VG_MM_KIND_CONT);

  vg_txsel_guard #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_guard (
      .clk_core_i      (clk_core_i),
      .rst_core_ni     (rst_core_ni),
      .on_i            (guard_on),
      .act_i           (sched_act),
      .gates_i         (gates),
      .off_i           (sched_off),
      .cur_end_i       (cur_end),
      .cls_on_i        (cls_on),
      .close_i         (cur_close),
      .f0_i            (f0_oper),
      .lim_i           (lim),
      .lim_off_i       (lim_off),
      .len_i           (q_head_len_i),
      .preempt_i       (cfg_preempt_map_i),
      .cfg_ipg_bytes_i (cfg_ipg_bytes_i),
      .cfg_line_25g_i  (cfg_line_25g_i),
      .pick_e_i        (e_pick),
      .pick_p_i        (p_pick),
      .fire_e_i        (e_fire),
      .fire_p_i        (p_fire),
      .line_beat_i     (line_beat_i & line_data),
      .line_sof_i      (line_sof_i),
      .line_eof_i      (line_eof_i),
      .line_cls_i      (line_cls_i),
      .line_kind_i     (line_kind_i),
      .fc_pending_i    (fc_pending_i),
      .pre_busy_i      (mm_pre_busy_i),
      .pre_yield_i     (mm_pre_yield_octets_i),
      .pre_active_i    (mm_preempt_active_i),
      .hold_adv_i      (mm_hold_adv_cycles_i),
      .hold_next_i     (hold_next),
      .hold_now_i      (hold),
      .fit_o           (fit),
      .oct_o           (head_oct),
      .cnt_overrun_o   (cnt_tas_overrun_o),
      .evt_overrun_o   (evt_tas_overrun_o),
      .stat_ovr_valid_o(stat_ovr_valid_o),
      .stat_ovr_class_o(stat_ovr_class_o),
      .quiet_o         (guard_quiet)
  );

  vg_txsel_cbs #(
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_SHAPERS(NUM_SHAPERS)
  ) u_cbs (
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .cfg_idle_i    (cfg_cbs_idle_i),
      .cfg_hi_i      (cfg_cbs_hi_i),
      .cfg_lo_i      (cfg_cbs_lo_i),
      .cfg_en_i      (cfg_cbs_en_i),
      .cfg_class_i   (cfg_cbs_class_i),
      .cfg_line_25g_i(cfg_line_25g_i),
      .sched_on_i    (oper_en),
      .hold_i        (sts_tas_pending_o),
      .cycle_i       (oper_cycle),
      .open_i        (open_prep),
      .ne_i          (ne_s1_q),
      .gates_i       (gates),
      .pop_i         (pop_now),
      .oct_i         (head_oct),
      .line_beat_i   (line_beat_i),
      .line_data_i   (line_data),
      .line_cls_i    (line_cls_i),
      .credit_ok_o   (credit_ok),
      .sts_idle_o    (cbs_idle)
  );

  // ---------------------------------------------------------------------------------------
  // S2: eligibility. With the guard band on, a queue counts as non-empty from its second
  // sample on, so that the fit (one cycle later than q_nonempty_i) is that of its new head.
  // Preemptable classes wait while Set-And-Hold-MAC is requested and preemption is active
  // (while it is not, the merge sends them as express frames and ignores the hold).
  // ---------------------------------------------------------------------------------------
  // ok_s1: the conditions of a class that do not depend on its head frame (gate, credit,
  // pause, hold); they decide whether a class whose head is being refilled blocks the
  // classes below it (S3).
  wire [NC-1:0] ne_ok = ne_s1_q & (ne_s2_q | {NC{~guard_on}});
  wire [NC-1:0] held = map_s1_q & {NC{hold & mm_active_s1_q}};
  wire [NC-1:0] ok_s1 = gates & credit_ok & ~pause_s1_q & ~held;
  wire [NC-1:0] elig_s1 = ne_ok & fit & ok_s1;

  reg  [NC-1:0] elig_e_s2_q;
  reg  [NC-1:0] elig_p_s2_q;
  reg  [NC-1:0] ok_e_s2_q;
  reg  [NC-1:0] ok_p_s2_q;
  reg           tx_en_s2_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      elig_e_s2_q <= {NC{1'b0}};
      elig_p_s2_q <= {NC{1'b0}};
      ok_e_s2_q   <= {NC{1'b0}};
      ok_p_s2_q   <= {NC{1'b0}};
      tx_en_s2_q  <= 1'b0;
    end else begin
      elig_e_s2_q <= elig_s1 & ~map_s1_q;
      elig_p_s2_q <= elig_s1 & map_s1_q;
      ok_e_s2_q   <= ok_s1 & ~map_s1_q;
      ok_p_s2_q   <= ok_s1 & map_s1_q;
      tx_en_s2_q  <= tx_en_s1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S3: pick registers. Each engine's pick register is reloaded in every cycle with the
  // highest candidate class, and a request is raised only in a cycle in which the engine
  // takes it (deq_*_ready_i: engine idle and its pop slot), so the class is chosen at most
  // one cycle before the transmission opportunity, never while the engine still reads the
  // previous frame. elig_*_s2_q in cycle t comes from q_nonempty_i of cycle t-2, which
  // shows the pops up to cycle t-3.
  // Strict priority across a pop: a popped class stays a candidate, and blocks every class
  // below it, until its status shows whether it has another frame. In its pop cycle and
  // the 2 after it (busy: pop_now, pop_s1_q, pop_s2_q) its eligibility still shows the
  // popped frame; then q_nonempty_i reads empty for up to REFILL_CYC cycles of the head
  // refill (the queue manager's contract), so its eligibility reads false for that time
  // (one cycle more with the guard band on, whose eligibility needs two samples): refill.
  // In both windows the class is a placeholder candidate while the conditions that do not
  // depend on its head hold (ok_*_s2_q): the priority encoder sees it, and a pick of a
  // placeholder loads no request. A refilled head is eligible again (elig_*_s2_q) and is
  // picked at once. The pick loaded in cycle t is used in t+1.
  // ---------------------------------------------------------------------------------------
  localparam integer REFILL_CYC = 3;  // q_nonempty_i of a popped class reads empty at most
  localparam integer HIST = REFILL_CYC + 3;  // pop history: busy 2 cycles, refill, guard 1

  reg                e_pick_vld_q;
  reg                e_pick_vld_d;
  reg  [     IW-1:0] e_pick_cls_q;
  reg  [     IW-1:0] e_pick_cls_d;
  reg                p_pick_vld_q;
  reg                p_pick_vld_d;
  reg  [     IW-1:0] p_pick_cls_q;
  reg  [     IW-1:0] p_pick_cls_d;
  // pop_hist_q[NC*k +: NC]: classes popped k + 1 cycles ago
  reg  [NC*HIST-1:0] pop_hist_q;
  wire [     NC-1:0] pop_s1_q = pop_hist_q[0+:NC];
  wire [     NC-1:0] pop_s2_q = pop_hist_q[NC+:NC];

  // A request is the pick qualified by the engine's ready and the gate: one AND gate from
  // ready to valid, taken in its cycle. The queue manager's ready depends on its registers
  // only, never on valid, so there is no combinational loop. Deciding in the cycle of the
  // opportunity keeps every request consistent with the queue status, the gate and strict
  // priority of that cycle: a request held across cycles could outlive its class's
  // eligibility (a quiesce hold empties every queue, a gate closes).
  // The gate is checked once more at the request, from the schedule's register, so that no
  // class is popped in the cycles between its gate closing and the eligibility showing it.
  // Timing (known long path): deq_*_ready_i -> valid and class into the queue manager's pop.
  assign e_pick = {{(NC - 1) {1'b0}}, e_pick_vld_q} << e_pick_cls_q;
  assign p_pick = {{(NC - 1) {1'b0}}, p_pick_vld_q} << p_pick_cls_q;
  wire e_gate = |(e_pick & gates);
  wire p_gate = |(p_pick & gates);
  assign e_fire  = e_gate & deq_e_ready_i;
  // Guard band on: one pop per cycle, the express engine first (the preemptable request is
  // dropped in a cycle in which the express engine pops; no loop: ready comes from registers)
  assign p_fire  = p_gate & deq_p_ready_i & ~(guard_on & e_fire);
  assign pop_now = (e_pick & {NC{e_fire}}) | (p_pick & {NC{p_fire}});
  wire [NC-1:0] busy = pop_now | pop_s1_q | pop_s2_q;
  reg  [NC-1:0] refill;

  always @* begin : p_refill
    integer k;
    refill = {NC{1'b0}};
    for (k = 2; k < HIST - 1; k = k + 1) begin
      refill = refill | pop_hist_q[NC*k+:NC];
    end
    refill = refill | (pop_hist_q[NC*(HIST-1)+:NC] & {NC{guard_on}});
  end

  // Guard band on: the line model of a pop reaches the fit 3 cycles later, so no pick is
  // loaded in the pop's cycle or the 2 after it.
  wire          stale = guard_on & (busy != {NC{1'b0}});
  // Candidates: the eligible classes and the placeholders. elig_e_s2_q and elig_p_s2_q
  // (and the ok masks) are disjoint (one map register splits them), so the two picks never
  // name the same class.
  wire [NC-1:0] place_e = (busy | refill) & ok_e_s2_q;
  wire [NC-1:0] place_p = (busy | refill) & ok_p_s2_q;
  wire [NC-1:0] cand_e = (elig_e_s2_q | place_e) & {NC{~stale}};
  wire [NC-1:0] cand_p = (elig_p_s2_q | place_p) & {NC{~stale}};
  // a candidate whose pick loads a request: eligible and its eligibility not stale
  wire [NC-1:0] real_e = elig_e_s2_q & ~busy;
  wire [NC-1:0] real_p = elig_p_s2_q & ~busy;
  wire [NC-1:0] grant_e;
  wire [NC-1:0] grant_p;
  wire [IW-1:0] pick_e;
  wire [IW-1:0] pick_p;
  wire          unused_any_e;
  wire          unused_any_p;

  // Timing: deq_*_ready_i (registers of the queue manager) -> pop_now -> busy -> candidate
  // mask -> priority encoder over NC bits -> AND with the real mask, OR over NC bits -> pick
  // register: a few gates more than the encoder, well inside one cycle.
  vg_prio_enc #(
      .N (NC),
      .IW(IW)
  ) u_prio_e (
      .req_i      (cand_e),
      .grant_o    (grant_e),
      .grant_idx_o(pick_e),
      .any_o      (unused_any_e)
  );

  vg_prio_enc #(
      .N (NC),
      .IW(IW)
  ) u_prio_p (
      .req_i      (cand_p),
      .grant_o    (grant_p),
      .grant_idx_o(pick_p),
      .any_o      (unused_any_p)
  );

  // The pick registers follow the candidates in every cycle: valid when the highest
  // candidate is a real one; cfg_tx_en_i low clears them.
  always @* begin
    e_pick_vld_d = tx_en_s2_q & ((grant_e & real_e) != {NC{1'b0}});
    e_pick_cls_d = pick_e;
    p_pick_vld_d = tx_en_s2_q & ((grant_p & real_p) != {NC{1'b0}});
    p_pick_cls_d = pick_p;
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      e_pick_vld_q <= 1'b0;
      e_pick_cls_q <= {IW{1'b0}};
      p_pick_vld_q <= 1'b0;
      p_pick_cls_q <= {IW{1'b0}};
      pop_hist_q   <= {(NC * HIST) {1'b0}};
    end else begin
      e_pick_vld_q <= e_pick_vld_d;
      e_pick_cls_q <= e_pick_cls_d;
      p_pick_vld_q <= p_pick_vld_d;
      p_pick_cls_q <= p_pick_cls_d;
      pop_hist_q   <= {pop_hist_q[NC*(HIST-1)-1:0], pop_now};
    end
  end
  // Class indices widened to the 3-bit class field.
  reg [VG_CLS_W-1:0] e_cls;
  reg [VG_CLS_W-1:0] p_cls;
  always @* begin
    e_cls         = {VG_CLS_W{1'b0}};
    p_cls         = {VG_CLS_W{1'b0}};
    e_cls[IW-1:0] = e_pick_cls_q;
    p_cls[IW-1:0] = p_pick_cls_q;
  end

  assign hold_o            = hold;
  assign sts_tas_oper_en_o = oper_en;
  assign sts_tas_gates_o   = gates;
  assign deq_e_valid_o     = e_fire;
  assign deq_e_class_o     = e_cls;
  assign deq_p_valid_o     = p_fire;
  assign deq_p_class_o     = p_cls;

  // ---- power control: registered idle. A running or pending schedule keeps the unit
  // clocked, so that its gate states follow the PTP time without a catch-up on wake ----
  reg idle_q;
  // nothing queued, picked or popped, every credit zero, no event
  wire no_work = ~|q_nonempty_i & ~|ne_s1_q & ~|ne_s2_q & ~e_pick_vld_q & ~p_pick_vld_q &
      ~|pop_s1_q & ~|pop_s2_q & cbs_idle & ~evt_gcl_switch_o & ~evt_tas_overrun_o;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_idle_q
    if (!rst_core_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= no_work & ~cfg_tas_en_i & ~oper_en & ~sts_tas_pending_o;
    end
  end

  assign sts_idle_o = idle_q;

  // ---- gating with a running schedule: idle but for the schedule while it is settled
  // between two actions, no frame in the line model and no MAC control frame waiting (the
  // line beats of a frame must not reach a stopped selector); the wake time is the next
  // action's less the preparation time ----
  vg_txsel_wake u_wake (
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .cfg_line_25g_i(cfg_line_25g_i),
      .base_sec_i    (sched_base_sec),
      .base_ns_i     (sched_base_ns),
      .cur_end_i     (cur_end),
      .idle_i        (no_work & cfg_tas_en_i & sched_quiet & guard_quiet & ~fc_pending_i),
      .sched_idle_o  (sts_sched_idle_o),
      .wake_sec_o    (sts_wake_sec_o),
      .wake_ns_o     (sts_wake_ns_o)
  );

endmodule
`resetall
