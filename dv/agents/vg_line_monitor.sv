// Line monitor on the design's TX PMA stream: a testbench block synchronizer (sync-header
// hunt with one-bit slips, lock after 64 valid headers, loss after 16 invalid in a
// 64-block window), descrambler and decoder after Introduction to 10 Gigabit 64b/66b
// (Clause 49), then an XGMII frame parser: /S/ on lane 0 or 4, seven preamble octets and
// the SFD, octets to /T/. Every frame's FCS is checked with zlib; each frame goes to the
// mailbox with its line position. Also counts block types, ordered sets and the gap from
// /T/ to the next /S/ (octets, /T/ included), and any invalid block while locked (the
// design must never send one).
// With mm_enable set the parser also takes the mPacket starts of the MAC Merge sublayer
// (IEEE 802.3 Clause 99): the seven octets after /S/ are decoded as preamble and SMD (or
// SMD-C and fragment count), and every mPacket, express frames included, goes in line
// order to mp_mb as a vg_mpacket (mData and the four CRC octets as sent, /S/ core cycle);
// its CRC is left to the reference model. Counts of each kind are kept in mp_count.
class vg_line_monitor;
  virtual vg_pma_if vif;
  virtual vg_ctl_if ctl;
  mailbox #(vg_frame) mb;
  vg_scrambler descr;
  // serial buffer, bit 0 = oldest
  bit [255:0] sbuf;
  int nbits = 0;
  longint consumed = 0;  // serial index of sbuf[0]
  // block lock
  bit locked = 0;
  int good_run = 0;
  int win_blocks = 0;
  int win_bad = 0;
  longint sh_phase = -1;  // serial index of a sync header, modulo 66
  int unsigned lock_count = 0;
  int unsigned unlock_count = 0;
  // statistics
  longint unsigned blocks = 0;
  longint unsigned kind_count[18];
  int unsigned bad_blocks_locked = 0;
  int unsigned lf_count = 0, rf_count = 0, other_os_count = 0;
  int unsigned frames = 0, fcs_errors = 0, err_frames = 0;
  int unsigned errors = 0;
  string first_error = "";
  // parser
  int pstate = 0;  // 0 idle, 1 preamble, 2 data
  int pre_cnt = 0;
  vg_frame cur;
  longint oct_idx = 0;
  longint last_t_oct = -1;
  int min_gap = 1 << 30;
  longint gap_sum = 0;
  int gap_n = 0;
  int gap_window = 40;  // gaps at or below this count as back-to-back
  longint first_s_cycle = -1, last_t_cycle = -1;
  longint line_octets = 0;  // frame octets with FCS
  bit enable_checks = 1;
  // MAC merge mPackets
  bit mm_enable = 0;
  mailbox #(vg_mpacket) mp_mb;
  byte unsigned pre[$];  // octets after /S/ of the mPacket being parsed
  bit pre_ctl[$];
  longint cur_s_cycle;
  int unsigned mp_count[6];

  function new(virtual vg_pma_if v, virtual vg_ctl_if c);
    vif   = v;
    ctl   = c;
    mb    = new();
    mp_mb = new();
    descr = new();
    foreach (mp_count[i]) mp_count[i] = 0;
    foreach (kind_count[i]) kind_count[i] = 0;
  endfunction

  // While enable_checks is low (reset, or the test expects a damaged line) line protocol
  // errors are counted in suppressed only.
  int unsigned suppressed = 0;

  function void error(string s);
    if (!enable_checks) begin
      suppressed++;
      return;
    end
    errors++;
    if (first_error == "") first_error = s;
    $display("[%0t] ERROR line monitor: %s", $realtime, s);
  endfunction

  function void reset_stats();
    min_gap       = 1 << 30;
    gap_sum       = 0;
    gap_n         = 0;
    first_s_cycle = -1;
    last_t_cycle  = -1;
    line_octets   = 0;
    last_t_oct    = -1;
  endfunction

  // Own process, used when the line is not looped back (far-end mode).
  task run();
    forever begin
      @(vif.tx_cb);
      put_word(vif.tx_cb.tx_data);
    end
  endtask

  function void put_word(bit [63:0] w);
    sbuf[nbits+:64] = w;
    nbits += 64;
    while (nbits >= 66) block_step();
  endfunction

  function void consume(int n);
    sbuf = sbuf >> n;
    nbits -= n;
    consumed += n;
  endfunction

  function void block_step();
    bit     [65:0] blk = sbuf[65:0];
    bit            sh_ok = (blk[1:0] == 2'b01) || (blk[1:0] == 2'b10);
    longint        blk_pos = consumed;
    if (!locked) begin
      if (!sh_ok) begin
        good_run = 0;
        consume(1);
        return;
      end
      good_run++;
      void'(descr.descramble(blk[65:2]));
      consume(66);
      if (good_run >= 64) begin
        locked = 1;
        lock_count++;
        win_blocks = 0;
        win_bad    = 0;
        sh_phase   = consumed % 66;
      end
      return;
    end
    win_blocks++;
    if (!sh_ok) win_bad++;
    if (win_blocks == 64) begin
      win_blocks = 0;
      win_bad    = 0;
    end
    if (win_bad >= 16) begin
      locked = 0;
      unlock_count++;
      good_run = 0;
      pstate   = 0;
      error("lost block lock on the TX line");
      consume(1);
      return;
    end
    begin
      bit                      [63:0] d;
      bit                      [ 7:0] c;
      vg_pcs_codec::blk_kind_e        k;
      bit                      [65:0] plain = {descr.descramble(blk[65:2]), blk[1:0]};
      consume(66);
      vg_pcs_codec::decode(plain, d, c, k);
      kind_count[int'(k)]++;
      blocks++;
      if (k == vg_pcs_codec::BT_BAD_SH || k == vg_pcs_codec::BT_BAD_TYPE) begin
        bad_blocks_locked++;
        error($sformatf("invalid block on the TX line (header %b, type %02h)", blk[1:0], plain[9:2]
              ));
      end
      parse_word(d, c, blk_pos);
    end
  endfunction

  function void parse_word(bit [63:0] d, bit [7:0] c, longint pos);
    for (int i = 0; i < 8; i++) begin
      bit [7:0] x = d[8*i+:8];
      bit       isc = c[i];
      case (pstate)
        0: begin
          if (isc && x == 8'hFB) begin
            if (i != 0 && i != 4) error($sformatf("/S/ on lane %0d", i));
            if (last_t_oct >= 0) begin
              int g = int'(oct_idx - last_t_oct);
              if (g <= gap_window) begin
                if (g < min_gap) min_gap = g;
                gap_sum += g;
                gap_n++;
              end
            end
            cur                = new();
            cur.line_start_bit = pos;
            cur.t_start        = $realtime;
            cur_s_cycle        = ctl.core_cycles;
            cur.s_cycle        = ctl.core_cycles;
            if (first_s_cycle < 0) first_s_cycle = ctl.core_cycles;
            pstate  = 1;
            pre_cnt = 0;
            pre.delete();
            pre_ctl.delete();
          end else if (isc && x == 8'h9C && (i == 0 || i == 4)) begin
            bit [23:0] v = d[8*i+8+:24];
            if (v == 24'h01_00_00) lf_count++;
            else if (v == 24'h02_00_00) rf_count++;
            else other_os_count++;
            i += 3;
          end else if (!isc) begin
            error($sformatf("data octet %02h outside a frame", x));
          end else if (x == 8'hFD) begin
            error("/T/ outside a frame");
          end
        end
        1: begin
          pre_cnt++;
          pre.push_back(x);
          pre_ctl.push_back(isc);
          if (mm_enable) begin
            if (isc) begin
              error("control character in the preamble");
              pstate = 0;
            end else if (pre_cnt == 7) pstate = mm_start_ok() ? 2 : 0;
          end else if (isc) begin
            error("control character in the preamble");
            pstate = 0;
          end else if (pre_cnt < 7 && x != 8'h55) begin
            error($sformatf("preamble octet %0d is %02h", pre_cnt, x));
            cur.line_err = 1;
          end else if (pre_cnt == 7) begin
            if (x != 8'hD5) begin
              error($sformatf("SFD is %02h", x));
              cur.line_err = 1;
            end
            pstate = 2;
          end
        end
        default: begin
          if (!isc) cur.data.push_back(x);
          else if (x == 8'hFE) cur.line_err = 1;
          else begin
            if (x != 8'hFD) begin
              cur.line_err = 1;
              error($sformatf("frame ended by control %02h", x));
            end
            last_t_oct   = oct_idx;
            last_t_cycle = ctl.core_cycles;
            if (mm_enable) finish_mpacket(pos);
            else finish_frame(pos);
            pstate = 0;
          end
        end
      endcase
      oct_idx++;
    end
  endfunction

  // The seven octets after /S/ form a known preamble and SMD.
  function bit mm_start_ok();
    bit        c [$];
    vg_mpacket m;
    foreach (pre[i]) c.push_back(1'b0);
    m = vg_mpacket::decode(pre, c);
    if (m.kind == vg_mpacket::MP_BAD) begin
      error($sformatf("unknown start of mPacket %02h %02h (SMD position)", pre[5], pre[6]));
      return 0;
    end
    return 1;
  endfunction

  function void finish_mpacket(longint pos);
    byte unsigned d [$];
    bit           c [$];
    vg_mpacket    m;
    d = pre;
    foreach (cur.data[i]) d.push_back(cur.data[i]);
    foreach (d[i]) c.push_back(1'b0);
    m         = vg_mpacket::decode(d, c);
    m.err     = m.err || cur.line_err;
    m.s_cycle = cur_s_cycle;
    m.s_bit   = cur.line_start_bit;
    m.e_cycle = ctl.core_cycles;
    m.t_start = cur.t_start;
    m.t_end   = $realtime;
    mp_count[int'(m.kind)]++;
    frames++;
    line_octets += cur.data.size();
    if (m.err) err_frames++;
    void'(mp_mb.try_put(m));
    cur = null;
  endfunction

  function void finish_frame(longint pos);
    cur.line_end_bit = pos;
    cur.t_end        = $realtime;
    cur.line_fcs_ok  = vg_crc::fcs_ok(cur.data);
    frames++;
    line_octets += cur.data.size();
    if (!cur.line_fcs_ok) begin
      fcs_errors++;
      error($sformatf("bad FCS on the line, frame of %0d octets", cur.data.size()));
    end
    if (cur.line_err) err_frames++;
    void'(mb.try_put(cur));
    cur = null;
  endfunction
endclass
