// txfr_os_frame: a frame of the one-step test with its expected line octets after the
// one-step rule of the architecture ("One-step Sync for Layer-2 PTP"): with one-step
// enabled when the frame starts, EtherType 0x88F7 after at most one 802.1Q tag,
// messageType 0 and twoStepFlag 0, originTimestamp (PTP octets 34..43) becomes the egress
// time's seconds and ns, correctionField (PTP octets 8..15) the host's value plus the
// fraction in 2^-16 ns, modulo 2^64; n is the frame's start-of-frame event count.
class txfr_os_frame extends txfr_frame;
  int unsigned n;
  bit os_en;

  // PTP header offset (14 untagged, 18 tagged) of a frame long enough for a Sync, or -1
  static function int ptp_off(const ref byte unsigned q[$]);
    if (q.size() >= 14 + 44 && q[12] == 8'h88 && q[13] == 8'hF7) return 14;
    if (q.size() >= 18 + 44 && q[12] == 8'h81 && q[13] == 8'h00 && q[16] == 8'h88 &&
        q[17] == 8'hF7)
      return 18;
    return -1;
  endfunction

  // The one-step rule on the frame octets q with one-step enabled: true for a one-step Sync
  static function bit is_sync_rule(const ref byte unsigned q[$]);
    int o = ptp_off(q);
    return o >= 0 && (q[o] & 8'h0F) == 0 && !q[o+6][1];
  endfunction

  // The rewrite of a one-step Sync q with the egress time of start-of-frame event n
  static function void rewrite(ref byte unsigned q[$], input int unsigned n);
    int          o = ptp_off(q);
    logic [47:0] sec;
    logic [29:0] ns;
    logic [15:0] frac;
    logic [63:0] cf = 0;
    logic [31:0] ns32;
    txfr_os_time(n, sec, ns, frac);
    for (int j = 0; j < 8; j++) cf = {cf[55:0], q[o+8+j]};
    cf   = cf + 64'(frac);
    ns32 = 32'(ns);
    for (int j = 0; j < 8; j++) q[o+8+j] = cf[8*(7-j)+:8];
    for (int j = 0; j < 6; j++) q[o+34+j] = sec[8*(5-j)+:8];
    for (int j = 0; j < 4; j++) q[o+40+j] = ns32[8*(3-j)+:8];
  endfunction

  function bit is_onestep();
    return os_en && is_sync_rule(payload);
  endfunction

  virtual function void padded(ref byte unsigned q[$]);
    super.padded(q);
    if (is_onestep()) rewrite(q, n);
  endfunction
endclass
