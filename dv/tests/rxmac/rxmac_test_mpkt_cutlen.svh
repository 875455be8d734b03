// rxmac_test_mpkt_cutlen: frame records of preemptable frames cut at the maximum (RX MAC
// unit page, "Frame record: size classes and frame too long"). In blocks of frames under
// one maximum (600 to 1599 octets, so every remainder modulo 8), preemptable frames longer
// than the maximum go as one START mPacket or in two to four fragments with the cut in the
// final one, mixed with frames within the maximum in one to four fragments. A cut frame's
// reassembly is discarded: the model is given its final fragment with a bad CRC, which it
// discards the same way. Each frame's record must give its length as received, destination
// address to FCS (every octet of the frame; the fragments' mCRCs are not frame octets),
// with TOO_LONG, REASM_ERR and PMAC for a cut frame and neither of the first two otherwise.
class rxmac_test_mpkt_cutlen extends rxmac_test_mpkt_base;
  int n_blocks = 10;
  int n_per_block = 24;
  // expected records, in frame order (one record per frame, context 1 only)
  int exp_len[$];
  bit exp_cut[$];
  int n_rec = 0;
  int n_cut_rec = 0;
  // record flag bits (architecture, "Statistics unit", RX frame record flags)
  localparam int RXF_PMAC = 12;
  localparam int RXF_REASM_ERR = 13;
  localparam int RXF_TOO_LONG = 14;

  function new(string name, virtual rxmac_test_mpkt_if vif);
    super.new(name, vif);
  endfunction

  function void check_record(int len, bit [14:0] fl);
    int    e_len;
    bit    e_cut;
    string what;
    if (exp_len.size() == 0) begin
      error($sformatf("record of %0d octets (flags %04h) with no frame expected", len, fl));
      return;
    end
    e_len = exp_len.pop_front();
    e_cut = exp_cut.pop_front();
    n_rec++;
    what = "whole";
    if (e_cut) begin
      n_cut_rec++;
      what = "cut";
    end
    if (len != e_len)
      error($sformatf("record length %0d, the %s frame has %0d octets", len, what, e_len));
    if (fl[RXF_TOO_LONG] != e_cut || fl[RXF_REASM_ERR] != e_cut || !fl[RXF_PMAC])
      error($sformatf("record flags %04h of a %s frame of %0d octets", fl, what, e_len));
  endfunction

  task watch_records();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.stat_valid === 1'b1)
        check_record(int'(vif.stat_len), vif.stat_flags);
    end
  endtask

  // Frame of n octets without its FCS; octets 12-13 are never the 802.1Q TPID (the maximum
  // of a tagged frame is 4 octets more).
  function void make_frame(int n, ref byte unsigned f[$]);
    f.delete();
    repeat (n) f.push_back(8'($urandom));
    f[12] = 8'h08;
    f[13] = 8'h00;
  endfunction

  // The model's copy of a cut final fragment: the same mPacket with a bad CRC.
  function vg_mpacket bad_copy(vg_mpacket m);
    vg_mpacket t = new();
    t.kind     = m.kind;
    t.smd_idx  = m.smd_idx;
    t.frag_cnt = m.frag_cnt;
    t.smd      = m.smd;
    t.err      = m.err;
    t.mdata    = m.mdata;
    t.crc      = m.crc;
    t.crc[0]   = t.crc[0] ^ 8'h01;
    return t;
  endfunction

  // A frame over the maximum max: n + 4 octets with the FCS, k fragments, every cut (start
  // of the next fragment) at least 64 octets after the one before and the last one at
  // least 8 octets before the maximum, so the final fragment holds the cut.
  task send_cut(int max);
    byte unsigned f[$];
    vg_mpacket    mp[$];
    int           cuts[$];
    int           n = max - 3 + ($urandom % 600);
    int           k = 1 + ($urandom % 4);
    int           start = 0;
    while (k > 1 && 64 * k > max - 8) k--;
    make_frame(n, f);
    for (int j = 1; j < k; j++) begin
      int hi = max - 8 - 64 * (k - j);
      int p = start + 64 + ((hi > start + 64) ? $urandom % (hi - start - 64 + 1) : 0);
      cuts.push_back(p);
      start = p;
    end
    mm.fragments(f, cuts, smd_next, mp);
    smd_next = (smd_next + 1) & 3;
    exp_len.push_back(n + 4);
    exp_cut.push_back(1'b1);
    foreach (mp[i]) begin
      if (i < mp.size() - 1) send(mp[i]);
      else begin
        mm.rx_mpacket(bad_copy(mp[i]));
        expect_out();
        drv.mpacket(mp[i], 0);
      end
    end
  endtask

  task send_whole(int max);
    byte unsigned f[$];
    vg_mpacket    mp[$];
    int           cuts[$];
    int           n = 60 + ($urandom % (max - 63));
    int           k = 1 + ($urandom % 4);
    int           start = 0;
    while (k > 1 && 64 * k > n) k--;
    make_frame(n, f);
    for (int j = 1; j < k; j++) begin
      int hi = n - 64 * (k - j);
      int p = start + 64 + ((hi > start + 64) ? $urandom % (hi - start - 64 + 1) : 0);
      cuts.push_back(p);
      start = p;
    end
    mm.fragments(f, cuts, smd_next, mp);
    smd_next = (smd_next + 1) & 3;
    exp_len.push_back(n + 4);
    exp_cut.push_back(1'b0);
    foreach (mp[i]) send(mp[i]);
  endtask

  task stimulus();
    fork
      watch_records();
    join_none
    for (int b = 0; b < n_blocks; b++) begin
      int max = 600 + ($urandom % 1000);
      drain();
      vif.max_len = 14'(max);
      cycles(4);
      for (int i = 0; i < n_per_block; i++) begin
        if ($urandom % 3 != 0) send_cut(max);
        else send_whole(max);
        while (drv.q.size() > 8000) cycles(32);
      end
    end
    drain();
    if (exp_len.size() != 0) error($sformatf("%0d frames without a record", exp_len.size()));
    if (n_cut_rec == 0) error("no cut frame recorded");
    $display("%s: %0d records checked, %0d of cut frames", name, n_rec, n_cut_rec);
  endtask

endclass
