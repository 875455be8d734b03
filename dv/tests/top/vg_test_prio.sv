// Strict priority between traffic classes, class 7 highest ("Transmission selector" and
// "RX classifier and buffer" in the architecture specification). SerDes loopback.
//   part 1, TX: every class express (TXQ_PREEMPT_MAP 0). With MAC_CTRL.TX_EN low, frames of
//            every class are written in a random class order until TXQ_FRAMES shows all of
//            them queued; then TX_EN is set. The order of the frames on the line, as the
//            line scoreboard matches them, must be every class-7 frame, then class 6, ...,
//            class 0 (the per-class order is the line scoreboard's own check).
//   part 2, RX: host RX TREADY held low; frames of every class (802.1Q PCP through the PCP
//            map) sent in a random class order, all in host TX class 0 so that the line
//            carries them in the order written; once RX_OK counts them all and RX_QBYTES
//            shows them committed, TREADY is released. The order of delivery must be by
//            class, highest first, except for the frames the read side had already fetched
//            toward the host before the release (see the allowance in check_host_order).
// Frame contents, TDEST, TUSER and the per-class order are checked by the scoreboards.
class vg_test_prio extends vg_test_base;
  int n_per_class = 3;
  // 256-bit words the RX read side may have fetched toward the host while TREADY is low:
  // the buffer read engine's 4-word prefetch FIFO ("Shared packet buffer" unit page, read
  // engines) and the 8-word core-to-host FIFO ("RX classifier and buffer" unit page, host
  // side), which host back-pressure fills before pops stop; the known weakness "RX toward
  // the host" of the project overview gives the same 12 words. +prio_early_words=<n>
  // overrides it for a diagnostic run only; the suite runs with 12.
  int early_words = 12;
  int line_order[$];  // class of each frame, in the order the scoreboard matched them
  int host_order[$];
  bit rec_line = 0;
  bit rec_host = 0;

  function new(string n);
    super.new(n);
  endfunction

  // Record the class of every frame the scoreboard matches, from the shrinking of its
  // per-class queues (polled every core cycle; no frame is added while recording, and a
  // frame lasts many core cycles on either side).
  task watch(bit host);
    vg_scoreboard sb = host ? env.rx_sb : env.tx_sb;
    int           last                              [8];
    foreach (last[c]) last[c] = sb.q[c].size();
    while (host ? rec_host : rec_line) begin
      wait_core(1);
      foreach (last[c]) begin
        int n = sb.q[c].size();
        for (int i = n; i < last[c]; i++)
        if (host) host_order.push_back(c);
        else line_order.push_back(c);
        last[c] = n;
      end
    end
  endtask

  function string order_string(int o[$]);
    string s = "";
    foreach (o[i]) s = {s, $sformatf("%0d", o[i])};
    return s;
  endfunction

  // A class sequence with n_per_class frames of each class, shuffled so that for every
  // pair of adjacent classes some frame of the lower class comes before some frame of the
  // higher one, after the first `skip` positions (so that order matters for every pair).
  function void shuffled_classes(int skip, output int cls[$]);
    bit ok;
    do begin
      cls.delete();
      for (int c = 0; c < num_classes; c++) for (int k = 0; k < n_per_class; k++) cls.push_back(c);
      cls.shuffle();
      ok = 1;
      for (int c = 0; c + 1 < num_classes; c++) begin
        int first_lo = -1, last_hi = -1;
        for (int i = skip; i < cls.size(); i++) begin
          if (cls[i] == c && first_lo < 0) first_lo = i;
          if (cls[i] == c + 1) last_hi = i;
        end
        if (first_lo < 0 || last_hi < first_lo) ok = 0;
      end
    end while (!ok);
  endfunction

  // PCP whose class (PCP map) is c; -1 if none.
  function int pcp_of(int c);
    foreach (env.cfg.pcp_map[p]) if (env.cfg.pcp_map[p] == c) return p;
    return -1;
  endfunction

  task part_tx();
    int            cls[$];
    int            exp[$];
    env.wr(R_TXQ_PREEMPT_MAP, 32'h0);
    expect_reg(R_TXQ_PREEMPT_MAP, 0, "TXQ_PREEMPT_MAP");
    env.cfg.tx_en = 0;
    env.wr(R_MAC_CTRL, env.cfg.mac_ctrl_word());
    wait_core(200);
    shuffled_classes(0, cls);
    $display("[%0t] part 1: TX_EN off, host TX classes in the order %s", $realtime, order_string(
             cls));
    foreach (cls[i]) begin
      vg_frame f = make_frame($urandom_range(400, 120), 0, cls[i], pcp_of(cls[i]));
      send(f);
    end
    // every frame written and queued: TXQ_FRAMES of each class
    wait_txq_queued(cls.size(), "part 1", 200);
    for (int c = 0; c < num_classes; c++)
      expect_reg(R_TXQ_FRAMES + 16'(4 * c), n_per_class, $sformatf("TXQ_FRAMES[%0d]", c));
    if (env.tx_sb.matched != 0 || env.mon.frames != 0)
      error($sformatf("part 1: %0d frames on the line while TX_EN was off", env.mon.frames));
    // enable transmission
    rec_line = 1;
    fork
      watch(0);
    join_none
    wait_core(2);
    env.cfg.tx_en = 1;
    env.wr(R_MAC_CTRL, env.cfg.mac_ctrl_word());
    drain();
    rec_line = 0;
    wait_core(2);
    for (int c = num_classes - 1; c >= 0; c--)
      for (int k = 0; k < n_per_class; k++) exp.push_back(c);
    $display("[%0t] part 1: line order %s, expected %s", $realtime, order_string(line_order),
             order_string(exp));
    if (line_order != exp)
      error($sformatf(
            "part 1: classes on the line in the order %s, strict priority expects %s",
            order_string(
                line_order
            ),
            order_string(
                exp
            )
            ));
  endtask

  // Delivery order toward the host. A frame whose first word the read side may have
  // fetched before TREADY was released is exempt: the words of the frames delivered before
  // it add up to fewer than early_words. The read side pops the highest class that is
  // non-empty when it is idle ("RX classifier and buffer" unit page, host side), so while
  // the host stalls, the first frames to arrive are popped and fill the prefetch and
  // host FIFOs before the higher classes have arrived. Every later frame must come in
  // non-increasing class order.
  function void check_host_order(int o[$], int nwords[$]);
    int words = 0;
    int prev = 8;
    int n_early = 0;
    foreach (o[i]) begin
      if (words < early_words) n_early++;
      else begin
        if (o[i] > prev)
          error($sformatf(
                {
                  "part 2: host RX frame %0d of class %0d after a frame of class %0d: order %s,",
                  " strict priority after %0d frames fetched within %0d words before the release"
                },
                i,
                o[i],
                prev,
                order_string(
                    o
                ),
                n_early,
                early_words
                ));
        prev = o[i];
      end
      words += nwords[i];
    end
    $display("[%0t] part 2: %0d frames exempt as fetched before the release; words of the first",
             $realtime, n_early, " frames: %0d %0d %0d", nwords[0], nwords[1], nwords[2]);
  endfunction

  task part_rx();
    int             cls        [$];
    int             exp        [$];
    int             nwords     [$];
    bit      [31:0] ok0;
    bit      [31:0] ok1;
    bit      [31:0] v;
    longint         t0;
    int             exp_bytes  [8];
    int             early_bytes[8];
    int             got_bytes  [8];
    int             k          [8];
    vg_frame        snap       [8] [$];
    env.rd_cnt(C_RX_OK, ok0);
    env.sink.bp_pct = 100;
    wait_core(20);
    // the first two arrivals may be fetched before the release: order must matter after them
    shuffled_classes(2, cls);
    $display("[%0t] part 2: host RX stalled, line classes in the order %s", $realtime,
             order_string(cls));
    foreach (cls[i]) begin
      // at least 200 octets (7 words): 12 words cover at most two frames
      vg_frame f = make_frame($urandom_range(500, 200), 0, 0, pcp_of(cls[i]));
      send(f);
    end
    // everything on the line and counted by the RX MAC
    t0 = ctl.core_cycles;
    forever begin
      env.rd_cnt(C_RX_OK, ok1);
      if (env.src.is_idle() && env.tx_sb.pending_strict() == 0 && ok1 - ok0 == cls.size()) break;
      if (ctl.core_cycles - t0 > 200000) begin
        error($sformatf("part 2: RX_OK counted %0d of %0d frames", ok1 - ok0, cls.size()));
        break;
      end
      wait_core(200);
    end
    wait_core(1000);
    // committed: RX_QBYTES of each class holds its frames, less those already popped (at
    // most the first two to arrive)
    foreach (exp_bytes[c]) begin
      exp_bytes[c]   = 0;
      early_bytes[c] = 0;
    end
    for (int c = 0; c < num_classes; c++) begin
      foreach (env.rx_sb.q[c][i]) exp_bytes[c] += env.rx_sb.q[c][i].len();
      snap[c] = env.rx_sb.q[c];
      if (snap[c].size() != n_per_class)
        error($sformatf(
              "part 2: %0d frames of class %0d expected on host RX, %0d sent",
              snap[c].size(),
              c,
              n_per_class
              ));
    end
    // the first two arrivals: the first frame in its class queue of the first and second
    // class of the arrival order
    begin
      int seen[8];
      foreach (seen[c]) seen[c] = 0;
      for (int i = 0; i < 2; i++) begin
        int c = cls[i];
        if (seen[c] < snap[c].size()) early_bytes[c] += snap[c][seen[c]].len();
        seen[c]++;
      end
    end
    for (int c = 0; c < num_classes; c++) begin
      env.rd(R_RX_QBYTES + 16'(4 * c), v);
      got_bytes[c] = int'(v[19:0]);
      $display("[%0t] part 2: RX_QBYTES[%0d] = %0d, frames of the class %0d octets", $realtime, c,
               got_bytes[c], exp_bytes[c]);
      if (got_bytes[c] > exp_bytes[c] || got_bytes[c] < exp_bytes[c] - early_bytes[c])
        error($sformatf(
              "part 2: RX_QBYTES[%0d] = %0d, expected %0d less at most %0d already popped",
              c,
              got_bytes[c],
              exp_bytes[c],
              early_bytes[c]
              ));
    end
    // release host RX and record the delivery order
    rec_host = 1;
    fork
      watch(1);
    join_none
    wait_core(2);
    env.sink.bp_pct = 0;
    drain();
    rec_host = 0;
    wait_core(2);
    // words of each delivered frame, from the expected frames of its class in order
    foreach (k[c]) k[c] = 0;
    foreach (host_order[i]) begin
      int c = host_order[i];
      int n = (k[c] < snap[c].size()) ? snap[c][k[c]].len() : 0;
      nwords.push_back((n + 31) / 32);
      k[c]++;
    end
    for (int c = num_classes - 1; c >= 0; c--)
      for (int j = 0; j < n_per_class; j++) exp.push_back(c);
    $display("[%0t] part 2: host RX order %s, strict priority %s (up to %0d words exempt)",
             $realtime, order_string(host_order), order_string(exp), early_words);
    if (host_order.size() != cls.size())
      error($sformatf("part 2: %0d frames delivered, %0d sent", host_order.size(), cls.size()));
    check_host_order(host_order, nwords);
  endtask

  virtual task body();
    void'($value$plusargs("prio_early_words=%d", early_words));
    default_cfg();
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    part_tx();
    part_rx();
    check_counters();
  endtask
endclass
