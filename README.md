# Volga-MAC

A 10/25 Gb/s time-sensitive Ethernet MAC with a 10GBASE-R/25GBASE-R 64b/66b PCS, delivered
as synthesizable Verilog-2005 IP with a class-based SystemVerilog verification environment.

```
 host (250 MHz)         MAC core (390.625 MHz at 25G, 156.25 MHz at 10G)               PMA
 s_axis_tx --> TX queue manager --> selector ------> MAC merge --> framer --> PCS TX --> tx_pma_data
   class_ready (SRAM, 8 queues,    (802.1Qbv GCL,   (express +     (SFD/SMD,  (enc, scr,
               cut-through,         guard band,      preemptable,   CRC/mCRC)  gearbox)
               admission)           802.1Qav, prio)  verify/hold)       |
 m_axis_ts <------------------------------ time-stamp unit <-- SFD event
 ptp_pps, ptp_capture <------------------> (PTP clock, PPS, capture)
 m_axis_rx <-- RX classifier/buffer <-- RX MAC and merge <-- RS / rate adapter <-- PCS RX <-- rx_pma_data
               (SRAM, 8 queues,         (SMD decode,                (gearbox, lock, BER,
               two frame contexts)       reassembly)                 descr, decoder)
 PAUSE/PFC: RX decode and quanta timers in the RX MAC -> selector; generator in the MAC merge
 statistics unit (64-bit counters in SRAM) <-- frame records of framer, RX MAC, classifier
 APB4 <------> register file (SystemRDL map), interrupts, clock gates, quiesce sequencer
```

## Status

Every feature of the specification is built and runs at the top level in both shipped
configurations: host TX stream, queue manager, selector, MAC merge, framer, PCS transmit,
the line (a SerDes model or the near-end PCS loopback), PCS receive, rate adapter, RX MAC,
classifier and buffer, host RX stream, with the register block on APB4; IEEE 802.3br frame
preemption in both directions; the 802.1Qbv gate control list, the length-aware guard band
and the 802.1Qav shapers; cut-through for express classes and per-class cell admission;
IEEE 802.3x PAUSE and 802.1Qbb PFC in both directions; the time-stamp unit with two-step
and one-step TX time stamps and RX time stamps; the RMON statistics unit in SRAM; per-unit
clock gating with idle detection, the quiesce sequencer and the APB time-out. What misses
a target or is not finished is in [Known issues](#known-issues).

Documents, in `doc/`: the architecture (units, clocks, crossings, interfaces, bandwidth
and latency budget), one microarchitecture page per unit in `doc/units/`, the register
map (generated), the integration guide and the test plan.

## Configurations

| configuration | file list | host bus | classes | TX / RX buffer | GCL | shapers | rates |
|---|---|---|---|---|---|---|---|
| gateway (main) | `rtl/gateway.f` | 128 bit | 8 | 64 KB / 64 KB | 256 | 4 | 10G, 25G |
| sensor-port | `rtl/sensor_port.f` | 64 bit | 2 (1 express, 1 preemptable) | 4 KB / 4 KB | 8 | 1 | 10G |

## Use

```
make sim     # gateway at 25G clocks in SerDes loopback; prints the measured throughput
make test    # every self-checking unit and top-level test
make lint    # Verilator -Wall and slang on both configurations, Verible format check
make elab    # Yosys elaboration check on both configurations, synchronizer inputs from flops
make docs-check   # every document under doc/ parses with docutils without a warning
make formal  # SymbiYosys proofs of common control blocks and the free-cell list
make regs    # regenerates the register constants, C header, IP-XACT, register page and test table
make synth   # both configurations synthesized onto ASAP7, cells per unit, slack at the slow corner
make synth-units  # each unit synthesized onto ASAP7 and timed at the slow corner
make activity     # switching activity per unit in an active and an idle window (VCD)
make top-coverage # merged covergroup data of the top-level tests that ran
make COVERAGE=1 test; make coverage  # the suite with line and branch coverage, then the report
make mutants      # 30 one-line RTL faults, each in a copy of the tree, against its test
make pnr PNR_UNIT=<unit>  # layout of one sensor-port unit, checked (DRC, setup and hold,
                          # recovery and removal, crossing bounds)
make equiv-icg    # the flow's clock gating checked equivalent on one unit (EQ_UNIT,
                  # default the TX MAC merge)
make gls-reset    # sensor-port netlist (after make synth-sensor-port) in Icarus: control
                  # outputs known after reset from an unknown start
make gls-test     # the same netlist in the top-level testbench, one loopback test
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with Scapy 2.8.0, zlib (Debian zlib1g-dev), ccache (Debian; every Verilator build compiles
through it where it is installed); for the register map (`sw/regmap/vg_regs.rdl`,
SystemRDL) systemrdl-compiler 1.33.0, peakrdl-cheader 1.1.0 and peakrdl-ipxact 3.5.0
(`sw/regmap/requirements.txt`); for the documents check docutils 0.19
(`doc/requirements.txt`). `.ci/run` installs the packages, checks that the generated
register files are up to date and that the driver compiles (`make regs-check`), that the
documents parse (`make docs-check`), and runs
lint, elab, the formal proofs, the test suite once with code coverage
(`make COVERAGE=1 test`: the test command), the coverage report and the mutant campaign;
it runs in a fresh clone with an empty HOME.

## Features

What works, each exercised by the tests named in the test plan:

- Host TX AXI4-Stream (128 or 64 bits, TDEST = class, TUSER = timestamp request and ID)
  through an asynchronous FIFO into eight (two) per-class queues of a shared packet buffer
  on one-port SRAM: cell allocation from a linked free list with one time-shared link-table
  read port, per-queue frame lists, descriptors, store-and-forward, TREADY back-pressure;
  each engine sends a stored frame without a gap whatever the cell size and the other
  engine's and the pops' use of the link port (the second cell's link comes with the pop,
  an engine's link fetch goes before a pop).
  Frames over the maximum length or the class's maximum SDU, with TKEEP holes, empty TKEEP
  or a TDEST beyond the classes are discarded whole, counted and raise an interrupt cause.
- Cut-through for express classes (per-class enable and start threshold): a frame opens to
  its queue after its first words, the read engine follows the writer, and a host stall
  that starves the line or a host error after the frame opened ends it on the line with
  /E/ and a bad FCS, counted, with its cells freed; an open frame aborted before any engine
  popped it leaves its queue and, when it requested a time stamp, completes with code 1.
- Per-class admission in cells on TX and RX: quota and reserve registers; on TX a class
  without room for one maximum frame either holds the host port or discards whole frames
  (per class), and `s_axis_tx_class_ready_o` shows each class's room in the host domain.
  The buffer checks after every top-level test that every cell is free again.
- Strict priority selection with express and preemptable dequeue engines (a popped class
  blocks the classes below it until its queue status shows its next frame); 802.1Qbv gate
  control list (admin and operational copies in RAM, switch at the first cycle start at or
  after the admin base time, base time in the past, cycle-time extension, ConfigPending,
  ConfigChangeTime, ConfigChangeError, Set-And-Hold-MAC and Set-And-Release-MAC), time kept
  as offsets from one cycle base, a length-aware guard band over whole open windows (any
  number of entries, across the cycle end, a waiting PAUSE/PFC frame counted; an express
  frame behind a preemptable frame on the line charged only up to that frame's next
  allowed cut, which the MAC merge exports; a MAC control frame charged as express),
  Set-And-Hold-MAC and Set-And-Release-MAC issued holdAdvance and releaseAdvance ahead of
  their entry (a hold does not stop preemptable traffic while preemption is not active),
  the operational schedule re-anchored to the cycle position of the new time after a PTP
  set, adjust or increment change (a pending change recomputed, the re-anchor counted),
  802.1Qav credit-based shapers in tc-cbs units on the credit curve of IEEE 802.1Q (the
  credit falls at sendSlope while the class's frame is on the line and rises at idleSlope
  while it waits, hiCredit and loCredit applied to that curve) with idleSlope scaled by
  OperCycleTime / GateOpenTime while a schedule runs, per-class transmission overruns,
  class pause from flow control; the guard band's line model takes back a preemptable
  frame's fragment allowance at its end on the line when it was not cut.
- IEEE 802.3br MAC merge on transmit: fragments cut at the merge input (SMD-S/SMD-C, frame
  and fragment counts, minimum fragment by addFragSize, no preemption before the minimum
  or when the rest would be under the minimum final fragment), mCRC, verify/respond in
  hardware with the ethtool mm status values, hold and release, MAC merge counters;
  holdAdvance and releaseAdvance per rate and addFragSize (`MM_HOLD_ADVANCE`,
  `MM_RELEASE_ADVANCE`, in ns); verification restarts on a link failure (IEEE 802.3
  Clause 99 verify state diagram), preemptable frames going out as normal frames until it
  succeeds again, counted; a data frame popped before a PAUSE or PFC took effect and held
  afterwards (quiesce hold, the other engine's frame, `MAC_CTRL.TX_EN` low) does not start
  inside the pause: the merge holds its first beat once its class has been paused for 64
  core cycles, while MAC control frames, VERIFY and RESPOND go ahead of it.
- TX framer: preamble and SFD or SMD, padding to 60 octets, 64-bit parallel CRC-32 (one
  8-octet network and a 4/2/1-octet cascade for the last beat, shared with the RX MAC)
  that continues across a preempted frame's fragments from a second CRC state register,
  deficit idle count with an average gap
  of 12 octets, /E/ on errored frames (the next frame never starts in the word after a
  word that holds /E/, which the PCS would send as an error block), remote-fault and idle
  signalling.
- PCS transmit and receive after the Clause 49 material: every block format, scrambler,
  gearboxes, block lock, BER monitor (hi_ber set by the 16th invalid header of a window
  and cleared at the end of every window with fewer, whatever its last header, as the
  Clause 49 BER monitor state diagram; the block that drops lock never sets hi_ber; its
  125 us timer from the rate select), decoder, error counters,
  scrambled-idle test pattern.
- Rate adapter: asynchronous FIFO from the recovered clock, idle-column deletion and
  insertion between frames, the Clause 46 link-fault rules (four fault sequences in 128
  columns, cleared after 128 without), frames passed during a remote fault.
- RX MAC and merge: SFD and every SMD, fragment-count, mCRC and FCS checks, reassembly with
  error discard (also on a link fault mid-reassembly), two frame contexts through the
  classifier and buffer so an express frame between fragments is delivered, verify and
  respond events to the transmit merge, maximum length with an 802.1Q tag, runt, oversize
  and jabber: a frame over the maximum is delivered up to the maximum (never FCS-stripped)
  while its CRC runs to its end on the line, so its status and frame record carry the FCS
  over every octet received, and it counts as aFrameTooLongErrors (a preemptable frame cut
  at the maximum is recorded with all its octets, as an express one); etherStatsOversizePkts
  and etherStatsJabbers count frames over 1518 octets (RFC 2819) whatever the configured
  maximum or tag, etherStatsUndersizePkts only runts that are otherwise well formed;
  PAUSE/PFC decoded on both the express and the preemptable context; an open reassembly
  no longer keeps the unit clocked, and a reassembly time-out (`RX_REASM_TIMEOUT`, off by
  default) or a quiesce accept closes it with the error discard, counted.
  With FCS strip, express frames of 4 octets or fewer deliver nothing but are counted.
- RX classifier and buffer: 16-entry unicast table, broadcast, 256-bin multicast hash,
  promiscuous mode, VLAN PCP to class map, per-class queues with cell quotas, strict
  priority toward the host RX AXI4-Stream (TDEST = class, TUSER = length, status and the
  SFD time stamp); its word FIFO on the register-file macros.
- Flow control (IEEE 802.3 Annex 31B PAUSE, IEEE 802.1Q Clause 36 PFC): MAC control
  decode in the RX MAC (reserved multicast or station address, good FCS, 64 octets), eight
  quanta timers of 8 core cycles per quantum pausing selector classes through a
  priority-to-class map, consume or deliver, unsupported opcodes counted and dropped;
  PAUSE/PFC frames generated from per-class XOFF/XON thresholds on the RX queues in cells,
  with refresh and software send, as a third merge source ahead of express frames (it
  preempts a preemptable frame as express does); Length/Type check with a length-error
  status and an optional discard (`MAC_CTRL.LEN_CHK_DROP`).
- Statistics unit: 64-bit counters in two SRAMs (TX, RX) updated by read-modify-write
  pipelines with same-address forwarding, four counters per row; IEEE 802.3 Clause 30 MAC
  and MAC-control counters and the RMON etherStats with size histograms, for the eMAC and
  the pMAC, per-class frames and octets, drops by reason, PCS errors, MAC merge counters;
  atomic snapshot, clear-on-read per bank, clear-all, read through one register window
  (`STAT_INDEX`, `STAT_DATA_LO/HI`); the taprio per-class transmission overruns and
  maximum-SDU drops, verification restarts, reassembly closes and schedule re-anchors;
  no MAC control frame in the TX class counters; a PCS reset without a core reset adds
  nothing to the PCS counters; the read-modify-write add split over two stages; the RX
  record FIFOs on register-file macros.
- Power and control: a clock gate per unit (queue manager, selector, MAC merge, framer, RX
  MAC, classifier, statistics) with registered idle, idle counters (`PWR_IDLE_CYCLES`),
  `PWR_FORCE_ON`, wake on host TX, RX activity (taken on the rate adapter's write side),
  link faults and register accesses (a write wakes every unit, a read only the unit that
  holds the data: the statistics and `TAS_GCL` windows, so `PWR_STATUS.GATED` reads the
  closed gates); with a running 802.1Qbv schedule the selector, MAC merge, framer and
  statistics unit gate between gate control entries and the selector wakes 8 core cycles
  before each entry start (`vg_pwr_schwake`, a PTP time step wakes it); quiesce sequencer
  (stop at a frame boundary, queued TX frames and received frames kept in the buffers or
  drained, an open reassembly closed, accept once stopped and every gate closed in a cycle
  with no register request or RX activity, so that neither is lost, deny with a reason,
  wake output);
  APB time-out in the host domain (PSLVERR, interrupt cause, late answers dropped).
- Time-stamp unit: PTP clock (48-bit seconds, 30-bit nanoseconds, 32-bit fraction) with
  atomic set, adjust, read latch and increment trim, pipelined with no long carry chain;
  PPS rising in the first cycle at or past each second boundary plus `PTP_PPS_OFFSET`
  (signed ns), with programmable width, or a periodic output whose next edge is rebuilt
  from the new time after a set or adjust (period a divisor of 10^9): one edge for every
  boundary the clock reaches, a step back reaching it again; capture of `ptp_capture_i` into a FIFO
  with overflow flag; TX two-step completions on `m_axis_ts_*`, one per request in the
  order of the frames' ends, the TX delay measured from per-block tags through the TX PMA
  FIFO and gearbox (no calibration); RX time stamps from per-block gearbox positions and
  core-cycle tags carried through the rate adapter's FIFO, in TUSER with a valid bit;
  ingress and egress latency registers; one-step Layer-2 Sync (originTimestamp written
  with the egress time's seconds and nanoseconds, its fraction of a nanosecond added to the
  host's correctionField, the FCS, or the mCRC and final FCS, recomputed; also on the first
  mPacket of a preemptable frame), from an early start event so that the rewrite adds no
  cycle; error completions: the queue manager's discards (code 1) and link-fault drops
  (code 3) in their turn, and a frame that reached the line completes at its end with code
  0, 2 (ended with /E/: a cut-through underrun or a host error after it opened) or 5 (a
  preempted frame's continuation lost on a link fault), with its start time; completions
  take the early egress time that one-step uses, and one whose window holds a clock step
  carries a STEPPED status bit; an RX time stamp whose window holds a step is withheld
  (no valid bit).
- APB4 register block described in SystemRDL (C header and IP-XACT generated by PeakRDL),
  PSTRB (a write selecting part of a field that spans several byte lanes answers PSLVERR
  and changes nothing; a gate control list window write changes only its strobed lanes),
  PSLVERR on every undefined or locked address, every register with a reset value in the
  map reading it after reset, `FEATURES` bits,
  `CONFIG` and `CONFIG2` (classes, buffers, shapers, gate-list depth, cell size), `VERSION`,
  one rate select `RATE_CTRL.RATE` from which the BER timer, the MAC merge millisecond, the
  selector's line rate and the PTP increment take their values (each register an override
  with an `OVR` bit), `MAC_CTRL` reset with TX and RX disabled, `CTRL_LOCK` (set
  only, cleared by reset) over every register that must not change under traffic,
  `MAX_FRAME_LEN` clamped to the smaller buffer, interrupt cause, mask and status with a
  level interrupt (a write-one-to-clear in the cycle of a new event keeps the cause),
  near-end loopback; a driver (`sw/vg_mac_drv.c`) with calls for the
  rate, the queue manager's classes, the MAC merge (the `ethtool --set-mm` knobs), the PTP
  clock operations and time-stamp modes, the Qbv schedule, the shapers, pause and PFC
  (`ethtool -A`, dcb pfc), the statistics window; top-level tests run the driver's own
  accessors and its init and rate calls through DPI-C.
- Sign-off hardening: PMA resets and the loopback hold reach the core sides of the PCS
  crossings synchronously; a stopped RX PMA clock is reported (status bit, interrupt
  cause); the PCS counters clear on a PMA reset or a loopback switch; crossing paths carry
  maximum delays at the smaller of the two clock periods in the top and every unit SDC;
  every port has a maximum and a minimum (0) input or output delay, so port hold checks
  count the clock insertion delay; synthesis fails on negative setup slack, an
  unconstrained endpoint, a port without a delay (the layout check too), an unbounded
  crossing or a driver conflict; the synthesis flow (`make synth` and `make pnr` alike) clocks every
  bank of four or more flops that load on one enable through the platform's integrated
  clock gate, checked equivalent unit by unit (`make equiv-icg EQ_UNIT=<unit>`); the clock
  gate cell has a scan enable beside the static test mode, and in test mode the reset
  synchronizers pass the reset inputs through; a parameter out of range stops synthesis;
  every synchronizer's data input comes straight from a flop of its source domain, which
  `make elab` checks on the flattened design.

## Measured results

`make test` runs 366 self-checking tests (common cells, PCS transmit and receive, rate
adapter, TX framer, MAC merge with the PAUSE/PFC generator, RX MAC with the MAC control
decode, selector, time-stamp unit, statistics unit, power and control, shared buffer and
the free-list assertion run, and the top-level tests in the two configurations): in the
`.ci/run` of this tree 344 pass and 22 fail, each listed in `dv/tests/known_failures.txt`
with its reason and below. Every
top-level test checks after its drain that every buffer cell is free again, one
completion per timestamp request, and (loopback, random, Scapy, tail-drop and the flow
control, statistics, receive-error and power tests) every statistics counter against the
reference model through the register window.
`make formal` proves the checker properties of the round-robin arbiter, the synchronous
FIFO, the pulse synchronizer and the buffer's free-cell list (16 cells) by k-induction
(six proofs, each with a time-out; an undecided proof fails).

Code coverage (`make COVERAGE=1 test` then `make coverage`; Verilator line and branch
coverage of `rtl/`, every exclusion with its reason in `dv/cov/vg_cov_exclude.txt`), from
the `.ci/run` of this tree: 99.8 % of lines (7,585 of 7,601) and 99.6 % of branches (8,454
of 8,486), every unit at 98.1 % or more against the target of 90 %; 192 of the test plan's
203 covergroup bins hit (the missed ones: three TX block types on the line, frames of
classes 1 to 7 on the line side, broadcast filtering off with an automatic delivery), and
8 of 10 checker cover properties. The uncovered lines are listed by the report (nine
regions of one to three lines).

Mutant campaign (`make mutants MUT_PAR=2`, in CI; deliberate test bugs applied to copies
of the tree, listed in `dv/mutants/mutants.tsv`): 30 one-line RTL faults, 15 in control
and 15 in datapath logic, on lines drawn once with shuf across the units: 27 killed, 2
waived as equivalent by argument (m12, m28), 1 known survivor (m24, see Known issues);
510 s wall clock and 936 CPU-seconds on two cores in the `.ci/run` of this tree (each
copy rebuilds only the compilation units its fault changes; the rest comes from the
compiler cache). m20's line was rewritten with the time-stamp unit's RX pipeline
and is redrawn by the same rule from its file (the table's header gives the command).
Three tests were written for the first run's survivors
(`top_sp10_rx_quota_frame`, `top_sp10_rx_reserve_hold`, `stat_snap_read`).

Throughput: gateway configuration, SerDes loopback, TX and RX at once, back-to-back frames
with the minimum average gap of 12 octets, measured by `make sim` (test
`top_gw25_throughput`, 25G clocks: core 390.625 MHz, PMA 402.83 MHz) and by
`make test-top_sp10_throughput` (sensor-port, 10G clocks):

| frame (octets) | gateway 25G: TX / RX frames per core cycle | sensor-port 10G: TX / RX | line rate |
|---|---|---|---|
| 64 | 0.09529 / 0.09522 | 0.09522 / 0.09522 | 0.09524 |
| 65 | 0.09410 / 0.09421 | 0.09414 / 0.09417 | 0.09412 |
| 127 | 0.05443 / 0.05441 | 0.05441 / 0.05441 | 0.05442 |
| 1518 | 0.00520 / 0.00520 | 0.00520 / 0.00520 | 0.00520 |
| 9216 | 0.00087 / 0.00087 | not run (over the 4 KB buffer) | 0.00087 |

Full line rate is reached at every size from 64 octets (the measured rates differ from the
line rate by the frames at the ends of each measurement window; frames under 60 octets sent
without padding are not kept back to back: TX framer page, "Deficit idle count").
Mixed sizes, 64 to 9216 octets at random with every class busy, 25G, TX and RX at once:
100.00 % line utilisation in both directions over a window of 276 frames
(`make test-top_gw25_mixed_throughput`).
Back-to-back cut-through frames, every class cut-through, host at full rate: 99.98 to
100.06 % of the line at 64 to 9216 octets (`make test-top_gw25_ct_throughput`), 99.98 to
100.06 % at 64 to 1518 octets on the sensor-port (`make test-top_sp10_ct_throughput`),
no underrun.

Express start (target 40 core cycles): an express frame queued while a 1518-byte
preemptable frame is on the line, swept over the preemptable frame at 25G clocks, from the
cycle its class becomes eligible at the selector to its /S/ 66-bit block at the PCS
scrambler output: worst 27, mean 18.20 core cycles; worst 35 at `tx_pma_data_o`
(`make test-top_gw25_express_start`, addFragSize 0). With no padded frame or MAC control
frame ahead and no gate control list running, the stages allow up to 40, behind an mPacket
with no allowed cut that begins as the express frame reaches the merge, which this sweep
does not produce (TX MAC merge page, "Express-start budget"); the cases beyond 40 are
listed under Known issues.

Cut-through (target 32 core cycles at 25G): from the first host beat at `s_axis_tx_*` to
the frame's /S/ 66-bit block at the PCS scrambler output, over every host-clock phase the
test reaches, with `TXQ_CT_START` = 1 / 2 (reset value):

| test | at the scrambler: worst / mean | at `tx_pma_data_o`: worst / mean |
|---|---|---|
| `make test-top_gw25_ct_latency` (16 phases) | 24.53 / 22.68, 27.66 / 25.78 | 33.78 / 31.66, 36.97 / 34.83 |
| `make test-top_gw10_ct_latency` (8 phases) | 23.94 / 21.96, 25.81 / 24.25 | 33.13 / 30.96, 35.13 / 33.34 |
| `make test-top_sp10_ct_latency` (8 phases) | 25.94 / 24.00, 29.81 / 27.92 | 35.13 / 33.08, 39.25 / 36.96 |

Express frames of other classes enter and leave within the same budget while one class is
held with its quota full (`make test-top_gw25_admit`).

Time stamps (target: within one core cycle of the model at every gearbox phase, 6.4 ns at
10G and 2.56 ns at 25G). Swept over every gearbox phase, RX bit offsets with slips, two
start-ups and the +-100 ppm rate adapter; the model computes each SFD's time from the
SerDes model's bit times and the PTP clock's programmed start and increment:

| test | TX: worst | RX: worst |
|---|---|---|
| `make test-top_gw10_ts_sweep` | 1.000 ns | 4.026 ns |
| `make test-top_gw25_ts_sweep` | 0.959 ns | 2.141 ns |
| `make test-top_sp10_ts_sweep` | 1.000 ns | 4.165 ns |

One-step Sync: originTimestamp plus the fraction added to correctionField is 0.003 to
0.006 ns from the model's egress time at the PMA at 10G and 0.001 to 0.002 ns at 25G, over
104 one-step Syncs each, tagged and untagged, with positive and negative host
correctionField values and carries across beats (`make test-top_gw10_ptp_onestep
test-top_gw25_ptp_onestep test-top_sp10_ptp_onestep`); the rewrite adds no cycle (the
express-start and cut-through figures above are unchanged). Completions of frames that
ended in error on the line (code 2) carry their time within 0.994 ns (10G) and 0.958 ns
(25G) of the model (`make test-top_gw10_ptp_errcpl_ct test-top_gw25_ptp_errcpl_ct`).
Time stamps against the unit page's derived error bound of each path (tighter than the
one-core-cycle target): TX -0.994 to -0.061 ns at 10G and -0.966 to +0.002 ns at 25G, RX
-4.026 to +2.870 ns and -2.120 to +1.109 ns (`make test-top_gw10_ts_tight
test-top_gw25_ts_tight test-top_sp10_ts_tight`). PPS and periodic output rise 0.4 to 6.4 ns
after the boundary at 10G and 0.0 to 2.4 ns at 25G (`make test-top_gw10_ptp_pps
test-top_gw25_ptp_pps`); across sets, adjusts of both signs, increment changes and a
servo-like adjust sequence, one edge for every boundary reached and none without
(`make test-tsu_pps_step test-tsu_pps_step_10g`). Capture error 0.37 to
7.04 ns at 10G and 0.15 to 3.33 ns at 25G against bounds of -1 increment to +1 increment
+ 1 ns (`make test-top_gw10_ptp_capture test-top_gw25_ptp_capture`).

Scheduling: random gate control lists with every frame of every class checked to start
and end inside an open window of its class, in PTP time from the reference clock model
(`make test-top_gw10_tas_window test-top_sp10_tas_window test-top_gw25_tas_window`).
Credit-based shapers programmed with the values `tc cbs` computes (sendslope, hicredit
from the maximum interference size, locredit from the maximum frame), each shaped class's
share of line time (frames with preamble, SFD and the gap after them) against
idleSlope / portTransmitRate, four shapers at 25, 20, 15 and 10 %: -0.133 to +0.024 % on
the unit bench with mixed sizes (`make test-txsel_cbs_tc_mix`), -0.099 to -0.002 % at the
top level at 25G (`make test-top_gw25_cbs_tc`) and -0.111 to +0.071 % at 10G with
1522-octet frames (`make test-top_gw10_cbs_tc_1522`), every shaped start checked against
the credit curve's model (target 0.5 %). Under a running schedule the shapers get less
than operIdleSlope (see Known issues). The tests with the project's own shaper values
stay: `make test-txsel_cbs test-txsel_cbs_10g test-txsel_sp_cbs test-txsel_cbs_gate`.
Change time exactly at a multiple of the cycle time and 1 ns either side
(`make test-top_gw10_tas_chg_mult test-top_gw25_tas_chg_mult test-top_sp10_tas_chg_mult`);
holdAdvance 25, 33, 41 and 49 core cycles for addFragSize 0 to 3 (64 to 126 ns at 25G),
releaseAdvance 7 (18 ns), measured against the merge's hold and release latency
(`make test-txmm_adv`).

Flow control: a received PAUSE or PFC frame pauses its classes for its quanta x 8 core
cycles; the first new frame starts 70 to 73 core cycles after that (the frame boundary and
the pipeline), a zero quanta releases at once, a second frame refreshes
(`make test-top_gw10_fc_rx_pause test-top_gw10_fc_rx_pfc`).

Statistics: 64-octet frames at 25G line rate in both directions at once, every counter
exact afterwards, live and from snapshots taken under traffic (`make
test-top_gw25_stat_rate test-top_gw25_stat_snapshot`); in the unit bench at the full
record rate of both directions a window read answers within 5 core cycles and a snapshot
copy takes 64 to 85 cycles under traffic (`make test-stat_rate`).

Power (target: every unit but the PCS and the timer gated within 64 cycles of going
idle; a quiesce request accepted within one maximum frame time plus 100 cycles, 293 core
cycles for 1518-octet frames): idle-to-gated worst 64 core cycles (the RX MAC; every other
unit 57) at `PWR_IDLE_CYCLES` 56 (`make test-top_gw25_idle_gate test-top_sp10_idle_gate`);
quiesce request to accept worst 179, mean 101.0 core cycles with the host ending its frames
at line rate (`make test-top_gw25_quiesce_time`); with back-to-back traffic in both
directions, received frames kept in the RX buffer, worst 208 at 25G and worst 223 on the
sensor-port, each accept after the close step that ends an open reassembly
(`make test-top_gw25_pwr_quiesce_traffic
test-top_sp10_pwr_quiesce_traffic`), and worst 262 at 10G on the gateway
(`make test-top_gw10_pwr_quiesce_traffic`); with
back-to-back 1514-octet frames in both directions, the 4 KB TX buffer full first and the
request at the start of a host frame or in its last cycles (the next host frame then starts
before the stop reaches the host port and is taken whole), the sensor-port accepts within
529 core cycles of the request: 2 x 192.25 for the frame leaving the read engine at the
request and the next one, whose cells the host's frame still needs (1538 octets each at 8
per core cycle: architecture, "Bandwidth"), 55 while the quiesce hold keeps that next
frame's first beat until the writer has filled the cells in hand (at most five 64-octet
cells at one 8-octet beat per cycle, 40, plus two room-wait detections and the pop and read,
15: TX queue manager page, "Write side" and "Read side"; shared packet buffer page, "Read
engines and pops" and "Latency"), 16 from the read engine to the PMA (TX MAC merge 1, TX
framer 3, PCS transmit 12: their pages' latency sections) and 73 after the line's end
(SerDes model 1; PCS receive 8 and RX MAC 6, their pages' "Pipeline and latency"; rate
adapter 34, power and control page, "Wake sources"; classifier idle 13, gates 2, close
step 6, accept and its crossing 3, same page, "Clock gating and idle detection" and
"Quiesce sequencer"). Checked against 480 requests in simulations outside the suite: worst
472 (not measured by a test of this tree). The bound assumes that no third frame has to
leave before the host's frame has its cells; that held in every probed request and is not
proven. With a running schedule the selector, MAC
merge, framer and statistics unit gate between entries
(idle-to-gated worst 57 at 56), every gate-state change comes 4 core cycles after its
entry's start with gating off and on, and the selector is clocked 5 or more cycles before
each entry start after a gated time (`make test-top_gw25_tas_gate test-top_sp10_tas_gate`).
A register write or RX activity at every offset into the stop sequence is neither lost
nor answered with a wrong accept (`make test-top_gw10_pwr_qsc_race test-top_gw25_pwr_qsc_race
test-top_sp10_pwr_qsc_race`). Switching activity from a simulation of the gateway at 25G,
measured on the tree before this tree's changes (`make activity`: VCD of
`top_gw25_idle_gate`, bit toggles of each unit's nets per core
cycle): 6,140 in a back-to-back burst and 1,300 once every gate has closed, the rest in the
PCS, the rate adapter, the time-stamp unit and the clock nets. No power analysis of the
block was run: the layout's power reports per unit use the flow's default activity, not
this simulation's.

Synthesis (`make synth`: Yosys onto ASAP7 RVT cells and the platform's RAM and
register-file macros, OpenSTA at the slow corner SS 0.63 V 100 C, clocks core 2560 ps, PMA
2482 ps, host 4000 ps, with clock uncertainty, input and output delays, crossing bounds;
before placement, no wire delay, ideal clocks; the flow's register-bank clock gating on,
`SYN_ICG_MIN=0` turns it off). Both configurations meet every clock with no unconstrained
endpoint and every crossing bounded:

| unit | gateway: cells / flops / clock gates | sensor-port: cells / flops / clock gates |
|---|---|---|
| TX queue manager (without its buffer) | 4,871 / 1,261 / 14 | 3,947 / 1,055 / 14 |
| TX shared buffer | 29,344 / 3,996 / 324 | 8,593 / 1,254 / 96 |
| transmission selector | 55,077 / 8,048 / 305 | 28,694 / 4,696 / 73 |
| TX MAC merge | 4,028 / 762 / 8 | 3,046 / 612 / 8 |
| TX framer | 6,319 / 709 / 19 | 6,523 / 709 / 19 |
| PCS transmit | 3,471 / 750 / 13 | 3,455 / 750 / 13 |
| PCS receive | 3,761 / 964 / 11 | 3,781 / 964 / 11 |
| rate adapter | 1,860 / 674 / 8 | 1,866 / 674 / 8 |
| RX MAC | 10,326 / 1,857 / 41 | 10,063 / 1,857 / 41 |
| RX classifier (without its buffer) | 7,172 / 1,794 / 25 | 6,468 / 1,645 / 25 |
| RX shared buffer | 30,303 / 4,529 / 307 | 8,111 / 1,417 / 85 |
| time-stamp unit | 17,132 / 2,421 / 43 | 16,359 / 2,421 / 43 |
| statistics unit | 14,366 / 2,967 / 29 | 14,081 / 2,967 / 29 |
| register file | 19,376 / 4,160 / 179 | 13,903 / 3,097 / 122 |
| APB bridge, loopback | 1,038 / 332 / 8 | 1,039 / 332 / 8 |
| top level (power control, crossings) | 1,618 / 241 / 25 | 1,569 / 241 / 25 |
| **whole design** | **210,062 / 35,465 / 1,359** | **131,498 / 24,691 / 620** |

Sensor-port (`make synth-sensor-port`, this tree): 131,498 cells (34,700 um2, macros
included); worst setup slack core 177.6 ps (a reset synchronizer path, 2 levels; register
to register 815.3 ps, 34 levels, from the RX word FIFO's register file into the RX buffer's
free-cell list), TX PMA 1082.5 ps, RX PMA 2273.5 ps, RX PCS 1121.1 ps, host 1440.0 ps;
worst clock-gate enable slack 819.6 ps; 557 crossing endpoints, all bounded.
Gateway (`make synth-gateway`, this tree): 210,062 cells (88,200 um2); worst setup slack
core 177.6 ps (the same reset synchronizer path; register to register 452.1 ps, 41 levels,
from the selector's schedule catch register through the selector and the queue manager's
pop request into the TX buffer's cell count), TX PMA 1082.5 ps, RX PMA 2273.5 ps, RX PCS
1121.1 ps, host 1506.5 ps; worst clock-gate enable slack 507.7 ps; 563 crossing endpoints,
all bounded (the shared buffer's pop ready is a register, so that the pop path through the
selector and back does not also run through the read engines' cell-boundary compare). Per
unit without the flow's clock gating: the unit pages (`make synth-units`, measured unit by
unit during development).

Layout (`make pnr PNR_UNIT=<unit>`: the stock OpenROAD flow on one sensor-port unit with
its unit SDC, 40 % utilization unless the unit sets its own (the queue manager 30 %, the
register file 25 %); `syn/pnr_check.sh` fails on a router DRC violation, a negative setup
or hold slack at the slow (WC) or fast (BC) corner, a negative recovery or removal slack,
a violated crossing bound, a port without a delay or a port delay not referred to the
clock tree). Each port delay is counted from the clock at the neighbouring flops: after
clock tree synthesis the flow refers the inputs to the unit's earliest and the outputs to
its latest register clock pin (`syn/vg_port_ref.tcl`), inputs `-min 0`, outputs `-min -25`
(a 25 ps capture hold), `-max` plus the tree's skew; the hold repair keeps a 15 ps margin
(the statistics unit 25 ps) and may insert hold buffers up to 30 % of the unit's
instances. Setup and hold WNS are the worst over both corners, as the check prints them;
the insertion delay is the register clock pins' range after clock tree synthesis, as the
flow's log prints it. Every unit's RTL is this tree's unless the row says otherwise:

| unit | cells after layout | router DRC | setup WNS | hold WNS | clock insertion delay WC / BC | result |
|---|---|---|---|---|---|---|
| TX queue manager with its buffer (`txq`) | 19,969 | 0 | 152.9 ps | 1.7 ps | core 398.5-548.3 / 261.0-374.1 ps, host 205.0-221.0 / 125.6-136.6 ps | pass (14 crossing bounds met) |
| transmission selector (`txsel`) | 34,103 | 0 | 80.5 ps | 2.6 ps | 336.7-439.9 / 208.8-293.0 ps | pass |
| TX MAC merge (`txmm`) | 4,930 | 0 | 734.6 ps | 13.2 ps | 174.3-220.1 / 93.1-130.6 ps | pass |
| TX framer (`txfr`) | 7,711 | 0 | 56.4 ps | 14.3 ps | 186.6-232.2 / 107.8-139.3 ps | pass |
| PCS transmit (`pcs_tx`) | 4,639 | 0 | 995.3 ps | 9.2 ps | 151-224 / 88-138 ps | pass (41 crossing bounds met) |
| PCS receive (`pcs_rx`) | 5,060 | 0 | 1178.9 ps | 12.1 ps | 230.1-286.1 / 121.4-160.0 ps | pass |
| rate adapter (`rxra`) | 3,257 | 0 | 1396.7 ps | 13.2 ps | core 158.7-199.8 / 87.8-110.7 ps, RX PCS 156.7-228.1 / 83.9-121.2 ps | pass (12 crossing bounds met) |
| RX MAC (`rxmac`) | 12,172 | 0 | 641.6 ps | 18.0 ps | 221.4-279.1 / 127.3-166.7 ps | pass |
| RX classifier with its buffer (`rxcb`) | 24,747 | 0 | 36.1 ps | 4.9 ps | core 450.0-605.6 / 293.0-394.0 ps, host 401.5-491.7 / 260.8-332.1 ps | pass (8 crossing bounds met) |
| time-stamp unit (`tsu`) | 20,250 | 0 | 56.3 ps | 7.4 ps | core 237.6-317.8 / 147.5-205.7 ps, host 161.6-200.6 / 96.3-120.5 ps | pass (10 crossing bounds met) |
| statistics unit (`stat`) | 22,326 | 0 | 178.2 ps | 5.3 ps | 354.5-507.3 / 238.6-331.5 ps | pass |
| register file (`pwr_regs`) | 23,532 | 0 | 1094.8 ps | 17.6 ps | core 305.3-386.2 / 186.4-253.5 ps, RX PCS 253.7-316.4 / 146.7-209.8 ps | pass (169 crossing bounds met) |
| APB bridge and loopback (`pwr_apb`) | 1,483 | 0 | 1524.8 ps | 15.0 ps | host 168.2-196.4 / 87.0-100.4 ps, core 160.7-184.8 / 83.9-95.6 ps | pass (91 crossing bounds met) |

The layouts above meet every criterion of the requirements' layout sign-off for
their unit. Not laid out: the shared buffer as a unit of its own (it is laid out inside the
queue manager and the classifier) and the top level's own logic (power control and
crossings, 1,569 cells), which a unit-by-unit layout leaves to the block's assembly; the
whole block was not laid out. Hold paths: the RAM and register-file macros have a 50 ps
hold time on their write pins in their Liberty models, and each input port's delay counts
from the unit's earliest register clock pin, so the units with macros or many input ports
take many hold buffers (the statistics unit 4,839 at its 25 ps margin, the classifier
2,804, the time-stamp unit 753, the rate adapter 553 after clock tree synthesis).

Clock-gate equivalence (`make equiv-icg EQ_UNIT=<unit>`, before cell mapping): each of the
14 units of the flow's unit list, synthesized alone, is proven equivalent with and without
the flow's gates in mission mode, and on 13 of them the target passes whole, its control
run with the test inputs at 1 leaving pairs unproven as it must; the selector's control run
did not end within the 90 minutes the target was given (its mission proof, which runs
first, proves every pair). The APB bridge, the PCS receive, the RX MAC and the register
file ran on the tree before the MAC merge and framer changes (their RTL is this tree's),
the other units on this tree.

Gate-level simulation of the sensor-port netlist of `make synth-sensor-port` (zero delay;
the clock gate and the macros on the project's models in `dv/tech/asap7`):
`make gls-reset` (Icarus Verilog, every flop starting unknown) passes: after reset all 13
control outputs of `vg_mac_top` are 0 or 1 for 256 host cycles and an APB read of `ID`
answers 0x56474D43 (the data buses may stay unknown while their valid is low). `make
gls-test` (Verilator, the netlist flattened to its cells' Liberty functions, the top-level
testbench without the bound checkers, flops starting random) passes `top_sp10_loopback` on
its suite seed 201 and on seeds 3 and 77 (`GLS_SEED=`), and `top_sp10_scapy`,
`top_sp10_random` and `top_sp10_mm_loopback` on their suite seeds (`GLS_TEST=... GLS_SEED=`);
the register test takes the configuration's name from the RTL's configuration include
(`VG_CFG_NAME`), which the netlist build does not read, and stops at its start there. The netlist's power-on reset starts in test mode (every reset synchronizer passing
the reset inputs, every clock gate open): a simulated flop resets on an edge of its reset
or on a clock edge in reset, and a flop behind one of the flow's clock gates whose
synchronized reset was low from time 0 got neither and kept its random start (the RX
MAC's pause timers among them, which then paused the classes), which the cell's
level-sensitive reset clears in silicon.

## Known issues

Failing tests (listed in `dv/tests/known_failures.txt`, each with its reason there):

- Selector, against the IEEE 802.1Q rules the new tests check: shapers under a running
  schedule get less than operIdleSlope (-0.53 % for one of four classes, -2.6 % for one
  shaper with 1522-octet frames; `txsel_cbs_tc_sched`, `txsel_cbs_tc1_sched`,
  `txsel_cbs_tc_sched_10g`, `txsel_sp_cbs_tc_sched`); the hiCredit and loCredit clamps
  behind a long blocking frame (`txsel_cbs_clamp`, `_10g`, `txsel_sp_cbs_clamp`: a class
  eligible by the credit curve not popped); one frame 1 octet short of its close in the
  guard band's boundary sweep at 25G (`txsel_guard_edge`); express frames behind
  preemptable ones at 10G with addFragSize 3 (`txsel_guard_pre_10g`); holdAdvance issue
  times and preemptable pops inside a hold with preemption off (`txsel_hold_adv`, `_10g`);
  gates after random PTP steps (`txsel_step_rand`, `_10g`, `txsel_sp_step_rand`; the 25G
  unit run also simulates slowly, about 10 minutes); one shaper at 40 % with 64-octet
  frames at 25G (`top_gw25_cbs_tc1_64`) and the sensor-port shaper test, whose feeder lets the class run
  dry (`top_sp10_cbs_tc`, a weakness of the test).
- taprio statistics at the top level (`top_gw10_taprio_stats`, `top_gw25_taprio_stats`,
  `top_sp10_taprio_stats`): a host frame over the maximum frame length in a class whose
  `TXQ_MAX_SDU` sets the limit counts as a max-SDU drop of its class (the queue manager's
  rule), the test's model counts it in TXQ_DROP_LEN; each class's max-SDU drops exceed the
  model by exactly those frames and TXQ_DROP_LEN reads 0.
- Cut-through threshold sweep against its latency model: on the gateway at 10G and 25G
  the mean latency at some thresholds is 0.75 to 0.98 core cycles below the model, whose
  pipeline term followed the registered dequeue request that was taken out
  (`top_gw10_ct_sweep`, `top_gw25_ct_sweep`); on the sensor-port threshold 2 is 1.46 cycles
  above it (`top_sp10_ct_sweep`, not analysed).
- Mutant m24 (the RX MAC's FCS-strip length test `>` made `>=`) survives its test since
  the strip rule for frames of 4 octets or fewer changed: by argument it cannot be seen at
  the unit's outputs (an express frame of 4 octets takes the no-beat path either way, a
  preemptable mPacket of 4 octets is a short fragment in error either way), but neither a
  killing test nor an eqy proof exists, and the requirements allow two waivers, both used
  (listed as `mutant_m24` in `dv/tests/known_failures.txt`; `make mutants` reports it).

Misses against the specification's targets and the release sign-off:

- Express start (target 40 core cycles, gateway at 25G): derived from the stages on the
  TX MAC merge page ("Express-start budget", `TX_IPG` 12), at most 40 at addFragSize 0 and
  48, 56 and 64 at 1 to 3, for an express frame that waits for a whole mPacket with no
  allowed cut. Beyond that, up to 7 cycles when a frame under 57 octets, padded by the
  framer, is just ahead of that mPacket (the merge takes the mPacket's first beats into its
  output slice while the framer still sends the pad slots), up to 11 when a MAC control
  frame waits, and more while a gate control list runs. So the target is assured only at
  addFragSize 0 without those; not measured by a test of the suite
  (`top_gw25_express_start` sends one preemptable frame on an idle line at addFragSize 0:
  worst 27).
- Layout sign-off of the sensor-port (Measured results): all thirteen units of the layout
  table pass on this tree's RTL, each laid out alone with its unit SDC. The top level's own
  logic (1,569 cells: power control, the quiesce sequencer, the reset and clock gating of
  the domains and their crossings) is no unit of the flow and is not laid out; it is timed
  only in the block's synthesis with the top SDC (Measured results). The whole block is not
  laid out as one.
- Sensor-port size: the target is under 70,000 cells; `make synth-sensor-port` gives
  131,498 with the flow's register-bank clock gating (165,983 without it on an earlier
  tree, see Measured results). Earlier rounds took the buffers to about 8,000 cells each;
  the selector and the time-stamp unit remain the largest units (below).
- Selector size: 28,694 cells on the sensor-port in `make synth-sensor-port` with the
  flow's clock gating; 34,094 on the sensor-port and 64,808 on the gateway alone without
  it (`make synth-unit-txsel`, with the registered request since taken out), against
  12,000 and 25,000;
  the exact shaper, the re-anchor engine, the hold and release advance and the express
  line model added about 6,000 and 10,700 cells, and the area rework (one shared
  sequential engine for the configuration-time arithmetic, 32-bit run-time compares, gate
  lists in RAM) is not done.
- Time-stamp unit size: 16,359 cells on the sensor-port in `make synth-sensor-port` with
  the flow's clock gating, 20,876 alone without it (`make synth-unit-tsu
  SYN_CFG=sensor_port`; 29,093 before its two area passes, 18,641 after them and before the
  step fixes) against 12,000; the largest
  blocks are the RX time multiplier (about 5,500 cells, its operand changes per frame),
  the periodic output's remainder units and the capture path.
- Quiesce at 10G on the gateway with back-to-back 1514-octet frames, the 64 KB TX buffer
  full first and the request at the start of a host frame or in its last cycles: the host
  bus outruns the line, and the host's frame in progress at the request waits for cells
  that only frames sent on the line free, so the accept comes within 521 core cycles of the
  request, derived as for the sensor-port (Measured results, "Power") with a hold gap of 47
  (two 256-octet cells at one 16-octet beat per cycle, 32, plus 15), against the one maximum
  frame time plus 100 (293); checked against 480 requests in simulations outside the suite,
  worst 456 (not measured by a test of this tree); the specification's target is for the
  gateway at 25G, where it is met (Measured results).

Known weaknesses of what is built:

- Shared buffer and queue manager: `q_room_o` may take 3 cycles to rise after a release.
  In hold mode only cut-through frames wait for a maximum frame of room;
  store-and-forward frames wait on cell back-pressure, so a host that overfills a class
  without looking at `s_axis_tx_class_ready_o` blocks the host port for express frames
  behind it. With a maximum frame of 9216 octets on the sensor-port's 4 KB buffer each
  cut-through frame waits for the whole buffer. If the class-to-preemptable map changes
  while a frame of that class is on the preemptable engine, the next frame of the class
  may leave first on the express engine. The register-file macro models assume the read
  data holds until the next read.
- Selector: after a PTP step larger than about a cycle the gates hold while the schedule
  re-anchors (about 100 cycles plus 3 per entry already past: worst 2.3 us at 25G, 5.7 us
  at 10G) and a forward step runs through the entries it passed, each visible for 2 to 4
  cycles; the random-step tests see the gates follow the new time only 150 to 2,000 cycles
  after some steps of 8 to 9 ns (`txsel_step_rand`, failing; the top-level `top_*_tas_step`
  passes); the hold-cut fit of a preemptable frame applies only to a window that closes at the end of
  the current entry, and holdAdvance is not applied to entry 0 of a new list at its
  switch; a hold or release on an entry shorter than its advance plus 4 cycles comes late;
  the credit is clamped at loCredit less 64 octets (the preamble, the largest gap and the
  update lag), so a shaped frame longer than tc's maxFrameSize may wait up to 32 cycles
  more; at 25G the guard band can let a frame end up to 3 octets past its promise (the
  close comes from whole-ns PTP time); the dequeue request is combinational from the queue
  manager's ready register into its pop (a registered request held until taken broke strict
  priority and the quiesce hold, and was taken out; `make synth-unit-txsel SYN_CFG=gateway`
  +286.4 ps worst with 30 % port budgets, the whole-design slack of that path not reported
  apart); until the merge sends MAC control frames with a kind of their own they count as
  class 7 in the selector's overrun records and shapers; entries
  shorter than about 4 cycles run late and no frame is popped in the 5 cycles after each
  entry start; a base time less than the preparation time (about 4 cycles per entry)
  after ConfigChange is met late; a window close saturates at 32,760 octets past the
  current entry's end; the line rate is taken at ConfigChange; shaper steps hold
  while a change is pending; intervals and cycle time up to 999,999,999 ns.
- MAC merge: the mCRC octet order agrees between the framer, the RX MAC and the model but
  was not checked against a published mPacket example. Non-final fragments end on 8-octet
  beats. At most 3 RESPOND mPackets queue. holdAdvance assumes
  `TX_IPG` 12 and preemption active since before the frame on the line started;
  `mm_pre_yield_octets_o` counts a fixed 12-octet gap and overstates the yield of a waiting
  continuation when express frames are queued ahead of it; a link fault shorter than 3
  cycles while the merge is gated may go unseen (no verification restart); the
  verification restart on a link flap is counted at the top level (`top_*_mm_link_flap`).
  After a preemptable frame the RX MAC needs 5 octets of gap before the next /S/.
  VERIFY and RESPOND follow express frames in the grant order and wait without limit
  under express traffic that always has a frame waiting.
  A class pause and `MAC_CTRL.TX_EN` hold data frames only at the merge's inputs, where a
  held frame holds no MAC control frame, VERIFY or RESPOND; that frames popped just before
  a pause reach the merge within its 64-cycle reaction time was seen in simulations
  outside the suite, and no test measures it or the bound from a pause at the merge to
  /S/ at the framer (at most 90 core cycles, 86 at the default gap).
- Flow control: changing `FC_CTRL.TX_MODE` while a class is in XOFF is not guarded; the
  guard band's PAUSE/PFC term has no unit test of its own; the MAC control decode samples
  the FCS-strip setting at each frame's start.
- Time-stamp unit: the periodic output's period must divide 10^9 and be at least 32
  core cycles; an edge inside the up to 19-cycle rebuild after enabling or a step rises up
  to 19 cycles late, and with three or more sets or adjusts within 18 cycles a boundary
  reached between the second and third gets no edge (untested); an RX time stamp whose
  window holds a step or an increment change is withheld (no valid bit), not flagged; a TX
  frame that ends before its 24-cycle step window closes counts only the steps seen by its
  end toward STEPPED; the shared 2-cycle seconds delay has no reset (an adder event in the 2
  cycles after reset reads unset seconds); the RX age assertion sees the cycle count modulo
  64; an `adjfine` trim is an override of the rate it was computed for (after a rate change
  the driver must trim again); RX time stamps carry +-half a core cycle of synchronizer
  quantization by design; a frame under 7 beats at the RX MAC output gets no RX time, and
  two runts in a
  row can carry the first one's time; the TX delay can be stale for up to two 64-pull
  windows after a FIFO recentre or a core-only reset; a full completion FIFO drops
  completions (flagged LOST on the next);
  completions come in the order of the frames' ends (errors of codes 1 and 3 in their
  turn), not host order (the host matches them by ID); no test makes a link-fault drop and
  a queue-manager discard arrive in the same cycle; nothing bounds how long a held
  completion waits (a preempted frame whose final end never came would hold it); the
  framer's idle has no term of its own for end events in flight (by reasoning they are
  covered by the /T/ word or the discarded beats still in the framer; no checker asserts
  it); `top_gw10_mm_loopback` once reported a completion out of order in a build that was
  not kept and passed on rebuild and on 12 other seeds (not analysed); `tsu_smoke` lost its
  periodic PPS pulses once when its random draws changed (passes as committed; not
  analysed). One-step Sync on a preemptable class is checked by the framer unit test only;
  a frame that matches the one-step header rule but
  is shorter than a Sync has octets rewritten at the field positions; a host
  correctionField within 2^16 of the positive maximum wraps.
- Statistics: a MAC control frame delivered to the host (`FC_CTRL.CTRL_DELIVER`) still
  counts in its class's RX counters (the classifier's queue record has no control flag);
  the per-class overrun counters are tested at the unit only (`stat_port_evt`); statistics
  events from gated units count only if the source's idle is low the cycle before (stated,
  not checked by an assertion; the top-level reassembly test with gating and a quiesce
  counts its closes, `top_*_mm_reasm_qsc`); bad starts are not counted in any register;
  the RX MAC keeps its own 32-bit frame counters
  for its unit tests (they are not in the register map).
- Power: the quiesce close step runs at every accept, open reassembly or not (about 6 core
  cycles, and a longer quiet gap under RX traffic: the worst quiesce times grew by 40 to 45
  cycles); the RX MAC must drop its idle within two cycles of the close pulse (stated, not
  checked); a register write during the stop sequence gives an accept with the wake already
  high, so a power controller that ignores the wake could still stop the clocks; while MAC
  merge verification runs the merge stays clocked, and while a host does
  not take its received frames the classifier does (outside a quiesce), so a quiesce
  request is then denied at `PWR_QSC_LIMIT`; likewise after a PTP time step until the
  schedule restarts; shapers whose credits move keep the selector clocked. The RX MAC's
  RX-activity hold can end up to 8 cycles after its own idle, so at `PWR_IDLE_CYCLES` 56 it
  can be gated 65 cycles after going idle (by reasoning; the tests with traffic run at 48,
  the idle-gate tests measure 64 at 56). The schedule wake margin assumes a PTP increment
  of about one core period. A frame that reaches the framer after the guard band's line
  model has emptied could pass while the selector is gated, and a gate closing on it would
  not be counted in `TAS_OVERRUNS`; a frame held at an engine through a quiesce leaves at
  the release without a new window check; received frames kept during a quiesce count
  toward the XOFF thresholds (no test runs flow-control TX during a quiesce); while
  quiesced a unit re-gates after one idle cycle after a wake. The RX wake margin is
  derived on the unit page, not measured; the latency figures above are measured with
  gating off (the first frame after a gated period sees about 5 more core cycles).
- Rate adapter: to avoid an overflow when every minimum gap ends with a lone ordered set,
  the idle column after a /T/ may be deleted when an ordered set follows and the FIFO is
  near full, a deliberate departure from the Clause 49 deletion rule (documented on the
  unit page); a stream whose every gap is one idle column after /T/ with no ordered set
  still overflows with the RX clock faster. Frames in the up to 128 columns after the last
  local fault sequence become idle. The read-side checker's interface-contract bounds
  were not tried against planted faults.
- RX MAC: with the reassembly time-out off, a link fault that comes and goes while the RX
  MAC is gated with a reassembly open is not seen (the next SMD-S or a mismatching SMD-C
  ends the frame); the last beat of a frame over the maximum waits for the frame's end on the line
  (a line that never sends a control character holds it); with FCS strip a preemptable
  frame of 4 octets or fewer keeps its octets; only express frames are tested over the
  maximum; no test makes a link fault while a cut frame's last beat waits.
- PCS receive: the unused bits of block types 0x33 and 0x66 and beside /T/ are not checked.
  `rx_pma_signal_ok_i` passes two synchronizers in series. A stopped RX clock and an RX PCS
  held in reset both report as `RX_CLK_STOP`.
- Registers: the interrupt line holds for at least 3 core cycles once it rises, so that a
  cause cleared a cycle after its event still crosses to the host clock (covers host clocks
  down to about 195 MHz at 25G), and a rise after a fall shorter than a host period can
  merge with the previous one; with `MAC_CTRL.TX_EN` 0 host frames are queued, not refused;
  parameter checks in some units' folders (queue manager, rate adapter, buffer) stop
  simulation only; once `CTRL_LOCK` is set only a reset clears it (the driver refuses the calls
  that write a locked register). The near-end loopback switches only while both PMA clocks
  run.
- Tests: in simulation, internal resets that are low from time zero have no falling edge,
  so on some seeds flops start from their random initial state: the RX PCS gearbox checker
  fires at 233 ns on seeds 4, 208 and 301 of some tests, and the rate adapter FIFO checker
  at 48 ns on seeds 126 and 130 (silicon flops reset asynchronously); the suite's seeds
  avoid them. The top-level tests keep assertions off until every clock has had 8 edges in
  reset. The reference model's lower bound on the RX cells a class holds allows 8 words
  that a back-pressured host may take while a frame crosses to the buffer (an estimate,
  not a derived bound), and the model ignores the RX reserve rule; `top_sp10_reserve` so
  leaves most of its drops undecided, and `top_gw10_reserve` on seed 3 (not the suite's)
  fails its own check that the TX reserves decided at least once. Some sequence items
  still use `dist` constraints, which Verilator fixes before solving. The register tests
  write and read back each field, so they cannot see two offsets aliased to one register;
  the PAUSE-mode generator is not tested with an XOFF change while a pause frame is sent.
  Two mutants are waived as equivalent by argument (m12, m28 in `dv/mutants/mutants.tsv`),
  not by an eqy proof (it did not finish). Code coverage counts procedural blocks only
  (continuous assignments are not measured) and has no condition coverage; a test that
  ends in `$fatal` writes no coverage data.
- Synthesis and layout: the flow's register-bank clock gating is checked equivalent unit by
  unit before cell mapping (`make equiv-icg EQ_UNIT=<unit>`), not on the top level's own
  logic (25 of the sensor-port's 620 gates) nor after mapping, and on each unit synthesized
  alone, which for the queue manager, the classifier and the selector is optimized with
  its neighbours differently from its form in the whole-design netlist (a few flops and
  gates apart); the selector's control run (test inputs at 1) did not end within 90
  minutes; a unit synthesized alone gains
  the two test inputs as ports; the port model's reference pins are chosen at the fast
  corner, and at the slow corner the earliest or latest pin can differ (the gap was not
  measured); the unit SDCs set no clock uncertainty (the block's SDC sets 50 ps setup and
  20 ps hold); the layout check does not look at the flow's max-slew and max-capacitance
  reports (the RX MAC's layout reports 41 max-slew violations).
- Code: the RX MAC has two unit bench tops (`tb_rxmac`, `tb_rxmac_mpkt`) instantiating the
  same unit with different interfaces; the unit bench tops repeat their test-selection and
  watchdog boilerplate; the ASAP7 `vg_ram_1p` and `vg_ram_2c` wrappers share their
  macro-tiling scaffolding; `vg_pwr_regs` (about 930 lines, mostly ports and sub-block
  wiring) and the structural top level are not split. The selector's wake-time pipeline
  (`vg_txsel_wake`) loads its datapath registers in every clocked cycle instead of on a
  change of the cycle base or the entry end. The framer's CRC instance has the shape of
  `vg_crc32_d64` with a load port of its own. The internal register bus with a register
  block per unit is not built: the register file still drives every configuration bit to
  its unit (the release-1.0 sign-off work).

Checks not run: the layout of the shared buffer alone (it is laid out inside the queue
manager and the classifier), of the top level's own logic and of the whole block; a power
report of the whole block; gate-level simulation of a laid-out netlist.
`.ci/run` of this tree took 3,022 s (50 minutes) in a fresh clone with an empty HOME,
pinned to two cores (`taskset -c 0,1`) while layouts ran on the machine's other six:
above the half hour the requirements aim at, within CI's limit. The commits after it
change documents, two top-level tests' calls of the MAC merge model set-up (arguments by
name, the same values; those tests rerun and pass) and the clock-gate equivalence script,
which `.ci/run` does not run.
