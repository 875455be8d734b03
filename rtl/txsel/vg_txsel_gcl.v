`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txsel_gcl: gate control list storage. Admin list (written by software through the
// register window) in two one-port RAMs (gate states and operation; time interval); the
// operational lists in one one-port RAM of two banks (bank = address MSB): the pending list
// is prepared (vg_txsel_prep: each entry with its window closes for the guard band) into the
// bank that is not in use, so the switch is a bank change.
// Admin port, by priority: the clear after reset (every entry of both lists written to
// zero, 2 x GCL_DEPTH cycles, so the window reads zero), a register access, the preparation's
// reads. Operational port, by priority: the schedule's fetch, a register read of the
// operational list (oper_view), the preparation's writes. A write changes only the byte
// lanes of gcl_wstrb_i: one that leaves a lane of the word's bits out reads the entry word
// and writes it back merged in the cycle its read data come (read-modify-write).
// Latency: fetch_req_i -> fetch_vld_o 1 cycle (never delayed). A register access is
// acknowledged (gcl_ack_o, read data on gcl_rdata_o) 1 to 2 x GCL_DEPTH + 3 cycles after it
// (the clear after reset holds it). Preparation: about 4 cycles per entry once started;
// copy_done_o pulses with the last entry written; e0_*, f0_o hold from then on.
// Handshake: gcl_req_i is a pulse; the next comes only after gcl_ack_o. copy_start_i
// restarts a preparation in progress.
// Clock: clk_core_i. Reset: rst_core_ni, active-low asynchronous (control state only).
// Parameters: NUM_CLASSES 2..8, GCL_DEPTH 8..256 (power of two).
module vg_txsel_gcl #(
    parameter integer NUM_CLASSES = 8,
    parameter integer GCL_DEPTH   = 256
) (
    // clock and reset
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // register window access
    input  wire                      gcl_req_i,
    input  wire                      gcl_write_i,
    input  wire                      gcl_oper_i,
    input  wire [               7:0] gcl_idx_i,
    input  wire                      gcl_word_i,
    input  wire [              31:0] gcl_wdata_i,
    input  wire [               3:0] gcl_wstrb_i,
    output wire                      gcl_ack_o,
    output wire [              31:0] gcl_rdata_o,
    // preparation of the admin list into the pending bank
    input  wire                      copy_start_i,
    input  wire [               8:0] copy_len_i,
    input  wire                      copy_bank_i,
    input  wire [              29:0] copy_cycle_i,
    input  wire                      copy_line_25g_i,
    output wire                      copy_done_o,
    output wire [               7:0] e0_gates_o,
    output wire [               1:0] e0_op_o,
    output wire [              29:0] e0_iv_o,
    output wire [NUM_CLASSES*13-1:0] e0_close_o,
    output wire [NUM_CLASSES*12-1:0] f0_o,
    output wire [NUM_CLASSES*30-1:0] open_o,
    // schedule fetch from the operational bank
    input  wire                      oper_bank_i,
    input  wire                      fetch_req_i,
    input  wire [               7:0] fetch_idx_i,
    output wire                      fetch_vld_o,
    output wire [               7:0] fetch_gates_o,
    output wire [               1:0] fetch_op_o,
    output wire [              29:0] fetch_iv_o,
    output wire [NUM_CLASSES*13-1:0] fetch_close_o
);

  localparam integer AW = $clog2(GCL_DEPTH);
  localparam integer GW = 10;  // gate states [7:0] and operation [9:8]
  localparam integer TW = 30;  // time interval, ns
  localparam integer OW = GW + TW + NUM_CLASSES * 13;  // {closes, interval, operation, gates}
  localparam [AW-1:0] LAST_IDX = GCL_DEPTH[AW-1:0] - 1'b1;
  // kind of the read the admin RAM answers in the next cycle
  localparam [1:0] ARD_NONE = 2'd0;
  localparam [1:0] ARD_REG = 2'd1;
  localparam [1:0] ARD_COPY = 2'd2;
  localparam [1:0] ARD_RMW = 2'd3;  // the read of a write with part of its lanes
  // byte lanes that hold bits of each word: gates and operation [9:0], interval [29:0]
  localparam [3:0] LANES_G = 4'b0011;
  localparam [3:0] LANES_T = 4'b1111;

  generate
    if (GCL_DEPTH < 8 || GCL_DEPTH > 256 || (GCL_DEPTH & (GCL_DEPTH - 1)) != 0) begin : g_bad
      initial begin
        $display("vg_txsel_gcl: GCL_DEPTH must be a power of two, 8..256");
        $finish;
      end
    end
  endgenerate

  // ---- control state ----
  reg clr_busy_q;  // clearing the lists after reset
  reg [AW:0] clr_idx_q;
  reg req_pend_q;  // a register access waits for its port
  reg req_wr_q;
  reg req_oper_q;
  reg req_word_q;
  reg [AW-1:0] req_idx_q;
  reg [TW-1:0] req_wdata_q;  // a gates word uses its low GW bits
  reg [3:0] req_strb_q;  // byte lanes the write changes
  reg req_rmw_q;  // a write that leaves lanes of the word out: read first
  reg [1:0] ard_q;  // admin RAM read in flight
  reg ord_reg_q;  // operational RAM register read in flight
  reg ack_q;
  reg [31:0] rdata_q;
  wire prep_rd_req;
  wire [7:0] prep_rd_idx;
  wire prep_wr_vld;
  wire [7:0] prep_wr_idx;
  wire [OW-1:0] prep_wr_data;
  reg cp_bank_q;
  reg fetch_vld_q;

  // ---- admin RAM port ----
  // A write with all the lanes of its word goes in one access; one without reads the word
  // first (ARD_RMW) and writes the merge in the next cycle (rmw_wr), ahead of any other
  // user of the port (the clear runs only after reset, before any access).
  wire [GW-1:0] adm_rd_g;
  wire [TW-1:0] adm_rd_t;
  wire rmw_wr = (ard_q == ARD_RMW);
  wire reg_adm = req_pend_q & ~req_oper_q | req_pend_q & req_wr_q;
  wire reg_adm_go = reg_adm & ~clr_busy_q;
  wire wr_whole = reg_adm_go & req_wr_q & ~req_rmw_q;
  wire cp_rd_go = prep_rd_req & ~clr_busy_q & ~reg_adm & ~rmw_wr;
  wire adm_cs = clr_busy_q | reg_adm_go | rmw_wr | cp_rd_go;
  wire adm_we_g = clr_busy_q | ((wr_whole | rmw_wr) & ~req_word_q);
  wire adm_we_t = clr_busy_q | ((wr_whole | rmw_wr) & req_word_q);
  wire [AW-1:0] adm_addr = clr_busy_q ? clr_idx_q[AW-1:0] : (reg_adm_go | rmw_wr) ? req_idx_q :
      prep_rd_idx[AW-1:0];
  // the entry word merged: the strobed lanes from the write, the others as read
  reg [TW-1:0] rmw_data;

  always @* begin : p_rmw_data
    integer          b;
    reg     [TW-1:0] old_w;
    old_w = req_word_q ? adm_rd_t : {{(TW - GW) {1'b0}}, adm_rd_g};
    for (b = 0; b < TW; b = b + 1) begin
      rmw_data[b] = req_strb_q[b>>3] ? req_wdata_q[b] : old_w[b];
    end
  end

  wire [TW-1:0] wr_word = rmw_wr ? rmw_data : req_wdata_q;
  wire [GW-1:0] adm_wd_g = clr_busy_q ? {GW{1'b0}} : wr_word[GW-1:0];
  wire [TW-1:0] adm_wd_t = clr_busy_q ? {TW{1'b0}} : wr_word;

  vg_ram_1p #(
      .WIDTH(GW),
      .DEPTH(GCL_DEPTH)
  ) u_adm_gates (
      .clk_i  (clk_core_i),
      .cs_i   (adm_cs & (adm_we_g | ~adm_we_t)),
      .we_i   (adm_we_g),
      .addr_i (adm_addr),
      .wdata_i(adm_wd_g),
      .rdata_o(adm_rd_g)
  );

  vg_ram_1p #(
      .WIDTH(TW),
      .DEPTH(GCL_DEPTH)
  ) u_adm_time (
      .clk_i  (clk_core_i),
      .cs_i   (adm_cs & (adm_we_t | ~adm_we_g)),
      .we_i   (adm_we_t),
      .addr_i (adm_addr),
      .wdata_i(adm_wd_t),
      .rdata_o(adm_rd_t)
  );

  // ---- operational RAM port ----
  wire reg_opr_go = req_pend_q & req_oper_q & ~req_wr_q & ~fetch_req_i & ~clr_busy_q;
  wire cp_wr_go = prep_wr_vld & ~fetch_req_i & ~reg_opr_go;
  wire opr_cs = clr_busy_q | fetch_req_i | reg_opr_go | cp_wr_go;
  wire [  AW:0] opr_addr = clr_busy_q ? clr_idx_q : fetch_req_i ?
      {oper_bank_i, fetch_idx_i[AW-1:0]} : reg_opr_go ? {oper_bank_i, req_idx_q} :
      {cp_bank_q, prep_wr_idx[AW-1:0]};
  wire [OW-1:0] opr_rd;

  vg_ram_1p #(
      .WIDTH(OW),
      .DEPTH(2 * GCL_DEPTH)
  ) u_oper (
      .clk_i  (clk_core_i),
      .cs_i   (opr_cs),
      .we_i   (clr_busy_q | cp_wr_go),
      .addr_i (opr_addr),
      .wdata_i(clr_busy_q ? {OW{1'b0}} : prep_wr_data),
      .rdata_o(opr_rd)
  );

  // ---- clear after reset ----
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_clr_q
    if (!rst_core_ni) begin
      clr_busy_q <= 1'b1;
      clr_idx_q  <= {(AW + 1) {1'b0}};
    end else if (clr_busy_q) begin
      clr_idx_q <= clr_idx_q + 1'b1;
      if (clr_idx_q == {1'b1, LAST_IDX}) begin
        clr_busy_q <= 1'b0;
      end
    end
  end

  // ---- register access: held until its port takes it, acknowledged with its data ----
  wire       reg_go = reg_adm_go | reg_opr_go;
  // the lanes of the word addressed by a new access
  wire [3:0] lanes = gcl_word_i ? LANES_T : LANES_G;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_req_q
    if (!rst_core_ni) begin
      req_pend_q <= 1'b0;
      req_wr_q   <= 1'b0;
      req_oper_q <= 1'b0;
      req_word_q <= 1'b0;
      req_idx_q  <= {AW{1'b0}};
      req_rmw_q  <= 1'b0;
      ard_q      <= ARD_NONE;
      ord_reg_q  <= 1'b0;
      ack_q      <= 1'b0;
    end else begin
      if (gcl_req_i) begin
        req_pend_q <= 1'b1;
        req_wr_q   <= gcl_write_i;
        req_oper_q <= gcl_oper_i;
        req_word_q <= gcl_word_i;
        req_idx_q  <= gcl_idx_i[AW-1:0];
        req_rmw_q  <= gcl_write_i & ((gcl_wstrb_i & lanes) != lanes);
      end else if (reg_go) begin
        req_pend_q <= 1'b0;
      end
      ard_q <= (reg_adm_go & ~req_wr_q) ? ARD_REG : (reg_adm_go & req_rmw_q) ? ARD_RMW :
          cp_rd_go ? ARD_COPY : ARD_NONE;
      ord_reg_q <= reg_opr_go;
      ack_q <= wr_whole | rmw_wr | (ard_q == ARD_REG) | ord_reg_q;
    end
  end

  always @(posedge clk_core_i) begin : p_req_data_q
    if (gcl_req_i) begin
      req_wdata_q <= gcl_wdata_i[TW-1:0];
      req_strb_q  <= gcl_wstrb_i;
    end
  end

  // read data of the access, one cycle after the RAM answered
  always @(posedge clk_core_i) begin : p_rdata_q
    if (ard_q == ARD_REG) begin
      rdata_q <= req_word_q ? {2'b00, adm_rd_t} : {22'd0, adm_rd_g};
    end else if (ord_reg_q) begin
      rdata_q <= req_word_q ? {2'b00, opr_rd[GW+:TW]} : {22'd0, opr_rd[GW-1:0]};
    end else if (wr_whole | rmw_wr) begin
      rdata_q <= 32'd0;
    end
  end

  // ---- preparation of the admin list into the pending bank ----
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_copy_q
    if (!rst_core_ni) begin
      cp_bank_q <= 1'b0;
    end else if (copy_start_i) begin
      cp_bank_q <= copy_bank_i;
    end
  end

  wire [GW-1:0] prep_e0_gates;

  vg_txsel_prep #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_prep (
      .clk_core_i (clk_core_i),
      .rst_core_ni(rst_core_ni),
      .start_i    (copy_start_i),
      .len_i      (copy_len_i),
      .cycle_i    (copy_cycle_i),
      .line_25g_i (copy_line_25g_i),
      .rd_req_o   (prep_rd_req),
      .rd_idx_o   (prep_rd_idx),
      .rd_go_i    (cp_rd_go),
      .rd_vld_i   (ard_q == ARD_COPY),
      .rd_gates_i (adm_rd_g),
      .rd_iv_i    (adm_rd_t),
      .wr_vld_o   (prep_wr_vld),
      .wr_idx_o   (prep_wr_idx),
      .wr_data_o  (prep_wr_data),
      .wr_go_i    (cp_wr_go),
      .done_o     (copy_done_o),
      .e0_gates_o (prep_e0_gates),
      .e0_iv_o    (e0_iv_o),
      .e0_close_o (e0_close_o),
      .f0_o       (f0_o),
      .open_o     (open_o)
  );

  // ---- fetch ----
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_fetch_q
    if (!rst_core_ni) begin
      fetch_vld_q <= 1'b0;
    end else begin
      fetch_vld_q <= fetch_req_i;
    end
  end

  assign gcl_ack_o     = ack_q;
  assign gcl_rdata_o   = rdata_q;
  assign e0_gates_o    = prep_e0_gates[7:0];
  assign e0_op_o       = prep_e0_gates[9:8];
  assign fetch_vld_o   = fetch_vld_q;
  assign fetch_gates_o = opr_rd[7:0];
  assign fetch_op_o    = opr_rd[9:8];
  assign fetch_iv_o    = opr_rd[GW+:TW];
  assign fetch_close_o = opr_rd[OW-1:GW+TW];

  wire unused_in = ^{gcl_idx_i, fetch_idx_i, gcl_wdata_i[31:TW], prep_rd_idx, prep_wr_idx};

endmodule
`resetall
