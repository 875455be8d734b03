// vg_tsu_errq_chk: assertions for vg_tsu_errq, bound by module name. The queue's contract:
// every error event taken from source A or B comes out once on evt_ts_err_o, in the order
// taken (A before B in one cycle), with its code, ID and class; none is lost (never more
// than DEPTH held); evt_ts_err_o never in a cycle of evt_sfd_i or evt_end_i, and an event
// held in a cycle without either comes out in it; b_ready_o only while nothing is held;
// the codes are not 0.
module vg_tsu_errq_chk #(
    parameter int DEPTH = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       evt_sfd_i,
    input logic       evt_end_i,
    input logic       a_valid_i,
    input logic [2:0] a_code_i,
    input logic [7:0] a_tsid_i,
    input logic [2:0] a_cls_i,
    input logic       b_valid_i,
    input logic [2:0] b_code_i,
    input logic [7:0] b_tsid_i,
    input logic [2:0] b_cls_i,
    input logic       b_ready_o,
    input logic       evt_ts_err_o,
    input logic [2:0] ts_err_code_o,
    input logic [7:0] ts_err_tsid_o,
    input logic [2:0] ts_err_cls_o
);

  logic [13:0] held_q [$];  // events taken and not yet out, {code, ID, class}
  int          n_held;

  assign n_held = held_q.size();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q.delete();
    end else begin
      if (evt_ts_err_o) begin
        if (n_held == 0) begin
          $error("vg_tsu_errq_chk: error event out with none taken");
        end else begin
          logic [13:0] e;
          e = held_q.pop_front();
          if (e != {ts_err_code_o, ts_err_tsid_o, ts_err_cls_o}) begin
            $error("vg_tsu_errq_chk: error event out of order: %h for %h", {
                   ts_err_code_o, ts_err_tsid_o, ts_err_cls_o}, e);
          end
        end
      end
      if (a_valid_i) held_q.push_back({a_code_i, a_tsid_i, a_cls_i});
      if (b_valid_i) held_q.push_back({b_code_i, b_tsid_i, b_cls_i});
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      n_held + int'(a_valid_i) + int'(b_valid_i) - int'(evt_ts_err_o) <= DEPTH)
  else $error("vg_tsu_errq_chk: more than %0d error events held (one lost)", DEPTH);

  a_not_in_sfd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_ts_err_o |-> !evt_sfd_i && !evt_end_i)
  else $error("vg_tsu_errq_chk: error event in a start-of-frame or end cycle");

  a_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      n_held != 0 && !evt_sfd_i && !evt_end_i |-> evt_ts_err_o)
  else $error("vg_tsu_errq_chk: error event held in a free slot");

  a_ready_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_ready_o |-> n_held == 0)
  else $error("vg_tsu_errq_chk: b_ready_o while events are held");

  a_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!a_valid_i || a_code_i != 3'd0) && (!b_valid_i || b_code_i != 3'd0) &&
      (!evt_ts_err_o || ts_err_code_o != 3'd0))
  else $error("vg_tsu_errq_chk: error event with code 0");

endmodule
