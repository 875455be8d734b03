// One host TX frame of a MAC control frame trial: length 60..200 (octets without the FCS)
// and class, spread from plain random bit vectors in post_randomize (see
// vg_fc_ctrl_pause_item).
class vg_fc_ctrl_host_item;
  int unsigned n_classes = 8;
  rand bit [15:0] r_len;
  rand bit [15:0] r_cls;
  int unsigned len;
  int unsigned cls;

  function void post_randomize();
    len = 60 + int'(r_len) % 141;
    cls = int'(r_cls) % n_classes;
  endfunction
endclass
