// Volga-MAC register map: the one source of the register constants (rtl/include/vg_regs.vh),
// the C header (sw/vg_regs.h), the IP-XACT descriptions (sw/ipxact/), the register page
// (doc/registers.rst) and the register table of the top-level tests (dv/tb/vg_reg_table.svh).
// `make regs` writes them all (sw/regmap/vg_regs_export.py).
//
// APB4, 32-bit registers at byte offsets. Undefined offsets answer PSLVERR. Bits outside the
// fields of a register read zero and ignore writes. Writes to a read-only or counter register,
// and writes to a register marked vg_locked while CTRL_LOCK.LOCK is set, answer PSLVERR.
// PSTRB selects the bytes a write changes; a write whose PSTRB selects some but not all of
// the bytes of a field spanning several bytes answers PSLVERR and changes nothing (the
// generator gives the decoder each register's joined byte lanes, so every field has the rule).
// Access of a field: RW sw = rw; RO sw = r (hw = na: a constant; hw = w: status that
// hardware drives); W1C sw = rw with onwrite = woclr; W1S sw = w with onwrite = woset (reads
// zero); WO sw = w (reads zero); counter: sw = r with vg_counter (32-bit, wraps).
// The parameters are those of the top level; their defaults are the gateway configuration,
// the largest one. An array sized by NUM_CLASSES, NUM_SHAPERS or GCL_DEPTH has only that many
// entries in a configuration; the address space of the largest configuration stays decoded
// (built arrays answer PSLVERR beyond their entries, planned ones read zero).

// ---- user-defined properties ----
// Unit not built yet: the register reads zero, ignores writes and answers no error.
property vg_planned {
    type = boolean;
    component = reg;
};
// Writes answer PSLVERR and change nothing while CTRL_LOCK.LOCK is set.
property vg_locked {
    type = boolean;
    component = reg;
};
// Read-only 32-bit wrapping event counter of a unit.
property vg_counter {
    type = boolean;
    component = field;
};
// W1S field: name of the register whose bits a one sets.
property vg_sets {
    type = string;
    component = field;
};
// First register of a section of the register page: the section title.
property vg_section {
    type = string;
    component = reg | regfile;
};

// ---- register types shared by many registers ----
reg vg_cnt_r #(string DESC = "") {
    desc = DESC;
    field {
        sw = r;
        hw = w;
        vg_counter = true;
        desc = "Event count, wraps at 2^32";
    } VALUE[31:0] = 0;
};

// A planned register whose fields are not defined yet: one 32-bit value.
reg vg_planned_r #(string DESC = "") {
    desc = DESC;
    vg_planned = true;
    field {
        desc = "Value";
    } VALUE[31:0] = 0;
};

addrmap vg_regs #(
    longint unsigned NUM_CLASSES = 8,
    longint unsigned GCL_DEPTH = 256,
    longint unsigned NUM_SHAPERS = 4,
    longint unsigned HOST_DATA_W = 128,
    longint unsigned TX_BUF_BYTES = 65536,
    longint unsigned RX_BUF_BYTES = 65536,
    longint unsigned RATE_25G = 1,
    longint unsigned CELL_BYTES = 256
) {
    desc = "Volga-MAC registers (APB4 slave, 16-bit byte address)";
    default regwidth = 32;
    default accesswidth = 32;
    default sw = rw;
    default hw = r;

    // ================= identification and global control =================
    reg {
        vg_section = "Identification and global control";
        desc = "Block identifier, ASCII \"VGMC\"";
        field {
            sw = r;
            hw = na;
            desc = "0x56474D43";
        } ID[31:0] = 0x56474D43;
    } ID @0x0000;

    reg {
        desc = "Version of the block, MAJOR.MINOR of the release the changelog names (a tree
                between releases reads the release it prepares; 1.0 is the first)";
        field {
            sw = r;
            hw = na;
            desc = "Minor version: adds to the register map and features, compatibly";
        } MINOR[7:0] = 0;
        field {
            sw = r;
            hw = na;
            desc = "Major version: a change a driver of an older major version cannot handle";
        } MAJOR[15:8] = 1;
    } VERSION @0x0004;

    reg {
        desc = "Shipped configuration (set by the parameters)";
        field {
            sw = r;
            hw = na;
            desc = "Number of traffic classes";
        } NUM_CLASSES[3:0] = NUM_CLASSES;
        field {
            sw = r;
            hw = na;
            desc = "Host bus width in bytes";
        } HOST_BYTES[8:4] = HOST_DATA_W / 8;
        field {
            sw = r;
            hw = na;
            desc = "25G rate supported";
        } RATE_25G[9:9] = RATE_25G;
        field {
            sw = r;
            hw = na;
            desc = "TX packet buffer in KB";
        } TX_BUF_KB[16:10] = TX_BUF_BYTES / 1024;
        field {
            sw = r;
            hw = na;
            desc = "RX packet buffer in KB";
        } RX_BUF_KB[23:17] = RX_BUF_BYTES / 1024;
        field {
            sw = r;
            hw = na;
            desc = "Credit-based shapers";
        } NUM_SHAPERS[26:24] = NUM_SHAPERS;
    } CONFIG @0x0008;

    reg {
        desc = "Shipped configuration, continued (set by the parameters)";
        field {
            sw = r;
            hw = na;
            desc = "Gate control list entries (GCL_DEPTH)";
        } GCL_DEPTH[8:0] = GCL_DEPTH;
        field {
            sw = r;
            hw = na;
            desc = "Packet buffer cell size in bytes (CELL_BYTES): the unit of the TX and RX quotas, reserves, cell counts and flow-control thresholds";
        } CELL_BYTES[24:16] = CELL_BYTES;
    } CONFIG2 @0x0030;

    reg {
        desc = "Write 1 to lock the configuration registers that must not change under traffic";
        field {
            onwrite = woset;
            desc = "While set, writes to the registers marked locked answer PSLVERR. Writing 1 sets it; writing 0 has no effect: only a host or core reset clears it";
        } LOCK[0:0] = 0;
    } CTRL_LOCK @0x000C;

    reg {
        desc = "MAC control";
        vg_locked = true;
        field {
            desc = "Transmit enable (reset 0: frames from the host are queued but none is transmitted until it is set)";
        } TX_EN[0:0] = 0;
        field {
            desc = "Receive enable (reset 0: frames received are ignored until it is set)";
        } RX_EN[1:1] = 0;
        field {
            desc = "Strip the FCS from received frames";
        } FCS_STRIP[2:2] = 0;
        field {
            desc = "Pad transmitted frames to 60 bytes before the FCS";
        } PAD_EN[3:3] = 1;
        field {
            desc = "Accept every destination address";
        } PROMISC[4:4] = 0;
        field {
            desc = "Accept broadcast";
        } BCAST_EN[5:5] = 1;
        field {
            desc = "Deliver bad frames with error status instead of dropping them";
        } DELIVER_BAD[6:6] = 0;
        field {
            desc = "Drop frames whose Length/Type disagrees with their length (LEN_ERR)";
        } LEN_CHK_DROP[7:7] = 0;
    } MAC_CTRL @0x0010;

    reg {
        desc = "Station address octets 0..3 (octet 0 in [7:0])";
        vg_locked = true;
        field {
            desc = "Address octets 0..3";
        } ADDR[31:0] = 0;
    } MAC_ADDR_LO @0x0014;

    reg {
        desc = "Station address octets 4..5 in [15:0]";
        vg_locked = true;
        field {
            desc = "Address octets 4..5";
        } ADDR[15:0] = 0;
    } MAC_ADDR_HI @0x0018;

    reg {
        desc = "Maximum frame length in bytes with FCS";
        vg_locked = true;
        field {
            desc = "Maximum frame length; a larger value than the smaller packet buffer holds (TX_BUF_KB, RX_BUF_KB) is clamped to that buffer's size in bytes";
        } LEN[13:0] = 1518;
    } MAX_FRAME_LEN @0x001C;

    reg {
        desc = "Average inter-packet gap in bytes (8..31)";
        vg_locked = true;
        field {
            desc = "Average gap";
        } IPG[4:0] = 12;
    } TX_IPG @0x0020;

    reg {
        desc = "Features built into this block (1 = present)";
        field {
            sw = r;
            hw = na;
            desc = "IEEE 802.3br frame preemption and MAC merge";
        } PREEMPT[0:0] = 1;
        field {
            sw = r;
            hw = na;
            desc = "IEEE 802.1Qbv scheduled traffic";
        } QBV[1:1] = 1;
        field {
            sw = r;
            hw = na;
            desc = "IEEE 802.1Qav credit-based shapers";
        } QAV[2:2] = 1;
        field {
            sw = r;
            hw = na;
            desc = "IEEE 1588 time-stamp unit";
        } PTP[3:3] = 1;
        field {
            sw = r;
            hw = na;
            desc = "PAUSE and PFC flow control";
        } FLOW_CTRL[4:4] = 1;
        field {
            sw = r;
            hw = na;
            desc = "RMON statistics unit";
        } STATS[5:5] = 1;
        field {
            sw = r;
            hw = na;
            desc = "clock gating, idle detection and quiesce sequencer";
        } POWER[6:6] = 1;
    } FEATURES @0x0024;

    reg {
        desc = "Line rate the core clock runs at. Every rate-dependent value follows it while
                its override bit is 0: BER_TIMER (OVR), MM_MS_CYCLES (OVR), TAS_CTRL.LINE_25G
                (LINE_25G_OVR) and the PTP increment (PTP_INCR_NS.OVR)";
        vg_locked = true;
        field {
            sw = RATE_25G ? rw : r;
            desc = "0 10G (core clock 156.25 MHz), 1 25G (390.625 MHz); reset: the configuration's top rate; read-only 0 on a 10G-only configuration";
        } RATE[0:0] = RATE_25G;
    } RATE_CTRL @0x0028;

    // ================= PCS =================
    reg {
        vg_section = "PCS";
        desc = "PCS control";
        vg_locked = true;
        field {
            desc = "Near-end PCS loopback: TX PMA data into the PCS receiver";
        } LOOPBACK[0:0] = 0;
        field {
            desc = "Transmit the scrambled-idle test pattern";
        } TEST_PATTERN[1:1] = 0;
    } PCS_CTRL @0x0040;

    reg {
        desc = "PCS and link status";
        field {
            sw = r;
            hw = w;
            desc = "block_lock";
        } BLOCK_LOCK[0:0];
        field {
            sw = r;
            hw = w;
            desc = "hi_ber";
        } HI_BER[1:1];
        field {
            sw = r;
            hw = w;
            desc = "block_lock and not hi_ber";
        } RX_LINK_UP[2:2];
        field {
            sw = r;
            hw = w;
            desc = "PMA signal detect";
        } SIGNAL_OK[3:3];
        field {
            sw = r;
            hw = w;
            desc = "0 none, 1 local fault, 2 remote fault";
        } LINK_FAULT[5:4];
        field {
            sw = r;
            hw = w;
            hwset;
            rclr;
            desc = "TX gearbox FIFO overflow or underflow since the last read";
        } TX_FIFO_ERR[6:6] = 0;
        field {
            sw = r;
            hw = w;
            desc = "RX PCS clock stopped (no edge seen for 128 core cycles) or held in reset; BLOCK_LOCK and RX_LINK_UP read 0 meanwhile; IRQ_CAUSE.RX_CLK_LOSS marks each change";
        } RX_CLK_STOP[7:7];
        field {
            sw = r;
            hw = w;
            desc = "RX gearbox bit offset 0..65";
        } RX_SLIP[14:8];
    } PCS_STATUS @0x0044;

    reg {
        desc = "Invalid sync headers in one timer period that set hi_ber";
        vg_locked = true;
        field {
            desc = "Threshold";
        } THRESH[7:0] = 16;
    } BER_THRESH @0x0048;

    reg {
        desc = "BER monitor timer in 66-bit blocks (125 us: 48828 at 25G, 19531 at 10G)";
        vg_locked = true;
        field {
            hw = w;
            desc = "Timer period. While OVR = 0 the PCS uses the 125 us of RATE_CTRL.RATE and the field reads it; a value written is kept and used once OVR = 1";
        } BLOCKS[19:0] = RATE_25G ? 48828 : 19531;
        field {
            desc = "1: the PCS uses BLOCKS as written; 0: the value of RATE_CTRL.RATE";
        } OVR[31:31] = 0;
    } BER_TIMER @0x004C;


    reg {
        desc = "Rate adapter status";
        field {
            sw = r;
            hw = w;
            desc = "RX FIFO level in words";
        } FIFO_LEVEL[5:0];
        field {
            sw = r;
            hw = w;
            desc = "Output lags input by one idle column";
        } COL_SHIFT[6:6];
    } RA_STATUS @0x0060;


    reg {
        desc = "PCS transmitter gearbox status";
        field {
            sw = r;
            hw = w;
            desc = "TX gearbox FIFO level in blocks";
        } FIFO_LEVEL[4:0];
        field {
            sw = r;
            hw = w;
            desc = "TX gearbox phase 0..32";
        } GBX_PHASE[13:8];
    } PCS_TX_STATUS @0x006C;

    // ================= interrupts =================
    // IRQ_MASK, IRQ_STATUS and IRQ_SET have one bit per IRQ_CAUSE field.
    reg {
        vg_section = "Interrupts";
        desc = "Interrupt causes, sticky. A write of 1 clears a cause; an event of that cause in the cycle of the write leaves it set, so no event is lost to a clear";
        default sw = rw;
        default hw = w;
        default hwset;
        default onwrite = woclr;
        field {
            desc = "block_lock changed";
        } LOCK_CHANGE[0:0] = 0;
        field {
            desc = "hi_ber set";
        } HI_BER[1:1] = 0;
        field {
            desc = "link fault state changed";
        } LINK_FAULT[2:2] = 0;
        field {
            desc = "a host TX frame was discarded";
        } TX_DISCARD[3:3] = 0;
        field {
            desc = "a received frame was dropped";
        } RX_DROP[4:4] = 0;
        field {
            desc = "TX gearbox FIFO error";
        } TX_FIFO_ERR[5:5] = 0;
        field {
            desc = "RX rate adapter FIFO error";
        } RX_FIFO_ERR[6:6] = 0;
        field {
            desc = "TX timestamp completion available";
        } TS_AVAIL[7:7] = 0;
        field {
            desc = "quiesce sequence ended: accepted or denied";
        } QUIESCE[8:8] = 0;
        field {
            desc = "wake event while quiesced: RX activity or a register write (pwr_wake_o rose)";
        } WAKE[9:9] = 0;
        field {
            desc = "MAC merge verification ended";
        } MM_VERIFY[10:10] = 0;
        field {
            desc = "gate control list: a new configuration became operational";
        } GCL_SWITCH[11:11] = 0;
        field {
            desc = "PTP time captured";
        } PTP_CAPTURE[12:12] = 0;
        field {
            desc = "pulse per second or periodic output edge";
        } PPS[13:13] = 0;
        field {
            desc = "a cut-through frame ended in error";
        } TX_CT_ERR[14:14] = 0;
        field {
            desc = "a frame was still on the line when its gate closed (TAS_OVERRUNS)";
        } TAS_OVERRUN[15:15] = 0;
        field {
            desc = "an APB access timed out waiting for the core domain (answered PSLVERR)";
        } APB_TIMEOUT[16:16] = 0;
        field {
            desc = "the RX PMA clock stopped or restarted";
        } RX_CLK_LOSS[17:17] = 0;
        field {
            desc = "flow control: a PAUSE or PFC frame was received, or a class's XOFF state changed";
        } FC_PAUSE[18:18] = 0;
        field {
            desc = "statistics: the counter snapshot is complete";
        } STAT_SNAP[19:19] = 0;
    } IRQ_CAUSE @0x0080;

    reg {
        desc = "1 enables the cause onto irq_o";
        field {
            desc = "One bit per IRQ_CAUSE field";
        } MASK[19:0] = 0;
    } IRQ_MASK @0x0084;

    reg {
        desc = "IRQ_CAUSE and IRQ_MASK";
        field {
            sw = r;
            hw = w;
            desc = "IRQ_CAUSE AND IRQ_MASK; irq_o is their OR";
        } STATUS[19:0];
    } IRQ_STATUS @0x0088;

    reg {
        desc = "Sets causes, for driver tests";
        field {
            sw = w;
            hw = r;
            onwrite = woset;
            vg_sets = "IRQ_CAUSE";
            desc = "One bit per IRQ_CAUSE field";
        } SET[19:0] = 0;
    } IRQ_SET @0x008C;

    // ================= TX queue manager and selector =================
    reg {
        vg_section = "TX queue manager and selector";
        desc = "1 = class is preemptable (ethtool tx-preemptible)";
        vg_locked = true;
        field {
            desc = "Bit c for class c";
        } MAP[NUM_CLASSES] = 0;
    } TXQ_PREEMPT_MAP @0x0100;

    reg {
        desc = "Free cells in the TX packet buffer";
        field {
            sw = r;
            hw = w;
            desc = "Free cells";
        } CELLS[15:0];
    } TXQ_FREE_CELLS @0x0104;


    reg {
        desc = "1 = class runs cut-through (ignored for preemptable classes)";
        vg_locked = true;
        field {
            desc = "Bit c for class c";
        } MAP[NUM_CLASSES] = 0;
    } TXQ_CT_EN @0x0120;

    reg {
        desc = "A cut-through frame opens to its queue after this many 32-byte words";
        vg_locked = true;
        field {
            desc = "Words 1..15 (or at the frame's last word if sooner)";
        } WORDS[3:0] = 2;
    } TXQ_CT_START @0x0124;

    reg {
        desc = "1 = a frame whose class has no room is discarded, 0 = it waits for room";
        field {
            desc = "Bit c for class c";
        } MAP[NUM_CLASSES] = 0;
    } TXQ_ADMIT_DROP @0x0128;

    reg {
        desc = "1 = class has room for one maximum frame";
        field {
            sw = r;
            hw = w;
            desc = "Bit c for class c";
        } MAP[NUM_CLASSES];
    } TXQ_CLASS_ROOM @0x012C;


    reg {
        desc = "Frames queued in class c";
        field {
            sw = r;
            hw = w;
            desc = "Frames";
        } FRAMES[15:0];
    } TXQ_FRAMES[NUM_CLASSES] @0x0140 += 4;

    reg {
        desc = "Most cells class c may hold in the TX buffer";
        field {
            desc = "Cells (reset: every cell)";
        } CELLS[15:0] = TX_BUF_BYTES / CELL_BYTES;
    } TXQ_QUOTA[NUM_CLASSES] @0x0160 += 4;

    reg {
        desc = "TX buffer cells kept for class c";
        field {
            desc = "Cells";
        } CELLS[15:0] = 0;
    } TXQ_RESERVE[NUM_CLASSES] @0x0180 += 4;

    reg {
        desc = "Maximum SDU of class c in bytes without FCS";
        vg_locked = true;
        field {
            desc = "Bytes; 0 = MAX_FRAME_LEN - 4";
        } BYTES[13:0] = 0;
    } TXQ_MAX_SDU[NUM_CLASSES] @0x01A0 += 4;

    reg {
        desc = "TX buffer cells held by class c";
        field {
            sw = r;
            hw = w;
            desc = "Cells";
        } CELLS[15:0];
    } TXQ_QCELLS[NUM_CLASSES] @0x01C0 += 4;

    // ================= RX MAC, classifier and buffer =================
    reg {
        vg_section = "RX MAC, classifier and buffer";
        desc = "Class of untagged frames";
        vg_locked = true;
        field {
            desc = "Traffic class";
        } CLASS[2:0] = 0;
    } RX_DEFAULT_CLASS @0x0200;

    reg {
        desc = "Class of PCP p in [3p+2:3p]; reset class = PCP * NUM_CLASSES / 8";
        vg_locked = true;
        field {
            desc = "Eight 3-bit classes, PCP 0 in [2:0]";
        } MAP[23:0] = (0 * NUM_CLASSES / 8) | ((1 * NUM_CLASSES / 8) << 3) |
                      ((2 * NUM_CLASSES / 8) << 6) | ((3 * NUM_CLASSES / 8) << 9) |
                      ((4 * NUM_CLASSES / 8) << 12) | ((5 * NUM_CLASSES / 8) << 15) |
                      ((6 * NUM_CLASSES / 8) << 18) | ((7 * NUM_CLASSES / 8) << 21);
    } RX_PCP_MAP @0x0204;


    reg {
        desc = "Free cells in the RX packet buffer";
        field {
            sw = r;
            hw = w;
            desc = "Free cells";
        } CELLS[15:0];
    } RX_FREE_CELLS @0x0228;

    reg {
        desc = "Multicast bins 32i..32i+31, bin b in register b/32 bit b%32";
        vg_locked = true;
        field {
            desc = "One bit per bin";
        } BINS[31:0] = 0;
    } RX_MCAST_HASH[8] @0x0240 += 4;

    reg {
        desc = "Reassembly time-out: an open preemptable frame that gets no fragment for
                this long is discarded (IEEE 802.3 Clause 99 receive: reassembly error)";
        field {
            desc = "Units of 1024 core cycles; 0 = off";
        } UNITS[15:0] = 0;
    } RX_REASM_TIMEOUT @0x0260;

    regfile {
        reg {
            desc = "Unicast entry i octets 0..3, octet 0 in [7:0]";
            vg_locked = true;
            field {
                desc = "Address octets 0..3";
            } ADDR[31:0] = 0;
        } LO @0x0;
        reg {
            desc = "Unicast entry i octets 4..5 in [15:0], [31] valid";
            vg_locked = true;
            field {
                desc = "Address octets 4..5";
            } ADDR[15:0] = 0;
            field {
                desc = "Entry valid";
            } VALID[31:31] = 0;
        } HI @0x4;
    } RX_UCAST[16] @0x0280 += 8;

    reg {
        desc = "Most cells class c may hold in the RX buffer (a frame is dropped when its
                next cell is refused)";
        field {
            desc = "Cells (reset: every cell)";
        } CELLS[15:0] = RX_BUF_BYTES / CELL_BYTES;
    } RX_QUOTA[NUM_CLASSES] @0x0300 += 4;

    reg {
        desc = "Bytes queued in class c";
        field {
            sw = r;
            hw = w;
            desc = "Bytes";
        } BYTES[19:0];
    } RX_QBYTES[NUM_CLASSES] @0x0340 += 4;

    reg {
        desc = "RX buffer cells kept for class c";
        field {
            desc = "Cells";
        } CELLS[15:0] = 0;
    } RX_RESERVE[NUM_CLASSES] @0x0360 += 4;

    reg {
        desc = "RX buffer cells held by class c";
        field {
            sw = r;
            hw = w;
            desc = "Cells";
        } CELLS[15:0];
    } RX_QCELLS[NUM_CLASSES] @0x0380 += 4;

    // ================= MAC merge, ethtool mm names =================
    reg {
        vg_section = "MAC merge, ethtool mm names";
        desc = "MAC merge control (ethtool mm)";
        field {
            desc = "pmac-enabled: the preemptable MAC receives";
        } PMAC_EN[0:0] = 0;
        field {
            desc = "tx-enabled: preemption allowed on transmit";
        } TX_EN[1:1] = 0;
        field {
            desc = "verify-enabled: run the verify/respond handshake";
        } VERIFY_EN[2:2] = 0;
        field {
            desc = "tx-min-frag-size as addFragSize 0..3: minimum fragment (1 + n) * 64 bytes";
        } ADD_FRAG[5:4] = 0;
        field {
            desc = "Hold preemptable transmission at the next fragment boundary";
        } HOLD[8:8] = 0;
    } MM_CTRL @0x0400;

    reg {
        desc = "MAC merge verify time";
        field {
            desc = "verify-time in ms (1..128)";
        } TIME[15:0] = 10;
    } MM_VERIFY_TIME @0x0404;

    reg {
        desc = "MAC merge status";
        field {
            sw = r;
            hw = w;
            desc = "verify-status of the merge unit";
        } VERIFY_STATUS[2:0];
        field {
            sw = r;
            hw = w;
            desc = "Preemption active on transmit";
        } TX_ACTIVE[4:4];
    } MM_STATUS @0x0408;


    reg {
        desc = "Core cycles per millisecond, the time base of the verify timer";
        field {
            hw = w;
            desc = "Cycles. While OVR = 0 the MAC merge uses the value of RATE_CTRL.RATE (390625 at 25G, 156250 at 10G) and the field reads it; a value written is kept and used once OVR = 1";
        } CYCLES[19:0] = RATE_25G ? 390625 : 156250;
        field {
            desc = "1: the MAC merge uses CYCLES as written; 0: the value of RATE_CTRL.RATE";
        } OVR[31:31] = 0;
    } MM_MS_CYCLES @0x0424;

    reg {
        desc = "holdAdvance (IEEE 802.1Q frame preemption parameters): the merge's worst-case
                time from a hold request to the end of preemptable transmission, at the
                current rate and addFragSize";
        field {
            sw = r;
            hw = w;
            desc = "Nanoseconds";
        } NS[15:0];
    } MM_HOLD_ADVANCE @0x0428;

    reg {
        desc = "releaseAdvance (IEEE 802.1Q frame preemption parameters): the merge's time
                from a release request to the first preemptable octet, at the current rate";
        field {
            sw = r;
            hw = w;
            desc = "Nanoseconds";
        } NS[15:0];
    } MM_RELEASE_ADVANCE @0x042C;

    // ================= 802.1Qbv, tc-taprio names =================
    reg {
        vg_section = "802.1Qbv, tc-taprio names";
        desc = "Scheduled traffic control";
        field {
            desc = "Gate control enabled (GateEnabled); 0 stops the schedule, all gates open";
        } ENABLE[0:0] = 0;
        field {
            desc = "The gate control list window reads the operational list (else admin)";
        } OPER_VIEW[1:1] = 0;
        field {
            hw = w;
            desc = "Line rate 25G (else 10G), for the guard band and the shaper steps. While LINE_25G_OVR = 0 the selector uses RATE_CTRL.RATE and the field reads it; a value written is kept and used once LINE_25G_OVR = 1";
        } LINE_25G[2:2] = RATE_25G;
        field {
            desc = "1: the selector uses LINE_25G as written; 0: RATE_CTRL.RATE";
        } LINE_25G_OVR[3:3] = 0;
    } TAS_CTRL @0x0500;

    reg {
        desc = "Admin base-time, nanoseconds";
        field {
            desc = "Nanoseconds 0..999999999";
        } NS[29:0] = 0;
    } TAS_BASE_NS @0x0504;

    reg {
        desc = "Admin base-time, seconds [31:0]";
        field {
            desc = "Seconds [31:0]";
        } SEC[31:0] = 0;
    } TAS_BASE_SEC_LO @0x0508;

    reg {
        desc = "Admin base-time, seconds [47:32]";
        field {
            desc = "Seconds [47:32]";
        } SEC[15:0] = 0;
    } TAS_BASE_SEC_HI @0x050C;

    reg {
        desc = "Admin cycle-time, ns (1..999999999; 0 makes CONFIG_CHANGE an error)";
        field {
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } TAS_CYCLE_TIME @0x0510;

    reg {
        desc = "Admin cycle-time-extension, ns";
        field {
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } TAS_CYCLE_EXT @0x0514;

    reg {
        desc = "Admin gate list length (0 is taken as 1; above GCL_DEPTH as GCL_DEPTH)";
        field {
            desc = "Entries";
        } LEN[8:0] = 0;
    } TAS_LIST_LEN @0x0518;

    reg {
        desc = "Scheduled traffic status";
        field {
            sw = r;
            hw = w;
            desc = "ConfigPending: a new configuration waits for its change time";
        } CONFIG_PENDING[0:0] = 0;
        field {
            sw = r;
            hw = w;
            desc = "An operational schedule runs";
        } OPER_EN[1:1] = 0;
        field {
            sw = r;
            hw = w;
            desc = "Set-And-Hold-MAC in force (hold request to the MAC merge)";
        } HOLD[2:2] = 0;
        field {
            sw = r;
            hw = w;
            desc = "Operational gate states, bit c for class c (1 open); every gate open while no schedule runs";
        } GATES[15:8] = (1 << NUM_CLASSES) - 1;
        field {
            sw = r;
            hw = w;
            desc = "Operational list length";
        } OPER_LEN[24:16] = 0;
    } TAS_STATUS @0x051C;

    reg {
        desc = "Scheduled traffic commands";
        field {
            sw = w;
            desc = "ConfigChange: copy the admin values and list to a pending configuration";
        } CONFIG_CHANGE[0:0] = 0;
    } TAS_CMD @0x0520;

    reg {
        desc = "ConfigChangeTime of the pending or last configuration, nanoseconds";
        field {
            sw = r;
            hw = w;
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } TAS_CHANGE_NS @0x0524;

    reg {
        desc = "ConfigChangeTime, seconds [31:0]";
        field {
            sw = r;
            hw = w;
            desc = "Seconds [31:0]";
        } SEC[31:0] = 0;
    } TAS_CHANGE_SEC_LO @0x0528;

    reg {
        desc = "ConfigChangeTime, seconds [47:32]";
        field {
            sw = r;
            hw = w;
            desc = "Seconds [47:32]";
        } SEC[15:0] = 0;
    } TAS_CHANGE_SEC_HI @0x052C;

    vg_cnt_r #(.DESC("ConfigChangeError: base-time in the past while a schedule ran"))
        TAS_CHANGE_ERR @0x0530;
    vg_cnt_r #(.DESC("tx_overruns: frames on the line when their gate closed"))
        TAS_OVERRUNS @0x0534;

    // ================= 802.1Qav, tc-cbs names =================
    regfile {
        vg_section = "802.1Qav, tc-cbs names, shaper s at 0x0600 + 0x10 * s";
        reg {
            desc = "idleslope (operIdleSlope), kbit/s; while a schedule runs and the class's gate is open for part of the cycle, the shaper scales it by OperCycleTime / GateOpenTime (IEEE 802.1Q, Credit-based shaper algorithm)";
            field {
                desc = "kbit/s, at most the port rate";
            } KBPS[31:0] = 0;
        } IDLE_SLOPE @0x0;
        reg {
            desc = "sendslope, kbit/s (two's complement). Stored, not used: the standard defines sendSlope = idleSlope - portTransmitRate, and the shaper derives it so (each frame's octets charged at its dequeue while the credit grows at idleSlope)";
            field {
                desc = "kbit/s";
            } KBPS[31:0] = 0;
        } SEND_SLOPE @0x4;
        reg {
            desc = "hicredit, bytes (limited to 2^20 - 1)";
            field {
                desc = "Bytes";
            } BYTES[31:0] = 0;
        } HI_CREDIT @0x8;
        reg {
            desc = "locredit, bytes (two's complement; limited to -2^20)";
            field {
                desc = "Bytes";
            } BYTES[31:0] = 0;
        } LO_CREDIT @0xC;
    } CBS[NUM_SHAPERS] @0x0600 += 0x10;

    reg {
        desc = "Shaper enables and classes, shaper s in bits [4s+3:4s]";
        field {
            desc = "Class of shaper 0";
        } CLASS0[2:0] = 0;
        field {
            desc = "Shaper 0 enabled";
        } EN0[3:3] = 0;
        field {
            desc = "Class of shaper 1";
        } CLASS1[6:4] = 0;
        field {
            desc = "Shaper 1 enabled (NUM_SHAPERS > 1)";
        } EN1[7:7] = 0;
        field {
            desc = "Class of shaper 2";
        } CLASS2[10:8] = 0;
        field {
            desc = "Shaper 2 enabled (NUM_SHAPERS > 2)";
        } EN2[11:11] = 0;
        field {
            desc = "Class of shaper 3";
        } CLASS3[14:12] = 0;
        field {
            desc = "Shaper 3 enabled (NUM_SHAPERS > 3)";
        } EN3[15:15] = 0;
    } CBS_MAP @0x0640;

    // ================= time-stamp unit =================
    reg {
        vg_section = "Time-stamp unit";
        desc = "PTP clock control";
        field {
            desc = "Clock runs";
        } EN[0:0] = 0;
        field {
            desc = "Pulse per second on ptp_pps_o";
        } PPS_EN[2:2] = 0;
        field {
            desc = "Periodic output on ptp_pps_o instead of the PPS";
        } PER_EN[3:3] = 0;
        field {
            desc = "Time capture on ptp_capture_i";
        } CAP_EN[4:4] = 0;
        field {
            desc = "RX SFD timestamps in the host RX TUSER";
        } RX_EN[5:5] = 0;
        field {
            desc = "One-step Sync: the framer writes the egress time into originTimestamp";
        } ONESTEP_EN[6:6] = 0;
    } PTP_CTRL @0x0700;

    reg {
        desc = "Time, ns: a write stages the time to set (PTP_CMD.SET); a read returns the
                time and latches its seconds for PTP_TIME_SEC_LO and _HI";
        field {
            hw = w;
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } PTP_TIME_NS @0x0704;

    reg {
        desc = "Time, seconds [31:0]: a write stages; a read returns the seconds latched by
                the last PTP_TIME_NS read";
        field {
            hw = w;
            desc = "Seconds [31:0]";
        } SEC[31:0] = 0;
    } PTP_TIME_SEC_LO @0x0708;

    reg {
        desc = "Time, seconds [47:32]: as PTP_TIME_SEC_LO";
        field {
            hw = w;
            desc = "Seconds [47:32]";
        } SEC[15:0] = 0;
    } PTP_TIME_SEC_HI @0x070C;

    reg {
        desc = "Increment per core cycle, ns, and its override; staged until PTP_INCR_FRAC is written";
        field {
            hw = w;
            desc = "Nanoseconds. While the staged OVR = 0 it reads the nominal increment of RATE_CTRL.RATE (2 at 25G, 6 at 10G); a value written is kept";
        } NS[7:0] = RATE_25G ? 2 : 6;
        field {
            desc = "1: the clock counts with PTP_INCR_NS/FRAC as written; 0: the nominal increment of RATE_CTRL.RATE (2.56 ns at 25G, 6.4 ns at 10G). Staged with NS";
        } OVR[31:31] = 0;
    } PTP_INCR_NS @0x0710;

    reg {
        desc = "Increment per core cycle, binary fraction of a ns; a write applies both words (and the staged PTP_INCR_NS.OVR)";
        field {
            hw = w;
            desc = "Fraction. While the applied OVR = 0 it reads the nominal fraction of RATE_CTRL.RATE (0x8F5C28F6 at 25G, 0x66666666 at 10G); a value written is kept";
        } FRAC[31:0] = RATE_25G ? 0x8F5C28F6 : 0x66666666;
    } PTP_INCR_FRAC @0x0714;

    reg {
        desc = "Signed offset in ns added to the time once";
        field {
            sw = w;
            desc = "Offset, two's complement";
        } NS[31:0] = 0;
    } PTP_ADJ_NS @0x0718;

    reg {
        desc = "PTP clock commands";
        field {
            sw = w;
            desc = "Load the staged time";
        } SET[0:0] = 0;
    } PTP_CMD @0x071C;

    reg {
        desc = "Width of the pulse per second in core cycles";
        field {
            desc = "Cycles";
        } CYCLES[23:0] = 0x1000;
    } PTP_PPS_WIDTH @0x0720;

    reg {
        desc = "Start of the periodic output, ns";
        field {
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } PTP_PER_START_NS @0x0724;

    reg {
        desc = "Start of the periodic output, seconds [31:0] (seconds [47:32] are 0)";
        field {
            desc = "Seconds [31:0]";
        } SEC[31:0] = 0;
    } PTP_PER_START_SEC @0x0728;

    reg {
        desc = "Period of the periodic output, ns";
        field {
            desc = "Nanoseconds";
        } NS[29:0] = 0;
    } PTP_PER_PERIOD_NS @0x072C;

    reg {
        desc = "Captured time of the capture FIFO head, ns; a read pops the head after
                returning it";
        field {
            sw = r;
            hw = w;
            desc = "Nanoseconds";
        } NS[29:0];
    } PTP_CAP_NS @0x0730;

    reg {
        desc = "Captured time of the capture FIFO head, seconds [31:0] (read it before
                PTP_CAP_NS)";
        field {
            sw = r;
            hw = w;
            desc = "Seconds [31:0]";
        } SEC[31:0];
    } PTP_CAP_SEC_LO @0x0734;

    reg {
        desc = "Capture FIFO status";
        field {
            sw = r;
            hw = w;
            desc = "The FIFO holds a capture";
        } VALID[0:0];
        field {
            sw = r;
            hw = w;
            desc = "A capture was lost since the FIFO was last emptied";
        } OVERFLOW[1:1];
    } PTP_CAP_STATUS @0x0738;

    reg {
        desc = "Egress latency added to TX timestamps, ns";
        field {
            desc = "Nanoseconds";
        } NS[15:0] = 0;
    } PTP_EGRESS_LAT @0x073C;

    reg {
        desc = "Ingress latency taken off RX timestamps (MDI to the PMA interface), ns";
        field {
            desc = "Nanoseconds";
        } NS[15:0] = 0;
    } PTP_INGRESS_LAT @0x0740;

    reg {
        desc = "Offset of the pulse per second: the pulse rises at each second plus this
                signed offset (a negative value compensates the delay from ptp_pps_o to
                the connector)";
        field {
            desc = "Nanoseconds, two's complement, -999999999 .. 999999999";
        } NS[31:0] = 0;
    } PTP_PPS_OFFSET @0x0744;

    // ================= flow control =================
    reg {
        vg_section = "Flow control, ethtool pause and dcb pfc names";
        desc = "Flow control: 802.3x PAUSE and 802.1Qbb PFC (ethtool -A, dcb pfc)";
        field {
            desc = "rx: act on received PAUSE frames";
        } RX_PAUSE_EN[0:0] = 0;
        field {
            desc = "tx: send PAUSE/PFC frames on the RX queue thresholds";
        } TX_EN[1:1] = 0;
        field {
            desc = "0 PAUSE, 1 PFC frames on transmit";
        } TX_MODE[2:2] = 0;
        field {
            desc = "Deliver MAC control frames to the host (else consumed)";
        } CTRL_DELIVER[3:3] = 0;
        field {
            desc = "pfc-enable: act on received PFC for priority p (bit 8 + p)";
        } RX_PFC_EN[15:8] = 0;
    } FC_CTRL @0x0800;

    reg {
        desc = "Flow control commands";
        field {
            sw = w;
            desc = "Send one PAUSE/PFC frame now";
        } SEND[0:0] = 0;
        field {
            sw = w;
            desc = "PFC priorities the frame names, with their FC_QUANTA";
        } VECTOR[15:8] = 0;
    } FC_CMD @0x0804;

    reg {
        desc = "Flow control status";
        field {
            sw = r;
            hw = w;
            desc = "Priority p paused by the far end";
        } RX_PAUSED[7:0] = 0;
        field {
            sw = r;
            hw = w;
            desc = "RX class c in XOFF (bit 8 + c)";
        } TX_XOFF[15:8] = 0;
    } FC_STATUS @0x0808;

    reg {
        desc = "TX class paused by received PFC priority p";
        field {
            desc = "Class of priority 0";
        } P0[2:0] = 0;
        field {
            desc = "Class of priority 1";
        } P1[5:3] = 1 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 2";
        } P2[8:6] = 2 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 3";
        } P3[11:9] = 3 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 4";
        } P4[14:12] = 4 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 5";
        } P5[17:15] = 5 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 6";
        } P6[20:18] = 6 * NUM_CLASSES / 8;
        field {
            desc = "Class of priority 7";
        } P7[23:21] = 7 * NUM_CLASSES / 8;
    } FC_PRIO_CLASS @0x080C;

    reg {
        desc = "Refresh of a PAUSE/PFC frame while a class stays in XOFF";
        field {
            desc = "Quanta between frames; 0: no refresh";
        } QUANTA[15:0] = 0x7FFF;
    } FC_REFRESH @0x0810;

    reg {
        desc = "pause_time sent for priority p (PAUSE: entry 0), in quanta of 512 bit times";
        field {
            desc = "Quanta";
        } QUANTA[15:0] = 0xFFFF;
    } FC_QUANTA[8] @0x0820 += 4;

    reg {
        desc = "XOFF threshold of RX class c in cells";
        field {
            desc = "Cells; 0: the class never sends XOFF";
        } CELLS[15:0] = 0;
    } FC_XOFF[NUM_CLASSES] @0x0840 += 4;

    reg {
        desc = "XON threshold of RX class c in cells (below FC_XOFF)";
        field {
            desc = "Cells";
        } CELLS[15:0] = 0;
    } FC_XON[NUM_CLASSES] @0x0860 += 4;

    // ================= power and control =================
    // Unit index k of GATED, UNITS: 0 TX queue manager, 1 selector, 2 MAC merge, 3 framer,
    // 4 RX MAC, 5 RX classifier and buffer, 6 statistics.
    reg {
        vg_section = "Power and control";
        desc = "Clock gating and quiesce control";
        field {
            desc = "1: a unit's clock gate closes after PWR_IDLE_CYCLES idle cycles";
        } GATE_EN[0:0] = 0;
        field {
            desc = "1: a quiesce request is served; 0: it is denied (reason 1)";
        } QUIESCE_EN[1:1] = 0;
        field {
            desc = "1: queued TX frames are sent before the accept; 0: they stay in the buffer";
        } QSC_DRAIN[2:2] = 0;
    } PWR_CTRL @0x0900;

    reg {
        desc = "Idle cycles before a unit's clock gate closes";
        field {
            desc = "Cycles 1..56 (0 acts as 1, above 56 as 56)";
        } CYCLES[5:0] = 16;
    } PWR_IDLE_CYCLES @0x0904;

    reg {
        desc = "Power status";
        field {
            sw = r;
            hw = w;
            desc = "Clock gate of unit k closed";
        } GATED[6:0];
        field {
            sw = r;
            hw = w;
            desc = "Quiesce accepted (pwr_quiesce_accept_o in the core domain)";
        } QUIESCED[16:16];
        field {
            sw = r;
            hw = w;
            desc = "A quiesce sequence runs: stopping, draining or gating";
        } QSC_BUSY[17:17];
        field {
            sw = r;
            hw = w;
            desc = "Reason of the last deny: 0 none, 1 disabled, 2 paused, 3 time limit";
        } DENY_REASON[21:20];
    } PWR_STATUS @0x0908;

    reg {
        desc = "Units whose clock gate never closes while PWR_CTRL.GATE_EN is set";
        field {
            desc = "Bit k for unit k";
        } UNITS[6:0] = 0;
    } PWR_FORCE_ON @0x090C;

    reg {
        desc = "Quiesce time limit: a sequence not accepted after this many core cycles is denied";
        field {
            desc = "Core cycles";
        } CYCLES[23:0] = 4096;
    } PWR_QSC_LIMIT @0x0910;

    reg {
        desc = "APB time-out, host domain: an access not answered by the core domain after this many host cycles ends with PSLVERR";
        field {
            desc = "Host cycles (below 64 acts as 64)";
        } CYCLES[15:0] = 1024;
    } PWR_APB_TIMEOUT @0x0914;
    // ================= statistics =================
    reg {
        vg_section = "Statistics";
        desc = "Statistics window control";
        field {
            desc = "A STAT_DATA_LO read advances STAT_INDEX by one";
        } AUTO_INC[0:0] = 1;
        field {
            desc = "STAT_DATA_LO reads the snapshot instead of the live counter";
        } FROM_SNAP[1:1] = 0;
        field {
            desc = "Clear-on-read per bank (0 eMAC, 1 pMAC, 2 class, 3 port)";
        } COR[11:8] = 0;
    } STAT_CTRL @0x0A00;

    reg {
        desc = "Statistics commands";
        field {
            sw = w;
            desc = "Copy every counter to the snapshot at once (ignored while SNAP_BUSY)";
        } SNAPSHOT[0:0] = 0;
        field {
            sw = w;
            desc = "Clear every live counter";
        } CLEAR[1:1] = 0;
    } STAT_CMD @0x0A04;

    reg {
        desc = "Statistics status";
        field {
            sw = r;
            hw = w;
            desc = "The snapshot copy is running";
        } SNAP_BUSY[0:0] = 0;
        field {
            sw = r;
            hw = w;
            desc = "A clear is waiting for the update pipelines to empty";
        } CLEAR_BUSY[1:1] = 0;
    } STAT_STATUS @0x0A08;

    reg {
        desc = "Counter index of the window: 64 x bank + n";
        field {
            desc = "Index";
        } INDEX[7:0] = 0;
    } STAT_INDEX @0x0A0C;

    reg {
        desc = "Counter STAT_INDEX, bits 31:0 (the read reads it, latches 63:32)";
        field {
            sw = r;
            hw = w;
            desc = "Counter bits 31:0";
        } VALUE[31:0] = 0;
    } STAT_DATA_LO @0x0A10;

    reg {
        desc = "Bits 63:32 of the counter that the last STAT_DATA_LO read returned";
        field {
            sw = r;
            hw = w;
            desc = "Counter bits 63:32";
        } VALUE[31:0] = 0;
    } STAT_DATA_HI @0x0A14;

    // ================= gate control list window =================
    regfile {
        vg_section = "Gate control list window, entry e at 0x2000 + 8 * e";
        reg {
            desc = "entry e gate states and operation";
            field {
                desc = "Gate open, one bit per class";
            } GATES[7:0] = 0;
            field {
                desc = "0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC";
            } OP[9:8] = 0;
        } GATES @0x0;
        reg {
            desc = "entry e time interval";
            field {
                desc = "Nanoseconds (1..999999999)";
            } NS[29:0] = 0;
        } TIME @0x4;
    } TAS_GCL[GCL_DEPTH] @0x2000 += 8;
};
