================================
Time-stamp unit ``vg_tsu_top``
================================

Folder ``rtl/tsu``, file list ``rtl/tsu/tsu.f``. The ports are those of "Time-stamp unit"
in the architecture specification ("Interfaces of the TSN features"); parameters
``CAP_DEPTH`` (capture FIFO, 4 or 8; 4 at the top level) and ``CPL_DEPTH`` (completion
FIFO, a power of two 8..64; 16 at the top level). The unit holds the PTP hardware clock
and serves the IEEE 1588 two-step transmit timestamps, the pulse-per-second or periodic
output and the capture input. It runs on ``clk_core_i`` without a clock gate, so the
clock keeps counting while the other units are gated; only the completion stream is in
the host domain.

The time format is that of the IEEE 1588 Timestamp (IEEE 1588-2008, clause 5.3.3
"Timestamp"): 48-bit seconds and nanoseconds below 10^9; the unit adds a 32-bit binary
fraction of a nanosecond that is never output. Software drives the clock with the
operations of a Linux PTP hardware clock (the Linux kernel documentation "PTP hardware
clock infrastructure for Linux", struct ``ptp_clock_info``): ``gettime64`` reads
PTP_TIME_NS and the latched seconds, ``settime64`` stages a time and writes PTP_CMD.SET
(``set_i``), ``adjtime`` writes PTP_ADJ_NS (``adj_i``, a signed offset up to +-2.147 s;
larger offsets are a set), ``adjfine`` rewrites PTP_INCR_FRAC (and PTP_INCR_NS) from the
nominal increment and the scaled parts per million it is given.

Structure
=========

::

  cfg_en/incr --> s1 ----------------------------------+
  set_i  --> c1 -> c2 -> c3 (command flag only) -------+-> c4 addends -> clock registers
  adj_i  --> c1 capture -> c2 thermometer  -> c3 whole  |   add_a/b/c     sec_q ns_q frac_q
                              offset vs k s    seconds, |   sec_k0/1/2    fa_q carry_q
  set_sec_i, set_ns_i (staged, held) ------------------+-> operand select |
                          +--------------------------------------------------+--> ptp_sec_o
             next ns,     |                    |                             |    ptp_ns_o
             step, roll   |                    |                             |    ptp_step_o
                  vg_tsu_pps              vg_tsu_cap                    vg_tsu_txtime
                  ns test one cycle       vg_sync_bit -> edge ->        evt_sof_i -> tadd
                  ahead; edge rebuild     vg_tsu_tadd (- 2 incr) ->     (+ vg_tsu_txoff) ->
                  by remainder; width     vg_fifo_sync (4)              tx_time_*_o, and
                      |                       |                         vg_tsu_txts: hold,
                  ptp_pps_o, evt_pps_o    cap_*_o, evt_capture_o        vg_fifo_async (16)
                                                                        m_axis_ts_* (host)

=====================  ================================================================
module                 function
=====================  ================================================================
``vg_tsu_clk``         the clock: increment and adjust pipelines, set from the staged time,
                       the next cycle's nanoseconds for the edge tests
``vg_tsu_tadd``        time plus a signed offset below 1 s, normalized (3 stages); no
                       seconds in the stages: the seconds of the sampled cycle (the clock's
                       seconds 2 cycles back, one register pair in the top level shared by
                       the three adders), corrected by -1, 0 or +1 in the last stage
``vg_tsu_pps``         PPS at each second plus an offset, or periodic output, one cycle ahead
``vg_tsu_cap``         capture synchronizer, edge, delay correction, FIFO, overflow flag
``vg_tsu_txts``        TX completion: the early egress time of the frame, held per MAC
                       context to the frame's end, async FIFO to the host, LOST, NO_DELAY,
                       STEPPED
``vg_tsu_txtime``      early egress time of every frame, with 16 bits of fraction: the
                       one-step rewrite and the completion (the only TX time adder)
``vg_tsu_txoff``       the two lane offsets of a TX time by serial shift and add (one instance)
``vg_tsu_rxts``        core cycle count to the PCS receiver, RX SFD time from the tags,
                       none when its window holds a step
``vg_tsu_mul``         1/64 core cycles times the increment plus a latency (2 stages), RX only
``vg_tsu_errq``        error-completion queue in front of ``evt_ts_err_i`` (top level)
``vg_tsu_top``         wiring, elaboration checks
``vg_tsu_pkg.vh``      widths, the constants 10^9 and its multiples, the fixed delays
=====================  ================================================================

Clock pipeline
==============

The time of cycle t is ``sec_q.ns_q`` with the fraction ``frac_q``. Per cycle the step is
the increment ``N + F/2^32`` ns (``cfg_incr_ns_i``, ``cfg_incr_frac_i``, registered in
``s1``). The naive update, a 32-bit fraction add whose carry enters a 30-bit nanosecond
add, a compare against 10^9 and a 48-bit seconds increment, is an 80-bit chain of carries
in one cycle. The unit splits it:

* The fraction runs one cycle ahead: ``fa_q`` is the fraction of the next cycle, and its
  sum with ``F`` leaves the carry of the next-but-one step in ``carry_q``. The nanosecond
  update sees a registered carry; ``frac_q`` takes ``fa_q``.
* The addend stage ``c4`` registers, every cycle, three nanosecond addends: ``add_a`` =
  the step (``N``, or 0 while disabled) plus an adjust remainder, ``add_b`` = the same less
  10^9, ``add_c`` = the same less 2 * 10^9; and the second addends ``sec_k0..2`` (0, 1, 2,
  or the adjust's whole seconds plus 0, 1, 2).
* The clock stage adds ``ns_q + add_x + carry_q`` three times in parallel (32-bit adds);
  the new nanoseconds are the largest candidate that is not negative, and that choice
  selects the seconds' 4-bit signed addend ``sec_kx``, added to ``sec_q`` by one 48-bit
  adder. The longest path is one 32-bit add, its sign, a three-way select of 4 bits and
  the 48-bit add (one adder for the seconds instead of three).
* Set: the time is not copied into the command pipeline: ``set_sec_i``/``set_ns_i`` are
  the register file's staged PTP_TIME registers, held from PTP_CMD.SET to the load (the
  register file takes one access at a time, the next at least 10 core cycles later;
  ``a_set_hold`` asserts it). ``set_c1`` .. ``set_c4`` carry the command only; in the
  clock stage a set replaces ``ns_q``, ``sec_q`` and the carry at the adders' inputs (a
  2:1 select) and the addends are 0, -1 s and -2 s with seconds 0, 1 and 2, so the same
  "largest candidate not negative" select takes 30-bit values of 10^9 and above into the
  next second. The fraction starts at 0.
* Adjust: ``c2`` compares the offset with -2, -1, 0, 1 and 2 s (five 32-bit compares with
  constants, a thermometer), ``c3`` selects the whole seconds (-3..+2) and adds the
  matching multiple of 10^9 modulo 2^32, which leaves a remainder in 0..10^9-1; ``c4``
  adds the remainder to the three addends. The adjusting step is then ``N + carry +
  remainder`` ns plus the whole seconds: the increment of that cycle is kept, and since
  ``ns_q`` and the remainder are each below 10^9 the sum needs at most the -2 s candidate.

A command is carried through the pipeline as an offset (adjust) or an absolute time
(set), never as a precomputed absolute time that a later increment could overtake; the
seconds are added in the clock stage itself from the current ``sec_q``. Commands of
consecutive cycles stay in order and each applies in its own cycle; a set and an adjust
in the same cycle apply the set only.

Latency in core cycles
----------------------

=======================================================  ==================================
event in cycle t                                         effect
=======================================================  ==================================
``set_i``, ``adj_i``                                     ``ptp_sec_o``/``ptp_ns_o`` show it
                                                         in cycle t+5, with ``ptp_step_o``
``cfg_en_i``, ``cfg_incr_ns_i``, ``cfg_incr_frac_i``     used by the step into cycle t+3
``ptp_sec_o``, ``ptp_ns_o``                              registers: the time of the cycle
second plus PTP_PPS_OFFSET reached by counting (t is     ``ptp_pps_o``, ``evt_pps_o`` rise
the first cycle at or past it)                           in t (PPS mode)
periodic edge reached by counting (t the first cycle     ``ptp_pps_o``, ``evt_pps_o`` rise
at or past it)                                           in t
``ptp_capture_i`` rises inside cycle t                   edge seen in t+2 (t+3 if the first
                                                         flop resolves late), captured time
                                                         = time of cycle t, ``cap_valid_o``
                                                         and ``evt_capture_o`` in t+6
``evt_sfd_i`` with ``sfd_tsreq_i``                       the early time of its frame held
                                                         for its context in t+3
final ``evt_tx_end_i`` of a context holding a request,   completion queued in t+3,
or ``evt_ts_err_i``                                      ``evt_ts_avail_o`` in t+4, on
                                                         ``m_axis_ts_*`` 3 to 4 host cycles
                                                         after t+3
``evt_sof_i`` (the framer's early start-of-frame event)  ``tx_time_valid_o`` with the
                                                         frame's egress time in t+3
increment change in t (for captures and TX times)        capture offset from t+2, TX lane
                                                         offsets within t+6; the egress
                                                         latency within t+5
=======================================================  ==================================

Resolution and frequency trim
-----------------------------

The fraction LSB is 2^-32 ns, so one step of ``cfg_incr_frac_i`` changes the rate by
2^-32 / 2.56 = 9.1e-11 (0.091 ppb) at 25G and 2^-32 / 6.4 = 3.6e-11 (0.036 ppb) at 10G.
Linux ``adjfine`` passes scaled parts per million (ppm with a 16-bit binary fraction,
1 unit = 1.53e-11): the increment step is 6.0 units at 25G and 2.4 units at 10G, so a
request is rounded to the nearest increment (the driver computes ``incr = nominal * (1 +
scaled_ppm / (2^16 * 10^6))`` from the exact period, 2.56 or 6.4 ns, in 64-bit integers,
not from the rounded reset increment). The reset increments (2 + 0x8F5C28F6 / 2^32 ns at 25G,
6 + 0x66666666 / 2^32 ns at 10G) are 2.2e-11 fast and 1.5e-11 slow; the servo absorbs
them with the first trim. Seconds wrap after 2^48 s.

PPS and periodic output
=======================

Rule (both modes): the output rises in the first core cycle whose time is at or past a
boundary that the clock reaches by counting, that is, the cycle t with T(t-1) < B <= T(t)
and no set or adjust landing in t. The rising edge of ``ptp_pps_o`` is then the first
core-clock edge at or after the boundary; the time at that edge exceeds the boundary by 0
to 1 increment. A set or an adjust is a jump: it gives no pulse itself, and every
boundary the clock then counts through pulses once. So a step back across a boundary
reaches it again and pulses it again; a step forward passes the boundaries it jumps over
without a pulse, and the next boundary ahead of the new time pulses; no boundary gives two
pulses and none gives a pulse without being reached. An increment change (``adjfine``)
moves no time and changes nothing here. The test looks one cycle ahead: the clock exports
the next cycle's nanoseconds before they are taken below 10^9 (``nxt_ns_o``: ``ns_q`` plus
the addend plus the fraction carry, one 32-bit add), whether the next cycle is stepped
(``nxt_step_o``) and whether it starts a second by counting (``nxt_roll_o``); the pulse
register is loaded in the same edge as the time it answers.

PPS mode (``cfg_pps_en_i``, ``cfg_per_en_i`` low): boundaries at k s + O, O the signed
PTP_PPS_OFFSET (``cfg_pps_offset_i``, -10^9 < O < 10^9) taken into 0 .. 10^9 - 1 (a
negative offset, the delay from ``ptp_pps_o`` to the connector, moves the pulse earlier).
The test is on nanoseconds only: ``ns_q`` < O <= next ns, or next ns >= O + 10^9 (the
next cycle passes into the next second and reaches O there). No state, no seconds compare:
the test holds across every step.

Periodic mode (``cfg_per_en_i``, wins over PPS; Linux ``PTP_CLK_REQ_PEROUT``): boundaries
at S + k P, k >= 0, S the start (PTP_PER_START_SEC, _NS) and P the period
(PTP_PER_PERIOD_NS). P must divide 10^9 (1 s is a whole number of periods, so every
second has the edges at the same nanoseconds) and span at least 32 core cycles (81.92 ns
at 25G, 204.8 ns at 10G); the driver refuses other periods. The state keeps the next edge
E as nanoseconds relative to the second of the current time (``e_q``, a signed 32-bit
value below 2 s; E - 10^9 when the clock starts a second without reaching it): the test is
next ns >= E, and a pulse adds P (less 1 s when the next cycle starts a second). States:
OFF; WAIT (the start is one second or more ahead: the seconds of the start less those of
the time, one 48-bit subtract, decide: start in the next second or later in this one:
E = S, RUN; start at or before the time: CALC); CALC, the next edge after the time T from
its phase: E = T + 1 + ((S + 10^9 - 1 - T) mod P) in nanoseconds, the remainder by a
restoring division of the 31-bit phase, 2 bits per cycle over 16 cycles (two 31-bit
subtracts per cycle), no search over edges; FIN, E from the remainder (less 1 s if the
clock started a second meanwhile); RUN. OFF takes WAIT's decision in the first enabled
cycle (so a start between that cycle's time and the next one's pulses, one cycle late,
rather than being passed by a rebuild from the next time), and after every set or adjust
the state re-enters it in the cycle the new time shows (``ptp_step_o``), so the
next edge is that of the new time, directly, at any distance (hours of PTP time by a set,
the full adjust range of either sign).

Limits (derived): in the cycles the rebuild takes (the decision cycle, 16 CALC cycles and
FIN: 18 cycles after enabling with the start in the past, or after a step) no edge is
tested; a boundary the clock reaches within them pulses when the edge is known, at most
19 cycles late, still once. A further set or adjust within the rebuild restarts it from
the newest time, and the interrupted division is handed to a second remainder unit, the
check (``ck_*_q``: two more 31-bit subtracts), which finishes it in the same cycles: if
its edge (base + 1 + remainder) is at or before the last time before that step (same
second), the boundary was reached by counting and pulses late, once, by the same 19
cycles after the first step (in a cycle without an edge of the new time and not followed
by a step). A step in RUN in the one cycle in which such a late edge waits for an
unstepped next cycle leaves it pending in the check likewise. The check takes one
interrupted rebuild at a time: a third step while it runs is not checked (a boundary
reached between the second and third step would get no edge; steps come at least 6
cycles apart, the rebuild takes 18).
With the start ahead of the time the edge is known at once
(the start itself); a start less than one cycle ahead of enabling pulses one cycle late.
The period of at least 32 cycles keeps this to one boundary and makes every silence
shorter than one period plus 19 cycles. Change start and period only while
``cfg_per_en_i`` is low. A period of 0 keeps the output off.

The pulse is high for ``cfg_pps_width_i`` core cycles (0 acts as 1); a new edge during a
pulse restarts it. ``evt_pps_o`` is high in the first cycle of each pulse.

Accuracy (derived): the rising edge comes with the first time at or past the boundary:
0 to 1 increment after it (0 to 2.56 ns at 25G, 0 to 6.4 ns at 10G), at the PTP time, plus
the offset; after a rebuild, within the limits above. Measured: 0.40 to 6.40 ns at 10G
(``make test-top_gw10_ptp_pps``, the sensor-port the same), 0.00 to 2.40 ns at 25G
(``make test-top_gw25_ptp_pps``). Before this revision the pulse rose 2 to 3 increments
after the boundary (a registered copy of the rollover).

Capture
=======

``ptp_capture_i`` passes ``vg_sync_bit`` (2 stages) and a rising edge while
``cfg_cap_en_i`` samples the clock (with its fraction) in the cycle the synchronizer
output rises. ``vg_tsu_tadd`` subtracts ``TSU_CAP_SYNC_CYC`` = 2 increments, the delay
from the cycle in which the strobe rose to that sample, so the capture is the time of the
cycle in which the strobe rose. While the clock is disabled (``cfg_en_i`` low) its time
stands and the increment used here is zero, so the capture is the standing time. The
offset ``2 * increment`` is a shift of the clock's registered increment; the adder
subtracts it (``SUB``: the complement of the 64 bits of ns and fraction with a carry into
the fraction), so no offset register and no negation.

Accuracy: the strobe rose at a time within that cycle, so the true time exceeds the
capture by 0 to 1 increment, plus under 1 ns from dropping the fraction; if the first
synchronizer flop takes the edge one cycle late (a metastable sample), the capture is one
increment later. The bound is -1 increment < true - captured < 1 increment + 1 ns:
(-2.56, +3.56) ns at 25G, (-6.4, +7.4) ns at 10G. A step or an increment change within
the 2 cycles between the strobe and the sample moves the capture by that step.

FIFO: ``vg_fifo_sync`` of ``CAP_DEPTH`` entries; ``cap_valid_o``/``cap_sec_o``/``cap_ns_o``
are its head, held until ``cap_pop_i``. A capture that finds the FIFO full is dropped and
sets ``sts_cap_overflow_o``, which stays set until the pop that empties the FIFO (a drop
in that cycle wins). The strobe must stay high and low for at least 2 core cycles each.

TX two-step completions
=======================

``evt_sfd_i`` marks the cycle in which the XGMII word holding the SFD (or SMD-S) leaves
the framer; with ``sfd_tsreq_i`` it is a request. Its timestamp is the IEEE 1588 message
timestamp point, the start of the first octet after the SFD (IEEE 1588-2008, clause
7.3.4.2 "Event message timestamp point"), as it leaves the PMA:

  time(evt cycle, with fraction) + (``TSU_PCS_LAT_CYC`` cycles + TX delay + lane
  offset) * increment + ``cfg_egress_lat_ns_i``

* ``TSU_PCS_LAT_CYC`` = 3: the framer's XGMII output to the PCS transmitter's scrambled
  block ``scr_blk_q`` (encoder stage 1, stage 2, scrambler; the latency stated on the PCS
  transmit page), the fixed core-domain part of the egress pipeline.
* TX delay: measured by the PCS transmitter from ``scr_blk_q`` to ``tx_pma_data_o``
  (below).
* Lane offset, from the start of the SFD word's block to the first bit of the first octet
  after the SFD: the SFD word of a frame started on lane 0 carries the SFD on lane 7, so
  the point is the next block's first payload bit, 68 UI on; the SFD word of a frame
  started on lane 4 is the word after the /S/ word and carries the SFD on lane 3, so the
  point is its octet 4, 34 UI on. One block of 66 UI takes one core cycle at either rate.
* ``cfg_egress_lat_ns_i`` (PTP_EGRESS_LAT): everything after ``tx_pma_data_o``: the
  SerDes and the PMA to the MDI.

The time of the completion is not computed here: it is the early egress time of the
same frame (``vg_tsu_txtime``, "One-step egress time" below), the clock sampled in the
framer's preamble slot 2 or 3 cycles before ``evt_sfd_i`` plus the same offset and those
cycles, whole nanoseconds. ``vg_tsu_txts`` keeps the latest such time (``lt_sec_q``,
``lt_ns_q``); the request, 3 cycles after ``evt_sfd_i``, takes it into its context's hold.
Frames start at least 8 cycles apart, so the latest time is the frame's own. The two-step
completion and the one-step originTimestamp of a frame are therefore one value (the
one-step adds the fraction). There is one TX time adder and one offset multiplier. The
completion (ns, seconds, ID,
class, status; ``VG_TS_CPL_*`` in ``vg_mac.vh``) enters ``vg_fifo_async`` of
``CPL_DEPTH`` words toward ``m_axis_ts_*`` in request order. Status bits
(``VG_TS_CPL_STAT_LSB`` = 96): ``VG_TS_STAT_LOST`` (bit 96: one or more completions were
dropped before this one because the FIFO was full; the IDs tell which) and
``VG_TS_STAT_CLK_OFF`` (bit 97: ``cfg_en_i`` was low, the time is not running) and
``VG_TS_STAT_NO_DELAY`` (bit 98: the TX delay was not measured yet), ``VG_TS_STAT_STEPPED``
(bit 102, below), and the error code in bits 101..99 (``VG_TS_ERR_*``): a frame that
requested a timestamp and will not reach
the line raises ``evt_ts_err_i`` with its code, ID and class; the event takes the delay
line's slot of its cycle (never a start-of-frame or end cycle), so its completion comes in order,
with the time fields 0. Sources: the framer's link-fault drop (code 3) and the queue
manager's discard of a requesting frame that never opened (code 1), merged at the top
level by ``vg_tsu_errq`` (below). A frame that reaches the line gets its completion at its
end, with code 0, 2 or 5 and its time ("Completions held to the frame end" below); code 4
cannot occur (the architecture, "Completions with an error status"). Every request yields
exactly one completion unless the FIFO is full, which takes 16 completions the host has
not read; the framer raises at most one request per minimum frame (10.5 core cycles).

Time stamps across clock steps
------------------------------

A TX time is the clock at the early sample extrapolated to the egress point with the
increment of that cycle; an RX time is the clock at a later cycle less the cycles back to
the point times the increment. A set, an adjust or an increment change (or PTP_CTRL.EN)
between the sample and the point breaks that relation. The choice, per direction:

* TX (two-step and one-step): flagged. ``VG_TS_STAT_STEPPED`` (completion bit 102) says
  that a set, adjust or increment change came within 24 cycles after the early sample
  (the window covers the 2 or 3 cycles to the SFD event, the 3 PCS cycles, a TX delay
  under 17 cycles, asserted, and the lane's point). The time is then the extrapolation
  in the timescale before the step, seconds and nanoseconds alike (the adder takes the
  seconds of the sampled cycle, not those of its last stage); the one-step frame carries
  the same value, so its completion, when the frame asks for one, tells the host.
  ``clk_chg`` is ``ptp_step_o`` or ``rate_chg_o`` of the clock (held for the 3 cycles from
  the new increment's register to the first time it moved). A frame whose final end reaches the unit before the window
  closes (an underrun right after the SFD, code 2) takes the steps seen until then.
* RX: withheld. The RX status word is carried by the RX MAC and the RX buffer, and has no
  free bit for a flag; an RX time whose window (from the message timestamp point, rounded
  up to whole cycles, to the sampled cycle) holds a step or increment change is not given
  (no ``rx_ts_valid_o``), and its frame reaches the host without TS_VALID, as a frame
  without a time stamp. ``vg_tsu_rxts`` counts the cycles since the last change
  (``chg_age_q``, saturating at 127) and compares them with the window at the adder's
  input.
* Capture: neither (a step within the 2 cycles from the strobe to the sample moves the
  capture by that step; software sees its own steps).

The age window the RX reconstruction relies on is asserted in the bound checker: every RX
start event's tag is at most 59 cycles old (``a_rx_age``; the count difference is taken
modulo 64, so a wrap would alias a small age: the rate adapter FIFO's 32 words keep the
real age under that).

Completions held to the frame end
---------------------------------

The completion of a requesting frame is written into the FIFO at the frame's end on the
line, so that its status can say how the frame ended (the architecture, "Completions with
an error status", codes 2 and 5). ``vg_tsu_txts`` keeps one held completion per MAC
context: express (a request with ``sfd_kind_i`` EXPRESS) and preemptable (START; a CONT
never requests). The held word is the frame's early time, its ID, class and the CLK_OFF and
NO_DELAY bits (computed at the SFD event), plus a held flag, an error flag, a step flag and
the step window's age per context (``hold_q``, ``hold_vld_q``, ``hold_err_q``,
``hold_stp_q``, ``hold_age_q``).

The framer's end events (``evt_tx_end_i`` with ``tx_end_psel_i``, ``tx_end_final_i``,
``tx_end_err_i``, ``tx_end_lost_i``; the framer page gives when they come) pass a 3-stage
delay (``end_vld_q``, ``end_fld_q``; ``TSU_TADD_LAT``) like the requests and error events
(``ev_vld_q``, ``ev_fld_q``), so that at the delay's output an end event stands in the
order of the events:
a frame's end comes after its start, so its request's time is out of the adder, and held,
before its end arrives there. A short frame (an underrun right after the SFD: its end 1
cycle after the start event) needs no wait. At that stage, in one cycle:

* a request's time loads the hold of its context;
* an end that is not final (a START or CONT that is continued) with ``tx_end_err_i`` sets
  the context's error flag;
* a final end of a context whose hold is valid writes the held completion into the FIFO
  with code 5 (``tx_end_lost_i``: the continuation was discarded), else 2 (``tx_end_err_i``
  or the error flag: /E/ on some mPacket of the frame), else 0; the time fields are kept
  for every code; a final end clears the hold and the error flag (a frame without a
  request clears nothing else);
* an error event (code 1 or 3) writes its completion with time 0.

The error-completion queue takes no slot from an end event (``evt_end_i`` of
``vg_tsu_errq``), so an error completion and a release never share the FIFO's write
port, and the unit keeps one event per cycle: a start, an end and an error event each
take one cycle of the adder or the delay line, and every FIFO write comes from the last
stage. A request and the final end of the other context may meet in one cycle (they use
different holds); the contract excludes a request and an end of one context in one cycle,
and a second request of a context before its final end (the hold would be overwritten;
the bound checker asserts both).

Order: completions come in the order of the frames' final ends and the error events'
slots; an express frame that preempts a preemptable frame ends first, so its completion
comes before the preemptable frame's, although it started later. A held completion waits
no longer than its frame: every frame that passed its start event ends on the line with
/T/, or, when preempted, with its last CONT, or with the framer's discard of a CONT during
link fault signalling (code 5); a core reset clears the holds with the FIFO.

Latency: from the final end event to the FIFO write 3 cycles, to ``evt_ts_avail_o`` 4; the
end event follows the /T/ word's cycle at the framer output, so a completion is queued
about 3 + 3 cycles (the framer and this unit) after the frame's /T/ leaves the framer
instead of 3 cycles after its SFD.

Tests: ``tsu_smoke`` and ``tsu_smoke_10g`` (codes 0, 2 and 5 with the time, an end right
after each start), ``top_*_ptp_errcpl_ct`` (codes 0 and 2 of cut-through frames, the time
within 0.994 ns of the model at 10G, 0.958 ns at 25G), ``top_*_ptp_errcpl_mm`` (frame-end
order with preemption, code 5), and in every top-level test the completions in the order
of the frames' ends (the test plan). A planted fault, the completion written when the
request's time is out of the adder (the start order, code from a stale end), stopped
``top_gw10_ptp_errcpl_mm`` and ``top_gw10_ptp_errcpl_ct`` at ``vg_tsu_top_chk``
(``a_req_no_extra``), and with the time-stamp unit's checkers left out of the build both
tests failed on their own checks (the express frame's completion not first; code 5 for an
intact frame).

Error-completion queue ``vg_tsu_errq`` (``DEPTH`` 4 or 8; 4 at the top level, in the core
domain in front of ``evt_ts_err_i``): two sources, A (framer, code 3) and B (queue
manager, code 1), each at most one event per cycle, are written in the cycle they come
into a register queue with two write positions (A at the write pointer, B after it when
both come); the head goes to ``evt_ts_err_i`` in every cycle without ``evt_sfd_i``
(combinational: the head entry's 4:1 select and ``evt_sfd_i`` into the adder's first
stage), so an event waits one cycle plus one per start-of-frame event or older entry.
``b_ready_o`` is the queue's empty flag: the queue manager takes a host frame's
first beat only while it is high, so B has at most two events outstanding beyond what it
saw (the event of the frame that just ended and that of a one-beat frame started in the
same cycle), and A's events are a frame apart: the queue holds at most 4. The queue is not
synthesized on its own (not run).

The offset is no longer the fixed pipeline alone: ``tx_delay_i`` (1/64 core cycle,
``sts_tx_delay_o`` of the PCS transmitter, see below) is the measured delay from the start
of a block's ``scr_blk_q`` cycle to its first bit at ``tx_pma_data_o``, and the lane
offsets are the exact unit intervals from the start of the SFD word's block to the
message timestamp point: 68 UI on lane 0 (the next block's first payload bit, after its
sync header) and 34 UI on lane 4 (octet 4 of the block). The offset of a lane is

  (64 * ``TSU_PCS_LAT_CYC`` + ``tx_delay_i`` + 66 (lane 0) or 33 (lane 4)) * increment / 64
  + ``cfg_egress_lat_ns_i``

(``TSU_TX_LANE0_64`` = round(68 * 64 / 66), ``TSU_TX_LANE4_64`` = round(34 * 64 / 66)).
``vg_tsu_txoff`` (one instance, in ``vg_tsu_txtime``) forms the products by shift and add,
since every operand is quasi-static: the count's 14 bits, most significant first, each
doubling the sum and adding the increment (one 55-bit add per cycle), the latency loaded
14 doublings below its place; the two lanes in turn, 15 cycles each, so
``off_l0_q``/``off_l4_q`` are rebuilt every 30 cycles and follow a change within 46.
Without ``tx_delay_valid_i`` the delay counts as 0 and the
completion carries ``VG_TS_STAT_NO_DELAY`` (bit 98).

TX delay measurement (``vg_pcs_tx_dly`` in the PCS transmitter)
----------------------------------------------------------------

Each block enters the TX FIFO with the 6-bit core cycle count of its ``scr_blk_q`` cycle;
the same count, in gray code (``vg_gray_cnt``), crosses to the TX PMA domain through
``vg_gray_sync``. At each
pull the gearbox knows the block's tag, the synchronized count G (the count at the previous
PMA edge, never ahead of it) and its phase p (the block's bit 0 goes out at bit 2p of the
word two cycles later). With core edge c at 66c UI + phi and PMA edge m at 64m UI, the
delay D of the block from its core cycle's start to its first bit at the PMA satisfies

  X = 66 (G - tag) + 192 + 2p  <=  D  <  X + 66  (UI)

With the clocks locked at 66/64 D is the same for every block while the gearbox runs, and
the sub-cycle position 64m mod 66 of the pulls steps by 2 UI, so the largest X of 64
consecutive pulls is D within 2 UI; 1 UI is added to centre it. A window maximum is
published (1/64 core cycle: whole cycles and round(UI * 64 / 66)) after every 64 pulls,
so a FIFO recentre or a restart shows within two windows (about 130 PMA cycles); a restart
(underflow) clears it until a whole window has run. The FIFO start level, the pointer
synchronizers and every gearbox phase are in the measurement; nothing is calibrated. The
value crosses to the core through ``vg_sync_bus`` (it changes at most once per window).

One-step egress time (``vg_tsu_txtime``)
========================================

The framer's one-step rewrite needs a frame's egress time while correctionField passes
its s1 stage, 3 cycles after the frame's s1 preamble slot and before its ``evt_sfd_i``
(2 cycles after the slot at lane offset 0, 3 at offset 4). The framer therefore raises
``evt_sof_i`` with ``sof_off4_i`` in the preamble slot of every frame and mPacket.
``vg_tsu_txtime`` samples the clock in that cycle and adds the two-step offset of the
same frame plus the cycles to its SFD event:

  time(sof cycle, with fraction) + ((2 or 3) + ``TSU_PCS_LAT_CYC`` cycles + TX delay +
  lane offset) * increment + ``cfg_egress_lat_ns_i``

in one count n of 1/64 core cycles: 5 x 64 + 66 at offset 0, 6 x 64 + 33 at offset 4, plus
the measured delay; ``vg_tsu_txoff`` (one ``vg_tsu_mul`` on alternate cycles) builds both
lane offsets from the same quasi-static inputs as the completion path. ``vg_tsu_tadd``
adds the offset to the sampled time; the 32-bit fraction of the sum (clock fraction +
offset fraction, computed beside the adder's first stage) travels as the adder's tag, and
its top 16 bits leave as ``tx_time_frac_o`` (2^-16 ns, the unit of correctionField) with
``tx_time_valid_o``, ``tx_time_sec_o``, ``tx_time_ns_o`` 3 cycles after the event, in time
for the framer. There is no back-pressure and no stall: one event per cycle.

Equality with the two-step completion: the completion takes this time (whole ns), so the
two agree for every frame, with or without steps; across a set, adjust or increment change
in the window both carry the extrapolation before the step and the completion says
STEPPED. Without steps, the early time equals the SFD event's time plus the same offset:
the product drops the fraction of n x increment / 64, and 64 x (2 or 3) x increment is
a whole multiple of 64, so the offset is exactly the SFD-based offset plus (2 or 3)
increments. With the clock stopped (PTP_CTRL.EN low; ``VG_TS_STAT_CLK_OFF``) the time is
the standing time plus that whole offset, 2 or 3 increments more than an offset from the
SFD event. Without a measured TX delay both count it as 0. A change of the TX delay or of
PTP_EGRESS_LAT reaches the offset pair within 5 cycles (quasi-static inputs).

The completion path has no time adder, offset multiplier or egress time output of its own.
Checker ``vg_tsu_txtime_chk`` (bound to
``vg_tsu_txtime``): a time exactly 3 cycles after every early event, none without one, ns
below 10^9. The equality is checked at the top level (``top_*_ptp_onestep``: each one-step
Sync's originTimestamp equals its completion's time); the unit smoke test checks the
completions, which are this time. Measured there: originTimestamp plus the fraction is
-0.006 to
-0.003 ns from the model's time of the message timestamp point at 10G (gateway and
sensor-port) and -0.002 to -0.001 ns at 25G (model minus design; ``make
test-top_gw10_ptp_onestep test-top_gw25_ptp_onestep test-top_sp10_ptp_onestep``), against
one core period: what remains is the lane offsets' rounding to 1/64 core cycle (68 UI
taken as 66/64 cycle) and the 2^-16 ns truncation. Timing: the fraction sum is one 32-bit
add after the lane select, beside the adder's own first stage; the rest is
``vg_tsu_tadd`` and ``vg_tsu_mul`` as on the completion path.

RX timestamps (``vg_tsu_rxts``)
===============================

The unit keeps a 6-bit core cycle count and drives it in gray code on ``ptp_cyc_gray_o``
to the PCS receiver, which synchronizes it (``vg_sync_bit``) and tags every block as it
leaves the gearbox with the count and the gearbox bit position of the block's first bit;
the tag moves with its block through the descrambler and decoder stages. The rate adapter
keeps the tag of the word holding the last /S/ (position + 32 for /S/ on lane 4) and
carries it through its FIFO with every word; the RX MAC sends it with each start of kind
EXPRESS or START (``evt_rx_sfd_i``, ``rx_sfd_ctx_i``, ``rx_sfd_tag_i``).

Let c be the tag's count and t the cycle the block left the gearbox. The count is that of
the core cycle containing the PMA edge t - 1; the block's first bit was on
``rx_pma_data_i`` at 3 * 64 UI + 64 UI - (position + 63) before edge t - 1. With the point
68 UI after the /S/ block's first bit (lane 0; lane 4 is in the position), the message
timestamp point lies at (position - 92 + 66u) UI after the start of core cycle c, u in
[0, 1) the unknown phase of the synchronizer; u is taken as 1/2. Pipeline: r1 the count
difference to the current cycle and round(position * 64 / 66); r1b a delay (16 flops in
place of a 64-bit negation stage); r2 n = 64 * (difference + 5) + ``TSU_RX_BASE_64`` (89 =
round(92 * 64 / 66)) - that, in 1/64 core cycle back from the cycle 5 later;
``vg_tsu_mul`` n * increment / 64 + ``cfg_ingress_lat_ns_i``; ``vg_tsu_tadd`` subtracts
it from the time of that cycle (``SUB``). The result
(``rx_ts_valid_o``, ``rx_ts_ctx_o``, ``rx_ts_sec_o``, ``rx_ts_ns_o``) comes 8 cycles after
the event, while the clock's increment counts as zero when it stands (as for captures).

Accuracy (derived): the synchronizer phase gives +-1/2 core cycle, the rounding to 1/64
core cycle and the bit position under 1/64 cycle each, the whole nanosecond 0 to 1 ns, and
the far end's clock offset (up to 100 ppm of the up to 64 cycles counted back) under
0.05 ns: within -(T/2 + 0.1) .. T/2 + 1.1 ns of the model, T the core period, against the
specification's one core cycle. If a synchronizer flop resolves a count change late the
time is one more cycle early, within the target only in combination; the count difference
is modulo 64, so a frame must reach the RX MAC within 59 cycles of leaving the gearbox
(the rate adapter FIFO holds 32 words).

Error bound per time-stamp path (derived)
=========================================

Each bound is model minus design (the model's exact time of the point at the PMA, or at
the capture pin, against the unit's output), from the quantization of the path; UI is
97.0 ps at 10G, 38.8 ps at 25G; T the core period (6.4 ns, 2.56 ns). They are tighter
than the one-core-cycle target of the requirements. ``top_*_ts_tight`` checks the TX bounds
without the start-up term, which the start-ups of its fixed stimulus do not take.

=================  =============================================  ============  ============
path               terms                                          10G           25G
=================  =============================================  ============  ============
TX completion      whole ns dropped [0, 1) ns; TX delay: window   -0.16 ..      -0.07 ..
(two-step)         maximum within 2 UI, centred: +-1 UI; start-   +1.36 ns      +1.15 ns
                   up: at some start-ups the window maximum
                   sits one gearbox step higher for the whole
                   run: [0, 2 UI]; delay and lane points
                   rounded to 1/64 cycle: +-0.52 UI and
                   +0.06 UI; product below 1e-9 ns
TX one-step        as the completion, with the 2^-16 ns fraction  -0.16 ..      -0.07 ..
(origin + corr.)   instead of the whole ns: [0, 0.0000153) ns     +0.36 ns      +0.15 ns
RX time            synchronizer phase taken as 1/2: +-T/2; base   -3.30 ..      -1.38 ..
                   and position rounded to 1/64 cycle: +-0.1 ns;  +4.30 ns      +2.38 ns
                   whole ns [0, 1) ns; far end at 100 ppm over
                   64 cycles: 0.05 ns
capture            strobe inside the cycle: [0, T); a late        -6.4 ..       -2.56 ..
                   synchronizer flop: -T; whole ns [0, 1) ns      +7.4 ns       +3.56 ns
PPS / periodic     rising edge at the first time at or past the   -6.4 .. 0 ns  -2.56 ..
edge               boundary (edge minus boundary is 0 to T)                     0 ns
=================  =============================================  ============  ============

A fault that moves a TX time by 2 UI per gearbox step leaves the TX bounds; a test that
checks only one core cycle does not see it. Steps: TX times in a step window carry STEPPED
and are outside these bounds by the step; RX times in one are not given.

Accuracy and tests (TX and RX)
==============================

``make test-top_gw10_ts_sweep``, ``test-top_gw25_ts_sweep`` and ``test-top_sp10_ts_sweep``
(``+far``: the far-end transmitter at +100 and -100 ppm) check every TX completion and
every RX TUSER time against the model's time of the message timestamp point at the PMA,
from bit times only, over RX bit delays 0, 1, 17, 32, 33, 50, 64 and 65 (each a new lock
through slips), then a reset of every domain released a random number of cycles later
(a second TX FIFO start level and gearbox start) and delays 5 and 40, /S/ on both lanes,
every TX gearbox phase and every RX bit position, with PTP_EGRESS_LAT and
PTP_INGRESS_LAT 0; the test plan ("PTP figures") gives the measured spreads. The TX delay
is measured, not calibrated: two start-ups per run were measured, the second one 1 UI
(0.04 ns) off the first at 10G. With the completion taken from the early egress path the
figures are those of the revision before, run for run: TX -1.006 .. -0.097 ns and RX
-4.055 .. 3.088 ns (``make test-top_gw10_ts_sweep``), TX -0.959 .. 0.007 ns and RX
-2.091 .. 1.175 ns (``make test-top_gw25_ts_sweep``), TX -1.000 .. -0.097 ns and RX
-4.165 .. 3.064 ns (``make test-top_sp10_ts_sweep``, also run on the revision before);
one-step 0.003 .. 0.006 ns (10G) and 0.001 .. 0.002 ns (25G, ``make
test-top_gw10_ptp_onestep``, ``test-top_gw25_ptp_onestep``, design minus model).

Software use
============

Register names are those of "Registers added" (PTP registers); offsets and fields are in
the register map. A register write reaches the unit a few core cycles after the APB
access; the latencies below count from the unit's input.

* Enable: PTP_INCR_NS, then PTP_INCR_FRAC (the second write applies both), PTP_CTRL.EN.
* ``settime64``: PTP_TIME_NS, PTP_TIME_SEC_LO, PTP_TIME_SEC_HI, then PTP_CMD.SET; the
  time is loaded 5 cycles after ``set_i``, fraction 0, and counts on from there.
* ``gettime64``: read PTP_TIME_NS (latches the seconds of the same cycle), then
  PTP_TIME_SEC_LO and PTP_TIME_SEC_HI.
* ``adjtime``: PTP_ADJ_NS with the signed offset in ns (-2^31 .. 2^31 - 1); a larger
  offset is read, added and set by software (settime64), which loses the time between
  the read and the set.
* ``adjfine``: ``incr = nominal * (1 + scaled_ppm / (2^16 * 10^6))`` as 8.32 fixed point
  (nominal 2.56 ns at 25G, 6.4 ns at 10G), written to PTP_INCR_NS and PTP_INCR_FRAC.
* PPS (``vg_mac_ptp_pps``): PTP_PPS_WIDTH (core cycles), PTP_PPS_OFFSET (signed ns, the
  delay to make up for), PTP_CTRL.PPS_EN; IRQ_CAUSE.PPS on each pulse.
* Periodic output (Linux ``PTP_CLK_REQ_PEROUT``): PTP_CTRL.PER_EN low, PTP_PER_START_SEC,
  PTP_PER_START_NS, PTP_PER_PERIOD_NS (a divisor of 10^9, at least 32 core cycles),
  PTP_PPS_WIDTH (the high time), PER_EN high (``vg_mac_ptp_perout``). A start in the past
  is fine: the output takes the phase of the start from the next edge on.
* Capture (Linux ``PTP_CLK_REQ_EXTTS``): PTP_CTRL.CAP_EN; on IRQ_CAUSE.PTP_CAPTURE read
  PTP_CAP_STATUS, PTP_CAP_SEC_LO, then PTP_CAP_NS (the read pops the head); OVERFLOW says a
  capture was lost and clears when the FIFO is emptied.
* TX two-step and steps: a completion with STEPPED (bit 102) had a set, adjust or
  frequency trim in its window: its time is the extrapolation before the step (discard
  it, as ptp4l discards a missing time stamp, or correct it by the step software made).
  An RX frame whose window held one arrives without TS_VALID.
* TX two-step: a host frame with TUSER bit 0 and an ID in TUSER [8:1] yields one
  completion on ``m_axis_ts_*`` with that ID, in the order of the frames' ends on the
  line, with error code 0, 2 (the frame ended with /E/: its time is that of its start) or
  5 (a preempted frame's continuation was lost on a link fault; its time kept);
  IRQ_CAUSE.TS_AVAIL is set
  for each. A completion with LOST means at least one earlier completion was dropped (its
  frame was sent; its time is lost). The completion time is that at the PMA interface
  plus PTP_EGRESS_LAT, the delay from the PMA to the MDI (SerDes), 0 at reset.
* RX: PTP_CTRL.RX_EN; every host RX frame then carries its SFD time in TUSER [63:32]
  (ns) and [95:64] (seconds, low 32 bits) with RX status TS_VALID (TUSER bit 22): the
  time at the PMA less PTP_INGRESS_LAT (MDI to the PMA). A frame under 7 beats at the RX
  MAC output (a runt) has no time.
* One-step (PTP_CTRL.ONESTEP_EN): the framer writes the egress time's seconds and ns into
  originTimestamp and adds its fraction of a ns (2^-16 ns) to the correctionField the
  host wrote (``vg_txfr_onestep``, see the architecture); the host puts any correction it
  has (residence time, asymmetry) into correctionField and the hardware adds the rest.

Reset and clocking
==================

``rst_core_ni`` and ``rst_host_ni`` are asserted together (the completion FIFO has one
side in each). Reset sets the time to 0, the increment registers to 0 (the clock does not
advance until 3 cycles after reset), empties both FIFOs and clears the pulse, the
overflow flag and LOST. Datapath registers of the command, adder and offset pipelines are
not reset and are loaded before use. There is no clock gate in the unit; at the top level
it is clocked by ``clk_core_i`` directly.

Top-level connection (this step)
================================

``u_tsu`` in ``vg_mac_top``: ``ptp_capture_i``, ``ptp_pps_o`` and ``m_axis_ts_*`` are the
unit's; the configuration, set, adjust and pop inputs take the register file's wires of
"Registers added" (``cfg_ptp_en`` .. ``cfg_ptp_egress_lat``, ``cfg_ptp_pps_offset``,
``ptp_set*``, ``ptp_adj*``,
``ptp_cap_pop``), and the time, capture head and events drive its input wires
(``ptp_sec``, ``ptp_ns``, ``ptp_cap_valid``, ``ptp_cap_sec`` (the low 32 bits,
PTP_CAP_SEC_LO), ``ptp_cap_ns``, ``ptp_cap_overflow``, ``evt_ptp_capture``,
``evt_ptp_pps``, ``evt_ts_avail``). ``ptp_step`` has no consumer yet (the transmission
selector's gate control list will take it). The framer's start-of-frame event
(``txfr_evt_sfd``, ``txfr_sfd_*``) drives ``evt_sfd_i`` and its fields, its link-fault
drop (``txfr_evt_ts_drop``, code 3) and the queue manager's discard of a requesting frame
(``txq_evt_ts_disc``, code 1) ``evt_ts_err_i`` through ``u_ts_errq`` (``vg_tsu_errq``),
whose empty flag is the queue manager's ``ts_disc_ready_i``; the framer's end events
(``txfr_evt_tx_end``, ``txfr_tx_end_*``, block "Time stamping, completions held to the
frame end") drive ``evt_tx_end_i`` and its fields and the queue's ``evt_end_i``;
``tx_time_*_o`` go back to the framer; the PCS transmitter's ``sts_tx_delay_o`` drives
``tx_delay_i``; ``ptp_cyc_gray_o`` goes to the PCS receiver and the RX MAC's events and
times to
``evt_rx_sfd_i`` .. ``rx_ts_*_o`` (top-level block "Time stamping"); every top-level
test checks one completion per transmitted frame that asked for one, in the order the
frames ended on the line. At reset the clock is disabled and stands at 0, and the PPS and
periodic output and the capture are off.

Checks
======

Bound checker ``dv/assert/tsu/vg_tsu_top_chk.sv`` (also bound in every top-level build):
nanoseconds below 10^9; outputs known; without ``ptp_step_o`` the time never goes back and
each step is the increment given 3 cycles earlier (plus at most 1 ns of fraction carry) or
0 while disabled; a set shows 5 cycles later as that time and an adjust as the previous
time plus the offset plus that step, both with ``ptp_step_o``, which has no other cause;
in PPS mode ``evt_pps_o`` in exactly the cycles that reach a second plus the offset by
counting; in periodic mode none before the start and, more than 20 cycles after a step or
enabling, exactly in the cycles that reach start + k x period by counting; the output
rising only with ``evt_pps_o`` and high for the width given; capture
head held while not popped, ``evt_capture_o`` only with a head, the overflow flag set only
with a full FIFO and cleared only by the emptying pop; a request only with an EXPRESS or
START fragment; per context at most one request between final end events and no end in the
cycle of a request of its context; end events known, a lost one only as a final
preemptable end; every request held to its context's final end and then, with the error
events, queued or dropped in that order, every completion on the host side matching the
oldest queued one (ID, class, LOST after a drop, code 5 for a lost continuation, 2 after
/E/ on any mPacket of the frame, else 0) with its time between the request time plus the
egress latency plus (192 + TX delay + 66 or 33) sixty-fourths of the increment's whole ns
and that plus 3 ns and 1 ns per cycle of the offset (the increment's fraction; 2 or 3
increments more while the clock stands), unless it says STEPPED, which it may only after a
step or rate change from 4 cycles before its request on; an RX tag at most 59 cycles old
and a TX delay under 17 cycles (the windows the times rely on); the
completion stream held while not taken, known, nanoseconds below 10^9 and reserved bits 0;
a completion dropped only while the FIFO was full (no completion lost while it has room);
an error event never in a start-of-frame or end cycle and never with code 0, its
completion in order with that code and time 0. The gray count cells carry their own
checkers (``vg_gray_cnt_chk``: one bit per step, the gray of the count;
``vg_gray_sync_chk``: known output). A second set in the next cycle with a new staged time
(the smoke test's old command
burst) stopped ``tsu_smoke`` at ``a_set_hold``.

Bound checker ``dv/assert/tsu/vg_tsu_errq_chk.sv`` (top-level builds): every event taken
from A or B comes out once, in the order taken (A before B in one cycle), with its code,
ID and class; never more than ``DEPTH`` held (no event lost); no output in a
start-of-frame or end cycle, and an output in every other cycle while an event is held;
``b_ready_o`` only while nothing is held; no code 0. Run in every top-level build; no
test makes a link-fault drop and a queue-manager discard come in one cycle, so the
two-write case is not exercised (not covered). A planted fault (the queue manager's
event raised for every discarded frame, with or without a request) stopped
``top_sp10_ptp_errcpl_q`` at ``vg_txq_wr_chk`` (``a_ts_disc``).

The unit smoke test below drives ``tx_delay_i`` with a constant, checks 180 RX start
events (random count differences 0..50, positions 0..95, contexts, ingress latency, every
tenth with ``cfg_rx_en_i`` low) against the model's RX time exactly, and keeps the error
input idle: the one-step time output and error completions are checked only at the top
level (``top_*_ts_sweep``, ``top_*_ptp_onestep``, ``top_*_ptp_errcpl``,
``top_*_ptp_errcpl_q``, ``top_*_ptp_errcpl_ct``, ``top_*_ptp_errcpl_mm``). Each start
event of the smoke test is followed by its frame's end in the next cycles, before the
time leaves the adder: a final end with /T/ or /E/ (code 2), or for a START a non-final
end (with or without /E/) or a lost continuation (code 5) before the final one, drawn
from the ID and the cycle; the completion scoreboard expects each code with the time.
Every start event is preceded by the framer's early event (``evt_sof_i``, 2 cycles before
on lane 0, 3 on lane 4), whose time the completion takes. A base of 90
instead of 89 sixty-fourths (``TSU_RX_BASE_64``) made ``tsu_smoke`` fail.

Unit smoke test ``dv/tests/tsu`` (``make test-tsu_smoke``, 25G increment and 2.56 ns core
clock; ``make test-tsu_smoke_10g``, 10G increment and 6.4 ns): a class-based test against
the transaction-level clock model ``tsu_model`` (fixed-point time, steps, sets and
adjusts at the documented latencies, the capture and completion offsets above), written
from this page and the architecture. Every cycle the time, ``ptp_step_o`` and
``ptp_pps_o`` are compared with the model; captures and completions are compared exactly
(whole nanoseconds). Phases: a rollover with PPS; 500 random operations (sets near second
boundaries and with nanoseconds of 10^9 and above, adjusts small, near +-1 s and +-2 s and
at the ends of the 32-bit range, sets and adjusts in consecutive cycles and a set with
an adjust in one cycle, frequency
trims of the fraction, capture strobes at random points of a cycle, start-of-frame
events on lanes 0 and 4 with and without requests, host back-pressure on the completion
stream); capture FIFO overflow and the flag's clear; completion FIFO overflow (LOST on the
next completion); the periodic output (period 1000 ns) with a set and an adjust back by
more than 3 periods
while it runs (edges left behind pass without a pulse, the first edge ahead pulses); the
clock disabled (frozen time,
CLK_OFF, set and adjust still applied); reset of both domains under traffic. Both runs
pass. Deliberate faults each made ``tsu_smoke`` fail: an adjust that drops its cycle's
increment (model and ``a_adjust``), the lane-4 offset equal to the lane-0 one (completion
scoreboard), a capture correction of 1 increment instead of 2 (capture check) and a
periodic output that pulses edges already in the past and one that keeps its next edge
after an adjust back (pulse checks).

Synthesis and timing
====================

``make synth-unit-tsu SYN_UNITS=tsu syn_top_tsu=vg_tsu_top`` (the unit is not in the
default unit list; Yosys onto ASAP7 RVT cells, OpenSTA at the slow corner SS 0.63 V
100 C, gateway parameters, constraints ``syn/units/tsu.sdc``: core 2560 ps, host
4000 ps, 30 % of the period outside each port), before placement: 21,596 cells
(3,070 um2), 3,841 flip-flops (1,547 of them the completion FIFO and its read register).
Worst setup slack: core 1522.0 ps register to register (``ns_q`` through the rollover
select into ``sec_q``, 18 logic levels), 890.4 ps from an input port (``sfd_lane_i``
into the completion adder); host 3496.6 ps register to register, 2540.9 ps from
``m_axis_ts_tready_i``. These are not sign-off figures (no wire delay,
ideal clocks). The same run with ``vg_tsu_mul``, ``vg_tsu_rxts`` and the error and one-step
paths: 22,284 cells (3,290 um2); core 921.0 ps register to register (the RX multiplier's
sum through the negation ``off_r5_q``, 28 logic levels), 517.7 ps from an input port
(``sfd_lane_i`` into the completion adder); host 3516.2 ps register to register, 2497.8 ps
from ``m_axis_ts_tready_i``. With the early egress time (``vg_tsu_txtime``,
``vg_tsu_txoff``) and the constraints of the ports added since (TX delay, error
completions, RX timestamps, one-step): 28,858 cells (4,147 um2); core 871.8 ps register
to register (the RX multiplier's sum into ``off_r5_q``, 27 logic levels), 287.2 ps from an
input port (``tx_delay_valid_i`` into the completion path's multiplier, 29 levels); host
3516.2 ps and 2497.8 ps as before. The run reports two timing failures, both
``ptp_capture_i`` (an asynchronous input without an input delay, ending at its
synchronizer), so the target exits with an error.

Area of this revision, ``make synth-unit-tsu SYN_UNITS=tsu syn_top_tsu=vg_tsu_top
SYN_CFG=sensor_port`` (the unit has no configuration parameter, so the gateway figure is
the same): before, 29,093 cells (4,230 um2, 3,696 flip-flops); after, 18,641 cells
(2,721 um2, 2,197 flip-flops), against the specification's 12,000: not met, the best
figure after two passes (the first pass, 19,761 cells, took the completion time from the
early egress path, the set time from the register file, the PPS test on nanoseconds and
the seconds out of the adder stages; the second the serial shift-and-add lane offsets,
one seconds adder in the clock, the adder's subtract mode for the capture and RX offsets).
Per module in the first pass (hierarchy kept): RX time stamps 5,522 (the 14 x 40
multiplier: its offset varies per frame, so it is not shared), PPS and periodic output
4,217 (the rebuild's remainder, the start and edge arithmetic), capture 3,331 (its FIFO of
four 78-bit entries), clock 3,101, early egress time 2,843, completions 1,456, completion
FIFO control 333 (storage in three register-file macros). Worst setup slack after: core
874.9 ps register to register (the clock's set select through the next nanoseconds into
the pulse width counter, 37 logic levels), 228.6 ps from an input port
(``cfg_per_period_ns_i`` into the remainder, 34 levels); host 3515.7 ps and 2497.8 ps; the
only failure is ``ptp_capture_i`` (asynchronous, no input delay), so the target exits with
an error as before. Not sign-off figures (no wire delay, ideal clocks).

With the seconds of the sampled cycle for the time adders (two 48-bit registers) and the
periodic output's check of an interrupted rebuild (a second remainder unit),
``make synth-unit-tsu SYN_UNITS=tsu syn_top_tsu=vg_tsu_top SYN_CFG=sensor_port``: 20,876 cells (3,036 um2, 2,421 flip-flops), 2,235 cells and 224 flip-flops more
than above; core 1185.7 ps register to register (``set_c4`` into ``sec_q``, 29 levels),
502.6 ps from an input port (``cfg_per_period_ns_i`` into the check's remainder
``ck_r_q``); host 3516.2 ps and 2497.8 ps as before; the same two ``ptp_capture_i``
timing failures, so the target exits with an error.

Known limits of this revision (each also in the README's known issues):

* periodic output: an edge that falls within the rebuild after enabling or a step (at
  most 19 cycles) rises when the edge is known, up to 19 cycles late;
* periodic output: of three or more sets or adjusts within one rebuild (18 cycles), only
  the first interrupted rebuild is checked: a boundary reached between the second and a
  third step gets no edge;
* periodic output: the period must divide 10^9 and span at least 32 core cycles;
* RX time stamps whose window holds a step or increment change are withheld, not flagged
  (the RX status word has no free bit);
* a TX frame whose final end reaches the unit before its 24-cycle step window closes
  takes only the steps seen until then into STEPPED;
* the RX age assertion sees the count modulo 64 (a wrap would alias a small age);
* area 20,876 cells against 12,000.

Top-level tests of this unit (``top_*_ptp_*``, ``top_*_ts_sweep``, written from this page)
are listed in the test plan. Not run: completion times after a TX FIFO recentre, RX times
with a late-resolving synchronizer (not reachable in simulation), completions with the
clock's increment changed within 8 cycles of an RX start.
