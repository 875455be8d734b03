// Expected statistics counters, written from the architecture's counter index (section
// "Statistics unit vg_stat_top") and IEEE 802.3 Clause 30 / RMON etherStatsTable: one
// 64-bit count per index (64 x bank + n), kept per event from the transactions the model
// sees: frames sent on the line (the host's and the block's own MAC control frames), frames
// the far end or the loopback delivers to the RX MAC, the classifier's decision on each,
// the queue manager's discards and the PCS events a test injects.
// Rules taken (Clause 30): FramesReceivedOK excludes FCS, length, too-long, too-short and
// PHY errors; FrameCheckSequenceErrors counts bad-FCS frames of 64..max octets only;
// FrameTooLongErrors counts every frame over the maximum (good or bad FCS); MAC control
// frames count in the frame, octet and multicast counters like any good frame; the size
// histograms count every frame, good or bad, by its length on the line (octet counters
// too: destination address to FCS, as the architecture fixes them), a frame over the
// maximum in the last bin, a runt in none (RMON's ranges start at 64). Counters that the
// model cannot know exactly (idle columns, PCS events at start-up) are checked by
// difference with stated tolerances by the test.
class vg_stat_model;
  // banks
  localparam int BANK_EMAC = 0;
  localparam int BANK_PMAC = 1;
  localparam int BANK_CLASS = 2;
  localparam int BANK_PORT = 3;
  // MAC bank, n
  localparam int TX_OK = 0;
  localparam int TX_OCTETS = 1;
  localparam int TX_MCAST = 2;
  localparam int TX_BCAST = 3;
  localparam int TX_MAC_ERR = 4;
  localparam int TX_CTRL = 5;
  localparam int TX_PAUSE = 6;
  localparam int RX_OK = 7;
  localparam int RX_OCTETS = 8;
  localparam int RX_MCAST = 9;
  localparam int RX_BCAST = 10;
  localparam int RX_FCS_ERR = 11;
  localparam int RX_LEN_ERR = 12;
  localparam int RX_TOO_LONG = 13;
  localparam int RX_PHY_ERR = 14;
  localparam int RX_CTRL = 15;
  localparam int RX_UNSUP_OP = 16;
  localparam int RX_PAUSE = 17;
  localparam int RX_UNDERSIZE = 18;
  localparam int RX_FRAGMENT = 19;
  localparam int RX_OVERSIZE = 20;
  localparam int RX_JABBER = 21;
  localparam int RMON_MAX_LEN = 1518;  // RFC 2819: oversize and jabber over 1518 octets
  localparam int RX_HIST = 22;  // 22..28
  localparam int TX_HIST = 29;  // 29..35
  localparam int RX_ALL_OCTETS = 36;
  localparam int RX_ALL_PKTS = 37;
  localparam int MAC_BANK_N = 38;
  // class bank, n = 4c + k
  localparam int CLS_TX_FRAMES = 0;
  localparam int CLS_TX_OCTETS = 1;
  localparam int CLS_RX_FRAMES = 2;
  localparam int CLS_RX_OCTETS = 3;
  localparam int CLS_TX_OVERRUN = 32;  // + c: TransmissionOverrun
  localparam int CLS_MAX_SDU_DROP = 40;  // + c: max-SDU drops
  localparam int CLASS_BANK_N = 48;
  // port bank, n
  localparam int P_TXD_LEN = 0;  // 0..4 TX discards by reason
  localparam int P_TX_FAULT_DROP = 5;
  localparam int P_RX_FILTERED = 6;
  localparam int P_RX_DROP_ROOM = 7;
  localparam int P_RX_DROP_BAD = 8;
  localparam int P_RX_LEN_DISCARD = 9;
  localparam int P_PCS_ERR_BLOCKS = 10;
  localparam int P_PCS_BAD_SH = 11;
  localparam int P_PCS_LOCK_LOSS = 12;
  localparam int P_PCS_HI_BER = 13;
  localparam int P_MM_ASSY_ERR = 14;
  localparam int P_MM_FRAG_TX = 18;
  localparam int P_MM_HOLD = 19;
  localparam int P_IDLE_INS = 20;
  localparam int P_IDLE_DEL = 21;
  localparam int P_MM_VERIFY_RESTART = 22;
  localparam int P_MM_REASM_CLOSED = 23;
  localparam int P_TAS_RESTEP = 24;
  localparam int P_FEC_CORR = 25;  // reserved, reads 0
  localparam int P_FEC_UNCORR = 26;  // reserved, reads 0
  localparam int PORT_BANK_N = 27;
  // reasons
  localparam int TXD_LEN = 0;
  localparam int TXD_KEEP = 1;
  localparam int TXD_DEST = 2;
  localparam int TXD_ROOM = 3;
  localparam int TXD_CT = 4;
  localparam int RXQ_QUEUED = 0;
  localparam int RXQ_FILTERED = 1;
  localparam int RXQ_ROOM = 2;
  localparam int RXQ_BAD = 3;

  longint unsigned cnt[256];
  int max_frame_len = 1518;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (cnt[i]) cnt[i] = 0;
  endfunction

  static function int idx(int bank, int n);
    return 64 * bank + n;
  endfunction

  // Every index the architecture defines.
  static function bit defined(int i);
    int b = i / 64, n = i % 64;
    if (b <= BANK_PMAC) return n < MAC_BANK_N;
    if (b == BANK_CLASS) return n < CLASS_BANK_N;
    return n < PORT_BANK_N;
  endfunction

  // The defined indices this model counts: not the transmission overruns, max-SDU drops
  // and port events 22..24 (their tests compute those counts themselves).
  static function bit modelled(int i);
    int b = i / 64, n = i % 64;
    if (!defined(i)) return 0;
    if (b == BANK_CLASS) return n < CLS_TX_OVERRUN;
    if (b == BANK_PORT) return n < P_MM_VERIFY_RESTART || n > P_TAS_RESTEP;
    return 1;
  endfunction

  static function string name_of(int i);
    string mac[MAC_BANK_N] = '{
        "FramesTransmittedOK",
        "OctetsTransmittedOK",
        "MulticastFramesXmittedOK",
        "BroadcastFramesXmittedOK",
        "FramesLostDueToIntMACXmitError",
        "MACControlFramesTransmitted",
        "PAUSE/PFC frames transmitted",
        "FramesReceivedOK",
        "OctetsReceivedOK",
        "MulticastFramesReceivedOK",
        "BroadcastFramesReceivedOK",
        "FrameCheckSequenceErrors",
        "InRangeLengthErrors",
        "FrameTooLongErrors",
        "SymbolErrorDuringCarrier",
        "MACControlFramesReceived",
        "UnsupportedOpcodesReceived",
        "PAUSE/PFC frames received",
        "etherStatsUndersizePkts",
        "etherStatsFragments",
        "etherStatsOversizePkts",
        "etherStatsJabbers",
        "RX 64",
        "RX 65..127",
        "RX 128..255",
        "RX 256..511",
        "RX 512..1023",
        "RX 1024..1518",
        "RX 1519..max",
        "TX 64",
        "TX 65..127",
        "TX 128..255",
        "TX 256..511",
        "TX 512..1023",
        "TX 1024..1518",
        "TX 1519..max",
        "etherStatsOctets",
        "etherStatsPkts"
    };
    string port[PORT_BANK_N] = '{
        "TX discards length",
        "TX discards TKEEP",
        "TX discards TDEST",
        "TX discards room",
        "TX cut-through errors",
        "TX link-fault drops",
        "RX filtered",
        "RX dropped for room",
        "RX dropped bad",
        "RX length-error discards",
        "PCS errored blocks",
        "PCS bad sync headers",
        "PCS lock losses",
        "PCS hi_ber",
        "MACMergeFrameAssErrorCount",
        "MACMergeFrameSmdErrorCount",
        "MACMergeFrameAssOkCount",
        "MACMergeFragCountRx",
        "MACMergeFragCountTx",
        "MACMergeHoldCount",
        "idle columns inserted",
        "idle columns deleted",
        "MAC merge verification restarts",
        "RX reassemblies closed",
        "schedule re-anchors",
        "FEC corrected blocks (reserved)",
        "FEC uncorrected blocks (reserved)"
    };
    int b = i / 64, n = i % 64;
    case (b)
      BANK_EMAC: return {"eMAC ", mac[n]};
      BANK_PMAC: return {"pMAC ", mac[n]};
      BANK_CLASS: begin
        string k[4] = '{"TX frames", "TX octets", "RX frames queued", "RX octets queued"};
        if (n >= CLS_MAX_SDU_DROP) return $sformatf("class %0d max-SDU drops", n % 8);
        if (n >= CLS_TX_OVERRUN) return $sformatf("class %0d TransmissionOverrun", n % 8);
        return $sformatf("class %0d %s", n / 4, k[n%4]);
      end
      default:   return port[n];
    endcase
  endfunction

  function void inc(int bank, int n, longint unsigned by = 1);
    cnt[idx(bank, n)] += by;
  endfunction

  // Histogram bin of a length (octets with the FCS): 0..6, or -1 under 64.
  function int hist_bin(int n);
    if (n < 64) return -1;
    if (n == 64) return 0;
    if (n <= 127) return 1;
    if (n <= 255) return 2;
    if (n <= 511) return 3;
    if (n <= 1023) return 4;
    if (n <= 1518) return 5;
    return 6;
  endfunction

  static function bit is_bcast(const ref byte unsigned d[$]);
    if (d.size() < 6) return 0;
    for (int i = 0; i < 6; i++) if (d[i] != 8'hFF) return 0;
    return 1;
  endfunction

  static function bit is_mcast(const ref byte unsigned d[$]);
    return d.size() >= 6 && d[0][0] && !is_bcast(d);
  endfunction

  // A frame the block sent on the line (octets with the FCS). err: ended with /E/.
  function void tx_frame(const ref byte unsigned d[$], input int cls, bit ctrl, bit pause,
                         bit pmac = 0, bit err = 0);
    int b = pmac ? BANK_PMAC : BANK_EMAC;
    int n = d.size();
    int h = hist_bin(n);
    if (h >= 0) inc(b, TX_HIST + h);
    if (err) begin
      inc(b, TX_MAC_ERR);
      return;
    end
    inc(b, TX_OK);
    inc(b, TX_OCTETS, n - 18);  // data and pad octets (IEEE 802.3 Clause 30)
    if (is_mcast(d)) inc(b, TX_MCAST);
    if (is_bcast(d)) inc(b, TX_BCAST);
    if (ctrl) inc(b, TX_CTRL);
    if (pause) inc(b, TX_PAUSE);
    // a MAC control frame counts in no class (statistics unit page, "Class bank")
    if (ctrl) return;
    inc(BANK_CLASS, 4 * cls + CLS_TX_FRAMES);
    inc(BANK_CLASS, 4 * cls + CLS_TX_OCTETS, n);
  endfunction

  // A host frame the queue manager discarded, by reason.
  function void tx_discard(int reason);
    inc(BANK_PORT, P_TXD_LEN + reason);
  endfunction

  // A host frame dropped for a link fault (not sent).
  function void tx_fault_drop();
    inc(BANK_PORT, P_TX_FAULT_DROP);
  endfunction

  // The RX MAC's record of a frame (octets with the FCS as on the line; flags from the
  // receive model): good FCS, PHY error, length error, MAC control kind.
  // ctrl: Length/Type 0x8808 with a good FCS; acted: a PAUSE/PFC frame acted on;
  // unsup: a MAC control frame with an unsupported opcode.
  function void rx_frame(const ref byte unsigned d[$], input bit fcs_good, bit phy_err, bit len_err,
                         bit ctrl, bit acted, bit unsup, bit pmac = 0);
    int b = pmac ? BANK_PMAC : BANK_EMAC;
    int n = d.size();
    // the maximum length allows 4 more octets behind an 802.1Q tag
    int lim = max_frame_len + ((n >= 14 && d[12] == 8'h81 && d[13] == 8'h00) ? 4 : 0);
    bit runt = n < 64;
    bit over = n > lim;
    // RFC 2819 ("etherStatsOversizePkts", "etherStatsJabbers"): longer than 1518 octets
    // (excluding framing bits, including the FCS), whatever the configured maximum or tag,
    // oversize when otherwise well formed, a jabber with a bad FCS (a PHY error counts as
    // one); a frame over the configured maximum (4 more with a tag) is a FrameTooLongError
    // (IEEE 802.3 Clause 30, aFrameTooLongErrors). The record's length is the length as
    // received, saturating at its 16383. fcs_good is false for a frame with a PHY error, so
    // a runt ended by /E/ is a fragment, not an undersize frame (not otherwise well formed).
    bit long = n > RMON_MAX_LEN;
    int nc = (n > 16383) ? 16383 : n;
    int h = hist_bin(nc);
    inc(b, RX_ALL_PKTS);
    inc(b, RX_ALL_OCTETS, nc);
    if (h >= 0) inc(b, RX_HIST + h);
    if (runt && fcs_good) inc(b, RX_UNDERSIZE);
    if (runt && !fcs_good) inc(b, RX_FRAGMENT);
    if (long && fcs_good && !phy_err) inc(b, RX_OVERSIZE);
    if (long && !(fcs_good && !phy_err)) inc(b, RX_JABBER);
    if (over) inc(b, RX_TOO_LONG);
    if (!runt && !over && !fcs_good && !phy_err) inc(b, RX_FCS_ERR);
    if (phy_err) inc(b, RX_PHY_ERR);
    if (len_err && !runt && !over && fcs_good && !phy_err) inc(b, RX_LEN_ERR);
    if (!runt && !over && fcs_good && !phy_err && !len_err) begin
      inc(b, RX_OK);
      inc(b, RX_OCTETS, n - 18);  // data and pad octets (IEEE 802.3 Clause 30)
      if (is_mcast(d)) inc(b, RX_MCAST);
      if (is_bcast(d)) inc(b, RX_BCAST);
    end
    if (ctrl && !runt && !over && fcs_good && !phy_err) begin
      inc(b, RX_CTRL);
      if (unsup) inc(b, RX_UNSUP_OP);
      if (acted) inc(b, RX_PAUSE);
    end
  endfunction

  // The classifier's decision on a frame. n: the octets stored for the host (architecture,
  // "Statistics unit": the per-class RX octets queued), that is the length of the frame
  // the host receives: cut at the maximum length for an oversize frame, cut at the error
  // block for a frame with /E/, without the FCS where MAC_CTRL.FCS_STRIP removes it.
  function void rx_queue(int cls, int n, int reason);
    case (reason)
      RXQ_QUEUED: begin
        inc(BANK_CLASS, 4 * cls + CLS_RX_FRAMES);
        inc(BANK_CLASS, 4 * cls + CLS_RX_OCTETS, n);
      end
      RXQ_FILTERED: inc(BANK_PORT, P_RX_FILTERED);
      RXQ_ROOM:     inc(BANK_PORT, P_RX_DROP_ROOM);
      default:      inc(BANK_PORT, P_RX_DROP_BAD);
    endcase
  endfunction

  // A frame with a length error discarded because MAC_CTRL.LEN_CHK_DROP is set.
  function void rx_len_discard();
    inc(BANK_PORT, P_RX_LEN_DISCARD);
  endfunction
endclass
