// buf_test_stream: stored frames of 1 word up to 24 cells into every queue, written without
// gaps, popped by both engines as soon as they are ready, each engine read as the TX
// queue manager's engine reads (one 64-bit beat per cycle, the word taken with its fourth
// beat, so that both engines stream at the line rate at once). Checks that no engine ever
// lacks the next word of a stored frame (architecture and TX queue manager page: the
// output never has a gap inside a frame, and a stored frame is sent whole), whatever the
// cell size and the other engine's and the pops' use of the buffer. Words and cells are
// checked by the model as in every test.
class buf_test_stream extends buf_test_base;
  function new(string name, buf_cfg cfg, virtual buf_if vif);
    super.new(name, cfg, vif);
  endfunction

  virtual task stimulus();
    int max_cells = cfg.ncells / 4 < 24 ? cfg.ncells / 4 : 24;
    wr.tmpl.small_pct = 40;
    wr.tmpl.small_max = 2 * cfg.wpc;
    wr.tmpl.min_words = 1;
    wr.tmpl.max_words = max_cells * cfg.wpc;
    wr.tmpl.abort_pct = 0;
    wr.tmpl.ct_pct    = 0;
    wr.gap_pct        = 0;
    wr.any_ctx_pct    = 0;
    rd.pop_pct        = 100;
    rd.bp_pct         = 0;
    rd.line_pace      = 1;
    send(400);
    // the two engines' frames end: let the last ones drain at the reader's pace
    cycles(2000);
    $display("%s: %0d words read at the line pace, %0d cycles in stored frames without a word",
             name, rd.paced_words, rd.gaps);
    if (rd.paced_words == 0) error("no word read");
    if (rd.gaps != 0) error($sformatf("%0d cycles inside stored frames without a word", rd.gaps));
  endtask
endclass
