// rxmac_test_base: common frame of the RX MAC tests. Resets the unit from random initial
// state, starts the driver and the monitor, runs the test's stimulus, waits for the stream
// to drain, then compares every reset segment with the model and prints PASS or FAIL.
// Helpers build frames and track line coverage (start lanes, /T/ lanes, /S/ right after /T/).
class rxmac_test_base;
  string name;
  virtual rxmac_if vif;
  rxmac_driver drv;
  rxmac_monitor mon;
  rxmac_scoreboard sb;
  int seg;
  int errors;
  // configuration the next frames start under (the test sets vif and these together)
  bit cur_en = 1'b1;
  int cur_max = 1518;
  bit cur_strip = 1'b0;

  function new(string name, virtual rxmac_if vif);
    this.name = name;
    this.vif  = vif;
    drv       = new(vif);
    mon       = new(vif);
    sb        = new();
  endfunction

  function void error(string s);
    errors++;
    $display("ERROR %s: %s", name, s);
  endfunction

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  // Sets the configuration; call only while no frame is near its start.
  function void set_cfg(bit en, int max_len, bit strip);
    cur_en      = en;
    cur_max     = max_len;
    cur_strip   = strip;
    vif.rx_en   = en;
    vif.max_len = 14'(max_len);
    vif.strip   = strip;
  endfunction

  // A frame of n octets in total under the current configuration.
  function rxmac_frame frame(int n, bit fcs = 1'b1, int gap = -1, int lane = -1);
    rxmac_frame f = new();
    f.fill(n, fcs, ($urandom % 5) == 0);
    f.gap_before = (gap < 0) ? 1 + ($urandom % 16) : gap;
    f.start_lane = lane;
    f.rx_en      = cur_en;
    f.max_len    = cur_max;
    f.strip      = cur_strip;
    f.seg        = seg;
    return f;
  endfunction

  function void send(rxmac_frame f);
    drv.push(f);
  endfunction

  // Waits until the stream is sent and the pipeline is empty.
  task drain();
    while (!drv.idle()) @(negedge vif.clk);
    cycles(40);
  endtask

  // Waits until the driver has sent octet position pos.
  task wait_pos(longint pos);
    while (drv.words_out * 8 <= pos) @(negedge vif.clk);
  endtask

  // Asserts the reset at a time unrelated to the clock for hold cycles; the next segment
  // starts.
  task reset_dut(int hold);
    #(0.37ns);
    vif.rst_n = 1'b0;
    seg++;
    mon.seg = seg;
    cycles(hold);
    vif.rst_n = 1'b1;
    cycles(1);
    if (vif.cnt_ok !== 0 || vif.cnt_fcs !== 0 || vif.cnt_runt !== 0 || vif.cnt_over !== 0 ||
        vif.cnt_phy !== 0) begin
      error("counters not zero after reset");
    end
  endtask

  function void check_segment(int s);
    sb.compare(drv, mon, s);
    sb.compare_records(drv, mon, s);
    sb.check_counters(drv, vif, s);
  endfunction

  // Coverage of the line: /S/ lanes, /T/ lanes and /S/ in the word of the previous /T/.
  function void line_coverage(int need_same_word);
    int         s_lane   [8];
    int         t_lane   [8];
    int         same = 0;
    rxmac_frame p = null;
    foreach (drv.frames[i]) begin
      rxmac_frame f = drv.frames[i];
      if (f.start_kind == rxmac_frame::ST_GOOD) s_lane[f.s_pos%8]++;
      if (p != null && p.end_kind == rxmac_frame::END_T && f.start_kind == rxmac_frame::ST_GOOD)
      begin
        longint tpos = p.s_pos + 8 + p.data.size() + (p.end_kind == rxmac_frame::END_CTRL);
        if (p.start_kind == rxmac_frame::ST_GOOD) t_lane[tpos%8]++;
        if (tpos / 8 == f.s_pos / 8) same++;
      end
      p = f;
    end
    $display("%s: /S/ lane 0: %0d, lane 4: %0d; /T/ lanes %p; /S/ in the /T/ word: %0d", name,
             s_lane[0], s_lane[4], t_lane, same);
    if (s_lane[0] == 0 || s_lane[4] == 0) error("/S/ not seen on both lanes 0 and 4");
    foreach (t_lane[i]) if (t_lane[i] == 0) error($sformatf("no /T/ on lane %0d", i));
    if (same < need_same_word) error("too few starts in the word of the previous /T/");
  endfunction

  virtual task stimulus();
  endtask

  virtual function void extra_checks();
  endfunction

  // Flow control configuration of the run (the flow control tests set their own).
  virtual function void set_fc_cfg();
    vif.fc_rx_pause_en  = 1'b0;
    vif.fc_rx_pfc_en    = 8'd0;
    vif.fc_prio_class   = 24'd0;
    vif.fc_ctrl_deliver = 1'b1;
    vif.mac_addr        = {$urandom, $urandom} & 48'hFFFF_FFFF_FFFE;
  endfunction

  task run();
    vif.rst_n = 1'b0;
    set_cfg(1'b1, 1518, 1'b0);
    set_fc_cfg();
    fork
      drv.run();
      mon.run();
    join_none
    cycles(6);
    vif.rst_n = 1'b1;
    cycles(2);
    stimulus();
    drain();
    check_segment(seg);
    extra_checks();
    errors += sb.errors + mon.errors;
    $display({"%s: %0d frames compared, %0d latencies checked, %0d records (%0d over the",
              " maximum), %0d items sent"}, name, sb.checked, sb.lat_checked, sb.rec_checked, sb.rec_long, drv.frames.size());
    if (errors != 0 || sb.checked == 0) begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
    $finish;
  endtask
endclass
