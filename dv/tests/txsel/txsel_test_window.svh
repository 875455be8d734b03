// txsel_test_window: register-side details of the selector (register map: "PSTRB selects
// the bytes a write changes"; TAS_CHANGE_NS, TAS_CHANGE_SEC_LO/HI reset 0). From a random
// initial state, the change time reads 0 after reset and before any ConfigChange, and the
// list window reads zero. Then the admin list is filled with whole-word writes and
// overwritten by writes with random data and random byte strobes (every strobe pattern,
// the empty one too) on both words of random entries; every entry read back must equal the
// bench's copy, in which a write changes only the bytes of its strobes (bits outside the
// fields read zero). The register page's example first: TAS_GCL_GATES holding 0x023,
// written 0x57622123 with PSTRB 0001, reads 0x023.
class txsel_test_window extends txsel_test_base;
  bit [31:0] shadow[2][$];  // [word][entry]: the list as the bench expects it

  function new(string name, virtual txsel_if vif);
    super.new(name, vif);
  endfunction

  // the field bits of each word: gates and operation [9:0], interval [29:0]
  static function bit [31:0] field_mask(bit word);
    return word ? 32'h3FFF_FFFF : 32'h0000_03FF;
  endfunction

  function void model_write(int idx, bit word, bit [31:0] wd, bit [3:0] strb);
    bit [31:0] m = '0;
    for (int b = 0; b < 4; b++) if (strb[b]) m[8*b+:8] = 8'hFF;
    m = m & field_mask(word);
    shadow[word][idx] = (shadow[word][idx] & ~m) | (wd & m);
  endfunction

  task write(int idx, bit word, bit [31:0] wd, bit [3:0] strb);
    bit [31:0] rd;
    gcl_access(1, 0, idx, word, wd, rd, strb);
    model_write(idx, word, wd, strb);
  endtask

  task check(int idx, bit word, string what);
    bit [31:0] rd;
    gcl_access(0, 0, idx, word, 0, rd);
    if (rd != shadow[word][idx])
      error($sformatf("%s: entry %0d %s reads %08h, expected %08h", what, idx,
                      word ? "TIME" : "GATES", rd, shadow[word][idx]));
  endtask

  virtual task body();
    int        n = vif.gcl_depth;
    int        idx;
    bit        word;
    bit [31:0] wd;
    bit [ 3:0] strb;
    int        strb_seen[16];
    // change time after reset, before any ConfigChange
    cycles(20);
    if (vif.sts_tas_change_sec !== 48'd0 || vif.sts_tas_change_ns !== 30'd0)
      error($sformatf("ConfigChangeTime after reset: %0d s %0d ns (reset value 0)",
                      vif.sts_tas_change_sec, vif.sts_tas_change_ns));
    for (int w = 0; w < 2; w++) for (int e = 0; e < n; e++) shadow[w].push_back(32'd0);
    // the window reads zero after reset (both lists cleared)
    for (int e = 0; e < n; e += (n > 16) ? 37 : 1) begin
      check(e, 0, "after reset");
      check(e, 1, "after reset");
    end
    // the register page's example
    write(3, 0, 32'h0000_0023, 4'hF);
    write(3, 0, 32'h5762_2123, 4'b0001);
    check(3, 0, "PSTRB 0001 over 0x023");
    // whole-word fill, then random partial writes
    for (int e = 0; e < n; e++) begin
      write(e, 0, $urandom(), 4'hF);
      write(e, 1, $urandom(), 4'hF);
    end
    for (int k = 0; k < 400; k++) begin
      idx  = $urandom_range(n - 1);
      word = 1'($urandom_range(1));
      wd   = $urandom();
      strb = 4'(k % 16);
      strb_seen[strb]++;
      write(idx, word, wd, strb);
      if (k % 4 == 3) check(idx, word, $sformatf("after PSTRB %04b", strb));
    end
    for (int e = 0; e < n; e++) begin
      check(e, 0, "final read");
      check(e, 1, "final read");
    end
    // a write with all strobes still takes the whole word
    write(1, 1, 32'h2345_6789, 4'hF);
    check(1, 1, "whole word");
  endtask
endclass
