// txfr_test_base: common frame of the TX framer tests. Resets the unit from random initial
// state, starts the driver and the monitor, runs the test's stimulus, drains, then matches
// the frames of every reset segment with the line, checks gaps (deficit idle count),
// counters, mac_ready_o (high only in the cycles that move a beat) and prints PASS or FAIL.
class txfr_test_base;
  string name;
  virtual txfr_if vif;
  txfr_driver drv;
  txfr_monitor mon;
  txfr_scoreboard sb;
  int seg;
  int errors;
  int ipg = 12;
  bit allow_drop;  // fault tests: frames may be discarded
  bit exact = 1'b1;  // exact /S/ placement (off where enable or faults hold frames)
  bit check_ready = 1'b1;  // mac_ready_o high exactly when a beat moves
  bit final_gaps = 1'b1;  // 0: the test checks gaps per phase itself

  function new(string name, virtual txfr_if vif);
    this.name = name;
    this.vif  = vif;
    drv       = new(vif);
    mon       = new(vif);
    sb        = new();
  endfunction

  function void error(string s);
    errors++;
    $display("ERROR %s cyc %0d: %s", name, vif.cyc, s);
  endfunction

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  function txfr_frame frame(int n, bit err = 1'b0);
    txfr_frame f = new();
    f.fill(n, ($urandom % 6) == 0);
    f.err    = err;
    f.pad_en = vif.pad_en;
    return f;
  endfunction

  function void send(txfr_frame f);
    drv.send(f);
  endfunction

  task drain();
    while (!drv.idle()) @(negedge vif.clk);
    cycles(30);
  endtask

  // Frames of the current segment moved since index from of drv.sent.
  function void phase_frames(int from, ref txfr_frame s[$]);
    s.delete();
    for (int i = from; i < drv.sent.size(); i++) begin
      if (drv.sent[i].seg == seg && !drv.sent[i].cut) s.push_back(drv.sent[i]);
    end
  endfunction

  function void check_segment(int s);
    txfr_frame f[$];
    sb.match(drv.sent, mon.frames, s, allow_drop);
    foreach (drv.sent[i]) if (drv.sent[i].seg == s && !drv.sent[i].cut) f.push_back(drv.sent[i]);
    if (final_gaps) sb.check_gaps(f, ipg, exact);
    sb.check_counters(drv.sent, vif, s);
  endfunction

  task reset_dut(int hold);
    #(0.37ns);
    vif.rst_n = 1'b0;
    seg++;
    mon.seg = seg;
    drv.seg = seg;
    cycles(hold);
    vif.rst_n = 1'b1;
    cycles(1);
    if (vif.cnt_frames !== 0 || vif.cnt_bytes !== 0 || vif.cnt_drop !== 0) begin
      error("counters not zero after reset");
    end
  endtask

  virtual task stimulus();
  endtask

  virtual function void extra_checks();
  endfunction

  // Line coverage: /S/ on lanes 0 and 4, /T/ on every lane.
  function void line_coverage();
    $display("%s: /S/ lanes %p, /T/ lanes %p", name, mon.s_lane, mon.t_lane);
    if (mon.s_lane[0] == 0 || mon.s_lane[4] == 0) error("/S/ not on both lanes 0 and 4");
    foreach (mon.t_lane[i]) if (mon.t_lane[i] == 0) error($sformatf("no /T/ on lane %0d", i));
  endfunction

  task run();
    vif.rst_n   = 1'b0;
    vif.tx_en   = 1'b1;
    vif.pad_en  = 1'b1;
    vif.ipg     = 5'(ipg);
    vif.rs_rf   = 1'b0;
    vif.rs_idle = 1'b0;
    vif.onestep_en = 1'b0;
    vif.fc_pause = 8'd0;
    fork
      drv.run();
      mon.run();
    join_none
    cycles(5);
    vif.rst_n = 1'b1;
    cycles(3);
    stimulus();
    drain();
    check_segment(seg);
    if (check_ready && drv.ready_hi != drv.moved) begin
      error($sformatf("mac_ready_o high in %0d cycles, %0d beats moved", drv.ready_hi, drv.moved));
    end
    extra_checks();
    errors += sb.errors + mon.errors + drv.errors;
    $display("%s", $sformatf({"%s: %0d frames sent, %0d matched, %0d gaps checked (%0d exact),",
                              " gap min/max %0d/%0d, mean %0.3f over %0d"}, name, drv.sent.size(),
                               sb.matched, sb.gaps_checked, sb.exact_checked, sb.gap_min,
                               sb.gap_max, sb.gap_n ? real'(sb.gap_sum) / sb.gap_n : 0.0,
                               sb.gap_n));
    if (errors != 0 || sb.matched == 0) begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
    $finish;
  endtask
endclass
