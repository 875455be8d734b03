==============================
TX framer ``vg_txfr_top``
==============================

Folder ``rtl/txfr``, file list ``rtl/txfr/txfr.f``. The ports are those of "TX framer" in
the architecture specification; this page adds no port. The unit takes the ``mac_*``
stream of the TX MAC merge and sends one 64-bit XGMII word (``xgmii_txd_o``,
``xgmii_txc_o``) in every ``clk_core_i`` cycle to the PCS transmitter.

Structure
=========

::

  mac_* -> vg_txfr_slot -> s1 -> vg_txfr_fcs ---------------> vg_txfr_xgmii -> xgmii_tx*_o
           slot schedule,    |  vg_crc32_d64 (s1 in), saved    lane offset 0/4,
           DIC, pad, discard |  state; s2 register, FCS/mCRC   remote fault words,
           mac_ready_o       |  or /E/, /T/, spill word        output registers
                             +-> vg_txfr_sfd: preamble slot and sideband -> evt_sfd_o, sfd_*

=====================  ================================================================
module                 function
=====================  ================================================================
``vg_txfr_slot``       one slot per cycle: preamble, beat, pad beat, gap; deficit idle
                       count and the error-end rule; padding; fault discard; underrun
                       abort; counter events
``vg_txfr_onestep``    one-step Sync: correctionField and originTimestamp of the s1 beat,
                       with the carry from a look-ahead on the beat being taken
``vg_txfr_fcs``        CRC of the beats with the saved state of a preempted frame, s2
                       register, the frame-aligned word with the FCS (or mCRC, or /E/)
                       and /T/, spill of the FCS tail
``vg_txfr_xgmii``      lane offset 4 through a half-word register, remote fault ordered
                       sets in idle words, XGMII output registers (reset to idle)
``vg_txfr_sfd``        start-of-frame event: the preamble slot followed to the XGMII
                       output, with the frame's class, timestamp request, ID and kind
``vg_txfr_end``        end events for the time-stamp unit: each frame or mPacket end
                       delayed to its /T/ word at the XGMII output; a lost continuation
``vg_txfr_top``        wiring and the three 32-bit counters
=====================  ================================================================

Slots and the frame-aligned word
================================

The scheduler produces one *slot* per cycle: one word of the frame as if it started on
lane 0 (the frame-aligned word), tagged with the frame's lane offset (0 or 4). Slot kinds:

* preamble: ``/S/ 55 55 55 55 55 55 SFD`` with control bit on lane 0. By ``mac_kind_i``:
  EXPRESS ends with the SFD 0xD5; START with SMD-S[``smd_idx``]; CONT has SMD-C[``smd_idx``]
  in lane 6 and the fragment count code in lane 7; VERIFY and RESPOND end with SMD-V and
  SMD-R (codes from ``vg_mac.vh``, checked against the mPacket format of IEEE 802.3
  Clause 99 on the TX MAC merge page).
* beat: one ``mac_*`` beat, octets beyond ``bytes`` forced to zero.
* pad beat: zeros, while the frame is shorter than 60 octets and ``cfg_pad_en_i`` is set,
  for whole frames only: EXPRESS, and START with ``final`` on ``eof``; never a fragment
  (START with ``final`` 0, CONT), and VERIFY and RESPOND arrive as 60 octets. 60 octets =
  7 full beats and a last beat of 4 octets.
* abort: a beat missing inside a frame (``mac_valid_i`` low in a beat slot): a last word
  with 0 octets and an error.
* gap: no frame content (idle, or the FCS spill of the previous frame).

``mac_ready_o`` is a register, high exactly in the beat slots (and while discarding), so
it is low only for the preamble slot, the pad slots and the gap slots. A frame starts when
``mac_valid_i`` and ``mac_sof_i`` are seen in a start slot with ``mac_ready_o`` low: that
slot becomes the preamble and the sof beat is taken in the next cycle.

FCS append
----------

The beats of slot ``s1`` feed one CRC for every mPacket kind: the common next-state cell
``vg_crc32_d64_next`` (one 8-octet network for a full beat, a 4/2/1-octet cascade for the
last one) and the stage's CRC state register, from ``VG_CRC32_INIT`` on the first beat
(``s1_init``). A preemptable frame keeps a second, saved CRC state register across its
fragments: at the end of a non-final START or CONT fragment (the word whose mCRC is sent
from the state) the state is copied to it, and in the preamble slot of the frame's next
CONT, which carries no CRC octet, the CRC state register loads it back, so that express
frames and VERIFY/RESPOND mPackets can use the CRC in between and the final FCS covers the
whole frame. One saved state is enough: the merge never starts a START while a frame is
open. The CRC state is a register: the CRC of the last beat is there one cycle later, together with the beat in the
``s2`` register. The FCS stage then builds the last word from lanes 0 to 15 of a two-word
tail, with ``b`` = octets of the last word:

==================  =================================================================
lane ``j``          content
==================  =================================================================
``j < b``           frame octet (data)
``b <= j < b+4``    FCS octet ``j-b`` (``~crc``, octet 0 in ``[7:0]``); mCRC = FCS XOR
                    ``VG_MCRC_XOR`` when ``final`` is 0; /E/ (control) when ``err``
``j = b+4``         /T/
``j > b+4``         /I/
==================  =================================================================

Lanes 0-7 are the last word; lanes 8-15 (present when ``b >= 4``) are registered as the
spill word and sent in the next slot, which the scheduler always makes a gap slot (the gap
count below gives at least one gap slot when ``b >= 4``; the checker asserts it).

Lane offset 4 (XGMII packer)
----------------------------

At offset 0 a frame-aligned word goes out as it is. At offset 4 its lanes 0-3 go to lanes
4-7 and its lanes 4-7 wait in a half-word register for lanes 0-3 of the next cycle. After
a word at offset 0 the half-word register holds idle, so a change of offset between two
frames neither repeats nor loses an octet: with a gap of at least 5 octets the previous
frame's /T/ has left before the next /S/ is placed.

Deficit idle count
==================

IEEE 802.3 Clause 46 lets the transmitter shorten a gap by up to 3 octets to place /S/ on
the first lane of a column, provided the running shortfall (the deficit, 0..3) is repaid.
The gap counts the octets from /T/ (included) to /S/ (excluded); its average is
``cfg_ipg_bytes_i`` (12 by default, below 8 it acts as 8). For the frame's last slot at
offset ``o`` with ``b`` octets:

1. /T/ sits at octet ``T = 4o + b + 4`` counted from lane 0 of the output word of that slot
   (octet 8 and above are in the next word).
2. The target is ``P = T + ipg``; ``r = P mod 4``; ``s = deficit + r``.
3. If ``s <= 3``, /S/ goes to column ``floor(P/4)`` (the gap is ``r`` octets short) and the
   deficit becomes ``s``; else to column ``floor(P/4) + 1`` (``4 - r`` octets long) and the
   deficit becomes ``s - 4``.
4. The column number ``C`` gives the next offset (``C mod 2``) and the earliest start slot,
   ``floor(C/2)`` slots after the last slot; the slots between are gap slots.

5. Error end: when the frame ends with /E/ (``err`` on its ``eof`` beat, or an underrun
   abort) and /T/ is not on lane 0 of its word (``T mod 8`` is not 0), that word holds
   /E/ before /T/ and is an error block for the PCS. The PCS transmit state machine is
   then in TX_E, and an S block that follows at once is sent as EBLOCK_T (Introduction to
   10 Gigabit 64b/66b (Clause 49), "Transmit State Machine"; the PCS transmit page): the
   frame would be lost. So when step 4 puts /S/ into the word right after the /T/ word
   (``floor(C/2) = floor(T/8) + 1``), /S/ goes to lane 0 of the word after that instead,
   ``floor(T/8) + 2`` slots after the last slot, and the deficit becomes 0. With /T/ on
   lane 0 the /E/ are all in the word before it and the /T/ word is a T block: the
   deficit idle count stands.

Every gap is between ``ipg - 3`` and ``ipg + 3`` octets and the sum of ``n`` gaps of
back-to-back frames stays within 3 octets of ``n x ipg``, apart from the gap after a frame
that ends with /E/, which step 5 may lengthen. Frames shorter than 60 octets sent without
padding (``MAC_CTRL.PAD_EN`` 0) are not kept back to back: the gap after one can exceed
``TX_IPG`` + 3 octets (line rate holds from 64 octets). When no frame is waiting in the
earliest start slot, a later frame starts on lane 0 of a later slot and the deficit is 0
(that gap is at least ``ipg + 1`` octets, which repays any deficit). All of this is small
arithmetic on 6 bits from registered state and the last beat's byte count.

Gap cost of the error-end rule: only a frame that ends with /E/ pays it, and only when
/T/ is on lanes 1-7 and the deficit idle count would put /S/ into the next word. The start
then moves by 4 octets (from lane 4 of the next word) or 8 octets (from its lane 0, which
the deficit idle count reaches only with ``cfg_ipg_bytes_i`` below 11), and the deficit is
cleared. At the default gap of 12 this happens when /T/ is on lanes 1-3: gaps of 9 to 11
octets become 13 to 15. Good frames keep the deficit idle count and the line rate.

Line rate: a 64-byte frame (60 octets from the merge) takes 8 beat slots, one preamble slot
and alternately 1 and 2 gap slots: 10.5 cycles, 84 octets, per frame; ``mac_ready_o`` is
high 8 cycles in 10.5.

XGMII lane layout
=================

Lane 0 is ``[7:0]`` and the first octet on the line. Two back-to-back 64-byte frames at
``cfg_ipg_bytes_i`` = 12 (lanes 0 to 7 from left to right; D = frame octets, F = FCS):

=======  ===============================  ====  ======================================
cycle    lanes 0 .. 7                     txc   note
=======  ===============================  ====  ======================================
0        FB 55 55 55 55 55 55 D5          01    /S/ on lane 0, preamble, SFD
1..7     D0 .. D55                        00
8        D56 D57 D58 D59 F0 F1 F2 F3      00    FCS
9        FD 07 07 07 07 07 07 07          FF    /T/ (the FCS spill slot)
10       07 07 07 07 FB 55 55 55          1F    gap of 12, /S/ on lane 4
11       55 55 55 D5 D0 D1 D2 D3          00
12..18   D4 .. D59                        00
19       F0 F1 F2 F3 FD 07 07 07          F0    FCS, /T/ on lane 4
20       07 07 07 07 07 07 07 07          FF    gap of 12
21       FB 55 55 55 55 55 55 D5          01    next frame, lane 0 again
=======  ===============================  ====  ======================================

A frame whose ``eof`` beat has ``err`` ends with four /E/ in place of the FCS, then /T/.
An aborted frame ends with four /E/ from the lane after its last beat, then /T/. Either
way the next /S/ is never in the word after a word that holds /E/ (deficit idle count,
step 5). For example an errored frame at offset 0 whose last word has 7 octets has /E/ on
lane 7 and ``E E E T I I I I`` in the next word; at a gap of 12 with no deficit the next
/S/ would go to lane 4 of the word after that (gap 9) and goes to its lane 0 one word
later instead (gap 13).

Link faults, enable and counters
================================

* ``rs_tx_rf_i``: every output word that would be all idle carries the remote fault
  sequence ordered set in both columns, ``VG_XGMII_RF_WORD`` (``/Q/ 00 00 02`` on lanes
  0-3 and again on lanes 4-7, control ``VG_XGMII_FAULT_CTRL``: /Q/ on lanes 0 and 4).
  ``rs_tx_idle_i``: idle only.
* While either is set, a frame that reaches a start slot is taken at full rate and
  discarded whole, and its statistics record carries ``FAULT_DROP``. A frame that already started is
  finished, so the line never carries a cut frame; the request acts within one frame.
* Transmit enable (``MAC_CTRL.TX_EN``) acts at the merge, which takes no first beat of a
  frame or mPacket while it is low (TX MAC merge page, "Transmit enable"): every frame
  whose first beat the merge has taken, the one in progress included, goes to the line,
  then idle follows; nothing is discarded. The framer has no enable input.
* Statistics record (``vg_txfr_stat``, ``stat_tx_*``, architecture "Statistics unit
  vg_stat_top"): one per frame, at the end of an EXPRESS frame or of the final fragment of
  a preemptable one, 3 cycles after its last word leaves the scheduler: the octets from
  the destination address to the FCS, pad included, a preempted frame's fragments without
  their mCRCs; ERR when it ended with /E/; the destination's broadcast and group bits and
  the Length/Type and opcode of MAC control and PAUSE/PFC frames, taken from the first two
  beats per MAC; PMAC for the preemptable MAC. VERIFY and RESPOND mPackets have no record.
  The unit tests count the records as the statistics unit does (frames and octets sent
  OK, link-fault discards) against their model.

Class pause
===========

The framer holds no frame: the class pause and ``MAC_CTRL.TX_EN`` act at the merge's
inputs (TX MAC merge page, "Class pause" and "Transmit enable"), where a held data frame
holds no MAC control frame, VERIFY or RESPOND mPacket. Every frame the merge hands over
starts in the first start slot after the frames ahead of it: it waits only for the pad,
gap and preamble slots of the frame the framer is sending and of the one frame that can
be ahead of it in the merge's two-beat output slice. The bound from a pause at the merge
to /S/ on ``xgmii_txd_o`` is on the TX MAC merge page ("Class pause").

Start-of-frame event
====================

For the time-stamp unit, one event per frame or mPacket that reaches the line:
``evt_sfd_o`` pulses in the cycle the XGMII word holding the SFD or SMD is on
``xgmii_txd_o``; ``sfd_lane_o`` is the lane of /S/: 0 (the SFD/SMD is on lane 7 of that
word, the /S/ word itself) or 4 (on lane 3 of that word, which follows the /S/ word).
``sfd_cls_o``, ``sfd_tsid_o`` and ``sfd_kind_o`` are the frame's sideband from its sof beat;
``sfd_tsreq_o`` is its timestamp request for EXPRESS and START mPackets only (the first
mPacket of a frame), never for CONT, VERIFY or RESPOND. ``vg_txfr_sfd`` registers the s1
preamble slot and its sideband (captured by the slot scheduler at the start) along the
s2 and output stages; preamble slots are at least 2 cycles apart, so one copy per stage
holds the sideband until its event. A frame discarded on a link fault has no event.

Error completions
=================

A frame that the slot scheduler discards on a link fault (``rs_tx_rf_i`` or
``rs_tx_idle_i`` at its start) gives ``evt_ts_drop_o`` with ``ts_drop_tsid_o`` and
``ts_drop_cls_o`` (registered with ``evt_fault_drop``) when it requested a timestamp and
is an EXPRESS or START frame, so that the time-stamp unit queues its error completion
(``VG_TS_ERR_FAULT``). A frame ended with /E/ on the line keeps its normal completion.

End events
==========

For the time-stamp unit's completions held to the frame end (the architecture,
"Completions with an error status", "New framer outputs"), ``vg_txfr_end`` raises
``evt_tx_end_o`` (registered, one cycle) with ``tx_end_psel_o`` (START or CONT),
``tx_end_final_o`` (the frame's last mPacket), ``tx_end_err_o`` (it ended with /E/: an
underrun abort word or the ``err`` of its ``eof`` beat) and ``tx_end_lost_o``:

* for every end of an EXPRESS, START or CONT mPacket: the slot scheduler's end event of
  the statistics record (``evt_end``, in the cycle the last word is in ``s1``) enters a
  3-stage delay line at the stage that brings it out in the cycle the word holding its /T/
  is on ``xgmii_txd_o``: /T/ sits at octet ``4 * offset + b + 4`` counted from the first
  output word of the last slot (``b`` = octets of the last word, 0 for an abort word; the
  four octets are the FCS, mCRC or /E/), which goes out 2 cycles after the event, so the
  delay is 2, 3 or 4 cycles (``s1_off4`` and ``s1_bytes`` of the last word, a 5-bit add);
* for a CONT that the scheduler discards on a link fault (``evt_fault_drop`` with the
  CONT's first beat on ``mac_*``, taken in that cycle): a lost end, preemptable and final,
  3 cycles later (about when its SMD-C word would have been on the line). The preemptable
  frame's earlier mPackets have ended; the time-stamp unit answers its request with code 5.
  A discarded EXPRESS or START has no end event: it raises ``evt_ts_drop_o`` (code 3)
  before any start event.

Two events never meet in a stage: the /T/ words of two mPackets are at least a preamble
word apart, so their events leave in different cycles and in line order; a discard comes
in a start slot after the previous /T/ and its gap (at least ``slots_rel`` slots after
the last slot: its event leaves later than the previous frame's), and the next frame's
last word is at least 2 slots after the discard. VERIFY and RESPOND mPackets give no end
event. The framer's idle flag stays low while an event is in the delay line: the /T/
word, and the beats of a discarded CONT (at least 8), keep it low until the event has
left. Checker ``dv/assert/txfr/vg_txfr_end_chk.sv`` (bound to ``vg_txfr_top``): one end
event per scheduler end, 2 to 4 cycles later, with its fields, in the cycle a /T/ is on
the XGMII output and with /E/ in that word or the one before exactly when the error mark
is set; one lost end 3 cycles after each discarded CONT; no other event; in line order.

One-step Sync
=============

``vg_txfr_onestep`` sits on the s1 beat between the slot scheduler and the CRC stage.
With ``cfg_onestep_en_i`` at a frame's preamble slot and kind EXPRESS or START (the first
mPacket of a preemptable frame) it counts the frame beats and decides from beat 1
(octets 12, 13: EtherType 0x88F7 or 0x8100; octet 14: the messageType nibble), beat 2
(octet 20: flagField[0] untagged; octets 16, 17 and 18 with a tag) and beat 3 (octet 24,
flagField[0] tagged) whether the frame is a one-step Sync (messageType 0, twoStepFlag 0).
The decision is combinational in the beat of the flag octet, which is also the beat in
which correctionField starts.

Early start-of-frame event: ``evt_sof_o`` is the s1 preamble slot register of every frame
and mPacket, ``sof_off4_o`` its lane offset; ``evt_sfd_o`` of the same frame follows 2
cycles later at offset 0 and 3 cycles later at offset 4. The time-stamp unit returns the
frame's egress time (``tx_time_valid_i``, ``tx_time_sec_i``, ``tx_time_ns_i``,
``tx_time_frac_i`` in 2^-16 ns) 3 cycles after the event, in the cycle in which beat 2 of
the frame is in s1 (the preamble slot at cycle P, beats 0, 1, 2 at P+1, P+2, P+3). The
time is registered there for the later beats.

Fields written, most significant octet first:

===========================  ===================================  ===================
field                        untagged: beat, lanes                tagged: beat, lanes
===========================  ===================================  ===================
correctionField [63:48]      2, 6-7                               3, 2-3
correctionField [47:16]      3, 0-3                               3, 4-7
correctionField [15:0]       3, 4-5                               4, 0-1
originTimestamp seconds      6, 0-5                               6, 4-7 and 7, 0-1
originTimestamp ns (32 bit)  6, 6-7 and 7, 0-1                    7, 2-5
===========================  ===================================  ===================

correctionField becomes the host's value plus the fraction (a 16-bit unsigned add at
bits 15:0, modulo 2^64, so negative values work alike; a host value within 2^16 of the
positive maximum wraps). The fraction lands in the field's last two octets, which come a
beat after its first octets: untagged the carry crosses from beat 3 into beat 2, tagged
from beat 4 into beat 3. The stage does not wait for the later beat: in the cycle in
which the earlier beat is in s1, the slot scheduler is taking the later beat from
``mac_data_i`` (frame beats move back to back; ``la_valid_i`` = ``mac_valid_i`` and
``mac_ready_o``), so ``vg_txfr_onestep`` computes the carry from that look-ahead beat,
masked as s1 will hold it (lanes past an ``eof`` beat's octets zero, and zero when no beat
follows: pad beats are zero, an underrun aborts the frame). The carry into beat 2
(untagged) is the carry of (octets 28, 29 + fraction) and an all-ones test of octets
24..27; into beat 3 (tagged) the carry of (octets 32, 33 + fraction). The earlier beat
then takes its octets plus that carry (a 16-bit or 48-bit increment of registered s1
data, computed beside the carry), and the later beat its own sum again from its s1
octets. Per cycle this is one 16-bit add and the all-ones test from the merge output and
time registers, a 2:1 select and the lane select in front of the CRC network of the same
cycle: about one 32-bit add of logic ahead of the CRC, the same depth as the
originTimestamp select it sits beside (the architecture's latency budget, framer row).
No cycle is added.

The CRC stage after s1 computes the FCS over the new octets; for a preemptable frame the
first mPacket's mCRC and the final FCS both come from the CRC state that has taken the
rewritten beats. The first mPacket holds every rewritten octet: a non-final START ends
at 64 data octets or later (8 beats, the MAC merge's minimum fragment), and the last
rewritten octet is octet 61. CONT mPackets are never rewritten.

A frame that matches the header rule but ends before octet 58 (untagged) or 62 (tagged)
is not a valid Sync; its octets at the field positions inside the frame or its padding
are rewritten all the same (the FCS covers them). Across a time set, adjust or
increment change between the early event and the SFD event, or with the clock stopped
(PTP_CTRL.EN low), the time written differs from the frame's two-step completion (see the
time-stamp unit page, "One-step egress time").

Checkers: ``vg_txfr_onestep_chk`` (bound to ``vg_txfr_onestep``): only beats of a frame's
first mPacket (EXPRESS or START) that started with one-step enabled can change, and only
in the field lanes above (beat 2 lanes 6-7, beat 3, beat 4 lanes 0-1, beat 6, beat 7 lanes
0-5); the egress time is there with beat 2 of such a frame. ``vg_txfr_sof_chk`` (bound to
``vg_txfr_top``): ``evt_sfd_o`` at lane 0 two cycles after each ``evt_sof_o`` at offset 0,
at lane 4 three cycles after one at offset 4, and no ``evt_sfd_o`` without its early event.

Unit test ``txfr_onestep`` (``make test-txfr_onestep``): 560 frames against the unit
bench's model of the rule (``txfr_os_frame``): untagged and tagged Syncs with
correctionField values chosen for the carries (all ones in the low 16, 32 and 48 bits,
-1, -2^16, random), two-step Syncs, Delay_Req, another EtherType and random frames, back
to back and with gaps, both lane offsets, then with one-step disabled; the bench's
time-stamp unit stand-in returns a time per start event with fractions 0, 1, 0xFFFF and
spread values 3 cycles after the event; the FCS from zlib's crc32. 102 one-step Syncs
(45 tagged), 32 with a carry into the earlier beat; passes. Two planted faults (the
untagged carry without the all-ones test; the tagged carry dropped) made it fail with 61
and 95 errors. Unit test ``txfr_onestep_mpkt`` (``make test-txfr_onestep_mpkt``): the
``txfr_mpkt`` mix with one-step on, half of the preemptable frames one-step Syncs of 62 to
700 octets sent as one START or cut into a START of at least 64 octets and CONT fragments
with express frames between them; the expected START octets, its mCRC and the final FCS
come from the MAC merge model over the rewritten frame: 83 one-step Syncs on the
preemptable MAC, 62 of them cut; passes, and fails with 29 errors when only EXPRESS
frames are rewritten. At the top level no test sends a one-step Sync on a preemptable
class (not covered there).

Not built
=========

* The length sideband of ``mac_*`` is carried and not used yet.

Latency
=======

==============================================================  =========================
path                                                            cycles
==============================================================  =========================
sof beat seen (``mac_ready_o`` low) to /S/ on ``xgmii_txd_o``   3 (slot, s1, s2 + output)
beat taken to its octets on the line, offset 0                  3
beat taken to its octets on the line, offset 4                  3 (lanes 0-3), 4 (4-7)
last beat taken to its FCS on the line                          3 (4 for a spill)
``rs_tx_rf_i`` to the first remote fault word                   2 (in an idle word)
start slot to ``evt_sfd_o`` (offset 0)                          3 (4 at offset 4)
start slot to ``evt_sof_o`` (s1 preamble slot)                  1
``evt_sof_o`` to the egress time needed on ``tx_time_*_i``      3 (with beat 2 in s1)
one-step rewrite (correctionField, originTimestamp)             0 (combinational in s1)
last slot to ``evt_tx_end_o`` (the /T/ word on the output)      3 to 5
discarded CONT's first beat taken to its lost ``evt_tx_end_o``  3
``cfg_*``, ``rs_tx_*`` sampling                                 1 register
==============================================================  =========================

The 3-cycle framer row of the latency budget in the architecture specification holds.

Timing
======

Per stage at 390.625 MHz: the scheduler decodes the registered ``mac_*`` beat (pad and
last-beat decisions), then 6-bit adds of the deficit idle count and the error-end compare into the slot
registers; the CRC network runs from the ``s1`` registers into the CRC state (one
``vg_crc32_d64_next`` stage: an 8-octet network and the 4/2/1-octet cascade for the last
beat); the FCS stage selects per lane among data, four FCS octets, /E/, /T/ and /I/ from
the ``s2`` and CRC registers, and the packer adds a 2:1 lane select and the ordered-set
substitution before the output registers. ``make synth-unit-txfr`` (Yosys onto ASAP7 RVT
cells, OpenSTA at the slow corner, the unit's own constraints with 30% of the period at
the ports; the unit has no configuration parameter, and both ``SYN_CFG`` settings give
the same netlist): 6,506 cells, 709 flip-flops, 19 clock gates; worst
register-to-register setup slack 1,060.2 ps at 2,560 ps (``u_slot.s1_data_q`` through the
CRC network into the CRC state, 27 levels); worst path through the ports 361.8 ps
(``mac_bytes_i`` into the CRC state, 29 levels). The scheduler's own endpoints: 903.6 ps
into the gap count and 977.5 ps into the slot state (from ``mac_eof_i``: last-word
decision, deficit idle count, error-end compare), 1,532.1 ps into ``mac_ready_o``'s
register (from ``mac_valid_i``). Before placement, not a sign-off figure.

Checkers
========

``dv/assert/txfr/txfr_bind.sv`` binds:

* ``vg_txfr_top_chk``: input hold rule and byte counts, one input frame at a time; XGMII
  known, /S/ only on lane 0 or 4 and at most one per word, /S/ and /T/ alternate (one
  frame at a time on the line), only /E/ or /T/ as control inside a frame, at least 5 gap
  octets, five 0x55 after /S/; no /S/ in the word after a word that holds /E/ (so every
  word before an S block is a C, T or D block for the PCS).
* ``vg_txfr_slot_chk``: known state, ``mac_ready_o`` high only in beat slots or while
  discarding and always in beat slots, a start only in a start slot with a sof beat and
  followed by a beat slot, consistent slot flags, gap count in range.
* ``vg_txfr_fcs_chk``: the spill word never meets a frame slot and only follows a last word
  of 4 or more octets; the preamble word is never a last word.
* ``vg_txfr_onestep_chk``, ``vg_txfr_sof_chk``: see "One-step Sync".
* ``vg_txfr_sfd_chk``: one ``evt_sfd_o`` for every /S/, in the same cycle for /S/ on lane 0
  and one cycle later for lane 4, none otherwise; ``sfd_lane_o`` names the lane;
  ``sfd_kind_o`` agrees with the SFD or SMD octets on the line; a timestamp request only
  with EXPRESS or START.

The CRC cells carry the common ``vg_crc32_d64_chk``.

What was run
============

Lint (Verilator ``-Wall``, slang ``-Wextra -Werror``), Verible format and the Yosys
elaboration check (no latch, ``check -assert``) on ``vg_txfr_top`` in both shipped
configurations. A smoke simulation of ``vg_txmm_top`` feeding ``vg_txfr_top`` with all
checkers bound, from random initial state (not a unit test; tests are written separately
from this specification); the XGMII words were parsed independently and every FCS compared
with zlib's ``crc32``: 19 runs, all passing, among them 200 back-to-back 64-byte frames
(10.5 cycles and 12 gap octets per frame, ``mac_ready_o`` high 8 cycles per frame), 1000
back-to-back 64-byte frames with 191 changes between the express and preemptable inputs
(again 10.5 cycles per frame), 600 mixed express and preemptable frames of 1 to 1514 octets
(sum of gaps within 3 octets of ``n x 12``), frames without padding, ``eof`` errors (/E/),
underrun aborts, gaps 8, 13 and 31, frames of 8000 to 9212 octets, remote fault (ordered
sets, frames discarded and counted), remote idle, transmit disable (no frame lost), and a
reset of merge and framer under traffic (the frame on the line is cut, the one inside the
merge is discarded as a stray beat sequence, the following frames are correct). Counters
matched in every run.

A directed simulation of ``vg_txfr_top`` alone with every mPacket kind (82 mPackets:
EXPRESS, START with all four SMD-S codes, START and CONT fragments of one frame with
express frames between them, VERIFY, RESPOND), checked against the IEEE 802.3br SMD and
fragment count codes and zlib's ``crc32``: preambles, padding, FCS of whole frames, mCRC
of non-final fragments over the frame octets so far, the final FCS over the whole frame
across fragments, and the counters all matched. Not run: synthesis and timing analysis.

With preemption built, the framer unit tests (``make test-txfr_basic`` ...
``test-txfr_txmm``) and the top-level tests named on the TX MAC merge page pass with
``vg_txfr_sfd_chk`` bound; the mPacket kinds from the merge (START and CONT fragments with
express frames and VERIFY/RESPOND between them) ran in smoke simulations outside the
suite, parsed independently with zlib's crc32 (see the TX MAC merge page).

With the error-end rule: the thirteen framer unit tests (``make test-txfr_basic`` ...
``test-txfr_onestep_mpkt``) passed with the new checker properties bound; the unit
bench's gap model applies step 5 of "Deficit idle count", and
``txfr_err`` (200 frames at gap 12, 40 % of them ending with /E/) fails on the rule's
absence (``a_no_start_after_err``) and passes with it. Top-level tests that pass:
``top_gw25_express_start`` (worst 27, mean 18.12 core cycles), ``top_gw25_throughput`` and
``top_sp10_throughput`` (line rate at 64 to 9216 octets), ``top_gw10_ct_underrun``,
``top_gw25_ct_underrun``, ``top_gw25_ct_latency``, ``top_gw10_ptp_errcpl``,
``top_gw10_ptp_errcpl_ct``, ``top_gw25_ptp_errcpl_ct``, ``top_gw10_ptp_errcpl_mm``,
``top_gw10_ptp_errcpl_q``, the flow-control tests ``top_gw10_fc_rx_pause``,
``top_gw25_fc_rx_pause``, ``top_gw10_fc_rx_pfc``, ``top_gw25_fc_rx_pfc``,
``top_gw10_fc_pmac``, ``top_gw25_fc_pmac``, ``top_gw10_fc_tx_xoff``,
``top_gw25_fc_tx_xoff``, and ``top_gw10_pwr_quiesce_pfc``, ``top_gw10_pwr_qsc_race``,
``top_gw25_pwr_qsc_race``, ``top_gw25_quiesce_time``, ``top_gw10_pwr_quiesce_wake``.

With the transmit enable and the class pause at the merge (the framer has neither
input): lint, the elaboration check and the synthesis above; the thirteen framer unit
tests pass, ``txfr_txen`` now expecting every handed-over frame at its deficit idle count
slot while the bench's enable is low (the bench's merge, ``+TXMM``, takes the enable), with
the checker's ``a_start_wait`` (a first beat waits at most 16 cycles for its start slot).
The top-level tests of this run are listed on the TX MAC merge page ("What was run").
