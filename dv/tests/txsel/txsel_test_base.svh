// txsel_test_base: common frame of the transmission selector unit tests: reset from a
// random initial state (reset input starts at 1), the register-level tasks (admin values,
// list window, ConfigChange), the queue and line model, and the checks that run in every
// test against the schedule model: the gate states and hold request follow the model
// within the specified 4-cycle lag; a frame is popped only with its class's gate open
// during its whole time on the modelled line; a preemptable class is not popped while
// the model holds the preemptable MAC.
class txsel_test_base;
  string            name;
  virtual txsel_if  vif;
  txsel_qm          qm;
  txsel_sched_model model;
  int               errors;
  int               checked_pops;
  bit               check_gates = 1'b1;
  bit               check_hold = 1'b1;  // hold_o against the model's hold (no advance)
  bit               check_pops_live = 1'b1;  // each pop checked when it is taken
  longint           skip_t0 = -1;  // a window of PTP time in which the model is not checked
  longint           skip_t1 = -1;
  localparam int LAG_CYC = 4;

  function new(string name, virtual txsel_if vif);
    this.name = name;
    this.vif  = vif;
    qm        = new(vif);
    model     = new();
  endfunction

  function void error(string msg);
    errors++;
    if (errors < 20) $display("ERROR %s @%0d: %s", name, vif.cyc, msg);
  endfunction

  task cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  task wait_ps(longint t_ps);
    while (vif.now_ps < t_ps) @(posedge vif.clk);
  endtask

  task reset();
    vif.rst_n            = 1'b1;
    vif.q_nonempty       = '0;
    vif.q_head_len       = '0;
    vif.cfg_tx_en        = 1'b1;
    vif.cfg_preempt_map  = '0;
    vif.cfg_ipg_bytes    = 5'd12;
    vif.ptp_step         = 1'b0;
    vif.pause            = '0;
    vif.deq_e_ready      = 1'b0;
    vif.deq_p_ready      = 1'b0;
    vif.cfg_tas_en       = 1'b0;
    vif.cfg_tas_change   = 1'b0;
    vif.cfg_tas_base_sec = '0;
    vif.cfg_tas_base_ns  = '0;
    vif.cfg_tas_cycle    = '0;
    vif.cfg_tas_ext      = '0;
    vif.cfg_tas_len      = '0;
    vif.gcl_req          = 1'b0;
    vif.gcl_write        = 1'b0;
    vif.gcl_oper         = 1'b0;
    vif.gcl_idx          = '0;
    vif.gcl_word         = 1'b0;
    vif.gcl_wdata        = '0;
    vif.gcl_wstrb        = 4'hF;
    vif.cfg_cbs_idle     = '0;
    vif.cfg_cbs_hi       = '0;
    vif.cfg_cbs_lo       = '0;
    vif.cfg_cbs_en       = '0;
    vif.cfg_cbs_class    = '0;
    // the MAC merge's status: no preemptable frame on the line, preemption active, no
    // advance of the hold and release requests
    vif.mm_pre_busy         = 1'b0;
    vif.mm_pre_yield_octets = '0;
    vif.mm_preempt_active   = 1'b1;
    vif.mm_hold_adv_cycles  = '0;
    vif.mm_rel_adv_cycles   = '0;
    vif.line_kind           = '0;
    #1ns;
    vif.rst_n = 1'b0;
    cycles(5);
    vif.rst_n <= 1'b1;
    cycles(2);
  endtask

  // ---- list window (a write with all byte lanes unless strb is given) ----
  task gcl_access(bit wr, bit oper, int idx, bit word, bit [31:0] wd, output bit [31:0] rd,
                  input bit [3:0] strb = 4'hF);
    @(posedge vif.clk);
    vif.gcl_req   <= 1'b1;
    vif.gcl_write <= wr;
    vif.gcl_oper  <= oper;
    vif.gcl_idx   <= 8'(idx);
    vif.gcl_word  <= word;
    vif.gcl_wdata <= wd;
    vif.gcl_wstrb <= strb;
    @(posedge vif.clk);
    vif.gcl_req <= 1'b0;
    while (!vif.gcl_ack) @(posedge vif.clk);
    rd = vif.gcl_rdata;
  endtask

  task write_list(txsel_gcl_entry ent[$]);
    bit [31:0] rd;
    foreach (ent[i]) begin
      gcl_access(1, 0, i, 0, {22'd0, 2'(ent[i].op), ent[i].gates}, rd);
      gcl_access(1, 0, i, 1, 32'(ent[i].iv_ns), rd);
    end
  endtask

  // list read back through the window: admin (oper = 0) or operational list
  task check_list(bit oper, txsel_gcl_entry ent[$]);
    bit [31:0] g;
    bit [31:0] t;
    foreach (ent[i]) begin
      gcl_access(0, oper, i, 0, 0, g);
      gcl_access(0, oper, i, 1, 0, t);
      if (g != {22'd0, 2'(ent[i].op), ent[i].gates} || t != 32'(ent[i].iv_ns))
        error($sformatf("%s list entry %0d reads %08h %08h", oper ? "oper" : "admin", i, g, t));
    end
  endtask

  // admin values, list and ConfigChange; returns the model's change time
  task configure(longint base_ps, int cycle_ns, int ext_ns, txsel_gcl_entry ent[$],
                 output longint chg_ps);
    base_ps = (base_ps / 1000) * 1000;
    write_list(ent);
    @(posedge vif.clk);
    vif.cfg_tas_en       <= 1'b1;
    vif.cfg_tas_base_sec <= 48'(base_ps / 64'd1_000_000_000_000);
    vif.cfg_tas_base_ns  <= 30'((base_ps % 64'd1_000_000_000_000) / 1000);
    vif.cfg_tas_cycle    <= 30'(cycle_ns);
    vif.cfg_tas_ext      <= 30'(ext_ns);
    vif.cfg_tas_len      <= 9'(ent.size());
    @(posedge vif.clk);
    vif.cfg_tas_change <= 1'b1;
    @(posedge vif.clk);
    vif.cfg_tas_change <= 1'b0;
    // the selector samples the time of the cycle of the request
    chg_ps = model.add(vif.now_ps - vif.cyc_ps, base_ps, cycle_ns, ext_ns, ent);
  endtask

  // ConfigPending, then ConfigChangeTime read against the model
  task check_change_time(longint chg_ps);
    longint t;
    cycles(400);
    if (!vif.sts_tas_pending && vif.now_ps < chg_ps) error("ConfigPending not set");
    t = longint'(vif.sts_tas_change_sec) * 64'd1_000_000_000_000 +
        longint'(vif.sts_tas_change_ns) * 1000;
    if (t != chg_ps) error($sformatf("ConfigChangeTime %0d ps, model %0d ps", t, chg_ps));
  endtask

  // ---- checks in every cycle ----
  task monitor();
    int last_pop = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && check_gates && !(vif.now_ps >= skip_t0 && vif.now_ps <= skip_t1))
        check_state();
      while (check_pops_live && last_pop < qm.pops.size()) begin
        check_pop(qm.pops[last_pop]);
        last_pop++;
      end
    end
  endtask

  function void check_state();
    bit [7:0] g;
    bit       h;
    bit       ok = 1'b0;
    bit [7:0] above = ~8'((1 << vif.nc) - 1);  // classes the selector does not have
    for (int k = 0; k <= LAG_CYC; k++) begin
      model.state_at(vif.now_ps - k * vif.cyc_ps, g, h);
      if ((g | above) == vif.sts_tas_gates && (h == vif.hold || !check_hold)) ok = 1'b1;
    end
    if (!ok) begin
      model.state_at(vif.now_ps, g, h);
      error($sformatf("gates %02h hold %0b, model %02h %0b", vif.sts_tas_gates, vif.hold, g, h));
    end
  endfunction

  virtual function void check_pop(txsel_qm::pop_t p);
    bit [7:0] g;
    bit       h;
    if (p.ctrl || (p.t_ps >= skip_t0 && p.t_ps <= skip_t1)) return;
    checked_pops++;
    if (!model.open_during(p.cls, p.t_ps, p.end_ps))
      error($sformatf("class %0d (%0d octets) popped at %0d ps, on the line to %0d ps: gate closes",
                      p.cls, p.len, p.t_ps, p.end_ps));
    model.state_at(p.t_ps, g, h);
    if (p.eng_p && h) error($sformatf("preemptable class %0d popped during a hold", p.cls));
  endfunction

  virtual task body();
  endtask

  task run();
    reset();
    fork
      qm.run();
      monitor();
    join_none
    body();
  endtask

  function void report();
    if (errors == 0) $display("PASS %s (%0d pops checked)", name, checked_pops);
    else $display("FAIL %s: %0d errors", name, errors);
  endfunction
endclass
