// txsel_qm: queue manager, dequeue engines and line of the transmission selector unit
// test, modelled on the queue manager's contract ("TX queue manager" in the architecture
// specification): q_nonempty_i of a popped class falls in the next cycle and, with more
// frames waiting, rises 3 cycles after the pop with the next head's length; an engine is
// ready in even cycles once idle. The line takes the popped frames in pop order at 8
// octets per cycle, each max(len, 60) + 4 FCS + 8 preamble + gap octets long, and each
// starts no earlier than LAT_CYC cycles after its pop. Every pop is recorded with its
// class, engine, length, time and its start and end on the modelled line. The line's beats
// (one per cycle from a frame's start to the end of its FCS, sof and eof marked) drive the
// selector's line_* inputs, with the merge's kind: a frame of the preemptable engine popped
// while preemption is active goes as a START mPacket (a continuation as CONT), others as
// EXPRESS; stall_line() holds the line, delaying every frame not yet sent.
class txsel_qm;
  localparam int NC = 8;
  localparam int LAT_CYC = 20;  // pop to first octet on the line
  typedef struct {
    longint t_ps;
    longint start_ps;
    longint end_ps;
    longint data_end_ps;
    int     cls;
    int     len;
    bit     eng_p;
    bit     ctrl;  // a MAC control frame of the merge (not popped by the selector)
    bit     cont;  // a continuation fragment of a preempted frame (the MAC merge test)
    bit     mpk;  // sent as mPackets (preemptable engine, preemption active at the pop)
    int     frag_off;  // frame data octets sent before this fragment
  } pop_t;
  // line_kind_i: the merge's frame kinds (EXPRESS, START, CONT), a MAC control frame after
  // RESPOND
  localparam bit [2:0] LINE_KIND_EXPRESS = 3'd0;
  localparam bit [2:0] LINE_KIND_START = 3'd1;
  localparam bit [2:0] LINE_KIND_CONT = 3'd2;
  localparam bit [2:0] LINE_KIND_CTRL = 3'd5;
  virtual txsel_if vif;
  int              q[NC][$];  // frame lengths per class
  int              refill[NC];  // cycles until the new head shows
  int              eng_busy[2];  // cycles until the engine is idle
  longint          line_free_ps;
  pop_t            pops[$];
  int              ipg = 12;
  bit              stall_e;  // test backpressure: engine not ready
  bit              stall_p;
  int              li;  // index of the frame on the line (or next)

  function new(virtual txsel_if vif);
    this.vif = vif;
  endfunction

  function void push(int c, int len);
    q[c].push_back(len);
  endfunction

  function int pending();
    int n = 0;
    for (int c = 0; c < NC; c++) n += q[c].size();
    return n;
  endfunction

  static function int line_oct(int len, int ipg);
    return ((len < 60) ? 60 : len) + 12 + ipg;
  endfunction

  virtual function void drive_status();
    bit line_ok;
    for (int c = 0; c < NC; c++) begin
      vif.q_nonempty[c]        <= (q[c].size() != 0) && (refill[c] == 0);
      vif.q_head_len[14*c+:14] <= (q[c].size() != 0) ? 14'(q[c][0]) : 14'd0;
    end
    // an engine also waits while the line is busy more than 16 cycles beyond a new frame's
    // earliest start (its pop-to-line latency)
    line_ok = (line_free_ps - vif.now_ps) < (LAT_CYC + 16) * vif.cyc_ps;
    vif.deq_e_ready <= (eng_busy[0] == 0) && !stall_e && line_ok && (vif.cyc % 2 == 1);
    vif.deq_p_ready <= (eng_busy[1] == 0) && !stall_p && line_ok && (vif.cyc % 2 == 1);
  endfunction

  virtual function void take(int c, bit eng_p);
    pop_t p;
    longint t = vif.now_ps;
    int     len;
    if (q[c].size() == 0) begin
      $display("ERROR txsel_qm: pop of the empty class %0d", c);
      return;
    end
    len          = q[c].pop_front();
    p.t_ps       = t;
    p.cls        = c;
    p.len        = len;
    p.eng_p      = eng_p;
    p.ctrl       = 1'b0;
    p.cont       = 1'b0;
    p.mpk        = eng_p && vif.mm_preempt_active;
    p.frag_off   = 0;
    p.start_ps   = (line_free_ps > t + LAT_CYC * vif.cyc_ps) ? line_free_ps :
        t + LAT_CYC * vif.cyc_ps;
    p.end_ps     = p.start_ps + longint'(line_oct(len, ipg)) * vif.cyc_ps / 8;
    p.data_end_ps = p.start_ps + longint'(line_oct(len, 0)) * vif.cyc_ps / 8;
    line_free_ps = p.end_ps;
    pops.push_back(p);
    refill[c] = 3;
    // the engine reads the frame at 8 octets per cycle and is ready again 6 cycles before
    // its last word leaves
    eng_busy[eng_p] = ((len + 7) / 8 > 8) ? (len + 7) / 8 - 6 : 2;
  endfunction

  // a MAC control frame of len octets joins the line after the frames popped so far
  function void inject_ctrl(int len);
    pop_t   p;
    longint t = vif.now_ps;
    p.t_ps        = t;
    p.cls         = 7;
    p.len         = len;
    p.eng_p       = 1'b0;
    p.ctrl        = 1'b1;
    p.cont        = 1'b0;
    p.mpk         = 1'b0;
    p.frag_off    = 0;
    p.start_ps    = (line_free_ps > t + 4 * vif.cyc_ps) ? line_free_ps : t + 4 * vif.cyc_ps;
    p.end_ps      = p.start_ps + longint'(line_oct(len, ipg)) * vif.cyc_ps / 8;
    p.data_end_ps = p.start_ps + longint'(line_oct(len, 0)) * vif.cyc_ps / 8;
    line_free_ps  = p.end_ps;
    pops.push_back(p);
  endfunction

  // the line stops for d_ps: the frame being sent and every later one end d_ps later
  function void stall_line(longint d_ps);
    for (int i = li; i < pops.size(); i++) begin
      pops[i].start_ps += (pops[i].start_ps > vif.now_ps) ? d_ps : 0;
      pops[i].data_end_ps += d_ps;
      pops[i].end_ps += d_ps;
    end
    line_free_ps += d_ps;
  endfunction

  // the PTP time stepped by d_ps while the line runs on: the frames not yet sent are on
  // the line d_ps later in PTP time
  function void shift_time(longint d_ps);
    for (int i = (li > 0) ? li - 1 : 0; i < pops.size(); i++) begin
      pops[i].start_ps += d_ps;
      pops[i].data_end_ps += d_ps;
      pops[i].end_ps += d_ps;
    end
    line_free_ps += d_ps;
  endfunction

  function void drive_line();
    longint t = vif.now_ps;
    while (li < pops.size() && pops[li].data_end_ps <= t) li++;
    vif.line_beat <= 1'b0;
    vif.line_sof  <= 1'b0;
    vif.line_eof  <= 1'b0;
    vif.line_cls  <= 3'd0;
    vif.line_kind <= 3'd0;
    if (li < pops.size() && pops[li].start_ps <= t) begin
      vif.line_beat <= 1'b1;
      vif.line_kind <= pops[li].ctrl ? LINE_KIND_CTRL : !pops[li].mpk ? LINE_KIND_EXPRESS :
          pops[li].cont ? LINE_KIND_CONT : LINE_KIND_START;
      vif.line_cls  <= 3'(pops[li].cls);
      vif.line_sof  <= t < pops[li].start_ps + vif.cyc_ps;
      vif.line_eof  <= t + vif.cyc_ps >= pops[li].data_end_ps;
    end
  endfunction

  // the MAC merge's status toward the selector (the MAC merge test's line model)
  virtual function void drive_merge();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        for (int c = 0; c < NC; c++) refill[c] = 0;
        eng_busy[0] = 0;
        eng_busy[1] = 0;
      end else begin
        for (int c = 0; c < NC; c++) if (refill[c] > 0) refill[c]--;
        for (int e = 0; e < 2; e++) if (eng_busy[e] > 0) eng_busy[e]--;
        // a pop is a request taken: valid and ready (the queue manager's handshake)
        if (vif.deq_e_valid && vif.deq_e_ready) take(int'(vif.deq_e_class), 1'b0);
        if (vif.deq_p_valid && vif.deq_p_ready) take(int'(vif.deq_p_class), 1'b1);
      end
      drive_status();
      drive_line();
      drive_merge();
    end
  endtask
endclass
