// One case of the error-tail test: two frames of the store-and-forward class B and one
// frame of the cut-through class A (above B: A opens while the first B frame is on the
// line and goes before the second, which waits behind it) that the host aborts while it
// is on the line; the classes are drawn with the first case and fixed for the others
// through a_fix and b_fix. b1_len (200..215, swept by the test through b1_fix) sets the
// start lane of the frame after it; b2_len is 60..100; a_len (400..1600) and the abort
// kind: a running length over the class limit (a_len above it) or a TKEEP hole in one of
// A's last beats.
// post_randomize gives the host beat before which the host waits until A is on the line
// (hold_beat, at most hold_bytes into A) and the beat with the hole (hole_beat, -1 for a
// length abort), both as beat indices of host_bytes octets.
class vg_test_ct_err_tail_item;
  // knobs, set before randomize
  int host_bytes = 16;
  int limit = 1514;  // MAX_FRAME_LEN - 4: octets without FCS
  int b1_fix = -1;  // b1_len when not negative
  int hold_bytes = 512;
  int num_classes = 8;
  int a_fix = -1;
  int b_fix = -1;

  rand int unsigned b1_len;
  rand int unsigned b2_len;
  rand int unsigned a_len;
  rand int unsigned a_cls;
  rand int unsigned b_cls;
  rand bit by_len;
  rand int unsigned hole_sel;

  int hold_beat;
  int hole_beat;

  constraint c_cls {
    a_cls < num_classes;
    b_cls < a_cls;
    (a_fix >= 0) -> a_cls == a_fix;
    (b_fix >= 0) -> b_cls == b_fix;
  }
  constraint c_b {
    b1_len inside {[200 : 215]};
    (b1_fix >= 0) -> b1_len == b1_fix;
    b2_len inside {[60 : 100]};
  }
  constraint c_a {
    by_len dist {
      1 :/ 1,
      0 :/ 2
    };
    by_len -> a_len inside {[limit + 1 : 1600]};
    !by_len -> a_len inside {[400 : limit]};
    hole_sel < 1024;
  }

  function void post_randomize();
    int nb = (a_len + host_bytes - 1) / host_bytes;
    int lo;
    hold_beat = hold_bytes / host_bytes;
    if (hold_beat > nb - 1) hold_beat = nb - 1;
    // the hole in the last quarter of the frame, at or after the hold
    lo = nb - nb / 4;
    if (lo < hold_beat) lo = hold_beat;
    hole_beat = by_len ? -1 : lo + int'(hole_sel) % (nb - lo);
  endfunction
endclass
