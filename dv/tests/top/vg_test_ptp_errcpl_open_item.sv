// One round of the open-frame discard test: the length of the class-0 cut-through frame
// that requests a time stamp (200..400 octets), the beat with its TKEEP hole (after the
// frame's first 32-byte word, so the frame has opened; drawn over the frame's later
// beats), and whether a good requesting class-0 frame of 60..400 octets follows it.
class vg_test_ptp_errcpl_open_item;
  // knobs, set before randomize
  int host_bytes = 16;

  rand int unsigned len;
  rand int unsigned hole_sel;
  rand bit good_after;
  rand int unsigned good_len;

  int hole_beat;

  constraint c_len {
    len inside {[200 : 400]};
    good_len inside {[60 : 400]};
    hole_sel < 1024;
  }

  function void post_randomize();
    int first = 32 / host_bytes;  // beats of the first word
    int nb = (len + host_bytes - 1) / host_bytes;
    hole_beat = first + int'(hole_sel) % (nb - first);
  endfunction
endclass
