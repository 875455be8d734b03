===================
Volga-MAC test plan
===================

This page maps each feature of the block to the tests that check it and to the cover
points that show it was exercised. It covers the top-level tests of ``vg_mac_top``; the
unit and common-cell tests have their own fragments under ``dv/tests/`` and are listed at
the end. Every statement below says whether the check exists and was run, or does not
exist yet.

Environment
===========

The top-level environment is a layered, class-based SystemVerilog testbench in plain
classes and mailboxes, one class per file:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - layer
     - files
     - role
   * - interfaces
     - ``dv/tb/*_if.sv``
     - host TX, host RX, timestamp stream, APB4, PMA, testbench control
   * - agents
     - ``dv/agents/``
     - AXI4-Stream source (random TVALID gaps, TKEEP and TDEST errors), AXI4-Stream sinks
       (random TREADY back-pressure, stream-rule checks), APB4 master (PSTRB, PSLVERR,
       PREADY time-out), SerDes model, far-end transmitter, line monitor
   * - model
     - ``dv/model/``
     - frame transaction, zlib CRC-32 (DPI-C), configuration mirror, behavioural 64b/66b
       codec and scrambler, the transaction-level reference model
   * - checking
     - ``dv/sb/``, ``dv/cov/``
     - per-class ordered scoreboard, covergroups; the coverage monitor
       (``vg_cov_monitor`` on ``vg_cov_if``) samples the block types and the link, error,
       discard, reset and back-pressure events when the design sees them (status edges and
       counter increments of the units, stream handshakes, reset inputs), not when a test
       intends them; only the ppm offsets (a clock-plan setting) and the host zero-TKEEP
       frame (counted by the design together with TKEEP holes) are sampled by the tests
   * - environment
     - ``dv/tb/vg_env.sv``, ``dv/tb/vg_tb_top.sv``
     - routing between agents, model and scoreboards; clocks, design, watchdog
   * - tests
     - ``dv/tests/top/``
     - test base class, one test per file, test factory, make fragment
   * - frame sets
     - ``dv/tests/gen/``, ``dv/tests/cases/``
     - Scapy generator and its output

Data flow. A host TX frame goes to the reference model, which returns the frame expected on
the line (padded to 60 octets, FCS from zlib) or a discard; the expectation goes to the
line scoreboard and the frame to the AXI4-Stream source. The line monitor, independent of
the design, finds block lock on the TX PMA stream, descrambles and decodes the 66-bit
blocks, parses the XGMII frames and checks every FCS with zlib; each line frame is matched
on the line scoreboard and, in loopback, becomes the input of the model's receive side,
which gives the frame expected on host RX (class from the PCP map or the default class,
address filter, FCS kept or stripped, status, tail drop) or a drop. The host RX sink
collects frames with TDEST and TUSER and the host RX scoreboard matches them.

Scoreboard. One ordered queue per class. An arriving frame must be the oldest expected
frame of its class: a skipped, extra, corrupted, misclassified or reordered frame fails,
and so does an expected frame still missing at the end. Expectations created while the
link is disturbed (errors, loss of signal, reset) are marked "may be lost": they may be
missing, but a frame that arrives must still be intact and in order. While bad frames
are delivered (``MAC_CTRL.DELIVER_BAD``) such a frame may also arrive intact with error
bits in its status (an error that hit its end, such as its /T/ block decoded as /E/); it is
counted as a bad frame accepted.

Reference model rules (from "Volga-MAC architecture", sections "Top level vg_mac_top",
"RX classifier and buffer" and "RX MAC", and "Volga-MAC registers"):

* host TX discard: TKEEP hole or zero TKEEP (counted in TXQ_DROP_KEEP), TDEST at or above
  NUM_CLASSES (TXQ_DROP_DEST), length over MAX_FRAME_LEN - 4 (TXQ_DROP_LEN), in that order;
* line frame: padding to 60 octets when MAC_CTRL.PAD_EN, FCS appended; TX_FRAMES, TX_BYTES;
* receive: oversize cut at MAX_FRAME_LEN with status OVERSIZE, FCS error, runt, PHY error,
  VLAN status bit; bad frames dropped unless DELIVER_BAD; address filter (promiscuous,
  broadcast with BCAST_EN, unicast in the 16-entry table, multicast whose bin
  ``crc32(DA) & 0xFF`` is set); class from RX_PCP_MAP for tagged and RX_DEFAULT_CLASS for
  untagged frames; FCS removed when FCS_STRIP; TUSER length as delivered;
* admission and buffer exhaustion: bounds on the cells held per class against the class
  quota in cells decide "surely accepted", "surely dropped" or "either"; the upper bound
  is every expected frame not yet delivered, the lower bound only those the buffer surely
  took, less the frame partly at the host and 26 words of the next ones (the read side's
  prefetch buffer, host FIFO and output stages, and 8 words the host may take while a
  frame crosses from the line to the buffer); an "either" frame may be lost.

Run conditions, every test:

* one Verilator build per shipped configuration (``build/<cfg>_tb/``), the whole design
  from the configuration's file list, every checker and bind file under ``dv/assert``, the
  environment and zlib through DPI-C; each test on its own fixed seed;
* random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``), assertions on
  (``--assert``). Assertions are enabled once the power-on reset has seen eight edges of
  every clock: an internal reset that combines a reset input with a flop of random initial
  value can be low from time zero without an edge, and its synchronizer clears only at its
  first clock edge. Every test then resets the block and runs with assertions on;
* clocks from "Volga-MAC architecture", section "Clocks and resets": host 250 MHz; core
  156.25 MHz and TX PMA 161.13 MHz (10G) or 390.625 and 402.83 MHz (25G,
  ``+rate25g``); TX PMA exactly 66/64 of the core clock; RX PMA the TX PMA clock in
  loopback, or a separate generated clock with a run-time ppm offset in far-end mode;
* agents drive the design's inputs 1 ps after a clock edge and sample its outputs through
  clocking blocks just before the edge;
* a core-cycle watchdog (``+max_cycles``, default 2,000,000) ends a hung test as failed;
* pass: no error from any agent, monitor, scoreboard or assertion, no expected frame
  missing, the counters equal to the model's where the test checks them, and the line
  ``PASS <name>``.

Cost: the 20 top-level tests simulate for about 115 s in all (the longest,
``top_gw10_random``, about 20 s), after two builds of about 100 s each; the whole
``make test`` with the unit tests took 5 minutes with two test jobs.

Running: ``make test`` runs everything; ``make test-<name>`` one test; ``make sim`` runs
``top_gw25_throughput`` and prints the measured throughput; ``make top-coverage`` merges
the covergroup data of the top-level tests that ran and annotates the covergroup sources
with the hits of every bin. After the whole ``make test`` (156 tests: 153 pass, the 3
known failures fail), ``make top-coverage`` showed every bin of cg_frame's, cg_filter's
and cg_event's coverpoints and of cg_block's cp_kind and cp_side hit, the events sampled
when the design saw them; the crosses are partly covered. The Scapy sets are
regenerated with ``python3 dv/tests/gen/gen_frames.py`` (Scapy 2.8.0); the committed
files say so in their first line.

Top-level tests
===============

=======================  ===========  =======================================================
test                     config       content
=======================  ===========  =======================================================
top_gw10_loopback        gateway 10G  SerDes loopback at a random bit offset; every class
                                      with every PCP, untagged, every filter kind, lengths
                                      14..1514 around padding and beat boundaries; 1000
                                      random frames with 10 % gaps and back-pressure;
                                      counters
top_gw25_loopback        gateway 25G  the same at 25G clocks
top_sp10_loopback        sensor 10G   the same in the sensor-port configuration (two
                                      classes, 64-bit host bus)
top_gw10_pcs_loopback    gateway 10G  near-end PCS loopback (PCS_CTRL.LOOPBACK) with noise
                                      on RX PMA; RX expectations from the model, then from
                                      the line; loopback off and on again
top_gw10_scapy           gateway 10G  all Scapy sets, filter from ``filter.txt``, the
                                      generator's accept decision compared with the model's,
                                      MAX_FRAME_LEN 9216; again with back-pressure
top_sp10_scapy           sensor 10G   the Scapy sets up to 1514 octets
top_gw10_random          gateway 10G  constrained random on all classes (3 x 1200 frames),
                                      30 % TVALID gaps,
                                      40 % host RX and 50 % timestamp-stream back-pressure,
                                      8 % host TX errors; three configurations (defaults;
                                      FCS_STRIP with random PCP map and default class;
                                      promiscuous, broadcast off, 9216-octet frames)
top_sp10_random          sensor 10G   the same, frames up to 1514 octets
top_gw10_lock            gateway 10G  lock after reset at offsets 0, 65 and two random ones;
                                      lock after loss of signal at five random offsets
                                      (PCS_STATUS, IRQ_CAUSE.LOCK_CHANGE); traffic after each
top_gw10_ber             gateway 10G  traffic in flight during: 32 invalid sync headers (lock
                                      loss), one invalid header every 6 blocks (hi_ber
                                      without lock loss), payload bit errors (dropped, then
                                      delivered with status under DELIVER_BAD); counters,
                                      interrupt causes, recovery, accounting of the frames
top_gw10_reset           gateway 10G  six resets of every domain under traffic with
                                      back-pressure; reset values, re-programming, counters
top_gw10_reset_host      gateway 10G  four pulses of ``rst_host_ni`` alone (4 to 40 core
                                      cycles) under traffic with 20 % gaps and 30 %
                                      back-pressure: frames in flight may be lost (counted
                                      as allowed drops), none delivered damaged or out of
                                      order; reset values, re-programming, link recovery;
                                      then a clean phase whose counter increments match
                                      the model's and where every frame arrives
top_gw10_reset_core      gateway 10G  the same with ``rst_core_ni`` alone
top_gw10_reset_txpma     gateway 10G  the same with ``rst_txpma_ni`` alone: the registers
                                      keep their values, the link comes back by itself;
                                      a lock loss provoked before the first pulse, and
                                      the statistics counter PCS_LOCK_LOSS found with
                                      that count after each pulse (the restarted PCS
                                      counts add nothing)
top_gw10_reset_rxpma     gateway 10G  the same with ``rst_rxpma_ni`` alone
top_sp10_reset_txpma     sensor 10G   the TX PMA reset test in the sensor-port
                                      configuration
top_sp10_reset_rxpma     sensor 10G   the RX PMA reset test in the sensor-port
                                      configuration
top_gw10_drv             gateway 10G  the C driver (``sw/vg_mac_drv.c``) compiled into the
                                      testbench by DPI-C, its register accessors on the APB
                                      agent: initialization, station address, unicast
                                      entry, multicast group, receive mode, PCP map,
                                      default class, RX quota, interrupt mask, enables,
                                      loopback with its lock poll, counters, lock (a locked
                                      call refused, an unlock without effect), interrupt
                                      acknowledge; after each call the registers read by
                                      the test against the map; no PSLVERR on any driver
                                      access; frames in loopback with that set-up
top_sp10_drv             sensor 10G   the same in the sensor-port configuration
top_gw10_rx_clk_stop     gateway 10G  far-end mode, traffic both ways; the recovered RX
                                      clock stopped for 2,000 and 20,000 core cycles:
                                      PCS_STATUS.RX_CLK_STOP set with BLOCK_LOCK and
                                      RX_LINK_UP clear, IRQ_CAUSE.RX_CLK_LOSS raised; after
                                      the restart the status clears, the link returns and
                                      every later frame arrives
top_gw10_ppm             gateway 10G  far-end transmitter at +100 ppm then -100 ppm (changed
                                      while running), TX and RX traffic at once; idle
                                      deletion and insertion counted, no frame lost
top_gw10_ppm_os          gateway 10G  the same with lone sequence ordered sets (reserved
                                      value, no fault) in 3 % of the far end's idle columns,
                                      next to deleted and inserted columns
top_gw10_rx_os           gateway 10G  far end at 0 ppm: ordered set on lanes 0..3 and /S/ on
                                      lane 4 (block 0x66) before every frame; ordered set on
                                      lanes 4..7 before a frame in the next block (0x2D);
                                      ordered sets at random in the gaps
top_gw25_throughput      gateway 25G  back-to-back frames of 64, 65, 66, 127, 256, 1518 and
                                      9216 octets, TX and RX at once; line utilisation and
                                      frames per core cycle (``make sim``)
top_sp10_throughput      sensor 10G   the same up to 1518 octets
top_gw10_regs            gateway      every register against the table generated from
                                      the SystemRDL map: reset values (static fields),
                                      access of each field (RW, RO, COUNTER, W1S, W1C,
                                      WO), entries beyond the configuration, lock,
                                      undefined offsets; ID, VERSION, CONFIG from the
                                      parameters, FEATURES, PSTRB, interrupts, inactive
                                      outputs, MAX_FRAME_LEN clamped to the smaller
                                      buffer; last CTRL_LOCK set, a written 0 leaving it
                                      set and locked registers still refusing writes
top_sp10_regs            sensor       the same with the sensor-port table (array entries
                                      beyond NUM_CLASSES and NUM_SHAPERS)
top_gw10_taildrop        gateway 10G  host RX stalled, one class at a quota of 16 cells,
                                      another at the default; RX_DROP_TAIL; recovery
top_gw10_pmap            gateway 10G  TXQ_PREEMPT_MAP 0x0F (classes 0..3 preemptable):
                                      random traffic on all classes with 30 % TVALID gaps,
                                      40 % / 50 % back-pressure, 8 % host TX errors; map
                                      0x33 written once the moved classes are idle while
                                      the others stream, then traffic on all; 0xF0 with
                                      all idle, then traffic; express format; counters
top_gw10_prio            gateway 10G  strict priority, class 7 first: all classes express,
                                      3 frames per class queued with MAC_CTRL.TX_EN off
                                      (TXQ_FRAMES), then TX on: line order by class; host RX
                                      stalled until RX_OK and RX_QBYTES show every frame
                                      (class by PCP), then released: delivery by class,
                                      except frames fetched within 12 words before release
top_gw10_ptp_time        gateway 10G  PTP clock against the PTP clock model
                                      (``vg_ptp_model``): PTP_CMD.SET found at a cycle of
                                      the documented window, then exact; PTP_TIME_NS reads
                                      the time of a cycle inside its access, SEC_LO/HI the
                                      latched seconds (reads around 12 rollovers, seconds
                                      above 2^32); 6.4 ns increment over 20,000 cycles;
                                      adjusts of +-1 ns to +-2^31 ns and over second
                                      boundaries, each probed exactly (no increment lost)
top_gw25_ptp_time        gateway 25G  the same with the 2.56 ns increment
top_sp10_ptp_time        sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_trim        gateway 10G  PTP_INCR_NS/FRAC as adjfine computes them for +100,
                                      -100, +0.015, -1, +0.0006 and 0 ppm while the clock
                                      runs; probes every 10,000 cycles exact against the
                                      model; rate measured over 40,000 cycles
top_gw25_ptp_trim        gateway 25G  the same at 25G
top_sp10_ptp_trim        sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_pps         gateway 10G  PPS at 5 rollovers (widths 1, 7, 100, 0, 513): rise in
                                      the rollover cycle, width, IRQ_CAUSE.PPS; no
                                      pulse for a set or an adjust across a second; periodic
                                      output (1000 ns, 1250 ns over a second, 250 ns: 39
                                      cycles) with every edge's rise cycle and width exact; off
top_gw25_ptp_pps         gateway 25G  the same at 25G (shortest period 100 ns, 39 cycles)
top_sp10_ptp_pps         sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_capture     gateway 10G  200 capture edges at random femtosecond times, read in
                                      order, each within (-1 increment, 1 increment + 1 ns)
                                      of the model's time of the edge, the model anchored
                                      by the PPS rise; FIFO overflow (6
                                      edges into 4), OVERFLOW until the emptying pop;
                                      IRQ_CAUSE.PTP_CAPTURE and irq_o; CAP_EN low
top_gw25_ptp_capture     gateway 25G  the same at 25G
top_sp10_ptp_capture     sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_txts        gateway 10G  TX two-step: frames with and without the TUSER
                                      request, discarded requesting frames (no completion);
                                      one completion per requesting line frame, ID, class,
                                      order, status; time against the model at the PMA
                                      (line monitor's /S/ block and lane); PTP_EGRESS_LAT
                                      calibrated, then within 1 ns plus 1 bit time;
                                      TREADY back-pressure and stall; IRQ_CAUSE.TS_AVAIL
top_gw25_ptp_txts        gateway 25G  the same at 25G
top_sp10_ptp_txts        sensor 10G   the same in the sensor-port configuration, bad TDEST
                                      for the discarded frames
top_gw10_ts_sweep        gateway 10G  timestamp accuracy, TX and RX at once, +far at +100 and
                                      -100 ppm: every TX completion and every RX TUSER time
                                      against the model's time of the message timestamp
                                      point at the PMA from bit times (line monitor /S/
                                      block and TX PMA clock; far-end serial index, SerDes
                                      delay and RX PMA edge), RX delays 0, 1, 17, 32, 33, 50,
                                      64, 65 (relock through slips), then a reset of every
                                      domain at a random cycle (second TX start-up) and
                                      delays 5, 40; every TX gearbox phase, 48 or more RX
                                      bit positions, both lanes; within one core period
                                      (plus the dropped ns fraction); worst error
top_gw25_ts_sweep        gateway 25G  the same at 25G
top_sp10_ts_sweep        sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_onestep     gateway 10G  one-step Sync: the Scapy sets ptp_l2 (Sync, Follow_Up,
                                      Delay_Req/Resp, Pdelay, Announce, tagged and
                                      untagged) and ptp_onestep (Syncs with host
                                      correctionField values: zero, positive, negative,
                                      runs of ones that carry across octets and beats;
                                      Delay_Req, two-step Sync, another EtherType), each
                                      PTP message again with twoStepFlag, four rounds with
                                      PTP_CTRL.ONESTEP_EN and one without; on each one-step
                                      Sync the line originTimestamp equals its completion,
                                      correctionField less the host's value is a fraction
                                      (0..65535 x 2^-16 ns), originTimestamp plus it lies
                                      within one core period of the model's time at the
                                      PMA, PTP octets 16..33 and every other octet as sent
                                      (TX scoreboard), FCS by zlib (line monitor); every
                                      other frame unchanged; untagged, tagged, negative
                                      and beat-crossing carries must all occur
top_gw25_ptp_onestep     gateway 25G  the same at 25G
top_sp10_ptp_onestep     sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_errcpl      gateway 10G  error completions: requesting frames before, during and
                                      after a loss of signal (the framer discards frames on
                                      the link fault, TX_FAULT_DROP); one completion per
                                      requesting frame in host order, VG_TS_ERR_FAULT and
                                      time 0 exactly for the frames not on the line
top_sp10_ptp_errcpl      sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_errcpl_q    gateway 10G  error completions of the queue manager's discards:
                                      requesting frames over the maximum length, with a
                                      TKEEP hole or a TDEST beyond the classes between good
                                      requesting frames of one class (part 1 drains the line
                                      before each, part 2 none, runs back to back); one
                                      completion per request, VG_TS_ERR_DISCARD, ID, TDEST
                                      and time 0 for the discarded, in host order in part
                                      1, per kind in part 2; none for a discarded frame
                                      without a request
top_sp10_ptp_errcpl_q    sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_errcpl_ct   gateway 10G  completions held to the frame end: requesting
                                      cut-through frames of an express class, one at a
                                      time, a quarter with a host stall past the line's
                                      need (underrun), a quarter with a TKEEP hole after
                                      they opened, some without a request; one completion
                                      per request in end order, VG_TS_ERR_LINE for the
                                      frames that ended with /E/, code 0 for the others,
                                      each with the model's time of its first octet after
                                      the SFD at the PMA within 1 ns plus 1/64 increment;
                                      TREADY back-pressure and a stretch without TREADY
top_gw25_ptp_errcpl_ct   gateway 25G  the same at 25G
top_sp10_ptp_errcpl_ct   sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_errcpl_mm   gateway 10G  completions in frame-end order with preemption:
                                      requesting 1500-octet preemptable frames with a
                                      requesting express frame over each (its completion
                                      first when the frame was fragmented); then with
                                      MM_CTRL.HOLD raised after the first fragment, an
                                      express frame in the hold, a loss of signal and the
                                      hold released into the remote fault: the framer
                                      discards the continuation (TX_FAULT_DROP), code 0
                                      for the express frame, then VG_TS_ERR_PREEMPT with
                                      the preempted frame's start time; TREADY
                                      back-pressure
top_gw25_ptp_errcpl_mm   gateway 25G  the same at 25G
top_sp10_ptp_errcpl_mm   sensor 10G   the same in the sensor-port configuration
top_gw10_ptp_clkoff      gateway 10G  PTP_CTRL.EN low: PTP_TIME reads stand, a set and an
                                      adjust still apply, a capture is the standing time;
                                      enabled again, the clock counts on
top_gw25_ptp_clkoff      gateway 25G  the same at 25G
top_gw10_tas             gateway 10G  scheduled traffic registers with the PTP clock off
                                      (time zero): random list written and read back
                                      through the window, ConfigChange with base time 0:
                                      ConfigPending, open gates, ConfigChangeTime of a base
                                      in the past; traffic on all classes while pending;
                                      cycle time 0 counted as ConfigChangeError; ENABLE
                                      low; then with the PTP clock on: switch at the change
                                      time (OPER_EN, GCL_SWITCH cause, operational list),
                                      traffic through the running schedule, no overrun
top_sp10_tas             sensor 10G   the same in the sensor-port configuration
top_gw25_cbs             gateway 25G  shaper 0 on class 1 at idleslope = 25 % of the line
                                      (CBS registers, CBS_MAP, TAS_CTRL.LINE_25G): a burst
                                      of 60 frames of 1000 octets takes (n - 1) x (frame +
                                      20) / 2 + (frame + 8) / 8 core cycles on the line,
                                      within 1 %
top_sp10_cbs             sensor 10G   the same in the sensor-port configuration
top_gw10_tas_window      gateway 10G  PTP clock set just before a second rollover and fixed
                                      by capture probes; a random list (2..7 random
                                      entries and an all-open one, twice over) switched in
                                      at a base time in the future (TAS_CHANGE_* against
                                      the schedule model); 300 random frames on every class;
                                      the frame-window checker: every frame on the line
                                      (less the PCS transmit path) inside an open window of
                                      its class in the model; no overrun
top_sp10_tas_window      sensor 10G   the same in the sensor-port configuration
top_gw25_tas_window      gateway 25G  the same at 25G
top_gw10_tas_hold        gateway 10G  Set-And-Hold-MAC / Set-And-Release-MAC entries of
                                      20 us each, preemption active, preemptable and
                                      express traffic: no preemptable mPacket starts in a
                                      hold after its first 200 cycles, express frames in
                                      every hold, preemptable mPackets after every release,
                                      MM_HOLD one per hold window, every mPacket through
                                      the MAC merge model (+far)
top_gw25_tas_hold        gateway 25G  the same at 25G
=======================  ===========  =======================================================

Cut-through, admission and buffer conservation
==============================================

Every top-level test ends (after its final drain, unless the watchdog fired) with a
conservation check in the test base: the register ``TXQ_FREE_CELLS`` must read every cell
of the TX buffer (``TX_BUF_BYTES / CELL_BYTES``) and the RX buffer's free count every cell
of the RX buffer, polled for up to 20,000 core cycles. The RX count comes from the
register ``RX_FREE_CELLS`` once the top level drives it from the RX classifier and buffer
(build switch ``VG_TOP_RX_FREE_REG``, set by ``dv/tests/top/top.mk``; the top level now
drives it); before that it was read through a hierarchical probe of the RX buffer's
``sts_free_cells_o`` (``dv/tests/top/vg_probe_if.sv``). With the check added, the 21
top-level tests of the store-and-forward suite passed (each test's ``make test-<name>``),
and again on the design with cut-through and admission (probe for RX); on the final tree
``top_gw10_loopback``, ``top_sp10_loopback`` and ``top_gw10_reset`` were rerun with the
register and pass.

The tests below use the cut-through test base (``vg_test_ct_base.sv``): frames from
``vg_ct_item`` (random length, class, gap before the frame, an optional TVALID stall inside
the frame) through a host source that can stall inside a frame (``vg_ct_src``), the
configuration through the registers of "Registers added" (``TXQ_CT_EN``,
``TXQ_CT_START``, ``TXQ_ADMIT_DROP``, ``TXQ_QUOTA``, ``TXQ_RESERVE``, ``MM_CTRL.HOLD``;
no hierarchical force), and three probes:

* the host clock edge where a frame's first beat moves (TVALID and TREADY);
* the core clock edge that loads the frame's /S/ block (type 0x78, 0x33 or 0x66) into the
  PCS transmitter's ``scr_blk_q`` (named in the architecture, "PCS transmit"): the test
  descrambles ``scr_blk_q`` with its own descrambler and decodes it;
* the TX PMA word that completes the /S/ block at ``tx_pma_data_o``, from a second line
  monitor (its own block lock and descrambler) on the PMA stream.

Latency is the time between the first and the second (or third) point in core cycles.
The host clock (4 ns) against the core clock takes 16 phases at 25G (2.56 ns, ratio
25/16) and 8 at 10G (6.4 ns, ratio 5/8); each frame starts on a chosen host cycle so that
every phase is measured, and a test fails when a phase was not.

========================  ===========  ======================================================
test (make target         config       content
``test-<name>``)
========================  ===========  ======================================================
top_gw25_ct_latency       gateway 25G  every class express and cut-through,
                                       ``TXQ_CT_START`` 1 (the budget's first 256-bit
                                       word); 6 frames per host phase, random length 60 to
                                       1514 octets and class, each alone on an idle line;
                                       worst and mean latency per phase to ``scr_blk_q`` and
                                       to ``tx_pma_data_o``; fails above 32 core cycles at
                                       ``scr_blk_q`` (requirements, cut-through target);
                                       then the same with ``TXQ_CT_START`` 2 (reset value),
                                       printed only; frames intact on the line and at host
                                       RX, counters
top_gw10_ct_latency       gateway 10G  the same at 10G clocks (8 phases), same 32-cycle limit
top_sp10_ct_latency       sensor 10G   the same in the sensor-port configuration
top_gw25_ct_underrun      gateway 25G  40 cut-through frames of 600 to 1514 octets, every
                                       third with a TVALID stall of 600 to 1000 host cycles
                                       after a quarter of the frame: each stalled frame must
                                       reach the line with /E/ and a bad FCS (architecture,
                                       TX queue manager, underrun rule), ``TXQ_CT_ERR``
                                       must count each once, every other frame must pass
                                       intact; the line monitor's checks are off only while
                                       a stalled frame is on the line
top_gw10_ct_underrun      gateway 10G  the same at 10G clocks
top_sp10_ct_underrun      sensor 10G   the same in the sensor-port configuration
top_gw25_admit            gateway 25G  class 0 preemptable and held (``MM_CTRL.HOLD`` with
                                       preemption on, no verification), every other class
                                       express and cut-through with a reserve of two
                                       maximum frames; the host sends class-0 frames while
                                       ``TXQ_CLASS_ROOM`` shows room, until class 0 holds
                                       the buffer but the reserves (``TXQ_QCELLS``); no
                                       class-0 frame may leave; express frames of the other
                                       classes at every host phase must enter and leave
                                       within 32 core cycles; with ``TXQ_ADMIT_DROP`` for
                                       class 0, 8 more class-0 frames are discarded whole
                                       and counted in ``TXQ_DROP_QUOTA`` while express frames
                                       pass; the hold released, every class-0 frame taken in
                                       leaves intact and in order
top_gw10_admit            gateway 10G  the same at 10G clocks
top_sp10_admit            sensor 10G   the same in the sensor-port configuration (reserve of
                                       one maximum frame for the express class)
========================  ===========  ======================================================

Status, runs of ``make test-<name>`` on the design with the TX queue manager's cut-through
and admission on the shared packet buffer's write contexts, admission and cut-through:

* the 21 tests above this section pass with the end-of-test free-cell check;
* the nine tests of this section fail (listed in the known failures): the buffer's bound
  checker ``a_rd_desc_const`` stops each at its first cut-through frame (the buffer's
  ``rd_desc_o`` turns to the final descriptor before the last word of a frame popped while
  open; the architecture keeps the provisional one until the last word); the admission
  tests get past the filling of the held class and stop there once the express frames
  flow.

On a copy of the tree with that one checker property removed (the product files
unchanged; the admission runs on a copy that already had ``MM_CTRL.HOLD`` connected to
the TX MAC merge, as the tree now has):

=========================  ======  ====================================================
test                       result  figures
=========================  ======  ====================================================
top_gw25_ct_latency        pass    96 frames, 16 of 16 phases, ``TXQ_CT_START`` 1: to
                                   ``scr_blk_q`` worst 24.53, mean 22.50 core cycles; to
                                   ``tx_pma_data_o`` worst 33.97, mean 31.66;
                                   ``TXQ_CT_START`` 2: worst 27.66, mean 25.66 (37.10,
                                   34.80 at ``tx_pma_data_o``)
top_gw10_ct_latency        pass    48 frames, 8 of 8 phases: worst 23.94, mean 21.94
                                   (33.26, 31.03); ``TXQ_CT_START`` 2: 25.94, 24.06
top_sp10_ct_latency        pass    (since the read engine follows an open frame's writer
                                   across cell boundaries; before, with ``TXQ_CT_START``
                                   1, 17 of 48 frames reached the line cut short at 56
                                   octets) 48 frames, 8 of 8 phases: worst 25.94, mean
                                   23.81 (35.38, 33.12); ``TXQ_CT_START`` 2: 29.81, 27.85
                                   (39.13, 36.99)
top_gw25_ct_underrun       pass    13 stalled frames, 13 errored on the line, TXQ_CT_ERR
                                   +13; the other 27 frames intact
top_sp10_ct_underrun       pass    as above
top_gw10_ct_underrun       pass    as above (with the first stall length of 100 to 300
                                   host cycles, 3 of 13 stalled frames did not run dry at
                                   10G: a test fault, the stall was shorter than the
                                   frame's line time; now 600 to 1000)
top_gw25_admit             pass    class 0 held with 47 frames in 167 cells (quota 172);
                                   express frames at 16 of 16 phases: worst 22.53, mean
                                   21.63 core cycles to ``scr_blk_q``; 8 class-0 frames
                                   discarded and counted in ``TXQ_DROP_QUOTA``; every
                                   buffer cell free at the end
top_gw10_admit             pass    49 frames in 168 cells; express worst 21.94, mean 21.19;
                                   8 discards counted
top_sp10_admit             pass    (failed before as top_sp10_ct_latency did) express
                                   worst 23.81, mean 22.94; 8 discards counted
=========================  ======  ====================================================

The cut-through target (32 core cycles to ``scr_blk_q``) is met in every run above;
``tx_pma_data_o`` adds the TX PMA FIFO and the gearbox (about 9 to 10 cycles) and is not
where the target is defined. In the admission tests it is class 0's quota (not a
reserve of the express classes) that leaves room for the express classes.

Flow control, statistics and power at the top level
===================================================

Written from "Volga-MAC architecture", section "Interfaces of flow control, statistics
and power" (with the flow control additions to the RX MAC, classifier and merge), IEEE
802.3 Clause 30, Clause 31 and Annex 31B, IEEE 802.1Q Clause 36 and the RMON MIB; never
from the RTL.

Environment additions:

* far-end receive error stimulus (``dv/agents/vg_far_end_tx.sv``): a frame may carry /E/
  in place of one octet (the 64b/66b encoder makes its block an error block, so the
  receiver gets the frame's octets up to that block: the far end records how many), and a
  counted Local Fault sequence (one ordered set per block) goes out in the next gap;
  every frame is stamped with the core cycle its /T/ left;
* ``vg_rx_err_seq`` (``dv/agents``): one randomized receive event with ``rand`` kind,
  length pick, pause time, PFC vector and times, opcode, /E/ position and Local Fault count:
  good, bad FCS, runt with good and bad FCS, oversize with good and bad FCS, /E/ in a
  frame, Local Fault, Length/Type shorter or longer than the data, PAUSE, PFC, and MAC
  control frames with a wrong destination, a wrong length (65..128 octets), a bad FCS or
  an unsupported opcode; the length of the kind is drawn in ``post_randomize`` from a
  scalar pick (weights per value 2 at 64 octets, 2 at 65..127, 3 at 128..1518, 1 above,
  within the kind's range), so every kind comes about equally often; the least pause time
  (``quanta_min``) and a non-zero PFC vector (``pfc_nonzero``) are settings, not inline
  constraints (Verilator fixes a ``dist`` value before it solves);
* statistics model (``dv/model/vg_stat_model.sv``): every counter of the architecture's
  counter index, one 64-bit count per index, kept per event: host frames expected on the
  line, the block's own MAC control frames as the line carries them (their number depends
  on timing), every frame the RX MAC receives, the classifier's decision on each (a frame
  that the RX buffer may or may not have had room for is decided after the final drain by
  whether it arrived), the queue manager's discards;
* flow control model (``dv/model/vg_fc_model.sv``): decode of a received MAC control
  frame (acted on, not acted on, unsupported opcode), the pause state of each priority at
  each core cycle (end of the frame at the far end plus time x 8 core cycles, a zero
  releasing at once), the class map, and the MAC control frame the block must send for
  the priorities going to XOFF or XON, compared octet for octet;
* counter accessor (``dv/agents/vg_stat_access.sv``): STAT_INDEX, STAT_DATA_LO/HI with
  AUTO_INC, FROM_SNAP and COR, STAT_CMD.SNAPSHOT and CLEAR with their busy flags; the
  offsets of the architecture's register table (``dv/tb/vg_reg_fsp.svh``);
* counter check (``check_stats`` in the test base): a baseline of every counter through
  the window and of the model after link-up, and after the final drain every counter's
  change against the model's. Exact, except three stated tolerances: idle columns
  inserted and deleted at most 16 each (no clock offset in these tests); FrameCheckSequence
  Errors may also count the frames with /E/; PCS errored blocks between the injected
  count and that plus the frames with /E/. Called by ``top_*_loopback``, ``top_*_random``,
  ``top_*_scapy``, ``top_gw10_taildrop`` and every test below.

Counting rules the model takes from the architecture and the standards: octet counters
and histograms count the frame on the line from the destination address to the FCS (the
architecture's rule); a frame counts in one of FramesReceivedOK, FrameCheckSequenceErrors
(64 octets to the maximum with a bad FCS), InRangeLengthErrors, FrameTooLongErrors (over
the maximum, either FCS) and undersize/fragments; SymbolErrorDuringCarrier beside them;
MAC control frames received OK count in FramesReceivedOK and MACControlFramesReceived,
with UnsupportedOpcodesReceived or PAUSE/PFC received (acted on); the histograms count
every frame of at least 64 octets, over 1518 in the last bin; a consumed MAC control
frame is discarded by the classifier as a bad frame (RX dropped bad).

Tests (``make test-<name>``; +far: far-end mode):

=============================  ============  ===========================================
test                           config        content
=============================  ============  ===========================================
top_gw10_fc_rx_pause           gateway 10G   PAUSE received, every host class busy: no
top_gw25_fc_rx_pause           gateway 25G   frame start from 160 cycles after the
                               (+far)        frame's end to pause_time x 8 cycles after
                                             it, the first start within 160 cycles of
                                             that (measured figure printed):
                                             pause_time 300, 0xFFFF released by 0, 400
                                             refreshed after 1600 cycles, 250 to
                                             MAC_ADDR; FC_STATUS.RX_PAUSED during and
                                             after; counters
top_gw10_fc_rx_pfc             gateway 10G,  PFC per priority, for each class with one
top_gw25_fc_rx_pfc             25G, sensor   other class busy: the class stops, the other
top_sp10_fc_rx_pfc             10G (+far)    keeps starting frames; two priorities with
                                             different times; the Scapy PFC frames of
                                             ``flow_ctrl.txt`` against the model's
                                             per-priority state in FC_STATUS; counters
top_gw10_fc_rx_ignore          gateway 10G   60 frames from the error sequence: MAC
                               (+far)        control with bad FCS, wrong length, wrong
                                             destination, unsupported opcode (times at
                                             least 1000 quanta), good frames: never
                                             paused (FC_STATUS, no gap over 600 cycles
                                             in any class's starts); counters
top_gw10_fc_tx_xoff            gateway 10G   host RX stalled, 1000-octet far-end frames
top_gw25_fc_tx_xoff            gateway 25G   of one priority, a far end that obeys the
                               (+far)        block's frames: first XOFF after 15..18
                                             frames (FC_XOFF 64 cells), octet for octet;
                                             refresh every FC_REFRESH x 8 cycles
                                             (-16..+64), FC_STATUS.TX_XOFF; XON after
                                             host RX resumes; FC_CMD.SEND vector (PFC
                                             mode); no RX frame lost; counters. PFC mode
                                             at 10G, PAUSE mode at 25G
top_gw25_stat_rate             gateway 25G,  SerDes loopback, back-to-back 64-octet
top_gw10_stat_rate             10G, sensor   frames (then 65, 128, 64) of every class
top_sp10_stat_rate             10G           and address kind, a tenth filtered: line
                                             utilisation at least 99.5 %, then every
                                             counter exact
top_gw10_stat_snapshot         gateway 10G,  STAT_CMD.CLEAR (every counter 0); under
top_gw25_stat_snapshot         25G           random traffic eight snapshots, each read
                                             twice from the snapshot (equal), never
                                             below the previous one, IRQ_CAUSE.STAT_SNAP;
                                             clear-on-read of the eMAC bank: the sum of
                                             every value read equals the model's count
                                             since the clear; the other banks exact
top_gw10_rx_errors             gateway 10G,  the error sequence, 250 events with
top_gw25_rx_errors             25G (+far)    DELIVER_BAD 0 and 250 with 1: frames
                                             dropped or delivered with their status
                                             (9 bits), a frame with /E/ delivered cut at
                                             its error block, IRQ_CAUSE.LINK_FAULT after
                                             each Local Fault sequence; counters
top_gw10_len_check             gateway 10G   Length/Type equal, above and below the data,
                               (+far)        tagged and untagged, padded minimum frames;
                                             LEN_CHK_DROP 0 (delivered with LEN_ERR) then
                                             1 (dropped); counters
top_gw10_pwr_quiesce_traffic   gateway 10G,  deny with QUIESCE_EN 0 (reason 1); six
top_gw25_pwr_quiesce_traffic   25G, sensor   requests at random cycles with back-to-back
top_sp10_pwr_quiesce_traffic   10G           long frames both ways, QSC_DRAIN 0: accept
                                             within one maximum frame time plus 100 core
                                             cycles (the specification's target; worst
                                             and mean printed), received frames kept in
                                             the RX buffer (rounds counted); then two
                                             with QSC_DRAIN 1: accepted with the RX
                                             buffer empty (worst and mean printed); in
                                             every round QUIESCED and every unit gated,
                                             no host beat and no line frame while
                                             quiesced, nothing lost, damaged or
                                             reordered in either direction after the
                                             release; counters
top_gw10_pwr_quiesce_pfc       gateway 10G   a PFC pause holding queued frames: drain
                               (+far)        mode denied with reason 2; keep mode
                                             accepted (or reason 3); the request racing
                                             the PFC frame's end (-200..+200 cycles);
                                             a release during the sequence; no hang,
                                             nothing lost
top_gw10_pwr_quiesce_wake      gateway 10G   wake by a register write and by a far-end
                               (+far)        frame within 300 cycles, IRQ_CAUSE.WAKE; a
                                             frame 0..150 cycles into the sequence; a
                                             host frame held while quiesced; nothing
                                             lost
top_gw10_pwr_gate_wake         gateway 10G,  GATE_EN: every unit gated when idle, bursts
top_gw25_pwr_gate_wake         25G (+far)    of RX, TX and both from gated idle, none
                                             lost, gated again within 64 cycles of the
                                             last activity (plus a register read);
                                             PWR_FORCE_ON[3] keeps the framer ungated
=============================  ============  ===========================================

Every test also runs the handshake contract of the quiesce interface (power tests: accept
and deny never together, each held until the request falls, neither without a request),
the line and host RX scoreboards, every bound checker and the cycle watchdog.

Cover points (``dv/cov/vg_cov_groups.svh``, read with ``make top-coverage``):
``vg_cg_rx_err`` (each of the 16 receive error kinds, crossed with DELIVER_BAD) and
``vg_cg_fsp``: PAUSE and PFC acted on, MAC control not acted on, unsupported opcode,
XOFF, XON, refresh and software-request frames sent, snapshot, clear-on-read and clear,
quiesce accepted, denied for each of the three reasons, wake by RX and by a register
write, every unit gated, a length-error drop, a Local Fault sequence.

Results of these tests, each from its ``make test-<name>`` run. The design parts were
built separately, so each check ran on the tree that had the RTL it needs:

* with the flow control RTL (statistics unit not connected, so every ``check_stats``
  fails on the window's PSLVERR, and the tests are listed in
  ``dv/tests/known_failures.txt``): ``top_gw10_fc_rx_pause`` first frame start 70 to 73
  core cycles after pause_time x 8 (pause 300: 2470 cycles after the frame for 2400;
  0xFFFF released by 0: 71 after the release frame; refresh: 73 after the second frame's
  end of 3200); ``top_gw10_fc_rx_pfc`` the same 70 to 73 cycles for every priority, the
  other class running; ``top_gw10_fc_tx_xoff`` first XOFF after 17 far-end frames of 4
  cells (FC_XOFF 64), refresh every 1200 to 1202 cycles (FC_REFRESH 150 quanta), XON 913
  cycles after host RX resumed; ``top_gw25_fc_tx_xoff`` (PAUSE mode) XOFF after 17
  frames, XON after 1353 cycles; ``top_gw10_fc_rx_ignore``, ``top_gw10_rx_errors``,
  ``top_gw25_rx_errors``, ``top_gw10_len_check``, ``top_sp10_fc_rx_pfc`` and
  ``top_gw10_scapy`` without any frame or status error. No pause, refresh or frame check
  failed;
* with the statistics unit connected (flow control RTL absent): every counter of
  ``top_gw10_loopback``, ``top_gw25_stat_rate``, ``top_sp10_stat_rate``,
  ``top_gw10_taildrop``, ``top_gw10_stat_snapshot`` and ``top_gw10_random`` equals the
  model's, snapshots included, except OctetsTransmittedOK and OctetsReceivedOK (the
  unit counts data and pad octets, length - 18, the architecture the frame from the
  destination address to the FCS) and, in ``top_gw10_random`` with FCS_STRIP, the
  per-class RX octets queued (the FCS left out). Line utilisation of
  ``top_gw25_stat_rate`` 99.99 to 100.03 %; SNAP_BUSY falls 43 to 44 core cycles after
  STAT_CMD.SNAPSHOT (10G);
* with the power RTL (flow control and statistics absent, so those checks fail):
  ``top_gw10_pwr_gate_wake`` every unit gated 7 to 31 core cycles after the last
  activity (25G: 7 to 29; target 64), no frame lost from gated idle, PWR_FORCE_ON[3]
  kept the framer's gate open; ``top_gw10_pwr_quiesce_wake`` pwr_wake_o within the
  register write and 13 core cycles after a far-end frame's /T/, every frame delivered;
  ``top_gw10_pwr_quiesce_traffic`` accepts 303 to 371 core cycles after the request
  (``top_gw25_pwr_quiesce_traffic`` 175 to 365, ``top_sp10_pwr_quiesce_traffic`` 208 to
  426) against the target of 293 (one maximum frame time plus 100 cycles), and 1 to 2 of
  6 requests denied for the time limit (DENY_REASON 3); no frame lost in either
  direction. A register read ungates every unit (reading PWR_STATUS while quiesced
  showed the gates open after the read), so PWR_STATUS.GATED reads 0;
* not run: ``top_gw10_pwr_quiesce_pfc`` (needs the flow control and power RTL together),
  and no test ran with all three parts at once.
* seen on the way: with two more register writes in the common set-up (MAC_ADDR, since
  moved to the flow control set-up), ``top_gw10_mm_rx_errors`` counted MM_ASSY_ERR 91
  against the model's 90 on its seed; the shifted timing hits a MAC merge receive case
  that was not analysed.

Feature map
===========

Status: **run** = the check exists and ran in the suite; **not built** = the feature or
its check does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 40 26 22 12

   * - feature
     - tests
     - cover points
     - status
   * - Host TX AXI4-Stream, TKEEP/TDEST/length discard and counters (architecture, top level)
     - all traffic tests; top_gw10_random, top_sp10_random
     - cg_event host_keep_hole, host_zero_keep, host_bad_dest, host_oversize
     - run
   * - Host RX AXI4-Stream rules, TDEST, TUSER length and status
     - every test (sink checks)
     - cg_frame x_cls_dir (host_rx)
     - run
   * - One timestamp completion per request in line order (error completions for
       discards), RX TUSER time stamp only with TS_VALID
     - every test
     - none
     - run
   * - Padding to 60 octets, FCS by zlib
     - loopback, scapy, random
     - cg_frame cp_len b_min
     - run
   * - FCS delivered, or removed with MAC_CTRL.FCS_STRIP
     - loopback, random (phase 2)
     - none
     - run
   * - Address filter: table hit and miss, multicast hash, broadcast on and off, promiscuous
     - loopback, scapy, random
     - cg_filter x_kind_deliv
     - run
   * - PCP map and default class
     - scapy (every PCP), random (random map)
     - cg_frame cp_cls, cp_vlan
     - run
   * - Per-class queues, order within a class
     - every traffic test
     - none
     - run
   * - Tail drop (RX_QUOTA, RX_DROP_TAIL)
     - top_gw10_taildrop
     - none
     - run
   * - Frame lengths 64..9216 octets
     - scapy, random (phase 3), throughput
     - cg_frame cp_len (nine bins)
     - run
   * - VLAN, PTP over Layer 2, PAUSE and PFC frame sets (MAC control frames consumed, as
       FC_CTRL.CTRL_DELIVER is 0 after reset: the model expects them dropped)
     - top_gw10_scapy, top_sp10_scapy
     - cg_frame cp_vlan
     - run
   * - 64b/66b block formats on the line (transmit)
     - every test (line monitor)
     - cg_block x_kind_side, side tx_line (sampled at the encoder output); after
       ``make test``, ``make top-coverage`` shows every cp_kind bin hit over both lines
       and the cross partly covered (the annotation does not list the cross bins)
     - run
   * - 64b/66b block formats with ordered sets (receive)
     - top_gw10_rx_os, top_gw10_ppm_os
     - cg_block x_kind_side, side rx_line (sampled at the descrambler output, the far-end
       blocks in far-end mode); see the row above
     - run
   * - Scrambler and descrambler G(x) = 1 + x^39 + x^58
     - every test (line monitor, far-end transmitter)
     - none
     - run
   * - Block lock from any of the 66 bit offsets
     - top_gw10_lock; every test at a random offset
     - cg_event lock_gain
     - run
   * - Lock loss, 16 invalid headers in a 64-block window
     - top_gw10_ber
     - cg_event lock_loss, err_sh
     - run
   * - hi_ber with BER_THRESH and BER_TIMER
     - top_gw10_ber
     - cg_event hi_ber_set, hi_ber_clear
     - run
   * - Loss of signal
     - top_gw10_lock
     - cg_event los
     - run
   * - Payload errors, RX FCS and PHY errors; bad frames dropped, or delivered with their
       status when MAC_CTRL.DELIVER_BAD
     - top_gw10_ber
     - cg_event err_payload, rx_fcs_err
     - run
   * - Near-end PCS loopback
     - top_gw10_pcs_loopback
     - none
     - run
   * - Rate adapter at +-100 ppm, idle insertion and deletion
     - top_gw10_ppm
     - cg_event ppm_plus, ppm_minus
     - run
   * - Link fault (local and remote) after errors
     - top_gw10_ber, top_gw10_lock (recovery)
     - none
     - run (by effect)
   * - Reset under traffic, every domain together and each domain alone
     - top_gw10_reset, top_gw10_reset_host, top_gw10_reset_core, top_gw10_reset_txpma,
       top_gw10_reset_rxpma, top_sp10_reset_txpma, top_sp10_reset_rxpma
     - cg_event reset_under_traffic
     - run
   * - Host back-pressure (TX gaps, RX TREADY)
     - random, scapy, reset, PCS loopback
     - cg_event tx_backpressure, rx_backpressure
     - run
   * - Registers: every register and field of the SystemRDL map (reset values, access,
       PSLVERR, lock, planned registers), PSTRB, interrupts
     - top_gw10_regs, top_sp10_regs
     - none
     - run
   * - Counters against the model (TX_FRAMES, TX_BYTES, TXQ drops, RX_OK, RX_FCS_ERR,
       RX_DROP_FILTER)
     - loopback, scapy, random, reset, PCS loopback, ppm
     - none
     - run
   * - Throughput at 25G, TX and RX at once
     - top_gw25_throughput
     - none
     - run
   * - Sensor-port configuration
     - top_sp10_*
     - none
     - run
   * - Express start latency target (40 core cycles)
     - top_gw25_express_start
     - none
     - run, pass (worst 27 cycles, one preemptable frame at addFragSize 0, MAC merge
       section); the derived worst cases are not measured
   * - Cut-through latency target (32 core cycles)
     - top_gw25_ct_latency, top_gw10_ct_latency, top_sp10_ct_latency
     - none
     - run, pass (README, "Measured results")
   * - Preemption, MAC merge, verify and respond
     - txfr_mpkt, txmm_*, rxmac_mpkt_*, top_*_mm_*, top_*_preempt_*
     - none
     - run; unit tests pass but rxmac_mpkt_errors, 8 of 13 top-level tests pass (MAC merge
       section)
   * - 802.1Qbv gate control, 802.1Qav shapers
     - txsel_* (unit bench: gates, change, extension, guard band over whole windows,
       shaper rates with and without a schedule, hold, reset, time step, overrun, rate),
       top_*_tas, top_*_tas_window (frame-window checker), top_*_tas_hold, top_*_cbs,
       top_*_regs
     - vg_txsel_top_chk
     - run
   * - PAUSE and PFC response: MAC control decode, acted-on rules, quanta timers, class
       map (RX MAC, vg_rxmac_fc)
     - rxmac_fc_pause, rxmac_fc_pfc (unit bench); top-level tests not in this list yet
     - vg_rxmac_fc_chk
     - run (unit)
   * - PAUSE and PFC generation: XOFF/XON hysteresis, PAUSE and PFC frames, refresh,
       software request, the merge's MAC control source (vg_txmm_fcgen)
     - txmm_fc_pause, txmm_fc_pfc, txmm_fc_preempt (unit bench)
     - vg_txmm_fcgen_chk, vg_txmm_top_chk
     - run (unit)
   * - Length/Type check (VG_RX_STAT_LEN_ERR) and MAC_CTRL status
     - rxmac_lencheck; every RX MAC unit test through the model
     - vg_rxmac_fc_chk
     - run (unit)
   * - PAUSE and PFC response at the top level: pause length against quanta x 8 cycles,
       zero release, refresh, per-priority independence, frames not acted on
     - top_*_fc_rx_pause, top_*_fc_rx_pfc, top_gw10_fc_rx_ignore
     - vg_cg_fsp pause_acted, pfc_acted, ctrl_not_acted, ctrl_unsup
     - run (statistics check failing)
   * - PAUSE and PFC generation at the top level: XOFF/XON at the thresholds, refresh,
       software request, no RX frame lost
     - top_gw10_fc_tx_xoff (PFC), top_gw25_fc_tx_xoff (PAUSE)
     - vg_cg_fsp xoff_sent, xon_sent, refresh_sent, sw_request
     - run (statistics check failing)
   * - Receive errors, RX status, Length/Type check
     - top_*_rx_errors, top_gw10_len_check
     - vg_cg_rx_err, vg_cg_fsp len_err_drop, local_fault
     - run (statistics check failing)
   * - Statistics counters, every index, through the window; snapshot, clear-on-read,
       clear; update rate at 64-octet line rate
     - every test calling check_stats; top_*_stat_rate, top_*_stat_snapshot
     - vg_cg_fsp snapshot, clear_on_read, stat_clear
     - run (failing: see "Flow control, statistics and power at the top level")
   * - Clock gating and wake; quiesce with traffic, with a PFC pause, with wake events
     - top_*_pwr_gate_wake, top_*_pwr_quiesce_traffic, top_gw10_pwr_quiesce_pfc,
       top_gw10_pwr_quiesce_wake
     - vg_cg_fsp quiesce_accept, deny_*, wake_rx, wake_reg, all_gated
     - run (failing), top_gw10_pwr_quiesce_pfc not run
   * - PTP clock: set, read latch, increment, adjust, frequency trim (time-stamp unit)
     - top_*_ptp_time, top_*_ptp_trim
     - none
     - run
   * - PTP clock disabled (PTP_CTRL.EN low)
     - top_gw10_ptp_clkoff, top_gw25_ptp_clkoff
     - none
     - run
   * - PPS and periodic output, capture input and FIFO, their interrupt causes
     - top_*_ptp_pps, top_*_ptp_capture
     - none
     - run
   * - TX two-step completions on m_axis_ts_*, TS_AVAIL
     - top_*_ptp_txts
     - none
     - run
   * - RX timestamps in TUSER, TX delay measured at every gearbox phase
     - top_*_ts_sweep
     - none
     - run
   * - One-step Sync (originTimestamp and correctionField rewrite, FCS recomputed)
     - top_*_ptp_onestep, txfr_onestep, txfr_onestep_mpkt
     - none
     - run
   * - Error completion of a requesting frame dropped on a link fault
     - top_*_ptp_errcpl
     - none
     - run
   * - Error completion of a requesting frame the queue manager discards
     - top_*_ptp_errcpl_q, top_*_ptp_txts
     - vg_tsu_errq_chk, vg_txq_wr_chk
     - run
   * - Completions held to the frame end: frames ended in error on the line (code 2),
       lost preempted frames (code 5), frame-end order with preemption
     - unit: tsu_smoke, tsu_smoke_10g; top level: top_*_ptp_errcpl_ct,
       top_*_ptp_errcpl_mm, check_ts_completions in every top-level test
     - vg_tsu_top_chk, vg_tsu_errq_chk, vg_txfr_end_chk
     - run
   * - Aborts (code 4)
     - none
     - none
     - cannot occur (the architecture, "Completions with an error status")
   * - Statistics (RMON, IEEE 802.3 Clause 30, per class, drops)
     - unit: stat_rate, stat_clear; top level: check_stats (every counter against the
       model, through the window) in loopback, random, Scapy, tail-drop and the flow
       control, statistics, receive-error and power tests; top_*_stat_rate,
       top_*_stat_snapshot
     - vg_cg_fsp
     - run
   * - Clock gating, quiesce, wake
     - pwr_* unit tests; top_*_idle_gate, top_gw25_quiesce_time, top_*_pwr_quiesce_*,
       top_*_pwr_gate_wake, top_*_tas_gate*
     - vg_cg_fsp
     - run (quiesce with mid-frame traffic known failing, README)
   * - Ordered sets during idle deletion and insertion at +-100 ppm
     - top_gw10_ppm_os
     - cg_block_rx, cg_event ppm_plus, ppm_minus
     - run
   * - Loss of lock or hi_ber during reassembly
     - top_gw10_mm_lock (lock loss); rxmac_mpkt_errors (rs_fault_i)
     - none
     - run, top_gw10_mm_lock passes
   * - Line and branch coverage of the RTL
     - every test of ``make test``, built with ``make COVERAGE=1 test``; ``make coverage``
     - covergroup bins and checker cover properties never hit, from the same data
     - run (Code coverage section)

Measured results
================

``make sim`` (gateway configuration, 25G clocks, SerDes loopback, TX and RX at once, no
host back-pressure, TX_IPG 12). Line utilisation counts frames, preamble and the 12-octet
average gap against 8 octets per core cycle from the first /S/ to the last /T/; the test
fails below 99.5 % on the line or 99 % of the line rate on host RX.

=======  ======  ===========  ==============  ==============  ==============  =========
octets   frames  line util.   TX frames/cyc.  RX frames/cyc.  line rate       gap avg
=======  ======  ===========  ==============  ==============  ==============  =========
64       240     100.02 %     0.09526         0.09526         0.09524         12.00
65       240     100.06 %     0.09417         0.09406         0.09412         11.99
66       240     100.06 %     0.09308         0.09303         0.09302         11.99
127      160     100.02 %     0.05443         0.05441         0.05442         11.99
256      100     100.01 %     0.02899         0.02898         0.02899         12.00
1518     24      100.01 %     0.00520         0.00520         0.00520         11.91
9216     6       100.02 %     0.00087         0.00087         0.00087         12.00
=======  ======  ===========  ==============  ==============  ==============  =========

Utilisation slightly above 100 % comes from the deficit idle count: gaps of 9 to 15
octets average 12 only over many frames.

PTP figures
===========

Measured by the PTP tests (``make test-<name>``), against the bounds of the time-stamp unit
page; error = the model's time minus the design's.

=========================================  ========================  =====================
figure (bound)                             10G (6.4 ns increment)    25G (2.56 ns)
=========================================  ========================  =====================
capture, true - captured                   0.45 .. 7.01 ns           0.01 .. 3.44 ns
(-1 increment, 1 increment + 1 ns)         top_gw10_ptp_capture;     top_gw25_ptp_capture
                                           sensor 0.34 .. 7.34 ns
PPS and periodic rise after the edge       0.40 .. 6.40 ns           0.00 .. 2.40 ns
time (0 to 1 increment)                    top_gw10_ptp_pps;         top_gw25_ptp_pps
                                           sensor 0.40 .. 6.40 ns
TX completion with PTP_EGRESS_LAT 0, time  0.07 .. 0.97 ns           0.03 .. 0.91 ns
before the PMA (the TX delay measured;     top_gw10_ptp_txts;        top_gw25_ptp_txts
spread within 1 ns + 1 bit)                sensor 0.07 .. 0.97 ns
TX completion, model minus design, every   0.07 .. 1.01 ns           -0.02 .. 0.95 ns
gearbox phase, two start-ups, +-100 ppm    top_gw10_ts_sweep;        top_gw25_ts_sweep
far end (one core period: 6.4 / 2.56 ns)   sensor 0.07 .. 0.98 ns
RX TUSER time, model minus design, RX bit  -3.00 .. 4.10 ns          -1.18 .. 2.09 ns
delays of both parities through slips,     top_gw10_ts_sweep;        top_gw25_ts_sweep
+-100 ppm (one core period + 1 ns)         sensor -3.06 .. 4.17 ns
one-step originTimestamp plus the          -0.006 .. -0.003 ns       -0.002 .. -0.001 ns
correctionField fraction, model minus      top_gw10_ptp_onestep;     top_gw25_ptp_onestep
design (one core period)                   sensor -0.006..-0.003 ns
PTP_TIME_NS sample, core cycles after the  at most 7                 at most 10
start of the read access                   top_gw10_ptp_time         top_gw25_ptp_time
cut-through completion, codes 0 and 2      worst 0.994 ns            worst 0.958 ns
(/E/), largest absolute error (1 ns +      top_gw10_ptp_errcpl_ct;   top_gw25_ptp_errcpl_ct
1/64 increment)                            sensor 0.994 ns
=========================================  ========================  =====================

The TX figures come from one start-up of the link per run; the TX delay is measured by
the PCS transmitter at every start (the unit page, "TX delay measurement"), but other
start-ups and FIFO recentres were not run. The RX figures spread over about one core
period: the synchronizer phase of the block tags (+-1/2 core cycle) and the dropped
fraction of a ns. The rate measured
from the trim probes is limited by their 1 ns resolution (7.8 ppm at 10G, 19.4 ppm at 25G
over 40,000 cycles); trims below that are checked only for keeping every probe exact.

Throughput with mixed sizes, cut-through throughput and host stalls, reserves
=============================================================================

Top-level tests of the TX queue manager and the shared packet buffers
(``dv/tests/top/top.mk``, ``TOP_TESTS_BUF``; ``make test-<name>``):

===========================  ===========  ================================================
test                         config       content
===========================  ===========  ================================================
top_gw25_mixed_throughput    gateway 25G  one burst of 320 frames of random size (30 % of
                                          64..127, 30 % of 128..1518, 40 % of 1519..9216
                                          octets; ``vg_tput_item``), random TX classes and
                                          PCPs (every TX and RX class queue busy), queued
                                          at once, no host RX back-pressure; measured in
                                          steady state, from the first frame end after
                                          the TX buffer is three quarters full to the end
                                          of the burst: TX line utilisation from the
                                          window's first /S/ to its last /T/ and RX
                                          utilisation at the RX MAC's beat stream (probe),
                                          each against the line rate with the 12-octet
                                          average gap; fails below 99.5 % (the window ends
                                          add at most one cycle and 3 octets of gap
                                          rounding), on any loss or RX tail drop. Measured
                                          from the burst's first /S/ instead, a run gave
                                          99.03 %: while the host's lead over the line is
                                          still short, a store-and-forward frame larger
                                          than that lead leaves the line idle until it is
                                          stored
top_gw25_ct_throughput       gateway 25G  ``top_gw25_throughput`` with every class
                                          cut-through (start word 2), host at full rate:
                                          the same line-rate limits, ``TXQ_CT_ERR``
                                          unchanged (no underrun)
top_sp10_ct_throughput       sensor 10G   the same (maximum frame 1518: with 9216 a
                                          cut-through class waits for the whole 4 KB
                                          buffer at each frame, a documented limit)
top_gw10_ct_close            gateway 10G  24 cut-through frames of 1000..1514 octets,
                                          alternately stalled (600..1000 host cycles)
                                          after TLAST, when the writer has closed the frame
                                          while it is still on the line (must leave intact,
                                          no count), or before the last beat (the line runs
                                          dry before the close: /E/, bad FCS, one count in
                                          ``TXQ_CT_ERR``)
top_sp10_ct_close            sensor 10G   the same
top_gw10_reserve             gateway 10G  300 random frames of every class, TX quota 64
                                          and reserve 16 cells per class (quotas add up to
                                          twice the buffer: the buffer fills and the
                                          reserves decide), RX quota 31 and reserve 15
                                          with 95 % host RX back-pressure (tail drops);
                                          in every core cycle, per buffer, free cells at
                                          least the classes' unused reserves; every cell
                                          free after the drain; scoreboards and counters
top_sp10_reserve             sensor 10G   the same with 2 classes: TX 64/16, RX 20/10
                                          cells, frames up to 1220 octets
===========================  ===========  ================================================

``s_axis_tx_class_ready_o`` is connected in the testbench (``vg_axis_tx_if.class_ready``)
and checked by ``top_gw25_admit``, ``top_gw10_admit`` and ``top_sp10_admit`` against the
reference model's room of every class (``vg_ref_model::tx_class_room``) after every fill
frame has settled (64 core cycles), while class H is full, after the discards and after
the drain; where the room differs within the cells the preemptable engine may have read
ahead of the held head frame (10 words) the bit is not checked.

Status (runs of ``make test-<name>`` on this tree):

=============================  ======  ==================================================
test                           result  figures
=============================  ======  ==================================================
top_gw25_mixed_throughput      pass    320 frames (105 short, 102 standard, 113 jumbo,
                                       mean 2,556.7 octets); steady-state window of 274
                                       frames: TX line utilisation 100.00 % over 85,612
                                       core cycles (gap average 11.99, minimum 9), RX
                                       100.00 % over 85,613; no tail drop
top_gw25_ct_throughput         pass    64..9216 octets at 99.98 to 100.06 % line
                                       utilisation, host RX at the line rate,
                                       ``TXQ_CT_ERR`` +0
top_sp10_ct_throughput         pass    64..1518 octets at 99.98 to 100.05 %,
                                       ``TXQ_CT_ERR`` +0
top_gw10_ct_close              pass    12 frames stalled after the close, 12 intact; 12
                                       stalled before, 12 errored; ``TXQ_CT_ERR`` +12
top_sp10_ct_close              pass    as above
top_gw10_reserve               pass    34,179 cycles checked: a class below its reserve
                                       in every one, only reserved TX cells free in
                                       2,265; ``RX_DROP_TAIL`` +88; every cell free at
                                       the end
top_sp10_reserve               pass    34,575 cycles checked: a class below its reserve
                                       in 32,507, only reserved TX cells free in 667;
                                       ``RX_DROP_TAIL`` +195; every cell free at the end.
                                       It failed while the model's lower bound on a
                                       class's RX cells counted the frames it had left
                                       open (they may have been dropped)
top_gw25_admit                 pass    407 class-ready checks, 1 open
top_gw10_admit                 pass    424 class-ready checks
top_sp10_admit                 pass    8 class-ready checks, 4 open
=============================  ======  ==================================================

Known failures
==============

The tests listed in ``dv/tests/known_failures.txt``, each for the reason given there and
in the README's known issues. ``top_sp10_ct_latency`` and ``top_sp10_admit`` (frames cut
short at 56 octets with ``TXQ_CT_START`` = 1: the buffer's read engine waited for the
next cell's first word before reading a cell's last word, one word time behind a writer
at exactly the line rate) and ``buf_sp_rx_abort`` (see the buffer's unit tests) pass now
and are off the list. ``top_gw10_ppm_os``, listed here before, passes since the
rate adapter keeps every lone ordered set and deletes only whole idle columns next to
them.

Showing that the checks can fail
================================

Two one-line faults were applied to copies of RTL files (the product files unchanged) and
``top_gw10_loopback`` was run against each:

* host RX unpacker, bytes 0 and 1 swapped on the TLAST beat: the host RX scoreboard fails
  ("unexpected or corrupted frame ... first difference at octet 64");
* TX framer, octets 4 and 5 of every middle data word swapped: the line monitor reports
  bad FCS on the line and the line scoreboard fails.

Two more deliberate test bugs, each applied to a copy of ``vg_rxcb_commit.v`` and run
against ``top_gw10_random``:

* frames whose length is 100 modulo 128 silently aborted instead of committed (a dropped
  frame): the host RX scoreboard fails ("missing or reordered ... arrived before" the
  dropped frame), and the classifier's checker reports frames left unresolved;
* class 6 frames stored in the class 5 queue (their descriptor keeps class 6): the test
  passes. Per-class order and TDEST are unchanged; only the strict priority between
  classes toward the host changes, and the scoreboards do not check the order between
  classes. The directed test ``top_gw10_prio`` does, and fails on this fault
  (``RX_QBYTES`` of classes 5 and 6 wrong, a class-6 frame after a class-5 frame); this
  run was made before the RX read side's pop decision was tied to the host FIFO level.

Three one-line faults in copies of the time-stamp unit's files were run against the PTP
tests of the gateway configuration at 10G, built without the bound checkers so that the
tests' own checks had to find them (with the checkers, the first fault also stops on the
unit checker's pulse-width assertion):

* pulse width one cycle longer than PTP_PPS_WIDTH: ``top_gw10_ptp_pps`` fails ("PPS high
  2 cycles, expected 1", and for every width);
* capture corrected by 1 increment instead of 2 (every capture one increment late):
  ``top_gw10_ptp_capture`` fails on its first capture against the model anchored by the
  PPS rise (6 ns off), and ``top_gw10_ptp_pps`` fails (the rise one cycle early against
  the model fitted by captures); ``top_gw10_ptp_time`` passes, since its set cycle is
  fitted by captures and its checks are relative;
* adjust remainder one nanosecond too large: ``top_gw10_ptp_time`` fails on the first
  adjust (0.8 ns from the model, exact comparison).

Shared packet buffer unit tests
===============================

``dv/tests/buf`` (fragment ``buf.mk``) tests ``vg_buf_top`` alone, class-based, from the
architecture's "Shared packet buffer" sections and the buffer's unit page. One build per
shape: ``gw_tx`` (64 KB, 256-byte cells, 8 queues, one write context, cut-through, two
engines: the TX queue manager's buffer), ``gw_rx`` (the same geometry, two write
contexts, one engine: the RX buffer), ``sp_tx`` and ``sp_rx`` (4 KB, 64-byte cells, 2
queues). Tests ``buf_<shape>_<kind>`` (``make test-buf_<shape>_<kind>``), one seed each:

* ``random``: frames of 1 word up to the buffer size on every queue (70 % of at most two
  cells, 1 % of exactly the buffer size), 6 % aborts, on cut-through builds 35 % opened
  early (at word 1 to 15) with 6 % writer aborts of open frames and engine drops
  (``rd_drop_i``, 8 per mille per cycle of an open frame being read); two contexts
  interleave word by word; write gaps 0 to 30 %, read back-pressure 10 or 50 %; one phase
  with the engines stopped so that the buffer fills;
* ``full``: the buffer filled to no free cell with the engines stopped
  (``sts_free_cells_o`` 0, writer waiting), then drained; three frames of exactly the
  buffer size; one more written whole with the engines stopped, then read back;
* ``quota``: four rounds of random quotas, reserves (summing to at most the cell count) and
  room sizes, each with the engines stopped for 2,500 cycles, then drained;
* ``reset``: the reset asserted three times at random points under traffic;
* ``abort`` (RX shapes): both contexts write frames of more than half the buffer, so that
  the two frames in progress fill it; each writer gives up after 40 cycles with an abort
  word, often right after the other context's abort;
* ``pace`` (TX shapes, ``buf_gw_tx_pace``, ``buf_sp_tx_pace``): cut-through frames opened
  at their first word, written at one word per 4 cycles (a writer at the sensor-port line
  rate) into one queue and read by one engine without back-pressure; every word after a
  frame's first must leave the engine within 5 cycles of its write (an open frame is
  read no further than written, with no other wait, also across cell boundaries);
* ``stream`` (TX shapes, ``buf_gw_tx_stream``, ``buf_sp_tx_stream``): 400 stored frames of
  1 word up to 24 cells (40 % of at most two cells) on every queue, written without gaps,
  popped by both engines as soon as they are ready, each engine read as the TX queue
  manager's engine reads (one 64-bit beat per cycle, the word taken with its fourth beat:
  both engines stream at the line rate at once); no cycle inside a stored frame may find
  the reader without the frame's next word (the output never has a gap inside a frame, a
  stored frame is sent whole).

The model (``buf_model.svh``) gives every cell one owner: free, a frame being written (its
context), a frame queued (its queue, open or complete) or a frame being read (its engine).
A frame being read releases each cell when its last word is read, and an engine reads at
most 8 words ahead of what it delivered (its prefetch buffer, unit page), so the model
knows the cells of such a frame within bounds. Checked every cycle: ``sts_free_cells_o``
and ``sts_q_cells_o`` within the bounds of the last 4 cycles (exact when nothing is being
read), ``sts_q_frames_o`` and ``sts_q_bytes_o``, ``q_nonempty_o`` never high for an empty
queue and high within 5 cycles for a queue that stays non-empty, ``q_head_desc_o``,
``q_head_open_o``, ``q_room_o`` against the room rule (high only if the rule held in one
of the last 3 cycles: an allocation lowers it within 2; low only if it failed in one of
the last 4), every allocation against the quota and reserve rules and the free count, a
context ready within 8 cycles whenever the rules surely allow its next word, an abort word
taken in the first write slot after it is on the port (two cycles without ready fail; the
count restarts when the writer turns a waiting data word into an abort word), no
``evt_underflow_o``; on the read side
every word against the words written (never a word not yet written, ``rd_sof_o``,
``rd_eof_o``, ``rd_err_o`` only as the one last word of a popped frame its writer aborted,
the provisional descriptor until the last word of a frame popped while open and the final
one on that word); after the drain and after each reset, every cell free and every queue
empty. The bound checkers of ``dv/assert/buf`` run too.

Before the buffer has the write-context, cut-through and admission ports, the build
connects the store-and-forward port list (``VG_BUF_NEW_PORTS`` undefined): ``full`` and
``reset`` of the TX shapes run without cut-through, and every test that needs the new
ports fails at its start. With two write contexts the random and reset tests keep frames
to half the buffer (two larger frames at once can only end as aborts); ``full`` writes its
frames of the buffer size from one context.

Status on the buffer with write contexts, admission and cut-through (``make
test-buf_<shape>_<kind>``): ``full`` passes on all four shapes, ``quota`` on both RX
shapes, ``reset`` on ``gw_rx``. The six TX-shape ``random``, ``quota`` and ``reset`` tests
fail on the descriptor of a frame popped while open (``rd_desc_o`` final before the last
word; the buffer's own ``a_rd_desc_const`` stops the run); on a copy with that checker
property removed and the model accepting either descriptor there, all six pass.
``buf_sp_rx_abort`` once failed with "context 1 not ready for 3 cycles" after the other
context's abort: a trace showed the context's data word waiting 2 cycles for a cell (the
admission's pipelined unreserved count had not yet seen the other context's splice) and
then, given up by the writer, turned into an abort word that the buffer took in its first
write slot. The model's wait count ran on across the change of word; it now restarts, and
the abort-word bound is the exact one (no write slot missed). The RTL keeps the
architecture's promise; both abort tests pass. The same runs found, and the model now follows, the unit
page's rules for a frame that alone holds its queue's quota (its later words are taken,
not stored, and it ends as an abort), the 8-word read-ahead of each engine, and
``wr_ready_o`` depending on the word on the port.

Formal: free-cell list
======================

``dv/formal/buf_link.sby`` proves ``vg_buf_link`` by k-induction (SymbiYosys, bitwuzla) in
its smallest size (16 cells), in the harness ``vg_buf_link_prf.sv``: the harness plays the
rest of the buffer (allocations in free-list slots while ``alloc_ok_o``, into one open frame
linked through port A, splice of that frame, commit, pushes of committed cells in any
order, port-B link writes to committed cells, random addresses on the shared read port)
and keeps its own record of the free cells and of the order of the free list.
Properties: the free count equals the number of free cells; an allocation takes a free
cell; the list from the head, followed for the free count, holds every free cell exactly
once; its last cell is the tail. Strengthening: the open frame is a chain of its own
cells, every cell has exactly one owner, the cell fetched ahead is the list's second. ``make formal`` runs it (task ``buf_link_c16``).
The same properties are concurrent assertions in the harness when it is not compiled for
the proof; ``make test-buf_link_prf`` runs them in Verilator with 64 cells and random
requests (fill, drain and mixed phases, a reset under traffic); it passes. A planted
fault on a copy of the module (an append that adds one cell too few to the count) made
``a_tail`` fire in that run.

Flow control unit tests
=======================

Benches of the RX MAC (``tb_rxmac``) and of the TX MAC merge (``tb_txmm``), each test with
its fixed seed (``make test-<name>``); expected values from the architecture's flow control
sections and the standards' frame layout (IEEE 802.3 Clause 31 and Annex 31B, IEEE 802.1Q
Clause 36), FCS by zlib, never from the RTL.

===================  ===============================================================  ======
test (make target)   content                                                          status
===================  ===============================================================  ======
rxmac_fc_pause       PAUSE to 01-80-C2-00-00-01 and to MAC_ADDR, reload before the    pass
                     end, zero release, bad FCS, another destination, 65..104
                     octets, tagged, unsupported opcodes, RX_PAUSE_EN off,
                     CTRL_DELIVER on and off, FCS strip; every cycle the paused
                     priorities against a replay of v x 8-cycle timers and
                     fc_pause_o against the class map; the eof flags and rx_drop_o
rxmac_fc_pfc         PFC with random vectors, times (0 included), RX_PFC_EN and       pass
                     FC_PRIO_CLASS changed while timers run: each priority on its
                     own timer; PAUSE while disabled; bad FCS
rxmac_lencheck       Length/Type lengths equal, below and above the data, padded      pass
                     minimum frames, 0, 1500, 1501..1535, tagged, bad FCS, strip:
                     LEN_ERR against the model (327 with, 273 without)
txmm_fc_pause        one RX class at a time moved around its XOFF/XON thresholds      pass
                     (random, some disabled): hysteresis, first XOFF and last XON,
                     pause_time FC_QUANTA[0] or 0, nothing while TX_EN is 0,
                     software requests, a refresh phase (intervals of FC_REFRESH x 8
                     cycles, none after XON); frames matched octet for octet
txmm_fc_pfc          the same in PFC mode with a random priority map: vector of the   pass
                     changed priorities, their quanta or 0, other fields 0,
                     refresh naming every priority in XOFF
txmm_fc_preempt      PFC frames while express and preemptable frames stream with      pass
                     preemption active: every MAC control frame between mPackets,
                     cutting preemptable frames (104 of 116 inside one), every
                     fragment rule checked
===================  ===============================================================  ======

The five earlier txmm tests and the nine earlier RX MAC tests pass with the generator idle
and the decode's new status bits predicted by the model.

Unit and common-cell tests
==========================

The fragments ``dv/tests/common``, ``dv/tests/pcs_tx``, ``dv/tests/pcs_rx`` and
``dv/tests/rxra`` hold the tests of the common cells and of the PCS and rate-adapter units;
their content is described in those units' pages. The rate adapter's tests count its
``evt_idle_ins_o``/``evt_idle_del_o`` columns in the testbench. The statistics unit's tests
are listed below.

Statistics unit
===============

Unit tests (``dv/tests/stat``, ``vg_stat_top`` with its bound checkers; expected counters
from ``stat_model``, written from the counting rules of the statistics unit page):

===================  ===============================================================  ======
test (make target)   content                                                          status
===================  ===============================================================  ======
stat_rate            40,000 core cycles at 25G clocks: a TX, an RX and an RX queue    pass
                     record every 8 to 11 cycles (flags and lengths drawn over
                     every counter and histogram bound), a TX queue discard in every
                     other cycle, merge, rate adapter and PCS events; window reads
                     of random counters, live and (second half) clear-on-read on
                     random banks, each between the model's value 48 cycles before
                     and at the answer; snapshots under traffic: all counters within
                     the model's bounds around the command, and (first half) the
                     counters of each record consistent (etherStatsPkts = bins +
                     runts, FramesTransmittedOK = class TX frames); then every
                     counter live and from a final snapshot exactly equal to the
                     model
stat_clear           the snapshot before any snapshot reads zero; clear-all keeps     pass
                     the snapshot and zeroes the live counters; clear-on-read of
                     every counter, then zero; length-error discards counted while
                     cfg_len_chk_drop_i; reset with updates in flight, then counting
                     resumes exactly
stat_port_evt        the port event vector (``stat_pevt_i``: port 22, 23, 24), the    pass
                     selector's overruns (class 32 + c) and the maximum-SDU discards
                     (TX queue reason 5: class 40 + c, not the port bank): one event
                     at a time with the unit idle before each, then all of them and
                     every class in one cycle, then 6,000 cycles of full-rate
                     traffic with them at random; after each phase every counter,
                     live and from a snapshot, exactly equal to the model
===================  ===============================================================  ======

Checkers (``dv/assert/stat``): window request and answer (one at a time, answered within
64 cycles), record spacing of frames of 64 octets or more, input FIFO overflow, event
accumulator overflow, sequencer slot and hold, read-modify-write consistency (a shadow of
every row: each write-back starts from the latest write of its row), one grant per cycle,
the snapshot RAM's one port.

Top level: the tests that checked the per-unit counters read the statistics counters
through the register window (``vg_env::rd_cnt``, the sums of ``vg_env::cnt_indices``;
TX_BYTES now counts a preempted frame without its mCRCs). Not written: a top-level test of
every counter against the reference model (the model's counters are not extended yet), and
the snapshot and clear-on-read at the top level.

MAC merge (frame preemption)
============================

Reference model
---------------

``dv/model/vg_mm_model.sv`` and ``dv/model/vg_mpacket.sv`` are the block's one
transaction-level model of the MAC Merge sublayer (IEEE 802.3 Clause 99, "MAC Merge
sublayer"), written from that clause and from "Interfaces of the TSN features" in the
architecture specification; the top-level environment and the three unit benches below
include the same two files. Its rules:

* mPacket formats and codes (Clause 99, "Start mPacket delimiter"): SMD-E 0xD5, SMD-V
  0x07, SMD-R 0x19, SMD-S0..3 0xE6 0x4C 0x7F 0xB3, SMD-C0..3 0x61 0x52 0x9E 0x2A, fragment
  count codes 0xE6 0x4C 0x7F 0xB3; a continuation has five 0x55, its SMD-C and its fragment
  count after /S/.
* Transmit: a preemptable frame is one START (SMD-S of its frame count, which advances by
  one per preemptable frame, modulo 4) and, when cut, CONT mPackets with the SMD-C of the
  same count and fragment counts 0, 1, 2, 3, 0, ... A fragment may end only when its mData
  has at least (1 + addFragSize) x 64 - 4 octets and the rest of the frame at least 60
  octets (so that the final fragment with its FCS has 64). Only an unfragmented START is
  padded. VERIFY and RESPOND are 60 zero octets and an mCRC.
* CRC (zlib ``crc32()`` through DPI-C, ``dv/dpi``): a non-final fragment ends with the
  mCRC, the CRC-32 of the frame's octets from the destination address to the end of that
  fragment XOR 0x0000FFFF on the value whose bits [7:0] are the first octet on the line
  (the architecture's ``VG_MCRC_XOR``); the final fragment ends with the frame's FCS.
* Receive: an SMD-S or SMD-C while the preemptable MAC is disabled, and an SMD-C with no
  frame open, are SMD errors (MACMergeFrameSmdErrorCount) and are discarded. An SMD-S while
  a frame is open, a wrong frame or fragment count, a fragment that ends with neither a
  good mCRC nor a good FCS (an unfragmented SMD-S frame included), an /E/ inside, a
  fragment under 64 octets with its CRC (a final continuation included), and a link fault
  (``rs_fault_i``, loss of block lock) while a frame is open discard the reassembly
  (MACMergeFrameAssErrorCount); the receiver ends it with the reassembly-error status.
  MACMergeFrameAssOkCount counts frames that needed reassembly and completed,
  MACMergeFragCountRx every SMD-C received while the preemptable MAC is enabled, whatever
  its outcome. An unfragmented SMD-S frame or an express frame under 64 octets is a runt.
  An unknown SMD value (six 0x55 and an unknown octet, or five 0x55, an SMD-C and an unknown
  fragment count) is a bad start, counted as an SMD error while the preemptable MAC is
  enabled (MACMergeFrameSmdErrorCount counts unknown SMD values). A VERIFY or RESPOND is good only
  as 60 zero octets with its mCRC, and raises its event only while the preemptable MAC is
  enabled; each good VERIFY is answered with one RESPOND. Where the standard leaves the
  choice open (which SMD-C are counted in MACMergeFragCountRx, an SMD-S mPacket with a bad
  CRC, verify events with the preemptable MAC disabled) the model follows the RX MAC unit
  page, "MAC merge receive".
* Transmit counters: MACMergeFragCountTx counts the continuations sent, MACMergeHoldCount
  each hold request raised.
* Verification: VERIFY every verify time until a RESPOND arrives (succeeded) or, after
  three without one, failed; the preemptable MAC fragments only when it is enabled,
  preemption is enabled, and verification succeeded or is disabled; otherwise preemptable
  frames leave whole in express format.

Not done: the cross-check of the model's mCRC against a published mPacket example. The
search of the available reference material found no published VERIFY, RESPOND or fragment
with its mCRC octets that could be cited by title and section; the mCRC convention above
(which octets the XOR 0x0000FFFF inverts) is therefore the architecture's and is not yet
confirmed against the standard. The TX framer agrees with it (``txfr_mpkt``).

Unit tests
----------

===================  ==============================================================  ======
test (make target)   content                                                         status
===================  ==============================================================  ======
txfr_mpkt            every mPacket kind through vg_txfr_top: EXPRESS, START (all     pass
                     four SMD-S, short ones padded), START and up to seven CONT
                     fragments (fragment counts wrapping) with express frames
                     between the fragments, fragment ends on and off beat
                     boundaries, VERIFY and RESPOND (60 zero octets, not padded),
                     /E/ on express and final fragments; octets, mCRC and final FCS
                     against the model, deficit idle count placement, counters
txfr_onestep         one-step Sync through vg_txfr_top against the bench's model:    pass
                     untagged and tagged Syncs with correctionField values for the
                     carries, two-step Syncs, Delay_Req, another EtherType, random
                     frames, back to back and with gaps, then one-step off; the
                     egress time from a stand-in 3 cycles after ``evt_sof_o`` with
                     fractions 0, 1, 0xFFFF and spread; octets and FCS (zlib)
txfr_onestep_mpkt    the txfr_mpkt mix with one-step on, half of the preemptable     pass
                     frames one-step Syncs of 62 to 700 octets sent as one START or
                     cut (first fragment of 64 octets or more) with express frames
                     between the fragments; START mCRC and final FCS over the
                     rewritten octets (MAC merge model), CONT unchanged
txmm_merge           vg_txmm_top (own bench ``dv/tests/txmm``), both inputs, random  pass
                     mixes, random and framer-like back-pressure, addFragSize 0..3,
                     then preemption off (express format); labels, fragment sizes,
                     counts and octets against the model; sts_verify_o DISABLED
txmm_points          preemption at every allowed point: express arrival swept over   pass
                     a 1514-octet frame; the fragment ends at once after the
                     minimum, never in the last 60 octets, every beat boundary used
txmm_hold            hold_req_i raised at random points: no preemptable beat from    pass
                     12 cycles after it to its release, express frames flow, the
                     held frame resumes; evt_mm_hold_o
txmm_verify_ok       verify handshake against the responder stub: SUCCEEDED,         pass
                     sts_tx_active_o, one evt_verify_done_o, fragmentation after;
                     one RESPOND per rx_verify_i pulse
txmm_verify_fail     no responder: three VERIFY one verify time apart, FAILED,       pass
                     preemptable frames in express format
rxmac_mpkt_good      vg_rxmac_top (bench ``tb_rxmac_mpkt``): good reassembly of 1    pass
                     to 7 fragments with express frames between them (context
                     bit), /S/ on lanes 0 and 4; counters
rxmac_mpkt_errors    each receive error above, rs_fault_i during a reassembly, a     pass
                     continuation cut before its CRC, stray /T/ and data octets
                     between fragments, a bad express FCS between fragments; then
                     the preemptable MAC disabled
rxmac_mpkt_verify    verify and respond events, damaged VERIFY/RESPOND ignored       pass
===================  ==============================================================  ======

The txmm and rxmac_mpkt benches connect the ports that "Interfaces of the TSN features" adds
to vg_txmm_top and vg_rxmac_top. Before those units had them, the benches were run against
the earlier RTL with the ports added as constant outputs (not committed): they ran to the
end and failed on the missing behaviour (no fragments, no context bit, no events). With
the RX MAC's verify and respond events connected to the TX MAC merge at the top level, all
thirteen MAC merge top-level tests pass (before that connection, verification ended in
FAILED in loopback and no RESPOND answered the far end's VERIFY). The 21 earlier top-level
tests pass with the extended monitor, far-end transmitter and environment.

Observed: an express frame becomes eligible only every other cycle, so about half of the
174 beat boundaries from 64 to 1448 octets end a first fragment themselves; on the
integrated design 99 did at 10G (``make test-top_gw10_preempt_points``, seed 308) and 98 at
25G (``make test-top_gw25_preempt_points``, seed 309), none more than 16 octets from one that
did. On the earlier RTL, in a 25G run with extra trials aimed at the missing boundaries, no
express arrival ended a first fragment at 504 to 520 or at 632 to 648 octets (496, 528,
624 and 656 did). The express frame's first beat shares the packet buffer's read slots
with the preemptable engine's cell refills, which is the likely cause; the express start
latency stays within its target at those offsets (below). The top-level check therefore
counts a boundary as used when one within 16 octets is; the unit test ``txmm_points``
reaches every boundary exactly (174 of 174).

Measured by ``make test-top_gw25_express_start`` (gateway, 25G clocks, seed 311, integrated
design): 217 trials reaching 101 distinct offsets over 0..195 cycles of the preemptable
frame (the packet buffer commits in alternate cycles, so the express class becomes eligible
only every other cycle; no offset is more than one cycle from one that was hit); express
start worst 27 core cycles (at offset 165), mean 18.11, against the specification's 40
(pass); the same worst case at ``tx_pma_data_o`` 35 core cycles. One preemptable frame on
an idle line does not produce the worst cases of the TX MAC merge page ("Express-start
budget": an mPacket with no allowed cut, a padded frame ahead, a MAC control frame), which
no test of the suite measures. On the earlier RTL (before
the integration) the same test measured worst 24, mean 17.94, and 38 at
``tx_pma_data_o``.

Shaping, scheduling and preemption under the users' parameters
==============================================================

Written from IEEE 802.1Q ("Credit-based shaper algorithm", 8.6.8.2; "Enhancements for
scheduled traffic", 8.6.9; the frame preemption parameters of 12.30.1), IEEE 802.3
Clause 99 (MAC Merge sublayer, verify state diagram), the Linux ``tc cbs`` manual page
(sendslope = idleslope - port rate, hicredit from the maximum interference size of IEEE
802.1Q Annex L, locredit = maxFrameSize x sendslope / port rate) and the unit pages of the
selector and the MAC merge; never from the RTL. The shapers, schedules and MAC merge
settings are the values users' tools compute, not values that suit the implementation.

Models
------

* ``dv/model/vg_cbs_model.sv``: one credit-based shaper. The credit falls at sendSlope
  while a frame of the class is on the line (with preamble, SFD and the gap after it), rises
  at idleSlope while a frame waits, is reset to zero when no frame waits (a negative credit
  rises to zero), is held while the class's gate is closed, and stays within [loCredit,
  hiCredit] on the curve (the octets cut off at each limit are counted, so a test can show
  that it reached them). Under a schedule idleSlope is operIdleSlope x OperCycleTime /
  GateOpenTime. Static helpers give tc cbs's sendslope, hicredit (Annex L: class A behind
  the largest lower-priority frame; class B and below the octets the port sends while the
  higher shaped classes interfere) and locredit.
* ``dv/tests/txsel/txsel_cbs_track.svh``: the model advanced cycle by cycle on the unit
  bench's modelled line. At every shaped frame's start on the line the model's credit must
  be zero or more (less 4 cycles of idleSlope, the selector's credit steps, or one 8-octet
  line beat, whichever is more); for the
  highest shaped class without a schedule every engine-ready cycle in which the class has
  been eligible in the model for 8 cycles (the pick pipeline of the unit page) must pop it,
  so that its frames start at the model's earliest start (the line's next free octet, or
  that plus the pick and pop-to-line latency on an idle line).
* ``dv/tests/txsel/txsel_qm_mm.svh``: the unit bench's line with a MAC merge: an express
  frame cuts the preemptable frame on the line at its next allowed cut (Clause 99: at least
  64 x (1 + addFragSize) data octets per fragment in whole beats, at least 60 after the
  cut; mCRC, gap, then the express frame, then the continuation with its 8-octet preamble
  and SMD-C), and the merge's status toward the selector (busy, yield octets) is driven from
  it.
* ``dv/model/vg_ref_model.sv``, ``vg_mac_cfg.sv``: the classes' maximum SDU (TXQ_MAX_SDU);
  a frame over it is dropped with its own reason and counted per class.

Unit tests of the selector (``make test-<name>``)
-------------------------------------------------

=========================  ================================================================
test                       what it checks
=========================  ================================================================
txsel_cbs_tc_mix,          four shapers (classes 7, 6, 5, 4 at 25, 20, 15, 10 % of the port
_64, _1522, _mix_10g,      rate, hicredit and locredit from the tc cbs formulas) over an
_64_10g                    unshaped class that always has frames, shaped frames 64..1522 at
                           random, all 64 or all 1522 octets: each class's share of line time
                           within 0.5 % of idleSlope / portTransmitRate over a window long
                           enough that a swing of the credit over its whole range moves the
                           share by at most 0.25 %; every shaped start against the credit
                           model; the highest class at the model's earliest start
txsel_cbs_tc1_mix,         one shaper (class 6 at 40 %), random sizes; 1522 octets at 10G
_tc1_1522_10g
txsel_cbs_tc_sched,        the same under a schedule of 20 us (50 us at 10G) with the shaped
_tc1_sched, _sched_10g     classes open 14 of 20 parts, shares x 0.6: the share of
                           operIdleSlope over whole cycles, every start against the model
txsel_sp_cbs_tc_mix, _64,  one shaper (class 1 at 40 %) in the sensor-port parameters
_1522, _sched
txsel_cbs_clamp, _10g,     a small hicredit (200, 600, 1000 octets) behind a 9000-octet
txsel_sp_cbs_clamp         blocking frame of the unshaped class: after the block the class
                           sends only what hicredit allows, frame by frame against the model;
                           then shaped 9000-octet frames whose debt the loCredit limit cuts;
                           the model must have cut credit at both limits
txsel_guard_edge, _10g,    one frame waiting for a window of 1000, 1037 and 1111 ns (at 10G
txsel_sp_guard_edge        2.5 times as long), swept in 1-octet steps over the 86 lengths
                           around the guard band's boundary: every frame sent satisfies the
                           unit page's promise to the octet (line octets of the time from
                           its pop to the close >= frame + 24 + 192 + 3), and a frame that
                           fits with the largest decision age the page allows is sent
txsel_guard_pre, _10g      preemptable frames keep the line busy; express class 6 is open
                           300 ns (937 line octets) per 5 us cycle: an express frame in every
                           window, every frame and fragment inside its class's window on the
                           line model with preemption (random addFragSize)
txsel_hold_adv, _10g       random holdAdvance and releaseAdvance in core cycles: hold_o rises
                           holdAdvance before each Set-And-Hold-MAC entry and falls
                           releaseAdvance before each Set-And-Release-MAC entry (4-cycle lag),
                           no preemptable pop while it is high; with preemption not active
                           preemptable classes are popped inside the hold windows
txsel_step_rand, _10g,     a random list with a base time 1..4 s in the past; 14 steps of
txsel_sp_step_rand         1 ns to 1 s either way at random points: from the next entry start
                           after each step the gates are those of the cycle position of the
                           new time, every pop inside its window, one restep event per step;
                           a pending change recomputed from the new time after a step
                           (TAS_CHANGE_* exact) and switched then
txsel_chg_mult, _10g,      with the PTP time held over the request: T0 - base exactly a
txsel_sp_chg_mult          multiple of the cycle time, one ns less and one ns more (change
                           times T0, T0 + 1, T0 - 1 + cycle, exact), ConfigChangeError for
                           each past base while a schedule runs; a future base exactly at a
                           cycle start of the running list with its extension, and one ns
                           after one (extended by that ns); gates against the model in every
                           cycle
txsel_ovr_stat, _10g       per-class overrun events (stat_ovr_valid_o, stat_ovr_class_o)
                           against the line model for classes 3 and 5 after line stalls; MAC
                           control frames (class 7, line_kind control) across class 7's close
                           never counted; events against TAS_OVERRUNS and evt_tas_overrun_o
=========================  ================================================================

Unit tests of the MAC merge
---------------------------

``txmm_link_flap``: verification succeeds; the link fails (``link_ok_i`` low 200 cycles)
while the partner stops answering: one restart event, preemption off within 4 cycles, three
VERIFY mPackets after the link's return (the model's spacing, 1000 cycles allowed for the
frames they wait behind), FAILED, preemptable frames whole in express format; a second
failure with the partner answering: verification succeeds and fragmentation resumes.
``txmm_txen``: ``cfg_tx_en_i`` toggled in short bursts and in windows of 520 to 720
cycles under traffic from every source (express, preemptable with preemption active, MAC
control frames on request, VERIFY and RESPOND), with always-ready, random and framer-like
sinks: no first beat of a frame or mPacket but a CONT taken in a cycle after one with the
enable low (the checker's ``a_txen_first`` as well), no frame left open at either input or
the output at the end of a long window; three verification restarts inside a low window,
the VERIFY mPacket not sent while the enable is low and sent within 100 cycles of the
express input running empty after it rises (express frames go first by the grant order),
then SUCCEEDED.
``txmm_adv``: holdAdvance and releaseAdvance read back for both rates and every
addFragSize (ns = cycles at the rate's period rounded up; holdAdvance 8 cycles more per
addFragSize step, at least the fragment rules' worst case at the merge output, 8 x (2 +
addFragSize) + 3 cycles, and at most 16 more), the hold latency to the last preemptable
beat and the release latency to the first, measured over 40 holds, within them; the
selector outputs (busy, yield octets) bounded on every cycle of an open preemptable frame.

Top-level tests
---------------

=========================  ================================================================
test                       what it checks
=========================  ================================================================
top_gw25_cbs_tc,           the shapers through APB with the tc cbs values (gateway: four,
top_gw10_cbs_tc_1522,      random or 1522-octet frames; sensor-port: one at 40 %; one at 25G
top_sp10_cbs_tc,           with 64-octet frames); a feeder keeps every class two to three
top_gw25_cbs_tc1_64        frames deep from the buffer's per-queue cells: each shaped class's
                           share of line time on the TX line within 0.5 %, and the credit
                           model (started at the first frame, fed by the line's starts and
                           lengths) at each shaped /S/ at zero or more (allowance: 16 octets
                           of alignment and idle count, 64 cycles of idleSlope)
top_gw25_ct_sweep,         TXQ_CT_START 0..15 (0 acts as 1), frames alone on an idle line at
top_gw10_ct_sweep,         every host-clock phase; the model's figure is the threshold-1
top_sp10_ct_sweep          latency plus the host beats between the first word's last beat
                           and the opening word's last beat, or the buffer's write slots of
                           the extra words (2 core cycles each) where the host bus outruns
                           them (gateway at 10G): each frame within one core cycle
                           of the threshold-1 range plus that, and per threshold the mean over
                           two frames per phase within 0.75 cycles of the threshold-1 mean (one
                           start word off moves it by 3.1 cycles at 25G, 1.25 at 10G)
top_gw10_tas_step,         a random list with a base time 1..3 s in the past, random traffic,
top_gw25_tas_step,         the frame-window checker on; 10 adjusts of 1 ns to 1 s either way:
top_sp10_tas_step          every frame away from a step inside an open window at the cycle
                           position of its PTP time from the base, frames after every step,
                           statistics TAS_RESTEP = 10, no ConfigChangeError
top_gw10_tas_chg_mult,     the PTP clock set then stopped (time held): TAS_CHANGE_* exactly
top_gw25_tas_chg_mult,     T0, T0 + 1 ns and T0 - 1 ns + cycle for T0 - base a multiple of the
top_sp10_tas_chg_mult      cycle time, one ns less and one more; the switch once it runs
top_gw10_taprio_stats,     random maximum SDU per class, a third of the frames over it: per
top_gw25_taprio_stats,     class max-SDU drops (class bank 40 + c) and TXQ_DROP_LEN against
top_sp10_taprio_stats      the model, no overrun without a schedule, every counter of the
                           index against the model
top_gw10_mm_link_flap,     +far: verification succeeds, Local Fault ordered sets for 3000
top_gw25_mm_link_flap,     cycles while the far end stops answering: three VERIFYs (model),
top_sp10_mm_link_flap      FAILED, no START or CONT; a second failure with the far end
                           answering: succeeded, fragmentation again; MM_VERIFY_RESTART = 2
top_gw10_tas_guard_pre,    +far: express class open 400 ns (1000 ns at 10G) per cycle behind
top_gw25_tas_guard_pre,    streaming preemptable frames: an express frame in every window,
top_sp10_tas_guard_pre     inside it on the line; every mPacket by the MAC merge model
=========================  ================================================================

Not written: a top-level test of per-class transmission overruns (a stall of the line
after the guard band's decision needs a received PAUSE or a hold at a chosen point) and of
MAC control frames kept out of the class-7 class statistics (the unit test covers the
overrun events only); a top-level test of holdAdvance read back through MM_HOLD_ADVANCE;
the guard band's rule for a preemptable frame that the hold will cut before its close; a
MAC control frame charged as express in the guard band; the top-level shapers under a
running schedule. The guard band's boundary is checked to the octet on the safe side only:
its time sample's age (up to 8 cycles, the unit page's allowance) moves the decision by up
to 64 octets, which a test cannot see from outside.

Status (``make test-<name>``, on this tree with the selector of the selector branch at its
commit of the preemption-aware guard band and the registered dequeue request, and the MAC
merge of the MAC merge branch; earlier runs on the selector before the registered request
are named as such). Every failing test is in ``dv/tests/known_failures.txt`` with its
reason.

* Pass: ``txsel_chg_mult``, ``_10g``, ``txsel_sp_chg_mult``; ``txsel_guard_edge_10g``,
  ``txsel_sp_guard_edge`` (smallest margin 0 octets); ``txsel_guard_pre`` (62 express
  frames, every one of 38 windows, 69 cuts); ``txsel_ovr_stat``, ``_10g`` (4 + 4 overruns
  as in the line model, none for 4 MAC control frames across class 7's close);
  ``txmm_link_flap``, ``txmm_adv`` (holdAdvance 25/33/41/49 cycles, 64/85/105/126 ns at
  25G, 160/212/263/314 ns at 10G; releaseAdvance 7 cycles, 18 and 45 ns; measured hold 16
  of 33 cycles, release 3 of 7); ``top_gw10_tas_chg_mult``, ``top_gw25_tas_chg_mult``;
  the schedule tests ``top_gw10_tas_hold`` and ``top_gw10_tas_window`` after the shared
  list set-up; every earlier selector and MAC merge unit test.
* Pass on the selector before the registered request, fail on this tree:
  ``txsel_cbs_tc_mix`` (shares -0.133, -0.017, +0.007, +0.024 % for 25, 20, 15, 10 %; 7,706
  shaped starts, lowest credit at a start -6.0 octets, 2,398 pop opportunities, none
  missed), ``_1522``, ``_64`` (26,510 frames of class 7, -0.41 %), ``txsel_cbs_tc1_mix``,
  ``top_gw25_cbs_tc`` (shares -0.073, -0.015, -0.003, -0.016 %; 2,979 shaped starts, lowest
  credit -6.5 octets). On this tree the registered dequeue request commits to a lower class
  before the shaped class is eligible: class 7 gets 23.6 % (unit, mixed), 23.3 % (1522),
  23.8 % (top level) of its 25 %.
* Fail on both: the shapers under a schedule (-0.53 % for class 6 of four, -2.6 % for one
  shaper of 1522-octet frames), the loCredit clamp with 9000-octet shaped frames (the
  selector limits at loCredit - 64), the guard band at 25G (up to 3 octets short of the
  promise: the close from the PTP time in whole ns), the schedule across steps (the gates
  follow the new time 150 to 2,000 cycles after a step, past the next entry start; the
  same on the selector's later re-anchor fixes, which the three step tests, ``txsel_step``,
  ``txsel_hold_adv``, ``txsel_guard_edge`` and ``txsel_cbs_tc_mix`` were run on again with
  the same results).
* ``top_gw25_ct_sweep`` passes (threshold 1: 48 frames, 24.84..28.41 cycles, mean 26.480; the
  means of thresholds 0 and 2..15 within 0.454 cycles of it, 480 frames, none outside its
  range), ``top_gw10_ct_sweep`` passes (threshold 1: 24 frames, 24.44..27.69 cycles, mean
  25.917; means within 0.583 cycles; the buffer's write slots set the increment at 10G);
  ``top_sp10_tas_chg_mult`` and ``top_sp10_tas_window`` pass. ``top_sp10_ct_sweep`` fails
  (threshold 2: mean 1.46 cycles above the model, not analysed) and ``top_sp10_cbs_tc``
  fails (its shaped class runs dry: a weakness of the test's feeder on the 64-bit host
  bus). ``top_gw25_cbs_tc`` on the selector's later re-anchor fixes: class 7 at -4.6 %.
* Fail on this tree: ``txsel_guard_pre_10g`` (2 of 62 express frames over their close on
  the bench's merge model, addFragSize 3), ``txsel_hold_adv`` (hold_o raised for one cycle
  at the Set-And-Release-MAC entry after the advanced release; no preemptable class popped
  while preemption is not active); top level: TAS_RESTEP and MM_VERIFY_RESTART not counted,
  max-SDU drops counted as over the maximum frame length, the selector's merge inputs tied
  off (``top_*_tas_step``: 1,469 frames inside their windows across 10 adjusts at 10G, the
  restep count the only error; ``top_*_mm_link_flap``: the restart count the only error).

Power and control
=================

Written from the architecture's "Power and control" section. The unit tests run
``vg_pwr_ctl``, ``vg_pwr_qsc`` and ``vg_pwr_apb`` on one bench (``dv/tests/pwr``, every
bound checker of the three and of the common cells on, resets high at time zero and low
after it); the top-level tests run the whole block with gating or the quiesce sequence
on. Expected values come from the contract: the gate enables from a model of "closed
after more than ``PWR_IDLE_CYCLES`` quiet cycles of the unit, its dependencies and its wake
sources" (``pwr_ctl_model``), the quiesce answers and reasons from the sequence's rules,
the APB answers from an emulated register file with a memory.

======================  =================================================================  ======
test                    what it checks                                                     status
======================  =================================================================  ======
pwr_ctl                 250 random stretches of busy units, wake sources (host, RX, link   pass
                        fault, quiesce stop, rate adapter idle-column events) and
                        register accesses waking every unit, one or none, the schedule
                        wake's selector sleep, with configuration
                        changes (``PWR_IDLE_CYCLES`` 0..63, ``PWR_FORCE_ON``,
                        ``GATE_EN``) inside register accesses: every enable in every
                        cycle against the model, the idle-column events two cycles
                        later; then each unit's idle-to-gated time at
                        ``PWR_IDLE_CYCLES`` 1, 16 and 56 (expected the setting plus 1)
pwr_qsc, pwr_qsc_10g    60 random quiesce scenarios (disabled, accepted, time limit,       pass
                        paused while draining, request withdrawn, wake while accepted)
                        with the queue manager's stop report and the gates emulated at
                        random delays: the answer, its reason and its timing, the hold
                        output against ``QSC_DRAIN``, one interrupt event per answer,
                        ``pwr_wake_o`` on a register write or RX activity, every output
                        released after the request; 25G and 10G core clocks
pwr_apb, pwr_apb_10g    300 random accesses: ``PWR_APB_TIMEOUT`` in the host domain        pass
                        (reset 1024, PSTRB, values below 64), reads and writes of the
                        emulated file at random latencies, answers stalled past the
                        time-out: PSLVERR and zero data within the time-out, one time-
                        out event in the core domain per time-out, the late answer
                        dropped (the next access gets its own data, the write lands); at
                        10G an access that the slower core cannot answer in time may
                        time out
top_gw25_idle_gate      gateway, 25G clocks, SerDes loopback, ``GATE_EN``: six rounds of   pass
                        random bursts at ``PWR_IDLE_CYCLES`` 56, 16 and random values
                        (the gated units must wake on host TX and RX activity and every
                        frame arrive); per unit the cycles from it and the units it
                        depends on going idle to its gate enable falling; every gate
                        closed after each burst; then three rounds of random traffic
                        with host TX errors, TVALID gaps and host RX back-pressure at 1
                        and random values; the counters against the model
top_sp10_idle_gate      the same in the sensor-port configuration at 10G clocks            pass
top_gw25_tas_gate       gateway, 25G clocks, SerDes loopback, a random 802.1Qbv list       pass
                        (entries 1.5 to 6 us, consecutive gate states different, run
                        twice over per cycle): every gate-state change of the selector
                        timed in core cycles from the first cycle whose PTP time is at
                        the model's entry start, with gating off and then with
                        ``GATE_EN`` at ``PWR_IDLE_CYCLES`` 56 (the same number of cycles
                        required); the selector's gate open by that cycle (wake margin);
                        every unit gated with the schedule running, each within 64
                        cycles of going idle; 40 ``PWR_STATUS`` reads while gated (the
                        queue manager and RX units gated in each, every unit in some;
                        status reads open no gate); a ``TAS_GCL`` window read; 300
                        random frames through the schedule at ``PWR_IDLE_CYCLES`` 48 with
                        the frame-window checker and the scoreboards; every statistics
                        counter through the window; a quiesce request accepted with the
                        schedule running; a PTP time step with the selector gated
top_sp10_tas_gate       the same in the sensor-port configuration at 10G clocks            pass
top_gw25_tas_gate_long  the same with four traffic rounds (1200 frames), the later ones    pass
                        with host RX back-pressure and TVALID gaps
top_gw25_quiesce_time   gateway, 25G clocks, far end idle, ``QUIESCE_EN``, ``QSC_DRAIN``   pass
                        0: 12 trials, a burst of host frames (half of them 1000 octets
                        up to ``MAX_FRAME_LEN``), the request a random time into it
                        (most land inside a frame on the host bus and on the line):
                        request to accept in core cycles, every gate closed at the
                        accept, ``PWR_STATUS``, the release, and every frame (the ones
                        kept in the buffer too) on the line whole and in order
                        afterwards
======================  =================================================================  ======

Measured (seeds of ``dv/tests/top/top.mk``):

* ``make test-top_gw25_idle_gate``: idle-to-gated worst 64 core cycles (RX MAC, at
  ``PWR_IDLE_CYCLES`` 56: the RX activity hold of 40 RX PCS cycles ends after the RX MAC's
  own idle rises), 57 for every other unit (the setting plus 1); target 64. From the last
  host RX beat to every gate closed: worst 69 core cycles.
* ``make test-top_sp10_idle_gate`` (sensor-port, 10G clocks): the same, 64 for the RX MAC
  and 57 for the other units; last host RX beat to every gate closed worst 71.
* ``make test-pwr_ctl``: 57 core cycles at ``PWR_IDLE_CYCLES`` 56 for every unit, the
  controller alone.
* ``make test-top_gw25_quiesce_time``: request to accept worst 153, mean 95.2 core cycles
  over 12 trials; target one maximum frame time (1518 octets, preamble and gap: 193
  cycles) plus 100 = 293.
* ``make test-top_gw25_tas_gate`` (``make test-top_sp10_tas_gate``): with a running
  schedule every gate-state change 4 core cycles after the first cycle at its entry start,
  gating off and on; the selector's clock resumes 5 or more cycles before each entry
  start after a gated time (wake margin); idle-to-gated worst 57 core cycles at
  ``PWR_IDLE_CYCLES`` 56 for the selector, merge, framer and statistics unit; a quiesce
  request accepted after 64 (124) core cycles with the schedule running.

* ``make test-top_gw10_pwr_quiesce_traffic test-top_gw25_pwr_quiesce_traffic
  test-top_sp10_pwr_quiesce_traffic`` (back-to-back long frames in both directions,
  SerDes loopback, six requests with ``QSC_DRAIN`` 0 and two with 1 per run): with
  ``QSC_DRAIN`` 0 at 25G worst 194, mean 147.8 core cycles, sensor-port worst 208, mean
  148.8 (target 293), received frames kept in the RX buffer at 6 and 5 of the 6 accepts;
  at 10G on the gateway worst 300, mean 166.8: fails (over the target; the host bus
  outruns the line, the TX buffer is full and the host's frame in progress waits for
  cells that only frames sent on the line free), no deny. With ``QSC_DRAIN`` 1 (no
  target) worst 7819 (10G), 4970 (25G), 655 (sensor-port).

Quiesce racing with a PFC pause, with traffic in both directions and with a wake event is
run by the top_*_pwr_quiesce_* tests (flow control, statistics and power section). Not
covered: the APB time-out at the top level (the core clock never stops in the top-level
bench), and gating with shapers whose credits move (the selector then stays clocked).
The RX wake margin (RX MAC clocked 13 or more
cycles before the frame leaves the rate adapter) is derived on the unit page, not
measured.

Switching activity: ``make activity`` dumps a VCD of ``top_gw25_idle_gate`` (traced build,
seed 501) in a window of 1000 core cycles during a back-to-back burst and one of 1000
cycles after every gate has closed, and ``dv/tests/top/vg_activity.py`` prints the value
changes per core cycle of each unit in both windows (see the power and control unit
page for the figures).

RX MAC: oversize, jabber and FCS strip
======================================

Written from the RX MAC unit page ("Frame end and error rules", "End of frame, FCS check
and FCS strip", "Frame record: oversize and jabber") and RFC 2819 ("Remote Network
Monitoring Management Information Base", etherStatsOversizePkts and etherStatsJabbers).
Bench ``tb_rxmac``; the unit model (``dv/tests/rxmac/rxmac_model.svh``) predicts the
delivered octets, ``rx_len_o``, ``rx_stat_o``, the five counters and the frame record of
every frame, with the FCS by zlib's crc32 over every octet received.

=====================  ================================================================  ======
test (make target)     content                                                           status
=====================  ================================================================  ======
rxmac_jabber           maxima 64, 71, 333, 1518, 1519, 2000, FCS strip on and off:       pass
                       frames 1 to 40 octets over the maximum with a good FCS
                       (oversize), a bit error before the cut, beyond it or in the FCS,
                       a control character beyond the cut, an end by the next /S/
                       (jabber), frames around the maximum, gaps of 0 to 5 octets after
                       the line end, runts of 1 to 4 octets (stripped: no beat, still
                       counted and recorded) beside cut frames; frames of 16380 to
                       16389 octets (record length saturated at 16383); resets while a
                       cut frame's last beat waits
rxmac_strip,           now also compare every frame record (length, FCS error,           pass
rxmac_oversize, the    undersize, fragment, oversize, jabber, PHY error)
other tb_rxmac tests
=====================  ================================================================  ======

The top-level model (``dv/model/vg_ref_model.sv``, ``vg_stat_model.sv``) follows the same
rules: a frame over the maximum (4 octets more with an 802.1Q tag) is delivered up to the
maximum with ``OVERSIZE`` and its FCS status over every octet, and counts in
etherStatsOversizePkts (good FCS, no /E/) or etherStatsJabbers with its length as
received; with ``MAC_CTRL.FCS_STRIP`` a frame of at most 4 octets never reaches the
classifier. The top-level tests that send frames over the maximum are
``top_gw10_rx_errors`` and ``top_gw25_rx_errors`` (kinds RX_OVER_GOOD and RX_OVER_BAD).
=======
Mutants
=======

``make mutants`` runs the mutant campaign: 30 one-line faults in the RTL, each applied to a
copy of the tree and run against the one test named for it. They are deliberate test
bugs, never a switch in the product: ``dv/mutants/vg_mutants.sh`` copies the tree to
``build/mutants/<id>/tree`` (without ``build/``), replaces the old text by the new text on
the table's line (the old text must be found exactly, on that line or on exactly one other
line of the file), and runs ``make test-<test>`` there with every bound checker and the
test's cycle watchdog on.

The table, ``dv/mutants/mutants.tsv``, holds per mutant its id, file, line, kind
(control or datapath), test, old text, new text and waiver. Its lines were drawn once
with ``shuf`` (the seed and the command are in the table's header) from the logic lines of
every unit under ``rtl/`` (statements and conditions; comments, declarations, port lists,
instance connections, reset branches, elaboration checks and the common cells left out;
``vg_mutants.sh lines`` prints that list): of the shuffled order the first 15 control
lines and the first 15 datapath lines were taken. Each new text is a realistic one-line
fault: an inverted or widened condition, an off-by-one compare, a wrong bit range, a
swapped operand or target, a stuck enable (a register that keeps its value), a wrong
stage. The test is a unit bench where one reaches the line, else the smallest shipped
configuration (the sensor-port) at the top level, unless the line only matters in the
gateway or the sensor-port's test is a known failure.

Outcome of one mutant: killed when the test fails (a scoreboard or test check, a bound
assertion, or the cycle watchdog); survived when it passes; not run when the old text is
not found, the build fails or the wall-clock limit (``MUT_TIMEOUT``, 3600 s) hits. A not-run
mutant is a broken table entry, not a kill. The campaign fails on a survivor without a
waiver, on any not-run mutant and on a missing tool; a test listed in
``dv/tests/known_failures.txt`` is refused as a mutant's test. ``MUT_PAR`` sets how many
mutants run at once (default 1) and ``JOBS`` the Verilator jobs of each.

First run of all 30, with the tests the table named first (the runner with ``MUT_PAR=2
JOBS=2``, as ``make mutants MUT_PAR=2 JOBS=2`` calls it): 35 min 44 s wall clock on a
machine shared with other builds (load about 3 times its cores), 70 min of mutant time,
of which the 21 unit-bench mutants took 18.5 min (17 to 102 s each) and the 9 top-level
ones 51.7 min (3 to 10 min each, most of it the Verilator build of the top level):
23 killed, 7 survived. What was done with each survivor:

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - id
     - fault
     - outcome
   * - m11
     - PAUSE/PFC generator: the state of what was last sent updated when no automatic frame
       starts (``if (!start_auto)``)
     - survived ``txmm_fc_pause``; killed by the existing ``txmm_fc_pfc`` (MAC control
       frames its model does not expect, sent without end until the cycle watchdog),
       which the table now names. By reading the RTL, in PAUSE mode the fault matters only
       when the XOFF state changes while a frame is being sent; no test makes that case.
   * - m12
     - queue registers: read padding above NUM_CLASSES all ones
     - waived as equivalent: an entry at or above NUM_CLASSES is a decode error and an
       access with an error reads zero, so the padding never reaches PRDATA (the gateway
       has no padding). An eqy run over the flattened sensor-port register block did not
       finish its partitioning in 15 minutes and was stopped: no proof.
   * - m15
     - RX commit: the cells of the frame being written no longer counted
     - survived ``top_gw10_taildrop`` (no frame alone reaches its class quota there);
       killed by the new ``top_sp10_rx_quota_frame``
   * - m21
     - RX reserve output driven by the RX quota register
     - survived ``top_gw10_reserve`` (its RX quotas add up to less than the buffer, so RX
       reserves never bind there); killed by the new ``top_sp10_rx_reserve_hold``
   * - m26
     - statistics window: the issued operation held for one cycle only
     - survived ``stat_rate`` (the pipeline always takes a live read at once); killed by
       the new ``stat_snap_read`` (a snapshot read held while the copy runs)
   * - m28
     - RX packer: the word slot no longer reset at a frame's end
     - waived as equivalent under the unit's input contract: the first beat of every
       frame carries its start flag, which sets the slot to 0, so the slot an end leaves
       is never used (the start flag at every frame start is asserted at the classifier's
       input by ``vg_rxcb_top_chk``)
   * - m30
     - register decode: ``PTP_TIME_SEC_HI`` decoded as ``PTP_TIME_SEC_LO``
     - survived ``top_sp10_regs``, whose write-and-read-back of each field cannot see two
       offsets aliased to one register; killed by the existing ``top_sp10_ptp_time``
       (set and read of the PTP time against the clock model), which the table now names

Second run, of the five mutants whose test the table changed (m11, m15, m21, m26, m30;
``dv/mutants/vg_mutants.sh run m11 m15 m21 m26 m30``, ``MUT_PAR=2 JOBS=2``, 8 min 25 s):
5 killed (m11 by the cycle watchdog, m15 by ``RX_DROP_TAIL`` 0 against 24 sure drops of the
model, m21 by the reserve check, "11 cells free, class 0 holds 0 of its reserve of 12",
m26 by the statistics pipeline checker's window handshake assertion, m30 by the first
time set against the PTP clock model; in m11's log a checker error, "EXPRESS matches no
waiting frame", comes before the watchdog). The new tests pass on the unchanged design
(``make test-stat_snap_read test-top_sp10_rx_quota_frame test-top_sp10_rx_reserve_hold``).

Run of the whole table on the tree before the RX MAC's jabber path, ``make mutants
MUT_PAR=2 JOBS=2``: 30 mutants, 28 killed,
0 survived, 2 waived (m12, m28, both still surviving as expected), 0 not run; exit status
0. 13 min 54 s wall clock on the shared machine (load about twice its cores), 27.1 min of
mutant time: the 21 unit-bench mutants 8.6 min (9 to 71 s each), the 9 top-level ones
18.5 min (88 to 189 s each, most of it the Verilator build of the sensor-port top level).
The first report of 6 kills is a bound assertion (m02, m07, m10, m17, m26, m29), of the other
22 a check of the test against its model or scoreboard; the runner prints it per mutant.

What CI runs: the whole campaign, ``make mutants MUT_PAR=2`` in ``.ci/run`` after the
coverage report. With the RX MAC's jabber path the CI run gives
27 killed, 2 waived (m12, m28) and m24 surviving: its line's FCS-strip rule for frames of
4 octets or fewer changed with the jabber path, so that an express frame of 4 octets
takes the no-beat path whatever the comparison gives and a preemptable mPacket of 4
octets is a short fragment in error either way; by that argument it cannot be seen at the
unit's outputs, but with both waivers used it is listed as a known failure
(``mutant_m24`` in ``dv/tests/known_failures.txt``), which the runner reports as
"survived (known)" without failing the campaign, until a test or an eqy proof settles it.
446 s wall clock in that CI run (MUT_PAR=2, the suite's builds done).
``make mutants MUT_SET=unit`` runs the 21 unit-bench mutants alone.

Code coverage
=============

What is measured: Verilator's line and branch coverage (``--coverage-line``) of the RTL
under ``rtl/``, from every unit, common-cell and top-level test of ``make test``, merged
over both shipped configurations and every parameter set the unit benches build. A line
is a source line that carries a coverage point (the lcov ``DA`` records that
``verilator_coverage --write-info`` writes); a branch is each arm of an ``if``, a ``case``
item or a ``?:`` (the ``BRDA`` records). A line or branch counts as hit when any instance
executed it in any test. Toggle coverage is not collected: it adds a point per bit of
every net, costs simulation time, and says less about the control logic than the line
and branch points do. The testbench, the reference model, the agents and the bound
checkers are not instrumented (``dv/cov/vg_cov.vlt``); only ``rtl/`` is counted.

How: ``make COVERAGE=1 test`` is the ordinary test run, built with coverage into
``build/cov/`` (the same builds and tests; ``-fno-case-tree`` is added, because with line
coverage Verilator's case-tree optimization of the register decoder's 16-bit address
cases did not finish in 15 minutes), and each test writes
``build/cov/coverage/<name>.dat``. ``make coverage`` (``dv/cov/vg_cov_report.py``) merges
those files with ``verilator_coverage``, writes the merged data, the lcov file and the
annotated sources to ``build/cov/coverage_report/``, and prints per unit (``rtl/<unit>``)
and in total the lines and branches found and hit against the target of 90 % each, the
exclusions with the lines each removes, the 20 largest uncovered regions (runs of unhit
lines with no hit line between them) and the covergroup bins of the top-level cover
points (``dv/cov/vg_cov_groups.svh``) never hit. The target fails when a test of
``make test`` left no data file or one without an RTL point, when a line of a data file,
the lcov file, the exclusions or the known misses cannot be parsed, when an exclusion
matches no instrumented line, when an RTL file has no coverage point and is not
excluded, and when a unit below 90 % (lines or branches) is not listed in
``dv/cov/vg_cov_misses.txt`` (unit and reason; a listed unit is reported as a known miss).

Exclusions (``dv/cov/vg_cov_exclude.txt``, file, line text and reason): the ASAP7
wrappers of ``rtl/common/asap7`` (synthesis only; every simulation uses the behavioural
models of ``rtl/common/generic``, whose lines count). Code in a generate branch that no
build elaborates carries no point at all, so it is neither found nor hit: the parameter
checks that end in ``$finish``, and any variant that neither shipped configuration nor a
unit bench elaborates. The figures therefore speak for the code of the configurations and
unit-bench parameter sets that the tests build.

CI (``.ci/run``) runs the suite once, instrumented (``make COVERAGE=1 test``), then
``make coverage``; ``make formal`` runs beside the suite and fails on a failed proof, an
undecided induction (UNKNOWN) or a proof past its timeout (each ``.sby`` file has one).
Checked: with the free-cell proof's timeout set to 5 s in a scratch edit, ``make formal``
printed ``FAIL formal buf_link_c16`` and exited 2.

Limits of the measure: Verilator puts line points in procedural blocks only, one per
block of statements (every line of the block counts when the block ran), so continuous
assignments carry no point (``rtl/stat/vg_stat_hist.v``, assignments only, has none and
is listed by the report), and the conditions inside an expression are not split
(no condition or expression coverage). A test of ``dv/tests/known_failures.txt`` ends in
``$fatal``, which writes no data: the report names it and counts nothing from it.

Measured (``make COVERAGE=1 test``, then ``make coverage``, on this tree, as CI runs it):
240 tests passed with data, the 1 known failing test left none. Lines and branches of
``rtl/`` hit, after the exclusions:

========  =====  =====  =======  ========  =====  ========
unit      lines  hit    line %   branches  hit    branch %
========  =====  =====  =======  ========  =====  ========
buf       634    629    99.2     749       742    99.1
common    261    261    100.0    295       295    100.0
pcs_rx    354    354    100.0    403       403    100.0
pcs_tx    296    294    99.3     340       335    98.5
pwr       1199   1199   100.0    1108      1107   99.9
rxcb      352    352    100.0    327       327    100.0
rxmac     774    774    100.0    921       920    99.9
rxra      263    263    100.0    310       310    100.0
stat      408    408    100.0    470       469    99.8
top       0      0      100.0    0         0      100.0
tsu       460    460    100.0    524       524    100.0
txfr      536    534    99.6     619       617    99.7
txmm      333    333    100.0    397       397    100.0
txq       339    339    100.0    336       336    100.0
txsel     780    779    99.9     955       951    99.6
total     6989   6979   99.9     7754      7733   99.7
========  =====  =====  =======  ========  =====  ========

Every unit meets the target; ``dv/cov/vg_cov_misses.txt`` lists none. Exclusions: the
three ASAP7 wrappers (files) and four constant functions evaluated at elaboration only
(``crc_matrix`` of the CRC-32 network, 16 lines; ``crc_word`` of the RX MAC's mCRC
residue, 8; ``pcp_map_reset`` and ``prio_class_reset`` of the reset values of the PCP and
PFC priority maps, 6 each). The uncovered regions, all of them (the report lists up to
20; there are 6, 10 lines):

* ``rtl/buf/vg_buf_rd.v`` 398-400 (3 lines) and ``rtl/buf/vg_buf_qctl.v`` 313-314 (2):
  buffer read-side and queue-control paths no test reaches;
* ``rtl/txfr/vg_txfr_slot.v`` 333-334,
  ``rtl/pcs_tx/vg_pcs_tx_gbx.v`` 98, ``rtl/pcs_tx/vg_pcs_tx_top.v`` 151: ``default`` arms
  of state cases whose states are all named; not excluded, since no assertion proves them
  unreachable;
* ``rtl/txsel/vg_txsel_slope.v`` 166: a saturation of the shaper slope step.

Cover points from the same data: of 203 covergroup bins, 192 hit and 11 never hit: the
TX-line cross bins of block types 0x2d, 0x4b and 0x66 (hit on the RX line); the
class-by-line cross bins of classes 1 to 7 (the line monitor's frames carry class 0);
``bcast_off`` crossed with automatic delivery. Of the bound checkers' 9
cover properties 7 are hit; ``vg_pwr_apb_chk.c_late_answer`` (an APB answer after the time-out:
the core clock never stops in the top-level bench) and
``vg_pwr_regs_chk.c_rsp_backpressure`` were never hit.

Cost: the instrumented simulation ran 10 % longer in sum over four gateway tests
(``make test-<name>`` against ``make COVERAGE=1 test-<name>``, the machine shared with
other work: ``top_gw25_mixed_throughput`` 50.6 / 53.9 s, ``top_gw10_mm_rx_errors`` 28.3 /
33.9 s, ``top_gw10_random`` 17.0 / 22.1 s, ``top_gw25_ts_sweep`` 31.0 / 29.5 s). The
whole instrumented run took 40 minutes with JOBS=2 and TEST_JOBS=2 on a shared machine,
24 of them in the gateway testbench build; rebuilt alone, the instrumented gateway
testbench took 534 s (``make COVERAGE=1 JOBS=2 build/cov/gateway_tb/Vvg_tb_top``) against
89 s uninstrumented (``make JOBS=2 build/gateway_tb/Vvg_tb_top``), 15 minutes apart on a
machine whose load differed, so the build ratio is not a clean figure. Verilator groups
the C++ into as many files as ``-j`` gives, so two jobs make two very large compilations;
CI builds with one job per core. ``make coverage`` itself takes 5 s. CI therefore runs the
whole suite once with coverage in place of the uninstrumented run, with line and branch
coverage and no toggle coverage; the CI run time with coverage was not measured on CI.

Build cost: most of an instrumented top-level build went into one compilation, the
model's construction code (every coverage point's registration) at -O1. Every simulation
build now compiles that run-once code at -O0 and the evaluation code at -O1 (the
Makefile's ``VL_SIM_FLAGS``): the instrumented sensor-port testbench took 6.2 CPU minutes
to build (``make COVERAGE=1 build/cov/sensor_port_tb/Vvg_tb_top``; its construction code
alone had taken over 10 CPU minutes at -O1), the uninstrumented one 268 CPU seconds
against 322, and ``top_sp10_loopback`` simulated in the same CPU time (16.2 s against
17.0 s instrumented). Every build compiles through ccache where it is installed (``.ci/run``
installs it): the Verilator runtime, which each bench compiled anew in about 30 CPU
seconds, comes from the cache (a small common-cell bench: 38 s cold, 7.6 s with another
bench's runtime cached), and the mutant runner points its copies of the tree at the tree's
cache, so a unit-bench mutant recompiles only its bench's model. A mutant's copy of the
top-level testbench still recompiles its whole design (Verilator renumbers the generated
code), about 4.5 CPU minutes each for the 9 top-level mutants.

Receive path, time-stamp steps and register races
=================================================

Tests written from the unit pages (time-stamp unit, RX MAC, PCS receive, power and
control, statistics), the register map, IEEE 1588 with the Linux PTP hardware clock
operations, "Introduction to 10 Gigabit 64b/66b (Clause 49)" (BER Monitor State
Machine), RFC 2819 and IEEE 802.3 Clauses 30 and 99; fixed seeds, random initial state,
every bound checker on. Results are those of the run given in the last column; a test
that fails is in ``dv/tests/known_failures.txt`` with its reason.

Time-stamp unit (unit bench ``dv/tests/tsu``, 25G and 10G increments)
---------------------------------------------------------------------

``tsu_pps_step``, ``tsu_pps_step_10g``: PPS and periodic output across clock steps with
the boundary checker ``tsu_pps_chk`` (one rising edge in the first cycle at or past each
boundary the clock reaches by counting, a step back reaching a boundary again, no edge
for a jump forward, no edge without a boundary, a periodic edge after a step or enable at
most 19 cycles late and once, no silence over one period plus the rebuild). PPS near
second boundaries after start, at 1 h, 2 h, 10 h, 3 days, 2^32 s and 8e9 s reached by a
set: counting across, adjusts back and forward across a boundary, sets back and forward,
adjusts at the register's ends and whole seconds, an increment change next to a boundary;
PTP_PPS_OFFSET 0, +40 and -137 ns. Periodic output with periods of 1 us, 250 ns and the
shortest (100 ns at 25G, 5 us at 10G) from a start hours before the time set, the issue's
-30 ns adjust an hour after the start, adjusts across 1/3, 3.5 and 5 periods, then random
servo-like sequences (small adjusts of both signs, corrections of up to 3 periods and of up
to 1 ms, trims of up to 100 ppm, rare sets to hours).

``tsu_ts_step``, ``tsu_ts_step_10g``: 300 TX and 300 RX trials with a set, adjust (small,
near 1 s, the register's ends) or trim clearly inside or clearly outside the window of
"Time stamps across clock steps", and trials without one: inside, the completion carries
STEPPED with the time before the step; an RX time is withheld; outside, every time is the
model's exactly; the one-step time equals the completion's time for every frame.

``tsu_drv``, ``tsu_drv_10g``: the driver's PTP calls (``vg_mac_ptp_enable``, ``_settime``,
``_adjtime``, ``_adjfine``) compiled in through DPI-C (``dv/dpi/vg_ptp_dpi.c``), their
register writes applied to the unit as the register file applies them; each increment
against the model's ``nominal * (1 + scaled_ppm / (2^16 * 10^6))`` rounded, the clock's
rate over 50,000 cycles within 1 ns of the exact rate, for trims of -500, -100, -1e-4 ppm,
-1 and +1 scaled ppm, +37.5 and +100 ppm; adjtime within and beyond the register's range;
settime and the refusals.

Top level
---------

``top_*_ts_tight`` (+far): the timestamp sweep of ``top_*_ts_sweep`` against the bounds the
time-stamp unit page derives ("Error bound per time-stamp path"): TX -(1 UI + 0.58 UI) ..
1 ns + 1.58 UI (10G -0.153 .. 1.153 ns, 25G -0.061 .. 1.061 ns), RX -(T/2 + 0.1) ..
T/2 + 1.1 ns.

``top_gw10_regs_pstrb``, ``top_sp10_regs_pstrb``: every multi-byte field of every built RW
register (entry 0 and the last entry of an array) written with each strobe that selects
some but not all of its bytes: PSLVERR and the register unchanged (the register map's
rule); the staged PTP time through PTP_CMD.SET with the clock stopped; PTP_ADJ_NS through
the stopped clock (no move).

``top_*_irq_w1c``: IRQ_CAUSE.PPS cleared by a W1C in every pass of the host's read/clear
loop while the periodic output (1000 and 997 ns) fires; events seen against the clock
model's boundaries between the start and the stopped time, and against ptp_pps_o's edges.

``top_*_rx_rmon_len`` (+far): far-end frames of 1517, 1518, 1519, 1522 and 1523 octets,
untagged and tagged, good and bad FCS, with MAX_FRAME_LEN 1518 and with jumbo frames
(9216, or 2000 on the sensor-port), and 2000-octet frames: etherStatsOversizePkts,
etherStatsJabbers and aFrameTooLongErrors against the test's own counts, then every
counter against the model.

``top_*_fc_pmac`` (+far): PAUSE 300 and PFC (one priority of class 0) sent as preemptable
frames (SMD-S): the TX line stops and resumes as for an express one; an express PAUSE
0xFFFF released by a preemptable PAUSE 0 (shared quanta timers); counted in the pMAC bank
(MAC control frames, PAUSE frames), the eMAC bank only for the express one; none reaches
the host. The other banks are not compared (the model's MAC merge receive path keeps no
pMAC bank).

``top_*_pcs_reset_stat``: two provoked lock losses, then an RX PMA reset without a core
reset: no counter goes down, no MAC or class counter moves, each PCS counter rises by at
most four times the counts of one lock loss plus 100 (never a wrapped difference); one
more lock loss counts exactly one.

``top_*_mm_reasm_qsc`` (+far): a preemptable frame whose final fragment never comes: with
the time-out off the units gate and a quiesce is accepted, which closes the reassembly
(port counter 23 and aMACMergeFrameAssErrorCount); with RX_REASM_TIMEOUT 2 the time-out
closes it; a late continuation is dropped; good frames after.

``top_*_pwr_qsc_race`` (+far): a register write 0 to 79 core cycles into the stop
sequence (accepted; the write performed; pwr_wake_o high at the accept when the write
ended before it, and in every case while the request is high; IRQ_CAUSE.WAKE) and a
far-end frame 0 to 150 cycles into it (accepted; the frame reaches the host; pwr_wake_o
after an accept that came before the frame ended).

Unit benches
------------

``pcs_rx_ber_window``: threshold 16, timer 100 blocks; bursts of 16 invalid headers 5
blocks apart at one more block into the window per trial over 100 trials: exactly 25
consecutive phases set hi_ber, the last with the 16th header on a window's last block, the
next with it on the next window's first block; then hi_ber set and the next window with 3
or 15 invalid headers ending on its last block, or 15 before it: cleared at that window's
end each time.

``rxmac_mpkt_reasm``: the reassembly time-out off (the frame stays open 20,000 cycles),
time-outs of 1, 2 and 5 units after a START alone and after continuations with express
frames passing (closed no earlier than the time-out after the last fragment beat, within
64 cycles of it), a continuation just before the time-out (the frame completes), the late
continuation after a close, the quiesce close with a frame open and with none.

Results of the runs (this tree: the receive-path, time-stamp unit and register-file branches
merged; "trial": a trial merge of the statistics and power branch as well, with the
reassembly close and event wired at the top level by hand, not committed)

==========================  =======================================================================
test                        result
==========================  =======================================================================
pcs_rx_ber_window           pass; failed on the PCS receiver before the window-end change (hi_ber
                            cleared one window late after a window whose last header was invalid)
rxmac_mpkt_reasm            pass (closes 1,030, 2,055 and 5,127 cycles after the last fragment
                            beat for time-outs of 1, 2 and 5 units)
tsu_pps_step (_10g)         fail: a boundary reached while the periodic edge is rebuilt after a
                            step gets no edge when a second step lands before the rebuild ends
                            (9 of 1,748 boundaries at 25G, 14 of 1,757 at 10G); every other check
                            passes, 122 and 124 edges pulsed late after a step, within the limit
tsu_ts_step (_10g)          fail: a set or adjust 1 or 2 cycles after the early sample gives a
                            STEPPED completion with the seconds after the step and the nanoseconds
                            before it (10 of 157 and 5 of 160 stepped completions); the rest, the
                            RX withholding and the one-step equality (300 of 300) pass
tsu_drv (_10g)              fail: the driver's adjfine is 1 fraction LSB from the rounded formula
                            for +100 ppm at 25G and +1 scaled ppm, +37.5 ppm at 10G; rates within
                            1 ns over 50,000 cycles for every trim
top_gw10/sp10_regs_pstrb    pass (PSLVERR on every partial write of a multi-byte field); failed
                            before the register-file change (TAS_GCL_TIME ignored PSTRB,
                            PTP_ADJ_NS zero-filled)
top_*_irq_w1c               gw10 (199 of 199 and 794 of 794 events) and sp10 pass with the register
                            file's race fix; gw25 fails: irq_o rises for 123 of 125 (1000 ns) and
                            489 of 498 (250 ns) events with clears back to back, 52 of 52 with
                            clears only of what a read saw
top_*_ts_tight              pass: TX model minus design 0.061 .. 0.994 ns at 10G (bound -0.153 ..
                            1.153), -0.002 .. 0.966 ns at 25G (-0.061 .. 1.061); RX -2.870 ..
                            4.026 ns at 10G (-3.3 .. 4.3), -1.109 .. 2.120 ns at 25G (-1.38 ..
                            2.38); sensor-port passes (trial)
top_*_fc_pmac               pass in all three (3 pMAC control frames counted in the pMAC bank)
top_*_rx_rmon_len           fail here (aFrameTooLongErrors 84 for 24 frames over the maximum);
                            trial: pass in all three (42 oversize, 42 jabbers, 24 too long)
top_*_pcs_reset_stat        fail here (errored blocks + 2^32 - 42); trial: pass in all three
top_*_pwr_qsc_race          fail here (an accept without pwr_wake_o after a write); trial: pass in
                            all three (15 writes ended before the accept, 65 after it, at 10G)
top_*_mm_reasm_qsc          fail here (the statistics unit stays clocked with a reassembly open;
                            no close at the accept) and in the trial (port counter 23 stays 0)
top_gw10/sp10_regs,         pass (the register test's table set-up is shared with the PSTRB test;
top_gw10_ts_sweep           the sweep's bound is now a function the tight test overrides)
==========================  =======================================================================

Not run: the unit benches of the statistics and power units against these features (their
design branch changed those benches); top-level runs of the time-stamp unit's own
``top_*_ptp_*`` tests after the merges; a PCS reset with traffic (the PCS-reset test runs
with no traffic, so that any MAC counter change is an error).

Held frames in a pause, guard band, cut-frame records, reset values, rate select
---------------------------------------------------------------------------------

``top_gw10_fc_pause_held``, ``top_sp10_fc_pause_held`` (+far): every class kept busy on the
host, frames back to back on the line; 19 trials from ``vg_pause_held_item``: (a) a PAUSE
of 400 quanta, then 0 to 60 core cycles after its end a quiesce request with
``PWR_CTRL.QSC_DRAIN`` 0 and ``PWR_QSC_LIMIT`` 1500 (the request falls at the answer); (b)
``MAC_CTRL.TX_EN`` 0 while frames flow, the PAUSE, ``TX_EN`` 1 600 cycles after its end;
(c) as (b) with a PFC frame naming one random priority. No data frame of a paused class
starts from the reaction time (``act_tol`` of the flow control tests, 160 cycles) after the
frame's end until the flow control model's pause end (400 x 8 cycles), and the class served
first resumes within ``resume_tol``; scoreboards and every statistics counter after.

``top_gw10_fc_ctrl_pause``, ``top_sp10_fc_ctrl_pause`` (+far): ``FC_CTRL`` = RX_PAUSE_EN |
TX_EN (``ethtool -A rx on tx on``), no XOFF thresholds; 40 host frames of 60 to 200 octets on
random classes, ``MAC_CTRL.TX_EN`` 0 300 to 500 cycles after the first, a PAUSE of 400
quanta from the far end, ``TX_EN`` 1 400 to 800 cycles into the pause and ``FC_CMD.SEND``
100 to 300 cycles later; 2 trials without the enable toggle and 8 with it. The commanded
PAUSE frame matches the model and starts on the line within 36 core cycles of the command
with no data frame ahead of it (IEEE 802.3 Annex 31B.1: the PAUSE operation does not inhibit
MAC control frames); no data frame starts from the receive path, the merge's pause to line
bound and the transmit path after the PAUSE until the model's pause end; every frame
intact and in order per class, every statistics counter. The sensor-port adds a phase with
the pMAC on: verification enabled inside the pause, its VERIFY and the RESPOND to the far
end's VERIFY go within 40 and 92 cycles.

``top_sp10_tas_guard_stream``, ``top_gw10_tas_guard_stream`` (+far): class 0 preemptable,
class 1 express, ``MM_CTRL`` = PMAC_EN | TX_EN, addFragSize 0; the taprio list "S 01
<4..6 us>", "S 03 700"; 24 cycles from ``vg_guard_stream_item``: class 0 kept three frames
of about 600 octets deep (busy throughout in the first 8 cycles, then in about half the
cycles the feed stops so that its queue runs empty before the window), one or two express
frames of 60 to 120 octets inside entry 0. From the line monitor's mPacket log: an express
frame queued (last host beat + 40 cycles) while its gate is open (from 16 cycles into the
window) at a cycle from which the line carries nothing for 64 cycles (the correct backlog
is then 0), with room for 192 + its frame and those queued ahead + 67 + 128 octets of slack
to the close, must start in that window. The frame-window checker on every frame (the MAC
merge frames now carry their line times), no overrun.

``top_gw10_mm_rx_cut``, ``top_sp10_mm_rx_cut`` (+far): ``MM_CTRL.PMAC_EN``; for
``MAX_FRAME_LEN`` 955, 1066 and 1000..1007 (the maximum's last octet on every lane) the far
end sends preemptable frames over the maximum in two fragments with the maximum in the
final one and in one START mPacket, and express frames over the maximum
(``vg_mm_cut_item``; at 955 first 1512 octets in two fragments, 1459 in one START and an
express 1512, each measured alone). The eMAC and pMAC banks change exactly as the
statistics model counts the frames as sent (etherStatsOctets with every octet,
etherStatsPkts, FrameTooLongErrors, the size histogram, ...). The MAC merge counters are
not compared: for a frame cut at the maximum the receive model counts a completed
reassembly, the RX MAC page an error end.

``top_gw10_regs_reset``, ``top_sp10_regs_reset``: every entry of every register after reset
from random initial state against its reset value, in the fields the register map gives
one (``vg_reg_reset_bits`` of the generated table: status with reset "-" left out, and the
IRQ_CAUSE bits of line-state changes, which the PCS sets as it leaves reset); a
ConfigChange (TAS_CHANGE_* = the model's change time), a second reset and the whole check
again; TAS_GCL_GATES holding 0x023 written 0x57622123 with PSTRB 0001 reads 0x023; each of
the 16 strobes on random entries of TAS_GCL_GATES (two one-lane fields: merged, no error)
and TAS_GCL_TIME (partial: PSLVERR, unchanged; none: unchanged).

``top_gw10_drv_rate``, ``top_gw25_drv_rate`` (+rate25g), ``top_sp10_drv_rate``: through the
C driver by DPI-C, ``vg_mac_init`` and then ``vg_mac_set_rate`` for the clocks' rate, the
other rate and the clocks' rate again; after each call RATE_CTRL.RATE, BER_TIMER (19531 /
48828), MM_MS_CYCLES (156250 / 390625), TAS_CTRL.LINE_25G and PTP_INCR_NS/FRAC (6.4 /
2.56 ns) against the register map for that rate; the sensor-port refuses 25G
(VG_MAC_EINVAL, nothing changes). Then the PTP clock advances by the nominal period per
core cycle over a random 4,000 to 20,000 cycles.

Each of these tests failed on the design before the mend of the rule it checks; all pass
on this tree (``make test``).

Priority after short frames, error tails, stored-frame gaps and open-frame discards
===================================================================================

Top-level tests written from the architecture (transmission selector: "the highest
eligible one of that cycle"; "Completions with an error status"; "Pause at every transmit
wait point, open-frame discards and list-window strobes"), the TX queue manager and PCS
transmit pages and Introduction to 10 Gigabit 64b/66b (Clause 49), "Transmit State
Machine"; SerDes loopback, fixed seeds, random initial state, every bound checker on,
stimulus from the items ``vg_test_*_item``, expected values from the reference model.

===========================  ============  ======================================================
test                         config        what it checks
===========================  ============  ======================================================
top_gw10_prio_short,         gateway 10G,  MAC_CTRL.TX_EN = 0, frames queued until TXQ_FRAMES
top_gw25_prio_short,         25G; sensor   shows them all, then TX_EN = 1: the classes in line
top_sp10_prio_short          10G           order against the strict-priority order of the
                                           queued frames; round 0: three 60-octet frames of the
                                           highest class then one of class 0 (7, 7, 7, 0;
                                           sensor-port 1, 1, 1, 0); three rounds of 20 frames of
                                           1..64 octets on each of two classes, shuffled (every
                                           frame of the higher class first); counters
top_gw10_ct_err_tail,        gateway 10G,  48 cases of a B frame of 200..215 octets (swept), a B
top_gw25_ct_err_tail,        25G; sensor   frame of 60..100 and a cut-through frame of the
top_sp10_ct_err_tail         10G           higher class A (400..1600 octets) aborted on the
                                           line by a TKEEP hole or a running length over
                                           MAX_FRAME_LEN - 4, the second B frame waiting behind
                                           it: every B frame intact on the line and at host RX
                                           (model), each aborted frame once with /E/ and a bad
                                           FCS; at the scrambler input (the model's PCS codec)
                                           no /S/ after a word with /E/ and no data block after
                                           a block that is neither start nor data; the TX
                                           counters, TX discards by reason, cut-through errors
                                           and FramesLostDueToIntMACXmitError against the model
top_sp10_mm_store_gap,       sensor 10G;   TXQ_PREEMPT_MAP 1, MM_CTRL = PMAC_EN | TX_EN, class
top_gw10_mm_store_gap,       gateway       1 cut-through at TXQ_CT_START 1; the host list 249/1,
top_gw25_mm_store_gap        10G, 25G      759/1, 752/0, 229/0, 1430/1, 696/1, 827/0, 1015/1,
                                           901/0, 125/0 with TVALID high throughout, then 11
                                           rounds with lengths within 32 octets and 0..40 idle
                                           host cycles before a frame: no gap inside a frame at
                                           either queue engine (``vg_txq_eng_chk`` a_no_gap),
                                           every mPacket against the MAC merge model, no /E/
                                           on the line, every frame at host RX, the TX and MAC
                                           merge counters
top_gw10_ptp_errcpl_open,    gateway 10G,  12 rounds: a 1514-octet frame of the highest class;
top_gw25_ptp_errcpl_open,    25G; sensor   once it is on the line, a class-0 cut-through frame
top_sp10_ptp_errcpl_open     10G           of 200..400 octets with a time-stamp request and a
                                           TKEEP hole after its first word (open, not popped),
                                           sometimes a good requesting frame after it: after
                                           the drain and 20,000 core cycles, one completion per
                                           aborted frame (code 1, its ID, class 0, time 0), one
                                           per good frame (code 0, line order), no other
===========================  ============  ======================================================

Each of these tests, except ``top_gw10_mm_store_gap`` and ``top_gw25_mm_store_gap`` (the
gateway's 256-octet cells never showed the stored-frame gap), failed on the design before
the mend of the rule it checks; all pass on this tree (``make test``).
