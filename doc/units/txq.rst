===============================
TX queue manager ``vg_txq_top``
===============================

Folder ``rtl/txq``, file list ``rtl/txq/txq.f`` (with ``rtl/buf/buf.f`` for the buffer).
The ports and parameters are those of "TX queue manager" and of "Interfaces of the TSN
features" (TX queue manager) in the architecture specification; this page adds none. One
queue per traffic class (``NUM_CLASSES``: 8 in the gateway, 2 in the sensor-port
configuration) in one shared packet buffer (``vg_buf_top``: 64 KB in 256-byte cells, or
4 KB in 64-byte cells). Frames are stored whole (store and forward) unless their class is
a cut-through class: in ``cfg_ct_en_i`` and not in ``cfg_preempt_map_i``.

Structure
=========

::

  s_axis_* (host) -> vg_fifo_async -> vg_txq_wr -> vg_buf_top -+-> engine 0 -> vg_txq_eng -> tx_e_*
                     16 words         checks,     shared SRAM  |
                     host -> core     admission,  8 queues     +-> engine 1 -> vg_txq_eng -> tx_p_*
                                      packing,      ^   |
                                      open          |   +--> q_nonempty_o, q_head_len_o
                        vg_txq_lim --> limits       |   +--> q_room -> vg_sync_bit
                                                    |              -> s_axis_tx_class_ready_o
                               deq_e_*, deq_p_* ----+ (gated by each engine's pop block)

=====================  ================================================================
module                 function
=====================  ================================================================
``vg_fifo_async``      host-to-core crossing of whole host beats ``{tuser, tdest,
                       tlast, tkeep, tdata}``, 16 deep
``vg_txq_lim``         per-class length limit (maximum SDU, or maximum frame - 4, capped
                       at the buffer and 16383 bytes) and the admission room in cells
``vg_txq_wr``          frame checks, admission, packing of host beats into 256-bit words,
                       descriptor, open (cut-through), commit or abort, discard counters
``vg_buf_top``         shared packet buffer (its own page), engine 0 = express,
                       engine 1 = preemptable
``vg_txq_eng``         one per stream: 256-bit words to 64-bit beats, sideband from the
                       descriptor, output register, underrun rule, pop block
``vg_sync_bit``        class room (a core-domain register) to the host domain
=====================  ================================================================

Descriptor
==========

27 bits per frame (``rtl/txq/vg_txq_pkg.vh``), stored with the frame at its first cell:

==========  ==================================================
bits        field
==========  ==================================================
[13:0]      frame length in bytes, without FCS
[14]        two-step timestamp request (TUSER[0])
[22:15]     timestamp request ID (TUSER[8:1])
[25:23]     traffic class (TDEST)
[26]        CT: the frame opened to its queue before its end
==========  ==================================================

An open frame's descriptor is provisional: its length is the class limit (the maximum SDU
of the class); the final descriptor, with the real length, comes with the frame's last
word. CT is set in both, so the read engine knows from a frame's first word that it may
run dry.

Write side
==========

``vg_txq_wr`` takes one host beat per cycle from the FIFO (``HOST_DATA_W`` 128: two beats
per word; 64: four) and puts them lane 0 first into a word register; the last word of a
frame has its unused beat slots cleared. A full word moves to an output register that
feeds the buffer write port (one write context: ``wr_sof``, ``wr_eof``, ``wr_commit``,
``wr_open``, queue and descriptor with every word); the host beat after it is accepted
while the buffer takes the word (``in_ready`` = output register empty or being emptied),
so packing runs at the host rate, and the buffer's odd write slots (one 32-byte word per
2 cycles: 6.25 bytes per ns at 390.625 MHz, 2.5 at 156.25 MHz) keep up with the host bus
(4 bytes per ns at 128 bits and 250 MHz; 2 at 64 bits).

Store and forward: a frame is appended to its class queue only with its last word
(commit), so ``q_nonempty_o`` never shows a partial store-and-forward frame.

Cut-through: the class of a frame is taken at its first beat. A frame of a cut-through
class opens to its queue with its word number ``cfg_ct_start_i`` (1..15; 0 acts as 1):
that word carries ``wr_open`` and the provisional descriptor, and from the next cycle on
the queue shows the frame and the selector may pop it. A frame that ends sooner is
committed whole with its last word (it never opens). The words after the opening word
are written as they come; the last word carries the commit and the final descriptor. The
configuration is quasi-static: a class's ``cfg_ct_en_i`` and ``cfg_preempt_map_i`` bits
should change only while the class has no frame in flight.

Admission
---------

``vg_txq_lim`` gives the room the buffer tests: ``room_cells`` = ceil(maximum frame /
``CELL_BYTES``) by shift (``CELL_BYTES`` is a power of two), plus one, at most the cell
count of the buffer. The extra cell covers the buffer's room status lagging an
allocation by up to 2 cycles (a release, which only adds room, by up to 3): in that time
the previous frame's last word can take at most one cell. The buffer holds the per-class quota and reserve (``vg_txq_lim`` caps each
reserve at the cell count, which means the same) and reports ``q_room`` per class. In
``vg_mac_top`` both ``TXQ_QUOTA`` and ``TXQ_RESERVE`` are connected. At a frame's first
beat, if its class has no room:

* with ``cfg_admit_drop_i`` set for the class, the frame is discarded whole: no word of
  it reaches the buffer (so nothing waits for a cell), its beats are consumed up to
  TLAST, and its discard record (``stat_txq_*``, reason 3) and ``evt_drop_o`` mark it;
* else a cut-through frame waits at its first beat until its class has room, holding the
  host port, so that an opened frame never stalls for lack of cells; a store-and-forward
  frame goes on and waits wherever the buffer refuses a word (the cell back-pressure of
  the buffer, which also enforces the quota and the reserves), as before admission
  existed. Holding every store-and-forward frame for a whole maximum frame of room would
  serialize frames whenever the maximum frame is close to the buffer size (a 9216-byte
  maximum in the 4 KB sensor-port buffer allows one frame at a time).

``sts_class_room_o`` is ``q_room`` registered; ``s_axis_tx_class_ready_o`` is the same bit
through ``vg_sync_bit`` (two host flops). A host that sends only into classes whose bit is
set is never held or discarded by admission at a first beat (as long as it does not send
more than one maximum frame into a class before the bit can fall, about 4 host cycles
after the buffer's room changes). ``sts_q_cells_o`` are the buffer's per-queue cell
counts.

Bad host input
--------------

Checked on every beat, in this order of precedence for the discard record's reason (the
statistics unit counts the records, port bank n 0..3):

* TDEST at or above ``NUM_CLASSES`` (first beat): reason 2 (TDEST);
* no room for a class with ``cfg_admit_drop_i`` (first beat): reason 3 (room);
* TKEEP not all ones before TLAST, or on TLAST not contiguous from lane 0 or zero:
  reason 1 (TKEEP);
* running length above the class limit (``cfg_max_sdu_i`` of the class, or
  ``cfg_max_frame_len_i - 4`` where that is 0; the FCS is not on the host bus; the limit
  is also capped at the buffer size and 16383): reason 0 (length).

At the first failing beat the words already handed to the buffer are aborted with one
abort word (their cells go back to the free list in one splice; an abort word never
waits for a free cell), the rest of the frame up to TLAST is consumed and dropped, and at
TLAST one discard record and ``evt_drop_o`` (one cycle) mark the frame. If the frame had already
opened, the abort ends it on the line: the buffer gives the read engine one word with
``rd_err``, and the engine ends the frame with an ``eof`` beat with ``err``; that frame is
also recorded as a cut-through error (see below). Other frames are not touched: each frame
owns its cells until commit or abort. The limits are registered (one cycle) and
quasi-static.

A discarded frame that requested a timestamp (TUSER[0]) raises ``evt_ts_disc_o`` with its
ID (TUSER[8:1]) and TDEST on ``ts_disc_tsid_o`` and ``ts_disc_cls_o``: the time-stamp
unit's error completion with code 1 (``VG_TS_ERR_DISCARD``), exactly once per frame:

* a frame that never opened: in the cycle of its ``evt_drop_o``;
* a frame that opened and that no engine had popped when the buffer took its abort word:
  the buffer takes it off its queue and pulses ``evt_q_abort_o`` in the next cycle (into
  the writer's ``evt_q_abort_i``), and ``evt_ts_disc_o`` follows one cycle later, with
  the ID and class the writer kept when it issued the abort word;
* a frame that an engine had popped gives none here: it ends on the line in error (an
  ``eof`` beat with ``err``) and completes at the framer with code 2.

Pops are accepted in even cycles and abort words are taken in odd ones, and the engine
that popped the frame holds it from the cycle after the pop, so the buffer's choice
between the two (``q_abort = wabort & ~ct_popped`` in ``vg_buf_top``) is never ambiguous:
a pop in the even cycle before the abort word has the frame, a later pop finds the queue
without it. The writer takes a frame's first beat only while ``ts_disc_ready_i`` (the
error-completion queue is empty) is high, and not while the abort word of an open frame
waits in its output register or in the cycle after the buffer took it (the buffer's
answer); so each frame's event comes before the next frame can start, no two events meet
in one cycle, and the error-completion queue still sees at most two events before its
empty flag falls. Later beats never wait for it, so an open cut-through frame is not
stalled by it.

Read side
=========

``deq_e_*`` and ``deq_p_*`` are the pop request ports of buffer engines 0 and 1. A request
is accepted in an even cycle while the buffer engine has requested every word of its
previous frame (both idle: alternate even cycles), no busy buffer engine fetches its
cell's link in that cycle (the pop waits for it, at most one even cycle: shared packet
buffer page, "No wait inside a stored frame"), and while the output engine's pop block is
low. ``vg_txq_eng`` splits each word into four 64-bit beats, lane 0 first; in
the frame's last word the last beat is slot ``(len-1)[4:3]`` with ``bytes = (len-1)[2:0] +
1``, ``len`` from the descriptor of that word (the final one). Class, timestamp request
and ID and length come from the frame's first word and are held for the frame, so a
cut-through frame shows its provisional length on every beat. The output is one register
loaded whenever it is empty or its beat leaves: one beat per cycle while
``tx_*_ready_i`` is high.

Underrun rule (cut-through frames, CT in the descriptor): once the frame's first beat has
left, a cycle in which the output register would be left without a beat of the frame
(no buffer word while the frame is not finished) loads an ``eof`` beat with ``err`` instead
(1 byte, data zero: not to be used). While the frame is still open at its writer and is
the last one popped to the engine, the engine raises ``rd_drop`` to the buffer in that
cycle, which stops reading the frame and frees its cells, including those the writer
still fills; once the writer has closed it (the next frame may then be popped behind it),
the engine instead takes the frame's remaining words and discards them up to its last
word. ``vg_txq_top`` keeps per engine whether its last popped frame is still open: set at
the pop from the buffer's ``q_head_open_o``, cleared by the writer's last word (close or
abort; one write context) or a drop. The output therefore never has a gap inside a frame, and the framer ends the frame
with /E/ and no FCS. A buffer word with ``rd_err`` (the writer aborted the open frame)
becomes the same ``eof`` beat with ``err``. Each such end pulses the engine's error event;
each gives one discard record of reason 4, both engines' (a class can move to the
preemptable engine while one of its frames is open; an error that meets a writer discard
waits in a pending bit), and ``evt_ct_err_o`` pulses for one cycle.

A frame popped closed (stored, or a cut-through frame closed before its pop) never runs
dry: the buffer delivers each of its words by the time the engine has sent the four beats
of the word before, in both configurations and whatever the other engine and the pops do
(shared packet buffer page, "No wait inside a stored frame"), so it leaves whole and the
underrun rule never meets it.

Pop block: each engine holds its pop request low (``deq_*_ready_o``, from registers) from
a pop until the popped frame's first word has arrived, and while an open cut-through
frame's last word has not arrived and its writer has not closed it. So a drop always
names the one frame the buffer engine holds; after the close the buffer takes the next
pop while the closed frame is still being read, and back-to-back cut-through frames leave
no extra gap on the line. Store-and-forward
frames of two or more words lose nothing to it (the buffer engine is still requesting
their words when the first one arrives); after a one-word frame the next pop waits up to
2 cycles longer, well inside the 10.5 cycles a padded minimum frame takes on the line.

A dequeue request for a class whose queue is empty in that cycle is taken and pops
nothing. It happens only with cut-through: the buffer takes an open frame that the writer
aborts off its queue if no engine has popped it yet (and reports it, see "Bad host
input"), and the selector decides on queue status three cycles old.

The host must keep a cut-through frame's beats coming at least at the line rate once the
frame has opened: at 25G the host bus carries 4 bytes per ns against the line's 3.125, so
a host without TVALID gaps never runs dry; ``cfg_ct_start_i`` words of head start absorb
short gaps (one 32-byte word is 10.24 ns of line time at 25G).

Quiesce (power and control unit page, "Quiesce sequencer"): ``qsc_stop_i`` closes the host
port after the TLAST beat of the frame in progress. ``qsc_hold_i``, registered, blocks
pops, shows every queue empty to the selector and keeps each engine from loading the
first beat of a frame (``hold_i`` of ``vg_txq_eng``), so that a frame popped in the cycles
before the hold waits at its buffer output and no frame starts on the line; a frame whose
first beat has left finishes. The registered hold is lifted while the writer reports a
host frame waiting for room (``sts_room_wait_o``: a cut-through first beat held for room,
or a word the buffer refused in two cycles in a row): with the buffer full only frames sent on
the line free cells for it, and the host port closes only after its TLAST. An engine
holding a popped frame counts as idle.

Latency (core cycles)
=====================

The cycles the code takes (gateway, 25G clocks: 390.625 MHz core, 250 MHz host), for a
frame on an idle line:

==============================================  ======================================
path                                            cycles
==============================================  ======================================
first host beat -> FIFO output                  3 (3..4)
each further host beat at the FIFO output       1.5625 on average (the host clock)
word's last beat -> buffer write (open, or      1..2 (output register, odd write slot)
commit)
write -> ``q_nonempty_o``, ``q_head_len_o``     1
accepted dequeue -> first word from the buffer  3 (5 when the other engine is reading
                                                and holds the read turn)
buffer word -> first ``tx_*_valid_o``            1 (output register)
waiting for the pop slot                        0..1 while the other engine is busy,
                                                2 more while it fetches a cell's link,
                                                up to 3 when both are idle
==============================================  ======================================

A cut-through frame takes the same path from the write of its opening word on, so with
``cfg_ct_start_i`` = 1 the queue manager's share from the first host beat to the first
``tx_e`` beat is that of a one-word frame. The whole path to the PCS is in the
architecture's latency budget.

Checkers
========

``dv/assert/txq``, bound by ``dv/assert/txq/txq_bind.sv``:

* ``vg_txq_top_chk``: hold rule on the host stream and the dequeue requests, dequeue only
  of non-empty classes; ``s_axis_tx_class_ready_o`` equals the class room once the room
  has been stable for four host cycles; every engine error gives one record of reason 4.
* ``vg_txq_wr_chk``: hold rule on both sides; write-port frames (sof first, abort only
  inside a frame); open at most once per frame, never on the last word, only for a
  cut-through class, with the provisional descriptor; the final descriptor's CT bit
  matches the opening; legal commits (class, 1 byte to the class limit); admission (a
  cut-through first beat without room is taken only by a discarding class; no first beat
  is held otherwise while the output register has space and ``ts_disc_ready_i`` is
  high and no open frame's abort word is being answered); one discard record with every
  ``evt_drop_o``, of reason 0..3; no first beat taken without ``ts_disc_ready_i``, nor in
  the cycle an open frame's abort word is taken or the next; ``evt_ts_disc_o`` only for a
  frame that requested a timestamp, with its ID and TDEST, either with ``evt_drop_o`` of
  a frame that never opened or in the cycle after the buffer's ``evt_q_abort_i`` for the
  open frame whose abort word it took, and every such report of a requesting frame gives
  it.
* ``vg_txq_eng_chk``: hold rule on both sides; byte counts; whole frames with constant
  sideband; a beat in every cycle inside a frame (``a_no_gap_stored`` for a stored frame,
  whose words must come in time; ``a_no_gap`` for a cut-through one, which may end with
  an error beat instead); ``err`` only on ``eof`` and only on a
  cut-through frame; a good frame's byte count equals its length field (at most the
  provisional length for a cut-through frame); one ``eof`` beat per pop; no pop while
  blocked; a drop is followed by the error beat, and no buffer word comes between a drop
  and the next pop.

Synthesis
=========

``make synth-sensor-port`` and ``make synth-gateway`` (Yosys onto ASAP7 RVT cells, OpenSTA
at the slow corner before placement, the whole configuration with each unit top and each
buffer kept as its own level):

=============================  ==============  ==============
module                         sensor-port     gateway
=============================  ==============  ==============
``vg_txq_top`` (w/o buffer)    5,964 cells     6,392 cells
its ``vg_buf_top``             9,833 cells     36,673 cells
=============================  ==============  ==============

The gateway run had this page's queue manager and buffer with earlier versions of other
units. Its worst core-clock path (562 ps of slack at 2560 ps, 39 logic levels; 850 ps and
31 levels in a sensor-port run of the same queue manager) runs from the buffer's
per-queue cell counts through its room test (``q_room``) into the writer's first-beat
admission and the increment of its room-discard counter. Registering the discard event
before the counters would take the adder off that path; it meets the clock as it is.
That table was measured before the buffer kept each frame's second cell and gave the
engines' link fetches the link port ahead of the pops.

``make synth-unit-txq`` (the queue manager alone with its buffer, ``syn/units/txq.sdc``)
on this RTL: sensor-port 11,680 cells, 2,266 flip-flops, 109 clock gates, worst core-clock
register-to-register setup slack 1,340 ps (26 levels, from a read engine's word index into
the link table); gateway 32,285 cells, 5,094 flip-flops, 331 clock gates, 876 ps (31
levels, from a read engine's word index through the read grant and the cell release into
a queue's cell count). The same runs on the RTL before those two changes and the open-frame
discard event gave 11,392 cells, 2,218 flip-flops, 1,355 ps and 32,716 cells, 4,988
flip-flops, 986 ps. Both runs report the same port failures (ports of the unit without
delays in its SDC, and the unbounded ``sts_host_busy_o`` crossing), none on a register
path.

Verification status and known weaknesses
========================================

Run: every top-level test of both configurations passes with the reset configuration
(cut-through off, quotas of every cell, admission holding), among them
``make test-top_gw25_throughput`` and ``test-top_sp10_throughput`` at line rate, and the
PCS transmit unit tests. Cut-through, the underrun rule and room discards: the top-level
tests ``top_gw10_ct_latency``, ``top_gw25_ct_latency``, ``top_gw10_ct_underrun``,
``top_gw25_ct_underrun``, ``top_sp10_ct_underrun``, ``top_gw10_admit``,
``top_gw25_admit``, ``top_sp10_ct_latency`` and ``top_sp10_admit`` pass (the last two
since the buffer's read engine follows an open frame's writer across cell boundaries
without waiting for the next cell's first word). The
register tests ``top_gw10_regs`` and ``top_sp10_regs`` write ``TXQ_RESERVE`` with the
buffer's admission checkers bound.

* Stored frames without a wait and the open-frame discard event: with
  ``a_no_gap_stored``, ``vg_txq_wr_chk`` (``a_ts_disc``, ``a_ts_abort``) and the buffer's
  ``a_rd_no_wait`` and ``a_q_abort`` bound, ``top_sp10_mm_loopback``,
  ``top_sp10_ct_latency``, ``top_sp10_ct_throughput``, ``top_sp10_ct_underrun``, ``top_sp10_admit``,
  ``top_sp10_ptp_errcpl_q``, ``top_sp10_ptp_errcpl_ct``, ``top_sp10_random``,
  ``top_sp10_reserve``, ``top_sp10_throughput``, ``top_gw25_ct_throughput``,
  ``top_gw25_mixed_throughput``, ``top_gw25_throughput``, ``top_gw25_express_start``,
  ``top_gw10_ct_latency``, ``top_gw10_ct_underrun``, ``top_gw10_pmap``,
  ``top_gw10_ptp_errcpl_q``, ``top_gw10_ptp_errcpl_ct``, ``top_sp10_loopback``,
  ``top_sp10_ct_close``, ``top_sp10_regs``, ``top_sp10_ptp_txts``, ``top_gw10_random``,
  ``top_gw25_ct_latency``, ``top_gw10_admit`` and ``top_gw10_ct_close`` pass, and the
  buffer's unit tests ``buf_gw_tx_stream`` and ``buf_sp_tx_stream`` read both engines at
  this engine's pace with stored frames without a missing word. None of these tests aborts an open
  frame before its pop while it requests a timestamp, the one path of ``evt_q_abort_o``;
  only the checkers cover it there.
* Back-to-back cut-through frames: ``make test-top_gw25_ct_throughput`` runs the
  throughput test with every class cut-through (``TXQ_CT_EN`` all ones, start word 2)
  from a host at full rate: 64 to 9216 octets all at 99.98 % to 100.06 % line
  utilisation, ``TXQ_CT_ERR`` unchanged (no underrun); ``top_sp10_ct_throughput`` does
  the same in the sensor-port configuration (its express class cut-through). Earlier, with
  the next pop waiting for the open frame's last word, 127-octet frames reached only
  91.94 %.
* ``s_axis_tx_class_ready_o``: connected in the testbench and checked by the admission
  tests (``top_gw25_admit``, ``top_gw10_admit``, ``top_sp10_admit``) against the
  reference model's room of every class once each frame has settled; all pass.
* Host stalls on either side of the writer's close: ``top_gw10_ct_close`` and
  ``top_sp10_ct_close`` stall the host for 600 to 1000 host cycles after a cut-through
  frame's TLAST (the writer has closed the frame, which is still on the line: it must leave
  intact, no count) or before its last beat (the line runs dry before the close: /E/, a
  bad FCS and one count in ``TXQ_CT_ERR``).
* With cut-through on, a class whose maximum frame needs the whole buffer (the 9216-byte
  maximum in the 4 KB sensor-port buffer) admits one frame at a time, since every frame
  of a cut-through class waits at its first beat for room for a maximum frame.
* Sensor-port configuration: the writer takes one 64-bit beat per core cycle, exactly the
  line rate at 10G, so an opened frame has only its ``cfg_ct_start_i`` words, the pipeline
  and what the host FIFO holds as head start: a host TVALID gap longer than that ends the
  frame in error.
* The configuration is quasi-static: changing a class's cut-through or preemptable bit,
  its maximum SDU or the maximum frame length while frames of it are in flight can end a
  frame early or in error.
