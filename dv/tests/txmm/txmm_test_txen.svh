// txmm_test_txen: MAC_CTRL.TX_EN at the merge (cfg_tx_en_i, level), toggled under traffic
// from every source: express frames, preemptable frames with preemption active (cut by
// express and MAC control frames), MAC control frames of software requests, VERIFY
// mPackets (verification with a responding stub, restarted inside a TX_EN-low window) and
// RESPOND mPackets (rx_verify_i pulses). The rule, from the merge's interface: the merge
// takes the first beat of a frame or mPacket from any source in cycle t only if
// cfg_tx_en_i was high in cycle t - lat (lat 1, or 2 with +TXEN_LAT=2); the beats after a
// first beat and the CONT of a preempted frame are not held, so a frame or mPacket that
// started finishes; with cfg_tx_en_i high again the sources go on under the merge's other
// rules (every frame leaves, in order, checked by txmm_checker). Checked from the inputs'
// handshakes (express and preemptable first beats: the cycle each moved) and, while the
// sink is always ready, from the output (a VERIFY, RESPOND or MAC control frame's first
// beat moves on mac_* one cycle after the merge took it). At the end of every low window
// of 500 cycles or more no frame is open at either input and no mPacket on the output.
// A VERIFY requested while the enable is low waits for it and then, by the grant order
// (MAC control, express, VERIFY/RESPOND, preemptable), for the express frames that wait:
// the restarts stop the express source when the enable rises and expect the VERIFY within
// VERIFY_DUE cycles of the express input running empty.
// Toggle patterns: short (1 to 12 cycles high, 1 to 6 low), long windows (520 to 720 low,
// 50 to 300 high), under an always-ready, a random and a framer-like sink.
class txmm_test_txen extends txmm_test_fc;
  int lat = 1;
  bit en_hist[longint];  // cfg_tx_en_i in each cycle (index: vif.cyc of the cycle)
  int toggle_mode = 0;  // 0 high, 1 short toggles, 2 long windows, 3 set by the stimulus
  longint low_from = -1;  // first cycle of the current low window
  int n_long = 0;  // low windows of 500 cycles or more
  int n_verify_rx = 0;
  int n_waited = 0;  // first beats that had waited for TX_EN (taken after it rose)
  int n_edge = 0;  // first beats taken in the first cycle the rule allows after a rise
  int n_out_checked = 0;  // VERIFY, RESPOND and MAC control first beats checked exactly
  // cycles in which the sink was always ready (mode 0), as [from, to] pairs
  longint exact_from[$];
  longint exact_to[$];
  bit stop = 0;
  bit p_traffic = 0;
  bit e_traffic = 1;  // the express source takes new frames
  // A VERIFY that may go waits at most for the mPacket on the output, a MAC control frame
  // and the RESPONDs queued (RESPOND goes before VERIFY; control() keeps at most two
  // outstanding): 4 mPackets of 8 beats and the grant's cycles between them.
  localparam int VERIFY_DUE = 100;
  localparam int DRAIN_MAX = 1500;  // the express backlog: 5 frames of up to 300 octets
  longint max_verify_wait = 0;  // cycles from the express input running empty
  int n_restart_vfy = 0;  // restarts whose VERIFY went

  function new(string name, virtual txmm_if vif);
    super.new(name, vif);
    if (!$value$plusargs("TXEN_LAT=%d", lat)) lat = 1;
  endfunction

  function bit en_at(longint t);
    return en_hist.exists(t) ? en_hist[t] : 1'b1;
  endfunction

  // The end of a low window of 500 cycles or more: everything that had started is done.
  function void window_end(longint from);
    if (vif.cyc - from < 500) return;
    n_long++;
    if (e.cur != null && e.cur.sof_cyc >= 0)
      error($sformatf("%s not finished %0d cycles into a TX_EN-low window", e.cur.describe(),
                      vif.cyc - from));
    if (p.cur != null && p.cur.sof_cyc >= 0)
      error($sformatf("%s not finished %0d cycles into a TX_EN-low window", p.cur.describe(),
                      vif.cyc - from));
    if (sink.cur != null)
      error($sformatf("output mPacket %s not finished %0d cycles into a TX_EN-low window",
                      sink.cur.describe(), vif.cyc - from));
  endfunction

  // cfg_tx_en_i: changed at the falling edge, recorded once every driver of the edge has
  // run (the value of the cycle that the next rising edge samples).
  task toggler();
    int left = 0;
    forever begin
      @(negedge vif.clk);
      if (toggle_mode == 0) vif.cfg_tx_en = 1'b1;
      else if (toggle_mode != 3) begin
        if (left > 0) left--;
        else begin
          vif.cfg_tx_en = !vif.cfg_tx_en;
          if (toggle_mode == 1) left = vif.cfg_tx_en ? $urandom % 12 : $urandom % 6;
          else left = vif.cfg_tx_en ? 50 + $urandom % 251 : 520 + $urandom % 201;
        end
      end
      #(0.1ns);
      if (!vif.cfg_tx_en && low_from < 0) low_from = vif.cyc;
      if (vif.cfg_tx_en && low_from >= 0) begin
        window_end(low_from);
        low_from = -1;
      end
      en_hist[vif.cyc] = vif.cfg_tx_en;
    end
  endtask

  task set_sink_mode(int m);
    if (sink.mode == 0 && exact_from.size() > exact_to.size()) exact_to.push_back(vif.cyc);
    sink.mode = m;
    if (m == 0) exact_from.push_back(vif.cyc + 2);
  endtask

  function bit exact_at(longint t);
    foreach (exact_from[i])
    if (t >= exact_from[i] && (i >= exact_to.size() || t <= exact_to[i])) return 1;
    return 0;
  endfunction

  // A first beat taken in cycle t.
  function void check_take(longint t, string what);
    if (!en_at(t - lat))
      error($sformatf("%s: first beat taken in cycle %0d, cfg_tx_en_i low in cycle %0d", what, t,
                      t - lat));
    else if (!en_at(t - lat - 1)) n_edge++;
    for (longint k = t - 1; k >= t - 4; k--)
    if (!en_at(k)) begin
      n_waited++;
      break;
    end
  endfunction

  task traffic();
    while (!stop) begin
      if (e_traffic && e.q.size() + p.q.size() < 4) begin
        if (!p_traffic || $urandom % 3 == 0) send_e(1 + ($urandom % 300));
        else send_p(121 + ($urandom % 1400));
      end
      cycles(1 + $urandom % 30);
    end
  endtask

  // Software requests (MAC control frames) and VERIFY mPackets from the far end (RESPOND),
  // at most one request and two verifies outstanding.
  task control();
    while (!stop) begin
      cycles(40 + $urandom % 300);
      if (stop) break;
      if (chk.fq.size() == 0 && !vif.fc_pending && $urandom % 2 == 0) begin
        bit [ 7:0] vec = 8'($urandom) | 8'h01;
        bit [15:0] t   [8];
        foreach (t[i]) t[i] = 0;
        if (pfc) begin
          for (int i = 0; i < 8; i++) if (vec[i]) t[i] = quanta[i];
        end else t[0] = quanta[0];
        expect_frame(pfc, vec, t);
        vif.fc_sw_vector = vec;
        vif.fc_sw_req    = 1'b1;
        cycles(1);
        vif.fc_sw_req = 1'b0;
      end else if (n_verify_rx - chk.responds.size() < 2) begin
        vif.rx_verify = 1'b1;
        cycles(1);
        vif.rx_verify = 1'b0;
        n_verify_rx++;
      end
    end
  endtask

  task wait_status(int st, int timeout, string what);
    longint t0 = vif.cyc;
    while (vif.sts_verify !== 3'(st) && vif.cyc - t0 < timeout) cycles(1);
    if (vif.sts_verify !== 3'(st))
      error($sformatf("%s: sts_verify_o %0d, expected %0d", what, vif.sts_verify, st));
  endtask

  // Verification restarted inside a low window: its VERIFY waits for TX_EN.
  task restart_in_window(int n);
    int nv;
    longint t_rise;
    longint t_empty;
    p_traffic = 0;
    while (!p.idle() || chk.open) cycles(1);
    toggle_mode   = 3;
    vif.cfg_tx_en = 1'b1;
    vif.verify_en = 1'b0;
    wait_status(vg_mm_model::VS_DISABLED, 100, "verification off");
    vif.cfg_tx_en = 1'b0;
    cycles(lat + 2 + $urandom % 40);
    nv            = chk.verifies.size();
    vif.verify_en = 1'b1;
    // the VERIFY is requested (status verifying) while TX_EN is low, and waits
    wait_status(vg_mm_model::VS_VERIFYING, 2000, $sformatf("restart %0d", n));
    cycles(100 + $urandom % 200);
    if (chk.verifies.size() != nv)
      error($sformatf("restart %0d: VERIFY mPacket on the output while TX_EN was low", n));
    $display("%s: restart %0d, TX_EN low from cycle %0d to %0d, verifying from the window", name,
             n, low_from, vif.cyc);
    // With the enable high the grant goes to a waiting express frame before the VERIFY,
    // at every mPacket end and between mPackets (TX MAC merge page, "Arbiter"): the
    // express source, saturated here and with the backlog of the low window, would keep a
    // frame waiting without end. It takes no new frame from the rise; once its backlog has
    // left, nothing may keep the VERIFY waiting longer than VERIFY_DUE cycles.
    e_traffic     = 0;
    vif.cfg_tx_en = 1'b1;
    t_rise        = vif.cyc;
    while (!e.idle() && vif.cyc - t_rise < DRAIN_MAX) cycles(1);
    if (!e.idle())
      error($sformatf("restart %0d: express backlog not sent %0d cycles after TX_EN rose", n,
                      DRAIN_MAX));
    t_empty = vif.cyc;
    while (chk.verifies.size() == nv && vif.cyc - t_empty < VERIFY_DUE + 8) cycles(1);
    if (chk.verifies.size() == nv)
      error($sformatf("restart %0d: no VERIFY mPacket %0d cycles after the express input %s", n,
                      VERIFY_DUE, "ran empty"));
    else begin
      longint w = chk.verifies[nv].sof_cyc - t_empty;
      if (w > VERIFY_DUE)
        error($sformatf("restart %0d: VERIFY mPacket %0d cycles after the express input %s", n,
                        w, "ran empty"));
      if (w > max_verify_wait) max_verify_wait = w;
      n_restart_vfy++;
      $display("%s: restart %0d, TX_EN high from cycle %0d, express input empty from %0d, %s %0d",
               name, n, t_rise, t_empty, "VERIFY from", chk.verifies[nv].sof_cyc);
    end
    wait_status(vg_mm_model::VS_SUCCEEDED, sink.resp_delay + 40, $sformatf("restart %0d", n));
    e_traffic   = 1;
    toggle_mode = 1;
    p_traffic   = 1;
  endtask

  task stimulus();
    fork
      toggler();
    join_none
    set_sink_mode(0);
    // verification under short toggles (no preemptable traffic while it is not active)
    configure(1, 1, 1, 0);
    sink.responder = 1;
    toggle_mode    = 1;
    fork
      traffic();
      control();
    join_none
    wait_status(vg_mm_model::VS_SUCCEEDED, 8 * 400 * 4, "first verification");
    chk.allow_frag = 1;
    exp_status     = vg_mm_model::VS_SUCCEEDED;
    p_traffic      = 1;
    cycles(15000);
    toggle_mode = 2;
    cycles(15000);
    set_sink_mode(1);
    cycles(12000);
    set_sink_mode(2);
    cycles(12000);
    toggle_mode = 1;
    cycles(12000);
    set_sink_mode(0);
    for (int i = 0; i < 3; i++) begin
      restart_in_window(i);
      cycles(3000);
    end
    toggle_mode = 2;
    cycles(8000);
    stop = 1;
    toggle_mode = 0;
    cycles(400);
  endtask

  function void extra_checks();
    foreach (e.sent[i]) check_take(e.sent[i].sof_cyc, e.sent[i].describe());
    foreach (p.sent[i]) check_take(p.sent[i].sof_cyc, p.sent[i].describe());
    foreach (chk.outs[i]) begin
      txmm_out o = chk.outs[i];
      bit ctl_kind = o.kind == vg_mpacket::MP_VERIFY || o.kind == vg_mpacket::MP_RESPOND;
      foreach (chk.fc_outs[k]) if (chk.fc_outs[k] == o) ctl_kind = 1;
      if (!ctl_kind || !exact_at(o.sof_cyc)) continue;
      n_out_checked++;
      check_take(o.sof_cyc - 1, o.describe());
    end
    if (chk.responds.size() != n_verify_rx)
      error($sformatf("%0d RESPOND mPackets for %0d rx_verify_i pulses", chk.responds.size(),
                      n_verify_rx));
    $display("%s", $sformatf(
             {"%s: lat %0d; %0d express and %0d preemptable first beats, %0d VERIFY/RESPOND/",
              "MAC control first beats checked at the output; %0d waited for TX_EN, %0d taken ",
              "in the first allowed cycle; %0d long low windows; %0d VERIFY, %0d RESPOND, %0d ",
              "MAC control frames"},
             name, lat, e.sent.size(), p.sent.size(), n_out_checked, n_waited, n_edge, n_long,
             chk.verifies.size(), chk.responds.size(), chk.n_fc));
    $display("%s: %0d restarts, VERIFY at most %0d cycles after the express input ran empty",
             name, n_restart_vfy, max_verify_wait);
    if (n_restart_vfy == 0) error("no restart sent its VERIFY");
    // n_edge is reported only: the rule bounds how early a first beat may go, not how late
    if (n_waited == 0 || n_long < 10) error("TX_EN toggles not exercised");
    if (chk.n_fragmented == 0) error("no preemptable frame was fragmented");
    if (n_out_checked < 20) error("too few VERIFY, RESPOND and MAC control frames checked");
    if (chk.n_fc < 10) error("too few MAC control frames");
  endfunction
endclass
