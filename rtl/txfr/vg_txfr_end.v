`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_end: end events of the TX framer for the time-stamp unit.
// Function: takes the slot scheduler's end event of every frame or mPacket (EXPRESS, START,
// CONT) in the cycle its last word is in s1, and delays it so that evt_tx_end_o pulses in
// the cycle the XGMII word holding its /T/ is on xgmii_txd_o: 2 cycles, plus 1 per 8 octets
// of 4 * offset + last word octets + 4 (FCS or /E/) before the /T/. A continuation (CONT)
// that the scheduler discards on a link fault gives a lost end of the preemptable context
// (psel, final, lost) 3 cycles after the cycle its first beat is discarded. Events leave
// in the order of their frames, never two in one cycle: the /T/ words of two frames are a
// preamble word apart, and a discard follows the last /T/ by its gap.
// Latency: 2 to 4 cycles from evt_end_i; 3 from evt_fault_drop_i.
// Handshake: none; the outputs are registered one-cycle pulses with their fields.
// Clock domain: clk_i. Reset: asynchronous, active low; no event in flight.
// Parameters: none.
module vg_txfr_end (
    // clock and reset
    input  wire       clk_i,
    input  wire       rst_ni,
    // end of a frame or mPacket from the slot scheduler (its last word is in s1)
    input  wire       evt_end_i,
    input  wire       evt_end_err_i,     // it ends with /E/
    input  wire       evt_end_final_i,   // the frame's last mPacket
    input  wire       evt_end_psel_i,    // preemptable context (START or CONT)
    input  wire       s1_off4_i,         // lane offset of the last word
    input  wire [3:0] s1_bytes_i,        // octets of the last word (0: an abort word)
    // link-fault discard of a frame whose first beat is on mac_* in this cycle
    input  wire       evt_fault_drop_i,
    input  wire [2:0] mac_kind_i,        // kind of that beat (held: the beat is taken now)
    // end event for the time-stamp unit (registered)
    output wire       evt_tx_end_o,      // the /T/ word is on xgmii_txd_o, or a CONT was lost
    output wire       tx_end_psel_o,     // preemptable context
    output wire       tx_end_final_o,    // the frame's last mPacket
    output wire       tx_end_err_o,      // the frame ended with /E/ (error code 2)
    output wire       tx_end_lost_o      // the frame's continuation was discarded (code 5)
);

  `include "vg_mac.vh"

  // ---- event fields ----
  localparam integer F_PSEL = 0;
  localparam integer F_FINAL = 1;
  localparam integer F_ERR = 2;
  localparam integer F_LOST = 3;
  localparam integer F_W = 4;
  localparam integer POS_W = 5;
  localparam [POS_W-1:0] POS_TERM_REL = 5'd4;  // the /T/ follows 4 FCS (or /E/) octets
  localparam integer STG_N = 3;  // stages ahead of the output register

  // Stage k (1..3) is k cycles ahead of the output register; an event enters the stage of
  // its extra delay, so each stage holds at most one event.
  reg  [  STG_N:1] stg_vld_q;
  reg  [  STG_N:1] stg_vld_d;
  reg  [  F_W-1:0] stg_fld_q                                                 [1:STG_N];
  reg  [  F_W-1:0] stg_fld_d                                                 [1:STG_N];
  reg  [  STG_N:1] stg_en;
  reg              out_vld_q;
  reg  [  F_W-1:0] out_fld_q;

  wire [POS_W-1:0] term_pos;  // octet of the /T/ from the first output word
  wire [      1:0] term_word;  // output words before the one holding the /T/
  wire             lost;
  wire [  F_W-1:0] end_fld;
  wire [  F_W-1:0] lost_fld;

  assign term_pos  = {2'b00, s1_off4_i, 2'b00} + {1'b0, s1_bytes_i} + POS_TERM_REL;
  assign term_word = term_pos[4:3];
  // The lane of the /T/ inside its word does not move the event.
  wire unused_term_lane = ^term_pos[2:0];
  assign lost     = evt_fault_drop_i & (mac_kind_i == VG_MM_KIND_CONT);
  assign end_fld  = {1'b0, evt_end_err_i, evt_end_final_i, evt_end_psel_i};
  assign lost_fld = {1'b1, 1'b0, 1'b1, 1'b1};

  // Shift toward the output; an entering event takes the stage of its delay. A line end
  // with /T/ in the first word enters stage 1 (2 cycles to the output), a lost
  // continuation stage 2 (3 cycles).
  always @* begin : p_stages
    integer k;
    for (k = 1; k <= STG_N; k = k + 1) begin
      stg_vld_d[k] = (k < STG_N) ? stg_vld_q[k+1] : 1'b0;
      stg_fld_d[k] = (k < STG_N) ? stg_fld_q[k+1] : {F_W{1'b0}};
      if (evt_end_i && ({30'd0, term_word} == k - 1)) begin
        stg_vld_d[k] = 1'b1;
        stg_fld_d[k] = end_fld;
      end
      if (lost && (k == 2)) begin
        stg_vld_d[k] = 1'b1;
        stg_fld_d[k] = lost_fld;
      end
      stg_en[k] = stg_vld_d[k];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_vld_q <= {STG_N{1'b0}};
      out_vld_q <= 1'b0;
    end else begin
      stg_vld_q <= stg_vld_d;
      out_vld_q <= stg_vld_q[1];
    end
  end

  // ---- event fields (datapath, loaded with their events) ----
  always @(posedge clk_i) begin : p_fields
    integer k;
    for (k = 1; k <= STG_N; k = k + 1) begin
      if (stg_en[k]) begin
        stg_fld_q[k] <= stg_fld_d[k];
      end
    end
    if (stg_vld_q[1]) begin
      out_fld_q <= stg_fld_q[1];
    end
  end

  assign evt_tx_end_o   = out_vld_q;
  assign tx_end_psel_o  = out_fld_q[F_PSEL];
  assign tx_end_final_o = out_fld_q[F_FINAL];
  assign tx_end_err_o   = out_fld_q[F_ERR];
  assign tx_end_lost_o  = out_fld_q[F_LOST];

endmodule
`resetall
