// Scoreboard with one ordered queue of expected frames per class. An actual frame must
// match the head of its class queue (octets, and on host RX the class, TUSER length and
// status). It fails on a missing frame (skipped, or left at the end), an extra or
// corrupted frame, a frame in the wrong class and a reordered frame. Expected frames
// marked may_drop (sent while the link was disturbed) may be missing; a frame with a bad
// status that matches nothing, or that matches a may_drop frame with error bits added to
// its status, is accepted only while tolerate_bad is set.
// With any_class set (line side, where the class is not visible) the frame is looked up
// at the heads of all class queues.
class vg_scoreboard;
  string name;
  vg_frame q[8][$];
  bit any_class;
  bit check_sideband;
  bit tolerate_bad = 0;
  int unsigned added = 0, matched = 0, dropped = 0, bad_accepted = 0;
  int unsigned errors = 0;
  string first_error = "";
  // timestamp request IDs of the matched frames that asked for one, in arrival order, which
  // is the order of the frames' ends on the line (an express frame that preempted a frame
  // arrives before it, though it started later; a preempted frame arrives with its last
  // fragment), and of the frames allowed to go missing (may_drop) that asked for one: such
  // a frame may have started on the line before it was lost, so its completion may exist
  // or not
  bit [7:0] ts_ids[$];
  bit [7:0] ts_ids_lost[$];
  // with keep_matched set, every matched frame in order, with the class of its match (the
  // frame object may be reused by its route afterwards)
  bit       keep_matched = 0;
  vg_frame  matched_q[$];
  int       matched_cls[$];

  function new(string n, bit any_cls, bit sideband);
    name           = n;
    any_class      = any_cls;
    check_sideband = sideband;
  endfunction

  function void error(string s);
    errors++;
    if (first_error == "") first_error = {name, ": ", s};
    $display("[%0t] ERROR %s scoreboard: %s", $realtime, name, s);
  endfunction

  function void add(vg_frame f);
    q[f.cls&7].push_back(f);
    added++;
  endfunction

  function int pending();
    int n = 0;
    foreach (q[c]) n += q[c].size();
    return n;
  endfunction

  function int pending_strict();
    int n = 0;
    foreach (q[c]) foreach (q[c][i]) if (!q[c][i].may_drop) n++;
    return n;
  endfunction

  function int find(int c, vg_frame a);
    foreach (q[c][i]) if (q[c][i].same_data(a)) return i;
    return -1;
  endfunction

  function void take(int c, int k, vg_frame a);
    vg_frame e = q[c][k];
    for (int i = 0; i < k; i++) begin
      if (!q[c][0].may_drop)
        error($sformatf(
              "missing or reordered: %s arrived before %s", a.hdr_string(), q[c][0].hdr_string()));
      else begin
        dropped++;
        if (q[c][0].tsreq) ts_ids_lost.push_back(q[c][0].tsid);
      end
      void'(q[c].pop_front());
    end
    void'(q[c].pop_front());
    e.delivered = 1;
    matched++;
    if (keep_matched) begin
      matched_q.push_back(a);
      matched_cls.push_back(c);
    end
    if (e.tsreq) ts_ids.push_back(e.tsid);
    if (check_sideband) begin
      // A frame in flight during a disturbance (may_drop, while tolerate_bad) may arrive
      // intact but with an error status, when the error hit its end (e.g. its /T/ block
      // decoded as /E/) and bad frames are delivered: counted as a bad frame accepted.
      if ((a.rx_stat & ~e.rx_stat_ignore & 9'h1BF) != (e.rx_stat & ~e.rx_stat_ignore & 9'h1BF))
      begin
        if (tolerate_bad && e.may_drop && (a.rx_stat & 9'h01F) != 0 &&
            (a.rx_stat & 9'h1A0) == (e.rx_stat & 9'h1A0))
          bad_accepted++;
        else
          error($sformatf("status %03h, expected %03h: %s", a.rx_stat, e.rx_stat, a.hdr_string()));
      end
      if (a.rx_len != e.rx_len)
        error($sformatf("TUSER length %0d, expected %0d: %s", a.rx_len, e.rx_len, a.hdr_string()));
    end
  endfunction

  function void check(vg_frame a);
    int best_c = -1, best_k = -1;
    if (any_class) begin
      foreach (q[c]) begin
        int k = find(c, a);
        if (k >= 0 && (best_k < 0 || k < best_k)) begin
          best_c = c;
          best_k = k;
        end
      end
    end else begin
      int k = find(a.cls & 7, a);
      if (k >= 0) begin
        best_c = a.cls & 7;
        best_k = k;
      end else begin
        foreach (q[c])
        if (find(c, a) >= 0) begin
          error($sformatf("frame in class %0d, expected in class %0d: %s", a.cls, c, a.hdr_string()
                ));
          void'(q[c].pop_front());
          return;
        end
      end
    end
    if (best_k >= 0) begin
      take(best_c, best_k, a);
      return;
    end
    if (tolerate_bad && ((a.rx_stat & 8'h1F) != 0 || a.line_err ||
                         (any_class && !a.line_fcs_ok))) begin
      bad_accepted++;
      return;
    end
    begin
      string s = $sformatf("unexpected or corrupted frame %s", a.hdr_string());
      int    c = any_class ? 0 : (a.cls & 7);
      if (any_class)
        foreach (q[k])
        if (q[k].size() > 0) begin
          c = k;
          break;
        end
      if (q[c].size() > 0) begin
        int d = q[c][0].first_diff(a);
        s = {
          s,
          $sformatf(
              "; head of class %0d is %s, first difference at octet %0d", c, q[c][0].hdr_string(), d
          )
        };
      end
      error(s);
    end
  endfunction

  // End of test: every expected frame not marked may_drop must have arrived.
  function void final_check();
    foreach (q[c])
    foreach (q[c][i]) begin
      if (!q[c][i].may_drop) error($sformatf("missing frame %s", q[c][i].hdr_string()));
      else begin
        dropped++;
        if (q[c][i].tsreq) ts_ids_lost.push_back(q[c][i].tsid);
      end
    end
    foreach (q[c]) q[c].delete();
  endfunction

  // The matched timestamp request IDs in the order their frames ended on the line, the
  // order of their completions (the architecture, "Completions with an error status").
  function void ts_ids_by_end(output bit [7:0] ids[$]);
    ids = ts_ids;
  endfunction

  function string summary();
    return $sformatf(
        {
          "%s: %0d expected, %0d matched, %0d dropped (allowed), ", "%0d bad accepted, %0d errors"
        },
        name,
        added,
        matched,
        dropped,
        bad_accepted,
        errors
    );
  endfunction
endclass
