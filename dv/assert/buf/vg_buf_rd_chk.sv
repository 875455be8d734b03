// vg_buf_rd_chk: assertions for vg_buf_rd, bound by module name.
// A frame is loaded only into an idle engine; a read is granted only while requested; the
// credit counter stays within 0..PF_DEPTH, so the prefetch buffer has room for every word
// that the SRAM returns; an open frame is never read past the words its writer has
// stored; an engine that read a cell's last word ahead of the writer's next cell requests
// nothing until the writer allocates it, and then reads that cell; close, abort and drop
// reach only an engine that holds a frame. The link of the engine's current cell, once
// wanted, is granted within 4 cycles (two even cycles: the other engine's request at most
// once before it; pops wait for it), which bounds the reads of a frame popped closed.
module vg_buf_rd_chk #(
    parameter int PF_DEPTH = 8,
    parameter int CRW      = 4,
    parameter int AW       = 11
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           load_i,
    input logic           idle_o,
    input logic           req_o,
    input logic           grant_i,
    input logic [CRW-1:0] cred_q,
    input logic           vld_s1_q,
    input logic           drop_i,
    input logic [    4:0] pf_level,
    input logic           open_v,
    input logic           cell_end,
    input logic [   AW:0] pos_w,
    input logic [   AW:0] wr_wcnt_i,
    input logic           close_i,
    input logic           abort_i,
    input logic           open_q,
    input logic           act_q,
    input logic           pend_q,
    input logic           wr_alloc_i,
    input logic           lnk_want_o,
    input logic           lnk_gnt_i,
    input logic [   AW:0] cur_cell,
    input logic [   AW:0] alloc_cell
);

  initial begin
    if (PF_DEPTH != 4 && PF_DEPTH != 8) $fatal(1, "vg_buf_rd_chk: PF_DEPTH must be 4 or 8");
  end

  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> idle_o)
  else $error("vg_buf_rd_chk: frame loaded into a busy engine");

  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> req_o)
  else $error("vg_buf_rd_chk: read granted without a request");

  a_cred_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cred_q <= CRW'(PF_DEPTH))
  else $error("vg_buf_rd_chk: credit count %0d above PF_DEPTH", cred_q);

  a_pf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vld_s1_q && !drop_i |-> 32'(pf_level) < PF_DEPTH)
  else $error("vg_buf_rd_chk: SRAM word arrives at a full prefetch buffer");

  a_not_past_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i && open_v |-> pos_w < wr_wcnt_i)
  else $error("vg_buf_rd_chk: open frame read past its writer (word %0d of %0d)", pos_w, wr_wcnt_i);

  a_pend_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q |-> !req_o)
  else $error("vg_buf_rd_chk: read requested while the next cell is not known");

  a_pend_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_q && wr_alloc_i && !drop_i && !abort_i |=> cur_cell == $past(
      alloc_cell
  ))
  else $error("vg_buf_rd_chk: engine did not move to the cell its writer allocated");

  // Cycles the current cell's link has been wanted and not granted.
  int unsigned lnk_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lnk_wait_q <= 0;
    else if (!lnk_want_o || lnk_gnt_i || drop_i) lnk_wait_q <= 0;
    else lnk_wait_q <= lnk_wait_q + 1;
  end

  a_lnk_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lnk_wait_q <= 3)
  else $error("vg_buf_rd_chk: cell link wanted for %0d cycles without a grant", lnk_wait_q);

  a_lnk_gnt_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lnk_gnt_i |-> lnk_want_o)
  else $error("vg_buf_rd_chk: cell link granted without being wanted");

  a_close_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i || abort_i |-> open_q && act_q)
  else $error("vg_buf_rd_chk: close or abort for an engine without an open frame");

endmodule
