// txfr_onestep: one-step Sync rewrite of the framer against the model in txfr_os_frame:
// untagged and tagged Syncs with correctionField values chosen for the carry of the added
// fraction across octets and across the framer's beats (all ones in the low 16, 32, 48
// bits, -1, -2^16, random), two-step Syncs, other message types and EtherTypes and random
// frames, back-to-back and with gaps, at both lane offsets; then the same with one-step
// disabled (nothing changes). The bench returns the egress time of each start-of-frame
// event 3 cycles after it (txfr_os_time); the FCS comes from zlib's crc32.
class txfr_test_onestep extends txfr_test_base;
  int unsigned n_frames = 0;
  int n_os = 0;
  int n_os_tag = 0;
  int n_carry_beat = 0;

  function new(string name, virtual txfr_if vif);
    super.new(name, vif);
  endfunction

  function logic [63:0] pick_cf();
    case ($urandom % 9)
      0:       return 64'h0000_0000_0000_FFFF;
      1:       return 64'h0000_0000_FFFF_FFFF;
      2:       return 64'h0000_FFFF_FFFF_FFFF;
      3:       return 64'hFFFF_FFFF_FFFF_FFFF;
      4:       return 64'hFFFF_FFFF_FFFF_0000;
      5:       return 64'h00FF_FFFF_FFFF_FFF0 | 64'($urandom % 16);
      6:       return 64'h0;
      7:       return {32'($urandom), 16'hFFFF, 16'($urandom)};
      default: return {32'($urandom), 32'($urandom)};
    endcase
  endfunction

  // A PTP frame (kind 0 one-step Sync, 1 two-step Sync, 2 Delay_Req, 3 Sync with another
  // EtherType) of 58..100 octets, tagged or not; or a random frame.
  function txfr_os_frame os_frame(int kind, bit tag);
    txfr_os_frame f = new();
    int           o = tag ? 18 : 14;
    logic  [63:0] cf = pick_cf();
    f.fill(o + 44 + ($urandom % 40), 1'b0);
    f.pad_en = vif.pad_en;
    f.err    = 1'b0;
    if (kind <= 3) begin
      f.payload[12] = tag ? 8'h81 : 8'h88;
      f.payload[13] = tag ? 8'h00 : 8'hF7;
      if (tag) begin
        f.payload[16] = 8'h88;
        f.payload[17] = 8'hF7;
      end
      if (kind == 3) f.payload[o-1] = 8'hF8;
      f.payload[o] = {4'h0, (kind == 2) ? 4'h1 : 4'h0};
      f.payload[o+6][1] = (kind == 1);
      for (int j = 0; j < 8; j++) f.payload[o+8+j] = cf[8*(7-j)+:8];
    end
    return f;
  endfunction

  function void send_os(txfr_os_frame f);
    f.n     = n_frames++;
    f.os_en = vif.onestep_en;
    if (f.is_onestep()) begin
      int          o = txfr_os_frame::ptp_off(f.payload);
      logic [63:0] cf = 0;
      logic [15:0] frac;
      logic [47:0] sec;
      logic [29:0] ns;
      txfr_os_time(f.n, sec, ns, frac);
      for (int j = 0; j < 8; j++) cf = {cf[55:0], f.payload[o+8+j]};
      n_os++;
      if (o == 18) n_os_tag++;
      if ((o == 14 && {1'b0, cf[47:0]} + 49'(frac) > 49'hFFFF_FFFF_FFFF) ||
          (o == 18 && {1'b0, cf[15:0]} + 17'(frac) > 17'hFFFF))
        n_carry_beat++;
    end
    send(f);
  endfunction

  task stimulus();
    vif.onestep_en = 1'b1;
    for (int r = 0; r < 2; r++) begin
      drv.gap_min = 0;
      drv.gap_max = r ? 5 : 0;
      for (int i = 0; i < 240; i++) send_os(os_frame($urandom % 5, 1'($urandom)));
      drain();
    end
    vif.onestep_en = 1'b0;
    for (int i = 0; i < 80; i++) send_os(os_frame($urandom % 5, 1'($urandom)));
  endtask

  function void extra_checks();
    $display("%s: %0d one-step Syncs (%0d tagged), %0d with a carry into the beat before",
             name, n_os, n_os_tag, n_carry_beat);
    if (n_os_tag == 0 || n_os_tag == n_os) error("one-step Syncs not both untagged and tagged");
    if (n_carry_beat == 0) error("no carry across the framer's beats");
    line_coverage();
  endfunction
endclass
