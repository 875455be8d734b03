// txfr_test_mpkt: every mPacket kind through the TX framer (IEEE 802.3 Clause 99 mPacket
// formats): EXPRESS frames; preemptable frames as one START (all four SMD-S frame counts,
// short ones padded) or cut into a START and up to seven CONT fragments (SMD-C of the same
// frame count, fragment counts wrapping past 3), with express frames sent between the
// fragments; fragment ends on and off beat boundaries; VERIFY and RESPOND (60 zero
// octets, as the merge sends them); /E/ endings on express and final fragments.
// Every line octet, the mCRC of each non-final fragment (zlib crc32 of the frame so far
// with the mCRC rule of the reference model), the final FCS over the whole frame, the
// deficit idle count placement and the statistics records are checked (one record per
// EXPRESS frame and per final fragment, the octets of the whole frame without mCRCs,
// VERIFY and RESPOND without a record).
class txfr_test_mpkt extends txfr_test_base;
  int n_frames = 260;
  int smd_next;
  int kinds[6];
  int max_frags;

  function new(string name, virtual txfr_if vif);
    txfr_test_mpkt_drv d;
    super.new(name, vif);
    d   = new(vif);
    drv = d;
  endfunction

  function txfr_test_mpkt_frame mk(int n);
    txfr_test_mpkt_frame f = new();
    f.fill(n, ($urandom % 6) == 0);
    f.pad_en = vif.pad_en;
    return f;
  endfunction

  virtual function void put(txfr_test_mpkt_frame f);
    kinds[int'(f.kind)]++;
    send(f);
  endfunction

  function void express(bit allow_err = 1'b1);
    txfr_test_mpkt_frame f = mk(1 + ($urandom % 600));
    f.kind = vg_mpacket::MP_EXPRESS;
    f.err  = allow_err && ($urandom % 20) == 0;
    put(f);
  endfunction

  function void verify(bit respond);
    txfr_test_mpkt_frame f = new();
    repeat (60) f.payload.push_back(8'h00);
    f.pad_en = vif.pad_en;
    f.kind   = respond ? vg_mpacket::MP_RESPOND : vg_mpacket::MP_VERIFY;
    // VERIFY and RESPOND carry final 0: they end with an mCRC (architecture, TX MAC merge)
    f.final_frag = 1'b0;
    put(f);
  endfunction

  // Cut points of a frame of n octets: k fragments that each keep the minimum fragment
  // (60 mData octets with add_frag 0, (1 + add) x 64 - 4 otherwise) and a final fragment of
  // at least 60 octets; on 8-octet boundaries or anywhere.
  function void cuts(int n, int add, ref int c[$]);
    vg_mm_model mm = new();
    int         start = 0;
    int         want = $urandom % 8;
    mm.add_frag = add;
    c.delete();
    for (int k = 0; k < want; k++) begin
      int lo = start + mm.min_frag_mdata();
      int hi = n - vg_mm_model::MIN_FINAL_MDATA;
      int p;
      if (lo > hi) break;
      p = lo + ($urandom % (((hi - lo) / 3) + 1));
      if ($urandom % 3 != 0) begin
        p = (p + 7) / 8 * 8;
        if (p > hi) break;
      end
      if (!mm.cut_ok(n, start, p)) break;
      c.push_back(p);
      start = p;
    end
  endfunction

  virtual function void preemptable();
    int                  n;
    int                  c  [$];
    byte unsigned        all[$];
    int                  start = 0;
    txfr_test_mpkt_frame proto;
    case ($urandom % 4)
      0:       n = 1 + ($urandom % 80);
      1:       n = 120 + ($urandom % 400);
      default: n = 400 + ($urandom % 1200);
    endcase
    proto = mk(n);
    all   = proto.payload;
    cuts(n, $urandom % 4, c);
    if (c.size() + 1 > max_frags) max_frags = c.size() + 1;
    for (int k = 0; k <= c.size(); k++) begin
      txfr_test_mpkt_frame f = new();
      int                  stop = (k < c.size()) ? c[k] : n;
      f.pad_en     = vif.pad_en;
      f.cls        = proto.cls;
      f.tsreq      = (k == 0) ? proto.tsreq : 1'b0;
      f.tsid       = proto.tsid;
      f.kind       = (k == 0) ? vg_mpacket::MP_START : vg_mpacket::MP_CONT;
      f.smd_idx    = smd_next;
      f.frag_cnt   = (k - 1) & 3;
      f.final_frag = (k == c.size());
      for (int i = 0; i < start; i++) f.prefix.push_back(all[i]);
      for (int i = start; i < stop; i++) f.payload.push_back(all[i]);
      f.err = f.final_frag && ($urandom % 25) == 0;
      put(f);
      start = stop;
      // express frames between the fragments of a preempted frame
      if (k < c.size()) repeat ($urandom % 3) express(1'b0);
    end
    smd_next = (smd_next + 1) & 3;
  endfunction

  task stimulus();
    smd_next = $urandom % 4;
    for (int phase = 0; phase < 2; phase++) begin
      drv.gap_min = 0;
      drv.gap_max = phase * 5;
      for (int i = 0; i < n_frames; i++) begin
        case ($urandom % 10)
          0, 1, 2: express();
          3:       verify($urandom % 2);
          default: preemptable();
        endcase
        while (drv.q.size() > 16) cycles(8);
      end
      drain();
    end
  endtask

  function void extra_checks();
    line_coverage();
    $display("%s", $sformatf(
        {"%s: mPackets sent EXPRESS %0d START %0d CONT %0d VERIFY %0d RESPOND ",
         "%0d, up to %0d fragments per frame"},
             name, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], max_frags));
    foreach (kinds[i])
    if (i < 5 && kinds[i] == 0) error($sformatf("no mPacket of kind %0d sent", i));
    if (max_frags < 6) error("no frame with more than five fragments (fragment count wrap)");
  endfunction
endclass
