// Base of the power tests: the quiesce handshake of the architecture (section "Power and
// control": pwr_quiesce_req_i, pwr_quiesce_accept_o, pwr_quiesce_deny_o, pwr_wake_o in the
// host domain) and PWR_* registers. A monitor on the host clock checks the handshake
// contract throughout: accept and deny never together, neither without the request, and
// once raised each holds until the request falls. quiesce() raises the request and waits
// for the answer; release() drops it and waits for both answers to fall. The target of the
// specification, an accept within one maximum frame time plus 100 core cycles of the
// request (QSC_DRAIN = 0, a host that ends its frame at line rate), is max_accept_cycles.
class vg_test_pwr_base extends vg_test_fc_base;
  longint max_accept_cycles;
  longint accept_worst = 0;
  longint accept_sum = 0;  // over the accepts that count toward the target
  int unsigned accepts = 0, denies = 0;
  int unsigned hs_errors = 0;
  bit hs_accept_seen = 0, hs_deny_seen = 0;

  function new(string n);
    super.new(n);
  endfunction

  // (MAX_FRAME_LEN + 8 octets of preamble + 12 of gap) / 8 octets per core cycle + 100.
  function void set_target();
    max_accept_cycles = (env.cfg.max_frame_len + 20 + 7) / 8 + 100;
  endfunction

  // Answers may follow the request by the two crossings: 32 host cycles of slack after
  // the request falls before an answer counts as one without a request.
  task hs_monitor();
    fork
      begin
        int req_low = 0;
        forever begin
          @(posedge ctl.clk_host);
          if (!ctl.por_done || !ctl.rst_host_n) begin
            hs_accept_seen = 0;
            hs_deny_seen   = 0;
            continue;
          end
          if (ctl.quiesce_accept === 1'b1 && ctl.quiesce_deny === 1'b1)
            hs_error("accept and deny together");
          if (ctl.quiesce_req) begin
            req_low = 0;
            if (hs_accept_seen && ctl.quiesce_accept !== 1'b1)
              hs_error("accept fell before the request");
            if (hs_deny_seen && ctl.quiesce_deny !== 1'b1) hs_error("deny fell before the request");
            hs_accept_seen = hs_accept_seen || ctl.quiesce_accept === 1'b1;
            hs_deny_seen   = hs_deny_seen || ctl.quiesce_deny === 1'b1;
          end else begin
            req_low++;
            hs_accept_seen = 0;
            hs_deny_seen   = 0;
            if (req_low > 32 && (ctl.quiesce_accept !== 1'b0 || ctl.quiesce_deny !== 1'b0))
              hs_error("accept or deny without a request");
          end
        end
      end
    join_none
  endtask

  function void hs_error(string s);
    if (hs_errors < 10) error({"quiesce handshake: ", s});
    hs_errors++;
  endfunction

  // Raise the request and wait for accept (result 1) or deny (2), or time out (0).
  task quiesce(output int result, output longint cycles, input int timeout = 200000);
    longint t0;
    @(posedge ctl.clk_host);
    #1;
    ctl.quiesce_req = 1;
    t0              = ctl.core_cycles;
    result          = 0;
    while (ctl.core_cycles - t0 < timeout) begin
      @(posedge ctl.clk_host);
      if (ctl.quiesce_accept === 1'b1) begin
        result = 1;
        break;
      end
      if (ctl.quiesce_deny === 1'b1) begin
        result = 2;
        break;
      end
    end
    cycles = ctl.core_cycles - t0;
    if (result == 1) begin
      accepts++;
      env.cov.fsp_seen(EV_FSP_QSC_ACCEPT);
    end
    if (result == 2) denies++;
    if (result == 0) error($sformatf("no quiesce accept or deny after %0d core cycles", timeout));
  endtask

  task release_quiesce();
    longint t0;
    @(posedge ctl.clk_host);
    #1;
    ctl.quiesce_req = 0;
    t0              = ctl.core_cycles;
    while ((ctl.quiesce_accept !== 1'b0 || ctl.quiesce_deny !== 1'b0) &&
           ctl.core_cycles - t0 < 2000)
      @(posedge ctl.clk_host);
    if (ctl.quiesce_accept !== 1'b0 || ctl.quiesce_deny !== 1'b0)
      error("accept or deny still high 2000 core cycles after the request fell");
  endtask

  task read_pwr(output bit [31:0] st);
    env.rd(SPEC_PWR_STATUS, st);
  endtask

  task deny_reason(output int r);
    bit [31:0] st;
    read_pwr(st);
    r = int'(st[SPEC_PWR_STATUS_DENY+:2]);
    if (ctl.quiesce_deny === 1'b1 && r >= 1) env.cov.fsp_seen(EV_FSP_DENY_DISABLED + r - 1);
  endtask

  // PWR_CTRL from the test's settings.
  task pwr_ctrl(bit gate_en, bit quiesce_en, bit drain);
    bit [31:0] w = 0;
    w[SPEC_PWR_CTRL_GATE_EN]    = gate_en;
    w[SPEC_PWR_CTRL_QUIESCE_EN] = quiesce_en;
    w[SPEC_PWR_CTRL_QSC_DRAIN]  = drain;
    env.wr(SPEC_PWR_CTRL, w);
  endtask

  // While quiesced: every unit gated (the clock-gate enables pwr_cg_en of the architecture,
  // through the probes, before any register access, since an access is a wake source),
  // then PWR_STATUS.QUIESCED.
  task check_quiesced(string what);
    bit [31:0] st;
    wait_core(2);
    if (probe.pwr_cg_en !== 7'h00)
      error($sformatf(
            "%s: quiesce accepted with clock-gate enables %b (every unit gated expected)",
            what,
            probe.pwr_cg_en
            ));
    else env.cov.fsp_seen(EV_FSP_ALL_GATED);
    read_pwr(st);
    if (!st[SPEC_PWR_STATUS_QUIESCED])
      error($sformatf("%s: PWR_STATUS %08h while quiesced, QUIESCED not set", what, st));
  endtask

  task pwr_start(bit far);
    set_target();
    hs_monitor();
    if (far) fc_start();
    else begin
      env.log_line = 1;
      start_loopback();
    end
  endtask

  task pwr_finish();
    $display("[%0t] quiesce: %0d accepted (worst %0d core cycles, target %0d), %0d denied",
             $realtime, accepts, accept_worst, max_accept_cycles, denies);
    stop_busy();
    drain();
    check_stats();
  endtask
endclass
