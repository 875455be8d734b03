`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_txfr_top: TX framer. Turns the MAC merge stream (mac_*) into one 64-bit XGMII word per
// core cycle: /S/ and preamble with the SFD (or SMD and fragment count), the frame octets
// padded with zeros to 60 when cfg_pad_en_i, the FCS (or mCRC) from vg_crc32_d64, /T/,
// then the inter-packet gap by deficit idle count, /S/ on lane 0 or 4 only. Stages:
// vg_txfr_slot (slot schedule, s1), vg_txfr_onestep (one-step Sync rewrite, in s1),
// vg_txfr_fcs (CRC, s2, FCS append), vg_txfr_xgmii (lane offset, remote fault ordered
// sets, output registers), vg_txfr_sfd (start-of-frame event: evt_sfd_o while the word
// with the SFD/SMD is on xgmii_txd_o).
// Latency: a sof beat seen in cycle t (mac_ready_o low) puts /S/ on xgmii_txd_o in cycle
// t+3; a beat taken in cycle u leaves in cycle u+3 (offset 0), or in lanes 4-7 of cycle u+3
// and lanes 0-3 of cycle u+4 (offset 4). The statistics record follows the frame's last
// word by 2 cycles.
// Handshake: mac_ready_o is a register, high only in the cycles that take a frame beat
// (or discard one), low while preamble, pad, FCS and gap are sent; a missing beat inside a
// frame ends it with /E/. Every frame that reaches a start slot starts (MAC_CTRL.TX_EN and
// the class pause act at the merge); rs_tx_rf_i or rs_tx_idle_i discard it and count it.
// Clock domain: clk_core_i. Reset: asynchronous, active low; XGMII idle from reset.
// Parameters: none. cfg_ipg_bytes_i below 8 acts as 8.
module vg_txfr_top (
    // clock and reset
    input  wire        clk_core_i,
    input  wire        rst_core_ni,
    // frame stream from the MAC merge
    input  wire        mac_valid_i,
    output wire        mac_ready_o,
    input  wire [63:0] mac_data_i,
    input  wire [ 3:0] mac_bytes_i,
    input  wire        mac_sof_i,
    input  wire        mac_eof_i,
    input  wire [ 2:0] mac_cls_i,
    input  wire        mac_tsreq_i,
    input  wire [ 7:0] mac_tsid_i,
    input  wire [13:0] mac_len_i,
    input  wire        mac_err_i,
    input  wire [ 2:0] mac_kind_i,
    input  wire [ 1:0] mac_smd_idx_i,
    input  wire [ 1:0] mac_frag_cnt_i,
    input  wire        mac_final_i,
    // XGMII transmit, lane 0 = [7:0] first on the line
    output wire [63:0] xgmii_txd_o,
    output wire [ 7:0] xgmii_txc_o,
    // configuration
    input  wire        cfg_pad_en_i,
    input  wire [ 4:0] cfg_ipg_bytes_i,
    input  wire        cfg_onestep_en_i,  // one-step Sync: egress time inserted
    // egress time of every early start-of-frame event from the time-stamp unit (one-step),
    // 3 cycles after evt_sof_o
    input  wire        tx_time_valid_i,
    input  wire [47:0] tx_time_sec_i,
    input  wire [29:0] tx_time_ns_i,
    input  wire [15:0] tx_time_frac_i,    // fraction of a ns, 2^-16 ns
    // reconciliation sublayer requests
    input  wire        rs_tx_rf_i,
    input  wire        rs_tx_idle_i,
    // start-of-frame event for the time-stamp unit
    output wire        evt_sfd_o,         // the word with the SFD/SMD is on xgmii_txd_o
    output wire [ 2:0] sfd_lane_o,        // lane of /S/: 0 or 4
    output wire        sfd_tsreq_o,       // timestamp request (EXPRESS and START only)
    output wire [ 7:0] sfd_tsid_o,
    output wire [ 2:0] sfd_cls_o,
    output wire [ 2:0] sfd_kind_o,
    // early start-of-frame event for the time-stamp unit (one-step egress time)
    output wire        evt_sof_o,         // s1 preamble slot: evt_sfd_o 2 or 3 cycles later
    output wire        sof_off4_o,        // the frame starts at lane offset 4 (3 cycles)
    // idle: no beat offered or taken, no frame in the pipeline, idle words on the XGMII, no
    // link fault signalling, no event pending (power control)
    output wire        sts_idle_o,
    // a frame with a timestamp request dropped on a link fault (error completion)
    output wire        evt_ts_drop_o,
    output wire [ 7:0] ts_drop_tsid_o,
    output wire [ 2:0] ts_drop_cls_o,
    // frame or mPacket end for the time-stamp unit (registered; its /T/ word is on
    // xgmii_txd_o, or a continuation was discarded on a link fault)
    output wire        evt_tx_end_o,
    output wire        tx_end_psel_o,     // preemptable context
    output wire        tx_end_final_o,    // the frame's last mPacket
    output wire        tx_end_err_o,      // ended with /E/ (error code 2)
    output wire        tx_end_lost_o,     // its continuation was discarded (error code 5)
    // TX frame record for the statistics unit
    output wire        stat_tx_valid_o,
    output wire [13:0] stat_tx_len_o,
    output wire [ 2:0] stat_tx_cls_o,
    output wire [ 6:0] stat_tx_flags_o
);

  // ---- slot to FCS stage ----
  wire        s1_frm;
  wire        s1_pre;
  wire        s1_dat;
  wire        s1_last;
  wire        s1_init;
  wire        s1_psel;
  wire        s1_cont;
  wire        s1_err;
  wire        s1_final;
  wire        s1_off4;
  wire [ 3:0] s1_bytes;
  wire [63:0] s1_data;
  wire [63:0] s1_data_os;  // with a one-step Sync's correctionField and originTimestamp
  wire        os_la_valid;  // one-step look-ahead: the slot takes a beat in this cycle
  wire        rf;
  wire        s1_tsreq;
  wire [ 7:0] s1_tsid;
  wire [ 2:0] s1_cls;
  wire [ 2:0] s1_kind;
  // ---- FCS stage to packer ----
  wire [63:0] f_data;
  wire [ 7:0] f_ctrl;
  wire        f_off4;
  wire        f_idle;
  wire        evt_fault_drop;
  wire        drop_tsreq;
  // ---- frame end events for the statistics record ----
  wire        evt_end;
  wire        evt_end_err;
  wire        evt_end_final;
  wire        evt_end_psel;
  wire [14:0] evt_end_len;

  // The length sideband of the merge stream is not used by the framer (PAUSE/PFC frames
  // come from the merge, which pads nothing: the framer pads and appends the FCS).
  wire        unused_sideband = ^{mac_len_i};

  vg_txfr_slot u_slot (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .mac_valid_i     (mac_valid_i),
      .mac_ready_o     (mac_ready_o),
      .mac_data_i      (mac_data_i),
      .mac_bytes_i     (mac_bytes_i),
      .mac_sof_i       (mac_sof_i),
      .mac_eof_i       (mac_eof_i),
      .mac_err_i       (mac_err_i),
      .mac_cls_i       (mac_cls_i),
      .mac_tsreq_i     (mac_tsreq_i),
      .mac_tsid_i      (mac_tsid_i),
      .mac_kind_i      (mac_kind_i),
      .mac_smd_idx_i   (mac_smd_idx_i),
      .mac_frag_cnt_i  (mac_frag_cnt_i),
      .mac_final_i     (mac_final_i),
      .cfg_pad_en_i    (cfg_pad_en_i),
      .cfg_ipg_bytes_i (cfg_ipg_bytes_i),
      .rs_tx_rf_i      (rs_tx_rf_i),
      .rs_tx_idle_i    (rs_tx_idle_i),
      .s1_frm_o        (s1_frm),
      .s1_pre_o        (s1_pre),
      .s1_dat_o        (s1_dat),
      .s1_last_o       (s1_last),
      .s1_init_o       (s1_init),
      .s1_psel_o       (s1_psel),
      .s1_cont_o       (s1_cont),
      .s1_err_o        (s1_err),
      .s1_final_o      (s1_final),
      .s1_off4_o       (s1_off4),
      .s1_bytes_o      (s1_bytes),
      .s1_data_o       (s1_data),
      .rf_o            (rf),
      .s1_tsreq_o      (s1_tsreq),
      .s1_tsid_o       (s1_tsid),
      .s1_cls_o        (s1_cls),
      .s1_kind_o       (s1_kind),
      .evt_fault_drop_o(evt_fault_drop),
      .evt_end_o       (evt_end),
      .evt_end_err_o   (evt_end_err),
      .evt_end_final_o (evt_end_final),
      .evt_end_psel_o  (evt_end_psel),
      .evt_end_len_o   (evt_end_len),
      .drop_tsreq_o    (drop_tsreq),
      .drop_tsid_o     (ts_drop_tsid_o),
      .drop_cls_o      (ts_drop_cls_o)
  );

  assign evt_ts_drop_o = evt_fault_drop & drop_tsreq;
  assign os_la_valid   = mac_valid_i & mac_ready_o;

  vg_txfr_end u_end (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .evt_end_i       (evt_end),
      .evt_end_err_i   (evt_end_err),
      .evt_end_final_i (evt_end_final),
      .evt_end_psel_i  (evt_end_psel),
      .s1_off4_i       (s1_off4),
      .s1_bytes_i      (s1_bytes),
      .evt_fault_drop_i(evt_fault_drop),
      .mac_kind_i      (mac_kind_i),
      .evt_tx_end_o    (evt_tx_end_o),
      .tx_end_psel_o   (tx_end_psel_o),
      .tx_end_final_o  (tx_end_final_o),
      .tx_end_err_o    (tx_end_err_o),
      .tx_end_lost_o   (tx_end_lost_o)
  );

  vg_txfr_onestep u_onestep (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .cfg_onestep_en_i(cfg_onestep_en_i),
      .s1_pre_i        (s1_pre),
      .s1_dat_i        (s1_dat),
      .s1_kind_i       (s1_kind),
      .s1_bytes_i      (s1_bytes),
      .s1_data_i       (s1_data),
      .tx_time_valid_i (tx_time_valid_i),
      .tx_time_sec_i   (tx_time_sec_i),
      .tx_time_ns_i    (tx_time_ns_i),
      .tx_time_frac_i  (tx_time_frac_i),
      .la_valid_i      (os_la_valid),
      .la_eof_i        (mac_eof_i),
      .la_bytes_i      (mac_bytes_i),
      .la_data_i       (mac_data_i),
      .s1_data_o       (s1_data_os)
  );

  // ---- early start-of-frame event: every s1 preamble slot (registered in the slot) ----
  assign evt_sof_o  = s1_pre;
  assign sof_off4_o = s1_off4;

  vg_txfr_stat u_stat (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .mac_valid_i     (mac_valid_i),
      .mac_ready_i     (mac_ready_o),
      .mac_data_i      (mac_data_i),
      .mac_sof_i       (mac_sof_i),
      .mac_cls_i       (mac_cls_i),
      .mac_kind_i      (mac_kind_i),
      .evt_end_i       (evt_end),
      .evt_end_err_i   (evt_end_err),
      .evt_end_final_i (evt_end_final),
      .evt_end_psel_i  (evt_end_psel),
      .evt_end_len_i   (evt_end_len),
      .evt_fault_drop_i(evt_fault_drop),
      .stat_tx_valid_o (stat_tx_valid_o),
      .stat_tx_len_o   (stat_tx_len_o),
      .stat_tx_cls_o   (stat_tx_cls_o),
      .stat_tx_flags_o (stat_tx_flags_o)
  );

  vg_txfr_fcs u_fcs (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .s1_frm_i  (s1_frm),
      .s1_pre_i  (s1_pre),
      .s1_dat_i  (s1_dat),
      .s1_last_i (s1_last),
      .s1_init_i (s1_init),
      .s1_psel_i (s1_psel),
      .s1_cont_i (s1_cont),
      .s1_err_i  (s1_err),
      .s1_final_i(s1_final),
      .s1_off4_i (s1_off4),
      .s1_bytes_i(s1_bytes),
      .s1_data_i (s1_data_os),
      .f_data_o  (f_data),
      .f_ctrl_o  (f_ctrl),
      .f_off4_o  (f_off4),
      .f_idle_o  (f_idle)
  );

  vg_txfr_xgmii u_xgmii (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .f_data_i   (f_data),
      .f_ctrl_i   (f_ctrl),
      .f_off4_i   (f_off4),
      .f_idle_i   (f_idle),
      .rf_i       (rf),
      .xgmii_txd_o(xgmii_txd_o),
      .xgmii_txc_o(xgmii_txc_o)
  );

  vg_txfr_sfd u_sfd (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .s1_pre_i   (s1_pre),
      .s1_off4_i  (s1_off4),
      .s1_tsreq_i (s1_tsreq),
      .s1_tsid_i  (s1_tsid),
      .s1_cls_i   (s1_cls),
      .s1_kind_i  (s1_kind),
      .evt_sfd_o  (evt_sfd_o),
      .sfd_lane_o (sfd_lane_o),
      .sfd_tsreq_o(sfd_tsreq_o),
      .sfd_tsid_o (sfd_tsid_o),
      .sfd_cls_o  (sfd_cls_o),
      .sfd_kind_o (sfd_kind_o)
  );

  // ---- power control: registered idle; the output register holds an idle word while the
  // clock is gated ----
  `include "vg_xgmii.vh"

  reg idle_q;

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_idle_q
    if (!rst_core_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= ~mac_valid_i & ~mac_ready_o & ~s1_frm & ~s1_pre & f_idle & ~rf & ~rs_tx_rf_i &
          ~rs_tx_idle_i & (xgmii_txc_o == VG_XGMII_IDLE_CTRL) &
          (xgmii_txd_o == VG_XGMII_IDLE_WORD) & ~evt_sfd_o & ~evt_end & ~evt_fault_drop;
    end
  end

  assign sts_idle_o = idle_q;

endmodule
`resetall
