// Completions of cut-through frames that end in error on the line (the architecture,
// "Completions with an error status", codes 2 and 5): requesting frames of an express class
// sent cut-through in SerDes loopback, one at a time; some stall on the host bus long
// enough that the line runs dry (underrun), some carry a TKEEP hole after they opened (a
// host error), the others pass intact, and some ask for no timestamp. Each requesting frame
// must give exactly one completion, in the order of the frames' ends: VG_TS_ERR_LINE
// (status [101:99] = 2) for a frame that ended with /E/, code 0 for an intact one, both
// with the time at which the first octet after the SFD left the PMA (the clock model from
// the line monitor's /S/ block, lane and the PMA clock; PTP_EGRESS_LAT 0), within 1 ns plus
// 1/64 of the increment, the bound of the unit page while the link runs. Random TREADY
// back-pressure on the completion stream, and a stretch without TREADY.
// Runs as top_gw10_ptp_errcpl_ct, top_gw25_ptp_errcpl_ct (+rate25g), top_sp10_ptp_errcpl_ct.
class vg_test_ptp_errcpl_ct extends vg_test_ptp_base;
  localparam int CT_START_WORDS = 2;
  int n_frames = 24;
  vg_ct_src ctsrc;
  int exp_id[$];  // requesting frames in the order of their ends
  int exp_code[$];
  int exp_line[$];  // index of each one's start in the PTP agent's line list
  int n_under = 0, n_hole = 0, n_good = 0;
  real err_worst = 0;

  function new(string n);
    super.new(n);
  endfunction

  // Cut-through on the class, start after CT_START_WORDS words, every cell its quota.
  task cfg_cut_through(int cls);
    int cells = cfg_tx_buf_bytes / cfg_cell_bytes;
    env.wr(R_TXQ_CT_EN, 32'(1 << cls));
    env.wr(R_TXQ_CT_START, 32'(CT_START_WORDS));
    env.wr(R_TXQ_ADMIT_DROP, 32'h0);
    for (int c = 0; c < num_classes; c++) begin
      env.wr(R_TXQ_QUOTA + 16'(4 * c), 32'(cells));
      env.wr(R_TXQ_RESERVE + 16'(4 * c), 32'h0);
    end
    wait_core(8);
  endtask

  // One frame alone on the line. kind 0: intact, 1: host stall past the line's need
  // (underrun), 2: a TKEEP hole after the frame opened. An errored frame turns the line
  // checks off while it is on the line; an intact one goes to the line scoreboard.
  task one(int k, int kind, bit req, int cls);
    vg_ct_item it = new();
    vg_frame   f;
    int        n0 = ptp.line_frame.size();
    longint    t0;
    it.classes    = '{cls};
    it.host_bytes = host_bytes;
    it.len_min    = 600;
    it.len_max    = max_len;
    it.stall_pct  = (kind == 1) ? 100 : 0;
    // longer than the line time of any frame up to 1514 octets at 10G
    it.stall_min  = 600;
    it.stall_max  = 1000;
    it.gap_max    = 4;
    if (!it.randomize()) error("randomize failed");
    f       = make_frame(it.len, 0, it.cls, -1);
    f.tsreq = req;
    f.tsid  = 8'(k);
    if (kind != 0) begin
      env.mon.enable_checks  = 0;
      env.tx_sb.tolerate_bad = 1;
    end
    if (kind == 2) begin
      // a hole in the second half of the frame, long after it opened
      f.keep_hole_beat = (it.len / host_bytes) / 2 + 1;
      void'(env.src.mb.try_put(f));
    end else begin
      vg_frame e = env.model.tx_expect(f, kind == 0);
      if (kind == 0 && e != null) env.tx_sb.add(e);
      if (kind == 1 && it.stall_beat < 0) error("the underrun frame got no stall");
      void'(ctsrc.fmb.try_put(f));
      void'(ctsrc.imb.try_put(it));
    end
    t0 = ctl.core_cycles;
    while (!(ctsrc.items_idle() && env.src.is_idle()) && ctl.core_cycles - t0 < 200000)
      wait_core(16);
    while (ptp.line_frame.size() == n0 && ctl.core_cycles - t0 < 200000) wait_core(16);
    wait_core(300);
    if (kind != 0) begin
      env.mon.enable_checks  = 1;
      env.tx_sb.tolerate_bad = 0;
    end
    if (ptp.line_frame.size() != n0 + 1) begin
      error($sformatf("frame %0d: %0d frames on the line", k, ptp.line_frame.size() - n0));
      return;
    end
    if ((kind != 0) != (ptp.line_frame[n0].line_err || !ptp.line_frame[n0].line_fcs_ok))
      error($sformatf("frame %0d (kind %0d): /E/ %0d, FCS good %0d on the line", k, kind,
                      ptp.line_frame[n0].line_err, ptp.line_frame[n0].line_fcs_ok));
    case (kind)
      0: n_good++;
      1: n_under++;
      default: n_hole++;
    endcase
    if (!req) return;
    exp_id.push_back(k);
    exp_code.push_back((kind != 0) ? 2 : 0);
    exp_line.push_back(n0);
    if (kind != 0) ts_err_end.push_back({3'd2, 8'(k)});
  endtask

  // The completion's time against the clock model's time of the first octet after the SFD
  // at the PMA, in ns (model minus completion).
  function real time_error(int li, bit [127:0] c);
    longint          b;
    longint          kk;
    real             ph;
    realtime         tp;
    bit      [127:0] t_model;
    b       = ptp.line_pos[li] + ((ptp.line_lane[li] == 0) ? 68 : 100);
    tp      = ptp.pma_time_of_bit(b, ptp.line_pos[li], ptp.line_sample_t[li]);
    kk      = ptp.cycle_of(tp, ph);
    t_model = cands[0].at_phase(kk, ph);
    return vg_ptp_model::diff_ns(t_model, vg_ptp_model::fx(c[79:32], c[29:0]));
  endfunction

  task check_completions();
    longint t0 = ptp.now();
    real    bound = 1.0 + nominal_ns / 64.0;
    while (ptp.cpl_data.size() < exp_id.size() && ptp.now() - t0 < 40000) ptp.wait_cycles(32);
    if (ptp.cpl_data.size() != exp_id.size())
      error($sformatf("%0d completions for %0d requesting frames", ptp.cpl_data.size(),
                      exp_id.size()));
    foreach (ptp.cpl_data[i]) begin
      bit [127:0] c = ptp.cpl_data[i];
      real        d;
      if (i >= exp_id.size()) break;
      if (c[87:80] != 8'(exp_id[i]) || c[101:99] != 3'(exp_code[i])) begin
        error($sformatf("completion %0d: ID %0d code %0d, expected ID %0d code %0d (end order)",
                        i, c[87:80], c[101:99], exp_id[i], exp_code[i]));
        continue;
      end
      if (c[98:96] != 0 || c[127:102] != 0 || c[95:91] != 0 || c[31:30] != 0)
        error($sformatf("completion ID %0d: status %b or reserved bits set", c[87:80], c[98:96]));
      d = time_error(exp_line[i], c);
      if ((d < 0 ? -d : d) > err_worst) err_worst = (d < 0 ? -d : d);
      if (d > bound || d < -bound)
        error($sformatf("completion ID %0d (code %0d): %.3f ns from the model's time at the PMA",
                        c[87:80], c[101:99], d));
    end
  endtask

  virtual task body();
    int cls = num_classes - 1;  // an express class (the preemptable map is empty)
    default_cfg();
    reset_dut();
    bring_up();
    ptp_start();
    set_time(700, 0);
    probe("set");
    env.wr(R_PTP_EGRESS_LAT, 0);
    cfg_cut_through(cls);
    ctsrc = new(env.tx_vif, host_bytes);
    fork
      ctsrc.run_items();
    join_none
    env.ts.bp_pct = 50;
    for (int k = 0; k < n_frames; k++) begin
      int kind = (k % 4 == 1) ? 1 : (k % 4 == 3) ? 2 : 0;
      // a stretch of the run without TREADY: the completions wait in the FIFO
      env.ts.bp_pct = (k >= 8 && k < 14) ? 100 : 50;
      one(k, kind, (k % 6) != 4, cls);
    end
    env.ts.bp_pct = 20;
    drain();
    check_completions();
    $display("[%0t] %s: %0d intact, %0d underrun, %0d host-error frames; %0d completions",
             $realtime, name, n_good, n_under, n_hole, ptp.cpl_data.size());
    $display("[%0t] FIGURE %s completion time error, codes 0 and 2: %.3f ns", $realtime, name,
             err_worst);
    if (n_under == 0 || n_hole == 0) error("no underrun or no host-error frame");
    ptp_finish();
  endtask
endclass
