`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_buf_qctl: per-queue frame lists, descriptor RAM and head-descriptor cache.
// Function: a commit (odd cycle) appends a stored frame to its queue: to an empty queue it
// loads the head cache directly, otherwise link port B joins the old tail cell to the
// frame's first cell; the descriptor RAM gets {open, desc, last word index, second cell,
// last cell} at the frame's first cell (written in the next, even, cycle). An open append
// (open_i, CT_EN) does so with the provisional descriptor and the open bit; close_i gives
// the final fields (tail, head cache, RAM rewritten), abort_i takes the open frame off its
// queue (it is the tail: the tail before it is restored). A pop (even cycle) hands the
// head frame to a read engine, clears the head cache and, when frames remain, moves the
// head to link[last cell] and reads its descriptor (RAM read in the next, odd, cycle; head
// cache valid again 3 cycles after the pop). A close that overtakes that read is applied
// to the refilled entry when it lands.
// Latency: q_nonempty_o, q_head_* and the counters are registers, updated the cycle after a
// commit or pop; pop_ok_o and pop_* are combinational in the pop cycle.
// Bad input: a pop of a queue whose head cache is not valid, or of a queue index at or
// above NQ, changes nothing and raises evt_underflow_o for one cycle.
// Reset: asynchronous, active low; all queues empty.
// Parameters: NQ 1..8, NCELLS 16..1024, CW = clog2(NCELLS), AW > CW, DESC_W >= 14, CT_EN.
module vg_buf_qctl #(
    parameter integer NQ     = 8,
    parameter integer NCELLS = 256,
    parameter integer CW     = 8,
    parameter integer AW     = 11,
    parameter integer DESC_W = 26,
    parameter integer CT_EN  = 0
) (
    // clock and reset
    input  wire                 clk_i,
    input  wire                 rst_ni,
    // frame operations of the writer (odd cycles): stored frame, open, close, abort
    input  wire                 commit_i,
    input  wire                 open_i,
    input  wire                 close_i,
    input  wire                 abort_i,
    input  wire [          2:0] commit_queue_i,
    input  wire [   DESC_W-1:0] commit_desc_i,
    input  wire [       CW-1:0] commit_first_i,
    input  wire [       CW-1:0] commit_second_i,
    input  wire [       CW-1:0] commit_last_i,
    input  wire [       AW-1:0] commit_wlast_i,
    // pop of a head frame (even cycles)
    input  wire                 pop_i,
    input  wire [          2:0] pop_queue_i,
    output wire                 pop_ok_o,
    output wire [       CW-1:0] pop_first_o,
    output wire [       CW-1:0] pop_second_o,
    output wire [       CW-1:0] pop_last_o,
    output wire [       AW-1:0] pop_wlast_o,
    output wire [   DESC_W-1:0] pop_desc_o,
    output wire                 pop_open_o,
    // link table: the shared read port (the popped frame's last cell, in the pop cycle) for
    // the next head, write port B for appends
    output wire [       CW-1:0] lnk_rd_addr_o,
    input  wire [       CW-1:0] lnk_rd_data_i,
    output wire                 lnk_we_o,
    output wire [       CW-1:0] lnk_addr_o,
    output wire [       CW-1:0] lnk_data_o,
    // queue status
    output wire [       NQ-1:0] q_nonempty_o,
    output wire [NQ*DESC_W-1:0] q_head_desc_o,
    output wire [       NQ-1:0] q_head_open_o,
    output wire [    NQ*16-1:0] sts_q_frames_o,
    output wire [    NQ*20-1:0] sts_q_bytes_o,
    output wire                 evt_underflow_o
);

  `include "vg_mac.vh"

  // Descriptor RAM word: {open, frame descriptor, index of the last word, second cell, last
  // cell}. The second cell (the first cell's link) is valid for a closed frame of two or
  // more cells.
  localparam integer DR_LAST_LSB = 0;
  localparam integer DR_SEC_LSB = CW;
  localparam integer DR_WLAST_LSB = 2 * CW;
  localparam integer DR_DESC_LSB = 2 * CW + AW;
  localparam integer DR_OPEN = 2 * CW + AW + DESC_W;
  localparam integer DR_W = DR_OPEN + 1;
  localparam integer CNT_W = 16;  // frames per queue
  localparam integer BYTES_W = 20;  // bytes per queue

  if ((NQ < 1) || (NQ > 8) || (DESC_W < VG_LEN_W)) begin : g_bad_param
    initial begin
      $display("vg_buf_qctl: NQ must be 1..8 and DESC_W >= 14");
      $finish;
    end
  end
  if ((NCELLS < 16) || (NCELLS > 1024) || ((1 << CW) != NCELLS) || (AW <= CW)) begin : g_bad_cells
    initial begin
      $display("vg_buf_qctl: NCELLS must be a power of two in 16..1024, CW = clog2, AW > CW");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------------------
  reg     [     NQ*CW-1:0] qhead_q;  // first cell of the head frame
  reg     [     NQ*CW-1:0] qhead_d;
  reg     [     NQ*CW-1:0] qtail_q;  // last cell of the tail frame
  reg     [     NQ*CW-1:0] qtail_d;
  reg     [  NQ*CNT_W-1:0] qcnt_q;
  reg     [  NQ*CNT_W-1:0] qcnt_d;
  reg     [NQ*BYTES_W-1:0] qbytes_q;
  reg     [NQ*BYTES_W-1:0] qbytes_d;
  reg     [        NQ-1:0] hd_valid_q;  // head cache holds the head frame
  reg     [        NQ-1:0] hd_valid_d;
  reg     [        NQ-1:0] hd_open_q;  // the head frame is open (CT_EN)
  reg     [        NQ-1:0] hd_open_d;
  reg     [ NQ*DESC_W-1:0] hd_desc_q;
  reg     [ NQ*DESC_W-1:0] hd_desc_d;
  reg     [     NQ*AW-1:0] hd_wlast_q;
  reg     [     NQ*AW-1:0] hd_wlast_d;
  reg     [     NQ*CW-1:0] hd_last_q;
  reg     [     NQ*CW-1:0] hd_last_d;
  reg     [     NQ*CW-1:0] hd_sec_q;
  reg     [     NQ*CW-1:0] hd_sec_d;

  // The open frame in a queue (CT_EN: one at most): queue, first cell, tail before it.
  reg                      ct_open_q;
  reg                      ct_open_d;
  reg     [           2:0] ct_queue_q;
  reg     [        CW-1:0] ct_first_q;
  reg     [        CW-1:0] ct_prev_q;
  // Final fields of the last frame closed, for a refill that read the open entry.
  reg     [    DESC_W-1:0] cl_desc_q;
  reg     [        AW-1:0] cl_wlast_q;
  reg     [        CW-1:0] cl_last_q;
  reg     [        CW-1:0] cl_sec_q;

  // Refill pipeline: s1 = RAM read cycle, s2 = read data on dr_rdata.
  reg                      refill_vld_s1_q;
  reg                      refill_vld_s1_d;
  reg                      refill_vld_s2_q;
  reg                      refill_vld_s2_d;
  reg     [           2:0] refill_queue_s1_q;
  reg     [           2:0] refill_queue_s2_q;
  reg     [        CW-1:0] refill_cell_s1_q;
  reg     [        CW-1:0] refill_cell_s2_q;

  // Descriptor RAM command register.
  reg                      dr_cs_q;
  reg                      dr_cs_d;
  reg                      dr_we_q;
  reg                      dr_we_d;
  reg     [        CW-1:0] dr_addr_q;
  reg     [        CW-1:0] dr_addr_d;
  reg     [      DR_W-1:0] dr_wdata_q;
  wire    [      DR_W-1:0] dr_rdata;

  // ---------------------------------------------------------------------------------------
  // Pop and writer queue decode, next-head lookup
  // ---------------------------------------------------------------------------------------
  reg     [        NQ-1:0] pop_sel;
  reg     [        NQ-1:0] cm_sel;
  reg     [        CW-1:0] pop_first;
  reg     [        AW-1:0] pop_wlast;
  reg     [    DESC_W-1:0] pop_desc;
  reg     [        CW-1:0] pop_last;
  reg     [        CW-1:0] pop_sec;
  reg     [     CNT_W-1:0] pop_cnt;
  reg                      pop_hd_valid;
  reg                      pop_hd_open;
  reg     [        CW-1:0] cm_tail;
  reg     [     CNT_W-1:0] cm_cnt;
  reg                      cm_hd_open;

  integer                  qi_sel;
  integer                  qi_next;
  integer                  qi_hd;
  always @* begin
    pop_sel      = {NQ{1'b0}};
    cm_sel       = {NQ{1'b0}};
    pop_first    = {CW{1'b0}};
    pop_wlast    = {AW{1'b0}};
    pop_desc     = {DESC_W{1'b0}};
    pop_last     = {CW{1'b0}};
    pop_sec      = {CW{1'b0}};
    pop_cnt      = {CNT_W{1'b0}};
    pop_hd_valid = 1'b0;
    pop_hd_open  = 1'b0;
    cm_tail      = {CW{1'b0}};
    cm_cnt       = {CNT_W{1'b0}};
    cm_hd_open   = 1'b0;
    for (qi_sel = 0; qi_sel < NQ; qi_sel = qi_sel + 1) begin
      if (pop_queue_i == qi_sel[2:0]) begin
        pop_sel[qi_sel] = 1'b1;
        pop_first       = qhead_q[qi_sel*CW+:CW];
        pop_wlast       = hd_wlast_q[qi_sel*AW+:AW];
        pop_desc        = hd_desc_q[qi_sel*DESC_W+:DESC_W];
        pop_last        = hd_last_q[qi_sel*CW+:CW];
        pop_sec         = hd_sec_q[qi_sel*CW+:CW];
        pop_cnt         = qcnt_q[qi_sel*CNT_W+:CNT_W];
        pop_hd_valid    = hd_valid_q[qi_sel];
        pop_hd_open     = hd_open_q[qi_sel];
      end
      if (commit_queue_i == qi_sel[2:0]) begin
        cm_sel[qi_sel] = 1'b1;
        cm_tail        = qtail_q[qi_sel*CW+:CW];
        cm_cnt         = qcnt_q[qi_sel*CNT_W+:CNT_W];
        cm_hd_open     = hd_open_q[qi_sel];
      end
    end
  end

  wire                ct_on = (CT_EN != 0);
  wire                op_open = ct_on & open_i;
  wire                op_close = ct_on & close_i;
  wire                op_abort = ct_on & abort_i;
  wire                append = commit_i | op_open;
  wire                pop_ok = pop_i & pop_hd_valid;
  // More frames behind the popped one: its last cell links to the next frame's first cell.
  wire                pop_more = pop_ok & (pop_cnt > 1);
  wire [      CW-1:0] next_head = lnk_rd_data_i;
  wire                cm_empty = (cm_cnt == {CNT_W{1'b0}});
  wire [VG_LEN_W-1:0] pop_len = pop_desc[VG_LEN_W-1:0];
  wire [VG_LEN_W-1:0] cm_len = commit_desc_i[VG_LEN_W-1:0];
  // An abort of the open frame cancels a refill that is reading it.
  wire                cancel_s1 = op_abort & (refill_cell_s1_q == ct_first_q);
  wire                cancel_s2 = op_abort & (refill_cell_s2_q == ct_first_q);
  // The refilled entry was read while its frame was open and the frame closed since.
  wire                rf_open = ct_on & dr_rdata[DR_OPEN];
  wire                rf_still = ct_open_q & (ct_first_q == refill_cell_s2_q);
  wire                rf_fix = rf_open & ~rf_still;

  assign lnk_rd_addr_o   = pop_last;
  assign pop_ok_o        = pop_ok;
  assign pop_first_o     = pop_first;
  assign pop_second_o    = pop_sec;
  assign pop_last_o      = pop_last;
  assign pop_wlast_o     = pop_wlast;
  assign pop_desc_o      = pop_desc;
  assign pop_open_o      = pop_hd_open;
  assign evt_underflow_o = pop_i & ~pop_hd_valid;
  assign lnk_we_o        = append & ~cm_empty;
  assign lnk_addr_o      = cm_tail;
  assign lnk_data_o      = commit_first_i;

  // Frame lengths widened to the byte counters (an open frame counts once closed).
  wire [BYTES_W-1:0] cm_len_w = {{(BYTES_W - VG_LEN_W) {1'b0}}, cm_len};
  wire [BYTES_W-1:0] pop_len_w = pop_hd_open ? {BYTES_W{1'b0}} :
      {{(BYTES_W - VG_LEN_W) {1'b0}}, pop_len};

  // ---------------------------------------------------------------------------------------
  // Queue pointers and counters. Writer operations and pops never share a cycle, so one
  // frame counter update (+1 append, -1 pop or abort) and one byte counter update (+ length
  // at a commit or close, - length at a pop) per cycle: one shared adder each.
  // ---------------------------------------------------------------------------------------
  reg [BYTES_W-1:0] cm_bytes;
  reg [BYTES_W-1:0] pop_bytes;
  integer qi_bytes;
  always @* begin
    cm_bytes  = {BYTES_W{1'b0}};
    pop_bytes = {BYTES_W{1'b0}};
    for (qi_bytes = 0; qi_bytes < NQ; qi_bytes = qi_bytes + 1) begin
      if (cm_sel[qi_bytes]) begin
        cm_bytes = qbytes_q[qi_bytes*BYTES_W+:BYTES_W];
      end
      if (pop_sel[qi_bytes]) begin
        pop_bytes = qbytes_q[qi_bytes*BYTES_W+:BYTES_W];
      end
    end
  end

  wire               cnt_upd = append | op_abort | pop_ok;
  wire [  CNT_W-1:0] cnt_sel = pop_ok ? pop_cnt : cm_cnt;
  wire [  CNT_W-1:0] cnt_new = append ? cnt_sel + 1'b1 : cnt_sel - 1'b1;
  wire [     NQ-1:0] cnt_dst = pop_ok ? pop_sel : cm_sel;
  wire               bytes_upd = commit_i | op_close | pop_ok;
  wire [BYTES_W-1:0] bytes_sel = pop_ok ? pop_bytes : cm_bytes;
  wire [BYTES_W-1:0] bytes_new = pop_ok ? bytes_sel - pop_len_w : bytes_sel + cm_len_w;

  always @* begin
    qhead_d  = qhead_q;
    qtail_d  = qtail_q;
    qcnt_d   = qcnt_q;
    qbytes_d = qbytes_q;
    for (qi_next = 0; qi_next < NQ; qi_next = qi_next + 1) begin
      if (cnt_upd && cnt_dst[qi_next]) begin
        qcnt_d[qi_next*CNT_W+:CNT_W] = cnt_new;
      end
      if (bytes_upd && cnt_dst[qi_next]) begin
        qbytes_d[qi_next*BYTES_W+:BYTES_W] = bytes_new;
      end
      if ((append || op_close) && cm_sel[qi_next]) begin
        qtail_d[qi_next*CW+:CW] = commit_last_i;
      end
      if (append && cm_sel[qi_next] && cm_empty) begin
        qhead_d[qi_next*CW+:CW] = commit_first_i;
      end
      if (op_abort && cm_sel[qi_next]) begin
        qtail_d[qi_next*CW+:CW] = ct_prev_q;
      end
      if (pop_more && pop_sel[qi_next]) begin
        qhead_d[qi_next*CW+:CW] = next_head;
      end
    end
  end

  // Head cache: loaded by an append to an empty queue or by a refill, finished by a close,
  // cleared by a pop or by an abort of the open head frame.
  always @* begin
    hd_valid_d = hd_valid_q;
    hd_open_d  = hd_open_q;
    hd_desc_d  = hd_desc_q;
    hd_wlast_d = hd_wlast_q;
    hd_last_d  = hd_last_q;
    hd_sec_d   = hd_sec_q;
    for (qi_hd = 0; qi_hd < NQ; qi_hd = qi_hd + 1) begin
      if (append && cm_sel[qi_hd] && cm_empty) begin
        hd_valid_d[qi_hd]               = 1'b1;
        hd_open_d[qi_hd]                = op_open;
        hd_desc_d[qi_hd*DESC_W+:DESC_W] = commit_desc_i;
        hd_wlast_d[qi_hd*AW+:AW]        = commit_wlast_i;
        hd_last_d[qi_hd*CW+:CW]         = commit_last_i;
        hd_sec_d[qi_hd*CW+:CW]          = commit_second_i;
      end
      if (op_close && cm_sel[qi_hd] && cm_hd_open) begin
        hd_open_d[qi_hd]                = 1'b0;
        hd_desc_d[qi_hd*DESC_W+:DESC_W] = commit_desc_i;
        hd_wlast_d[qi_hd*AW+:AW]        = commit_wlast_i;
        hd_last_d[qi_hd*CW+:CW]         = commit_last_i;
        hd_sec_d[qi_hd*CW+:CW]          = commit_second_i;
      end
      if (op_abort && cm_sel[qi_hd] && cm_hd_open) begin
        hd_valid_d[qi_hd] = 1'b0;
        hd_open_d[qi_hd]  = 1'b0;
      end
      if (refill_vld_s2_q && (refill_queue_s2_q == qi_hd[2:0]) && !cancel_s2) begin
        hd_valid_d[qi_hd] = 1'b1;
        hd_open_d[qi_hd]  = rf_open & rf_still;
        if (rf_fix) begin
          hd_desc_d[qi_hd*DESC_W+:DESC_W] = cl_desc_q;
          hd_wlast_d[qi_hd*AW+:AW]        = cl_wlast_q;
          hd_last_d[qi_hd*CW+:CW]         = cl_last_q;
          hd_sec_d[qi_hd*CW+:CW]          = cl_sec_q;
        end else begin
          hd_desc_d[qi_hd*DESC_W+:DESC_W] = dr_rdata[DR_DESC_LSB+:DESC_W];
          hd_wlast_d[qi_hd*AW+:AW]        = dr_rdata[DR_WLAST_LSB+:AW];
          hd_last_d[qi_hd*CW+:CW]         = dr_rdata[DR_LAST_LSB+:CW];
          hd_sec_d[qi_hd*CW+:CW]          = dr_rdata[DR_SEC_LSB+:CW];
        end
      end
      if (pop_ok && pop_sel[qi_hd]) begin
        hd_valid_d[qi_hd] = 1'b0;
        hd_open_d[qi_hd]  = 1'b0;
      end
    end
  end

  // The open frame while it is in a queue.
  always @* begin
    ct_open_d = ct_open_q;
    if (op_open) begin
      ct_open_d = 1'b1;
    end else if (op_close || op_abort || (pop_ok && pop_hd_open)) begin
      ct_open_d = 1'b0;
    end
  end

  // Descriptor RAM: writer operations are issued in odd cycles, refill reads in even
  // cycles, so the RAM writes in even cycles and reads in odd cycles.
  always @* begin
    dr_cs_d         = 1'b0;
    dr_we_d         = 1'b0;
    dr_addr_d       = dr_addr_q;
    refill_vld_s1_d = 1'b0;
    if (append) begin
      dr_cs_d   = 1'b1;
      dr_we_d   = 1'b1;
      dr_addr_d = commit_first_i;
    end else if (op_close) begin
      dr_cs_d   = 1'b1;
      dr_we_d   = 1'b1;
      dr_addr_d = ct_first_q;
    end else if (pop_more) begin
      dr_cs_d         = 1'b1;
      dr_addr_d       = next_head;
      refill_vld_s1_d = 1'b1;
    end
    refill_vld_s2_d = refill_vld_s1_q & ~cancel_s1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qhead_q         <= {(NQ * CW) {1'b0}};
      qtail_q         <= {(NQ * CW) {1'b0}};
      qcnt_q          <= {(NQ * CNT_W) {1'b0}};
      qbytes_q        <= {(NQ * BYTES_W) {1'b0}};
      hd_valid_q      <= {NQ{1'b0}};
      hd_open_q       <= {NQ{1'b0}};
      ct_open_q       <= 1'b0;
      refill_vld_s1_q <= 1'b0;
      refill_vld_s2_q <= 1'b0;
      dr_cs_q         <= 1'b0;
      dr_we_q         <= 1'b0;
    end else begin
      qhead_q         <= qhead_d;
      qtail_q         <= qtail_d;
      qcnt_q          <= qcnt_d;
      qbytes_q        <= qbytes_d;
      hd_valid_q      <= hd_valid_d;
      hd_open_q       <= hd_open_d;
      ct_open_q       <= ct_open_d;
      refill_vld_s1_q <= refill_vld_s1_d;
      refill_vld_s2_q <= refill_vld_s2_d;
      dr_cs_q         <= dr_cs_d;
      dr_we_q         <= dr_we_d;
    end
  end

  // Datapath registers: head cache contents, open and closed frame fields, refill tags,
  // RAM address and data.
  always @(posedge clk_i) begin
    hd_desc_q  <= hd_desc_d;
    hd_wlast_q <= hd_wlast_d;
    hd_last_q  <= hd_last_d;
    hd_sec_q   <= hd_sec_d;
    dr_addr_q  <= dr_addr_d;
    if (op_open) begin
      ct_queue_q <= commit_queue_i;
      ct_first_q <= commit_first_i;
      ct_prev_q  <= cm_tail;
    end
    if (op_close) begin
      cl_desc_q  <= commit_desc_i;
      cl_wlast_q <= commit_wlast_i;
      cl_last_q  <= commit_last_i;
      cl_sec_q   <= commit_second_i;
    end
    if (pop_more) begin
      refill_queue_s1_q <= pop_queue_i;
      refill_cell_s1_q  <= next_head;
    end
    if (refill_vld_s1_q) begin
      refill_queue_s2_q <= refill_queue_s1_q;
      refill_cell_s2_q  <= refill_cell_s1_q;
    end
    if (append || op_close) begin
      dr_wdata_q <= {op_open, commit_desc_i, commit_wlast_i, commit_second_i, commit_last_i};
    end
  end

  // One access per cycle (the command register above), so the two ports never meet; the
  // one-read-one-write wrapper maps onto the platform's register files.
  vg_ram_2c #(
      .WIDTH(DR_W),
      .DEPTH(NCELLS)
  ) u_desc_ram (
      .wclk_i (clk_i),
      .we_i   (dr_cs_q & dr_we_q),
      .waddr_i(dr_addr_q),
      .wdata_i(dr_wdata_q),
      .rclk_i (clk_i),
      .re_i   (dr_cs_q & ~dr_we_q),
      .raddr_i(dr_addr_q),
      .rdata_o(dr_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign q_nonempty_o   = hd_valid_q;
  assign q_head_desc_o  = hd_desc_q;
  assign q_head_open_o  = hd_open_q;
  assign sts_q_frames_o = qcnt_q;

  genvar gq;
  for (gq = 0; gq < NQ; gq = gq + 1) begin : g_bytes
    assign sts_q_bytes_o[gq*20+:20] = qbytes_q[gq*BYTES_W+:BYTES_W];
  end

  wire unused_ct_queue = ^ct_queue_q;

endmodule
`resetall
