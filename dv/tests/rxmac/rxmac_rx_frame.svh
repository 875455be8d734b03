// rxmac_rx_frame: one frame as observed on the RX MAC output stream.
class rxmac_rx_frame;
  byte unsigned data[$];
  int len;
  bit [8:0] stat;
  // the eof beat's cycle and the flow control outputs with it
  longint eof_cyc;
  bit drop;
  bit stat_ctrl;
  bit stat_pause;
  bit stat_unsup;
  longint sof_cyc;
  int seg;
endclass

// rxmac_rec: one RX frame record to the statistics unit as observed.
class rxmac_rec;
  int len;
  bit [13:0] flags;
  int seg;
endclass
