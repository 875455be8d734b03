`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_tsu_errq: error-completion queue, merging two sources of error events in event order.
// Function: source A (the framer) and source B (the queue manager) each raise at most one
// error event per cycle, {code, ID, class}; both are written into a DEPTH-entry queue in
// the cycle they come, A before B when they come together. The oldest entry leaves on
// evt_ts_err_o in the first later cycle without a start-of-frame (evt_sfd_i) or end event
// (evt_end_i), so that it has the time-stamp unit's event slot to itself: an error event
// is never lost, never with those events, and keeps its order with the other events.
// Latency: event to evt_ts_err_o 1 cycle, plus one per start-of-frame or end event or
// older entry in between.
// Handshake: b_ready_o (register compare) is high while the queue is empty; source B starts
// a frame that may raise an event only while it is high. With A at most one event per 2
// cycles the queue then holds at most 4 entries (the bound checker asserts no overflow).
// Clock domain: clk_i only (core). Reset: asynchronous, active low; empties the queue; the
// storage is not reset.
// Parameters: DEPTH 4 or 8.
module vg_tsu_errq #(
    parameter integer DEPTH = 4
) (
    // clock and reset
    input  wire       clk_i,
    input  wire       rst_ni,
    // start-of-frame event of the framer: the adder slot of this cycle is taken
    input  wire       evt_sfd_i,
    // end event of the framer: the slot of this cycle is taken too
    input  wire       evt_end_i,
    // source A: the framer's error events (never with evt_sfd_i)
    input  wire       a_valid_i,
    input  wire [2:0] a_code_i,       // VG_TS_ERR_*, not 0
    input  wire [7:0] a_tsid_i,
    input  wire [2:0] a_cls_i,
    // source B: the queue manager's discards of requesting frames
    input  wire       b_valid_i,
    input  wire [2:0] b_code_i,       // VG_TS_ERR_*, not 0
    input  wire [7:0] b_tsid_i,
    input  wire [2:0] b_cls_i,
    output wire       b_ready_o,      // the next frame of source B may start
    // merged error events to the time-stamp unit
    output wire       evt_ts_err_o,
    output wire [2:0] ts_err_code_o,
    output wire [7:0] ts_err_tsid_o,
    output wire [2:0] ts_err_cls_o,
    // status: no event queued
    output wire       sts_empty_o
);

  localparam integer AW = $clog2(DEPTH);
  localparam integer LW = AW + 1;
  localparam integer EW = 3 + 8 + 3;  // {code, ID, class}

  // ---- elaboration checks ----
  generate
    if (DEPTH != 4 && DEPTH != 8) begin : g_bad_depth
      initial begin
        $display("vg_tsu_errq: DEPTH must be 4 or 8");
        $finish;
      end
    end
  endgenerate

  // ---- control state ----
  reg  [AW-1:0] wr_ptr_q;
  reg  [AW-1:0] wr_ptr_d;
  reg  [AW-1:0] rd_ptr_q;
  reg  [AW-1:0] rd_ptr_d;
  reg  [LW-1:0] level_q;
  reg  [LW-1:0] level_d;
  reg  [EW-1:0] ent_q                                    [0:DEPTH-1];

  wire [EW-1:0] a_ent = {a_code_i, a_tsid_i, a_cls_i};
  wire [EW-1:0] b_ent = {b_code_i, b_tsid_i, b_cls_i};
  wire [AW-1:0] wr_ptr_p1 = wr_ptr_q + 1'b1;
  wire [AW-1:0] b_ptr = a_valid_i ? wr_ptr_p1 : wr_ptr_q;
  wire          empty = (level_q == {LW{1'b0}});
  // The oldest entry takes the slot of a cycle without a start-of-frame or end event.
  wire          pop = ~empty & ~evt_sfd_i & ~evt_end_i;
  wire [EW-1:0] head = ent_q[rd_ptr_q];

  // Write pointer: one step per event written.
  always @* begin
    wr_ptr_d = wr_ptr_q + {{(AW - 1) {1'b0}}, a_valid_i} + {{(AW - 1) {1'b0}}, b_valid_i};
  end

  // Read pointer: one step per entry sent.
  always @* begin
    rd_ptr_d = pop ? rd_ptr_q + 1'b1 : rd_ptr_q;
  end

  // Level: events written less the entry sent.
  always @* begin
    level_d = level_q + {{(LW - 1) {1'b0}}, a_valid_i} + {{(LW - 1) {1'b0}}, b_valid_i} -
        {{(LW - 1) {1'b0}}, pop};
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      level_q  <= {LW{1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // ---- storage (datapath, written with enables) ----
  integer ei;
  always @(posedge clk_i) begin
    for (ei = 0; ei < DEPTH; ei = ei + 1) begin
      if (a_valid_i && (wr_ptr_q == ei[AW-1:0])) begin
        ent_q[ei] <= a_ent;
      end else if (b_valid_i && (b_ptr == ei[AW-1:0])) begin
        ent_q[ei] <= b_ent;
      end
    end
  end

  assign b_ready_o     = empty;
  assign evt_ts_err_o  = pop;
  assign ts_err_code_o = head[EW-1-:3];
  assign ts_err_tsid_o = head[3+:8];
  assign ts_err_cls_o  = head[2:0];
  assign sts_empty_o   = empty;

endmodule
`resetall
