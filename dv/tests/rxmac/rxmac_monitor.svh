// rxmac_monitor: collects the RX MAC output stream into frames at the falling edge and
// checks the stream rules of the specification: sof opens a frame, beats of a frame on
// consecutive cycles (but the last beat of a frame cut at the maximum, which waits for
// the frame's end on the line), bytes 1..8 and below 8 only on eof, nothing valid in
// reset; and the RX frame records to the statistics unit.
class rxmac_monitor;
  virtual rxmac_if vif;
  rxmac_rx_frame frames[$];
  rxmac_rec recs[$];
  rxmac_rx_frame cur;
  int seg;
  int errors;

  function new(virtual rxmac_if vif);
    this.vif = vif;
  endfunction

  function void error(string s);
    errors++;
    if (errors < 20) $display("ERROR rxmac_monitor cyc %0d: %s", vif.cyc, s);
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        cur = null;
        if (vif.rx_valid === 1'b1) error("rx_valid_o high in reset");
        continue;
      end
      if (vif.stat_rx_valid === 1'b1) begin
        rxmac_rec r = new();
        r.len   = vif.stat_rx_len;
        r.flags = vif.stat_rx_flags;
        r.seg   = seg;
        recs.push_back(r);
      end
      if (vif.rx_valid === 1'bx) error("rx_valid_o unknown");
      if (vif.rx_valid !== 1'b1) begin
        // a frame cut at the maximum: its last beat (the maximum's last octet, 4 more
        // with a tag) waits
        if (cur != null && cur.data.size() + 12 < vif.max_len) error("gap inside an output frame");
        continue;
      end
      if (vif.rx_sof) begin
        if (cur != null) error("sof inside an open output frame");
        cur         = new();
        cur.sof_cyc = vif.cyc;
        cur.seg     = seg;
      end
      if (cur == null) begin
        error("beat without sof");
        continue;
      end
      if (vif.rx_bytes < 1 || vif.rx_bytes > 8) error($sformatf("rx_bytes_o = %0d", vif.rx_bytes));
      if (vif.rx_bytes != 8 && !vif.rx_eof) error("partial beat without eof");
      for (int i = 0; i < vif.rx_bytes && i < 8; i++) cur.data.push_back(vif.rx_data[8*i+:8]);
      if (vif.rx_eof) begin
        cur.len  = vif.rx_len;
        cur.stat = vif.rx_stat;
        cur.eof_cyc    = vif.cyc;
        cur.drop       = vif.rx_drop;
        cur.stat_ctrl  = vif.stat_ctrl;
        cur.stat_pause = vif.stat_pause;
        cur.stat_unsup = vif.stat_unsup;
        frames.push_back(cur);
        cur = null;
      end
    end
  endtask
endclass
