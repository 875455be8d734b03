// txsel_if: signals of the transmission selector unit test (vg_txsel_top, gateway
// parameters at 25G). The testbench top drives the clock, the cycle count and the PTP time
// (now_ps: picoseconds, cyc_ps per core cycle from t0_ps, which a test may move); cyc_ps is
// 2560 at 25G and 6400 at 10G (+rate10g), 8 line octets per core cycle at both.
interface txsel_if;
  localparam int NC = 8;
  localparam int NS = 4;
  logic              clk;
  logic              rst_n;
  longint            cyc;
  longint            t0_ps;
  longint            now_ps;
  longint            cyc_ps;
  int                nc;  // the selector's NUM_CLASSES, GCL_DEPTH and NUM_SHAPERS
  int                gcl_depth;
  int                ns;
  logic              line_25g;
  // queue status and dequeue
  logic [    NC-1:0] q_nonempty;
  logic [ NC*14-1:0] q_head_len;
  logic              cfg_tx_en;
  logic [    NC-1:0] cfg_preempt_map;
  logic [       4:0] cfg_ipg_bytes;
  logic [      47:0] ptp_sec;
  logic [      29:0] ptp_ns;
  logic              ptp_step;
  logic [    NC-1:0] pause;
  logic              deq_e_valid;
  logic              deq_e_ready;
  logic [       2:0] deq_e_class;
  logic              deq_p_valid;
  logic              deq_p_ready;
  logic [       2:0] deq_p_class;
  logic              hold;
  // line (the framer's input): one beat per cycle of a frame on the modelled line
  logic              line_beat;
  logic              line_sof;
  logic              line_eof;
  logic [       2:0] line_cls;
  // scheduled traffic configuration and status
  logic              cfg_tas_en;
  logic              cfg_tas_change;
  logic [      47:0] cfg_tas_base_sec;
  logic [      29:0] cfg_tas_base_ns;
  logic [      29:0] cfg_tas_cycle;
  logic [      29:0] cfg_tas_ext;
  logic [       8:0] cfg_tas_len;
  logic              sts_tas_pending;
  logic              sts_tas_oper_en;
  logic [    NC-1:0] sts_tas_gates;  // classes at or above nc read as open
  logic [       8:0] sts_tas_oper_len;
  logic [      47:0] sts_tas_change_sec;
  logic [      29:0] sts_tas_change_ns;
  logic [      31:0] cnt_tas_change_err;
  logic [      31:0] cnt_tas_overrun;
  logic              evt_gcl_switch;
  logic              evt_tas_restep;
  logic              evt_tas_overrun;
  // list window
  logic              gcl_req;
  logic              gcl_write;
  logic              gcl_oper;
  logic [       7:0] gcl_idx;
  logic              gcl_word;
  logic [      31:0] gcl_wdata;
  logic [       3:0] gcl_wstrb;  // PSTRB of a window write
  logic              gcl_ack;
  logic [      31:0] gcl_rdata;
  // shapers
  logic [ NS*32-1:0] cfg_cbs_idle;
  logic [ NS*32-1:0] cfg_cbs_hi;
  logic [ NS*32-1:0] cfg_cbs_lo;
  logic [    NS-1:0] cfg_cbs_en;
  logic [  NS*3-1:0] cfg_cbs_class;
  // MAC merge status (driven by the test's line model) and the taprio statistics events
  logic              mm_pre_busy;
  logic [      13:0] mm_pre_yield_octets;
  logic              mm_preempt_active;
  logic [       7:0] mm_hold_adv_cycles;
  logic [       7:0] mm_rel_adv_cycles;
  logic [       2:0] line_kind;
  logic              stat_ovr_valid;
  logic [       2:0] stat_ovr_class;
endinterface
