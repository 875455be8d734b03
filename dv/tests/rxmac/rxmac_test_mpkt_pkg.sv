// rxmac_test_mpkt_pkg: classes of the RX MAC mPacket tests (one class per included file).
// Expected frames, events and MAC merge counters come from the MAC merge reference model
// (dv/model), CRCs from zlib's crc32 through DPI-C, never from the RTL.
package rxmac_test_mpkt_pkg;
  import "DPI-C" function int unsigned vg_zlib_crc32_u64(
    input int unsigned     crc,
    input longint unsigned data,
    input int              nbytes
  );
  `include "vg_mpacket.sv"
  `include "vg_mm_model.sv"
  `include "rxmac_test_mpkt_exp.svh"
  `include "rxmac_test_mpkt_drv.svh"
  `include "rxmac_test_mpkt_sb.svh"
  `include "rxmac_test_mpkt_mon.svh"
  `include "rxmac_test_mpkt_base.svh"
  `include "rxmac_test_mpkt_good.svh"
  `include "rxmac_test_mpkt_errors.svh"
  `include "rxmac_test_mpkt_verify.svh"
  `include "rxmac_test_mpkt_reasm.svh"
  `include "rxmac_test_mpkt_cutlen.svh"
  `include "rxmac_test_mpkt_factory.svh"
endpackage
