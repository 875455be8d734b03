// txsel_test_prio: strict priority between the frames of two classes of one engine
// ("Transmission selector": the highest eligible class of the cycle is requested). With
// cfg_tx_en_i low, frames are queued on a higher and a lower class of one engine, then
// cfg_tx_en_i goes high with the line idle: every frame of the higher class must be popped
// before the first of the lower class, although a short frame lets the engine take its
// next request while the popped class's head is still being refilled. Rounds: three
// 60-octet frames of the highest class and one of class 0, then 20 frames of 1 to 64
// octets on each of two random classes; on the express engine and on the preemptable one
// (every class preemptable), without a schedule and with a running all-open one (guard
// band on). Expected order from the queue contents alone.
class txsel_test_prio extends txsel_test_base;
  txsel_traffic gen;  // frame lengths (its rand field; not run as a source)

  function new(string name, virtual txsel_if vif);
    super.new(name, vif);
    gen = new(qm);
  endfunction

  function txsel_gcl_entry e(bit [7:0] g, int iv);
    txsel_gcl_entry x = new(g, txsel_gcl_entry::OP_SET, iv);
    return x;
  endfunction

  function int next_len(int lo, int hi);
    gen.lo = lo;
    gen.hi = hi;
    if (!gen.randomize()) return lo;
    return gen.len;
  endfunction

  // one round: n_hi frames of class hi_c and n_lo of class lo_c queued while transmission
  // is off, then transmission on; the pops must take class hi_c first
  task round(string what, int hi_c, int lo_c, int n_hi, int n_lo, int lo, int hi);
    int    first;
    int    n_lo_seen = 0;
    int    late_hi = 0;
    int    wait_cyc = 0;
    string order = "";
    vif.cfg_tx_en <= 1'b0;
    cycles(8);
    // the line idle before the round starts
    while (qm.line_free_ps > vif.now_ps) cycles(1);
    first = qm.pops.size();
    for (int i = 0; i < n_hi; i++) qm.push(hi_c, next_len(lo, hi));
    for (int i = 0; i < n_lo; i++) qm.push(lo_c, next_len(lo, hi));
    cycles(10);
    vif.cfg_tx_en <= 1'b1;
    while (qm.pops.size() < first + n_hi + n_lo && wait_cyc < 20000) begin
      cycles(1);
      wait_cyc++;
    end
    if (qm.pops.size() < first + n_hi + n_lo) begin
      error($sformatf("%s: only %0d of %0d frames popped", what, qm.pops.size() - first,
                      n_hi + n_lo));
      return;
    end
    for (int i = first; i < first + n_hi + n_lo; i++) begin
      if (i < first + 8) order = {order, $sformatf(" %0d", qm.pops[i].cls)};
      if (qm.pops[i].cls == lo_c) n_lo_seen++;
      else if (qm.pops[i].cls == hi_c && n_lo_seen != 0) late_hi++;
    end
    $display("%s (classes %0d over %0d): first pops%s, %0d of class %0d after class %0d",
             what, hi_c, lo_c, order, late_hi, hi_c, lo_c);
    if (late_hi != 0)
      error($sformatf("%s: %0d frames of class %0d popped after a frame of class %0d", what,
                      late_hi, hi_c, lo_c));
  endtask

  task rounds(string what);
    int hi_c;
    int lo_c;
    round({what, ", three 60-octet frames over one"}, vif.nc - 1, 0, 3, 1, 60, 60);
    for (int r = 0; r < 4; r++) begin
      hi_c = $urandom_range(vif.nc - 1, 1);
      lo_c = $urandom_range(hi_c - 1, 0);
      round({what, ", 20 frames of 1 to 64 octets each"}, hi_c, lo_c, 20, 20, 1, 64);
    end
  endtask

  virtual task body();
    txsel_gcl_entry l[$];
    longint         chg;
    l = '{e(8'hFF, 1_000_000)};
    cycles(300);
    vif.cfg_preempt_map <= '0;
    rounds("express engine, no schedule");
    vif.cfg_preempt_map <= '1;
    rounds("preemptable engine, no schedule");
    configure(vif.now_ps + 64'd20_000_000, 1_000_000, 0, l, chg);
    wait_ps(chg + 64'd1_000_000);
    vif.cfg_preempt_map <= '0;
    rounds("express engine, all-open schedule");
    vif.cfg_preempt_map <= '1;
    rounds("preemptable engine, all-open schedule");
  endtask
endclass
