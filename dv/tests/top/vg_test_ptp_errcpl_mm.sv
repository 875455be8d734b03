// Completions in frame-end order with preemption, and the completion of a preempted frame
// whose continuation is lost (the architecture, "Completions with an error status", code
// 5), in SerDes loopback with verification off. Part 1: a requesting 1500-octet
// preemptable frame, and a requesting express frame handed to the host as soon as the
// preemptable frame's first fragment is on the line: the express frame preempts it and
// ends first, so its completion must come first (the line scoreboard's arrival order is
// the order of the frames' ends); when a trial does not fragment, the order is the start
// order. Part 2: the same, with MM_CTRL.HOLD raised once the first fragment is on the line
// (the continuation waits), a requesting express frame sent in the hold, then a loss of
// signal: the RX PCS loses lock, the framer signals remote fault, the hold is released and
// the framer discards the continuation that would start: the express frame's completion
// must come with code 0, then the preempted frame's with VG_TS_ERR_PREEMPT (status
// [101:99] = 5). One completion per request throughout, random TREADY back-pressure.
// Runs as top_gw10_ptp_errcpl_mm, top_gw25_ptp_errcpl_mm (+rate25g), top_sp10_ptp_errcpl_mm.
class vg_test_ptp_errcpl_mm extends vg_test_mm_base;
  localparam int LONG_LEN = 1500;
  int n_order = 8;
  int n_lost = 3;
  int seq = 0;
  int n_express_first = 0;
  int n_lost_seen = 0;

  function new(string n);
    super.new(n);
  endfunction

  function vg_frame req_frame(int len, int cls);
    vg_frame f = make_frame(len, 0, cls, -1);
    f.tsreq = 1;
    f.tsid  = 8'(seq);
    seq++;
    return f;
  endfunction

  // Wait until a frame is on the line (the line monitor is inside one), or a timeout.
  task wait_line_start(int timeout = 20000);
    longint t0 = ctl.core_cycles;
    while (env.mon.cur == null && ctl.core_cycles - t0 < timeout) wait_core(1);
    if (env.mon.cur == null) error($sformatf("no frame on the line within %0d cycles", timeout));
  endtask

  // Wait until the line monitor has seen n more mPackets of kind k than n0 (or a timeout).
  task wait_mp(int k, int unsigned n0, int timeout = 20000);
    longint t0 = ctl.core_cycles;
    while (env.mon.mp_count[k] <= n0 && ctl.core_cycles - t0 < timeout) wait_core(1);
    if (env.mon.mp_count[k] <= n0)
      error($sformatf("no mPacket of kind %0d on the line within %0d cycles", k, timeout));
  endtask

  // Part 1: the preemptable frame and an express frame over it.
  task order_trial();
    vg_frame     p = req_frame(LONG_LEN, preempt_cls[0]);
    vg_frame     e = req_frame($urandom_range(200, 60), express_cls[0]);
    int          c0 = env.ts.cpl.size();
    send(p);
    wait_line_start();
    send(e);
    drain(40000, 200);
    if (env.ts.cpl.size() != c0 + 2) begin
      error($sformatf("%0d completions for 2 requests", env.ts.cpl.size() - c0));
      return;
    end
    if (env.mm_tx_frags.size() > 1) begin
      // fragmented: the express frame ended first
      if (env.ts.cpl[c0][87:80] != e.tsid || env.ts.cpl[c0+1][87:80] != p.tsid)
        error($sformatf("completions ID %0d, %0d; the express frame %0d ended first",
                        env.ts.cpl[c0][87:80], env.ts.cpl[c0+1][87:80], e.tsid));
      else n_express_first++;
    end
  endtask

  // Part 2: the continuation held, a loss of signal, the hold released into the fault.
  task lost_trial();
    vg_frame     p = req_frame(LONG_LEN, preempt_cls[0]);
    vg_frame     e = req_frame($urandom_range(200, 60), express_cls[0]);
    int unsigned x0 = env.mon.mp_count[0];
    int unsigned k0 = env.mon.mp_count[2];
    int          c0 = env.ts.cpl.size();
    bit   [31:0] d0;
    bit   [31:0] d1;
    longint      w;
    send(p);
    wait_line_start();
    set_hold(1);
    wait_core(100);
    send(e);
    wait_mp(0, x0);
    wait_core(300);
    env.rd_cnt(C_TX_FAULT_DROP, d0);
    disturb_begin();
    env.serdes.los = 1;
    wait_core(3000);
    set_hold(0);
    wait_core(2000);
    env.rd_cnt(C_TX_FAULT_DROP, d1);
    if (env.mon.mp_count[2] != k0)
      error("the continuation reached the line during the link fault");
    if (d1 == d0) error("the framer discarded no continuation (TX_FAULT_DROP)");
    // the line model's preemptable frame is open: the fault closed it
    env.mm_tx.rx_fault();
    env.mm_rx.rx_fault();
    ts_err_end.push_back({3'd5, p.tsid});
    env.serdes.los = 0;
    wait_link(200000, w);
    wait_core(2000);
    disturb_end();
    begin
      longint t0 = ctl.core_cycles;
      while (env.ts.cpl.size() < c0 + 2 && ctl.core_cycles - t0 < 20000) wait_core(32);
    end
    if (env.ts.cpl.size() != c0 + 2) begin
      error($sformatf("%0d completions for 2 requests", env.ts.cpl.size() - c0));
      return;
    end
    if (env.ts.cpl[c0][87:80] != e.tsid || env.ts.cpl[c0][101:99] != 3'd0 ||
        env.ts.cpl[c0][79:0] == 0)
      error($sformatf("first completion ID %0d code %0d, expected the express frame %0d, code 0",
                      env.ts.cpl[c0][87:80], env.ts.cpl[c0][101:99], e.tsid));
    // the lost frame keeps the time of its start, before the express frame's
    if (env.ts.cpl[c0+1][87:80] != p.tsid || env.ts.cpl[c0+1][101:99] != 3'd5 ||
        env.ts.cpl[c0+1][79:0] == 0 || env.ts.cpl[c0+1][79:0] >= env.ts.cpl[c0][79:0])
      error($sformatf({"second completion ID %0d code %0d time %h, expected the lost frame %0d,",
                       " code 5, its start time (before %h)"}, env.ts.cpl[c0+1][87:80],
                      env.ts.cpl[c0+1][101:99], env.ts.cpl[c0+1][79:0], p.tsid,
                      env.ts.cpl[c0][79:0]));
    else n_lost_seen++;
  endtask

  // The PTP clock runs at its nominal increment from second 900, so that completions carry
  // a time (PTP registers of "Registers added").
  task ptp_clock_on();
    bit [39:0] inc = vg_ptp_model::incr_for_ppm(ctl.rate_25g ? 2.56 : 6.4, 0);
    env.wr(R_PTP_INCR_NS, {24'h0, inc[39:32]});
    env.wr(R_PTP_INCR_FRAC, inc[31:0]);
    env.wr(R_PTP_TIME_NS, 32'd0);
    env.wr(R_PTP_TIME_SEC_LO, 32'd900);
    env.wr(R_PTP_TIME_SEC_HI, 32'd0);
    env.wr(R_PTP_CMD, 32'h1 << F_PTP_CMD_SET);
    env.wr(R_PTP_CTRL, 32'h1 << F_PTP_CTRL_EN);
  endtask

  virtual task body();
    default_cfg();
    reset_dut();
    bring_up();
    verify_en = 0;
    mm_setup();
    ptp_clock_on();
    wait_core(200);
    env.ts.bp_pct = 40;
    for (int t = 0; t < n_order; t++) order_trial();
    for (int t = 0; t < n_lost; t++) lost_trial();
    // and normal traffic afterwards
    for (int t = 0; t < 2; t++) order_trial();
    drain();
    $display("[%0t] %s: %0d trials with the express completion first, %0d lost continuations",
             $realtime, name, n_express_first, n_lost_seen);
    if (n_express_first == 0) error("no trial preempted the requesting frame");
    mm_summary();
  endtask
endclass
