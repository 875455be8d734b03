==================================
TX MAC merge ``vg_txmm_top``
==================================

Folder ``rtl/txmm``, file list ``rtl/txmm/txmm.f``. The ports are those of "TX MAC merge"
in the architecture specification (unit section, with the selector and link-status ports,
and "Interfaces of the TSN features"); this page adds no port. The unit is the transmit side of the MAC Merge sublayer of
IEEE 802.3, Clause 99 ("MAC Merge sublayer"): it merges the express (``tx_e_*``) and
preemptable (``tx_p_*``) streams of the queue manager and its own VERIFY and RESPOND
mPackets onto the one ``mac_*`` stream of the framer, cuts preemptable frames into
fragments, runs the verify/respond handshake, and holds preemptable traffic on request.
The framer builds the mPacket on the line (SMD, fragment count, mCRC or FCS).

mPacket format
==============

From the mPacket format of IEEE 802.3 Clause 99, checked against ``vg_mac.vh``:

==============  ===========================================  ============================
mPacket         seventh and eighth preamble octets           ends with
==============  ===========================================  ============================
EXPRESS         0x55, SMD-E 0xD5 (the SFD)                   FCS
START           0x55, SMD-S0..S3 0xE6 0x4C 0x7F 0xB3         FCS (whole frame) or mCRC
CONT            SMD-C0..C3 0x61 0x52 0x9E 0x2A, then the     FCS (last fragment) or mCRC
                fragment count 0..3 0xE6 0x4C 0x7F 0xB3
VERIFY          0x55, SMD-V 0x07                             mCRC
RESPOND         0x55, SMD-R 0x19                             mCRC
==============  ===========================================  ============================

SMD-S and SMD-C carry the frame count (``smd_idx``) modulo 4, the CONT fragment count
(``frag_cnt``) starts at 0 for the first continuation and counts modulo 4. The codes of
``VG_MM_SMD_S``, ``VG_MM_SMD_C``, ``VG_MM_FRAG_CNT``, ``VG_MM_SMD_V`` and ``VG_MM_SMD_R``
agree with the table. The mCRC of a non-final fragment is the CRC of every octet of the
frame sent so far, computed as the FCS, with ``VG_MCRC_XOR`` (0x0000FFFF, FCS value octet
0 in bits 7:0) applied: the first two CRC octets on the line are complemented. The final
fragment carries the FCS of the whole frame. VERIFY and RESPOND carry 60 zero octets.

Structure
=========

::

  tx_e_* ---------------------------------------------+
                                                      |
  tx_p_* --+------------------------------------------+--> arbiter --> vg_reg_slice --> mac_*
           +--> vg_txmm_pmac: labels, cut, counts      |   grant_q,
                                                      |   busy_q
               vg_txmm_verify: verify state, timer,  --+
               RESPOND queue, mPacket beats (m_*)
  hold_req_i --> hold_q --> hold_eff_q (hold in force) --> pmac, arbiter
  fc_pause_i --> vg_txmm_pause (held), cfg_tx_en_i --> txen_q: first beats that may not
                 go --> go registers, arbiter, cut
  sts_rx_q_cells_i, FC_CMD --> vg_txmm_fcgen: XOFF/XON, frame beats (f_*) --> arbiter

=====================  ================================================================
module                 function
=====================  ================================================================
``vg_txmm_pmac``       preemptable MAC: mPacket labels of every preemptable beat, the cut
                       of a frame into fragments, frame count and fragment count; the
                       frame in progress and its yield octets for the selector
``vg_txmm_verify``     verify state diagram, verify timer on the ms time base, RESPOND
                       queue, the beats of VERIFY and RESPOND mPackets, verify status,
                       ``sts_tx_active_o``, the restart on a link failure
``vg_txmm_fcgen``      PAUSE/PFC generator: XOFF/XON per RX class, what the far end was
                       told, refresh timer, software request, the 8 beats of a MAC
                       control frame, ``fc_pending_o``
``vg_txmm_adv``        holdAdvance and releaseAdvance: the constant table per rate and
                       addFragSize, registered
``vg_txmm_pause``      class pause: per class the cycles its pause has been high; a
                       class paused for 64 cycles is held
``vg_txmm_top``        express labels, hold register, transmit enable register, the grant
                       and the go registers, the output register slice,
                       ``evt_mm_frag_tx_o`` and ``evt_mm_hold_o``
``vg_reg_slice``       common cell, 105 bits: the 97 stream bits and 8 label bits
=====================  ================================================================

Arbiter
=======

Four sources: MAC control frames (F, from ``vg_txmm_fcgen``), express input (E),
VERIFY/RESPOND mPackets (M) and preemptable input (P).
A registered grant (``grant_q``) chooses the source whose ready is raised:
``tx_e_ready_o = s_ready & (grant = E) & e_go_q``, ``tx_p_ready_o = s_ready & (grant = P)
& p_go_q``, M and F move a beat when granted and ``s_ready`` (the output slice's
registered ready), a first beat only with ``txen_q``; the go registers are described
under "Class pause" and "Transmit enable" (without a pause and with the transmit enable
high, ``e_go_q`` is 1 and ``p_go_q`` is ``busy_q | ~hold_eff_q``). No input valid reaches
a ready in the same cycle. ``busy_q`` is set from the first to the last beat of the
granted mPacket.

* Inside an mPacket the grant does not move.
* At the end beat of any mPacket the grant moves to F when a MAC control frame waits, else
  to E when an express beat is waiting (each valid is its waiting sof beat); at the end of
  an express frame with no MAC control frame waiting it stays on E.
* Between mPackets (``busy_q`` low, no beat moving) the grant moves to the first source
  with a beat: F, E, then M, then P (not while a hold is in force).
* A first beat that may not go counts as no beat for these rules: a data frame's whose
  class is held (paused for the reaction time, see "Class pause"), and any source's while
  the transmit enable is low (see "Transmit enable").
* A waiting MAC control frame cuts a preemptable frame as a waiting express frame does
  (``vg_txmm_pmac`` sees the waiting express beat OR the generator's valid, each only
  when its first beat may go).
* A P mPacket starts only while no hold is in force; once started it runs to its end beat,
  which ``vg_txmm_pmac`` places at the next allowed boundary.

VERIFY and RESPOND mPackets go between frames or between the fragments of a preempted
frame; they never cause a cut (they wait for the end of the preemptable mPacket).

Class pause
-----------

``fc_pause_i`` (level, bit c = class c: the RX MAC's pause, the selector's ``pause_i``)
holds data frames that the selector popped before a pause took effect and that then wait:
at the queue engine (the quiesce hold), at the merge input behind the other input's
frames, or at the merge input while the transmit enable is low. ``vg_txmm_pause`` counts
per class (common cell ``vg_high_for``) the consecutive cycles the pause has been high (7 bits,
saturating at 64) and marks a class *held* once it has been paused in each of the
last 64 cycles (registered, with its value for the next cycle). A first beat
(``tx_e_sof_i`` or ``tx_p_sof_i``) of a held class:

* is not taken: the ready of its input stays low;
* is passed over by the grant (at an mPacket end and between mPackets), which moves to
  the next source that may go;
* causes no cut of a preemptable frame (``vg_txmm_pmac`` sees no waiting express frame
  for it).

Not held: MAC control frames of the generator, VERIFY and RESPOND mPackets, and the beats
after a first beat, among them the CONT of a preempted frame (its first beat is no
``sof`` of the frame), so a frame that has started always finishes.

Reaction time: 64 cycles. The selector stops popping a paused class within its own
pipeline; a frame it popped just before reaches the merge's input within about 30 cycles
when nothing holds it (the selector and read pipelines and the words of the frame ahead of
it in the engine's prefetch: the buffer takes an engine's next pop only once every word of
its previous frame has been requested; TX queue manager page, "Read side"), and goes as it
did without the rule, so the other classes of its input are not held behind it (the PFC
case: one priority paused, the others keep sending). A frame that waited longer than the
reaction time (the quiesce hold, a long frame of the other input, ``MAC_CTRL.TX_EN``
low) is held until its pause ends; the framer holds no frame.

Pause to line. With ``fc_pause_i[c]`` high from cycle t, no first beat of class c is
taken from cycle t + 64 on. One taken in cycle t + 63 goes into the output slice, which
can hold one more beat ahead of it: a one-beat frame A at the slice's head since t + 63,
while the framer, having taken the beat of the frame before A (a one-beat frame too, the
longest case) in t + 62, still sends that frame's 7 pad slots and S gap slots. With
S = floor((TX_IPG + 15) / 8) (``cfg_ipg_bytes_i``, below 8 as 8: the most gap slots
after a 4-octet last word, at lane offset 4 with a deficit of 3), A's start slot is at
t + 69 + S at the latest, its beat at t + 70 + S, the frame's own start slot at
t + 77 + 2S and its /S/ on the framer's ``xgmii_txd_o`` 3 cycles later:

* at most t + 80 + 2S: t + 86 at the default gap of 12 octets (S = 3), t + 90 at 31
  (S = 5), t + 84 at 8 (S = 2); longer or unpadded frames ahead leave less.

This is inside the pause reaction time that IEEE 802.3 Annex 31B allows (60 pause quanta
at 10 Gb/s, 480 core cycles).

A smoke simulation outside the suite (merge and framer, a stream of one-beat frames of 1
to 8 octets, padded, every third one of a paused class, 150 pauses at spread phases)
measured 90, 85 and 84 core cycles from the pause's first cycle to the latest such /S/
at gaps 31, 12 and 8, and no first beat of the class taken 64 or more cycles into a pause.

The readies stay ANDs of registers: the class of a beat cannot reach a ready in the cycle
the beat arrives. Each input has a go register (``e_go_q``, ``p_go_q``) loaded with the
check for the next cycle: it is set while the mPacket in progress continues (``busy_d``),
or when no class will be held, or when a beat waits at the input, is not taken in this
cycle and will not be the first beat of a held class (an AXI4-Stream beat does not change
while it waits); after a cut beat the preemptable go register is set as well (the next
beat is a continuation). The preemptable one is cleared while a hold is in force outside an
mPacket (``hold_eff_d``), as before. So:

* while no class is held the merge works as without this rule: no added cycle for the
  express start or the cut-through start, and the line rate is kept;
* while some class is held, a first beat that arrives at an input is taken one cycle
  after it arrives (it has to be seen once), also for classes that are not held; between
  two frames of one input this cycle falls inside the framer's gap and preamble slots
  (the output slice holds two beats), so the line rate is kept.

What the structure forces on the other classes. Each input is one stream in the order the
queue manager's engine pops: a held first beat at the express input holds every express
frame behind it, of any class, until its pause ends, and likewise at the preemptable
input (this is why the hold waits for the reaction time: frames in flight at the pause
would otherwise hold their input for the whole pause). Across the two inputs nothing more
is held: a held express frame takes no grant and cuts nothing, so a preemptable frame that
may go gets the grant in the cycle after the arbiter is free (or has it) and its first
beat is taken in the cycle after that at the latest, as with no express frame waiting
under the same pause; a held preemptable frame keeps no express frame, MAC control frame
or VERIFY/RESPOND mPacket from the grant either. A data frame whose first beat is already
in the output slice when its class becomes held has been taken: it goes on to the framer,
which starts it after the pad, gap and preamble slots ahead of it ("Pause to line").

Transmit enable
---------------

``cfg_tx_en_i`` (``MAC_CTRL.TX_EN``, level) is registered once (``txen_q``: its value in
the cycle before). The merge takes the first beat of a frame or mPacket from any source
(an express frame, a preemptable START or EXPRESS, a MAC control frame of
``vg_txmm_fcgen``, VERIFY, RESPOND) in cycle t only if ``cfg_tx_en_i`` was high in cycle
t - 1. Such a first beat is treated as one of a held class: it is not taken, the grant
passes over it and it causes no cut (a preemptable frame at the merge input is then cut
only for a hold). Not held: the beats after a first beat and the CONT of a preempted frame
(its first beat is no ``sof`` of the frame), so a frame or mPacket that has started
finishes, and a preempted frame's continuation goes while every first beat waits.

For the two data inputs the enable enters the go registers as a held class does: the
per-class vector that the beat's class selects is ``held`` OR NOT ``txen_q``, and its value
for the next cycle, ``held_nx`` OR NOT ``cfg_tx_en_i``, feeds the go registers. The readies
stay ANDs of registers, and the class select into the grant and the cut keeps its depth
(the OR is on the register side of the select). The MAC control and VERIFY/RESPOND beats
come from registers of the generator and the verify block: their valid towards the grant
and the slice, and the generator's ready, are ANDed with ``txen_q`` OR NOT ``sof``.

With the enable low the merge hands over no new frame; every frame or mPacket whose first
beat it has taken goes to the line through the framer, then the line is idle. When it is
high again from cycle r, a waiting first beat is taken in cycle r + 1 when the grant is
on its source (its go register was set in r), else in r + 2 (the grant moves in r + 1),
under the rules above (class pause, hold, grant order). The selector stops new pops 3
cycles after the enable falls (transmission selector page); a frame it popped in those
cycles waits at the merge input. A change of ``cfg_tx_en_i`` clears ``sts_idle_o`` at once,
as one of ``link_ok_i`` does, so that a gated merge is clocked and ``txen_q`` and the go
registers follow the enable before a beat arrives.

PAUSE/PFC generator (``vg_txmm_fcgen``)
=======================================

Interface in the architecture, "TX: PAUSE and PFC generator". ``sts_rx_q_cells_i`` is
registered once; per class the XOFF state is set when the count reaches the XOFF
threshold and cleared when it falls to the XON threshold (XOFF 0: cleared). The wanted
state per priority is the XOFF state of its ``cfg_pcp_map_i`` class. The generator keeps
what the far end was last told (PFC: one bit per priority; PAUSE: one bit) and starts an
automatic frame when ``cfg_fc_tx_en_i`` and the two differ, or a refresh is due (the far
end is held and ``cfg_fc_refresh_i`` quanta, counted in 8-cycle steps, have passed since
the last automatic frame started). At the start the frame's fields are registered:
opcode, vector (PFC: the changed priorities, and every priority in XOFF on a refresh) and
the time fields (the priority's ``cfg_fc_quanta_i`` when named and in XOFF, else 0; PAUSE:
``cfg_fc_quanta_i[15:0]`` or 0); what was told is updated for the named priorities; a
change during the frame is seen after it and sent in the next one. A software request
(``fc_sw_req_i``) waits until no frame is being sent and no automatic frame is due, then
sends the vector ``cfg_fc_sw_vector_i`` (PFC) or priority 0's quanta (PAUSE) and changes no
state.

The 60 octets leave in 8 beats from a multiplexer on the beat count (DA and SA octets 0-1;
SA octets 2-5, 0x8808 and the opcode; parameters; times; zero pad; 4 octets on the last
beat). ``fc_valid_o`` is the ``busy`` register, the beat holds until ``fc_ready_i``.
``fc_pending_o`` is registered: high from the cycle after a trigger (or a request) until
the cycle after the last beat moved. Latency: a threshold crossing on
``sts_rx_q_cells_i`` to ``fc_valid_o`` 3 cycles (register, XOFF state, start); then the
merge takes the frame at the next mPacket end. An express frame may wait for one 84-octet
MAC control frame ahead of it, up to 11 cycles beyond the express-start budget ("Latency").

Preemptable MAC (``vg_txmm_pmac``)
==================================

Preemption is active (``sts_tx_active_o``) while ``cfg_pmac_en_i`` and
``cfg_preempt_en_i`` are set and verification has succeeded or is disabled
(``cfg_verify_en_i`` = 0). The format of a frame is fixed at its sof beat:

* not active: the frame goes whole as EXPRESS with ``final`` = 1 (the transmit format of
  Clause 99 while preemption is not active), after the mPacket on the line, never cut;
* active: the frame starts as START with SMD-S[``smd_idx``]; the frame count advances at
  the end of every frame sent as mPackets.

A START or CONT mPacket ends before the frame's last beat (a cut: ``final`` = 0, the framer
appends the mCRC) on the first beat at which all of the following hold:

* preemption is still active, and an express frame waits at the merge input
  (``tx_e_valid_i``) or a hold is in force;
* the fragment holds at least 64 x (1 + ``cfg_add_frag_i``) octets with its mCRC (the
  addFragSize minimum of Clause 99: 60 + 64n data octets, which whole 8-octet beats reach
  at 8 x (1 + n) beats: 64, 128, 192 or 256 data octets);
* at least 60 octets of the frame follow the beat (the last fragment is at least 64
  octets with its FCS).

The rest of the frame resumes, when it next has the grant, as a CONT mPacket with SMD-C of
the same frame count and the fragment count of this continuation. A frame is therefore
not cut before its minimum fragment has been sent, nor when its remainder would be
shorter than the minimum final fragment; the express frame then waits for the allowed
beat or the frame's end. The fragment rules run on registered state: ``frag_beats_q``
(beats of the current fragment, saturating at 32), ``rest_q`` (octets of the frame after
the beat at the input, from ``tx_p_len_i`` at sof, less 8 per beat) and ``cut_ok_q``
(computed one beat ahead by constant compares: the beat at the input may end a fragment).
The cut itself is ``cut_ok_q`` AND the waiting express valid AND active, so an express
frame that arrives on an allowed beat ends the fragment on that beat. Preemptable frames
are padded only as whole frames (the framer pads EXPRESS and unfragmented START frames);
a fragmented frame is at least 124 octets, so no fragment needs a pad.

``evt_mm_frag_tx_o`` (MACMergeFragCountTx of IEEE 802.3 Clause 30, counted by the
statistics unit) pulses for every CONT mPacket sent (one per cut).

Verify and respond (``vg_txmm_verify``)
=======================================

The verify state diagram of IEEE 802.3, 99.4.7 (Figure 99-8, verify state diagram) with
verifyLimit = 3 (``VERIFY_LIMIT``):

=========  ====================================================  =================
state      action and exit                                       ``sts_verify_o``
=========  ====================================================  =================
DISABLED   ``cfg_verify_en_i`` = 0; preemption is active with     5 disabled
           both enables
INIT       waits for both enables (``cfg_pmac_en_i``,             1 initial
           ``cfg_preempt_en_i``) and the link (``link_ok_i``),
           attempts 0, then SEND
SEND       a VERIFY mPacket is requested; at its last beat:       2 verifying
           attempts + 1, WAIT
WAIT       timer from the end of the VERIFY mPacket; a RESPOND    2 verifying
           received (``rx_respond_i``): OK; timer expired:
           SEND, or FAIL after the third attempt
OK         verification succeeded, preemption active              3 succeeded
FAIL       no response after 3 attempts; preemption not active    4 failed
=========  ====================================================  =================

``cfg_verify_en_i`` low goes to DISABLED from any state; with it high, DISABLED goes to
INIT, and any state goes to INIT when an enable drops (a VERIFY mPacket being sent is
finished first). Toggling an enable therefore restarts verification.
``evt_verify_done_o`` pulses on entering OK or FAIL; ``sts_tx_active_o`` follows the
state registered (2 cycles after the configuration).

Link failure. The verify state diagram enters INIT_VERIFICATION whenever ``link_fail`` is
true (IEEE 802.3, 99.4.7): ``link_ok_i`` (level; no local or remote fault at the
reconciliation sublayer, the status the framer's ``rs_tx_*`` inputs carry) is registered
(``link_ok_q``); while it is low in SEND, WAIT, OK or FAIL the state goes to INIT (a VERIFY
mPacket being sent is finished first; a failure seen during it is kept, ``lf_pend_q``, so
that a fault shorter than the mPacket still restarts verification) and
``evt_mm_verify_restart_o`` pulses once (one cycle, registered, in the first cycle of
INIT; the statistics unit counts it, port counter n = 22). INIT waits while the link
is down (``sts_verify_o`` = 1 initial, preemption not active) and, once it is up, sends the
first VERIFY. Preemptable frames that start meanwhile go whole in express format
(``sts_tx_active_o`` low), until verification succeeds again. A link failure in DISABLED
(verification off) or in INIT changes nothing and is not counted. A frame that was already
cut keeps its format: its continuation goes as CONT (see Known weaknesses). The merge's
``sts_idle_o`` is the idle register AND (``link_ok_q`` = ``link_ok_i``): a change of the link
status wakes a gated merge in the next cycle (the idle register does not run while the
clock is stopped), so the restart also happens with clock gating on; the fault must last
at least 3 cycles to be seen after a wake (the reconciliation sublayer's fault status
lasts far longer).

Timer: a 20-bit down-counter reloaded with ``cfg_ms_cycles_i`` counts the core cycles of
each ms and a 16-bit counter the ms; the timer expires when the ms count reaches
``cfg_verify_time_i`` (0 acts as 1). No software timer is involved.

RESPOND: every ``rx_verify_i`` adds one RESPOND mPacket to a queue of up to 3 (a fourth
verify received before any response has gone is answered by the queued ones); RESPOND goes
before VERIFY. The mPacket beats are 7 of 8 zero octets and a last beat of 4, ``final`` 0,
class 0, length 60.

Outputs to the selector
=======================

Three registered outputs for the selector's guard band (architecture, "Unit interfaces",
TX MAC merge). They describe the merge in the same cycle: each register is loaded with the
value of the state after the current cycle's beat (computed from the next state of
``vg_txmm_pmac``), so no logic follows them and no long path starts at them.

* ``mm_preempt_active_o``: ``sts_tx_active_o`` (preemption active: both enables and
  verification succeeded or disabled); only while it is high does the merge cut a
  preemptable frame, for an express frame or a hold.
* ``mm_pre_busy_o``: a frame of the preemptable stream is open at the merge input: high
  from the cycle after its first beat is taken to the cycle its last beat is taken, in
  either format (mPackets, or whole in express format while preemption is not active), and
  also while a preempted frame waits for its continuation.
* ``mm_pre_yield_octets_o`` (14 bits): the line octets that the open preemptable frame
  still occupies before an express frame could follow it, counted from the merge input
  (the octets already taken by the merge are not counted: the output slice and the framer
  are a constant pipeline that the express frame passes through as well). 0 when
  ``mm_pre_busy_o`` is low. Otherwise, with ``left`` the octets of the frame not yet taken
  (its length padded to 60, less 8 per beat taken), ``fb`` the beats of the current
  fragment already taken (0 for a continuation that has not started) and
  ``minb`` = 8 x (1 + addFragSize) the beats of the minimum fragment:

  - ``k`` = max(1, ``minb`` - ``fb``): beats from the next beat to the earliest beat that
    may end the fragment (the minimum fragment rule: 64 x (1 + addFragSize) octets with
    the mCRC, whole 8-octet beats, as the merge cuts);
  - ``data`` = 8 x ``k`` when the frame goes as mPackets, preemption is active and
    ``left`` >= 8 x ``k`` + 60 (at least 60 octets follow that beat: the final fragment
    is at least 64 octets with its FCS); else ``data`` = ``left`` (no further cut: to the
    end);
  - value = ``data`` + 4 (mCRC or FCS) + 12 (the minimum inter-packet gap of IEEE 802.3,
    96 bit times), + 8 (preamble, SMD-C and fragment count) while a preempted frame waits
    for its continuation; 0 while it waits and a hold is in force (the continuation cannot
    start); saturated at 16383.

  The gap counted is 12 octets whatever ``TX_IPG``: a larger configured gap and the up to
  3 octets of the deficit idle count are the selector's to add (it has
  ``cfg_ipg_bytes_i``). The value is the earliest the line is free: an express frame that
  reaches the merge after that beat has passed cuts the frame at its arrival instead, which
  the selector's own pop-to-line latency covers.

Examples (addFragSize 0, ``minb`` = 8): a 1518-octet frame (1514 octets without the FCS)
after its first beat (``fb`` = 1, ``left`` = 1506): ``k`` = 7, ``data`` = 56, value 72;
the same frame 100 beats in (``left`` = 714): ``k`` = 1, ``data`` = 8, value 24; with
``left`` = 66 (under 8 + 60): no further cut, value 66 + 16 = 82; a 100-octet frame after
its first beat (``left`` = 92, under 56 + 60): value 108, to its end.

Hold and release
================

``hold_req_i`` is registered (``hold_q``); the hold is in force (``hold_eff_q``) while it
is high and preemption is active. In force, the preemptable mPacket on the merge input ends
at its next allowed boundary (as for a waiting express frame) and no preemptable mPacket
starts (neither a START nor the CONT of a preempted frame) until release; express frames
and VERIFY/RESPOND mPackets go on. ``evt_mm_hold_o`` (MACMergeHoldCount) pulses for every rise of
the hold in force. While preemption is not active the hold has no effect (there is no
fragment boundary), as IEEE 802.1Q has Set-And-Hold-MAC act as SetGateStates when
preemption is not enabled: preemptable frames then go out as the MAC sends them without
preemption (whole, express format, after the frame on the line).

holdAdvance and releaseAdvance
------------------------------

IEEE 802.1Q, 12.30.1 (frame preemption parameter table) defines holdAdvance and
releaseAdvance as properties of the underlying MAC, in ns; the gate control list issues a
Set-And-Hold-MAC holdAdvance ahead of its entry and a Set-And-Release-MAC releaseAdvance
ahead (IEEE 802.1Q, "Enhancements for scheduled traffic", gate operations). ``vg_txmm_adv`` gives them from a constant
table per line rate (``cfg_rate_25g_i``, level) and addFragSize, in core cycles
(``mm_hold_adv_cycles_o``, ``mm_rel_adv_cycles_o``, for the selector) and in ns
(``sts_mm_hold_adv_ns_o``, ``sts_mm_rel_adv_ns_o``, for the read-only registers
``MM_HOLD_ADVANCE`` and ``MM_RELEASE_ADVANCE``), registered (1 cycle after a change of the
rate or addFragSize). The reference point on the line is the framer's XGMII output: the
PCS adds the same latency to every octet, express or preemptable.

holdAdvance, worst case, ``hold_req_i`` first high in cycle r, preemption active since
before the preemptable frame started, ``TX_IPG`` = 12:

=====================================================  ===============================
step                                                   cycles
=====================================================  ===============================
``hold_q``, ``hold_eff_q``: the hold in force          2 (in force from r + 2)
a START taken in r + 1, the last cycle it may start    (included above)
framer: the previous frame's gap slots (FCS spill,     3 (preamble slot at r + 5 at the
gap, deficit idle count) before the preamble slot      latest)
beats of the mPacket: the minimum fragment and, when   8 x (1 + addFragSize) + 8
the final fragment rule forbids the cut there, the
rest of the frame (at most 59 octets: 8 beats)
last beat to its mCRC or FCS on the XGMII (spill)      4
sum (r to the last preemptable octet on the XGMII)     8 x (1 + addFragSize) + 17
=====================================================  ===============================

releaseAdvance: ``hold_req_i`` first low in cycle r, a preemptable frame (or a preempted
frame's continuation) waiting and nothing else: ``hold_eff_q`` low from r + 2, the grant
moves to the preemptable input (r + 3), its first beat is taken in r + 3, the framer sees
it in r + 4 and puts /S/ on the XGMII 3 cycles later: 7 cycles to the first preemptable
octet (6 when the grant is already on the preemptable input).

The ns values are the cycles at the rate's core clock (2.56 ns at 25G, 6.4 ns at 10G),
rounded up:

===========  ========================  ==================  ==================
addFragSize  holdAdvance (cycles)      25G (ns)            10G (ns)
===========  ========================  ==================  ==================
0            25                        64                  160
1            33                        85                  212
2            41                        105                 263
3            49                        126                 314
any          releaseAdvance 7          18                  45
===========  ========================  ==================  ==================

The figures are derived from the pipeline by construction (this section); they are not
measured by a test of the suite yet.

Latency
=======

Core cycles, by the pipeline's construction:

* 1 cycle from an input beat to ``mac_*`` (the output register slice), one beat per cycle
  inside an mPacket and between mPackets of one source; a change of source costs at most
  one cycle, which the framer's preamble and gap slots absorb.
* Express frame waiting behind a preemptable mPacket, express sof at the merge input in
  cycle t, beat at the preemptable input allowed to end: the cut beat is taken in cycle t,
  the express sof in t + 1, /S/ on ``xgmii_txd_o`` in t + 7 (merge 1, framer: mCRC spill
  with /T/ and gap 3, preamble to /S/ 3) and at ``scr_blk_q`` of the PCS transmitter in
  t + 10.
* Wait for an allowed beat: at most 9 beats, the arrival beat included, when the remainder
  rule holds the frame to its end (fewer than 60 octets after the arrival beat); up to
  8 x (1 + ``cfg_add_frag_i``) beats from the start of the fragment for the minimum
  fragment; and up to 8 x (1 + ``cfg_add_frag_i``) + 8 beats, the whole mPacket, when it
  has no allowed cut.
* The framer takes no beat in its pad, gap and preamble slots. The output slice holds two
  beats, so the merge takes an mPacket's first beats while the framer still sends the
  slots before it: the pad slots of a whole frame under 60 octets just ahead (8 - k for a
  frame of k beats, at most 7), then at ``TX_IPG`` = 12 at most 3 gap and preamble slots
  (the start slot is at most 3 slots after the previous frame's last slot: TX framer page,
  "Deficit idle count"). An mPacket of B beats whose first beat is taken in cycle t has
  its last beat taken by t + B + 2 + p, with p those pad slots.
* Class pause: ``fc_pause_i`` high from cycle t holds first beats of its class from cycle
  t + 64; ``fc_pause_i`` low in cycle t lets a waiting first beat go in t + 1. While any
  class is held a first beat that arrives at an idle input is taken one cycle later than
  otherwise (none of the figures below is measured with a pause in force). A frame of
  the class has its /S/ on the framer's output by t + 80 + 2 x floor((TX_IPG + 15) / 8)
  at the latest: t + 86 at a gap of 12, t + 90 at 31 ("Pause to line").
* Transmit enable: ``cfg_tx_en_i`` low in cycle t - 1 holds every first beat in cycle t
  (1 cycle, the ``txen_q`` register); high from cycle r, a waiting first beat is taken in
  r + 1 (grant on its source) or r + 2.

Express-start budget of the specification (40 core cycles from the cycle an express frame
becomes eligible at the selector to its /S/ block at ``scr_blk_q``, with a 1518-byte
preemptable frame on the line, 25G clocks, ``TX_IPG`` = 12, no gate control list running).
The express frame reaches the merge input in cycle t. An mPacket whose first beat is taken
in t or before goes on to a beat that may end it (the arrival beat itself may), and the
express frame is taken in the cycle after that beat. The worst case is an mPacket whose
first beat is taken in t:

=====================================================  ==================================
stage                                                  cycles
=====================================================  ==================================
queue status, selector, read engine to ``tx_e_valid``  at most 12 (architecture latency
                                                       budget)
t to the beat that ends the mPacket, B beats from t    at most B + 2 + p ("Latency"; p
                                                       the pad slots of a frame under 60
                                                       octets just ahead, else 0)
that beat to the express /S/ block at ``scr_blk_q``    at most 10 (express sof 1 cycle
                                                       later, /S/ block 9 after that)
sum                                                    at most B + 24 + p
=====================================================  ==================================

B by the mPacket on the line when the express frame arrives:

* a START of the 1518-byte frame, or a CONT that may be cut: its minimum fragment,
  B = 8 x (1 + addFragSize);
* an mPacket with no allowed cut, which ends its frame: at most 8 x (1 + addFragSize) + 8
  beats. It is a CONT whose rest after its minimum fragment is under 60 octets (under 64
  with the FCS), or a whole preemptable frame queued behind the 1518-byte one that is
  shorter than 64 x (2 + addFragSize) octets with its FCS;
* near the frame's end (remainder rule) no slot without a beat comes between the frame's
  beats, since the pad, gap and preamble slots come only before an mPacket's first beat:
  at most 9 beats from the arrival beat, and the sum is at most 12 + 8 + 10 = 30 cycles.

===========  ===========  =======================  =========================  ==========
addFragSize  frame's end  START, or CONT that may  mPacket with no allowed    40-cycle
                          be cut (p = 0 / 7)       cut (p = 0 / 7)            target
===========  ===========  =======================  =========================  ==========
0            30           32 / 39                  40 / 47                    p = 0
1            30           40 / 47                  48 / 55                    no
2            30           48 / 55                  56 / 63                    no
3            30           56 / 63                  64 / 71                    no
===========  ===========  =======================  =========================  ==========

A MAC control frame that waits goes before the express frame (grant order) and adds up to
11 cycles: its 8 beats and up to 3 gap and preamble slots before them. A running gate
control list adds to the first stage (the guard band's second status sample and its pause
after each pop). The 40-cycle target is therefore assured only for addFragSize 0 (the
64-octet minimum fragment of the specification), and there only while no frame that the
framer pads (under 57 octets: p > 0) is just ahead of an mPacket with no allowed cut, no
MAC control frame waits and no gate control list runs; the other cases can exceed it
(README, "Known issues"). The figures are derived from the stages; ``make
test-top_gw25_express_start`` measures a single preemptable frame on an idle line at
addFragSize 0 (README, "Measured results"), and no test of the suite measures the other
cases.

Timing
======

``make synth-unit-txmm`` (Yosys onto ASAP7 RVT cells, OpenSTA at the slow corner, gateway
parameters, the unit's own constraints with 30% of the period at the ports): 4,021 cells,
762 flip-flops, 8 clock gates; worst register-to-register setup slack 1,712.8 ps at
2,560 ps (18 levels, the output slice's ready register into the yield register of
``vg_txmm_pmac``), worst path through the ports 905.3 ps (``cfg_tx_en_i`` to
``sts_idle_o``, 2 levels: the port budgets take 60% of the period). The arbiter's
endpoints: 1,313.4 ps into ``grant_q``, 1,320.0 ps into the go registers (both from
``tx_e_cls_i``: the class of the waiting express beat into the held or disabled select),
1,375.9 ps into the output slice (from ``tx_p_valid_i``); ``txen_q`` 1,743.3 ps; the pause
counters 1,669.1 ps. With the sensor-port parameters (``SYN_CFG=sensor_port``): 3,062
cells, 612 flip-flops, 8 clock gates, 1,638.3 ps register to register, 906.4 ps through
the ports (``cfg_tx_en_i`` to ``sts_idle_o``). Before placement, not a sign-off figure.
The deepest logic is the cut decision (registered ``cut_ok_q`` AND the waiting express
valid that is not held) feeding the end label, the grant and the slice, and the yield: the
next beat count, a 6-bit subtract, a 14-bit compare and a 14-bit add into the output
register; the fragment rules are constant compares on registers and a 14-bit decrement per
beat.

Checkers
========

``dv/assert/txmm/txmm_bind.sv`` binds ``vg_txmm_top_chk``:

* streams: the hold rule on all three (inputs as the producer's duty), known handshakes,
  grant and status, output byte counts and kinds, one mPacket at a time on the output,
  mPackets neither lost nor invented (at most three inside the merge);
* grant: one source moves a beat at a time, the grant kept inside an mPacket, express
  taking it at an mPacket end and between mPackets, VERIFY/RESPOND only while granted;
* MAC merge: EXPRESS ends with the FCS, VERIFY and RESPOND are 60 octets with the mCRC,
  a preemptable mPacket ends with the mCRC exactly when it ends before the frame's last
  beat;
  a non-final fragment holds at least 64 x (1 + addFragSize) octets with its mCRC and a
  final CONT at least 64 with its FCS; no START while a frame is unfinished, every CONT
  with the open frame's SMD frame count and the next fragment count modulo 4; at the
  merge input, counted from the queue manager's length independently of the RTL, a cut
  only within the rules and while active, and a cut as soon as the rules allow while an
  express frame waits; no START while held or not active, no CONT while held, frames in
  express format while not active;
* verify: RESPOND mPackets never outnumber the verifies received, VERIFY only while
  verifying and at most 3 per verification, status codes 1..5, the done event with a final
  status, active only with both enables and a succeeded or disabled verification; a link
  failure in a succeeded verification ends preemption 2 cycles later, the restart event
  only with the initial status;
* selector outputs: no yield octets while no preemptable frame is open, a zero yield for
  an open frame only while a hold is in force, at most a minimum fragment + 60 + 4 + 12 + 8
  octets while active and the frame goes as mPackets, ``mm_preempt_active_o`` equal to
  ``sts_tx_active_o``, every output known, holdAdvance within its table (25..49 cycles).

* MAC control frames: the grant moves to a waiting one at every mPacket end and between
  mPackets, its beats move only while granted, hold and are 8 octets (4 on the last), and
  a waiting one cuts a preemptable fragment as soon as the rules allow.
* class pause: no first beat of either input taken once its class has been paused in
  each of the 64 cycles before (the merge's stated reaction time, counted by the checker
  from ``fc_pause_i``); the grant rules above and the cut as soon as the rules allow hold
  for a waiting express beat that is not the first beat of such a class, and a cut needs
  such a beat, a MAC control frame or a hold; with a held express frame (or none) at the
  express input and no MAC control frame or VERIFY/RESPOND waiting, a preemptable frame
  that may go (not held, no hold in force) gets the grant in the next cycle between
  mPackets.

``vg_txmm_fcgen_chk`` (the generator's contract): the hold rule on ``fc_*``, 8 beats per
frame with sof and eof at the ends, the header (DA, SA, 0x8808, opcode PAUSE or PFC) and
the zero pad, ``fc_pending_o`` high while a frame is presented, a class entering XOFF
only at or above its non-zero XOFF threshold and leaving it only at or below its XON
threshold (or disabled).

The output slice carries the common ``vg_reg_slice_chk``.

What was run
============

Lint (Verilator ``-Wall``, slang ``-Wextra -Werror``), Verible format and the Yosys
elaboration check in both shipped configurations (``make lint``, ``make elab``). The TX
framer unit tests (``make test-txfr_basic`` ... ``test-txfr_txmm``, the last through this
unit with preemption off) and the top-level tests ``top_gw10_loopback``,
``top_gw25_loopback``, ``top_gw10_random``, ``top_gw10_pmap``, ``top_gw25_throughput`` and
``top_sp10_random`` pass with every checker bound; with ``MM_CTRL`` at reset every frame
leaves in express format and the line is as before. Fragmentation, verify/respond and
hold ran only in smoke simulations outside the suite (merge and framer with the checkers
bound and an independent parser of the line with zlib's crc32; the top level at 25G
clocks); their unit and top-level tests are written from this specification separately.

The generator tests (``make test-txmm_fc_pause``, ``test-txmm_fc_pfc``,
``test-txmm_fc_preempt``, in the ``tb_txmm`` build, all pass; the five earlier txmm tests
pass with the generator idle) move the RX queue occupancy of one class at a time near its
thresholds (random per-class XOFF/XON, some classes disabled, random quanta and priority
map) and predict each frame from their model of the specification: hysteresis, PAUSE
pause_time or 0, PFC vector of the changed priorities with their quanta or 0, nothing
while ``cfg_fc_tx_en_i`` is low; the expected 60 octets are built from the standards'
layout and the checker matches every MAC control frame on ``mac_*`` octet for octet (class
7, EXPRESS). Also software requests, a refresh phase (5 refreshes at 20..39 quanta, each
interval between 8 x and 8 x + 60 cycles of the refresh, and none once released) and,
with preemption active and express and preemptable traffic, MAC control frames inside
preemptable frames (``txmm_fc_preempt``: 116 frames, 104 inside a preemptable frame, every
fragment rule checked). Frames counted: 33 (PAUSE), 105 (PFC).

With the selector outputs, holdAdvance/releaseAdvance and the restart on a link failure:
the eight unit tests (``make test-txmm_*``) pass with the new checker properties bound;
the top-level tests ``top_gw10_mm_loopback``, ``top_gw25_mm_loopback``,
``top_sp10_mm_loopback``, ``top_gw10_mm_verify_ok``, ``top_gw10_mm_verify_fail``,
``top_sp10_mm_verify_fail``, ``top_gw25_mm_verify_fail``, ``top_gw10_mm_rx_errors``,
``top_gw10_mm_lock``, ``top_gw10_preempt_points``, ``top_gw25_preempt_points``,
``top_gw10_preempt_hold``, ``top_gw25_express_start`` (worst 27 core cycles, as before),
``top_gw10_tas_hold``, ``top_gw25_tas_hold``, ``top_gw10_lock``, ``top_gw25_idle_gate``,
``top_sp10_idle_gate``, ``top_gw10_pwr_gate_wake``, ``top_gw10_regs`` and ``top_sp10_regs``
pass; ``make lint``, ``make elab`` and ``make regs-check`` pass. The new outputs and the
restart ran only in a smoke simulation outside the suite (the yield of a 200-octet frame
beat by beat against the rule of "Outputs to the selector", zero for a held
continuation; a link flap after a succeeded verification towards a partner that then
does not respond: one restart event, status initial and preemption off while the link is
down, verifying when it returns, failed after three attempts). No test of the suite
checks them yet: their unit and top-level tests are written from this page separately.
The holdAdvance and releaseAdvance figures are derived (holdAdvance and releaseAdvance),
not measured.

With the class pause: the ten merge unit tests (``make test-txmm_*``) pass with the new
checker properties bound (no pause in force: every frame as before). A smoke simulation
outside the suite drove random class pauses into the unit bench (``txmm_merge``,
``txmm_points``, ``txmm_hold``, ``txmm_fc_pfc``, ``txmm_fc_preempt``): no checker failure;
the tests' own cut checks, which do not know the pause, reported the cuts a held express
frame no longer causes. With the reaction time raised so that nothing was held and each
first beat of a paused class logged with its class's paused cycles,
``top_gw10_fc_rx_pfc``, ``top_gw10_fc_rx_pause``, ``top_gw10_fc_pmac`` and
``top_gw10_pwr_quiesce_pfc`` took such beats at most 30 cycles into the pause at the merge
(the frames popped just before the pause), against the reaction time of 64 (a smoke run,
not in the suite). The top-level tests listed on the TX framer page ("What was run",
the same run) pass, among them ``top_gw10_fc_rx_pfc`` and ``top_gw25_fc_rx_pfc`` (the other
class keeps starting frames while one priority is paused), ``top_gw10_mm_loopback``,
``top_sp10_mm_loopback``, ``top_gw10_preempt_points``, ``top_gw25_preempt_points`` and
``top_gw10_preempt_hold``. With the hold taking effect one cycle after the pause (no
reaction time) ``top_gw10_fc_rx_pfc`` failed: the frames popped just before the pause held
the express input, and the other class started no frame for the whole pause.

With the transmit enable at the merge ("Transmit enable"; the framer holds no frame):
``make lint``, ``make elab`` and the synthesis of "Timing" (both parameter sets); the ten
merge unit tests and ``txmm_txen`` pass, and the thirteen framer unit tests (TX framer
page, "What was run"). Top-level tests that pass: 37 of the 40 whose names contain ``fc_``, ``mm_`` or
``prio`` (the other three, ``top_*_taprio_stats``, are known failures and fail on the same
max-SDU counts), among them ``top_gw10_fc_pause_held`` and ``top_sp10_fc_pause_held``
(frames held across a pause by the quiesce hold and by ``MAC_CTRL.TX_EN``); and
``top_gw10_loopback``, ``top_gw25_loopback``, ``top_sp10_loopback``, ``top_gw10_random``,
``top_sp10_random``, ``top_gw25_throughput``, ``top_sp10_throughput``,
``top_gw25_mixed_throughput``, ``top_gw25_express_start`` (worst 27, mean 18.20 core
cycles), ``top_gw10_ct_latency``, ``top_gw25_ct_latency``, ``top_sp10_ct_latency``,
``top_gw10_preempt_points``, ``top_gw25_preempt_points``, ``top_gw10_preempt_hold``,
``top_gw10_tas_hold``, ``top_gw25_tas_hold``, ``top_gw10_tas_guard_stream``,
``top_sp10_tas_guard_stream``, ``top_gw25_idle_gate``, ``top_sp10_idle_gate``,
``top_gw25_quiesce_time``, ``top_gw10_pwr_quiesce_pfc``, ``top_gw10_pwr_quiesce_traffic``,
``top_gw25_pwr_quiesce_traffic``, ``top_sp10_pwr_quiesce_traffic``,
``top_gw10_pwr_quiesce_wake``, ``top_gw10_pwr_gate_wake``, ``top_gw25_pwr_gate_wake``,
``top_gw10_pwr_qsc_race``, ``top_gw25_pwr_qsc_race``, ``top_sp10_pwr_qsc_race``,
``top_gw10_reset``, ``top_gw10_drv``, ``top_sp10_drv``, ``top_gw10_regs`` and
``top_sp10_regs``. Smoke simulations outside the suite (merge and framer, no checkers):
the input of the rule that the PAUSE operation does not inhibit MAC control frames (IEEE
802.3 Annex 31B.1): 40 frames of 60 to 200 octets, the enable low, every class paused for
3,200 cycles, the enable high 600 cycles in and a software PAUSE request 100 to 300 cycles
later, 8 seeds: the MAC control frame's /S/ 7 cycles after the request, no data frame
started inside the pause or while the enable was low, all 40 sent; random enable changes
under express and preemptable traffic with preemption active, holds, software requests and
class pauses, 4 seeds of 600 frames: no first beat of any source taken in a cycle after
one with the enable low, 119 to 157 CONTs taken in such cycles, every frame sent; and the
sweep of "Pause to line". No test of the suite measures the pause-to-line bound at this
unit; ``top_gw10_fc_ctrl_pause`` and ``top_sp10_fc_ctrl_pause`` check it from the far
end's PAUSE, the receive and transmit paths added, and fail on the tree before the enable
moved to the merge (the commanded PAUSE frame 2,198 to 2,547 core cycles after the
command).

Known weaknesses
================

* VERIFY and RESPOND come after express frames in the grant order, so under express
  traffic that keeps a frame waiting at every mPacket end they wait without limit
  (``txmm_txen`` stops its express source after a low window for that reason).
* The generator's start logic (XOFF state, wanted state, change vector, time multiplexer
  into the frame registers) is one stage; it meets the clock with 1.2 ns to spare before
  placement (Timing).
* A change of ``cfg_fc_tx_mode_i`` while a class is in XOFF leaves what the far end was
  told in the other mode's state: change the mode only while no class is in XOFF (the
  driver's ``vg_mac_set_pause`` and ``vg_mac_set_pfc`` do not check it).
* A class paused for the reaction time holds its input's stream: express frames of other
  classes behind a held express frame wait with it (the queue manager's engine is in
  order).
* A software request waits while automatic frames keep being due (a refresh at a short
  interval).

* At the top level ``hold_req_i`` is ``MM_CTRL.HOLD`` ORed with the gate control list's
  Set-And-Hold-MAC, ``cfg_ms_cycles_i`` is ``MM_MS_CYCLES``, the status, counters and
  verify event go to ``MM_STATUS``, ``MM_FRAG_TX``, ``MM_HOLD`` and
  ``IRQ_CAUSE.MM_VERIFY``, and ``rx_verify_i`` and ``rx_respond_i`` come from the RX MAC's
  verify and respond events.

* Non-final fragments end on a beat boundary: their data is a multiple of 8 octets
  (at least 64 with addFragSize 0, so 68 octets with the mCRC rather than 64).
* The remainder rule uses ``tx_p_len_i``: preemptable frames must be stored whole (the
  queue manager never sends them cut-through).
* holdAdvance assumes ``TX_IPG`` = 12 (each 8 octets more of gap can add a cycle before
  the last preemptable mPacket starts) and preemption active since before the frame on
  the line started: a frame that started in express format just before verification
  succeeded cannot be cut, and a hold waits for its end.
* ``mm_pre_yield_octets_o`` counts the minimum 12-octet gap only; while a preempted frame
  waits for its continuation (and no hold is in force) it counts the continuation as if
  it started now, which overstates the yield when express frames are queued ahead of it.
* A link fault shorter than 3 cycles while the merge's clock is gated may go unseen (no
  restart).
* At most 3 RESPOND mPackets wait; a further verify received before they have gone is not
  answered separately.
* A link fault while a preempted frame waits for its CONT makes the framer discard the
  CONT (frames that would start are discarded), so the link partner discards the
  reassembly.
