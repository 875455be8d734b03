// Time-stamp unit constants: widths of the PTP time fields (IEEE 1588 Timestamp: 48-bit
// seconds, nanoseconds below 10^9), the nanosecond rollover and its multiples, and the
// fixed delays that the unit compensates. Included inside a module body; no include guard.
localparam integer TSU_SEC_W = 48;  // seconds
localparam integer TSU_NS_W = 30;  // nanoseconds, 0 .. 999,999,999
localparam integer TSU_FRAC_W = 32;  // binary fraction of a nanosecond
localparam integer TSU_INCR_NS_W = 8;  // nanoseconds of the increment per core cycle
localparam integer TSU_ADD_W = 32;  // signed nanosecond arithmetic (+-2.1 s)
localparam integer TSU_DSEC_W = 4;  // signed whole-second carry of an offset, -3..+3
localparam integer TSU_LAT_W = 16;  // egress latency in nanoseconds
localparam integer TSU_WIDTH_W = 24;  // pulse width in core cycles
// One second in nanoseconds and its multiples, as signed 32-bit constants.
localparam [TSU_ADD_W-1:0] TSU_NS_1S = 32'd1_000_000_000;
localparam [TSU_ADD_W-1:0] TSU_NS_2S = 32'd2_000_000_000;
localparam [TSU_ADD_W-1:0] TSU_NS_M1S = 32'hC465_3600;  // -1,000,000,000
localparam [TSU_ADD_W-1:0] TSU_NS_M2S = 32'h88CA_6C00;  // -2,000,000,000
// Capture: core cycles from the cycle in which ptp_capture_i rises to the cycle whose time
// is sampled (two synchronizer stages); the sample is moved back by this many increments.
localparam integer TSU_CAP_SYNC_CYC = 2;
// TX: core cycles from the framer's XGMII output to the PCS transmitter's scrambled block
// (encoder and scrambler), the fixed part of the egress pipeline in the core domain.
localparam integer TSU_PCS_LAT_CYC = 3;
// TX: 1/64 core cycles from the start of the SFD word's block to the message timestamp
// point: lane 0, 68 UI (the next block's first payload bit); lane 4, 34 UI (octet 4).
localparam integer TSU_TX_LANE0_64 = 66;  // round(68 * 64 / 66)
localparam integer TSU_TX_LANE4_64 = 33;  // round(34 * 64 / 66)
// RX: 1/64 core cycles from the start of the cycle of a block tag's count back from the
// message timestamp point, for /S/ position 0: 92 UI (3 PMA words from the block's first
// bit to the sync sample, 64 UI of pointer base, less 68 UI to the first octet after the
// SFD, less half a core cycle for the synchronizer phase), round(92 * 64 / 66).
localparam integer TSU_RX_BASE_64 = 89;
// Cycles of vg_tsu_tadd from an event to its time; events that must keep their order with
// the adder's (the TX end events) are delayed as much.
localparam integer TSU_TADD_LAT = 3;
