// Quiesce with traffic in both directions (SerDes loopback: what the block sends it
// receives). First a request with PWR_CTRL.QUIESCE_EN = 0: denied, DENY_REASON 1. Then
// with QUIESCE_EN and QSC_DRAIN = 0, while the host sends back-to-back frames of up to
// MAX_FRAME_LEN at line rate, rounds of: a request at a random cycle (mostly in the middle
// of a host frame and of a frame on the line); the accept must come within one maximum
// frame time plus 100 core cycles of the request (the specification's target; the worst
// is printed); while quiesced PWR_STATUS shows QUIESCED and every unit gated, no host beat
// is taken and no frame starts on the line; the request falls and traffic resumes. No
// frame may be lost, damaged or reordered in either direction (the frames kept in the TX
// buffer leave after the release), every statistics counter matches, and the handshake
// contract holds throughout. Received frames kept in the RX buffer under the hold reach
// the host after the release, in order. Then drain_rounds rounds with QSC_DRAIN = 1
// (PWR_QSC_LIMIT raised to cover a full TX buffer): every queued frame is sent and every
// received frame delivered before the accept (no target: the drain time depends on the
// buffers' contents); the same checks. Worst and mean request-to-accept times are printed
// for both settings. Runs as top_gw10_pwr_quiesce_traffic,
// top_gw25_pwr_quiesce_traffic (+rate25g) and top_sp10_pwr_quiesce_traffic.
class vg_test_pwr_quiesce_traffic extends vg_test_pwr_base;
  int rounds = 6;
  int drain_rounds = 2;

  function new(string n);
    super.new(n);
  endfunction

  longint drain_worst = 0;
  longint drain_sum = 0;
  int unsigned drain_n = 0;
  int unsigned accept_n = 0;
  int unsigned rx_kept = 0;  // QSC_DRAIN 0 accepts with received frames kept

  virtual task body();
    int res, reason;
    longint cyc;
    bit     sent_all = 0;
    pwr_start(0);
    // disabled: denied
    quiesce(res, cyc);
    deny_reason(reason);
    if (res != 2 || reason != SPEC_PWR_DENY_DISABLED)
      error(
          $sformatf(
          "request with QUIESCE_EN = 0: answer %0d, DENY_REASON %0d (expected deny, 1)", res, reason
          ));
    release_quiesce();
    pwr_ctrl(0, 1, 0);
    env.src.gap_pct = 0;
    env.sink.bp_pct = 0;
    lens_dist       = 2;
    fork
      begin
        send_random(rounds * 60);
        sent_all = 1;
      end
    join_none
    for (int r = 0; r < rounds + drain_rounds; r++) begin
      int unsigned taken;
      int          line0;
      bit          drain = (r >= rounds);
      if (r == rounds) begin
        pwr_ctrl(0, 1, 1);
        env.wr(SPEC_PWR_QSC_LIMIT, 200000);
      end
      wait_core(1500 + $urandom_range(1500));
      quiesce(res, cyc);
      if (res == 1) begin
        if (drain) begin
          if (cyc > drain_worst) drain_worst = cyc;
          drain_sum += cyc;
          drain_n++;
        end else begin
          if (cyc > accept_worst) accept_worst = cyc;
          accept_sum += cyc;
          accept_n++;
        end
        $display("[%0t] round %0d: accepted %0d core cycles after the request (QSC_DRAIN %0d%s)",
                 $realtime, r, cyc, drain, drain ? "" : $sformatf(", target %0d", max_accept_cycles
                                                                     ));
        if (!drain && cyc > max_accept_cycles)
          error($sformatf(
                "round %0d: accept %0d core cycles after the request, target %0d",
                r,
                cyc,
                max_accept_cycles
                ));
        // received frames kept in the RX buffer through the quiesce (QSC_DRAIN 0)
        if (!drain && int'(probe.rxb_free) != cfg_rx_buf_bytes / cfg_cell_bytes) rx_kept++;
        if (drain && int'(probe.rxb_free) != cfg_rx_buf_bytes / cfg_cell_bytes)
          error($sformatf("round %0d: QSC_DRAIN 1 accepted with received frames in the buffer", r));
        taken = env.src.sent;
        line0 = env.line_log.size();
        check_quiesced($sformatf("round %0d", r));
        wait_core(2000);
        if (env.src.sent != taken)
          error($sformatf("round %0d: host frames taken while quiesced", r));
        if (env.line_log.size() != line0) begin
          longint s = env.line_log[line0].s_cycle;
          error($sformatf("round %0d: a frame started on the line at cycle %0d while quiesced", r, s
                ));
        end
      end else if (res == 2) begin
        deny_reason(reason);
        error($sformatf("round %0d: denied (DENY_REASON %0d) with traffic at line rate", r, reason
              ));
      end
      release_quiesce();
    end
    while (!sent_all) wait_core(64);
    if (accept_n > 0)
      $display(
          "[%0t] quiesce with QSC_DRAIN 0: %0d accepted, worst %0d, mean %0.1f core cycles%s",
          $realtime,
          accept_n,
          accept_worst,
          real'(accept_sum) / accept_n,
          $sformatf(
              " (target %0d); received frames kept in %0d", max_accept_cycles, rx_kept
          )
      );
    if (drain_n > 0)
      $display(
          "[%0t] quiesce with QSC_DRAIN 1: %0d accepted, worst %0d, mean %0.1f core cycles",
          $realtime,
          drain_n,
          drain_worst,
          real'(drain_sum) / drain_n
      );
    pwr_finish();
  endtask
endclass
