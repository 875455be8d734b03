// One host frame of the short-frame strict-priority test: its length (host octets without
// FCS, len_min..len_max: 1..64 for the random rounds, 60 for the directed one) and, once
// per round, the two classes of the round (hi above lo; fixed through hi_fix and lo_fix
// where set).
class vg_test_prio_short_item;
  // knobs, set before randomize
  int len_min = 1;
  int len_max = 64;
  int num_classes = 8;
  int hi_fix = -1;
  int lo_fix = -1;

  rand int unsigned len;
  rand int unsigned hi;
  rand int unsigned lo;

  constraint c_len {
    len >= len_min;
    len <= len_max;
  }
  constraint c_cls {
    hi < num_classes;
    lo < hi;
    (hi_fix >= 0) -> hi == hi_fix;
    (lo_fix >= 0) -> lo == lo_fix;
  }
endclass
