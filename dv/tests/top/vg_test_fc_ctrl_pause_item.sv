// One trial of the MAC control frame under a received pause: the core cycles from the
// trial's first host frame to MAC_CTRL.TX_EN = 0, from there to the far end's PAUSE frame,
// from that frame's end to MAC_CTRL.TX_EN = 1, and from there to the command (FC_CMD.SEND,
// or the restart of verification in the MAC merge phase). The random fields are plain bit
// vectors, spread over their ranges in post_randomize: Verilator's solver gives clustered
// values for several range constraints solved together.
class vg_fc_ctrl_pause_item;
  rand bit [15:0] r_off;
  rand bit [15:0] r_lead;
  rand bit [15:0] r_on;
  rand bit [15:0] r_cmd;
  int unsigned txen_off_at;  // first host frame to TX_EN = 0: 300..500
  int unsigned pause_lead;  // TX_EN = 0 to the PAUSE frame: 20..300
  // the PAUSE frame's end to TX_EN = 1: 400..800, at least 200 cycles past the longest
  // reaction time and at least 1500 before the pause ends
  int unsigned txen_on_at;
  int unsigned cmd_at;  // TX_EN = 1 to the command: 100..300

  function void post_randomize();
    txen_off_at = 300 + int'(r_off) % 201;
    pause_lead  = 20 + int'(r_lead) % 281;
    txen_on_at  = 400 + int'(r_on) % 401;
    cmd_at      = 100 + int'(r_cmd) % 201;
  endfunction
endclass
