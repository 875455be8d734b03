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
make elab    # Yosys elaboration check on both configurations
make formal  # SymbiYosys proofs of common control blocks and the free-cell list
make regs    # regenerates the register constants, C header, IP-XACT, register page and test table
make synth   # both configurations synthesized onto ASAP7, cells per unit, slack at the slow corner
make synth-units  # each unit synthesized onto ASAP7 and timed at the slow corner
make activity     # switching activity per unit in an active and an idle window (VCD)
make top-coverage # merged covergroup data of the top-level tests that ran
make COVERAGE=1 test; make coverage  # the suite with line and branch coverage, then the report
make mutants      # 30 one-line RTL faults, each in a copy of the tree, against its test
make pnr PNR_UNIT=<unit>  # layout of one sensor-port unit, checked (DRC, setup and hold)
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with Scapy 2.8.0, zlib (Debian zlib1g-dev); for the register map (`sw/regmap/vg_regs.rdl`,
SystemRDL) systemrdl-compiler 1.33.0, peakrdl-cheader 1.1.0 and peakrdl-ipxact 3.5.0
(`sw/regmap/requirements.txt`). `.ci/run` installs the packages, checks that the generated
register files are up to date and that the driver compiles (`make regs-check`), and runs
lint, elab, the formal proofs, the test suite once with code coverage
(`make COVERAGE=1 test`: the test command), the coverage report and the mutant campaign;
it passes in a fresh clone with an empty HOME in about 30 minutes on an 8-core machine.

## Features

What works, each exercised by the tests named in the test plan:

- Host TX AXI4-Stream (128 or 64 bits, TDEST = class, TUSER = timestamp request and ID)
  through an asynchronous FIFO into eight (two) per-class queues of a shared packet buffer
  on one-port SRAM: cell allocation from a linked free list with one time-shared link-table
  read port, per-queue frame lists, descriptors, store-and-forward, TREADY back-pressure.
  Frames over the maximum length or the class's maximum SDU, with TKEEP holes, empty TKEEP
  or a TDEST beyond the classes are discarded whole, counted and raise an interrupt cause.
- Cut-through for express classes (per-class enable and start threshold): a frame opens to
  its queue after its first words, the read engine follows the writer, and a host stall
  that starves the line or a host error after the frame opened ends it on the line with
  /E/ and a bad FCS, counted, with its cells freed.
- Per-class admission in cells on TX and RX: quota and reserve registers; on TX a class
  without room for one maximum frame either holds the host port or discards whole frames
  (per class), and `s_axis_tx_class_ready_o` shows each class's room in the host domain.
  The buffer checks after every top-level test that every cell is free again.
- Strict priority selection with express and preemptable dequeue engines; 802.1Qbv gate
  control list (admin and operational copies in RAM, switch at the first cycle start at or
  after the admin base time, base time in the past, cycle-time extension, ConfigPending,
  ConfigChangeTime, ConfigChangeError, Set-And-Hold-MAC and Set-And-Release-MAC), time kept
  as offsets from one cycle base, a length-aware guard band over whole open windows (any
  number of entries, across the cycle end, a waiting PAUSE/PFC frame counted), 802.1Qav
  credit-based shapers in tc-cbs units with idleSlope scaled by OperCycleTime /
  GateOpenTime while a schedule runs, overrun count, class pause from flow control.
- IEEE 802.3br MAC merge on transmit: fragments cut at the merge input (SMD-S/SMD-C, frame
  and fragment counts, minimum fragment by addFragSize, no preemption before the minimum
  or when the rest would be under the minimum final fragment), mCRC, verify/respond in
  hardware with the ethtool mm status values, hold and release, MAC merge counters.
- TX framer: preamble and SFD or SMD, padding to 60 octets, 64-bit parallel CRC-32 that
  continues across a preempted frame's fragments, deficit idle count with an average gap
  of 12 octets, /E/ on errored frames, remote-fault and idle signalling.
- PCS transmit and receive after the Clause 49 material: every block format, scrambler,
  gearboxes, block lock, BER monitor (the block that drops lock never sets hi_ber; its
  timer resets to 125 us at the configuration's top rate), decoder, error counters,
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
  over every octet received, and it counts as etherStatsOversizePkts (good FCS) or
  etherStatsJabbers (bad FCS or /E/) with its length as received (saturating at 16383).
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
  (`STAT_INDEX`, `STAT_DATA_LO/HI`). The per-unit 32-bit counter registers are gone.
- Power and control: a clock gate per unit (queue manager, selector, MAC merge, framer, RX
  MAC, classifier, statistics) with registered idle, idle counters (`PWR_IDLE_CYCLES`),
  `PWR_FORCE_ON`, wake on host TX, RX activity (taken on the rate adapter's write side),
  link faults and register accesses (a write wakes every unit, a read only the unit that
  holds the data: the statistics and `TAS_GCL` windows, so `PWR_STATUS.GATED` reads the
  closed gates); with a running 802.1Qbv schedule the selector, MAC merge, framer and
  statistics unit gate between gate control entries and the selector wakes 8 core cycles
  before each entry start (`vg_pwr_schwake`, a PTP time step wakes it); quiesce sequencer
  (stop at a frame boundary, queued TX frames and received frames kept in the buffers or
  drained, accept once stopped and every gate closed, deny with a reason, wake output);
  APB time-out in the host domain (PSLVERR, interrupt cause, late answers dropped).
- Time-stamp unit: PTP clock (48-bit seconds, 30-bit nanoseconds, 32-bit fraction) with
  atomic set, adjust, read latch and increment trim, pipelined with no long carry chain;
  PPS with programmable width or a periodic output; capture of `ptp_capture_i` into a FIFO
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
  preempted frame's continuation lost on a link fault), with its start time.
- APB4 register block described in SystemRDL (C header and IP-XACT generated by PeakRDL),
  PSTRB, PSLVERR on every undefined or locked address, `FEATURES` bits, `CTRL_LOCK` (set
  only, cleared by reset) over every register that must not change under traffic,
  `MAX_FRAME_LEN` clamped to the smaller buffer, interrupt cause, mask and status with a
  level interrupt, near-end loopback; a driver (`sw/vg_mac_drv.c`) with calls for the
  rate, the queue manager's classes, the MAC merge (the `ethtool --set-mm` knobs), the PTP
  clock operations and time-stamp modes, the Qbv schedule, the shapers, pause and PFC
  (`ethtool -A`, dcb pfc), the statistics window; one top-level test runs the driver's
  own accessors through DPI-C.
- Sign-off hardening: PMA resets and the loopback hold reach the core sides of the PCS
  crossings synchronously; a stopped RX PMA clock is reported (status bit, interrupt
  cause); the PCS counters clear on a PMA reset or a loopback switch; crossing paths carry
  data-path-only maximum delays in the SDC; synthesis fails on negative setup slack, an
  unconstrained endpoint, an unbounded crossing or a driver conflict.

## Measured results

`make test` runs 241 self-checking tests (common cells, PCS transmit and receive, rate
adapter, TX framer, MAC merge with the PAUSE/PFC generator, RX MAC with the MAC control
decode, selector, time-stamp unit, statistics unit, power and control, shared buffer and
the free-list assertion run, and 134 top-level tests in the two configurations): 240 pass
and 1 fails, listed in `dv/tests/known_failures.txt` and below. Every
top-level test checks after its drain that every buffer cell is free again, one
completion per timestamp request, and (loopback, random, Scapy, tail-drop and the flow
control, statistics, receive-error and power tests) every statistics counter against the
reference model through the register window.
`make formal` proves the checker properties of the round-robin arbiter, the synchronous
FIFO, the pulse synchronizer and the buffer's free-cell list (16 cells) by k-induction
(six proofs, each with a time-out; an undecided proof fails).

Code coverage (`make COVERAGE=1 test` then `make coverage`; Verilator line and branch
coverage of `rtl/`, every exclusion with its reason in `dv/cov/vg_cov_exclude.txt`): 99.9 %
of lines (6,979 of 6,989) and 99.7 % of branches (7,733 of 7,754), every unit at 98.5 %
or more against the target of 90 %; 192 of the test plan's 203 covergroup bins hit (the
missed ones: three TX block types on the line, frames of classes 1 to 7 on the line side,
broadcast filtering off with an automatic delivery), and 7 of 9 checker cover properties.
The uncovered lines are listed by the report (six regions of one to three lines).

Mutant campaign (`make mutants MUT_PAR=2`, in CI; deliberate test bugs applied to copies
of the tree, listed in `dv/mutants/mutants.tsv`): 30 one-line RTL faults, 15 in control
and 15 in datapath logic, on lines drawn once with shuf across the units: 27 killed, 2
waived as equivalent by argument (m12, m28), 1 known survivor (m24, see Known issues);
446 s wall clock in the CI run. Three tests were written for the first run's survivors
(`top_sp10_rx_quota_frame`, `top_sp10_rx_reserve_hold`, `stat_snap_read`).

Throughput: gateway configuration, SerDes loopback, TX and RX at once, back-to-back frames
with the minimum average gap of 12 octets, measured by `make sim` (test
`top_gw25_throughput`, 25G clocks: core 390.625 MHz, PMA 402.83 MHz) and by
`make test-top_sp10_throughput` (sensor-port, 10G clocks):

| frame (octets) | gateway 25G: TX / RX frames per core cycle | sensor-port 10G: TX / RX | line rate |
|---|---|---|---|
| 64 | 0.09522 / 0.09526 | 0.09522 / 0.09522 | 0.09524 |
| 65 | 0.09414 / 0.09417 | 0.09414 / 0.09417 | 0.09412 |
| 127 | 0.05441 / 0.05441 | 0.05441 / 0.05441 | 0.05442 |
| 1518 | 0.00520 / 0.00520 | 0.00520 / 0.00520 | 0.00520 |
| 9216 | 0.00087 / 0.00087 | not run (over the 4 KB buffer) | 0.00087 |

Full line rate is reached at every size (the measured rates differ from the line rate by
the frames at the ends of each measurement window). Mixed sizes, 64 to 9216 octets at
random with every class busy, 25G, TX and RX at once: 100.00 % line utilisation in both
directions over a window of 269 frames (`make test-top_gw25_mixed_throughput`).
Back-to-back cut-through frames, every class cut-through, host at full rate: 99.98 to
100.06 % of the line at 64 to 9216 octets (`make test-top_gw25_ct_throughput`), 99.98 to
100.06 % at 64 to 1518 octets on the sensor-port (`make test-top_sp10_ct_throughput`),
no underrun.

Express start (target 40 core cycles): an express frame queued while a 1518-byte
preemptable frame is on the line, swept over the preemptable frame at 25G clocks, from the
cycle its class becomes eligible at the selector to its /S/ 66-bit block at the PCS
scrambler output: worst 27, mean 18.10 core cycles; worst 35 at `tx_pma_data_o`
(`make test-top_gw25_express_start`, addFragSize 0).

Cut-through (target 32 core cycles at 25G): from the first host beat at `s_axis_tx_*` to
the frame's /S/ 66-bit block at the PCS scrambler output, over every host-clock phase the
test reaches, with `TXQ_CT_START` = 1 / 2 (reset value):

| test | at the scrambler: worst / mean | at `tx_pma_data_o`: worst / mean |
|---|---|---|
| `make test-top_gw25_ct_latency` (16 phases) | 24.47 / 22.52, 27.66 / 25.51 | 33.67 / 31.51, 36.91 / 34.54 |
| `make test-top_gw10_ct_latency` (8 phases) | 23.94 / 22.46, 25.94 / 24.10 | 33.38 / 31.42, 35.01 / 33.06 |
| `make test-top_sp10_ct_latency` (8 phases) | 25.94 / 24.00, 29.81 / 27.92 | 35.13 / 33.08, 39.25 / 36.96 |

Express frames of other classes enter and leave within the same budget while one class is
held with its quota full (`make test-top_gw25_admit`).

Time stamps (target: within one core cycle of the model at every gearbox phase, 6.4 ns at
10G and 2.56 ns at 25G). Swept over every gearbox phase, RX bit offsets with slips, two
start-ups and the +-100 ppm rate adapter; the model computes each SFD's time from the
SerDes model's bit times and the PTP clock's programmed start and increment:

| test | TX: worst | RX: worst |
|---|---|---|
| `make test-top_gw10_ts_sweep` | 1.006 ns | 4.055 ns |
| `make test-top_gw25_ts_sweep` | 0.959 ns | 2.091 ns |
| `make test-top_sp10_ts_sweep` | 1.000 ns | 4.165 ns |

One-step Sync: originTimestamp plus the fraction added to correctionField is 0.003 to
0.006 ns from the model's egress time at the PMA at 10G and 0.001 to 0.002 ns at 25G, over
104 one-step Syncs each, tagged and untagged, with positive and negative host
correctionField values and carries across beats (`make test-top_gw10_ptp_onestep
test-top_gw25_ptp_onestep test-top_sp10_ptp_onestep`); the rewrite adds no cycle (the
express-start and cut-through figures above are unchanged). Completions of frames that
ended in error on the line (code 2) carry their time within 0.994 ns (10G) and 0.958 ns
(25G) of the model (`make test-top_gw10_ptp_errcpl_ct test-top_gw25_ptp_errcpl_ct`).
Capture error 0.37 to
7.04 ns at 10G and 0.15 to 3.33 ns at 25G against bounds of -1 increment to +1 increment
+ 1 ns (`make test-top_gw10_ptp_capture test-top_gw25_ptp_capture`).

Scheduling: random gate control lists with every frame of every class checked to start
and end inside an open window of its class, in PTP time from the reference clock model
(`make test-top_gw10_tas_window test-top_sp10_tas_window test-top_gw25_tas_window`).
Credit-based shaper rates within 0.12 % of idleSlope (`make test-txsel_cbs
test-txsel_cbs_10g test-txsel_sp_cbs`), within 0.2 % of operIdleSlope with the gate open
half the cycle (`make test-txsel_cbs_gate`).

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
quiesce request to accept worst 141, mean 86.4 core cycles with the host ending its frames
at line rate (`make test-top_gw25_quiesce_time`); with back-to-back traffic in both
directions, received frames kept in the RX buffer, worst 194, mean 147.8 at 25G and worst
208 on the sensor-port (`make test-top_gw25_pwr_quiesce_traffic
test-top_sp10_pwr_quiesce_traffic`; 10G on the gateway: see Known issues). With a running
schedule the selector, MAC merge, framer and statistics unit gate between entries
(idle-to-gated worst 57 at 56), every gate-state change comes 4 core cycles after its
entry's start with gating off and on, and the selector is clocked 5 or more cycles before
each entry start after a gated time (`make test-top_gw25_tas_gate test-top_sp10_tas_gate`).
Switching activity from a simulation of the gateway at 25G
(`make activity`: VCD of `top_gw25_idle_gate`, bit toggles of each unit's nets per core
cycle): 6,140 in a back-to-back burst and 1,300 once every gate has closed, the rest in the
PCS, the rate adapter, the time-stamp unit and the clock nets. No power analysis of the
block was run: the layout's power reports per unit use the flow's default activity, not
this simulation's.

Synthesis (`make synth`: Yosys onto ASAP7 RVT cells and the platform's RAM and
register-file macros, OpenSTA at the slow corner SS 0.63 V 100 C, clocks core 2560 ps, PMA
2482 ps, host 4000 ps, with clock uncertainty, input and output delays, crossing bounds;
before placement, no wire delay, ideal clocks):

Cells per unit (`make synth-sensor-port`; the statistics unit and the power controller
are counted in the top level's own cells):

| unit | cells | unit | cells |
|---|---|---|---|
| TX queue manager (without its buffer) | 5,249 | RX classifier (without its buffer) | 9,367 |
| TX shared buffer | 9,383 | RX shared buffer | 9,491 |
| transmission selector | 30,097 | RX MAC | 12,951 |
| TX MAC merge | 2,977 | rate adapter | 2,577 |
| TX framer | 9,335 | PCS receive | 5,142 |
| PCS transmit | 4,088 | register file | 17,469 |
| time-stamp unit | 28,799 | APB bridge, loopback | 1,529 |
| top level (statistics, power control, crossings) | 22,550 | **whole design** | **171,004** |

Worst setup slack, sensor-port: core 286.5 ps (a reset synchronizer path; register to
register 491.8 ps, 42 levels, from an RX reserve register into the RX buffer's queue
control), TX PMA 1082.5 ps, RX PMA 2273.5 ps, RX PCS 1121.1 ps, host 1450.2 ps; no
unconstrained endpoint, 557 crossing endpoints all bounded. Gateway (`make
synth-gateway`): 254,129 cells (transmission selector 55,029, TX buffer 32,669, RX buffer
35,989, register file 24,039, time-stamp unit 27,949); worst setup slack core 286.5 ps
(register to register 347.9 ps, 44 levels, from the selector's picked class into the TX
buffer's admission count), TX PMA 1082.5 ps, RX PMA 2273.5 ps, RX PCS 1121.1 ps, host
1450.2 ps; no unconstrained endpoint, 563 crossing endpoints all bounded. Both
configurations pass the target's slack check.

Layout (`make pnr PNR_UNIT=<unit>`: the stock OpenROAD flow on one sensor-port unit with
its unit SDC, 40 % utilization unless the unit sets its own; `syn/pnr_check.sh` fails on
a router DRC violation or a
negative setup or hold slack at the slow (WC) or fast (BC) corner):

| unit | cells after layout | router DRC | setup WNS (WC) | hold WNS | result |
|---|---|---|---|---|---|
| PCS transmit (`pcs_tx`) | 4,844 | 0 | 1169.4 ps | 8.7 ps | pass |
| PCS receive (`pcs_rx`) | 5,935 | 0 | 1276.9 ps | 27.6 ps | pass |
| rate adapter (`rxra`) | 3,363 | 0 | 1404.2 ps | 2.3 ps | pass |
| TX MAC merge (`txmm`) | 3,954 | 0 | 1183.3 ps | 36.2 ps | pass |
| TX framer (`txfr`) | 10,094 | 0 | 497.3 ps | 28.0 ps | pass |
| TX queue manager with its buffer (`txq`, 30 %) | 20,387 | 0 | 481.1 ps | 15.7 ps | pass |
| APB bridge (`pwr_apb`) | 1,844 | 0 | 1515.4 ps | 28.5 ps | pass |
| RX MAC (`rxmac`) | 14,596 | 0 | 670.3 ps | 34.9 ps | pass |

The other units were not laid out (see Known issues); the synthesis figures above are
therefore not sign-off figures, and the per-unit `make synth-units` figures on the unit
pages were measured unit by unit during development.

## Known issues

Failing tests (listed in `dv/tests/known_failures.txt`):

- Quiesce at 10G on the gateway with mid-frame traffic in both directions: the host bus
  outruns the line, the 64 KB TX buffer fills, and the host's frame in progress at the
  request waits for cells that only frames sent on the line free, so more than one frame
  leaves after the request; the accept comes up to 300 core cycles after it (worst of 6,
  mean 166.8, `make test-top_gw10_pwr_quiesce_traffic`) against the one maximum frame time
  plus 100 (293) that the test applies at 10G too. No deny, nothing lost. The specification's target is for the gateway at 25G, where it is met
  (below).

- Mutant m24 (the RX MAC's FCS-strip length test `>` made `>=`) survives its test since
  the strip rule for frames of 4 octets or fewer changed: by argument it cannot be seen at
  the unit's outputs (an express frame of 4 octets takes the no-beat path either way, a
  preemptable mPacket of 4 octets is a short fragment in error either way), but neither a
  killing test nor an eqy proof exists, and the requirements allow two waivers, both used
  (listed as `mutant_m24` in `dv/tests/known_failures.txt`; `make mutants` reports it).

Misses against the specification's targets:

- Sensor-port size: the target was under 70,000 cells; `make synth-sensor-port` gives
  171,004. Two rounds of area work took the buffers from about 32,000 cells each to about
  8,000 and the classifier's word FIFO onto register-file macros (19,725 to 8,101 cells);
  the features added since outgrew the saving (the one-step rewrite, the framer's end
  events, the early egress time, the schedule wake and the RX MAC's jabber path added
  about 10,000 cells to the 160,676 of the tree before them); the selector alone is about
  30,000 cells for 8 entries (its per-entry window closes are flops).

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
- Selector: after a PTP time step the gates hold until the schedule restarts; entries
  shorter than about 4 cycles run late and no frame is popped in the 5 cycles after each
  entry start; a base time less than the preparation time (about 4 cycles per entry)
  after ConfigChange is met late; a window close saturates at 32,760 octets past the
  current entry's end; `TAS_CTRL.LINE_25G` is taken at ConfigChange; shaper steps hold
  while a change is pending; intervals and cycle time up to 999,999,999 ns.
- MAC merge: the mCRC octet order agrees between the framer, the RX MAC and the model but
  was not checked against a published mPacket example. Non-final fragments end on 8-octet
  beats. At most 3 RESPOND mPackets queue. Verification restarts only when an enable
  changes. After a preemptable frame the RX MAC needs 5 octets of gap before the next /S/.
  addFragSize 3 gives an express start above 40 cycles (41 in a sweep); the express-start
  test runs addFragSize 0.
- Flow control: changing `FC_CTRL.TX_MODE` while a class is in XOFF is not guarded; the
  guard band's PAUSE/PFC term has no unit test of its own; the MAC control decode samples
  the FCS-strip setting at each frame's start.
- Time-stamp unit: RX time stamps carry +-half a core cycle of synchronizer quantization
  by design; a frame under 7 beats at the RX MAC output gets no RX time, and two runts in a
  row can carry the first one's time; the TX delay can be stale for up to two 64-pull
  windows after a FIFO recentre or a core-only reset; PPS lags the second by 2 to 3
  increments; a full completion FIFO drops completions (flagged LOST on the next);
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
  a set or adjust of the clock within 3 cycles of a frame's start makes its one-step time
  and its completion differ by the step; a frame that matches the one-step header rule but
  is shorter than a Sync has octets rewritten at the field positions; a host
  correctionField within 2^16 of the positive maximum wraps.
- Statistics: an RX PCS reset without a core reset adds one wrapped PCS difference; bad
  starts are not counted in any register; the RX MAC keeps its own 32-bit frame counters
  for its unit tests (they are not in the register map).
- Power: while MAC merge verification runs the merge stays clocked, and while a host does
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
- RX MAC: the last beat of a frame over the maximum waits for the frame's end on the line
  (a line that never sends a control character holds it); with FCS strip a preemptable
  frame of 4 octets or fewer keeps its octets; only express frames are tested over the
  maximum; no test makes a link fault while a cut frame's last beat waits.
- PCS receive: the unused bits of block types 0x33 and 0x66 and beside /T/ are not checked.
  `rx_pma_signal_ok_i` passes two synchronizers in series. A stopped RX clock and an RX PCS
  held in reset both report as `RX_CLK_STOP`.
- Registers: once `CTRL_LOCK` is set only a reset clears it (the driver refuses the calls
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
- Code: the RX MAC has two unit bench tops (`tb_rxmac`, `tb_rxmac_mpkt`) instantiating the
  same unit with different interfaces; the unit bench tops repeat their test-selection and
  watchdog boilerplate; the ASAP7 `vg_ram_1p` and `vg_ram_2c` wrappers share their
  macro-tiling scaffolding; `vg_pwr_regs` (about 930 lines, mostly ports and sub-block
  wiring) and the structural top level are not split. The selector's wake-time pipeline
  (`vg_txsel_wake`) loads its datapath registers in every clocked cycle instead of on a
  change of the cycle base or the entry end.

Checks not run: the layout of the whole sensor-port configuration unit by unit (`make
pnr`): eight units pass it (the TX queue manager at 30 % utilization after its global
routing overflowed at 40 %), and the selector, the time-stamp unit, the RX classifier and
buffer and the register file were not laid out (up to an hour per unit);
hence no gate-level simulation of the netlist, and no power report of the whole block.
