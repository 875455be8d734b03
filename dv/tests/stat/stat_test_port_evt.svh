// stat_test_port_evt: the port event vector (verification restarts, reassemblies closed,
// schedule re-anchors: port n 22, 23, 24), the selector's overruns (class n 32 + c) and
// the queue manager's maximum-SDU discards (reason 5: class n 40 + c, not the port bank),
// against the model. First single events with the unit idle in between (each must wake
// nothing else and count once), then every port event, an overrun and a reason 5 discard
// of each class in one cycle, then full-rate traffic with all of them at random. After
// each phase every counter, live and from a snapshot, must equal the model exactly.
class stat_test_port_evt extends stat_test_base;
  function new(virtual stat_if v);
    super.new(v);
  endfunction

  // One cycle of the given inputs, sent to the model, then idle inputs.
  task pulse(bit [2:0] pevt, bit ovr, bit [2:0] ovr_cls, bit sdu, bit [2:0] sdu_cls);
    @(negedge vif.clk);
    vif.pevt       = pevt;
    vif.ovr_valid  = ovr;
    vif.ovr_cls    = ovr_cls;
    vif.txq_valid  = sdu;
    vif.txq_cls    = sdu_cls;
    vif.txq_reason = 3'd5;
    for (int b = 0; b < 3; b++) if (pevt[b]) model.port_event(b, vif.cyc);
    if (ovr) model.overrun(ovr_cls, vif.cyc);
    if (sdu) model.txq_rec(5, sdu_cls, vif.cyc);
    @(negedge vif.clk);
    traffic.idle_inputs();
  endtask

  task check_phase(string what);
    repeat (64) @(negedge vif.clk);
    if (!vif.idle) fail($sformatf("%s: unit not idle after the events", what));
    check_all(1'b0, {what, ", live"});
    snapshot();
    begin
      int unsigned busy;
      wait_snapshot(busy);
    end
    check_all(1'b1, {what, ", snapshot"});
  endtask

  virtual task run();
    init_inputs();
    do_reset(8);
    // single events, the unit idle before each
    for (int b = 0; b < 3; b++) begin
      repeat (16) @(negedge vif.clk);
      pulse(3'(1 << b), 1'b0, 3'd0, 1'b0, 3'd0);
    end
    for (int c = 0; c < 8; c++) begin
      repeat (16) @(negedge vif.clk);
      pulse(3'd0, 1'b1, 3'(c), 1'b0, 3'd0);
      repeat (16) @(negedge vif.clk);
      pulse(3'd0, 1'b0, 3'd0, 1'b1, 3'(c));
    end
    check_phase("single events");
    // everything in one cycle, per class, and back to back
    for (int c = 0; c < 8; c++) pulse(3'b111, 1'b1, 3'(c), 1'b1, 3'(7 - c));
    check_phase("coincident events");
    // full-rate traffic with the port events, overruns and reason 5 discards
    traffic.port_evt = 1'b1;
    fork
      traffic.run();
    join_none
    repeat (6000) @(negedge vif.clk);
    drain();
    $display("stat_port_evt: %0d port event pulses under traffic", traffic.n_pevt);
    if (traffic.n_pevt == 0) fail("no port event under traffic");
    check_phase("under traffic");
  endtask
endclass
