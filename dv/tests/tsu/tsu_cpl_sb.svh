// tsu_cpl_sb: scoreboard of the TX timestamp completions. Expected completions come from
// the model in the order of the frames' ends (each with the code of its end); the
// host-side monitor takes each beat of m_axis_ts_*. A
// completion may be missing only when the completion FIFO was full (the overflow phase
// allows it): then the next completion must carry LOST, and LOST is an error otherwise.
class tsu_cpl_sb;
  typedef struct {
    bit [7:0]  id;
    bit [2:0]  cls;
    bit [47:0] sec;
    bit [29:0] ns;
    bit        clk_off;
    bit [2:0]  code;     // error code: 0, 2 or 5 (the time is kept with each)
  } cpl_t;

  virtual tsu_if vif;
  cpl_t          exp_q                                             [$];
  int            errors;
  int            matched;
  int            lost_seen;
  bit            allow_loss;
  int            bp_pct;  // percent of host cycles with TREADY low

  function new(virtual tsu_if v);
    vif        = v;
    errors     = 0;
    matched    = 0;
    lost_seen  = 0;
    allow_loss = 1'b0;
    bp_pct     = 30;
  endfunction

  function void expect_cpl(cpl_t c);
    exp_q.push_back(c);
  endfunction

  function void flush();
    exp_q.delete();
  endfunction

  task run_ready();
    forever begin
      @(negedge vif.clk_host);
      vif.ts_tready = ($urandom_range(99) >= bp_pct);
    end
  endtask

  task run_monitor();
    forever begin
      @(posedge vif.clk_host);
      if (vif.rst_host_n && vif.ts_tvalid && vif.ts_tready) check(vif.ts_tdata);
    end
  endtask

  function void check(bit [127:0] d);
    bit   lost;
    int   skipped;
    cpl_t e;
    lost    = d[96];
    skipped = 0;
    while (exp_q.size() > 0 && exp_q[0].id != d[87:80] && allow_loss) begin
      void'(exp_q.pop_front());
      skipped++;
    end
    if (exp_q.size() == 0) begin
      $display("tsu_cpl_sb: completion id %0d without a request", d[87:80]);
      errors++;
      return;
    end
    e = exp_q.pop_front();
    if (d[87:80] != e.id || d[90:88] != e.cls || d[79:32] != e.sec || d[29:0] != e.ns ||
        d[97] != e.clk_off || lost != (skipped > 0) || d[31:30] != 2'd0 ||
        d[101:99] != e.code || d[95:91] != '0 || d[127:102] != '0 || d[98] != 1'b0) begin
      $display("tsu_cpl_sb: got id %0d cls %0d %0d.%09d lost %0d off %0d code %0d; expected",
               d[87:80], d[90:88], d[79:32], d[29:0], lost, d[97], d[101:99], " id %0d cls %0d",
               e.id, e.cls, " %0d.%09d lost %0d off %0d code %0d", e.sec, e.ns, skipped > 0,
               e.clk_off, e.code);
      errors++;
    end else begin
      matched++;
      if (lost) lost_seen++;
    end
  endfunction
endclass
