// Statistics of received frames cut at the maximum length, through both MACs (far-end
// mode, MM_CTRL.PMAC_EN; RX MAC page: "For a preemptable frame cut at the maximum the
// record comes with its reassembly-error beat, and its length is that beat's length (the
// reassembled octets) plus the octets of the cut fragment beyond the cut"; an express
// frame cut the same way is recorded with all its octets). For each MAX_FRAME_LEN of a
// sweep (955, 1066 and 1000..1007, so that the maximum's last octet falls on every lane of
// a word) the far end sends, from constrained-random vg_mm_cut_item items: a preemptable
// frame longer than the maximum as two fragments with the maximum inside the final one
// (at 955 first a 1512-octet frame), one as a single START mPacket (at 955 first 1459
// octets) and an express frame cut the same way. The design's eMAC and pMAC banks (every
// counter: etherStatsPkts, etherStatsOctets, FrameTooLongErrors, the size histogram, ...)
// must change by what the statistics model (vg_stat_model, the pMAC bank for the
// preemptable frames) counts for the frames as sent, every octet of each; at 955 the
// three named frames are also measured one at a time. Every host RX frame by the
// scoreboard.
// Runs as top_gw10_mm_rx_cut and top_sp10_mm_rx_cut (+far).
class vg_mm_cut_item;
  int max_frame = 1518;
  int top_len = 1518;  // longest frame sent (octets with the FCS)
  rand int unsigned len_two;  // octets with the FCS
  rand int unsigned cut_two;  // mData octets of the first fragment
  rand int unsigned len_one;
  rand int unsigned len_exp;
  rand int unsigned kind;  // destination: station/table unicast, multicast, broadcast

  constraint c_len {
    len_two inside {[max_frame + 1 : top_len]};
    len_one inside {[max_frame + 1 : top_len]};
    len_exp inside {[max_frame + 1 : top_len]};
  }
  // the first fragment at least 60 mData octets; the maximum's last octet (offset
  // max_frame - 1) in the final fragment, which keeps at least 64 octets with the FCS
  constraint c_cut {
    cut_two inside {[60 : max_frame - 1]};
    len_two - cut_two >= 64;
  }
  constraint c_kind {kind < 3;}
endclass

class vg_test_mm_rx_cut extends vg_test_mm_base;
  int maxes[$] = '{955, 1066, 1000, 1001, 1002, 1003, 1004, 1005, 1006, 1007};
  int per_phase = 2;  // items per maximum
  vg_stat_model own;  // counts of the frames sent, per MAC bank
  int smd_next = 0;

  function new(string n);
    super.new(n);
    own = new();
  endfunction

  // Far-end preemptable frame of n octets with the FCS; cut: mData octets of the first
  // fragment (0: one START mPacket).
  function void far_pmac(int n, int cut, int kind);
    vg_frame      f = make_frame(n - 4, kind, 0, -1);
    vg_mpacket    mp[$];
    int           cuts[$];
    byte unsigned d[$];
    if (cut > 0) cuts.push_back(cut);
    env.mm_rx.fragments(f.data, cuts, smd_next, mp);
    smd_next = (smd_next + 1) & 3;
    foreach (mp[i]) env.send_far_mp(mp[i]);
    d = f.data;
    vg_crc::append_fcs(d);
    own.rx_frame(d, 1, 0, 0, 0, 0, 0, 1);
  endfunction

  function void far_emac(int n, int kind);
    vg_frame      f = make_frame(n - 4, kind, 0, -1);
    byte unsigned d[$];
    env.send_far_mp(env.mm_rx.express(f.data));
    d = f.data;
    vg_crc::append_fcs(d);
    own.rx_frame(d, 1, 0, 0, 0, 0, 0, 0);
  endfunction

  // The counters of the eMAC and pMAC banks (the others read as 0).
  task read_mac_banks(output longint unsigned v[256]);
    foreach (v[i]) v[i] = 0;
    for (int i = 0; i < 128; i++) if (vg_stat_model::defined(i)) env.stat.read(i, 0, v[i]);
  endtask

  task far_wait_idle();
    while (!env.far.is_idle()) wait_core(64);
    wait_core(600);
  endtask

  // One frame alone: the change of etherStatsOctets of its bank against the model's.
  task one_frame(int n, int cut, bit pmac, string what);
    int b = pmac ? vg_stat_model::BANK_PMAC : vg_stat_model::BANK_EMAC;
    int i = vg_stat_model::idx(b, vg_stat_model::RX_ALL_OCTETS);
    longint unsigned v0, v1, m0 = own.cnt[i];
    env.stat.read(i, 0, v0);
    if (pmac) far_pmac(n, cut, 0);
    else far_emac(n, 0);
    far_wait_idle();
    env.stat.read(i, 0, v1);
    $display("[%0t] %s: MAX_FRAME_LEN %0d, %s: %s etherStatsOctets +%0d, model +%0d", $realtime,
             name, own.max_frame_len, what, pmac ? "pMAC" : "eMAC", v1 - v0, own.cnt[i] - m0);
    if (v1 - v0 != own.cnt[i] - m0)
      error($sformatf("MAX_FRAME_LEN %0d, %s: %s etherStatsOctets +%0d, model +%0d",
                      own.max_frame_len, what, pmac ? "pMAC" : "eMAC", v1 - v0, own.cnt[i] - m0));
  endtask

  task phase(int mx);
    vg_mm_cut_item   it = new();
    longint unsigned c0[256], c1[256], got[256], want[256];
    longint unsigned m0[256];
    env.cfg.max_frame_len = mx;
    own.max_frame_len     = mx;
    env.program_cfg();
    wait_core(200);
    read_mac_banks(c0);
    m0           = own.cnt;
    it.max_frame = mx;
    it.top_len   = (cfg_rx_buf_bytes < 16384) ? 1518 : 1522;
    if (mx == 955) begin
      // the cases of the RX MAC page's rule, each measured alone: 1512 octets in two
      // fragments, 1459 in one START, and an express frame of 1512
      one_frame(1512, 700, 1, "a 1512-octet preemptable frame in two fragments");
      one_frame(1459, 0, 1, "a 1459-octet preemptable frame in one START mPacket");
      one_frame(1512, 0, 0, "a 1512-octet express frame");
    end
    for (int i = 0; i < per_phase; i++) begin
      if (!it.randomize()) error("vg_mm_cut_item randomize failed");
      far_pmac(int'(it.len_two), int'(it.cut_two), int'(it.kind));
      far_pmac(int'(it.len_one), 0, int'(it.kind));
      far_emac(int'(it.len_exp), int'(it.kind));
      while (env.far.mp_mb.num() > 6) wait_core(32);
    end
    far_wait_idle();
    read_mac_banks(c1);
    foreach (c1[i]) begin
      got[i]  = c1[i] - c0[i];
      want[i] = own.cnt[i] - m0[i];
    end
    compare_stats(got, want, 0, 4'b0011, $sformatf("MAX_FRAME_LEN %0d: ", mx));
  endtask

  virtual task body();
    env.start_far_sent();
    default_cfg();
    reset_dut();
    bring_up();
    verify_en = 0;
    tx_en     = 0;
    mm_setup();
    foreach (maxes[i]) phase(maxes[i]);
    drain();
  endtask
endclass
