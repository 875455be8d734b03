// vg_txq_wr_chk: assertions for vg_txq_wr, bound by module name.
// The host beat input and the buffer write output follow the AXI4-Stream hold rule. Write
// port words form frames: sof on the first word, open at most once per frame and never
// on its last word, only for a cut-through class, with the provisional descriptor (length
// = class limit, CT set); a committed frame names a class below NUM_CLASSES and has 1 byte
// to its class limit. Admission: the first beat of a cut-through frame whose class has no
// room is not taken unless the class discards on room, and a first beat is held only in
// that case (while the output register has space). Every discarded frame gives one
// statistics record, with evt_drop_o, and its reason is one of the writer's (0..3). A first
// beat is taken only with ts_disc_ready_i, and not in the cycle an open frame's abort word
// is taken nor in the next (the buffer's answer). evt_ts_disc_o comes for a requesting
// frame, with its ID and class, either with evt_drop_o of a frame that never opened, or
// the cycle after the buffer reports that it took the open frame off its queue
// (evt_q_abort_i); every such report for a requesting frame gives it.
module vg_txq_wr_chk #(
    parameter int HOST_DATA_W = 128,
    parameter int NUM_CLASSES = 8,
    parameter int DESC_W      = 27
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      in_valid_i,
    input logic                      in_ready_o,
    input logic [   HOST_DATA_W-1:0] in_data_i,
    input logic [ HOST_DATA_W/8-1:0] in_keep_i,
    input logic                      in_last_i,
    input logic [               2:0] in_dest_i,
    input logic [               8:0] in_user_i,
    input logic [   NUM_CLASSES-1:0] cfg_ct_en_i,
    input logic [   NUM_CLASSES-1:0] cfg_preempt_map_i,
    input logic [   NUM_CLASSES-1:0] cfg_admit_drop_i,
    input logic [NUM_CLASSES*15-1:0] lim_i,
    input logic [   NUM_CLASSES-1:0] q_room_i,
    input logic                      wr_valid_o,
    input logic                      wr_ready_i,
    input logic [             255:0] wr_data_o,
    input logic                      wr_sof_o,
    input logic                      wr_eof_o,
    input logic                      wr_commit_o,
    input logic                      wr_open_o,
    input logic [               2:0] wr_queue_o,
    input logic [        DESC_W-1:0] wr_desc_o,
    input logic                      evt_drop_o,
    input logic                      evt_ts_disc_o,
    input logic [               7:0] ts_disc_tsid_o,
    input logic [               2:0] ts_disc_cls_o,
    input logic                      ts_disc_ready_i,
    input logic                      evt_q_abort_i,
    input logic                      stat_txq_valid_o,
    input logic [               2:0] stat_txq_reason_o
);

  localparam int DESC_CT = 26;  // descriptor CT bit (vg_txq_pkg.vh)

  logic        in_first_q;  // next host beat is the first of a frame
  logic        wr_in_q;  // a frame has words at the write port (sof given, no eof yet)
  logic        wr_opened_q;  // that frame has opened
  logic        wfire;
  logic        bfire;
  logic        qok;
  logic [14:0] qlim;
  logic [11:0] cur_req_q;  // {TSREQ, ID, TDEST} of the frame being taken
  logic [11:0] cur_req;
  logic [11:0] end_req_q;  // ... of the frame whose last beat was taken last
  logic        cur_opened_q;  // the frame being taken has had its opening word written
  logic        end_opened_q;  // ... the frame whose last beat was taken last
  logic        ab_fire;  // the abort word of an opened frame is taken
  logic        ab_fire_q;  // ... in the last cycle: the buffer's answer is due now
  logic        ab_ans_q;  // the buffer took that frame off its queue (last cycle)
  logic [11:0] ab_req_q;  // {TSREQ, ID, class} of that frame, from its abort word

  assign cur_req = in_first_q ? {in_user_i[0], in_user_i[8:1], in_dest_i} : cur_req_q;

  assign wfire   = wr_valid_o && wr_ready_i;
  assign bfire   = in_valid_i && in_ready_o;
  assign qok     = 4'(wr_queue_o) < 4'(NUM_CLASSES);
  assign qlim    = qok ? lim_i[15*wr_queue_o+:15] : 15'd0;
  assign ab_fire = wfire && wr_eof_o && !wr_commit_o && wr_opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_first_q   <= 1'b1;
      cur_req_q    <= '0;
      end_req_q    <= '0;
      wr_in_q      <= 1'b0;
      wr_opened_q  <= 1'b0;
      cur_opened_q <= 1'b0;
      end_opened_q <= 1'b0;
      ab_fire_q    <= 1'b0;
      ab_ans_q     <= 1'b0;
      ab_req_q     <= '0;
    end else begin
      if (bfire) in_first_q <= in_last_i;
      if (bfire) cur_req_q <= cur_req;
      if (bfire && in_last_i) end_req_q <= cur_req;
      // an opening word is taken no later than the frame's last beat
      if (bfire && in_last_i) begin
        end_opened_q <= cur_opened_q || (wfire && wr_open_o);
        cur_opened_q <= 1'b0;
      end else if (wfire && wr_open_o) begin
        cur_opened_q <= 1'b1;
      end
      ab_fire_q <= ab_fire;
      ab_ans_q  <= ab_fire_q && evt_q_abort_i;
      if (ab_fire) ab_req_q <= {wr_desc_o[14], wr_desc_o[22:15], wr_desc_o[25:23]};
      if (wfire) begin
        wr_in_q     <= !wr_eof_o;
        wr_opened_q <= wr_eof_o ? 1'b0 : (wr_opened_q || wr_open_o);
      end
    end
  end

  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      {in_data_i, in_keep_i, in_last_i, in_dest_i, in_user_i}
  ))
  else $error("vg_txq_wr_chk: host beat changed while not taken");

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      {wr_data_o, wr_sof_o, wr_eof_o, wr_commit_o, wr_open_o, wr_queue_o, wr_desc_o}
  ))
  else $error("vg_txq_wr_chk: buffer word changed while not taken");

  a_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && !(wr_eof_o && !wr_commit_o) |-> wr_sof_o == !wr_in_q)
  else $error("vg_txq_wr_chk: sof out of place on the write port");

  a_abort_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && wr_eof_o && !wr_commit_o |-> wr_in_q && !wr_sof_o)
  else $error("vg_txq_wr_chk: abort word without words of the frame before it");

  a_open_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && wr_open_o |-> !wr_eof_o && !wr_opened_q)
  else $error("vg_txq_wr_chk: open on a last word or twice in a frame");

  a_open_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && wr_open_o |-> qok && cfg_ct_en_i[wr_queue_o] && !cfg_preempt_map_i[wr_queue_o])
  else $error("vg_txq_wr_chk: open of class %0d, not a cut-through class", wr_queue_o);

  a_open_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && wr_open_o |-> wr_desc_o[DESC_CT] && 15'(wr_desc_o[13:0]) == qlim)
  else $error("vg_txq_wr_chk: open word without the provisional descriptor");

  a_commit_ct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfire && wr_eof_o && wr_commit_o |-> wr_desc_o[DESC_CT] == wr_opened_q)
  else $error("vg_txq_wr_chk: final descriptor CT bit differs from the frame's opening");

  a_commit_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && wr_eof_o && wr_commit_o |-> qok && wr_desc_o[13:0] != 14'd0 &&
      15'(wr_desc_o[13:0]) <= qlim)
  else
    $error(
        "vg_txq_wr_chk: commit of class %0d, %0d bytes (limit %0d)",
        $sampled(
            wr_queue_o
        ),
        $sampled(
            wr_desc_o[13:0]
        ),
        $sampled(
            qlim
        )
    );

  a_hold_no_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bfire && in_first_q && 4'(in_dest_i) < 4'(NUM_CLASSES) && cfg_ct_en_i[in_dest_i] &&
      !cfg_preempt_map_i[in_dest_i] |-> q_room_i[in_dest_i] || cfg_admit_drop_i[in_dest_i])
  else $error("vg_txq_wr_chk: cut-through frame of class %0d taken without room", in_dest_i);

  a_room_no_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_first_q && 4'(in_dest_i) < 4'(NUM_CLASSES) &&
      (q_room_i[in_dest_i] || !cfg_ct_en_i[in_dest_i] || cfg_preempt_map_i[in_dest_i]) &&
      (!wr_valid_o || wr_ready_i) && ts_disc_ready_i && !ab_fire && !ab_fire_q |-> in_ready_o)
  else $error("vg_txq_wr_chk: first beat of class %0d held by admission", in_dest_i);

  a_drop_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_txq_valid_o == evt_drop_o && (!stat_txq_valid_o || stat_txq_reason_o <= 3'd3))
  else $error("vg_txq_wr_chk: discard record and evt_drop_o disagree, or reason out of range");

  a_first_ts_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bfire && in_first_q |-> ts_disc_ready_i)
  else $error("vg_txq_wr_chk: frame started while the error-completion queue was not ready");

  a_first_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bfire && in_first_q |-> !ab_fire && !ab_fire_q)
  else $error("vg_txq_wr_chk: frame started before the buffer answered an open frame's abort");

  logic disc_ok;
  logic abort_ok;
  assign disc_ok = evt_drop_o && !end_opened_q && end_req_q[11] &&
      ts_disc_tsid_o == end_req_q[10:3] && ts_disc_cls_o == end_req_q[2:0];
  assign abort_ok = ab_ans_q && ab_req_q[11] && ts_disc_tsid_o == ab_req_q[10:3] &&
      ts_disc_cls_o == ab_req_q[2:0];

  a_ts_disc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_ts_disc_o |-> disc_ok || abort_ok)
  else $error("vg_txq_wr_chk: error completion event without a discarded requesting frame");

  a_ts_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ab_ans_q && ab_req_q[11] |-> evt_ts_disc_o)
  else $error("vg_txq_wr_chk: open frame taken off its queue without its error completion");

endmodule
