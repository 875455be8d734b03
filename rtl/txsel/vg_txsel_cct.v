`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txsel_cct: ConfigChangeTime of a new 802.1Qbv configuration, and the cycle start of the
// running list at a new PTP time, by a multi-cycle sequence (IEEE 802.1Q, "Enhancements for
// scheduled traffic", List Config state machine). Change (anchor_i low): an admin base time
// B after the time sampled at start_i is the change time; otherwise the change time is the
// first B + N * cycle at or after T0, the sampled time plus LEAD_NS. Anchor (anchor_i high,
// T0 the sampled time): anc_*_o = T0 - ((T0 - B) mod cycle), the start of the cycle that
// holds T0, for B before or after T0. D = |T0 - B| in ns is formed by a shift-and-add
// multiply of the seconds by 10^9 (30 steps), its remainder R modulo the cycle time by
// restoring division (64 steps); then T0 + (cycle - R) mod cycle, or T0 - R (B before T0)
// or T0 - (cycle - R) mod cycle (B after T0), is normalized. No divide or multiply
// operator; one 64-bit add or 31-bit subtract per cycle. past_o: B is before T0.
// Latency: done_o pulses 2 cycles after start_i for a future base time (change), 98 to 100
// cycles after it otherwise; chg_*_o (change runs only), anc_*_o and past_o hold from done_o
// until the next start_i. A start_i during a sequence restarts it.
// Clock: clk_core_i. Reset: rst_core_ni, active-low asynchronous (control state and the
// change time, which reads 0 until the first change).
// Parameters: LEAD_NS 1..100000 (ns between the request and the earliest change).
module vg_txsel_cct #(
    parameter integer LEAD_NS = 10000
) (
    // clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // request: PTP time and admin values, sampled with start_i
    input  wire        start_i,
    input  wire        anchor_i,
    input  wire [47:0] now_sec_i,
    input  wire [29:0] now_ns_i,
    input  wire [47:0] base_sec_i,
    input  wire [29:0] base_ns_i,
    input  wire [29:0] cycle_i,
    // result
    output wire        done_o,
    output wire        past_o,
    output wire [47:0] chg_sec_o,
    output wire [29:0] chg_ns_o,
    // anchor: the start of the cycle that holds the sampled time
    output wire [47:0] anc_sec_o,
    output wire [29:0] anc_ns_o,
    // the base time of the request, held until the next start_i
    output wire [47:0] base_sec_o,
    output wire [29:0] base_ns_o
);

  localparam [30:0] NS_PER_SEC = 31'd1_000_000_000;
  localparam [29:0] SEC_NS = 30'd1_000_000_000;  // multiplier constant, 30 bits
  localparam [30:0] LEAD = LEAD_NS[30:0];
  localparam integer SW = 34;  // seconds difference kept (beyond: saturated)
  // sequence states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_NORM = 3'd1;  // normalize T0, compare with B
  localparam [2:0] ST_DIFF = 3'd2;  // D start: seconds and ns differences
  localparam [2:0] ST_MUL = 3'd3;  // D += diff_sec * 10^9, one bit per cycle
  localparam [2:0] ST_DIV = 3'd4;  // R = D mod cycle, one bit per cycle
  localparam [2:0] ST_ADD = 3'd5;  // T0 + delta
  localparam [2:0] ST_FIN = 3'd6;  // normalize

  generate
    if (LEAD_NS < 1 || LEAD_NS > 100000) begin : g_bad
      initial begin
        $display("vg_txsel_cct: LEAD_NS must be 1..100000");
        $finish;
      end
    end
  endgenerate

  reg  [   2:0] st_q;
  reg  [   2:0] st_d;
  reg  [   6:0] step_q;  // bit counter of the multiply and the division
  reg  [  47:0] t0_sec_q;
  reg  [  31:0] t0_ns_q;  // below 2 * 10^9 before ST_NORM; negative after an anchor's ST_ADD
  reg           anc_q;  // anchor run
  reg  [  47:0] b_sec_q;
  reg  [  29:0] b_ns_q;
  reg  [  29:0] cyc_q;
  reg  [  63:0] d_q;  // D, then the dividend shifted out
  reg  [  63:0] mc_q;  // seconds difference shifted for the multiply
  reg  [  29:0] mk_q;  // multiplier bits still to use
  reg  [  30:0] r_q;  // remainder
  reg           done_q;
  reg           past_q;
  reg           fut_q;  // the base time is after the request
  reg  [  47:0] chg_sec_q;
  reg  [  29:0] chg_ns_q;

  // the base time is not after the request: the change comes at a whole cycle from it
  wire          t0_ge_b = ~fut_q;
  // D = T0 - B, or B - T0 for an anchor with B after T0
  wire [  47:0] dsec = fut_q ? (b_sec_q - t0_sec_q) : (t0_sec_q - b_sec_q);
  wire [SW-1:0] dsec_sat = (dsec[47:SW] != 0) ? {SW{1'b1}} : dsec[SW-1:0];
  // signed, |dns| < 10^9
  wire [  31:0] dns = fut_q ? ({2'b00, b_ns_q} - t0_ns_q) : (t0_ns_q - {2'b00, b_ns_q});
  wire [  31:0] r_sh = {r_q, d_q[63]};
  wire [  31:0] r_sub = r_sh - {2'b00, cyc_q};
  wire [  30:0] delta = (r_q == 31'd0) ? 31'd0 : ({1'b0, cyc_q} - r_q);
  // anchor: position of T0 in its cycle
  wire [  30:0] pos = fut_q ? delta : r_q;
  wire          t0_neg = t0_ns_q[31];
  wire          t0_norm = t0_neg | (t0_ns_q[30:0] >= NS_PER_SEC);

  always @* begin : p_next
    st_d = st_q;
    case (st_q)
      ST_IDLE: st_d = ST_IDLE;
      ST_NORM: st_d = t0_norm ? ST_NORM : ST_DIFF;
      ST_DIFF: st_d = (t0_ge_b | anc_q) ? ST_MUL : ST_IDLE;
      ST_MUL:  st_d = (step_q == 7'd29) ? ST_DIV : ST_MUL;
      ST_DIV:  st_d = (step_q == 7'd63) ? ST_ADD : ST_DIV;
      ST_ADD:  st_d = ST_FIN;
      ST_FIN:  st_d = t0_norm ? ST_FIN : ST_IDLE;
      default: st_d = ST_IDLE;
    endcase
    if (start_i) begin
      st_d = ST_NORM;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_ctrl_q
    if (!rst_core_ni) begin
      st_q   <= ST_IDLE;
      step_q <= 7'd0;
      done_q <= 1'b0;
    end else begin
      st_q <= st_d;
      done_q <= !start_i && ((st_q == ST_DIFF && !t0_ge_b && !anc_q) ||
          (st_q == ST_FIN && !t0_norm));
      if (st_q != st_d) begin
        step_q <= 7'd0;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ---- datapath ----
  always @(posedge clk_core_i) begin : p_data_q
    if (start_i) begin
      t0_sec_q <= now_sec_i;
      t0_ns_q  <= {2'b00, now_ns_i} + (anchor_i ? 32'd0 : {1'b0, LEAD});
      anc_q    <= anchor_i;
      b_sec_q  <= base_sec_i;
      b_ns_q   <= base_ns_i;
      cyc_q    <= (cycle_i == 30'd0) ? 30'd1 : cycle_i;
    end else begin
      case (st_q)
        ST_NORM, ST_FIN: begin
          if (t0_neg) begin
            t0_ns_q  <= t0_ns_q + {1'b0, NS_PER_SEC};
            t0_sec_q <= t0_sec_q - 1'b1;
          end else if (t0_norm) begin
            t0_ns_q  <= t0_ns_q - {1'b0, NS_PER_SEC};
            t0_sec_q <= t0_sec_q + 1'b1;
          end
        end
        ST_DIFF: begin
          d_q  <= {{32{dns[31]}}, dns};
          mc_q <= {{(64 - SW) {1'b0}}, dsec_sat};
          mk_q <= SEC_NS;
          r_q  <= 31'd0;
        end
        ST_MUL: begin
          if (mk_q[0]) begin
            d_q <= d_q + mc_q;
          end
          mc_q <= mc_q << 1;
          mk_q <= mk_q >> 1;
        end
        ST_DIV: begin
          d_q <= d_q << 1;
          r_q <= r_sub[31] ? r_sh[30:0] : r_sub[30:0];
        end
        ST_ADD:  t0_ns_q <= anc_q ? (t0_ns_q - {1'b0, pos}) : (t0_ns_q + {1'b0, delta});
        default: ;
      endcase
    end
  end

  // result registers: loaded when the sequence ends; reset, since they are read as
  // TAS_CHANGE_* (reset value 0) before the first ConfigChange
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_res_q
    if (!rst_core_ni) begin
      chg_sec_q <= 48'd0;
      chg_ns_q  <= 30'd0;
    end else if (st_q == ST_DIFF && !t0_ge_b) begin
      chg_sec_q <= b_sec_q;
      chg_ns_q  <= b_ns_q;
    end else if (st_q == ST_FIN && !t0_norm && !anc_q) begin
      chg_sec_q <= t0_sec_q;
      chg_ns_q  <= t0_ns_q[29:0];
    end
  end

  // the base time is before the request (ConfigChangeError while a schedule runs)
  always @(posedge clk_core_i) begin : p_past_q
    if (start_i) begin
      past_q <= (now_sec_i > base_sec_i) || (now_sec_i == base_sec_i && now_ns_i > base_ns_i);
      fut_q  <= (base_sec_i > now_sec_i) || (base_sec_i == now_sec_i && base_ns_i > now_ns_i);
    end
  end

  assign done_o     = done_q;
  assign past_o     = past_q;
  assign chg_sec_o  = chg_sec_q;
  assign chg_ns_o   = chg_ns_q;
  assign anc_sec_o  = t0_sec_q;
  assign anc_ns_o   = t0_ns_q[29:0];
  assign base_sec_o = b_sec_q;
  assign base_ns_o  = b_ns_q;

endmodule
`resetall
