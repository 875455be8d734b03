// vg_txsel_top_chk: assertions for vg_txsel_top, bound by module name.
// A request is raised only in a cycle in which the engine is ready and is then taken;
// classes are below NUM_CLASSES; the two pick masks are one-hot or zero and never name the
// same class; a popped class is not popped again in the two cycles before q_nonempty_i can
// show the pop; a request needs cfg_tx_en_i and q_nonempty_i of its class three cycles
// earlier; a request takes the highest candidate class of the cycle before (strict
// priority: the candidates include a class popped in the last cycles until its status has
// shown whether it has another frame, so a class below it waits), and a ready engine is
// never left without a request while the highest candidate was an eligible class with an
// open gate. Scheduled traffic: no pop of a class whose gate is closed; none of a
// class paused 3 cycles before; none of a preemptable class while Set-And-Hold-MAC was in
// force (preemption active) 3 cycles before; the hold request changes only at a list entry
// start or its advance (holdAdvance, releaseAdvance) before it; with the
// guard band on, one pop per cycle and none in the 2 cycles after a pop. That every popped
// frame ends before its gate closes is checked against the schedule model of the unit
// bench and the frame-window checker of the top-level bench.
module vg_txsel_top_chk #(
    parameter int NUM_CLASSES = 8
) (
    input logic                   clk_core_i,
    input logic                   rst_core_ni,
    input logic [NUM_CLASSES-1:0] q_nonempty_i,
    input logic                   cfg_tx_en_i,
    input logic                   deq_e_valid_o,
    input logic                   deq_e_ready_i,
    input logic [            2:0] deq_e_class_o,
    input logic                   deq_p_valid_o,
    input logic                   deq_p_ready_i,
    input logic [            2:0] deq_p_class_o,
    input logic [NUM_CLASSES-1:0] e_pick,
    input logic [NUM_CLASSES-1:0] p_pick,
    input logic [NUM_CLASSES-1:0] cand_e,
    input logic [NUM_CLASSES-1:0] cand_p,
    input logic [NUM_CLASSES-1:0] real_e,
    input logic [NUM_CLASSES-1:0] real_p,
    input logic                   tx_en_s2_q,
    // scheduled traffic
    input logic [NUM_CLASSES-1:0] gates,
    input logic [NUM_CLASSES-1:0] pause_i,
    input logic [NUM_CLASSES-1:0] cfg_preempt_map_i,
    input logic                   hold,
    input logic                   mm_preempt_active_i,
    input logic                   sched_act_q,
    input logic                   hold_early,
    input logic                   guard_on
);

  // Highest set bit of a class mask (class 7 is the highest priority).
  function automatic logic [2:0] top_class(input logic [NUM_CLASSES-1:0] m);
    top_class = 3'd0;
    for (int c = 0; c < NUM_CLASSES; c++) if (m[c]) top_class = 3'(c);
  endfunction

  localparam int PIPE = 3;  // q_nonempty_i to request register

  logic e_fire;
  logic p_fire;
  logic [PIPE:1] ok_hist_q;  // reset released at least k cycles ago
  logic [NUM_CLASSES-1:0] ne_hist_q[1:PIPE];  // q_nonempty_i k cycles ago
  logic [PIPE:1] en_hist_q;  // cfg_tx_en_i k cycles ago

  always_ff @(posedge clk_core_i) begin
    ne_hist_q[1] <= q_nonempty_i;
    en_hist_q[1] <= cfg_tx_en_i;
    for (int k = 2; k <= PIPE; k++) begin
      ne_hist_q[k] <= ne_hist_q[k-1];
      en_hist_q[k] <= en_hist_q[k-1];
    end
  end

  assign e_fire = deq_e_valid_o && deq_e_ready_i;
  assign p_fire = deq_p_valid_o && deq_p_ready_i;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      ok_hist_q <= '0;
    end else begin
      ok_hist_q <= {ok_hist_q[PIPE-1:1], 1'b1};
    end
  end

  initial begin
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) $fatal(1, "vg_txsel_top_chk: NUM_CLASSES 2..8");
  end

  // The selector decides at the transmission opportunity: no request is raised while the
  // engine is busy (deq_*_ready_i low), so none is ever held across a busy engine.
  a_e_only_ready :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_e_valid_o |-> deq_e_ready_i)
  else $error("vg_txsel_top_chk: express request raised while the engine is busy");

  a_p_only_ready :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_p_valid_o |-> deq_p_ready_i)
  else $error("vg_txsel_top_chk: preemptable request raised while the engine is busy");

  a_class_range :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      (!deq_e_valid_o || 4'(deq_e_class_o) < 4'(NUM_CLASSES)) &&
      (!deq_p_valid_o || 4'(deq_p_class_o) < 4'(NUM_CLASSES)))
  else $error("vg_txsel_top_chk: request for a class at or above NUM_CLASSES");

  a_pick_onehot :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) $onehot0(
      e_pick
  ) && $onehot0(
      p_pick
  ) && (e_pick & p_pick) == '0)
  else $error("vg_txsel_top_chk: request masks not one-hot, or one class on both engines");

  // ---- scheduled traffic ----
  logic [NUM_CLASSES-1:0] pause_hist_q                                                 [1:PIPE];
  logic [         PIPE:1] hold_hist_q;
  logic [         PIPE:1] hold_preempt_hist_q;  // the hold in force: preemption active
  always_ff @(posedge clk_core_i) begin
    pause_hist_q[1]        <= pause_i;
    hold_hist_q[1]         <= hold;
    hold_preempt_hist_q[1] <= hold && mm_preempt_active_i;
    for (int k = 2; k <= PIPE; k++) begin
      pause_hist_q[k]        <= pause_hist_q[k-1];
      hold_hist_q[k]         <= hold_hist_q[k-1];
      hold_preempt_hist_q[k] <= hold_preempt_hist_q[k-1];
    end
  end

  a_gate_open :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      (!deq_e_valid_o || gates[deq_e_class_o]) && (!deq_p_valid_o || gates[deq_p_class_o]))
  else $error("vg_txsel_top_chk: pop of a class whose gate is closed");

  a_not_paused :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) ok_hist_q[PIPE] |->
      (!deq_e_valid_o || !pause_hist_q[PIPE][deq_e_class_o]) &&
      (!deq_p_valid_o || !pause_hist_q[PIPE][deq_p_class_o]))
  else $error("vg_txsel_top_chk: pop of a paused class");

  a_not_held :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) ok_hist_q[PIPE] |->
      !(deq_p_valid_o && cfg_preempt_map_i[deq_p_class_o] && hold_preempt_hist_q[PIPE] &&
      hold_preempt_hist_q[1]))
  else $error("vg_txsel_top_chk: preemptable pop while Set-And-Hold-MAC is in force");

  a_hold_at_entry :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) ok_hist_q[1] &&
      hold != hold_hist_q[1] |-> sched_act_q || hold_early || $past(
      hold_early
  ) || !guard_on)
  else $error("vg_txsel_top_chk: hold request changed between list entries");

  logic guard_on_q;
  always_ff @(posedge clk_core_i) begin
    guard_on_q <= guard_on;
  end

  a_one_pop :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) guard_on && guard_on_q |->
      !(e_fire && p_fire))
  else $error("vg_txsel_top_chk: two pops in one cycle with the guard band on");

  a_pop_gap :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      (e_fire || p_fire) ##1 guard_on |-> !(e_fire || p_fire) ##1 !(guard_on && (e_fire || p_fire)))
  else $error("vg_txsel_top_chk: pop within 2 cycles of another with the guard band on");

  a_no_repop_e :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      e_fire |=> !(e_fire && deq_e_class_o == $past(
      deq_e_class_o
  )) && !(p_fire && deq_p_class_o == $past(
      deq_e_class_o
  )) ##1
      !(e_fire && deq_e_class_o == $past(
      deq_e_class_o, 2
  )) && !(p_fire && deq_p_class_o == $past(
      deq_e_class_o, 2
  )))
  else $error("vg_txsel_top_chk: express class popped again before its status showed it");

  a_no_repop_p :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      p_fire |=> !(p_fire && deq_p_class_o == $past(
      deq_p_class_o
  )) && !(e_fire && deq_e_class_o == $past(
      deq_p_class_o
  )) ##1
      !(p_fire && deq_p_class_o == $past(
      deq_p_class_o, 2
  )) && !(e_fire && deq_e_class_o == $past(
      deq_p_class_o, 2
  )))
  else $error("vg_txsel_top_chk: preemptable class popped again before its status showed it");

  a_e_new_cause :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      deq_e_valid_o && ok_hist_q[PIPE] |-> en_hist_q[PIPE] && ne_hist_q[PIPE][deq_e_class_o])
  else $error("vg_txsel_top_chk: express request without tx enable or a non-empty queue");

  a_p_new_cause :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      deq_p_valid_o && ok_hist_q[PIPE] |-> en_hist_q[PIPE] && ne_hist_q[PIPE][deq_p_class_o])
  else $error("vg_txsel_top_chk: preemptable request without tx enable or a non-empty queue");

  // Strict priority at the pop: the class taken is the highest candidate of the cycle
  // before, with cfg_tx_en_i (as seen by S2) set then.
  a_e_prio :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_e_valid_o |-> $past(
      tx_en_s2_q
  ) && $past(
      cand_e
  ) != '0 && deq_e_class_o == top_class(
      $past(cand_e)
  ))
  else $error("vg_txsel_top_chk: express request is not the highest candidate class");

  a_p_prio :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_p_valid_o |-> $past(
      tx_en_s2_q
  ) && $past(
      cand_p
  ) != '0 && deq_p_class_o == top_class(
      $past(cand_p)
  ))
  else $error("vg_txsel_top_chk: preemptable request is not the highest candidate class");

  // No missed opportunity: a ready engine gets a request when the highest candidate was
  // an eligible class (not one whose head is still being refilled) and its gate is open.
  logic e_top_real;
  logic p_top_real;
  assign e_top_real = cand_e != '0 && real_e[top_class(cand_e)];
  assign p_top_real = cand_p != '0 && real_p[top_class(cand_p)];

  a_e_no_miss :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      tx_en_s2_q && e_top_real ##1 deq_e_ready_i && gates[$past(
      top_class(cand_e)
  )] |-> deq_e_valid_o)
  else $error("vg_txsel_top_chk: express engine ready with a candidate but no request");

  a_p_no_miss :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      tx_en_s2_q && p_top_real ##1 deq_p_ready_i && gates[$past(
      top_class(cand_p)
  )] && !(guard_on && e_fire) |-> deq_p_valid_o)
  else $error("vg_txsel_top_chk: preemptable engine ready with a candidate but no request");

  // A placeholder (a class whose head is being refilled) loads no request.
  a_e_no_placeholder :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_e_valid_o |-> $past(
      e_top_real
  ))
  else $error("vg_txsel_top_chk: express request for a class not eligible");

  a_p_no_placeholder :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) deq_p_valid_o |-> $past(
      p_top_real
  ))
  else $error("vg_txsel_top_chk: preemptable request for a class not eligible");

endmodule
