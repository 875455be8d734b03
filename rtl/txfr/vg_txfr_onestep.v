`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_onestep: one-step Sync rewrite in the framer's s1 stage.
// Function: with cfg_onestep_en_i, an EXPRESS frame or START mPacket whose EtherType (after
// at most one 802.1Q tag) is 0x88F7, PTP messageType 0 (Sync), twoStepFlag (flagField
// octet 0, bit 1) 0 gets the egress time (tx_time_*_i, 3 cycles after the s1 preamble
// slot, with beat 2): originTimestamp (PTP octets 34..43, frame octets 48..57 untagged,
// 52..61 tagged) = its seconds and whole ns; correctionField (PTP octets 8..15, frame
// octets 22..29 / 26..33, signed 64 bits of 2^-16 ns, most significant octet first) = the
// host's value + the fraction (mod 2^64). The fraction lands in correctionField's last two
// octets (beat 3 lanes 4-5 / beat 4 lanes 0-1); its carry into the octets of the beat
// before comes from a look-ahead on the beat the slot takes in the same cycle (la_*_i):
// a 16-bit carry, and untagged an all-ones test of octets 24..27. The CRC stage after s1
// covers the new octets (FCS, or the mCRC and the FCS of a preempted frame).
// Latency: none (combinational on the s1 beat; one 16-bit add and a select in front of
// the CRC); flags are registered from beats 1..3. Handshake: none; one slot per cycle.
// Clock domain: clk_i (core). Reset: asynchronous, active low; beat count and flags
// clear; the held time is datapath. Parameters: none.
module vg_txfr_onestep (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // configuration
    input  wire        cfg_onestep_en_i,
    // s1 slot of the framer
    input  wire        s1_pre_i,          // preamble slot: a frame starts
    input  wire        s1_dat_i,          // frame beat
    input  wire [ 2:0] s1_kind_i,         // VG_MM_KIND_* (valid with s1_pre_i)
    input  wire [ 3:0] s1_bytes_i,        // valid lanes of the beat
    input  wire [63:0] s1_data_i,
    // look-ahead: the beat the slot takes in this cycle (the next s1 beat of the frame)
    input  wire        la_valid_i,        // a beat is taken
    input  wire        la_eof_i,          // it is the frame's last beat
    input  wire [ 3:0] la_bytes_i,        // its valid lanes when la_eof_i
    input  wire [63:0] la_data_i,
    // egress time of the frame in s1 (from the early start-of-frame event)
    input  wire        tx_time_valid_i,
    input  wire [47:0] tx_time_sec_i,
    input  wire [29:0] tx_time_ns_i,
    input  wire [15:0] tx_time_frac_i,    // 2^-16 ns
    // the beat with correctionField and originTimestamp rewritten
    output reg  [63:0] s1_data_o
);

  `include "vg_mac.vh"

  localparam [15:0] ETYPE_PTP = 16'h88F7;
  localparam [15:0] ETYPE_VLAN = 16'h8100;
  localparam [3:0] MSG_SYNC = 4'h0;
  localparam integer TWO_STEP_BIT = 1;
  localparam integer BCNT_W = 3;
  localparam [BCNT_W-1:0] BEAT_1 = 3'd1;
  localparam [BCNT_W-1:0] BEAT_2 = 3'd2;
  localparam [BCNT_W-1:0] BEAT_3 = 3'd3;
  localparam [BCNT_W-1:0] BEAT_4 = 3'd4;
  localparam [BCNT_W-1:0] BEAT_6 = 3'd6;
  localparam [BCNT_W-1:0] BEAT_7 = 3'd7;
  localparam integer FRAC_W = 16;

  // ---- beat count of the frame (saturates after beat 7) ----
  reg  [BCNT_W-1:0] bcnt_q;
  reg               bdone_q;  // beat 7 has passed
  reg               exp_q;  // EXPRESS frame or START mPacket with one-step enabled
  reg               plain_q;  // untagged PTP, Sync so far
  reg               tag_q;  // 802.1Q tag, then PTP, Sync so far
  reg               sync_u_q;  // untagged one-step Sync: rewrite
  reg               sync_t_q;  // tagged one-step Sync: rewrite
  reg  [      47:0] sec_q;
  reg  [      31:0] ns_q;
  reg  [FRAC_W-1:0] frac_q;
  wire [      15:0] et1 = {s1_data_i[39:32], s1_data_i[47:40]};  // octets 12, 13
  wire [      15:0] et2 = {s1_data_i[7:0], s1_data_i[15:8]};  // octets 16, 17
  wire              b1 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_1);
  wire              b2 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_2);
  wire              b3 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_3);
  wire              b4 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_4);
  wire              b6 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_6);
  wire              b7 = s1_dat_i & ~bdone_q & (bcnt_q == BEAT_7);
  wire              kind_first;  // the frame's first (or only) mPacket
  // the decision is complete in the beat of the flag octet: octet 20 untagged (beat 2
  // lane 4), octet 24 tagged (beat 3 lane 0); correctionField starts in that beat
  wire              sync_u_d = plain_q & ~s1_data_i[32+TWO_STEP_BIT];
  wire              sync_t_d = tag_q & ~s1_data_i[TWO_STEP_BIT];

  assign kind_first = (s1_kind_i == VG_MM_KIND_EXPRESS) | (s1_kind_i == VG_MM_KIND_START);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcnt_q   <= {BCNT_W{1'b0}};
      bdone_q  <= 1'b0;
      exp_q    <= 1'b0;
      plain_q  <= 1'b0;
      tag_q    <= 1'b0;
      sync_u_q <= 1'b0;
      sync_t_q <= 1'b0;
    end else if (s1_pre_i) begin
      bcnt_q   <= {BCNT_W{1'b0}};
      bdone_q  <= 1'b0;
      exp_q    <= cfg_onestep_en_i & kind_first;
      plain_q  <= 1'b0;
      tag_q    <= 1'b0;
      sync_u_q <= 1'b0;
      sync_t_q <= 1'b0;
    end else if (s1_dat_i && !bdone_q) begin
      bcnt_q  <= bcnt_q + 1'b1;
      bdone_q <= (bcnt_q == BEAT_7);
      if (b1) begin
        // octets 12, 13 EtherType; octet 14 messageType (untagged)
        plain_q <= exp_q & (et1 == ETYPE_PTP) & (s1_data_i[51:48] == MSG_SYNC);
        tag_q   <= exp_q & (et1 == ETYPE_VLAN);
      end
      if (b2) begin
        // untagged: octet 20 flagField[0]; tagged: octets 16, 17 and octet 18 messageType
        sync_u_q <= sync_u_d;
        tag_q    <= tag_q & (et2 == ETYPE_PTP) & (s1_data_i[19:16] == MSG_SYNC);
      end
      if (b3) begin
        // tagged: octet 24 flagField[0]
        sync_t_q <= sync_t_d;
      end
    end
  end

  always @(posedge clk_i) begin
    if (tx_time_valid_i) begin
      sec_q  <= tx_time_sec_i;
      ns_q   <= {2'b00, tx_time_ns_i};
      frac_q <= tx_time_frac_i;
    end
  end

  // ---- look-ahead beat (lanes 0-5, those read) as s1 will hold it: lanes past an eof
  // beat's octets are zero, and so is a beat that does not follow (pad beats are zero; an
  // underrun aborts the frame) ----
  reg     [47:0] la;
  integer        m;

  always @* begin
    for (m = 0; m < 6; m = m + 1) begin
      la[8*m+:8] = (la_valid_i && (!la_eof_i || (m < la_bytes_i))) ? la_data_i[8*m+:8] : 8'd0;
    end
  end

  // ---- correctionField sums ----
  // The time arrives with beat 2: in that cycle the fraction comes straight from the input.
  wire [FRAC_W-1:0] frac_b2 = tx_time_valid_i ? tx_time_frac_i : frac_q;
  // untagged: beat 2 lanes 6-7 (bits 63:48), beat 3 lanes 0-3 (47:16) and 4-5 (15:0)
  wire [15:0] u_hi = {s1_data_i[55:48], s1_data_i[63:56]};
  wire [16:0] u_la_lo = {1'b0, la[39:32], la[47:40]} + {1'b0, frac_b2};
  wire u_la_cry = u_la_lo[16] & (&la[31:0]);
  wire [15:0] u_hi_new = u_hi + {15'd0, u_la_cry};
  wire [31:0] u_mid = {s1_data_i[7:0], s1_data_i[15:8], s1_data_i[23:16], s1_data_i[31:24]};
  wire [16:0] u_lo = {1'b0, s1_data_i[39:32], s1_data_i[47:40]} + {1'b0, frac_q};
  wire [31:0] u_mid_new = u_mid + {31'd0, u_lo[16]};
  // tagged: beat 3 lanes 2-7 (bits 63:16), beat 4 lanes 0-1 (15:0)
  wire [47:0] t_hi = {
    s1_data_i[23:16],
    s1_data_i[31:24],
    s1_data_i[39:32],
    s1_data_i[47:40],
    s1_data_i[55:48],
    s1_data_i[63:56]
  };
  wire [16:0] t_la_lo = {1'b0, la[7:0], la[15:8]} + {1'b0, frac_q};
  wire [47:0] t_hi_new = t_hi + {47'd0, t_la_lo[16]};
  wire [15:0] t_lo = {s1_data_i[7:0], s1_data_i[15:8]} + frac_q;

  // ---- new octets, most significant first, and the lanes they replace ----
  reg [63:0] ins;
  reg [7:0] ins_en;
  integer l;

  always @* begin
    ins    = 64'd0;
    ins_en = 8'd0;
    if (b2 && sync_u_d) begin
      ins    = {u_hi_new[7:0], u_hi_new[15:8], 48'd0};
      ins_en = 8'hC0;
    end else if (b3 && sync_u_q) begin
      ins = {
        16'd0,
        u_lo[7:0],
        u_lo[15:8],
        u_mid_new[7:0],
        u_mid_new[15:8],
        u_mid_new[23:16],
        u_mid_new[31:24]
      };
      ins_en = 8'h3F;
    end else if (b3 && sync_t_d) begin
      ins = {
        t_hi_new[7:0],
        t_hi_new[15:8],
        t_hi_new[23:16],
        t_hi_new[31:24],
        t_hi_new[39:32],
        t_hi_new[47:40],
        16'd0
      };
      ins_en = 8'hFC;
    end else if (b4 && sync_t_q) begin
      ins    = {48'd0, t_lo[7:0], t_lo[15:8]};
      ins_en = 8'h03;
    end else if (b6 && sync_u_q) begin
      ins = {
        ns_q[23:16],
        ns_q[31:24],
        sec_q[7:0],
        sec_q[15:8],
        sec_q[23:16],
        sec_q[31:24],
        sec_q[39:32],
        sec_q[47:40]
      };
      ins_en = 8'hFF;
    end else if (b7 && sync_u_q) begin
      ins    = {48'd0, ns_q[7:0], ns_q[15:8]};
      ins_en = 8'h03;
    end else if (b6 && sync_t_q) begin
      ins    = {sec_q[23:16], sec_q[31:24], sec_q[39:32], sec_q[47:40], 32'd0};
      ins_en = 8'hF0;
    end else if (b7 && sync_t_q) begin
      ins    = {16'd0, ns_q[7:0], ns_q[15:8], ns_q[23:16], ns_q[31:24], sec_q[7:0], sec_q[15:8]};
      ins_en = 8'h3F;
    end
  end

  // only the carries of the look-ahead sums are used
  wire unused_la_sums = ^{u_la_lo[15:0], t_la_lo[15:0], la_data_i[63:48]};

  always @* begin
    s1_data_o = s1_data_i;
    for (l = 0; l < 8; l = l + 1) begin
      if (ins_en[l] && (l < s1_bytes_i)) begin
        s1_data_o[8*l+:8] = ins[8*l+:8];
      end
    end
  end

endmodule
`resetall
