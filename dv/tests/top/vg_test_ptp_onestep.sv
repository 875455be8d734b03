// One-step Sync for Layer-2 PTP (the architecture, "One-step Sync for Layer-2 PTP"): the
// PTP frames of the Scapy sets ptp_l2 (Sync, Follow_Up, Delay_Req/Resp, Pdelay, Announce,
// untagged and 802.1Q-tagged), each also as a Sync with twoStepFlag set, and ptp_onestep
// (Syncs with host correctionField values: zero, positive, negative, runs of ones that
// carry across octets and beats; Delay_Req, two-step Sync, another EtherType) are sent
// with a timestamp request in SerDes loopback, first with PTP_CTRL.ONESTEP_EN, then
// without. The test decodes each frame itself (EtherType 0x88F7 after at most one tag,
// messageType 0, twoStepFlag 0). On a one-step Sync sent with ONESTEP_EN: originTimestamp
// (PTP octets 34..43) equals the frame's two-step completion time exactly; correctionField
// (PTP octets 8..15) less the host's value is a fraction of a ns in 2^-16 ns (0..65535);
// originTimestamp plus that fraction lies within one core period of the model's time of
// the message timestamp point at the PMA; octets 16..33 of the PTP header and every other
// octet are as sent (here and in the TX scoreboard); the FCS is right (the line monitor,
// zlib's crc32). Every other frame leaves unchanged. Runs as top_gw10_ptp_onestep,
// top_gw25_ptp_onestep (+rate25g) and top_sp10_ptp_onestep.
class vg_test_ptp_onestep extends vg_test_ptp_base;
  string dir = "dv/tests/cases";
  vg_frame sent[$];  // host frames in sending order (one class: the line keeps the order)
  bit is_os[$];  // sent as a one-step Sync with ONESTEP_EN
  int cf_at[$];  // frame octet of the correctionField (-1: not PTP)
  int org_at[$];  // frame octet of the originTimestamp (-1: not PTP)
  int n_os = 0, n_plain = 0;
  int n_os_tag = 0;  // one-step Syncs with an 802.1Q tag
  int n_carry_octet = 0;  // the fraction's add carried past correctionField bit 15
  int n_carry_beat_u = 0;  // ... into the framer's earlier beat, untagged (past bit 47)
  int n_carry_beat_t = 0;  // ... tagged (past bit 15)
  int n_neg = 0;  // host values below zero
  real err_min = 1.0e9, err_max = -1.0e9;

  function new(string n);
    super.new(n);
  endfunction

  // PTP header offset in the frame (14 untagged, 18 with one 802.1Q tag), or -1
  static function int ptp_off(const ref byte unsigned d[$]);
    if (d.size() >= 14 + 44 && d[12] == 8'h88 && d[13] == 8'hF7) return 14;
    if (d.size() >= 18 + 44 && d[12] == 8'h81 && d[13] == 8'h00 && d[16] == 8'h88 && d[17] == 8'hF7)
      return 18;
    return -1;
  endfunction

  task read_set(string set, ref vg_frame l[$]);
    int fd = $fopen({dir, "/", set, ".txt"}, "r");
    string s, kind, hex;
    int deliver, pcp, tdest;
    if (fd == 0) begin
      error({"cannot open ", dir, "/", set, ".txt"});
      return;
    end
    while ($fgets(
        s, fd
    )) begin
      vg_frame f;
      if (s.len() < 2 || s.getc(0) == "#") continue;
      if ($sscanf(s, "%d %s %d %d %s", deliver, kind, pcp, tdest, hex) != 5) continue;
      f = new();
      for (int i = 0; i + 1 < hex.len(); i += 2)
      f.data.push_back(8'(vg_test_scapy::hexval(hex.getc(i)) * 16 + vg_test_scapy::hexval(
                       hex.getc(i + 1))));
      l.push_back(f);
    end
    $fclose(fd);
  endtask

  function void send_one(vg_frame f, bit onestep_on);
    int o = ptp_off(f.data);
    bit os = onestep_on && o >= 0 && (f.data[o] & 8'h0F) == 0 && !f.data[o+6][1];
    f.cls   = 0;
    f.tsreq = 1;
    f.tsid  = 8'(sent.size());
    if (os) begin
      // correctionField to originTimestamp; the octets between are checked here
      f.skip_lo  = o + 8;
      f.skip_n   = 36;
      f.skip_fcs = 1;
      n_os++;
    end else n_plain++;
    sent.push_back(f);
    is_os.push_back(os);
    org_at.push_back(o < 0 ? -1 : o + 34);
    cf_at.push_back(o < 0 ? -1 : o + 8);
    send(f);
  endfunction

  task batch(vg_frame l[$], bit onestep_on);
    bit [31:0] v = 0;
    v[F_PTP_CTRL_EN]         = 1;
    v[F_PTP_CTRL_CAP_EN]     = 1;
    v[F_PTP_CTRL_ONESTEP_EN] = onestep_on;
    env.wr(R_PTP_CTRL, v);
    foreach (l[i]) begin
      vg_frame a = l[i].copy(), b = l[i].copy();
      int o = ptp_off(a.data);
      send_one(a, onestep_on);
      if (o >= 0) begin
        b.data[o+6][1] = 1;  // the same message with twoStepFlag: never rewritten
        send_one(b, onestep_on);
      end
      while (env.src.mb.num() > 4) wait_core(16);
    end
    drain();
  endtask

  // A one-step Sync on the line against its host frame, its completion and the model.
  function void check_os(int i, vg_frame l, bit [127:0] c, bit [47:0] sec, bit [31:0] ns);
    int            q = cf_at[i];
    bit     [63:0] cf_host = 0;
    bit     [63:0] cf_line = 0;
    bit     [63:0] frac;
    bit            is_tag = (q == 18 + 8);
    longint        b, kk;
    real           ph, d;
    realtime       tp;
    for (int j = 0; j < 8; j++) begin
      cf_host = {cf_host[55:0], 8'(sent[i].data[q+j])};
      cf_line = {cf_line[55:0], 8'(l.data[q+j])};
    end
    frac = cf_line - cf_host;
    if (sec != c[79:32] || ns != c[31:0])
      error($sformatf(
            "frame %0d: originTimestamp %0d.%09d, its completion %0d.%09d",
            i,
            sec,
            ns,
            c[79:32],
            c[31:0]
            ));
    if (frac > 64'hFFFF)
      error($sformatf(
            "frame %0d: correctionField %h, the host wrote %h: not a fraction of a ns added",
            i,
            cf_line,
            cf_host
            ));
    for (int j = 8 + 8; j < 34; j++)
    if (l.data[q-8+j] != sent[i].data[q-8+j]) begin
      error($sformatf("frame %0d (one-step Sync): PTP octet %0d changed", i, j));
      break;
    end
    if (is_tag) n_os_tag++;
    if (cf_host[63]) n_neg++;
    if ({1'b0, cf_host[15:0]} + {1'b0, frac[15:0]} > 17'hFFFF) n_carry_octet++;
    if (!is_tag && ({1'b0, cf_host[47:0]} + {1'b0, frac[47:0]} > 49'hFFFF_FFFF_FFFF))
      n_carry_beat_u++;
    if (is_tag && ({1'b0, cf_host[15:0]} + {1'b0, frac[15:0]} > 17'hFFFF)) n_carry_beat_t++;
    b  = ptp.line_pos[i] + ((ptp.line_lane[i] == 0) ? 68 : 100);
    tp = ptp.pma_time_of_bit(b, ptp.line_pos[i], ptp.line_sample_t[i]);
    kk = ptp.cycle_of(tp, ph);
    // originTimestamp + (correctionField - host value) / 2^16 ns, in the model's 2^-32 ns
    d  = vg_ptp_model::diff_ns(cands[0].at_phase(kk, ph), vg_ptp_model::fx(
                               sec, ns, longint'(frac[15:0]) << 16));
    if (d < err_min) err_min = d;
    if (d > err_max) err_max = d;
    if (d < -nominal_ns || d > nominal_ns)
      error($sformatf("frame %0d: egress time in the frame %.3f ns from the model's time", i, d));
  endfunction

  task check_all();
    longint t0 = ptp.now();
    while (ptp.cpl_data.size() < sent.size() && ptp.now() - t0 < 20000) ptp.wait_cycles(32);
    if (ptp.line_frame.size() != sent.size() || ptp.cpl_data.size() != sent.size()) begin
      error($sformatf(
            "%0d frames sent, %0d on the line, %0d completions",
            sent.size(),
            ptp.line_frame.size(),
            ptp.cpl_data.size()
            ));
      return;
    end
    foreach (sent[i]) begin
      vg_frame         l = ptp.line_frame[i];
      bit      [127:0] c = ptp.cpl_data[i];
      int              o = org_at[i];
      if (c[87:80] != sent[i].tsid) begin
        error($sformatf("completion %0d has ID %0d", i, c[87:80]));
        continue;
      end
      if (o >= 0 && l.data.size() >= o + 10) begin
        bit [47:0] sec = 0;
        bit [31:0] ns = 0;
        for (int j = 0; j < 6; j++) sec = {sec[39:0], 8'(l.data[o+j])};
        for (int j = 0; j < 4; j++) ns = {ns[23:0], 8'(l.data[o+6+j])};
        if (is_os[i]) check_os(i, l, c, sec, ns);
        else begin
          for (int j = 0; j < 10; j++)
          if (l.data[o+j] != sent[i].data[o+j]) begin
            error($sformatf("frame %0d (not a one-step Sync): octet %0d changed", i, o + j));
            break;
          end
          for (int j = 0; j < 8; j++)
          if (l.data[cf_at[i]+j] != sent[i].data[cf_at[i]+j]) begin
            error($sformatf("frame %0d (not a one-step Sync): correctionField octet %0d changed",
                            i, cf_at[i] + j));
            break;
          end
        end
      end
      if (!l.line_fcs_ok) error($sformatf("frame %0d: bad FCS on the line", i));
    end
  endtask

  virtual task body();
    vg_frame l[$];
    default_cfg();
    reset_dut();
    bring_up();
    ptp_start();
    set_time(64'd1_700_000_000 + $urandom_range(1000), $urandom_range(999_999_000));
    probe("set");
    env.wr(R_PTP_EGRESS_LAT, 0);
    read_set("ptp_l2", l);
    read_set("ptp_onestep", l);
    if (l.size() == 0) error("no PTP frames read");
    // four rounds with one-step on, one with it off
    repeat (4) batch(l, 1);
    batch(l, 0);
    check_all();
    $display("[%0t] %s: %0d one-step Syncs rewritten (%0d tagged, %0d negative), %0d %s",
             $realtime, name, n_os, n_os_tag, n_neg, n_plain, "other frames unchanged");
    $display("[%0t] %s: fraction add carried past correctionField bit 15 %0d times, %s %0d %s %0d",
             $realtime, name, n_carry_octet, "into the framer's beat before: untagged",
             n_carry_beat_u, "tagged", n_carry_beat_t);
    if (n_os == 0) error("no one-step Sync in the set");
    if (n_os_tag == 0 || n_os_tag == n_os) error("one-step Syncs not both untagged and tagged");
    if (n_neg == 0) error("no one-step Sync with a negative correctionField");
    if (n_carry_beat_u == 0 || n_carry_beat_t == 0)
      error("no carry of the fraction across the framer's beats in one of the two forms");
    if (err_max >= err_min)
      $display(
          "[%0t] FIGURE %s one-step %s minus model %.3f to %.3f ns",
          $realtime,
          name,
          "egress time (originTimestamp + correctionField fraction)",
          -err_max,
          -err_min
      );
    ptp_finish();
    check_counters();
  endtask
endclass
