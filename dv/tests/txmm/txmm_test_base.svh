// txmm_test_base: common frame of the TX MAC merge tests. Starts every input at a random
// value with reset high, drives reset low after time zero and releases it, starts the two
// sources, the sink and the checker, applies the configuration, runs the test's stimulus,
// drains, then checks the statistics events as counted by the testbench
// (evt_mm_frag_tx_o: continuations on the output; evt_mm_hold_o: hold requests raised),
// the verify status and that nothing is left, and
// prints PASS or FAIL.
class txmm_test_base;
  string name;
  virtual txmm_if vif;
  txmm_src e;
  txmm_src p;
  txmm_checker chk;
  txmm_sink sink;
  int errors = 0;
  int hold_count = 0;
  int verify_done_pulses = 0;
  int exp_status = vg_mm_model::VS_DISABLED;

  function new(string name, virtual txmm_if vif);
    this.name = name;
    this.vif  = vif;
    e         = new(vif, 0);
    p         = new(vif, 1);
    chk       = new(vif);
    sink      = new(vif, e, chk);
  endfunction

  function void error(string s);
    errors++;
    $display("ERROR %s cyc %0d: %s", name, vif.cyc, s);
  endfunction

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  function void send_e(int n);
    txmm_frame f = new(n, 0);
    e.q.push_back(f);
    chk.eq.push_back(f);
  endfunction

  function void send_p(int n);
    txmm_frame f = new(n, 1);
    p.q.push_back(f);
    chk.pq.push_back(f);
  endfunction

  // Configuration; the checker's rules follow it.
  task configure(bit pmac, bit pre, bit ver, int add);
    vif.pmac_en     = pmac;
    vif.preempt_en  = pre;
    vif.verify_en   = ver;
    vif.add_frag    = 2'(add);
    chk.mm.add_frag = add;
    chk.allow_frag  = pmac && pre && !ver;
    chk.last_smd    = -1;
    exp_status      = ver ? vg_mm_model::VS_VERIFYING : vg_mm_model::VS_DISABLED;
  endtask

  task set_hold(bit h);
    if (h && !vif.hold_req) hold_count++;
    vif.hold_req = h;
  endtask

  task drain(int timeout = 200000);
    longint t0 = vif.cyc;
    while ((!e.idle() || !p.idle() || sink.cur != null) && vif.cyc - t0 < timeout) cycles(1);
    cycles(40);
    if (!e.idle() || !p.idle()) error("inputs not drained");
  endtask

  task count_verify_done();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.evt_verify_done === 1'b1) verify_done_pulses++;
    end
  endtask

  // Flow control inputs of the run: generator off, no request (the flow control tests
  // set their own).
  virtual function void set_fc_cfg();
    vif.fc_tx_en      = 1'b0;
    vif.fc_tx_mode    = 1'b0;
    vif.fc_quanta     = {4{$urandom}};
    vif.fc_refresh    = 16'd0;
    vif.fc_xoff_cells = 128'd0;
    vif.fc_xon_cells  = 128'd0;
    vif.pcp_map       = 24'hFAC688;
    vif.mac_addr      = {$urandom, $urandom} & 48'hFFFF_FFFF_FFFE;
    vif.fc_sw_req     = 1'b0;
    vif.fc_sw_vector  = 8'd0;
    vif.rx_q_cells    = 128'd0;
  endfunction

  virtual task stimulus();
  endtask

  virtual function void extra_checks();
  endfunction

  task run();
    vif.rst_n       = 1'b1;
    vif.pmac_en     = 1'b0;
    vif.preempt_en  = 1'b0;
    vif.verify_en   = 1'b0;
    vif.add_frag    = 2'd0;
    vif.verify_time = 16'd2;
    vif.ms_cycles   = 20'd200;
    vif.hold_req    = 1'b0;
    vif.cfg_tx_en   = 1'b1;
    vif.fc_pause    = 8'd0;
    vif.link_ok     = 1'b1;
    vif.rate_25g    = 1'b1;
    vif.rx_verify   = 1'b0;
    set_fc_cfg();
    #(0.37ns);
    vif.rst_n = 1'b0;
    fork
      e.run();
      p.run();
      sink.run();
      count_verify_done();
    join_none
    cycles(6);
    vif.rst_n = 1'b1;
    cycles(4);
    stimulus();
    drain();
    if (chk.fq.size() != 0)
      error($sformatf("%0d expected MAC control frames never left the merge", chk.fq.size()));
    if (chk.eq.size() != 0 || chk.pq.size() != 0)
      error($sformatf("%0d express and %0d preemptable frames never left the merge",
                      chk.eq.size(), chk.pq.size()));
    if (vif.cnt_frag_tx !== 32'(chk.n_cont))
      error($sformatf("evt_mm_frag_tx_o %0d, %0d continuations on the output", vif.cnt_frag_tx,
                      chk.n_cont));
    if (vif.cnt_hold !== 32'(hold_count))
      error($sformatf("evt_mm_hold_o %0d, %0d hold requests raised", vif.cnt_hold, hold_count));
    if (vif.sts_verify !== 3'(exp_status))
      error($sformatf("sts_verify_o %0d, expected %0d", vif.sts_verify, exp_status));
    extra_checks();
    errors += chk.errors + sink.errors;
    $display("%s", $sformatf(
        {"%s: %0d frames matched, %0d fragmented (%0d continuations), %0d ",
         "preemptable whole, %0d preemptable in express format, %0d VERIFY, %0d ",
         "RESPOND"},
             name, chk.matched, chk.n_fragmented, chk.n_cont, chk.n_whole_p, chk.n_express_fmt_p,
             chk.verifies.size(), chk.responds.size()));
    if (chk.n_fc != 0) $display("%s: %0d MAC control frames matched", name, chk.n_fc);
    if (errors != 0 || chk.matched + chk.n_fc == 0) begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
    $finish;
  endtask
endclass
