// txfr_scoreboard: matches the frames sent (in order) with the frames on the line and
// checks the octets after /S/ against txfr_frame::expected; with allow_drop a frame may be
// missing (fault discard) but never cut or reordered. check_gaps applies the deficit idle
// count of the TX framer unit page: with the previous /T/ at T and deficit d, P = T + ipg,
// r = P mod 4, s = d + r; /S/ at column P/4 (deficit s) when s <= 3, else one column
// later (deficit s - 4); a frame not waiting in that start slot starts on lane 0 three
// cycles after its sof beat is presented, with the deficit cleared. After a frame that
// ends with /E/ and whose /T/ is not on lane 0 (the /T/ word holds /E/), a /S/ that would
// fall into the word after the /T/ word goes to lane 0 of the word after that, with the
// deficit cleared (the unit page's error-end rule); that gap is not a back-to-back gap.
// Gaps are counted from /T/ (included) to /S/ (excluded); ipg below 8 acts as 8.
class txfr_scoreboard;
  int errors;
  int matched;
  int gaps_checked;
  int exact_checked;
  longint gap_sum;
  int gap_n;
  int gap_min = 1000;
  int gap_max = -1;
  int latency = 3;  // sof presented to /S/ on the line (unit page "Latency")

  function void error(string s);
    errors++;
    if (errors < 30) $display("ERROR txfr_scoreboard: %s", s);
  endfunction

  function bit same(txfr_frame f, txfr_line_frame l, output string why);
    byte unsigned d[$];
    bit           c[$];
    f.expected(d, c);
    if (d.size() != l.d.size()) begin
      why = $sformatf("%0d octets after /S/, expected %0d", l.d.size(), d.size());
      return 0;
    end
    foreach (d[i]) begin
      if (d[i] != l.d[i] || c[i] != l.c[i]) begin
        why = $sformatf("octet %0d after /S/ is %h/%0d, expected %h/%0d", i, l.d[i], l.c[i], d[i],
                        c[i]);
        return 0;
      end
    end
    return 1;
  endfunction

  function void match(txfr_frame sent[$], txfr_line_frame line[$], int seg, bit allow_drop);
    txfr_frame      s     [$];
    txfr_line_frame l     [$];
    int             j = 0;
    foreach (sent[i]) if (sent[i].seg == seg && !sent[i].cut) s.push_back(sent[i]);
    foreach (line[i]) if (line[i].seg == seg) l.push_back(line[i]);
    foreach (s[i]) begin
      string why;
      if (j < l.size() && same(s[i], l[j], why)) begin
        s[i].line    = l[j];
        s[i].dropped = 1'b0;
        matched++;
        j++;
      end else if (allow_drop) begin
        s[i].dropped = 1'b1;
      end else begin
        if (j < l.size()) error($sformatf("%s: %s", s[i].describe(), why));
        else error($sformatf("%s: not on the line", s[i].describe()));
        j++;
      end
    end
    if (j < l.size())
      error($sformatf("segment %0d: %0d line frames not matched", seg, l.size() - j));
  endfunction

  // Gap and /S/ placement checks over the matched frames of one segment.
  function void check_gaps(txfr_frame s[$], int ipg, bit exact);
    int     ipg_e = (ipg < 8) ? 8 : ipg;
    int     def = 0;
    longint run_sum = 0;
    int     run_n = 0;
    foreach (s[i]) begin
      txfr_line_frame b;
      if (s[i].dropped || s[i].line == null) begin
        run_n   = 0;
        run_sum = 0;
        def     = -1;  // unknown after a discard
        continue;
      end
      b = s[i].line;
      if (i == 0 || s[i-1].dropped || s[i-1].line == null) begin
        if (exact && i == 0 && b.s_pos != (s[i].present_cyc + latency) * 8) begin
          error($sformatf(
                "%s: first /S/ at %0d (cycle %0d lane %0d), expected lane 0 of cycle %0d",
                s[i].describe(),
                b.s_pos,
                b.s_pos / 8,
                b.s_pos % 8,
                s[i].present_cyc + latency
                ));
        end
        def = 0;
        continue;
      end
      begin
        txfr_line_frame a = s[i-1].line;
        longint         gap = b.s_pos - a.t_pos;
        longint         p = a.t_pos + ipg_e;
        int             r = int'(p % 4);
        int             sd = def + r;
        longint         e;
        int             def_n;
        bit             waiting;
        bit             pushed = 1'b0;
        if (sd <= 3) begin
          e     = p - r;
          def_n = sd;
        end else begin
          e     = p - r + 4;
          def_n = sd - 4;
        end
        if (s[i-1].err && a.t_pos % 8 != 0 && e / 8 <= a.t_pos / 8 + 1) begin
          e      = (a.t_pos / 8 + 2) * 8;
          def_n  = 0;
          pushed = 1'b1;
        end
        waiting = s[i].present_cyc <= e / 8 - latency;
        gaps_checked++;
        if (gap < ipg_e - 3)
          error($sformatf("%s: gap %0d below %0d", s[i].describe(), gap, ipg_e - 3));
        if (exact && def >= 0) begin
          exact_checked++;
          if (waiting) begin
            if (b.s_pos != e) begin
              error($sformatf(
                    {
                      "%s: /S/ at cycle %0d lane %0d (gap %0d), deficit idle count expects",
                      " cycle %0d lane %0d (gap %0d, deficit %0d)"
                    },
                    s[i].describe(),
                    b.s_pos / 8,
                    b.s_pos % 8,
                    gap,
                    e / 8,
                    e % 8,
                    e - a.t_pos,
                    def
                    ));
            end
            def = def_n;
          end else begin
            if (b.s_pos != (s[i].present_cyc + latency) * 8) begin
              error($sformatf(
                    "%s: /S/ at cycle %0d lane %0d, expected lane 0 of cycle %0d",
                    s[i].describe(),
                    b.s_pos / 8,
                    b.s_pos % 8,
                    s[i].present_cyc + latency
                    ));
            end
            if (gap < ipg_e + 1) error($sformatf("%s: late start gap %0d", s[i].describe(), gap));
            def = 0;
          end
        end
        if (waiting && pushed) begin
          if (exact && gap < ipg_e + 1)
            error($sformatf("%s: gap %0d after an /E/ end", s[i].describe(), gap));
          run_n   = 0;
          run_sum = 0;
        end else if (waiting) begin
          if (gap > ipg_e + 3 && exact)
            error($sformatf("%s: gap %0d above %0d", s[i].describe(), gap, ipg_e + 3));
          gap_sum += gap;
          gap_n++;
          if (gap < gap_min) gap_min = int'(gap);
          if (gap > gap_max) gap_max = int'(gap);
          run_sum += gap;
          run_n++;
          if (exact && (run_sum - run_n * ipg_e > 3 || run_n * ipg_e - run_sum > 3)) begin
            error($sformatf(
                  "%s: sum of %0d back-to-back gaps %0d, %0d x %0d expected within 3",
                  s[i].describe(),
                  run_n,
                  run_sum,
                  run_n,
                  ipg_e
                  ));
          end
        end else begin
          run_n   = 0;
          run_sum = 0;
        end
      end
    end
  endfunction

  function void check_counters(txfr_frame sent[$], virtual txfr_if vif, int seg);
    longint fr = 0;
    longint by = 0;
    longint dr = 0;
    longint pend = 0;
    foreach (sent[i]) begin
      if (sent[i].seg != seg || sent[i].cut) continue;
      if (sent[i].dropped) dr++;
      else sent[i].count(pend, fr, by);
    end
    if (vif.cnt_frames != 32'(fr) || vif.cnt_bytes != 32'(by) || vif.cnt_drop != 32'(dr)) begin
      error($sformatf(
            "segment %0d counters frames/bytes/fault_drop = %0d/%0d/%0d, expected %0d/%0d/%0d",
            seg,
            vif.cnt_frames,
            vif.cnt_bytes,
            vif.cnt_drop,
            fr,
            by,
            dr
            ));
    end else begin
      $display("segment %0d counters frames/bytes/fault_drop = %0d/%0d/%0d as expected", seg, fr,
               by, dr);
    end
  endfunction
endclass
