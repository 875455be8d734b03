// MAC control frames the block must not act on (far-end mode, PAUSE and PFC reception
// enabled): from the randomized far-end error sequence, with pause times of at least 1000
// quanta, MAC control frames with a bad FCS, a wrong length (65..128 octets), a wrong
// destination (neither 01-80-C2-00-00-01 nor MAC_ADDR) and an unsupported opcode, mixed
// with good frames. Host TX keeps every class busy; no class may stop: FC_STATUS.RX_PAUSED
// stays 0 after each frame and no class has a gap of more than 600 core cycles between
// frame starts. Every statistics counter matches the model (FCS errors, MAC control frames
// received, unsupported opcodes, PAUSE frames received 0). Runs as top_gw10_fc_rx_ignore
// (+far).
class vg_test_fc_rx_ignore extends vg_test_fc_base;
  int n_frames = 60;
  int max_gap  = 600;

  function new(string n);
    super.new(n);
  endfunction

  virtual task body();
    longint t, t_first;
    bit [31:0] st;
    env.cfg.fc_rx_pause_en = 1;
    env.cfg.fc_rx_pfc_en   = 8'hFF;
    fc_start();
    gen.da          = station;
    gen.quanta_min  = 1000;
    gen.pfc_nonzero = 1;
    busy_classes = 8'((1 << num_classes) - 1);
    keep_busy();
    wait_core(2000);
    t_first = ctl.core_cycles;
    for (int i = 0; i < n_frames; i++) begin
      vg_frame f;
      if (!gen.randomize() with {
            kind inside {vg_rx_err_seq::RX_CTRL_WRONG_DA, vg_rx_err_seq::RX_CTRL_WRONG_LEN,
                         vg_rx_err_seq::RX_CTRL_BAD_FCS, vg_rx_err_seq::RX_CTRL_UNSUP,
                         vg_rx_err_seq::RX_GOOD};
          })
        error("randomize failed");
      f = gen.frame;
      far_send_wait(f, t);
      wait_core(100);
      read_fc_status(st);
      if (st[SPEC_FC_STATUS_RX_PAUSED+:8] != 0)
        error($sformatf(
              "FC_STATUS.RX_PAUSED %02h after %s, which must not be acted on",
              st[SPEC_FC_STATUS_RX_PAUSED+:8],
              f.tag
              ));
    end
    wait_core(1000);
    // no class stopped: gaps between starts of each class
    for (int c = 0; c < num_classes; c++) begin
      longint last = -1;
      foreach (env.line_log[i]) begin
        vg_frame l = env.line_log[i];
        if (l.s_cycle < t_first || line_class(l) != c) continue;
        if (last >= 0 && l.s_cycle - last > max_gap)
          error(
              $sformatf(
              "class %0d: no frame start for %0d cycles (from cycle %0d)", c, l.s_cycle - last, last
              ));
        last = l.s_cycle;
      end
    end
    if (env.model.fc.acted != 0)
      error($sformatf("the model acted on %0d of the frames", env.model.fc.acted));
    fc_finish();
  endtask
endclass
