`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxcb_top: RX classifier and buffer.
// Function: filters and classifies the RX MAC stream (vg_rxcb_class), packs it into 256-bit
// words (vg_rxcb_pack) through an 8-word FIFO (register file) into the shared packet buffer
// (vg_rxcb_commit, vg_buf_top, one queue per class), where each frame is committed at its
// end or aborted (bad frame, a cell refused by the class's quota and reserve). Two frame
// contexts (rx_ctx_i: 0 express, 1 preemptable) run through every stage and the buffer's
// two write contexts, so an express frame is stored while a preemptable frame is open.
// vg_rxcb_rd pops frames by strict priority (class 7 first) at frame boundaries, while at
// most 4 words are queued toward the host and no quiesce hold is set; the words cross to
// the host domain through vg_fifo_async and vg_rxcb_unpack drives the host RX AXI4-Stream.
// Latency (unit page "RX classifier and buffer", section "Latency"): last RX beat to
// commit 6 or 7 core cycles; commit to the first host beat 8 to 11 core cycles plus 4 to 5
// host cycles (host idle).
// Handshake: the RX MAC stream has no back-pressure; the host stream follows AXI4-Stream
// rules; host back-pressure only fills the buffer (then frames are tail-dropped).
// Clock domains: rx_*, cfg_*, cnt_*, sts_*, evt_* in clk_core_i; m_axis_* in clk_host_i.
// Reset: asynchronous, active low, one per domain; assert both together.
// Parameters: HOST_DATA_W 64 or 128; NUM_CLASSES 1..8; BUF_BYTES 4096..65536 (power of
// two); CELL_BYTES 64 or 256 (vg_buf_top limits the number of cells).
module vg_rxcb_top #(
    parameter integer HOST_DATA_W = 128,
    parameter integer NUM_CLASSES = 8,
    parameter integer BUF_BYTES   = 65536,
    parameter integer CELL_BYTES  = 256
) (
    // clocks and resets
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    input  wire                      clk_host_i,
    input  wire                      rst_host_ni,
    // RX MAC stream (core domain, no back-pressure)
    input  wire                      rx_valid_i,
    input  wire                      rx_ctx_i,
    input  wire [              63:0] rx_data_i,
    input  wire [               3:0] rx_bytes_i,
    input  wire                      rx_sof_i,
    input  wire                      rx_eof_i,
    input  wire [              13:0] rx_len_i,
    input  wire [               8:0] rx_stat_i,
    input  wire                      rx_drop_i,
    input  wire [              31:0] rx_ts_sec_i,          // on eof: SFD timestamp (TS_VALID)
    input  wire [              29:0] rx_ts_ns_i,
    // filter, class and admission configuration (core domain)
    input  wire                      cfg_promisc_i,
    input  wire                      cfg_bcast_en_i,
    input  wire                      cfg_deliver_bad_i,
    input  wire                      cfg_len_chk_drop_i,
    input  wire [               2:0] cfg_default_class_i,
    input  wire [              23:0] cfg_pcp_map_i,
    input  wire [             255:0] cfg_mcast_hash_i,
    input  wire [             767:0] cfg_ucast_addr_i,
    input  wire [              15:0] cfg_ucast_valid_i,
    input  wire [NUM_CLASSES*16-1:0] cfg_q_quota_i,        // cells per class queue, at most
    input  wire [NUM_CLASSES*16-1:0] cfg_q_reserve_i,      // cells kept for each class
    // host RX AXI4-Stream (host domain)
    output wire [   HOST_DATA_W-1:0] m_axis_tdata_o,
    output wire [ HOST_DATA_W/8-1:0] m_axis_tkeep_o,
    output wire                      m_axis_tvalid_o,
    input  wire                      m_axis_tready_i,
    output wire                      m_axis_tlast_o,
    output wire [               2:0] m_axis_tdest_o,
    output wire [              95:0] m_axis_tuser_o,
    // status and events (core domain)
    output wire [NUM_CLASSES*20-1:0] sts_q_bytes_o,
    output wire [NUM_CLASSES*16-1:0] sts_q_cells_o,
    output wire [              15:0] sts_free_cells_o,
    output wire                      evt_drop_o,
    // power control (core domain). Quiesce hold: no new frame to the host (one already
    // started finishes), and its registered copy. Idle: nothing in flight: QUIET_CYC
    // cycles with no RX beat, both FIFOs empty, no event, nothing in flight toward the
    // host, and no stored frame waiting for it unless held (open frames may stay stored)
    input  wire                      qsc_hold_i,
    output wire                      sts_qsc_hold_o,
    output wire                      sts_idle_o,
    // RX queue record for the statistics unit (one per frame decision)
    output wire                      stat_rxq_valid_o,
    output wire [               2:0] stat_rxq_cls_o,
    output wire [              13:0] stat_rxq_len_o,
    output wire [               1:0] stat_rxq_reason_o
);

  `include "vg_mac.vh"
  `include "vg_rxcb_pkg.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer WF_DEPTH = 8;  // word FIFO between packer and buffer writer
  localparam integer WF_LW = 4;  // clog2(WF_DEPTH) + 1
  // word FIFO entry: {ctx, ts, stat, len, cls, bad, abort, eof, data}
  localparam integer WF_W = 256 + 3 + VG_CLS_W + VG_LEN_W + VG_RX_STAT_W + RXCB_TS_W + 1;
  // word FIFO entry fields, from bit 0: data, eof, abort, bad, class, length, status,
  // timestamp, context
  localparam integer WF_EOF = 256;
  localparam integer WF_ABORT = WF_EOF + 1;
  localparam integer WF_BAD = WF_ABORT + 1;
  localparam integer WF_CLS = WF_BAD + 1;
  localparam integer WF_LEN = WF_CLS + VG_CLS_W;
  localparam integer WF_STAT = WF_LEN + VG_LEN_W;
  localparam integer WF_TS = WF_STAT + VG_RX_STAT_W;
  localparam integer WF_CTX = WF_TS + RXCB_TS_W;
  localparam integer HF_DEPTH = 8;  // core-to-host FIFO
  localparam integer HF_LW = 4;  // clog2(HF_DEPTH) + 1
  // host FIFO entry: {ts, stat, len, cls, eof, data}
  localparam integer HF_W = 256 + 1 + VG_CLS_W + VG_LEN_W + VG_RX_STAT_W + RXCB_TS_W;
  // host FIFO entry fields, from bit 0: data, eof, class, length, status, timestamp
  localparam integer HF_EOF = 256;
  localparam integer HF_CLS = HF_EOF + 1;
  localparam integer HF_LEN = HF_CLS + VG_CLS_W;
  localparam integer HF_STAT = HF_LEN + VG_LEN_W;
  localparam integer HF_TS = HF_STAT + VG_RX_STAT_W;

  // ---- elaboration checks ----
  generate
    if (HOST_DATA_W != 64 && HOST_DATA_W != 128) begin : g_bad_hw
      initial begin
        $display("vg_rxcb_top: HOST_DATA_W must be 64 or 128");
        $finish;
      end
    end
    if (NC < 1 || NC > VG_MAX_CLASSES) begin : g_bad_nc
      initial begin
        $display("vg_rxcb_top: NUM_CLASSES must be 1..8");
        $finish;
      end
    end
    // Length, status and class must sit apart inside the descriptor.
    if ((VG_RX_TUSER_LEN_LSB + VG_LEN_W > VG_RX_TUSER_STAT_LSB) ||
        (VG_RX_TUSER_STAT_LSB + VG_RX_STAT_W > RXCB_DESC_CLS_LSB) ||
        (RXCB_DESC_CLS_LSB + VG_CLS_W > RXCB_DESC_W)) begin : g_bad_desc
      initial begin
        $display("vg_rxcb_top: descriptor layout in vg_rxcb_pkg.vh is inconsistent");
        $finish;
      end
    end
  endgenerate

  // The packer counts the frame length itself from the beats it stores; the RX MAC's
  // length on eof is not needed.
  wire        unused_rx_len = &{1'b0, rx_len_i};

  // ---------------------------------------------------------------------------------------
  // Filter and class pipeline
  // ---------------------------------------------------------------------------------------
  wire        cl_valid;
  wire        cl_ctx;
  wire [63:0] cl_data;
  wire [ 3:0] cl_bytes;
  wire        cl_sof;
  wire        cl_eof;
  wire [ 8:0] cl_stat;
  wire        cl_drop;
  wire [61:0] cl_ts;
  wire        cl_accept;
  wire        cl_cls_we;
  wire [ 2:0] cl_cls;

  vg_rxcb_class #(
      .NUM_CLASSES(NC)
  ) u_class (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .rx_valid_i         (rx_valid_i),
      .rx_ctx_i           (rx_ctx_i),
      .rx_data_i          (rx_data_i),
      .rx_bytes_i         (rx_bytes_i),
      .rx_sof_i           (rx_sof_i),
      .rx_eof_i           (rx_eof_i),
      .rx_stat_i          (rx_stat_i),
      .rx_drop_i          (rx_drop_i),
      .rx_ts_i            ({rx_ts_sec_i, rx_ts_ns_i}),
      .cfg_promisc_i      (cfg_promisc_i),
      .cfg_bcast_en_i     (cfg_bcast_en_i),
      .cfg_default_class_i(cfg_default_class_i),
      .cfg_pcp_map_i      (cfg_pcp_map_i),
      .cfg_mcast_hash_i   (cfg_mcast_hash_i),
      .cfg_ucast_addr_i   (cfg_ucast_addr_i),
      .cfg_ucast_valid_i  (cfg_ucast_valid_i),
      .cl_valid_o         (cl_valid),
      .cl_ctx_o           (cl_ctx),
      .cl_data_o          (cl_data),
      .cl_bytes_o         (cl_bytes),
      .cl_sof_o           (cl_sof),
      .cl_eof_o           (cl_eof),
      .cl_stat_o          (cl_stat),
      .cl_drop_o          (cl_drop),
      .cl_ts_o            (cl_ts),
      .cl_accept_o        (cl_accept),
      .cl_cls_we_o        (cl_cls_we),
      .cl_cls_o           (cl_cls)
  );

  // ---------------------------------------------------------------------------------------
  // Packer and word FIFO
  // ---------------------------------------------------------------------------------------
  wire             pk_valid;
  wire             pk_ctx;
  wire [    255:0] pk_data;
  wire             pk_eof;
  wire             pk_abort;
  wire             pk_bad;
  wire [      2:0] pk_cls;
  wire [     13:0] pk_len;
  wire [      8:0] pk_stat;
  wire [     61:0] pk_ts;
  wire             pk_evt_filter;
  wire             pk_evt_bad;
  wire             pk_evt_tail;
  wire [WF_LW-1:0] wf_level;

  vg_rxcb_pack #(
      .FIFO_DEPTH(WF_DEPTH),
      .LW        (WF_LW)
  ) u_pack (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_ni),
      .cl_valid_i        (cl_valid),
      .cl_ctx_i          (cl_ctx),
      .cl_data_i         (cl_data),
      .cl_bytes_i        (cl_bytes),
      .cl_sof_i          (cl_sof),
      .cl_eof_i          (cl_eof),
      .cl_stat_i         (cl_stat),
      .cl_drop_i         (cl_drop),
      .cl_ts_i           (cl_ts),
      .cl_accept_i       (cl_accept),
      .cl_cls_we_i       (cl_cls_we),
      .cl_cls_i          (cl_cls),
      .cfg_deliver_bad_i (cfg_deliver_bad_i),
      .cfg_len_chk_drop_i(cfg_len_chk_drop_i),
      .fifo_level_i      (wf_level),
      .push_valid_o      (pk_valid),
      .push_ctx_o        (pk_ctx),
      .push_data_o       (pk_data),
      .push_eof_o        (pk_eof),
      .push_abort_o      (pk_abort),
      .push_bad_o        (pk_bad),
      .push_cls_o        (pk_cls),
      .push_len_o        (pk_len),
      .push_stat_o       (pk_stat),
      .push_ts_o         (pk_ts),
      .evt_filter_o      (pk_evt_filter),
      .evt_bad_o         (pk_evt_bad),
      .evt_tail_o        (pk_evt_tail)
  );

  wire            hd_valid;
  wire            hd_ready;
  wire [WF_W-1:0] hd_entry;

  // The packer pushes only with room (its level rule: at most WF_DEPTH entries, output
  // stage included), so the FIFO's storage never overflows (checked by the bound checkers
  // of the packer and of the FIFO). Storage in vg_ram_2c (on ASAP7 the platform's register
  // files) with the read register as the output stage, like the read engines' prefetch
  // buffers: a word pushed in cycle t is at the head in t+2.
  wire [     4:0] wf_level_w;

  vg_buf_pf #(
      .WIDTH(WF_W),
      .DEPTH(WF_DEPTH)
  ) u_word_fifo (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .wr_valid_i(pk_valid),
      .wr_data_i ({pk_ctx, pk_ts, pk_stat, pk_len, pk_cls, pk_bad, pk_abort, pk_eof, pk_data}),
      .flush_i   (1'b0),
      .rd_valid_o(hd_valid),
      .rd_ready_i(hd_ready),
      .rd_data_o (hd_entry),
      .level_o   (wf_level_w)
  );

  assign wf_level = wf_level_w[WF_LW-1:0];
  wire                   unused_wf_level = wf_level_w[4];

  // ---------------------------------------------------------------------------------------
  // Buffer writer and shared packet buffer
  // ---------------------------------------------------------------------------------------
  wire                   bw_valid;
  wire                   bw_ctx;
  wire [            1:0] bw_ready;
  wire [          255:0] bw_data;
  wire                   bw_sof;
  wire                   bw_eof;
  wire                   bw_commit;
  wire [            2:0] bw_queue;
  wire [RXCB_DESC_W-1:0] bw_desc;
  wire                   cm_evt_bad;
  wire                   cm_evt_tail;

  vg_rxcb_commit #(
      .NUM_CLASSES(NC),
      .BUF_BYTES  (BUF_BYTES),
      .CELL_BYTES (CELL_BYTES)
  ) u_commit (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_ni),
      .hd_valid_i   (hd_valid),
      .hd_ready_o   (hd_ready),
      .hd_ctx_i     (hd_entry[WF_CTX]),
      .hd_data_i    (hd_entry[0+:256]),
      .hd_eof_i     (hd_entry[WF_EOF]),
      .hd_abort_i   (hd_entry[WF_ABORT]),
      .hd_bad_i     (hd_entry[WF_BAD]),
      .hd_cls_i     (hd_entry[WF_CLS+:VG_CLS_W]),
      .hd_len_i     (hd_entry[WF_LEN+:VG_LEN_W]),
      .hd_stat_i    (hd_entry[WF_STAT+:VG_RX_STAT_W]),
      .hd_ts_i      (hd_entry[WF_TS+:RXCB_TS_W]),
      .cfg_q_quota_i(cfg_q_quota_i),
      .wr_valid_o   (bw_valid),
      .wr_ctx_o     (bw_ctx),
      .wr_ready_i   (bw_ready),
      .wr_data_o    (bw_data),
      .wr_sof_o     (bw_sof),
      .wr_eof_o     (bw_eof),
      .wr_commit_o  (bw_commit),
      .wr_queue_o   (bw_queue),
      .wr_desc_o    (bw_desc),
      .evt_bad_o    (cm_evt_bad),
      .evt_tail_o   (cm_evt_tail)
  );

  wire                      rq_valid;
  wire                      rq_ready;
  wire [               2:0] rq_queue;
  wire                      rw_valid;
  wire                      rw_ready;
  wire [             255:0] rw_data;
  wire                      rw_sof;
  wire                      rw_eof;
  wire                      rw_err;
  wire [   RXCB_DESC_W-1:0] rw_desc;
  wire [            NC-1:0] q_nonempty;
  wire [NC*RXCB_DESC_W-1:0] q_head_desc;
  wire [            NC-1:0] q_head_open;
  wire [            NC-1:0] q_room;
  wire [         NC*16-1:0] q_frames;
  wire                      buf_underflow;
  wire                      unused_q_abort;  // no open frame without cut-through

  // Two write contexts (0 express, 1 preemptable), no cut-through: every RX frame is
  // stored whole before it is popped.
  vg_buf_top #(
      .NUM_QUEUES(NC),
      .BUF_BYTES (BUF_BYTES),
      .CELL_BYTES(CELL_BYTES),
      .NUM_RD    (1),
      .NUM_WR    (2),
      .CT_EN     (0),
      .DESC_W    (RXCB_DESC_W)
  ) u_buf (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .wr_valid_i      (bw_valid),
      .wr_ctx_i        (bw_ctx),
      .wr_ready_o      (bw_ready),
      .wr_data_i       (bw_data),
      .wr_sof_i        (bw_sof),
      .wr_eof_i        (bw_eof),
      .wr_queue_i      (bw_queue),
      .wr_desc_i       (bw_desc),
      .wr_commit_i     (bw_commit),
      .wr_open_i       (1'b0),
      .cfg_q_quota_i   (cfg_q_quota_i),
      .cfg_q_reserve_i (cfg_q_reserve_i),
      .cfg_room_cells_i(16'd0),
      .q_nonempty_o    (q_nonempty),
      .q_head_desc_o   (q_head_desc),
      .q_head_open_o   (q_head_open),
      .q_room_o        (q_room),
      .sts_free_cells_o(sts_free_cells_o),
      .sts_q_frames_o  (q_frames),
      .sts_q_bytes_o   (sts_q_bytes_o),
      .sts_q_cells_o   (sts_q_cells_o),
      .rd_req_valid_i  (rq_valid),
      .rd_req_ready_o  (rq_ready),
      .rd_req_queue_i  (rq_queue),
      .rd_valid_o      (rw_valid),
      .rd_ready_i      (rw_ready),
      .rd_data_o       (rw_data),
      .rd_sof_o        (rw_sof),
      .rd_eof_o        (rw_eof),
      .rd_err_o        (rw_err),
      .rd_desc_o       (rw_desc),
      .rd_drop_i       (1'b0),
      .evt_q_abort_o   (unused_q_abort),
      .evt_underflow_o (buf_underflow)
  );

  // Without cut-through no frame is open toward the reader, none ends in error on the
  // read side and the room flags (for a writer that waits) are not used.
  wire             unused_ct = &{1'b0, q_head_open, q_room, rw_err, unused_q_abort};

  // Frame counts and sof are not needed here; an underflow cannot occur (vg_rxcb_rd pops
  // only non-empty queues; checked by the bound checker).
  wire             unused_buf = &{1'b0, q_frames, rw_sof, buf_underflow};

  // ---------------------------------------------------------------------------------------
  // Reader and the core-to-host crossing
  // ---------------------------------------------------------------------------------------
  wire             hf_wr_valid;
  wire             hf_wr_ready;
  wire [    255:0] hf_wr_data;
  wire             hf_wr_eof;
  wire [      2:0] hf_wr_cls;
  wire [     13:0] hf_wr_len;
  wire [      8:0] hf_wr_stat;
  wire [     61:0] hf_wr_ts;
  wire [HF_LW-1:0] hf_wr_level;
  reg              qsc_hold_q;
  wire             rd_quiet;

  vg_rxcb_rd #(
      .NUM_CLASSES(NC),
      .DESC_W     (RXCB_DESC_W),
      .FIFO_LW    (HF_LW)
  ) u_rd (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_ni),
      .hold_i        (qsc_hold_q),
      .sts_quiet_o   (rd_quiet),
      .q_nonempty_i  (q_nonempty),
      .q_head_desc_i (q_head_desc),
      .rd_req_valid_o(rq_valid),
      .rd_req_ready_i(rq_ready),
      .rd_req_queue_o(rq_queue),
      .rd_valid_i    (rw_valid),
      .rd_ready_o    (rw_ready),
      .rd_data_i     (rw_data),
      .rd_eof_i      (rw_eof),
      .rd_desc_i     (rw_desc),
      .fifo_valid_o  (hf_wr_valid),
      .fifo_ready_i  (hf_wr_ready),
      .fifo_level_i  (hf_wr_level),
      .fifo_data_o   (hf_wr_data),
      .fifo_eof_o    (hf_wr_eof),
      .fifo_cls_o    (hf_wr_cls),
      .fifo_len_o    (hf_wr_len),
      .fifo_stat_o   (hf_wr_stat),
      .fifo_ts_o     (hf_wr_ts)
  );

  wire             hf_rd_valid;
  wire             hf_rd_ready;
  wire [ HF_W-1:0] hf_rd_data;
  wire [HF_LW-1:0] hf_rd_level;

  vg_fifo_async #(
      .WIDTH(HF_W),
      .DEPTH(HF_DEPTH),
      .LW   (HF_LW)
  ) u_host_fifo (
      .clk_wr_i  (clk_core_i),
      .rst_wr_ni (rst_core_ni),
      .wr_valid_i(hf_wr_valid),
      .wr_ready_o(hf_wr_ready),
      .wr_data_i ({hf_wr_ts, hf_wr_stat, hf_wr_len, hf_wr_cls, hf_wr_eof, hf_wr_data}),
      .wr_level_o(hf_wr_level),
      .clk_rd_i  (clk_host_i),
      .rst_rd_ni (rst_host_ni),
      .rd_valid_o(hf_rd_valid),
      .rd_ready_i(hf_rd_ready),
      .rd_data_o (hf_rd_data),
      .rd_level_o(hf_rd_level)
  );

  wire unused_hf_level = &{1'b0, hf_rd_level};

  vg_rxcb_unpack #(
      .HOST_DATA_W(HOST_DATA_W)
  ) u_unpack (
      .clk_i          (clk_host_i),
      .rst_ni         (rst_host_ni),
      .wd_valid_i     (hf_rd_valid),
      .wd_ready_o     (hf_rd_ready),
      .wd_data_i      (hf_rd_data[0+:256]),
      .wd_eof_i       (hf_rd_data[HF_EOF]),
      .wd_cls_i       (hf_rd_data[HF_CLS+:VG_CLS_W]),
      .wd_len_i       (hf_rd_data[HF_LEN+:VG_LEN_W]),
      .wd_stat_i      (hf_rd_data[HF_STAT+:VG_RX_STAT_W]),
      .wd_ts_i        (hf_rd_data[HF_TS+:RXCB_TS_W]),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  // ---------------------------------------------------------------------------------------
  // Statistics record and drop event (the drop counters are in the statistics unit)
  // ---------------------------------------------------------------------------------------
  // ---- statistics record: commits and drops ----
  vg_rxcb_stat u_stat (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .commit_i         (bw_valid & bw_commit),
      .commit_cls_i     (bw_queue),
      .commit_len_i     (bw_desc[VG_RX_TUSER_LEN_LSB+:VG_LEN_W]),
      .pk_filter_i      (pk_evt_filter),
      .pk_bad_i         (pk_evt_bad),
      .pk_tail_i        (pk_evt_tail),
      .cm_bad_i         (cm_evt_bad),
      .cm_tail_i        (cm_evt_tail),
      .stat_rxq_valid_o (stat_rxq_valid_o),
      .stat_rxq_cls_o   (stat_rxq_cls_o),
      .stat_rxq_len_o   (stat_rxq_len_o),
      .stat_rxq_reason_o(stat_rxq_reason_o),
      .evt_drop_o       (evt_drop_o)
  );

  // ---------------------------------------------------------------------------------------
  // Power control: registered idle, high while nothing is in flight. The quiet time covers
  // the classifier, packer, commit and buffer read pipelines (at most 8 cycles from a beat
  // or a word to the next stage's status), so that no frame or word is between the stages
  // that the levels watch. Frames may stay stored: an open frame (a preemptable frame in
  // reassembly waiting for its continuation, which wakes the RX units when it comes) and,
  // under the quiesce hold, committed frames; without the hold a committed frame keeps the
  // unit clocked until the reader has sent it. The hold copy goes out so that the power
  // unit keeps this unit clocked until it has seen a change of the hold (its release must
  // reach the reader).
  // ---------------------------------------------------------------------------------------
  localparam [3:0] QUIET_CYC = 4'd12;

  reg [3:0] quiet_q;
  reg idle_q;
  wire       empty_now = ~rx_valid_i & (wf_level == {WF_LW{1'b0}}) &
      (hf_wr_level == {HF_LW{1'b0}}) & rd_quiet & (~(|q_nonempty) | qsc_hold_q) & ~evt_drop_o;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_idle_q
    if (!rst_core_ni) begin
      qsc_hold_q <= 1'b0;
      quiet_q    <= 4'd0;
      idle_q     <= 1'b0;
    end else begin
      qsc_hold_q <= qsc_hold_i;
      quiet_q    <= !empty_now ? 4'd0 : (quiet_q == QUIET_CYC) ? quiet_q : quiet_q + 4'd1;
      idle_q     <= empty_now & (quiet_q == QUIET_CYC) & (qsc_hold_i == qsc_hold_q);
    end
  end

  assign sts_idle_o     = idle_q;
  assign sts_qsc_hold_o = qsc_hold_q;

endmodule
`resetall
