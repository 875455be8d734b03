// txsel_test_guard_drift: the guard band's line model under a continuous preemptable
// stream ("Transmission selector", guard band: the backlog is the octets still to be sent
// of the frames popped so far; a preemptable frame counts 24 octets more, one more
// fragment, which a frame that is not cut never uses). Class 0 preemptable, class 1
// express, preemption active, the MAC merge line model (txsel_qm_mm) cutting at random
// addFragSize. Part 1: entry 0 opens class 0 for 5000 line octets, entry 1 classes 0 and 1
// for 875 octets; class 0 sends 600-octet frames back to back for 24 cycles, class 1 keeps
// two 100-octet frames queued; then class 0 stops so that the line is idle before a
// window. Every window from the third on, the idle ones after the stop too, must carry a
// class-1 frame (about 380 octets of the 875 needed). Part 2: class 0 alone, open for
// 40,000 line octets of each cycle and closed for 2000, with 600-octet frames back to
// back: before each close the line may be idle, with class-0 frames waiting, for no more
// than the guard band's rule leaves (one frame of 648 line octets with its allowance, the
// 67 octets of age, the allowances of two frames in flight and 64 octets of margin). Every
// frame and fragment must lie inside an open window of its class on the modelled line.
class txsel_test_guard_drift extends txsel_test_base;
  txsel_qm_mm   mq;
  txsel_traffic pre;
  txsel_traffic exp;

  function new(string name, virtual txsel_if vif);
    super.new(name, vif);
    mq              = new(vif);
    qm              = mq;
    check_pops_live = 1'b0;
    pre             = new(qm);
    exp             = new(qm);
  endfunction

  function txsel_gcl_entry e(bit [7:0] g, int iv);
    txsel_gcl_entry x = new(g, txsel_gcl_entry::OP_SET, iv);
    return x;
  endfunction

  // ns of n line octets (8 octets per core cycle)
  function int oct_ns(int n);
    return int'(longint'(n) * vif.cyc_ps / 8 / 1000);
  endfunction

  // every frame and fragment from t0 on inside an open window of its class
  function void check_windows(longint t0);
    foreach (qm.pops[i]) begin
      txsel_qm::pop_t p = qm.pops[i];
      if (p.start_ps < t0) continue;
      checked_pops++;
      if (!model.open_during(p.cls, p.start_ps, p.end_ps))
        error($sformatf("class %0d %s of %0d octets on the line %0d..%0d ps: gate closes",
                        p.cls, p.cont ? "continuation" : "frame", p.len, p.start_ps, p.end_ps));
    end
  endfunction

  task part1();
    txsel_gcl_entry l[$];
    longint         chg;
    longint         cyc_ps;
    longint         w_ps;  // offset of the express window in the cycle
    longint         stop_ps;
    int             n_run = 24;
    int             n_cyc = n_run + 3;
    int             hit[int];
    int             missed = 0;
    int             first;
    l      = '{e(8'h01, oct_ns(5000)), e(8'h03, oct_ns(875))};
    cyc_ps = longint'(oct_ns(5000) + oct_ns(875)) * 1000;
    w_ps   = longint'(oct_ns(5000)) * 1000;
    configure(vif.now_ps + 64'd20_000_000, int'(cyc_ps / 1000), 0, l, chg);
    first = qm.pops.size();
    pre.stop = 1'b0;
    exp.stop = 1'b0;
    // class 0 stops so that its last frames have left about 560 ns (at 10G) before the
    // window of cycle n_run
    stop_ps = chg + longint'(n_run) * cyc_ps + w_ps -
        longint'(oct_ns(700 + 3 * 648)) * 1000;
    wait_ps(stop_ps);
    pre.stop = 1'b1;
    wait_ps(chg + longint'(n_cyc) * cyc_ps);
    exp.stop = 1'b1;
    cycles(2000);
    for (int i = first; i < qm.pops.size(); i++) begin
      txsel_qm::pop_t p = qm.pops[i];
      if (p.cls == 1 && p.start_ps >= chg) hit[int'((p.start_ps - chg) / cyc_ps)] = 1;
    end
    for (int c = 2; c < n_cyc; c++) begin
      if (!hit.exists(c)) begin
        missed++;
        error($sformatf("part 1: no class-1 frame in the window of cycle %0d%s", c,
                        (c >= n_run) ? " (line idle after the preemptable stream)" : ""));
      end
    end
    $display("part 1: addFragSize %0d, %0d of %0d windows without an express frame, %0d cuts",
             mq.add_frag, missed, n_cyc - 2, mq.cuts);
    if (mq.cuts == 0) error("part 1: no preemptable frame was cut: the test does not test");
    check_windows(chg);
  endtask

  task part2();
    txsel_gcl_entry l[$];
    longint         chg;
    longint         cyc_ps;
    longint         close_ps;
    longint         last_end;
    int             n_cyc = 6;
    int             gap;
    int             worst = 0;
    int             limit = 648 + 67 + 2 * 24 + 64;
    int             first;
    l      = '{e(8'h01, oct_ns(40000)), e(8'h00, oct_ns(2000))};
    cyc_ps = longint'(oct_ns(40000) + oct_ns(2000)) * 1000;
    exp.stop = 1'b1;
    while (qm.line_free_ps > vif.now_ps) cycles(1);
    configure(vif.now_ps + 64'd20_000_000, int'(cyc_ps / 1000), 0, l, chg);
    first = qm.pops.size();
    pre.stop = 1'b0;
    wait_ps(chg + longint'(n_cyc) * cyc_ps);
    pre.stop = 1'b1;
    cycles(2000);
    for (int c = 1; c < n_cyc; c++) begin
      close_ps = chg + longint'(c) * cyc_ps - (cyc_ps - longint'(oct_ns(40000)) * 1000);
      last_end = 0;
      for (int i = first; i < qm.pops.size(); i++)
        if (qm.pops[i].end_ps <= close_ps && qm.pops[i].end_ps > last_end)
          last_end = qm.pops[i].end_ps;
      gap = int'((close_ps - last_end) * 8 / vif.cyc_ps);
      if (gap > worst) worst = gap;
      if (gap > limit)
        error($sformatf("part 2: cycle %0d: the line idle for %0d octets before the close",
                        c, gap));
    end
    $display("part 2: line idle before the close of class 0 at most %0d octets (limit %0d)",
             worst, limit);
    check_windows(chg);
  endtask

  virtual task body();
    mq.add_frag = $urandom_range(3);
    vif.cfg_preempt_map <= 8'h01;
    pre.cls_mask = 8'h01;
    pre.lo       = 600;
    pre.hi       = 600;
    pre.depth    = 2;
    pre.stop     = 1'b1;
    exp.cls_mask = 8'h02;
    exp.lo       = 100;
    exp.hi       = 100;
    exp.depth    = 2;
    exp.stop     = 1'b1;
    fork
      pre.run();
      exp.run();
    join_none
    cycles(300);
    part1();
    part2();
  endtask
endclass
