`timescale 1ns / 1ps
// tb_stat: unit test top of vg_stat_top (core clock 2.56 ns, the 25G rate) with its bound
// checkers. Runs the test named by +TEST=<name>; a watchdog ends a hung test as a failure.
module tb_stat;
  import stat_pkg::*;

  stat_if vif ();

  initial begin
    vif.clk = 1'b0;
    forever #(1.28ns) vif.clk = ~vif.clk;
  end
  // Reset starts high and falls after time zero, so that every flop sees a reset edge.
  initial begin
    vif.rst_n = 1'b1;
    #(0.5ns) vif.rst_n = 1'b0;
  end
  initial vif.cyc = 0;
  always @(posedge vif.clk) vif.cyc <= vif.cyc + 1;

  vg_stat_top dut (
      .clk_core_i        (vif.clk),
      .rst_core_ni       (vif.rst_n),
      .rst_pcs_cnt_ni    (vif.rst_n),
      .cfg_len_chk_drop_i(vif.cfg_len_chk_drop),
      .cfg_cor_i         (vif.cfg_cor),
      .cmd_snapshot_i    (vif.cmd_snapshot),
      .cmd_clear_i       (vif.cmd_clear),
      .stat_req_i        (vif.stat_req),
      .stat_idx_i        (vif.stat_idx),
      .stat_snap_i       (vif.stat_snap),
      .stat_ack_o        (vif.stat_ack),
      .stat_rdata_o      (vif.stat_rdata),
      .sts_snap_busy_o   (vif.snap_busy),
      .sts_clear_busy_o  (vif.clear_busy),
      .evt_snap_o        (vif.evt_snap),
      .sts_idle_o        (vif.idle),
      .stat_tx_valid_i   (vif.tx_valid),
      .stat_tx_len_i     (vif.tx_len),
      .stat_tx_cls_i     (vif.tx_cls),
      .stat_tx_flags_i   (vif.tx_flags),
      .stat_rx_valid_i   (vif.rx_valid),
      .stat_rx_len_i     (vif.rx_len),
      .stat_rx_flags_i   (vif.rx_flags),
      .stat_rxq_valid_i  (vif.rxq_valid),
      .stat_rxq_cls_i    (vif.rxq_cls),
      .stat_rxq_len_i    (vif.rxq_len),
      .stat_rxq_reason_i (vif.rxq_reason),
      .stat_txq_valid_i  (vif.txq_valid),
      .stat_txq_cls_i    (vif.txq_cls),
      .stat_txq_reason_i (vif.txq_reason),
      .stat_ovr_valid_i  (vif.ovr_valid),
      .stat_ovr_class_i  (vif.ovr_cls),
      .stat_pevt_i       (vif.pevt),
      .evt_mm_assy_err_i ({1'b0, vif.evt[0]}),
      .evt_mm_smd_err_i  ({1'b0, vif.evt[1]}),
      .evt_mm_assy_ok_i  (vif.evt[2]),
      .evt_mm_frag_rx_i  (vif.evt[3]),
      .evt_mm_frag_tx_i  (vif.evt[4]),
      .evt_mm_hold_i     (vif.evt[5]),
      .evt_idle_ins_i    ({1'b0, vif.evt[6]}),
      .evt_idle_del_i    ({1'b0, vif.evt[7]}),
      .pcs_err_blocks_i  (vif.pcs_cnt[0]),
      .pcs_bad_sh_i      (vif.pcs_cnt[1]),
      .pcs_lock_loss_i   (vif.pcs_cnt[2]),
      .pcs_hi_ber_i      (vif.pcs_cnt[3])
  );

  initial begin
    string         name;
    stat_test_base t;
    if (!$value$plusargs("TEST=%s", name)) name = "stat_rate";
    case (name)
      "stat_rate": begin
        stat_test_rate r;
        r = new(vif, 40000);
        t = r;
      end
      "stat_clear": begin
        stat_test_clear c;
        c = new(vif);
        t = c;
      end
      "stat_snap_read": begin
        stat_test_snap_read s;
        s = new(vif);
        t = s;
      end
      "stat_port_evt": begin
        stat_test_port_evt p;
        p = new(vif);
        t = p;
      end
      default: begin
        $display("FAIL %s: unknown test", name);
        $fatal(1);
      end
    endcase
    t.run();
    if (t.errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, t.errors);
    $finish;
  end

  initial begin
    #(5ms);
    $display("FAIL tb_stat: watchdog");
    $fatal(1);
  end
endmodule
