// One mPacket of the MAC Merge sublayer (IEEE 802.3 Clause 99, "mPacket format"): the kind
// that its start mPacket delimiter (SMD) gives, the frame count of an SMD-S or SMD-C, the
// fragment count of a continuation, the mData octets and the four CRC octets (FCS or mCRC)
// as they appear on the line. Built by the reference model (expected mPackets) or decoded
// by a monitor from the octets that follow /S/ (actual mPackets). The SMD and fragment
// count codes are those of the standard's SMD table (Clause 99, "Start mPacket
// delimiter"), typed in here independently of the design's include files.
class vg_mpacket;
  typedef enum int {
    MP_EXPRESS = 0,
    MP_START   = 1,
    MP_CONT    = 2,
    MP_VERIFY  = 3,
    MP_RESPOND = 4,
    MP_BAD     = 5   // /S/ followed by no known preamble and SMD
  } kind_e;

  static int unsigned next_id = 0;
  int unsigned id;
  kind_e kind = MP_EXPRESS;
  int smd_idx = 0;  // frame count of SMD-S / SMD-C, 0..3
  int frag_cnt = 0;  // fragment count of a continuation, 0..3
  byte unsigned mdata[$];  // octets after the SMD (or fragment count) up to the CRC
  byte unsigned crc[4];  // the last four octets before /T/ (FCS or mCRC), first on line first
  bit err;  // /E/ or another control character inside, or no four CRC octets
  // MP_BAD only: the start has the preamble of an mPacket and an unknown SMD value (six 0x55
  // and an unknown octet, or five 0x55, an SMD-C and an unknown fragment count octet); a
  // bad start built by a test is of this form
  bit unknown_smd = 1;
  bit [7:0] smd;  // raw SMD octet
  bit [7:0] fc;  // raw fragment count octet (continuations)
  longint s_cycle = -1;  // core cycle of /S/ (monitors)
  longint s_bit = -1;  // serial position of /S/ (line monitor)
  // line monitor: core cycle of the end (the cycle that ends it), simulation times of the
  // /S/ and of the end
  longint e_cycle = -1;
  realtime t_start = 0;
  realtime t_end = 0;
  int cls = -1;  // class of the frame it belongs to (expectations), -1 unknown
  int frame_id = -1;  // expectation bookkeeping: the host frame it carries part of

  function new();
    id = next_id++;
  endfunction

  // ---- SMD and fragment count codes ----
  static function bit [7:0] smd_s(int i);
    bit [7:0] t[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    return t[i&3];
  endfunction

  static function bit [7:0] smd_c(int i);
    bit [7:0] t[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    return t[i&3];
  endfunction

  static function bit [7:0] frag_code(int i);
    return smd_s(i);  // the fragment count codes are the SMD-S codes
  endfunction

  localparam bit [7:0] SMD_E = 8'hD5;
  localparam bit [7:0] SMD_V = 8'h07;
  localparam bit [7:0] SMD_R = 8'h19;

  // Index 0..3 of code x in smd_s (or smd_c), -1 if none.
  static function int idx_s(bit [7:0] x);
    for (int i = 0; i < 4; i++) if (smd_s(i) == x) return i;
    return -1;
  endfunction

  static function int idx_c(bit [7:0] x);
    for (int i = 0; i < 4; i++) if (smd_c(i) == x) return i;
    return -1;
  endfunction

  // The seven octets after /S/: preamble and SMD (and the fragment count of a CONT).
  function void preamble(ref byte unsigned d[$]);
    d.delete();
    if (kind == MP_CONT) begin
      repeat (5) d.push_back(8'h55);
      d.push_back(smd_c(smd_idx));
      d.push_back(frag_code(frag_cnt));
      return;
    end
    repeat (6) d.push_back(8'h55);
    case (kind)
      MP_START:   d.push_back(smd_s(smd_idx));
      MP_VERIFY:  d.push_back(SMD_V);
      MP_RESPOND: d.push_back(SMD_R);
      MP_BAD:     d.push_back(smd);
      default:    d.push_back(SMD_E);
    endcase
  endfunction

  // Octets after /S/ up to /T/ (excluded) as sent: preamble, mData, CRC.
  function void line_octets(ref byte unsigned d[$]);
    preamble(d);
    foreach (mdata[i]) d.push_back(mdata[i]);
    for (int i = 0; i < 4; i++) d.push_back(crc[i]);
  endfunction

  // mData and CRC together (what an RX MAC checks the CRC over).
  function void body(ref byte unsigned d[$]);
    d = mdata;
    for (int i = 0; i < 4; i++) d.push_back(crc[i]);
  endfunction

  // Decode the octets after /S/ up to /T/ (c: control bits; a control octet other than /T/
  // inside marks err). Returns a new mPacket.
  static function vg_mpacket decode(const ref byte unsigned d[$], const ref bit c[$]);
    vg_mpacket m = new();
    int        n = d.size();
    bit        pre5 = 1;
    for (int i = 0; i < n; i++) if (c[i]) m.err = 1;
    if (n < 7) begin
      m.kind = MP_BAD;
      m.err  = 1;
      return m;
    end
    for (int i = 0; i < 5; i++) if (d[i] != 8'h55) pre5 = 0;
    m.smd         = d[6];
    m.unknown_smd = pre5 && (d[5] == 8'h55 || idx_c(d[5]) >= 0);
    if (pre5 && d[5] == 8'h55) begin
      if (d[6] == SMD_E) m.kind = MP_EXPRESS;
      else if (d[6] == SMD_V) m.kind = MP_VERIFY;
      else if (d[6] == SMD_R) m.kind = MP_RESPOND;
      else if (idx_s(d[6]) >= 0) begin
        m.kind    = MP_START;
        m.smd_idx = idx_s(d[6]);
      end else m.kind = MP_BAD;
    end else if (pre5 && idx_c(d[5]) >= 0 && idx_s(d[6]) >= 0) begin
      m.kind     = MP_CONT;
      m.smd      = d[5];
      m.fc       = d[6];
      m.smd_idx  = idx_c(d[5]);
      m.frag_cnt = idx_s(d[6]);
    end else m.kind = MP_BAD;
    if (n < 11) begin
      m.err = 1;
      for (int i = 7; i < n; i++) m.mdata.push_back(d[i]);
      return m;
    end
    for (int i = 7; i < n - 4; i++) m.mdata.push_back(d[i]);
    for (int i = 0; i < 4; i++) m.crc[i] = d[n-4+i];
    return m;
  endfunction

  function string kind_name();
    case (kind)
      MP_EXPRESS: return "EXPRESS";
      MP_START:   return $sformatf("START(S%0d)", smd_idx);
      MP_CONT:    return $sformatf("CONT(C%0d,#%0d)", smd_idx, frag_cnt);
      MP_VERIFY:  return "VERIFY";
      MP_RESPOND: return "RESPOND";
      default:    return $sformatf("BAD(smd %02h)", smd);
    endcase
  endfunction

  function string describe();
    return $sformatf(
        "mPacket #%0d %s, %0d mData octets, crc %02h%02h%02h%02h%s",
        id,
        kind_name(),
        mdata.size(),
        crc[0],
        crc[1],
        crc[2],
        crc[3],
        err ? ", error" : ""
    );
  endfunction
endclass
