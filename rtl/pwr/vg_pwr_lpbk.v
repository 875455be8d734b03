`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_pwr_lpbk: near-end PCS loopback control. PCS_CTRL.LOOPBACK (cfg_loopback_i, core
// domain) selects the RX PCS clock (TX PMA clock instead of the RX PMA clock) through the
// vg_clk_mux2 at the top level (lpbk_sel_o) and the RX PCS data (TX PMA data instead of RX
// PMA data). A change of the setting runs a hold sequence in the core domain: the RX PCS
// reset request is asserted, after HOLD_PRE_CYC cycles lpbk_sel_o changes, and after
// HOLD_POST_CYC further cycles the reset request is released, so the PCS receiver and both
// sides of the rate adapter FIFO sit in reset while the clock multiplexer switches.
// The data select is synchronized into the RX PCS domain (vg_sync_bit, reset by the base RX
// PCS reset that the hold does not assert); it settles while the hold is still asserted.
// In loopback the PCS receiver sees signal detect true; otherwise the PMA signal detect,
// synchronized to the RX PCS domain.
// Latency: the hold lasts HOLD_PRE_CYC + HOLD_POST_CYC core cycles from a setting change;
// the data select follows lpbk_sel_o 2 RX PCS cycles later, the signal detect output 3
// (registered). Handshake: none (levels).
// rst_hold_no is an asynchronous active-low reset request; the top level ANDs it with the
// receive-path reset request before the RX PCS vg_rst_sync, and the core side follows.
// Clocks: clk_core_i (sequence), clk_rxpcs_i (data select). Resets: rst_core_ni,
// rst_rxpcs_base_ni (RX PCS reset without the hold, synchronized), active-low asynchronous.
// Parameters: HOLD_PRE_CYC 1..63, HOLD_POST_CYC 1..63 (core cycles; the default 32 covers
// the switch of vg_clk_mux2 for PMA clocks down to half the core clock).
module vg_pwr_lpbk #(
    parameter integer HOLD_PRE_CYC  = 8,
    parameter integer HOLD_POST_CYC = 32
) (
    // core clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // loopback setting, core domain
    input  wire        cfg_loopback_i,
    // clock multiplexer select (core domain) and the hold state
    output wire        lpbk_sel_o,
    output wire        sts_switching_o,
    // reset request of the receive path during the hold (asynchronous, active low)
    output wire        rst_hold_no,
    // RX PCS clock and base reset
    input  wire        clk_rxpcs_i,
    input  wire        rst_rxpcs_base_ni,
    // PCS receiver data and signal detect
    input  wire [63:0] tx_pma_data_i,
    input  wire [63:0] rx_pma_data_i,
    input  wire        rx_signal_ok_i,
    output wire [63:0] rxpcs_data_o,
    output wire        rxpcs_signal_ok_o
);

  localparam integer CNT_W = 6;
  localparam integer PRE_LAST_I = HOLD_PRE_CYC - 1;
  localparam integer POST_LAST_I = HOLD_POST_CYC - 1;
  localparam [CNT_W-1:0] PRE_LAST = PRE_LAST_I[CNT_W-1:0];
  localparam [CNT_W-1:0] POST_LAST = POST_LAST_I[CNT_W-1:0];

  // ---- elaboration check ----
  generate
    if (HOLD_PRE_CYC < 1 || HOLD_PRE_CYC > 63 || HOLD_POST_CYC < 1 || HOLD_POST_CYC > 63)
    begin : g_bad_hold
      initial begin
        $display("vg_pwr_lpbk: HOLD_PRE_CYC and HOLD_POST_CYC must be 1..63");
        $finish;
      end
    end
  endgenerate

  // hold sequence states (core domain)
  localparam [1:0] ST_IDLE = 2'd0;  // select equals the setting, no hold
  localparam [1:0] ST_PRE = 2'd1;  // reset request asserted, select not yet changed
  localparam [1:0] ST_POST = 2'd2;  // select changed, multiplexer switching

  reg  [      1:0] state_q;
  reg  [      1:0] state_d;
  reg  [CNT_W-1:0] cnt_q;
  reg  [CNT_W-1:0] cnt_d;
  reg              sel_q;
  reg              sel_d;
  reg              hold_q;
  reg              hold_d;
  wire             sel_rxpcs;
  wire             signal_ok_rxpcs;

  // ---- hold sequence ----
  always @* begin : p_seq
    state_d = state_q;
    cnt_d   = cnt_q;
    sel_d   = sel_q;
    hold_d  = hold_q;
    case (state_q)
      ST_IDLE: begin
        cnt_d = {CNT_W{1'b0}};
        if (cfg_loopback_i != sel_q) begin
          hold_d  = 1'b1;
          state_d = ST_PRE;
        end
      end
      ST_PRE: begin
        cnt_d = cnt_q + 1'b1;
        if (cnt_q == PRE_LAST) begin
          // the setting may have changed back: the select follows its latest value
          sel_d   = cfg_loopback_i;
          cnt_d   = {CNT_W{1'b0}};
          state_d = ST_POST;
        end
      end
      ST_POST: begin
        cnt_d = cnt_q + 1'b1;
        if (cnt_q == POST_LAST) begin
          hold_d  = 1'b0;
          cnt_d   = {CNT_W{1'b0}};
          state_d = ST_IDLE;
        end
      end
      default: begin
        hold_d  = 1'b1;
        cnt_d   = {CNT_W{1'b0}};
        state_d = ST_PRE;
      end
    endcase
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_seq_q
    if (!rst_core_ni) begin
      state_q <= ST_IDLE;
      cnt_q   <= {CNT_W{1'b0}};
      sel_q   <= 1'b0;
      hold_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      cnt_q   <= cnt_d;
      sel_q   <= sel_d;
      hold_q  <= hold_d;
    end
  end

  assign lpbk_sel_o      = sel_q;
  assign sts_switching_o = hold_q;

  // ---- reset request: a flop output, so it has no glitch; the top level synchronizes it
  // into the RX PCS and core domains of the receive path (asserted at once, released by
  // vg_rst_sync) ----
  assign rst_hold_no     = ~hold_q;

  // ---- data select and signal detect in the RX PCS domain ----
  vg_sync_bit #(
      .WIDTH    (2),
      .STAGES   (2),
      .RESET_VAL(0)
  ) u_rxpcs_sync (
      .clk_i (clk_rxpcs_i),
      .rst_ni(rst_rxpcs_base_ni),
      .d_i   ({sel_q, rx_signal_ok_i}),
      .q_o   ({sel_rxpcs, signal_ok_rxpcs})
  );

  assign rxpcs_data_o = sel_rxpcs ? tx_pma_data_i : rx_pma_data_i;

  // The PCS receiver synchronizes its signal detect input (the PMA's is asynchronous), so
  // the signal detect leaves from a flop: an OR of two flops can glitch between edges.
  reg signal_ok_q;

  always @(posedge clk_rxpcs_i or negedge rst_rxpcs_base_ni) begin : p_sigok_q
    if (!rst_rxpcs_base_ni) begin
      signal_ok_q <= 1'b0;
    end else begin
      signal_ok_q <= sel_rxpcs | signal_ok_rxpcs;
    end
  end

  assign rxpcs_signal_ok_o = signal_ok_q;

endmodule
`resetall
