// Base class of the preemption (MAC merge) top-level tests. It adds to vg_test_base the
// MAC merge registers (offsets from the register map, "MAC merge, ethtool mm names", and
// the architecture's "Registers added"), the class split between the express and the
// preemptable engine (TXQ_PREEMPT_MAP), the reference model's MAC merge configuration,
// constrained-random traffic from vg_test_mm_item, the verify handshake checks and the
// comparison of every MAC merge counter with the model:
//   MM_ASSY_ERR, MM_SMD_ERR, MM_ASSY_OK, MM_FRAG_RX against the receive model (env.mm_rx),
//   MM_FRAG_TX against the continuations seen on the TX line (env.mm_tx),
//   MM_HOLD against the hold requests the test raised.
// MM_MS_CYCLES shortens the millisecond of the verify timer so that a handshake of three
// attempts fits in a short simulation.
class vg_test_mm_base extends vg_test_base;
  localparam bit [15:0] R_MM_CTRL = 16'h0400;
  localparam bit [15:0] R_MM_VERIFY_TIME = 16'h0404;
  localparam bit [15:0] R_MM_STATUS = 16'h0408;
  localparam bit [15:0] R_MM_MS_CYCLES = 16'h0424;
  localparam int MM_PMAC_EN = 0;
  localparam int MM_TX_EN = 1;
  localparam int MM_VERIFY_EN = 2;
  localparam int MM_ADD_FRAG_LSB = 4;
  localparam int MM_HOLD = 8;
  localparam int MM_ST_TX_ACTIVE = 4;
  localparam int IRQ_MM_VERIFY = 10;

  bit pmac_en = 1;
  bit tx_en = 1;
  bit verify_en = 1;
  int add_frag = 0;
  int verify_time = 2;  // ms of ms_cycles
  int ms_cycles = 3000;
  bit hold = 0;
  int hold_count = 0;
  bit [7:0] pmap;
  int express_cls[$];
  int preempt_cls[$];
  longint t_verify_en = -1;
  int n_sent_express = 0;
  int n_sent_preempt = 0;

  function new(string n);
    super.new(n);
  endfunction

  // Classes 0..3 preemptable and 4..7 express in the gateway; in the sensor-port the low
  // class is preemptable and the high one express.
  function void pick_map();
    pmap = (num_classes >= 8) ? 8'h0F : 8'h01;
    express_cls.delete();
    preempt_cls.delete();
    for (int c = 0; c < num_classes; c++)
      if (pmap[c]) preempt_cls.push_back(c);
      else express_cls.push_back(c);
  endfunction

  function bit [31:0] mm_ctrl_word();
    bit [31:0] w = 0;
    w[MM_PMAC_EN]               = pmac_en;
    w[MM_TX_EN]                 = tx_en;
    w[MM_VERIFY_EN]             = verify_en;
    w[MM_ADD_FRAG_LSB+:2]       = 2'(add_frag);
    w[MM_HOLD]                  = hold;
    return w;
  endfunction

  function void model_cfg();
    env.mm_models_cfg(add_frag, tx_en, verify_en, verify_time, pmac_en);
  endfunction

  task write_mm_ctrl();
    model_cfg();
    env.wr(R_MM_CTRL, mm_ctrl_word());
  endtask

  // Program the class map, the timer base and MAC merge control; the line monitor decodes
  // mPackets from here on.
  task mm_setup();
    pick_map();
    env.mm_start();
    env.wr(R_TXQ_PREEMPT_MAP, {24'h0, pmap});
    env.wr(R_MM_MS_CYCLES, 32'(ms_cycles) | (32'h1 << F_MM_MS_CYCLES_OVR));
    env.wr(R_MM_VERIFY_TIME, 32'(verify_time));
    write_mm_ctrl();
    t_verify_en = ctl.core_cycles;
  endtask

  task set_hold(bit h);
    if (h && !hold) begin
      hold_count++;
      env.mm_tx.hold_raised();
    end
    hold = h;
    write_mm_ctrl();
  endtask

  // Poll MM_STATUS.VERIFY_STATUS until it reads st; returns the cycles waited (-1: timeout).
  task wait_verify_status(int st, int timeout, output longint waited);
    bit     [31:0] v;
    longint        t0 = ctl.core_cycles;
    waited = -1;
    while (ctl.core_cycles - t0 < timeout) begin
      env.rd(R_MM_STATUS, v);
      if (v[2:0] == 3'(st)) begin
        waited = ctl.core_cycles - t0;
        return;
      end
      wait_core(64);
    end
    error($sformatf("MM_STATUS.VERIFY_STATUS %0d after %0d cycles, expected %0d", v[2:0], timeout,
                    st));
  endtask

  // Verification ended as expected: status, the VERIFY mPackets on the line (count and
  // spacing from the model), the verification-ended interrupt cause.
  task check_verify(bit expect_ok);
    longint    w;
    int        exp_st;
    string     why;
    longint    resp = -1;
    bit [31:0] v;
    // with a responder every VERIFY is answered: the first RESPOND the design received
    if (expect_ok) resp = (env.mm_verify_cyc.size() > 0) ? env.mm_verify_cyc[0] : 0;
    why = env.mm_tx.check_verify(env.mm_verify_cyc, t_verify_en, resp, ms_cycles, verify_time,
                                 400, exp_st);
    if (why != "") error({"verify handshake: ", why});
    wait_verify_status(exp_st, 400, w);
    env.rd(R_IRQ_CAUSE, v);
    if (verify_en && !v[IRQ_MM_VERIFY]) error("IRQ_CAUSE.MM_VERIFY not set after verification");
    $display("[%0t] verification %s: %0d VERIFY mPackets on the TX line, status %0d", $realtime,
             expect_ok ? "succeeded" : "failed", env.mm_verify_cyc.size(), exp_st);
  endtask

  // Every RESPOND the design owes has been sent: one per good VERIFY it received.
  task check_responds();
    if (env.mm_respond_cyc.size() != env.mm_rx.n_verify_rx)
      error($sformatf("%0d RESPOND mPackets on the TX line for %0d VERIFY received",
                      env.mm_respond_cyc.size(), env.mm_rx.n_verify_rx));
  endtask

  task check_mm_counters();
    expect_cnt(C_MM_ASSY_ERR, env.mm_rx.c_assy_err, "MM_ASSY_ERR (MACMergeFrameAssErrorCount)");
    expect_cnt(C_MM_SMD_ERR, env.mm_rx.c_smd_err, "MM_SMD_ERR (MACMergeFrameSmdErrorCount)");
    expect_cnt(C_MM_ASSY_OK, env.mm_rx.c_assy_ok, "MM_ASSY_OK (MACMergeFrameAssOkCount)");
    expect_cnt(C_MM_FRAG_RX, env.mm_rx.c_frag_rx, "MM_FRAG_RX (MACMergeFragCountRx)");
    expect_cnt(C_MM_FRAG_TX, env.mm_tx.c_frag_tx, "MM_FRAG_TX (MACMergeFragCountTx)");
    expect_cnt(C_MM_HOLD, env.mm_tx.c_hold, "MM_HOLD (MACMergeHoldCount)");
    $display("[%0t] MAC merge model: receive %s; transmit FragTx %0d Hold %0d", $realtime,
             env.mm_rx.counters_string(), env.mm_tx.c_frag_tx, env.mm_tx.c_hold);
  endtask

  // A host frame from item it (a class of its kind, a destination the filter accepts).
  function vg_frame item_frame(vg_test_mm_item it);
    int c;
    if (it.preempt && preempt_cls.size() > 0) c = preempt_cls[it.cls_pick%preempt_cls.size()];
    else c = express_cls[it.cls_pick%express_cls.size()];
    return make_frame(it.len, $urandom_range(2), c);
  endfunction

  function vg_test_mm_item new_item();
    vg_test_mm_item it = new();
    it.max_len   = max_len;
    it.n_express = express_cls.size();
    it.n_preempt = preempt_cls.size();
    return it;
  endfunction

  // n constrained-random frames of both kinds; the source mailbox stays short.
  task send_mm_random(int n, int preempt_pct = 60);
    vg_test_mm_item it = new_item();
    it.preempt_pct = preempt_pct;
    for (int i = 0; i < n; i++) begin
      vg_frame f;
      if (!it.randomize()) error("vg_test_mm_item randomize failed");
      f = item_frame(it);
      if (pmap[f.cls]) n_sent_preempt++;
      else n_sent_express++;
      send(f);
      while (env.src.mb.num() > 6) wait_core(16);
      if (it.gap > 0) wait_core(it.gap);
    end
  endtask

  function void mm_summary();
    $display("%s", $sformatf(
             {"MAC merge line: %0d EXPRESS %0d START %0d CONT %0d VERIFY %0d RESPOND ",
              "mPackets; %0d frames fragmented, %0d preemptable frames whole; host sent ",
              "%0d express, %0d preemptable"}, env.mon.mp_count[0], env.mon.mp_count[1],
             env.mon.mp_count[2], env.mon.mp_count[3], env.mon.mp_count[4],
             env.mm_tx_fragmented, env.mm_tx_whole, n_sent_express, n_sent_preempt));
  endfunction
endclass
