// Stored frames with preemption and a cut-through express class (TX queue manager page:
// "The output therefore never has a gap inside a frame"; a stored frame is sent whole).
// SerDes loopback; TXQ_PREEMPT_MAP = 1 (class 0 preemptable, the others express),
// MM_CTRL = PMAC_EN | TX_EN (no verification, addFragSize 0), TXQ_CT_EN = class 1 with
// TXQ_CT_START 1. On the host, TVALID high from the first beat to the last, the lengths
// and classes 249/1, 759/1, 752/0, 229/0, 1430/1, 696/1, 827/0, 1015/1, 901/0, 125/0,
// n_rounds times: the first with the list's lengths, the others with each length drawn
// within 32 octets of it and up to 40 host cycles with TVALID low before a frame (so that
// a stored frame's start meets the other engine's reads and the pops at many offsets;
// vg_test_mm_store_gap_item). Checks, with every bound checker on
// (the queue engine's vg_txq_eng_chk a_no_gap among them, which stops the run on a gap):
// every mPacket on the TX line against the MAC merge model (fragments, mCRC, the
// reassembled frame against the host frame), no /E/ on the line, every frame whole at host
// RX (the receive model's reassembly), the TX and MAC merge counters against the models.
// Runs as top_sp10_mm_store_gap (the configuration with 64-octet cells), and with the same
// input as top_gw10_mm_store_gap and top_gw25_mm_store_gap (+rate25g).
class vg_test_mm_store_gap extends vg_test_mm_base;
  int n_rounds = 12;
  int list_len[10] = '{249, 759, 752, 229, 1430, 696, 827, 1015, 901, 125};
  int list_cls[10] = '{1, 1, 0, 0, 1, 1, 0, 1, 0, 0};

  function new(string n);
    super.new(n);
  endfunction

  // Class 0 preemptable and the others express, the MAC merge without verification.
  task store_gap_setup();
    pmap = 8'h01;
    express_cls.delete();
    preempt_cls.delete();
    for (int c = 0; c < num_classes; c++)
      if (pmap[c]) preempt_cls.push_back(c);
      else express_cls.push_back(c);
    verify_en = 0;
    pmac_en   = 1;
    tx_en     = 1;
    add_frag  = 0;
    env.mm_start();
    env.wr(R_TXQ_PREEMPT_MAP, {24'h0, pmap});
    write_mm_ctrl();
    env.wr(R_TXQ_CT_EN, 32'h2);
    env.wr(R_TXQ_CT_START, 32'd1);
    wait_core(100);
  endtask

  // The host frames of q back to back: TVALID high from the first beat of the first to
  // the last beat of the last, except for gap[j] host cycles before frame j; the
  // expectations of each made before its first beat.
  task host_stream(vg_frame q[$], int gap[$]);
    @(env.tx_vif.cb);
    foreach (q[j]) begin
      vg_frame f = q[j];
      vg_frame e = env.model.tx_expect(f);
      int nb = (f.len() + host_bytes - 1) / host_bytes;
      env.cov.frame(f, 0);
      if (e != null) env.tx_sb.add(e);
      if (gap[j] > 0) begin
        #1;
        env.tx_vif.tvalid = 0;
        repeat (gap[j]) @(env.tx_vif.cb);
      end
      for (int b = 0; b < nb; b++) begin
        bit [127:0] d = 0;
        bit [15:0] k = 0;
        for (int i = 0; i < host_bytes && b * host_bytes + i < f.len(); i++) begin
          d[8*i+:8] = f.data[b*host_bytes+i];
          k[i]      = 1;
        end
        env.src.drive_beat(d, k, b == nb - 1, 3'(f.cls), {f.tsid, f.tsreq});
      end
    end
    #1;
    env.tx_vif.tvalid = 0;
    env.tx_vif.tlast  = 0;
  endtask

  virtual task body();
    vg_test_mm_store_gap_item it = new();
    vg_frame q[$];
    int gap[$];
    int ne0;
    default_cfg();
    reset_dut();
    env.serdes.set_delay($urandom_range(65));
    bring_up();
    env.src.gap_pct = 0;
    env.sink.bp_pct = 0;
    store_gap_setup();
    ne0 = env.mon.err_frames;
    it.max_len = max_len;
    for (int r = 0; r < n_rounds; r++) begin
      it.jitter  = (r == 0) ? 0 : 32;
      it.gap_max = (r == 0) ? 0 : 40;
      for (int i = 0; i < 10; i++) begin
        vg_frame f;
        it.base_len = list_len[i];
        if (!it.randomize()) error("randomize failed");
        f       = make_frame(it.len, it.kind, list_cls[i], -1);
        f.tsreq = 0;
        if (list_cls[i] == 0) n_sent_preempt++;
        else n_sent_express++;
        q.push_back(f);
        gap.push_back(it.gap);
      end
    end
    host_stream(q, gap);
    drain();
    if (env.mon.err_frames != ne0)
      error($sformatf("%0d mPackets with /E/ on the TX line", env.mon.err_frames - ne0));
    check_counters(0);
    check_mm_counters();
    mm_summary();
  endtask
endclass
