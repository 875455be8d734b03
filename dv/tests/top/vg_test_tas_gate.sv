// Clock gating with a running 802.1Qbv schedule ("Power and control" in the architecture
// specification: gating with a running schedule, register access wake). A random gate
// control list (consecutive entries with different gate states, entries of 1.5 to 6 us)
// runs; the gate-state changes of the selector are timed against the reference schedule
// model (vg_tas_model) in core cycles, from the first cycle whose PTP time is at or after
// the entry start to the change: first with gating off, then with PWR_CTRL.GATE_EN at
// PWR_IDLE_CYCLES 56, where every change must come after the same number of cycles (the
// entry changes at the same PTP time as with gating off). With gating on it checks:
//   - every unit is gated with the schedule running, each within 64 core cycles of going
//     idle (the selector idle between entries by the schedule wake), and the selector's
//     clock resumes before each entry start (the wake margin: cycles from the gate opening
//     to the first cycle at the entry start, worst printed);
//   - PWR_STATUS.GATED read while gated shows the closed gates (the TX queue manager, RX MAC
//     and classifier in every read, every unit in some), and reads of status registers
//     open no gate; the gate control list window and the statistics window answer;
//   - random traffic through the schedule with the frame-window checker (vg_window_chk)
//     and every frame checked by the scoreboards; a PTP time step with the selector
//     stopped is taken by it (the schedule restarts); a quiesce request is accepted.
// Runs as top_gw25_tas_gate, top_sp10_tas_gate and top_gw25_tas_gate_long (+long: more
// traffic rounds with host RX back-pressure and TVALID gaps).
class vg_test_tas_gate extends vg_test_tas_window;
  int unsigned phase = 0;  // 0 not measured, 1 gating off, 2 gating on
  int unsigned lat_min[3];
  int unsigned lat_max[3];
  int unsigned n_chg[3];
  int margin_min = -1;
  int unsigned n_woken = 0;  // entry starts with the selector gated before them
  longint m_cyc[$];  // model gate changes not yet seen on the selector
  bit [7:0] m_gate[$];
  int unsigned worst[7];
  int unsigned n_gated[7];
  bit [7:0] all;
  int unsigned rounds = 1;
  // idle-to-gated measured (no register access in between: an access is a wake source)
  bit gate_meas = 0;
  // the probes (vg_test_ptp_base names a task probe)
  virtual vg_probe_if pv;

  function new(string n);
    super.new(n);
    foreach (lat_min[i]) lat_min[i] = '1;
  endfunction

  // Per cycle: the model's gate states at the PTP time of this cycle against the
  // selector's; the selector's gate opening before each entry start; idle-to-gated per
  // unit, the selector idle while the schedule wake lets it sleep.
  task sched_monitor();
    bit     [7:0] mg = 8'hFF;
    bit     [7:0] dg = 8'hFF;
    bit     [6:0] en_q = 7'h7F;
    bit     [6:0] rdy_q = 0;
    bit     [6:0] armed = 0;
    longint       t_rise        [7];
    longint       t_open = 0;
    bit           was_gated = 0;
    forever begin
      bit     [7:0] g;
      bit           h;
      bit     [6:0] idle;
      longint       cyc;
      longint       t_ns;
      @(posedge ctl.clk_core);
      #1;
      cyc  = ctl.core_cycles;
      t_ns = longint'(pv.ptp_sec) * 64'd1_000_000_000 + longint'(pv.ptp_ns);
      if (pv.pwr_cg_en[1] && !en_q[1]) t_open = cyc;
      if (!pv.pwr_cg_en[1]) was_gated = 1;
      tas.state_at(t_ns, g, h);
      g &= all;
      if (g != mg) begin
        m_cyc.push_back(cyc);
        if (m_cyc.size() > 4) begin
          // only after a time step (phase 0): the schedule is no longer the model's
          void'(m_cyc.pop_front());
          void'(m_gate.pop_front());
        end
        m_gate.push_back(g);
        if (phase == 2 && was_gated) begin
          // the selector's first clocked edge must be in this cycle or before
          int m = pv.pwr_cg_en[1] ? int'(cyc - t_open) : -1;
          if (margin_min < 0 || m < margin_min) margin_min = m;
          if (m < 0) error($sformatf("entry start at %0d ns with the selector gated", t_ns));
          n_woken++;
        end
        was_gated = !pv.pwr_cg_en[1];
        mg        = g;
      end
      if ((pv.tas_gates & all) != dg) begin
        dg = pv.tas_gates & all;
        if (m_cyc.size() == 0) begin
          if (phase != 0) error($sformatf("gate states %02h without an entry start", dg));
        end else begin
          longint            c0 = m_cyc.pop_front();
          bit          [7:0] want = m_gate.pop_front();
          int unsigned       l = int'(cyc - c0);
          if (phase != 0) begin
            if (want != dg)
              error($sformatf("gate states %02h at %0d ns, the model's %02h", dg, t_ns, want));
            if (l < lat_min[phase]) lat_min[phase] = l;
            if (l > lat_max[phase]) lat_max[phase] = l;
            n_chg[phase]++;
          end
        end
      end
      // idle-to-gated, with the selector's schedule sleep counted as idle
      idle = pv.pwr_idle | (7'(pv.sched_sleep) << 1);
      for (int k = 0; k < 7; k++) begin
        bit rdy = (idle & vg_test_idle_gate::deps(k)) == vg_test_idle_gate::deps(k);
        if (rdy && !rdy_q[k]) begin
          t_rise[k] = cyc;
          armed[k]  = 1;
        end
        if (!pv.pwr_cg_en[k] && en_q[k] && armed[k] && gate_meas) begin
          int unsigned d = int'(cyc - t_rise[k]);
          armed[k] = 0;
          n_gated[k]++;
          if (d > worst[k]) worst[k] = d;
        end
        if (!gate_meas) armed[k] = 0;
        rdy_q[k] = rdy;
      end
      en_q = pv.pwr_cg_en;
    end
  endtask

  // the list: consecutive entries with different gate states (every change observable)
  function void make_list(vg_tas_list_seq seq, output bit [7:0] g[$], output bit [1:0] o[$],
                          output longint iv[$]);
    g  = seq.gates;
    o  = seq.op;
    iv = seq.iv_ns;
    // the last entry (every gate open) stays; the others differ from both neighbours (the
    // list runs twice over, so entry 0 follows the last)
    for (int i = 0; i < g.size() - 1; i++) begin
      bit [7:0] prev = (i == 0) ? g[g.size()-1] : g[i-1];
      for (int m = 1; m < 4 && (g[i] == prev || g[i] == g[i+1]); m++)
      g[i] = (seq.gates[i] ^ 8'(m)) & all;
    end
  endfunction

  // wait for n changes of the gate states in the current phase
  task wait_changes(int unsigned n, int timeout = 2000000);
    int unsigned n0 = n_chg[phase];
    longint      t0 = ctl.core_cycles;
    while (n_chg[phase] < n0 + n && ctl.core_cycles - t0 < timeout) wait_core(100);
    if (n_chg[phase] < n0 + n) error($sformatf("only %0d gate-state changes", n_chg[phase] - n0));
  endtask

  // PWR_STATUS.GATED read while gated; reads of status registers open no gate
  task read_gated();
    bit [31:0] v;
    int unsigned all_gated = 0;
    int unsigned opened = 0;
    bit [15:0] regs[] = '{
        R_TAS_STATUS,
        R_IRQ_CAUSE,
        R_MM_STATUS,
        R_TXQ_FRAMES,
        R_RX_QBYTES,
        R_TXQ_FREE_CELLS,
        R_PCS_STATUS
    };
    bit stop = 0;
    fork
      begin
        while (!stop) begin
          @(posedge ctl.clk_core);
          #1;
          if ({pv.pwr_cg_en[5:4], pv.pwr_cg_en[0]} != 0) opened++;
        end
      end
    join_none
    for (int i = 0; i < 40; i++) begin
      env.rd(R_PWR_STATUS, v);
      if ((v[6:0] & 7'h31) != 7'h31)
        error($sformatf(
              "PWR_STATUS.GATED %07b read while the queue manager and RX were gated", v[6:0]));
      if (v[6:0] == 7'h7F) all_gated++;
      env.rd(regs[i%regs.size()], v);
      wait_core($urandom_range(300));
    end
    stop = 1;
    wait_core(2);
    $display("[%0t] %s: PWR_STATUS.GATED read 40 times while gated: %0d reads every unit gated",
             $realtime, name, all_gated);
    if (all_gated == 0) error("no PWR_STATUS read showed every unit gated");
    if (opened != 0)
      error($sformatf("register reads opened the queue manager or RX gates (%0d cycles)", opened));
  endtask

  // a quiesce request with the schedule running is accepted
  task quiesce_sched();
    longint        t0;
    bit     [31:0] v;
    env.wr(R_PWR_CTRL, (32'h1 << F_PWR_CTRL_GATE_EN) | (32'h1 << F_PWR_CTRL_QUIESCE_EN));
    wait_core(200);
    @(posedge ctl.clk_host);
    #1;
    ctl.quiesce_req = 1;
    t0              = ctl.core_cycles;
    while (ctl.quiesce_accept !== 1'b1 && ctl.quiesce_deny !== 1'b1 &&
           ctl.core_cycles - t0 < 400000)
      @(posedge ctl.clk_host);
    if (ctl.quiesce_accept !== 1'b1) begin
      env.rd(R_PWR_STATUS, v);
      error($sformatf(
            "quiesce with a schedule running not accepted (deny %0d, reason %0d)",
            ctl.quiesce_deny,
            v[F_PWR_STATUS_DENY_REASON+:2]
            ));
    end else begin
      $display(
          "[%0t] %s: quiesce with the schedule running accepted after %0d core cycles",
          $realtime,
          name,
          ctl.core_cycles - t0
      );
      // accepted across further entries: the selector wakes for them and gates again
      wait_changes(2);
      if (ctl.quiesce_accept !== 1'b1) error("quiesce accept fell with the request high");
    end
    @(posedge ctl.clk_host);
    #1;
    ctl.quiesce_req = 0;
    t0              = ctl.core_cycles;
    while ((ctl.quiesce_accept !== 1'b0 || ctl.quiesce_deny !== 1'b0) &&
           ctl.core_cycles - t0 < 2000)
      @(posedge ctl.clk_host);
    if (ctl.quiesce_accept !== 1'b0) error("quiesce accept still high after the request fell");
    env.wr(R_PWR_CTRL, 32'h1 << F_PWR_CTRL_GATE_EN);
  endtask

  // a PTP time step while the selector is stopped: the step is held for it and taken
  task step_gated();
    bit          [31:0] v;
    int unsigned        held = 0;
    bit                 stop = 0;
    env.wr(R_PWR_IDLE_CYCLES, 1);
    wait_core(100);
    fork
      while (!stop) begin
        @(posedge ctl.clk_core);
        #1;
        if (pv.sched_step && !pv.pwr_cg_en[1]) held++;
      end
    join_none
    while (pv.pwr_cg_en[1]) wait_core(1);
    adjust(64'sd40);
    stop = 1;
    $display("[%0t] %s: PTP time step with the selector gated (step held %0d cycles)", $realtime,
             name, held);
    wait_core(2000);
    env.rd(R_TAS_STATUS, v);
    if (!v[F_TAS_STATUS_OPER_EN]) error("no operational schedule after the time step");
    env.wr(R_PWR_IDLE_CYCLES, 48);
  endtask

  virtual task body();
    vg_tas_list_seq       seq = new();
    longint               chg_ns;
    bit             [7:0] g           [$];
    bit             [1:0] o           [$];
    longint               iv          [$];
    bit             [7:0] g2          [$];
    bit             [1:0] o2          [$];
    longint               i2          [$];
    vg_test_base    b = this;
    pv = b.probe;
    if ($test$plusargs("long")) rounds = 4;
    default_cfg();
    reset_dut();
    bring_up();
    all = 8'((1 << num_classes) - 1);
    tas_start();
    fork
      sched_monitor();
    join_none
    seq.num_classes = num_classes;
    seq.iv_lo       = 1500;
    seq.iv_hi       = 6000;
    if (!seq.randomize()) error("list randomize failed");
    make_list(seq, g, o, iv);
    g2 = g;
    o2 = o;
    i2 = iv;
    foreach (g[i]) begin
      g2.push_back(g[i]);
      o2.push_back(o[i]);
      i2.push_back(iv[i]);
    end
    switch_list(g2, o2, i2, 2 * seq.cycle_ns(), chg_ns);
    // gating off: the reference timing of every gate-state change
    phase = 1;
    wait_changes(3 * g2.size());
    // gating on, the largest idle time: the same timing, every unit gated
    env.wr(R_PWR_IDLE_CYCLES, 56);
    env.wr(R_PWR_CTRL, 32'h1 << F_PWR_CTRL_GATE_EN);
    wait_core(200);
    phase     = 2;
    gate_meas = 1;
    wait_changes(3 * g2.size());
    gate_meas = 0;
    read_gated();
    expect_reg(R_TAS_GCL_GATES, {22'd0, o2[0], g2[0]}, "TAS_GCL[0].GATES read while gated");
    // traffic at PWR_IDLE_CYCLES 48: the RX MAC's idle-to-gated time is its RX activity hold
    // (up to 8 cycles past its own idle) plus the setting plus 1
    env.wr(R_PWR_IDLE_CYCLES, 48);
    stat_mark();
    for (int r = 0; r < rounds; r++) begin
      if (r > 0) begin
        env.sink.bp_pct = $urandom_range(40);
        env.src.gap_pct = $urandom_range(30);
      end
      gate_meas = 1;
      send_random(frames, 0);
      drain(8000000);
      wait_changes(g2.size());
      gate_meas = 0;
    end
    env.sink.bp_pct = 0;
    env.src.gap_pct = 0;
    window_report(rounds * frames / 2);
    check_stats();
    quiesce_sched();
    // the model does not follow a time step: the timing checks end here
    phase = 0;
    step_gated();
    $display("[%0t] %s: gate-state changes %0d with gating off, %0d with gating on", $realtime,
             name, n_chg[1], n_chg[2]);
    $display("%s", $sformatf(
             {"[%0t] %s: cycles from the entry start to the gate states: %0d..%0d gating off, ",
              "%0d..%0d gating on"}, $realtime, name, lat_min[1], lat_max[1], lat_min[2],
             lat_max[2]));
    $display("%s", $sformatf(
             {"[%0t] %s: wake margin: selector clocked %0d or more cycles before an entry ",
              "start (%0d starts after a gated time)"}, $realtime, name, margin_min, n_woken));
    for (int k = 0; k < 7; k++)
      $display(
          "[%0t] %s: unit %0d gated %0d times, idle-to-gated worst %0d core cycles",
          $realtime,
          name,
          k,
          n_gated[k],
          worst[k]
      );
    if (lat_min[2] != lat_min[1] || lat_max[2] != lat_max[1])
      error("gate-state change timing with gating differs from that without");
    if (n_woken == 0) error("the selector was never gated before an entry start");
    for (int k = 0; k < 7; k++) begin
      if (n_gated[k] == 0) error($sformatf("unit %0d never gated with the schedule running", k));
      if (worst[k] > 64)
        error($sformatf("unit %0d gated %0d cycles after idle, target 64", k, worst[k]));
    end
  endtask
endclass
