// vg_buf_qctl_chk: assertions for vg_buf_qctl, bound by module name.
// Writer operations (commit, open, close, abort) are one at a time and never share a cycle
// with a pop; a queue's head cache is valid only while the queue holds frames, and a queue
// with frames has a valid head cache or a refill in flight; a refill lands only in an
// empty head cache; an open head is a valid head; at most one frame is open in the queues.
// The head refill promised to the selector: after a pop that leaves frames in its queue,
// q_nonempty_o of that queue is high again 3 cycles after the pop (unless a writer abort
// took the remaining frame off in between).
module vg_buf_qctl_chk #(
    parameter int NQ    = 8,
    parameter int CNT_W = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                commit_i,
    input logic                open_i,
    input logic                close_i,
    input logic                abort_i,
    input logic                pop_i,
    input logic [         2:0] pop_queue_i,
    input logic                pop_ok_o,
    input logic [      NQ-1:0] hd_open_q,
    input logic [      NQ-1:0] hd_valid_q,
    input logic [NQ*CNT_W-1:0] qcnt_q,
    input logic                refill_vld_s1_q,
    input logic [         2:0] refill_queue_s1_q,
    input logic                refill_vld_s2_q,
    input logic [         2:0] refill_queue_s2_q
);

  initial begin
    if (NQ < 1 || NQ > 8) $fatal(1, "vg_buf_qctl_chk: NQ must be 1..8");
  end

  a_commit_pop_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit_i, open_i, close_i, abort_i}
  ) && !((commit_i || open_i || close_i || abort_i) && pop_i))
  else $error("vg_buf_qctl_chk: two queue operations in the same cycle");

  a_open_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      hd_open_q
  ) && (hd_open_q & ~hd_valid_q) == '0)
  else $error("vg_buf_qctl_chk: open head flag without a valid head, or two open heads");

  a_refill_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_vld_s2_q |-> 4'(refill_queue_s2_q) < 4'(NQ) && !hd_valid_q[refill_queue_s2_q])
  else $error("vg_buf_qctl_chk: refill into a valid head cache");

  for (genvar q = 0; q < NQ; q++) begin : g_q
    logic refill_pending;
    assign refill_pending = (refill_vld_s1_q && refill_queue_s1_q == 3'(q)) ||
                            (refill_vld_s2_q && refill_queue_s2_q == 3'(q));

    a_valid_has_frames :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hd_valid_q[q] |-> qcnt_q[CNT_W*q+:CNT_W] != '0)
    else $error("vg_buf_qctl_chk: queue %0d head valid with no frame", q);

    a_refill_3 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_ok_o && pop_queue_i == 3'(q) && qcnt_q[CNT_W*q+:CNT_W] > CNT_W'(1) |->
        ##3 (hd_valid_q[q] || qcnt_q[CNT_W*q+:CNT_W] == '0))
    else $error("vg_buf_qctl_chk: queue %0d head not refilled 3 cycles after a pop", q);

    a_frames_have_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        qcnt_q[CNT_W*q+:CNT_W] != '0 |-> hd_valid_q[q] || refill_pending)
    else $error("vg_buf_qctl_chk: queue %0d holds frames but no head", q);
  end

endmodule
