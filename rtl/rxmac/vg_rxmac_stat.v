`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxmac_stat: RX frame record of the RX MAC for the statistics unit.
// Function: watches the output stream (both contexts, a reassembled frame once, at its
// eof) and sends one record per frame: the length as received (the delivered length, plus
// the octets a discarded reassembly took in but did not deliver (rx_undel_i), plus the FCS
// when cfg_fcs_strip_i removed it; for a frame cut at the maximum, plus the octets beyond
// the cut, saturating at 16383), and the flags of vg_stat_pkg.vh: FCS and PHY error,
// reassembly error; RFC 2819 size classes by the length (a runt is undersize with a good
// FCS and no PHY error or reassembly error, a fragment with a bad FCS or a PHY error; over
// 1518 octets oversize with a good FCS, no PHY error and no reassembly error, a jabber with
// a bad FCS or a PHY error); too long (cut at the configured maximum); the group and broadcast bits
// of the destination address and cfg_fcs_strip_i (per context at its sof beat), the
// context (PMAC); MAC control and length error from the MAC control decode's status bits,
// PAUSE and unsupported opcode from its eof flags. An express frame that delivers no beat
// but had octets (at most 4, stripped) is recorded from zero_i, one cycle later when an eof
// record takes the same cycle.
// Latency: the record 1 cycle after the eof beat. Handshake: none (one-cycle record).
// Clock domain: core. Reset: asynchronous, active low; no record.
// Parameters: none.
module vg_rxmac_stat (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // configuration
    input  wire        cfg_fcs_strip_i,
    // RX MAC output stream
    input  wire        rx_valid_i,
    input  wire        rx_ctx_i,
    input  wire [47:0] rx_da_i,
    input  wire [ 3:0] rx_bytes_i,
    input  wire        rx_sof_i,
    input  wire        rx_eof_i,
    input  wire [13:0] rx_len_i,
    input  wire [ 8:0] rx_stat_i,
    input  wire        rx_pause_i,
    input  wire        rx_unsup_i,
    // octets beyond the cut of the last cut frame (vg_rxmac_emit), read on its eof beat
    input  wire [13:0] ovs_ext_i,
    // octets that a discarded reassembly took in but did not deliver (merge, on its eof)
    input  wire [ 3:0] rx_undel_i,
    // express frame without a beat: its octets received, status and FCS result
    input  wire        zero_i,
    input  wire [13:0] zero_len_i,
    input  wire [ 7:0] zero_stat_i,
    input  wire        zero_fcs_ok_i,
    // RX frame record
    output wire        stat_rx_valid_o,
    output wire [13:0] stat_rx_len_o,
    output wire [14:0] stat_rx_flags_o   // VG_STAT_RXF_* bits
);

  `include "vg_mac.vh"
  `include "vg_stat_pkg.vh"

  localparam [13:0] FCS_LEN = 14'd4;
  localparam [13:0] LEN_SAT = 14'h3FFF;
  // RFC 2819: etherStatsOversizePkts and etherStatsJabbers count frames longer than 1518
  // octets (excluding framing bits, including the FCS), whatever the configured maximum
  localparam [13:0] RMON_MAX_LEN = 14'd1518;

  reg  [              1:0] bcast_q;  // per context: the frame's destination is broadcast
  reg  [              1:0] group_q;  // per context: group destination
  reg  [              1:0] strip_q;  // per context: cfg_fcs_strip_i at the frame's sof beat
  wire                     strip;
  reg                      vld_q;
  reg  [             13:0] len_q;
  reg  [VG_STAT_RXF_W-1:0] flags_q;
  reg  [VG_STAT_RXF_W-1:0] flags_d;
  wire                     sof_beat;
  wire                     eof_beat;
  wire                     da_bcast;
  wire                     da_group;
  wire                     bcast;
  wire                     group;
  wire                     fcs;
  wire                     cut;
  wire                     jabber;
  wire                     long;  // over 1518 octets as received
  wire                     phy;
  wire                     reasm;
  wire                     good;  // good FCS, no PHY error, no reassembly error
  wire [             14:0] rcv_len;  // octets taken in: delivered, or of a discarded reassembly
  wire [             14:0] cut_len;  // octets taken in plus those beyond the cut
  wire [             13:0] eof_len;
  wire                     zero_rec;  // a frame without a beat to record
  reg                      pend_q;  // a zero record waits for a cycle without eof record
  reg  [             13:0] pend_len_q;
  reg  [VG_STAT_RXF_W-1:0] pend_flags_q;
  reg  [VG_STAT_RXF_W-1:0] zero_flags;

  assign sof_beat = rx_valid_i & rx_sof_i;
  assign eof_beat = rx_valid_i & rx_eof_i & (rx_len_i != 14'd0);
  // A first beat of fewer than six octets carries no whole address: not a group frame.
  assign da_bcast = (rx_bytes_i >= 4'd6) & (rx_da_i == {48{1'b1}});
  assign da_group = (rx_bytes_i >= 4'd6) & rx_da_i[0];
  // A frame of one beat ends on its sof beat.
  assign bcast = rx_sof_i ? da_bcast : bcast_q[rx_ctx_i];
  assign group = rx_sof_i ? da_group : group_q[rx_ctx_i];
  assign fcs = rx_stat_i[VG_RX_STAT_FCS_ERR];
  assign strip = rx_sof_i ? cfg_fcs_strip_i : strip_q[rx_ctx_i];
  // A cut frame is over the configured maximum (aFrameTooLongErrors); its FCS is checked
  // over every octet received, up to its end, and its length is the length as received.
  assign cut = rx_stat_i[VG_RX_STAT_OVERSIZE];
  assign phy = rx_stat_i[VG_RX_STAT_PHY_ERR];
  assign reasm = rx_stat_i[VG_RX_STAT_REASM_ERR];
  assign good = ~fcs & ~phy & ~reasm;
  // The ending beat and the kept octets of a discarded reassembly are part of the frame as
  // received (for one cut at the maximum: every octet up to the cut) though not delivered.
  // Both sums are one stage: 14-bit adds of the registered merge outputs.
  assign rcv_len = {1'b0, rx_len_i} + {11'd0, rx_undel_i};
  assign cut_len = rcv_len + {1'b0, ovs_ext_i};
  assign eof_len  = cut ? (cut_len[14] ? LEN_SAT : cut_len[13:0]) :
      ((strip && (!rx_ctx_i || rx_len_i > FCS_LEN)) ? rcv_len[13:0] + FCS_LEN : rcv_len[13:0]);
  // RFC 2819 etherStatsOversizePkts / etherStatsJabbers: over 1518 octets, otherwise well
  // formed (oversize) or with a bad FCS (jabber; a PHY error counts as one)
  assign long = (eof_len > RMON_MAX_LEN);
  assign jabber = long & (fcs | phy);
  assign zero_rec = zero_i & (zero_len_i != 14'd0);

  always @* begin : p_flags
    flags_d                        = {VG_STAT_RXF_W{1'b0}};
    flags_d[VG_STAT_RXF_FCS_ERR]   = fcs;
    flags_d[VG_STAT_RXF_UNDERSIZE] = rx_stat_i[VG_RX_STAT_RUNT] & good;
    flags_d[VG_STAT_RXF_FRAGMENT]  = rx_stat_i[VG_RX_STAT_RUNT] & (fcs | phy);
    flags_d[VG_STAT_RXF_OVERSIZE]  = long & good;
    flags_d[VG_STAT_RXF_JABBER]    = jabber;
    flags_d[VG_STAT_RXF_PHY_ERR]   = phy;
    flags_d[VG_STAT_RXF_LEN_ERR]   = rx_stat_i[VG_RX_STAT_LEN_ERR];
    flags_d[VG_STAT_RXF_CTRL]      = rx_stat_i[VG_RX_STAT_MAC_CTRL];
    flags_d[VG_STAT_RXF_PAUSE]     = rx_pause_i;
    flags_d[VG_STAT_RXF_UNSUP_OP]  = rx_unsup_i;
    flags_d[VG_STAT_RXF_BCAST]     = bcast;
    flags_d[VG_STAT_RXF_MCAST]     = group & ~bcast;
    flags_d[VG_STAT_RXF_PMAC]      = rx_ctx_i;
    flags_d[VG_STAT_RXF_REASM_ERR] = reasm;
    flags_d[VG_STAT_RXF_TOO_LONG]  = cut;
  end

  // a frame without a beat: under 64 octets, no address, express
  always @* begin : p_zero_flags
    zero_flags                        = {VG_STAT_RXF_W{1'b0}};
    zero_flags[VG_STAT_RXF_FCS_ERR]   = ~zero_fcs_ok_i;
    zero_flags[VG_STAT_RXF_UNDERSIZE] = zero_fcs_ok_i & ~zero_stat_i[VG_RX_STAT_PHY_ERR];
    zero_flags[VG_STAT_RXF_FRAGMENT]  = ~zero_fcs_ok_i | zero_stat_i[VG_RX_STAT_PHY_ERR];
    zero_flags[VG_STAT_RXF_PHY_ERR]   = zero_stat_i[VG_RX_STAT_PHY_ERR];
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_q
    if (!rst_ni) begin
      bcast_q <= 2'b00;
      group_q <= 2'b00;
      strip_q <= 2'b00;
      vld_q   <= 1'b0;
      pend_q  <= 1'b0;
    end else begin
      if (sof_beat) begin
        bcast_q[rx_ctx_i] <= da_bcast;
        group_q[rx_ctx_i] <= da_group;
        strip_q[rx_ctx_i] <= cfg_fcs_strip_i;
      end
      vld_q  <= eof_beat | pend_q | zero_rec;
      // the eof record goes first; a waiting zero record goes in the next free cycle
      pend_q <= (eof_beat & (pend_q | zero_rec)) | (pend_q & zero_rec);
    end
  end

  always @(posedge clk_i) begin : p_rec_q
    if (eof_beat) begin
      len_q   <= eof_len;
      flags_q <= flags_d;
    end else if (pend_q) begin
      len_q   <= pend_len_q;
      flags_q <= pend_flags_q;
    end else if (zero_rec) begin
      len_q   <= zero_len_i;
      flags_q <= zero_flags;
    end
    if (zero_rec & (eof_beat | pend_q)) begin
      pend_len_q   <= zero_len_i;
      pend_flags_q <= zero_flags;
    end
  end

  assign stat_rx_valid_o = vld_q;
  assign stat_rx_len_o   = len_q;
  assign stat_rx_flags_o = flags_q;

endmodule
`resetall
