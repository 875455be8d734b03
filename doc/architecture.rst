=========================
Volga-MAC architecture
=========================

Volga-MAC is a 10/25 Gb/s time-sensitive Ethernet MAC with a 10GBASE-R/25GBASE-R 64b/66b
PCS. This page fixes the units, their boundaries, clocks and resets, bandwidth, latency
budget and every interface between units. Each unit's microarchitecture page refines its
unit and never changes an interface fixed here.

Block diagram
=============

::

   host domain (250 MHz)      | MAC core domain (390.625 / 156.25 MHz)          | PMA domains
                              |                                                  |
  s_axis_tx -> [async FIFO] --+-> TX queue manager --> transmission selector     |
                              |   (TX SRAM, 8 queues)    (strict prio, Qbv, Qav) |
                              |        | express stream      | preemptable stream|
                              |        +-----> TX MAC merge <-+                  |
                              |                   |                              |
                              |               TX framer --XGMII--> PCS TX enc/scr |
                              |                                  | [async FIFO]  | TX PMA
                              |                                  +-> gearbox ----+--> tx_pma_data
                              |                                                  |
  m_axis_rx <- [async FIFO] <-+-- RX classifier/buffer <-- RX MAC <-- RS  <------+-- RX PMA
                              |   (RX SRAM, 8 queues)                 rate adapter [async FIFO]
                              |                                         ^        |
                              |                                         +-- PCS RX (gearbox,
  APB4 --> APB bridge --------+-> register file, interrupts, power     |   lock, BER, descr,
  irq  <--                    |   time-stamp unit, statistics          |   decoder) <- rx_pma_data
                              |                                                  |

Units and owners of each folder under ``rtl/``:

==========  ============================================  ==================================
folder      unit                                          top module
==========  ============================================  ==================================
common      technology wrappers and common cells          (many)
buf         shared packet buffer (TX and RX)              ``vg_buf_top``
txq         TX queue manager                              ``vg_txq_top``
txsel       transmission selector                         ``vg_txsel_top``
txmm        TX MAC merge                                  ``vg_txmm_top``
txfr        TX framer                                     ``vg_txfr_top``
pcs_tx      PCS transmit                                  ``vg_pcs_tx_top``
pcs_rx      PCS receive                                   ``vg_pcs_rx_top``
rxra        RX rate adapter and reconciliation sublayer   ``vg_rxra_top``
rxmac       RX MAC and merge                              ``vg_rxmac_top``
rxcb        RX classifier and buffer                      ``vg_rxcb_top``
pwr         APB bridge, register file, interrupts, power  ``vg_pwr_apb``, ``vg_pwr_regs``
tsu         time-stamp unit                               ``vg_tsu_top``
stat        statistics                                    ``vg_stat_top``
top         block top level                               ``vg_mac_top``
==========  ============================================  ==================================

Clocks and resets
=================

============  ==========================  =======================  =========================
domain        25G                         10G                      ports
============  ==========================  =======================  =========================
host / APB    250 MHz                     250 MHz                  ``clk_host_i``, ``rst_host_ni``
MAC core      390.625 MHz (2.56 ns)       156.25 MHz               ``clk_core_i``, ``rst_core_ni``
TX PMA        402.83 MHz                  161.13 MHz               ``clk_txpma_i``, ``rst_txpma_ni``
RX PMA        402.83 MHz, recovered       161.13 MHz, recovered    ``clk_rxpma_i``, ``rst_rxpma_ni``
============  ==========================  =======================  =========================

* The core moves one 64-bit XGMII word per cycle: 390.625 MHz x 64 = 25 Gb/s,
  156.25 MHz x 64 = 10 Gb/s. The PMA interfaces move one 64-bit word per cycle:
  402.83 MHz x 64 = 25.78125 Gb/s = 25 Gb/s x 66/64.
* The TX PMA clock is frequency-locked to the core clock at exactly 66/64 (one reference
  feeds both, as in every BASE-R PHY). The core writes one 66-bit block per cycle into the
  TX async FIFO and the gearbox reads 32 blocks in 33 PMA cycles; the FIFO absorbs phase
  only. An overflow or underflow is flagged (status and interrupt) and the FIFO recentres.
* The RX PMA clock is recovered from the line and may be 100 ppm off the core clock either
  way. The rate adapter absorbs the offset by deleting and inserting idle columns.
* RX PCS clock: in near-end PCS loopback (``PCS_CTRL.LOOPBACK``) the PCS receiver takes
  the TX PMA data and the TX PMA clock through the glitch-free clock multiplexer
  ``vg_clk_mux2``; the muxed clock is called ``clk_rxpcs`` below. Its reset is held
  asserted while the multiplexer switches.
* Every reset input is active low and asynchronous; ``vg_rst_sync`` in each domain asserts
  asynchronously and releases synchronously. Control state is reset; datapath registers
  are not and carry enables.
* Reset-domain crossings: the core sides of the two PMA crossings (the PCS transmit FIFO's
  write side, and the rate adapter's read side with the register file's PCS status
  crossing) feed core logic that only the host and core resets clear (framer remote-fault
  input, RX MAC aligner, interrupt causes). A TX PMA, RX PMA or loopback-hold reset reaches
  them synchronously to the core clock: the TX PMA side's and the RX PCS side's
  synchronized resets pass a ``vg_sync_bit`` into the core domain, and the core-side
  ``vg_rst_sync`` takes that flag (with the host and core inputs, which assert at once as
  they do for every core flop). Such a reset asserts the core side 2 core cycles after
  the PMA side, just after a core clock edge, and releases it 2 core cycles after the PMA
  side has left reset, so the core side never runs against a PMA side held in reset.
* A stopped RX PCS clock is reported, not frozen: ``vg_pwr_clkmon`` (``u_rx_clkmon`` at
  the top level) sends a divided RX PCS clock into the core domain; after 128 core cycles
  without a change ``PCS_STATUS.RX_CLK_STOP`` is set and ``BLOCK_LOCK`` and
  ``RX_LINK_UP`` read 0; the ``IRQ_CAUSE.RX_CLK_LOSS`` cause marks each change (stop and
  restart). An RX PCS side held in reset counts as
  stopped. The PCS counters and the signal-detect status in the core domain are cleared
  with the core side of the receive path, so by a PMA reset or a loopback switch.

Clock-domain crossings. Every crossing goes through a common cell (table below), and
every crossing path is bounded in the timing constraints of the block and of each unit
alike (``syn/vg_common.sdc``, with one snippet per common cell in ``syn/cells/``): a
data-path-only maximum delay (``set_max_delay -ignore_clock_latency``) of the smaller of
the two clock periods, on the capture flops of each synchronizer (so on each bit of a
gray-coded pointer), on the destination word of ``vg_sync_bus`` and on the storage read
register of a ``vg_fifo_async`` in flops. The smaller period, not the destination's:
the bits of a gray-coded pointer must all arrive within one period of the faster side,
since the source moves the pointer once per source cycle (core-to-host pointers would
otherwise get 4,000 ps against a 2,560 ps source), and a handshake-qualified word must be
stable at its capture flops before the faster side can complete the handshake. Their hold
checks are false paths (the two clocks have no phase relation). No two clocks are
declared asynchronous, in the block or in a unit: a crossing path that no bound covers
is timed as an ordinary path and fails ``make synth``, and after layout the
bounds are checked again with the routed parasitics (``syn/pnr_signoff.tcl``, read by
``syn/pnr_check.sh``, which fails on a violated bound, as on a negative recovery or
removal slack, at either corner).


===================================  ==========================  ===========================
signal                               from -> to                  cell
===================================  ==========================  ===========================
host TX frames                       host -> core                ``vg_fifo_async`` in txq
host RX frames                       core -> host                ``vg_fifo_async`` in rxcb
APB request / response               host <-> core               ``vg_sync_bus`` in pwr
interrupt level                      core -> host                ``vg_sync_bit`` in pwr
quiesce request / accept / deny      host <-> core               ``vg_sync_bit`` in pwr (qsc)
quiesce stop / stop report           core <-> host               ``vg_sync_bit`` in txq
host TX busy (wake)                  host -> core                ``vg_sync_bit`` in top
RX activity (wake)                   RX PCS -> core              ``vg_sync_bit`` in pwr
APB time-out event                   host -> core                ``vg_sync_pulse`` in pwr
66-bit TX blocks                     core -> TX PMA              ``vg_fifo_async`` in pcs_tx
TX gearbox phase                     TX PMA -> core              ``vg_sync_bus`` in pcs_tx
TX FIFO underflow event              TX PMA -> core              ``vg_sync_pulse`` in pcs_tx
RX signal detect                     async -> RX PCS             ``vg_sync_bit`` in pcs_rx
RX XGMII words                       RX PCS -> core              ``vg_fifo_async`` in rxra
RX PCS configuration                 core -> RX PCS              ``vg_sync_bus`` in pwr
RX PCS status and counters           RX PCS -> core              ``vg_sync_bus`` in pwr
PTP capture strobe                   async -> core               ``vg_sync_bit`` in tsu
TX PMA side in reset                 TX PMA -> core              ``vg_sync_bit`` in top
RX PCS side in reset                 RX PCS -> core              ``vg_sync_bit`` in top
RX PCS clock activity                RX PCS -> core              ``vg_sync_bit`` in pwr
TX timestamp completions             core -> host                ``vg_fifo_async`` in tsu
core cycle count (gray, 6 bits)      core -> TX PMA              ``vg_gray_sync`` in pcs_tx
TX egress delay (quasi-static)       TX PMA -> core              ``vg_sync_bus`` in pcs_tx
core cycle count (gray, 6 bits)      core -> RX PCS              ``vg_gray_sync`` in pcs_rx
RX block time tags                   RX PCS -> core              ``vg_fifo_async`` in rxra
loopback select                      core -> TX PMA / RX PMA     ``vg_clk_mux2`` (internal)
every reset                          async -> each domain        ``vg_rst_sync`` in top
===================================  ==========================  ===========================

Bandwidth
=========

All figures are per direction unless noted. A 64-byte frame occupies 64 + 8 (preamble and
SFD) + 12 (average gap) = 84 octets on the line, 10.5 core cycles of 8 octets; a 9216-byte
frame occupies 9236 octets, 1154.5 cycles.

=====================================  =========================  ========================
figure                                 gateway, 25G               sensor-port, 10G
=====================================  =========================  ========================
line rate                              25 Gb/s = 3.125 GB/s       10 Gb/s = 1.25 GB/s
core clock x 8 octets                  390.625 MHz, 3.125 GB/s    156.25 MHz, 1.25 GB/s
host bus                               128 b x 250 MHz = 32 Gb/s  64 b x 250 MHz = 16 Gb/s
host beats per 64-byte frame           4 (16 ns)                  8 (32 ns)
line time of a 64-byte frame           26.9 ns                    67.2 ns
host beats per 65-byte frame (worst)   5 (20 ns) vs 27.2 ns       9 (36 ns) vs 68 ns
frames per second at 64 bytes          37.2 M                     14.9 M
packet SRAM word                       256 b                      256 b
SRAM slots (even write, odd read)      195.3 M/s each way         78.1 M/s each way
SRAM capacity per direction            50 Gb/s (2.0 x line)       20 Gb/s (2.0 x line)
SRAM words per 64-byte frame           2 (3 for 65 bytes)         2 (3 for 65 bytes)
SRAM slots needed per 64-byte frame    3 of 5.25 per direction    3 of 5.25 per direction
cells (CELL_BYTES)                     256 x 256 B                64 x 64 B
descriptor RAM ops per frame           1 write + 1 read           1 write + 1 read
link-table (flops) ops per frame       alloc per cell, 1 splice   alloc per cell, 1 splice
=====================================  =========================  ========================

Each buffer (TX and RX) is one ``vg_buf_top`` on its own one-port SRAM, so TX and RX at
full line rate at once use two independent SRAM sets: 8 x ``fakeram7_256x256`` for each
64 KB buffer and 2 x ``fakeram7_64x256`` for each 4 KB buffer. In a buffer the write side
(host TX or line RX) takes the even slots and the read engines take the odd ones: 32 bytes
per two cycles is twice the 8 bytes per cycle of the line, which leaves room for
descriptor refills, the cell-boundary bubble and the 2:1 burst of the host bus. The
descriptor RAM (``fakeram7_256x32`` for 256 cells) sees one write at commit and one read
at the head refill per frame, 2 accesses per 10.5 cycles at most.

The RX PCS delivers 32 words in 33 RX PMA cycles: 402.83 MHz x 32/33 = 390.625 MHz, the
core rate, +-100 ppm. At 100 ppm the rate adapter deletes or inserts one 4-octet column
per 80,000 octets, about one per 8.7 frames of 9216 bytes; every gap of at least 8 octets
between frames contains a whole aligned idle column, so each gap offers a deletion.

Latency budget
==============

Core cycles (2.56 ns at 25G). Targets: an express frame queued while a 1518-byte
preemptable frame is on the line starts within 40 cycles; cut-through express takes at
most 32 cycles from the first host beat to the first 66-bit block (``scr_blk_q`` of the
PCS transmitter, the /S/ block). The express column runs from the cycle the express
class's queue status is high, with no gate control list running, at ``TX_IPG`` = 12; its
merge row is the worst case of the TX MAC merge page ("Express-start budget"): an
mPacket with no allowed cut whose first beat the merge takes as the express frame arrives,
and p, up to 7, the pad slots of a frame under 60 octets just ahead of it. Its first four
stages take 12 cycles only when two of these meet, never all three: the selector's 5 in
the cycles after a pop of another class, the pop slot's 3 when the other engine takes the
both-idle pop slot or fetches a cell's link, the read's 5 when the other engine wins the
read turn. The cut-through column is for the gateway configuration at 25G clocks (128-bit
host bus at 250 MHz) with ``TXQ_CT_START`` = 1 on an idle line; each further start word
adds the time of two host beats (3.125 cycles on average, 2 to 4 as the host-to-core FIFO
delivers them). The figures are the cycles the code takes,
stage by stage; the top-level cut-through latency test measures the sum.

==========================================  ==============  ==============================
stage                                       express start   cut-through
==========================================  ==============  ==============================
host async FIFO (write, gray sync, FWFT)    -               3..4
second host beat of the first word          -               2
writer output register, odd write slot      -               1..2
open (write) to queue status                -               1
selector (register, encode, request)        3..5            3
pop slot: even cycle, the engine's turn     1..3            0..3 (both engines idle: one
while both engines are idle                                 pop cycle in 4 per engine)
read: slot, SRAM, prefetch FIFO             3..5            3 (5 while the preemptable
                                                            engine reads)
read engine output register (256 -> 64)     1               1
queue status to the first express beat      8..12           -
(the four rows above together)
merge: the preemptable mPacket on the line  <= 18 + p       -
to a beat that may end it (addFragSize 0)
mCRC, /T/ and gap before the express frame  3               -
merge output slice                          1               1
framer pipeline to /S/ with preamble        3               3
one-step rewrite in the framer's s1 stage   0               0 (correctionField carry by
(correctionField, originTimestamp)                          look-ahead, no added stage)
PCS encoder and scrambler                   3               3
sum                                         40 + p of 40    21..28 of 32
==========================================  ==============  ==============================

With ``TXQ_CT_START`` = 2 (the reset value) the cut-through sum is 23..32. After
``scr_blk_q`` the block crosses the TX FIFO into the TX PMA clock and the gearbox: 3 to 4
PMA cycles of pointer synchronization, the blocks ahead of it (the FIFO starts at a level
of 3, see the PCS transmit page) and 2 cycles of gearbox, about 7 core cycles in all to
the first PMA word that carries the /S/ block on ``tx_pma_data_o``.

Each unit's page gives its latency in cycles so that the budget can be checked unit by
unit; the top-level tests measure the sums (README, "Measured results").

Conventions for every interface
===============================

* Every core-domain unit takes ``clk_core_i`` and ``rst_core_ni`` (the shared packet
  buffer, an instance inside a unit, ``clk_i`` and ``rst_ni``); the units with a second
  domain list its clock and reset.
* Ports end in ``_i``, ``_o``; active-low in ``_ni``/``_no``. Configuration inputs are
  ``cfg_*``, status outputs ``sts_*``, free-running 32-bit wrapping counters ``cnt_*``
  and one-cycle event pulses ``evt_*``. All are in the unit's core-domain clock unless the
  port list says otherwise.
* valid/ready handshakes follow AXI4-Stream rules: a beat moves when both are high; valid,
  once high, holds with its payload until the beat moves; ready may depend on valid only
  through registers (no combinational path from valid to ready inside a unit).
* Internal frame streams carry 64 bits, lane 0 (``data[7:0]``) first on the line.
  ``bytes`` (1..8) counts valid lanes from lane 0 and is below 8 only on the ``eof`` beat.
  Frame sideband (class, length, timestamp request) is valid on the ``sof`` beat; error
  and status on the ``eof`` beat. A one-beat frame has ``sof`` and ``eof`` together.
* Constants come from the include files in ``rtl/include``: ``vg_xgmii.vh``,
  ``vg_pcs66.vh``, ``vg_mac.vh`` and the generated ``vg_regs.vh``. The shipped
  configuration (``cfg_gateway/vg_cfg.vh`` or ``cfg_sensor_port/vg_cfg.vh``) is chosen by
  the file list and feeds only the top level's parameter defaults.
* Every parameter range is checked at elaboration by a generate-if branch that, when the
  value is out of range, prints the range and calls ``$finish`` (simulation) and
  instantiates a module that does not exist, named after the check
  (``<module>_bad_<what>``, e.g. ``vg_mac_top_bad_classes``), so that lint and synthesis
  (slang, Yosys) stop there too, naming it.

Top level ``vg_mac_top``
========================

Parameters (defaults from the configuration include): ``HOST_DATA_W`` (64 or 128),
``NUM_CLASSES`` (2..8), ``TX_BUF_BYTES``, ``RX_BUF_BYTES`` (4096..65536, powers of two),
``CELL_BYTES`` (64 or 256), ``GCL_DEPTH`` (8..256), ``NUM_SHAPERS`` (1..4),
``RATE_25G`` (0 or 1).

=============================  ====  ===============  =====================================
port                           dir   domain           meaning
=============================  ====  ===============  =====================================
clk_host_i, rst_host_ni        in    host             host bus and APB clock, reset
clk_core_i, rst_core_ni        in    core             MAC core clock, reset
clk_txpma_i, rst_txpma_ni      in    TX PMA           TX PMA clock, reset
clk_rxpma_i, rst_rxpma_ni      in    RX PMA           recovered RX clock, reset
dft_test_en_i                  in    static           test mode: clock gates open, resets
                                                       bypass their synchronizers
scan_en_i                      in    static           scan shift enable: clock gates open
                                                       (tie 0 in functional use)
s_axis_tx_tdata_i [HW-1:0]     in    host             host TX data
s_axis_tx_tkeep_i [HW/8-1:0]   in    host             byte enables, contiguous from lane 0
s_axis_tx_tvalid_i             in    host
s_axis_tx_tready_o             out   host
s_axis_tx_tlast_i              in    host
s_axis_tx_tdest_i [2:0]        in    host             traffic class
s_axis_tx_tuser_i [8:0]        in    host             [0] timestamp request, [8:1] its ID
s_axis_tx_class_ready_o [NC]   out   host             class has room for one maximum frame
m_axis_rx_tdata_o [HW-1:0]     out   host             host RX data
m_axis_rx_tkeep_o [HW/8-1:0]   out   host
m_axis_rx_tvalid_o             out   host
m_axis_rx_tready_i             in    host
m_axis_rx_tlast_o              out   host
m_axis_rx_tdest_o [2:0]        out   host             traffic class
m_axis_rx_tuser_o [95:0]       out   host             RX status and timestamp, on TLAST
m_axis_ts_tdata_o [127:0]      out   host             TX timestamp completion
m_axis_ts_tvalid_o             out   host
m_axis_ts_tready_i             in    host
apb_psel_i                     in    host             APB4 slave
apb_penable_i                  in    host
apb_pwrite_i                   in    host
apb_paddr_i [15:0]             in    host             byte address, word aligned
apb_pwdata_i [31:0]            in    host
apb_pstrb_i [3:0]              in    host
apb_pprot_i [2:0]              in    host             accepted, not checked
apb_pready_o                   out   host
apb_prdata_o [31:0]            out   host
apb_pslverr_o                  out   host             undefined or locked address
irq_o                          out   host             level interrupt
tx_pma_data_o [63:0]           out   TX PMA           bit 0 first on the line
rx_pma_data_i [63:0]           in    RX PMA           bit 0 first on the line
rx_pma_signal_ok_i             in    RX PMA           PMA signal detect
pwr_quiesce_req_i              in    host             quiesce request (level)
pwr_quiesce_accept_o           out   host             quiesce accepted (level)
pwr_quiesce_deny_o             out   host             quiesce denied (level)
pwr_wake_o                     out   host             wake request to the power controller
ptp_pps_o                      out   core             pulse per second
ptp_capture_i                  in    async            time capture strobe
=============================  ====  ===============  =====================================

The power controller handshake (``pwr_quiesce_*``, ``pwr_wake_o``) is the quiesce
sequencer's (see "Power and control"). ``m_axis_ts_*`` and ``ptp_pps_o`` come from the time-stamp unit;
they stay inactive while its PTP registers are not connected (clock, PPS and capture off)
and the framer has no start-of-frame event.

Host TX AXI4-Stream rules: TKEEP is all ones except on the TLAST beat, where it is
contiguous from lane 0 and not zero. A frame with a TKEEP hole, an all-zero TKEEP, a
TDEST at or above ``NUM_CLASSES``, or a length (without FCS) over ``MAX_FRAME_LEN`` - 4
(or over the class's ``TXQ_MAX_SDU`` where that is set) is discarded whole by the queue
manager, counted, and raises ``IRQ_CAUSE.TX_DISCARD``; a cut-through frame that fails a
check after it opened is ended on the line in error instead (see "TX queue manager"). The
frame on the host bus excludes the FCS; the framer pads it to 60 bytes and appends the FCS.

Host RX AXI4-Stream: frames start with the destination address; the FCS is delivered
unless ``MAC_CTRL.FCS_STRIP`` (with it, a frame cut at the maximum length still delivers
every octet up to the maximum, and a frame of 4 octets or fewer is not delivered). TUSER on the TLAST beat: [13:0] length in bytes as
delivered, [24:16] RX status (``VG_RX_STAT_*``), [63:32] the nanoseconds and [95:64] the
low 32 bits of the seconds of the SFD timestamp, valid when status bit
``VG_RX_STAT_TS_VALID`` (TUSER bit 22) is set, else zero (see "Time-stamp unit" under
"Interfaces of the TSN features"). RX status bits: 16 FCS_ERR, 17 RUNT, 18 OVERSIZE, 19
PHY_ERR, 20 REASM_ERR, 21 VLAN, 22 TS_VALID, 23 MAC_CTRL, 24 LEN_ERR. A frame is bad with
any of FCS_ERR, RUNT, OVERSIZE, PHY_ERR, REASM_ERR, or LEN_ERR while
``MAC_CTRL.LEN_CHK_DROP`` is set; a bad frame is dropped unless ``MAC_CTRL.DELIVER_BAD``
is set, and one with REASM_ERR always.

Unit interfaces
===============

Common cells (``rtl/common``)
-----------------------------

Generic models in ``rtl/common/generic``; ASAP7 variants of the technology wrappers in
``rtl/common/asap7`` with the same module names, chosen by file list. Every cell has a
bound checker ``<cell>_chk`` in ``dv/assert``.

``vg_ram_1p #(WIDTH, DEPTH)``: one-port synchronous SRAM. ``clk_i, cs_i, we_i,
addr_i[AW-1:0], wdata_i, rdata_o``. Read data one cycle after ``cs_i & !we_i``, held
until the next read. No reset, no write mask (the ASAP7 fakeram has none). The ASAP7
variant tiles ``fakeram7_256x256`` / ``fakeram7_64x256`` / ``fakeram7_256x32`` macros.

``vg_ram_2c #(WIDTH, DEPTH)``: 1R1W, two clocks. ``wclk_i, we_i, waddr_i, wdata_i,
rclk_i, re_i, raddr_i, rdata_o`` (one cycle after ``re_i``, held until the next read). The
ASAP7 variant tiles the platform's one-read-one-write register files (``fakeregfile_32x46``,
``_64x64``, ``_128x64``) for arrays of at least 256 bits and 8 words, flops below.

``vg_clk_gate``: ``clk_i, en_i, test_en_i, scan_en_i, clk_o``; latch-based integrated
clock gate (ASAP7 ``ICGx1``: ``en_i`` on its enable, ``test_en_i | scan_en_i`` on its scan
enable). ``test_en_i`` is the static test mode, ``scan_en_i`` the scan shift enable; each
forces the gate open. Every instance takes them from the top-level ``dft_test_en_i`` and
``scan_en_i``.

``vg_clk_mux2``: ``clk0_i, clk1_i, rst_ni, sel_i, test_en_i, scan_en_i, clk_o``;
glitch-free. In test mode only ``clk0_i`` passes (``scan_en_i`` opens side 0 only) and its
per-side reset synchronizers are bypassed.

``vg_sync_bit #(WIDTH=1, STAGES=2, RESET_VAL=0)``: ``clk_i, rst_ni, d_i, q_o``. Each bit
synchronized on its own: for quasi-static or gray-coded signals only.

``vg_rst_sync #(STAGES=2)``: ``clk_i, rst_ni, rst_no, test_en_i``: asynchronous assert,
synchronous release; with ``test_en_i`` (static test mode, from ``dft_test_en_i``) high,
``rst_no`` is ``rst_ni`` itself, so that in test every internal asynchronous reset is
controllable from the reset inputs (the top level also masks the flop-driven terms of its
reset requests in test mode).

``vg_sync_pulse``: ``clk_src_i, rst_src_ni, pulse_i, clk_dst_i, rst_dst_ni, pulse_o``.
Request/acknowledge; a burst of source pulses yields at least one destination pulse.

``vg_sync_bus #(WIDTH)``: ``clk_src_i, rst_src_ni, src_valid_i, src_ready_o, src_data_i,
clk_dst_i, rst_dst_ni, dst_valid_o, dst_data_o``. Four-phase handshake; ``dst_data_o`` holds
the last word and ``dst_valid_o`` pulses for one destination cycle when it updates. With
``src_valid_i`` tied high it mirrors a status bus continuously.

``vg_high_for #(WIDTH, CYCLES)``: ``clk_i, rst_ni, lvl_i, long_o, long_nx_o``; per bit,
``long_o`` is high while ``lvl_i`` has been high in each of the last ``CYCLES`` cycles (a
saturating count per bit, registered), ``long_nx_o`` its next value. The MAC merge takes
its pause reaction time from it.

``vg_gray_cnt #(WIDTH)``: ``clk_i, rst_ni, cnt_o, gray_o``; a free-running cycle count and
its gray code in the same cycle, both registered (one bit of ``gray_o`` changes per cycle).

``vg_gray_sync #(WIDTH)``: ``clk_i, rst_ni, gray_i, bin_o``; a gray count from another
domain through ``vg_sync_bit`` (2 stages) and decoded: a value the count held, never ahead.

``vg_fifo_async #(WIDTH, DEPTH)``: ``clk_wr_i, rst_wr_ni, wr_valid_i, wr_ready_o,
wr_data_i, wr_level_o[LW-1:0], clk_rd_i, rst_rd_ni, rd_valid_o, rd_ready_i, rd_data_o,
rd_level_o[LW-1:0]``, ``LW = clog2(DEPTH)+1``, DEPTH a power of two of at least 8.
Gray-coded pointers through ``vg_sync_bit``; first-word fall-through read side. A write is
visible to the reader at most 4 read cycles later; levels are conservative.

``vg_fifo_sync #(WIDTH, DEPTH)``: ``clk_i, rst_ni, wr_valid_i, wr_ready_o, wr_data_i,
rd_valid_o, rd_ready_i, rd_data_o, level_o``. Flops, first-word fall-through, full
throughput.

``vg_reg_slice #(WIDTH)``: ``clk_i, rst_ni, s_valid_i, s_ready_o, s_data_i, m_valid_o,
m_ready_i, m_data_o``. Full-throughput skid buffer; every output registered.

``vg_arb_rr #(N)``: ``clk_i, rst_ni, req_i[N-1:0], advance_i, grant_o[N-1:0],
grant_idx_o``. Round robin, one-hot grant, pointer moves on ``advance_i``.

``vg_prio_enc #(N)``: combinational, ``req_i[N-1:0], grant_o[N-1:0], grant_idx_o,
any_o``. The highest index wins (traffic class 7 is the highest priority).

``vg_crc32_d64``: ``clk_i, rst_ni, valid_i, init_i, data_i[63:0], bytes_i[3:0],
crc_o[31:0]``. CRC-32 state register updated by ``bytes_i`` octets from lane 0 when
``valid_i``; ``init_i`` starts from ``VG_CRC32_INIT`` (the octets of that beat included).
``crc_o`` is the registered state, one cycle after the beat. FCS = ``~crc_o``, octet 0 in
``[7:0]``; after a frame and its good FCS the state is ``VG_CRC32_RESIDUE``. zlib's
``crc32()`` of the octets equals ``~crc_o``.

``vg_crc32_d64_next``: ``state_i[31:0], data_i[63:0], bytes_i[3:0], next_o[31:0]``; the
combinational next-state logic of ``vg_crc32_d64`` (which is this cell and one state
register), for a unit that keeps or loads more than one CRC state (a frame continued
across preemption fragments: the RX MAC's emit stage and the framer's FCS stage). One
8-octet XOR network serves full beats; a beat of 1 to 7 octets (the last of a frame) goes
through a cascade of a 4-, a 2- and a 1-octet network, each taken when its bit of
``bytes_i`` is set, in one 2.56 ns stage.

Shared packet buffer ``vg_buf_top``
-----------------------------------

Parameters ``NUM_QUEUES, BUF_BYTES, CELL_BYTES, NUM_RD, NUM_WR, CT_EN, DESC_W``. Folder
``rtl/buf``. The TX queue manager and the RX classifier and buffer each hold one
instance (core domain). One-port SRAM of 256-bit words (``vg_ram_1p``) split into cells of
``CELL_BYTES`` (64 or 256) bytes; a linked free-cell list and, per queue, a linked list of
frames in the same link table (flops, up to 4,096 bits; splicing a freed chain is one
operation, so nothing walks a list); a descriptor of ``DESC_W`` bits per frame stored at its
first cell with ``desc[13:0]`` the frame length in bytes; the head descriptor of every queue
cached in flops. SRAM slots alternate: even cycles write, odd cycles read, the read slot
shared round robin among the ``NUM_RD`` read engines. That gives 128 bits per cycle each
way, twice the 64-bit line rate (see Bandwidth). ``NUM_WR`` write contexts (1 or 2) and
cut-through (``CT_EN``, needs ``NUM_WR`` = 1) as in "Shared packet buffer: write contexts,
cut-through and admission" below.

* ``clk_i, rst_ni``.
* Write port: ``wr_valid_i, wr_ctx_i, wr_ready_o[NUM_WR-1:0], wr_data_i[255:0], wr_sof_i,
  wr_eof_i`` (last word of the frame), ``wr_queue_i[2:0]`` (every word), ``wr_desc_i``,
  ``wr_commit_i`` (with ``wr_eof_i``: 1 = append or finish the frame, 0 = abort and free its
  cells), ``wr_open_i``. ``wr_ready_o[k]`` is low while context ``k``'s next word needs a cell
  that its queue may not take; a writer that cannot wait (RX) aborts the frame instead. A
  frame needs at least one word.
* Admission: ``cfg_q_quota_i[NQ*16-1:0]``, ``cfg_q_reserve_i[NQ*16-1:0]``,
  ``cfg_room_cells_i[15:0]``.
* Queue status: ``q_nonempty_o[NQ-1:0]``, ``q_head_desc_o[NQ*DESC_W-1:0]`` (valid while
  non-empty), ``q_head_open_o[NQ-1:0]``, ``q_room_o[NQ-1:0]``, ``sts_free_cells_o[15:0]``,
  ``sts_q_frames_o[NQ*16-1:0]``, ``sts_q_bytes_o[NQ*20-1:0]`` (bytes of stored frames),
  ``sts_q_cells_o[NQ*16-1:0]``; all updated the cycle after a commit or pop. After a pop,
  ``q_nonempty_o`` and the head descriptor of that queue read empty for the 3 cycles of
  the head refill even when frames remain; a requester masks the queue for that time.
* Read engines r = 0..NUM_RD-1: ``rd_req_valid_i[r], rd_req_ready_o[r],
  rd_req_queue_i[3r+2:3r]`` pops the head frame of that queue (the queue must be
  non-empty); the engine then streams its words: ``rd_valid_o[r], rd_ready_i[r],
  rd_data_o[256r+255:256r], rd_sof_o[r], rd_eof_o[r], rd_err_o[r],
  rd_desc_o[DESC_W*r+:DESC_W]`` (descriptor on every word), and takes ``rd_drop_i[r]``.
  Cells return to the free list as they are read. The descriptor RAM and the engines'
  prefetch buffers are ``vg_ram_2c``; the link table has one time-shared read port.
* ``evt_underflow_o``: a pop of an empty queue (a protocol error of the requester).
* Latency: pop (even cycle) to the first word 3 cycles (5 while the other engine holds the
  read turn); ``wr_open_i`` to the first word of the frame popped right after it, 4 cycles.

TX queue manager ``vg_txq_top #(HOST_DATA_W, NUM_CLASSES, BUF_BYTES, CELL_BYTES)``
----------------------------------------------------------------------------------

* ``clk_host_i, rst_host_ni, clk_core_i, rst_core_ni``.
* Host TX AXI4-Stream, host domain: ``s_axis_tdata_i, s_axis_tkeep_i, s_axis_tvalid_i,
  s_axis_tready_o, s_axis_tlast_i, s_axis_tdest_i[2:0], s_axis_tuser_i[8:0]``, and
  ``s_axis_tx_class_ready_o[NC-1:0]`` (see "Interfaces of the TSN features").
* ``cfg_max_frame_len_i[13:0]``: frames longer than this minus 4 are discarded (or than
  the class's ``cfg_max_sdu_i`` where that is not 0). The cut-through and admission
  configuration ports are those of "Interfaces of the TSN features", TX queue manager.
* To the selector: ``q_nonempty_o[NC-1:0]``, ``q_head_len_o[NC*14-1:0]`` (class c in
  ``[14c+13:14c]``), valid from the cycle after a descriptor is committed or popped
  (opened, for a cut-through frame: then the provisional length).
* Dequeue from the selector, two engines (express ``e``, preemptable ``p``):
  ``deq_e_valid_i, deq_e_ready_o, deq_e_class_i[2:0]`` and the same with ``p``. An
  accepted request pops the head frame of that class and streams it on that engine's
  output. ``q_nonempty_o`` of the popped class reflects the pop in the next cycle.
  ``deq_*_ready_o`` stays low from a pop until the frame's first word reaches the engine,
  and while a cut-through frame's last word has not reached it (its registers only). A
  request for a class whose queue is empty in that cycle is taken and pops nothing: a
  writer's abort of an open frame that is not popped yet takes it off its queue without a
  pop, after the selector may have seen the queue non-empty.
* Output streams, one per engine (``tx_e_*`` and ``tx_p_*``): ``valid_o, ready_i,
  data_o[63:0], bytes_o[3:0], sof_o, eof_o, cls_o[2:0], tsreq_o, tsid_o[7:0],
  len_o[13:0], err_o``. An engine delivers one beat per cycle while ready, and inside a
  frame it has a beat in every cycle (the underrun rule below ends a cut-through frame
  that runs dry). ``err_o`` only on an ``eof`` beat.
* ``sts_free_cells_o[15:0]``, ``sts_q_frames_o[NC*16-1:0]``, ``evt_drop_o``; the discard
  record ``stat_txq_*`` of "Statistics unit vg_stat_top" (the discard counters are there);
  the status and events of "Interfaces of the TSN features".
* Error completions (core): ``evt_ts_disc_o``, ``ts_disc_tsid_o[7:0]``,
  ``ts_disc_cls_o[2:0]`` (one cycle, the cycle after the TLAST beat of a discarded frame
  that requested a timestamp and never opened to its queue; the class is the frame's
  TDEST) to the error-completion queue ``vg_tsu_errq`` in front of the time-stamp unit,
  and its ``ts_disc_ready_i`` back (a host frame's first beat is taken only while it is
  high). See "Time-stamp paths".

Transmission selector ``vg_txsel_top #(NUM_CLASSES, GCL_DEPTH, NUM_SHAPERS)``
-----------------------------------------------------------------------------

* ``clk_core_i, rst_core_ni``; ``q_nonempty_i``, ``q_head_len_i`` from the queue manager.
* ``cfg_tx_en_i``, ``cfg_preempt_map_i[NC-1:0]`` (1 = preemptable class),
  ``cfg_ipg_bytes_i[4:0]`` (the framer's average gap, for the guard band's line model).
* ``deq_e_valid_o, deq_e_ready_i, deq_e_class_o[2:0]``, same for ``p``: strict priority
  among the eligible express classes for ``e`` and among the eligible preemptable classes
  for ``p``. Eligibility = non-empty AND gate open (802.1Qbv) AND the frame fits before the
  gate closes (guard band) AND credit not negative (802.1Qav) AND not paused AND, for a
  preemptable class, no Set-And-Hold-MAC in force. The scheduled traffic and shaper ports
  are listed under "Interfaces of the TSN features".
* Decision point: the class is chosen at the transmission opportunity, when the engine is
  ready to pop: ``deq_*_valid_o`` is raised only in a cycle in which ``deq_*_ready_i`` is
  high and is taken in that cycle (pick register AND gate open AND ready), for a class
  seen non-empty, the highest eligible one of that cycle; ``deq_*_class_o`` is the pick
  register. The path from the queue manager's ready register through the request into its
  pop is combinational (a known timing path of the selector).
* ``stat_ovr_valid_o``, ``stat_ovr_class_o[2:0]`` (to the statistics unit's class bank,
  VG_STAT_CLS_TX_OVERRUN_BASE + c): one transmission overrun of a data frame of that class
  (a frame on the line when its gate closed); never for a MAC control frame.
* ``evt_tas_restep_o`` (pulse, to the statistics unit's port event bit 2, TAS_RESTEP): the
  operational schedule re-anchored after a PTP time step.
* From the MAC merge (levels, core domain): ``mm_pre_busy_i`` (a preemptable frame is in
  transmission at the merge output), ``mm_pre_yield_octets_i[13:0]`` (line octets that frame
  still takes before an express frame popped now could start), ``mm_preempt_active_i``
  (preemption active), ``mm_hold_adv_cycles_i[7:0]`` and ``mm_rel_adv_cycles_i[7:0]``
  (holdAdvance and releaseAdvance in core cycles). The guard band charges an express frame
  behind a preemptable one only the yield; Set-And-Hold-MAC and Set-And-Release-MAC are
  requested (``hold_o``) their advance ahead of their entry; without preemption active the
  hold does not hold back preemptable classes.

TX MAC merge ``vg_txmm_top #(NUM_CLASSES)``
-------------------------------------------

* Inputs: the queue manager's ``tx_e_*`` and ``tx_p_*`` streams.
* Output to the framer (``mac_*``): the ``tx_*`` fields plus ``kind_o[2:0]``
  (``VG_MM_KIND_*``), ``smd_idx_o[1:0]`` (frame count for SMD-S/SMD-C),
  ``frag_cnt_o[1:0]``, ``final_o`` (on ``eof``: 1 = end of the whole frame, FCS; 0 = end
  of a fragment or a VERIFY/RESPOND mPacket, mCRC). ``sof``/``eof`` mark each mPacket;
  ``kind``, ``smd_idx`` and ``frag_cnt`` are constant over it.
* Configuration ``cfg_pmac_en_i``, ``cfg_preempt_en_i``, ``cfg_verify_en_i``,
  ``cfg_add_frag_i[1:0]`` (addFragSize), ``cfg_verify_time_i[15:0]`` (ms, 1..128; 0 acts
  as 1), ``cfg_ms_cycles_i[19:0]``; ``hold_req_i``, ``rx_verify_i``, ``rx_respond_i``;
  status ``sts_verify_o[2:0]``, ``sts_tx_active_o``, ``evt_verify_done_o``, as fixed in
  "Interfaces of the TSN features" (built); ``evt_mm_frag_tx_o``, ``evt_mm_hold_o`` to the
  statistics unit.
* Express frames win at mPacket boundaries; while preemption is active a preemptable
  frame is cut at the merge input when an express frame waits (or a hold is in force) and
  the fragment size rules allow it. While preemption is not active every frame goes
  whole in express format (``EXPRESS``, ``final_o`` = 1).
* ``hold_req_i`` is in force only while preemption is active; ``evt_mm_hold_o`` pulses for
  each of its rises while in force, ``evt_mm_frag_tx_o`` for each CONT mPacket sent.
* ``cfg_tx_en_i`` (level, core domain: ``MAC_CTRL.TX_EN``): the merge takes the first beat
  of a frame or mPacket from any source (express frame, preemptable START or EXPRESS, MAC
  control frame, VERIFY, RESPOND) in cycle t only if ``cfg_tx_en_i`` was high in cycle
  t-1. A CONT mPacket and every beat after a first beat are not held: a frame or mPacket
  the merge started finishes. With it low the framer sends what the merge has already
  handed over and then idles. The class pause ``fc_pause_i`` is in "Pause at every
  transmit wait point".
* ``link_ok_i`` (level, core domain): no local or remote fault at the reconciliation
  sublayer (at the top level the inverse of the framer's ``rs_tx_rf | rs_tx_idle``); while
  it is low the verify state machine is held in INIT_VERIFICATION (IEEE 802.3, 99.4.7,
  verify state diagram), preemption is not active and preemptable frames go whole in
  express format until verification succeeds again; ``evt_mm_verify_restart_o`` (pulse)
  for each restart of a running or ended verification by a link failure (statistics port
  event, ``stat_pevt_i`` bit 0). A change of ``link_ok_i`` clears ``sts_idle_o`` at once
  (wakes a gated merge).
* ``cfg_rate_25g_i`` (level): line rate 25G, else 10G (for the ns values below; at the top
  level from the register file's rate setting).
* To the selector (registers, core domain): ``mm_pre_busy_o`` (a preemptable frame is open
  at the merge: from the cycle after its first beat to the cycle its last beat is taken,
  also while preempted and waiting for its continuation); ``mm_pre_yield_octets_o[13:0]``
  (while busy: the line octets the preemptable frame still occupies, counted from the merge
  input, before an express frame could follow: to its earliest allowed cut by the minimum
  fragment (addFragSize) and minimum final fragment rules at 8-octet beats, or to its end,
  plus the mCRC/FCS and a 12-octet gap; plus the 8-octet preamble of a waiting
  continuation, 0 while that continuation is held; saturated at 16383; 0 when not busy;
  exact rule on the unit page); ``mm_preempt_active_o`` (preemption active: both enables,
  verification succeeded or disabled; the merge cuts for an express frame or a hold only
  then); ``mm_hold_adv_cycles_o[7:0]`` and ``mm_rel_adv_cycles_o[7:0]`` (holdAdvance and
  releaseAdvance of IEEE 802.1Q, 12.30.1, in core cycles: 8 x (1 + addFragSize) + 17 and
  7).
* To the register file: ``sts_mm_hold_adv_ns_o[15:0]``, ``sts_mm_rel_adv_ns_o[15:0]``
  (the same in ns at the current rate, rounded up; registers ``MM_HOLD_ADVANCE`` 0x0428
  and ``MM_RELEASE_ADVANCE`` 0x042C, read-only; ``vg_pwr_regs`` inputs
  ``sts_mm_hold_adv_ns_i``, ``sts_mm_rel_adv_ns_i``).

TX framer ``vg_txfr_top``
-------------------------

* Input ``mac_*`` stream from the merge; ``mac_ready_o`` is low while the framer sends
  preamble, FCS and gap.
* ``xgmii_txd_o[63:0], xgmii_txc_o[7:0]``: one word every cycle.
* ``cfg_pad_en_i, cfg_ipg_bytes_i[4:0]`` (average gap, 12 by default). The framer starts
  every frame the merge hands over in its first start slot: the transmit enable
  (``MAC_CTRL.TX_EN``) and the class pause act at the merge.
* ``rs_tx_rf_i`` (send remote fault: a local fault is received), ``rs_tx_idle_i`` (send
  idle: a remote fault is received). While either is set, the framer sends the ordered
  set or idle, and frames it accepts from the merge are discarded whole and counted.
* Preamble and SFD (or SMD), padding to 60 bytes, FCS or mCRC appended, /S/ on lane 0 or
  4 by deficit idle count; ``err`` on the ``eof`` beat ends the frame with /E/.
* The TX frame record ``stat_tx_*`` to the statistics unit (which counts the frames,
  octets and link-fault discards).
* Start-of-frame event (built as fixed in "Interfaces of the TSN features"):
  ``evt_sfd_o``, ``sfd_lane_o[2:0]`` (the lane of /S/, 0 or 4: the SFD or SMD is on lane
  7 of the word of the event at 0, on lane 3 at 4, the word after the /S/ word),
  ``sfd_tsreq_o``, ``sfd_tsid_o[7:0]``, ``sfd_cls_o[2:0]``, ``sfd_kind_o[2:0]``; one event
  per mPacket that reaches the line, none for a frame discarded on a link fault.

PCS transmit ``vg_pcs_tx_top #(FIFO_DEPTH)``
--------------------------------------------

``FIFO_DEPTH`` (default 16, a power of two) sizes the core to TX PMA FIFO.

* ``clk_core_i, rst_core_ni, clk_txpma_i, rst_txpma_ni``.
* ``xgmii_txd_i, xgmii_txc_i`` (core), ``cfg_test_pattern_i`` (core; scrambled idle).
* ``tx_pma_data_o[63:0]`` (TX PMA).
* ``sts_gbx_phase_o[5:0]`` (core; the gearbox phase 0..32, synchronized),
  ``sts_fifo_level_o[4:0]`` (core), ``evt_fifo_err_o`` (core).
* The registered scrambled block at the end of the core-domain pipeline is named
  ``scr_blk_q[65:0]`` with its valid ``scr_vld_q``: the latency target is measured there.

PCS receive ``vg_pcs_rx_top``
-----------------------------

* ``clk_rxpcs_i, rst_rxpcs_ni``; ``rx_pma_data_i[63:0]``, ``rx_signal_ok_i``.
* ``cfg_ber_thresh_i[7:0]``, ``cfg_ber_timer_i[19:0]`` (blocks), in this domain.
* ``xgmii_rxd_o[63:0], xgmii_rxc_o[7:0], xgmii_rx_valid_o`` (32 of 33 cycles). Local
  fault ordered sets while ``block_lock`` is false or ``hi_ber`` is true.
* ``sts_block_lock_o, sts_hi_ber_o, sts_slip_o[6:0]`` (bit offset 0..65),
  ``cnt_err_blocks_o, cnt_bad_sh_o, cnt_lock_loss_o, cnt_hi_ber_o`` (32 bits).

RX rate adapter and reconciliation sublayer ``vg_rxra_top``
-----------------------------------------------------------

* ``clk_rxpcs_i, rst_rxpcs_ni, clk_core_i, rst_core_ni``.
* ``xgmii_rxd_i, xgmii_rxc_i, xgmii_rx_valid_i`` (RX PCS domain).
* ``xgmii_rxd_o, xgmii_rxc_o`` (core, every cycle): idle while a local fault is present;
  during a remote fault the received words pass.
* Idle columns (four octets, lanes 0-3 or 4-7) are deleted or inserted only between
  frames; a repeated sequence ordered set may be deleted, a lone one is kept. The first
  idle column after a /T/ column is kept, except near the top of the FIFO when a sequence
  ordered set follows it (the gap keeps the /T/ and the ordered set).
* ``rs_tx_rf_o, rs_tx_idle_o`` to the framer; ``sts_link_fault_o[1:0]`` (``VG_LF_*``),
  ``sts_fifo_level_o[5:0]``, ``sts_col_shift_o`` (1 = output lanes lag the input by one
  column), ``evt_fault_change_o, evt_fifo_err_o``; ``evt_idle_ins_o[1:0],
  evt_idle_del_o[1:0]`` (idle columns inserted, deleted) to the statistics unit.

RX MAC ``vg_rxmac_top``
-----------------------

* ``xgmii_rxd_i, xgmii_rxc_i`` from the rate adapter; ``rs_fault_i`` (link fault).
* ``cfg_rx_en_i, cfg_max_frame_len_i[13:0], cfg_fcs_strip_i, cfg_pmac_en_i``.
* Output stream, no back-pressure: ``rx_valid_o, rx_ctx_o, rx_data_o[63:0],
  rx_bytes_o[3:0], rx_sof_o, rx_eof_o, rx_len_o[13:0], rx_stat_o[8:0], rx_drop_o``
  (``rx_drop_o`` on ``eof``: see "RX MAC: MAC control decode and quanta timers"); the frame starts
  with the destination address; length and status on ``eof``. Oversize frames are cut at
  the maximum length (4 octets more with an 802.1Q tag) and flagged; their FCS is checked
  over every octet received, and their eof beat waits for the frame's end on the line. Preemptable frames
  are reassembled on context 1 (see "Interfaces of the TSN features").
* ``cnt_rx_ok_o, cnt_rx_fcs_err_o, cnt_rx_runt_o, cnt_rx_oversize_o, cnt_rx_phy_err_o``
  (read by the unit's own tests; not in the register map); the RX frame record
  ``stat_rx_*`` to the statistics unit; ``evt_mm_assy_err_o[1:0], evt_mm_smd_err_o[1:0],
  evt_mm_assy_ok_o, evt_mm_frag_rx_o`` (the MAC merge events, to the statistics unit);
  ``evt_rx_verify_o, evt_rx_respond_o``.
* RX frame record flags ``stat_rx_flags_o[14:0]`` (``VG_STAT_RXF_W`` = 15):
  ``OVERSIZE`` and ``JABBER`` are RFC 2819 etherStatsOversizePkts and etherStatsJabbers,
  longer than 1518 octets (FCS included) whatever the configured maximum or tag, with a
  good FCS (and no PHY or reassembly error) or a bad one (or a PHY error); ``TOO_LONG``
  (bit 14, IEEE 802.3 Clause 30 aFrameTooLongErrors) over the configured maximum, 4 more
  with a tag, whatever the FCS; ``UNDERSIZE`` under 64 octets, good FCS and otherwise well
  formed (no /E/), ``FRAGMENT`` under 64 with a bad FCS or /E/ (RX MAC unit page, "Frame
  record: size classes and frame too long").
* Reassembly close: ``cfg_reasm_tmo_i[15:0]`` (register ``RX_REASM_TIMEOUT``, units of
  1024 core cycles, reset 0 = off): an open preemptable frame that gets no beat of a
  fragment for that long ends with the error discard; ``qsc_reasm_close_i`` (pulse from the
  quiesce sequencer at accept, taken only while the unit is clocked) ends it the same way;
  ``evt_reasm_tmo_o`` (pulse, in the cycle of the reassembly error event of the same close)
  for either, to the statistics unit's ``stat_pevt_i`` bit 1 (``VG_STAT_MM_REASM_TIMEOUT``).
* ``sts_idle_o`` does not wait for an open reassembly (its state holds while the unit is
  gated; the next mPacket wakes it as any frame does), except while the time-out is on:
  then the unit stays clocked until the frame completes or is closed.

RX classifier and buffer ``vg_rxcb_top #(HOST_DATA_W, NUM_CLASSES, BUF_BYTES, CELL_BYTES)``
-------------------------------------------------------------------------------------------

* ``clk_core_i, rst_core_ni, clk_host_i, rst_host_ni``; the RX MAC stream with
  ``rx_ctx_i``.
* ``rx_drop_i`` with the RX MAC stream (on ``eof``: the frame is dropped whatever
  ``cfg_deliver_bad_i``), ``cfg_len_chk_drop_i`` (``MAC_CTRL.LEN_CHK_DROP``: makes
  ``VG_RX_STAT_LEN_ERR`` part of the bad-frame mask).
* ``cfg_promisc_i, cfg_bcast_en_i, cfg_deliver_bad_i, cfg_default_class_i[2:0],
  cfg_pcp_map_i[23:0]`` (PCP p to class in ``[3p+2:3p]``), ``cfg_mcast_hash_i[255:0]``
  (bin b = bit b), ``cfg_ucast_addr_i[767:0]`` (entry i in ``[48i+47:48i]``, octet 0 of the
  address in the low byte), ``cfg_ucast_valid_i[15:0]``, ``cfg_q_quota_i[NC*16-1:0]``,
  ``cfg_q_reserve_i[NC*16-1:0]`` (cells).
* Filter: accept if promiscuous, or broadcast and ``cfg_bcast_en_i``, or unicast matching a
  valid table entry, or multicast whose bin is set; bin = ``crc32(DA) & 0xFF``, zlib's
  crc32 over the six address octets.
* Class: the PCP map for 802.1Q-tagged frames, ``cfg_default_class_i`` for untagged ones.
* Host RX AXI4-Stream, host domain: ``m_axis_tdata_o, m_axis_tkeep_o, m_axis_tvalid_o,
  m_axis_tready_i, m_axis_tlast_o, m_axis_tdest_o[2:0], m_axis_tuser_o[95:0]``.
* ``sts_q_bytes_o[NC*20-1:0]``, ``sts_q_cells_o[NC*16-1:0]``, ``sts_free_cells_o[15:0]``,
  ``evt_drop_o``; the RX queue record ``stat_rxq_*`` to the statistics unit (which counts
  the filtered, room and bad drops).
* A frame of a discarded reassembly (``VG_RX_STAT_REASM_ERR``) is dropped as bad even
  with ``cfg_deliver_bad_i``.

Register bridge and file ``vg_pwr_apb``, ``vg_pwr_regs``
--------------------------------------------------------

``vg_pwr_apb`` (host domain) takes APB4 and forwards each access through ``vg_sync_bus``
to ``vg_pwr_regs`` in the core domain; PREADY rises when the response returns, or with
PSLVERR at the time-out (``PWR_APB_TIMEOUT``, a register of the bridge itself; see "Power
and control"). It also
synchronizes the interrupt level to ``irq_o``. ``vg_pwr_regs`` decodes the register map
("Volga-MAC registers"), drives every ``cfg_*`` port above, takes every ``sts_*``/``cnt_*``
port, holds interrupt cause, mask and status, and crosses the RX PCS configuration and
status through ``vg_sync_bus``. ``sts_rx_clk_stop_i`` (core domain, from the RX PCS clock
monitor ``u_rx_clkmon`` at the top level) is ``PCS_STATUS.RX_CLK_STOP`` and forces
``BLOCK_LOCK`` and ``RX_LINK_UP`` to read 0 while set; the same monitor's change pulse
drives ``evt_rx_clk_loss_i`` (``IRQ_CAUSE.RX_CLK_LOSS``).

Partial writes. PSTRB selects the bytes a write changes, and a field is never torn: a
write whose PSTRB selects some but not all of the byte lanes of a field that spans more
than one lane (a multi-byte field such as the signed ``PTP_ADJ_NS`` or an address word)
answers PSLVERR and changes nothing, as an access to an undefined offset does. Fields that
lie in separate byte lanes can be written alone. The rule covers every writable register
of the map: the register map generator gives each register its joined lanes
(``VG_REG_<NAME>_JOIN``, bit j for lanes j and j + 1) and the decoder's address function
``vg_reg_join`` over every writable register and array entry, so a new field gets it too;
``vg_pwr_dec`` compares PSTRB with it in its decode cycle, and ``vg_pwr_apb`` applies the
same rule to its own ``PWR_APB_TIMEOUT``.

Interrupt causes. ``IRQ_CAUSE`` is write-one-to-clear; an event of a cause in the cycle
of the write that clears it leaves the cause set (``vg_pwr_irq``: set wins over clear), as
does any later event. A cause records that at least one event came since it was cleared,
not how many: an event between a handler's read and its clear merges with the one it
handles, and handlers that should act after it clear first and then handle (counts are in
the statistics counters). The checker ``vg_pwr_irq_chk`` asserts the rule for every event
input of the register file, in every test that runs the register file.

Interrupt line. The core-domain level (the OR of ``IRQ_STATUS``, registered) rises the
cycle after an unmasked cause is set and, once risen, stays high for at least three core
cycles before it follows the causes down: 7.68 ns at 390.625 MHz, over 1.5 periods of the
250 MHz host clock, so the two-stage ``vg_sync_bit`` that drives ``irq_o`` samples every
rise. Without the hold, a cause that a write-one-to-clear ends one core cycle after its
event (a clear that names it, landing after it) was high for 2.56 ns at 25G and reached
``irq_o`` only when a host edge fell inside it; at 10G one core cycle (6.4 ns) is already
longer than a host period. ``irq_o`` thus falls up to two core cycles later than the
causes' OR, besides the synchronizer's 2 to 3 host cycles; a rise after a fall shorter
than a host period may merge with the one before it (a level interrupt: the cause is
still read in ``IRQ_CAUSE``). ``vg_pwr_irq_chk`` asserts the rise, the minimum high time
and the release.

Rate select. One field, ``RATE_CTRL.RATE`` (0x0028; 0 = 10G, 1 = 25G; reset the
configuration's top rate, ``RATE_25G``; read-only 0 on a 10G-only configuration; locked by
``CTRL_LOCK``), gives the rate the core clock runs at. Every rate-dependent value takes its
value from it: the BER monitor timer (125 us: 48828 blocks at 25G, 19531 at 10G), the
verify timer's millisecond (``MM_MS_CYCLES``: 390625 or 156250 core cycles), the selector's
line rate for the guard band and the shaper steps (``TAS_CTRL.LINE_25G``) and the PTP
clock's nominal increment (2.56 ns = 2 + 0x8F5C28F6 / 2^32, or 6.4 ns = 6 + 0x66666666 /
2^32). The four registers stay as overrides: each has an override bit next to its value
(``BER_TIMER.OVR``, ``MM_MS_CYCLES.OVR``, ``TAS_CTRL.LINE_25G_OVR``, ``PTP_INCR_NS.OVR``,
reset 0). While it is 0 the unit sees the rate's value and reading the value field returns
it; a value written is kept and used once the bit is 1 (the PTP override is staged with
``PTP_INCR_NS`` and applied with both increment words at the ``PTP_INCR_FRAC`` write).
Inside the register file the level ``cfg_rate_25g`` (``RATE_CTRL.RATE``, from
``vg_pwr_cfg``) goes to the sub-blocks that hold those values (``vg_pwr_cfg`` itself,
``vg_pwr_tas``, ``vg_pwr_ptp``: input ``cfg_rate_25g_i``); the units' ports
(``rxpcs_ber_timer_o``, ``cfg_mm_ms_cycles_o``, ``cfg_tas_line_25g_o``,
``cfg_ptp_incr_ns_o``/``_frac_o``) carry the value in force. A gateway brought up at 10G
therefore meets the Clause 49 timer, the verify time and the PTP rate once ``RATE`` = 0 is
written.

Interfaces of the TSN features
==============================

This section fixes the interfaces that cut-through, per-class admission, frame
preemption and the time-stamp unit add to the units above. Where it differs from the
unit sections above, this section holds, and each unit section is brought in line with it
when the unit is built. Names follow the conventions above.

Shared packet buffer: write contexts, cut-through and admission
---------------------------------------------------------------

New parameters: ``NUM_WR`` (1 or 2 write contexts; the RX buffer has 2: context 0 express,
1 preemptable, so that an express frame can be written while a preemptable frame is open)
and ``CT_EN`` (1: frames may be opened to their queue before their last word; the TX
buffer only).

Write port, one word per cycle at most, for one context at a time:

* ``wr_valid_i``, ``wr_ctx_i`` (context of the word; 0 when ``NUM_WR`` = 1),
  ``wr_ready_o[NUM_WR-1:0]`` (context ``k`` may write a word in this cycle; registered,
  independent of ``wr_valid_i``), ``wr_data_i[255:0]``, ``wr_sof_i`` (first word of a
  frame), ``wr_eof_i``, ``wr_queue_i[2:0]`` (on every word of the frame, constant),
  ``wr_desc_i[DESC_W-1:0]``, ``wr_commit_i`` (with ``wr_eof_i``: 1 append or finish, 0 abort),
  ``wr_open_i`` (``CT_EN`` only: with this word the frame is appended to its queue while
  still open; the descriptor given with it is provisional, its length field is the class's
  maximum SDU). An abort word is never stored and never waits for a cell: its context is
  ready for it whenever the write slot is. ``wr_ready_o[k]`` therefore depends on registers
  and on the payload of the word on the port (``wr_eof_i``, ``wr_commit_i``, and at a frame's
  first word ``wr_queue_i``), never on ``wr_valid_i``.
* Each context holds at most one open frame; with ``CT_EN`` the buffer has one context,
  so one open frame at most. Words of the two contexts may interleave
  word by word; each context's cells, links and abort are its own.
* Admission, per queue ``q``: ``cfg_q_quota_i[16q+15:16q]`` (most cells the queue may
  hold, frames being written, queued and being read all counted) and
  ``cfg_q_reserve_i[16q+15:16q]`` (cells kept for the queue: other queues cannot take
  them). A context whose frame's queue has reached its quota, or is at or above its
  reserve while no unreserved cell is free, is not ready (a writer that cannot wait
  aborts the frame). ``sts_q_cells_o[NQ*16-1:0]`` are the cells each queue holds;
  ``q_room_o[q]`` is high while queue ``q`` may take ``cfg_room_cells_i[15:0]`` more
  cells (one maximum frame) under these rules. Both may lag an allocation by up to
  2 cycles (``q_room_o`` may lag a release, which only adds room, by 3); the allocation
  check itself never lets a queue pass its quota or take another queue's reserve.
* Cut-through read: a popped open frame is read no further than the words written so far;
  the reader learns the end from the writer. ``rd_desc_o`` is the provisional descriptor
  until the frame's last word, on which (``rd_eof_o``) it carries the final descriptor.
  If the writer aborts an open frame, the reader ends it with one word that has
  ``rd_eof_o`` and ``rd_err_o[r]`` set (data not valid). ``q_head_open_o[q]``: the head
  frame of queue ``q`` is still open.
* ``rd_drop_i[r]`` (one cycle, ``CT_EN`` only): engine ``r`` gives up its open frame (the
  reader fell behind the line: an underrun). The buffer stops reading it, frees the cells
  it still holds and every word the writer still writes to that frame, which ends
  normally for the writer. The engine is idle for a new pop from the next even cycle (when
  both engines drop a stored frame in the same cycle, the second one 2 cycles later: the
  cells of one dropped stored frame are spliced per even cycle). Words the engine read
  ahead are discarded. ``rd_drop_i`` concerns the frame at the engine's output: it is given
  only while no later frame has been popped to that engine. An engine that popped an open
  frame takes no new pop until the writer has closed (or aborted) that frame; the
  requester gives no drop after that close and holds its next pop itself where it
  needs to.
* Conservation: free + being written + queued + being read = the cell count, every cycle.

TX queue manager
----------------

New ports of ``vg_txq_top``:

* ``cfg_preempt_map_i[NC-1:0]`` (1 = preemptable class), ``cfg_ct_en_i[NC-1:0]``
  (cut-through per class; ignored for preemptable classes, which are always stored
  whole), ``cfg_ct_start_i[3:0]`` (a cut-through frame opens to its queue when its first
  ``cfg_ct_start_i`` 32-byte words are written, 1..15, or at its last word if sooner),
  ``cfg_max_sdu_i[NC*14-1:0]`` (per class, bytes without FCS; 0 = ``cfg_max_frame_len_i``
  - 4; longer frames are discarded and counted as length drops),
  ``cfg_q_quota_i[NC*16-1:0]``, ``cfg_q_reserve_i[NC*16-1:0]`` (cells),
  ``cfg_admit_drop_i[NC-1:0]`` (1 = a frame whose class has no room for one maximum frame
  at its first beat is discarded whole and counted; 0 = it waits for room, holding the
  host port: a cut-through frame at its first beat, so that it never stalls once open; a
  store-and-forward frame where the buffer refuses a word, the cell back-pressure that
  also enforces quota and reserve). ``cfg_room_cells_i`` of the buffer is the cells of
  one ``cfg_max_frame_len_i`` frame plus one (the room status may lag the previous frame's
  last cell), at most every cell.
* ``s_axis_tx_class_ready_o[NC-1:0]`` (host domain, through ``vg_sync_bit``): class ``c``
  has room for one maximum frame. Quasi-static; a host avoids sending into a full class.
* ``q_head_len_o`` of an open cut-through head frame is its class's maximum SDU.
* ``tx_*_err_o`` on an ``eof`` beat: the frame is not good (a cut-through frame that ran
  dry or whose host frame failed a check after it opened). The framer ends it with /E/
  and never a good FCS. Underrun rule: once a cut-through frame's first beat has left the
  engine, a cycle in which the engine's output has no beat for it while its frame is not
  finished ends the frame: an ``eof`` beat with ``err`` (its data is not used); the
  engine drops the rest (``rd_drop_i``) while the frame is still open at its writer, and
  otherwise takes the frame's remaining words from the buffer and discards them.
* ``sts_q_cells_o[NC*16-1:0]``, ``sts_class_room_o[NC-1:0]``, ``evt_ct_err_o`` (a
  cut-through frame ended in error); ``evt_drop_o`` also pulses for a room discard; the
  discard record ``stat_txq_*`` carries the room discards (reason 3) and the cut-through
  errors (reason 4). A frame that fails a host check after it opened gives its discard
  record and a cut-through error record.
* The descriptor of a frame has a bit CT (the frame opened before its end), so the read
  engine knows from the first word that the frame may run dry. ``rd_drop_i`` is raised in
  the cycle the underrun is found (no buffer word for the frame in that cycle), and only
  while the frame is the last one popped to the engine and still open at its writer (the
  queue manager knows it from ``q_head_open_o`` at the pop and the writer's last word);
  each engine takes no new pop while a popped frame's first word is still to come, or
  while an open frame's last word is still to come and its writer has not closed it, so a
  drop always names the one frame its buffer engine holds. After the close the next frame
  is popped while the closed one is still being read, so back-to-back cut-through frames
  leave no extra gap on the line.
* Reset values of the registers behind them: quotas = every cell, reserves 0, admission
  hold, cut-through off: the block behaves as store-and-forward with back-pressure until
  software sets them.

Transmission selector
---------------------

A class that has a frame open for cut-through is requested like any other; its
``q_head_len_i`` is the maximum SDU, which the guard band takes as the frame's length.
New ports of ``vg_txsel_top`` (scheduled traffic: IEEE 802.1Q,
"Enhancements for scheduled traffic"; shapers: "Credit-based shaper algorithm"):

* PTP time ``ptp_sec_i[47:0]``, ``ptp_ns_i[29:0]``, ``ptp_step_i`` from the time-stamp
  unit; ``pause_i[NC-1:0]`` (class paused, from the RX MAC's MAC control decode); ``cfg_ipg_bytes_i[4:0]``; ``cfg_line_25g_i``
  (line rate 25G, else 10G: the guard band's time-to-octets factor and the shapers' steps;
  ``RATE_CTRL.RATE`` unless ``TAS_CTRL.LINE_25G_OVR`` selects ``TAS_CTRL.LINE_25G``
  (see "Rate select" under the register file); the window closes of a list,
  prepared at its ConfigChange, take the value of that time).
* Admin values (level) and ConfigChange (one cycle) from the register file:
  ``cfg_tas_en_i``, ``cfg_tas_change_i``, ``cfg_tas_base_sec_i[47:0]``,
  ``cfg_tas_base_ns_i[29:0]``, ``cfg_tas_cycle_i[29:0]``, ``cfg_tas_ext_i[29:0]``,
  ``cfg_tas_len_i[8:0]``; sampled at ``cfg_tas_change_i``.
* Status to the register file: ``sts_tas_pending_o`` (ConfigPending), ``sts_tas_oper_en_o``,
  ``sts_tas_gates_o[NC-1:0]``, ``sts_tas_oper_len_o[8:0]``, ``sts_tas_change_sec_o[47:0]``,
  ``sts_tas_change_ns_o[29:0]`` (ConfigChangeTime), ``cnt_tas_change_err_o``,
  ``cnt_tas_overrun_o`` (32 bits), ``evt_gcl_switch_o``, ``evt_tas_overrun_o``.
* Gate control list window: ``gcl_req_i`` (one cycle), ``gcl_write_i``, ``gcl_oper_i`` (a read
  of the operational list), ``gcl_idx_i[7:0]``, ``gcl_word_i`` (0 gates and operation, 1
  interval), ``gcl_wdata_i[31:0]``; answered by ``gcl_ack_o`` (one cycle) with
  ``gcl_rdata_o[31:0]``, 1 to 2 x ``GCL_DEPTH`` + 3 cycles later; one access at a time.
* Shapers, level: ``cfg_cbs_idle_i``, ``cfg_cbs_hi_i``, ``cfg_cbs_lo_i`` (``NUM_SHAPERS`` x 32
  bits, tc cbs units), ``cfg_cbs_en_i[NUM_SHAPERS-1:0]``, ``cfg_cbs_class_i[NUM_SHAPERS*3-1:0]``.
* Line, for the overrun count: ``line_beat_i`` (a beat the framer takes: ``mac_valid_o &
  mac_ready_i`` of the merge), ``line_sof_i``, ``line_eof_i``, ``line_cls_i[2:0]``,
  ``line_kind_i[2:0]`` (the merge's ``mac_sof_o``, ``mac_eof_o``, ``mac_cls_o``,
  ``mac_kind_o``; VERIFY and RESPOND mPackets are not counted).
* ``hold_o``: Set-And-Hold-MAC in force, for the merge's ``hold_req_i``, ORed at the top
  level with ``MM_CTRL.HOLD``.
* Power control (gating with a running schedule, see "Power and control"):
  ``sts_sched_idle_o``, ``sts_wake_sec_o[47:0]``, ``sts_wake_ns_o[29:0]`` (registers) to
  ``vg_pwr_schwake``; ``ptp_step_i`` comes from ``vg_pwr_schwake`` (``sel_ptp_step_o``),
  which holds a step for the selector while its clock is stopped.

Register file ports for them (``vg_pwr_regs``, new parameter ``GCL_DEPTH``): the same names
with ``_o``/``_i`` swapped (``cfg_tas_en_o``, ``cfg_tas_line_25g_o`` ... ``cfg_cbs_class_o``, ``sts_tas_*_i``,
``cnt_tas_*_i``, ``evt_gcl_switch_i``, ``evt_tas_overrun_i``, ``gcl_req_o`` ... ``gcl_rdata_i``)
and ``sts_tas_hold_i``; the top-level wires carry the names without the suffix
(``cfg_tas_en``, ``gcl_req``, ``sts_tas_hold``, ...). Registers (register map, sections
"802.1Qbv, tc-taprio names", "802.1Qav, tc-cbs names" and "Gate control list window"):
TAS_CTRL, TAS_BASE_NS/SEC_LO/SEC_HI, TAS_CYCLE_TIME, TAS_CYCLE_EXT, TAS_LIST_LEN and
TAS_STATUS become built; TAS_CTRL.CONFIG_CHANGE moves to TAS_CMD (0x0520, write-only,
since a register's fields share one access); new TAS_CHANGE_NS/SEC_LO/SEC_HI (0x0524 ..
0x052C), TAS_CHANGE_ERR (0x0530), TAS_OVERRUNS (0x0534), CBS_MAP (0x0640); CBS[s] and the
window TAS_GCL[e] (GATES with OP[9:8], TIME) become built; IRQ_CAUSE.GCL_SWITCH[11] becomes
built and TAS_OVERRUN[15] is added (IRQ_MASK, IRQ_STATUS, IRQ_SET grow to 16 bits).

TX MAC merge
------------

New ports of ``vg_txmm_top``:

* ``cfg_ms_cycles_i[19:0]``: core cycles per millisecond (390,625 at 25G, 156,250 at 10G),
  the time base of the verify timer; ``cfg_verify_time_i`` is in ms (1..128).
* ``hold_req_i`` (level): stop preemptable transmission at the next allowed fragment
  boundary while high (the register ``MM_CTRL.HOLD`` today, the gate control list's
  Set-And-Hold-MAC later, ORed at the top level). It is in force only while preemption is
  active on transmit: without it there is no fragment boundary, and preemptable frames go
  whole in express format (as IEEE 802.1Q has Set-And-Hold-MAC act as SetGateStates
  when preemption is not enabled).
* ``rx_verify_i``, ``rx_respond_i`` (one-cycle pulses from the RX MAC): a good SMD-V or
  SMD-R mPacket was received. Every ``rx_verify_i`` is answered with one RESPOND mPacket.
* ``sts_verify_o[2:0]`` (ethtool mm verify-status: 0 unknown, 1 initial, 2 verifying,
  3 succeeded, 4 failed, 5 disabled), ``sts_tx_active_o`` (preemption active on
  transmit), ``evt_mm_frag_tx_o`` (MACMergeFragCountTx), ``evt_mm_hold_o``
  (MACMergeHoldCount) to the statistics unit, ``evt_verify_done_o`` (verification ended:
  succeeded or failed).
* The ``mac_*`` stream keeps its fields. VERIFY and RESPOND mPackets are 60 octets of
  zero followed by their mCRC; they are ``final`` 0 (mCRC) and carry no class.
* The preemptable MAC is used (START/CONT fragments) only while ``cfg_pmac_en_i``,
  ``cfg_preempt_en_i`` and verification succeeded or ``cfg_verify_en_i`` is 0; otherwise
  preemptable frames go whole in express format, after the frame on the line.

TX framer
---------

* Kinds: SFD for EXPRESS, SMD-S\ *n* for START, SMD-C\ *n* and the fragment count octet
  for CONT, SMD-V and SMD-R for VERIFY and RESPOND. The CRC of a preemptable frame
  continues across its fragments (a second CRC state is saved at the end of a non-final
  fragment and restored at the next CONT); a non-final fragment ends with the mCRC, the
  final one with the frame's FCS. Only EXPRESS frames and unfragmented START frames are
  padded.
* Start-of-frame event for the time-stamp unit: ``evt_sfd_o`` (the cycle the word
  holding the SFD or SMD leaves ``xgmii_txd_o``), ``sfd_lane_o[2:0]`` (the lane of /S/,
  0 or 4), ``sfd_tsreq_o``,
  ``sfd_tsid_o[7:0]``, ``sfd_cls_o[2:0]``, ``sfd_kind_o[2:0]``. Only the first fragment of a
  frame (EXPRESS or START) raises a timestamp request.

RX MAC
------

New ports of ``vg_rxmac_top``:

* ``cfg_pmac_en_i``: SMD-S and SMD-C are accepted (else such mPackets are counted as SMD
  errors and discarded).
* ``rs_fault_i`` (level, from the rate adapter's ``sts_link_fault_o`` != none): a fault
  while a preemptable frame is open discards the reassembly.
* Output stream: ``rx_ctx_o`` on every beat (0 express frame, 1 preemptable frame). Beats
  of the two contexts interleave only where an express frame sits between two fragments
  of a preemptable frame; each context's beats are a well-formed frame (``sof`` ...
  ``eof``). An ``eof`` beat with a bad status may have ``rx_bytes_o`` = 0 (a reassembly
  discarded after some of its beats were delivered: the receiver drops the frame).
* ``evt_rx_verify_o``, ``evt_rx_respond_o`` (to the merge; never delivered to the host).
* ``evt_mm_assy_err_o``, ``evt_mm_smd_err_o``, ``evt_mm_assy_ok_o``, ``evt_mm_frag_rx_o``:
  the Linux MAC merge set as events, counted by the statistics unit (port bank n 14..17).
* The maximum-length check allows 4 more octets for a frame with an 802.1Q tag.
* Timing rule the receiver relies on: after the end of a completed preemptable frame the
  next /S/ comes at least 5 octets after its /T/ (the last octets of the reassembled frame
  leave in the cycles of that gap).

RX classifier and buffer
------------------------

* The RX MAC stream with ``rx_ctx_i``; two frame contexts through ``vg_rxcb_class``,
  ``vg_rxcb_pack``, ``vg_rxcb_commit`` and the buffer's two write contexts.
* ``cfg_taildrop_bytes_i`` is replaced by ``cfg_q_quota_i[NC*16-1:0]`` and
  ``cfg_q_reserve_i[NC*16-1:0]`` (cells); a frame is dropped when its next cell is refused
  (counted in ``cnt_drop_tail_o``), and also when a cell would take the frame alone past
  its quota or every cell.
* ``sts_q_cells_o[NC*16-1:0]``, ``sts_free_cells_o[15:0]``.
* A frame of a discarded reassembly is never delivered to the host.

Time-stamp unit ``vg_tsu_top``
------------------------------

Folder ``rtl/tsu``. Core domain, never clock-gated; host domain for the completion
stream.

* PTP time to every unit: ``ptp_sec_o[47:0]``, ``ptp_ns_o[29:0]`` (registered; the time of
  the current core cycle), ``ptp_step_o`` (one cycle: the time was set or adjusted, so a
  unit that schedules on it re-evaluates).
* Configuration: ``cfg_en_i``, ``cfg_incr_ns_i[7:0]`` and ``cfg_incr_frac_i[31:0]`` (ns and
  binary fraction added per core cycle), ``set_i`` with ``set_sec_i[47:0]``,
  ``set_ns_i[29:0]`` (one cycle: load the time), ``adj_i`` with ``adj_ns_i[31:0]`` (one cycle:
  add this signed offset, no increment lost; ``set_sec_i``/``set_ns_i`` are the register
  file's staged time, read at the load, 4 cycles after ``set_i``, and held meanwhile: the
  register file takes one access at a time), ``cfg_pps_en_i``, ``cfg_pps_width_i[23:0]``
  (core cycles), ``cfg_pps_offset_i[31:0]`` (signed ns added to each second of the PPS,
  PTP_PPS_OFFSET), ``cfg_per_en_i``, ``cfg_per_start_sec_i[47:0]``, ``cfg_per_start_ns_i[29:0]``,
  ``cfg_per_period_ns_i[29:0]`` (periodic output on ``ptp_pps_o`` instead of the PPS; the
  period divides 10^9 and spans at least 32 core cycles),
  ``cfg_cap_en_i``, ``cfg_egress_lat_ns_i[15:0]``.
* ``ptp_pps_o`` (rises in the first cycle whose time is at or past a boundary the clock
  reaches by counting: 0 to 1 increment after it); ``ptp_capture_i`` (asynchronous,
  synchronized inside with the
  synchronizer delay subtracted); capture FIFO head ``cap_valid_o``, ``cap_sec_o[47:0]``,
  ``cap_ns_o[29:0]``, ``cap_pop_i``, ``sts_cap_overflow_o`` (sticky until ``cap_pop_i``
  empties the FIFO), ``evt_capture_o``, ``evt_pps_o``.
* TX two-step: the framer's ``evt_sfd_o`` fields in as ``evt_sfd_i``, ``sfd_lane_i[2:0]``
  (0 or 4: the lane of the /S/; with 4 the SFD word is the word after the /S/ word and
  holds the SFD on lane 3), ``sfd_tsreq_i``, ``sfd_tsid_i[7:0]``, ``sfd_cls_i[2:0]``,
  ``sfd_kind_i[2:0]``; ``m_axis_ts_*`` out (host domain, the completion layout
  ``VG_TS_CPL_*``: [31:0] nanoseconds, [79:32] seconds, [87:80] the request ID (TUSER[8:1]
  of the frame), [90:88] the traffic class, [102:96] status, the other bits 0), one
  completion per request in the order of the frames' ends (see
  "Completions with an error status"); ``evt_ts_avail_o``
  (core: a completion was queued). The timestamp is the message timestamp point (the
  first octet after the SFD) at the PMA: see "Time-stamp paths" below for the sum (the
  SFD word's cycle, 3 core cycles to the PCS scrambled block, the measured TX delay, 68
  or 34 UI to the point, ``cfg_egress_lat_ns_i``); the completion takes the frame's early
  egress time (``evt_sof_i``, the same value as the one-step ``tx_time_*_o``). Completion
  status ``[102:96]`` (``VG_TS_CPL_STAT_LSB``): ``VG_TS_STAT_LOST`` (completions were
  dropped before this one: the completion FIFO was full), ``VG_TS_STAT_CLK_OFF`` (the clock
  was disabled), ``VG_TS_STAT_NO_DELAY``, the error code (below) and
  ``VG_TS_STAT_STEPPED`` (bit 102: a set, adjust or increment change within the 24 cycles
  after the time's sample; the time is the extrapolation before it).
* RX times (``rx_ts_*_o``): a time whose window, from the point to the sampled cycle, holds
  a set, adjust or increment change is not given, so the frame has no TS_VALID.
* Parameters ``CAP_DEPTH`` (4 or 8) and ``CPL_DEPTH`` (a power of two, 8..64); 4 and 16
  at the top level. Latencies and accuracy bounds are on the unit page.

Time-stamp paths (gearbox phase, FIFO levels, RX timestamps)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The time of a timestamp is that of the message timestamp point, the first bit of the
first octet after the SFD (IEEE 1588-2008, clause 7.3.4.2 "Event message timestamp
point"), at the PMA interface (``tx_pma_data_o``, ``rx_pma_data_i``), plus
``cfg_egress_lat_ns_i`` (PTP_EGRESS_LAT) on transmit and less ``cfg_ingress_lat_ns_i``
(PTP_INGRESS_LAT) on receive for the rest of the PHY (SerDes and PMA to the MDI). A unit
interval (UI) is one line bit: 66 UI per core cycle, 64 UI per PMA cycle. Sub-cycle
delays travel in 1/64 of a core cycle.

* Core cycle count: ``vg_tsu_top`` drives ``ptp_cyc_gray_o[5:0]``, a free-running count
  of core cycles in gray code (registered, ``vg_gray_cnt``), to the PCS receiver;
  ``vg_pcs_tx_top`` keeps its own such count for the TX FIFO. A gray count crosses through
  ``vg_gray_sync`` (``vg_sync_bit``)
  (one bit changes per step), so the far domain sees a value at most 2 of its cycles
  plus one core cycle old and never a value from the future.
* TX (``vg_pcs_tx_top``): each 66-bit block enters the TX FIFO with the 6-bit core
  cycle count of the cycle it was in ``scr_blk_q`` (the FIFO word grows to 72 bits). At
  every pull the gearbox takes the tag, its own phase p (the block's bit 0 goes out at
  bit 2p of the PMA word two cycles later) and the synchronized core count, and forms a
  lower bound of the block's delay from the start of its ``scr_blk_q`` cycle to its
  first bit at ``tx_pma_data_o``; with the clocks locked at 66/64 the delay is the same
  for every block while the gearbox runs, and the bounds of 33 consecutive pulls differ
  in steps of 2 UI, so their maximum (kept from the gearbox start, cleared by a restart)
  is the delay within 2 UI. The FIFO start level and every gearbox phase are so taken
  from the blocks themselves. ``sts_tx_delay_o[11:0]`` (core; 1/64 core cycle, through
  ``vg_sync_bus``) and ``sts_tx_delay_valid_o`` (33 pulls since the gearbox started) go
  to the time-stamp unit as ``tx_delay_i``, ``tx_delay_valid_i``.
* TX timestamp: the time of the SFD word's cycle (``evt_sfd_i``) plus 3 core cycles
  (framer to ``scr_blk_q``), plus ``tx_delay_i``, plus 68 UI (lane 0: the next block's
  first payload bit) or 34 UI (lane 4: octet 4 of the SFD word's block), plus
  ``cfg_egress_lat_ns_i``; computed once per frame from the framer's early event
  (``evt_sof_i``, 2 or 3 cycles before, those cycles added) for the one-step rewrite and
  the two-step completion alike. Without ``tx_delay_valid_i`` the completion carries
  ``VG_TS_STAT_NO_DELAY``.
* RX (``vg_pcs_rx_top``): new input ``ptp_cyc_gray_i[5:0]`` (core), new output
  ``xgmii_rx_tag_o[11:0]`` beside ``xgmii_rxd_o`` (RX PCS): per block, the synchronized
  core count in the cycle the block left the gearbox [11:6] and the gearbox bit position
  of its first bit [5:0] (pointer - 63: 0 is bit 63 of the word three cycles before, 1..63
  bits 0..62 of the word two cycles before), carried through the descrambler and decoder
  stages with the block, so slips and the gearbox gap are accounted.
* Rate adapter (``vg_rxra_top``): new input ``xgmii_rx_tag_i[11:0]`` (RX PCS), new
  output ``xgmii_rx_tag_o[12:0]`` (core). The write side turns the tag of the word that
  holds /S/ into {count [12:7], position [6:0]} with position = bit position + 32 for
  /S/ on lane 4, and writes it with every FIFO word until the next /S/ (the FIFO word
  grows by 13 bits); the read side holds the tag of the last word it took. The tag of a
  frame is valid on ``xgmii_rx_tag_o`` from the cycle its /S/ word is on
  ``xgmii_rxd_o`` until the next /S/; the FIFO depth and the idle insertion and deletion
  are thus accounted exactly.
* RX MAC (``vg_rxmac_top``): new input ``xgmii_rx_tag_i[12:0]``; for every start of kind
  EXPRESS or START it raises ``evt_rx_sfd_o`` with ``rx_sfd_ctx_o`` (0 EXPRESS, 1 START)
  and ``rx_sfd_tag_o[12:0]`` to the time-stamp unit (``evt_rx_sfd_i``,
  ``rx_sfd_ctx_i``, ``rx_sfd_tag_i``), which returns ``rx_ts_valid_o``, ``rx_ts_ctx_o``,
  ``rx_ts_sec_o[47:0]``, ``rx_ts_ns_o[29:0]`` a fixed 8 cycles later. The RX MAC keeps
  one time per context and puts it on the frame's ``eof`` beat: new outputs
  ``rx_ts_sec_o[31:0]``, ``rx_ts_ns_o[29:0]`` with ``rx_stat_o[VG_RX_STAT_TS_VALID]``.
  A frame whose ``eof`` comes before its time (under 7 beats) has no timestamp.
* RX time: the time of the event cycle less (count difference + 2) core cycles, plus
  the position less 92 UI (3 words from the first bit to the sync sample, 64 UI of
  pointer base, plus 68 UI to the message timestamp point, less half a core cycle for
  the synchronizer's phase), less ``cfg_ingress_lat_ns_i``. ``cfg_rx_en_i``
  (PTP_CTRL.RX_EN) gates the events.
* RX classifier and buffer (``vg_rxcb_top``): new inputs ``rx_ts_sec_i[31:0]``,
  ``rx_ts_ns_i[29:0]`` on ``eof``; the frame descriptor grows to 96 bits with them at
  the TUSER positions [63:32] and [95:64]; no other change.
* Registers: PTP_CTRL.RX_EN[5] -> ``cfg_ptp_rx_en_o``; PTP_CTRL.ONESTEP_EN[6] ->
  ``cfg_ptp_onestep_en_o`` (to the framer's ``cfg_onestep_en_i``); PTP_INGRESS_LAT
  (0x0740) NS[15:0] (0) ->
  ``cfg_ptp_ingress_lat_o``.

Completions with an error status (specified; the unit page says what is built): every
frame that requests a timestamp yields one completion in host order of the requests'
transmit or discard, so the host never waits for one that will not come. Completion
status ``[101:98]``: ``VG_TS_STAT_NO_DELAY`` (bit 98, the TX delay was not yet measured;
the time leaves it out), and the error code ``[101:99]`` (``VG_TS_ERR_*``; with a
non-zero code the time fields are zero, except code 2 below): 0 none, 1 discarded by the
queue manager (length, TKEEP, TDEST, quota), 2 ended in error on the line (cut-through
error, /E/), 3 dropped by the framer on a link fault, 4 aborted (``err`` on the first
fragment before the SFD left), 5 preempted frame lost. The codes are raised by the unit
that drops the frame and queued in event order with the framer's start-of-frame events.
Ports: the time-stamp unit takes ``evt_ts_err_i``, ``ts_err_code_i[2:0]``,
``ts_err_tsid_i[7:0]``, ``ts_err_cls_i[2:0]`` (core; never in the cycle of ``evt_sfd_i``)
and puts the completion through the same pipeline slot, so it keeps its order.

* Error-completion queue ``vg_tsu_errq`` (core, at the top level in front of the
  time-stamp unit's ``evt_ts_err_i``): source A, the framer's ``evt_ts_drop_o``,
  ``ts_drop_tsid_o[7:0]``, ``ts_drop_cls_o[2:0]`` (code 3: a requesting EXPRESS or START
  frame discarded while ``rs_tx_rf_i`` or ``rs_tx_idle_i``); source B, the queue
  manager's ``evt_ts_disc_o``, ``ts_disc_tsid_o[7:0]``, ``ts_disc_cls_o[2:0]`` (code 1).
  Both are written in the cycle they come (A first when together) into a 4-entry queue;
  the oldest entry goes to ``evt_ts_err_i`` in the next cycle without ``evt_sfd_i`` and
  without the framer's ``evt_tx_end_o`` (the queue's input ``evt_end_i``), so an error
  event waits 1 cycle plus one per start-of-frame or end event or older entry, and keeps
  its order with the other error events; a start-of-frame or end event within those few
  cycles passes it. ``b_ready_o`` (the queue is empty) goes to the queue manager's
  ``ts_disc_ready_i``, which takes a host frame's first beat only while it is high, so
  B raises at most two events before it sees the queue taken, and with A at most one
  event per two cycles (the framer's events are a frame apart) the queue never
  overflows (``vg_tsu_errq_chk`` asserts it).
* Code 1, built: the queue manager's writer raises ``evt_ts_disc_o`` in the cycle after
  the TLAST beat of a discarded frame (any reason: length, TKEEP, TDEST, room) that
  requested a timestamp and never opened; a frame that opened as cut-through ends on the
  line in error instead and has passed the framer's start-of-frame event (code 2 below).
  The completion comes in the order of the discard among the transmit events, which for
  frames of different classes is not the host order of the requests: the host matches
  completions to requests by ID.
* Codes 2 and 5: a completion held to the frame's end. The time-stamp unit keeps, per
  MAC context (express: EXPRESS frames; preemptable: START and CONT mPackets), the
  completion of the requesting frame whose start-of-frame event has passed (its time and
  status computed as before) and writes it into the completion FIFO only at that
  context's final end event, with code 0, 2 or 5; the time fields are kept for codes 2
  and 5 (the SFD left). Code 2: the frame ended on the line with /E/ or a bad FCS (a
  cut-through underrun, a host error after it opened, the ``err`` of its ``eof`` beat).
  Code 5: a preempted frame whose continuation fragment the framer discards (a CONT that
  would start during link fault signalling); the framer raises the final end event of the
  preemptable context for it 3 cycles after the cycle it discards the continuation's
  first beat (registered, in line order with the other end events).
  Completions so come in the order of the frames' ends, error events (codes 1, 3) in their
  own turn as before; a held completion never waits longer than its frame, so the host
  still never waits for one that will not come.
* New framer outputs (core, registered, one cycle): ``evt_tx_end_o`` (a frame or mPacket
  has ended: the word holding its /T/ is on ``xgmii_txd_o``, or its continuation was
  discarded), ``tx_end_psel_o`` (preemptable context), ``tx_end_final_o`` (the frame's
  last mPacket: EXPRESS, or a START or CONT that closes the frame; a START or CONT that
  is continued is not final), ``tx_end_err_o`` (code 2), ``tx_end_lost_o`` (code 5). New
  time-stamp unit inputs ``evt_tx_end_i``, ``tx_end_psel_i``, ``tx_end_final_i``,
  ``tx_end_err_i``, ``tx_end_lost_i``. Contract (``vg_tsu_top``'s checker): per context, at
  most one start-of-frame event between two final end events, and an end event never in
  the cycle of a start-of-frame event of the same context; an end event may come before
  the held completion's time is computed (a short frame): the unit delays the end events
  as its time adder, so the time is held before the end is taken. The error-completion
  queue ``vg_tsu_errq`` takes the new input ``evt_end_i`` (the framer's ``evt_tx_end_o``)
  beside ``evt_sfd_i``.
* Code 4 cannot occur: the framer sends the SFD with a frame's first beat, before any
  beat with ``err`` can reach it, and a frame the queue manager aborts before it opened is
  a discard (code 1). A frame aborted after its SFD left is code 2.

One-step Sync for Layer-2 PTP: with PTP_CTRL.ONESTEP_EN (the per-frame rule below; no
TUSER bit) the framer treats a frame (EXPRESS, or the first mPacket of a preemptable frame)
as a one-step Sync when its EtherType (after at most one 802.1Q tag) is 0x88F7 (IEEE
1588-2008, Annex F "Transport of PTP over IEEE 802.3 /Ethernet"), messageType (the low
nibble of PTP header octet 0) is 0 (Sync) and twoStepFlag (bit 1 of flagField octet 0, PTP
octet 6) is 0. A one-step clock's Sync carries its own egress time (IEEE 1588-2008, clause
9.5 "Message processing semantics" and clause 13.6 "Sync and Delay_Req messages":
originTimestamp plus correctionField is the time the message timestamp point left). The
framer writes:

* originTimestamp, PTP octets 34..43 (secondsField 48 bits, then nanosecondsField 32 bits,
  most significant octet first; frame octets 48..57 untagged, 52..61 tagged): the egress
  time's seconds and whole nanoseconds;
* correctionField, PTP octets 8..15 (frame octets 22..29 untagged, 26..33 tagged; a signed
  64-bit count of 2^-16 ns, IEEE 1588-2008 clause 13.3.2.7 "correctionField"): the value
  the host wrote plus the egress time's fraction of a nanosecond in 2^-16 ns (the top 16
  bits of the clock's binary fraction), so that no part of the egress time is dropped.

The octets read are frame octets 12, 13 (and 16, 17 with a tag), the PTP octets 0 and 6,
and correctionField; the CRC stage after the rewrite computes the FCS (or the mCRC of the
first mPacket and the final FCS) over the new octets. Where the data comes from in time:
correctionField's first octets reach the rewrite stage in beat 2, before the time of the
start-of-frame event at the framer's output would be known, so the framer raises an early
start event at its slot decision, ``evt_sof_o`` with ``sof_off4_o`` (the s1 preamble slot,
2 or 3 cycles before ``evt_sfd_o``); the time-stamp unit (``evt_sof_i``, ``sof_off4_i``)
returns that frame's egress time, the same sum as the two-step completion, on
``tx_time_valid_o``, ``tx_time_sec_o[47:0]``, ``tx_time_ns_o[29:0]``,
``tx_time_frac_o[15:0]`` a fixed number of cycles later, in time for the rewrite; the
two-step completion of the frame carries the same time (3 cycles after ``evt_sof_o``, in
the cycle of the frame's beat 2 at the rewrite stage; ``vg_tsu_txtime`` in the time-stamp
unit). The fraction is added to correctionField's last two octets; their carry into the
octets of the beat before (untagged beat 3 into beat 2, tagged beat 4 into beat 3) is
taken from a look-ahead on the beat the slot scheduler takes in the same cycle (frame
beats move back to back), a 16-bit carry and an all-ones test, so the rewrite stays
combinational in the s1 stage and adds no cycle (the latency budget above: 0). The first
mPacket of a preemptable frame is rewritten alike: the MAC merge cuts no earlier than 64
data octets, and the last rewritten octet is frame octet 61. The framer's unit page gives
the stage.

Registers added
---------------

Offsets in bytes; every new register is in the register map source. The register file
port that carries each field is given after the arrow; ``[c]`` is per class, ``NC``
entries of 4 bytes.

=======  ===================  ======  ==========================================================
offset   register             access  fields (reset) -> register file port
=======  ===================  ======  ==========================================================
0x0120   TXQ_CT_EN            RW      MAP[7:0] (0) -> ``cfg_txq_ct_en_o``
0x0124   TXQ_CT_START         RW      WORDS[3:0] (2) -> ``cfg_txq_ct_start_o``
0x0128   TXQ_ADMIT_DROP       RW      MAP[7:0] (0) -> ``cfg_txq_admit_drop_o``
0x012C   TXQ_CLASS_ROOM       RO      MAP[7:0] <- ``sts_txq_class_room_i``
0x0160   TXQ_QUOTA[c]         RW      CELLS[15:0] (all cells) -> ``cfg_txq_quota_o``
0x0180   TXQ_RESERVE[c]       RW      CELLS[15:0] (0) -> ``cfg_txq_reserve_o``
0x01A0   TXQ_MAX_SDU[c]       RW      BYTES[13:0] (0) -> ``cfg_txq_max_sdu_o``
0x01C0   TXQ_QCELLS[c]        RO      CELLS[15:0] <- ``sts_txq_q_cells_i``
0x0228   RX_FREE_CELLS        RO      CELLS[15:0] <- ``sts_rx_free_cells_i``
0x0260   RX_REASM_TIMEOUT     RW      UNITS[15:0] (0 = off; units of 1024 core cycles)
                                      -> ``cfg_rx_reasm_tmo_o``
0x0300   RX_QUOTA[c]          RW      CELLS[15:0] (all cells) -> ``cfg_rx_quota_o``;
                                      replaces RX_TAILDROP at the same offset
0x0360   RX_RESERVE[c]        RW      CELLS[15:0] (0) -> ``cfg_rx_reserve_o``
0x0380   RX_QCELLS[c]         RO      CELLS[15:0] <- ``sts_rx_q_cells_i``
0x0400   MM_CTRL              RW      adds HOLD[8] (0) -> ``cfg_mm_hold_o``
0x0408   MM_STATUS            RO      adds TX_ACTIVE[4] <- ``sts_mm_tx_active_i``
0x0424   MM_MS_CYCLES         RW      CYCLES[19:0] (390625 with RATE_25G, else 156250),
                                      OVR[31] (0; while 0, the value of RATE_CTRL.RATE)
                                      -> ``cfg_mm_ms_cycles_o``
0x0700   PTP_CTRL             RW      EN[0] (0), PPS_EN[2], PER_EN[3], CAP_EN[4]
                                      -> ``cfg_ptp_en_o`` ... ``cfg_ptp_cap_en_o``
0x0704   PTP_TIME_NS          RW      NS[29:0]: write stages the time to set; read returns
                                      ``ptp_ns_i`` and latches ``ptp_sec_i`` for the next
                                      two reads
0x0708   PTP_TIME_SEC_LO      RW      SEC[31:0]: write stages; read returns the latch
0x070C   PTP_TIME_SEC_HI      RW      SEC[15:0] (bits 47:32): as SEC_LO
0x0710   PTP_INCR_NS          RW      NS[7:0] (2 with RATE_25G, else 6), OVR[31] (0; while
                                      0, the nominal increment of RATE_CTRL.RATE); staged
0x0714   PTP_INCR_FRAC        RW      FRAC[31:0] (0x8F5C28F6 with RATE_25G, else
                                      0x66666666); a write applies both increment words
                                      -> ``cfg_ptp_incr_ns_o``, ``cfg_ptp_incr_frac_o``
0x0718   PTP_ADJ_NS           WO      signed ns, applied once -> ``ptp_adj_o``, ``ptp_adj_ns_o``
0x071C   PTP_CMD              WO      SET[0]: load the staged time -> ``ptp_set_o``,
                                      ``ptp_set_sec_o``, ``ptp_set_ns_o``
0x0720   PTP_PPS_WIDTH        RW      CYCLES[23:0] (0x1000) -> ``cfg_ptp_pps_width_o``
0x0724   PTP_PER_START_NS     RW      NS[29:0] -> ``cfg_ptp_per_start_ns_o``
0x0728   PTP_PER_START_SEC    RW      SEC[31:0] (bits 31:0; 47:32 are 0)
                                      -> ``cfg_ptp_per_start_sec_o[47:0]``
0x072C   PTP_PER_PERIOD_NS    RW      NS[29:0] -> ``cfg_ptp_per_period_ns_o``
0x0730   PTP_CAP_NS           RO      NS[29:0] of the capture FIFO head <- ``ptp_cap_ns_i``;
                                      a read pops it (``ptp_cap_pop_o``) after returning it
0x0734   PTP_CAP_SEC_LO       RO      head SEC[31:0] (read before PTP_CAP_NS)
                                      <- ``ptp_cap_sec_i[31:0]``
0x0738   PTP_CAP_STATUS       RO      VALID[0], OVERFLOW[1] <- ``ptp_cap_valid_i``,
                                      ``ptp_cap_overflow_i``
0x073C   PTP_EGRESS_LAT       RW      NS[15:0] (0) -> ``cfg_ptp_egress_lat_o``
0x0740   PTP_INGRESS_LAT      RW      NS[15:0] (0) -> ``cfg_ptp_ingress_lat_o``
0x0700   PTP_CTRL             RW      adds RX_EN[5] (0) -> ``cfg_ptp_rx_en_o``, ONESTEP_EN[6]
                                      (0) -> ``cfg_ptp_onestep_en_o``
0x0080   IRQ_CAUSE            W1C     adds TX_CT_ERR[14]; TS_AVAIL[7], MM_VERIFY[10],
                                      PTP_CAPTURE[12], PPS[13] become built, from
                                      ``evt_ts_avail_i``, ``evt_mm_verify_i``,
                                      ``evt_ptp_capture_i``, ``evt_ptp_pps_i``,
                                      ``evt_txq_ct_err_i``; IRQ_MASK, IRQ_STATUS, IRQ_SET
                                      grow to 15 bits
=======  ===================  ======  ==========================================================

The PTP registers replace the planned ones at the same offsets (PTP_OFFSET and
PTP_FREQ_TRIM go: a frequency trim rewrites PTP_INCR_FRAC, which the driver computes
from the scaled parts per million that Linux ``adjfine`` passes). At the top level the
register file's ports connect to wires named after them without the ``_o``/``_i`` suffix
(``cfg_txq_ct_en``, ``sts_txq_class_room``, ...).

Interfaces of flow control, statistics and power
================================================

This section fixes the interfaces that MAC control (802.3x PAUSE and 802.1Qbb PFC), the
statistics unit and power management add to the units above. Where it differs from the
unit sections above, this section holds. Names follow the conventions above. Standards:
IEEE 802.3, Clause 31 "MAC Control" and Annex 31B "MAC Control PAUSE operation"; IEEE
802.1Q, Clause 36 "Priority-based flow control"; IEEE 802.3 Clause 30 "Management" and the
RMON MIB (RFC 2819, etherStatsTable) for the counters.

Traffic classes and priorities
------------------------------

A PFC frame names priorities 0..7. On receive, priority ``p`` pauses the TX class
``FC_PRIO_CLASS.P<p>`` (3 bits per priority; reset: ``p * NUM_CLASSES / 8``, the identity with
eight classes); a PAUSE frame pauses every class. On transmit, RX class ``c`` in XOFF sends
PFC for every priority ``p`` whose ``RX_PCP_MAP`` entry is ``c``.

RX MAC: MAC control decode and quanta timers
--------------------------------------------

``vg_rxmac_fc`` inside ``vg_rxmac_top`` watches the frame it receives (both contexts: a MAC
control frame that the partner sends through its preemptable MAC is decoded, acted on,
consumed and counted as one through its express MAC, with the same quanta timers; its
record's ``PMAC`` flag counts it in the pMAC bank) and decides at the frame's end:

* A MAC control frame has Length/Type 0x8808 at octets 12..13 (untagged). It is acted on
  only if its destination is 01-80-C2-00-00-01 or ``MAC_ADDR``, its FCS is good and its
  length is minFrameSize (64 octets with the FCS); otherwise it is not acted on (a bad FCS
  counts as an FCS error as for any frame). Opcode 0x0001 PAUSE (pause_time at octets 16..17),
  0x0101 PFC (class-enable vector at octets 16..17, bit ``p`` of octet 17 for priority ``p``,
  then eight 2-octet time fields for priorities 0..7). Any other opcode is counted
  (UnsupportedOpcodesReceived) and the frame dropped, with ``cfg_fc_ctrl_deliver_i`` set too.
  A MAC control frame behind an 802.1Q tag is no MAC control frame (IEEE 802.3, Clause 31
  "MAC Control": the Length/Type field follows the source address).
* The drop of a MAC control frame (consumed, or an unsupported opcode) reaches the
  classifier as ``rx_drop_o`` on the ``eof`` beat: the decision needs the whole frame and
  its beats have left, so the classifier discards it as it discards a bad frame, whatever
  ``cfg_deliver_bad_i``.
* ``cfg_fc_rx_pause_en_i`` (PAUSE acted on), ``cfg_fc_rx_pfc_en_i[7:0]`` (PFC acted on per
  priority), ``cfg_fc_prio_class_i[23:0]``, ``cfg_fc_ctrl_deliver_i`` (1: MAC control frames
  go to the host with ``VG_RX_STAT_MAC_CTRL`` set; 0: consumed), ``cfg_mac_addr_i[47:0]``.
* Quanta timers, one per priority (PAUSE loads all eight): a frame acted on reloads the
  timer of each priority it names with its time field; a zero releases that priority at
  once. A quantum is 512 bit times = 8 core cycles at both rates; the timers count core
  cycles (16-bit quanta and a 3-bit cycle count). ``fc_pause_o[7:0]`` (level, registered):
  class ``c`` paused in bit ``c``, to the selector's ``pause_i`` (the top level takes the
  ``NUM_CLASSES`` low bits); ``sts_fc_paused_o[7:0]`` per priority, to the
  register file; ``sts_fc_rx_quanta_o`` not exported. A class already on the line finishes
  its frame (the selector only stops new frames).
* Length/Type check: a frame whose Length/Type is a length (< 0x0600, up to 1500) that
  disagrees with its data (data octets before the FCS fewer than the length, or more than
  the length where the frame is longer than 64 octets, i.e. not padding) gets
  ``VG_RX_STAT_LEN_ERR`` (IEEE 802.3 lengthError, counted as InRangeLengthErrors) and is
  dropped when ``MAC_CTRL.LEN_CHK_DROP`` is set. ``VG_RX_STAT_W`` grows to 9: bit 7
  ``VG_RX_STAT_MAC_CTRL``, bit 8 ``VG_RX_STAT_LEN_ERR``; a frame with ``LEN_ERR`` is bad
  (``VG_RX_STAT_BAD_MASK`` includes it) only while ``LEN_CHK_DROP`` is set. Host TUSER
  [24:16] is the RX status.
* ``stat_rx_ctrl_o`` (a MAC control frame), ``stat_rx_pause_o`` (acted on) and
  ``stat_rx_unsup_o`` (unsupported opcode) on the ``eof`` beat, with ``VG_RX_STAT_LEN_ERR``
  in the status, for the statistics unit's RX frame record (``CTRL``, ``PAUSE``, ``UNSUP_OP``,
  ``LEN_ERR``).
* ``evt_fc_pause_o`` (a PAUSE or PFC frame was acted on) to the register file's interrupt
  cause ``FC_PAUSE``.

TX: PAUSE and PFC generator
---------------------------

``vg_txmm_fcgen`` inside ``vg_txmm_top`` builds MAC control frames and feeds them to the
merge as a third source, ``fc``, that the merge takes ahead of the express engine at an
express frame boundary (and that preempts a preemptable frame as an express frame does).
The frame is 60 octets (DA 01-80-C2-00-00-01, SA ``MAC_ADDR``, 0x8808, opcode, parameters,
zero pad) on the merge's ``mac_*`` stream as ``EXPRESS`` kind with ``cls`` 7 and no
timestamp request; the framer appends the FCS.

* Triggers: per RX class ``c``, XOFF when ``sts_rx_q_cells[c]`` reaches
  ``cfg_fc_xoff_cells_i[16c+15:16c]`` and XON when it falls to ``cfg_fc_xon_cells_i`` (cells;
  XON < XOFF; XOFF 0 disables the class); a software request ``fc_sw_req_i`` (one cycle,
  ``FC_CMD.SEND``) with ``cfg_fc_sw_vector_i[7:0]``. In PAUSE mode (``cfg_fc_tx_mode_i`` = 0)
  any class in XOFF sends PAUSE with ``cfg_fc_quanta_i`` of priority 0, XON of the last one
  sends PAUSE with 0; in PFC mode (1) the frame names every priority whose class changed,
  with that priority's ``cfg_fc_quanta_i[16p+15:16p]`` (XOFF) or 0 (XON); the time fields
  of the priorities it does not name are 0. Priority ``p``'s class is its ``RX_PCP_MAP``
  entry (``cfg_pcp_map_i[3p+2:3p]``). The software request sends one frame whatever
  ``cfg_fc_tx_en_i``: PAUSE with ``cfg_fc_quanta_i`` of priority 0, or PFC naming the
  priorities of the vector with their quanta; it changes no XOFF/XON state.
* Refresh: while a class stays in XOFF the frame is sent again every
  ``cfg_fc_refresh_i[15:0]`` quanta (the register's reset is half the reset quanta), before
  the quanta the far end holds expire; counted from the start of the last automatic frame;
  in PFC mode the refresh names every priority in XOFF; 0 sends no refresh.
* ``cfg_fc_tx_en_i`` (PAUSE/PFC transmission enabled, the ``ethtool -A tx`` setting); an
  XOFF/XON change while a frame is being built is folded into the next frame.
* To the selector: ``fc_pending_o`` (level): a control frame waits or is on the line; the
  guard band counts one minimum frame (64 + 20 octets) ahead of any frame it starts while
  it is high. A control frame ahead of an express frame delays its start by up to 11 core
  cycles (at most one 84-octet frame; TX MAC merge page, "Express-start budget").
* Statistics: the framer's TX frame record marks control frames (``VG_STAT_TXF_CTRL``,
  ``VG_STAT_TXF_PAUSE``).
* New ports of ``vg_txmm_top``: ``cfg_fc_tx_en_i``, ``cfg_fc_tx_mode_i``,
  ``cfg_fc_quanta_i[127:0]``, ``cfg_fc_refresh_i[15:0]``, ``cfg_fc_xoff_cells_i[NC*16-1:0]``,
  ``cfg_fc_xon_cells_i[NC*16-1:0]``, ``cfg_pcp_map_i[23:0]``, ``cfg_mac_addr_i[47:0]``
  (octet 0 in [7:0]), ``fc_sw_req_i``, ``cfg_fc_sw_vector_i[7:0]``,
  ``sts_rx_q_cells_i[NC*16-1:0]`` (the classifier's ``sts_q_cells_o``), ``fc_pending_o``,
  ``sts_fc_xoff_o[NC-1:0]`` (RX classes in XOFF, for ``FC_STATUS.TX_XOFF``). New port of
  ``vg_txsel_top``: ``fc_pending_i`` (to the guard band).
* New ports of ``vg_rxmac_top``: ``rx_stat_o[8:0]``, ``rx_drop_o``,
  ``cfg_fc_rx_pause_en_i``, ``cfg_fc_rx_pfc_en_i[7:0]``, ``cfg_fc_prio_class_i[23:0]``,
  ``cfg_fc_ctrl_deliver_i``, ``cfg_mac_addr_i[47:0]``, ``fc_pause_o[7:0]``,
  ``sts_fc_paused_o[7:0]``, ``evt_fc_pause_o``, ``stat_rx_ctrl_o``, ``stat_rx_pause_o``,
  ``stat_rx_unsup_o``. Of ``vg_rxcb_top``: ``rx_stat_i[8:0]``, ``rx_drop_i``,
  ``cfg_len_chk_drop_i``; the classifier's descriptor moves the class to [27:25].
* Register file (``vg_pwr_regs``, sub-block ``vg_pwr_fc``): ``cfg_len_chk_drop_o``,
  ``cfg_mac_addr_o[47:0]`` (``MAC_ADDR_HI``/``LO``), ``cfg_fc_rx_pause_en_o``,
  ``cfg_fc_rx_pfc_en_o``, ``cfg_fc_prio_class_o``, ``cfg_fc_ctrl_deliver_o``,
  ``cfg_fc_tx_en_o``, ``cfg_fc_tx_mode_o``, ``cfg_fc_quanta_o``, ``cfg_fc_refresh_o``,
  ``cfg_fc_xoff_cells_o``, ``cfg_fc_xon_cells_o``, ``fc_sw_req_o``, ``cfg_fc_sw_vector_o``
  (``FC_CMD.VECTOR``, held until the next ``FC_CMD`` write), ``sts_fc_paused_i``,
  ``sts_fc_xoff_i``; ``evt_fc_pause_i`` is driven. The top-level wires carry the names
  without the suffix.

Statistics unit ``vg_stat_top``
-------------------------------

Folder ``rtl/stat``. Core domain (clock-gated like the MAC units; it reports idle only when no
update is pending). 64-bit counters in SRAM (``vg_ram_1p`` or ``vg_ram_2p`` behind the
technology wrapper), updated by a read-modify-write pipeline with same-address forwarding,
one update per cycle per RAM; the unit page shows that the update rate holds at 64-octet
line rate in both directions at 25G at once with every event a frame produces.

Frame records (one-cycle valid, fields valid with it; at most one record of a frame of 64
octets or more per 8 cycles per source except where noted; runts, errored frames and the
RX MAC's preemptable context (a discarded reassembly ends at its error) may come closer,
in bursts the unit's input FIFOs take):

* TX, from the framer at the end of every frame it sends or drops (the last fragment of a
  preempted frame): ``stat_tx_valid_o``, ``stat_tx_len_o[13:0]`` (octets from the destination
  address to the FCS, as sent), ``stat_tx_cls_o[2:0]``, ``stat_tx_flags_o[VG_STAT_TXF_W-1:0]``:
  ``ERR`` (ended with /E/), ``BCAST``, ``MCAST``, ``CTRL`` (MAC control), ``PAUSE`` (PAUSE or
  PFC), ``PMAC`` (sent by the preemptable MAC), ``FAULT_DROP`` (discarded for a link fault,
  not sent).
* RX, from the RX MAC at the end of every frame it receives (both contexts; a reassembled
  frame once): ``stat_rx_valid_o``, ``stat_rx_len_o[13:0]`` (as received, FCS included),
  ``stat_rx_flags_o[VG_STAT_RXF_W-1:0]`` (``VG_STAT_RXF_W`` = 15): ``FCS_ERR``,
  ``UNDERSIZE`` (under 64 octets, good FCS and otherwise well formed: no /E/),
  ``FRAGMENT`` (under 64, bad FCS), ``OVERSIZE`` (RFC 2819 etherStatsOversizePkts: longer
  than 1518 octets, framing bits excluded and the FCS included, whatever the configured
  maximum or a tag, good FCS and no PHY error), ``JABBER`` (RFC 2819 etherStatsJabbers:
  longer than 1518 octets with a bad FCS or a PHY error), ``PHY_ERR``, ``LEN_ERR``,
  ``BCAST``, ``MCAST``, ``CTRL``, ``PAUSE`` (acted on), ``UNSUP_OP``, ``PMAC`` (received by
  the preemptable MAC), ``REASM_ERR``, ``TOO_LONG`` (bit 14: over the configured maximum,
  IEEE 802.3 Clause 30 aFrameTooLongErrors; the RX MAC delivers such a frame up to the
  maximum but checks its FCS over every octet received, and the record has the length as
  received, saturating at 16383). An express frame that delivers no beat
  but had octets (at most 4, with the FCS strip) has a record too.
* RX queue, from the classifier at the decision on every frame: ``stat_rxq_valid_o``,
  ``stat_rxq_cls_o[2:0]``, ``stat_rxq_len_o[13:0]``, ``stat_rxq_reason_o[1:0]``
  (0 queued, 1 filtered, 2 dropped for room, 3 dropped bad). One reason per frame, in this
  precedence: a frame the address filter rejects is filtered whatever its status; a frame
  it passes is dropped bad when its status is bad (or it is a consumed MAC control frame),
  else dropped for room when a cell is refused.
* TX queue, from the queue manager for each discard: ``stat_txq_valid_o``,
  ``stat_txq_cls_o[2:0]``, ``stat_txq_reason_o[2:0]`` (0 length: over the maximum frame
  length, 1 TKEEP, 2 TDEST, 3 room, 4 cut-through error, 5 ``MAX_SDU``: over the class's
  maximum SDU, ``TXQ_MAX_SDU`` not 0; class 0 with reason 4). Discards come at the host bus rate
  (one record per cycle at most): the unit accumulates them instead of queueing records.
  A TX record with ``FAULT_DROP`` may also come at that rate and is accumulated likewise.
* Events of low rate: the MAC merge set from the RX MAC (``evt_mm_assy_err_o[1:0]``,
  ``evt_mm_smd_err_o[1:0]``: counts 0..2 per cycle; ``evt_mm_assy_ok_o``,
  ``evt_mm_frag_rx_o``: pulses) and from the TX merge (``evt_mm_frag_tx_o``,
  ``evt_mm_hold_o``: pulses); the rate adapter's idle columns (``evt_idle_ins_o[1:0]``,
  ``evt_idle_del_o[1:0]``: columns inserted or deleted in the cycle, 0..2); the PCS errors
  (errored block, bad sync header, lock loss, hi_ber; these come from the RX PCS domain as
  the register file's crossed 32-bit counts, ``sts_pcs_err_blocks_o``,
  ``sts_pcs_bad_sh_o``, ``sts_pcs_lock_loss_o``, ``sts_pcs_hi_ber_o`` of ``vg_pwr_regs``,
  and are added by difference; the counts' core-side copy restarts at zero with the
  receive path's core-side reset, and so does the unit's record of the values last added:
  ``rst_pcs_cnt_ni``).
* Transmission overruns from the selector (``stat_ovr_valid_i``, ``stat_ovr_class_i[2:0]``:
  a data frame of that class still on the line when its gate closed; never for a MAC
  control frame) and port events on one vector, ``stat_pevt_i[VG_STAT_PEVT_W-1:0]``
  (``VG_STAT_PEVT_W`` = 3; bit 0 MAC merge verification restart on a link failure, bit 1
  RX reassembly closed by its time-out or a quiesce accept, bit 2 schedule re-anchor after
  a PTP clock step): one-cycle pulses, any number in one cycle, each counted once. Like
  every event source, a gated unit that sends one has its ``sts_idle_o`` low in the cycle
  before, so that the statistics unit (which depends on every unit) is clocked.
* Ports of ``vg_stat_top``: the records and events above as inputs (``stat_*_i``,
  ``evt_mm_*_i``, ``evt_idle_ins_i``/``evt_idle_del_i``, ``pcs_*_i``, ``stat_ovr_*_i``,
  ``stat_pevt_i``, ``rst_pcs_cnt_ni``), the register
  window, ``cfg_cor_i[3:0]`` (``STAT_CTRL.COR``), ``cfg_len_chk_drop_i``
  (``MAC_CTRL.LEN_CHK_DROP``, 0 at the top level until the RX length check exists),
  ``cmd_snapshot_i``, ``cmd_clear_i`` (one-cycle ``STAT_CMD`` pulses),
  ``sts_snap_busy_o``, ``sts_clear_busy_o`` (``STAT_STATUS``), ``evt_snap_o``
  (``IRQ_CAUSE.STAT_SNAP``), ``sts_idle_o`` (for the power unit).

Counter index (``vg_stat_pkg.vh``, ``VG_STAT_*``): index = 64 x bank + n. Bank 0 eMAC,
bank 1 pMAC (the same layout, from the records whose ``PMAC`` flag is 0 or 1), bank 2
per class (n = 4c + k: k 0 TX frames, 1 TX octets, 2 RX frames queued, 3 RX octets
queued; a MAC control frame counts in no class; n = 32 + c TransmissionOverrun, n = 40 + c
max-SDU drops, the ``tc taprio`` statistics), bank 3 port. MAC bank, n:

==  ====================================  ==  ====================================
n   counter                               n   counter
==  ====================================  ==  ====================================
0   FramesTransmittedOK                   19  etherStatsFragments
1   OctetsTransmittedOK                   20  etherStatsOversizePkts
2   MulticastFramesXmittedOK              21  etherStatsJabbers
3   BroadcastFramesXmittedOK              22  RX 64 octets
4   FramesLostDueToIntMACXmitError        23  RX 65..127
5   MACControlFramesTransmitted           24  RX 128..255
6   PAUSE/PFC frames transmitted          25  RX 256..511
7   FramesReceivedOK                      26  RX 512..1023
8   OctetsReceivedOK                      27  RX 1024..1518
9   MulticastFramesReceivedOK             28  RX 1519..max
10  BroadcastFramesReceivedOK             29  TX 64 octets
11  FrameCheckSequenceErrors              30  TX 65..127
12  InRangeLengthErrors                   31  TX 128..255
13  FrameTooLongErrors (TOO_LONG)         32  TX 256..511
14  SymbolErrorDuringCarrier (PHY_ERR)    33  TX 512..1023
15  MACControlFramesReceived              34  TX 1024..1518
16  UnsupportedOpcodesReceived            35  TX 1519..max
17  PAUSE/PFC frames received             36  etherStatsOctets (RX, all frames)
18  etherStatsUndersizePkts               37  etherStatsPkts (RX, all frames)
==  ====================================  ==  ====================================

Port bank, n: 0..4 TX discards by reason (length, TKEEP, TDEST, room, cut-through error),
5 TX link-fault drops, 6 RX filtered, 7 RX dropped for room, 8 RX dropped bad, 9 RX
length-error discards, 10 PCS errored blocks, 11 PCS bad sync headers, 12 PCS lock losses,
13 PCS hi_ber, 14 MACMergeFrameAssErrorCount, 15 MACMergeFrameSmdErrorCount,
16 MACMergeFrameAssOkCount, 17 MACMergeFragCountRx, 18 MACMergeFragCountTx,
19 MACMergeHoldCount, 20 idle columns inserted, 21 idle columns deleted, 22 MAC merge
verification restarts, 23 RX reassembly time-outs (and closes at a quiesce accept), 24
schedule re-anchors after a clock step, 25 and 26 reserved (FEC corrected and uncorrected
blocks; read 0); ``VG_STAT_PORT_N`` = 27.
OctetsTransmittedOK and OctetsReceivedOK count data and pad octets (the frame less
destination, source, Length/Type and FCS, IEEE 802.3 Clause 30, 30.3.1.1.8 and
30.3.1.1.14); etherStatsOctets and the per-class TX octets count the frame from the
destination address to the FCS, the per-class RX octets queued the octets stored for the
host (the FCS left out when ``MAC_CTRL.FCS_STRIP`` removes it); the size histograms count every frame (good or bad) of
64 octets or more by that length; a frame counts in one of FramesReceivedOK,
FrameCheckSequenceErrors, etc. as IEEE 802.3 Clause 30 defines. The counting rule of
every counter is on the unit page.

Register window (register file ports ``stat_req_o`` (one cycle), ``stat_idx_o[7:0]``,
``stat_snap_o`` (both held until the answer), ``stat_ack_i`` (one cycle),
``stat_rdata_i[63:0]``; besides them ``cfg_stat_cor_o[3:0]``, ``stat_cmd_snapshot_o``,
``stat_cmd_clear_o``, ``sts_stat_snap_busy_i``, ``sts_stat_clear_busy_i``): a read of
``STAT_DATA_LO`` reads counter
``STAT_INDEX`` (from the snapshot when ``STAT_CTRL.FROM_SNAP``), returns bits 31:0 and
latches bits 63:32 for ``STAT_DATA_HI``; then ``STAT_INDEX`` advances by one
(``STAT_CTRL.AUTO_INC``). ``STAT_CMD.SNAPSHOT`` copies every counter to the snapshot at one
instant (no update lands between the copies of two counters: the unit keeps the snapshot
consistent as of that instant, the first cycle after the command with no frame record
partly counted, and ``STAT_STATUS.SNAP_BUSY`` is high until the copy
ends, then ``IRQ_CAUSE.STAT_SNAP`` is set; a command while the copy runs is ignored, and a
``FROM_SNAP`` read waits for the copy to end). Every frame record is wholly before or
after the instant: the unit holds new records for the few cycles until the one in progress
is written (unit page, "Pipeline"). ``STAT_CTRL.COR[3:0]``: clear-on-read per bank
(a live read clears the counter in the same read-modify-write, with no update lost).
``STAT_CMD.CLEAR`` clears every counter. The per-unit 32-bit counter registers that the
statistics unit replaces leave the map.

Power and control
-----------------

Gated units and their clock-gate index: 0 TX queue manager (core side and its buffer),
1 selector, 2 MAC merge, 3 framer, 4 RX MAC, 5 RX classifier and buffer (core side),
6 statistics. Never gated: the PCS (both halves), the rate adapter, the time-stamp unit,
the register file, the APB bridge and the power blocks. Each gated unit has its own
``vg_clk_gate`` in the top level on ``clk_core_i`` (``u_cg_<unit>``), ``en_i`` from
``pwr_cg_en[k]``, ``test_en_i`` from ``dft_test_en_i``, ``scan_en_i`` from the top-level
``scan_en_i``; its registers keep their state while
gated. The host-domain sides of the queue manager's and the classifier's asynchronous
FIFOs stay on ``clk_host_i``. Built (the power and control unit page gives the details);
this section was corrected where the first text could not hold, as noted.

* ``sts_idle_o`` from every gated unit (level, registered): no frame in flight in the unit
  or in its input FIFO, nothing queued, no timer, credit or event pending; it falls at the
  earliest sign of work. Correction: the selector's ``sts_idle_o`` holds only while no
  class is queued, ``TAS_CTRL.ENABLE`` is clear, no schedule is operational or pending and
  every shaper credit is zero (a stopped clock would freeze a credit that the idle slope
  must move); with a schedule running it is gated between gate control entries instead
  (see "Gating with a running schedule" below). The statistics unit is idle with no record
  queued and no update pending; the rate adapter's idle-column events, which come from a
  never-gated unit, wake it and reach it two cycles late. Correction: an open preemptable
  reassembly keeps no unit clocked: the RX MAC's idle does not depend on it, and the
  classifier's idle means nothing in flight (no beat, word or pop in flight, no committed
  frame waiting for the host unless the quiesce hold keeps it; frames open in its buffer
  do not count). The continuation wakes the RX units as RX activity; the RX MAC's
  reassembly time-out or the quiesce close step ends a reassembly whose continuation never
  comes.
* ``vg_pwr_ctl`` (core domain, never gated): per unit k an idle counter of cycles in which
  unit k and every unit it depends on are idle and no wake source of unit k is active;
  the gate closes when it reaches ``PWR_IDLE_CYCLES`` (reset 16, 1..56; a unit idle from
  cycle t has its enable low from t + ``PWR_IDLE_CYCLES`` + 1, so within 57 cycles) while
  ``PWR_CTRL.GATE_EN`` (or the quiesce sequencer's gating) and not ``PWR_FORCE_ON[k]``; it
  opens in the cycle after a wake source or the idle of the unit or of a unit it depends
  on falls. Correction (a gated unit's ready is frozen, so a consumer must be clocked
  before its producer hands it anything): dependencies 1 on 0; 2 on 0, 1 and 4 (verify
  and respond events); 3 on 0, 1, 2; 5 on 4; 6 on every unit. Wake sources: host TX
  (the queue manager's host-domain ``sts_host_busy_o``, a beat offered or words in the
  host FIFO, through ``vg_sync_bit``; correction: TVALID alone can be a one-cycle pulse
  shorter than a 10G core cycle) for units 0..3 and 6; RX activity (``vg_pwr_rxact``: a
  word with frame content on the rate adapter's write side, held 40 RX PCS cycles, through
  ``vg_sync_bit``; the RX MAC is clocked 5 to 6 cycles after the /S/ word enters the
  adapter, which delivers it 19 or more cycles after) for units 4, 5 and 6; link fault
  signalling (``rs_tx_rf`` or ``rs_tx_idle``) for unit 3; the quiesce stop not yet reported
  or released (unit 0); a register access from its request to its response: a write
  wakes every unit (a configuration change or a command pulse must reach the unit), a read
  only the statistics unit and only in the ``STAT_*`` window (its data comes from the
  unit's RAM), and, correction, the selector for a read of the ``TAS_GCL`` window (the
  list is in the selector's RAM); every other read is answered by the register file, the
  never-gated units and the held status outputs of the gated units, so
  ``PWR_STATUS.GATED`` reads the gates as they are. The decoder gives the units an access
  wakes as ``reg_wake_units_i[6:0]`` with ``reg_req_i`` (new ports of ``vg_pwr_regs``:
  ``reg_wake_req_o``, the access entering the decode, and ``reg_wake_units_o``; the gates
  open one cycle after the request stage, two before a write reaches the ``cfg_*`` ports).
  Status ``PWR_STATUS.GATED``.
* Gating with a running schedule: the selector reports ``sts_sched_idle_o`` (every
  condition of ``sts_idle_o`` holds except that a schedule is operational: no class
  queued, no change pending, every credit zero) and ``sts_wake_sec_o[47:0]``,
  ``sts_wake_ns_o[29:0]`` (registered: the PTP time by which it must be clocked again,
  the start of its next gate control entry less its preparation time). The power unit's
  schedule wake (never gated) compares the PTP time with it every cycle and treats the
  selector as idle while ``sts_sched_idle_o`` holds and the time is before the wake time;
  the wake time reached, a PTP time step (``ptp_step_o``) or any other wake source opens
  the selector's gate (and so those of the units that depend on it) in time for the
  entry. The MAC merge and the framer gate as they go idle behind it. A quiesce request
  with a schedule running is so accepted instead of denied at ``PWR_QSC_LIMIT``. Built as
  ``vg_pwr_schwake`` (never gated; input ``sched_sleep_i`` of ``vg_pwr_ctl``, the
  selector counted as idle while it is high) with ``vg_txsel_wake`` in the selector; the
  selector also needs the line model of its guard band empty and no MAC control frame
  waiting (``fc_pending_i``) to count as idle, since it must see every line beat. The time
  step reaches the selector through ``vg_pwr_schwake`` (``sel_ptp_step_o``): passed on
  while the selector is clocked, held for it while it is gated until its clock runs.
  Preparation time 8 core cycles (21 ns with ``TAS_CTRL.LINE_25G``, 52 ns without), for
  3 needed (the compare in two stages and the enable register; the selector's first edge
  must fall in the cycle whose PTP time reaches the entry start): the margin assumes a PTP
  increment of about one core period.
* The rate adapter's idle-column events for the statistics unit pass a two-cycle delay
  in the power unit (``vg_pwr_ctl``: ``evt_ra_idle_ins_i[1:0]``,
  ``evt_ra_idle_del_i[1:0]`` in, the same events two cycles later on
  ``evt_ra_idle_ins_o``, ``evt_ra_idle_del_o``), which wakes the statistics unit in the
  first of them, so no event reaches a closed gate.
* Quiesce sequencer ``vg_pwr_qsc``: ``pwr_quiesce_req_i`` (host domain, through
  ``vg_sync_bit``) starts: ``qsc_stop_o`` (level) to the TX queue manager, which stops
  accepting host frames at the next frame boundary (``s_axis_tx_tready_o`` low after the
  TLAST beat of a frame in progress) and reports ``sts_qsc_stopped_o``; frames already
  queued are kept in the buffer (``PWR_CTRL.QSC_DRAIN`` = 0, reset: ``qsc_hold_o``, the
  queue manager pops no frame, shows every queue empty to the selector and starts no
  frame on an engine, so a frame popped just before the hold waits at its buffer output
  until the release; while the host's frame in progress waits for room in a full buffer,
  at its first beat or for a cell, the hold lets frames leave, which alone free cells for
  it) or sent
  first (1); the frame on the line and a preemptable frame in reassembly on receive
  finish; every unit is gated as it goes idle (``qsc_gate_o`` gates whatever ``GATE_EN``,
  and while it is high a gate closes after one idle cycle, the smallest
  ``PWR_IDLE_CYCLES``, whatever the register); when the stop is reported and every gate
  is closed, ``pwr_quiesce_accept_o`` rises (host domain). Correction (the close step and
  the races): the accept is decided only in a final cycle (stop reported, every gate
  closed, no closed gate opening in the next cycle: ``sts_ungate_o`` of ``vg_pwr_ctl``, no
  register request entering, no RX activity); the first final cycle runs the close step
  (``qsc_wake_close_o`` to ``wake_close_i`` of ``vg_pwr_ctl`` clocks the RX MAC, the
  classifier and the statistics unit for four cycles; in the second,
  ``qsc_reasm_close_o`` pulses to the RX MAC's ``qsc_reasm_close_i``, which closes an open
  reassembly with the error discard and counts it; its ``sts_idle_o`` is low from at most
  two cycles after the pulse until the discard and ``evt_reasm_tmo_o`` have left, so that
  the units stay clocked after the step's wake), and the next final cycle with no RX
  activity since the close accepts. A register write during the stop is performed and
  remembered: the accept comes with ``pwr_wake_o`` high. RX activity during the stop is
  received and stored before the accept; activity or a write after the final cycle finds
  the block accepted and raises ``pwr_wake_o``. So neither is lost, and no deny reason is
  added (unit page, "Quiesce sequencer").
  With ``QSC_DRAIN`` = 0 and a host that ends its frame in progress at line rate, the
  accept comes within one maximum frame time plus 100 core cycles of the request (the
  specification's target), with frames arriving on the receive side too: a received
  frame in progress (and a preemptable frame in reassembly) is finished into the RX buffer
  and kept there with ``QSC_DRAIN`` = 0 (``qsc_hold_o`` to the classifier too, which then
  starts no new frame to the host and is idle with frames stored; a frame already
  started to the host is finished), delivered after the release; with ``QSC_DRAIN`` = 1 the
  RX buffer is emptied to the host first. New ports of ``vg_rxcb_top`` (core domain):
  ``qsc_hold_i`` and ``sts_qsc_hold_o``, its registered copy; the top level counts the
  classifier as not idle while the two differ, so that it is clocked to see the hold rise
  and, at the release, fall and send what it kept (frames that arrived while quiesced
  wake the RX units as at any time and are kept too). Deny
  (``pwr_quiesce_deny_o``, reason in ``PWR_STATUS.DENY_REASON``): quiesce not enabled
  (``PWR_CTRL.QUIESCE_EN`` = 0); with ``QSC_DRAIN`` = 1, a class paused by flow control
  holds queued frames; or no accept within ``PWR_QSC_LIMIT`` core cycles
  (a host that stalls in the middle of a frame, a frame held by a gate or a pause, RX
  traffic that does not stop). Accept and deny hold until the request falls; correction:
  a deny releases the stop at once (the block resumes), an accept when the request falls;
  a new sequence starts after the stop report has fallen. ``pwr_wake_o`` (host domain)
  rises while accepted when RX activity or a register write arrives, and falls with the
  request; the wake opens the gates as at any other time. ``IRQ_CAUSE.QUIESCE`` at each
  accept or deny, ``IRQ_CAUSE.WAKE`` when ``pwr_wake_o`` rises.
* New ports of ``vg_txq_top``: ``qsc_stop_i``, ``qsc_hold_i``, ``sts_qsc_stopped_o``,
  ``sts_idle_o`` (core domain), ``sts_host_busy_o`` (host domain). Of ``vg_txsel_top``,
  ``vg_txmm_top``, ``vg_txfr_top``, ``vg_rxmac_top`` and ``vg_rxcb_top``: ``sts_idle_o``
  (core domain). Of ``vg_pwr_apb``: ``evt_apb_timeout_o`` (core domain). Of
  ``vg_pwr_regs``: ``cfg_pwr_gate_en_o``, ``cfg_pwr_qsc_en_o``, ``cfg_pwr_qsc_drain_o``,
  ``cfg_pwr_idle_cycles_o[5:0]``, ``cfg_pwr_force_on_o[6:0]``, ``cfg_pwr_qsc_limit_o[23:0]``,
  ``sts_pwr_gated_i[6:0]``, ``sts_pwr_quiesced_i``, ``sts_pwr_qsc_busy_i``,
  ``sts_pwr_deny_reason_i[1:0]``; the top-level wires carry the names without the suffix.
  Of ``vg_pwr_qsc``: ``sts_ungate_i``, ``qsc_wake_close_o``, ``qsc_reasm_close_o`` (to
  ``qsc_reasm_close_i`` of ``vg_rxmac_top``), ``reg_req_i`` (any register request, beside
  ``reg_write_i``); of ``vg_pwr_ctl``: ``wake_close_i`` (wakes units 4, 5, 6),
  ``sts_ungate_o`` (a closed gate opens in the next cycle).
* APB bridge: the host-domain bridge answers every access within ``PWR_APB_TIMEOUT`` host
  cycles (host-domain register decoded in the bridge, reset 1024; below 64 acts as 64),
  counted from the setup phase to PREADY: a core domain that does not answer gives
  PSLVERR and read data zero and sets ``IRQ_CAUSE.APB_TIMEOUT`` once the core clock runs
  (a ``vg_sync_pulse`` holds the event). The late answer is dropped and the next request
  waits for it, so no answer lands on a later access. The register file is never gated,
  so a write to a gated unit's registers completes; the access wakes every unit.

Registers of flow control, statistics and power
-----------------------------------------------

Offsets in bytes (register map source, sections "Flow control", "Statistics" and "Power
and control"); ``[c]`` per class, ``[p]`` per priority, 4-byte entries. Each replaces the
planned register at its offset.

=======  ===================  ======  ==========================================================
offset   register             access  fields (reset)
=======  ===================  ======  ==========================================================
0x0800   FC_CTRL              RW      RX_PAUSE_EN[0] (0), TX_EN[1] (0), TX_MODE[2] (0 PAUSE,
                                      1 PFC), CTRL_DELIVER[3] (0), RX_PFC_EN[15:8] (0)
0x0804   FC_CMD               WO      SEND[0]: send one frame with VECTOR[15:8] now
0x0808   FC_STATUS            RO      RX_PAUSED[7:0] (per priority, far end holds us),
                                      TX_XOFF[15:8] (per RX class in XOFF)
0x080C   FC_PRIO_CLASS        RW      P0[2:0] .. P7[23:21] (p * NUM_CLASSES / 8)
0x0810   FC_REFRESH           RW      QUANTA[15:0] (0x7FFF)
0x0820   FC_QUANTA[p]         RW      QUANTA[15:0] (0xFFFF)
0x0840   FC_XOFF[c]           RW      CELLS[15:0] (0: off)
0x0860   FC_XON[c]            RW      CELLS[15:0] (0)
0x0010   MAC_CTRL             RW      adds LEN_CHK_DROP[7] (0)
0x0900   PWR_CTRL             RW      GATE_EN[0] (0), QUIESCE_EN[1] (0), QSC_DRAIN[2] (0)
0x0904   PWR_IDLE_CYCLES      RW      CYCLES[5:0] (16), 1..56 (0 acts as 1, above 56 as 56)
0x0908   PWR_STATUS           RO      GATED[6:0], QUIESCED[16], QSC_BUSY[17],
                                      DENY_REASON[21:20] (0 none, 1 disabled, 2 paused,
                                      3 time limit)
0x090C   PWR_FORCE_ON         RW      UNITS[6:0] (0)
0x0910   PWR_QSC_LIMIT        RW      CYCLES[23:0] (4096)
0x0914   PWR_APB_TIMEOUT      RW      CYCLES[15:0] (1024), host domain, below 64 acts as 64
0x0A00   STAT_CTRL            RW      AUTO_INC[0] (1), FROM_SNAP[1] (0), COR[11:8] (0)
0x0A04   STAT_CMD             WO      SNAPSHOT[0], CLEAR[1]
0x0A08   STAT_STATUS          RO      SNAP_BUSY[0], CLEAR_BUSY[1]
0x0A0C   STAT_INDEX           RW      INDEX[7:0] (0)
0x0A10   STAT_DATA_LO         RO      bits 31:0 of the counter (the read performs it)
0x0A14   STAT_DATA_HI         RO      bits 63:32 latched by the last STAT_DATA_LO read
0x0080   IRQ_CAUSE            W1C     QUIESCE[8], WAKE[9] become built; adds
                                      APB_TIMEOUT[16], RX_CLK_LOSS[17], FC_PAUSE[18],
                                      STAT_SNAP[19]; IRQ_MASK, IRQ_STATUS, IRQ_SET grow to
                                      20 bits (the evt_* inputs are tied to 0 at the top
                                      level until their unit drives them)
=======  ===================  ======  ==========================================================

Interfaces of exact shaping, preemption-aware scheduling, receive definitions and rate select
=============================================================================================

These interfaces carry the IEEE 802.1Qav credit curve, the preemption-aware guard band,
holdAdvance and releaseAdvance, the schedule's re-anchor after a PTP clock step, the
taprio statistics, the IEEE 802.3 Clause 99 verify restart on a link failure, the
reassembly time-out, the RFC 2819 length definitions and the one rate select. Core domain,
active high; ``evt_*`` and ``stat_*_valid`` are one-cycle pulses, the rest levels. The
units' own subsections above and their unit pages give the timing of each port.

MAC merge to selector
---------------------

=========================  =====  ==================================================================
port (``vg_txmm_top``)     width  meaning
=========================  =====  ==================================================================
``mm_pre_busy_o``          1      a preemptable (pMAC) frame is in transmission at the merge output,
                                  from its first beat to its last, also while it is preempted and
                                  its continuation waits
``mm_pre_yield_octets_o``  14     while that frame is on the line: the line octets (SMD, data,
                                  mCRC or FCS, and the minimum gap after them) it still occupies
                                  before an express frame popped now could start: to its next
                                  allowed cut (minimum fragment from addFragSize, no final fragment
                                  under the minimum, the merge's 8-octet cut granularity) or to its
                                  end when no cut is allowed any more; saturates at 16383; 0 when
                                  not busy
``mm_preempt_active_o``    1      preemption is active: pMAC enabled, preemption enabled, and
                                  verification succeeded or disabled; the merge then cuts a pMAC
                                  frame for an express frame or a hold
``mm_hold_adv_cycles_o``   8      holdAdvance in core cycles at the current rate and addFragSize:
                                  worst-case latency from a hold request to its effect on the line
``mm_rel_adv_cycles_o``    8      releaseAdvance in core cycles: release request to the first pMAC
                                  octet on the line, worst case
``sts_mm_hold_adv_ns_o``   16     holdAdvance in ns, register ``MM_HOLD_ADVANCE`` (read only)
``sts_mm_rel_adv_ns_o``    16     releaseAdvance in ns, register ``MM_RELEASE_ADVANCE`` (read only)
=========================  =====  ==================================================================

holdAdvance and releaseAdvance are the frame preemption managed objects of IEEE 802.1Q,
Clause 12.30; the selector issues each Set-And-Hold-MAC and Set-And-Release-MAC that many
cycles ahead of its entry, and while ``mm_preempt_active_o`` is low a hold does not close
preemptable traffic.

Reconciliation sublayer to MAC merge
------------------------------------

``link_ok_i`` of ``vg_txmm_top`` (level): no local or remote fault reported by the
reconciliation sublayer, the status the framer already takes. On its fall the merge's
verify state machine restarts (IEEE 802.3, Clause 99, verify state diagram), preemptable
frames go out as normal frames until verification succeeds again, and
``evt_mm_verify_restart_o`` pulses.

Selector to statistics unit
---------------------------

``stat_ovr_valid_o`` with ``stat_ovr_class_o`` [2:0]: one transmission overrun (a data
frame still on the line when its class's gate closed) of that class; a MAC control frame
never produces one. ``evt_tas_restep_o``: the operational schedule re-anchored to the cycle
position of the new time after a PTP clock step.

TX queue manager to statistics unit
-----------------------------------

The queue record's reason gains ``VG_STAT_TXQ_MAX_SDU`` (5): a frame over its class's
maximum SDU. ``VG_STAT_TXQ_LEN`` keeps "over the maximum frame length".

RX MAC
------

=========================  =====  ==================================================================
port (``vg_rxmac_top``)    width  meaning
=========================  =====  ==================================================================
``cfg_reasm_tmo_i``        16     reassembly time-out in units of 1024 core cycles, 0 = off
                                  (register ``RX_REASM_TIMEOUT``, reset 0); an open preemptable
                                  reassembly without a continuation for that long is closed with
                                  the error discard
``qsc_reasm_close_i``      1      pulse from the quiesce sequencer at its accept: closes an open
                                  reassembly the same way
``evt_reasm_tmo_o``        1      a reassembly was closed by either
=========================  =====  ==================================================================

Statistics counter map and records
----------------------------------

- Class bank: n = 32 + c counts class c's transmission overruns, n = 40 + c its maximum
  SDU drops. The class counters n = 4c + k never count a MAC control frame (record flag
  CTRL), as class 7 or any other.
- Port bank: n = 22 verification restarts on a link failure, n = 23 reassemblies closed by
  the time-out or a quiesce accept, n = 24 schedule re-anchors after a clock step; n = 25
  and 26 are kept for FEC corrected and uncorrected blocks. 27 port counters.
- Port events reach ``vg_stat_top`` on one vector input ``stat_pevt_i`` (bit 0 verify
  restart, bit 1 reassembly closed, bit 2 schedule re-anchor): one-cycle pulses, any number
  in one cycle, each counted once.
- RX frame record flags: ``VG_STAT_RXF_TOO_LONG`` (14, over the configured maximum length:
  aFrameTooLongErrors of IEEE 802.3, Clause 30), 15 flags. ``OVERSIZE`` and ``JABBER`` take
  the RFC 2819 definitions of etherStatsOversizePkts and etherStatsJabbers: longer than
  1518 octets (framing bits excluded, FCS included) whatever the configured maximum or tag,
  with a good or a bad FCS. ``UNDERSIZE``: under 64 octets, good FCS and otherwise well
  formed (no /E/).

Rate select
-----------

One register field, ``RATE_CTRL.RATE`` (0 = 10G, 1 = 25G; reset the configuration's top
rate; read-only 0 on a 10G-only configuration; under ``CTRL_LOCK``), from which every
rate-dependent value takes its value: the BER timer, ``MM_MS_CYCLES``, the guard band and
shaper line rate and the PTP increment. Each of those registers stays as an override with a
"from the rate" default: a field ``OVR`` (reset 0) beside the value; while it is 0 the unit
sees the rate's value and a read of the value returns it. Inside the register block the
sub-blocks take the level ``cfg_rate_25g``.

Pause at every transmit wait point, open-frame discards and list-window strobes
-------------------------------------------------------------------------------

=========================================  =====  =====================================================
port                                       width  meaning
=========================================  =====  =====================================================
``fc_pause_i`` (``vg_txmm_top``)           NC     class pause (level), the selector's ``pause_i``: the
                                                  merge grants no data frame's first beat once its
                                                  class has been paused for 64 core cycles; MAC
                                                  control frames, VERIFY and RESPOND and the
                                                  continuation of a preempted frame are not held
``cfg_tx_en_i`` (``vg_txmm_top``)          1      ``MAC_CTRL.TX_EN`` (level): the merge grants no
                                                  first beat of a frame or mPacket of any source in
                                                  a cycle after one with it low; a started frame
                                                  and a CONT go on; the framer holds no frame
``gcl_wstrb_o`` / ``gcl_wstrb_i``          4      ``vg_pwr_regs`` to ``vg_txsel_top``: the PSTRB byte
                                                  lanes of a gate control list window write; the list
                                                  changes only those lanes of the entry word
=========================================  =====  =====================================================

Pause. The selector applies a class pause at its pop. A data frame popped before the pause
took effect can then wait: at the queue engine under the quiesce hold, at the merge behind
the other engine's frame, and at the merge while ``MAC_CTRL.TX_EN`` is low (the merge
holds every first beat then). The merge holds it once its class has been paused for the
merge's reaction time, 64 core cycles, so a frame held past the pause reaction time never
starts inside the pause (IEEE 802.3 Annex 31B; IEEE 802.1Q Clause 36 per priority). The
hold is at the merge's inputs: a held data frame holds no MAC control frame, VERIFY or
RESPOND mPacket (the PAUSE operation does not inhibit MAC control frames, IEEE 802.3
Annex 31B.1). The reaction time lets the frames that were popped just before the pause,
and reach the merge within it, go on without holding their input for the whole pause.
Past the merge a data frame waits only for the framer's pad, gap and preamble slots, so
one of a paused class has its /S/ on the framer's XGMII output at most
80 + 2 x floor((``TX_IPG`` + 15) / 8) core cycles after the pause reaches the merge: 86 at
the default gap of 12 octets, 90 at the largest, 31 (derivation on the TX MAC merge page,
"Class pause"). The queue engine's frames pass the merge, whose checks cover it.

Open-frame discards (inside ``vg_txq_top``). The shared packet buffer takes an open
cut-through frame that no engine has popped off its queue when the writer aborts it; it
then reports that removal to the queue manager's writer (``evt_q_abort_o`` of
``vg_buf_top``, a one-cycle pulse, into ``vg_txq_wr``), which raises ``evt_ts_disc_o``
with the frame's ID and class when the frame requested a time stamp (completion code 1).
A frame that an engine popped before the abort reaches the framer and completes there
with code 2; each frame that requests a time stamp gets exactly one completion.

Synchronizer inputs. Every signal that enters a synchronizer of the common cells comes
straight from a flip-flop of its source domain: a decode or an OR of flops can glitch
between two edges of the source clock, and a destination edge inside the glitch samples a
value the source never held.

Clock gate cell
---------------

``vg_clk_gate`` (generic and ASAP7) has ``clk_i``, ``en_i``, ``test_en_i`` (static test
mode: the gate open), ``scan_en_i`` (scan shift: the gate open while shifting) and
``clk_o``. Every instance takes ``scan_en_i`` from the top-level input of that name, tied
low in functional use.

Register-bank clock gates. Besides the unit gates (``vg_clk_gate`` instances in the RTL,
enabled by the power controller), every bank of at least four flip-flops that share a
clock and a load enable is clocked through an integrated clock gate of its own, and loses
its enable multiplexers. These gates are inserted by the synthesis flow, not written as
``vg_clk_gate`` instances in the RTL:

* The ASAP7 library has no flip-flop with a load enable, so without a gate each enabled
  flip-flop costs a multiplexer cell. Which flops form a bank is only known once synthesis
  has merged the enables: one enable often serves registers in several processes and
  modules, and is a product of several RTL conditions. Instances in the RTL would fix that
  banking by hand in the source of every unit, in code that other features keep changing,
  and would put a latch per bank into the generic simulation model.
* The RTL stays technology-neutral and simulates as written: a register with an enable.
  The gated netlist is proven equivalent to the ungated one (``make equiv-icg``, below).
* One setting, ``SYN_ICG_MIN`` in ``syn/synth.mk`` (the smallest bank, 4; 0 switches the
  gating off), serves ``make synth``, ``make synth-units`` and ``make pnr``: the layout
  flow starts from this flow's netlist.

The flow (``syn/synth.tcl``) runs Yosys's ``clockgate`` pass after coarse synthesis with
the gate ``vg_syn_icg`` (``syn/vg_syn_icg.v``): ``ICGx1_ASAP7_75t_R`` with the bank's
enable on ``ENA`` and ``dft_test_en_i | scan_en_i`` on ``SE``, the same test-mode
override as ``vg_clk_gate`` (either input high opens every gate: scan shift and capture
clock every flop). The two test inputs are wired from the top-level ports through every
hierarchy level; a unit top synthesized alone gains them as input ports of the same
names. For timing, the gated clock is the source clock propagated through the cell, and
the enable's clock-gating setup check (the cell's Liberty setup arc at ``ENA``) is an
ordinary endpoint of the source clock: ``make synth`` fails on its negative slack like on
any other, and prints the number of gates and their worst enable slack. The constraints
hold both test inputs at 0 (case analysis), as for the unit gates.

Equivalence (``make equiv-icg``, ``EQ_UNIT``, default the TX MAC merge): the unit is
synthesized with its design kept before and after the gating pass. An equivalence checker
that ignores clocks (eqy, or Yosys's equivalence passes on the netlists as they are) cannot
pair a gated flip-flop, clocked by its bank's gate and without enable, with an enabled one.
So both designs are first turned into multi-clock models on one global step (every clock,
reset and data input free at every step; each flip-flop and the gate's latch sampled on
the edges of its own clock, with the platform cell's simulation model), and Yosys's
equivalence passes then pair every output and flip-flop by name and prove each pair over
three steps of that model. With the test inputs held at 0 every pair must be proven;
a control run with them at 1 (every gate open, so every gated flop loads on every clock)
must leave pairs unproven, which shows that the check sees the gates.

Cells, flip-flops and gates per unit of the sensor-port configuration, from ``make
synth-sensor-port`` on the same tree without the flow's gates (the flow before them) and
with them (``SYN_ICG_MIN`` = 4); each kept level counts its own cells, so a unit's row
excludes its packet buffer's. The flip-flops are the same in both: the gates take the
enable multiplexers, not the registers. "Gates" counts every ``ICGx1`` of the level, the
9 RTL gates of the top level included.

==========================  ==============  ==========  ==========  ==========  ======
unit                        instance        cells       cells       flip-flops  gates
                                            ungated     gated
==========================  ==============  ==========  ==========  ==========  ======
TX queue manager            u_txq           5,494       3,983       1,038       12
TX packet buffer            u_txq/u_buf     9,543       8,279       1,221       97
transmission selector       u_txsel         29,944      23,127      4,188       75
TX MAC merge                u_txmm          3,262       2,870       593         8
TX framer                   u_txfr          7,079       6,424       710         19
PCS transmit                u_pcs_tx        4,088       3,471       750         13
PCS receive                 u_pcs_rx        5,151       3,781       964         11
loopback multiplexer        u_lpbk          206         206         15          0
rate adapter                u_rxra          2,577       1,866       674         8
RX MAC                      u_rxmac         12,116      10,011      1,853       41
RX classifier and buffer    u_rxcb          9,430       6,289       1,645       25
RX packet buffer            u_rxcb/u_buf    9,465       8,046       1,381       86
time-stamp unit             u_tsu           29,089      22,186      3,698       46
statistics                  u_stat          17,694      14,081      2,967       29
register file               u_regs          17,822      13,751      3,063       121
APB bridge                  u_apb           1,303       831         316         8
top level (own logic)       vg_mac_top      1,720       1,691       240         25
whole block                                 165,983     130,893     25,316      624
==========================  ==============  ==========  ==========  ==========  ======
