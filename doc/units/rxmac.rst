=======================
RX MAC ``vg_rxmac_top``
=======================

Folder ``rtl/rxmac``, file list ``rtl/rxmac/rxmac.f``. The ports are those of "RX MAC" in
the architecture specification, with the additions of "Interfaces of the TSN features",
"RX MAC", plus the core clock and reset ``clk_core_i``, ``rst_core_ni``. Everything runs
in the core domain: one XGMII word from the rate adapter in every cycle, an internal frame
stream out with no back-pressure and two frame contexts (``rx_ctx_o``: 0 express, 1
preemptable). The receive side of the MAC Merge sublayer (IEEE 802.3, Clause 99, "MAC
Merge sublayer": SMD and frag_count encodings, receive processing) is in this unit.

Structure
=========

::

  xgmii_rx*_i -> s1 -> [start detect, SMD decode, align, first control lane]  -> s2
              -> [mPacket tracker: end, length cut, tag, budget across fragments] -> s3
              -> CRC-32 (init, or the state of the preemptable frame)
              -> [hold: eof placement, CRC strip, last 4 octets]                 -> s4
              -> [emit]                                                          -> s5
              -> [merge: FCS/mCRC result, route, counts, realign context 1]      -> s6
                 = rx_*_o                                                           ->
                 counters

=====================  ================================================================
module                 function
=====================  ================================================================
``vg_rxmac_align``     s1 input register, /S/ + preamble + SFD/SMD decode on lane 0 and
                       lane 4 (kind, SMD frame count, fragment count), bad starts,
                       offset-4 realignment (2-way column mux), first control lane and
                       /T/ of the aligned word (s2)
``vg_rxmac_track``     mPacket state, octet count against ``cfg_max_frame_len_i`` (+4
                       with a tag), end rules, 802.1Q tag; octet budget and tag of the
                       preemptable frame kept across its fragments; past a cut, the
                       octets to the line end for the CRC only, counted; one s3 word
                       per aligned word
``vg_rxmac_emit``      CRC-32 (``vg_crc32_d64_next`` with its own state register and the
                       state load of a continuation) over the s3 words, hold register
                       (s4), emit register (s5), CRC strip, last 4 octets of an
                       mPacket, verify shape (60 zero octets), zero-octet mPackets
``vg_rxmac_merge``     FCS/mCRC result, route of each mPacket (context 0, context 1,
                       discard), frame and fragment count checks, realignment and
                       reassembly of context 1, FCS put back, error ends, verify and
                       respond events, the four MAC merge events, output register (s6)
``vg_rxmac_cnt``       the five 32-bit frame counters
``vg_rxmac_stat``      the RX frame record to the statistics unit (length as received,
                       oversize or jabber)
``vg_rxmac_fc``        MAC control decode, pause quanta timers, Length/Type check and
                       the discard flag on the merge output (s6, combinational on eof)
``vg_rxmac_top``       wiring; bad starts gated by ``cfg_rx_en_i``
=====================  ================================================================

Frame start
===========

A start is a word (or, for /S/ on lane 4, lanes 4-7 of one word and lanes 0-3 of the
next) with control bits ``0000_0001`` holding:

==========================================  ==========================  ====================
octets 0..7                                 kind (``VG_MM_KIND_*``)     frame
==========================================  ==========================  ====================
/S/, 0x55 x 6, 0xD5 (SFD)                   ``EXPRESS``                 express frame
/S/, 0x55 x 6, SMD-S0..S3                   ``START``                   preemptable start
/S/, 0x55 x 6, SMD-V or SMD-R               ``VERIFY`` or ``RESPOND``   verify or respond
/S/, 0x55 x 5, SMD-C0..C3, fragment count   ``CONT``                    continuation
==========================================  ==========================  ====================

/S/ on lane 0 or 4 with anything else (another octet, a control bit set) is a bad start:
no frame starts, and the PHY error counter counts it (while ``cfg_rx_en_i``; an unknown SMD
value with ``cfg_pmac_en_i`` goes to the SMD error counter instead, below); the words up
to the next good start are ignored. /S/ on other lanes is not a start (inside a frame it is
a control character, below). Only one of the two candidates can match in a cycle (lane 0
is /S/ for one and a preamble octet for the other).

SMD-S\ *n* and SMD-C\ *n* carry the frame count *n* (0..3), the fragment count octet of a
continuation its count 0..3 (codes in ``vg_mac.vh``; IEEE 802.3, Clause 99, "SMD and
frag_count encodings"). /S/ with six preamble octets and any other octet, or with five
preamble octets, SMD-C and an unknown fragment count octet (an unknown SMD value) is a bad
start: while ``cfg_pmac_en_i`` it is an SMD error (``evt_mm_smd_err_o``)
(aMACMergeFrameSmdErrorCount counts unknown SMD values), otherwise as a PHY error like
every other bad start. How each kind is received is in "MAC merge receive" below.

Alignment
=========

A start on lane 4 sets the offset to 4: each aligned word is then lanes 4-7 of one input
word followed by lanes 0-3 of the next, so the first aligned word after the start begins
with the destination address. The offset changes only at a start; the aligned word of the
cycle in which a start is found still uses the old offset (it may hold the end of the
previous frame). The aligned stream has one word per cycle; lanes 0-3 of an offset-4 word
arrive one cycle later than for offset 0.

Frame end and error rules
=========================

On each aligned word of a frame the first control lane ``p`` (0..7, or none) decides:

* no control lane: eight frame octets, the frame goes on;
* /T/ on lane ``p``: the frame ends with the ``p`` octets before it (``p`` = 0: the
  previous word held the last octet);
* any other control character on lane ``p`` (/E/, /I/, /S/, an ordered set, a reserved
  code): the frame ends there with ``VG_RX_STAT_PHY_ERR``; the ``p`` octets before it are
  delivered. A start found while a frame is open is such a case: its /S/ is a control lane
  of the old frame's last aligned word, so the old frame ends in the same cycle as the new
  one starts.
* Length: ``cfg_max_frame_len_i`` (FCS included, sampled at the start) minus the octets
  so far is the room left; a frame whose octets 12-13 are the 802.1Q TPID gets 4 octets
  more (a tagged 1522-octet frame is not oversize at the default 1518). For a preemptable
  frame the room is kept across its fragments (the mCRC octets are not frame octets). A
  word with more octets than the room is cut to the room: the delivered frame ends there
  with ``VG_RX_STAT_OVERSIZE``. The rest of the frame on the line, up to its first
  control character (its line end), is not delivered, but its octets go on into the CRC
  and are counted, and the cut frame's eof beat waits in the hold register until the
  line end (below). A frame of exactly the maximum is not oversize.
* ``VG_RX_STAT_RUNT``: fewer than 64 octets received, FCS included.
* ``VG_RX_STAT_FCS_ERR``: the CRC-32 state after every octet received (FCS included) is
  not ``VG_CRC32_RESIDUE``. For a cut frame that is every octet up to its line end, beyond
  the cut too, so the flag tells a frame over the maximum with a good FCS from one with a
  bad FCS. It is reported for every frame, also the PHY-error ones, whose last octets are
  not an FCS.
* ``VG_RX_STAT_PHY_ERR`` on a cut frame: its line end is a control character other than
  /T/ (or a new /S/ with no /T/).
* ``VG_RX_STAT_VLAN``: octets 12-13 are the 802.1Q TPID 0x8100.
* A frame that ends before its first octet (/T/ or /E/ right after the SFD) delivers no
  beat; it is counted (runt, or PHY error).

Counters: each frame delivered without ``VG_RX_STAT_REASM_ERR`` (express, or a completed
preemptable frame) increments exactly one counter, the first of: PHY error, oversize,
runt, FCS error, good (``cnt_rx_ok_o``); an express frame that delivers no beat (no octet,
or at most 4 with the FCS strip) is counted likewise (runt, or PHY error). Bad starts add to ``cnt_rx_phy_err_o`` (unknown
SMD values with ``cfg_pmac_en_i``: to ``evt_mm_smd_err_o``). Preemptable frames that end
in a reassembly error, verify and respond mPackets and
discarded mPackets are counted in the MAC merge events only.

``cfg_rx_en_i``, ``cfg_max_frame_len_i`` and ``cfg_fcs_strip_i`` are sampled when a frame
starts; a frame in progress finishes under the values of its start. While ``cfg_rx_en_i``
is low no frame starts and nothing is counted. ``cfg_max_frame_len_i`` must be 64 or more.

End of frame, FCS check and FCS strip
=====================================

The CRC runs on the s3 words (registered inputs, one beat per cycle, ``init`` on the first
word of the frame); its state one cycle after the frame's last s3 word is the frame's
result. A full word cannot leave before the next word is seen: that word may end the
frame with no octet, or, with the FCS stripped, hold only FCS octets. So every full beat
waits one cycle in the hold register (s4) and leaves when the next s3 word arrives:

==========================  ===============================  ============================
next s3 word                held full beat                   next word
==========================  ===============================  ============================
8 octets, frame goes on     leaves, not eof                  held
end, 0 octets               leaves as eof (strip: 4 octets)  -
end, n = 1..4 octets        no strip: leaves, not eof        no strip: held as eof, n
                            strip: leaves as eof, 4 + n      strip: dropped (all FCS)
end, n = 5..7 octets        leaves, not eof                  held as eof, n (strip: n - 4)
==========================  ===============================  ============================

A frame of one word with ``n`` octets is held as eof with ``n`` (strip and ``n`` > 4:
``n`` - 4). With the strip, an express frame of at most 4 octets consists of FCS octets
only: it delivers no beat (the classifier never sees it) and ends like a frame without an
octet (``zero_o``): it is counted as a runt (or a PHY error) and has its frame record
(below). ``rx_len_o`` is the delivered length: the octets received, minus 4 when the FCS
was stripped.

Cut frames. A frame cut at the maximum is never stripped: its FCS is beyond the cut, so
it delivers every octet up to the cut, ``rx_len_o`` = ``cfg_max_frame_len_i`` (+4 with a
tag), with the FCS strip on or off. Its eof beat (the word holding the maximum's last
octet, or the full held beat before a cut word of no octet) stays in the hold register
while the tracker sends the rest of the frame to the CRC only, and leaves one cycle after
the line end's s3 word, through the late path below, so its ``VG_RX_STAT_FCS_ERR`` is the
result over every octet received; a PHY error of the line end is added to its status. A
word that holds both the cut and the line end ends both at once (no wait). The next
frame can start right after the line end, as after any frame.

The CRC result is computed in s5 from the CRC state and goes with the s5 beat to the
merge. An eof beat that leaves the hold register in the cycle of its end word reaches s5
one cycle after the end word, when the CRC state is the mPacket's result; an eof beat held
after its end word reaches s5 a cycle later, when the CRC may already run on the next
mPacket (its first word can follow the end word directly), so it takes a copy of the
results registered in the cycle before. Two results: FCS good (state
``VG_CRC32_RESIDUE``) and mCRC good (the residue after data and a good mCRC,
``VG_CRC32_RESIDUE`` XOR the CRC of ``VG_MCRC_XOR`` from state 0, 0xBE2612FF; the mCRC is
the FCS value of the octets so far XOR ``VG_MCRC_XOR``, octet 0 in bits [7:0]).

The last 4 octets of every SMD-S, SMD-C, SMD-V and SMD-R mPacket are always removed in
the hold stage as for an FCS strip (they are an mCRC, or the FCS of a completed frame,
which the merge puts back unless ``cfg_fcs_strip_i``) and are taken from the end word and
lanes 4-7 of the previous word (the hold register) as ``rx_tail_o``. For an SMD-S or SMD-C
mPacket they are also kept as the state the next continuation starts from:
``~(mCRC ^ VG_MCRC_XOR)`` is the CRC state after the frame's octets so far when the mCRC
is good (when it is not, the reassembly is discarded and the value is never used). The
first word of an SMD-C mPacket loads that state instead of ``VG_CRC32_INIT``; express
frames between fragments do not touch it. ``vg_crc32_d64_next`` is the next-state logic of
the common CRC cell without its register, so the emit stage holds its own state register
with this load.

Beats of an mPacket leave on consecutive cycles: every beat spends exactly one cycle in
s4, but the eof beat of a cut frame, which waits there for the line end.

MAC merge receive
=================

``vg_rxmac_merge`` follows each mPacket from its sof beat (kind, frame count and
fragment count on every beat) and decides its route:

=====================================  ====================================================
mPacket at its sof beat                route and counters
=====================================  ====================================================
SFD (express)                          context 0, unchanged
SMD-S, ``cfg_pmac_en_i``               opens the preemptable frame on context 1 (a frame
                                       still open is first ended in error, below)
SMD-S or SMD-C, ``cfg_pmac_en_i`` = 0  discarded, ``evt_mm_smd_err_o`` + 1
SMD-C, no open frame                   discarded, ``evt_mm_smd_err_o`` + 1
SMD-C, frame count differs from the    the open frame ends in error, the mPacket is
SMD-S or fragment count not the next   discarded
SMD-C, counts match                    appended to the open frame on context 1
SMD-V, SMD-R                           discarded; ``evt_rx_verify_o`` or
                                       ``evt_rx_respond_o`` when ``cfg_pmac_en_i``, 64
                                       octets, octets 0..59 zero, good mCRC, no PHY error
=====================================  ====================================================

Every SMD-C mPacket received while ``cfg_pmac_en_i`` pulses ``evt_mm_frag_rx_o``
(aMACMergeFragCountRx), whatever its outcome. The first SMD-C of a frame carries
fragment count 0, each further one the next count modulo 4.

At the eof beat of a fragment on context 1:

* good FCS, no PHY error, not cut, and (for an SMD-C fragment) at least 64 octets: the
  frame is complete. Its last beats leave with the FCS put back unless ``cfg_fcs_strip_i``
  (sampled at the SMD-S), ``rx_len_o`` the whole frame, ``rx_stat_o`` the fragment's
  status (an unfragmented SMD-S frame may be a runt); ``evt_mm_assy_ok_o``
  (aMACMergeFrameAssOkCount) + 1 when it had at least one SMD-C fragment. It is counted in
  the five frame counters like an express frame.
* good mCRC, no PHY error, not cut, at least 64 octets: the frame stays open; the
  fragment's octets that do not fill a beat wait for the next fragment.
* anything else: the frame ends in error.

A frame ends in error also when SMD-S arrives while it is open, on a mismatching SMD-C, on
a zero-octet SMD-S or SMD-C, when ``rs_fault_i`` (link fault: the PCS sends Local Fault
while block lock is lost or hi_ber) or a low ``cfg_pmac_en_i`` is seen while it is open,
on the reassembly time-out and on the quiesce close (below).
An error end adds one to ``evt_mm_assy_err_o`` (aMACMergeFrameAssErrorCount) once per frame
and, if some of the frame's beats were delivered, sends one context-1 eof beat of 0
octets with ``VG_RX_STAT_REASM_ERR`` (and the fragment's status bits); the classifier drops
that frame. ``rx_len_o`` of that beat is the octets delivered; beside it the merge gives the
frame record (``rx_undelivered_o``, 0 to 15) the octets it took in for the frame but did not
deliver: the kept octets and, at a fragment's eof, the octets of that ending beat. An error end that waits for a free cycle (a fault) takes the first cycle with
no beat while no mPacket is being received; an SMD-S while open uses the cycle before the
SMD-S's first beat (the merge sees it one cycle ahead from the hold stage).

Realignment. The merge keeps, for context 1, the octets of the open frame that do not fill
a beat (0..7 octets, with their count) and the frame's length so far. Every fragment beat
is appended at that count (a byte shift of the beat by 0..7 octets ORed onto the kept
octets, up to 19 octets with the FCS put back); a full beat leaves, the rest is kept. When
the frame completes, the octets beyond the first beat (up to 11) leave in the next one or
two cycles. Those cycles are free: after a fragment's end word come its /T/, the gap and
the next preamble word, at least two cycles before the next mPacket's first beat when the
gap before the next /S/ is at least 5 octets (the minimum a receiver sees from a sender
that keeps the average gap of 12). The checker ``vg_rxmac_merge_chk`` asserts it.

Reassembly time-out and quiesce close. A preemptable frame whose final fragment never
comes (the partner's pMAC was reset, a fragment was lost) would stay open until the next
SMD-S. ``cfg_reasm_tmo_i`` (register ``RX_REASM_TIMEOUT``, units of 1024 core cycles,
sampled every cycle) bounds it: the merge counts the cycles in which the open frame gets
no beat (``tmo_cnt_q``, 26 bits, cleared while no frame is open, on every beat of the
frame and while one of its fragments is being received, including the wait of a cut
fragment's eof beat for its line end); when the count's upper 16 bits reach
``cfg_reasm_tmo_i`` (that is, after ``cfg_reasm_tmo_i`` x 1024 cycles without a fragment
beat) the frame is closed. ``qsc_reasm_close_i`` (a pulse of the quiesce sequencer at
accept) closes it the same way; with no frame open both do nothing. A close is taken like
a link fault: the error end waits for the first cycle with no beat while no mPacket is
being received (a continuation that arrives first is itself discarded and ends the frame),
then the eof beat of 0 octets with ``VG_RX_STAT_REASM_ERR`` leaves if some of the frame
was delivered, ``evt_mm_assy_err_o`` counts it, and ``evt_reasm_tmo_o`` pulses in the same
cycle (any end of a frame with such a close pending is an error end and raises it once).
0 turns the time-out off, the reset value: a preemptable frame held by the partner's
hold (IEEE 802.1Q, frame preemption, hold and release) may legitimately stay open for as
long as the hold lasts, so only the user knows the bound.

Power control. ``sts_idle_o`` (registered) is high when the input has carried no frame
octet for 10 cycles (the pipeline is empty), no beat, event or error end is in the merge,
no pause quanta timer runs, and no reassembly time-out runs. An open reassembly on its own
does not keep the unit clocked: its state (merge, tracker budget, saved CRC) holds while
the clock is gated, and the next mPacket wakes the unit through the RX activity wake as
any frame does. With ``cfg_reasm_tmo_i`` not 0, an open frame keeps the unit busy, so that
the time-out can run; it is released by the frame's end or close. The quiesce close is
taken only in a cycle in which the unit is clocked: the sequencer must have the RX MAC's
gate open when it pulses ``qsc_reasm_close_i``.

State per context. Context 0: none beyond the beat (express frames pass whole). Context 1
(in the merge): frame open, a beat delivered, SMD-S frame count, next fragment count, FCS
strip, the kept octets and their count, the length so far, the pending error end and
whether it is a time-out or quiesce close, the time-out count; in the
tracker the octet budget and tag; in the emit stage the saved CRC state. Nothing of
context 1 changes while an express frame passes.

MAC control decode, pause timers and Length/Type check (``vg_rxmac_fc``)
========================================================================

Interface in the architecture, "RX MAC: MAC control decode and quanta timers". The unit
watches the merge output (s6). Per context it counts the beats of the frame (saturating
at 5) and loads, each on the beat that carries it, the Length/Type (octets 12-13; behind
an 802.1Q tag octets 16-17) and the opcode (octets 14-15), and, shared by both contexts,
the destination match (01-80-C2-00-00-01 or ``cfg_mac_addr_i``, on beat 0), the
pause_time or class-enable vector (octets 16-17) and the eight PFC times (octets 18-33,
beats 2 to 4). One beat after the length field it registers the frame octets the field
implies (length + 18, + 4 with a tag). The shared fields are read only for a frame acted
on, which has exactly 64 octets: on the preemptable context such a frame is one SMD-S
mPacket (every fragment of a preempted frame has at least 64 octets, IEEE 802.3 Clause 99,
so a 64-octet frame is never preempted) whose beats leave on consecutive cycles, so no
express beat can overwrite its fields before its eof beat (``vg_rxmac_fc_chk`` asserts
it); the opcode, which decides an unsupported opcode on a frame of any length, is kept
per context.

MAC control frames are decoded on both contexts: a PAUSE or PFC frame that the link
partner sends through its preemptable MAC loads the same quanta timers as one through its
express MAC (one MAC Control sublayer, one set of timers), and is consumed or delivered,
counted and flagged alike; its frame record has ``PMAC`` set, so the statistics unit counts
it in the pMAC bank (MACControlFramesReceived, UnsupportedOpcodesReceived, the PAUSE/PFC
frames received; Linux reports pause statistics per MAC, eMAC and pMAC).

On the eof beat, combinationally (no added latency: the stream keeps its 6 cycles):

* ``VG_RX_STAT_MAC_CTRL``: either context, octets 12-13 delivered and equal to 0x8808.
* ``VG_RX_STAT_LEN_ERR``: status bits 0..4 clear, the field at most 1500, the frame at
  least 4 beats, and the octets with the FCS (``rx_len_i``, + 4 when stripped) below the
  implied count, or above it in a frame over 64 octets.
* Acted on: MAC control, good, destination matched, 64 octets with the FCS; PAUSE loads
  all eight timers when ``cfg_fc_rx_pause_en_i``, PFC loads timer ``p`` for vector bit ``p``
  with ``cfg_fc_rx_pfc_en_i[p]``. ``stat_pause_o`` is set when at least one timer loads.
* Unsupported opcode: a good MAC control frame whose opcode is neither 0x0001 nor 0x0101
  (destination and length not required); ``stat_unsup_o``.
* ``rx_drop_o``: MAC control and (``cfg_fc_ctrl_deliver_i`` low or unsupported opcode).

Timers: the load is registered (s7), then each priority's 16-bit quanta and 3-bit cycle
count load (s8: ``sts_fc_paused_o`` = quanta not zero, 2 cycles after the eof beat). The
cycle count steps every cycle while the quanta are not zero and the quanta step down when
it wraps: a load of ``v`` holds its priority paused for exactly ``v`` x 8 cycles, 0 releases
at once and a later load replaces the count. ``fc_pause_o[c]`` is the OR of the paused
priorities that ``cfg_fc_prio_class_i`` maps to ``c``, registered (3 cycles after the eof
beat); ``evt_fc_pause_o`` one cycle after a frame acted on. The fields of a frame are read
by the registered load one cycle after its eof; the next frame's fields arrive at least 3
cycles later (its /T/, preamble and two beats), so they cannot overwrite them first.

Frame record: size classes and frame too long (``vg_rxmac_stat``)
===================================================================

One record per frame to the statistics unit (architecture, "Statistics unit", frame
records), one cycle after its eof beat on the output stream (both contexts; a reassembled
frame once):

* length: the octets as received, destination address to FCS: the delivered length, plus
  4 when the FCS was stripped (the strip setting taken per context at the frame's sof
  beat); for a discarded reassembly the delivered length plus the octets the merge took in
  but did not deliver (``rx_undelivered_o``); for a cut frame that length plus the octets
  beyond the cut
  (``ovs_ext_o`` of the emit stage, held from the cut frame's line end until the next cut
  frame's), saturating at 16383, the record width;
* size classes of RFC 2819 ("Remote Network Monitoring Management Information Base",
  objects etherStatsUndersizePkts, etherStatsFragments, etherStatsOversizePkts and
  etherStatsJabbers), by the record's length against the fixed 1518 octets of the RFC
  (excluding framing bits, including the FCS), whatever ``cfg_max_frame_len_i`` and
  whether the frame is tagged: ``UNDERSIZE`` under 64 octets with a good FCS and otherwise
  well formed (no PHY error: a runt ended by /E/ is no undersize frame, nor a discarded
  reassembly), ``FRAGMENT`` under 64 with a bad FCS or a PHY error (a frame ended by /E/
  carries the PHY's error indication, which the MAC takes as a frame check error, as for a
  jabber below); ``OVERSIZE`` over 1518 with a good FCS (for a cut frame over every octet
  received), no PHY error and no reassembly error,
  ``JABBER`` over 1518 with a bad FCS or a PHY error (the standard's FCS errors; on the
  64-bit XGMII a frame is always a whole number of octets, so there is no alignment
  error). A tagged frame of 1519 to 1522 octets and, with jumbo frames enabled, every
  frame over 1518 up to the maximum is so an oversize frame (or a jabber), delivered whole;
* ``TOO_LONG`` (bit 14, ``VG_STAT_RXF_TOO_LONG``): IEEE 802.3 Clause 30, 30.3.1.1.25
  aFrameTooLongErrors, a frame over the configured maximum, ``cfg_max_frame_len_i`` plus
  4 with an 802.1Q tag (the frames the unit cuts, ``VG_RX_STAT_OVERSIZE`` in the status),
  whatever its FCS; the statistics unit counts FrameTooLongErrors from it;
* ``FCS_ERR``, ``PHY_ERR``, ``LEN_ERR``, ``CTRL``, ``PAUSE``, ``UNSUP_OP``, ``BCAST``,
  ``MCAST``, ``PMAC``, ``REASM_ERR`` as the architecture gives them.

An express frame that delivers no beat but had octets (1 to 4, with the FCS strip) is
recorded from the emit stage's ``zero_o`` event (length, FCS result, PHY error; no
address, so neither broadcast nor multicast). That event is taken a few cycles earlier
in the pipeline than the eof beats, so its record may come before the record of the frame
ahead of it (or, when both fall in one cycle, one cycle after that eof record, from a
one-entry wait register): records are counted, not ordered. A frame with no octet has no record.

For a preemptable frame cut at the maximum the record comes with its reassembly-error
beat, and its length is the reassembled octets (that beat's length, the octets delivered,
plus the kept octets and those of the beat that holds the cut) plus the octets of the cut
fragment beyond the cut: every octet of the frame (the mCRC octets of the fragments before
are not frame octets), as for an express frame cut the same way.

RX timestamps
=============

``vg_rxmac_ts``: a start of kind EXPRESS (context 0) or START (context 1) from the
alignment stage raises ``evt_rx_sfd_o`` one cycle later with ``rx_sfd_ctx_o`` and the rate
adapter's tag of the last /S/ (``xgmii_rx_tag_i``, valid from that /S/ word until the
next). The time-stamp unit answers 8 cycles after the event (``rx_ts_valid_i``,
``rx_ts_ctx_i``, ``rx_ts_sec_i``, ``rx_ts_ns_i``); the unit holds one time per context and
puts it on that context's next ``eof`` beat (``rx_ts_sec_o``, ``rx_ts_ns_o``,
``rx_stat_o[VG_RX_STAT_TS_VALID]``), then clears it. A preempted frame takes the time of
its START fragment; CONT fragments raise no event. A frame whose ``eof`` leaves before its
time (under 7 beats) gets none, and a time that arrives after its frame's ``eof`` is held
for the context's next frame, whose own time overwrites it 8 cycles after its start
unless that frame is also that short: two runts in a row can carry the first one's time
(the second is dropped as a runt unless ``cfg_deliver_bad_i``).

Pipeline and latency
====================

===========  =====================================================================
stage        content
===========  =====================================================================
s1           input word, lanes 4-7 of the previous word
s2           aligned word, first control lane and /T/, start, kind and counts, bad
             starts
s3           mPacket word: octets, sof, end, length so far, status, kind; CRC input
s4           hold register; last 4 octets and the saved continuation state
s5           emitted beat, length and status; CRC results computed from the state
s6           ``rx_*_o`` registers (merge output)
===========  =====================================================================

Latency: 6 cycles from the XGMII word holding a beat's last octet to that beat on
``rx_data_o`` (for the eof beat of a cut frame: from the word of the frame's line end)
for express frames and for context-1 beats whose octets come from one beat
(measured by the unit tests, ``make test-rxmac_good``, which check it on every frame of
16 octets or more: /S/ on lane 0 in cycle 8, first data word in cycle 9, sof beat in cycle
15). For a frame with /S/ on lane 4 the first beat's octets span two input words and the
beat leaves 6 cycles after the second. A context-1 beat made of octets of two fragments
leaves with the second fragment's beat; the last octets of a completed preemptable frame
leave up to 2 cycles after its last received beat. Counters update one cycle after the
eof beat (for a zero-octet frame a few cycles before the eof beats of the frames ahead
of it).

Checkers
========

``dv/assert/rxmac/rxmac_bind.sv`` binds ``vg_rxmac_top_chk`` (per context: sof exactly at
frame starts, bytes 1..8 and below 8 only on eof, 0 octets only on a context-1 eof with
the reassembly status, ``rx_len_o`` equal to the octets delivered in that context and not
above the maximum (+4 tagged) once it has been stable for longer than a frame; express
frames on consecutive cycles but for the last beat of a cut frame, so contexts
interleave only between express frames; no reassembly status on context 0), ``vg_rxmac_merge_chk`` (the last octets of a completed
frame and error ends use cycles without an incoming beat; a reassembly-error eof moves
the reassembly error event in the same cycle; a counted completed reassembly delivers its good
eof within 3 cycles; ``evt_mm_frag_rx_o`` pulses only after an SMD-C mPacket,
``evt_mm_smd_err_o`` only after an SMD-S or SMD-C mPacket or an unknown SMD and by at most
one each; verify and respond events are one-cycle pulses, never together; a time-out or
quiesce close counted as a reassembly error in the same cycle, and with the time-out off
a time-out event only after a quiesce close),
``vg_rxmac_align_chk`` (exclusive starts), ``vg_rxmac_track_chk`` (a start ends the open
mPacket, word octets, partial words end an mPacket, no length wrap) and
``vg_rxmac_emit_chk`` (a held beat sees a word of its mPacket, held beats are full, the
late CRC path only on eof, a cut frame's waiting eof beat sees no delivered word),
``vg_rxmac_stat_chk`` (a record after every eof beat with octets, a waiting record never
overwritten, at most one of oversize, jabber, undersize and fragment) and ``vg_rxmac_fc_chk`` (status bits 0..6 passed on, MAC_CTRL
only on express frames, LEN_ERR only without another error, a discard only for a MAC
control frame and always for an unsupported opcode, a frame acted on is a good 64-octet
MAC control frame, ``evt_fc_pause_o`` exactly one cycle after each, a priority starts a
pause only 2 cycles after a frame acted on, ``fc_pause_o`` the registered class map of the
paused priorities). The CRC next-state logic is the common cell's
(``vg_crc32_d64`` keeps its checker and unit test).

What was run
============

With the frame record of a discarded reassembly taking the octets the merge took in but
did not deliver: lint, ``make elab``, the 14 RX MAC unit tests and the new
``rxmac_mpkt_cutlen`` (records of preemptable frames cut at maxima of 600 to 1599 octets,
as one START mPacket or in two to four fragments with the cut in the final one, beside
frames within the maximum: every record's length, TOO_LONG, REASM_ERR and PMAC against the
frame as sent; 240 records, 158 of cut frames). It fails on the tree before the change on
every cut frame (record short by the octets of the beat that holds the cut and the kept
octets, for example 1424 for 1435 and 945 for 948) and passes after it.

With the reassembly time-out and quiesce close, MAC control on both contexts, the
RFC 2819 frame record and the cascade CRC cell: lint (Verilator ``-Wall``, slang, Verible
format, both configurations), ``make elab`` and ``make regs-check``; the RX MAC unit tests
``rxmac_good``, ``rxmac_errors``, ``rxmac_oversize``, ``rxmac_strip``, ``rxmac_rxen``,
``rxmac_reset``, ``rxmac_fc_pause``, ``rxmac_fc_pfc``, ``rxmac_lencheck``,
``rxmac_jabber``, ``rxmac_mpkt_good``, ``rxmac_mpkt_errors`` and ``rxmac_mpkt_verify``
(all pass; the record checks with the unit model's size classes corrected to RFC 2819),
``tb_vg_crc32_d64`` and the framer's 13 unit tests (pass); at the top level
``top_gw10_loopback``, ``top_gw10_mm_rx_errors``, ``top_gw10_mm_lock``, ``top_gw10_ber``,
``top_gw10_lock``, ``top_gw10_rx_os``, ``top_gw10_fc_rx_pause``, ``top_gw10_fc_rx_pfc``,
``top_gw10_regs``, ``top_gw10_mm_loopback``, ``top_gw25_mm_loopback``,
``top_sp10_loopback``, ``top_sp10_random``, ``top_sp10_regs``, ``top_sp10_fc_rx_pfc`` and
the power tests ``top_sp10_idle_gate``, ``top_sp10_pwr_quiesce_traffic``,
``top_gw10_pwr_gate_wake`` and ``top_gw10_pwr_quiesce_wake`` pass. ``top_gw10_random`` fails on the statistics of its 98 frames
of 1519 to 9216 octets (maximum 9216): the frame record now marks them ``OVERSIZE``
(RFC 2819) and the statistics unit still counts ``OVERSIZE`` as a frame too long, so
FramesReceivedOK, OctetsReceivedOK, the group counts and FrameTooLongErrors differ from
the model (every frame on the line and to the host matches); it passes once the
statistics unit counts those from ``TOO_LONG`` (listed in ``dv/tests/known_failures.txt``
until then). Other top-level tests that check the statistics of frames of 1519 octets or
more within the maximum (jumbo frames, tagged frames of 1519 to 1522) may fail the same
way; they were not run.

A smoke simulation outside the suite (an SMD-S fragment with a good mCRC and no
continuation, all checkers bound): with the time-out at 1 (1024 cycles) the unit stayed
busy, the 0-octet reassembly-error beat, ``evt_mm_assy_err_o`` and ``evt_reasm_tmo_o``
came 1,031 cycles after the fragment's /T/ word entered (1024 counted from its last beat
at the merge, plus the pipeline) and not before; with the time-out off the unit reported
idle with the frame open, a ``qsc_reasm_close_i`` pulse then closed it the same way, and a
pulse with no frame open did nothing; a PAUSE frame (64 octets, pause_time 64) sent as one
SMD-S mPacket loaded all eight quanta timers, which released it 64 quanta later, and its
record had ``PMAC``, ``CTRL`` and ``PAUSE`` set. The time-out, the quiesce close, MAC control frames
on the preemptable context and the new record flags have no test in the suite yet; they
are to be written from this page.

Lint (Verilator ``-Wall``, slang ``-Wextra -Werror``, both configurations), ``make elab``,
the six RX MAC unit tests (``make test-rxmac_good`` ... ``test-rxmac_reset``, all pass;
they run with ``cfg_pmac_en_i`` = 0, where SMD-S, SMD-C and SMD-V starts are discarded),
``make test-tb_vg_crc32_d64`` (pass) and the top-level tests listed in the README.

Oversize, jabber and FCS strip (``make test-rxmac_jabber``, pass): maxima of 64, 71, 333,
1518, 1519 and 2000 with the FCS strip on and off, frames 1 to 40 octets over the maximum
with a good FCS, a bit error before the cut, beyond it or in the FCS, a control character
beyond the cut, an end by the next /S/, frames around the maximum, gaps of 0 to 5 octets
after a cut frame, runts of 1 to 4 octets right before and after cut frames, and four
frames of 16380 to 16389 octets (record length saturated at 16383), two resets while a
cut frame's last beat waits for its line end; delivered octets,
``rx_len_o``, ``rx_stat_o``, the five counters and every frame record compared with the
unit model (zlib crc32 over every octet received): 427 records over the maximum, 279 of
them jabbers. Every ``tb_rxmac`` test now also compares the frame records (length and
the FCS error, undersize, fragment, oversize, jabber and PHY error flags) with the model,
in order but for a swap of neighbours; all pass. With the jabber flag reduced to a bad FCS
(the PHY-error term of ``vg_rxmac_stat.v`` removed for one run) ``rxmac_jabber`` fails.
With these changes ``make test`` ran all 227 tests: 220 pass and the 7 listed in
``dv/tests/known_failures.txt`` fail as before (``top_gw10_rx_errors`` and
``top_gw25_rx_errors`` still only on the class-0 RX octets queued; their 93 and 98 frames
over the maximum, with good and bad FCS, match the model in etherStatsOversizePkts and
etherStatsJabbers).

The mPacket unit tests written from this page (``make test-rxmac_mpkt_good``,
``test-rxmac_mpkt_errors``, ``test-rxmac_mpkt_verify``, with their transaction-level MAC
merge model) pass, ``rxmac_mpkt_errors`` also on three more seeds. The 13 top-level MAC
merge tests (``top_gw10_mm_loopback``, ``top_gw25_mm_loopback``, ``top_sp10_mm_loopback``,
the three ``mm_verify_fail``, ``top_gw10_mm_verify_ok``, ``top_gw10_mm_rx_errors``,
``top_gw10_mm_lock``, ``top_gw10_preempt_points``, ``top_gw25_preempt_points``,
``top_gw10_preempt_hold``, ``top_gw25_express_start``) pass with this unit, the
classifier's second context and the verify/respond events connected.

A smoke simulation that is not part of the suite ran the mPacket cases (fragmented frames
with express frames between fragments, verify and respond, wrong fragment count, SMD-C
with no open frame, SMD-S while open, bad mCRC, a short fragment, a link fault while a
reassembly is open, unknown SMD values, tagged 1522-octet frames, FCS strip on and off)
against an expectation written with zlib's crc32 (outputs per context and the MAC merge
counters compared, all checkers bound; 7 seeds, all passed), alone and followed by the
classifier and buffer. Not covered by any test yet: ``cfg_pmac_en_i`` changes while a
frame is open, zero-octet mPackets, configuration changes during traffic, gaps under 5
octets after a preemptable frame.

The flow control tests (``make test-rxmac_fc_pause``, ``test-rxmac_fc_pfc``,
``test-rxmac_lencheck``, in the ``tb_rxmac`` build, all pass) build every MAC control frame
from the standards' layout with zlib's FCS and predict from the architecture whether it
is acted on; a replay of the timers of the specification (v x 8 cycles from 2 cycles
after the eof beat, reload, zero release) is compared with ``sts_fc_paused_o`` on every
cycle, and ``fc_pause_o`` with the class map one cycle later. ``rxmac_fc_pause``: good
frames to both addresses, reload before the end, zero release, bad FCS, another
destination, 65 to 104 octets, a tagged MAC control frame, unsupported opcodes,
``cfg_fc_rx_pause_en_i`` off, ``cfg_fc_ctrl_deliver_i`` on and off, FCS strip on and off
(40 frames acted on, 80 not, 24 unsupported opcodes). ``rxmac_fc_pfc``: random vectors,
times (0 included), enables and priority-to-class maps changed while timers run (225
frames acted on, 95 not). ``rxmac_lencheck``: lengths equal, below and above the data,
padded minimum frames, 0, 1500 and 1501..1535, tagged, bad FCS, strip on and off (327
frames with a length error, 273 without), checked by the scoreboard against the model,
which every RX MAC test now applies (MAC_CTRL and LEN_ERR on every frame). Not tested at
the unit level: a MAC control frame on the preemptable context (decoded since the MAC
control decode covers both contexts; its tests are to be written from this page),
``cfg_fcs_strip_i`` changing inside a frame.

Synthesis with the reassembly time-out, MAC control on both contexts, the RFC 2819 record
and the cascade CRC cell (``make synth-unit-rxmac SYN_CFG=sensor_port``; the unit has no
configuration parameter): 12,311 cells, worst register-to-register setup slack 1,269.2 ps
at the 2,560 ps core clock (20 levels, from the merge's output valid to a frame counter),
worst path through the ports 852.1 ps (``cfg_fc_rx_pfc_en_i`` to ``stat_rx_pause_o``). The
same target on the tree before the CRC change gave 13,249 cells (slack 1,585.1 ps,
12 levels), and on the tree before this round's changes 13,226 cells: the one 8-octet
network with its cascade saves 938 cells here.

Synthesis (``make synth-unit-rxmac``, Yosys onto ASAP7 RVT, OpenSTA at the slow corner,
before placement), with the oversize and jabber path (CRC past the cut, the waiting eof
beat, the record's length sum): 13,226 cells, worst register-to-register setup slack
1,612.5 ps at the 2,560 ps core clock (13 logic levels, from the merge's output status to
a frame counter), worst path through the ports 848.1 ps (``cfg_fc_rx_pfc_en_i`` to
``stat_rx_pause_o``). Earlier, with ``vg_rxmac_fc``: 12,459 cells, worst register-to-register setup
slack 1,587 ps at the 2,560 ps core clock (13 logic levels, from the merge's output valid
to a frame counter, as before the flow control), worst path through the ports 832 ps
(``cfg_fc_rx_pfc_en_i`` to ``stat_rx_pause_o``, the eof decision, 5 levels). Before the flow
control: 9,942 cells, the same register-to-register path.

Known weaknesses
================

* While the unit is gated with a reassembly open (time-out off), a link fault that comes
  and goes is not seen (``rs_fault_i`` is not a wake source); the frame is ended by the
  next SMD-S, a continuation with another frame or fragment count, or the quiesce close.

* The eof beat of a cut frame waits for the frame's line end: a line that sends data
  octets without any control character holds it for as long (nothing else can arrive in
  that time, so no other frame is delayed).
* Only the records of preemptable frames cut in their final fragment (or as one START
  mPacket) are tested (``rxmac_mpkt_cutlen``); a cut in a non-final fragment ends the
  frame there, and its record adds the octets of that fragment beyond the cut, its mCRC
  included.
* With the FCS strip a preemptable frame of at most 4 octets keeps its octets (it ends in
  a reassembly error); only express frames of that size deliver nothing.

* The eof decisions of ``vg_rxmac_fc`` (the Length/Type compares: a 14-bit add and two
  16-bit compares; the acted-on and discard flags) are combinational between the merge's
  output register and the classifier's input register: at the top level the two
  registers are in different units, so the path crosses a unit boundary.
* ``vg_rxmac_fc`` samples ``cfg_fcs_strip_i`` at each sof beat of the merge output, a few
  cycles after the tracker; a change inside a frame can misjudge its length by 4 octets.
* A MAC control frame's discard (consumed or unsupported opcode) is counted by the
  classifier as a bad-frame drop (``RX_DROP_BAD``).

* The last octets of a completed preemptable frame use the cycles of the gap that follows
  it; a gap under 5 octets before the next /S/ would collide with them (the merge checker
  reports it). A receiver sees at least 5 from a sender that keeps the average of 12.
* ``cfg_fcs_strip_i`` is sampled for a preemptable frame at its SMD-S beat in the merge,
  a few cycles after the tracker samples it for express frames.
* The mCRC convention is ``VG_MCRC_XOR`` applied to the FCS value with octet 0 in bits
  [7:0], shared with the transmit side; it was not checked against a third-party
  implementation.
