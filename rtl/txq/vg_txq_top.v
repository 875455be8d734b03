`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txq_top: TX queue manager. One queue per traffic class in a shared packet buffer.
// Function: host TX frames cross into the core domain (vg_fifo_async), are checked, admitted
// and packed into 256-bit words (vg_txq_wr, limits from vg_txq_lim) and written to
// vg_buf_top: stored whole, or for a cut-through class opened to the queue after
// cfg_ct_start_i words. Engines e (buffer engine 0) and p (engine 1) pop the head frame of
// the requested class and stream 64-bit beats (vg_txq_eng); an open frame that runs dry or
// is aborted ends with an errored eof beat. The class room goes to the host domain.
// Latency (core cycles): host beat to FIFO output 3..4; word's last beat to buffer write 1..2;
// write to q_nonempty_o 1; accepted dequeue to first tx beat 4 (6 while the other engine
// reads and holds the read turn).
// Handshakes: AXI4-Stream rules on s_axis_*, deq_* and tx_*; s_axis_tready_o is low while
// the FIFO is full (buffer back-pressure, or a cut-through frame held for room).
// deq_*_ready_o (registers) is high in even cycles while the buffer engine has requested
// its previous frame's words, no engine fetches a cell link and the output does not block.
// Bad host frames (TKEEP hole or all zero, TDEST >= NUM_CLASSES, over the class limit) and
// frames of a discarding class without room are discarded and counted; a requesting one
// that never opened, or opened and was taken off its queue unpopped, raises evt_ts_disc_o.
// Clocks: s_axis_* in clk_host_i, the rest in clk_core_i. Resets: asynchronous, active low,
// one per domain, asserted together (FIFO rule). Parameters: HOST_DATA_W 64 or 128;
// NUM_CLASSES 2..8; BUF_BYTES 4096..65536 (power of two); CELL_BYTES 64 or 256.
module vg_txq_top #(
    parameter integer HOST_DATA_W = 128,
    parameter integer NUM_CLASSES = 8,
    parameter integer BUF_BYTES   = 65536,
    parameter integer CELL_BYTES  = 256
) (
    // clocks and resets
    input  wire                      clk_host_i,
    input  wire                      rst_host_ni,
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // host TX AXI4-Stream (host domain)
    input  wire [   HOST_DATA_W-1:0] s_axis_tdata_i,
    input  wire [ HOST_DATA_W/8-1:0] s_axis_tkeep_i,
    input  wire                      s_axis_tvalid_i,
    output wire                      s_axis_tready_o,
    input  wire                      s_axis_tlast_i,
    input  wire [               2:0] s_axis_tdest_i,
    input  wire [               8:0] s_axis_tuser_i,
    // host TX class room (host domain): class c has room for one maximum frame
    output wire [   NUM_CLASSES-1:0] s_axis_tx_class_ready_o,
    // configuration
    input  wire [              13:0] cfg_max_frame_len_i,
    input  wire [   NUM_CLASSES-1:0] cfg_preempt_map_i,
    input  wire [   NUM_CLASSES-1:0] cfg_ct_en_i,
    input  wire [               3:0] cfg_ct_start_i,
    input  wire [NUM_CLASSES*14-1:0] cfg_max_sdu_i,
    input  wire [NUM_CLASSES*16-1:0] cfg_q_quota_i,
    input  wire [NUM_CLASSES*16-1:0] cfg_q_reserve_i,
    input  wire [   NUM_CLASSES-1:0] cfg_admit_drop_i,
    // queue status to the transmission selector
    output wire [   NUM_CLASSES-1:0] q_nonempty_o,
    output wire [NUM_CLASSES*14-1:0] q_head_len_o,
    // dequeue requests, express engine
    input  wire                      deq_e_valid_i,
    output wire                      deq_e_ready_o,
    input  wire [               2:0] deq_e_class_i,
    // dequeue requests, preemptable engine
    input  wire                      deq_p_valid_i,
    output wire                      deq_p_ready_o,
    input  wire [               2:0] deq_p_class_i,
    // express frame stream
    output wire                      tx_e_valid_o,
    input  wire                      tx_e_ready_i,
    output wire [              63:0] tx_e_data_o,
    output wire [               3:0] tx_e_bytes_o,
    output wire                      tx_e_sof_o,
    output wire                      tx_e_eof_o,
    output wire [               2:0] tx_e_cls_o,
    output wire                      tx_e_tsreq_o,
    output wire [               7:0] tx_e_tsid_o,
    output wire [              13:0] tx_e_len_o,
    output wire                      tx_e_err_o,
    // preemptable frame stream
    output wire                      tx_p_valid_o,
    input  wire                      tx_p_ready_i,
    output wire [              63:0] tx_p_data_o,
    output wire [               3:0] tx_p_bytes_o,
    output wire                      tx_p_sof_o,
    output wire                      tx_p_eof_o,
    output wire [               2:0] tx_p_cls_o,
    output wire                      tx_p_tsreq_o,
    output wire [               7:0] tx_p_tsid_o,
    output wire [              13:0] tx_p_len_o,
    output wire                      tx_p_err_o,
    // status, counters and events
    output wire [              15:0] sts_free_cells_o,
    output wire [NUM_CLASSES*16-1:0] sts_q_frames_o,
    output wire [NUM_CLASSES*16-1:0] sts_q_cells_o,
    output wire [   NUM_CLASSES-1:0] sts_class_room_o,
    output wire                      evt_drop_o,
    output wire                      evt_ct_err_o,
    // discard of a requesting frame that never opened: an error completion, and the
    // error-completion queue's room (a host frame starts only while it is high)
    output wire                      evt_ts_disc_o,
    output wire [               7:0] ts_disc_tsid_o,
    output wire [               2:0] ts_disc_cls_o,
    input  wire                      ts_disc_ready_i,
    // power control: quiesce stop (no host frame after the one in progress) and hold (no
    // pop, queues shown empty), the stop reached, idle (core domain); host TX busy (host
    // domain: a beat offered or words in the host FIFO), the wake source of the core side
    input  wire                      qsc_stop_i,
    input  wire                      qsc_hold_i,
    output wire                      sts_qsc_stopped_o,
    output wire                      sts_idle_o,
    output wire                      sts_host_busy_o,
    // discard record for the statistics unit: one cycle per discarded frame or per frame
    // ended in error on the line (reason 4)
    output wire                      stat_txq_valid_o,
    output wire [               2:0] stat_txq_cls_o,
    output wire [               2:0] stat_txq_reason_o
);

  `include "vg_mac.vh"
  `include "vg_txq_pkg.vh"

  localparam integer KW = HOST_DATA_W / 8;
  // Host FIFO word: {tuser, tdest, tlast, tkeep, tdata}.
  localparam integer HF_DATA_LSB = 0;
  localparam integer HF_KEEP_LSB = HOST_DATA_W;
  localparam integer HF_LAST = HOST_DATA_W + KW;
  localparam integer HF_DEST_LSB = HF_LAST + 1;
  localparam integer HF_USER_LSB = HF_DEST_LSB + VG_TDEST_W;
  localparam integer HF_W = HF_USER_LSB + VG_TX_TUSER_W;
  // 16 words: the writer sees a freed entry 3..4 host cycles late, so 8 would already
  // sustain the host rate; 16 also absorbs the 2:1 burst of the 128-bit bus.
  localparam integer HF_DEPTH = 16;
  localparam integer HF_LW = $clog2(HF_DEPTH) + 1;
  localparam integer NUM_RD = 2;
  localparam integer NUM_WR = 1;  // one write context: host frames come in order
  localparam integer ENG_E = 0;  // buffer read engine of the express stream
  localparam integer ENG_P = 1;  // buffer read engine of the preemptable stream
  localparam integer NUM_CELLS = BUF_BYTES / CELL_BYTES;
  localparam [2:0] HOLD_SETTLE = 3'd4;  // cycles of quiesce hold before the unit is idle

  generate
    if (((HOST_DATA_W != 64) && (HOST_DATA_W != 128)) || (NUM_CLASSES < 2) ||
        (NUM_CLASSES > VG_MAX_CLASSES)) begin : g_bad_param
      initial begin
        $display("vg_txq_top: HOST_DATA_W must be 64 or 128 and NUM_CLASSES 2..8");
        $finish;
      end
    end
    // The descriptor fields must tile the descriptor without gaps or overlaps.
    if ((TXQ_DESC_LEN_LSB != 0) || (TXQ_DESC_TSREQ != TXQ_DESC_LEN_LSB + VG_LEN_W) ||
        (TXQ_DESC_TSID_LSB != TXQ_DESC_TSREQ + 1) ||
        (TXQ_DESC_CLS_LSB != TXQ_DESC_TSID_LSB + VG_TSID_W) ||
        (TXQ_DESC_CT != TXQ_DESC_CLS_LSB + VG_CLS_W) ||
        (TXQ_DESC_W != TXQ_DESC_CT + 1)) begin : g_bad_desc
      initial begin
        $display("vg_txq_top: descriptor layout in vg_txq_pkg.vh is inconsistent");
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Host to core crossing
  // ---------------------------------------------------------------------------------------
  wire [ HF_W-1:0] hf_wdata;
  wire [ HF_W-1:0] hf_rdata;
  wire             hf_rvalid;
  wire             hf_rready;
  wire [HF_LW-1:0] hf_wlevel;
  wire [HF_LW-1:0] unused_hf_rlevel;
  // host side of the quiesce stop: the port closes at a frame boundary
  wire             stop_host;
  reg              in_frame_q;
  reg              in_frame_d;
  reg              block_q;
  reg              host_busy_q;
  reg              host_stopped_q;
  wire             hf_wvalid;
  wire             hf_wready;
  // power control, core side (declared here, used below)
  wire             wr_idle;
  wire             wr_room_wait;
  reg              hold_deq_q;

  assign hf_wdata = {
    s_axis_tuser_i, s_axis_tdest_i, s_axis_tlast_i, s_axis_tkeep_i, s_axis_tdata_i
  };

  vg_fifo_async #(
      .WIDTH(HF_W),
      .DEPTH(HF_DEPTH),
      .LW   (HF_LW)
  ) u_host_fifo (
      .clk_wr_i  (clk_host_i),
      .rst_wr_ni (rst_host_ni),
      .wr_valid_i(hf_wvalid),
      .wr_ready_o(hf_wready),
      .wr_data_i (hf_wdata),
      .wr_level_o(hf_wlevel),
      .clk_rd_i  (clk_core_i),
      .rst_rd_ni (rst_core_ni),
      .rd_valid_o(hf_rvalid),
      .rd_ready_i(hf_rready),
      .rd_data_o (hf_rdata),
      .rd_level_o(unused_hf_rlevel)
  );

  // ---------------------------------------------------------------------------------------
  // Power control, host side: the quiesce stop closes the port after the TLAST beat of the
  // frame in progress (or at once between frames); host busy and stopped for the core
  // ---------------------------------------------------------------------------------------
  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_stop (
      .clk_i (clk_host_i),
      .rst_ni(rst_host_ni),
      .d_i   (qsc_stop_i),
      .q_o   (stop_host)
  );

  assign hf_wvalid       = s_axis_tvalid_i & ~block_q;
  assign s_axis_tready_o = hf_wready & ~block_q;

  always @* begin : p_in_frame
    in_frame_d = in_frame_q;
    if (hf_wvalid && hf_wready) begin
      in_frame_d = ~s_axis_tlast_i;
    end
  end

  always @(posedge clk_host_i or negedge rst_host_ni) begin : p_host_pwr_q
    if (!rst_host_ni) begin
      in_frame_q     <= 1'b0;
      block_q        <= 1'b0;
      host_busy_q    <= 1'b0;
      host_stopped_q <= 1'b0;
    end else begin
      in_frame_q     <= in_frame_d;
      block_q        <= stop_host & ~in_frame_d;
      host_busy_q    <= hf_wvalid | (hf_wlevel != {HF_LW{1'b0}});
      // the writer's level counts a word until the reader's pointer has come back
      host_stopped_q <= stop_host & block_q & (hf_wlevel == {HF_LW{1'b0}});
    end
  end

  assign sts_host_busy_o = host_busy_q;

  // ---------------------------------------------------------------------------------------
  // Per-class limits and admission room
  // ---------------------------------------------------------------------------------------
  wire [NUM_CLASSES*15-1:0] lim;
  wire [   NUM_CLASSES-1:0] lim_sdu;
  wire [              15:0] room_cells;
  wire [NUM_CLASSES*16-1:0] reserve;
  wire [   NUM_CLASSES-1:0] q_room;

  vg_txq_lim #(
      .NUM_CLASSES(NUM_CLASSES),
      .BUF_BYTES  (BUF_BYTES),
      .CELL_BYTES (CELL_BYTES)
  ) u_lim (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .cfg_max_frame_len_i(cfg_max_frame_len_i),
      .cfg_max_sdu_i      (cfg_max_sdu_i),
      .cfg_q_reserve_i    (cfg_q_reserve_i),
      .lim_o              (lim),
      .lim_sdu_o          (lim_sdu),
      .room_cells_o       (room_cells),
      .reserve_o          (reserve)
  );

  // ---------------------------------------------------------------------------------------
  // Frame checks, admission and packing
  // ---------------------------------------------------------------------------------------
  wire                  wr_valid;
  wire                  wr_ready;
  wire [         255:0] wr_data;
  wire                  wr_sof;
  wire                  wr_eof;
  wire                  wr_commit;
  wire                  wr_open;
  wire [           2:0] wr_queue;
  wire [TXQ_DESC_W-1:0] wr_desc;

  // discard record of the writer, merged with the engines' errors below
  wire                  wr_stat_valid;
  wire [           2:0] wr_stat_cls;
  wire [           2:0] wr_stat_reason;
  // the buffer took the writer's open frame off its queue (aborted before any pop)
  wire                  buf_q_abort;

  vg_txq_wr #(
      .HOST_DATA_W(HOST_DATA_W),
      .NUM_CLASSES(NUM_CLASSES),
      .DESC_W     (TXQ_DESC_W)
  ) u_wr (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .in_valid_i       (hf_rvalid),
      .in_ready_o       (hf_rready),
      .in_data_i        (hf_rdata[HF_DATA_LSB+:HOST_DATA_W]),
      .in_keep_i        (hf_rdata[HF_KEEP_LSB+:KW]),
      .in_last_i        (hf_rdata[HF_LAST]),
      .in_dest_i        (hf_rdata[HF_DEST_LSB+:VG_TDEST_W]),
      .in_user_i        (hf_rdata[HF_USER_LSB+:VG_TX_TUSER_W]),
      .cfg_ct_en_i      (cfg_ct_en_i),
      .cfg_preempt_map_i(cfg_preempt_map_i),
      .cfg_ct_start_i   (cfg_ct_start_i),
      .cfg_admit_drop_i (cfg_admit_drop_i),
      .lim_i            (lim),
      .q_room_i         (q_room),
      .wr_valid_o       (wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_data_o        (wr_data),
      .wr_sof_o         (wr_sof),
      .wr_eof_o         (wr_eof),
      .wr_commit_o      (wr_commit),
      .wr_open_o        (wr_open),
      .wr_queue_o       (wr_queue),
      .wr_desc_o        (wr_desc),
      .evt_drop_o       (evt_drop_o),
      .evt_ts_disc_o    (evt_ts_disc_o),
      .ts_disc_tsid_o   (ts_disc_tsid_o),
      .ts_disc_cls_o    (ts_disc_cls_o),
      .ts_disc_ready_i  (ts_disc_ready_i),
      .evt_q_abort_i    (buf_q_abort),
      .stat_txq_valid_o (wr_stat_valid),
      .stat_txq_cls_o   (wr_stat_cls),
      .stat_txq_reason_o(wr_stat_reason),
      .sts_idle_o       (wr_idle),
      .sts_room_wait_o  (wr_room_wait)
  );

  // ---------------------------------------------------------------------------------------
  // Shared packet buffer: one queue per class, engine 0 express, engine 1 preemptable
  // ---------------------------------------------------------------------------------------
  wire [NUM_CLASSES*TXQ_DESC_W-1:0] head_desc;
  wire [NUM_CLASSES*20-1:0] unused_q_bytes;
  wire unused_underflow;
  wire [NUM_RD-1:0] pop_block;
  wire [NUM_RD-1:0] deq_valid;
  wire [NUM_RD-1:0] req_valid;
  wire [NUM_RD-1:0] req_ready;
  wire [NUM_RD*3-1:0] req_queue;
  wire [NUM_RD-1:0] rd_valid;
  wire [NUM_RD-1:0] rd_ready;
  wire [NUM_RD*256-1:0] rd_data;
  wire [NUM_RD-1:0] rd_sof;
  wire [NUM_RD-1:0] rd_eof;
  wire [NUM_RD-1:0] rd_err;
  wire [NUM_RD*TXQ_DESC_W-1:0] rd_desc;
  wire [NUM_RD-1:0] rd_drop;
  wire [NUM_RD-1:0] eng_idle;
  wire [NUM_CLASSES-1:0] buf_nonempty;

  // An engine takes no pop while the buffer may still have to drop its frame (pop_block). A
  // request for a class whose queue is empty in this cycle pops nothing: the writer's abort
  // of an open frame not yet popped takes it off its queue without a pop, after the
  // selector has seen the queue non-empty (its status is three cycles old).
  wire [VG_MAX_CLASSES-1:0] nonempty_p = {{(VG_MAX_CLASSES - NUM_CLASSES) {1'b0}}, buf_nonempty};
  reg [NUM_RD-1:0] req_nonempty;
  integer ri_ne;
  always @* begin
    for (ri_ne = 0; ri_ne < NUM_RD; ri_ne = ri_ne + 1) begin
      req_nonempty[ri_ne] = nonempty_p[req_queue[3*ri_ne+:3]];
    end
  end

  assign deq_valid[ENG_E]      = deq_e_valid_i;
  assign deq_valid[ENG_P]      = deq_p_valid_i;
  assign req_valid             = deq_valid & ~pop_block & req_nonempty;
  assign req_queue[3*ENG_E+:3] = deq_e_class_i;
  assign req_queue[3*ENG_P+:3] = deq_p_class_i;
  assign deq_e_ready_o         = req_ready[ENG_E] & ~pop_block[ENG_E] & ~hold_deq_q;
  assign deq_p_ready_o         = req_ready[ENG_P] & ~pop_block[ENG_P] & ~hold_deq_q;
  // quiesce hold: no pop, and the selector sees every queue empty
  assign q_nonempty_o          = buf_nonempty & {NUM_CLASSES{~hold_deq_q}};

  wire [     NUM_WR-1:0] wr_ready_ctx;
  wire [NUM_CLASSES-1:0] q_head_open;

  assign wr_ready = wr_ready_ctx[0];

  vg_buf_top #(
      .NUM_QUEUES(NUM_CLASSES),
      .BUF_BYTES (BUF_BYTES),
      .CELL_BYTES(CELL_BYTES),
      .NUM_RD    (NUM_RD),
      .NUM_WR    (NUM_WR),
      .CT_EN     (1),
      .DESC_W    (TXQ_DESC_W)
  ) u_buf (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .wr_valid_i      (wr_valid),
      .wr_ctx_i        (1'b0),
      .wr_ready_o      (wr_ready_ctx),
      .wr_data_i       (wr_data),
      .wr_sof_i        (wr_sof),
      .wr_eof_i        (wr_eof),
      .wr_queue_i      (wr_queue),
      .wr_desc_i       (wr_desc),
      .wr_commit_i     (wr_commit),
      .wr_open_i       (wr_open),
      .cfg_q_quota_i   (cfg_q_quota_i),
      .cfg_q_reserve_i (reserve),
      .cfg_room_cells_i(room_cells),
      .q_nonempty_o    (buf_nonempty),
      .q_head_desc_o   (head_desc),
      .q_head_open_o   (q_head_open),
      .q_room_o        (q_room),
      .sts_free_cells_o(sts_free_cells_o),
      .sts_q_frames_o  (sts_q_frames_o),
      .sts_q_bytes_o   (unused_q_bytes),
      .sts_q_cells_o   (sts_q_cells_o),
      .rd_req_valid_i  (req_valid),
      .rd_req_ready_o  (req_ready),
      .rd_req_queue_i  (req_queue),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_data_o       (rd_data),
      .rd_sof_o        (rd_sof),
      .rd_eof_o        (rd_eof),
      .rd_err_o        (rd_err),
      .rd_desc_o       (rd_desc),
      .rd_drop_i       (rd_drop),
      .evt_q_abort_o   (buf_q_abort),
      .evt_underflow_o (unused_underflow)
  );

  // Head frame length of each class, for the selector's guard band (the provisional length
  // while a cut-through head frame is open).
  genvar gc;
  for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_head_len
    assign q_head_len_o[VG_LEN_W*gc+:VG_LEN_W] =
        head_desc[TXQ_DESC_W*gc+TXQ_DESC_LEN_LSB+:VG_LEN_W];
    wire unused_head_desc = ^head_desc[TXQ_DESC_W*gc+VG_LEN_W+:TXQ_DESC_W-VG_LEN_W];
  end

  // ---------------------------------------------------------------------------------------
  // Class room: registered in the core domain, then to the host through vg_sync_bit
  // (quasi-static: a host only uses it to avoid sending into a class without room)
  // ---------------------------------------------------------------------------------------
  reg [NUM_CLASSES-1:0] room_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      room_q <= {NUM_CLASSES{1'b0}};
    end else begin
      room_q <= q_room;
    end
  end

  assign sts_class_room_o = room_q;

  vg_sync_bit #(
      .WIDTH (NUM_CLASSES),
      .STAGES(2)
  ) u_sync_room (
      .clk_i (clk_host_i),
      .rst_ni(rst_host_ni),
      .d_i   (room_q),
      .q_o   (s_axis_tx_class_ready_o)
  );

  // ---------------------------------------------------------------------------------------
  // 256-bit words to 64-bit beats, one engine per stream
  // ---------------------------------------------------------------------------------------
  wire    [        NUM_RD-1:0] pop = req_valid & req_ready;
  wire    [        NUM_RD-1:0] ct_err;

  // The frame an engine popped last is still open at its writer: set at the pop of an open
  // head, cleared by the writer's last word (close or abort; one write context, so it is
  // that frame's) or a drop. Only then may the engine drop it, and only then does it block
  // the next pop until the frame's last word; the buffer takes the next pop after the close.
  wire    [VG_MAX_CLASSES-1:0] head_open_p = {{(VG_MAX_CLASSES - NUM_CLASSES) {1'b0}}, q_head_open};
  wire                         wr_end = wr_valid & wr_ready & wr_eof;
  reg     [        NUM_RD-1:0] eng_open_q;
  reg     [        NUM_RD-1:0] eng_open_d;
  integer                      ri_op;

  always @* begin
    eng_open_d = eng_open_q;
    for (ri_op = 0; ri_op < NUM_RD; ri_op = ri_op + 1) begin
      if (pop[ri_op]) begin
        eng_open_d[ri_op] = head_open_p[req_queue[3*ri_op+:3]];
      end
      if (wr_end | rd_drop[ri_op]) begin
        eng_open_d[ri_op] = 1'b0;
      end
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      eng_open_q <= {NUM_RD{1'b0}};
    end else begin
      eng_open_q <= eng_open_d;
    end
  end

  vg_txq_eng #(
      .DESC_W(TXQ_DESC_W)
  ) u_eng_e (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .hold_i      (hold_deq_q),
      .pop_i       (pop[ENG_E]),
      .pop_block_o (pop_block[ENG_E]),
      .rd_valid_i  (rd_valid[ENG_E]),
      .rd_ready_o  (rd_ready[ENG_E]),
      .rd_data_i   (rd_data[256*ENG_E+:256]),
      .rd_sof_i    (rd_sof[ENG_E]),
      .rd_eof_i    (rd_eof[ENG_E]),
      .rd_err_i    (rd_err[ENG_E]),
      .rd_desc_i   (rd_desc[TXQ_DESC_W*ENG_E+:TXQ_DESC_W]),
      .rd_drop_o   (rd_drop[ENG_E]),
      .open_i      (eng_open_q[ENG_E]),
      .tx_valid_o  (tx_e_valid_o),
      .tx_ready_i  (tx_e_ready_i),
      .tx_data_o   (tx_e_data_o),
      .tx_bytes_o  (tx_e_bytes_o),
      .tx_sof_o    (tx_e_sof_o),
      .tx_eof_o    (tx_e_eof_o),
      .tx_cls_o    (tx_e_cls_o),
      .tx_tsreq_o  (tx_e_tsreq_o),
      .tx_tsid_o   (tx_e_tsid_o),
      .tx_len_o    (tx_e_len_o),
      .tx_err_o    (tx_e_err_o),
      .evt_ct_err_o(ct_err[ENG_E]),
      .sts_idle_o  (eng_idle[ENG_E])
  );

  vg_txq_eng #(
      .DESC_W(TXQ_DESC_W)
  ) u_eng_p (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .hold_i      (hold_deq_q),
      .pop_i       (pop[ENG_P]),
      .pop_block_o (pop_block[ENG_P]),
      .rd_valid_i  (rd_valid[ENG_P]),
      .rd_ready_o  (rd_ready[ENG_P]),
      .rd_data_i   (rd_data[256*ENG_P+:256]),
      .rd_sof_i    (rd_sof[ENG_P]),
      .rd_eof_i    (rd_eof[ENG_P]),
      .rd_err_i    (rd_err[ENG_P]),
      .rd_desc_i   (rd_desc[TXQ_DESC_W*ENG_P+:TXQ_DESC_W]),
      .rd_drop_o   (rd_drop[ENG_P]),
      .open_i      (eng_open_q[ENG_P]),
      .tx_valid_o  (tx_p_valid_o),
      .tx_ready_i  (tx_p_ready_i),
      .tx_data_o   (tx_p_data_o),
      .tx_bytes_o  (tx_p_bytes_o),
      .tx_sof_o    (tx_p_sof_o),
      .tx_eof_o    (tx_p_eof_o),
      .tx_cls_o    (tx_p_cls_o),
      .tx_tsreq_o  (tx_p_tsreq_o),
      .tx_tsid_o   (tx_p_tsid_o),
      .tx_len_o    (tx_p_len_o),
      .tx_err_o    (tx_p_err_o),
      .evt_ct_err_o(ct_err[ENG_P]),
      .sts_idle_o  (eng_idle[ENG_P])
  );

  // ---------------------------------------------------------------------------------------
  // Frames ended in error on the line, both engines (a class can move to the preemptable
  // engine while a frame of it is open)
  // ---------------------------------------------------------------------------------------
  reg evt_ct_err_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      evt_ct_err_q <= 1'b0;
    end else begin
      evt_ct_err_q <= |ct_err;
    end
  end

  assign evt_ct_err_o = evt_ct_err_q;

  // ---- statistics record: the writer's discards first; an engine's error waits in its
  // pending bit for a cycle without a discard, so none is lost ----
  reg [NUM_RD-1:0] ct_pend_q;
  reg [NUM_RD-1:0] ct_pend_d;
  reg [NUM_RD-1:0] ct_take;

  always @* begin
    ct_take = {NUM_RD{1'b0}};
    if (!wr_stat_valid) begin
      if (ct_pend_q[ENG_E]) begin
        ct_take[ENG_E] = 1'b1;
      end else if (ct_pend_q[ENG_P]) begin
        ct_take[ENG_P] = 1'b1;
      end
    end
    ct_pend_d = (ct_pend_q & ~ct_take) | ct_err;
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      ct_pend_q <= {NUM_RD{1'b0}};
    end else begin
      ct_pend_q <= ct_pend_d;
    end
  end

  assign stat_txq_valid_o = wr_stat_valid | (|ct_take);
  assign stat_txq_cls_o   = wr_stat_valid ? wr_stat_cls : 3'd0;
  // A length discard of a class whose maximum SDU set its limit is a max-SDU drop (the
  // limit registers are quasi-static: TXQ_MAX_SDU and MAX_FRAME_LEN are locked under
  // traffic).
  // (A length discard has a class below NUM_CLASSES: a TDEST beyond them is reason 2.)
  localparam integer SCIW = $clog2(NUM_CLASSES);
  wire [SCIW-1:0] wr_stat_cidx = wr_stat_cls[SCIW-1:0];
  wire            sdu_drop = (wr_stat_reason == 3'd0) & lim_sdu[wr_stat_cidx];

  assign stat_txq_reason_o = !wr_stat_valid ? 3'd4 : sdu_drop ? 3'd5 : wr_stat_reason;

  // ---------------------------------------------------------------------------------------
  // Power control, core side. Quiesce hold (hold_deq_q): no pop, every queue shown empty,
  // and no frame started by an engine (a popped one waits at the buffer output), except
  // while a host frame waits for room (at its first beat or for a cell): the host port
  // closes only after that frame's TLAST, and only frames sent on the line free cells for
  // it. Idle: no host word at the FIFO output, the writer at a frame boundary, both
  // engines empty (or holding a popped frame), no event pending, and no frame in the buffer
  // (or the hold settled: no pop for HOLD_SETTLE cycles, longer than the selector's
  // pipeline from q_nonempty_o to a request). Stopped: the host port closed with its FIFO
  // drained, the same core conditions; stored frames stay only under the hold.
  // ---------------------------------------------------------------------------------------
  reg [2:0] hold_cnt_q;
  reg idle_q;
  reg stopped_q;
  wire stop_core;
  wire hold_settled = (hold_cnt_q == HOLD_SETTLE);
  wire buf_empty = (sts_free_cells_o == NUM_CELLS[15:0]);
  wire core_quiet = ~hf_rvalid & wr_idle & (&eng_idle) & ~evt_ct_err_q & ~(|ct_err) & ~(|ct_pend_q);

  vg_sync_bit #(
      .WIDTH    (1),
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync_stopped (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (host_stopped_q),
      .q_o   (stop_core)
  );

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_pwr_q
    if (!rst_core_ni) begin
      hold_deq_q <= 1'b0;
      hold_cnt_q <= 3'd0;
      idle_q     <= 1'b0;
      stopped_q  <= 1'b0;
    end else begin
      hold_deq_q <= qsc_hold_i & ~wr_room_wait;
      hold_cnt_q <= !hold_deq_q ? 3'd0 : hold_settled ? hold_cnt_q : hold_cnt_q + 3'd1;
      idle_q     <= core_quiet & (buf_empty | hold_settled);
      stopped_q  <= stop_core & core_quiet & (buf_empty | hold_settled);
    end
  end

  assign sts_idle_o        = idle_q;
  assign sts_qsc_stopped_o = stopped_q;

endmodule
`resetall
