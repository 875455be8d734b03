// rxmac_test_mpkt_if: signals of vg_rxmac_top for the mPacket unit tests, with the MAC
// merge ports of the architecture specification ("Interfaces of the TSN features", RX
// MAC): cfg_pmac_en_i, rs_fault_i, rx_ctx_o, evt_rx_verify_o, evt_rx_respond_o and the
// four receive MAC merge counters. cyc counts rising core clock edges; the bench drives and
// samples at the falling edge.
interface rxmac_test_mpkt_if;
  logic          clk;
  logic          rst_n;
  logic   [63:0] rxd;
  logic   [ 7:0] rxc;
  logic          rx_en;
  logic   [13:0] max_len;
  logic          strip;
  logic          pmac_en;
  logic          rs_fault;
  logic          rx_valid;
  logic   [63:0] rx_data;
  logic   [ 3:0] rx_bytes;
  logic          rx_sof;
  logic          rx_eof;
  logic   [13:0] rx_len;
  logic   [ 8:0] rx_stat;
  logic          rx_ctx;
  logic          evt_verify;
  logic          evt_respond;
  logic   [31:0] cnt_ok;
  logic   [31:0] cnt_fcs;
  logic   [31:0] cnt_runt;
  logic   [31:0] cnt_over;
  logic   [31:0] cnt_phy;
  logic   [31:0] cnt_assy_err;
  logic   [31:0] cnt_smd_err;
  logic   [31:0] cnt_assy_ok;
  logic   [31:0] cnt_frag_rx;
  // reassembly time-out and quiesce close
  logic   [15:0] reasm_tmo;
  logic          reasm_close;
  logic   [31:0] cnt_reasm_tmo;
  // RX frame record to the statistics unit
  logic          stat_valid;
  logic   [13:0] stat_len;
  logic   [14:0] stat_flags;
  longint        last_reasm_cyc;
  longint        cyc;
endinterface
