`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxmac_track: frame tracker of the RX MAC.
// Function: follows one frame on the aligned words (s2) from the start to its end: a word
// whose first control lane holds /T/ (good end) or any other control character (PHY
// error); the octets before that lane belong to the frame. It counts the octets against
// cfg_max_frame_len_i (sampled at the start, FCS included): the word that would exceed it
// is cut at the maximum and ends the delivered frame as oversize; the rest of the frame
// up to its end on the line is not delivered but its octets still go to the CRC
// (w_crc_*) and are counted (w_ext_len_o), so the FCS and the length of the whole frame
// are known at its line end (w_end_o). It flags an 802.1Q tag (TPID in octets 12-13),
// which allows 4 more octets. Each mPacket (express frame, preemptable fragment,
// verify or respond) is followed alone, and carries its kind, SMD frame count and
// fragment count; the octet budget and the tag of the preemptable frame are kept across
// its fragments (saved at the end of each SMD-S or SMD-C mPacket, restored at the next
// SMD-C, plus the 4 mCRC octets of the fragment before, which are not frame octets).
// Each word leaves as one s3 word with its octet count, the mPacket length so far and, on
// the end word, the status. A start while cfg_rx_en_i is low is ignored.
// Latency: 1 cycle, s2 to s3.
// Handshake: none; one word every cycle.
// Clock domain: clk_i (core). Reset: asynchronous, active low; no frame in progress; the
// word registers are not reset.
module vg_rxmac_track (
    // clock and reset (core domain)
    input wire clk_i,
    input wire rst_ni,
    // configuration (sampled at a frame start)
    input wire cfg_rx_en_i,
    input wire [13:0] cfg_max_frame_len_i,
    input wire cfg_fcs_strip_i,
    // s2: aligned word and its decode from vg_rxmac_align
    input wire [63:0] aw_i,
    input wire [3:0] ctl_pos_i,
    input wire ctl_term_i,
    input wire start_i,
    input wire [2:0] start_kind_i,
    input wire [1:0] start_fnum_i,
    input wire [1:0] start_frag_i,
    // s3: frame words
    output wire w_vld_o,  // the word carries 1..8 frame octets
    output wire [63:0] w_data_o,
    output wire [3:0] w_bytes_o,
    output wire w_sof_o,  // first word with frame octets
    output wire w_done_o,  // the frame ends with this word (it may carry no octet)
    output wire [13:0] w_len_o,  // frame octets up to and including this word
    output wire w_strip_o,  // the frame's FCS is to be removed
    output wire w_phy_o,  // on w_end_o: ended by a control character other than /T/
    output wire w_ovs_o,  // on w_done_o: cut at the maximum length
    output wire w_crc_vld_o,  // the word carries octets for the CRC (delivered or not)
    output wire [3:0] w_crc_bytes_o,  // its frame octets on the line, 1..8
    output wire w_end_o,  // the mPacket ends on the line (with w_done_o unless cut)
    output wire [13:0] w_ext_len_o,  // on w_end_o: octets beyond the cut, saturating
    output wire w_vlan_o,  // on w_done_o: 802.1Q tag seen
    output wire [2:0] w_kind_o,  // VG_MM_KIND_* of the mPacket
    output wire [1:0] w_fnum_o,  // its SMD frame count
    output wire [1:0] w_frag_o  // its fragment count (SMD-C)
);

  `include "vg_mac.vh"

  localparam integer LW = 14;
  localparam [3:0] POS_NONE = 4'd8;
  localparam [LW-1:0] TAG_WORD_POS = 14'd8;  // the TPID is in the second word, lanes 4-5
  localparam [3:0] TAG_BYTES = 4'd6;
  localparam [15:0] TPID_WIRE = {VG_ETYPE_VLAN[7:0], VG_ETYPE_VLAN[15:8]};  // lane 5, lane 4
  localparam [LW-1:0] TAG_ROOM = 14'd4;  // octets a tagged frame may exceed the maximum by
  localparam [LW-1:0] MCRC_LEN = 14'd4;  // mCRC octets of a fragment, not frame octets

  reg           in_frame_q;  // collecting a frame
  reg           in_frame_d;
  reg           ext_q;  // past the cut of a frame over the maximum: CRC only, to its end
  reg           ext_d;
  reg  [LW-1:0] ext_len_q;  // octets beyond the cut so far, saturating
  reg  [LW-1:0] ext_len_d;
  reg           first_q;  // no frame octet delivered yet
  reg           first_d;
  reg           vlan_q;
  reg           vlan_d;
  reg  [   2:0] kind_q;  // kind, frame count and fragment count of the mPacket
  reg  [   2:0] kind_d;
  reg  [   1:0] fnum_q;
  reg  [   1:0] fnum_d;
  reg  [   1:0] frag_q;
  reg  [   1:0] frag_d;
  reg           tag_en_q;  // the mPacket starts a frame: look for the tag
  reg           tag_en_d;
  reg  [LW-1:0] pm_rem_q;  // preemptable frame: octets still allowed after its last fragment
  reg  [LW-1:0] pm_rem_d;
  reg           pm_vlan_q;  // preemptable frame: tag seen
  reg           pm_vlan_d;
  wire          pm_kind = (kind_q == VG_MM_KIND_START) || (kind_q == VG_MM_KIND_CONT);
  reg           strip_q;
  reg           strip_d;
  reg  [LW-1:0] pos_q;  // frame octets so far
  reg  [LW-1:0] pos_d;
  reg  [LW-1:0] rem_q;  // octets still allowed
  reg  [LW-1:0] rem_d;

  // ---- word decode ----
  wire          ctl_end;  // a control lane ends the frame in this word
  wire          over;  // more octets than the room left: cut
  wire [   3:0] nbytes;  // frame octets of this word
  wire          done;
  wire          phy;
  wire          line_end;  // the frame ends on the line in this word
  wire [   3:0] xbytes;  // octets of this word beyond the cut
  wire [  LW:0] ext_sum;
  wire          vlan_now;
  wire [LW-1:0] len;
  wire          vld;

  assign ctl_end = (ctl_pos_i != POS_NONE);
  assign over = in_frame_q && (rem_q < {10'd0, ctl_pos_i});
  assign nbytes = over ? rem_q[3:0] : ctl_pos_i;  // rem_q < ctl_pos_i <= 8 when over
  assign done = in_frame_q && (ctl_end || over);
  // The line end of a cut frame is its first control character (or a new start, whose
  // /S/ is one); a word holding both the cut and the end does both.
  assign line_end = (in_frame_q || ext_q) && (ctl_end || (start_i && cfg_rx_en_i));
  assign phy = line_end && ctl_end && !ctl_term_i;
  assign xbytes = in_frame_q ? (over ? (ctl_pos_i - rem_q[3:0]) : 4'd0) :
      (ext_q ? ctl_pos_i : 4'd0);
  assign ext_sum = {1'b0, in_frame_q ? {LW{1'b0}} : ext_len_q} + {11'd0, xbytes};
  assign vlan_now = in_frame_q && tag_en_q && (pos_q == TAG_WORD_POS) &&
      (nbytes >= TAG_BYTES) && (aw_i[47:32] == TPID_WIRE);
  assign len = pos_q + {10'd0, nbytes};
  assign vld = in_frame_q && (nbytes != 4'd0);

  // ---- frame state ----
  // A start ends any frame in progress: its /S/ is a control lane of the same aligned
  // word or of an earlier one, so the old frame's end word leaves in this cycle.
  always @* begin
    in_frame_d = in_frame_q;
    ext_d      = ext_q;
    ext_len_d  = ext_sum[LW] ? {LW{1'b1}} : ext_sum[LW-1:0];
    first_d    = first_q;
    vlan_d     = vlan_q;
    kind_d     = kind_q;
    fnum_d     = fnum_q;
    frag_d     = frag_q;
    tag_en_d   = tag_en_q;
    strip_d    = strip_q;
    pos_d      = pos_q;
    rem_d      = rem_q;
    if (in_frame_q) begin
      pos_d   = len;
      rem_d   = rem_q - {10'd0, nbytes} + (vlan_now ? TAG_ROOM : {LW{1'b0}});
      first_d = first_q && !vld;
      vlan_d  = vlan_q || vlan_now;
      if (done) begin
        in_frame_d = 1'b0;
        ext_d      = over && !line_end;
      end
    end
    if (ext_q && line_end) begin
      ext_d = 1'b0;
    end
    if (start_i && cfg_rx_en_i) begin
      in_frame_d = 1'b1;
      ext_d      = 1'b0;
      first_d    = 1'b1;
      vlan_d     = 1'b0;
      kind_d     = start_kind_i;
      fnum_d     = start_fnum_i;
      frag_d     = start_frag_i;
      tag_en_d   = (start_kind_i == VG_MM_KIND_EXPRESS) || (start_kind_i == VG_MM_KIND_START);
      strip_d    = cfg_fcs_strip_i;
      pos_d      = {LW{1'b0}};
      rem_d      = cfg_max_frame_len_i;
      if (start_kind_i == VG_MM_KIND_CONT) begin
        vlan_d = pm_vlan_q;
        rem_d  = pm_rem_q + MCRC_LEN;
      end
    end
  end

  // Octet budget and tag of the preemptable frame, saved at the end of each of its
  // mPackets. A frame ended in error is discarded whole, so a stale budget is never used.
  always @* begin
    pm_rem_d  = pm_rem_q;
    pm_vlan_d = pm_vlan_q;
    if (done && pm_kind) begin
      pm_rem_d  = rem_q - {10'd0, nbytes} + (vlan_now ? TAG_ROOM : {LW{1'b0}});
      pm_vlan_d = vlan_q || vlan_now;
    end
  end

  // ---- control registers ----
  reg w_vld_q;
  reg w_sof_q;
  reg w_done_q;
  reg w_crc_vld_q;
  reg w_end_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q  <= 1'b0;
      ext_q       <= 1'b0;
      first_q     <= 1'b0;
      vlan_q      <= 1'b0;
      kind_q      <= VG_MM_KIND_EXPRESS;
      fnum_q      <= 2'd0;
      frag_q      <= 2'd0;
      tag_en_q    <= 1'b0;
      pm_rem_q    <= {LW{1'b0}};
      pm_vlan_q   <= 1'b0;
      strip_q     <= 1'b0;
      pos_q       <= {LW{1'b0}};
      rem_q       <= {LW{1'b0}};
      w_vld_q     <= 1'b0;
      w_sof_q     <= 1'b0;
      w_done_q    <= 1'b0;
      w_crc_vld_q <= 1'b0;
      w_end_q     <= 1'b0;
    end else begin
      in_frame_q  <= in_frame_d;
      ext_q       <= ext_d;
      first_q     <= first_d;
      vlan_q      <= vlan_d;
      kind_q      <= kind_d;
      fnum_q      <= fnum_d;
      frag_q      <= frag_d;
      tag_en_q    <= tag_en_d;
      pm_rem_q    <= pm_rem_d;
      pm_vlan_q   <= pm_vlan_d;
      strip_q     <= strip_d;
      pos_q       <= pos_d;
      rem_q       <= rem_d;
      w_vld_q     <= vld;
      w_sof_q     <= vld && first_q;
      w_done_q    <= done;
      w_crc_vld_q <= (in_frame_q || ext_q) && (ctl_pos_i != 4'd0);
      w_end_q     <= line_end;
    end
  end

  // ---- s3 word registers ----
  reg [  63:0] w_data_q;
  reg [   3:0] w_bytes_q;
  reg [   3:0] w_crc_bytes_q;
  reg [LW-1:0] w_len_q;
  reg [LW-1:0] w_ext_len_q;
  reg          w_strip_q;
  reg          w_phy_q;
  reg          w_ovs_q;
  reg          w_vlan_q;
  reg [   2:0] w_kind_q;
  reg [   1:0] w_fnum_q;
  reg [   1:0] w_frag_q;

  // s3 word flags: strip, PHY error, oversize, tag, kind and fragment numbers (reset)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_strip_q <= 1'b0;
      w_phy_q   <= 1'b0;
      w_ovs_q   <= 1'b0;
      w_vlan_q  <= 1'b0;
      w_kind_q  <= 3'd0;
      w_fnum_q  <= 2'd0;
      w_frag_q  <= 2'd0;
    end else if (in_frame_q || ext_q) begin
      w_strip_q <= strip_q;
      w_phy_q   <= phy;
      w_ovs_q   <= over;
      w_vlan_q  <= vlan_q || vlan_now;
      w_kind_q  <= kind_q;
      w_fnum_q  <= fnum_q;
      w_frag_q  <= frag_q;
    end
  end

  always @(posedge clk_i) begin
    if (in_frame_q || ext_q) begin
      w_data_q      <= aw_i;
      w_crc_bytes_q <= ctl_pos_i;
      w_ext_len_q   <= ext_len_d;
    end
    if (in_frame_q) begin
      w_bytes_q <= nbytes;
      w_len_q   <= len;
    end
  end

  // octets beyond the cut (the word registers above carry the count to s3)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_len_q <= {LW{1'b0}};
    end else if (in_frame_q || ext_q) begin
      ext_len_q <= ext_len_d;
    end
  end

  assign w_vld_o       = w_vld_q;
  assign w_data_o      = w_data_q;
  assign w_bytes_o     = w_bytes_q;
  assign w_sof_o       = w_sof_q;
  assign w_done_o      = w_done_q;
  assign w_len_o       = w_len_q;
  assign w_strip_o     = w_strip_q;
  assign w_phy_o       = w_phy_q;
  assign w_ovs_o       = w_ovs_q;
  assign w_crc_vld_o   = w_crc_vld_q;
  assign w_crc_bytes_o = w_crc_bytes_q;
  assign w_end_o       = w_end_q;
  assign w_ext_len_o   = w_ext_len_q;
  assign w_vlan_o      = w_vlan_q;
  assign w_kind_o      = w_kind_q;
  assign w_fnum_o      = w_fnum_q;
  assign w_frag_o      = w_frag_q;

endmodule
`resetall
