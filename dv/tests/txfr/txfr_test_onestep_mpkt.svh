// txfr_onestep_mpkt: one-step Sync on the preemptable MAC. The mPacket mix of txfr_mpkt
// with one-step enabled, where half of the preemptable frames are one-step Syncs (tagged
// or not, 62 to 700 octets, host correctionField values for the carries), sent as one
// START or cut into a START of at least 64 octets (as the MAC merge cuts) and CONT
// fragments with express frames between them. The
// expected frame is rewritten with the egress time of its START's start-of-frame event
// (txfr_os_time; every mPacket has one), and the MAC merge model gives the START's mCRC
// and the final FCS over the rewritten octets; CONT fragments carry the rest unchanged.
class txfr_test_onestep_mpkt extends txfr_test_mpkt;
  int unsigned n_events = 0;  // start-of-frame events so far (one per mPacket)
  int n_os = 0;
  int n_os_cut = 0;

  function new(string name, virtual txfr_if vif);
    super.new(name, vif);
    n_frames = 160;
  endfunction

  virtual function void put(txfr_test_mpkt_frame f);
    n_events++;
    super.put(f);
  endfunction

  virtual function void preemptable();
    txfr_test_onestep helper;
    txfr_os_frame     proto;
    byte unsigned     all   [$];
    byte unsigned     os_all[$];
    int               c     [$];
    int               start = 0;
    int               n;
    int               len;
    if ($urandom % 2) begin
      super.preemptable();
      return;
    end
    helper = new("txfr_onestep_mpkt", vif);
    proto  = helper.os_frame(0, 1'($urandom));
    len = 62 + ($urandom % 640);
    while (proto.payload.size() < len) proto.payload.push_back(8'($urandom));
    all    = proto.payload;
    n      = all.size();
    os_all = all;
    // the START is the next mPacket put: its start-of-frame event is number n_events
    txfr_os_frame::rewrite(os_all, n_events);
    cuts(n, $urandom % 4, c);
    // the MAC merge cuts on whole 8-octet beats, so a first fragment holds at least 64
    // octets and with them every rewritten octet (up to octet 61); this bench's cuts may
    // fall anywhere
    if (c.size() > 0 && c[0] < 64) c.delete();
    n_os++;
    if (c.size() > 0) n_os_cut++;
    for (int k = 0; k <= c.size(); k++) begin
      txfr_os_mpkt_frame f = new();
      int                stop = (k < c.size()) ? c[k] : n;
      f.pad_en     = vif.pad_en;
      f.cls        = proto.cls;
      f.tsreq      = (k == 0) ? proto.tsreq : 1'b0;
      f.tsid       = proto.tsid;
      f.kind       = (k == 0) ? vg_mpacket::MP_START : vg_mpacket::MP_CONT;
      f.smd_idx    = smd_next;
      f.frag_cnt   = (k - 1) & 3;
      f.final_frag = (k == c.size());
      for (int i = 0; i < start; i++) begin
        f.prefix.push_back(all[i]);
        f.os_prefix.push_back(os_all[i]);
      end
      for (int i = start; i < stop; i++) begin
        f.payload.push_back(all[i]);
        f.os_payload.push_back(os_all[i]);
      end
      f.err = 1'b0;
      put(f);
      start = stop;
      if (k < c.size()) repeat ($urandom % 3) express(1'b0);
    end
    smd_next = (smd_next + 1) & 3;
  endfunction

  task stimulus();
    vif.onestep_en = 1'b1;
    super.stimulus();
  endtask

  function void extra_checks();
    super.extra_checks();
    $display("%s: %0d one-step Syncs on the preemptable MAC, %0d of them cut", name, n_os,
             n_os_cut);
    if (n_os_cut == 0) error("no one-step Sync cut into fragments");
  endfunction
endclass
