// Rate select through the C driver (integration guide, bring-up steps 2 and 3; driver
// header, vg_mac_set_rate): vg_mac_init, then vg_mac_set_rate for the rate the clocks run
// at, through the driver's accessors onto the APB agent (as vg_test_drv). After each call
// the test reads the rate-dependent values and compares them with the register map's for
// that rate: RATE_CTRL.RATE, BER_TIMER.BLOCKS (125 us: 19531 blocks at 10G, 48828 at
// 25G), MM_MS_CYCLES.CYCLES (156250, 390625), TAS_CTRL.LINE_25G, PTP_INCR_NS.NS and
// PTP_INCR_FRAC (6.4 ns, 2.56 ns). A gateway takes both rates (the call returns 0 and the
// values follow); the sensor-port runs at 10G (vg_mac_set_rate(0) returns 0, RATE_CTRL
// reads 0) and refuses 25G (VG_MAC_EINVAL, nothing changes). Last, at the rate of the
// clocks, the PTP clock with PTP_CTRL.EN must advance by the nominal period per core cycle
// over a random interval (two PTP_TIME_NS reads, bounded by the core cycles of the reads).
// Runs as top_gw10_drv_rate, top_gw25_drv_rate (+rate25g) and top_sp10_drv_rate.
class vg_drv_rate_item;
  rand int unsigned meas_cycles;  // core cycles between the two PTP time reads
  rand bit extra_round;  // the rate of the clocks set a second time after the other rate
  constraint c_meas {meas_cycles inside {[4000 : 20000]};}
endclass

class vg_test_drv_rate extends vg_test_drv;
  localparam int EINVAL = -1;  // VG_MAC_EINVAL of the driver header

  function new(string n);
    super.new(n);
  endfunction

  // The register map's values for rate r (1: 25G).
  task check_rate(int r, string what);
    expect_bits(R_RATE_CTRL, 32'h1, 32'(r), {what, ": RATE_CTRL.RATE"});
    expect_bits(R_BER_TIMER, 32'hF_FFFF, r ? 32'd48828 : 32'd19531, {what, ": BER_TIMER.BLOCKS"});
    expect_bits(R_MM_MS_CYCLES, 32'hF_FFFF, r ? 32'd390625 : 32'd156250,
                {what, ": MM_MS_CYCLES.CYCLES"});
    expect_bits(R_TAS_CTRL, 32'h1 << F_TAS_CTRL_LINE_25G, 32'(r) << F_TAS_CTRL_LINE_25G,
                {what, ": TAS_CTRL.LINE_25G"});
    expect_bits(R_PTP_INCR_NS, 32'hFF, r ? 32'd2 : 32'd6, {what, ": PTP_INCR_NS.NS"});
    expect_bits(R_PTP_INCR_FRAC, '1, r ? 32'h8F5C_28F6 : 32'h6666_6666,
                {what, ": PTP_INCR_FRAC"});
  endtask

  task set_rate(int r, int exp_rc, int exp_rate);
    int rc;
    step(14, r, rc);
    if (rc != exp_rc)
      error($sformatf("vg_mac_set_rate(%0d) returned %0d, expected %0d", r, rc, exp_rc));
    check_rate(exp_rate, $sformatf("after vg_mac_set_rate(%0d)", r));
  endtask

  // PTP time (ns, within the second) with the core cycles at the start and end of the read.
  task ptp_read(output longint ns, output longint k0, output longint k1);
    bit [31:0] v;
    k0 = ctl.core_cycles;
    env.rd(R_PTP_TIME_NS, v);
    k1 = ctl.core_cycles;
    ns = longint'(v[29:0]);
  endtask

  virtual task body();
    int rc;
    int top = (cfg_rate_25g != 0) ? 1 : 0;  // the configuration's top rate
    int clk = ctl.rate_25g ? 1 : 0;  // the rate the clocks run at
    int other = 1 - clk;
    real period = clk ? 2.56 : 6.4;
    longint t0, t1, a0, a1, b0, b1;
    real lo, hi;
    vg_drv_rate_item it = new();
    if (!it.randomize()) error("vg_drv_rate_item randomize failed");
    default_cfg();
    reset_dut();
    wait_core(50);
    step(0, 1518, rc);
    expect_rc(0, rc, 0);
    // the rate of the clocks, then the other one (refused on a 10G-only configuration),
    // then the rate of the clocks again
    set_rate(clk, 0, clk);
    if (top) set_rate(other, 0, other);
    else set_rate(1, EINVAL, 0);
    set_rate(clk, 0, clk);
    if (it.extra_round && top) begin
      set_rate(other, 0, other);
      set_rate(clk, 0, clk);
    end
    // the PTP clock at its nominal increment for the rate of the clocks
    env.wr(R_PTP_TIME_NS, 32'd0);
    env.wr(R_PTP_TIME_SEC_LO, 32'd0);
    env.wr(R_PTP_TIME_SEC_HI, 32'd0);
    env.wr(R_PTP_CMD, 32'h1 << F_PTP_CMD_SET);
    env.wr(R_PTP_CTRL, 32'h1 << F_PTP_CTRL_EN);
    wait_core(100);
    ptp_read(t0, a0, a1);
    wait_core(int'(it.meas_cycles));
    ptp_read(t1, b0, b1);
    // the sample of each read lies inside its access; 2 ns for the whole-ns truncation
    lo = real'(b0 - a1) * period - 2.0;
    hi = real'(b1 - a0) * period + 2.0;
    $display("[%0t] %s: PTP clock advanced %0d ns in %0d..%0d core cycles (%0.1f..%0.1f ns expected at %s)",
             $realtime, name, t1 - t0, b0 - a1, b1 - a0, lo, hi, clk ? "25G" : "10G");
    if (real'(t1 - t0) < lo || real'(t1 - t0) > hi)
      error($sformatf("PTP clock advanced %0d ns over %0d..%0d core cycles of %0.2f ns (%0.1f..%0.1f ns)",
                      t1 - t0, b0 - a1, b1 - a0, period, lo, hi));
  endtask
endclass
