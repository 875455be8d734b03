// rxmac_frame: one item sent on the XGMII to the RX MAC: the frame octets after the SFD
// (FCS included when built with one), how it starts (good start on lane 0 or 4, a bad
// preamble or SFD, a control bit in the preamble, or /S/ on a lane that is not a start) and
// how it ends (/T/, another control character replacing an octet, or the next frame's /S/
// with no /T/), the configuration in force at its start, and the expectation that
// rxmac_model fills in.
class rxmac_frame;
  typedef enum int {
    END_T,
    END_CTRL,
    END_START
  } end_e;
  typedef enum int {
    ST_GOOD,
    ST_BAD_PRE,
    ST_BAD_SFD,
    ST_BAD_CTRL,
    ST_NONSTART,
    ST_SMD_S,  // preemptable start: SMD-S in place of the SFD
    ST_SMD_C,  // continuation: SMD-C and a fragment count in octets 6 and 7
    ST_SMD_V  // verify: SMD-V in place of the SFD
  } start_e;
  // expected counter of the frame
  typedef enum int {
    CNT_NONE,
    CNT_OK,
    CNT_FCS,
    CNT_RUNT,
    CNT_OVER,
    CNT_PHY
  } cnt_e;

  int id;
  int seg;  // reset segment of the test
  bit ignore;  // cut by a reset: no expectation
  byte unsigned data[$];
  start_e start_kind = ST_GOOD;
  int start_lane = -1;  // -1: first column boundary; 0 or 4 forced; 1..7 for ST_NONSTART
  int gap_before = 12;  // idle octets before /S/ at least
  end_e end_kind = END_T;
  int ctrl_pos = -1;  // END_CTRL: index of the octet replaced by ctrl_code
  byte unsigned ctrl_code = 8'hFE;
  // configuration at the start of the frame
  bit rx_en = 1'b1;
  int max_len = 1518;
  bit strip = 1'b0;
  // filled by the driver: position of /S/ in the octet stream (word = pos / 8)
  longint s_pos;
  // expectation (rxmac_model)
  bit exp_deliver;
  byte unsigned exp_data[$];
  int exp_len;
  bit [8:0] exp_stat;
  cnt_e exp_cnt;
  int rcv;  // octets received before the end
  // expected frame record (statistics): sent, length, flags 0..5 (FCS error, undersize,
  // fragment, oversize, jabber, PHY error)
  bit exp_rec;
  int exp_rec_len;
  bit [5:0] exp_rec_flags;

  // n octets in total; with fcs the last 4 are a good FCS of the first n - 4.
  function void fill(int n, bit fcs = 1'b1, bit vlan = 1'b0);
    int m = (fcs && n >= 4) ? n - 4 : n;
    data.delete();
    for (int i = 0; i < m; i++) data.push_back(8'($urandom));
    // Random octets 12-13 must not form the 802.1Q TPID by chance.
    if (m >= 14) begin
      if (vlan) begin
        data[12] = 8'h81;
        data[13] = 8'h00;
      end else if (data[12] == 8'h81 && data[13] == 8'h00) begin
        data[13] = 8'h01;
      end
    end
    if (fcs && n >= 4) rxmac_crc::append_fcs(data);
  endfunction

  function string describe();
    return $sformatf(
        "frame %0d: %0d octets, start %s lane %0d, end %s pos %0d, rx_en %0d max %0d strip %0d",
        id,
        data.size(),
        start_kind.name(),
        s_pos % 8,
        end_kind.name(),
        ctrl_pos,
        rx_en,
        max_len,
        strip
    );
  endfunction
endclass
