// txfr_frame: one frame sent to the TX framer on the mac_* stream (EXPRESS, final), with
// the cycles at which the driver presented its sof beat and moved its first and last beat,
// and its expected line octets after /S/ (preamble, SFD, payload, zero pad to 60 octets
// when padding is enabled, FCS from zlib crc32 or four /E/ when err is set on eof).
class txfr_frame;
  int id;
  int seg;
  byte unsigned payload[$];
  bit err;
  bit pad_en;
  bit [2:0] cls;
  bit tsreq;
  bit [7:0] tsid;
  longint present_cyc = -1;  // cycle the sof beat was first presented
  longint sof_cyc = -1;  // cycle the sof beat moved
  longint eof_cyc = -1;  // cycle the eof beat moved
  bit cut;  // reset while the frame was in the driver
  bit dropped;  // not on the line (fault discard)
  txfr_line_frame line;  // matched line frame

  function void fill(int n, bit vlan = 1'b0);
    payload.delete();
    for (int i = 0; i < n; i++) payload.push_back(8'($urandom));
    if (n >= 14) begin
      if (vlan) begin
        payload[12] = 8'h81;
        payload[13] = 8'h00;
      end else if (payload[12] == 8'h81 && payload[13] == 8'h00) begin
        payload[13] = 8'h01;
      end
    end
    cls   = 3'($urandom);
    tsreq = 1'($urandom);
    tsid  = 8'($urandom);
  endfunction

  function int beats();
    return (payload.size() + 7) / 8;
  endfunction

  // Frame octets with padding, without the FCS.
  virtual function void padded(ref byte unsigned q[$]);
    q = payload;
    if (pad_en) while (q.size() < 60) q.push_back(8'h00);
  endfunction

  // Octets of the frame's statistics record: destination address to FCS, pad included.
  virtual function int line_len();
    byte unsigned q[$];
    padded(q);
    return q.size() + 4;
  endfunction

  // Frames counted from the statistics records when the frame ends without error.
  virtual function int frames_counted();
    return 1;
  endfunction

  // Adds this frame to the expected record counts (frames and octets sent OK); pend holds
  // the octets of an open preemptable frame's earlier fragments.
  virtual function void count(ref longint pend, ref longint fr, ref longint by);
    if (!err) begin
      fr += frames_counted();
      by += line_len();
    end
  endfunction

  // Expected octets after /S/ up to /T/ (excluded), with their control bits.
  virtual function void expected(ref byte unsigned d[$], ref bit c[$]);
    byte unsigned q   [$];
    int unsigned  fcs;
    d.delete();
    c.delete();
    repeat (6) begin
      d.push_back(8'h55);
      c.push_back(1'b0);
    end
    d.push_back(8'hD5);
    c.push_back(1'b0);
    padded(q);
    foreach (q[i]) begin
      d.push_back(q[i]);
      c.push_back(1'b0);
    end
    fcs = rxmac_crc::crc32(q);
    for (int j = 0; j < 4; j++) begin
      d.push_back(err ? 8'hFE : fcs[8*j+:8]);
      c.push_back(err);
    end
  endfunction

  function string describe();
    return $sformatf(
        "frame %0d (%0d octets, err %0d, pad %0d, sof presented %0d moved %0d)",
        id,
        payload.size(),
        err,
        pad_en,
        present_cyc,
        sof_cyc
    );
  endfunction
endclass
