// RX reserve kept for its class against another class that overfills the RX buffer
// (architecture, "Shared packet buffer: write contexts, cut-through and admission",
// reserves). Every RX quota stays at its reset value (every cell); class B (PCP 0's
// class) gets an RX_RESERVE of 12 cells, every other class 0. With host RX stalled,
// class A (PCP 7's class) sends more than the buffer holds. Checks, in every core cycle,
// that the free cells of the RX buffer never fall below the programmed reserve that class
// B does not use; then class B sends three frames of 4 cells (its reserve) while the
// buffer is otherwise full: none of them is dropped (RX_DROP_TAIL unchanged) and every
// frame the buffer took arrives in order once host RX runs again. The class A frames
// beyond the room are dropped by the reserve, which the reference model's admission rule
// does not foresee, so their RX expectations are made as frames that may be lost (the
// environment's disturb flag, set until they have passed the line).
class vg_test_rx_reserve_hold extends vg_test_base;
  localparam int RES_CELLS = 12;
  int ca, cb;
  int min_free = -1;
  bit watching = 0;

  function new(string n);
    super.new(n);
  endfunction

  task watch_reserve();
    forever begin
      @(negedge ctl.clk_core);
      if (!watching) continue;
      begin
        int cells_b = int'(probe.rxb_q_cells[16*cb+:16]);
        int unused = (RES_CELLS > cells_b) ? RES_CELLS - cells_b : 0;
        int free_c = int'(probe.rxb_free);
        if (cells_b == 0 && (min_free < 0 || free_c < min_free)) min_free = free_c;
        if (free_c < unused)
          error($sformatf(
                "RX buffer: %0d cells free, class %0d holds %0d of its reserve of %0d",
                free_c,
                cb,
                cells_b,
                RES_CELLS
                ));
      end
    end
  endtask

  // until the line has carried every frame sent (host RX still stalled), then 2000 cycles
  task wait_line();
    longint t0 = ctl.core_cycles;
    while ((env.tx_sb.pending_strict() != 0 || !env.src.is_idle()) &&
           ctl.core_cycles - t0 < 200000)
    wait_core(64);
    wait_core(2000);
  endtask

  virtual task body();
    int cells = cfg_rx_buf_bytes / cfg_cell_bytes;
    int n_a;
    bit [31:0] d0, d1;
    default_cfg();
    ca = env.cfg.pcp_map[7];
    cb = env.cfg.pcp_map[0];
    if (ca == cb) error("PCP 0 and PCP 7 share a class");
    reset_dut();
    bring_up();
    for (int c = 0; c < num_classes; c++)
      env.wr(R_RX_RESERVE + 16'(4 * c), (c == cb) ? 32'(RES_CELLS) : 32'd0);
    wait_core(16);
    fork
      watch_reserve();
    join_none
    watching        = 1;
    env.sink.bp_pct = 100;
    env.disturb     = 1;
    // class A: about one and a half buffers of frames of 1 to 16 cells
    n_a             = 0;
    for (int sent = 0; sent < (3 * cells) / 2;) begin
      vg_frame f = make_frame($urandom_range(1000, 60), 0, ca, 7);
      sent += (f.len() + 4 + cfg_cell_bytes - 1) / cfg_cell_bytes;
      n_a++;
      send(f);
      while (env.src.mb.num() > 8) wait_core(16);
    end
    wait_line();
    env.disturb = 0;
    env.rd_cnt(C_RX_DROP_TAIL, d0);
    $display("[%0t] class %0d: %0d frames sent into %0d cells, %0d dropped; free %0d (reserve %0d)",
             $realtime, ca, n_a, cells, d0, int'(probe.rxb_free), RES_CELLS);
    if (d0 == 0) error("class A never filled the RX buffer");
    // class B: its reserve in three frames of 4 cells (with the FCS)
    for (int i = 0; i < 3; i++) send(make_frame(4 * cfg_cell_bytes - 8, 0, cb, 0));
    wait_line();
    env.rd_cnt(C_RX_DROP_TAIL, d1);
    $display("[%0t] class %0d: 3 frames of 4 cells, RX_DROP_TAIL %0d -> %0d; least free %0d",
             $realtime, cb, d0, d1, min_free);
    if (d1 != d0) error($sformatf("%0d class %0d frames dropped within its reserve", d1 - d0, cb));
    watching        = 0;
    env.sink.bp_pct = 20;
    drain();
  endtask
endclass
