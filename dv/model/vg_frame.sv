// One Ethernet frame as a transaction: the octets (destination address first) and the
// sideband that travels with it on the host buses, plus bookkeeping for the scoreboards.
// On host TX the octets exclude the FCS; on the line and on host RX they are what the
// stream carries.
class vg_frame;
  static int unsigned next_id = 0;
  int unsigned id;
  byte unsigned data[$];
  int cls;  // TDEST on host TX and RX
  bit tsreq;
  bit [7:0] tsid;
  // host TX error injection
  int keep_hole_beat = -1;  // beat index whose TKEEP gets a hole (-1 none)
  bit zero_keep_last;  // TKEEP of the TLAST beat all zero
  // host RX observations
  bit [95:0] rx_tuser;
  bit [8:0] rx_stat;  // TUSER[24:16]
  bit [8:0] rx_stat_ignore;  // expected status bits the scoreboard does not compare
  bit delivered;  // the scoreboard matched this expected frame
  int rx_len;
  // line observations
  bit line_fcs_ok;
  bit line_err;  // /E/ or a decode error inside the frame
  // far-end RX error injection: the octet at this index (from the destination address) goes
  // out as the control character /E/ (-1: none); the far end sets far_end_time when it
  // sends the frame's /T/
  int far_e_octet = -1;
  int far_cut = -1;  // frame octets before the block that carried the /E/ (set when sent)
  realtime far_end_time;
  vg_frame exp_rx;  // the host RX expectation made for this far-end frame
  longint line_start_bit;  // serial bit index of /S/ on the line
  longint line_end_bit;
  longint s_cycle;  // core cycle of /S/ on the TX line
  realtime t_start;
  realtime t_end;
  // scoreboard bookkeeping
  bit may_drop;  // may be lost (sent while the link was disturbed)
  string tag;  // expected-filter tag of a case file, or a test's label
  // octets a compare of this (expected) frame leaves out: skip_n from skip_lo, and the FCS
  // with skip_fcs (a one-step Sync's originTimestamp, rewritten on the line; the line
  // monitor checks the new FCS with zlib's crc32)
  int skip_lo = -1;
  int skip_n = 0;
  bit skip_fcs = 0;

  function new();
    id  = next_id++;
    cls = 0;
  endfunction

  function int len();
    return data.size();
  endfunction

  function vg_frame copy();
    vg_frame f = new();
    f.data           = data;
    f.cls            = cls;
    f.tsreq          = tsreq;
    f.tsid           = tsid;
    f.keep_hole_beat = keep_hole_beat;
    f.zero_keep_last = zero_keep_last;
    f.rx_tuser       = rx_tuser;
    f.rx_stat        = rx_stat;
    f.rx_stat_ignore = rx_stat_ignore;
    f.rx_len         = rx_len;
    f.line_fcs_ok    = line_fcs_ok;
    f.line_err       = line_err;
    f.far_e_octet    = far_e_octet;
    f.may_drop       = may_drop;
    f.tag            = tag;
    f.skip_lo        = skip_lo;
    f.skip_n         = skip_n;
    f.skip_fcs       = skip_fcs;
    return f;
  endfunction

  function bit same_data(vg_frame o);
    if (o.data.size() != data.size()) return 0;
    foreach (data[i]) begin
      if (skip_lo >= 0 && i >= skip_lo && i < skip_lo + skip_n) continue;
      if (skip_fcs && i >= data.size() - 4) continue;
      if (data[i] != o.data[i]) return 0;
    end
    return 1;
  endfunction

  // First differing octet, or -1.
  function int first_diff(vg_frame o);
    int n = (o.data.size() < data.size()) ? o.data.size() : data.size();
    for (int i = 0; i < n; i++) if (data[i] != o.data[i]) return i;
    if (o.data.size() != data.size()) return n;
    return -1;
  endfunction

  function bit is_vlan();
    return data.size() >= 18 && data[12] == 8'h81 && data[13] == 8'h00;
  endfunction

  function int pcp();
    return is_vlan() ? int'(data[14] >> 5) : -1;
  endfunction

  function string hdr_string();
    string s;
    s = $sformatf("#%0d len=%0d cls=%0d", id, data.size(), cls);
    if (data.size() >= 14)
      s = {
        s,
        $sformatf(
            " da=%02x%02x%02x%02x%02x%02x et=%02x%02x",
            data[0],
            data[1],
            data[2],
            data[3],
            data[4],
            data[5],
            data[12],
            data[13]
        )
      };
    if (tag != "") s = {s, " ", tag};
    return s;
  endfunction

  // Fill with a header and $urandom payload up to len octets.
  function void fill_random(int n, bit [47:0] da, bit [47:0] sa, int vlan_pcp, bit [15:0] etype);
    data.delete();
    for (int i = 0; i < 6; i++) data.push_back(da[8*i+:8]);
    for (int i = 0; i < 6; i++) data.push_back(sa[8*i+:8]);
    if (vlan_pcp >= 0) begin
      int vid = $urandom_range(4094, 1);
      data.push_back(8'h81);
      data.push_back(8'h00);
      data.push_back(8'((vlan_pcp << 5) | (vid >> 8)));
      data.push_back(8'(vid));
    end
    data.push_back(etype[15:8]);
    data.push_back(etype[7:0]);
    while (data.size() < n) data.push_back(8'($urandom));
    while (data.size() > n) void'(data.pop_back());
  endfunction
endclass
