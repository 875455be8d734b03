// txsel_sched_model: transaction-level model of 802.1Qbv scheduled traffic, written from
// IEEE 802.1Q "Enhancements for scheduled traffic" (List Config: ConfigChangeTime is an
// AdminBaseTime after the request, a base time not after it starting at the next whole
// cycle from it at or after the specified lead time; Cycle
// Timer: cycles of OperCycleTime from the change time, the cycle before a change cut at the
// change or, when the change falls less than OperCycleTimeExtension after a cycle start,
// extended up to it; List Execute: each entry for its interval, the last gate states
// holding to the cycle end, entries past the cycle end not executed). Times in ps.
// The selector's specified lead time (earliest change 10 us after ConfigChange, "Transmission
// selector" unit page) is a parameter of the change time rule.
class txsel_sched_model;
  localparam longint LEAD_PS = 64'd10_000_000;
  typedef struct {
    longint         req_ps;
    longint         base_ps;
    longint         cycle_ps;
    longint         ext_ps;
    longint         chg_ps;
    txsel_gcl_entry ent[$];
  } cfg_t;
  cfg_t cfgs[$];

  // ConfigChangeTime of a request at req_ps
  static function longint change_time(longint req_ps, longint base_ps, longint cycle_ps);
    longint t0 = req_ps + LEAD_PS;
    longint n;
    if (base_ps > req_ps) return base_ps;
    n = (t0 - base_ps + cycle_ps - 1) / cycle_ps;
    return base_ps + n * cycle_ps;
  endfunction

  function longint add(longint req_ps, longint base_ps, longint cycle_ns, longint ext_ns,
                       txsel_gcl_entry ent[$]);
    cfg_t c;
    c.req_ps   = req_ps;
    c.base_ps  = base_ps;
    c.cycle_ps = cycle_ns * 1000;
    c.ext_ps   = ext_ns * 1000;
    c.chg_ps   = change_time(req_ps, base_ps, c.cycle_ps);
    c.ent      = ent;
    cfgs.push_back(c);
    return c.chg_ps;
  endfunction

  // Entry index in force at offset o (ps) of a cycle of config n. The helpers take the
  // config's index, not the config: a config passed by value copies its entry list on every
  // call, and the checks call them at every nanosecond of every frame.
  function int entry_at(int n, longint o);
    longint acc = 0;
    foreach (cfgs[n].ent[i]) begin
      acc += longint'(cfgs[n].ent[i].iv_ns) * 1000;
      if (o < acc) return i;
    end
    return cfgs[n].ent.size() - 1;
  endfunction

  // hold request after the entries 0..k of a cycle of config n, from the state h before it
  function bit hold_after(int n, int k, bit h);
    for (int i = 0; i <= k; i++) begin
      if (cfgs[n].ent[i].op == txsel_gcl_entry::OP_HOLD) h = 1'b1;
      else if (cfgs[n].ent[i].op == txsel_gcl_entry::OP_RELEASE) h = 1'b0;
    end
    return h;
  endfunction

  // gate states and hold request at t_ps
  function void state_at(longint t_ps, output bit [7:0] gates, output bit hold);
    int     k = -1;
    longint s;
    longint o;
    bit     h0;
    int     e;
    gates = 8'hFF;
    hold  = 1'b0;
    foreach (cfgs[i]) if (cfgs[i].chg_ps <= t_ps) k = i;
    if (k < 0) return;
    // cycle start of config k at or before t
    s = cfgs[k].chg_ps + ((t_ps - cfgs[k].chg_ps) / cfgs[k].cycle_ps) * cfgs[k].cycle_ps;
    // extension: the next change falls less than ext after this cycle start
    if (k + 1 < cfgs.size() && s > cfgs[k].chg_ps && cfgs[k+1].chg_ps - s < cfgs[k].ext_ps &&
        cfgs[k+1].chg_ps > s) begin
      s = s - cfgs[k].cycle_ps;
      o = cfgs[k].cycle_ps - 1;
    end else begin
      o = t_ps - s;
    end
    h0 = hold_after(k, cfgs[k].ent.size() - 1, 1'b0);
    if (s == cfgs[k].chg_ps) h0 = 1'b0;
    e = entry_at(k, o);
    gates = cfgs[k].ent[e].gates;
    hold = hold_after(k, e, h0);
  endfunction

  // gate of class c open during the whole of [t0, t1] (sampled every 1 ns)
  function bit open_during(int c, longint t0, longint t1);
    bit [7:0] g;
    bit       h;
    for (longint t = t0; t <= t1; t += 1000) begin
      state_at(t, g, h);
      if (!g[c]) return 1'b0;
    end
    state_at(t1, g, h);
    return g[c];
  endfunction
endclass
