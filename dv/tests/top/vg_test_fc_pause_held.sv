// A PAUSE or PFC pause received while a popped data frame waits (far-end mode,
// FC_CTRL.RX_PAUSE_EN, RX_PFC_EN on every priority; architecture, "Pause at every transmit
// wait point": a frame popped before the pause took effect and held afterwards must not
// start inside the pause; IEEE 802.3 Annex 31B, IEEE 802.1Q Clause 36). Host TX keeps
// every class busy, so frames of every class leave back to back; trials from
// constrained-random vg_pause_held_item items:
//   (a) the far end sends a PAUSE of 400 quanta; 0 to 60 core cycles after its end the
//       power controller requests a quiesce with PWR_CTRL.QSC_DRAIN 0 and PWR_QSC_LIMIT
//       1500 (a frame held at the queue engine: denied at the limit, or accepted); the
//       request falls as soon as it is answered;
//   (b) MAC_CTRL.TX_EN = 0 while frames flow (the next one waits), then the PAUSE, then
//       TX_EN = 1 600 core cycles after the PAUSE frame's end;
//   (c) as (b) with a PFC frame naming one random priority with 400 quanta: the class of
//       that priority is paused, the others keep their frames.
// Checked per trial: no data frame of a paused class starts on the line from act_tol core
// cycles after the frame's end at the far end (the reaction time of vg_test_fc_base) until
// the pause ends (the flow control model's pause_until from the frame's end: 400 x 8
// core cycles), and the class served first resumes within resume_tol. At the end every host
// frame arrives intact and in order and every statistics counter matches the model. Runs
// as top_gw10_fc_pause_held and top_sp10_fc_pause_held (+far).
class vg_pause_held_item;
  rand int unsigned qsc_offset;  // core cycles from the PAUSE frame's end to the request
  rand int unsigned txen_lead;  // core cycles from TX_EN = 0 to the PAUSE frame
  rand int unsigned len;  // host frame length of the trial (octets without the FCS)
  rand int unsigned prio;  // the priority a PFC frame names
  constraint c_qsc {qsc_offset inside {[0 : 60]};}
  constraint c_txen {txen_lead inside {[20 : 300]};}
  constraint c_len {len dist {[60 : 200] :/ 1, [201 : 1000] :/ 1, [1001 : 1514] :/ 1};}
  constraint c_prio {prio < 8;}
endclass

class vg_test_fc_pause_held extends vg_test_pwr_base;
  localparam bit [15:0] QUANTA = 16'd400;
  int n_qsc = 8;
  int n_txen = 5;
  int n_pfc = 6;
  int n_accept = 0;
  int n_deny = 0;

  function new(string n);
    super.new(n);
  endfunction

  // Pause end of class c in the model (c < 0: the last of every class).
  function longint pause_end(int c);
    longint e = 0;
    for (int k = 0; k < num_classes; k++)
    if ((c < 0 || k == c) && env.model.fc.class_pause_end(k) > e) e = env.model.fc.class_pause_end(k);
    return e;
  endfunction

  // No frame of class c (c < 0: any) starts between the reaction time after t_end and the
  // model's pause end; with resume set, class c starts again within resume_tol of it.
  task check_pause(int c, longint t_end, bit resume, string what);
    longint rel = pause_end(c);
    longint r;
    while (ctl.core_cycles < rel + resume_tol + 300) wait_core(16);
    foreach (env.line_log[i]) begin
      vg_frame l = env.line_log[i];
      int      k = line_class(l);
      if (l.s_cycle < t_end + act_tol || l.s_cycle >= rel) continue;
      if (c >= 0 && k != c) continue;
      error($sformatf(
            "%s: a data frame of class %0d started %0d core cycles after the pause frame's end, %0d before the pause ends (reaction time %0d)",
            what,
            k,
            l.s_cycle - t_end,
            rel - l.s_cycle,
            act_tol
            ));
      break;
    end
    r = first_start(c, t_end + act_tol);
    if (resume && (r < 0 || r > rel + resume_tol))
      error($sformatf("%s: class %0d did not resume within %0d cycles of the pause end", what, c,
                      resume_tol));
    $display("[%0t] %s: pause %0d..%0d, first start after the reaction time at %0d", $realtime,
             what, t_end, rel, r);
  endtask

  task set_tx_en(bit en);
    env.cfg.tx_en = en;
    env.wr(R_MAC_CTRL, env.cfg.mac_ctrl_word());
  endtask

  // (a) a quiesce request racing with the PAUSE
  task trial_qsc(vg_pause_held_item it, int n);
    longint t_end, cyc;
    int res, reason;
    string what = $sformatf("(a) quiesce %0d cycles after a PAUSE %0d", it.qsc_offset, QUANTA);
    far_send_wait(pause_frame(QUANTA), t_end);
    wait_core(int'(it.qsc_offset));
    quiesce(res, cyc);
    deny_reason(reason);
    if (res == 1) n_accept++;
    else n_deny++;
    $display("[%0t] trial %0d %s: answer %0d after %0d cycles, reason %0d", $realtime, n, what,
             res, cyc, reason);
    release_quiesce();
    check_pause(-1, t_end, 1, what);
  endtask

  // (b), (c) TX_EN low, the pause, TX_EN high 600 cycles after the pause frame's end
  task trial_txen(vg_pause_held_item it, int n, bit pfc);
    longint t_end;
    int c = -1;
    string what;
    vg_frame f;
    if (pfc) begin
      bit [15:0] t[8];
      foreach (t[i]) t[i] = 0;
      t[it.prio] = QUANTA;
      c = int'(env.cfg.fc_prio_class[it.prio]);
      f = pfc_frame(8'(1 << it.prio), t);
      what = $sformatf("(c) TX_EN low, PFC priority %0d (class %0d), TX_EN high 600 cycles in",
                       it.prio, c);
    end else begin
      f = pause_frame(QUANTA);
      what = $sformatf("(b) TX_EN low %0d cycles before a PAUSE, TX_EN high 600 cycles in",
                       it.txen_lead);
    end
    set_tx_en(0);
    wait_core(int'(it.txen_lead));
    far_send_wait(f, t_end);
    while (ctl.core_cycles < t_end + 600) wait_core(1);
    set_tx_en(1);
    $display("[%0t] trial %0d %s", $realtime, n, what);
    // the class served first after a PFC pause is the highest one with frames
    check_pause(c, t_end, !pfc || c == num_classes - 1, what);
  endtask

  virtual task body();
    vg_pause_held_item it = new();
    env.cfg.fc_rx_pause_en = 1;
    env.cfg.fc_rx_pfc_en   = 8'hFF;
    pwr_start(1);
    pwr_ctrl(0, 1, 0);
    env.wr(SPEC_PWR_QSC_LIMIT, 1500);
    busy_classes = 8'((1 << num_classes) - 1);
    keep_busy();
    wait_core(2000);
    for (int i = 0; i < n_qsc + n_txen + n_pfc; i++) begin
      if (!it.randomize()) error("vg_pause_held_item randomize failed");
      host_len = int'(it.len);
      // frames of the new length on the line before the trial
      wait_core(600);
      if (i < n_qsc) trial_qsc(it, i);
      else trial_txen(it, i, i >= n_qsc + n_txen);
    end
    $display("[%0t] %s: %0d quiesce requests accepted, %0d denied", $realtime, name, n_accept,
             n_deny);
    pwr_finish();
  endtask
endclass
