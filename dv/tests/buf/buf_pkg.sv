// buf_pkg: classes of the shared packet buffer unit test (one class per included file).
// The expected words, cell counts and queue states come from buf_model, written from the
// shared packet buffer sections of the architecture specification, never from the RTL.
package buf_pkg;
  `include "buf_cfg.svh"
  `include "buf_frame.svh"
  `include "buf_model.svh"
  `include "buf_writer.svh"
  `include "buf_reader.svh"
  `include "buf_test_base.svh"
  `include "buf_test_random.svh"
  `include "buf_test_full.svh"
  `include "buf_test_quota.svh"
  `include "buf_test_reset.svh"
  `include "buf_test_abort.svh"
  `include "buf_test_pace.svh"
  `include "buf_test_stream.svh"
  `include "buf_test_factory.svh"
endpackage
