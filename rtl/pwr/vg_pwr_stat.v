`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_pwr_stat: statistics registers of the register file (STAT_CTRL .. STAT_DATA_HI) and
// the register window toward the statistics unit.
// A STAT_DATA_LO read (win_acc_i, the register file's s2 strobe of that read) sends one
// window request (stat_req_o, one cycle; stat_idx_o from STAT_INDEX and stat_snap_o from
// STAT_CTRL.FROM_SNAP hold until stat_ack_i); at stat_ack_i, win_done_o pulses with bits
// 31:0 on win_rdata_o, bits 63:32 are latched for STAT_DATA_HI and STAT_INDEX advances by
// one when STAT_CTRL.AUTO_INC. STAT_CMD writes pulse cmd_snapshot_o / cmd_clear_o.
// STAT_STATUS shows the unit's busy flags.
// Latency: wr_en_i/rd_en_i are the s2 strobes; pulses and stat_req_o follow 1 cycle later.
// rd_data_o is combinational from rid_i (zero for other modules' registers).
// Handshake: stat_req_o / stat_ack_i, one request at a time (the register file takes the
// next access after the response).
// Clock: clk_core_i. Reset: rst_core_ni, active-low asynchronous; every register resets to
// its value in the register map.
// Parameters: none.
module vg_pwr_stat (
    // core clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // register access from the register file
    input  wire        wr_en_i,
    input  wire        rd_en_i,
    input  wire [ 7:0] rid_i,
    input  wire [31:0] wr_data_i,
    input  wire [31:0] wr_bmask_i,
    output wire [31:0] rd_data_o,
    // STAT_DATA_LO read: start and completion
    input  wire        win_acc_i,
    output wire        win_done_o,
    output wire [31:0] win_rdata_o,
    // register window toward the statistics unit
    output wire        stat_req_o,
    output wire [ 7:0] stat_idx_o,
    output wire        stat_snap_o,
    input  wire        stat_ack_i,
    input  wire [63:0] stat_rdata_i,
    // configuration, commands and status of the statistics unit
    output wire [ 3:0] cfg_stat_cor_o,
    output wire        stat_cmd_snapshot_o,
    output wire        stat_cmd_clear_o,
    input  wire        sts_stat_snap_busy_i,
    input  wire        sts_stat_clear_busy_i
);

  `include "vg_regs.vh"
  `include "vg_pwr_pkg.vh"

  // ---- elaboration checks ----
  generate
    if (VG_REG_STAT_INDEX_INDEX_W != 8 || VG_REG_STAT_INDEX_INDEX_LSB != 0 ||
        VG_REG_STAT_CTRL_COR_W != 4) begin : g_bad_map
      initial begin
        $display("vg_pwr_stat: register map fields differ from the ports");
        $finish;
      end
    end
  endgenerate

  reg  [31:0] ctrl_q;
  reg  [31:0] ctrl_d;
  reg  [31:0] index_q;
  reg  [31:0] index_d;
  reg  [31:0] hi_q;  // bits 63:32 of the last window read
  reg         req_q;
  reg         wait_q;
  reg         wait_d;
  reg         snap_q;
  reg         clear_q;
  reg  [31:0] rdata;
  wire        wr_cmd;
  wire        done;

  assign wr_cmd = wr_en_i && rid_i == PWR_RID_STAT_CMD;
  assign done   = wait_q & stat_ack_i;

  // ---- control and index; the index advances at the answer of a read ----
  always @* begin : p_regs
    ctrl_d  = ctrl_q;
    index_d = index_q;
    if (wr_en_i && rid_i == PWR_RID_STAT_CTRL) begin
      ctrl_d = merge(ctrl_q, wr_data_i, wr_bmask_i, VG_REG_STAT_CTRL_MASK);
    end
    if (wr_en_i && rid_i == PWR_RID_STAT_INDEX) begin
      index_d = merge(index_q, wr_data_i, wr_bmask_i, VG_REG_STAT_INDEX_MASK);
    end
    if (done && ctrl_q[VG_REG_STAT_CTRL_AUTO_INC_LSB]) begin
      index_d = {24'd0, index_q[7:0] + 8'd1};
    end
  end

  always @* begin : p_wait
    wait_d = wait_q;
    if (win_acc_i) begin
      wait_d = 1'b1;
    end else if (stat_ack_i) begin
      wait_d = 1'b0;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_q
    if (!rst_core_ni) begin
      ctrl_q  <= VG_REG_STAT_CTRL_RESET;
      index_q <= VG_REG_STAT_INDEX_RESET;
      req_q   <= 1'b0;
      wait_q  <= 1'b0;
      snap_q  <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      ctrl_q <= ctrl_d;
      index_q <= index_d;
      req_q <= win_acc_i;
      wait_q <= wait_d;
      snap_q  <= wr_cmd & wr_data_i[VG_REG_STAT_CMD_SNAPSHOT_LSB] &
                 wr_bmask_i[VG_REG_STAT_CMD_SNAPSHOT_LSB];
      clear_q <= wr_cmd & wr_data_i[VG_REG_STAT_CMD_CLEAR_LSB] &
                 wr_bmask_i[VG_REG_STAT_CMD_CLEAR_LSB];
    end
  end

  // STAT_DATA_HI reads its reset value until the first window read completes
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_hi_q
    if (!rst_core_ni) begin
      hi_q <= VG_REG_STAT_DATA_HI_RESET;
    end else if (done) begin
      hi_q <= stat_rdata_i[63:32];
    end
  end

  // ---- read mux of the directly read registers (STAT_DATA_LO answers at win_done_o) ----
  always @* begin : p_read
    rdata = 32'd0;
    if (rd_en_i) begin
      case (rid_i)
        PWR_RID_STAT_CTRL:    rdata = ctrl_q;
        PWR_RID_STAT_INDEX:   rdata = index_q;
        PWR_RID_STAT_STATUS: begin
          rdata[VG_REG_STAT_STATUS_SNAP_BUSY_LSB]  = sts_stat_snap_busy_i;
          rdata[VG_REG_STAT_STATUS_CLEAR_BUSY_LSB] = sts_stat_clear_busy_i;
        end
        PWR_RID_STAT_DATA_HI: rdata = hi_q;
        default:              rdata = 32'd0;
      endcase
    end
  end

  assign rd_data_o           = rdata;
  assign win_done_o          = done;
  assign win_rdata_o         = stat_rdata_i[31:0];
  assign stat_req_o          = req_q;
  assign stat_idx_o          = index_q[7:0];
  assign stat_snap_o         = ctrl_q[VG_REG_STAT_CTRL_FROM_SNAP_LSB];
  assign cfg_stat_cor_o      = ctrl_q[VG_REG_STAT_CTRL_COR_LSB+:4];
  assign stat_cmd_snapshot_o = snap_q;
  assign stat_cmd_clear_o    = clear_q;

endmodule
`resetall
