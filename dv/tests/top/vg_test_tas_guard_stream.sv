// The guard band under a continuous preemptable stream (far-end mode; selector page,
// "Guard band": the backlog is the octets still to be sent of the frames popped so far,
// fit = max(backlog, 192) + frame + 67 <= octets from now to the close, a preemptable
// frame counted with 24 octets more). Class 0 preemptable (TXQ_PREEMPT_MAP 0x01), class 1
// express, MM_CTRL = PMAC_EN | TX_EN (no verification, addFragSize 0). The list, as tc
// taprio gives it: "sched-entry S 01 <E0>" with E0 random in 4..6 us and "sched-entry S 03
// 700" (875 line octets at 10G), cycle time their sum, a base time in the future. For 24
// cycles, from constrained-random vg_guard_stream_item items per cycle: class 0 kept three
// frames deep with frames of about 600 octets, so that the line is busy throughout (the
// first 8 cycles) or, in about one later cycle of two, the feed stops early enough that
// the queue runs empty before the express window; one or two express frames of 60 to 120
// octets at random times inside entry 0.
// Checked, with the line state from the line monitor's mPacket log (every mPacket's /S/ and
// end core cycle): an express frame that has been queued (its last host beat taken, plus
// Q_CYC cycles) while its gate is open (from 16 cycles after the window start: the 5
// cycles after an entry start and the fit pipeline) at a core cycle s at which the line
// carries nothing from s for IDLE_CYC cycles (so that no frame popped before s is still to
// be sent: the correct backlog is 0), with room at s for the fit of it and of the express
// frames queued ahead of it (192 + their frames + 67 + a slack of SLACK_OCT, against the
// octets from s to the close, 8 per core cycle at 10G) must leave in that window. Every
// frame by the scoreboards, every frame inside an open window of its class by the
// frame-window checker (vg_window_chk), no overrun. Runs as top_sp10_tas_guard_stream and
// top_gw10_tas_guard_stream (+far).
class vg_guard_stream_item;
  rand bit dry;  // the class-0 feed stops before this cycle's express window
  rand int unsigned dry_lead_ns;  // the feed stops this long before the window start
  rand int unsigned pre_lo;  // class-0 frame lengths (octets without the FCS)
  rand int unsigned n_exp;
  rand int unsigned exp_len0;
  rand int unsigned exp_len1;
  rand int unsigned exp_at0_ns;  // offsets into the cycle (entry 0)
  rand int unsigned exp_at1_ns;
  int unsigned e0_ns = 5000;
  int unsigned cyc_no = 0;  // the schedule cycle of the item
  // the first cycles keep the line busy throughout; later ones run dry in about one of two
  constraint c_dry {
    if (cyc_no < 8) dry == 0;
    else dry dist {1 := 1, 0 := 1};
  }
  constraint c_lead {dry_lead_ns inside {[1600 : 2400]};}
  constraint c_pre {pre_lo inside {[560 : 620]};}
  constraint c_exp {
    n_exp inside {[1 : 2]};
    exp_len0 inside {[60 : 120]};
    exp_len1 inside {[60 : 120]};
    exp_at0_ns inside {[200 : e0_ns - 1000]};
    exp_at1_ns inside {[200 : e0_ns - 1000]};
    exp_at0_ns < exp_at1_ns;
  }

  function int unsigned len_of(int i);
    return (i == 0) ? exp_len0 : exp_len1;
  endfunction

  function int unsigned at_of(int i);
    return (i == 0) ? exp_at0_ns : exp_at1_ns;
  endfunction
endclass

class vg_guard_list_item;
  rand int unsigned e0_ns;  // entry 0 interval
  constraint c_e0 {
    e0_ns inside {[4000 : 6000]};
    e0_ns % 8 == 0;
  }
endclass

class vg_test_tas_guard_stream extends vg_test_tas_window;
  localparam bit [15:0] R_MM_CTRL_G = 16'h0400;
  localparam bit [15:0] R_MM_MS_CYCLES_G = 16'h0424;
  localparam int W_NS = 700;  // the express window
  localparam int N_CYCLES = 24;
  localparam int Q_CYC = 40;  // last host beat to a queued head (crossing, write, queue)
  localparam int GATE_CYC = 16;  // window start to the first decision that may fit
  localparam int IDLE_CYC = 64;  // longest pop-to-line latency plus the decision lag
  localparam int SLACK_OCT = 128;
  int pre_cls = 0;
  int exp_cls = 1;
  int unsigned n_handed = 0;  // frames handed to the host source since the traffic began
  int unsigned sent0;
  longint done_cyc[$];  // core cycle at which each of them was taken whole
  // the express frames in sending order: host index, length
  int exp_idx[$];
  int exp_len[$];
  longint c_ref;  // core cycle and PTP ns of one instant, for PTP ns -> core cycle
  longint ns_ref;
  int checked = 0;
  int late = 0;

  function new(string n);
    super.new(n);
  endfunction

  function longint cyc_of(longint ns);
    return c_ref + longint'($floor(real'(ns - ns_ref) / nominal_ns));
  endfunction

  function void send_counted(vg_frame f);
    send(f);
    n_handed++;
  endfunction

  task watch_src();
    forever begin
      @(posedge ctl.clk_core);
      while (env.src.sent - sent0 > done_cyc.size()) done_cyc.push_back(ctl.core_cycles);
    end
  endtask

  // MAC merge as ethtool --set-mm pmac-enabled on tx-enabled on verify-enabled off
  // add-frag-size 0 sets it, class 0 preemptable
  task mm_on();
    env.mm_models_cfg(.add_frag(0), .tx_en(1), .verify_en(0), .verify_time_ms(10), .pmac_en(1));
    env.mm_start();
    env.wr(R_TXQ_PREEMPT_MAP, 32'h1 << pre_cls);
    env.wr(R_MM_CTRL_G, 32'h3);
  endtask

  function bit idle(longint s, longint e);
    foreach (env.mm_line_log[i]) begin
      vg_mpacket m = env.mm_line_log[i];
      if (m.s_cycle <= e && m.e_cycle >= s) return 0;
    end
    return 1;
  endfunction

  // octets the guard band counts for an express frame of n octets (without the FCS)
  function int frame_oct(int n);
    return ((n < 60) ? 60 : n) + 4 + 8 + 12;
  endfunction

  task check_fit(longint chg_ns, longint cycle_ns, int e0_ns);
    longint e_start[$];
    int     k = 0;
    foreach (env.mm_line_log[i])
    if (env.mm_line_log[i].kind == vg_mpacket::MP_EXPRESS)
      e_start.push_back(env.mm_line_log[i].s_cycle);
    if (e_start.size() != exp_idx.size())
      error($sformatf("%0d express frames on the line, %0d sent", e_start.size(), exp_idx.size()));
    for (int w = 0; w < N_CYCLES; w++) begin
      longint ws = cyc_of(chg_ns + longint'(w) * cycle_ns + e0_ns);
      longint we = cyc_of(chg_ns + longint'(w) * cycle_ns + e0_ns + W_NS);
      foreach (exp_idx[j]) begin
        longint tq;
        longint s0;
        int     need;
        if (j >= e_start.size() || exp_idx[j] >= done_cyc.size()) continue;
        tq = done_cyc[exp_idx[j]] + Q_CYC;
        if (e_start[j] < ws || tq >= we) continue;  // left before, or queued too late
        s0 = (tq > ws + GATE_CYC) ? tq : ws + GATE_CYC;
        for (longint s = s0; s < we; s++) begin
          need = 192 + 67 + SLACK_OCT;
          for (int i = 0; i <= j; i++) if (e_start[i] >= s) need += frame_oct(exp_len[i]);
          if (int'(we - s) * 8 < need) break;
          if (!idle(s, s + IDLE_CYC)) continue;
          checked++;
          if (e_start[j] >= we) begin
            late++;
            error($sformatf(
                  "express frame %0d (%0d octets), queued at core cycle %0d, waits in window %0d (cycles %0d..%0d) with the line idle from cycle %0d for %0d cycles and %0d octets to the close (fit needs %0d): it starts at cycle %0d, %0d cycles after the close",
                  j,
                  exp_len[j],
                  tq,
                  w,
                  ws,
                  we,
                  s,
                  IDLE_CYC,
                  (we - s) * 8,
                  need,
                  e_start[j],
                  e_start[j] - we
                  ));
          end
          break;
        end
      end
    end
  endtask

  virtual task body();
    vg_guard_list_item   li = new();
    vg_guard_stream_item it = new();
    longint              chg_ns, cycle_ns;
    bit          [ 7:0]  g        [$];
    bit          [ 1:0]  o        [$];
    longint              iv       [$];
    default_cfg();
    reset_dut();
    bring_up();
    tas_start();
    if (!li.randomize()) error("vg_guard_list_item randomize failed");
    mm_on();
    env.log_line = 1;
    g        = '{8'h1 << pre_cls, (8'h1 << pre_cls) | (8'h1 << exp_cls)};
    o        = '{2'd0, 2'd0};
    iv       = '{longint'(li.e0_ns), longint'(W_NS)};
    cycle_ns = longint'(li.e0_ns) + W_NS;
    switch_list(g, o, iv, cycle_ns, chg_ns);
    c_ref  = ctl.core_cycles;
    ns_ref = now_ns();
    sent0  = env.src.sent;
    fork
      watch_src();
    join_none
    it.e0_ns = li.e0_ns;
    // traffic from the first full cycle on
    while (now_ns() >= chg_ns) chg_ns += cycle_ns;
    for (int w = 0; w < N_CYCLES; w++) begin
      longint cs = chg_ns + longint'(w) * cycle_ns;
      longint stop_ns;
      int     ne = 0;
      it.cyc_no = w;
      if (!it.randomize()) error("vg_guard_stream_item randomize failed");
      stop_ns = it.dry ? cs + li.e0_ns - it.dry_lead_ns : cs + cycle_ns;
      while (now_ns() < cs) wait_core(4);
      while (now_ns() < cs + cycle_ns) begin
        longint t = now_ns();
        if (ne < int'(it.n_exp) && t >= cs + it.at_of(ne)) begin
          exp_idx.push_back(int'(n_handed));
          exp_len.push_back(int'(it.len_of(ne)));
          send_counted(make_frame(int'(it.len_of(ne)), 0, exp_cls, -1));
          ne++;
        end else if (t < stop_ns && env.tx_sb.q[pre_cls].size() < 3 && env.src.mb.num() < 2)
          send_counted(make_frame($urandom_range(it.pre_lo + 40, it.pre_lo), 0, pre_cls, -1));
        wait_core(4);
      end
    end
    // the schedule keeps running while the queues drain
    drain();
    check_fit(chg_ns, cycle_ns, int'(li.e0_ns));
    $display("[%0t] %s: %0d express frames, %0d waited on an idle line with room to fit, %0d of them left after their window; %0d preemptable frames cut",
             $realtime, name, exp_idx.size(), checked, late, env.mm_tx_fragmented);
    window_report(100);
  endtask
endclass
