// stat_pkg: classes of the statistics unit tests (one class per included file). The
// expected counters come from the model in this folder, written from the counting rules
// of the unit page, never from the RTL.
package stat_pkg;
  `include "stat_rec.svh"
  `include "stat_model.svh"
  `include "stat_traffic.svh"
  `include "stat_test_base.svh"
  `include "stat_test_rate.svh"
  `include "stat_test_clear.svh"
  `include "stat_test_snap_read.svh"
  `include "stat_test_port_evt.svh"
endpackage
