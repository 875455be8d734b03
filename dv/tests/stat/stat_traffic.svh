// stat_traffic: drives the records and events of vg_stat_top at the highest rate the
// architecture allows: a TX, an RX and an RX queue record every GAP cycles (8, or 8..11
// when jitter is on), a TX queue discard in up to every other cycle, merge and rate
// adapter events and PCS count steps at random; with port_evt also maximum-SDU discards
// (reason 5), the selector's overruns and the port event pulses; every input goes to the
// model in the cycle it is driven.
class stat_traffic;
  virtual stat_if vif;
  stat_model      model;
  bit             running;
  bit             jitter;
  bit             port_evt;  // also overruns, port events and reason 5 discards
  int unsigned    n_tx;
  int unsigned    n_rx;
  int unsigned    n_rxq;
  int unsigned    n_txq;
  int unsigned    n_evt;
  int unsigned    n_pevt;

  function new(virtual stat_if v, stat_model m);
    vif      = v;
    model    = m;
    running  = 1'b0;
    jitter   = 1'b1;
    port_evt = 1'b0;
  endfunction

  function void idle_inputs();
    vif.tx_valid  = 1'b0;
    vif.rx_valid  = 1'b0;
    vif.rxq_valid = 1'b0;
    vif.txq_valid = 1'b0;
    vif.evt       = '0;
    vif.ovr_valid = 1'b0;
    vif.pevt      = '0;
  endfunction

  function int unsigned gap();
    return jitter ? 8 + ($urandom % 4 == 0 ? $urandom % 4 : 0) : 8;
  endfunction

  // Runs until stop() is called; each source on its own cycle count.
  task run();
    int unsigned t_tx = 0;
    int unsigned t_rx = 3;
    int unsigned t_rxq = 5;
    stat_rec     r_tx = new(stat_rec::SRC_TX);
    stat_rec     r_rx = new(stat_rec::SRC_RX);
    stat_rec     r_q = new(stat_rec::SRC_RXQ);
    running = 1'b1;
    while (running) begin
      @(negedge vif.clk);
      idle_inputs();
      if (!running) break;
      if (t_tx == 0) begin
        r_tx.pick();
        vif.tx_valid = 1'b1;
        vif.tx_len   = r_tx.len;
        vif.tx_cls   = r_tx.cls;
        vif.tx_flags = r_tx.flags[6:0];
        model.tx_rec(r_tx.len, r_tx.cls, r_tx.flags[6:0], vif.cyc);
        n_tx++;
        t_tx = gap();
      end
      if (t_rx == 0) begin
        r_rx.pick();
        vif.rx_valid = 1'b1;
        vif.rx_len   = r_rx.len;
        vif.rx_flags = r_rx.flags;
        model.rx_rec(r_rx.len, r_rx.flags, vif.cyc);
        n_rx++;
        t_rx = gap();
      end
      if (t_rxq == 0) begin
        r_q.pick();
        vif.rxq_valid  = 1'b1;
        vif.rxq_cls    = r_q.cls;
        vif.rxq_len    = r_q.len;
        vif.rxq_reason = (r_q.reason == 0 || $urandom % 3 != 0) ? 2'd0 : r_q.reason;
        model.rxq_rec(vif.rxq_cls, vif.rxq_len, vif.rxq_reason, vif.cyc);
        n_rxq++;
        t_rxq = gap();
      end
      if ($urandom % 2 == 0) begin
        vif.txq_valid  = 1'b1;
        vif.txq_cls    = 3'($urandom);
        vif.txq_reason = 3'($urandom % (port_evt ? 6 : 5));
        model.txq_rec(vif.txq_reason, vif.txq_cls, vif.cyc);
        n_txq++;
      end
      for (int e = 0; e < 8; e++) begin
        if ($urandom % 16 == 0) begin
          vif.evt[e] = 1'b1;
          model.event_pulse(e, vif.cyc);
          n_evt++;
        end
      end
      for (int l = 0; l < 4; l++) begin
        if ($urandom % 32 == 0) begin
          int unsigned step = 1 + $urandom % 3;
          vif.pcs_cnt[l] = vif.pcs_cnt[l] + step;
          model.pcs_inc(l, step, vif.cyc);
        end
      end
      if (port_evt) begin
        if ($urandom % 4 == 0) begin
          vif.ovr_valid = 1'b1;
          vif.ovr_cls   = 3'($urandom);
          model.overrun(vif.ovr_cls, vif.cyc);
        end
        for (int b = 0; b < 3; b++) begin
          if ($urandom % 8 == 0) begin
            vif.pevt[b] = 1'b1;
            model.port_event(b, vif.cyc);
            n_pevt++;
          end
        end
      end
      t_tx--;
      t_rx--;
      t_rxq--;
    end
    idle_inputs();
  endtask

  function void stop();
    running = 1'b0;
  endfunction
endclass
