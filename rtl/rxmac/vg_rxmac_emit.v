`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxmac_emit: CRC check, end-of-mPacket placement, CRC strip and output register.
// Function: the CRC-32 runs over every octet of the s3 words (FCS or mCRC included); an
// SMD-C mPacket continues from the state before the last fragment's mCRC, ~(mCRC ^
// VG_MCRC_XOR), every other mPacket starts from VG_CRC32_INIT. A full word waits in the
// hold register (s4) until the next word shows whether it is the last beat (the next word
// may end the frame with no octet or, stripped, with FCS octets only). Beats then pass the
// emit register (s5) to vg_rxmac_merge with the CRC results of that cycle: FCS good or mCRC
// good (their residues). The last 4 octets of every preemptable, verify or respond mPacket
// are removed (an mCRC, or an FCS the merge puts back) and leave on rx_tail_o. A frame cut
// at the maximum keeps every octet up to the cut (its FCS is beyond it); its eof beat waits
// in the hold register until the frame's end on the line, so its FCS result covers every
// octet received; the octets beyond the cut leave on ovs_ext_o. An mPacket without any
// octet, and an express frame of at most 4 octets with the strip, deliver no beat (zero_o).
// Latency: 2 cycles, s3 word to rx_*_o (the CRC results are combinational from the CRC
// state); beats of an mPacket leave on consecutive cycles, except the eof beat of a cut
// frame, which leaves 2 cycles after the frame's end word.
// Handshake: none; no back-pressure.
// Clock domain: clk_i (core). Reset: asynchronous, active low; output valid and frame flags
// clear; data, length and status registers are not reset.
module vg_rxmac_emit (
    // clock and reset (core domain)
    input  wire        clk_i,
    input  wire        rst_ni,
    // s3: frame words from vg_rxmac_track
    input  wire        w_vld_i,
    input  wire [63:0] w_data_i,
    input  wire [ 3:0] w_bytes_i,
    input  wire        w_sof_i,
    input  wire        w_done_i,
    input  wire [13:0] w_len_i,
    input  wire        w_strip_i,
    input  wire        w_phy_i,
    input  wire        w_ovs_i,
    input  wire        w_crc_vld_i,
    input  wire [ 3:0] w_crc_bytes_i,
    input  wire        w_end_i,
    input  wire [13:0] w_ext_len_i,
    input  wire        w_vlan_i,
    input  wire [ 2:0] w_kind_i,
    input  wire [ 1:0] w_fnum_i,
    input  wire [ 1:0] w_frag_i,
    // mPacket beats (s5; rx_stat_o, rx_mcrc_ok_o combinational from the CRC state)
    output wire        rx_valid_o,
    output wire [63:0] rx_data_o,
    output wire [ 3:0] rx_bytes_o,
    output wire        rx_sof_o,
    output wire        rx_eof_o,
    output wire [13:0] rx_len_o,
    output wire [ 7:0] rx_stat_o,
    // mPacket sideband (s5): {verify shape on eof, frag, fnum, kind}, CRC results on eof
    output wire [ 7:0] rx_mp_o,
    output wire        rx_mcrc_ok_o,
    output wire [31:0] rx_tail_o,      // on eof: the last 4 octets received, octet 0 in [7:0]
    // a preemptable start beat leaves rx_*_o in the next cycle
    output wire        nxt_start_o,
    // mPacket that ended without an octet: one-cycle event, its status and sideband
    output wire        zero_o,
    output wire [ 7:0] zero_stat_o,
    output wire [ 7:0] zero_mp_o,
    output wire [13:0] zero_len_o,     // with zero_o: octets received (strip: up to 4)
    output wire        zero_fcs_ok_o,  // with zero_o: those octets end with a good FCS
    // octets beyond the cut of the last frame cut at the maximum (saturating), valid from
    // its eof beat until the next cut frame's line end
    output wire [13:0] ovs_ext_o
);

  `include "vg_mac.vh"

  localparam integer LW = 14;
  localparam [3:0] FCS_B = 4'd4;
  localparam [3:0] FULL_B = 4'd8;
  localparam [LW-1:0] FCS_LEN = 14'd4;
  localparam [LW-1:0] MIN_LEN = 14'd64;
  localparam [LW-1:0] VR_LEN = 14'd64;  // verify/respond: 60 zero octets and the mCRC
  localparam [LW-1:0] VR_LAST_POS = 14'd56;  // the word holding octets 56..63
  localparam integer MP_KIND = 0;  // rx_mp_o fields
  localparam integer MP_FNUM = 3;
  localparam integer MP_FRAG = 5;
  localparam integer MP_VR = 7;

  // state after 4 octets of d from state st (bit-serial, for constants only)
  function [31:0] crc_word;
    input [31:0] st;
    input [31:0] d;
    reg     [31:0] c;
    integer        k;
    begin
      c = st;
      for (k = 0; k < 32; k = k + 1) begin
        c = (c[0] ^ d[k]) ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
      crc_word = c;
    end
  endfunction

  // State after data and its mCRC: the FCS residue plus the data part of VG_MCRC_XOR
  // (the CRC is linear in state and data together).
  localparam [31:0] MCRC_RESIDUE = VG_CRC32_RESIDUE ^ crc_word(32'd0, VG_MCRC_XOR);

  wire        smd_kind = (w_kind_i != VG_MM_KIND_EXPRESS);  // preemptable, verify or respond
  wire        cont_kind = (w_kind_i == VG_MM_KIND_CONT);
  wire        pm_kind = cont_kind || (w_kind_i == VG_MM_KIND_START);  // preemptable fragment

  // ---- CRC over the s3 words; crc is the state after the previous cycle's word ----
  reg  [31:0] crc;
  reg  [31:0] crc_d;
  reg  [31:0] pm_tail_q;  // last 4 octets of the last preemptable mPacket (its mCRC)
  wire [31:0] crc_in;
  wire [31:0] crc_next;

  assign crc_in = !w_sof_i ? crc : (cont_kind ? ~(pm_tail_q ^ VG_MCRC_XOR) : VG_CRC32_INIT);

  vg_crc32_d64_next u_crc (
      .state_i(crc_in),
      .data_i (w_data_i),
      .bytes_i(w_crc_bytes_i),
      .next_o (crc_next)
  );

  always @* begin
    crc_d = w_crc_vld_i ? crc_next : crc;
  end

  // ---- s3 logic: frame status and delivered length of an end word ----
  wire          strip_ok;  // the FCS is removed (a frame of 4 octets or fewer keeps it)
  wire          strip_all;  // an express frame of 4 octets or fewer, stripped: no beat
  wire          cut_wait;  // the delivery ends at the cut; the frame goes on past it
  wire [   3:0] end_bytes;  // octets of the end word
  wire          fcs_only;  // the end word holds FCS octets only
  wire [LW-1:0] deliver_len;  // delivered length

  // A frame cut at the maximum is not stripped: its FCS is beyond the cut.
  assign strip_ok    = (w_strip_i || smd_kind) && (w_len_i > FCS_LEN) && !w_ovs_i;
  assign strip_all   = w_strip_i && !smd_kind && (w_len_i <= FCS_LEN) && w_vld_i && w_done_i;
  assign cut_wait    = w_done_i && w_ovs_i && !w_end_i;
  assign end_bytes   = w_vld_i ? w_bytes_i : 4'd0;
  assign fcs_only    = (end_bytes <= FCS_B);
  assign deliver_len = strip_ok ? (w_len_i - FCS_LEN) : w_len_i;

  reg [7:0] frame_stat;  // status without the FCS result

  always @* begin
    frame_stat                      = 8'd0;
    frame_stat[VG_RX_STAT_RUNT]     = (w_len_i < MIN_LEN);
    frame_stat[VG_RX_STAT_OVERSIZE] = w_ovs_i;
    frame_stat[VG_RX_STAT_PHY_ERR]  = w_phy_i;
    frame_stat[VG_RX_STAT_VLAN]     = w_vlan_i;
  end

  // ---- s3 logic: last 4 octets, verify/respond shape ----
  // The 4 octets before the end: with n octets in the end word, octets n..n+3 of lanes
  // 4-7 of the previous word followed by the end word. The previous word is in
  // the hold register (every beat of an mPacket but its last waits there one cycle).
  reg     [63:0] h_data_q;  // hold register data (s4)
  wire    [95:0] tail_win = {w_data_i, h_data_q[63:32]};
  reg     [31:0] tail_s3;
  reg            nz_q;  // a nonzero octet among octets 0..59 of the mPacket
  reg            nz_d;
  reg            nz_word;
  reg     [ 7:0] lane_mask;
  reg     [ 7:0] mp_s3;  // mPacket sideband of the s3 word
  integer        ln;

  always @* begin
    case (end_bytes)
      4'd1:    tail_s3 = tail_win[8+:32];
      4'd2:    tail_s3 = tail_win[16+:32];
      4'd3:    tail_s3 = tail_win[24+:32];
      4'd4:    tail_s3 = tail_win[32+:32];
      4'd5:    tail_s3 = tail_win[40+:32];
      4'd6:    tail_s3 = tail_win[48+:32];
      4'd7:    tail_s3 = tail_win[56+:32];
      4'd8:    tail_s3 = tail_win[64+:32];
      default: tail_s3 = tail_win[0+:32];
    endcase
  end

  always @* begin
    for (ln = 0; ln < 8; ln = ln + 1) begin
      lane_mask[ln] = (ln < w_bytes_i) &&
          ((w_len_i - {10'd0, w_bytes_i} != VR_LAST_POS) || (ln < FCS_B));
    end
    nz_word = |(w_data_i & {{8{lane_mask[7]}}, {8{lane_mask[6]}}, {8{lane_mask[5]}},
                            {8{lane_mask[4]}}, {8{lane_mask[3]}}, {8{lane_mask[2]}},
                            {8{lane_mask[1]}}, {8{lane_mask[0]}}});
    nz_d = nz_q;
    if (w_vld_i) begin
      nz_d = (nz_q && !w_sof_i) || nz_word;
    end
  end

  always @* begin
    mp_s3             = 8'd0;
    mp_s3[MP_KIND+:3] = w_kind_i;
    mp_s3[MP_FNUM+:2] = w_fnum_i;
    mp_s3[MP_FRAG+:2] = w_frag_i;
    mp_s3[MP_VR]      = (w_len_i == VR_LEN) && !nz_d;
  end

  // ---- s4 hold register and s5 emit register ----
  reg          h_vld_q;  // a beat is held
  reg          h_vld_d;
  reg          h_eof_q;  // the held beat is the frame's last: it leaves next cycle
  reg          h_eof_d;
  reg          h_wait_q;  // the held eof beat of a cut frame waits for the frame's line end
  reg          h_wait_d;
  reg          h_load;
  reg          h_meta;  // the held beat takes the end word's length, status and sideband
  reg          h_phy;  // the held cut beat takes a PHY error of the frame's line end
  reg [   7:0] h_stat_d;
  reg [   3:0] h_bytes_q;
  reg [   3:0] h_bytes_d;
  reg          h_sof_q;
  reg [LW-1:0] h_len_q;
  reg [   7:0] h_stat_q;
  reg [   7:0] h_mp_q;
  reg          e_vld_q;
  reg          e_vld_d;
  reg          e_eof_q;
  reg          e_eof_d;
  reg          e_late_q;  // eof beat that went through the hold register after its end word
  reg          e_late_d;
  reg [  63:0] e_data_q;
  reg [   3:0] e_bytes_q;
  reg [   3:0] e_bytes_d;
  reg          e_sof_q;
  reg [LW-1:0] e_len_q;
  reg [LW-1:0] e_len_d;
  reg [   7:0] e_stat_q;
  reg [   7:0] e_stat_d;
  reg [   7:0] e_mp_q;
  reg [   7:0] e_mp_d;
  reg [  31:0] e_tail_q;
  reg [  31:0] e_tail_d;
  reg [  31:0] tail_q;  // last 4 octets of the mPacket whose end word was in s3 last cycle
  reg          zero_d;
  reg          h_free;

  // A held beat that is not the last always sees a word of its own frame in the next
  // cycle (one aligned word per cycle while a frame is open).
  always @* begin
    e_vld_d   = 1'b0;
    e_eof_d   = 1'b0;
    e_late_d  = 1'b0;
    e_bytes_d = h_bytes_q;
    e_len_d   = h_len_q;
    e_stat_d  = h_stat_q;
    e_mp_d    = h_mp_q;
    e_tail_d  = tail_q;
    h_vld_d   = h_vld_q;
    h_eof_d   = h_eof_q;
    h_wait_d  = h_wait_q && !w_end_i;
    h_load    = 1'b0;
    h_meta    = 1'b0;
    h_phy     = h_wait_q && w_end_i && w_phy_i;
    h_bytes_d = w_bytes_i;
    zero_d    = 1'b0;
    h_free    = !h_vld_q || (h_eof_q && !h_wait_q);
    if (h_vld_q && h_wait_q) begin
      // cut frame: its last beat stays until the CRC has seen the frame's end
    end else if (h_vld_q && h_eof_q) begin
      // last beat, its end word was seen last cycle
      e_vld_d  = 1'b1;
      e_eof_d  = 1'b1;
      e_late_d = 1'b1;
      h_vld_d  = 1'b0;
    end else if (h_vld_q) begin
      e_vld_d = 1'b1;
      if (!w_done_i) begin
        h_load  = 1'b1;
        h_eof_d = 1'b0;
      end else if (cut_wait && (end_bytes == 4'd0)) begin
        // the held beat is the last one of a cut frame: it waits for the line end
        e_vld_d  = 1'b0;
        h_eof_d  = 1'b1;
        h_wait_d = 1'b1;
        h_meta   = 1'b1;
      end else if ((strip_ok && fcs_only) || (!strip_ok && (end_bytes == 4'd0))) begin
        // the held beat is the last one
        e_eof_d   = 1'b1;
        e_bytes_d = strip_ok ? (FCS_B + end_bytes) : FULL_B;
        e_len_d   = deliver_len;
        e_stat_d  = frame_stat;
        e_mp_d    = mp_s3;
        e_tail_d  = tail_s3;
        h_vld_d   = 1'b0;
      end else begin
        h_load    = 1'b1;
        h_eof_d   = 1'b1;
        h_wait_d  = cut_wait;
        h_bytes_d = strip_ok ? (end_bytes - FCS_B) : end_bytes;
      end
    end
    if (h_free && w_vld_i && !strip_all) begin
      h_load    = 1'b1;
      h_vld_d   = 1'b1;
      h_eof_d   = w_done_i;
      h_wait_d  = cut_wait;
      h_bytes_d = (w_done_i && strip_ok) ? (end_bytes - FCS_B) : w_bytes_i;
    end
    if (h_load) begin
      h_vld_d = 1'b1;
    end
    if (w_done_i && (!w_vld_i || strip_all) && h_free) begin
      zero_d = 1'b1;
    end
  end

  always @* begin
    h_stat_d = frame_stat;
    if (h_phy) begin
      h_stat_d = h_stat_q | (8'd1 << VG_RX_STAT_PHY_ERR);
    end
  end

  // ---- s5 logic: FCS result ----
  reg  done_s4_q;  // an end word was in s3 last cycle: crc holds the final state
  reg  fcs_ok_q;  // FCS result of the last frame, for an eof beat one cycle later
  reg  mcrc_ok_q;  // the same for the mCRC
  wire fcs_live;  // the CRC state is the residue of a good FCS
  wire mcrc_live;  // the CRC state is the residue of a good mCRC
  wire fcs_ok;
  wire mcrc_ok;

  assign fcs_live  = (crc == VG_CRC32_RESIDUE);
  assign mcrc_live = (crc == MCRC_RESIDUE);
  assign fcs_ok    = e_late_q ? fcs_ok_q : fcs_live;
  assign mcrc_ok   = e_late_q ? mcrc_ok_q : mcrc_live;

  reg [7:0] o_stat;

  always @* begin
    o_stat                     = e_stat_q;
    o_stat[VG_RX_STAT_FCS_ERR] = !fcs_ok;
  end

  // ---- control registers ----
  reg zero_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_vld_q   <= 1'b0;
      h_eof_q   <= 1'b0;
      h_wait_q  <= 1'b0;
      e_vld_q   <= 1'b0;
      e_eof_q   <= 1'b0;
      e_late_q  <= 1'b0;
      done_s4_q <= 1'b0;
      fcs_ok_q  <= 1'b0;
      mcrc_ok_q <= 1'b0;
      crc       <= VG_CRC32_INIT;
      nz_q      <= 1'b0;
      zero_q    <= 1'b0;
    end else begin
      h_vld_q   <= h_vld_d;
      h_eof_q   <= h_eof_d;
      h_wait_q  <= h_wait_d;
      e_vld_q   <= e_vld_d;
      e_eof_q   <= e_eof_d;
      e_late_q  <= e_late_d;
      done_s4_q <= w_end_i;
      crc       <= crc_d;
      nz_q      <= nz_d;
      if (done_s4_q) begin
        fcs_ok_q  <= fcs_live;
        mcrc_ok_q <= mcrc_live;
      end
      zero_q <= zero_d;
    end
  end

  // ---- datapath registers ----
  reg [   7:0] zero_stat_q;
  reg [   7:0] zero_mp_q;
  reg [LW-1:0] zero_len_q;
  reg [LW-1:0] ovs_ext_q;

  always @(posedge clk_i) begin
    if (h_load) begin
      h_data_q  <= w_data_i;
      h_bytes_q <= h_bytes_d;
    end
    if (h_load || h_meta) begin
      h_len_q <= deliver_len;
      h_mp_q  <= mp_s3;
    end
    if (h_load || h_meta || h_phy) begin
      h_stat_q <= h_stat_d;
    end
    // the line end of a cut frame (its cut word, or a later word while its beat waits)
    if (w_end_i && (h_wait_q || (w_done_i && w_ovs_i))) begin
      ovs_ext_q <= w_ext_len_i;
    end
    if (w_done_i) begin
      tail_q <= tail_s3;
    end
    if (w_done_i && pm_kind) begin
      pm_tail_q <= tail_s3;
    end
    if (e_vld_d) begin
      e_data_q  <= h_data_q;
      e_bytes_q <= e_bytes_d;
      e_len_q   <= e_len_d;
      e_stat_q  <= e_stat_d;
      e_mp_q    <= e_mp_d;
      e_tail_q  <= e_tail_d;
    end
    if (zero_d) begin
      zero_stat_q <= frame_stat;
      zero_mp_q   <= mp_s3;
      zero_len_q  <= w_len_i;
    end
  end

  // Start-of-frame marks of the held and the output beat (control, reset).
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_sof_q <= 1'b0;
      e_sof_q <= 1'b0;
    end else begin
      if (h_load) begin
        h_sof_q <= w_sof_i;
      end
      if (e_vld_d) begin
        e_sof_q <= h_sof_q;
      end
    end
  end

  assign rx_valid_o    = e_vld_q;
  assign rx_data_o     = e_data_q;
  assign rx_bytes_o    = e_bytes_q;
  assign rx_sof_o      = e_vld_q && e_sof_q;
  assign rx_eof_o      = e_vld_q && e_eof_q;
  assign rx_len_o      = e_len_q;
  assign rx_stat_o     = o_stat;
  assign zero_o        = zero_q;
  assign zero_stat_o   = zero_stat_q;
  assign zero_mp_o     = zero_mp_q;
  assign zero_len_o    = zero_len_q;
  assign zero_fcs_ok_o = fcs_live;  // zero_o is one cycle after the end word: final state
  assign ovs_ext_o     = ovs_ext_q;
  assign rx_mp_o       = e_mp_q;
  assign rx_mcrc_ok_o  = mcrc_ok;
  assign rx_tail_o     = e_tail_q;
  assign nxt_start_o   = e_vld_d && h_sof_q && (h_mp_q[MP_KIND+:3] == VG_MM_KIND_START);

endmodule
`resetall
