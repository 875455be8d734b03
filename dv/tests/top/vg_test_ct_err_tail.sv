// Frames queued behind a cut-through frame that ends in error. Rules: no good frame is
// lost; IEEE 802.3 Clause 49 transmit state diagram (Introduction to 10 Gigabit 64b/66b
// (Clause 49), "Transmit State Machine"): an S block in TX_E is sent as an error block, so
// the framer must not start a frame in the word after a word with /E/ (the PCS transmit
// page: a word with /E/ before /T/ is no T block). SerDes loopback, TX_IPG 12 (reset).
// Class A cut-through (TXQ_CT_EN, TXQ_CT_START 1), class B below it store-and-forward.
// Each of 48 cases (vg_test_ct_err_tail_item) puts on the host bus back to back: a B frame
// of 200..215 octets (swept: it sets the start lane of the frame after it, A, which opens
// while it is on the line and so passes the next one), a B frame of 60..100, which waits
// behind A, and an A frame of 400..1600 aborted while it is on the line, by a TKEEP hole
// in one of its last beats or by a running length over MAX_FRAME_LEN - 4. The host holds
// A's beat at 512 octets until A's start is on the line, so that the abort comes while A
// is being sent; otherwise TVALID stays high from the first frame to the last.
// Checks:
// - every B frame on the line (line scoreboard) and at host RX (RX scoreboard, expected
//   from the reference model's line frame) intact and in order; each aborted frame on the
//   line once, with /E/ and a bad FCS, and nothing else bad;
// - at the scrambler input (the encoder's blocks, decoded by the model's PCS codec): no
//   /S/ in the word after a word with /E/, and no data block after a block that is
//   neither a start nor a data block (a frame whose start was lost); no invalid block;
// - the statistics (architecture, "Statistics unit", frame records): FramesTransmittedOK,
//   octets, multicast and broadcast, the class TX counters and the TX discards by reason
//   against the model (an aborted frame: its discard reason, a cut-through error, and
//   FramesLostDueToIntMACXmitError), the TX size histogram summing to the frames sent.
// Runs as top_gw10_ct_err_tail, top_gw25_ct_err_tail (+rate25g), top_sp10_ct_err_tail.
class vg_test_ct_err_tail extends vg_test_base;
  int n_cases = 48;
  int a_cls;
  int b_cls;
  int n_abort = 0;
  int n_abort_len = 0;
  int a_lane[2] = '{0, 0};  // aborted frames started on lane 0, on lane 4
  // frame starts on the line by tag (source address octets 10 and 11): core cycle, lane
  // scrambler input
  longint unsigned blk_n = 0;
  int unsigned e_words = 0;
  int unsigned s_after_e = 0;
  int unsigned lost_start = 0;
  int unsigned bad_blocks = 0;
  // statistics compared
  int stat_idx[$];
  longint unsigned st_base[int];
  longint unsigned st_model_base[int];

  function new(string n);
    super.new(n);
  endfunction

  // ---- line and block watchers (the line starts: watch_line_starts of the base) ----
  // The encoder's blocks (the scrambler input), decoded to XGMII words. With +err_tail_trace
  // each word with /E/ is printed with the two words before and the three after it.
  task watch_blocks();
    bit trace = $test$plusargs("err_tail_trace");
    string hist[$];
    int after = 0;
    bit prev_ok = 0;  // a previous word is known
    bit prev_e = 0;
    bit prev_sd = 0;  // the previous word was a start or data word
    string prev_s = "";
    forever begin
      bit [63:0] d;
      bit [7:0] c;
      vg_pcs_codec::blk_kind_e k;
      bit has_s, has_e, is_d;
      @(negedge ctl.clk_core);
      if (!ctl.rst_core_n || covif.tx_blk_vld !== 1'b1) begin
        prev_ok = 0;
        continue;
      end
      vg_pcs_codec::decode(covif.tx_blk, d, c, k);
      blk_n++;
      has_s = (c[0] && d[7:0] == 8'hFB) || (c[4] && d[39:32] == 8'hFB);
      has_e = 0;
      for (int i = 0; i < 8; i++) if (c[i] && d[8*i+:8] == 8'hFE) has_e = 1;
      is_d = (c == 8'h00);
      if (has_e) e_words++;
      if (k == vg_pcs_codec::BT_BAD_SH || k == vg_pcs_codec::BT_BAD_TYPE) begin
        bad_blocks++;
        error($sformatf("scrambler input: invalid block %017h", covif.tx_blk));
      end
      if (prev_ok && has_s && prev_e) begin
        s_after_e++;
        error($sformatf("scrambler input: /S/ in the word after a word with /E/ (%s)", prev_s));
      end
      if (prev_ok && is_d && !prev_sd) begin
        lost_start++;
        error($sformatf("scrambler input: data block after the block %s (a frame start lost)",
                        prev_s));
      end
      if (trace) begin
        string w = $sformatf("%016h/%02h", d, c);
        if (has_e) begin
          if (after == 0) foreach (hist[i]) $display("[%0t] tail trace   %s", $realtime, hist[i]);
          after = 4;
        end
        if (after > 0) begin
          $display("[%0t] tail trace %s %s", $realtime, has_e ? "E" : " ", w);
          after--;
        end
        hist.push_back(w);
        if (hist.size() > 2) void'(hist.pop_front());
      end
      prev_ok = 1;
      prev_e  = has_e;
      prev_sd = has_s || is_d;
      prev_s  = $sformatf("%016h/%02h", d, c);
    end
  endtask

  // ---- host ----
  // One frame on the host bus at full rate, its first beat in the host cycle after the
  // previous frame's last (TVALID stays high from frame to frame); a TKEEP hole in beat
  // hole_beat (one lane inside the valid ones cleared); before beat hold_beat the host
  // waits, TVALID low, until the frame tagged tag has started on the line (at most 20,000
  // core cycles). The caller lowers TVALID after the last frame.
  task host_send(vg_frame f, int hold_beat, int hole_beat, int tag);
    int n = f.len();
    int nb = (n + host_bytes - 1) / host_bytes;
    for (int b = 0; b < nb; b++) begin
      bit [127:0] d = 0;
      bit [15:0] k = 0;
      int nk = 0;
      for (int i = 0; i < host_bytes && b * host_bytes + i < n; i++) begin
        d[8*i+:8] = f.data[b*host_bytes+i];
        k[i]      = 1;
        nk++;
      end
      if (b == hole_beat) begin
        if (nk >= 3) k[1+int'(f.data[0])%(nk-2)] = 0;
        else k[0] = 0;
      end
      if (b == hold_beat && !start_cyc.exists(tag)) begin
        longint t0 = ctl.core_cycles;
        #1;
        env.tx_vif.tvalid = 0;
        while (!start_cyc.exists(tag) && ctl.core_cycles - t0 < 20000) @(env.tx_vif.cb);
        if (!start_cyc.exists(tag))
          error($sformatf("frame tagged %04h not on the line 20000 cycles after its first beat",
                          tag));
      end
      env.src.drive_beat(d, k, b == nb - 1, 3'(f.cls), {f.tsid, f.tsreq});
    end
  endtask

  // A frame of n octets of class c whose source address octets 10 and 11 carry tag.
  function vg_frame tagged_frame(int n, int c, int tag);
    vg_frame f = make_frame(n, 0, c, -1);
    f.tsreq    = 0;
    f.data[10] = 8'(tag >> 8);
    f.data[11] = 8'(tag);
    return f;
  endfunction

  // A good frame: expected on the line and at host RX (from the model's line frame).
  task send_good(vg_frame f);
    vg_frame e = env.model.tx_expect(f);
    env.cov.frame(f, 0);
    env.tx_sb.add(e);
    env.expect_rx(e);
    host_send(f, -1, -1, 0);
  endtask

  // The aborted frame: the model's discard (TKEEP or length), then the queue manager's
  // cut-through error and the framer's record of a frame ended with /E/ (statistics unit
  // page, "Frame records"), whose octets as sent the test does not know: it counts in
  // FramesLostDueToIntMACXmitError and in one bin of the size histogram.
  task send_abort(vg_test_ct_err_tail_item it, int tag);
    vg_frame f = tagged_frame(it.a_len, a_cls, tag);
    f.keep_hole_beat = it.hole_beat;
    if (env.model.tx_expect(f) != null) error("the model expects the aborted frame on the line");
    env.model.stat.tx_discard(vg_stat_model::TXD_CT);
    env.model.stat.inc(vg_stat_model::BANK_EMAC, vg_stat_model::TX_MAC_ERR);
    n_abort++;
    if (it.by_len) n_abort_len++;
    host_send(f, it.hold_beat, it.hole_beat, tag);
  endtask

  // ---- statistics ----
  function void pick_stats();
    int mac[5] = '{
        vg_stat_model::TX_OK,
        vg_stat_model::TX_OCTETS,
        vg_stat_model::TX_MCAST,
        vg_stat_model::TX_BCAST,
        vg_stat_model::TX_MAC_ERR
    };
    foreach (mac[i]) stat_idx.push_back(vg_stat_model::idx(vg_stat_model::BANK_EMAC, mac[i]));
    foreach (mac[i]) stat_idx.push_back(vg_stat_model::idx(vg_stat_model::BANK_PMAC, mac[i]));
    for (int h = 0; h < 7; h++)
      stat_idx.push_back(vg_stat_model::idx(vg_stat_model::BANK_EMAC, vg_stat_model::TX_HIST + h));
    for (int c = 0; c < num_classes; c++)
      for (int k = 0; k < 2; k++)
        stat_idx.push_back(vg_stat_model::idx(vg_stat_model::BANK_CLASS, 4 * c + k));
    for (int r = 0; r <= vg_stat_model::TXD_CT; r++)
      stat_idx.push_back(
          vg_stat_model::idx(vg_stat_model::BANK_PORT, vg_stat_model::P_TXD_LEN + r));
  endfunction

  task mark_stats();
    foreach (stat_idx[i]) begin
      longint unsigned v;
      env.rd_stat(stat_idx[i], v);
      st_base[stat_idx[i]]       = v;
      st_model_base[stat_idx[i]] = env.model.stat.cnt[stat_idx[i]];
    end
  endtask

  // Each counter's change against the model's; the histogram bins as one sum (the octets
  // of an aborted frame as sent are not known to the test).
  task compare_stats_sel();
    longint unsigned hist_got = 0, hist_want = 0;
    int h0 = vg_stat_model::idx(vg_stat_model::BANK_EMAC, vg_stat_model::TX_HIST);
    foreach (stat_idx[i]) begin
      int j = stat_idx[i];
      longint unsigned v, got, want;
      env.rd_stat(j, v);
      got  = v - st_base[j];
      want = env.model.stat.cnt[j] - st_model_base[j];
      if (j >= h0 && j < h0 + 7) begin
        hist_got += got;
        hist_want += want;
      end else if (got != want)
        error($sformatf("counter %0d (%s): %0d, model %0d", j, vg_stat_model::name_of(j), got,
                        want));
    end
    // every aborted frame left the line with /E/ after at least 512 octets: one more
    // histogram count each
    hist_want += n_abort;
    if (hist_got != hist_want)
      error($sformatf("TX size histogram counts %0d frames, model %0d", hist_got, hist_want));
    collect(env.stat.errors, {"statistics window: ", env.stat.first_error});
    env.stat.errors = 0;
    $display("[%0t] %s: %0d statistics counters compared with the model", $realtime, name,
             stat_idx.size());
  endtask

  virtual task body();
    vg_test_ct_err_tail_item it = new();
    int nb0, ne0, nf0;
    default_cfg();
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    // host RX expectations from the model's line frames: a frame lost on the line is
    // missing at host RX too
    env.rx_from_line  = 0;
    env.rx_from_model = 1;
    bring_up();
    it.host_bytes  = host_bytes;
    it.limit       = env.cfg.max_frame_len - 4;
    it.num_classes = num_classes;
    if (!it.randomize()) error("randomize failed");
    a_cls    = it.a_cls;
    b_cls    = it.b_cls;
    it.a_fix = a_cls;
    it.b_fix = b_cls;
    env.wr(R_TXQ_CT_EN, 32'(1 << a_cls));
    env.wr(R_TXQ_CT_START, 32'd1);
    expect_reg(R_TX_IPG, 12, "TX_IPG");
    wait_core(16);
    fork
      watch_line_starts();
      watch_blocks();
    join_none
    pick_stats();
    mark_stats();
    // an aborted frame is a bad frame on the line: the line scoreboard takes it as one,
    // the line monitor's FCS error on it is counted, not reported (checked below)
    env.tx_sb.tolerate_bad = 1;
    env.mon.enable_checks  = 0;
    nb0 = env.tx_sb.bad_accepted;
    ne0 = env.mon.err_frames;
    nf0 = env.mon.fcs_errors;
    $display("[%0t] %s: class A %0d cut-through, class B %0d store-and-forward", $realtime,
             name, a_cls, b_cls);
    @(env.tx_vif.cb);
    for (int k = 0; k < n_cases; k++) begin
      int tag = 16'h100 + k;
      it.b1_fix = 200 + k % 16;
      if (!it.randomize()) error("randomize failed");
      send_good(tagged_frame(it.b1_len, b_cls, 16'h1000 + k));
      send_good(tagged_frame(it.b2_len, b_cls, 16'h2000 + k));
      send_abort(it, tag);
    end
    // a last B frame behind the last aborted one
    send_good(tagged_frame(200, b_cls, 16'h3000));
    #1;
    env.tx_vif.tvalid = 0;
    env.tx_vif.tlast  = 0;
    // a frame lost on the line never comes: the drain gives up well before the watchdog
    drain(50000);
    env.mon.enable_checks = 1;
    for (int k = 0; k < n_cases; k++)
      if (start_cyc.exists(16'h100 + k)) a_lane[start_lane[16'h100+k]/4]++;
    $display("[%0t] %s: %0d aborted frames (%0d by length), %0d started on lane 0, %0d on lane 4;",
             $realtime, name, n_abort, n_abort_len, a_lane[0], a_lane[1],
             " %0d blocks, %0d words with /E/", blk_n, e_words);
    if (env.tx_sb.bad_accepted - nb0 != n_abort)
      error($sformatf("%0d bad frames on the line for %0d aborted frames",
                      env.tx_sb.bad_accepted - nb0, n_abort));
    if (env.mon.err_frames - ne0 != n_abort || env.mon.fcs_errors - nf0 != n_abort)
      error($sformatf("line monitor: %0d frames with /E/ and %0d with a bad FCS for %0d aborts",
                      env.mon.err_frames - ne0, env.mon.fcs_errors - nf0, n_abort));
    compare_stats_sel();
  endtask
endclass
