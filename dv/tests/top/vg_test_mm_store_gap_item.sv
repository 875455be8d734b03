// One host frame of the stored-frame gap test: the test's list gives its class and a base
// length; the item draws the length within jitter octets of it (jitter 0: the list's own
// length), the host cycles with TVALID low before the frame (0 for half of the frames,
// else 1..gap_max) and the kind of destination (0 table unicast, 1 joined multicast, 2
// broadcast: every kind the filter accepts).
class vg_test_mm_store_gap_item;
  // knobs, set before randomize
  int base_len = 64;
  int jitter = 0;
  int max_len = 1514;
  int gap_max = 0;

  rand int unsigned len;
  rand int unsigned kind;
  rand int unsigned gap;
  rand int unsigned gap_sel;

  constraint c_len {
    len + jitter >= base_len;
    len <= base_len + jitter;
    len >= 46;
    len <= max_len;
  }
  constraint c_kind {kind < 3;}
  constraint c_gap {
    gap <= gap_max;
    gap_sel < 100;
    (gap_sel < 50) -> gap == 0;
    (gap_sel >= 50 && gap_max > 0) -> gap >= 1;
  }
endclass
