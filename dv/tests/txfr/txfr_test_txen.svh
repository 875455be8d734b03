// txfr_test_txen: cfg_tx_en_i does not hold frames at the framer (MAC_CTRL.TX_EN holds them
// at the TX MAC merge's inputs): low from reset, and low again from 50 cycles into a long
// frame for 600 cycles, the framer still starts every frame it is handed at its start slot,
// as with it high: the exact /S/ placement of the deficit idle count is checked for every
// frame, frames start on the line inside both low windows, and nothing is discarded.
class txfr_test_txen extends txfr_test_base;
  function new(string name, virtual txfr_if vif);
    super.new(name, vif);
  endfunction

  longint off_t[2];
  longint on_t[2];
  txfr_frame longf;

  task stimulus();
    drv.gap_max = 0;
    vif.tx_en   = 1'b0;
    off_t[0]    = vif.cyc;
    for (int i = 0; i < 10; i++) send(frame(1 + ($urandom % 200)));
    cycles(300);
    vif.tx_en = 1'b1;
    on_t[0]   = vif.cyc;
    for (int i = 0; i < 20; i++) send(frame(1 + ($urandom % 300)));
    longf = frame(1500);
    send(longf);
    for (int i = 0; i < 40; i++) send(frame(1 + ($urandom % 300)));
    while (longf.sof_cyc < 0) cycles(1);
    cycles(50);
    vif.tx_en = 1'b0;
    off_t[1]  = vif.cyc;
    cycles(600);
    vif.tx_en = 1'b1;
    on_t[1]   = vif.cyc;
  endtask

  function void extra_checks();
    for (int k = 0; k < 2; k++) begin
      int n = 0;
      foreach (drv.sent[i]) begin
        txfr_frame f = drv.sent[i];
        if (f.line != null && f.line.s_pos / 8 >= off_t[k] + 5 && f.line.s_pos / 8 <= on_t[k])
          n++;
      end
      $display("%s: %0d frames started while cfg_tx_en_i was low (cycles %0d..%0d)", name, n,
               off_t[k], on_t[k]);
      if (n == 0)
        error($sformatf("no frame started while cfg_tx_en_i was low (cycles %0d..%0d)", off_t[k],
                        on_t[k]));
    end
    if (longf.line == null) error("the long frame was not sent");
  endfunction
endclass
