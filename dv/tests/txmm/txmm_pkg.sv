// txmm_pkg: classes of the TX MAC merge unit test (one class per included file). Expected
// behaviour comes from the MAC merge reference model (dv/model) and the TX MAC merge
// sections of the architecture specification, never from the RTL; CRCs (model helpers)
// from zlib's crc32 through DPI-C.
package txmm_pkg;
  import "DPI-C" function int unsigned vg_zlib_crc32_u64(
    input int unsigned     crc,
    input longint unsigned data,
    input int              nbytes
  );
  `include "vg_mpacket.sv"
  `include "vg_mm_model.sv"
  `include "txmm_frame.svh"
  `include "txmm_out.svh"
  `include "txmm_src.svh"
  `include "txmm_checker.svh"
  `include "txmm_sink.svh"
  `include "txmm_test_base.svh"
  `include "txmm_test_merge.svh"
  `include "txmm_test_points.svh"
  `include "txmm_test_hold.svh"
  `include "txmm_test_verify.svh"
  `include "txmm_test_fc.svh"
  `include "txmm_test_link_flap.svh"
  `include "txmm_test_adv.svh"
  `include "txmm_test_txen.svh"
  `include "txmm_factory.svh"
endpackage
