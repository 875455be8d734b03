`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_pause: class pause at the TX framer's start slot.
// Function: per class, counts the consecutive cycles fc_pause_i has been high (saturating at
// PAUSE_REACT, 96). hold_o is set while the frame whose sof beat is on mac_* is a data frame
// (EXPRESS or START; not a MAC control frame of the PAUSE/PFC generator, which the merge
// labels EXPRESS, class 7, destination 01-80-C2-00-00-01) and its class has been paused in
// each of the last PAUSE_REACT cycles. The MAC merge takes no first beat of a class paused
// for 64 cycles, so a frame that it took waits only for the framer's pad and gap slots and
// starts; a frame that waits longer (cfg_tx_en_i low) does not start while its class is
// paused.
// Latency: hold_o is combinational from mac_* and the registered counts; a pause high in
// cycles t-96..t-1 holds a start in cycle t.
// Handshake: none.
// Clock domain: clk_i. Reset: asynchronous, active low; no class paused.
// Parameters: none. Classes from the configuration's class count on are never paused.
module vg_txfr_pause (
    // clock and reset
    input  wire        clk_i,
    input  wire        rst_ni,
    // class pause (level, bit c = class c)
    input  wire [ 7:0] fc_pause_i,
    // the beat on mac_*: class, kind and destination address (octet 0 in [7:0])
    input  wire [ 2:0] mac_cls_i,
    input  wire [ 2:0] mac_kind_i,
    input  wire [47:0] mac_da_i,
    // the frame of the beat on mac_* must not start
    output wire        hold_o
);

  `include "vg_mac.vh"

  localparam integer NCLS = 8;
  localparam integer PAUSE_REACT = 96;
  localparam [2:0] CTRL_CLS = 3'd7;  // class label of the merge's MAC control frames

  wire [NCLS-1:0] long;  // paused in each of the last PAUSE_REACT cycles
  wire [NCLS-1:0] unused_long_nx;
  wire            ctrl;
  wire            data;

  vg_high_for #(
      .WIDTH (NCLS),
      .CYCLES(PAUSE_REACT)
  ) u_react (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lvl_i    (fc_pause_i),
      .long_o   (long),
      .long_nx_o(unused_long_nx)
  );

  assign ctrl   = (mac_kind_i == VG_MM_KIND_EXPRESS) & (mac_cls_i == CTRL_CLS) &
      (mac_da_i == VG_MACCTL_DA);
  assign data = ((mac_kind_i == VG_MM_KIND_EXPRESS) & ~ctrl) | (mac_kind_i == VG_MM_KIND_START);
  assign hold_o = data & long[mac_cls_i];

endmodule
`resetall
