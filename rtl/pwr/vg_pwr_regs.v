`resetall
`timescale 1ns / 1ps
`default_nettype none
// vg_pwr_regs: register file of Volga-MAC (map in the register map document, constants in
// vg_regs.vh). Takes one access at a time from vg_pwr_apb (req_*), drives every cfg_* port,
// reads the sts_* ports, holds the interrupt causes (vg_pwr_irq), the queue (vg_pwr_qcfg),
// time-stamp (vg_pwr_ptp), scheduled traffic and shaper (vg_pwr_tas), power (vg_pwr_pm),
// flow control (vg_pwr_fc) and statistics window (vg_pwr_stat) registers, and crosses the
// PCS receiver configuration and status (vg_pwr_pcs_sync). Pipeline: s1 request captured;
// s2 registered decode (vg_pwr_dec); s3 write performed and registered read data;
// rsp_valid_o is then held until rsp_ready_i. A write reaches the cfg_* ports 3 cycles after
// req_valid_i. A gate control list window access goes to the selector in s3 (gcl_req_o),
// answered at gcl_ack_i; a STAT_DATA_LO read to the statistics unit (stat_req_o), answered
// at stat_ack_i. Errors (rsp_err_o): see vg_pwr_dec (a PSTRB that tears a multi-byte
// field among them); an access with an error changes nothing and reads zero. PSTRB selects
// the bytes a write changes (of a list window write: gcl_wstrb_o); a PCS_STATUS read clears
// its sticky TX_FIFO_ERR. Handshake: req_valid_i, a one-cycle pulse, after the last response.
// Clocks: clk_core_i; clk_rxpcs_i for the rxpcs_* ports. Resets: rst_core_ni, rst_rxpcs_ni
// and rst_rxpcs_core_ni (core side of the RX PCS crossings, asserted with rst_rxpcs_ni),
// active-low asynchronous; every register resets to its value in the map.
// Parameters: HOST_DATA_W 64 or 128, NUM_CLASSES 2..8, TX_BUF_BYTES and RX_BUF_BYTES
// 4096..65536 (powers of two), NUM_SHAPERS 1..4, GCL_DEPTH 8..256, RATE_25G 0 or 1,
// CELL_BYTES 64 or 256.
module vg_pwr_regs #(
    parameter integer HOST_DATA_W  = 128,
    parameter integer NUM_CLASSES  = 8,
    parameter integer TX_BUF_BYTES = 65536,
    parameter integer RX_BUF_BYTES = 65536,
    parameter integer NUM_SHAPERS  = 4,
    parameter integer GCL_DEPTH    = 256,
    parameter integer RATE_25G     = 1,
    parameter integer CELL_BYTES   = 256
) (
    // core clock and reset
    input  wire                      clk_core_i,
    input  wire                      rst_core_ni,
    // register request from vg_pwr_apb
    input  wire                      req_valid_i,
    input  wire                      req_write_i,
    input  wire [              15:0] req_addr_i,
    input  wire [              31:0] req_wdata_i,
    input  wire [               3:0] req_strb_i,
    // power control: the access in decode (s1) and the gated units it needs clocked
    output wire                      reg_wake_req_o,
    output wire [               6:0] reg_wake_units_o,
    // register response to vg_pwr_apb
    output wire                      rsp_valid_o,
    input  wire                      rsp_ready_i,
    output wire [              31:0] rsp_rdata_o,
    output wire                      rsp_err_o,
    // level interrupt, core domain
    output wire                      irq_o,
    // MAC configuration
    // line rate (RATE_CTRL.RATE): 1 = 25G
    output wire                      cfg_rate_25g_o,
    output wire                      cfg_tx_en_o,
    output wire                      cfg_rx_en_o,
    output wire                      cfg_fcs_strip_o,
    output wire                      cfg_pad_en_o,
    output wire                      cfg_promisc_o,
    output wire                      cfg_bcast_en_o,
    output wire                      cfg_deliver_bad_o,
    output wire [              13:0] cfg_max_frame_len_o,
    output wire [               4:0] cfg_ipg_bytes_o,
    // PCS transmit
    output wire                      cfg_pcs_loopback_o,
    output wire                      cfg_test_pattern_o,
    input  wire [               5:0] sts_gbx_phase_i,
    input  wire [               4:0] sts_tx_fifo_level_i,
    input  wire                      evt_tx_fifo_err_i,
    // PCS receive: RX PCS domain, and the core-side reset of its crossings
    input  wire                      clk_rxpcs_i,
    input  wire                      rst_rxpcs_ni,
    input  wire                      rst_rxpcs_core_ni,
    output wire [               7:0] rxpcs_ber_thresh_o,
    output wire [              19:0] rxpcs_ber_timer_o,
    input  wire                      rxpcs_block_lock_i,
    input  wire                      rxpcs_hi_ber_i,
    input  wire [               6:0] rxpcs_slip_i,
    input  wire [              31:0] rxpcs_err_blocks_i,
    input  wire [              31:0] rxpcs_bad_sh_i,
    input  wire [              31:0] rxpcs_lock_loss_i,
    input  wire [              31:0] rxpcs_hi_ber_cnt_i,
    // PMA signal detect, asynchronous
    input  wire                      sts_signal_ok_i,
    // RX PCS clock stopped (core domain, vg_pwr_clkmon at the top level)
    input  wire                      sts_rx_clk_stop_i,
    // RX rate adapter and reconciliation sublayer
    input  wire [               1:0] sts_link_fault_i,
    input  wire [               5:0] sts_ra_fifo_level_i,
    input  wire                      sts_col_shift_i,
    input  wire                      evt_fault_change_i,
    input  wire                      evt_rx_fifo_err_i,
    // TX queue manager
    input  wire [              15:0] sts_free_cells_i,
    input  wire [NUM_CLASSES*16-1:0] sts_q_frames_i,
    input  wire                      evt_tx_drop_i,
    // TX queue manager: cut-through and admission
    output wire [   NUM_CLASSES-1:0] cfg_txq_ct_en_o,
    output wire [               3:0] cfg_txq_ct_start_o,
    output wire [   NUM_CLASSES-1:0] cfg_txq_admit_drop_o,
    output wire [NUM_CLASSES*16-1:0] cfg_txq_quota_o,
    output wire [NUM_CLASSES*16-1:0] cfg_txq_reserve_o,
    output wire [NUM_CLASSES*14-1:0] cfg_txq_max_sdu_o,
    input  wire [   NUM_CLASSES-1:0] sts_txq_class_room_i,
    input  wire [NUM_CLASSES*16-1:0] sts_txq_q_cells_i,
    input  wire                      evt_txq_ct_err_i,
    // transmission selector
    output wire [   NUM_CLASSES-1:0] cfg_preempt_map_o,
    // transmission selector: scheduled traffic (admin values, status, counters)
    output wire                      cfg_tas_en_o,
    output wire                      cfg_tas_line_25g_o,
    output wire                      cfg_tas_change_o,
    output wire [              47:0] cfg_tas_base_sec_o,
    output wire [              29:0] cfg_tas_base_ns_o,
    output wire [              29:0] cfg_tas_cycle_o,
    output wire [              29:0] cfg_tas_ext_o,
    output wire [               8:0] cfg_tas_len_o,
    input  wire                      sts_tas_pending_i,
    input  wire                      sts_tas_oper_en_i,
    input  wire                      sts_tas_hold_i,
    input  wire [   NUM_CLASSES-1:0] sts_tas_gates_i,
    input  wire [               8:0] sts_tas_oper_len_i,
    input  wire [              47:0] sts_tas_change_sec_i,
    input  wire [              29:0] sts_tas_change_ns_i,
    input  wire [              31:0] cnt_tas_change_err_i,
    input  wire [              31:0] cnt_tas_overrun_i,
    input  wire                      evt_gcl_switch_i,
    input  wire                      evt_tas_overrun_i,
    // transmission selector: gate control list window (one access until gcl_ack_i)
    output wire                      gcl_req_o,
    output wire                      gcl_write_o,
    output wire                      gcl_oper_o,
    output wire [               7:0] gcl_idx_o,
    output wire                      gcl_word_o,
    output wire [              31:0] gcl_wdata_o,
    output wire [               3:0] gcl_wstrb_o,
    input  wire                      gcl_ack_i,
    input  wire [              31:0] gcl_rdata_i,
    // transmission selector: credit-based shapers
    output wire [NUM_SHAPERS*32-1:0] cfg_cbs_idle_o,
    output wire [NUM_SHAPERS*32-1:0] cfg_cbs_hi_o,
    output wire [NUM_SHAPERS*32-1:0] cfg_cbs_lo_o,
    output wire [   NUM_SHAPERS-1:0] cfg_cbs_en_o,
    output wire [ NUM_SHAPERS*3-1:0] cfg_cbs_class_o,
    // TX MAC merge
    output wire                      cfg_pmac_en_o,
    output wire                      cfg_preempt_en_o,
    output wire                      cfg_verify_en_o,
    output wire [               1:0] cfg_add_frag_o,
    output wire [              15:0] cfg_verify_time_o,
    input  wire [               2:0] sts_verify_i,
    output wire                      cfg_mm_hold_o,
    output wire [              19:0] cfg_mm_ms_cycles_o,
    input  wire                      sts_mm_tx_active_i,
    input  wire                      evt_mm_verify_i,
    input  wire [              15:0] sts_mm_hold_adv_ns_i,     // holdAdvance, ns
    input  wire [              15:0] sts_mm_rel_adv_ns_i,      // releaseAdvance, ns
    // TX framer
    // RX MAC
    output wire [              15:0] cfg_rx_reasm_tmo_o,
    // RX classifier and buffer
    output wire [               2:0] cfg_default_class_o,
    output wire [              23:0] cfg_pcp_map_o,
    output wire [             255:0] cfg_mcast_hash_o,
    output wire [             767:0] cfg_ucast_addr_o,
    output wire [              15:0] cfg_ucast_valid_o,
    output wire [NUM_CLASSES*16-1:0] cfg_rx_quota_o,
    output wire [NUM_CLASSES*16-1:0] cfg_rx_reserve_o,
    input  wire [NUM_CLASSES*20-1:0] sts_q_bytes_i,
    input  wire [              15:0] sts_rx_free_cells_i,
    input  wire [NUM_CLASSES*16-1:0] sts_rx_q_cells_i,
    input  wire                      evt_rx_drop_i,
    // time-stamp unit
    output wire                      cfg_ptp_en_o,
    output wire                      cfg_ptp_pps_en_o,
    output wire                      cfg_ptp_per_en_o,
    output wire                      cfg_ptp_cap_en_o,
    output wire [               7:0] cfg_ptp_incr_ns_o,
    output wire [              31:0] cfg_ptp_incr_frac_o,
    output wire [              23:0] cfg_ptp_pps_width_o,
    output wire [              29:0] cfg_ptp_per_start_ns_o,
    output wire [              47:0] cfg_ptp_per_start_sec_o,
    output wire [              29:0] cfg_ptp_per_period_ns_o,
    output wire [              15:0] cfg_ptp_egress_lat_o,
    output wire                      cfg_ptp_rx_en_o,
    output wire                      cfg_ptp_onestep_en_o,
    output wire [              15:0] cfg_ptp_ingress_lat_o,
    output wire [              31:0] cfg_ptp_pps_offset_o,
    output wire                      ptp_set_o,
    output wire [              47:0] ptp_set_sec_o,
    output wire [              29:0] ptp_set_ns_o,
    output wire                      ptp_adj_o,
    output wire [              31:0] ptp_adj_ns_o,
    input  wire [              47:0] ptp_sec_i,
    input  wire [              29:0] ptp_ns_i,
    input  wire                      ptp_cap_valid_i,
    input  wire [              31:0] ptp_cap_sec_i,
    input  wire [              29:0] ptp_cap_ns_i,
    input  wire                      ptp_cap_overflow_i,
    output wire                      ptp_cap_pop_o,
    input  wire                      evt_ts_avail_i,
    input  wire                      evt_ptp_capture_i,
    input  wire                      evt_ptp_pps_i,
    // interrupt causes of power, crossings, flow control and statistics
    input  wire                      evt_quiesce_i,
    input  wire                      evt_wake_i,
    input  wire                      evt_apb_timeout_i,
    input  wire                      evt_rx_clk_loss_i,
    input  wire                      evt_fc_pause_i,
    input  wire                      evt_stat_snap_i,
    // power and control registers (vg_pwr_pm) to the clock-gate controller and the quiesce
    // sequencer, and their status
    output wire                      cfg_pwr_gate_en_o,
    output wire                      cfg_pwr_qsc_en_o,
    output wire                      cfg_pwr_qsc_drain_o,
    output wire [               5:0] cfg_pwr_idle_cycles_o,
    output wire [               6:0] cfg_pwr_force_on_o,
    output wire [              23:0] cfg_pwr_qsc_limit_o,
    input  wire [               6:0] sts_pwr_gated_i,
    input  wire                      sts_pwr_quiesced_i,
    input  wire                      sts_pwr_qsc_busy_i,
    input  wire [               1:0] sts_pwr_deny_reason_i,
    // flow control (FC_* registers, MAC_CTRL.LEN_CHK_DROP, the station address)
    output wire                      cfg_len_chk_drop_o,
    output wire [              47:0] cfg_mac_addr_o,
    output wire                      cfg_fc_rx_pause_en_o,
    output wire [               7:0] cfg_fc_rx_pfc_en_o,
    output wire [              23:0] cfg_fc_prio_class_o,
    output wire                      cfg_fc_ctrl_deliver_o,
    input  wire [               7:0] sts_fc_paused_i,
    output wire                      cfg_fc_tx_en_o,
    output wire                      cfg_fc_tx_mode_o,
    output wire [             127:0] cfg_fc_quanta_o,
    output wire [              15:0] cfg_fc_refresh_o,
    output wire [NUM_CLASSES*16-1:0] cfg_fc_xoff_cells_o,
    output wire [NUM_CLASSES*16-1:0] cfg_fc_xon_cells_o,
    output wire                      fc_sw_req_o,
    output wire [               7:0] cfg_fc_sw_vector_o,
    input  wire [   NUM_CLASSES-1:0] sts_fc_xoff_i,
    // statistics: register window (one request until stat_ack_i), commands and status
    output wire                      stat_req_o,
    output wire [               7:0] stat_idx_o,
    output wire                      stat_snap_o,
    input  wire                      stat_ack_i,
    input  wire [              63:0] stat_rdata_i,
    output wire [               3:0] cfg_stat_cor_o,
    output wire                      stat_cmd_snapshot_o,
    output wire                      stat_cmd_clear_o,
    input  wire                      sts_stat_snap_busy_i,
    input  wire                      sts_stat_clear_busy_i,
    // statistics: the PCS error counts crossed to the core domain (added by difference)
    output wire [              31:0] sts_pcs_err_blocks_o,
    output wire [              31:0] sts_pcs_bad_sh_o,
    output wire [              31:0] sts_pcs_lock_loss_o,
    output wire [              31:0] sts_pcs_hi_ber_o
);

  `include "vg_mac.vh"
  `include "vg_regs.vh"
  `include "vg_pwr_pkg.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer MAXC = VG_MAX_CLASSES;  // entries of the per-class arrays in the map
  localparam integer IRQ_W = VG_REG_IRQ_MASK_MASK_W;
  localparam integer NUCAST = VG_REG_RX_UCAST_LO_COUNT;

  // ---- elaboration checks (NUM_CLASSES is checked in vg_pwr_dec and vg_pwr_cfg) ----
  generate
    if (HOST_DATA_W != 64 && HOST_DATA_W != 128) begin : g_bad_hw
      initial begin
        $display("vg_pwr_regs: HOST_DATA_W must be 64 or 128");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_pwr_regs_bad_hw u_elab_error ();
    end
    if (TX_BUF_BYTES < 4096 || TX_BUF_BYTES > 65536 || (TX_BUF_BYTES & (TX_BUF_BYTES - 1)) != 0)
    begin : g_bad_txbuf
      initial begin
        $display("vg_pwr_regs: TX_BUF_BYTES must be a power of two, 4096..65536");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_pwr_regs_bad_txbuf u_elab_error ();
    end
    if (RX_BUF_BYTES < 4096 || RX_BUF_BYTES > 65536 || (RX_BUF_BYTES & (RX_BUF_BYTES - 1)) != 0)
    begin : g_bad_rxbuf
      initial begin
        $display("vg_pwr_regs: RX_BUF_BYTES must be a power of two, 4096..65536");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_pwr_regs_bad_rxbuf u_elab_error ();
    end
    if (NUM_SHAPERS < 1 || NUM_SHAPERS > 4) begin : g_bad_shapers
      initial begin
        $display("vg_pwr_regs: NUM_SHAPERS must be 1..4");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_pwr_regs_bad_shapers u_elab_error ();
    end
    if (RATE_25G != 0 && RATE_25G != 1) begin : g_bad_rate
      initial begin
        $display("vg_pwr_regs: RATE_25G must be 0 or 1");
        $finish;
      end
      // no such module: synthesis and lint stop here too
      vg_pwr_regs_bad_rate u_elab_error ();
    end
  endgenerate

  // ---- CONFIG register value ----
  localparam integer CONFIG_I =
      (NUM_CLASSES << VG_REG_CONFIG_NUM_CLASSES_LSB) |
      ((HOST_DATA_W >> 3) << VG_REG_CONFIG_HOST_BYTES_LSB) |
      (RATE_25G << VG_REG_CONFIG_RATE_25G_LSB) |
      ((TX_BUF_BYTES >> 10) << VG_REG_CONFIG_TX_BUF_KB_LSB) |
      ((RX_BUF_BYTES >> 10) << VG_REG_CONFIG_RX_BUF_KB_LSB) |
      (NUM_SHAPERS << VG_REG_CONFIG_NUM_SHAPERS_LSB);
  localparam [31:0] CONFIG_WORD = CONFIG_I[31:0];
  localparam integer CONFIG2_I =
      (GCL_DEPTH << VG_REG_CONFIG2_GCL_DEPTH_LSB) | (CELL_BYTES << VG_REG_CONFIG2_CELL_BYTES_LSB);
  localparam [31:0] CONFIG2_WORD = CONFIG2_I[31:0];
  // MAX_FRAME_LEN limit: a frame must fit the smaller packet buffer whole
  localparam integer MAX_FRAME_LIMIT = (TX_BUF_BYTES < RX_BUF_BYTES) ? TX_BUF_BYTES : RX_BUF_BYTES;

  // ---- s1: request ----
  reg                  vld_s1_q;
  reg                  wr_s1_q;
  reg  [         15:0] addr_s1_q;
  reg  [         31:0] wdata_s1_q;
  reg  [          3:0] strb_s1_q;
  // ---- s2: decode and access strobes ----
  wire                 vld_s2;
  wire [PWR_RID_W-1:0] rid_s2;
  wire [PWR_IDX_W-1:0] idx_s2;
  wire                 err_s2;
  wire                 wen_s2;
  wire                 ren_s2;
  wire [         31:0] bmask_s2;
  wire [    IRQ_W-1:0] wbits_s2;
  // ---- s3: response ----
  reg                  rsp_vld_q;
  reg                  rsp_vld_d;
  reg  [         31:0] rsp_rdata_q;
  reg                  rsp_err_q;
  reg  [         31:0] rdata_d;
  reg  [         31:0] rdata_main;
  wire [         31:0] rdata_q;
  wire [         31:0] rdata_ptp;
  wire [         31:0] rdata_tas;
  wire [         31:0] rdata_fc;
  wire [         31:0] rdata_stat;
  // statistics window read in flight (STAT_DATA_LO)
  wire                 stat_acc_s2;
  wire                 stat_done;
  wire [         31:0] stat_win_rdata;
  // gate control list window access in flight
  wire                 gcl_acc_s2;
  reg                  gcl_req_q;
  reg                  gcl_wait_q;
  // register images
  wire [         31:0] ctrl_lock;
  wire [         31:0] mac_ctrl;
  wire [         31:0] mac_addr_lo;
  wire [         31:0] mac_addr_hi;
  wire [         31:0] max_len;
  wire [         31:0] ipg;
  // rate select: RATE_CTRL and its RATE field, to the sub-blocks with rate-dependent values
  wire [         31:0] rate_ctrl;
  wire                 cfg_rate_25g;
  wire [         31:0] pcs_ctrl;
  wire [         31:0] ber_thresh;
  wire [         31:0] ber_timer;
  wire [         31:0] preempt;
  wire [         31:0] mm_ctrl;
  wire [         31:0] mm_vtime;
  wire [         31:0] ms_cycles;
  wire [         31:0] dflt_class;
  wire [         31:0] pcp_map;
  wire [         31:0] reasm_tmo;
  wire [        255:0] mcast;
  wire [        511:0] ucast_lo;
  wire [        511:0] ucast_hi;
  // sticky TX FIFO error of PCS_STATUS
  reg                  tx_fifo_err_q;
  reg                  tx_fifo_err_d;
  // status words and per-class status widened to the eight entries of the map
  reg  [         31:0] pcs_status_w;
  reg  [         31:0] ra_status_w;
  reg  [         31:0] pcs_tx_status_w;
  reg  [  16*MAXC-1:0] q_frames_pad;
  reg  [  20*MAXC-1:0] q_bytes_pad;
  // interrupt block
  wire [    IRQ_W-1:0] irq_cause;
  wire [    IRQ_W-1:0] irq_mask;
  wire [    IRQ_W-1:0] irq_status;
  wire [    IRQ_W-1:0] irq_clr;
  wire [    IRQ_W-1:0] irq_set;
  wire                 irq_mask_we;
  // PCS receiver status, core domain
  wire                 pcs_block_lock;
  // RX PCS clock activity: stopped, and block lock as reported (0 while stopped)
  wire                 rx_clk_stop;
  wire                 pcs_lock_shown;
  wire                 pcs_hi_ber;
  wire [          6:0] pcs_slip;
  wire [         31:0] pcs_err_blocks;
  wire [         31:0] pcs_bad_sh;
  wire [         31:0] pcs_lock_loss;
  wire [         31:0] pcs_hi_ber_cnt;
  wire                 pcs_signal_ok;

  // ---- s1: request capture; address and data hold until the next request ----
  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_s1_ctrl_q
    if (!rst_core_ni) begin
      vld_s1_q <= 1'b0;
      wr_s1_q  <= 1'b0;
    end else begin
      vld_s1_q <= req_valid_i;
      if (req_valid_i) begin
        wr_s1_q <= req_write_i;
      end
    end
  end

  always @(posedge clk_core_i) begin : p_s1_data_q
    if (req_valid_i) begin
      addr_s1_q  <= req_addr_i;
      wdata_s1_q <= req_wdata_i;
      strb_s1_q  <= req_strb_i;
    end
  end

  // ---- s1 -> s2: decode ----
  vg_pwr_dec #(
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_SHAPERS(NUM_SHAPERS),
      .GCL_DEPTH  (GCL_DEPTH),
      .RATE_25G   (RATE_25G)
  ) u_dec (
      .clk_core_i  (clk_core_i),
      .rst_core_ni (rst_core_ni),
      .dec_valid_i (vld_s1_q),
      .dec_write_i (wr_s1_q),
      .dec_addr_i  (addr_s1_q),
      .dec_strb_i  (strb_s1_q),
      .lock_i      (ctrl_lock[VG_REG_CTRL_LOCK_LOCK_LSB]),
      .valid_o     (vld_s2),
      .rid_o       (rid_s2),
      .idx_o       (idx_s2),
      .err_o       (err_s2),
      .wake_units_o(reg_wake_units_o)
  );

  assign reg_wake_req_o = vld_s1_q;

  // s1 fields hold through s2: the next request comes after the response
  assign wen_s2 = vld_s2 & wr_s1_q & ~err_s2;
  assign ren_s2 = vld_s2 & ~wr_s1_q & ~err_s2;
  assign bmask_s2 = {{8{strb_s1_q[3]}}, {8{strb_s1_q[2]}}, {8{strb_s1_q[1]}}, {8{strb_s1_q[0]}}};
  assign wbits_s2 = wdata_s1_q[IRQ_W-1:0] & bmask_s2[IRQ_W-1:0];

  // ---- configuration registers ----
  vg_pwr_cfg #(
      .NUM_CLASSES    (NUM_CLASSES),
      .RATE_25G       (RATE_25G),
      .MAX_FRAME_LIMIT(MAX_FRAME_LIMIT)
  ) u_cfg (
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_core_ni),
      .wr_en_i           (wen_s2),
      .wr_rid_i          (rid_s2),
      .wr_idx_i          (idx_s2),
      .wr_data_i         (wdata_s1_q),
      .wr_bmask_i        (bmask_s2),
      .ctrl_lock_o       (ctrl_lock),
      .mac_ctrl_o        (mac_ctrl),
      .mac_addr_lo_o     (mac_addr_lo),
      .mac_addr_hi_o     (mac_addr_hi),
      .max_frame_len_o   (max_len),
      .tx_ipg_o          (ipg),
      .rate_ctrl_o       (rate_ctrl),
      .rate_25g_o        (cfg_rate_25g),
      .pcs_ctrl_o        (pcs_ctrl),
      .ber_thresh_o      (ber_thresh),
      .ber_timer_o       (ber_timer),
      .txq_preempt_map_o (preempt),
      .mm_ctrl_o         (mm_ctrl),
      .mm_verify_time_o  (mm_vtime),
      .mm_ms_cycles_o    (ms_cycles),
      .rx_default_class_o(dflt_class),
      .rx_pcp_map_o      (pcp_map),
      .rx_reasm_tmo_o    (reasm_tmo),
      .rx_mcast_hash_o   (mcast),
      .rx_ucast_lo_o     (ucast_lo),
      .rx_ucast_hi_o     (ucast_hi)
  );

  // ---- queue registers: cut-through, admission and per-class cell status ----
  vg_pwr_qcfg #(
      .NUM_CLASSES (NUM_CLASSES),
      .TX_BUF_BYTES(TX_BUF_BYTES),
      .RX_BUF_BYTES(RX_BUF_BYTES),
      .CELL_BYTES  (CELL_BYTES)
  ) u_qcfg (
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_core_ni),
      .wr_en_i             (wen_s2),
      .rid_i               (rid_s2),
      .idx_i               (idx_s2),
      .wr_data_i           (wdata_s1_q[15:0]),
      .wr_bmask_i          (bmask_s2[15:0]),
      .rd_data_o           (rdata_q),
      .cfg_txq_ct_en_o     (cfg_txq_ct_en_o),
      .cfg_txq_ct_start_o  (cfg_txq_ct_start_o),
      .cfg_txq_admit_drop_o(cfg_txq_admit_drop_o),
      .cfg_txq_quota_o     (cfg_txq_quota_o),
      .cfg_txq_reserve_o   (cfg_txq_reserve_o),
      .cfg_txq_max_sdu_o   (cfg_txq_max_sdu_o),
      .sts_txq_class_room_i(sts_txq_class_room_i),
      .sts_txq_q_cells_i   (sts_txq_q_cells_i),
      .cfg_rx_quota_o      (cfg_rx_quota_o),
      .cfg_rx_reserve_o    (cfg_rx_reserve_o),
      .sts_rx_free_cells_i (sts_rx_free_cells_i),
      .sts_rx_q_cells_i    (sts_rx_q_cells_i)
  );

  // ---- time-stamp unit registers ----
  vg_pwr_ptp #(
      .RATE_25G(RATE_25G)
  ) u_ptp (
      .clk_core_i             (clk_core_i),
      .rst_core_ni            (rst_core_ni),
      .wr_en_i                (wen_s2),
      .rd_en_i                (ren_s2),
      .rid_i                  (rid_s2),
      .wr_data_i              (wdata_s1_q),
      .wr_bmask_i             (bmask_s2),
      .rd_data_o              (rdata_ptp),
      .cfg_rate_25g_i         (cfg_rate_25g),
      .cfg_ptp_en_o           (cfg_ptp_en_o),
      .cfg_ptp_pps_en_o       (cfg_ptp_pps_en_o),
      .cfg_ptp_per_en_o       (cfg_ptp_per_en_o),
      .cfg_ptp_cap_en_o       (cfg_ptp_cap_en_o),
      .cfg_ptp_incr_ns_o      (cfg_ptp_incr_ns_o),
      .cfg_ptp_incr_frac_o    (cfg_ptp_incr_frac_o),
      .cfg_ptp_pps_width_o    (cfg_ptp_pps_width_o),
      .cfg_ptp_per_start_ns_o (cfg_ptp_per_start_ns_o),
      .cfg_ptp_per_start_sec_o(cfg_ptp_per_start_sec_o),
      .cfg_ptp_per_period_ns_o(cfg_ptp_per_period_ns_o),
      .cfg_ptp_egress_lat_o   (cfg_ptp_egress_lat_o),
      .cfg_ptp_rx_en_o        (cfg_ptp_rx_en_o),
      .cfg_ptp_onestep_en_o   (cfg_ptp_onestep_en_o),
      .cfg_ptp_ingress_lat_o  (cfg_ptp_ingress_lat_o),
      .cfg_ptp_pps_offset_o   (cfg_ptp_pps_offset_o),
      .ptp_set_o              (ptp_set_o),
      .ptp_set_sec_o          (ptp_set_sec_o),
      .ptp_set_ns_o           (ptp_set_ns_o),
      .ptp_adj_o              (ptp_adj_o),
      .ptp_adj_ns_o           (ptp_adj_ns_o),
      .ptp_sec_i              (ptp_sec_i),
      .ptp_ns_i               (ptp_ns_i),
      .ptp_cap_valid_i        (ptp_cap_valid_i),
      .ptp_cap_sec_i          (ptp_cap_sec_i),
      .ptp_cap_ns_i           (ptp_cap_ns_i),
      .ptp_cap_overflow_i     (ptp_cap_overflow_i),
      .ptp_cap_pop_o          (ptp_cap_pop_o)
  );

  // ---- scheduled traffic and shaper registers ----
  vg_pwr_tas #(
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_SHAPERS(NUM_SHAPERS),
      .RATE_25G   (RATE_25G)
  ) u_tas (
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_core_ni),
      .wr_en_i             (wen_s2),
      .rid_i               (rid_s2),
      .idx_i               (idx_s2),
      .wr_data_i           (wdata_s1_q),
      .wr_bmask_i          (bmask_s2),
      .rd_data_o           (rdata_tas),
      .cfg_rate_25g_i      (cfg_rate_25g),
      .cfg_tas_en_o        (cfg_tas_en_o),
      .cfg_tas_oper_view_o (gcl_oper_o),
      .cfg_tas_line_25g_o  (cfg_tas_line_25g_o),
      .cfg_tas_change_o    (cfg_tas_change_o),
      .cfg_tas_base_sec_o  (cfg_tas_base_sec_o),
      .cfg_tas_base_ns_o   (cfg_tas_base_ns_o),
      .cfg_tas_cycle_o     (cfg_tas_cycle_o),
      .cfg_tas_ext_o       (cfg_tas_ext_o),
      .cfg_tas_len_o       (cfg_tas_len_o),
      .sts_tas_pending_i   (sts_tas_pending_i),
      .sts_tas_oper_en_i   (sts_tas_oper_en_i),
      .sts_tas_hold_i      (sts_tas_hold_i),
      .sts_tas_gates_i     (sts_tas_gates_i),
      .sts_tas_oper_len_i  (sts_tas_oper_len_i),
      .sts_tas_change_sec_i(sts_tas_change_sec_i),
      .sts_tas_change_ns_i (sts_tas_change_ns_i),
      .cnt_tas_change_err_i(cnt_tas_change_err_i),
      .cnt_tas_overrun_i   (cnt_tas_overrun_i),
      .cfg_cbs_idle_o      (cfg_cbs_idle_o),
      .cfg_cbs_hi_o        (cfg_cbs_hi_o),
      .cfg_cbs_lo_o        (cfg_cbs_lo_o),
      .cfg_cbs_en_o        (cfg_cbs_en_o),
      .cfg_cbs_class_o     (cfg_cbs_class_o)
  );

  // ---- power and control registers ----
  wire [31:0] rdata_pm;

  vg_pwr_pm #(
      .NUM_UNITS(7)
  ) u_pm (
      .clk_core_i       (clk_core_i),
      .rst_core_ni      (rst_core_ni),
      .wr_en_i          (wen_s2),
      .rid_i            (rid_s2),
      .wr_data_i        (wdata_s1_q),
      .wr_bmask_i       (bmask_s2),
      .rd_data_o        (rdata_pm),
      .cfg_gate_en_o    (cfg_pwr_gate_en_o),
      .cfg_qsc_en_o     (cfg_pwr_qsc_en_o),
      .cfg_qsc_drain_o  (cfg_pwr_qsc_drain_o),
      .cfg_idle_cycles_o(cfg_pwr_idle_cycles_o),
      .cfg_force_on_o   (cfg_pwr_force_on_o),
      .cfg_qsc_limit_o  (cfg_pwr_qsc_limit_o),
      .sts_gated_i      (sts_pwr_gated_i),
      .sts_quiesced_i   (sts_pwr_quiesced_i),
      .sts_qsc_busy_i   (sts_pwr_qsc_busy_i),
      .sts_deny_reason_i(sts_pwr_deny_reason_i)
  );

  // ---- flow control registers ----
  vg_pwr_fc #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_fc (
      .clk_core_i           (clk_core_i),
      .rst_core_ni          (rst_core_ni),
      .wr_en_i              (wen_s2),
      .rid_i                (rid_s2),
      .idx_i                (idx_s2),
      .wr_data_i            (wdata_s1_q),
      .wr_bmask_i           (bmask_s2),
      .rd_data_o            (rdata_fc),
      .cfg_fc_rx_pause_en_o (cfg_fc_rx_pause_en_o),
      .cfg_fc_rx_pfc_en_o   (cfg_fc_rx_pfc_en_o),
      .cfg_fc_prio_class_o  (cfg_fc_prio_class_o),
      .cfg_fc_ctrl_deliver_o(cfg_fc_ctrl_deliver_o),
      .sts_fc_paused_i      (sts_fc_paused_i),
      .cfg_fc_tx_en_o       (cfg_fc_tx_en_o),
      .cfg_fc_tx_mode_o     (cfg_fc_tx_mode_o),
      .cfg_fc_quanta_o      (cfg_fc_quanta_o),
      .cfg_fc_refresh_o     (cfg_fc_refresh_o),
      .cfg_fc_xoff_cells_o  (cfg_fc_xoff_cells_o),
      .cfg_fc_xon_cells_o   (cfg_fc_xon_cells_o),
      .fc_sw_req_o          (fc_sw_req_o),
      .cfg_fc_sw_vector_o   (cfg_fc_sw_vector_o),
      .sts_fc_xoff_i        (sts_fc_xoff_i)
  );

  // ---- gate control list window: the access is passed to the selector in s3 and its
  // response waits for gcl_ack_i; the s1 address and data hold until the response ----
  assign gcl_acc_s2 = vld_s2 & ~err_s2 &
      ((rid_s2 == PWR_RID_TAS_GCL_GATES) | (rid_s2 == PWR_RID_TAS_GCL_TIME));

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_gcl_q
    if (!rst_core_ni) begin
      gcl_req_q  <= 1'b0;
      gcl_wait_q <= 1'b0;
    end else begin
      gcl_req_q <= gcl_acc_s2;
      if (gcl_acc_s2) begin
        gcl_wait_q <= 1'b1;
      end else if (gcl_ack_i) begin
        gcl_wait_q <= 1'b0;
      end
    end
  end

  assign gcl_req_o   = gcl_req_q;
  assign gcl_write_o = wr_s1_q;
  assign gcl_idx_o   = addr_s1_q[10:3];
  assign gcl_word_o  = addr_s1_q[2];
  assign gcl_wdata_o = wdata_s1_q;
  assign gcl_wstrb_o = strb_s1_q;

  // ---- statistics registers; a STAT_DATA_LO read answers at the unit's acknowledge ----
  assign stat_acc_s2 = ren_s2 & (rid_s2 == PWR_RID_STAT_DATA_LO);

  vg_pwr_stat u_stat (
      .clk_core_i           (clk_core_i),
      .rst_core_ni          (rst_core_ni),
      .wr_en_i              (wen_s2),
      .rd_en_i              (ren_s2),
      .rid_i                (rid_s2),
      .wr_data_i            (wdata_s1_q),
      .wr_bmask_i           (bmask_s2),
      .rd_data_o            (rdata_stat),
      .win_acc_i            (stat_acc_s2),
      .win_done_o           (stat_done),
      .win_rdata_o          (stat_win_rdata),
      .stat_req_o           (stat_req_o),
      .stat_idx_o           (stat_idx_o),
      .stat_snap_o          (stat_snap_o),
      .stat_ack_i           (stat_ack_i),
      .stat_rdata_i         (stat_rdata_i),
      .cfg_stat_cor_o       (cfg_stat_cor_o),
      .stat_cmd_snapshot_o  (stat_cmd_snapshot_o),
      .stat_cmd_clear_o     (stat_cmd_clear_o),
      .sts_stat_snap_busy_i (sts_stat_snap_busy_i),
      .sts_stat_clear_busy_i(sts_stat_clear_busy_i)
  );

  // ---- sticky TX FIFO error: a set in the cycle of a PCS_STATUS read survives it, and the
  // read mux samples the old value in that cycle, so no error goes unreported ----
  always @* begin : p_tx_fifo_err
    tx_fifo_err_d = tx_fifo_err_q;
    if (ren_s2 && rid_s2 == PWR_RID_PCS_STATUS) begin
      tx_fifo_err_d = 1'b0;
    end
    if (evt_tx_fifo_err_i) begin
      tx_fifo_err_d = 1'b1;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_tx_fifo_err_q
    if (!rst_core_ni) begin
      tx_fifo_err_q <= 1'b0;
    end else begin
      tx_fifo_err_q <= tx_fifo_err_d;
    end
  end

  // ---- interrupt causes and mask ----
  assign irq_clr     = (wen_s2 && rid_s2 == PWR_RID_IRQ_CAUSE) ? wbits_s2 : {IRQ_W{1'b0}};
  assign irq_set     = (wen_s2 && rid_s2 == PWR_RID_IRQ_SET) ? wbits_s2 : {IRQ_W{1'b0}};
  assign irq_mask_we = wen_s2 && rid_s2 == PWR_RID_IRQ_MASK;

  vg_pwr_irq #(
      .IRQ_W(IRQ_W)
  ) u_irq (
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_core_ni),
      .sts_block_lock_i  (pcs_lock_shown),
      .sts_hi_ber_i      (pcs_hi_ber),
      .sts_link_fault_i  (sts_link_fault_i),
      .evt_fault_change_i(evt_fault_change_i),
      .evt_tx_drop_i     (evt_tx_drop_i),
      .evt_rx_drop_i     (evt_rx_drop_i),
      .evt_tx_fifo_err_i (evt_tx_fifo_err_i),
      .evt_rx_fifo_err_i (evt_rx_fifo_err_i),
      .evt_ts_avail_i    (evt_ts_avail_i),
      .evt_mm_verify_i   (evt_mm_verify_i),
      .evt_ptp_capture_i (evt_ptp_capture_i),
      .evt_ptp_pps_i     (evt_ptp_pps_i),
      .evt_txq_ct_err_i  (evt_txq_ct_err_i),
      .evt_gcl_switch_i  (evt_gcl_switch_i),
      .evt_tas_overrun_i (evt_tas_overrun_i),
      .evt_quiesce_i     (evt_quiesce_i),
      .evt_wake_i        (evt_wake_i),
      .evt_apb_timeout_i (evt_apb_timeout_i),
      .evt_rx_clk_loss_i (evt_rx_clk_loss_i),
      .evt_fc_pause_i    (evt_fc_pause_i),
      .evt_stat_snap_i   (evt_stat_snap_i),
      .cause_clr_i       (irq_clr),
      .cause_set_i       (irq_set),
      .mask_we_i         (irq_mask_we),
      .mask_wdata_i      (wdata_s1_q[IRQ_W-1:0]),
      .mask_bmask_i      (bmask_s2[IRQ_W-1:0]),
      .cause_o           (irq_cause),
      .mask_o            (irq_mask),
      .status_o          (irq_status),
      .irq_o             (irq_o)
  );

  // ---- PCS receiver crossings ----
  vg_pwr_pcs_sync u_pcs_sync (
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_rxpcs_core_ni),
      .clk_rxpcs_i       (clk_rxpcs_i),
      .rst_rxpcs_ni      (rst_rxpcs_ni),
      .cfg_ber_thresh_i  (ber_thresh[VG_REG_BER_THRESH_THRESH_LSB+:8]),
      .cfg_ber_timer_i   (ber_timer[VG_REG_BER_TIMER_BLOCKS_LSB+:20]),
      .rxpcs_ber_thresh_o(rxpcs_ber_thresh_o),
      .rxpcs_ber_timer_o (rxpcs_ber_timer_o),
      .rxpcs_block_lock_i(rxpcs_block_lock_i),
      .rxpcs_hi_ber_i    (rxpcs_hi_ber_i),
      .rxpcs_slip_i      (rxpcs_slip_i),
      .rxpcs_err_blocks_i(rxpcs_err_blocks_i),
      .rxpcs_bad_sh_i    (rxpcs_bad_sh_i),
      .rxpcs_lock_loss_i (rxpcs_lock_loss_i),
      .rxpcs_hi_ber_cnt_i(rxpcs_hi_ber_cnt_i),
      .sts_block_lock_o  (pcs_block_lock),
      .sts_hi_ber_o      (pcs_hi_ber),
      .sts_slip_o        (pcs_slip),
      .cnt_err_blocks_o  (pcs_err_blocks),
      .cnt_bad_sh_o      (pcs_bad_sh),
      .cnt_lock_loss_o   (pcs_lock_loss),
      .cnt_hi_ber_o      (pcs_hi_ber_cnt),
      .signal_ok_i       (sts_signal_ok_i),
      .sts_signal_ok_o   (pcs_signal_ok)
  );

  // ---- RX PCS clock stopped: the status crossing above cannot update, so block lock
  // reads 0 (and LOCK_CHANGE is raised) rather than its last value ----
  assign rx_clk_stop          = sts_rx_clk_stop_i;
  assign pcs_lock_shown       = pcs_block_lock & ~rx_clk_stop;
  // PCS error counts to the statistics unit
  assign sts_pcs_err_blocks_o = pcs_err_blocks;
  assign sts_pcs_bad_sh_o     = pcs_bad_sh;
  assign sts_pcs_lock_loss_o  = pcs_lock_loss;
  assign sts_pcs_hi_ber_o     = pcs_hi_ber_cnt;

  // ---- status words ----
  always @* begin : p_status_words
    pcs_status_w                                            = 32'd0;
    pcs_status_w[VG_REG_PCS_STATUS_BLOCK_LOCK_LSB]          = pcs_lock_shown;
    pcs_status_w[VG_REG_PCS_STATUS_HI_BER_LSB]              = pcs_hi_ber;
    pcs_status_w[VG_REG_PCS_STATUS_RX_LINK_UP_LSB]          = pcs_lock_shown & ~pcs_hi_ber;
    pcs_status_w[VG_REG_PCS_STATUS_RX_CLK_STOP_LSB]         = rx_clk_stop;
    pcs_status_w[VG_REG_PCS_STATUS_SIGNAL_OK_LSB]           = pcs_signal_ok;
    pcs_status_w[VG_REG_PCS_STATUS_LINK_FAULT_LSB+:2]       = sts_link_fault_i;
    pcs_status_w[VG_REG_PCS_STATUS_TX_FIFO_ERR_LSB]         = tx_fifo_err_q;
    pcs_status_w[VG_REG_PCS_STATUS_RX_SLIP_LSB+:7]          = pcs_slip;
    ra_status_w                                             = 32'd0;
    ra_status_w[VG_REG_RA_STATUS_FIFO_LEVEL_LSB+:6]         = sts_ra_fifo_level_i;
    ra_status_w[VG_REG_RA_STATUS_COL_SHIFT_LSB]             = sts_col_shift_i;
    pcs_tx_status_w                                         = 32'd0;
    pcs_tx_status_w[VG_REG_PCS_TX_STATUS_FIFO_LEVEL_LSB+:5] = sts_tx_fifo_level_i;
    pcs_tx_status_w[VG_REG_PCS_TX_STATUS_GBX_PHASE_LSB+:6]  = sts_gbx_phase_i;
  end

  // entries at or above NUM_CLASSES are never selected (the decode answers PSLVERR)
  always @* begin : p_class_pad
    q_frames_pad            = {(16 * MAXC) {1'b0}};
    q_bytes_pad             = {(20 * MAXC) {1'b0}};
    q_frames_pad[16*NC-1:0] = sts_q_frames_i;
    q_bytes_pad[20*NC-1:0]  = sts_q_bytes_i;
  end

  // ---- s2 -> s3: read mux; the queue and time-stamp unit modules answer their own ----
  always @* begin : p_read_mux
    rdata_main = 32'd0;
    case (rid_s2)
      PWR_RID_ID:               rdata_main = VG_REG_ID_RESET;
      PWR_RID_VERSION:          rdata_main = VG_REG_VERSION_RESET;
      PWR_RID_CONFIG:           rdata_main = CONFIG_WORD;
      PWR_RID_CONFIG2:          rdata_main = CONFIG2_WORD;
      PWR_RID_FEATURES:         rdata_main = VG_REG_FEATURES_RESET;
      PWR_RID_CTRL_LOCK:        rdata_main = ctrl_lock;
      PWR_RID_MAC_CTRL:         rdata_main = mac_ctrl;
      PWR_RID_MAC_ADDR_LO:      rdata_main = mac_addr_lo;
      PWR_RID_MAC_ADDR_HI:      rdata_main = mac_addr_hi;
      PWR_RID_MAX_FRAME_LEN:    rdata_main = max_len;
      PWR_RID_TX_IPG:           rdata_main = ipg;
      PWR_RID_RATE_CTRL:        rdata_main = rate_ctrl;
      PWR_RID_PCS_CTRL:         rdata_main = pcs_ctrl;
      PWR_RID_PCS_STATUS:       rdata_main = pcs_status_w;
      PWR_RID_BER_THRESH:       rdata_main = ber_thresh;
      PWR_RID_BER_TIMER:        rdata_main = ber_timer;
      PWR_RID_RA_STATUS:        rdata_main = ra_status_w;
      PWR_RID_PCS_TX_STATUS:    rdata_main = pcs_tx_status_w;
      PWR_RID_IRQ_CAUSE:        rdata_main[IRQ_W-1:0] = irq_cause;
      PWR_RID_IRQ_MASK:         rdata_main[IRQ_W-1:0] = irq_mask;
      PWR_RID_IRQ_STATUS:       rdata_main[IRQ_W-1:0] = irq_status;
      PWR_RID_TXQ_PREEMPT_MAP:  rdata_main = preempt;
      PWR_RID_TXQ_FREE_CELLS:   rdata_main[15:0] = sts_free_cells_i;
      PWR_RID_TXQ_FRAMES:       rdata_main[15:0] = q_frames_pad[16*idx_s2[2:0]+:16];
      PWR_RID_RX_DEFAULT_CLASS: rdata_main = dflt_class;
      PWR_RID_RX_PCP_MAP:       rdata_main = pcp_map;
      PWR_RID_RX_REASM_TIMEOUT: rdata_main = reasm_tmo;
      PWR_RID_RX_MCAST_HASH:    rdata_main = mcast[32*idx_s2[2:0]+:32];
      PWR_RID_RX_UCAST_LO:      rdata_main = ucast_lo[32*idx_s2+:32];
      PWR_RID_RX_UCAST_HI:      rdata_main = ucast_hi[32*idx_s2+:32];
      PWR_RID_RX_QBYTES:        rdata_main[19:0] = q_bytes_pad[20*idx_s2[2:0]+:20];
      PWR_RID_MM_CTRL:          rdata_main = mm_ctrl;
      PWR_RID_MM_VERIFY_TIME:   rdata_main = mm_vtime;
      PWR_RID_MM_STATUS: begin
        rdata_main[VG_REG_MM_STATUS_VERIFY_STATUS_LSB+:3] = sts_verify_i;
        rdata_main[VG_REG_MM_STATUS_TX_ACTIVE_LSB]        = sts_mm_tx_active_i;
      end
      PWR_RID_MM_MS_CYCLES:     rdata_main = ms_cycles;
      PWR_RID_MM_HOLD_ADV:      rdata_main[15:0] = sts_mm_hold_adv_ns_i;
      PWR_RID_MM_REL_ADV:       rdata_main[15:0] = sts_mm_rel_adv_ns_i;
      default:                  rdata_main = 32'd0;
    endcase
  end

  always @* begin : p_read_data
    rdata_d = rdata_main | rdata_q | rdata_ptp | rdata_tas | rdata_pm | rdata_fc | rdata_stat;
    if (!ren_s2) begin
      rdata_d = 32'd0;
    end
  end

  // ---- s3: response, held until the response crossing takes it ----
  always @* begin : p_rsp
    rsp_vld_d = rsp_vld_q;
    if (rsp_ready_i) begin
      rsp_vld_d = 1'b0;
    end
    if ((vld_s2 && !gcl_acc_s2 && !stat_acc_s2) || (gcl_wait_q && gcl_ack_i) || stat_done) begin
      rsp_vld_d = 1'b1;
    end
  end

  always @(posedge clk_core_i or negedge rst_core_ni) begin : p_rsp_q
    if (!rst_core_ni) begin
      rsp_vld_q <= 1'b0;
    end else begin
      rsp_vld_q <= rsp_vld_d;
    end
  end

  always @(posedge clk_core_i) begin : p_rsp_data_q
    if (vld_s2 && !gcl_acc_s2 && !stat_acc_s2) begin
      rsp_rdata_q <= rdata_d;
      rsp_err_q   <= err_s2;
    end else if (gcl_wait_q && gcl_ack_i) begin
      rsp_rdata_q <= wr_s1_q ? 32'd0 : gcl_rdata_i;
      rsp_err_q   <= 1'b0;
    end else if (stat_done) begin
      rsp_rdata_q <= stat_win_rdata;
      rsp_err_q   <= 1'b0;
    end
  end

  assign rsp_valid_o         = rsp_vld_q;
  assign rsp_rdata_o         = rsp_rdata_q;
  assign rsp_err_o           = rsp_err_q;

  // ---- configuration outputs ----
  assign cfg_rate_25g_o      = cfg_rate_25g;
  assign cfg_tx_en_o         = mac_ctrl[VG_REG_MAC_CTRL_TX_EN_LSB];
  assign cfg_rx_en_o         = mac_ctrl[VG_REG_MAC_CTRL_RX_EN_LSB];
  assign cfg_fcs_strip_o     = mac_ctrl[VG_REG_MAC_CTRL_FCS_STRIP_LSB];
  assign cfg_pad_en_o        = mac_ctrl[VG_REG_MAC_CTRL_PAD_EN_LSB];
  assign cfg_promisc_o       = mac_ctrl[VG_REG_MAC_CTRL_PROMISC_LSB];
  assign cfg_bcast_en_o      = mac_ctrl[VG_REG_MAC_CTRL_BCAST_EN_LSB];
  assign cfg_deliver_bad_o   = mac_ctrl[VG_REG_MAC_CTRL_DELIVER_BAD_LSB];
  assign cfg_len_chk_drop_o  = mac_ctrl[VG_REG_MAC_CTRL_LEN_CHK_DROP_LSB];
  assign cfg_mac_addr_o      = {mac_addr_hi[15:0], mac_addr_lo};
  assign cfg_max_frame_len_o = max_len[VG_REG_MAX_FRAME_LEN_LEN_LSB+:14];
  assign cfg_ipg_bytes_o     = ipg[VG_REG_TX_IPG_IPG_LSB+:5];
  assign cfg_pcs_loopback_o  = pcs_ctrl[VG_REG_PCS_CTRL_LOOPBACK_LSB];
  assign cfg_test_pattern_o  = pcs_ctrl[VG_REG_PCS_CTRL_TEST_PATTERN_LSB];
  assign cfg_preempt_map_o   = preempt[NC-1:0];
  assign cfg_pmac_en_o       = mm_ctrl[VG_REG_MM_CTRL_PMAC_EN_LSB];
  assign cfg_preempt_en_o    = mm_ctrl[VG_REG_MM_CTRL_TX_EN_LSB];
  assign cfg_verify_en_o     = mm_ctrl[VG_REG_MM_CTRL_VERIFY_EN_LSB];
  assign cfg_add_frag_o      = mm_ctrl[VG_REG_MM_CTRL_ADD_FRAG_LSB+:2];
  assign cfg_verify_time_o   = mm_vtime[VG_REG_MM_VERIFY_TIME_TIME_LSB+:16];
  assign cfg_mm_hold_o       = mm_ctrl[VG_REG_MM_CTRL_HOLD_LSB];
  assign cfg_mm_ms_cycles_o  = ms_cycles[VG_REG_MM_MS_CYCLES_CYCLES_LSB+:20];
  assign cfg_default_class_o = dflt_class[VG_REG_RX_DEFAULT_CLASS_CLASS_LSB+:3];
  assign cfg_pcp_map_o       = pcp_map[VG_REG_RX_PCP_MAP_MAP_LSB+:24];
  assign cfg_rx_reasm_tmo_o  = reasm_tmo[VG_REG_RX_REASM_TIMEOUT_UNITS_LSB+:16];
  assign cfg_mcast_hash_o    = mcast;

  genvar g;
  generate
    for (g = 0; g < NUCAST; g = g + 1) begin : g_ucast
      assign cfg_ucast_addr_o[48*g+:48] = {
        ucast_hi[32*g+VG_REG_RX_UCAST_HI_ADDR_LSB+:16],
        ucast_lo[32*g+VG_REG_RX_UCAST_LO_ADDR_LSB+:32]
      };
      assign cfg_ucast_valid_o[g] = ucast_hi[32*g+VG_REG_RX_UCAST_HI_VALID_LSB];
    end
  endgenerate

endmodule
`resetall
