// Base class of the top-level tests: builds the environment, brings the link up, sends
// traffic, drains, checks the counters against the reference model, and reports. A test
// overrides body(). The result line is "PASS <name>" only when every component reported
// no error, every expected frame arrived (or was allowed to be lost), and the test ended
// before the watchdog.
class vg_test_base;
  string name;
  vg_env env;
  virtual vg_ctl_if ctl;
  int num_classes;
  int host_bytes;
  int unsigned errors = 0;
  string first_error = "";
  bit finished = 0;
  bit pcs_loopback = 0;
  bit check_line = 1;  // host TX frames are expected on the TX line
  bit [47:0] station = 48'h11_00_00_5E_00_02;  // octet 0 in [7:0]: 02:00:5E:00:00:11
  bit [47:0] mcast_groups[$];
  int lens_dist = 0;  // 0 mixed, 1 short, 2 long
  int max_len = 1514;  // host frame length limit for random traffic (without FCS)
  // shipped-configuration parameters, set by the testbench top from the configuration
  int cfg_rate_25g = 0;
  int cfg_tx_buf_bytes = 65536;
  int cfg_rx_buf_bytes = 65536;
  int cfg_num_shapers = 4;
  int cfg_cell_bytes = 256;
  virtual vg_probe_if probe;  // hierarchical probes, set by the testbench top
  virtual vg_cov_if covif;  // design events of the coverage monitor, set likewise
  bit check_free_cells = 1;  // end of test: every TX and RX buffer cell is free again
  // first start on the TX line of each tagged frame (watch_line_starts): the core cycle and
  // the lane of its /S/, by tag (source address octets 10 and 11)
  longint start_cyc[int];
  int start_lane[int];

  function new(string n);
    name = n;
  endfunction

  function void setup(virtual vg_axis_tx_if txv, virtual vg_axis_rx_if rxv,
                      virtual vg_axis_rx_if tsv, virtual vg_apb_if apbv, virtual vg_pma_if pmav,
                      virtual vg_ctl_if c, int nc, int hb, int rx_buf, int cell_b);
    ctl         = c;
    num_classes = nc;
    host_bytes  = hb;
    env         = new(txv, rxv, tsv, apbv, pmav, c, nc, hb, c.far_mode, c.rate_25g);
    env.set_geometry(rx_buf, cell_b);
  endfunction

  virtual task body();
  endtask

  task run();
    $display("[%0t] test %s: %0d classes, %0d-byte host bus, %s clocks, %s", $realtime, name,
             num_classes, host_bytes, ctl.rate_25g ? "25G" : "10G",
             ctl.far_mode ? "far-end transmitter" : "SerDes loopback");
    env.start();
    begin
      vg_cov_monitor cm = new(covif, env.cov);
      cm.run();
    end
    body();
  endtask

  function void error(string s);
    errors++;
    if (first_error == "") first_error = s;
    $display("[%0t] ERROR %s: %s", $realtime, name, s);
  endfunction

  task wait_core(int n);
    repeat (n) @(posedge ctl.clk_core);
  endtask

  // ---- configuration ----
  // Default filter set-up: 16 unicast entries (entry 0 = station), multicast groups whose
  // bins are set, broadcast on, maximum frame length max_frame.
  function void default_cfg(int max_frame = 1518);
    vg_mac_cfg c = env.cfg;
    c.max_frame_len = max_frame;
    for (int i = 0; i < 16; i++) begin
      c.ucast_addr[i]  = (i == 0) ? station : {8'(16 + i), 8'h00, 8'h00, 8'h5E, 8'h00, 8'h02};
      c.ucast_valid[i] = (i != 15);  // the last entry stays invalid
    end
    c.mcast_hash = 0;
    mcast_groups.delete();
    for (int g = 0; g < 6; g++) begin
      bit [47:0] m = {8'(g + 1), 8'h00, 8'h5E, 8'h00, 8'h00, 8'h01};  // 01:00:5E:00:00:g+1
      mcast_groups.push_back(m);
      c.mcast_hash[vg_crc::crc32_da(m)&8'hFF] = 1;
    end
  endfunction

  task reset_dut(int cycles = 32);
    if ($realtime < 1000.0) #1000;  // after the power-on reset edge of the testbench top
    env.disturb = 1;
    env.mark_pending_may_drop();
    env.tx_sb.tolerate_bad = 1;
    env.mon.enable_checks  = 0;
    ctl.rst_host_n         = 0;
    ctl.rst_core_n         = 0;
    ctl.rst_txpma_n        = 0;
    ctl.rst_rxpma_n        = 0;
    fork
      env.src.abort();
    join_none
    env.sink.drop_partial();
    wait_core(cycles);
    wait (ctl.por_done);
    env.sink.drop_partial();
    ctl.rst_txpma_n = 1;
    ctl.rst_rxpma_n = 1;
    ctl.rst_core_n  = 1;
    ctl.rst_host_n  = 1;
    env.model.clear_counters();
    wait_core(8);
  endtask

  // A user's bring-up: the rate the clocks run at (RATE_CTRL, which the BER timer, the
  // millisecond cycles, the line rate and the PTP increment follow; read-only 0 on a
  // 10G-only configuration), the MAC configuration with TX and RX enabled, the PCS.
  task bring_up(int timeout = 200000);
    if (cfg_rate_25g != 0) env.wr(R_RATE_CTRL, 32'(ctl.rate_25g));
    env.program_cfg();
    env.wr(R_PCS_CTRL, {31'h0, pcs_loopback});
    wait_link_up(timeout);
    env.disturb            = 0;
    env.tx_sb.tolerate_bad = 0;
  endtask

  // Wait for block lock, no hi_ber and no link fault (PCS_STATUS), and for the line
  // monitor's lock on the TX line. Returns the cycles waited.
  task wait_link(int timeout, output longint waited);
    bit     [31:0] st;
    longint        t0 = ctl.core_cycles;
    int            good = 0;
    waited = -1;
    while (ctl.core_cycles - t0 < timeout) begin
      env.rd(R_PCS_STATUS, st);
      if (st[PCS_ST_BLOCK_LOCK] && !st[PCS_ST_HI_BER] && st[PCS_ST_LINK_UP] &&
          st[PCS_ST_FAULT_LSB+:2] == 0 && (env.mon.locked || !check_line))
        good++;
      else good = 0;
      if (good >= 3) begin
        waited                = ctl.core_cycles - t0;
        env.mon.enable_checks = 1;
        return;
      end
      wait_core(64);
    end
    env.rd(R_PCS_STATUS, st);
    error($sformatf(
          "link not up after %0d core cycles: PCS_STATUS %08h, line monitor %s",
          timeout,
          st,
          env.mon.locked ? "locked" : "not locked"
          ));
  endtask

  task wait_link_up(int timeout = 200000);
    longint w;
    wait_link(timeout, w);
  endtask

  // ---- traffic ----
  function int rand_len();
    int r = $urandom_range(99);
    int lo = 14, hi = max_len;
    if (lens_dist == 1) return $urandom_range(80, 42);
    if (lens_dist == 2) return $urandom_range(hi, hi / 2);
    if (r < 30) return $urandom_range(70, lo + 4 > 42 ? lo + 4 : 42);
    if (r < 40) return 60;
    if (r < 80) return $urandom_range(600, 61);
    return $urandom_range(hi, 600);
  endfunction

  // A frame the filter accepts (kind: 0 station/table unicast, 1 multicast joined,
  // 2 broadcast) or rejects (3 unicast miss, 4 multicast not joined); random PCP or
  // untagged, random host class among the built classes.
  // A frame for the far-end transmitter (far-end mode): padded to 60 octets, FCS appended.
  function vg_frame far_frame();
    vg_frame f = make_frame(rand_len(), $urandom_range(2));
    while (f.data.size() < 60) f.data.push_back(8'h00);
    vg_crc::append_fcs(f.data);
    return f;
  endfunction

  function vg_frame make_frame(int n, int kind = -1, int cls = -1, int pcp = -2);
    vg_frame        f = new();
    bit      [47:0] da;
    if (kind < 0) kind = ($urandom_range(99) < 85) ? $urandom_range(2) : $urandom_range(4, 3);
    case (kind)
      0: da = env.cfg.ucast_addr[$urandom_range(14)];
      1: da = mcast_groups[$urandom_range(mcast_groups.size()-1)];
      2: da = 48'hFFFF_FFFF_FFFF;
      3: da = {8'h77, 8'h66, 8'h55, 8'h44, 8'h33, 8'h02};
      default: begin
        da = {8'(8'h80 + $urandom_range(100)), 8'h00, 8'h5E, 8'h00, 8'h00, 8'h01};
        while (env.cfg.mcast_hash[vg_crc::crc32_da(da)&8'hFF]) da[47:40] = da[47:40] + 1;
      end
    endcase
    if (pcp == -2) pcp = ($urandom_range(99) < 70) ? $urandom_range(7) : -1;
    if (n < 14 + (pcp >= 0 ? 4 : 0)) n = 14 + (pcp >= 0 ? 4 : 0);
    f.fill_random(n, da, {8'h01, 8'h00, 8'h00, 8'h5E, 8'h00, 8'h02}, pcp, 16'h88B5);
    f.cls   = (cls < 0) ? $urandom_range(num_classes - 1) : cls;
    f.tsreq = ($urandom_range(9) == 0);
    f.tsid  = 8'($urandom);
    return f;
  endfunction

  function void send(vg_frame f);
    env.send_host(f);
  endfunction

  task send_random(int n, int err_pct = 0);
    for (int i = 0; i < n; i++) begin
      vg_frame f = make_frame(rand_len());
      if (err_pct > 0 && $urandom_range(99) < err_pct) corrupt_host(f);
      send(f);
      // keep the source mailbox short so that frames are created close to when they go out
      while (env.src.mb.num() > 8) wait_core(16);
    end
  endtask

  // Host TX faults that the queue manager discards (architecture, host TX rules).
  function void corrupt_host(vg_frame f);
    case ($urandom_range(
        3
    ))
      0: begin
        f.keep_hole_beat = $urandom_range((f.len() - 1) / host_bytes);
      end
      1: begin
        f.zero_keep_last = 1;
        env.cov.event_seen(EV_ZERO_KEEP);
      end
      2: begin
        if (num_classes < 8) f.cls = $urandom_range(7, num_classes);
        else begin
          f.keep_hole_beat = 0;  // every TDEST value is a built class: use a TKEEP hole
          if (f.len() <= host_bytes) f.zero_keep_last = 1;
        end
      end
      default: begin
        while (f.data.size() <= env.cfg.max_frame_len - 4) f.data.push_back(8'($urandom));
      end
    endcase
  endfunction

  // Wait until every frame sent has been seen (or may be lost), then a quiet period.
  task drain(int timeout = 400000, int quiet = 3000);
    longint t0 = ctl.core_cycles;
    while (ctl.core_cycles - t0 < timeout) begin
      if (env.src.is_idle() && env.tx_sb.pending_strict() == 0 && env.rx_sb.pending_strict() == 0)
        break;
      wait_core(64);
    end
    wait_core(quiet);
    if (env.tx_sb.pending_strict() != 0 || env.rx_sb.pending_strict() != 0 || !env.src.is_idle())
      error($sformatf(
            "not drained after %0d cycles: %0d line and %0d host RX frames pending",
            timeout,
            env.tx_sb.pending_strict(),
            env.rx_sb.pending_strict()
            ));
  endtask

  // Tags of the frames starting on the TX line (the line monitor's frame in progress, read
  // after each TX PMA word) into start_cyc and start_lane; a tag seen again keeps its first
  // start. Runs until the test ends (start it in a fork).
  task watch_line_starts();
    vg_frame last = null;
    bit have_tag = 0;
    int lane = 0;
    forever begin
      @(posedge env.pma_vif.clk_tx);
      #10;
      if (env.mon.cur != null && env.mon.cur != last) begin
        last     = env.mon.cur;
        have_tag = 0;
        lane     = (env.mon.pstate == 1 && env.mon.pre_cnt == 3) ? 4 : 0;
      end
      if (!have_tag && last != null && last.data.size() >= 12) begin
        int t = {last.data[10], last.data[11]};
        have_tag = 1;
        if (!start_cyc.exists(t)) begin
          start_cyc[t]  = ctl.core_cycles;
          start_lane[t] = lane;
        end
      end
    end
  endtask

  // Waits until the host FIFO is idle and TXQ_FRAMES of all classes sum to n (every frame
  // written and queued), reading them every poll core cycles; an error after 100000.
  task wait_txq_queued(int n, string what, int poll);
    int nq;
    bit [31:0] v;
    longint t0 = ctl.core_cycles;
    forever begin
      nq = 0;
      if (env.src.is_idle())
        for (int c = 0; c < num_classes; c++) begin
          env.rd(R_TXQ_FRAMES + 16'(4 * c), v);
          nq += int'(v[15:0]);
        end
      if (nq == n) break;
      if (ctl.core_cycles - t0 > 100000) begin
        error($sformatf("%s: %0d of %0d frames queued after 100000 core cycles", what, nq, n));
        break;
      end
      wait_core(poll);
    end
  endtask

  // ---- disturbances ----
  task disturb_begin();
    env.disturb = 1;
    env.mark_pending_may_drop();
    env.tx_sb.tolerate_bad = 1;
    env.rx_sb.tolerate_bad = 1;
  endtask

  task disturb_end();
    env.disturb            = 0;
    env.tx_sb.tolerate_bad = 0;
    env.rx_sb.tolerate_bad = 0;
  endtask

  // ---- counters ----
  task expect_reg(bit [15:0] a, longint unsigned exp, string what);
    bit [31:0] v;
    env.rd(a, v);
    if (v != 32'(exp)) error($sformatf("%s (0x%04h) = %0d, expected %0d", what, a, v, exp));
  endtask

  // A statistics counter (the sum of a C_* name) against an expected count.
  task expect_cnt(int c, longint unsigned exp, string what);
    longint unsigned v;
    env.rd_cnt64(c, v);
    if (v != exp) error($sformatf("%s (statistics) = %0d, expected %0d", what, v, exp));
  endtask

  // Compare the counters with the reference model's counts.
  task check_counters(bit rx_too = 1);
    expect_cnt(C_TX_FRAMES, env.model.c_tx_frames, "TX_FRAMES");
    expect_cnt(C_TX_BYTES, env.model.c_tx_bytes, "TX_BYTES");
    expect_cnt(C_TXQ_DROP_LEN, env.model.c_txq_drop_len, "TXQ_DROP_LEN");
    expect_cnt(C_TXQ_DROP_KEEP, env.model.c_txq_drop_keep, "TXQ_DROP_KEEP");
    expect_cnt(C_TXQ_DROP_DEST, env.model.c_txq_drop_dest, "TXQ_DROP_DEST");
    if (rx_too) begin
      expect_cnt(C_RX_OK, env.model.c_rx_ok, "RX_OK");
      expect_cnt(C_RX_FCS_ERR, env.model.c_rx_fcs_err, "RX_FCS_ERR");
      expect_cnt(C_RX_DROP_FILTER, env.model.c_rx_drop_filter, "RX_DROP_FILTER");
    end
  endtask

  // ---- statistics counters through the window ----
  // stat_mark takes the baseline (the design's counters through the window and the
  // model's counts) once the link is up; check_stats compares, after the final drain,
  // every counter of the architecture's counter index: the design's change since the
  // baseline against the model's. Exact, except: idle columns inserted and deleted within
  // idle_col_tol each (no clock offset in the SerDes loopback; the rate adapter may move a
  // few columns as its FIFO settles); FrameCheckSequenceErrors may also count the frames
  // with /E/ (the octets under /E/ decide their FCS); PCS errored blocks between 0 and
  // the frames with /E/ (an /E/ block inside a frame is a valid control block that the
  // receive state machine takes as an error: counted or not is the PCS's reading).
  longint unsigned stat_base[256];
  longint unsigned stat_model_base[256];
  int unsigned stat_phy_base = 0;
  bit stat_marked = 0;
  int idle_col_tol = 16;
  longint unsigned stat_pcs_exp[4] = '{0, 0, 0, 0};  // PCS events a test injected

  task stat_mark();
    env.stat.read_all(0, stat_base);
    stat_model_base = env.model.stat.cnt;
    stat_phy_base   = env.model.rx_phy_err_frames;
    stat_marked     = 1;
  endtask

  task check_stats();
    longint unsigned cur[256], got[256], want[256];
    if (!stat_marked) begin
      error("check_stats without a baseline (stat_mark)");
      return;
    end
    env.resolve_rx_queue();
    env.stat.read_all(0, cur);
    foreach (cur[i]) begin
      got[i]  = cur[i] - stat_base[i];
      want[i] = env.model.stat.cnt[i] - stat_model_base[i];
    end
    compare_stats(got, want, env.model.rx_phy_err_frames - stat_phy_base, 4'hF, "");
  endtask

  // Compare the design's counts with the model's, counter by counter, in the banks of
  // bank_mask, with the tolerances above, for every counter the model counts
  // (vg_stat_model::modelled); n_phy: frames with /E/ in the interval.
  function void compare_stats(const ref longint unsigned got[256],
                              const ref longint unsigned want[256], input int unsigned n_phy,
                              bit [3:0] bank_mask, string what);
    int unsigned bad = 0, n = 0;
    int i_ins = vg_stat_model::idx(vg_stat_model::BANK_PORT, vg_stat_model::P_IDLE_INS);
    int i_del = vg_stat_model::idx(vg_stat_model::BANK_PORT, vg_stat_model::P_IDLE_DEL);
    int i_fcs = vg_stat_model::idx(vg_stat_model::BANK_EMAC, vg_stat_model::RX_FCS_ERR);
    int i_pcs = vg_stat_model::idx(vg_stat_model::BANK_PORT, vg_stat_model::P_PCS_ERR_BLOCKS);
    for (int i = 0; i < 256; i++) begin
      bit ok;
      if (!vg_stat_model::modelled(i) || !bank_mask[i/64]) continue;
      n++;
      if (i == i_ins || i == i_del) ok = got[i] <= longint'(idle_col_tol);
      else if (i == i_fcs) ok = got[i] >= want[i] && got[i] <= want[i] + n_phy;
      else if (i == i_pcs) ok = got[i] >= stat_pcs_exp[0] && got[i] <= stat_pcs_exp[0] + n_phy;
      else if (i >= i_pcs + 1 && i <= i_pcs + 3) ok = got[i] == stat_pcs_exp[i-i_pcs];
      else ok = got[i] == want[i];
      if (!ok) begin
        bad++;
        error($sformatf(
              "%scounter %0d (%s): %0d, model %0d",
              what,
              i,
              vg_stat_model::name_of(
                  i
              ),
              got[i],
              want[i]
              ));
      end
    end
    collect(env.stat.errors, {"statistics window: ", env.stat.first_error});
    env.stat.errors = 0;
    $display("[%0t] %s: %s%0d statistics counters compared with the model, %0d differ", $realtime,
             name, what, n, bad);
  endfunction

  // Default set-up in SerDes loopback at a random bit offset, link up, counter baseline.
  task start_loopback(int max_frame = 1518);
    default_cfg(max_frame);
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    stat_mark();
  endtask

  // Far-end frame with at most four waiting; far_drain: the far end idle, then drain.
  task far_paced(vg_frame f);
    env.send_far(f);
    while (env.far.mb.num() > 4) wait_core(16);
  endtask

  task far_drain();
    while (!env.far.is_idle()) wait_core(16);
    drain();
  endtask

  // ---- flow control registers ----
  task program_fc();
    vg_mac_cfg c = env.cfg;
    env.wr(R_MAC_ADDR_LO, c.mac_addr[31:0]);
    env.wr(R_MAC_ADDR_HI, {16'h0, c.mac_addr[47:32]});
    env.wr(SPEC_FC_PRIO_CLASS, c.fc_prio_class_word());
    env.wr(SPEC_FC_REFRESH, {16'h0, c.fc_refresh});
    for (int p = 0; p < 8; p++) env.wr(SPEC_FC_QUANTA + 16'(4 * p), {16'h0, c.fc_quanta[p]});
    for (int k = 0; k < num_classes; k++) begin
      env.wr(SPEC_FC_XOFF + 16'(4 * k), {16'h0, c.fc_xoff[k]});
      env.wr(SPEC_FC_XON + 16'(4 * k), {16'h0, c.fc_xon[k]});
    end
    env.wr(SPEC_FC_CTRL, c.fc_ctrl_word());
  endtask

  // TX two-step timestamps: exactly one completion per transmitted frame that asked for one,
  // in the order the frames ended on the line (request IDs, from the line scoreboard's
  // matched frames), each without an error code;
  // a frame that was allowed to go missing may have one too (it can have started on the
  // line before it was lost); every requesting frame the model discards has one with error
  // code 1, in host order among those. The completion times are checked by the PTP tests.
  localparam int TS_CPL_ID_LSB = 80;  // completion layout: request ID in [87:80]
  localparam int TS_CPL_ERR_LSB = 99;  // error code in [101:99]
  // Requesting frames that a test made end in error on the line or lose their
  // continuation: {code 2 or 5, ID}, in the order of their ends; their completions come
  // with that code in this order among themselves (their place among the others is the
  // test's to check).
  bit [10:0] ts_err_end[$];

  function void check_ts_completions();
    int       j = 0;
    bit [7:0] want[$];
    bit [7:0] lost[$] = env.tx_sb.ts_ids_lost;
    int       jd = 0;
    int       je = 0;
    env.tx_sb.ts_ids_by_end(want);
    foreach (env.ts.cpl[i]) begin
      bit [7:0] id = env.ts.cpl[i][TS_CPL_ID_LSB+:8];
      int       k[$];
      if (env.ts.cpl[i][TS_CPL_ERR_LSB+:3] == 3'd1) begin
        while (jd < env.ts_ids_disc.size() && id != env.ts_ids_disc[jd][7:0] &&
               env.ts_ids_disc[jd][8])
        jd++;
        if (jd < env.ts_ids_disc.size() && id == env.ts_ids_disc[jd][7:0]) begin
          jd++;
          continue;
        end
        collect(1, $sformatf("discard completion %0d has ID %02h, no discarded request next", i,
                             id));
        return;
      end
      if (je < ts_err_end.size() && {env.ts.cpl[i][TS_CPL_ERR_LSB+:3], id} == ts_err_end[je])
      begin
        je++;
        continue;
      end
      // IDs may repeat: a completion with an error code is first taken as that of a frame
      // allowed to go missing
      if (env.ts.cpl[i][TS_CPL_ERR_LSB+:3] != 3'd0) begin
        k = lost.find_first_index(x) with (x == id);
        if (k.size() != 0) begin
          lost.delete(k[0]);
          continue;
        end
      end
      if (j < want.size() && id == want[j]) begin
        if (env.ts.cpl[i][TS_CPL_ERR_LSB+:3] != 3'd0)
          collect(1, $sformatf("completion %0d (ID %02h) of a transmitted frame has code %0d", i,
                               id, env.ts.cpl[i][TS_CPL_ERR_LSB+:3]));
        j++;
        continue;
      end
      k = lost.find_first_index(x) with (x == id);
      if (k.size() != 0) begin
        lost.delete(k[0]);
        continue;
      end
      collect(
          1, $sformatf(
          "timestamp completion %0d has ID %02h, which no transmitted frame asked for next", i, id
          ));
      begin
        string w = "";
        string c = "";
        for (int m = j; m < want.size() && m < j + 6; m++) w = {w, $sformatf(" %02h", want[m])};
        for (int m = i; m < env.ts.cpl.size() && m < i + 6; m++)
          c = {c, $sformatf(" %02h/%0d", env.ts.cpl[m][TS_CPL_ID_LSB+:8],
                            env.ts.cpl[m][TS_CPL_ERR_LSB+:3])};
        $display("timestamp completions from %0d:%s; transmitted requests expected next:%s", i, c,
                 w);
      end
      return;
    end
    if (j != want.size())
      collect(1, $sformatf("%0d transmitted frames asked for a timestamp, %0d completions came",
                           want.size(), j));
    if (je != ts_err_end.size())
      collect(1, $sformatf("%0d frames ended in error or lost their continuation, %0d completions",
                           ts_err_end.size(), je));
    for (int m = jd; m < env.ts_ids_disc.size(); m++)
      if (!env.ts_ids_disc[m][8]) begin
        collect(1, $sformatf("discarded request ID %02h has no completion",
                             env.ts_ids_disc[m][7:0]));
        return;
      end
    $display("timestamp completions: %0d, for %0d transmitted frames that asked for one",
             env.ts.cpl.size(), want.size());
  endfunction

  // ---- buffer conservation ----
  // After the final drain every cell of both packet buffers is free again: the TX count
  // from the register TXQ_FREE_CELLS, the RX count from the register RX_FREE_CELLS once
  // the top level drives it, until then from the RX buffer's sts_free_cells_o. The
  // counts may trail the last frame by a few cycles, so they are polled for a while.
  task check_buffers_free(int timeout = 20000);
    int tx_cells = cfg_tx_buf_bytes / cfg_cell_bytes;
    int rx_cells = cfg_rx_buf_bytes / cfg_cell_bytes;
    bit [31:0] tx_free, rx_free;
    longint t0 = ctl.core_cycles;
    do begin
      env.rd(R_TXQ_FREE_CELLS, tx_free);
      env.rd(R_RX_FREE_CELLS, rx_free);
      if (tx_free == 32'(tx_cells) && rx_free == 32'(rx_cells)) break;
      wait_core(256);
    end while (ctl.core_cycles - t0 < timeout);
    $display("[%0t] %s: end of test, TX buffer %0d of %0d cells free, RX buffer %0d of %0d",
             $realtime, name, tx_free, tx_cells, rx_free, rx_cells);
    if (tx_free != 32'(tx_cells))
      error($sformatf(
            "TXQ_FREE_CELLS = %0d after the drain, expected every cell (%0d)", tx_free, tx_cells));
    if (rx_free != 32'(rx_cells))
      error($sformatf(
            "RX free cells = %0d after the drain, expected every cell (%0d)", rx_free, rx_cells));
  endtask

  // ---- report ----
  function void collect(int unsigned n, string s);
    if (n != 0) begin
      errors += n;
      if (first_error == "") first_error = s;
    end
  endfunction

  task report_and_finish(bit watchdog, string why);
    if (finished) return;
    finished = 1;
    if (watchdog) error(why);
    else if (check_free_cells) check_buffers_free();
    env.tx_sb.final_check();
    env.rx_sb.final_check();
    collect(env.tx_sb.errors, env.tx_sb.first_error);
    collect(env.rx_sb.errors, env.rx_sb.first_error);
    collect(env.mon.errors, {"line monitor: ", env.mon.first_error});
    collect(env.mm_errors, env.mm_first_error);
    collect(env.sink.errors, {"host RX: ", env.sink.first_error});
    collect(env.apb.errors, {"APB: ", env.apb.first_error});
    collect(env.apb_errors, env.first_apb_error);
    check_ts_completions();
    $display("%s", env.tx_sb.summary());
    $display("%s", env.rx_sb.summary());
    $display("line monitor: %0d blocks, %0d frames, %0d FCS errors, %0d LF / %0d RF ordered sets",
             env.mon.blocks, env.mon.frames, env.mon.fcs_errors, env.mon.lf_count,
             env.mon.rf_count);
    $display("host: %0d frames sent, %0d received; %0d core cycles", env.src.sent, env.sink.frames,
             ctl.core_cycles);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", name, errors, first_error);
      $fatal(1, "test %s failed", name);
    end
  endtask
endclass
