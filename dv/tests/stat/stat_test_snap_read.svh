// stat_test_snap_read: snapshot reads issued while the snapshot copy runs (the unit page,
// "Snapshot": window snapshot reads are held while the copy is busy, then answered from
// the new snapshot). Twice, after traffic has drained: a snapshot command, then at once a
// snapshot read of every index, the first one while the copy is still busy; each must
// answer with the count of the model at the snapshot, and live reads afterwards too.
class stat_test_snap_read extends stat_test_base;
  function new(virtual stat_if v);
    super.new(v);
  endfunction

  virtual task run();
    longint unsigned v;
    int unsigned t0;
    int unsigned t1;
    int unsigned held;
    init_inputs();
    do_reset(8);
    for (int round = 0; round < 2; round++) begin
      fork
        traffic.run();
      join_none
      repeat (2500) @(negedge vif.clk);
      drain();
      snapshot();
      held = 0;
      for (int i = 0; i < 256; i++) begin
        if (vif.snap_busy) held++;
        win_read(i, 1'b1, v, t0, t1);
        if (v != model.cnt[i])
          fail($sformatf("round %0d: snapshot index %0d reads %0d, expected %0d", round, i, v,
                         model.cnt[i]));
      end
      if (held == 0) fail($sformatf("round %0d: no snapshot read met the busy copy", round));
      $display("stat_snap_read: round %0d, %0d snapshot reads issued during the copy", round,
               held);
      check_all(1'b0, "live after the snapshot reads");
    end
  endtask
endclass
