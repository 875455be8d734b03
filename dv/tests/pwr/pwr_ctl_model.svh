// pwr_ctl_model: expected clock-gate enables, from the architecture's "Power and control"
// contract: unit k's gate is closed after a clock edge when, in the cycle before it,
// gating is on (PWR_CTRL.GATE_EN or the quiesce sequencer), PWR_FORCE_ON[k] is clear, and
// unit k, every unit it depends on and its wake sources have been quiet for more than
// PWR_IDLE_CYCLES (1..56) consecutive cycles; otherwise it is open. Units: 0 queue manager,
// 1 selector, 2 MAC merge, 3 framer, 4 RX MAC, 5 classifier, 6 statistics. Dependencies:
// 1 on 0; 2 on 0, 1 and 4; 3 on 0..2; 5 on 4; 6 on every unit. Wake: host TX on 0..3 and 6,
// RX activity on 4, 5 and 6, link fault signalling on 3, the quiesce stop report on 0, a
// register access (request to response) on the units it names, a rate adapter idle-column
// event on 6 in its cycle and the two after it (its copy reaches unit 6 two cycles later).
// The selector (1) also counts as idle while the schedule wake lets it sleep.
class pwr_ctl_model;
  int unsigned run    [7];  // consecutive quiet cycles up to the last sampled cycle
  bit [6:0]    reg_busy;
  bit [2:0]    ra_hist;  // idle-column events in the last sampled cycles
  bit [6:0]    exp_en;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (run[k]) run[k] = 0;
    reg_busy = 0;
    ra_hist  = 0;
    exp_en   = 7'h7F;
  endfunction

  static function bit [6:0] deps(int k);
    case (k)
      0: return 7'b000_0001;
      1: return 7'b000_0011;
      2: return 7'b001_0111;
      3: return 7'b000_1111;
      4: return 7'b001_0000;
      5: return 7'b011_0000;
      default: return 7'b111_1111;
    endcase
  endfunction

  // one clock edge: the inputs of the cycle before it
  function void edge_sample(bit gate_en, bit qsc_gate, bit [5:0] idle_cycles, bit [6:0] force_on,
                            bit [6:0] idle, bit wake_host, bit wake_rx, bit wake_fault,
                            bit wake_qsc, bit reg_req, bit reg_done, bit [6:0] reg_units,
                            bit sched_sleep, bit ra_evt);
    int unsigned thr = (idle_cycles == 0) ? 1 : (idle_cycles > 56) ? 56 : idle_cycles;
    bit [6:0] reg_wake = (reg_req ? reg_units : 7'd0) | reg_busy;
    ra_hist = {ra_hist[1:0], ra_evt};
    if (sched_sleep) idle[1] = 1'b1;
    for (int k = 0; k < 7; k++) begin
      bit w = reg_wake[k];
      if (ra_hist != 0 && k == 6) w = 1;
      if (wake_host && (k <= 3 || k == 6)) w = 1;
      if (wake_rx && (k == 4 || k == 5 || k == 6)) w = 1;
      if (wake_fault && k == 3) w = 1;
      if (wake_qsc && k == 0) w = 1;
      if ((~idle & deps(k)) != 0) w = 1;
      run[k]    = w ? 0 : run[k] + 1;
      exp_en[k] = !((gate_en || qsc_gate) && !force_on[k] && run[k] > thr);
    end
    if (reg_done) reg_busy = 0;
    if (reg_req) reg_busy = reg_units;
  endfunction
endclass
