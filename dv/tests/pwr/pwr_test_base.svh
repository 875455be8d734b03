// pwr_test_base: common part of the power unit tests: interface handle, error count, input
// defaults, resets (high at time zero, low after it, then released) and waits.
class pwr_test_base;
  virtual pwr_if vif;
  int            errors;
  string         name;

  function new(virtual pwr_if v, string n);
    vif    = v;
    name   = n;
    errors = 0;
  endfunction

  virtual task run();
  endtask

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%0t] core cycle %0d: %s", $realtime, vif.cyc, msg);
  endfunction

  task init_inputs();
    vif.ctl_gate_en      = 1'b0;
    vif.ctl_idle_cycles  = 6'd16;
    vif.ctl_force_on     = 7'd0;
    vif.ctl_qsc_gate     = 1'b0;
    vif.ctl_idle         = 7'h7F;
    vif.ctl_wake_host    = 1'b0;
    vif.ctl_wake_rx      = 1'b0;
    vif.ctl_wake_fault   = 1'b0;
    vif.ctl_wake_qsc     = 1'b0;
    vif.ctl_reg_req      = 1'b0;
    vif.ctl_reg_rsp_done = 1'b0;
    vif.ctl_reg_units    = 7'h7F;
    vif.ctl_sched_sleep  = 1'b0;
    vif.ctl_ra_ins       = 2'd0;
    vif.ctl_ra_del       = 2'd0;
    vif.qsc_req          = 1'b0;
    vif.qsc_en           = 1'b0;
    vif.qsc_drain        = 1'b0;
    vif.qsc_limit        = 24'd4096;
    vif.qsc_stopped      = 1'b0;
    vif.qsc_paused       = 1'b0;
    vif.qsc_gated        = 7'd0;
    vif.qsc_wake_rx      = 1'b0;
    vif.qsc_reg_write    = 1'b0;
    vif.apb_psel         = 1'b0;
    vif.apb_penable      = 1'b0;
    vif.apb_pwrite       = 1'b0;
    vif.apb_paddr        = 16'd0;
    vif.apb_pwdata       = 32'd0;
    vif.apb_pstrb        = 4'hF;
    vif.rsp_valid        = 1'b0;
    vif.rsp_rdata        = 32'd0;
    vif.rsp_err          = 1'b0;
  endtask

  // every reset input is high at time zero and falls after it (flops of a stopped clock
  // keep their random initial state otherwise); assertions on from the reset on
  task reset_dut();
    vif.rst_core_n = 1'b1;
    vif.rst_host_n = 1'b1;
    init_inputs();
    #(3ns);
    vif.rst_core_n = 1'b0;
    vif.rst_host_n = 1'b0;
    repeat (8) @(posedge vif.clk_host);
    $asserton;
    vif.rst_core_n = 1'b1;
    vif.rst_host_n = 1'b1;
    repeat (4) @(posedge vif.clk_host);
  endtask

  task wait_core(int n);
    repeat (n) @(posedge vif.clk_core);
  endtask

  task wait_host(int n);
    repeat (n) @(posedge vif.clk_host);
  endtask
endclass
