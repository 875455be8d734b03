// txfr_pkg: classes of the TX framer unit test (one class per included file). Expected
// line octets, gaps and counters come from the model in this folder, written from the TX
// framer sections of the architecture specification and the TX framer unit page; the FCS
// from zlib's crc32 (DPI-C, through rxmac_pkg). The loopback test adds the RX MAC model.
package txfr_pkg;
  import rxmac_pkg::*;
  // MAC merge reference model (dv/model)
  `include "vg_mpacket.sv"
  `include "vg_mm_model.sv"
  `include "txfr_line_frame.svh"
  `include "txfr_frame.svh"
  `include "txfr_driver.svh"
  `include "txfr_monitor.svh"
  `include "txfr_scoreboard.svh"
  `include "txfr_test_base.svh"
  `include "txfr_test_basic.svh"
  `include "txfr_test_nopad.svh"
  `include "txfr_test_err.svh"
  `include "txfr_test_ipg.svh"
  `include "txfr_test_linerate.svh"
  `include "txfr_test_fault.svh"
  `include "txfr_test_txen.svh"
  `include "txfr_test_reset.svh"
  `include "txfr_test_loopback.svh"
  `include "txfr_test_txmm.svh"
  `include "txfr_test_mpkt_frame.svh"
  `include "txfr_test_mpkt_drv.svh"
  `include "txfr_test_mpkt.svh"
  `include "txfr_os_time.svh"
  `include "txfr_os_frame.svh"
  `include "txfr_test_onestep.svh"
  `include "txfr_os_mpkt_frame.svh"
  `include "txfr_test_onestep_mpkt.svh"
endpackage
