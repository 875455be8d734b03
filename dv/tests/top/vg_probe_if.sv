// Hierarchical probes of the design for the top-level tests, where the architecture names
// the state: the PCS transmitter's registered scrambled block scr_blk_q with its valid
// scr_vld_q (where the cut-through latency target is measured); the RX MAC's beat stream
// into the RX classifier (rx_valid, rx_sof, rx_eof, rx_bytes: the RX direction's line
// utilisation, measured after the PCS and the rate adapter); each packet buffer's free
// cells, cells per queue and reserve per queue (the status registers of "Shared packet
// buffer", zero-extended to eight queues); the idle and clock-gate enable of each gated
// unit (power and control). The testbench top drives
// every signal by continuous assignment.
`timescale 1ps / 1fs
interface vg_probe_if (
    input logic clk_core
);
  logic        scr_vld;
  logic [65:0] scr_blk;
  logic        rx_valid;
  logic        rx_sof;
  logic        rx_eof;
  logic [ 3:0] rx_bytes;
  logic [15:0] txb_free;
  logic [127:0] txb_q_cells;
  logic [127:0] txb_q_reserve;
  logic [15:0] rxb_free;
  logic [127:0] rxb_q_cells;
  logic [127:0] rxb_q_reserve;
  // power and control: each gated unit's sts_idle_o and its clock-gate enable (index of the
  // architecture's "Power and control": 0 queue manager .. 6 statistics)
  logic [ 6:0] pwr_idle;
  logic [ 6:0] pwr_cg_en;
  // gating with a running schedule: the selector's gate states and the PTP time it sees,
  // the schedule wake's sleep of the selector and the time step toward the selector
  logic [ 7:0] tas_gates;
  logic [47:0] ptp_sec;
  logic [29:0] ptp_ns;
  logic        sched_sleep;
  logic        sched_step;
endinterface
