// Flow control at transaction level, written from the architecture (sections "Traffic
// classes and priorities", "RX MAC: MAC control decode and quanta timers" and "TX: PAUSE
// and PFC generator"), IEEE 802.3 Annex 31B and IEEE 802.1Q Clause 36.
// Receive: decode() classifies a received frame (not MAC control, acted on, not acted on,
// unsupported opcode; a PFC frame is acted on when its class-enable vector names a
// priority that FC_CTRL.RX_PFC_EN enables); act() loads the pause state of each named
// priority at the core cycle the frame ends: paused until that cycle plus quanta x 8 core
// cycles (a quantum is 512 bit times, 8 core cycles at 10G and at 25G); a zero releases at
// once. A class is paused while any priority mapped to it (FC_PRIO_CLASS) is; a PAUSE
// frame names all eight. Transmit: expect_tx() builds the MAC control frame the block must
// send for a set of priorities going to XOFF (quanta) or XON (0), and check_tx() compares
// a frame seen on the line with it.
class vg_fc_model;
  typedef enum int {
    FC_NOT_CTRL,
    FC_ACTED,
    FC_NOT_ACTED,
    FC_UNSUP
  } fc_kind_e;
  localparam int CYCLES_PER_QUANTUM = 8;
  localparam bit [47:0] PAUSE_DA = 48'h01_00_00_C2_80_01;  // 01-80-C2-00-00-01, octet 0 low
  vg_mac_cfg cfg;
  longint pause_until[8];  // core cycle at which each priority's pause ends
  int unsigned acted = 0;
  int unsigned not_acted = 0;
  int unsigned unsup = 0;
  // fields of the last frame decoded
  bit [15:0] opcode;
  bit [7:0] vector;
  bit [15:0] times[8];

  function new(vg_mac_cfg c);
    cfg = c;
    foreach (pause_until[p]) pause_until[p] = 0;
  endfunction

  static function bit [47:0] da_of(const ref byte unsigned d[$]);
    bit [47:0] a = 0;
    for (int i = 0; i < 6 && i < d.size(); i++) a[8*i+:8] = d[i];
    return a;
  endfunction

  // A frame with Length/Type 0x8808 at octets 12..13.
  static function bit is_ctrl(const ref byte unsigned d[$]);
    return d.size() >= 14 && d[12] == 8'h88 && d[13] == 8'h08;
  endfunction

  // d: octets with the FCS.
  function fc_kind_e decode(const ref byte unsigned d[$], input bit fcs_good);
    bit [47:0] da;
    if (!is_ctrl(d)) return FC_NOT_CTRL;
    da     = da_of(d);
    opcode = (d.size() >= 16) ? {d[14], d[15]} : 16'h0;
    vector = 0;
    foreach (times[p]) times[p] = 0;
    if (!fcs_good) return FC_NOT_ACTED;
    if (d.size() != 64 || (da != PAUSE_DA && da != cfg.mac_addr)) return FC_NOT_ACTED;
    if (opcode == 16'h0001) begin
      vector = 8'hFF;
      foreach (times[p]) times[p] = {d[16], d[17]};
      return cfg.fc_rx_pause_en ? FC_ACTED : FC_NOT_ACTED;
    end
    if (opcode == 16'h0101) begin
      vector = d[17];
      for (int p = 0; p < 8; p++) times[p] = {d[18+2*p], d[19+2*p]};
      // acted on only where it names an enabled priority (a timer loads)
      return ((vector & cfg.fc_rx_pfc_en) != 0) ? FC_ACTED : FC_NOT_ACTED;
    end
    return FC_UNSUP;
  endfunction

  // Receive a frame that ends at core cycle t; returns its kind.
  function fc_kind_e rx_frame(const ref byte unsigned d[$], input bit fcs_good, longint t);
    fc_kind_e k = decode(d, fcs_good);
    case (k)
      FC_ACTED: begin
        acted++;
        for (int p = 0; p < 8; p++) begin
          bit en = (opcode == 16'h0001) ? 1'b1 : cfg.fc_rx_pfc_en[p];
          if (vector[p] && en) pause_until[p] = t + longint'(times[p]) * CYCLES_PER_QUANTUM;
        end
      end
      FC_NOT_ACTED: not_acted++;
      FC_UNSUP:     unsup++;
      default:      ;
    endcase
    return k;
  endfunction

  function bit prio_paused(int p, longint t);
    return t < pause_until[p];
  endfunction

  function bit class_paused(int c, longint t);
    for (int p = 0; p < 8; p++) if (cfg.fc_prio_class[p] == c && prio_paused(p, t)) return 1;
    return 0;
  endfunction

  // Last cycle at which class c is paused (0: never).
  function longint class_pause_end(int c);
    longint e = 0;
    for (int p = 0; p < 8; p++)
    if (cfg.fc_prio_class[p] == c && pause_until[p] > e) e = pause_until[p];
    return e;
  endfunction

  // Transmit: priorities of RX class c (the RX_PCP_MAP entries that are c).
  function bit [7:0] prios_of_rx_class(int c);
    bit [7:0] v = 0;
    for (int p = 0; p < 8; p++) if (cfg.pcp_map[p] == c) v[p] = 1;
    return v;
  endfunction

  // The frame (octets with the FCS) the block sends for XOFF of the priorities in xoff
  // and XON of those in xon (PFC mode), or for xoff != 0 / xon (PAUSE mode).
  function void expect_tx(bit [7:0] xoff, bit [7:0] xon, output byte unsigned d[$]);
    d.delete();
    for (int i = 0; i < 6; i++) d.push_back(PAUSE_DA[8*i+:8]);
    for (int i = 0; i < 6; i++) d.push_back(cfg.mac_addr[8*i+:8]);
    d.push_back(8'h88);
    d.push_back(8'h08);
    if (!cfg.fc_tx_pfc) begin
      bit [15:0] q = (xoff != 0) ? cfg.fc_quanta[0] : 16'h0;
      d.push_back(8'h00);
      d.push_back(8'h01);
      d.push_back(q[15:8]);
      d.push_back(q[7:0]);
    end else begin
      d.push_back(8'h01);
      d.push_back(8'h01);
      d.push_back(8'h00);
      d.push_back(xoff | xon);
      for (int p = 0; p < 8; p++) begin
        bit [15:0] q = xoff[p] ? cfg.fc_quanta[p] : 16'h0;
        d.push_back(q[15:8]);
        d.push_back(q[7:0]);
      end
    end
    while (d.size() < 60) d.push_back(8'h00);
    vg_crc::append_fcs(d);
  endfunction

  // PFC vector named by a frame seen on the line (PAUSE: 0xFF), and whether it asks for
  // XOFF (non-zero time) per priority.
  static function void tx_fields(const ref byte unsigned d[$], output bit pfc,
                                 output bit [7:0] named, output bit [7:0] off);
    pfc   = d.size() >= 16 && d[14] == 8'h01 && d[15] == 8'h01;
    named = 0;
    off   = 0;
    if (d.size() < 36) return;
    if (!pfc) begin
      named = 8'hFF;
      off   = ({d[16], d[17]} != 0) ? 8'hFF : 8'h00;
    end else begin
      named = d[17];
      for (int p = 0; p < 8; p++) off[p] = named[p] && ({d[18+2*p], d[19+2*p]} != 0);
    end
  endfunction

  // Compare a MAC control frame seen on the line with the frame for the XOFF/XON priorities
  // it names; returns "" when it is the expected frame.
  function string check_tx(const ref byte unsigned d[$]);
    bit pfc;
    bit [7:0] named, off;
    byte unsigned e[$];
    tx_fields(d, pfc, named, off);
    if (pfc != cfg.fc_tx_pfc)
      return $sformatf(
          "%s frame in %s mode", pfc ? "PFC" : "PAUSE", cfg.fc_tx_pfc ? "PFC" : "PAUSE"
      );
    expect_tx(off, named & ~off, e);
    if (e.size() != d.size()) return $sformatf("%0d octets, expected %0d", d.size(), e.size());
    foreach (e[i])
    if (e[i] != d[i]) return $sformatf("octet %0d is %02h, expected %02h", i, d[i], e[i]);
    return "";
  endfunction
endclass
