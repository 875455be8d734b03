// txmm_if: signals of vg_txmm_top for the class-based unit test (ports of "TX MAC merge"
// in the architecture specification, with the preemption ports of "Interfaces of the TSN
// features"). cyc counts rising core clock edges; the bench drives at the falling edge.
interface txmm_if;
  logic          clk;
  logic          rst_n;
  // express (e) and preemptable (p) input streams, the queue manager's engines
  logic          e_valid;
  logic          e_ready;
  logic   [63:0] e_data;
  logic   [ 3:0] e_bytes;
  logic          e_sof;
  logic          e_eof;
  logic   [ 2:0] e_cls;
  logic   [13:0] e_len;
  logic          p_valid;
  logic          p_ready;
  logic   [63:0] p_data;
  logic   [ 3:0] p_bytes;
  logic          p_sof;
  logic          p_eof;
  logic   [ 2:0] p_cls;
  logic   [13:0] p_len;
  // output stream to the framer
  logic          mac_valid;
  logic          mac_ready;
  logic   [63:0] mac_data;
  logic   [ 3:0] mac_bytes;
  logic          mac_sof;
  logic          mac_eof;
  logic   [ 2:0] mac_cls;
  logic          mac_err;
  logic   [ 2:0] mac_kind;
  logic   [ 1:0] mac_smd_idx;
  logic   [ 1:0] mac_frag_cnt;
  logic          mac_final;
  // configuration and control
  logic          pmac_en;
  logic          preempt_en;
  logic          verify_en;
  logic   [ 1:0] add_frag;
  logic   [15:0] verify_time;
  logic   [19:0] ms_cycles;
  logic          hold_req;
  logic          cfg_tx_en;  // MAC_CTRL.TX_EN (level)
  logic   [ 7:0] fc_pause;  // class pause from the RX MAC (level)
  logic          rx_verify;
  logic          rx_respond;
  logic          link_ok;
  logic          rate_25g;
  // status and counters
  logic   [ 2:0] sts_verify;
  logic          sts_tx_active;
  logic   [31:0] cnt_frag_tx;
  logic   [31:0] cnt_hold;
  logic          evt_verify_done;
  logic          evt_verify_restart;
  // to the selector: preemptable frame in progress, yield octets, active, hold/release advance
  logic          pre_busy;
  logic   [13:0] pre_yield;
  logic          preempt_active;
  logic   [ 7:0] hold_adv_cyc;
  logic   [ 7:0] rel_adv_cyc;
  logic   [15:0] hold_adv_ns;
  logic   [15:0] rel_adv_ns;
  // flow control: PAUSE/PFC generator configuration, triggers and status
  logic          fc_tx_en;
  logic          fc_tx_mode;
  logic  [127:0] fc_quanta;
  logic   [15:0] fc_refresh;
  logic  [127:0] fc_xoff_cells;
  logic  [127:0] fc_xon_cells;
  logic   [23:0] pcp_map;
  logic   [47:0] mac_addr;
  logic          fc_sw_req;
  logic   [ 7:0] fc_sw_vector;
  logic  [127:0] rx_q_cells;
  logic          fc_pending;
  logic   [ 7:0] fc_xoff;
  longint        cyc;
endinterface
