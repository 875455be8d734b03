// stat_if: every port of vg_stat_top, the core clock and a cycle counter. The test drives
// inputs and samples outputs on the falling clock edge.
interface stat_if;
  logic               clk;
  logic               rst_n;
  int unsigned        cyc;
  // configuration and commands
  logic               cfg_len_chk_drop;
  logic        [ 3:0] cfg_cor;
  logic               cmd_snapshot;
  logic               cmd_clear;
  // register window
  logic               stat_req;
  logic        [ 7:0] stat_idx;
  logic               stat_snap;
  logic               stat_ack;
  logic        [63:0] stat_rdata;
  // status
  logic               snap_busy;
  logic               clear_busy;
  logic               evt_snap;
  logic               idle;
  // records
  logic               tx_valid;
  logic        [13:0] tx_len;
  logic        [ 2:0] tx_cls;
  logic        [ 6:0] tx_flags;
  logic               rx_valid;
  logic        [13:0] rx_len;
  logic        [14:0] rx_flags;
  logic               rxq_valid;
  logic        [ 2:0] rxq_cls;
  logic        [13:0] rxq_len;
  logic        [ 1:0] rxq_reason;
  logic               txq_valid;
  logic        [ 2:0] txq_cls;
  logic        [ 2:0] txq_reason;
  // transmission overrun of a class (selector) and the port events [0] verification
  // restart, [1] reassembly closed, [2] schedule re-anchor
  logic               ovr_valid;
  logic        [ 2:0] ovr_cls;
  logic        [ 2:0] pevt;
  // events: [0] assembly error, [1] SMD error, [2] assembly OK, [3] fragment received,
  // [4] fragment sent, [5] hold, [6] idle inserted, [7] idle deleted
  logic        [ 7:0] evt;
  // PCS counts: errored blocks, bad sync headers, lock losses, hi_ber
  logic        [31:0] pcs_cnt [4];
endinterface
