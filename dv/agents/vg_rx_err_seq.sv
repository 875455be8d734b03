// Far-end RX error stimulus: one randomized receive event for the far-end transmitter.
// kind picks the error (bad FCS, runt with good or bad FCS, oversize with good or bad FCS,
// /E/ inside a frame, a Local Fault sequence, a Length/Type that disagrees with the data,
// and MAC control frames: PAUSE, PFC with a per-priority vector, and the ones the block
// must not act on: wrong destination, wrong length, bad FCS, unsupported opcode).
// post_randomize draws the length of the kind from the scalar len_pick and builds the frame
// (octets with the FCS, or the deliberately bad one) with the rand fields; the destination
// is the station address so that good frames pass the filter. Lengths stay legal for each
// kind against max_len (MAX_FRAME_LEN). Pause times are at least quanta_min (0: a PAUSE
// with a zero pause time in one draw of 16) and pfc_vector is not zero with pfc_nonzero.
// No constraint uses dist or ties the length to the kind: Verilator fixes a dist value
// before it solves, which made kinds whose length was drawn out of range rare and failed
// the call when an inline constraint excluded the drawn value.
class vg_rx_err_seq;
  typedef enum int {
    RX_GOOD,
    RX_BAD_FCS,
    RX_RUNT_GOOD,
    RX_RUNT_BAD,
    RX_OVER_GOOD,
    RX_OVER_BAD,
    RX_PHY_ERR,
    RX_LOCAL_FAULT,
    RX_LEN_SHORT,
    RX_LEN_LONG,
    RX_PAUSE,
    RX_PFC,
    RX_CTRL_WRONG_DA,
    RX_CTRL_WRONG_LEN,
    RX_CTRL_BAD_FCS,
    RX_CTRL_UNSUP
  } kind_e;
  rand kind_e kind;
  rand int unsigned len_pick;  // draws len in post_randomize
  int len;  // octets with the FCS
  rand bit [15:0] quanta;
  rand bit [3:0] quanta_zero_pick;  // 0: a zero pause time (where quanta_min is 0)
  rand bit [7:0] pfc_vector;
  rand bit [15:0] pfc_time[8];
  rand bit [15:0] opcode;
  rand int e_pos;  // /E/ position, fraction of the frame in percent
  rand int lf_count;  // Local Fault ordered sets
  rand bit pfc_not_pause;  // wrong-DA, wrong-length and bad-FCS control frames: PFC or PAUSE
  int max_len = 1518;
  bit [15:0] quanta_min = 0;  // least pause time of quanta and every pfc_time
  bit pfc_nonzero = 0;  // pfc_vector has at least one priority set
  bit [47:0] da = 48'h11_00_00_5E_00_02;
  bit [47:0] sa = 48'h01_00_00_5E_00_02;
  int unsigned seq_no = 0;
  vg_frame frame;  // null for RX_LOCAL_FAULT

  // /E/ late enough that the frame the receiver ends at its block is at least 64 octets
  constraint c_e_pos {e_pos inside {[40 : 75]};}
  constraint c_lf {lf_count inside {[4 : 12]};}
  constraint c_opcode {!(opcode inside {16'h0001, 16'h0101});}
  constraint c_quanta {
    quanta >= quanta_min;
    foreach (pfc_time[p]) pfc_time[p] >= quanta_min;
  }
  constraint c_pfc_vector {pfc_nonzero -> pfc_vector != 0;}

  // Length weights per value of the good, bad-FCS and /E/ frames: 64 octets 2, 65..127 2,
  // 128..1518 3, 1519..9216 1, within [lo, hi].
  function int weighted_len(int lo, int hi);
    int     b_lo[4] = '{64, 65, 128, 1519};
    int     b_hi[4] = '{64, 127, 1518, 9216};
    int     b_w [4] = '{2, 2, 3, 1};
    longint tot = 0;
    longint r;
    for (int b = 0; b < 4; b++) begin
      int l = (b_lo[b] > lo) ? b_lo[b] : lo;
      int h = (b_hi[b] < hi) ? b_hi[b] : hi;
      if (h >= l) tot += longint'(h - l + 1) * b_w[b];
    end
    if (tot == 0) return lo;
    r = longint'(len_pick) % tot;
    for (int b = 0; b < 4; b++) begin
      int l = (b_lo[b] > lo) ? b_lo[b] : lo;
      int h = (b_hi[b] < hi) ? b_hi[b] : hi;
      if (h < l) continue;
      if (r < longint'(h - l + 1) * b_w[b]) return l + int'(r / b_w[b]);
      r -= longint'(h - l + 1) * b_w[b];
    end
    return lo;
  endfunction

  // A length in [lo, hi], uniform.
  function int uniform_len(int lo, int hi);
    return lo + int'(longint'(len_pick) % (hi - lo + 1));
  endfunction

  // The length of the kind (octets with the FCS).
  function int kind_len();
    case (kind)
      RX_RUNT_GOOD, RX_RUNT_BAD:  return uniform_len(18, 63);
      RX_OVER_GOOD, RX_OVER_BAD:  return uniform_len(max_len + 1, max_len + 64);
      RX_LEN_SHORT, RX_LEN_LONG:  return uniform_len(64, 1000);
      RX_CTRL_WRONG_LEN:          return uniform_len(65, 128);
      RX_PAUSE, RX_PFC, RX_CTRL_WRONG_DA, RX_CTRL_BAD_FCS, RX_CTRL_UNSUP: return 64;
      RX_PHY_ERR:                 return weighted_len(256, max_len);
      default:                    return weighted_len(64, max_len);
    endcase
  endfunction

  function vg_frame header(int ethertype);
    vg_frame f = new();
    f.fill_random(14, da, sa, -1, 16'(ethertype));
    return f;
  endfunction

  // A MAC control frame: opcode and parameters, zero pad to 60 octets (len - 4 in general).
  function vg_frame ctrl_frame(bit [47:0] dst, bit [15:0] op, int n);
    vg_frame f = header(16'h8808);
    for (int i = 0; i < 6; i++) f.data[i] = dst[8*i+:8];
    f.data.push_back(op[15:8]);
    f.data.push_back(op[7:0]);
    if (op == 16'h0001) begin
      f.data.push_back(quanta[15:8]);
      f.data.push_back(quanta[7:0]);
    end else if (op == 16'h0101) begin
      f.data.push_back(8'h00);
      f.data.push_back(pfc_vector);
      for (int p = 0; p < 8; p++) begin
        f.data.push_back(pfc_time[p][15:8]);
        f.data.push_back(pfc_time[p][7:0]);
      end
    end
    while (f.data.size() < n - 4) f.data.push_back(8'h00);
    return f;
  endfunction

  function void post_randomize();
    bit [47:0] pause_da = 48'h01_00_00_C2_80_01;
    bit [15:0] ctl_op = pfc_not_pause ? 16'h0101 : 16'h0001;
    frame = null;
    seq_no++;
    len = kind_len();
    if (quanta_min == 0 && quanta_zero_pick == 0) quanta = 0;
    case (kind)
      RX_LOCAL_FAULT:    return;
      RX_PAUSE:          frame = ctrl_frame(pause_da, 16'h0001, 64);
      RX_PFC:            frame = ctrl_frame(pause_da, 16'h0101, 64);
      RX_CTRL_WRONG_DA:  frame = ctrl_frame(48'h22_00_00_5E_00_02, ctl_op, 64);
      RX_CTRL_WRONG_LEN: frame = ctrl_frame(pause_da, ctl_op, len);
      RX_CTRL_BAD_FCS:   frame = ctrl_frame(pause_da, ctl_op, 64);
      RX_CTRL_UNSUP:     frame = ctrl_frame(pause_da, opcode, 64);
      RX_LEN_SHORT, RX_LEN_LONG: begin
        // Length/Type a length: the data (len - 18 octets) is shorter or longer than it
        int data = len - 18;
        int lt = (kind == RX_LEN_SHORT) ? data + 1 + (seq_no % 200) : data - 1 - (seq_no % 40);
        if (lt > 1500) lt = 1500;
        if (lt < 0) lt = 0;
        if (kind == RX_LEN_LONG && len == 64) lt = data;  // padding: no error at 64 octets
        frame = header(lt);
        while (frame.data.size() < len - 4) frame.data.push_back(8'($urandom));
      end
      default: begin
        frame = header(16'h88B5);
        while (frame.data.size() < len - 4) frame.data.push_back(8'($urandom));
      end
    endcase
    vg_crc::append_fcs(frame.data);
    if (kind inside {RX_BAD_FCS, RX_RUNT_BAD, RX_OVER_BAD, RX_CTRL_BAD_FCS})
      frame.data[frame.data.size()-1-(seq_no%4)] ^= 8'(1 << (seq_no % 8));
    if (kind == RX_PHY_ERR) begin
      frame.far_e_octet = 14 + (len - 18) * e_pos / 100;
      frame.line_err    = 1;
    end
    frame.tag = kind.name();
  endfunction
endclass
