// vg_buf_top_chk: assertions for vg_buf_top, bound by module name.
// Write port: hold rule, ready only in odd cycles and per context, an abort word never
// waits, the queue constant through a frame, one open frame per context and only with
// CT_EN. Pop requests and word streams: hold rule, pops accepted only in even cycles, one
// per cycle, of non-empty queues; whole frames per stream. SRAM writes only in odd and
// reads only in even cycles; one read grant at a time. Cells: free + being written + queued
// + being read = the cell count every cycle (queued cells counted here from the frame
// operations); the per-queue counts add up to the cells in use; an allocation never takes
// a queue past its quota nor takes a cell that another queue's reserve needs. No wait
// inside a frame popped closed: for a consumer that takes each word of the frame 4 or
// more cycles after the one before (the TX engine's four 64-bit beats), word n is at the
// output from 4n cycles after the frame's first word was, whatever the other engine and
// the pops do. evt_q_abort_o pulses once, the cycle after an abort word of an open frame
// that no engine holds.
module vg_buf_top_chk #(
    parameter int NUM_QUEUES = 8,
    parameter int BUF_BYTES  = 65536,
    parameter int CELL_BYTES = 256,
    parameter int NUM_RD     = 2,
    parameter int NUM_WR     = 1,
    parameter int CT_EN      = 0,
    parameter int DESC_W     = 26,
    parameter int CW         = 8,
    parameter int AW         = 11,
    parameter int WB         = 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [              1:0] cyc_q,
    input logic                     wr_valid_i,
    input logic                     wr_ctx_i,
    input logic [       NUM_WR-1:0] wr_ready_o,
    input logic [            255:0] wr_data_i,
    input logic                     wr_sof_i,
    input logic                     wr_eof_i,
    input logic                     wr_commit_i,
    input logic                     wr_open_i,
    input logic [              2:0] wr_queue_i,
    input logic [       DESC_W-1:0] wr_desc_i,
    input logic [NUM_QUEUES*16-1:0] cfg_q_quota_i,
    input logic [NUM_QUEUES*16-1:0] cfg_q_reserve_i,
    input logic [   NUM_QUEUES-1:0] q_nonempty_o,
    input logic [   NUM_QUEUES-1:0] q_head_open_o,
    input logic [             15:0] sts_free_cells_o,
    input logic [NUM_QUEUES*16-1:0] sts_q_cells_o,
    input logic [       NUM_RD-1:0] rd_req_valid_i,
    input logic [       NUM_RD-1:0] rd_req_ready_o,
    input logic [     NUM_RD*3-1:0] rd_req_queue_i,
    input logic [       NUM_RD-1:0] rd_valid_o,
    input logic [       NUM_RD-1:0] rd_ready_i,
    input logic [   NUM_RD*256-1:0] rd_data_o,
    input logic [       NUM_RD-1:0] rd_sof_o,
    input logic [       NUM_RD-1:0] rd_eof_o,
    input logic [       NUM_RD-1:0] rd_err_o,
    input logic [NUM_RD*DESC_W-1:0] rd_desc_o,
    input logic [       NUM_RD-1:0] rd_drop_i,
    input logic [       NUM_RD-1:0] eng_grant,
    input logic                     ram_cs,
    input logic                     ram_wr,
    input logic                     evt_underflow_o,
    // cell bookkeeping inside the buffer (hierarchical references in the bind)
    input logic [             CW:0] free_cnt,
    input logic [NUM_WR*(CW+1)-1:0] w_held,
    input logic [       NUM_WR-1:0] w_is_open,
    input logic                     wcommit,
    input logic                     q_close,
    input logic [             CW:0] wcm_cells,
    input logic                     pop_ok,
    input logic                     pop_open,
    input logic [           AW-1:0] pop_wlast,
    input logic                     evt_q_abort_o,
    input logic                     wabort,
    input logic [NUM_RD*(CW+1)-1:0] eng_held,
    input logic [       NUM_RD-1:0] eng_dsp,
    input logic [NUM_RD*(CW+1)-1:0] eng_dsp_cnt,
    input logic [       NUM_RD-1:0] eng_open,
    input logic                     alloc,
    input logic [              2:0] wcell_queue
);

  localparam int NCELLS = BUF_BYTES / CELL_BYTES;

  // mirror of the RTL elaboration checks
  initial begin
    if (NUM_QUEUES < 1 || NUM_QUEUES > 8 || NUM_RD < 1 || NUM_RD > 2 || DESC_W < 14 ||
        (CELL_BYTES != 64 && CELL_BYTES != 256) || BUF_BYTES < 4096 || BUF_BYTES > 65536 ||
        NUM_WR < 1 || NUM_WR > 2 || (CT_EN == 1 && NUM_WR != 1))
      $fatal(1, "vg_buf_top_chk: parameters out of range");
  end

  logic ctx;
  logic ready_ctx;
  assign ctx       = (NUM_WR == 1) ? 1'b0 : wr_ctx_i;
  assign ready_ctx = wr_ready_o[ctx];

  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i && !ready_ctx |=> wr_valid_i && $stable(
      {wr_ctx_i, wr_data_i, wr_sof_i, wr_eof_i, wr_commit_i, wr_open_i, wr_queue_i, wr_desc_i}
  ))
  else $error("vg_buf_top_chk: write word changed while not taken");

  a_wr_ready_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |wr_ready_o |-> cyc_q[0])
  else $error("vg_buf_top_chk: write port ready in an even cycle");

  a_abort_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cyc_q[0] && wr_valid_i && wr_eof_i && !wr_commit_i |-> ready_ctx)
  else $error("vg_buf_top_chk: abort word not taken in the write slot");

  a_open_ct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CT_EN == 0 |-> w_is_open == '0)
  else $error("vg_buf_top_chk: frame opened without CT_EN");

  a_one_open_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(eng_open))
  else $error("vg_buf_top_chk: two engines hold the open frame");

  a_head_open_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (q_head_open_o & ~q_nonempty_o) == '0)
  else $error("vg_buf_top_chk: open head flag on an empty queue");

  // Per context: the frame's queue is constant; sof only at a frame start; the open frame.
  for (genvar k = 0; k < NUM_WR; k++) begin : g_ctx
    logic       in_frame_q;
    logic [2:0] queue_q;
    logic       fire;
    assign fire = wr_valid_i && ctx == 1'(k) && wr_ready_o[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) in_frame_q <= 1'b0;
      else if (fire) in_frame_q <= !wr_eof_i;
    end

    always_ff @(posedge clk_i) begin
      if (fire && !in_frame_q) queue_q <= wr_queue_i;
    end

    a_queue_const :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire && in_frame_q |-> wr_queue_i == queue_q)
    else $error("vg_buf_top_chk: context %0d queue changed inside a frame", k);

    a_sof_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire && wr_sof_i |-> !in_frame_q)
    else $error("vg_buf_top_chk: context %0d sof inside a frame", k);

    a_open_in_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni) w_is_open[k] |-> in_frame_q)
    else $error("vg_buf_top_chk: context %0d has an open frame outside a frame", k);
  end

  a_req_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_req_ready_o))
  else $error("vg_buf_top_chk: two pop requests ready in one cycle");

  a_req_ready_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |rd_req_ready_o |-> !cyc_q[0])
  else $error("vg_buf_top_chk: pop request ready in an odd cycle");

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(eng_grant))
  else $error("vg_buf_top_chk: two read grants in one cycle");

  a_ram_write_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_cs && ram_wr |-> cyc_q[0])
  else $error("vg_buf_top_chk: SRAM write outside the odd slot");

  a_ram_read_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_cs && !ram_wr |-> !cyc_q[0])
  else $error("vg_buf_top_chk: SRAM read outside the even slot");

  a_free_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sts_free_cells_o <= 16'(NCELLS))
  else $error("vg_buf_top_chk: free cell count %0d above the cell count", sts_free_cells_o);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !evt_underflow_o)
  else $error("vg_buf_top_chk: pop of an empty queue");

  // ---- removal of an open frame that no engine popped ----
  logic q_abort_now;
  assign q_abort_now = CT_EN != 0 && wabort && eng_open == '0;

  a_q_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_q_abort_o == $past(q_abort_now))
  else $error("vg_buf_top_chk: evt_q_abort_o does not follow the abort of an unpopped frame");

  // ---- cell conservation ----
  // Cells of frames in the queues: a stored frame's cells join at its commit or at the
  // close of its open frame while queued; they leave when the frame is popped.
  int unsigned queued_q;
  int unsigned writing;
  int unsigned reading;
  int unsigned in_queues;
  int unsigned pop_cells;
  assign pop_cells = (pop_open ? 0 : (int'(pop_wlast) >> WB) + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) queued_q <= 0;
    else
      queued_q <= queued_q + ((wcommit || q_close) ? int'(wcm_cells) : 0) -
          (pop_ok ? pop_cells : 0);
  end

  always_comb begin
    writing   = 0;
    reading   = 0;
    in_queues = 0;
    for (int k = 0; k < NUM_WR; k++) writing += int'(w_held[k*(CW+1)+:CW+1]);
    for (int r = 0; r < NUM_RD; r++) begin
      reading += int'(eng_held[r*(CW+1)+:CW+1]);
      if (eng_dsp[r]) reading += int'(eng_dsp_cnt[r*(CW+1)+:CW+1]);
    end
    for (int q = 0; q < NUM_QUEUES; q++) in_queues += int'(sts_q_cells_o[16*q+:16]);
  end

  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_cnt) + writing + queued_q + reading == NCELLS)
  else
    $error(
        "vg_buf_top_chk: free %0d + writing %0d + queued %0d + reading %0d != %0d cells",
        free_cnt,
        writing,
        queued_q,
        reading,
        NCELLS
    );

  a_queue_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_queues == writing + queued_q + reading)
  else
    $error(
        "vg_buf_top_chk: per-queue cell counts add up to %0d, %0d cells in use",
        in_queues,
        writing + queued_q + reading
    );

  // ---- admission: exact quota and reserve at each allocation ----
  int unsigned deficit_sum;
  always_comb begin
    deficit_sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (int'(cfg_q_reserve_i[16*q+:16]) > int'(sts_q_cells_o[16*q+:16]))
        deficit_sum += int'(cfg_q_reserve_i[16*q+:16]) - int'(sts_q_cells_o[16*q+:16]);
    end
  end

  logic [15:0] a_cells;
  logic [15:0] a_quota;
  logic [15:0] a_res;
  assign a_cells = sts_q_cells_o[16*wcell_queue+:16];
  assign a_quota = cfg_q_quota_i[16*wcell_queue+:16];
  assign a_res   = cfg_q_reserve_i[16*wcell_queue+:16];

  a_alloc_quota :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc |-> 4'(wcell_queue) < 4'(NUM_QUEUES) && a_cells < a_quota)
  else $error("vg_buf_top_chk: allocation takes queue %0d past its quota", wcell_queue);

  a_alloc_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && a_cells >= a_res |-> int'(free_cnt) > deficit_sum)
  else $error("vg_buf_top_chk: allocation to queue %0d takes a reserved cell", wcell_queue);

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    logic              in_frame_q;
    logic [DESC_W-1:0] desc_q;  // descriptor of the frame's first word
    logic              fire;
    logic              req_fire;
    assign fire     = rd_valid_o[r] && rd_ready_i[r];
    assign req_fire = rd_req_valid_i[r] && rd_req_ready_o[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) in_frame_q <= 1'b0;
      else if (rd_drop_i[r] && CT_EN != 0) in_frame_q <= 1'b0;
      else if (fire) in_frame_q <= !rd_eof_o[r];
    end

    always_ff @(posedge clk_i) begin
      if (fire && rd_sof_o[r]) desc_q <= rd_desc_o[DESC_W*r+:DESC_W];
    end

    // Frames popped to the engine whose last word has not left it: a drop concerns the
    // frame at the output, so no later frame may have been popped to the engine.
    int unsigned held_frames_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_frames_q <= 0;
      else if (rd_drop_i[r] && CT_EN != 0) held_frames_q <= 0;
      else held_frames_q <= held_frames_q + (req_fire ? 1 : 0) - ((fire && rd_eof_o[r]) ? 1 : 0);
    end

    a_drop_one_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_drop_i[r] && CT_EN != 0 |-> held_frames_q + (req_fire ? 1 : 0) <= 1)
    else $error("vg_buf_top_chk: engine %0d drop while a later frame is popped", r);

    // ---- no wait inside a frame popped closed, for a consumer of one word per 4 cycles ----
    // Frames popped to the engine whose last word has not been taken, oldest first: bit i
    // of closed_q is set for a frame popped closed. For the oldest: its first word has
    // been at the output (since v0_q cycles), its words taken, the cycles since the last
    // take, and whether every take of it came 4 or more cycles after the one before.
    logic        [3:0] closed_q;
    int unsigned       nfr_q;
    logic              started_q;
    int unsigned       since_v0_q;
    int unsigned       taken_q;
    int unsigned       since_take_q;
    logic              paced_q;
    logic              eof_fire;
    logic              started;
    int unsigned       elapsed;
    assign eof_fire = fire && rd_eof_o[r];
    assign started  = started_q || (nfr_q != 0 && rd_valid_o[r]);
    assign elapsed  = started_q ? since_v0_q : 0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      logic        [3:0] c;
      int unsigned       n;
      if (!rst_ni) begin
        closed_q     <= '0;
        nfr_q        <= 0;
        started_q    <= 1'b0;
        since_v0_q   <= 0;
        taken_q      <= 0;
        since_take_q <= 0;
        paced_q      <= 1'b1;
      end else if (rd_drop_i[r] && CT_EN != 0) begin
        closed_q  <= '0;
        nfr_q     <= 0;
        started_q <= 1'b0;
        taken_q   <= 0;
        paced_q   <= 1'b1;
      end else begin
        c = closed_q;
        n = nfr_q;
        if (eof_fire && n != 0) begin
          c = c >> 1;
          n = n - 1;
        end
        if (req_fire && pop_ok && n < 4) begin
          c[n] = !pop_open;
          n    = n + 1;
        end
        closed_q <= c;
        nfr_q    <= n;
        if (eof_fire) begin
          started_q <= 1'b0;
          taken_q   <= 0;
          paced_q   <= 1'b1;
        end else begin
          started_q  <= started;
          since_v0_q <= started_q ? since_v0_q + 1 : 1;
          if (fire) begin
            taken_q <= taken_q + 1;
            if (taken_q != 0 && since_take_q < 4) paced_q <= 1'b0;
          end
        end
        since_take_q <= fire ? 1 : (since_take_q < 16 ? since_take_q + 1 : since_take_q);
      end
    end

    a_rd_no_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        nfr_q != 0 && closed_q[0] && started && paced_q && elapsed >= 4 * taken_q &&
        !(rd_drop_i[r] && CT_EN != 0) |-> rd_valid_o[r])
    else
      $error(
          "vg_buf_top_chk: engine %0d has no word %0d of a stored frame %0d cycles after its first",
          r,
          taken_q,
          elapsed
      );

    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_i[r] && !rd_req_ready_o[r] |=> rd_req_valid_i[r] && $stable(
        rd_req_queue_i[3*r+:3]
    ))
    else $error("vg_buf_top_chk: pop request %0d changed while not taken", r);

    a_req_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_fire |-> 4'(rd_req_queue_i[3*r+:3]) < 4'(NUM_QUEUES) &&
        q_nonempty_o[rd_req_queue_i[3*r+:3]])
    else $error("vg_buf_top_chk: engine %0d pops an empty queue", r);

    a_rd_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_o[r] && !rd_ready_i[r] && !(rd_drop_i[r] && CT_EN != 0) |=> rd_valid_o[r] &&
        $stable(
        {rd_data_o[256*r+:256], rd_sof_o[r], rd_eof_o[r], rd_err_o[r], rd_desc_o[DESC_W*r+:DESC_W]}
    ))
    else $error("vg_buf_top_chk: engine %0d word changed while not taken", r);

    a_rd_sof :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire && !(rd_drop_i[r] && CT_EN != 0) |-> rd_sof_o[r] == !in_frame_q)
    else $error("vg_buf_top_chk: engine %0d sof out of place", r);

    a_rd_err_eof :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire && rd_err_o[r] |-> rd_eof_o[r])
    else $error("vg_buf_top_chk: engine %0d err on a word that is not the last", r);

    a_rd_err_ct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CT_EN == 0 && rd_valid_o[r] |-> !rd_err_o[r])
    else $error("vg_buf_top_chk: engine %0d err without cut-through", r);

    // The descriptor is constant inside a frame, except on the last word of a frame that
    // was read while open (the final descriptor).
    a_rd_desc_const :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire && in_frame_q && (CT_EN == 0 || !rd_eof_o[r]) |->
        rd_desc_o[DESC_W*r+:DESC_W] == desc_q)
    else $error("vg_buf_top_chk: engine %0d descriptor changed inside a frame", r);
  end

endmodule
