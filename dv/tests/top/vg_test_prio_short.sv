// Strict priority after short frames (architecture and selector page: each pop takes "the
// highest eligible one of that cycle"). SerDes loopback, every class express. Each round:
// MAC_CTRL.TX_EN = 0, frames written on the host port, TXQ_FRAMES polled until every
// frame shows queued, then TX_EN = 1; the classes of the frames in the order the line
// scoreboard matches them on the line must be the strict-priority order of the queued
// frames (strict_order: every frame of the higher class, in host order, then those of the
// lower class), the frame contents and the per-class order the scoreboards' own checks.
//   round 0: three 60-octet frames of the highest class (7; sensor-port 1), then one of
//            class 0 (vg_test_prio_short_item with the length fixed at 60);
//   rounds 1..n_rand: 20 frames of 1..64 octets on each of two classes (hi above lo, drawn
//            per round; the sensor-port's 1 and 0), in a shuffled host order.
// Then the counters against the reference model.
// Runs as top_gw10_prio_short, top_gw25_prio_short (+rate25g), top_sp10_prio_short.
class vg_test_prio_short extends vg_test_base;
  int n_rand = 3;
  int n_per_class = 20;
  int mon_frames0 = 0;  // line monitor frames before the round

  function new(string n);
    super.new(n);
  endfunction

  // The strict-priority order of frames all queued before transmission starts: by class,
  // highest first, in host order within a class.
  static function void strict_order(int host_cls[$], output int line_cls[$]);
    line_cls.delete();
    for (int c = 7; c >= 0; c--) foreach (host_cls[i]) if (host_cls[i] == c) line_cls.push_back(c);
  endfunction

  function string order_string(int o[$]);
    string s = "";
    foreach (o[i]) s = {s, $sformatf("%0d", o[i])};
    return s;
  endfunction

  // A host frame of n octets (1..64) of class c: a frame to a station address of the
  // table from 14 octets on, random octets below that, drawn again while the padded frame
  // would equal one sent before in the round (the line scoreboard tells the classes apart
  // by the octets alone).
  bit seen[string];

  function vg_frame short_frame(int n, int c);
    vg_frame f = make_frame((n < 14) ? 14 : n, 0, c, -1);
    string   key;
    f.tsreq = 0;
    if (n >= 14) return f;
    do begin
      f.data.delete();
      for (int i = 0; i < n; i++) f.data.push_back(8'($urandom));
      key = "";
      foreach (f.data[i]) key = {key, $sformatf("%02h", f.data[i])};
      // the pad is zeros: a trailing zero octet makes the same line frame as one octet less
      while (key.len() > 2 && key.substr(key.len() - 2, key.len() - 1) == "00")
        key = key.substr(0, key.len() - 3);
    end while (seen.exists(key));
    seen[key] = 1;
    return f;
  endfunction

  task set_tx_en(bit en);
    env.cfg.tx_en = en;
    env.wr(R_MAC_CTRL, env.cfg.mac_ctrl_word());
  endtask

  // One round: the frames of host_cls queued with TX_EN low, then sent.
  task round(string what, int host_cls[$], int lens[$]);
    int exp[$];
    int got[$];
    int m0;
    set_tx_en(0);
    seen.delete();
    wait_core(100);
    foreach (host_cls[i]) send(short_frame(lens[i], host_cls[i]));
    wait_txq_queued(host_cls.size(), what, 100);
    if (env.mon.frames != mon_frames0)
      error($sformatf("%s: %0d frames on the line while TX_EN was 0", what,
                      env.mon.frames - mon_frames0));
    m0 = env.tx_sb.matched_cls.size();
    set_tx_en(1);
    drain();
    for (int i = m0; i < env.tx_sb.matched_cls.size(); i++) got.push_back(env.tx_sb.matched_cls[i]);
    mon_frames0 = env.mon.frames;
    strict_order(host_cls, exp);
    $display("[%0t] %s: host order %s, line order %s, strict priority %s", $realtime, what,
             order_string(host_cls), order_string(got), order_string(exp));
    if (got != exp) begin
      int hi = exp[0], last_hi = -1, n_before = 0;
      foreach (got[i]) if (got[i] == hi) last_hi = i;
      for (int i = 0; i < last_hi; i++) if (got[i] != hi) n_before++;
      error($sformatf({"%s: classes on the line in the order %s, strict priority %s (%0d ",
                       "frames of a lower class before the last class-%0d frame)"}, what,
                      order_string(got), order_string(exp), n_before, hi));
    end
  endtask

  virtual task body();
    vg_test_prio_short_item it = new();
    int cls[$];
    int lens[$];
    default_cfg();
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    env.wr(R_TXQ_PREEMPT_MAP, 32'h0);
    env.tx_sb.keep_matched = 1;
    mon_frames0 = env.mon.frames;
    it.num_classes = num_classes;
    // round 0: 3 x 60 octets of the highest class, then one of class 0
    it.len_min = 60;
    it.len_max = 60;
    it.hi_fix  = num_classes - 1;
    it.lo_fix  = 0;
    for (int i = 0; i < 4; i++) begin
      if (!it.randomize()) error("randomize failed");
      cls.push_back((i < 3) ? int'(it.hi) : int'(it.lo));
      lens.push_back(it.len);
    end
    round("round 0", cls, lens);
    // random rounds: 20 frames of 1..64 octets on each of two classes
    it.len_min = 1;
    it.len_max = 64;
    if (num_classes > 2) begin
      it.hi_fix = -1;
      it.lo_fix = -1;
    end
    for (int r = 1; r <= n_rand; r++) begin
      int hi, lo;
      int order[$];
      if (!it.randomize()) error("randomize failed");
      hi = it.hi;
      lo = it.lo;
      it.hi_fix = hi;
      it.lo_fix = lo;
      cls.delete();
      lens.delete();
      for (int i = 0; i < 2 * n_per_class; i++) order.push_back((i < n_per_class) ? hi : lo);
      order.shuffle();
      foreach (order[i]) begin
        if (!it.randomize()) error("randomize failed");
        cls.push_back(order[i]);
        lens.push_back(it.len);
      end
      round($sformatf("round %0d (classes %0d and %0d)", r, hi, lo), cls, lens);
      if (num_classes > 2) begin
        it.hi_fix = -1;
        it.lo_fix = -1;
      end
    end
    check_counters();
  endtask
endclass
