// Maps a test name (+test=<name>, the make target test-<name>) to its test class and
// settings. The configuration (gateway or sensor-port) is the build's; the clock plan
// comes from the run's plusargs (+rate25g, +far).
class vg_test_factory;
  static function vg_test_base create(string name);
    case (name)
      "top_gw10_loopback", "top_gw25_loopback", "top_sp10_loopback": begin
        vg_test_loopback t = new(name);
        return t;
      end
      "top_gw10_pcs_loopback", "top_sp10_pcs_loopback": begin
        vg_test_pcs_loopback t = new(name);
        return t;
      end
      "top_gw10_scapy", "top_sp10_scapy": begin
        vg_test_scapy t = new(name);
        t.only_short = (name == "top_sp10_scapy");
        return t;
      end
      "top_gw10_random", "top_gw25_random", "top_sp10_random": begin
        vg_test_random t = new(name);
        return t;
      end
      "top_gw10_lock": begin
        vg_test_lock t = new(name);
        return t;
      end
      "top_gw10_ber": begin
        vg_test_ber t = new(name);
        return t;
      end
      "top_gw10_reset": begin
        vg_test_reset t = new(name);
        return t;
      end
      "top_gw10_ppm", "top_gw10_ppm_os": begin
        vg_test_ppm t = new(name);
        if (name == "top_gw10_ppm_os") t.os_pct = 3;
        return t;
      end
      "top_gw10_rx_os": begin
        vg_test_rx_os t = new(name);
        return t;
      end
      "top_gw25_throughput", "top_gw10_throughput", "top_sp10_throughput": begin
        vg_test_throughput t = new(name);
        return t;
      end
      "top_gw25_ct_throughput", "top_sp10_ct_throughput": begin
        vg_test_throughput t = new(name);
        t.ct_en = 8'hFF;
        if (name == "top_sp10_ct_throughput") t.max_frame = 1518;
        return t;
      end
      "top_gw10_ct_close", "top_sp10_ct_close": begin
        vg_test_ct_close t = new(name);
        return t;
      end
      "top_gw10_reserve", "top_sp10_reserve": begin
        vg_test_reserve t = new(name);
        return t;
      end
      "top_gw25_mixed_throughput": begin
        vg_test_mixed_throughput t = new(name);
        return t;
      end
      "top_gw25_cbs_tc", "top_gw10_cbs_tc_1522", "top_sp10_cbs_tc", "top_gw25_cbs_tc1_64": begin
        vg_test_cbs_tc t = new(name);
        if (name == "top_gw10_cbs_tc_1522") t.sh_len = 1522;
        if (name == "top_gw25_cbs_tc1_64") begin
          t.sh_len = 64;
          t.nsh    = 1;
        end
        return t;
      end
      "top_gw25_ct_sweep", "top_gw10_ct_sweep", "top_sp10_ct_sweep": begin
        vg_test_ct_sweep t = new(name);
        return t;
      end
      "top_gw10_tas_step", "top_gw25_tas_step", "top_sp10_tas_step": begin
        vg_test_tas_step t = new(name);
        return t;
      end
      "top_gw10_tas_chg_mult", "top_gw25_tas_chg_mult", "top_sp10_tas_chg_mult": begin
        vg_test_tas_chg_mult t = new(name);
        return t;
      end
      "top_gw10_taprio_stats", "top_gw25_taprio_stats", "top_sp10_taprio_stats": begin
        vg_test_taprio_stats t = new(name);
        return t;
      end
      "top_gw10_mm_link_flap", "top_gw25_mm_link_flap", "top_sp10_mm_link_flap": begin
        vg_test_mm_link_flap t = new(name);
        return t;
      end
      "top_gw10_tas_guard_pre", "top_gw25_tas_guard_pre", "top_sp10_tas_guard_pre": begin
        vg_test_tas_guard_pre t = new(name);
        return t;
      end
      "top_gw25_cbs", "top_sp10_cbs": begin
        vg_test_cbs t = new(name);
        return t;
      end
      "top_gw10_tas", "top_sp10_tas": begin
        vg_test_tas t = new(name);
        return t;
      end
      "top_gw10_tas_full", "top_gw25_tas_full": begin
        vg_test_tas_full t = new(name);
        return t;
      end
      "top_gw10_tas_hold", "top_gw25_tas_hold": begin
        vg_test_tas_hold t = new(name);
        return t;
      end
      "top_gw10_tas_window", "top_sp10_tas_window", "top_gw25_tas_window": begin
        vg_test_tas_window t = new(name);
        return t;
      end
      "top_gw25_idle_gate", "top_sp10_idle_gate": begin
        vg_test_idle_gate t = new(name);
        return t;
      end
      "top_gw25_quiesce_time": begin
        vg_test_quiesce_time t = new(name);
        return t;
      end
      "top_gw10_regs", "top_sp10_regs": begin
        vg_test_regs t = new(name);
        return t;
      end
      "top_gw10_regs_pstrb", "top_sp10_regs_pstrb": begin
        vg_test_regs_pstrb t = new(name);
        return t;
      end
      "top_gw10_ts_tight", "top_gw25_ts_tight", "top_sp10_ts_tight": begin
        vg_test_ts_tight t = new(name);
        return t;
      end
      "top_gw10_rx_rmon_len", "top_gw25_rx_rmon_len", "top_sp10_rx_rmon_len": begin
        vg_test_rx_rmon_len t = new(name);
        return t;
      end
      "top_gw10_fc_pmac", "top_gw25_fc_pmac", "top_sp10_fc_pmac": begin
        vg_test_fc_pmac t = new(name);
        return t;
      end
      "top_gw10_pcs_reset_stat", "top_gw25_pcs_reset_stat", "top_sp10_pcs_reset_stat": begin
        vg_test_pcs_reset_stat t = new(name);
        return t;
      end
      "top_gw10_mm_reasm_qsc", "top_gw25_mm_reasm_qsc", "top_sp10_mm_reasm_qsc": begin
        vg_test_mm_reasm_qsc t = new(name);
        return t;
      end
      "top_gw10_pwr_qsc_race", "top_gw25_pwr_qsc_race", "top_sp10_pwr_qsc_race": begin
        vg_test_pwr_qsc_race t = new(name);
        return t;
      end
      "top_gw10_irq_w1c", "top_gw25_irq_w1c", "top_sp10_irq_w1c": begin
        vg_test_irq_w1c t = new(name);
        return t;
      end
      "top_gw10_taildrop": begin
        vg_test_taildrop t = new(name);
        return t;
      end
      "top_gw10_pmap": begin
        vg_test_pmap t = new(name);
        return t;
      end
      "top_gw10_prio": begin
        vg_test_prio t = new(name);
        return t;
      end
      "top_gw10_mm_loopback", "top_gw25_mm_loopback", "top_sp10_mm_loopback": begin
        vg_test_mm_loopback t = new(name);
        return t;
      end
      "top_gw10_mm_verify_fail", "top_gw25_mm_verify_fail", "top_sp10_mm_verify_fail",
          "top_gw10_mm_verify_ok": begin
        vg_test_mm_verify t = new(name);
        t.responder = (name == "top_gw10_mm_verify_ok");
        return t;
      end
      "top_gw10_mm_rx_errors": begin
        vg_test_mm_rx_errors t = new(name);
        return t;
      end
      "top_gw10_mm_lock": begin
        vg_test_mm_lock t = new(name);
        return t;
      end
      "top_gw10_preempt_points", "top_gw25_preempt_points", "top_gw10_preempt_hold": begin
        vg_test_preempt t = new(name);
        t.mode_hold = (name == "top_gw10_preempt_hold");
        return t;
      end
      "top_gw25_express_start": begin
        vg_test_express_start t = new(name);
        return t;
      end
      "top_gw10_ptp_time", "top_gw25_ptp_time", "top_sp10_ptp_time": begin
        vg_test_ptp_time t = new(name);
        return t;
      end
      "top_gw10_ptp_trim", "top_gw25_ptp_trim", "top_sp10_ptp_trim": begin
        vg_test_ptp_trim t = new(name);
        return t;
      end
      "top_gw10_ptp_pps", "top_gw25_ptp_pps", "top_sp10_ptp_pps": begin
        vg_test_ptp_pps t = new(name);
        return t;
      end
      "top_gw10_ptp_capture", "top_gw25_ptp_capture", "top_sp10_ptp_capture": begin
        vg_test_ptp_capture t = new(name);
        return t;
      end
      "top_gw10_ptp_txts", "top_gw25_ptp_txts", "top_sp10_ptp_txts": begin
        vg_test_ptp_txts t = new(name);
        return t;
      end
      "top_gw10_ptp_errcpl", "top_sp10_ptp_errcpl": begin
        vg_test_ptp_errcpl t = new(name);
        return t;
      end
      "top_gw10_ptp_errcpl_q", "top_sp10_ptp_errcpl_q": begin
        vg_test_ptp_errcpl_q t = new(name);
        return t;
      end
      "top_gw10_ptp_onestep", "top_gw25_ptp_onestep", "top_sp10_ptp_onestep": begin
        vg_test_ptp_onestep t = new(name);
        return t;
      end
      "top_gw10_ts_sweep", "top_gw25_ts_sweep", "top_sp10_ts_sweep": begin
        vg_test_ts_sweep t = new(name);
        return t;
      end
      "top_gw10_ptp_clkoff", "top_gw25_ptp_clkoff": begin
        vg_test_ptp_clkoff t = new(name);
        return t;
      end
      "top_gw25_ct_latency", "top_gw10_ct_latency", "top_sp10_ct_latency": begin
        vg_test_ct_latency t = new(name);
        return t;
      end
      "top_gw25_ct_underrun", "top_gw10_ct_underrun", "top_sp10_ct_underrun": begin
        vg_test_ct_underrun t = new(name);
        return t;
      end
      "top_gw25_admit", "top_gw10_admit", "top_sp10_admit": begin
        vg_test_admit t = new(name);
        return t;
      end
      "top_gw10_reset_host", "top_gw10_reset_core", "top_gw10_reset_txpma",
          "top_gw10_reset_rxpma", "top_sp10_reset_txpma", "top_sp10_reset_rxpma": begin
        vg_test_domain_reset t = new(name);
        t.domain = name.substr(name.len() - 5, name.len() - 1);
        if (t.domain == "_host") t.domain = "host";
        if (t.domain == "_core") t.domain = "core";
        return t;
      end
      "top_gw10_drv", "top_sp10_drv": begin
        vg_test_drv t = new(name);
        return t;
      end
      "top_gw10_rx_clk_stop": begin
        vg_test_rx_clk_stop t = new(name);
        return t;
      end
      // flow control, statistics and power
      "top_gw10_fc_rx_pause", "top_gw25_fc_rx_pause": begin
        vg_test_fc_rx_pause t = new(name);
        return t;
      end
      "top_gw10_fc_rx_pfc", "top_gw25_fc_rx_pfc", "top_sp10_fc_rx_pfc": begin
        vg_test_fc_rx_pfc t = new(name);
        return t;
      end
      "top_gw10_fc_rx_ignore": begin
        vg_test_fc_rx_ignore t = new(name);
        return t;
      end
      "top_gw10_fc_tx_xoff", "top_gw25_fc_tx_xoff": begin
        vg_test_fc_tx_xoff t = new(name);
        t.pfc_mode = (name == "top_gw10_fc_tx_xoff");
        return t;
      end
      "top_gw25_stat_rate", "top_gw10_stat_rate", "top_sp10_stat_rate": begin
        vg_test_stat_rate t = new(name);
        return t;
      end
      "top_gw10_stat_snapshot", "top_gw25_stat_snapshot": begin
        vg_test_stat_snapshot t = new(name);
        return t;
      end
      "top_gw10_rx_errors", "top_gw25_rx_errors": begin
        vg_test_rx_errors t = new(name);
        return t;
      end
      "top_gw10_len_check": begin
        vg_test_len_check t = new(name);
        return t;
      end
      "top_gw10_pwr_quiesce_pfc": begin
        vg_test_pwr_quiesce_pfc t = new(name);
        return t;
      end
      "top_gw10_pwr_quiesce_traffic", "top_gw25_pwr_quiesce_traffic",
          "top_sp10_pwr_quiesce_traffic": begin
        vg_test_pwr_quiesce_traffic t = new(name);
        return t;
      end
      "top_gw10_pwr_quiesce_wake": begin
        vg_test_pwr_quiesce_wake t = new(name);
        return t;
      end
      "top_gw10_pwr_gate_wake", "top_gw25_pwr_gate_wake": begin
        vg_test_pwr_gate_wake t = new(name);
        return t;
      end
      "top_gw10_ptp_errcpl_ct", "top_gw25_ptp_errcpl_ct", "top_sp10_ptp_errcpl_ct": begin
        vg_test_ptp_errcpl_ct t = new(name);
        return t;
      end
      "top_gw10_ptp_errcpl_mm", "top_gw25_ptp_errcpl_mm", "top_sp10_ptp_errcpl_mm": begin
        vg_test_ptp_errcpl_mm t = new(name);
        return t;
      end
      "top_gw25_tas_gate", "top_sp10_tas_gate", "top_gw25_tas_gate_long": begin
        vg_test_tas_gate t = new(name);
        return t;
      end
      "top_sp10_rx_quota_frame": begin
        vg_test_rx_quota_frame t = new(name);
        return t;
      end
      "top_sp10_rx_reserve_hold": begin
        vg_test_rx_reserve_hold t = new(name);
        return t;
      end
      "top_gw10_fc_pause_held", "top_sp10_fc_pause_held": begin
        vg_test_fc_pause_held t = new(name);
        return t;
      end
      "top_gw10_tas_guard_stream", "top_sp10_tas_guard_stream": begin
        vg_test_tas_guard_stream t = new(name);
        return t;
      end
      "top_gw10_mm_rx_cut", "top_sp10_mm_rx_cut": begin
        vg_test_mm_rx_cut t = new(name);
        return t;
      end
      "top_gw10_regs_reset", "top_sp10_regs_reset": begin
        vg_test_regs_reset t = new(name);
        return t;
      end
      "top_gw10_drv_rate", "top_gw25_drv_rate", "top_sp10_drv_rate": begin
        vg_test_drv_rate t = new(name);
        return t;
      end
      "top_gw10_prio_short", "top_gw25_prio_short", "top_sp10_prio_short": begin
        vg_test_prio_short t = new(name);
        return t;
      end
      "top_gw10_ct_err_tail", "top_gw25_ct_err_tail", "top_sp10_ct_err_tail": begin
        vg_test_ct_err_tail t = new(name);
        return t;
      end
      "top_sp10_mm_store_gap", "top_gw10_mm_store_gap", "top_gw25_mm_store_gap": begin
        vg_test_mm_store_gap t = new(name);
        return t;
      end
      "top_gw10_ptp_errcpl_open", "top_gw25_ptp_errcpl_open", "top_sp10_ptp_errcpl_open": begin
        vg_test_ptp_errcpl_open t = new(name);
        return t;
      end
      "top_gw10_fc_ctrl_pause", "top_sp10_fc_ctrl_pause": begin
        vg_test_fc_ctrl_pause t = new(name);
        t.mm_phase = (name == "top_sp10_fc_ctrl_pause");
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
