// rxmac_pkg: classes of the RX MAC unit test (one class per included file). The expected
// frames come from rxmac_model, written from the RX MAC sections of the architecture
// specification and the RX MAC unit page; the FCS reference is zlib's crc32 (DPI-C).
package rxmac_pkg;
  import "DPI-C" function int unsigned vg_zlib_crc32_u64(
    input int unsigned     crc,
    input longint unsigned data,
    input int              nbytes
  );
  `include "rxmac_crc.svh"
  `include "rxmac_frame.svh"
  `include "rxmac_rx_frame.svh"
  `include "rxmac_driver.svh"
  `include "rxmac_monitor.svh"
  `include "rxmac_model.svh"
  `include "rxmac_scoreboard.svh"
  `include "rxmac_test_base.svh"
  `include "rxmac_test_good.svh"
  `include "rxmac_test_errors.svh"
  `include "rxmac_test_oversize.svh"
  `include "rxmac_test_jabber.svh"
  `include "rxmac_test_strip.svh"
  `include "rxmac_test_rxen.svh"
  `include "rxmac_test_reset.svh"
  `include "rxmac_test_fc.svh"
  `include "rxmac_test_lencheck.svh"
endpackage
