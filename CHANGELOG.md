# Changelog

Every change of the block that software or an integrator can see is listed here, newest
first. A release is named here at the commit where it stands, with the `VERSION` register
value it carries (`MAJOR.MINOR`, register 0x0004).

## Unreleased

No release has been named yet. `VERSION` reads 1.0 (0x00000100), the first release this
tree prepares. What the tree has:

### Block and configurations
- A 10/25 Gb/s time-sensitive Ethernet MAC with a 10GBASE-R/25GBASE-R 64b/66b PCS in
  Verilog-2005, one top level `vg_mac_top` with its parameters checked at elaboration; a
  parameter out of range stops simulation, lint and synthesis.
- Two shipped configurations: gateway (10/25G, 128-bit host bus, 8 classes, 64 KB TX and
  RX buffers, 256 gate control entries, 4 shapers) and sensor-port (10G, 64-bit host bus,
  2 classes, 4 KB buffers, 8 entries, 1 shaper).

### Data path
- Host TX AXI4-Stream into a TX queue manager with eight per-class queues in a shared
  packet buffer, store-and-forward and cut-through for express classes, per-class cell
  admission (quota, reserve, hold or discard) and class room status to the host.
- Transmission selector: strict priority, IEEE 802.1Qbv gate control list with admin and
  operational lists and ConfigChange at a PTP time, length-aware guard band, IEEE 802.1Qav
  credit-based shapers, Set-And-Hold-MAC and Set-And-Release-MAC.
- IEEE 802.3br MAC merge on transmit and receive: fragments, mCRC, verify and respond,
  hold and release, reassembly with error discard.
- TX framer (preamble, SFD/SMD, padding, CRC-32, deficit idle count) and PCS transmit
  (encoder, scrambler, gearbox, scrambled-idle test pattern); PCS receive (gearbox, block
  lock, BER monitor, descrambler, decoder, error counters); RX rate adapter with the
  Clause 46 link-fault rules.
- RX MAC (SFD/SMD, FCS, runt, oversize and jabber), RX classifier and buffer (unicast
  table, multicast hash, VLAN PCP to class map, per-class queues) to the host RX
  AXI4-Stream with status and time stamp in TUSER.
- IEEE 802.3x PAUSE and IEEE 802.1Qbb PFC: decode, quanta timers and class pause on
  receive; XOFF/XON generation from the RX queue levels on transmit.

### Scheduling, shaping and preemption
- The 802.1Qav shapers follow the IEEE 802.1Q credit curve: the credit falls at sendSlope
  while the class's frame is on the line and rises at idleSlope while it waits; hiCredit
  and loCredit apply to that curve, so the values `tc cbs` computes give the configured
  share.
- The guard band charges an express frame behind a preemptable frame on the line only up
  to that frame's next allowed cut (exported by the MAC merge); a MAC control frame is
  charged as express.
- holdAdvance and releaseAdvance (`MM_HOLD_ADVANCE`, `MM_RELEASE_ADVANCE`, read only, ns):
  the schedule issues Set-And-Hold-MAC and Set-And-Release-MAC that far ahead of their
  entry; while preemption is not active a hold does not stop preemptable traffic.
- After a PTP set, adjust or increment change the operational schedule re-anchors to the
  cycle position of the new time; a pending change is recomputed.
- MAC merge verification restarts on a link failure.
- Statistics: per-class transmission overruns and maximum-SDU drops, verification
  restarts, reassembly closes, schedule re-anchors.
- Strict priority holds across a pop: a lower class no longer leaves between frames of a
  higher class after a short frame.
- The guard band takes back a preemptable frame's unused fragment allowance at its end on
  the line, so express windows after a preemptable stream are no longer refused.
- A data frame popped before a PAUSE or PFC took effect and held afterwards (quiesce hold,
  the other engine's frame, `MAC_CTRL.TX_EN` low) no longer starts inside the pause.
- `MAC_CTRL.TX_EN` low stops new frames and mPackets at the MAC merge (a frame the merge has
  started, or already handed to the framer, still goes), and a data frame held for a pause
  waits there: MAC control frames, VERIFY and RESPOND go ahead of it while the pause lasts.
- The framer never starts a frame in the word after a word that holds /E/: the frame
  queued behind a frame that ends in error is no longer lost as an error block.
- The queue engines send a stored frame without a gap on the sensor-port's 64-octet cells
  too (the second cell's link comes with the pop).
- An open cut-through frame aborted before any engine popped it completes with code 1.

### Time, statistics and power
- Time-stamp unit: PTP clock with set, adjust and frequency trim, PPS or periodic output,
  capture input, TX two-step completions on their own AXI4-Stream, one-step Layer-2 Sync,
  RX time stamps.
- Statistics unit: IEEE 802.3 Clause 30 and RMON counters in SRAM, snapshot, clear-on-read,
  read through one register window.
- Clock gate per unit with idle detection, quiesce handshake (request, accept, deny) and
  wake output.

- PPS in the first cycle at or past each second boundary, with a signed offset register
  (`PTP_PPS_OFFSET`); the periodic output's next edge is rebuilt from the new time after a
  set or adjust.
- TX completions take the early egress time that one-step uses and carry a STEPPED bit
  when a clock step fell in their window; an RX time stamp whose window holds a step is
  withheld.
- RX: etherStatsOversizePkts and etherStatsJabbers by RFC 2819 (over 1518 octets),
  aFrameTooLongErrors against the configured maximum, undersize only when otherwise well
  formed; PAUSE/PFC decoded on the preemptable context too; a reassembly time-out
  (`RX_REASM_TIMEOUT`) and the quiesce accept close an open reassembly; the BER monitor
  clears hi_ber at every window end with fewer than 16 invalid headers.
- Quiesce: a register write or RX activity during the stop sequence is never lost.

### Registers and software
- APB4 register block described in SystemRDL, with the C header, IP-XACT, register page
  and test table generated from it (`make regs`); PSLVERR on undefined, read-only and
  locked offsets; `CTRL_LOCK`; one level interrupt with cause, mask, status and set.
- `MAC_CTRL` resets with transmit and receive disabled: the bring-up enables them once the
  MAC is configured.
- One rate select, `RATE_CTRL.RATE` (reset the configuration's top rate): the BER timer,
  the MAC merge millisecond, the selector's line rate and the PTP nominal increment follow
  it; their registers are overrides with an `OVR` bit each.
- A write whose PSTRB selects part of a field that spans several byte lanes answers
  PSLVERR and changes nothing (every such field of the map, from the register map source).
- A write-one-to-clear of an interrupt cause in the same cycle as a new event of that
  cause leaves the cause set.
- A gate control list window write changes only the byte lanes its PSTRB selects;
  `TAS_CHANGE_NS`, `TAS_CHANGE_SEC_LO/HI` and `STAT_DATA_HI` read 0 after reset;
  `TAS_STATUS.GATES` resets to every gate open (0x0000FF00 on the gateway, 0x00000300 on
  the sensor-port).
- The RX frame record of a preemptable frame cut at the maximum length counts all its
  octets (etherStatsOctets and the size histogram of the pMAC bank).
- `vg_mac_init` takes the 25G capability from `CONFIG`: on the gateway
  `vg_mac_set_rate` sets 10G and 25G.
- `CONFIG` and `CONFIG2` report the instance parameters a driver needs: classes, host bus
  width, rates, buffer sizes, shapers, gate control list depth and cell size.
- C driver `sw/vg_mac_drv.c` with calls for initialization, filters, loopback, interrupts,
  statistics, rate, queue manager, MAC merge, PTP clock and time stamping, schedule,
  shapers and flow control.

### Test and integration
- Clock gates take a scan shift enable (`scan_en_i`) apart from the static test mode
  (`dft_test_en_i`); in test mode every reset synchronizer is bypassed, so the internal
  asynchronous resets are controllable from the reset inputs.
- Class-based SystemVerilog testbench on Verilator with a transaction-level reference
  model, bound assertion checkers, formal proofs of the common control blocks, code and
  functional coverage, and a mutant campaign; lint (Verilator, slang, Verible) and a Yosys
  elaboration check; synthesis and per-unit layout flows for ASAP7.
- Every synchronizer's data input comes straight from a flop (the quiesce stop and the
  loopback signal detect now do); `make elab` checks it. Every port of the block and of
  each unit has maximum and minimum delays, and the flow fails on a port without one.
- `make docs-check`: every document parses with docutils without a warning.
- `make gls-reset` and `make gls-test`: gate-level simulation of the sensor-port netlist
  (every control output known after reset from an unknown start; one top-level test).
- The host RX stream's TLAST is low while TVALID is low (it was unknown from reset until
  the first beat).
