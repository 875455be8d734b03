// Top-level environment: agents, line monitor, SerDes model, far-end transmitter,
// reference model, scoreboards and coverage, and the routing between them.
//   host TX frame -> model.tx_expect -> TX scoreboard (line side, any class)
//   line monitor frame -> TX scoreboard; in loopback also -> model.rx_expect -> RX scoreboard
//   far-end frame -> model.rx_expect -> RX scoreboard, and out of the far-end transmitter
//   host RX frame -> RX scoreboard (per class, with TDEST, TUSER length and status)
// A host RX expectation also passes the model's tail-drop check against the frames still
// queued for the host (the expected frames not yet delivered).
// Flow control and statistics: every frame the far end has sent (its /T/) and every frame
// of the loopback goes to the flow control model at that core cycle; with fc_tx_watch set,
// the MAC control frames the block sends on the TX line go to fc_tx_q (with their /S/
// core cycle) and to the statistics model instead of the line scoreboard.
// While `disturb` is set (errors, loss of signal, reset), new expectations are marked
// may_drop: they may be lost, but a frame that arrives must still be intact and in order.
class vg_env;
  virtual vg_axis_tx_if tx_vif;
  virtual vg_axis_rx_if rx_vif;
  virtual vg_axis_rx_if ts_vif;
  virtual vg_apb_if apb_vif;
  virtual vg_pma_if pma_vif;
  virtual vg_ctl_if ctl;
  int num_classes;
  int host_bytes;
  bit far_mode;
  bit rate_25g;
  vg_mac_cfg cfg;
  vg_ref_model model;
  vg_axis_src src;
  vg_axis_sink sink;
  vg_ts_sink ts;
  // {may be lost, ID} of the requesting host frames the model discards, in host order
  bit [8:0] ts_ids_disc[$];
  vg_apb_master apb;
  vg_stat_access stat;
  vg_line_monitor mon;
  vg_far_end_tx far;
  vg_serdes_model serdes;
  vg_scoreboard tx_sb;
  vg_scoreboard rx_sb;
  vg_coverage cov;
  bit disturb = 0;
  bit rx_from_line = 1;  // loopback: RX expectations come from the TX line
  bit check_line = 1;  // host TX frames are checked on the TX line
  bit rx_from_model = 0;  // RX expectations from the model's line frame, not the monitor
  int unsigned tail_drops = 0;  // frames the model expects the RX buffer to drop
  int unsigned apb_errors = 0;
  string first_apb_error = "";
  // MAC merge (preemption tests, mm_start): the TX line carries mPackets
  vg_mm_model mm_tx;  // checks the TX line: fragments, counts, mCRC and FCS; continuations
  vg_mm_model mm_rx;  // the design's receive side: reassembly, errors, MAC merge counters
  bit mm_mode = 0;
  bit far_responder = 0;
  // host RX frames kept for a test that reads their TUSER (timestamp tests)
  bit keep_rx = 0;
  vg_frame rx_got[$];  // far end answers every VERIFY on the TX line with a RESPOND
  longint mm_verify_cyc[$];  // core cycles of the VERIFY and RESPOND mPackets on the TX line
  longint mm_respond_cyc[$];
  int mm_tx_smd = -1;  // frame count of the last SMD-S on the TX line (-1: not known)
  vg_mpacket mm_tx_frags[$];  // mPackets of the preemptable frame in progress on the TX line
  int unsigned mm_tx_fragmented = 0;  // frames sent in more than one fragment
  int unsigned mm_tx_whole = 0;  // preemptable frames sent as one START
  longint mm_last_express_cyc = -1;  // core cycle of the last EXPRESS /S/ on the TX line
  // core cycles of the /S/ of every preemptable mPacket and every express frame on the TX
  // line (the schedule tests check them against the hold windows)
  longint mm_p_start_cyc[$];
  longint mm_e_start_cyc[$];
  vg_mpacket mm_line_log[$];  // every mPacket of the TX line, while log_line is set
  int unsigned mm_errors = 0;
  string mm_first_error = "";
  // flow control and statistics
  bit fc_tx_watch = 0;
  vg_frame fc_tx_q[$];  // MAC control frames the block sent, line_start_bit = /S/ cycle
  longint fc_tx_cycle[$];  // their /S/ core cycles
  longint far_end_cycle[$];  // core cycle of each far-end frame's /T/, in sending order
  vg_frame far_sent[$];  // the far-end frames, in sending order
  vg_frame rxq_open[$];  // expected host RX frames the buffer may drop for room
  bit log_line = 0;  // keep every TX line frame (with its /S/ cycle) in line_log
  vg_frame line_log[$];

  function new(virtual vg_axis_tx_if txv, virtual vg_axis_rx_if rxv, virtual vg_axis_rx_if tsv,
               virtual vg_apb_if apbv, virtual vg_pma_if pmav, virtual vg_ctl_if c, int nc, int hb,
               bit fm, bit r25);
    tx_vif         = txv;
    rx_vif         = rxv;
    ts_vif         = tsv;
    apb_vif        = apbv;
    pma_vif        = pmav;
    ctl            = c;
    num_classes    = nc;
    host_bytes     = hb;
    far_mode       = fm;
    rate_25g       = r25;
    cfg            = new(nc);
    cfg.host_bytes = hb;
    model          = new(cfg);
    src            = new(tx_vif, hb);
    sink           = new(rx_vif, ctl, hb);
    ts             = new(ts_vif);
    apb            = new(apb_vif);
    stat           = new(apb, c);
    mon            = new(pma_vif, ctl);
    far            = new();
    serdes         = new(pma_vif, fm ? null : mon, far, fm);
    tx_sb          = new("line", 1, 0);
    rx_sb          = new("host RX", 0, 1);
    cov            = new();
    rx_from_line   = !fm;
    mm_tx          = new();
    mm_rx          = new();
    mm_tx.pmac_en  = 1;
  endfunction

  // Buffer geometry of the configuration, for the tail-drop and buffer-exhaustion model.
  function void set_geometry(int rx_buf, int cell_b);
    cfg.rx_buf_bytes = rx_buf;
    cfg.cell_bytes   = cell_b;
  endfunction

  task start();
    src.idle();
    apb.idle();
    fork
      src.run();
      sink.run();
      ts.run();
      serdes.run();
      route_line();
      route_rx();
    join_none
    if (far_mode)
      fork
        mon.run();
      join_none
  endtask

  // Host TX: expectation first, then the frame goes to the source.
  function void send_host(vg_frame f);
    vg_frame e = model.tx_expect(f);
    cov.frame(f, 0);
    // a requesting frame the queue manager discards: an error completion (code 1)
    // (it may be lost with the frame where the frame may be lost)
    if (e == null && f.tsreq) ts_ids_disc.push_back({disturb || f.may_drop, f.tsid});
    if (e != null && check_line) begin
      e.may_drop = disturb || f.may_drop;
      tx_sb.add(e);
    end
    if (e != null && rx_from_model) begin
      e.may_drop = disturb || f.may_drop;
      expect_rx(e);
    end
    void'(src.mb.try_put(f));
  endfunction

  // Far end: f carries its FCS (or a deliberately bad one). A frame with /E/ is expected
  // now (to keep the order) and decided when it has left the far end: the receiver ends it
  // at the error block (architecture, RX MAC: a control character ends the frame with
  // VG_RX_STAT_PHY_ERR), so the octets it gets are known only then (far_cut).
  function void send_far(vg_frame f);
    f.may_drop = f.may_drop || disturb;
    if (f.far_e_octet >= 0 && !far.keep_sent)
      $fatal(1, "vg_env: a frame with /E/ needs start_far_sent");
    if (f.far_e_octet >= 0) begin
      vg_frame r = model.rx_expect(f, 0);
      f.exp_rx = r;
      if (r != null) begin
        r.may_drop = disturb || f.may_drop;
        rx_sb.add(r);
      end
    end else expect_rx(f);
    void'(far.mb.try_put(f));
  endfunction

  // The far-end frame with /E/ has left: its octets up to the error block are what the
  // RX MAC receives; the model counts that frame and the expectation takes its octets.
  function void far_cut_frame(vg_frame f);
    vg_frame l = f.copy();
    vg_frame r;
    while (l.data.size() > f.far_cut) void'(l.data.pop_back());
    l.line_err = 1;
    r          = model.rx_expect(l, 1);
    if (r != null) model.stat.rx_queue(r.cls, r.rx_len, vg_stat_model::RXQ_QUEUED);
    if (f.exp_rx != null) begin
      if (r == null) f.exp_rx.may_drop = 1;
      else begin
        f.exp_rx.data           = r.data;
        f.exp_rx.rx_stat        = r.rx_stat;
        f.exp_rx.rx_len         = r.rx_len;
        f.exp_rx.rx_stat_ignore = r.rx_stat_ignore | 9'h003;  // FCS and runt of a cut frame
      end
    end
  endfunction

  function void expect_rx(vg_frame l, bit count = 1);
    vg_frame r = model.rx_expect(l, count);
    int      k = int'(model.filter_kind(l.data));
    cov.filter(k, r != null);
    if (r != null) begin
      int qc_hi, qc_lo, cells;
      vg_ref_model::taildrop_e td;
      rx_cell_bounds(r.cls, qc_hi, qc_lo, cells);
      td = model.taildrop(r.cls, r.len(), qc_hi, qc_lo, cells);
      if (td == vg_ref_model::TD_DROP) begin
        tail_drops++;
        if (count) model.stat.rx_queue(r.cls, r.rx_len, vg_stat_model::RXQ_ROOM);
        return;
      end
      if (count && td == vg_ref_model::TD_ACCEPT)
        model.stat.rx_queue(r.cls, r.rx_len, vg_stat_model::RXQ_QUEUED);
      else if (count) rxq_open.push_back(r);
      r.may_drop = disturb || l.may_drop || (td == vg_ref_model::TD_MAYBE);
      rx_sb.add(r);
    end
  endfunction

  // Bounds on the RX buffer's cells when a frame of class c is admitted, from the expected
  // host RX frames not yet delivered (each stored as the host gets it, in whole cells):
  // qc_hi, the cells of every such frame of class c; cells_hi, of every class; qc_lo, the
  // cells of the frames of class c the buffer surely took (may_drop clear: a frame that may
  // have been dropped holds no cell for sure and is not in the read path for sure), less
  // what the read side may already have taken out of the buffer (a cell is freed as its
  // last word is read): the oldest of them whole when a frame of class c is partly at the
  // host, and vg_ref_model::RX_READ_WORDS words of the next ones.
  function void rx_cell_bounds(int c, output int qc_hi, output int qc_lo, output int cells_hi);
    int wpc = cfg.cell_bytes / vg_ref_model::RX_WORD_BYTES;
    int budget = vg_ref_model::RX_READ_WORDS;
    bit at_host = sink.f != null && sink.f.cls == c;
    bit reading = 1;
    qc_hi    = 0;
    qc_lo    = 0;
    cells_hi = 0;
    foreach (rx_sb.q[k]) foreach (rx_sb.q[k][i]) cells_hi += model.cells_of(rx_sb.q[k][i].len());
    foreach (rx_sb.q[c][i]) begin
      int n = rx_sb.q[c][i].len();
      int fc = model.cells_of(n);
      int fw = (n + vg_ref_model::RX_WORD_BYTES - 1) / vg_ref_model::RX_WORD_BYTES;
      qc_hi += fc;
      if (rx_sb.q[c][i].may_drop) continue;
      if (at_host) at_host = 0;
      else if (reading && fw <= budget) budget -= fw;
      else if (reading) begin
        qc_lo += fc - budget / wpc;  // partly read: its whole cells read are free
        reading = 0;
      end else qc_lo += fc;
    end
  endfunction

  // The classifier decisions the model left open (the buffer may or may not have had
  // room): a frame delivered was queued, one that never came was dropped for room. Called
  // after the final drain.
  function void resolve_rx_queue();
    foreach (rxq_open[i])
    model.stat.rx_queue(
        rxq_open[i].cls, rxq_open[i].rx_len,
        rxq_open[i].delivered ? vg_stat_model::RXQ_QUEUED : vg_stat_model::RXQ_ROOM);
    rxq_open.delete();
  endfunction

  // Far-end frames as they leave the far end: the flow control model acts at that cycle.
  // Started by the tests that need it (start_far_sent), so that the other tests keep the
  // random sequence of their threads.
  task start_far_sent();
    if (far.keep_sent) return;
    far.keep_sent = 1;
    fork
      route_far_sent();
    join_none
  endtask

  task route_far_sent();
    forever begin
      @(posedge ctl.clk_core);
      while (far.sent_q.size() > 0) begin
        vg_frame f = far.sent_q.pop_front();
        far_end_cycle.push_back(ctl.core_cycles);
        far_sent.push_back(f);
        if (f.far_e_octet >= 0) far_cut_frame(f);
        fc_cover(model.fc.rx_frame(
                 f.data, vg_crc::fcs_ok(f.data) && f.far_e_octet < 0, ctl.core_cycles));
      end
    end
  endtask

  function void fc_cover(vg_fc_model::fc_kind_e k);
    case (k)
      vg_fc_model::FC_ACTED:
      cov.fsp_seen(model.fc.opcode == 16'h0001 ? EV_FSP_PAUSE_ACTED : EV_FSP_PFC_ACTED);
      vg_fc_model::FC_NOT_ACTED: cov.fsp_seen(EV_FSP_CTRL_NOT_ACTED);
      vg_fc_model::FC_UNSUP: cov.fsp_seen(EV_FSP_CTRL_UNSUP);
      default: ;
    endcase
  endfunction

  // A MAC control frame the block sent (fc_tx_watch): kept for the test, counted.
  function void fc_tx_frame(vg_frame l);
    fc_tx_q.push_back(l);
    fc_tx_cycle.push_back(ctl.core_cycles);
    model.stat.tx_frame(l.data, 7, 1, 1);
  endfunction

  task route_line();
    vg_frame l;
    forever begin
      mon.mb.get(l);
      cov.frame(l, 1);
      if (log_line) line_log.push_back(l);
      if (fc_tx_watch && vg_fc_model::is_ctrl(l.data)) begin
        fc_tx_frame(l);
        continue;
      end
      if (check_line) tx_sb.check(l);
      if (rx_from_line) begin
        l.may_drop = disturb;
        l.cls      = 0;
        void'(model.fc.rx_frame(l.data, l.line_fcs_ok && !l.line_err, ctl.core_cycles));
        expect_rx(l);
      end
    end
  endtask

  task route_rx();
    vg_frame f;
    forever begin
      sink.mb.get(f);
      cov.frame(f, 2);
      rx_sb.check(f);
      if (keep_rx) rx_got.push_back(f);
    end
  endtask

  // ---- register access ----
  task wr(bit [15:0] a, bit [31:0] d);
    bit e;
    apb.write(a, d, e);
    if (e) begin
      apb_errors++;
      if (first_apb_error == "") first_apb_error = $sformatf("PSLVERR on write to 0x%04h", a);
      $display("[%0t] ERROR APB: PSLVERR on write to 0x%04h", $realtime, a);
    end
  endtask

  task rd(bit [15:0] a, output bit [31:0] d);
    bit e;
    apb.read(a, d, e);
    if (e) begin
      apb_errors++;
      if (first_apb_error == "") first_apb_error = $sformatf("PSLVERR on read of 0x%04h", a);
      $display("[%0t] ERROR APB: PSLVERR on read of 0x%04h", $realtime, a);
    end
  endtask

  // ---- statistics counters through the register window ----
  // One counter: STAT_INDEX, then STAT_DATA_LO (the read) and STAT_DATA_HI.
  task rd_stat(int idx, output longint unsigned v);
    bit [31:0] lo;
    bit [31:0] hi;
    wr(R_STAT_INDEX, 32'(idx));
    rd(R_STAT_DATA_LO, lo);
    rd(R_STAT_DATA_HI, hi);
    v = {hi, lo};
  endtask

  // The statistics counters (index 64 x bank + n, statistics unit page) summed by a C_* name.
  static function void cnt_indices(int c, ref int q[$]);
    q.delete();
    case (c)
      C_TX_FRAMES: q = '{0, 64};
      C_TX_BYTES: for (int k = 0; k < 8; k++) q.push_back(128 + 4 * k + 1);
      C_TX_FAULT_DROP: q = '{197};
      C_TXQ_DROP_LEN: q = '{192};
      C_TXQ_DROP_KEEP: q = '{193};
      C_TXQ_DROP_DEST: q = '{194};
      C_TXQ_DROP_QUOTA: q = '{195};
      C_TXQ_CT_ERR: q = '{196};
      C_RX_OK: q = '{7, 71};
      C_RX_FCS_ERR: q = '{11, 75, 19, 83};
      C_RX_RUNT: q = '{18, 82, 19, 83};
      C_RX_OVERSIZE: q = '{20, 84, 21, 85};
      C_RX_PHY_ERR: q = '{14, 78};
      C_RX_DROP_FILTER: q = '{198};
      C_RX_DROP_BAD: q = '{200};
      C_RX_DROP_TAIL: q = '{199};
      C_PCS_ERR_BLOCKS: q = '{202};
      C_PCS_BAD_SH: q = '{203};
      C_PCS_LOCK_LOSS: q = '{204};
      C_PCS_HI_BER: q = '{205};
      C_MM_ASSY_ERR: q = '{206};
      C_MM_SMD_ERR: q = '{207};
      C_MM_ASSY_OK: q = '{208};
      C_MM_FRAG_RX: q = '{209};
      C_MM_FRAG_TX: q = '{210};
      C_MM_HOLD: q = '{211};
      C_RA_IDLE_INS: q = '{212};
      C_RA_IDLE_DEL: q = '{213};
      default: $fatal(1, "vg_env: unknown counter %0d", c);
    endcase
  endfunction

  // A named counter; the 32-bit form truncates as the per-unit counters wrapped.
  task rd_cnt64(int c, output longint unsigned v);
    int              q[$];
    longint unsigned x;
    cnt_indices(c, q);
    v = 0;
    foreach (q[i]) begin
      rd_stat(q[i], x);
      v += x;
    end
  endtask

  task rd_cnt(int c, output bit [31:0] v);
    longint unsigned x;
    rd_cnt64(c, x);
    v = x[31:0];
  endtask

  // Program the MAC and filter registers from cfg.
  task program_cfg();
    wr(R_MAC_CTRL, cfg.mac_ctrl_word());
    wr(R_MAX_FRAME_LEN, 32'(cfg.max_frame_len));
    wr(R_RX_DEFAULT_CLASS, 32'(cfg.default_class));
    wr(R_RX_PCP_MAP, cfg.pcp_map_word());
    for (int i = 0; i < 8; i++) wr(R_RX_MCAST_HASH + 16'(4 * i), cfg.mcast_hash[32*i+:32]);
    // RX_QUOTA counts cells: the threshold is rounded up to whole cells, in the model too
    for (int c = 0; c < num_classes; c++) begin
      int cells = (cfg.taildrop_bytes[c] + cfg.cell_bytes - 1) / cfg.cell_bytes;
      cfg.taildrop_bytes[c] = cells * cfg.cell_bytes;
      wr(R_RX_QUOTA + 16'(4 * c), 32'(cells));
    end
    for (int i = 0; i < 16; i++) begin
      wr(R_RX_UCAST_LO + 16'(8 * i), cfg.ucast_addr[i][31:0]);
      wr(R_RX_UCAST_HI + 16'(8 * i), {cfg.ucast_valid[i], 15'h0, cfg.ucast_addr[i][47:32]});
    end
  endtask

  // ---- MAC merge ----
  function void mm_error(string s);
    mm_errors++;
    if (mm_first_error == "") mm_first_error = s;
    $display("[%0t] ERROR MAC merge: %s", $realtime, s);
  endfunction

  // The MAC merge models as MM_CTRL sets the block: the TX model's addFragSize, tx-enabled,
  // verify-enabled and verifyTime, the RX model's pMAC enable and addFragSize; padding as
  // the framer's.
  function void mm_models_cfg(int add_frag, bit tx_en, bit verify_en, int verify_time_ms,
                              bit pmac_en);
    mm_tx.add_frag       = add_frag;
    mm_tx.tx_en          = tx_en;
    mm_tx.verify_en      = verify_en;
    mm_tx.verify_time_ms = verify_time_ms;
    mm_tx.pad_en         = cfg.pad_en;
    mm_rx.pmac_en        = pmac_en;
    mm_rx.add_frag       = add_frag;
    mm_rx.pad_en         = cfg.pad_en;
  endfunction

  // From now on the line monitor decodes mPackets and one process takes every mPacket of
  // the TX line in line order.
  task mm_start();
    mm_mode       = 1;
    mon.mm_enable = 1;
    fork
      route_mpackets();
    join_none
  endtask

  task route_mpackets();
    vg_mpacket m;
    forever begin
      mon.mp_mb.get(m);
      mm_line(m);
    end
  endtask

  // A frame (octets with the FCS) as the line or the receive model produced it.
  function vg_frame mm_frame(const ref byte unsigned d[$], input bit err);
    vg_frame l = new();
    l.data        = d;
    l.line_err    = err;
    l.line_fcs_ok = vg_crc::fcs_ok(l.data);
    return l;
  endfunction

  // Fragment sizes of a preemptable frame sent on the TX line (architecture, TX MAC merge:
  // minimum fragment (1 + addFragSize) x 64 octets with the mCRC; final fragment 64).
  function void mm_tx_sizes();
    int n = mm_tx_frags.size();
    for (int i = 0; i < n - 1; i++)
    if (mm_tx_frags[i].mdata.size() < mm_tx.min_frag_mdata())
      mm_error($sformatf(
               "TX line: fragment %0d of %0d has %0d mData octets, minimum %0d",
               i,
               n,
               mm_tx_frags[i].mdata.size(),
               mm_tx.min_frag_mdata()
               ));
    if (n > 1 && mm_tx_frags[n-1].mdata.size() < vg_mm_model::MIN_FINAL_MDATA)
      mm_error($sformatf(
               "TX line: final fragment has %0d mData octets", mm_tx_frags[n-1].mdata.size()));
    if (n > 1) mm_tx_fragmented++;
    else mm_tx_whole++;
  endfunction

  // One mPacket of the TX line.
  function void mm_line(vg_mpacket m);
    vg_frame l;
    if (log_line) mm_line_log.push_back(m);
    case (m.kind)
      vg_mpacket::MP_VERIFY: begin
        mm_verify_cyc.push_back(m.s_cycle);
        if (far_mode && far_responder) send_far_mp(mm_tx.verify_mpacket(1));
      end
      vg_mpacket::MP_RESPOND: mm_respond_cyc.push_back(m.s_cycle);
      vg_mpacket::MP_START, vg_mpacket::MP_CONT: begin
        mm_tx.rx_mpacket(m);
        if (mm_tx.out_why != "" || mm_tx.prev_discard)
          mm_error({"TX line: ", mm_tx.out_why, ": ", m.describe()});
        mm_p_start_cyc.push_back(m.s_cycle);
        if (m.kind == vg_mpacket::MP_START) begin
          if (mm_tx_smd >= 0 && m.smd_idx != ((mm_tx_smd + 1) & 3))
            mm_error($sformatf("TX line: SMD-S%0d after SMD-S%0d", m.smd_idx, mm_tx_smd));
          mm_tx_smd = m.smd_idx;
          mm_tx_frags.delete();
        end else mm_tx.c_frag_tx++;
        mm_tx_frags.push_back(m);
        if (mm_tx.out_frame) begin
          mm_tx_sizes();
          l                = mm_frame(mm_tx.out_data, !mm_tx.out_good);
          l.line_start_bit = mm_tx_frags[0].s_bit;  // the frame starts with its first fragment
          l.t_start        = mm_tx_frags[0].t_start;
          l.t_end          = m.t_end;
          cov.frame(l, 1);
          if (check_line) tx_sb.check(l);
        end
      end
      default: begin
        // express frames (and anything the monitor could not place)
        byte unsigned d[$];
        if (m.kind == vg_mpacket::MP_EXPRESS) begin
          mm_last_express_cyc = m.s_cycle;
          mm_e_start_cyc.push_back(m.s_cycle);
        end
        m.body(d);
        l                = mm_frame(d, m.err || m.kind != vg_mpacket::MP_EXPRESS);
        l.line_start_bit = m.s_bit;
        l.t_start        = m.t_start;
        l.t_end          = m.t_end;
        cov.frame(l, 1);
        if (check_line) tx_sb.check(l);
      end
    endcase
    // in loopback the design receives what it sends
    if (rx_from_line) mm_receive(m);
  endfunction

  // The design's receive side takes mPacket m: expected host RX frames from the model.
  function void mm_receive(vg_mpacket m);
    vg_frame l;
    mm_rx.rx_mpacket(m);
    if (!mm_rx.out_frame) return;
    l          = mm_frame(mm_rx.out_data, m.err && mm_rx.out_ctx == 0);
    l.may_drop = disturb;
    l.cls      = 0;
    if (mm_rx.out_discard) l.data.push_back(8'h00);  // never a good FCS: a bad frame
    expect_rx(l);
  endfunction

  // Far end sends mPacket m: the design's receive side is modelled in sending order.
  function void send_far_mp(vg_mpacket m);
    mm_receive(m);
    void'(far.mp_mb.try_put(m));
  endfunction

  // Every expectation still pending may now be lost (a disturbance started).
  function void mark_pending_may_drop();
    foreach (tx_sb.q[c]) foreach (tx_sb.q[c][i]) tx_sb.q[c][i].may_drop = 1;
    foreach (rx_sb.q[c]) foreach (rx_sb.q[c][i]) rx_sb.q[c][i].may_drop = 1;
  endfunction
endclass
