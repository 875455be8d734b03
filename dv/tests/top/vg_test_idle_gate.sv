// Idle-to-gated time of every gated unit (target: all units but the PCS and the timer
// clock-gated within 64 core cycles of going idle), gateway configuration at 25G clocks in
// SerDes loopback. PWR_CTRL.GATE_EN is set; rounds of random bursts (vg_pwr_item) at
// PWR_IDLE_CYCLES 56 (the largest, so the worst), 16 (reset) and random values; each burst
// must wake the gated units (host TX for the TX units, RX activity for the RX units) and
// arrive whole. Per unit the cycles from its idle rising (sts_idle_o) to its gate enable
// falling are measured from the probes (idle: the unit and the units it depends on report
// idle); after each burst every gate must be closed. Prints
// the worst per unit and overall, and the cycles from the last host RX beat to the last
// gate closing. Then rounds of random traffic with host TX errors, TVALID gaps and host
// RX back-pressure at PWR_IDLE_CYCLES 1 and random values; every frame must arrive or be
// discarded as the model says.
class vg_test_idle_gate extends vg_test_base;
  int unsigned rounds = 6;
  int unsigned stress_rounds = 3;  // then random traffic with errors and back-pressure
  int unsigned worst[7];
  int unsigned n_gated[7];
  longint t_rise[7];
  longint t_all_gated;
  bit measuring;
  int unsigned cur_thr;
  int unsigned worst_thr;  // PWR_IDLE_CYCLES of the overall worst
  // +activity (make activity): the round whose burst and idle time are dumped, and the
  // window length in core cycles
  int unsigned act_round = 2;
  int unsigned act_cycles = 1000;

  function new(string n);
    super.new(n);
  endfunction

  // Units each unit depends on (architecture, "Power and control"): it is idle for this
  // measure when it and all of them report idle.
  static function bit [6:0] deps(int k);
    case (k)
      0:       return 7'b000_0001;
      1:       return 7'b000_0011;
      2:       return 7'b001_0111;
      3:       return 7'b000_1111;
      4:       return 7'b001_0000;
      5:       return 7'b011_0000;
      default: return 7'b111_1111;
    endcase
  endfunction

  // per unit: the cycle it and the units it depends on became idle, and its gate enable
  // falling; a gate that closes again after a wake without new work is not measured
  task gate_monitor();
    bit [6:0] rdy_q = 0;
    bit [6:0] en_q = 7'h7F;
    bit [6:0] armed = 0;
    forever begin
      @(posedge ctl.clk_core);
      #1;
      for (int k = 0; k < 7; k++) begin
        bit rdy = (probe.pwr_idle & deps(k)) == deps(k);
        if (rdy && !rdy_q[k]) begin
          t_rise[k] = ctl.core_cycles;
          armed[k]  = 1;
        end
        if (!probe.pwr_cg_en[k] && en_q[k] && measuring && armed[k]) begin
          int unsigned d = int'(ctl.core_cycles - t_rise[k]);
          armed[k] = 0;
          n_gated[k]++;
          if (d > worst[k]) begin
            worst[k] = d;
            if (d >= worst[worst_unit()]) worst_thr = cur_thr;
          end
        end
        rdy_q[k] = rdy;
        // closes before the measurement starts (after the bring-up) are not measured
        if (!measuring) armed[k] = 0;
      end
      if (probe.pwr_cg_en == 0 && en_q != 0) t_all_gated = ctl.core_cycles;
      en_q = probe.pwr_cg_en;
    end
  endtask

  // one dump window of act_cycles core cycles, announced in the log for the script
  task dump_window(string what);
    realtime t0;
    $dumpon;
    t0 = $realtime;
    wait_core(act_cycles);
    $dumpoff;
    $display("ACTIVITY_WINDOW %s %0d %0d %0d", what, longint'(t0), longint'($realtime), act_cycles);
  endtask

  function int worst_unit();
    int w = 0;
    for (int k = 1; k < 7; k++) if (worst[k] > worst[w]) w = k;
    return w;
  endfunction

  virtual task body();
    vg_pwr_item it = new();
    string unit_name[7] = '{
        "TX queue manager",
        "selector",
        "MAC merge",
        "framer",
        "RX MAC",
        "RX classifier",
        "statistics"
    };
    longint tail_worst = 0;
    default_cfg();
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    env.sink.bp_pct = 0;
    fork
      gate_monitor();
    join_none
    for (int r = 0; r < rounds; r++) begin
      longint tail;
      if (!it.randomize()) error("vg_pwr_item randomize failed");
      if (r == 0) it.idle_cycles = 56;
      if (r == 1) it.idle_cycles = 16;
      cur_thr         = it.idle_cycles;
      env.src.gap_pct = it.gap_pct;
      env.wr(R_PWR_IDLE_CYCLES, 32'(it.idle_cycles));
      env.wr(R_PWR_CTRL, 32'h1 << F_PWR_CTRL_GATE_EN);
      measuring = 1;
      wait_core(300);
      if (probe.pwr_cg_en != 0)
        error($sformatf("round %0d: gates %07b open before the burst", r, probe.pwr_cg_en));
      if ($test$plusargs("activity") && r == act_round) begin
        // a long back-to-back burst for the active window
        env.src.gap_pct = 0;
        it.n_frames     = 40;
        it.len_lo       = 1000;
        it.len_hi       = 1514;
      end
      for (int i = 0; i < it.n_frames; i++) send(make_frame($urandom_range(it.len_hi, it.len_lo)));
      if ($test$plusargs("activity") && r == act_round) begin
        wait_core(400);
        dump_window("active");
      end
      drain(400000, 400);
      if ($test$plusargs("activity") && r == act_round) dump_window("idle");
      if (probe.pwr_cg_en != 0)
        error($sformatf("round %0d: gates %07b still open after the burst", r, probe.pwr_cg_en));
      tail = t_all_gated - env.sink.last_frame_cycle;
      if (tail > tail_worst) tail_worst = tail;
      $display(
          {"[%0t] round %0d: %0d frames, PWR_IDLE_CYCLES %0d, ",
           "last host RX beat to all gated %0d cycles"},
          $realtime, r, it.n_frames, it.idle_cycles, tail);
    end
    // the gates under random traffic with host errors, TVALID gaps and host RX
    // back-pressure, at the smallest threshold and at random ones
    for (int r = 0; r < stress_rounds; r++) begin
      if (!it.randomize()) error("vg_pwr_item randomize failed");
      if (r == 0) it.idle_cycles = 1;
      cur_thr         = it.idle_cycles;
      env.src.gap_pct = 30;
      env.sink.bp_pct = 40;
      env.wr(R_PWR_IDLE_CYCLES, 32'(it.idle_cycles));
      send_random(10 * it.n_frames, 8);
      drain(400000, 400);
      if (probe.pwr_cg_en != 0)
        error($sformatf("stress round %0d: gates %07b still open", r, probe.pwr_cg_en));
    end
    env.sink.bp_pct = 0;
    measuring       = 0;
    for (int k = 0; k < 7; k++) begin
      $display("IDLE_GATE unit %0d %s: gated %0d times, worst idle-to-gated %0d cycles", k,
               unit_name[k], n_gated[k], worst[k]);
      if (k < 6 && n_gated[k] < rounds)
        error($sformatf("unit %0d gated only %0d times", k, n_gated[k]));
    end
    $display("IDLE_GATE worst %0d core cycles (unit %0d, PWR_IDLE_CYCLES %0d), target 64",
             worst[worst_unit()], worst_unit(), worst_thr);
    $display("IDLE_GATE last host RX beat to every gate closed: worst %0d core cycles", tail_worst);
    if (worst[worst_unit()] > 64)
      error($sformatf("idle-to-gated %0d cycles over the 64-cycle target", worst[worst_unit()]));
    env.wr(R_PWR_CTRL, 32'h0);
    check_counters();
  endtask
endclass
