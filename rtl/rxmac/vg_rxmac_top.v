`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_rxmac_top: RX MAC and MAC merge receive. Turns the adapted XGMII words into the
// internal frame stream with two frame contexts (0 express, 1 preemptable).
// Function: finds /S/ on lane 0 or 4 with the preamble and SFD or SMD (vg_rxmac_align),
// follows each mPacket to /T/ (vg_rxmac_track: PHY error, cut at cfg_max_frame_len_i plus
// 4 for an 802.1Q tag), checks its FCS or mCRC and removes the CRC octets
// (vg_rxmac_emit), reassembles preemptable frames, checks frame and fragment counts and
// takes verify/respond mPackets (vg_rxmac_merge, IEEE 802.3 Clause 99; an open reassembly
// also ends on cfg_reasm_tmo_i x 1024 cycles without a fragment or qsc_reasm_close_i) and
// counts frames (vg_rxmac_cnt), decodes MAC control frames on both contexts, runs the pause
// timers and checks the Length/Type field (vg_rxmac_fc). The stream starts with the
// destination address; rx_len_o and rx_stat_o (VG_RX_STAT_*) are valid on the eof beat.
// cfg_rx_en_i, cfg_max_frame_len_i (FCS included, 64 or more) and cfg_fcs_strip_i are
// sampled at each frame start.
// Latency: 6 cycles from the XGMII word holding a beat's last octet to rx_data_o; beats of
// an express frame leave on consecutive cycles; a preemptable frame's beats pause between
// its fragments, where express beats may pass.
// RX timestamps (vg_rxmac_ts): start events to the time-stamp unit, times on eof.
// Handshake: none; rx_valid_o marks beats, no back-pressure.
// Clock domain: clk_core_i. Reset: asynchronous, active low; no frame in progress.
module vg_rxmac_top (
    // clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // XGMII from the rate adapter, one word every cycle
    input  wire [63:0] xgmii_rxd_i,
    input  wire [ 7:0] xgmii_rxc_i,
    // configuration
    input  wire        cfg_rx_en_i,
    input  wire [13:0] cfg_max_frame_len_i,
    input  wire        cfg_fcs_strip_i,
    input  wire        cfg_pmac_en_i,          // SMD-S and SMD-C are accepted
    // link fault from the rate adapter (sts_link_fault_o != none), level
    input  wire        rs_fault_i,
    // reassembly close: time-out in units of 1024 cycles (0 = off), quiesce accept (pulse)
    input  wire [15:0] cfg_reasm_tmo_i,
    input  wire        qsc_reasm_close_i,
    // time stamping: the rate adapter's tag of the last /S/, events to the time-stamp unit
    input  wire [12:0] xgmii_rx_tag_i,
    output wire        evt_rx_sfd_o,
    output wire        rx_sfd_ctx_o,
    output wire [12:0] rx_sfd_tag_o,
    input  wire        rx_ts_valid_i,
    input  wire        rx_ts_ctx_i,
    input  wire [31:0] rx_ts_sec_i,
    input  wire [29:0] rx_ts_ns_i,
    // frame stream to the RX classifier, no back-pressure
    output wire        rx_valid_o,
    output wire        rx_ctx_o,               // 0 express frame, 1 preemptable frame
    output wire [63:0] rx_data_o,
    output wire [ 3:0] rx_bytes_o,
    output wire        rx_sof_o,
    output wire        rx_eof_o,
    output wire [13:0] rx_len_o,
    output wire [ 8:0] rx_stat_o,
    output wire        rx_drop_o,              // eof: the classifier drops the frame
    output wire [31:0] rx_ts_sec_o,            // on eof with VG_RX_STAT_TS_VALID: SFD time
    output wire [29:0] rx_ts_ns_o,
    // counters
    output wire [31:0] cnt_rx_ok_o,
    output wire [31:0] cnt_rx_fcs_err_o,
    output wire [31:0] cnt_rx_runt_o,
    output wire [31:0] cnt_rx_oversize_o,
    output wire [31:0] cnt_rx_phy_err_o,
    // to the transmit merge: a good SMD-V or SMD-R mPacket was received
    output wire        evt_rx_verify_o,
    output wire        evt_rx_respond_o,
    // statistics: RX frame record and the MAC merge events (the Linux MAC merge set)
    output wire        stat_rx_valid_o,
    output wire [13:0] stat_rx_len_o,
    output wire [14:0] stat_rx_flags_o,
    output wire [ 1:0] evt_mm_assy_err_o,
    output wire [ 1:0] evt_mm_smd_err_o,
    output wire        evt_mm_assy_ok_o,
    output wire        evt_mm_frag_rx_o,
    output wire        evt_reasm_tmo_o,        // a reassembly closed by time-out or quiesce
    // idle: the input has carried no frame octet for the pipeline's depth, no pause quanta
    // timer runs and no reassembly time-out runs (power control)
    output wire        sts_idle_o,
    // flow control: MAC control decode configuration
    input  wire        cfg_fc_rx_pause_en_i,
    input  wire [ 7:0] cfg_fc_rx_pfc_en_i,
    input  wire [23:0] cfg_fc_prio_class_i,
    input  wire        cfg_fc_ctrl_deliver_i,
    input  wire [47:0] cfg_mac_addr_i,
    // pause: class c paused (eight classes), priority paused, a frame acted on
    output wire [ 7:0] fc_pause_o,
    output wire [ 7:0] sts_fc_paused_o,
    output wire        evt_fc_pause_o,
    // statistics flags of the frame, valid with the eof beat
    output wire        stat_rx_ctrl_o,
    output wire        stat_rx_pause_o,
    output wire        stat_rx_unsup_o
);

  `include "vg_mac.vh"

  // ---- s2: aligned words ----
  wire [63:0] aw;
  wire [ 3:0] ctl_pos;
  wire        ctl_term;
  wire        start;
  wire [ 2:0] start_kind;
  wire [ 1:0] start_fnum;
  wire [ 1:0] start_frag;
  wire [ 1:0] bad_start;
  wire [ 1:0] bad_smd;
  // ---- s3: frame words ----
  wire        w_vld;
  wire [63:0] w_data;
  wire [ 3:0] w_bytes;
  wire        w_sof;
  wire        w_done;
  wire [13:0] w_len;
  wire        w_strip;
  wire        w_phy;
  wire        w_ovs;
  wire        w_crc_vld;
  wire [ 3:0] w_crc_bytes;
  wire        w_end;
  wire [13:0] w_ext_len;
  wire        w_vlan;
  wire [ 2:0] w_kind;
  wire [ 1:0] w_fnum;
  wire [ 1:0] w_frag;
  // ---- s6: mPacket beats ----
  wire        m_valid;
  wire [63:0] m_data;
  wire [ 3:0] m_bytes;
  wire        m_sof;
  wire        m_eof;
  wire [13:0] m_len;
  wire [ 7:0] m_stat;
  wire [ 7:0] m_mp;
  wire        m_mcrc_ok;
  wire [31:0] m_tail;
  wire        m_nxt_start;
  // ---- frame ends for the counters ----
  wire        zero;
  wire [ 7:0] zero_stat;
  wire [ 7:0] zero_mp;
  wire [13:0] zero_len;
  wire        zero_fcs_ok;
  wire [13:0] ovs_ext;
  wire [ 3:0] rx_undel;
  wire        zero_exp;  // an express frame ended without an octet
  wire        rx_valid;
  wire        rx_eof;
  wire [ 7:0] rx_stat;
  reg  [ 1:0] bad_start_q;  // bad starts counted as PHY errors while the receiver is enabled
  reg  [ 1:0] bad_smd_q;  // unknown SMDs counted as SMD errors while the pMAC is enabled
  wire        merge_idle;

  vg_rxmac_align u_align (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .xgmii_rxd_i (xgmii_rxd_i),
      .xgmii_rxc_i (xgmii_rxc_i),
      .aw_o        (aw),
      .ctl_pos_o   (ctl_pos),
      .ctl_term_o  (ctl_term),
      .start_o     (start),
      .start_kind_o(start_kind),
      .start_fnum_o(start_fnum),
      .start_frag_o(start_frag),
      .bad_start_o (bad_start),
      .bad_smd_o   (bad_smd)
  );

  vg_rxmac_track u_track (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .cfg_rx_en_i        (cfg_rx_en_i),
      .cfg_max_frame_len_i(cfg_max_frame_len_i),
      .cfg_fcs_strip_i    (cfg_fcs_strip_i),
      .aw_i               (aw),
      .ctl_pos_i          (ctl_pos),
      .ctl_term_i         (ctl_term),
      .start_i            (start),
      .start_kind_i       (start_kind),
      .start_fnum_i       (start_fnum),
      .start_frag_i       (start_frag),
      .w_vld_o            (w_vld),
      .w_data_o           (w_data),
      .w_bytes_o          (w_bytes),
      .w_sof_o            (w_sof),
      .w_done_o           (w_done),
      .w_len_o            (w_len),
      .w_strip_o          (w_strip),
      .w_phy_o            (w_phy),
      .w_ovs_o            (w_ovs),
      .w_crc_vld_o        (w_crc_vld),
      .w_crc_bytes_o      (w_crc_bytes),
      .w_end_o            (w_end),
      .w_ext_len_o        (w_ext_len),
      .w_vlan_o           (w_vlan),
      .w_kind_o           (w_kind),
      .w_fnum_o           (w_fnum),
      .w_frag_o           (w_frag)
  );

  vg_rxmac_emit u_emit (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_ni),
      .w_vld_i      (w_vld),
      .w_data_i     (w_data),
      .w_bytes_i    (w_bytes),
      .w_sof_i      (w_sof),
      .w_done_i     (w_done),
      .w_len_i      (w_len),
      .w_strip_i    (w_strip),
      .w_phy_i      (w_phy),
      .w_ovs_i      (w_ovs),
      .w_crc_vld_i  (w_crc_vld),
      .w_crc_bytes_i(w_crc_bytes),
      .w_end_i      (w_end),
      .w_ext_len_i  (w_ext_len),
      .w_vlan_i     (w_vlan),
      .w_kind_i     (w_kind),
      .w_fnum_i     (w_fnum),
      .w_frag_i     (w_frag),
      .rx_valid_o   (m_valid),
      .rx_data_o    (m_data),
      .rx_bytes_o   (m_bytes),
      .rx_sof_o     (m_sof),
      .rx_eof_o     (m_eof),
      .rx_len_o     (m_len),
      .rx_stat_o    (m_stat),
      .rx_mp_o      (m_mp),
      .rx_mcrc_ok_o (m_mcrc_ok),
      .rx_tail_o    (m_tail),
      .nxt_start_o  (m_nxt_start),
      .zero_o       (zero),
      .zero_stat_o  (zero_stat),
      .zero_mp_o    (zero_mp),
      .zero_len_o   (zero_len),
      .zero_fcs_ok_o(zero_fcs_ok),
      .ovs_ext_o    (ovs_ext)
  );

  vg_rxmac_merge u_merge (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .cfg_pmac_en_i    (cfg_pmac_en_i),
      .cfg_fcs_strip_i  (cfg_fcs_strip_i),
      .rs_fault_i       (rs_fault_i),
      .cfg_reasm_tmo_i  (cfg_reasm_tmo_i),
      .qsc_reasm_close_i(qsc_reasm_close_i),
      .i_vld_i          (m_valid),
      .i_data_i         (m_data),
      .i_bytes_i        (m_bytes),
      .i_sof_i          (m_sof),
      .i_eof_i          (m_eof),
      .i_len_i          (m_len),
      .i_stat_i         (m_stat),
      .i_mp_i           (m_mp),
      .i_mcrc_ok_i      (m_mcrc_ok),
      .i_tail_i         (m_tail),
      .i_nxt_start_i    (m_nxt_start),
      .zero_i           (zero_exp),
      .zero_kind_i      (zero_mp[2:0]),
      .bad_smd_i        (bad_smd_q),
      .rx_valid_o       (rx_valid),
      .rx_ctx_o         (rx_ctx_o),
      .rx_data_o        (rx_data_o),
      .rx_bytes_o       (rx_bytes_o),
      .rx_sof_o         (rx_sof_o),
      .rx_eof_o         (rx_eof),
      .rx_len_o         (rx_len_o),
      .rx_stat_o        (rx_stat),
      .rx_undelivered_o (rx_undel),
      .evt_rx_verify_o  (evt_rx_verify_o),
      .evt_rx_respond_o (evt_rx_respond_o),
      .evt_mm_assy_err_o(evt_mm_assy_err_o),
      .evt_mm_smd_err_o (evt_mm_smd_err_o),
      .evt_mm_assy_ok_o (evt_mm_assy_ok_o),
      .evt_mm_frag_rx_o (evt_mm_frag_rx_o),
      .evt_reasm_tmo_o  (evt_reasm_tmo_o),
      .sts_idle_o       (merge_idle)
  );

  // ---- statistics: one record per frame of the output stream ----
  vg_rxmac_stat u_stat (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_ni),
      .cfg_fcs_strip_i(cfg_fcs_strip_i),
      .rx_valid_i     (rx_valid),
      .rx_ctx_i       (rx_ctx_o),
      .rx_da_i        (rx_data_o[47:0]),
      .rx_bytes_i     (rx_bytes_o),
      .rx_sof_i       (rx_sof_o),
      .rx_eof_i       (rx_eof),
      .rx_len_i       (rx_len_o),
      .rx_stat_i      (rx_stat_o),
      .rx_pause_i     (stat_rx_pause_o),
      .rx_unsup_i     (stat_rx_unsup_o),
      .ovs_ext_i      (ovs_ext),
      .rx_undel_i     (rx_undel),
      .zero_i         (zero_exp),
      .zero_len_i     (zero_len),
      .zero_stat_i    (zero_stat),
      .zero_fcs_ok_i  (zero_fcs_ok),
      .stat_rx_valid_o(stat_rx_valid_o),
      .stat_rx_len_o  (stat_rx_len_o),
      .stat_rx_flags_o(stat_rx_flags_o)
  );

  // Express frames that end without an octet are counted here; the others (preemptable,
  // verify, respond) go to the merge. The zero event is one cycle after the end word
  // in s3, ahead of the s7 beats, which only reorders counter updates by a few cycles.
  assign zero_exp = zero && (zero_mp[2:0] == VG_MM_KIND_EXPRESS);

  // Counts and the verify shape of a zero-octet mPacket carry no information.
  wire unused_zero_mp = &{1'b0, zero_mp[7:3]};

  always @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      bad_start_q <= 2'b00;
      bad_smd_q   <= 2'b00;
    end else begin
      bad_start_q <= bad_start & {2{cfg_rx_en_i}} & ~(bad_smd &{2{cfg_pmac_en_i}});
      bad_smd_q   <= bad_smd & {2{cfg_rx_en_i & cfg_pmac_en_i}};
    end
  end

  vg_rxmac_cnt u_cnt (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .frame_i          (rx_valid & rx_eof),
      .frame_stat_i     (rx_stat),
      .zero_i           (zero_exp),
      .zero_stat_i      (zero_stat),
      .bad_start_i      (bad_start_q),
      .cnt_rx_ok_o      (cnt_rx_ok_o),
      .cnt_rx_fcs_err_o (cnt_rx_fcs_err_o),
      .cnt_rx_runt_o    (cnt_rx_runt_o),
      .cnt_rx_oversize_o(cnt_rx_oversize_o),
      .cnt_rx_phy_err_o (cnt_rx_phy_err_o)
  );

  // ---- power control: idle once QUIET_CYC words without a frame octet have passed (the
  // pipeline from the input to rx_data_o is 7 stages) and the merge is at rest (an open
  // reassembly keeps its state while gated; with its time-out on the merge stays busy) ----
  `include "vg_xgmii.vh"

  localparam [3:0] QUIET_CYC = 4'd10;

  // a column without frame content: four idle lanes, or an ordered set (/O/ and 3 data)
  function automatic no_frame_col;
    input [31:0] d;
    input [3:0] c;
    begin
      no_frame_col = ((c == 4'hF) && (d == {4{VG_XGMII_IDLE}})) ||
          ((c == 4'h1) && (d[7:0] == VG_XGMII_SEQ || d[7:0] == VG_XGMII_SIG));
    end
  endfunction

  reg [3:0] quiet_q;
  reg idle_q;
  wire quiet_in = no_frame_col(
      xgmii_rxd_i[31:0], xgmii_rxc_i[3:0]
  ) & no_frame_col(
      xgmii_rxd_i[63:32], xgmii_rxc_i[7:4]
  );

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_idle_q
    if (!rst_core_ni) begin
      quiet_q <= 4'd0;
      idle_q  <= 1'b0;
    end else begin
      quiet_q <= !quiet_in ? 4'd0 : (quiet_q == QUIET_CYC) ? quiet_q : quiet_q + 4'd1;
      idle_q  <= quiet_in & (quiet_q == QUIET_CYC) & merge_idle & ~rx_valid &
          ~evt_rx_verify_o & ~evt_rx_respond_o & ~|bad_start_q & ~|bad_smd_q &
          ~|sts_fc_paused_o;
    end
  end

  assign sts_idle_o = idle_q;

  // status of the frame with the timestamp bit, into the MAC control decode (which adds
  // its own bits and drives rx_stat_o)
  wire       ts_valid;
  wire [7:0] rx_stat_ts = rx_stat | ({7'd0, ts_valid} << VG_RX_STAT_TS_VALID);

  vg_rxmac_fc #(
      .NUM_CLASSES(VG_MAX_CLASSES)
  ) u_fc (
      .clk_core_i           (clk_core_i),
      .rst_core_ni          (rst_core_ni),
      .rx_valid_i           (rx_valid),
      .rx_ctx_i             (rx_ctx_o),
      .rx_data_i            (rx_data_o),
      .rx_bytes_i           (rx_bytes_o),
      .rx_sof_i             (rx_sof_o),
      .rx_eof_i             (rx_eof),
      .rx_len_i             (rx_len_o),
      .rx_stat_i            (rx_stat_ts),
      .stat_o               (rx_stat_o),
      .rx_drop_o            (rx_drop_o),
      .cfg_fcs_strip_i      (cfg_fcs_strip_i),
      .cfg_fc_rx_pause_en_i (cfg_fc_rx_pause_en_i),
      .cfg_fc_rx_pfc_en_i   (cfg_fc_rx_pfc_en_i),
      .cfg_fc_prio_class_i  (cfg_fc_prio_class_i),
      .cfg_fc_ctrl_deliver_i(cfg_fc_ctrl_deliver_i),
      .cfg_mac_addr_i       (cfg_mac_addr_i),
      .fc_pause_o           (fc_pause_o),
      .sts_fc_paused_o      (sts_fc_paused_o),
      .evt_fc_pause_o       (evt_fc_pause_o),
      .stat_ctrl_o          (stat_rx_ctrl_o),
      .stat_pause_o         (stat_rx_pause_o),
      .stat_unsup_o         (stat_rx_unsup_o)
  );

  // ---- RX timestamps: start events out, the time of each frame on its eof beat ----

  vg_rxmac_ts u_ts (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_ni),
      .start_i      (start),
      .start_kind_i (start_kind),
      .rx_tag_i     (xgmii_rx_tag_i),
      .evt_rx_sfd_o (evt_rx_sfd_o),
      .rx_sfd_ctx_o (rx_sfd_ctx_o),
      .rx_sfd_tag_o (rx_sfd_tag_o),
      .rx_ts_valid_i(rx_ts_valid_i),
      .rx_ts_ctx_i  (rx_ts_ctx_i),
      .rx_ts_sec_i  (rx_ts_sec_i),
      .rx_ts_ns_i   (rx_ts_ns_i),
      .eof_i        (rx_valid & rx_eof),
      .eof_ctx_i    (rx_ctx_o),
      .ts_valid_o   (ts_valid),
      .ts_sec_o     (rx_ts_sec_o),
      .ts_ns_o      (rx_ts_ns_o)
  );

  assign rx_valid_o = rx_valid;
  assign rx_eof_o   = rx_eof;

endmodule
`resetall
