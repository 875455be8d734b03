`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_stat: TX frame record of the framer for the statistics unit.
// Function: one record per frame sent (at the end of its last fragment) or discarded for
// a link fault: the length from the destination address to the FCS as sent (the fragments
// of a preempted frame without their mCRCs), the class, and the flags of vg_stat_pkg.vh:
// ERR (ended with /E/), BCAST and MCAST (destination of the first beat), CTRL (Length/Type
// 0x8808 at octets 12..13) and PAUSE (with opcode 0x0001 or 0x0101 at octets 14..15), PMAC
// (preemptable MAC), FAULT_DROP. The first two beats of a frame are watched per MAC
// (express, preemptable), so an express frame between two fragments keeps both apart.
// Verify and respond mPackets are not frames and have no record.
// Latency: the record 1 cycle after the slot's end event (3 cycles after the last beat).
// Handshake: none; the record is one cycle, at most one per cycle (a discard that meets an
// end waits one cycle in a pending bit).
// Clock domain: core. Reset: asynchronous, active low; no frame seen.
// Parameters: none.
module vg_txfr_stat (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // frame stream from the MAC merge, as the slot takes it
    input  wire        mac_valid_i,
    input  wire        mac_ready_i,
    input  wire [63:0] mac_data_i,
    input  wire        mac_sof_i,
    input  wire [ 2:0] mac_cls_i,
    input  wire [ 2:0] mac_kind_i,
    // frame or fragment end and discard events of the slot
    input  wire        evt_end_i,
    input  wire        evt_end_err_i,
    input  wire        evt_end_final_i,
    input  wire        evt_end_psel_i,
    input  wire [14:0] evt_end_len_i,
    input  wire        evt_fault_drop_i,
    // TX frame record
    output wire        stat_tx_valid_o,
    output wire [13:0] stat_tx_len_o,
    output wire [ 2:0] stat_tx_cls_o,
    output wire [ 6:0] stat_tx_flags_o
);

  `include "vg_mac.vh"
  `include "vg_stat_pkg.vh"

  localparam [14:0] MCRC_LEN = 15'd4;

  // per MAC (0 express, 1 preemptable): sideband of its current frame
  reg  [              1:0] bcast_q;
  reg  [              1:0] group_q;
  reg  [              1:0] ctrl_q;
  reg  [              1:0] pause_q;
  reg  [              1:0] beat1_q;  // the frame's second beat is still to come
  reg  [              5:0] cls_q;
  reg  [             14:0] plen_q;  // octets of the preemptable frame's earlier fragments
  reg                      cur_q;  // MAC of the frame on the stream
  reg                      cur_vld_q;  // the frame on the stream is counted (not verify or respond)
  reg                      drop_pend_q;
  reg                      vld_q;
  reg  [             13:0] len_q;
  reg  [              2:0] rcls_q;
  reg  [VG_STAT_TXF_W-1:0] flags_q;
  wire                     beat;
  wire                     sof_cnt;  // sof of a counted frame or fragment
  wire                     sof_new;  // sof of a new frame (express or first fragment)
  wire                     m_sof;  // MAC of the sof beat
  wire [             15:0] ltype;
  wire [             15:0] opcode;
  wire                     rec_end;
  wire                     rec_drop;
  wire                     m_end;
  wire [             14:0] end_len;
  reg  [VG_STAT_TXF_W-1:0] end_flags;

  assign beat     = mac_valid_i & mac_ready_i;
  assign m_sof    = (mac_kind_i == VG_MM_KIND_START) | (mac_kind_i == VG_MM_KIND_CONT);
  assign sof_cnt  = beat & mac_sof_i & (m_sof | (mac_kind_i == VG_MM_KIND_EXPRESS));
  assign sof_new  = sof_cnt & (mac_kind_i != VG_MM_KIND_CONT);
  // octets 12..13 and 14..15 of the frame are lanes 4..7 of its second beat
  assign ltype    = {mac_data_i[39:32], mac_data_i[47:40]};
  assign opcode   = {mac_data_i[55:48], mac_data_i[63:56]};
  assign rec_end  = evt_end_i & evt_end_final_i;
  assign rec_drop = (evt_fault_drop_i | drop_pend_q) & ~rec_end;
  assign m_end    = evt_end_psel_i;
  assign end_len  = m_end ? plen_q + evt_end_len_i : evt_end_len_i;
  // lengths stay below 2^14 (VG_LEN_W); bit 14 only carries the adds
  wire unused_len_msb = end_len[14];

  always @* begin : p_flags
    end_flags                         = {VG_STAT_TXF_W{1'b0}};
    end_flags[VG_STAT_TXF_ERR]        = evt_end_err_i;
    end_flags[VG_STAT_TXF_BCAST]      = bcast_q[m_end];
    end_flags[VG_STAT_TXF_MCAST]      = group_q[m_end] & ~bcast_q[m_end];
    end_flags[VG_STAT_TXF_CTRL]       = ctrl_q[m_end];
    end_flags[VG_STAT_TXF_PAUSE]      = pause_q[m_end];
    end_flags[VG_STAT_TXF_PMAC]       = m_end;
    end_flags[VG_STAT_TXF_FAULT_DROP] = 1'b0;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_q
    if (!rst_ni) begin
      bcast_q     <= 2'b00;
      group_q     <= 2'b00;
      ctrl_q      <= 2'b00;
      pause_q     <= 2'b00;
      beat1_q     <= 2'b00;
      cur_q       <= 1'b0;
      cur_vld_q   <= 1'b0;
      plen_q      <= 15'd0;
      drop_pend_q <= 1'b0;
      vld_q       <= 1'b0;
    end else begin
      if (beat && mac_sof_i) begin
        cur_q     <= m_sof;
        cur_vld_q <= sof_cnt;
      end
      if (sof_new) begin
        bcast_q[m_sof] <= (mac_data_i[47:0] == {48{1'b1}});
        group_q[m_sof] <= mac_data_i[0];
        ctrl_q[m_sof]  <= 1'b0;
        pause_q[m_sof] <= 1'b0;
        beat1_q[m_sof] <= 1'b1;
      end else if (beat && !mac_sof_i && cur_vld_q && beat1_q[cur_q]) begin
        ctrl_q[cur_q] <= (ltype == VG_ETYPE_MACCTL);
        pause_q[cur_q] <= (ltype == VG_ETYPE_MACCTL) &
            ((opcode == VG_MACCTL_PAUSE) | (opcode == VG_MACCTL_PFC));
        beat1_q[cur_q] <= 1'b0;
      end
      // fragments before the last add their octets less the mCRC
      if (evt_end_i && evt_end_psel_i) begin
        plen_q <= evt_end_final_i ? 15'd0 : plen_q + evt_end_len_i - MCRC_LEN;
      end
      drop_pend_q <= (evt_fault_drop_i | drop_pend_q) & rec_end;
      vld_q       <= rec_end | rec_drop;
    end
  end

  always @(posedge clk_i) begin : p_cls_q
    if (sof_new) begin
      cls_q[3*m_sof+:3] <= mac_cls_i;
    end
  end

  always @(posedge clk_i) begin : p_rec_q
    if (rec_end) begin
      len_q   <= end_len[13:0];
      rcls_q  <= cls_q[3*m_end+:3];
      flags_q <= end_flags;
    end else if (rec_drop) begin
      len_q   <= 14'd0;
      rcls_q  <= 3'd0;
      flags_q <= {{(VG_STAT_TXF_W - 1) {1'b0}}, 1'b1} << VG_STAT_TXF_FAULT_DROP;
    end
  end

  assign stat_tx_valid_o = vld_q;
  assign stat_tx_len_o   = len_q;
  assign stat_tx_cls_o   = rcls_q;
  assign stat_tx_flags_o = flags_q;

endmodule
`resetall
