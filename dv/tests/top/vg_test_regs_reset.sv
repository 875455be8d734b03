// Reset values of every register and write strobes in the gate control list window.
// Reset: from random initial state, every entry of every register reads, in each field to
// which the register map gives a reset value, that value (the map's table, generated into
// vg_reg_table.svh, with vg_reg_reset_bits for the fields that have one: status whose
// reset is given as "-" follows the hardware and is not compared), status and counters
// included (TAS_CHANGE_NS, _SEC_LO and _SEC_HI read 0 until the first ConfigChange); the
// IRQ_CAUSE bits that mark a change of the line state are left out, since the PCS sets
// them as it leaves reset without block lock. A ConfigChange then loads TAS_CHANGE_* with
// a change time (the schedule model's, from the base time); a second reset must bring
// every register back to its reset value. Strobes ("PSTRB selects the bytes a write
// changes", for every writable register, the list window included): TAS_GCL_GATES holding
// 0x023 and written 0x57622123 with PSTRB 0001 reads 0x023; on random entries each of the
// 16 strobes on TAS_GCL_GATES (GATES in lane 0 and OP in lane 1, each of one lane: no
// error, the selected lanes written) and on TAS_GCL_TIME (NS spans four lanes: a partial
// strobe answers PSLVERR and changes nothing, no strobe changes nothing). Runs as
// top_gw10_regs_reset and top_sp10_regs_reset.
class vg_regs_reset_item;
  rand int unsigned entry;
  rand bit [9:0] gates_old;
  rand bit [31:0] gates_wr;
  rand bit [29:0] time_old;
  rand bit [31:0] time_wr;
  rand int unsigned base_sec;
  rand int unsigned base_ns;
  rand int unsigned cycle_ns;
  int unsigned depth = 8;

  constraint c_entry {entry < depth;}
  constraint c_time {time_old inside {[1 : 999_999_999]};}
  constraint c_base {
    base_sec inside {[2 : 1000]};
    base_ns inside {[1 : 999_999_999]};
    cycle_ns inside {[1000 : 1_000_000]};
  }
endclass

class vg_test_regs_reset extends vg_test_regs;
  int n_reset_checked = 0;

  function new(string n);
    super.new(n);
  endfunction

  static function bit [31:0] lanes(bit [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  // Every built entry against its reset value in the fields the map gives one for.
  task check_all_reset(string when);
    bit [31:0] v;
    int bad = 0;
    foreach (regs[i]) begin
      vg_reg_desc_t r = regs[i];
      bit [31:0] m = vg_reg_reset_bits(r.name) & r.fields;
      // the causes that mark a change of the line state (block lock, hi_ber, link fault,
      // the RX clock): the PCS leaves reset without lock, in local fault, and sets them at
      // once
      if (r.name == "IRQ_CAUSE")
        m &= ~((32'h1 << F_IRQ_CAUSE_LOCK_CHANGE) | (32'h1 << F_IRQ_CAUSE_HI_BER) |
               (32'h1 << F_IRQ_CAUSE_LINK_FAULT) | (32'h1 << F_IRQ_CAUSE_RX_CLK_LOSS));
      for (int e = 0; e < r.count; e++) begin
        acc(0, entry(r, e), 0, 0, v);
        n_reset_checked++;
        if ((v & m) != (r.reset & m)) begin
          bad++;
          error($sformatf("%s: %s = %08h, reset value %08h in bits %08h", when, ename(r, e), v,
                          r.reset & m, m));
        end
      end
    end
    $display("[%0t] %s: %s, every register entry read, %0d differ from the reset value",
             $realtime, name, when, bad);
  endtask

  // A ConfigChange with a base time in the future: TAS_CHANGE_* show the change time.
  task config_change(vg_regs_reset_item it);
    bit [31:0] v;
    vg_tas_model tas = new();
    bit [7:0] g[$] = '{8'((1 << num_classes) - 1)};
    bit [1:0] o[$] = '{2'd0};
    longint iv[$] = '{longint'(it.cycle_ns)};
    longint base = longint'(it.base_sec) * 64'd1_000_000_000 + longint'(it.base_ns);
    longint chg;
    acc(1, R_PTP_CTRL, 32'h1 << F_PTP_CTRL_EN, 0, v);
    acc(1, R_TAS_GCL_GATES, {22'd0, o[0], g[0]}, 0, v);
    acc(1, R_TAS_GCL_TIME, 32'(iv[0]), 0, v);
    acc(1, R_TAS_BASE_NS, it.base_ns, 0, v);
    acc(1, R_TAS_BASE_SEC_LO, it.base_sec, 0, v);
    acc(1, R_TAS_BASE_SEC_HI, 0, 0, v);
    acc(1, R_TAS_CYCLE_TIME, it.cycle_ns, 0, v);
    acc(1, R_TAS_LIST_LEN, 1, 0, v);
    acc(1, R_TAS_CTRL, 32'h1 << F_TAS_CTRL_ENABLE, 0, v);
    acc(1, R_TAS_CMD, 32'h1 << F_TAS_CMD_CONFIG_CHANGE, 0, v);
    // the PTP time is well below a second: the base time is the change time
    chg = tas.add(0, base, longint'(it.cycle_ns), 0, g, o, iv);
    wait_core(200);
    expect_val(R_TAS_CHANGE_NS, 32'(chg % 64'd1_000_000_000), "TAS_CHANGE_NS after ConfigChange");
    expect_val(R_TAS_CHANGE_SEC_LO, 32'(chg / 64'd1_000_000_000),
               "TAS_CHANGE_SEC_LO after ConfigChange");
    expect_val(R_TAS_CHANGE_SEC_HI, 0, "TAS_CHANGE_SEC_HI after ConfigChange");
  endtask

  // TAS_GCL_GATES: value old, then data w with strobe s; GATES and OP are one-lane fields.
  task gates_strobe(int e, bit [9:0] old_v, bit [31:0] w, bit [3:0] s, string what);
    bit [15:0] a = R_TAS_GCL_GATES + 16'(8 * e);
    bit [31:0] v, exp;
    bit err;
    acc(1, a, {22'd0, old_v}, 0, v);
    env.apb.write_strb(a, w, s, err);
    exp = ({22'd0, old_v} & ~lanes(s)) | (w & lanes(s));
    exp &= 32'h3FF;
    if (err) error($sformatf("%s: PSLVERR on a PSTRB %4b write", what, s));
    acc(0, a, 0, 0, v);
    if (v != exp)
      error($sformatf("%s: TAS_GCL_GATES[%0d] holding %03h, written %08h with PSTRB %4b, reads %03h, expected %03h",
                      what, e, old_v, w, s, v, exp));
  endtask

  // TAS_GCL_TIME: NS spans four lanes; a partial strobe is refused and changes nothing.
  task time_strobe(int e, bit [29:0] old_v, bit [31:0] w, bit [3:0] s);
    bit [15:0] a = R_TAS_GCL_TIME + 16'(8 * e);
    bit [31:0] v, exp;
    bit err;
    bit partial = (s != 4'b0000) && (s != 4'b1111);
    acc(1, a, {2'd0, old_v}, 0, v);
    env.apb.write_strb(a, w, s, err);
    exp = (s == 4'b1111) ? (w & 32'h3FFF_FFFF) : {2'd0, old_v};
    if (err != partial)
      error($sformatf("TAS_GCL_TIME[%0d] written with PSTRB %4b: PSLVERR %0d, expected %0d", e, s,
                      err, partial));
    acc(0, a, 0, 0, v);
    if (v != exp)
      error($sformatf("TAS_GCL_TIME[%0d] holding %08h, written %08h with PSTRB %4b, reads %08h, expected %08h",
                      e, old_v, w, s, v, exp));
  endtask

  virtual task body();
    bit ok;
    int gcl_depth = 0;
    vg_regs_reset_item it = new();
    setup_table(ok);
    if (!ok) return;
    foreach (regs[i]) if (regs[i].name == "TAS_GCL_GATES") gcl_depth = regs[i].count;
    it.depth = gcl_depth;
    // 1. after the first reset from random initial state
    check_all_reset("after reset");
    // 2. a ConfigChange loads the change time; a reset clears it again
    if (!it.randomize()) error("vg_regs_reset_item randomize failed");
    config_change(it);
    reset_dut();
    wait_core(50);
    check_all_reset("after a ConfigChange and a second reset");
    // 3. write strobes in the list window: the case of the register page's rule first
    gates_strobe(0, 10'h023, 32'h5762_2123, 4'b0001, "entry 0");
    for (int k = 0; k < 6; k++) begin
      if (!it.randomize()) error("vg_regs_reset_item randomize failed");
      for (int s = 0; s < 16; s++) begin
        gates_strobe(int'(it.entry), it.gates_old, it.gates_wr, 4'(s), "random entry");
        time_strobe(int'(it.entry), it.time_old, it.time_wr, 4'(s));
      end
    end
    $display("[%0t] %s: %0d register reads against the reset values, %0d list strobe writes",
             $realtime, name, n_reset_checked, 1 + 6 * 16 * 2);
  endtask
endclass
