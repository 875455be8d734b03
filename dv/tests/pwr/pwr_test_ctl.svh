// pwr_test_ctl: vg_pwr_ctl against pwr_ctl_model: random stretches of busy units, wake
// sources and register accesses (pwr_ctl_item), the enables compared in every cycle; then
// the idle-to-gated time of each unit at the smallest, reset and largest PWR_IDLE_CYCLES.
class pwr_test_ctl extends pwr_test_base;
  pwr_ctl_model model;
  int unsigned  items;
  bit           running;
  bit [2:0][3:0] ra_q;  // idle-column events of the last three sampled cycles

  function new(virtual pwr_if v, string n);
    super.new(v, n);
    model = new();
    items = 250;
  endfunction

  // compares the enables after every edge, then samples the inputs for the next one
  task monitor();
    forever begin
      @(posedge vif.clk_core);
      #(0.1ns);
      if (running && vif.ctl_cg_en !== model.exp_en)
        fail($sformatf({"cg_en %07b, expected %07b (idle %07b wake %0d%0d%0d%0d reg %0d%0d ",
                        "gate %0d thr %0d)"},
                       vif.ctl_cg_en, model.exp_en, vif.ctl_idle, vif.ctl_wake_host,
                       vif.ctl_wake_rx, vif.ctl_wake_fault, vif.ctl_wake_qsc, vif.ctl_reg_req,
                       vif.ctl_reg_rsp_done, vif.ctl_gate_en, vif.ctl_idle_cycles));
      if (vif.ctl_gated !== ~vif.ctl_cg_en) fail("sts_gated_o is not the inverse of cg_en_o");
      // the idle-column events two cycles later (ra_q[1]: the cycle before this edge's)
      if (running && {vif.ctl_ra_ins_d2, vif.ctl_ra_del_d2} !== ra_q[1])
        fail("idle-column events not delayed by two cycles");
      @(negedge vif.clk_core);
      #(0.1ns);
    end
  endtask

  task sampler();
    forever begin
      @(posedge vif.clk_core);
      model.edge_sample(vif.ctl_gate_en, vif.ctl_qsc_gate, vif.ctl_idle_cycles,
                        vif.ctl_force_on, vif.ctl_idle, vif.ctl_wake_host, vif.ctl_wake_rx,
                        vif.ctl_wake_fault, vif.ctl_wake_qsc, vif.ctl_reg_req,
                        vif.ctl_reg_rsp_done, vif.ctl_reg_units, vif.ctl_sched_sleep,
                        (vif.ctl_ra_ins | vif.ctl_ra_del) != 0);
      ra_q = {ra_q[1:0], {vif.ctl_ra_ins, vif.ctl_ra_del}};
    end
  endtask

  // drive between edges
  task drive_item(pwr_ctl_item it);
    int unsigned acc_at = it.len / 2;
    for (int unsigned c = 0; c < it.len; c++) begin
      @(negedge vif.clk_core);
      vif.ctl_idle         = (c < it.busy_len) ? ~it.busy : 7'h7F;
      vif.ctl_wake_host    = it.wake_host && c < it.wake_len;
      vif.ctl_wake_rx      = it.wake_rx && c < it.wake_len;
      vif.ctl_wake_fault   = it.wake_fault && c < it.wake_len;
      vif.ctl_wake_qsc     = it.wake_qsc && c < it.wake_len;
      vif.ctl_reg_req      = it.reg_acc && c == acc_at;
      vif.ctl_reg_units    = it.reg_units;
      vif.ctl_sched_sleep  = it.sched_sleep && c >= it.sleep_at;
      vif.ctl_ra_ins       = (it.ra_evt && c == it.sleep_at) ? 2'($urandom_range(1, 3)) : 2'd0;
      vif.ctl_ra_del       = (it.ra_evt && c == acc_at) ? 2'($urandom_range(1, 3)) : 2'd0;
      vif.ctl_reg_rsp_done = it.reg_acc && c == acc_at + 3;
      // the register file drives a new value two cycles after the request
      if (it.cfg_change && c == acc_at + 2) begin
        vif.ctl_idle_cycles = it.idle_cycles;
        vif.ctl_force_on    = it.force_on;
        vif.ctl_gate_en     = it.gate_en;
      end
    end
    if (it.reg_acc && it.len <= acc_at + 3) begin
      @(negedge vif.clk_core);
      vif.ctl_reg_req      = 1'b0;
      vif.ctl_reg_rsp_done = 1'b1;
    end
    @(negedge vif.clk_core);
    vif.ctl_reg_req      = 1'b0;
    vif.ctl_reg_rsp_done = 1'b0;
    vif.ctl_sched_sleep  = 1'b0;
    vif.ctl_ra_ins       = 2'd0;
    vif.ctl_ra_del       = 2'd0;
  endtask

  // one unit busy for a cycle, then idle: cycles from its first idle cycle to its gate enable
  // low
  task measure(int k, bit [5:0] idle_cycles, output int unsigned gated_after);
    int unsigned t0;
    // the threshold changes with a register access, as it does in the block
    @(negedge vif.clk_core);
    vif.ctl_idle_cycles = idle_cycles;
    vif.ctl_reg_req     = 1'b1;
    vif.ctl_idle        = ~(7'd1 << k);
    @(negedge vif.clk_core);
    vif.ctl_reg_req      = 1'b0;
    vif.ctl_reg_rsp_done = 1'b1;
    @(negedge vif.clk_core);
    vif.ctl_reg_rsp_done = 1'b0;
    vif.ctl_idle         = 7'h7F;
    t0                   = vif.cyc;
    while (vif.ctl_cg_en[k]) @(negedge vif.clk_core);
    gated_after = vif.cyc - t0;
  endtask

  virtual task run();
    pwr_ctl_item it = new();
    int unsigned worst = 0;
    int unsigned g;
    reset_dut();
    // the model follows from the first edge after the reset
    @(negedge vif.clk_core);
    model.reset();
    fork
      monitor();
      sampler();
    join_none
    // a register access sets GATE_EN: every counter restarts in the block and the model
    @(negedge vif.clk_core);
    vif.ctl_reg_req = 1'b1;
    vif.ctl_gate_en = 1'b1;
    @(negedge vif.clk_core);
    vif.ctl_reg_req      = 1'b0;
    vif.ctl_reg_rsp_done = 1'b1;
    @(negedge vif.clk_core);
    vif.ctl_reg_rsp_done = 1'b0;
    running              = 1;
    for (int i = 0; i < items; i++) begin
      if (!it.randomize()) fail("pwr_ctl_item randomize failed");
      drive_item(it);
    end
    // idle-to-gated time, the specification's 64-cycle target at every threshold
    @(negedge vif.clk_core);
    vif.ctl_gate_en  = 1'b1;
    vif.ctl_force_on = 7'd0;
    for (int k = 0; k < 7; k++) begin
      bit [5:0] thr_v[3] = '{6'd1, 6'd16, 6'd56};
      for (int j = 0; j < 3; j++) begin
        measure(k, thr_v[j], g);
        // idle from cycle t0, enable low in cycle t0 + PWR_IDLE_CYCLES + 1
        if (g != int'(thr_v[j]) + 1)
          fail($sformatf("unit %0d gated %0d cycles after it went idle at %0d idle cycles", k,
                         g, thr_v[j]));
        if (g > worst) worst = g;
      end
    end
    $display("PWR_CTL idle-to-gated worst %0d cycles (PWR_IDLE_CYCLES 56), target 64", worst);
    if (worst > 64) fail("idle-to-gated time over the 64-cycle target");
    running = 0;
  endtask
endclass
