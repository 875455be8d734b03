// MAC control frames and MAC merge mPackets while a received PAUSE holds the data frames
// (far-end mode). IEEE 802.3 Annex 31B.1: the PAUSE operation cannot be used to inhibit
// the transmission of MAC control frames; register map, FC_CMD.SEND: "Send one PAUSE/PFC
// frame now". Configured as `ethtool -A <if> rx on tx on` leaves it: FC_CTRL RX_PAUSE_EN and
// TX_EN, no XOFF threshold (the generator sends only on command), PAUSE mode. Each trial
// (constrained-random vg_fc_ctrl_pause_item, host frames from vg_fc_ctrl_host_item):
//   1. 40 host frames of 60 to 200 octets on random classes;
//   2. txen_off_at core cycles later MAC_CTRL.TX_EN = 0 (the frame on the line finishes,
//      the next waits), pause_lead cycles later the far end sends a PAUSE of 400 quanta
//      (3200 core cycles);
//   3. txen_on_at cycles after that frame's end MAC_CTRL.TX_EN = 1: the waiting data frames
//      stay held for the pause;
//   4. cmd_at cycles later FC_CMD = SEND.
// Reference trials run the same sequence with TX_EN left at 1. Checked per trial, from the
// line monitor and the flow control model:
//   (a) the PAUSE frame the command asks for (the model's frame, octet for octet) starts on
//       the line at most CTRL_BOUND core cycles after the command, and no data frame starts
//       between the command and it;
//   (b) no data frame starts from react_cycles after the far end's PAUSE frame until the
//       model's pause end, and the held frames resume within resume_tol of it;
//   (c) at the end every host frame has arrived intact and in order per class (line
//       scoreboard) and every statistics counter matches the model.
// Sensor-port only, a second phase with the preemptable MAC enabled (MM_CTRL PMAC_EN,
// TX_EN, a far end that answers VERIFY with RESPOND, the low class preemptable): the same
// trials, with VERIFY_EN cleared before the trial and set as the command, so that
// verification restarts inside the pause: (d) its VERIFY mPacket starts at most
// VERIFY_BOUND cycles after the write, no data frame before it; then the far end sends a
// VERIFY and the RESPOND starts at most RESPOND_BOUND cycles after that mPacket's end;
// (b) and (c) as above. Runs as top_gw10_fc_ctrl_pause and top_sp10_fc_ctrl_pause (+far).
class vg_test_fc_ctrl_pause extends vg_test_fc_base;
  localparam bit [15:0] QUANTA = 16'd400;
  localparam int N_FRAMES = 40;
  // Far end /T/ to the class pause at the merge, core cycles, from the unit pages: the far
  // end's encoder and gearbox 3; PCS receive 8 (PCS receive, "Pipeline and latency": 7 to 8
  // from the PMA word); rate adapter 35 (RX rate adapter, "Latency": write 4, crossing 4, at
  // most 24 words queued, the overflow guard's watermark, read side and reconciliation
  // sublayer 3); RX MAC 6 to the eof beat ("Pipeline and latency") and its quanta timers 3
  // to fc_pause_o. PMA cycles are shorter than core cycles at both rates and count as core
  // cycles here.
  localparam int RX_PATH = 56;
  // The pause at the merge to /S/ on the framer's XGMII output (TX MAC merge page, "Pause
  // to line"): at most 80 + 2S core cycles, S = floor((TX_IPG + 15) / 8) gap slots; the
  // test runs at the reset gap of 12 octets (S = 3).
  localparam int TX_REACT = 80 + 2 * ((12 + 15) / 8);
  // /S/ at the XGMII output to the line monitor's /S/: PCS encoder and scrambler 3, TX FIFO
  // and gearbox about 7 (architecture specification, "Latency budget"), 1 for the block
  // that straddles two PMA words.
  localparam int LINE_PATH = 11;
  // FC_CMD.SEND (the cycle the APB write of the command starts) to the PAUSE frame's /S/ at
  // the line monitor. The specification gives no figure; 24 to 28 core cycles are seen
  // while no frame is held at the framer (the reference trials check it). Margin of 8
  // cycles: the command's crossing from the APB clock (up to 1 core cycle of phase), the
  // generator's start behind a request (1), the lane of /S/ (0 or 4: 1), the TX FIFO's
  // pointer synchronization and the gearbox phase (2), the line monitor's block alignment
  // (1), rounded up. A small fraction of one maximum-length frame (190 core cycles at
  // 10 Gb/s) and of the pause: a control frame that waits for a data frame or for the pause
  // fails, and a data frame that starts in front of it fails the second check.
  localparam int CTRL_BOUND = 28 + 8;
  // MM_CTRL.VERIFY_EN written (the write's start) to the VERIFY mPacket's /S/: the path of
  // the command plus the verify state's DISABLED to INIT and INIT to SEND steps and its
  // request (TX MAC merge page, "Verify and respond"), 1 cycle each, and 1 for the
  // configuration register.
  localparam int VERIFY_BOUND = CTRL_BOUND + 4;
  // The far end's VERIFY (end of the mPacket) to the RESPOND's /S/: the receive path to the
  // RX MAC's verify event, then no more than the command's path through merge, framer and
  // PCS.
  localparam int RESPOND_BOUND = RX_PATH + CTRL_BOUND;
  localparam bit [15:0] R_MM_CTRL = 16'h0400;
  localparam bit [15:0] R_MM_VERIFY_TIME = 16'h0404;
  localparam bit [15:0] R_MM_STATUS = 16'h0408;
  localparam bit [15:0] R_MM_MS_CYCLES = 16'h0424;
  localparam bit [31:0] MM_PMAC_TX = 32'h3;  // PMAC_EN[0], TX_EN[1]
  localparam bit [31:0] MM_VERIFY_EN = 32'h4;  // VERIFY_EN[2]
  int react_cycles = RX_PATH + TX_REACT + LINE_PATH;
  int n_ref = 2;  // reference trials (TX_EN stays 1), then n_trials with the toggle
  int n_trials = 8;
  bit mm_phase = 0;  // the MAC merge phase (sensor-port)
  int n_mm_ref = 1;
  int n_mm_trials = 4;
  int ms_cycles = 3000;
  vg_fc_ctrl_host_item hit;
  longint lat_min[2] = '{1 << 30, 1 << 30};  // [toggled]
  longint lat_max[2] = '{-1, -1};

  function new(string n);
    super.new(n);
    hit = new();
  endfunction

  task wait_until(longint t);
    while (ctl.core_cycles < t) wait_core(1);
  endtask

  task set_tx_en(bit en);
    env.cfg.tx_en = en;
    env.wr(R_MAC_CTRL, env.cfg.mac_ctrl_word());
  endtask

  // The last cycle of the PAUSE of every class, from the flow control model.
  function longint pause_end();
    longint e = 0;
    for (int c = 0; c < num_classes; c++)
    if (env.model.fc.class_pause_end(c) > e) e = env.model.fc.class_pause_end(c);
    return e;
  endfunction

  // A data frame: a host frame, which carries its class in octet 14.
  static function bit is_data(const ref byte unsigned d[$]);
    return d.size() >= 15 && (d[14] & 8'hF8) == 8'hC0 && !vg_fc_model::is_ctrl(d);
  endfunction

  // /S/ cycles of the data frames that started on the TX line within [t0, t1] (the first
  // mPacket of a frame in MAC merge mode).
  function void data_starts(longint t0, longint t1, ref longint s[$]);
    s.delete();
    if (!env.mm_mode) begin
      foreach (env.line_log[i])
      if (env.line_log[i].s_cycle >= t0 && env.line_log[i].s_cycle <= t1 &&
          is_data(env.line_log[i].data))
        s.push_back(env.line_log[i].s_cycle);
    end else begin
      foreach (env.mm_line_log[i]) begin
        vg_mpacket m = env.mm_line_log[i];
        if (m.s_cycle < t0 || m.s_cycle > t1) continue;
        if (m.kind == vg_mpacket::MP_START ||
            (m.kind == vg_mpacket::MP_EXPRESS && is_data(m.mdata)))
          s.push_back(m.s_cycle);
      end
    end
  endfunction

  // The 40 host frames of a trial.
  task burst();
    hit.n_classes = num_classes;
    for (int i = 0; i < N_FRAMES; i++) begin
      if (!hit.randomize()) error("vg_fc_ctrl_host_item randomize failed");
      send(host_frame(int'(hit.cls), int'(hit.len)));
    end
  endtask

  // Steps 1 to 3 of a trial: the burst, TX_EN low (toggle), the PAUSE, TX_EN high again.
  task pause_steps(vg_fc_ctrl_pause_item it, bit toggle, output longint t_end,
                   output longint rel);
    longint t0 = ctl.core_cycles;
    burst();
    wait_until(t0 + it.txen_off_at);
    if (toggle) set_tx_en(0);
    wait_core(int'(it.pause_lead));
    far_send_wait(pause_frame(QUANTA), t_end);
    rel = pause_end();
    wait_until(t_end + it.txen_on_at);
    if (toggle) set_tx_en(1);
    wait_core(int'(it.cmd_at));
  endtask

  // (b) and the resume; then waits until every frame of the burst has left.
  task check_held(string what, longint t_end, longint rel, bit waiting);
    longint s[$];
    wait_until(rel + resume_tol + 300);
    data_starts(t_end + react_cycles, rel - 1, s);
    if (s.size() != 0)
      error($sformatf(
            {"%s: %0d data frames started while paused, the first %0d core cycles after the ",
             "PAUSE frame's end (reaction bound %0d, pause until %0d)"},
            what,
            s.size(),
            s[0] - t_end,
            react_cycles,
            rel - t_end
            ));
    data_starts(rel, rel + resume_tol, s);
    if (waiting && s.size() == 0)
      error($sformatf("%s: no data frame started within %0d cycles of the pause end", what,
                      resume_tol));
    begin
      longint t0 = ctl.core_cycles;
      while (env.tx_sb.pending_strict() != 0 && ctl.core_cycles - t0 < 40000) wait_core(64);
      if (env.tx_sb.pending_strict() != 0)
        error($sformatf("%s: %0d host frames not on the line 40000 cycles after the pause",
                        what, env.tx_sb.pending_strict()));
    end
  endtask

  function void note_lat(bit toggle, longint lat);
    if (lat < lat_min[toggle]) lat_min[toggle] = lat;
    if (lat > lat_max[toggle]) lat_max[toggle] = lat;
  endfunction

  // One trial of the first phase: FC_CMD.SEND inside the pause.
  task trial(vg_fc_ctrl_pause_item it, int n, bit toggle);
    longint t_end, rel, t_cmd0, t_cmd, t_s;
    longint s[$];
    int k = env.fc_tx_q.size();
    bit waiting;
    string what = $sformatf(
        "trial %0d (%s, TX_EN 0 at +%0d, PAUSE %0d later, TX_EN 1 at +%0d, FC_CMD +%0d)",
        n,
        toggle ? "TX_EN toggled" : "reference",
        it.txen_off_at,
        it.pause_lead,
        it.txen_on_at,
        it.cmd_at
    );
    pause_steps(it, toggle, t_end, rel);
    waiting = env.tx_sb.pending_strict() != 0;
    t_cmd0  = ctl.core_cycles;
    env.wr(SPEC_FC_CMD, 32'h1);
    t_cmd = ctl.core_cycles;
    while (env.fc_tx_q.size() <= k && ctl.core_cycles < rel + 1000) wait_core(1);
    if (env.fc_tx_q.size() <= k) begin
      error($sformatf("%s: no PAUSE frame on the line after FC_CMD.SEND", what));
    end else begin
      vg_frame l = env.fc_tx_q[k];
      string   why = env.model.fc.check_tx(l.data);
      t_s = l.s_cycle;
      note_lat(toggle, t_s - t_cmd0);
      $display("%s", $sformatf(
               {"[%0t] %s: PAUSE frame /S/ %0d core cycles after FC_CMD.SEND (%0d after the ",
                "write completed), %0d after the far end's PAUSE, pause until +%0d"},
               $realtime, what, t_s - t_cmd0, t_s - t_cmd, t_s - t_end, rel - t_end));
      if (why != "") error({what, ": the commanded PAUSE frame: ", why});
      if (t_s - t_cmd0 > CTRL_BOUND)
        error($sformatf(
              {"%s: the commanded PAUSE frame started %0d core cycles after FC_CMD.SEND (at ",
               "most %0d), %0d after the far end's PAUSE frame whose pause lasts %0d"},
              what,
              t_s - t_cmd0,
              CTRL_BOUND,
              t_s - t_end,
              rel - t_end
              ));
      data_starts(t_cmd0, t_s, s);
      if (s.size() != 0)
        error($sformatf("%s: %0d data frames started between FC_CMD.SEND and its PAUSE frame",
                        what, s.size()));
    end
    check_held(what, t_end, rel, waiting);
  endtask

  // ---- MAC merge phase (sensor-port) ----
  task wait_verify_status(int st, int timeout, string what);
    bit [31:0] v;
    longint t0 = ctl.core_cycles;
    do begin
      env.rd(R_MM_STATUS, v);
      if (v[2:0] == 3'(st)) return;
      wait_core(32);
    end while (ctl.core_cycles - t0 < timeout);
    error($sformatf("%s: MM_STATUS.VERIFY_STATUS %0d, expected %0d", what, v[2:0], st));
  endtask

  // Preemptable MAC on, the low class preemptable, verification against a responding far
  // end; the line monitor decodes mPackets from here on.
  task mm_enable();
    env.mm_models_cfg(.add_frag(0), .tx_en(1), .verify_en(1), .verify_time_ms(2), .pmac_en(1));
    env.far_responder = 1;
    env.mm_start();
    env.wr(R_TXQ_PREEMPT_MAP, 32'h1);
    env.wr(R_MM_MS_CYCLES, 32'(ms_cycles) | (32'h1 << F_MM_MS_CYCLES_OVR));
    env.wr(R_MM_VERIFY_TIME, 32'd2);
    env.wr(R_MM_CTRL, MM_PMAC_TX | MM_VERIFY_EN);
    wait_verify_status(vg_mm_model::VS_SUCCEEDED, 8 * ms_cycles, "MAC merge set-up");
  endtask

  // One trial of the MAC merge phase: verification restarted inside the pause, then a
  // VERIFY from the far end.
  task mm_trial(vg_fc_ctrl_pause_item it, int n, bit toggle);
    longint t_end, rel, t_cmd0, t_cmd, t_s, t_far;
    longint s[$];
    int kv, kr;
    bit waiting;
    string what = $sformatf(
        {"MAC merge trial %0d (%s, TX_EN 0 at +%0d, PAUSE %0d later, TX_EN 1 at +%0d, ",
         "VERIFY_EN +%0d)"},
        n,
        toggle ? "TX_EN toggled" : "reference",
        it.txen_off_at,
        it.pause_lead,
        it.txen_on_at,
        it.cmd_at
    );
    env.wr(R_MM_CTRL, MM_PMAC_TX);
    wait_verify_status(vg_mm_model::VS_DISABLED, 2000, what);
    pause_steps(it, toggle, t_end, rel);
    waiting = env.tx_sb.pending_strict() != 0;
    kv      = env.mm_verify_cyc.size();
    t_cmd0  = ctl.core_cycles;
    env.wr(R_MM_CTRL, MM_PMAC_TX | MM_VERIFY_EN);
    t_cmd = ctl.core_cycles;
    while (env.mm_verify_cyc.size() <= kv && ctl.core_cycles < rel + 1000) wait_core(1);
    if (env.mm_verify_cyc.size() <= kv) begin
      error($sformatf("%s: no VERIFY mPacket after verification restarted", what));
    end else begin
      t_s = env.mm_verify_cyc[kv];
      $display("%s", $sformatf(
               {"[%0t] %s: VERIFY /S/ %0d core cycles after MM_CTRL.VERIFY_EN (%0d after the ",
                "write completed), %0d after the far end's PAUSE, pause until +%0d"},
               $realtime, what, t_s - t_cmd0, t_s - t_cmd, t_s - t_end, rel - t_end));
      if (t_s - t_cmd0 > VERIFY_BOUND)
        error($sformatf(
              {"%s: the VERIFY mPacket started %0d core cycles after verification restarted ",
               "(at most %0d), %0d after the far end's PAUSE frame whose pause lasts %0d"},
              what,
              t_s - t_cmd0,
              VERIFY_BOUND,
              t_s - t_end,
              rel - t_end
              ));
      data_starts(t_cmd0, t_s, s);
      if (s.size() != 0)
        error($sformatf("%s: %0d data frames started between the restart and its VERIFY", what,
                        s.size()));
    end
    wait_verify_status(vg_mm_model::VS_SUCCEEDED, 2000, what);
    // a VERIFY from the far end, still inside the pause: the RESPOND goes
    if (ctl.core_cycles + 400 < rel) begin
      int unsigned n0 = env.far.mp_sent;
      kr = env.mm_respond_cyc.size();
      env.send_far_mp(env.mm_tx.verify_mpacket(0));
      while (env.far.mp_sent == n0) wait_core(1);
      wait_core((vg_mm_model::VERIFY_MDATA + 4 + 16) / 8);  // its octets leave, 8 a cycle
      t_far = ctl.core_cycles;
      while (env.mm_respond_cyc.size() <= kr && ctl.core_cycles < rel + 1000) wait_core(1);
      if (env.mm_respond_cyc.size() <= kr) begin
        error($sformatf("%s: no RESPOND to the far end's VERIFY", what));
      end else begin
        t_s = env.mm_respond_cyc[kr];
        $display("[%0t] %s: RESPOND /S/ %0d core cycles after the far end's VERIFY", $realtime,
                 what, t_s - t_far);
        if (t_s - t_far > RESPOND_BOUND)
          error($sformatf(
                {"%s: the RESPOND started %0d core cycles after the far end's VERIFY ended ",
                 "(at most %0d)"},
                what,
                t_s - t_far,
                RESPOND_BOUND
                ));
      end
    end else
      error($sformatf("%s: the VERIFY came too late to send the far end's VERIFY inside the pause",
                      what));
    check_held(what, t_end, rel, waiting);
  endtask

  virtual task body();
    vg_fc_ctrl_pause_item it = new();
    env.cfg.fc_rx_pause_en = 1;
    env.cfg.fc_tx_en       = 1;
    env.cfg.fc_tx_pfc      = 0;
    env.fc_tx_watch        = 1;
    fc_start();
    wait_core(500);
    for (int i = 0; i < n_ref + n_trials; i++) begin
      if (!it.randomize()) error("vg_fc_ctrl_pause_item randomize failed");
      trial(it, i, i >= n_ref);
      wait_core(200);
    end
    $display("%s", $sformatf(
             {"[%0t] %s: FC_CMD.SEND to /S/: reference %0d..%0d, TX_EN toggled %0d..%0d ",
              "core cycles (bound %0d)"},
             $realtime, name, lat_min[0], lat_max[0], lat_min[1], lat_max[1], CTRL_BOUND));
    drain();
    check_stats();
    if (mm_phase) begin
      mm_enable();
      for (int i = 0; i < n_mm_ref + n_mm_trials; i++) begin
        if (!it.randomize()) error("vg_fc_ctrl_pause_item randomize failed");
        mm_trial(it, i, i >= n_mm_ref);
        wait_core(200);
      end
      drain();
      if (env.mm_respond_cyc.size() != env.mm_rx.n_verify_rx)
        error($sformatf("%0d RESPOND mPackets on the TX line for %0d VERIFY received",
                        env.mm_respond_cyc.size(), env.mm_rx.n_verify_rx));
    end
  endtask
endclass
