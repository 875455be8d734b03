// rxmac_if: signals of vg_rxmac_top for the class-based unit test. cyc counts rising edges
// of the core clock. The testbench drives inputs and samples outputs at the falling edge.
interface rxmac_if;
  logic          clk;
  logic          rst_n;
  // XGMII input (driven by the test driver, or by the TX framer in the loopback test)
  logic   [63:0] rxd;
  logic   [ 7:0] rxc;
  // configuration
  logic          rx_en;
  logic   [13:0] max_len;
  logic          strip;
  // frame stream out
  logic          rx_valid;
  logic   [63:0] rx_data;
  logic   [ 3:0] rx_bytes;
  logic          rx_sof;
  logic          rx_eof;
  logic   [13:0] rx_len;
  logic   [ 8:0] rx_stat;
  logic          rx_drop;
  // flow control: configuration and outputs of the MAC control decode
  logic          fc_rx_pause_en;
  logic   [ 7:0] fc_rx_pfc_en;
  logic   [23:0] fc_prio_class;
  logic          fc_ctrl_deliver;
  logic   [47:0] mac_addr;
  logic   [ 7:0] fc_pause;
  logic   [ 7:0] fc_paused;
  logic          evt_fc_pause;
  logic          stat_ctrl;
  logic          stat_pause;
  logic          stat_unsup;
  // RX frame record to the statistics unit
  logic          stat_rx_valid;
  logic   [13:0] stat_rx_len;
  logic   [13:0] stat_rx_flags;
  // counters
  logic   [31:0] cnt_ok;
  logic   [31:0] cnt_fcs;
  logic   [31:0] cnt_runt;
  logic   [31:0] cnt_over;
  logic   [31:0] cnt_phy;
  longint        cyc;
endinterface
