======================================
Transmission selector ``vg_txsel_top``
======================================

Folder ``rtl/txsel``, file list ``rtl/txsel/txsel.f``. The ports and parameters are those
of "Transmission selector" in the architecture specification (its section "Interfaces of
the TSN features" lists the ports this unit added for scheduled traffic and shaping). The
selector decides which class the queue manager's express engine (``deq_e_*``) and
preemptable engine (``deq_p_*``) pop next: strict priority among the eligible classes of
each engine, where a class is eligible when

* its queue is non-empty (``q_nonempty_i``),
* its gate is open (IEEE 802.1Q, "Enhancements for scheduled traffic", 802.1Qbv),
* its head frame ends on the line before its gate closes (length-aware guard band),
* its credit is not negative (IEEE 802.1Q, "Credit-based shaper algorithm", 802.1Qav),
* it is not paused (``pause_i``, the RX MAC's ``fc_pause_o`` at the top level: PAUSE/PFC
  received),
* and, for a preemptable class, no Set-And-Hold-MAC is in force (``hold_o``).

What is built and what is not
=============================

Built: the gate control list with admin and operational copies in RAM, the change of
configuration at the ConfigChangeTime computed on the PTP time, cycle-time extension, the
re-anchor of the running schedule after a PTP time step,
Set-And-Hold-MAC and Set-And-Release-MAC with ``hold_o``, ConfigPending, ConfigChangeTime,
ConfigChangeError, the operational list readable through the register window, the
length-aware guard band with an overrun counter, four (gateway) or one (sensor-port)
credit-based shapers assignable to any class, strict priority, pause, the TAS/CBS
registers, the GCL_SWITCH and TAS_OVERRUN interrupt causes and the driver calls
``vg_mac_tas_program``, ``vg_mac_tas_disable`` and ``vg_mac_cbs_set``.

Not built or limited (also in the known issues):

* After a PTP time step larger than about a cycle (the new time outside the current and the
  next cycle of the running base) the gate states are held for the re-anchor latency
  (below: about 100 cycles for the cycle start and 3 cycles per entry already past in the
  new cycle, 2.3 us at 25G and 5.7 us at 10G for 256 entries): an entry start in that time
  is late. Smaller steps lose nothing beyond the 3 cycles after the step.
* A base time less than the preparation time after the ConfigChange (about 4 cycles per
  entry) is met late: the list starts as soon as it is prepared, in phase with its base
  time (its first entries are shortened).
* Entries shorter than about 4 core cycles run late (the ones after them keep their
  times), and the guard band lets no frame be popped in the 5 cycles after each entry start.
* The overrun counter watches the framer's input (the merge's output stream), a few
  cycles before the line: a frame that ends there just before its gate closes but reaches
  the line just after is not counted.
* Intervals, cycle time and extension are limited to 999,999,999 ns; larger values are
  taken as that. The guard band's window close of an entry saturates at 4095 line cycles
  (32,760 octets) after the entry's end: a frame that needs more than that beyond the end
  of the current entry waits as if the window closed there.
* The hold-cut fit of a preemptable frame (guard band) applies only to a window that
  closes at the end of the current gate states; a window closing further ahead with a hold
  needs the whole frame. Set-And-Hold-MAC is not requested ahead of a switch to a new list
  whose entry 0 holds.
* A request loaded while neither a schedule nor a change is pending, and still waiting for
  the queue manager's ready when the guard band turns on, is popped without the guard
  band's fit (the valid/ready rule forbids withdrawing it); two such requests may pop in
  one cycle.
* An express request loaded while a preemptable request waits (preemption active) does not
  count that preemptable frame in its fit; if the preemptable request is taken first and
  its frame starts before the express one, the express frame waits up to the preemptable
  frame's first allowed cut, which its fit did not include.
* A MAC control frame is told from a data frame by the merge's control kind on
  ``line_kind_i`` (any kind other than EXPRESS, START and CONT is not a data frame); a merge
  that sends it as an EXPRESS frame of class 7 has it counted as class 7 by the overrun
  records and the shaper of class 7.
* ``TAS_CTRL.LINE_25G`` is taken for the window closes when a list is prepared (at
  ConfigChange): a change of the line rate takes effect for the guard band with the next
  ConfigChange.

Structure
=========

::

   ptp_sec_i/ns_i ---> vg_txsel_sched --------- gates, hold ----------+
   cfg_tas_*      ---> (list execute,      offset of now, entry end,  |
                        change, cct)       window closes, limit       |
                            | prepare, fetch       v                  v
   gcl_* window  ---> vg_txsel_gcl           vg_txsel_guard --fit--> S2 eligibility --> S3 pick
                      (admin RAMs,           (line model,    busy,      ^                 |
                       oper RAM 2 banks,      octets)        oct        |                 v
                       vg_txsel_prep)                                   |        deq_*_valid_o
   cfg_cbs_*     -------------------------> vg_txsel_cbs ----credit_ok--+
                                            (vg_txsel_slope)

==================  ==================================================================
module              function
==================  ==================================================================
``vg_txsel_gcl``    list storage: admin list in two one-port RAMs (gate states and
                    operation, 10 bits; interval, 30 bits), operational lists in one
                    one-port RAM of two banks ((40 + 13 x NC) bits x 2 x ``GCL_DEPTH``);
                    clear of both lists after reset; schedule fetch; register window
``vg_txsel_prep``   preparation of a new list into the spare bank: last executed entry,
                    each entry's window close per class, the first window close of the
                    cycle, GateOpenTime per class
``vg_txsel_cct``    ConfigChangeTime by a multi-cycle sequence (no divide operator)
``vg_txsel_sched``  list execution on offsets from one time base, cycle timer,
                    configuration change, extension, hold request, the guard band's view
``vg_txsel_guard``  guard band: line model, octets to each class's close, fit, overruns;
                    while ``fc_pending_i`` (a PAUSE/PFC frame of the merge waits or is
                    sent, registered) every head frame counts 84 octets more in its fit
                    (one minimum frame with preamble and gap ahead of it)
``vg_txsel_cbs``    credit-based shapers
``vg_txsel_slope``  shaper steps: idleSlope x 8 / port rate, scaled by OperCycleTime /
                    GateOpenTime while a schedule runs
``vg_txsel_wake``   power control: idle but for the running schedule, and the wake
                    time (below)
``vg_txsel_top``    S1/S2/S3 pipeline and pick (below)
==================  ==================================================================

Gate control list and configuration change
==========================================

Software writes the admin list through the window ``TAS_GCL[e]`` (``GATES``: gate states
and operation 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC, the encoding of
the IEEE 802.1Q scheduled traffic MIB; ``TIME``: interval in ns) and the admin values
``TAS_BASE_*`` (AdminBaseTime), ``TAS_CYCLE_TIME`` (AdminCycleTime), ``TAS_CYCLE_EXT``
(AdminCycleTimeExtension), ``TAS_LIST_LEN`` (AdminControlListLength), then writes
``TAS_CMD.CONFIG_CHANGE`` (ConfigChange) with ``TAS_CTRL.ENABLE`` (GateEnabled) set.

At ConfigChange the selector latches the cycle time, extension and length, sets
ConfigPending, prepares the admin list into the operational bank not in use
(``vg_txsel_prep``, below) and computes the ConfigChangeTime (``vg_txsel_cct``):

* T0 = the PTP time of the request + 10 us (the lead time, ``LEAD_NS``: room for the
  preparation, about 4 cycles per entry, 1,024 cycles for 256 entries: 2.6 us at 25G and
  6.6 us at 10G, more while the running list's fetches take the RAM port);
* a base time after the request is the change time; otherwise the change time is the
  first base + N x cycle at or after T0 (IEEE 802.1Q, List Config: a base time in the past starts
  at the next whole cycle from it). The sequence forms D = T0 - base in ns by a shift-and-
  add multiply of the seconds by 10^9 (30 cycles), the remainder of D by the cycle time by
  restoring division (64 cycles), and T0 + (cycle - remainder) mod cycle (3 cycles);
* ConfigChangeError (``TAS_CHANGE_ERR``) counts a change whose base time was before the
  request while a schedule ran, and a ConfigChange with cycle time 0 (which is refused).

A base time between the request and T0 is the change time itself (the standard's future
base time); the lead time only applies to a base time in the past. The switch waits for the
preparation, so a base time less than the preparation time ahead is met late (the list
then starts in phase with its base time).

At the change time the bank flips and entry 0 starts (the GCL_SWITCH interrupt cause).
Each entry ends at its start plus its interval, or at the cycle end if that is sooner; the
last entry's gate states hold to the cycle end, and entries past the cycle end are not
executed; the next cycle starts with entry 0 (held in flops, so a restart needs no RAM
read). A change cuts the cycle in progress at the change time, unless the change falls
less than the operational cycle-time extension after a cycle start: then that cycle is not
started and the previous cycle's last gate states run on until the change (IEEE 802.1Q,
Cycle Timer and OperCycleTimeExtension). SetGateStates leaves the hold request as it was,
Set-And-Hold-MAC sets it, Set-And-Release-MAC clears it.

holdAdvance and releaseAdvance (IEEE 802.1Q, 8.6.8.4 and the frame preemption managed
objects of 12.30.1: the MAC's own latency from a hold or release request to its effect on
the line) come from the MAC merge in core cycles (``mm_hold_adv_cycles_i``,
``mm_rel_adv_cycles_i``, at the current rate and addFragSize). The selector raises
``hold_o`` holdAdvance before the start of a Set-And-Hold-MAC entry and lowers it
releaseAdvance before a Set-And-Release-MAC entry, so that the hold is in effect when the
entry starts: the advance in ns (cycles x 2.5625 at 25G, x 6.5 at 10G, rounded up; 0 stays
0) is taken from the next action's offset (the next entry's start, or the cycle end for
entry 0 of the next cycle) in one register stage and compared with the time offset in the
next; the entry start itself then sets the same state. The advance is not applied while a
view is stale (the 2 to 4 cycles after an action: also in the second cycle after an entry
start, whose threshold still holds the old entry's end: it would pulse the request for
one cycle at the start of an entry followed by one of the other operation, e.g. raise it
for a cycle at the start of a Set-And-Release-MAC entry followed by a Set-And-Hold-MAC
one, and count one hold as two), during a re-anchor or its catch-up,
during a cycle extension, nor to entry 0 of a new list at its switch (requested at the
switch, as before). An entry shorter than the advance plus 4 cycles gets its request late.
While preemption is not active (``mm_preempt_active_i`` low: the pMAC disabled, preemption
disabled, or verification not succeeded) the merge ignores the hold and sends preemptable
frames as express frames, so the selector does not hold back preemptable classes either
(``hold_o`` still shows the schedule's request).

Time is kept as an offset: one absolute base ``{sec, ns}`` (the start of the running
cycle; the change time while no list runs or a cycle is extended or held) and the PTP time
as a signed ns offset from it, formed in two stages (a 48-bit seconds difference and a
30-bit ns difference, then the second's correction; it saturates beyond one second either
side). Every entry end is an offset from the cycle start (the previous end plus the
interval, one 31-bit add), the cycle end is the cycle time, the change time is an offset
from the same base, so each compare is 32 bits wide and the schedule does not drift. The
next cycle's base (base + cycle time) is computed ahead, in two stages, while the cycle
runs. The compares are registered and act one cycle later: an entry starts 3 cycles after
its start time is reached (the unit bench allows 4); actions are at least 2 cycles apart,
4 after a change of the base (a cycle start or a switch). The next entry is fetched into a
register right after an entry starts (1 cycle of RAM read); entries shorter than about 4
cycles are executed late, but the ones after them keep their times.

Time step: ``ptp_step_i`` (the time was set or adjusted, or the increment changed, as the
time-stamp unit reports it) re-anchors the running schedule at once to the cycle position
of the new time, as IEEE 802.1Q, "Enhancements for scheduled traffic" (8.6.9) defines the
schedule: a function of the time, in phase with the list's base time (a base time in the
past, any number of cycles back, works the same). The change time sequence
(``vg_txsel_cct``) runs in its anchor mode on the time T sampled one cycle after the step,
the running list's own AdminBaseTime B (kept with the list from its switch) and its
OperCycleTime: it forms D = \|T - B| (shift-and-add multiply of the seconds by 10^9, 30
cycles), R = D mod cycle (restoring division, 64 cycles) and the cycle start S = T - R (B
before T) or T - (cycle - R) mod cycle (B after T), 98 to 100 cycles in all. No divide or
modulo operator; one 64-bit add or 31-bit subtract per cycle. Meanwhile the schedule runs
on as long as the new time lies between the start of the current entry and the end of the
next cycle of the old base (a small step, as a servo's adjusts are: the base is still a
cycle start of the list and the current entry still holds, so every entry start after the
step is on time, and the re-anchor result, the same cycle start, is not applied; a forward
step past entry ends runs through them, each shown for 2 to 4 cycles). When the new time
is before the current entry's start or beyond the next cycle (checked
from 3 cycles after the step, when the offset shows the new time), no schedule action is
taken (gates and hold held), the guard band lets nothing fit, and at the end of the
sequence the base becomes S and entry 0 starts (the restart of a cycle); the entries
already past in the new cycle run through in order (catch-up: each entry start takes 2 to
4 cycles, its fetch 1), and while they do the gate states and the hold request shown
(``gates_o``, ``hold_o``) are held and the guard band fits nothing; the cycle end and the
later entries keep their times. The
selector pulses ``evt_tas_restep_o`` (to the statistics unit) once for every set, adjust or
increment change that the running schedule takes, whether the re-anchor result is applied
or not (a small step keeps the same cycle start). A
configuration change pending at the step, or requested while the re-anchor runs, is timed
after it (the change time sequence again, about 100 cycles) from its own base time; a
retime of a change already timed does not count as ConfigChangeError. Worst case from the
step to the gates of the new time: about 100 + 3 x 256 cycles (2.3 us at 25G, 5.7 us at
10G); with a short list a few hundred ns.

``TAS_STATUS`` shows ConfigPending, whether a schedule runs (``OPER_EN``), the hold
request, the operational gate states and the operational list length; ``TAS_CHANGE_*``
the change time of the pending or last configuration. With ``TAS_CTRL.OPER_VIEW`` the
window reads the operational list, otherwise the admin list; writes always go to the
admin list. A write changes only the byte lanes its PSTRB selects (``gcl_wstrb_i``): a write
that leaves out a lane holding bits of the word reads the entry word and writes it back
merged in the cycle its data come (read-modify-write, acknowledged 3 cycles after the
request, as a read); bits outside the fields read zero. A window access waits for the RAM
port: the schedule's fetch first (1 cycle), and after reset the clear of both lists (2 x
``GCL_DEPTH`` cycles, so that both views read zero). ``TAS_CHANGE_*`` read 0 after reset,
until the first ConfigChange has been timed. A ConfigChange while
another is pending restarts it with the new values. ``ENABLE`` low stops the schedule: every
gate open, nothing pending.

Taprio's knobs map to registers: base-time to ``TAS_BASE_*``, cycle-time to
``TAS_CYCLE_TIME``, cycle-time-extension to ``TAS_CYCLE_EXT``, each sched-entry (S, H, R,
gate mask, interval) to ``TAS_GCL[e]``, the number of entries to ``TAS_LIST_LEN``,
max-sdu per class to ``TXQ_MAX_SDU`` (the queue manager's), and tx_overruns to
``TAS_OVERRUNS``. ``vg_mac_tas_program`` writes them all and requests the change.

Guard band
==========

A class fits when its head frame, popped now, ends on the line before its gate closes.
The close is the end of the open window of the class, over any number of consecutive
entries and across the cycle end, found without a search at run time:

* When a list is prepared (``vg_txsel_prep``), a forward pass over the intervals finds the
  last entry executed in a cycle (the first whose running sum reaches the cycle time, else
  the last; it runs to the cycle end). A backward pass, from that entry to entry 0, keeps
  per class the offset of the close of the window at or after the entry (a window closes
  at the end of an entry whose gate is open when the next entry's is closed; the entry
  after the last executed one is entry 0 of the next cycle) and writes with each entry, per
  class, ``{wrap, cycles}``: the line cycles (8 octets, at the line rate taken at the
  ConfigChange, rounded down, saturated at 4095) from the entry's end to that close, and
  whether the window runs into the next cycle. After the pass, the close of each class's
  first window after the cycle start (``f0``, same unit) is kept with the list. For a class
  whose gate is closed in an entry the value is that of its next window, so a class whose
  gate opens at the next entry already has its close while the fit pipeline catches up.
* At run time: octets to the close of class c = octets from now to the end of the current
  gate states (the entry's end, or the cycle end for the last executed entry) + the
  entry's close of class c x 8 + (if it wraps) ``f0`` of class c x 8. A class whose gate is
  open in every entry wraps with the largest ``f0``: its window never closes. A pending
  change limits every window at its change time (before the change time is known: at the
  end of the current entry; while a cycle is extended or held after a time step, every
  gate runs on to the change and only the change time limits it).

The line is modelled in octets at 8 per core cycle, the line rate at both 10G and 25G:

* ``TAS_CTRL.LINE_25G`` (``cfg_line_25g_i``, reset 1 in the gateway, 0 in the sensor-port
  configuration) gives the line rate; software sets it with the clock plan;
* a frame counts max(len, 60) + 4 (FCS) + 8 (preamble, SFD) + ``cfg_ipg_bytes_i`` octets,
  plus 24 for a preemptable class (one more fragment: mCRC, gap, preamble and SMD-C);
  ``q_head_len_i`` of an open cut-through head is the class's maximum SDU, so such a frame
  is judged by its largest size;
* the backlog is the octets still to be sent of the frames popped so far, with at least
  192 octets (24 cycles) from a pop to the line; it falls by 8 per cycle; the backlog after
  a pop is formed for each combination of the two engines' requests from registers, and
  the requests (late in the cycle) only select;
* the line corrects the 24 octets of a preemptable frame (``line_*_i``, data frames only):
  the end of a START or CONT mPacket is the frame's end when no frame is open at the merge
  (``mm_pre_busy_i`` low; a cut frame stays open until its last beat has passed the merge,
  after its continuation has started on the line), else it is decided by the next
  preemptable mPacket (a CONT start: a cut; a START start: the frame's end) or by
  ``mm_pre_busy_i`` falling; at the frame's end the 24 octets leave the backlog unless a
  continuation used them, and every continuation after the first adds 24 (a further
  fragment); a preemptable class sent whole as EXPRESS (preemption not active) gives them
  back at its end. The correction, registered, enters the next cycle's backlog as a
  constant (24 more or less to fall, the latency floor 24 higher or lower). So the model
  runs ahead of the line by at most the allowances of the frames in flight, and a
  continuous preemptable stream leaves no excess behind it;
* fit = max(backlog, 192) + frame + 67 <= octets from now to the close, where 67 octets
  cover the age of the time sample at the pop (8 cycles) and the 3 octets the deficit idle
  count may add to a gap. Time to octets: x 3.125 at 25G (``2x + x + x/8``) or x 1.25 at
  10G (``x + x/4``), shift-and-add.

Pipeline: G1 ns from now to the end of the current gate states and to the limit
(saturated at 262 us), G2 octets, G3 octets to each class's close, G4 fit. After every
schedule action (entry start, cycle start, switch, extension, stop) no class fits for 5
cycles, until the view of the new entry has reached every stage. The decision is taken at
the pop: the fit reaches the eligibility 2 cycles before the pick, and while the guard band
is on the selector raises one request per cycle (express first) and none in the 2 cycles
after a pop, so every decision sees the line model of every earlier pop (pops are then at
least 3 cycles apart; a 64-byte frame takes 10.5 cycles). With the guard band on, a new
head is eligible from its second ``q_nonempty_i`` sample, so that its fit is its own and
not its predecessor's.

Preemption (IEEE 802.1Q, 8.6.8.4; the merge's frame preemption outputs, fixed in the
architecture's unit interfaces):

* an express frame popped while a preemptable frame is on the line waits only for that
  frame's next allowed cut, not for its whole remainder: while ``mm_pre_busy_i`` and
  ``mm_preempt_active_i``, the express classes' fit uses a line model of their own: ahead =
  max(octets to the end of the express frames popped so far, ``mm_pre_yield_octets_i``,
  registered: the preemptable frame's octets up to its next allowed cut, by the minimum
  fragment and final-fragment rules, with the gap), at least the 192 octets of the
  pop-to-line latency, plus the frame and the 67 octets of age; the preemptable classes
  keep the whole backlog (their frame resumes after the express frames). Without a
  preemptable frame on the line both models are the common one; a preemptable frame popped
  but not yet on the line counts whole;
* a preemptable frame that would overrun its window may start if the hold will cut it at an
  allowed boundary before the close: when the class's window closes at the end of the
  current gate states, the next entry is Set-And-Hold-MAC, no hold is requested yet,
  preemption is active and the merge reports a holdAdvance (not 0), the frame fits if it
  starts (its preamble is out) holdAdvance before the close: the hold request, issued
  holdAdvance ahead, then cuts it by the close (holdAdvance is the merge's worst case from
  the request to the hold in effect). A window that closes later than the current gate
  states, or a close where no hold is requested, needs the whole frame, as before;
* a MAC control frame (``fc_pending_i``) is charged as the express frame it is: 84 octets
  ahead of every head, in the express model as in the common one.

A frame that does not fit waits for a window in which it fits; it blocks its class
meanwhile. A frame can still overrun its window when the line stalls after its pop (a
pause, a hold, a fault): ``TAS_OVERRUNS`` (taprio's tx_overruns) counts the gate closes that
find a frame of their class between its first and last beat on the framer's input
(``line_beat_i = mac_valid & mac_ready`` with ``mac_sof``, ``mac_eof``, ``mac_cls`` at the top
level), and raises the TAS_OVERRUN interrupt cause. A frame popped while its gate was open
and stalled until after the close (a hold, express frames popped after it, a fault) starts
when the stall ends, in the closed gate, and ``TAS_OVERRUNS`` does not count it (no close
finds it between its first and last beat). Only data frames count: express frames
and preemptable fragments (``line_kind_i`` EXPRESS, START, CONT); a MAC control frame (its
kind is control), a verify or a respond mPacket never does. For the statistics unit's
per-class counters (taprio's per-class transmission overruns) each such close also gives
one record ``stat_ovr_valid_o`` with ``stat_ovr_class_o`` (registered, one per cycle: when
several classes close on their frames in one cycle the records follow in the next cycles,
highest class first, none lost).

Credit-based shapers
====================

``NUM_SHAPERS`` shapers; shaper s is on the class ``CBS_MAP.CLASSs`` when ``CBS_MAP.ENs`` is
set; ``CBS[s]`` holds idleslope and sendslope (kbit/s) and hicredit and locredit (bytes), the
units of Linux ``tc cbs``. The credit is in octets with 24 fraction bits (46 bits, signed).
After IEEE 802.1Q, "Credit-based shaper algorithm" (8.6.8.2), with the enhancements for
scheduled traffic (8.6.8.4, 8.6.9):

* *sending*: a pop adds the frame's line octets (max(len, 60) + 4 FCS + 8 preamble and SFD +
  ``cfg_ipg_bytes_i``, plus 24 for a preemptable class) to the shaper's octets to send.
  Those leave at 8 octets per core cycle (the line rate at both rates) in every cycle in
  which the line (``line_*_i``: the framer's input, ``mac_valid & mac_ready``) carries a beat
  of a data frame of the class or no beat at all (the class's preamble, FCS, gap, and the
  pop-to-line latency); a beat of another class, of a MAC control frame or of a verify or
  respond mPacket sends nothing. So the credit falls at sendSlope = idleSlope -
  portTransmitRate while the class's frame with its preamble and the gap after it takes
  the line, at most the pop-to-line latency early; a preempted frame sends nothing while
  the express frame is on the line. The total charged is exactly the frame's line octets;
  ``CBS[s].SEND_SLOPE`` is stored for software and not used (idleSlope - port rate is the
  standard's definition of sendSlope);
* *waiting*: while the class's gate is open and it has a frame queued, octets to send, or
  a negative credit, the credit rises at idleSlope; in a cycle in which it sends it rises
  at idleSlope too, so the net change is sendSlope;
* *gate closed*: the credit is frozen (no idleSlope) unless the class sends;
* *queue empty*: a positive credit is reset to zero when the class has no frame queued and
  nothing to send (a negative credit rises to zero at idleSlope);
* *limits*: the credit is limited to hiCredit above and to loCredit - 64 octets below.
  ``tc cbs`` computes locredit = maxFrameSize x sendSlope / portTransmitRate from the frame
  size; the line adds the preamble and the gap (8 + at most 31 octets) and the credit lags
  its changes by up to 3 cycles (24 octets), so the limit is that much lower: with the
  ``tc cbs`` formulas no debt is cut off. The hiCredit limit applies as given (a class that
  waits behind a long frame keeps at most hiCredit);
* *eligibility*: the queue manager pops a frame ahead of the line (up to about 36 cycles
  before the line is free, plus the 20-cycle pop-to-line latency), so the decision is
  taken on the credit the class will have when the frame ahead of it has left: a class is
  eligible while every enabled shaper on it has credit - send x (1 - idleSlope /
  portTransmitRate) >= 0 and a credit not below zero, where send is its octets still to
  send. The factor (1 - idleSlope / rate) x 2^11, rounded up, is a constant of the step
  (12 bits, registered); send x factor is one 18 x 12 multiply in its own stage and the
  compare the next; the eligibility is 2 cycles behind the octets to send;
* idleSlope is ``CBS[s].IDLE_SLOPE`` (operIdleSlope) while no schedule runs or the class's
  gate is open in the whole cycle; while a schedule runs and the gate is open for part of
  the cycle, idleSlope = operIdleSlope x OperCycleTime / GateOpenTime, where GateOpenTime
  is the time of the cycle in which the class's gate is open (summed over the executed
  entries when the list is prepared), as the standard gives it for a queue whose gate is
  not always open; so a class that always has frames gets operIdleSlope over whole cycles.

Pipeline: each cycle's change (step while accruing, less 8 x 2^24 per octet sent, 33 bits)
is registered; every second cycle the sum of two cycles' changes is added to the credit
(one 46-bit add), and in the cycle after the limits and the reset apply (46-bit compares),
so a change reaches the credit 2 to 3 cycles after its cycle and nothing is lost between
updates. The step, idleSlope x 8 octets / port rate in octets x 2^24 per cycle, is a
constant computed when the configuration changes by ``vg_txsel_slope``, which computes the
shapers in turn, one bit per cycle: a shift-and-add multiply of idleSlope by K =
round(8 x 2^40 / rate in kbit/s) (351,844 at 25G, 879,609 at 10G, chosen by
``TAS_CTRL.LINE_25G``, 20 cycles) and, when scaled, a restoring division OperCycleTime x
2^16 / GateOpenTime (46 cycles, at most x 256) and a second shift-and-add multiply (24
cycles); a new value takes effect within 93 x ``NUM_SHAPERS`` cycles. No multiplier or
divider runs in the 2.56 ns path.

Pipeline of the pick
====================

* S1 registers the queue status, pause and the configuration; the gate states, fit and
  credit come registered from their modules.
* S2 registers the eligibility per class, split by ``cfg_preempt_map_i`` (1 = preemptable).
* S3: each engine's pick register is reloaded in every cycle with the highest candidate
  class of its set (``vg_prio_enc``: class 7 is the highest): the eligible classes and the
  placeholders (below). The pick is valid only when that class is eligible and not busy; a
  placeholder or a busy class on top loads no pick, so no class below it is requested. The
  pick is cleared while ``cfg_tx_en_i`` (as seen by S2) is low.
* Request: ``deq_*_valid_o`` is the pick qualified by the engine's ready and the picked
  class's gate (checked once more from the schedule's register, so no class is requested in
  the cycles between its gate closing and the eligibility showing it), and is taken in its
  cycle; ``deq_*_class_o`` is the pick register. With the guard band on, one request per
  cycle (the express engine first) and none in the 2 cycles after a pop, so every decision
  sees the line model of every earlier pop. Deciding in the cycle of the opportunity keeps
  every request consistent with that cycle's queue status, gate and strict priority, as
  the queue manager's contract asks (a request only for a non-empty class whose head is the
  frame the guard band charges, the highest candidate at every request). A request register
  held until taken would break it: a held request outlives its class's queue state (a
  quiesce hold shows every queue empty). Known timing path: ``deq_*_ready_i`` through the
  request to the queue manager's pop and the guard band (see "Synthesis").

Strict priority across a pop. A class is *busy* in the cycle it is popped and the 2 cycles
after: its eligibility still shows the popped frame. Then ``q_nonempty_i`` of the class
reads empty for up to 3 cycles while the queue manager refills its head (its contract),
and its eligibility reads false for that time, one cycle more with the guard band on (a
new head is eligible from its second sample). For all these cycles (the pop cycle and 5
after it, 6 with the guard band on) the class is a *placeholder* candidate while the
conditions that do not depend on its head hold (gate open, credit, not paused, not held):
it stays on top of the priority encoder, so a short frame that lets the engine take its
next request early cannot let a lower class between two frames of a higher one. A refilled
head is eligible again and is picked at once: back-to-back frames of one class are
requested 6 cycles apart (7 with the guard band on), as before, and a class below waits
for the placeholder only after the higher class's last frame.

Latency (core cycles)
=====================

===============================================  ==============================
path                                             cycles
===============================================  ==============================
``q_nonempty_i`` rises -> pick register          3 (4 with the guard band on)
status sample -> pop (decision age at the pop)   3
accepted pop -> next request of the same class   6 (7 with the guard band on), or
                                                 the engine's next ready cycle
last pop -> next request of a lower class        7 (8 with the guard band on), or the
                                                 engine's next ready cycle (same engine)
PTP time reaches an entry start -> gates         3 (the same with gating on)
schedule action -> ``sts_sched_idle_o`` low      1
schedule settled -> ``sts_sched_idle_o`` high    6 (wake time valid after 3)
``cfg_tx_en_i`` -> first / last new request      3
ConfigChange -> ConfigPending                    1
ConfigChange -> ConfigChangeTime known           2 (future base) .. about 100
``ptp_step_i`` -> ``evt_tas_restep_o``           100 to 102
re-anchor -> gates of the new time               2 to 4 per entry already past
pick -> ``deq_*_valid_o``                        0 (combinational, with ready)
===============================================  ==============================

With every gate open and no schedule running, the pick pipeline is the one of the previous
release: ``top_gw25_throughput`` and ``top_sp10_throughput`` measure the line rate.

Idle and wake time (power control)
==================================

``sts_idle_o`` (registered): no class queued (``q_nonempty_i`` and its two samples), no
pick or pop in the pipeline, every shaper credit zero, no switch or overrun event, and no
schedule enabled, operational or pending. The selector is then gated like any unit
(architecture, "Power and control").

With a schedule running, ``sts_sched_idle_o`` (``vg_txsel_wake``, registered) holds the
same conditions but the schedule's, while the schedule is settled between two actions
(``quiet_o`` of ``vg_txsel_sched``: operational, ``TAS_CTRL.ENABLE``, no change pending,
no hold after a time step, no time step being taken, the next entry fetched or the
current one the last, no action blocked or in flight), the guard band's line model is
empty with no frame on the line (``quiet_o`` of ``vg_txsel_guard``: no backlog, no frame
end pending, no sof without its eof, so that no line beat reaches a stopped selector),
and no MAC control frame waits (``fc_pending_i``), all for 6 consecutive cycles: an action
lowers it the next cycle, and the wake time follows the schedule's state 3 cycles late.

``sts_wake_sec_o``/``sts_wake_ns_o``: the PTP time of the next action, the cycle base
(``base_sec_o``/``base_ns_o`` of ``vg_txsel_sched``) plus ``cur_end_o`` (the end of the
current gate states: the next entry's start, or the cycle end for the last entry or one
past the cycle end), less the preparation time of 8 core cycles (21 ns with
``cfg_line_25g_i``, else 52 ns). Three stages, one add each: base ns plus the offset
(below two seconds); less the preparation time; normalized into the previous, the same
or the next second (the neighbours of the seconds computed beside). A schedule action
always lies after the PTP time of the cycle that reports it, and the wake time moves only
forward while the selector stays idle.

While gated, every register holds: the compares of the time against the entry end
(``off_q``, ``ge_*_q``) hold older times and read false, so the first edges after the
wake refresh them before the entry start (3 cycles of pipeline: the wake must come in
time for the edge of the cycle whose time reaches the start, see the power unit's page,
"Gating with a running schedule"). A PTP time step reaches the selector through the power
unit's schedule wake, which holds it for a gated selector until its clock runs.

Checkers
========

``dv/assert/txsel/vg_txsel_top_chk.sv`` (bound by ``txsel_bind.sv``) states the contract:
a request is raised only in a cycle in which the engine is ready (and so taken); classes
below ``NUM_CLASSES``; one-hot picks, never one class on both engines; no re-pop before
the status shows a pop; a request needs ``cfg_tx_en_i`` and ``q_nonempty_i`` three cycles
earlier; strict priority at every request (the highest candidate of the cycle before, a
class whose head is being refilled counting as one) and no request for such a placeholder;
no missed opportunity while the highest candidate is eligible with an open gate; no pop
of a class whose gate is closed; no pop of a class paused, or of a preemptable class while
Set-And-Hold-MAC was in force with preemption active, 3 cycles earlier; the hold request
changes only when an entry starts or its advance before it; with the guard band on, one
pop per cycle and none within 2 cycles of another. That every popped
frame ends before its gate closes is checked against a schedule model: in the unit bench
at every pop, on the modelled line; at the top level by the frame-window checker on the
line monitor's start and end times.

Verification
============

Unit bench ``dv/tests/txsel`` (``make test-txsel_<name>``), gateway parameters at 25G
(``_10g`` runs: 156.25 MHz core clock and ``cfg_line_25g_i`` low),
expected values from a transaction-level schedule model written from IEEE 802.1Q
(``txsel_sched_model``) and a queue manager, engine and line model of the queue manager's
contract (``txsel_qm``: a pop is a request taken, valid and ready; the line starts a frame
20 cycles after its pop at the earliest and
sends 8 octets per cycle; an engine is ready again once the line has at most 36 cycles of
octets left). Every test checks, in every cycle, that the gate states and
hold request equal the model's within 4 cycles, and, at every pop, that the class's gate
is open in the model for the frame's whole time on the modelled line and that no
preemptable class is popped while the model holds.

=====================  ==========================================================================
test                   what
=====================  ==========================================================================
txsel_gates            random lists of 2..8 entries (cycle shorter or longer than the list),
                       base time in the future, random traffic with preemptable classes and
                       engine backpressure; admin and operational lists read back
txsel_switch           three changes: base in the future; base in the past (next whole cycle,
                       ConfigChangeError) with the cycle in progress cut; a change 500 ns after a
                       cycle start with a 2000 ns extension (cycle extended); ConfigPending,
                       ConfigChangeTime, switch events
txsel_guard            frames that just fit a 1000 ns window (2740 bytes) and that can never fit
                       it (2910 bytes), the latter held until a 2000 ns window; the same for a
                       4000 ns window of another class; no overrun
txsel_cbs              two shapers (25 % and 10 % of 25G) with an unshaped class below; rates
                       measured on the modelled line over 200 frames each
txsel_hold             Set-And-Hold-MAC / Set-And-Release-MAC with preemptable classes
txsel_reset            reset under traffic with a schedule running and a change pending; cleared
                       state and admin list, then a new list against the model
txsel_step             PTP time stepped forward by 1000 s and back by 50 us under a schedule: it
                       re-anchors at once (no change pending, one re-anchor event per step) and
                       is the model's schedule again 1 us after the step
txsel_overrun          the modelled line stalls 1200 ns late in a window: TAS_OVERRUNS and the
                       events equal the gate closes on a frame in the line model
txsel_rate             line utilisation of back-to-back frames (64, 1518, 9000 bytes) without a
                       schedule and with an all-open one: at least 99 %
txsel_guard_span       windows of 4 entries (class 3, other classes opening and closing beside
                       it) and across the cycle end (class 2, last entry and entry 0): frames
                       that fit only in the whole window are sent, frames that need more never
txsel_cbs_gate         shaper at 25 % on a class whose gate is open half of each cycle: its rate
                       over 20 whole cycles is within 1 % of operIdleSlope
txsel_gates_10g        txsel_gates at 10G
txsel_cbs_10g          txsel_cbs at 10G (25 % and 10 % of 10G)
txsel_guard_10g        txsel_guard at 10G, every interval 2.5 times longer (same octets)
txsel_sp_gates         txsel_gates in the sensor-port parameters (2 classes, 8 entries, 1
                       shaper) at 10G
txsel_sp_cbs           one shaper on class 1 at 25 % of 10G, class 0 unshaped, sensor-port
txsel_guard_span_10g,  the same at 10G, and txsel_cbs_gate in the sensor-port parameters
txsel_cbs_gate_10g,
txsel_sp_cbs_gate
txsel_prio             strict priority across pops: frames of a higher and a lower class of one
                       engine queued with ``cfg_tx_en_i`` low (three 60-octet frames over one,
                       and 20 frames of 1 to 64 octets on each of two random classes), then
                       released onto an idle line: every frame of the higher class is popped
                       first; both engines, without a schedule and with an all-open one
                       (``_10g``, ``txsel_sp_prio``: at 10G and in the sensor-port parameters)
txsel_window           ``TAS_CHANGE_*`` read 0 after reset from a random initial state; list
                       window writes with random data and every PSTRB pattern on both words of
                       random entries read back as a copy in the bench that changes only the
                       strobed bytes (``txsel_sp_window``: sensor-port)
txsel_guard_drift
                       the guard band's line model under a preemptable stream, with the MAC
                       merge line model cutting frames: after 24 cycles of back-to-back
                       600-octet preemptable frames, the express window after the stream (line
                       idle) still takes its 100-octet frame; with class 0 alone, the line is
                       idle before each close of class 0 for at most one frame with its
                       allowance, the 67 octets of age, two allowances and 64 octets (``_10g``,
                       ``txsel_sp_guard_drift``)
=====================  ==========================================================================

Measured (``make test-txsel_cbs``), with the credit falling at sendSlope on the line:
class 6 at idleslope 6,250,000 kbit/s sends 781,307,584 octets/s on the modelled line
(+0.007 %), class 4 at 2,500,000 kbit/s sends 312,278,343 octets/s (-0.071 %).
``make test-txsel_cbs_10g``: class 6 at 2,500,000 kbit/s sends 312,880,369 octets/s
(+0.122 %), class 4 at 1,000,000 kbit/s 125,070,587 octets/s (+0.056 %). ``make
test-txsel_sp_cbs`` (sensor-port): class 1 at 2,500,000 kbit/s sends 312,546,674 octets/s
(+0.015 %). With the gate open half of each cycle (``make test-txsel_cbs_gate``,
``test-txsel_cbs_gate_10g``, ``test-txsel_sp_cbs_gate``): 783,617,500 octets/s against
operIdleSlope 781,250,000 (+0.303 %), 311,567,500 against 312,500,000 (-0.298 %) and
314,407,500 (+0.610 %). Target of these tests: within 1 %. These tests program hicredit
20000 and locredit -20000 octets; the ``tc cbs`` formulas and the 0.5 % target are the
subject of the shaper tests written from the specification (test plan).

Measured (``make test-txsel_guard_span``, ``test-txsel_guard_span_10g``): the frames of
9000 octets over the 4-entry window and of 4500 octets across the cycle end are sent, the
ones of 9800 and 5000 octets are not (the two-entry look-ahead of the previous release sent
none of the 9000-octet frames).

Measured (``make test-txsel_rate``): back-to-back frames of 64, 1518 and 9000 bytes on one
class keep the modelled line 100.00 % busy, without a schedule and with a one-entry
all-open schedule (guard band on). ``make test-txsel_overrun``:
4 overruns counted, 4 in the line model. Top level, with the request register of the
previous attempt (since removed, see "Pipeline of the pick"): ``make
test-top_gw25_express_start``: worst 31 core cycles (mean 20.59; 27 and 18.10 before)
from the express frame's queueing to the scrambler output, 40 at ``tx_pma_data_o`` (35
before), target 40; ``make test-top_gw25_throughput``: line utilisation 99.94 % to
100.02 % for 64 to 9216 octets, as before. ``make test-top_gw25_cbs``,
``test-top_gw10_tas``, ``test-top_sp10_tas``, ``test-top_gw10_tas_window`` and
``test-top_gw25_tas_window`` pass (the merge's yield and advance outputs tied off at the
top level until they are connected).

Synthesis
=========

``make synth-unit-txsel SYN_CFG=sensor_port`` and ``make synth-unit-txsel SYN_CFG=gateway``
(Yosys onto ASAP7 RVT cells and the platform's RAM macros, OpenSTA at the slow corner, core
clock 2,560 ps, before placement: no wire delay, ideal clocks):

=================  ==================  ==================  =====================================
configuration      cells               worst setup slack   path
=================  ==================  ==================  =====================================
sensor-port        34,094 (28,079      +359.9 ps (+434.3)  ``cfg_line_25g_i`` to the shaper
(8 entries)        before)                                 step sequencer's accumulator (input
                                                           delay 30 %); register to register
                                                           +863.7 ps (next cycle base)
gateway            64,808 (54,140      +354.4 ps           ``line_beat_i`` to the overrun counter
(256 entries)      before)             (+303.6)            (input delay 30 %); register to
                                                           register +875.8 ps (next cycle
                                                           base)
=================  ==================  ==================  =====================================

The table's figures of this release were measured with the request register that has
since been removed (see "Pipeline of the pick"). With the combinational request restored,
``make synth-unit-txsel SYN_CFG=gateway`` (same flow) gives a worst setup slack of
+286.4 ps (``cfg_cbs_class_i`` to a shaper's remainder register, input delay 30 %) and
+795.4 ps register to register (next cycle base); the paths from ``deq_*_ready_i``
(input delay 30 %) into the pick and guard band registers and to ``deq_*_valid_o``
(output delay 30 %) are inside that worst figure, not reported apart. The sensor-port
configuration was not synthesized again. The request path stays a known timing path: it
is combinational from the queue manager's ready register into its pop, which the unit
constraints budget at 30 % of the period on each side; its slack in the whole design is
not measured.

With the strict-priority placeholders, the guard band's line correction and the list's
byte-lane writes, ``make synth-unit-txsel SYN_CFG=gateway`` (same flow) gives 54,353 cells
(55,371 for the tree before them, run the same day), a worst setup slack of +322.6 ps
(``cfg_line_25g_i`` to the shaper step sequencer's accumulator; +287.7 ps before) and
+797.6 ps register to register (+704.1 before). From ``deq_e_ready_i`` (input delay 30 %):
to the pick registers +1,242 ps (13 levels; +1,195, 12 before), to ``deq_e_valid_o`` +708 ps
(+729), to the guard band's backlog +598 ps (27 levels; +940, 18 before: synthesis shares
one adder among the backlog sums of the request combinations, so the request enters ahead
of the carry chain instead of selecting after it), to a shaper's octets to send +376 ps
(+556 before). The sensor-port configuration was not synthesized again.

The figures before are those of the previous release, measured the same way. The
selector grew by about 6,000 cells on the sensor-port and 10,700 on the gateway with the exact shaper (octets to send, the
projection multiply), the re-anchor (the running and pending lists' base times, the anchor
mode), the hold and release advance, the express line model, the overrun records and the
request registers; the area target of the specification (12,000 cells on the
sensor-port, 25,000 on the gateway) is missed and the area work (one shared sequential
engine for the configuration-time arithmetic, 32-bit run-time compares, gate lists in
RAM) is not done (README known issues).

Top level: ``top_gw10_tas`` and ``top_sp10_tas`` program a list, the admin values and
ConfigChange through APB, first with the PTP clock off (time zero: ConfigPending, the
ConfigChangeTime of a base time in the past, open gates and traffic while pending,
ConfigChangeError and ``ENABLE``), then with it running (the switch at the change time,
OPER_EN, the GCL_SWITCH cause, the operational list, traffic through the running schedule
with no overrun); ``top_gw25_cbs`` and ``top_sp10_cbs`` program shaper 0
on class 1 at a quarter of the line rate through APB and time a burst of 1000-octet frames
on the line against the idleslope; ``top_gw10_regs`` and ``top_sp10_regs`` cover every new
register's access from the register map.

``top_gw10_tas_window``, ``top_sp10_tas_window`` and ``top_gw25_tas_window`` run random lists
(``vg_tas_list_seq``) on fixed seeds with the frame-window checker (``dv/sb/vg_window_chk.sv``):
the PTP clock is set just before a second rollover and its reference model
(``vg_ptp_model``) is fixed by capture probes; the line monitor stamps each frame's /S/ and
/T/, the reference clock turns them into PTP time, the PCS transmit path (11 core cycles
from the framer's XGMII output to the PMA word, the architecture's latency budget) is taken
off, and every frame of every class must lie inside an open window of its class in the
reference schedule (``dv/model/vg_tas_model.sv``, written from IEEE 802.1Q). The switch
time is checked against the model and TAS_CHANGE_*. ``top_gw10_tas_hold`` and
``top_gw25_tas_hold`` run Set-And-Hold-MAC and Set-And-Release-MAC entries with preemption
active while preemptable and express traffic flows (see the test plan).

Not run in the sensor-port parameters: the change, guard band, hold, reset, time step,
overrun and rate tests of the unit bench (they use classes above 1); that configuration runs
``txsel_sp_gates``, ``txsel_sp_cbs``, ``txsel_sp_cbs_gate`` and ``top_sp10_*``. Not written:
a top-level test of a full buffer of a class whose gate stays closed while express traffic
keeps flowing.
