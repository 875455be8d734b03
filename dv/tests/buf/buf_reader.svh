// buf_reader: drives the pop requests and the word-stream ready of every read engine. An
// engine pops only a queue whose q_nonempty_o is high and only in a cycle where its
// rd_req_ready_o is high (ready comes from registers, so the request is taken at once and
// never has to be held while the queue changes). rd_ready_i drops at random (bp_pct). On
// a cut-through build, an engine reading an open frame of which it has delivered at least
// one word gives it up at random (drop_pct per mille per cycle) with rd_drop_i, as an
// engine that fell behind the line does. With line_pace set, each engine reads as the TX
// queue manager's engine does instead: one 64-bit beat of the word at the output per
// cycle, the word taken with its fourth beat; a cycle inside a frame popped whole
// (stored) in which that reader needs a beat and the output has no word is counted in
// gaps (the line would have run dry).
class buf_reader;
  virtual buf_if vif;
  buf_cfg cfg;
  buf_model model;
  buf_writer wr;
  bit enabled[2] = '{1, 1};
  int pop_pct = 70;
  int bp_pct = 25;
  int drop_pml = 0;
  int drops = 0;
  bit line_pace = 0;
  int beat[2] = '{0, 0};  // beats of the word at the output sent so far
  bit in_frame[2] = '{0, 0};  // a stored frame has started at the reader
  int gaps = 0;
  int paced_words = 0;

  function new(virtual buf_if vif, buf_cfg cfg, buf_model model, buf_writer wr);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
    this.wr    = wr;
  endfunction

  function void reset();
    vif.rd_req_valid = '0;
    vif.rd_req_queue = '0;
    vif.rd_ready     = '0;
    vif.rd_drop      = '0;
  endfunction

  // The word at the output is registered: its valid is stable at the falling edge.
  function void pace_beat(int r);
    vif.rd_ready[r] = 1'b0;
    if (!vif.rd_valid[r]) begin
      if (in_frame[r]) gaps++;
      return;
    end
    if (vif.rd_sof[r] && beat[r] == 0) in_frame[r] = open_at_pop(r) ? 0 : 1;
    if (beat[r] == 3) begin
      vif.rd_ready[r] = 1'b1;
      beat[r] = 0;
      paced_words++;
      if (vif.rd_eof[r]) in_frame[r] = 0;
    end else beat[r]++;
  endfunction

  // The frame at engine r's output was popped open (it follows its writer).
  function bit open_at_pop(int r);
    if (model.rd_q[r].size() == 0) return 1;
    return model.rd_q[r][0].open_at_pop;
  endfunction

  // Called at the falling edge, before the writer.
  function void drive();
    for (int r = 0; r < cfg.num_rd; r++) begin
      int ne[$];
      buf_frame f;
      vif.rd_req_valid[r] = 1'b0;
      vif.rd_drop[r]      = 1'b0;
      vif.rd_ready[r]     = ($urandom_range(99) >= bp_pct);
      if (line_pace) pace_beat(r);
      for (int i = 0; i < cfg.nq; i++) if (vif.q_nonempty[i]) ne.push_back(i);
      if (enabled[r] && vif.rd_req_ready[r] && ne.size() > 0 && $urandom_range(99) < pop_pct)
      begin
        vif.rd_req_valid[r]      = 1'b1;
        vif.rd_req_queue[3*r+:3] = 3'(ne[$urandom_range(ne.size()-1)]);
      end
      // give up an open frame
      if (drop_pml == 0 || model.rd_q[r].size() != 1) continue;
      f = model.rd_q[r][0];
      if (f.state != buf_frame::ST_OPEN || f.write_done || f.delivered == 0) continue;
      if (f.taken + 1 == f.nwords && wr.hold_ctx == f.ctx) continue;
      if ($urandom_range(999) < drop_pml) begin
        vif.rd_drop[r]  = 1'b1;
        vif.rd_ready[r] = 1'b0;
        f.drop_pending  = 1;
        drops++;
      end
    end
  endfunction
endclass
