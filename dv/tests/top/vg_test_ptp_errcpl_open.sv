// Completion of an open cut-through frame that the host aborts before any engine pops it
// (architecture, "Completions with an error status": every frame that requests a time
// stamp yields one completion, code 1 for a frame the queue manager discards; "Pause at
// every transmit wait point, open-frame discards and list-window strobes": the buffer
// takes such a frame off its queue and reports it, and the writer raises the code-1
// event). SerDes loopback, PTP clock running; class 0 cut-through (TXQ_CT_EN, TXQ_CT_START
// 1), the highest class store-and-forward. Each round: a 1514-octet frame of the highest
// class; once its start is on the line, a class-0 frame of 200..400 octets with TUSER[0]
// and an ID whose host beats carry a TKEEP hole after its first 32-byte word has been
// written (it has opened) and long before the line frees for it; sometimes a good
// requesting class-0 frame after it (vg_test_ptp_errcpl_open_item). After the drain and a
// watchdog of drain_cycles core cycles for the completions: every aborted frame has
// exactly one completion, code 1 with its ID, class 0 and time 0; every good requesting
// frame one with code 0, in line order; nothing else; the base test's completion check
// (discards in host order among the discards) and the counters against the model.
// Runs as top_gw10_ptp_errcpl_open, top_gw25_ptp_errcpl_open (+rate25g),
// top_sp10_ptp_errcpl_open.
class vg_test_ptp_errcpl_open extends vg_test_ptp_base;
  int n_rounds = 12;
  int drain_cycles = 20000;
  int req_id[$];  // IDs of the requesting frames, in host order
  bit req_abort[$];  // ... whether the frame was aborted

  function new(string n);
    super.new(n);
  endfunction

  function vg_frame tagged_frame(int n, int c, int tag);
    vg_frame f = make_frame(n, 0, c, -1);
    f.tsreq    = 0;
    f.data[10] = 8'(tag >> 8);
    f.data[11] = 8'(tag);
    return f;
  endfunction

  // Sends f and waits until the host has written it.
  task send_wait(vg_frame f);
    longint t0 = ctl.core_cycles;
    send(f);
    while (!env.src.is_idle() && ctl.core_cycles - t0 < 50000) wait_core(1);
  endtask

  task check_cpl();
    longint t0 = ctl.core_cycles;
    int k_good = 0;
    int good_ids[$];
    int got_abort[int];
    while (ptp.cpl_data.size() < req_id.size() && ctl.core_cycles - t0 < drain_cycles)
      wait_core(16);
    foreach (req_id[i]) if (!req_abort[i]) good_ids.push_back(req_id[i]);
    foreach (ptp.cpl_data[i]) begin
      bit [127:0] c = ptp.cpl_data[i];
      int id = c[87:80];
      int k[$] = req_id.find_first_index(x) with (x == id);
      if (k.size() == 0) begin
        error($sformatf("completion %0d: ID %02h, no such request", i, id));
        continue;
      end
      if (req_abort[k[0]]) begin
        if (got_abort.exists(id)) error($sformatf("a second completion for ID %02h", id));
        got_abort[id] = 1;
        if (c[101:99] != 3'd1 || c[90:88] != 3'd0 || c[79:0] != 80'h0 || c[98:96] != 3'd0)
          error($sformatf({"completion of aborted ID %02h: code %0d, class %0d, status %b, ",
                           "time %020h; expected code 1, class 0, time 0"}, id, c[101:99],
                          c[90:88], c[98:96], c[79:0]));
      end else begin
        if (c[101:99] != 3'd0)
          error($sformatf("completion of transmitted ID %02h with code %0d", id, c[101:99]));
        if (k_good >= good_ids.size() || good_ids[k_good] != id)
          error($sformatf("completion %0d: ID %02h out of line order", i, id));
        k_good++;
      end
    end
    foreach (req_id[i])
      if (req_abort[i] && !got_abort.exists(req_id[i]))
        error($sformatf("aborted open frame ID %02h: no completion %0d core cycles after the drain",
                        req_id[i], drain_cycles));
    if (k_good != good_ids.size())
      error($sformatf("%0d completions for %0d transmitted requesting frames", k_good,
                      good_ids.size()));
    $display("[%0t] %s: %0d requests (%0d aborted open frames), %0d completions", $realtime, name,
             req_id.size(), req_id.size() - good_ids.size(), ptp.cpl_data.size());
  endtask

  virtual task body();
    vg_test_ptp_errcpl_open_item it = new();
    int hi = num_classes - 1;
    default_cfg();
    reset_dut();
    bring_up();
    ptp_start();
    set_time(700, 0);
    env.wr(R_TXQ_CT_EN, 32'h1);
    env.wr(R_TXQ_CT_START, 32'd1);
    wait_core(16);
    fork
      watch_line_starts();
    join_none
    env.ts.bp_pct = 30;
    it.host_bytes = host_bytes;
    for (int r = 0; r < n_rounds; r++) begin
      vg_frame big = tagged_frame(1514, hi, 16'h100 + r);
      vg_frame f;
      longint t0;
      if (!it.randomize()) error("randomize failed");
      send_wait(big);
      t0 = ctl.core_cycles;
      while (!start_cyc.exists(16'h100 + r) && ctl.core_cycles - t0 < 20000) wait_core(1);
      if (!start_cyc.exists(16'h100 + r)) error($sformatf("round %0d: the long frame never started",
                                                          r));
      f                = tagged_frame(it.len, 0, 16'h200 + r);
      f.tsreq          = 1;
      f.tsid           = 8'(2 * r);
      f.keep_hole_beat = it.hole_beat;
      req_id.push_back(f.tsid);
      req_abort.push_back(1);
      send_wait(f);
      if (it.good_after) begin
        f       = tagged_frame(it.good_len, 0, 16'h300 + r);
        f.tsreq = 1;
        f.tsid  = 8'(2 * r + 1);
        req_id.push_back(f.tsid);
        req_abort.push_back(0);
        send_wait(f);
      end
      drain(100000, 100);
    end
    drain();
    check_cpl();
    ptp_finish();
    check_counters();
  endtask
endclass
