// vg_txfr_end_chk: assertions for the TX framer's end events (vg_txfr_top's evt_tx_end_o
// and fields), bound by module name to vg_txfr_top. The framer's contract toward the
// time-stamp unit: every end of a frame or mPacket of kind EXPRESS, START or CONT gives
// exactly one end event 2 to 4 cycles after the slot scheduler's end, with its context,
// final mark and error mark, in the cycle the XGMII word holding its /T/ is on
// xgmii_txd_o, with /E/ in that word or the one before exactly when the error mark is
// set; every continuation discarded on a link fault gives one lost end (preemptable,
// final, lost, no error) 3 cycles after its first beat is discarded; events come in that
// order and there are no others; the outputs are known.
module vg_txfr_end_chk (
    input logic        clk_core_i,
    input logic        rst_core_ni,
    // the slot scheduler's end of a frame or mPacket and its link-fault discard
    input logic        evt_end_i,
    input logic        evt_end_err_i,
    input logic        evt_end_final_i,
    input logic        evt_end_psel_i,
    input logic        evt_fault_drop_i,
    input logic [ 2:0] mac_kind_i,
    // the framer's outputs
    input logic [63:0] xgmii_txd_o,
    input logic [ 7:0] xgmii_txc_o,
    input logic        evt_tx_end_o,
    input logic        tx_end_psel_o,
    input logic        tx_end_final_o,
    input logic        tx_end_err_o,
    input logic        tx_end_lost_o
);

  localparam logic [2:0] KIND_CONT = 3'd2;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam int MIN_LAT = 2;
  localparam int MAX_LAT = 4;
  localparam int LOST_LAT = 3;

  typedef struct {
    logic   psel;
    logic   fin;
    logic   err;
    logic   lost;
    longint cyc;
  } end_t;

  end_t   exp_q     [$];
  longint cyc_q;
  logic   has_term;
  logic   has_err;
  logic   had_err_q;
  logic   bad_q;
  logic   late_q;
  logic   extra_q;

  function automatic logic lane_has(logic [63:0] d, logic [7:0] c, logic [7:0] code);
    for (int l = 0; l < 8; l++) if (c[l] && d[8*l+:8] == code) return 1'b1;
    return 1'b0;
  endfunction

  assign has_term = lane_has(xgmii_txd_o, xgmii_txc_o, XGMII_TERM);
  assign has_err  = lane_has(xgmii_txd_o, xgmii_txc_o, XGMII_ERROR);

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      exp_q.delete();
      cyc_q     <= 0;
      had_err_q <= 1'b0;
      bad_q     <= 1'b0;
      late_q    <= 1'b0;
      extra_q   <= 1'b0;
    end else begin
      cyc_q     <= cyc_q + 1;
      had_err_q <= has_err;
      bad_q     <= 1'b0;
      late_q    <= 1'b0;
      extra_q   <= 1'b0;
      if (evt_tx_end_o) begin
        if (exp_q.size() == 0) begin
          extra_q <= 1'b1;
        end else begin
          end_t   e;
          longint d;
          e = exp_q.pop_front();
          d = cyc_q - e.cyc;
          if (tx_end_psel_o != e.psel || tx_end_final_o != e.fin || tx_end_err_o != e.err ||
              tx_end_lost_o != e.lost || (e.lost && d != LOST_LAT) ||
              (!e.lost && (d < MIN_LAT || d > MAX_LAT || !has_term ||
                           (e.err != (has_err || had_err_q))))) begin
            bad_q <= 1'b1;
            $display("vg_txfr_end_chk: end event psel %0d final %0d err %0d lost %0d after %0d",
                     tx_end_psel_o, tx_end_final_o, tx_end_err_o, tx_end_lost_o, d,
                     " cycles (/T/ %0d, /E/ %0d); expected psel %0d final %0d err %0d lost %0d",
                     has_term, has_err || had_err_q, e.psel, e.fin, e.err, e.lost);
          end
        end
      end else if (exp_q.size() != 0 && cyc_q - exp_q[0].cyc >= MAX_LAT) begin
        late_q <= 1'b1;
      end
      if (evt_end_i) begin
        end_t e;
        e.psel = evt_end_psel_i;
        e.fin  = evt_end_final_i;
        e.err  = evt_end_err_i;
        e.lost = 1'b0;
        e.cyc  = cyc_q;
        exp_q.push_back(e);
      end
      if (evt_fault_drop_i && mac_kind_i == KIND_CONT) begin
        end_t e;
        e.psel = 1'b1;
        e.fin  = 1'b1;
        e.err  = 1'b0;
        e.lost = 1'b1;
        e.cyc  = cyc_q;
        exp_q.push_back(e);
      end
    end
  end

  a_end_fields :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !bad_q)
  else $error("vg_txfr_end_chk: end event with the wrong fields, time or XGMII word");

  a_end_late :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !late_q)
  else $error("vg_txfr_end_chk: end event missing %0d cycles after its frame's end", MAX_LAT);

  a_end_extra :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !extra_q)
  else $error("vg_txfr_end_chk: end event without a frame end or a lost continuation");

  a_end_known :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni) !$isunknown(
      evt_tx_end_o
  ) && (!evt_tx_end_o || !$isunknown(
      {tx_end_psel_o, tx_end_final_o, tx_end_err_o, tx_end_lost_o}
  )))
  else $error("vg_txfr_end_chk: unknown end event");

endmodule
