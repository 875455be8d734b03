// pwr_ctl_item: one stretch of clock-gate controller stimulus: its length, the units that
// are busy in it (each for a random part of it), the wake sources, and a register access
// that may change the configuration (PWR_IDLE_CYCLES, PWR_FORCE_ON, PWR_CTRL.GATE_EN) with
// the units it wakes (every unit for a write, one or none for a read), the schedule wake
// letting the selector sleep from a point on, and rate adapter idle-column events.
class pwr_ctl_item;
  rand int unsigned len;
  rand bit    [6:0] busy;
  rand int unsigned busy_len;
  rand bit          wake_host;
  rand bit          wake_rx;
  rand bit          wake_fault;
  rand bit          wake_qsc;
  rand int unsigned wake_len;
  rand bit          reg_acc;
  rand bit          cfg_change;
  rand bit    [5:0] idle_cycles;
  rand bit    [6:0] force_on;
  rand bit          gate_en;
  rand bit    [6:0] reg_units;
  rand bit          sched_sleep;
  rand int unsigned sleep_at;
  rand bit          ra_evt;

  constraint c_len {
    len inside {[1 : 120]};
    busy_len inside {[1 : 30]};
    wake_len inside {[1 : 12]};
  }
  constraint c_busy {busy dist {7'd0 :/ 5, [7'd1 : 7'd127] :/ 5};}
  constraint c_wake {
    wake_host dist {0 :/ 9, 1 :/ 1};
    wake_rx dist {0 :/ 9, 1 :/ 1};
    wake_fault dist {0 :/ 19, 1 :/ 1};
    wake_qsc dist {0 :/ 19, 1 :/ 1};
    reg_acc dist {0 :/ 4, 1 :/ 1};
  }
  constraint c_units {
    reg_units dist {7'h7F :/ 6, 7'h40 :/ 2, 7'h02 :/ 1, 7'h00 :/ 2};
    sched_sleep dist {0 :/ 2, 1 :/ 1};
    sleep_at inside {[0 : 60]};
    ra_evt dist {0 :/ 3, 1 :/ 1};
  }
  // a configuration change always comes with a register access (it is one): post_randomize
  constraint c_cfg {
    cfg_change dist {0 :/ 4, 1 :/ 1};
    idle_cycles dist {6'd0 :/ 1, [6'd1 : 6'd8] :/ 4, [6'd9 : 6'd56] :/ 4, [6'd57 : 6'd63] :/ 1};
    force_on dist {7'd0 :/ 6, [7'd1 : 7'd127] :/ 1};
    gate_en dist {1 :/ 9, 0 :/ 1};
  }

  function void post_randomize();
    if (cfg_change) begin
      reg_acc   = 1'b1;
      reg_units = 7'h7F;  // a write
    end
  endfunction
endclass
