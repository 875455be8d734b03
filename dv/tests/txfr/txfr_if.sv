// txfr_if: signals of vg_txfr_top for the class-based unit test. cyc counts rising edges of
// the core clock. The testbench drives inputs and samples outputs at the falling edge.
interface txfr_if;
  logic          clk;
  logic          rst_n;
  // frame stream from the MAC merge
  logic          mac_valid;
  logic          mac_ready;
  logic   [63:0] mac_data;
  logic   [ 3:0] mac_bytes;
  logic          mac_sof;
  logic          mac_eof;
  logic   [ 2:0] mac_cls;
  logic          mac_tsreq;
  logic   [ 7:0] mac_tsid;
  logic   [13:0] mac_len;
  logic          mac_err;
  logic   [ 2:0] mac_kind;
  logic   [ 1:0] mac_smd_idx;
  logic   [ 1:0] mac_frag_cnt;
  logic          mac_final;
  // XGMII out
  logic   [63:0] txd;
  logic   [ 7:0] txc;
  // configuration and reconciliation sublayer requests
  logic          tx_en;
  logic          pad_en;
  logic   [ 4:0] ipg;
  logic          rs_rf;
  logic          rs_idle;
  logic          onestep_en;
  logic   [ 7:0] fc_pause;  // class pause (level)
  // early start-of-frame event and the egress time the bench returns for it (one-step)
  logic          evt_sof;
  logic          sof_off4;
  logic          time_valid;
  logic   [47:0] time_sec;
  logic   [29:0] time_ns;
  logic   [15:0] time_frac;
  // counters
  logic   [31:0] cnt_frames;
  logic   [31:0] cnt_bytes;
  logic   [31:0] cnt_drop;
  longint        cyc;
endinterface
