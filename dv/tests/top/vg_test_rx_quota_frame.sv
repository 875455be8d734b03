// RX admission of frames larger than their class quota (architecture, RX classifier and
// buffer: a frame is dropped when its class cannot take its cells). Class A gets an
// RX_QUOTA of 3 cells and frames of 60 to 1496 octets (1 to 6 cells with the FCS), so that
// a frame alone may hold more cells than its class may; class B keeps the default quota.
// Host RX runs with light back-pressure. The reference model decides which frames are
// surely accepted, surely dropped (more cells than the quota even with the class empty)
// or either; every accepted frame must arrive in order and no surely dropped one may
// arrive, RX_DROP_TAIL counts at least the sure drops, and every statistics counter is
// checked against the model at the end.
class vg_test_rx_quota_frame extends vg_test_base;
  localparam int QUOTA_CELLS = 3;

  function new(string n);
    super.new(n);
  endfunction

  virtual task body();
    int ca, pa, pb;
    int len;
    bit          [31:0] drops;
    int unsigned        sure0;
    int unsigned        big;
    default_cfg();
    pa                         = 7;
    pb                         = 0;
    ca                         = env.cfg.pcp_map[pa];
    env.cfg.taildrop_bytes[ca] = QUOTA_CELLS * env.cfg.cell_bytes;
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    stat_mark();
    env.sink.bp_pct = 10;
    sure0           = env.model.tail_sure_drops;
    big             = 0;
    for (int i = 0; i < 40; i++) begin
      // lengths as stored (with the FCS) from under one cell to six cells
      len = $urandom_range(6 * env.cfg.cell_bytes - 4, 60);
      if (len + 4 > QUOTA_CELLS * env.cfg.cell_bytes) big++;
      send(make_frame(len, 0, $urandom_range(num_classes - 1), pa));
      if (i % 5 == 0) send(make_frame(200, 0, $urandom_range(num_classes - 1), pb));
      // one frame in flight at a time, so the class is empty when the next one arrives
      while (!env.src.is_idle()) wait_core(16);
      wait_core(400);
    end
    drain();
    env.rd_cnt(C_RX_DROP_TAIL, drops);
    $display("[%0t] class %0d quota %0d cells: %0d frames over it, model sure drops %0d, %0s%0d",
             $realtime, ca, QUOTA_CELLS, big, env.model.tail_sure_drops - sure0,
             "either ", env.model.tail_maybe);
    $display("[%0t] RX_DROP_TAIL %0d", $realtime, drops);
    if (env.model.tail_sure_drops - sure0 == 0) error("no frame over the quota was sent");
    if (drops < env.model.tail_sure_drops - sure0)
      error($sformatf(
            "RX_DROP_TAIL %0d, the model expects at least %0d",
            drops,
            env.model.tail_sure_drops - sure0
            ));
    // frames within the quota are accepted after the drops
    for (int i = 0; i < 3; i++) send(make_frame(500, 0, -1, pa));
    drain();
    check_stats();
  endtask
endclass
