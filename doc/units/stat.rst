===============================
Statistics unit ``vg_stat_top``
===============================

Folder ``rtl/stat``, file list ``rtl/stat/stat.f``, constants ``rtl/stat/vg_stat_pkg.vh``
(record flags, queue-record reasons, counter index). The ports are those of "Statistics
unit vg_stat_top" in the architecture specification ("Interfaces of flow control,
statistics and power"); this page fixes the counting rules, the RAM organisation and the
update rate. Standards: IEEE 802.3 Clause 30 "Management" (the MAC and MAC control
attributes, 30.3.1 and 30.3.3), IEEE 802.3 Clause 99 and its management attributes
(30.14, the MAC merge counters), the RMON MIB (RFC 2819, etherStatsTable) and the
scheduled-traffic statistics per traffic class that Linux ``tc taprio`` reports
(transmission overruns and maximum-SDU drops; IEEE 802.1Q, 12.29.1.1, queueMaxSDUTable).
The Linux ethtool statistics groups read these counters unchanged: ``eth-mac`` and
``eth-ctrl`` from the MAC bank, ``rmon`` from n 18..37, ``pause`` from n 6 and 17, ``mm``
from the port bank n 14..19 and 22.

Counters
========

Every counter is 64 bits and wraps. The index of the register window is 64 x bank + n:
bank 0 the express MAC (eMAC), bank 1 the preemptable MAC (pMAC) with the same layout,
bank 2 per class (n = 4c + k), bank 3 the port. Indices not in the tables read 0.

A TX record (framer) is *sent* unless ``FAULT_DROP``; a sent record is *OK* unless
``ERR``. An RX record (RX MAC) is *in range* when none of ``UNDERSIZE``, ``FRAGMENT``,
``TOO_LONG`` is set, and *OK* when it is in range and none of ``FCS_ERR``,
``PHY_ERR``, ``LEN_ERR``, ``REASM_ERR`` is set. The MAC bank of a record is its ``PMAC``
flag. ``len`` is the record length (destination address to FCS).

The length flags of an RX record (set by the RX MAC) answer different questions:
``TOO_LONG``, over the configured maximum (``MAX_FRAME_LEN``, 4 more behind an 802.1Q
tag), is aFrameTooLongErrors of IEEE 802.3 Clause 30 (30.3.1.1.25), and such a frame is
out of range for the exclusive Clause 30 counters; ``OVERSIZE`` and ``JABBER`` are longer
than 1518 octets (framing bits excluded, FCS included) whatever the configured maximum or
a tag, with a good FCS and otherwise well formed, or with a bad FCS or a PHY error: RFC
2819 etherStatsOversizePkts and etherStatsJabbers. So with jumbo frames enabled a good
2000-octet frame counts in FramesReceivedOK and etherStatsOversizePkts, and so does a
tagged 1522-octet frame at the default maximum. ``UNDERSIZE`` is under 64 octets with a
good FCS and otherwise well formed (no /E/), ``FRAGMENT`` under 64 octets with a bad FCS
(RFC 2819, etherStatsUndersizePkts, etherStatsFragments).

MAC bank, n (the increment per record; 1 unless a length is given):

==  ====================================  ===================================================
n   counter                               counts
==  ====================================  ===================================================
0   FramesTransmittedOK                   TX OK
1   OctetsTransmittedOK                   TX OK: len - 18 (data and pad octets, 30.3.1.1.8)
2   MulticastFramesXmittedOK              TX OK and ``MCAST``
3   BroadcastFramesXmittedOK              TX OK and ``BCAST``
4   FramesLostDueToIntMACXmitError        TX sent and ``ERR``
5   MACControlFramesTransmitted           TX OK and ``CTRL``
6   PAUSE/PFC frames transmitted          TX OK and ``PAUSE``
7   FramesReceivedOK                      RX OK
8   OctetsReceivedOK                      RX OK: len - 18 (data and pad octets, 30.3.1.1.14)
9   MulticastFramesReceivedOK             RX OK and ``MCAST``
10  BroadcastFramesReceivedOK             RX OK and ``BCAST``
11  FrameCheckSequenceErrors              RX in range and ``FCS_ERR``
12  InRangeLengthErrors                   RX in range, ``LEN_ERR`` and not ``FCS_ERR``
13  FrameTooLongErrors                    RX ``TOO_LONG``
14  SymbolErrorDuringCarrier              RX ``PHY_ERR``
15  MACControlFramesReceived              RX OK and ``CTRL``
16  UnsupportedOpcodesReceived            RX OK and ``UNSUP_OP``
17  PAUSE/PFC frames received             RX OK and ``PAUSE``
18  etherStatsUndersizePkts               RX ``UNDERSIZE``
19  etherStatsFragments                   RX ``FRAGMENT``
20  etherStatsOversizePkts                RX ``OVERSIZE``
21  etherStatsJabbers                     RX ``JABBER``
22  RX 64 octets                          RX, len = 64
23  RX 65..127                            RX, len in range
24  RX 128..255
25  RX 256..511
26  RX 512..1023
27  RX 1024..1518
28  RX 1519..max                          RX, len >= 1519
29  TX 64 octets                          TX sent, len = 64
30  TX 65..127 .. 35 TX 1519..max         TX sent, by len as 23..28
36  etherStatsOctets                      RX, every record: len
37  etherStatsPkts                        RX, every record
==  ====================================  ===================================================

The histograms count every frame, good or bad, by its length; a frame under 64 octets is
in none of them (RFC 2819 starts the ranges at 64). A frame counts in at most one of
FramesReceivedOK, FrameCheckSequenceErrors, InRangeLengthErrors, FrameTooLongErrors and
the undersize/fragment counters, the exclusive counting by receive status of IEEE 802.3
Clause 30; SymbolErrorDuringCarrier counts beside them, and etherStatsOversizePkts and
etherStatsJabbers by their own 1518-octet rule beside the Clause 30 counters.

Class bank, n = 4c + k (c = 0..7): k 0 TX frames (TX OK and not ``CTRL``, class
``stat_tx_cls``), 1 TX octets (len), 2 RX frames queued (RX queue record with reason 0),
3 RX octets queued (its len: the octets stored for the host, without the FCS when
``MAC_CTRL.FCS_STRIP`` removes it). A MAC control frame (TX record flag ``CTRL``: the
framer's PAUSE and PFC frames) counts in no class, neither as class 7 nor as any other;
it counts in its MAC bank (n 0..6). Further, per class c:

======  ===================================  ================================================
n       counter                              counts
======  ===================================  ================================================
32 + c  TransmissionOverrun (``tc taprio``)  ``stat_ovr_valid_i`` with ``stat_ovr_class_i``
                                             = c: a data frame of class c still on the line
                                             when its gate closed (from the selector, which
                                             never reports one for a MAC control frame)
40 + c  max-SDU drops (``tc taprio``)        TX queue record with reason ``MAX_SDU`` (5) and
                                             class c: a host frame over its class's maximum
                                             SDU (``TXQ_MAX_SDU``), discarded whole
======  ===================================  ================================================

Port bank, n: 0..4 TX discards by reason (queue-manager record reasons 0..4; reason 0
is a frame over the maximum frame length, reason 5 counts in the class bank), 5 TX
link-fault drops (TX ``FAULT_DROP``), 6 RX filtered, 7 RX dropped for room, 8 RX dropped
bad (RX queue reasons 1, 2, 3), 9 RX length-error discards (RX ``LEN_ERR`` while
``cfg_len_chk_drop_i``), 10 PCS errored blocks, 11 bad sync headers, 12 lock losses,
13 hi_ber (by difference of the crossed 32-bit PCS counts), 14
MACMergeFrameAssErrorCount, 15 MACMergeFrameSmdErrorCount, 16 MACMergeFrameAssOkCount,
17 MACMergeFragCountRx, 18 MACMergeFragCountTx, 19 MACMergeHoldCount, 20 idle columns
inserted, 21 idle columns deleted (one-cycle event pulses); from the port event vector
``stat_pevt_i``: 22 MAC merge verification restarts on a link failure (bit 0, the
transmit merge), 23 RX reassemblies closed by the reassembly time-out or a quiesce accept
(bit 1, the RX MAC), 24 schedule re-anchors (bit 2, the selector: one per PTP set, adjust or
increment change that the running schedule takes, whether the re-anchor result is applied
or not);
25 and 26 are reserved for the FEC corrected and uncorrected blocks of the next release
and read 0. The bits of ``stat_pevt_i`` are one-cycle pulses, any number of them in one
cycle; each has its own accumulator lane, so each pulse counts once whatever coincides.

RAM organisation
================

Two update pipelines, each on its own RAM: TX (framer records, queue-manager discards,
the transmit merge events) and RX (RX MAC records, classifier records, RX merge, rate
adapter and PCS events). A RAM row holds four 64-bit counters (256 bits), grouped so that
one frame record touches few rows; one read-modify-write per cycle per RAM updates all
four counters of a row at once.

TX RAM (32 rows, 19 used; rows 0..3 eMAC, 4..7 pMAC with the same layout):

====  ==========================================================
row   lanes 0..3 (MAC bank n, class bank n, port bank n)
====  ==========================================================
0     n 0, 1, 2, 3 (TX OK frame)
1     n 4, 5, 6, 29 (error, control, PAUSE, 64 octets)
2     n 30, 31, 32, 33
3     n 34, 35
8+j   class 2j: k 0, 1; class 2j+1: k 0, 1 (j = 0..3)
12    port 0, 1, 2, 3
13    port 4, 5, 18, 19
14    class 32, 33, 34, 35 (overruns, classes 0..3)
15    class 36, 37, 38, 39 (overruns, classes 4..7)
16    class 40, 41, 42, 43 (max-SDU drops, classes 0..3)
17    class 44, 45, 46, 47 (max-SDU drops, classes 4..7)
18    port 22, 24
====  ==========================================================

RX RAM (32 rows, 20 used; rows 0..5 eMAC, 6..11 pMAC with the same layout):

====  ==========================================================
row   lanes 0..3
====  ==========================================================
0     n 7, 8, 9, 10 (RX OK frame)
1     n 11, 12, 13, 14 (errors)
2     n 15, 16, 17, 21 (control, jabber)
3     n 36, 37, 18, 19 (every frame; undersize, fragment)
4     n 22, 23, 24, 25 (64..511)
5     n 26, 27, 28, 20 (512..max; oversize)
12+j  class 2j: k 2, 3; class 2j+1: k 2, 3 (j = 0..3)
16    port 6, 7, 8, 9
17    port 10, 11, 12, 13
18    port 14, 15, 16, 17
19    port 20, 21, 23
====  ==========================================================

Update rate
===========

At 25G a 64-octet frame with the minimum average gap of 12 octets and the 8 octets of
preamble and SFD takes 84 octets on the line, 10.5 core cycles at 8 octets per cycle; the
architecture bounds every frame record source to one record in 8 cycles. Each pipeline
takes one row update per cycle.

* TX pipeline, per frame record: row 0 (OK), row 1 (error, control, PAUSE or 64
  octets), one histogram row (1, 2 or 3), one class row: at most 4 row updates, 3 for an
  OK 64-octet data frame (rows 0, 1, class). The queue manager's discards and the merge
  events, the selector's overruns and the port events do not queue records: each adds to
  a small per-counter accumulator that one row update drains whatever its count (seven
  accumulator rows: port rows 12, 13, 18, overrun rows 14, 15, max-SDU rows 16, 17), so
  discards at the host bus rate (one 16-octet frame
  per host beat) need no more than one update per accumulator row when a slot is free.
  Worst case 4 of 8 slots, 3 of 10.5 at 64-octet line rate.
* RX pipeline, per RX record: row 3 (every frame, with the undersize and fragment
  counters), row 0 (OK), row 1 (error), row 2 (control or jabber), row 4 or 5 (histogram;
  row 5 also for oversize): at most 4 (row 1 excludes row 0), 3 for an OK data frame of
  64 octets or more, 1 or 2 for a runt; plus one update per classifier record of a queued
  frame (class row), the same frame rate (its drops and the length-error discards go to
  accumulators). Worst case 5 of 8 slots, 4 of 10.5 at 64-octet line rate. The PCS, rate
  adapter and merge events use accumulators as on TX.

Both pipelines run at once and share nothing but the register window, so the rate holds
with both directions at 64-octet line rate. The remaining slots serve, by priority, the
register window (one access at a time), the accumulators and the snapshot copy. The TX
record FIFO has 4 entries (flops), the RX and RX queue record FIFOs 16 in a
register-file macro each plus the head in its read register (``vg_stat_rfifo``; a
record waits one cycle more than in flops): frames of 64 octets or
more come at most one per 8 cycles against at most 6 updates, so they never queue more
than one record; runts and errored frames (a line with errors: the RX MAC may end a frame
every 2 cycles) need 1 or 2 updates each, so even a stream of them at that rate keeps up,
and the 16 entries take the bursts of longer errored frames. A TX record
with ``FAULT_DROP`` and the queue manager's discards go to accumulators at any rate. An
overflow of a FIFO or an accumulator loses counts; it is a design error that the unit's
checkers report, not reached by any record stream the sources can make at the
architecture's rates.

Pipeline
========

::

  record FIFOs --> expansion --------+
  accumulators --> (row mask, lane   |   s1: RAM read,       s2: forward select,   s3: high
  window op    --> increments)  --> issue   valid bit,     -> low 32-bit adds  ->  halves + carry,
  snapshot copy --------------------+       forward compares                       RAM write,
                                                                                   snapshot copy

* Issue (s0 -> s1): one row operation per cycle by priority: window, frame records
  (one row per cycle from the record at the head of its FIFO), accumulators, snapshot
  copy. ``STAT_CMD.CLEAR`` holds the issue until s1..s3 are empty.
* s1: the RAM (``vg_ram_2c`` with both ports on ``clk_core_i``: one read, one write per
  cycle) is read; a per-row valid bit (flops) says whether the row was written since the
  last clear: a row not valid reads as zero, so clear-all is one cycle and the RAM needs
  no initialisation.
  The forwarding compares for s2 are made here: whether the operation now in s2 (which
  is in s3 when this one reaches s2) or the one now in s3 (then in s4) has the same row.
* s2: same-address forwarding by the registered selects: the row is taken from the s3
  write-back (the update one cycle ahead) or the s4 register (the write of the cycle
  before, which the RAM read of the same edge may miss), newest first, else from the RAM.
  The low 32 bits of each lane add its 32-bit increment; the carry and the old high 32
  bits go to s3. A clear-on-read lane becomes zero (its low half, carry and high half).
* s3: each lane's high half adds its carry (a 32-bit increment), and the row is written
  back; the value s2 forwards from s3 is that sum. The window result (the old value of the
  lane) is returned.

So no stage holds a row compare, the 3:1 256-bit forward select and a 64-bit add at once:
s1 has the 5-bit compares, s2 the select and a 32-bit add per lane, s3 a 32-bit increment
per lane before the RAM's write port and the s4 register (the select path of s2 from s3
passes the increment too: an increment and a 3:1 select). Timing of the unit alone:
``make synth-unit-stat`` (gateway parameters; figures under "Synthesis").

Snapshot: ``STAT_CMD.SNAPSHOT`` holds new frame records at the sequencers (the FIFOs take
them) until no window operation is in flight and, in both pipelines, no frame record is
partly written (its sequencer between records and none of its updates in s1..s3): at
most the rest of one record and the 3 pipeline stages, 24 cycles with a window read in
flight. In that cycle both pipelines set a pending bit per row. The first write-back of a
pending row after it (an update, a window read, or the copy operation that the issue sends
for every row still pending) also writes the row's old value to the snapshot RAM
(``vg_ram_1p``) and clears the bit, so the snapshot holds every counter as of that instant
and every frame record wholly or not at all. ``STAT_STATUS.SNAP_BUSY`` is high from the
command while a bit is pending; its fall raises ``IRQ_CAUSE.STAT_SNAP``. A window read
from the snapshot waits while busy (it returns the new snapshot); a command while busy is
ignored.

Sources
=======

========================  =============================  ==========================================
source                    module                         record or event
========================  =============================  ==========================================
TX framer                 ``vg_txfr_stat``               ``stat_tx_*`` at the end of the last
                                                         fragment (slot event ``evt_end_*``), or a
                                                         ``FAULT_DROP`` record; DA and Length/Type
                                                         from the first two beats, per MAC
RX MAC                    ``vg_rxmac_stat``              ``stat_rx_*`` at the eof of the output
                                                         stream (both contexts); MAC control flags
                                                         0 until the MAC control decode sets them
RX classifier             ``vg_rxcb_stat``               ``stat_rxq_*``: commits first, drops from
                                                         pending bits
TX queue manager          ``vg_txq_wr``, ``vg_txq_top``  ``stat_txq_*``: writer discards first,
                                                         cut-through errors from pending bits;
                                                         reason ``MAX_SDU`` where the class's
                                                         ``TXQ_MAX_SDU`` set the limit
transmission selector     ``vg_txsel_top``               ``stat_ovr_valid_o``, ``stat_ovr_class_o``
                                                         (overruns), ``evt_tas_restep_o``
                                                         (``stat_pevt_i`` bit 2)
MAC merge                 ``vg_rxmac_merge``,            ``evt_mm_*`` (registered counts);
                          ``vg_txmm_top``                ``evt_mm_verify_restart_o``
                                                         (``stat_pevt_i`` bit 0)
RX MAC                    ``vg_rxmac_top``               ``evt_reasm_tmo_o`` (``stat_pevt_i`` bit 1)
rate adapter              ``vg_rxra_rd``                 ``evt_idle_ins_o``, ``evt_idle_del_o``
PCS receive               ``vg_pwr_regs``                ``sts_pcs_*_o``: the crossed 32-bit counts
========================  =============================  ==========================================

The per-unit 32-bit counters (TX_FRAMES, RX_OK, ...) have left the register map; the
top-level tests read the same counts through the window (``vg_env::rd_cnt``).

Modules
=======

===================  ====================================================================
module               function
===================  ====================================================================
``vg_stat_top``      the unit: sources to pipelines, window, idle
``vg_stat_txexp``    TX record FIFO (4), decode into up to five row updates; FAULT_DROP
                     records past the FIFO to the accumulator
``vg_stat_rxexp``    RX record FIFO (16 + 1), decode into up to six row updates; RX queue
                     FIFO (16 + 1) of queued frames, drops as pulses
``vg_stat_rfifo``    record FIFO on ``vg_ram_2c`` (on ASAP7 a ``fakeregfile_32x46``), the
                     head in the RAM's read register
``vg_stat_seq``      one row update per cycle of the record at the FIFO head, back to back
``vg_stat_hist``     size-histogram bin of a length
``vg_stat_acc``      event accumulators, one update per row whatever the event rate (TX:
                     7 rows, RX: 3)
``vg_stat_pcsd``     PCS counts added by difference
``vg_stat_rmw``      issue, read-modify-write pipeline, forwarding, row valid bits, snapshot
                     pending bits and sweep, clear; ``vg_ram_2c`` (both ports on the core
                     clock) and ``vg_ram_1p`` for the snapshot, 32 rows of 256 bits each
``vg_stat_win``      index to RAM, row and lane; window operation; snapshot start in both
                     pipelines at once; clear
===================  ====================================================================

Latency: a TX record reaches the RAM 5 to 6 cycles after it when its pipeline is free
(FIFO, decode register, s1..s3), an RX or RX queue record one cycle later (the FIFO's RAM
and read register); a window read answers 5 cycles after ``stat_req_i``
(``make test-stat_rate`` reports the longest answer seen under traffic: 5 cycles); the
snapshot copy takes 55 to 103 cycles under full-rate traffic in ``make test-stat_rate``.

Synthesis
=========

``make synth-unit-stat`` (``SYN_CFG=gateway``; Yosys onto ASAP7 RVT cells and the
platform's macros, OpenSTA at the slow corner, core clock 2560 ps, 30 % of the period at
the ports; before placement), three states of the unit:

======================================  ======  =================================================
state                                   cells   worst register-to-register setup slack
======================================  ======  =================================================
before: s2 with compare, select, add    22,492  1419.1 ps, 19 levels, TX pipeline ``row3_q`` ->
                                                compare -> select -> 64-bit add -> ``data3_q``
add split (compares in s1, low half     21,123  1336.7 ps, 18 levels, TX RAM read data ->
in s2, carry into the high half in s3)          select -> 32-bit add -> ``lo3_q``
and RX record FIFOs on macros           16,899  1445.9 ps for the unit (the PCS difference);
                                                1471.8 ps for the pipelines, the same path
======================================  ======  =================================================

The split takes the compare off the forwarding path and halves the adders (1,369 cells
fewer) but does not raise the pre-placement slack: the s2 path had 1.4 ns to spare at
2.56 ns already, and its worst path now starts at the RAM's read data, whose slack moved
by about 130 ps between runs with no change in that path (the timing-driven mapping
varies). The record FIFOs on two ``fakeregfile_32x46`` macros save 4,224 cells (736 flops
with their enables and read multiplexers). The unit has no parameters, so both
configurations synthesize the same netlist (the 10G core clock is slower). One pipeline
for both directions
was not built: at 10G the core clock falls with the rate (156.25 MHz, 8 octets per cycle),
so the records come at the same rate per cycle as at 25G and the two directions need up
to 9 row updates in 8 cycles, more than one pipeline gives.

Verification
============

Unit tests (``dv/tests/stat``, the checkers of ``dv/assert/stat`` bound): ``stat_rate``
drives for 40,000 core cycles a TX, an RX and an RX queue record every 8 to 11 cycles
(the architecture's bound is 8), a TX queue discard in every other cycle, merge, rate
adapter and PCS events, with window reads of random counters (live and clear-on-read on
random banks in the second half, each within the model's bounds) and snapshots under
traffic (all 256 counters within the model's bounds around the command; in the first half
the counters of one record agree: etherStatsPkts equals the histogram bins plus undersize
and fragments per MAC, FramesTransmittedOK the class TX frames); after the traffic every
counter, live and from a final snapshot, equals the model. Without the record-boundary
start the agreement check fails (tried by hand on a copy of the unit, not kept).
``stat_clear``: the first snapshot reads zero, clear-all with the snapshot kept,
clear-on-read of every counter, length-error discards, reset under traffic. The model
(``stat_model``) is written from the tables above. The checker ``vg_stat_rmw_chk`` holds a
shadow copy of every row and checks each read-modify-write against the latest write of
its row (the forwarding contract); a fault that removes the second forwarding stage makes
``stat_rate`` fail on it.

Run after the counter-map additions, the PCS restart, the add split and the macro FIFOs:
the three unit tests (whose expectations follow the new rules: TOO_LONG for the in-range
rule and FrameTooLongErrors, no MAC control frame in a class), and the top-level tests
``top_gw25_stat_rate``, ``top_gw25_stat_snapshot``, ``top_gw10_stat_snapshot``,
``top_sp10_stat_rate``, ``top_gw10_loopback``, ``top_sp10_loopback``, ``top_gw10_random``,
``top_sp10_random``, ``top_gw10_scapy``, ``top_gw10_drv``, the flow-control tests
``top_gw25_fc_tx_xoff``, ``top_gw10_fc_tx_xoff``, ``top_gw25_fc_rx_pfc``, the receive
error tests ``top_gw25_rx_errors``, ``top_gw10_rx_errors``, ``top_gw10_rx_os``,
``top_gw10_len_check``, ``top_gw10_mm_rx_errors``, the PCS tests ``top_gw10_ber``,
``top_gw10_lock``, ``top_gw10_pcs_loopback`` and the four PMA reset tests (their
PCS_LOCK_LOSS expectation corrected: it read 0 only through the wrapped difference): all
pass. The unit test ``stat_port_evt`` drives the port event vector, the overruns and the
maximum-SDU discards (single, coincident and under full-rate traffic) and checks every
counter against ``stat_model``; it passes, and fails with the TAS_RESTEP and
MM_VERIFY_RESTART lanes swapped or the reassembly-close lane tied to 0. The 1518-octet
RFC 2819 rule has no unit test (a development smoke run of the unit, not kept, counted a
jumbo frame as OK and oversize).

Known weaknesses:

* The RX record FIFO's depth (16) is argued, not measured: no test drives the unit with
  the RX MAC's worst-case stream of errored frames from both contexts (the top-level
  error tests run with the FIFO checker bound and pass).
* The PCS counts are added by difference from the register file's crossed 32-bit counts
  (which wrap, and the difference with them). Their core-side copy restarts at zero with
  the receive path's core-side reset (an RX or TX PMA reset or the loopback hold, without
  a core reset), and so do the values last added (``rst_pcs_cnt_ni``, asynchronous, so
  also while the unit is gated): no wrapped difference is added. Counts of the last few
  cycles before such a reset that had not crossed yet are lost with the reset. No test
  of the suite drives that reset alone; a development smoke run (not kept in the suite)
  reset the counts from 100 to 0 and then 5 with it and read 105.
* The unit runs on the gated core clock (index 6 of the power unit): events of the
  never-gated units (rate adapter, PCS) that come while it is gated are lost unless the
  gate opens first; ``sts_idle_o`` is high only with nothing pending.
* Events accumulate in 8-bit counters between two updates of their row: a pipeline that
  grants them no slot for 85 cycles (the worst case at full rate is a few) would overflow.
* The framer's record length of an errored frame (underrun, /E/) is the octets up to the
  abort word.
* The class rule for MAC control frames holds for TX records only: a MAC control frame
  that the classifier queues for the host (``FC_CTRL.CTRL_DELIVER`` set) counts in its
  class's RX frames and octets queued, since the classifier's queue record carries no
  ``CTRL`` flag (a flag on ``stat_rxq_*`` would close it).
* Port events and overruns reach the unit only while it is clocked: a gated unit that
  sends one must have its ``sts_idle_o`` low in the cycle before (the statistics unit
  depends on every unit). No assertion checks that contract for the producers of
  ``stat_pevt_i`` and ``stat_ovr_*``; the top-level reassembly test with gating and a
  quiesce (``top_*_mm_reasm_qsc``) counts every close.
* The RX MAC's own 32-bit frame counters (``cnt_rx_*_o``, ``vg_rxmac_cnt``) are still in
  the unit for its unit tests (they also count bad starts and frames without octets,
  which have no frame record); they are no longer in the register map.

Not verified: the records of the sources at the top level against the reference model
(the top-level statistics tests belong to the test plan, not written yet); MAC control,
PAUSE and length-error flags (0 until the MAC control decode sets them).
