// stat_model: expected counters of the statistics unit, written from the counting rules of
// the unit page (index = 64 x bank + n). Each counter keeps the increments of the recent
// cycles, so that a read under traffic can be bounded: at least the value of LAT cycles
// before the request (every older record has landed), at most the value at the answer.
class stat_model;
  localparam int LAT = 48;  // cycles from a record to its last row update, with margin
  typedef struct {
    int unsigned     cyc;
    longint unsigned inc;
  } step_t;

  longint unsigned cnt[256];
  step_t           recent[256][$];
  bit              len_chk_drop;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (cnt[i]) begin
      cnt[i] = 0;
      recent[i].delete();
    end
  endfunction

  function void add(int idx, longint unsigned inc, int unsigned cyc);
    step_t s;
    if (inc == 0) return;
    cnt[idx] += inc;
    s.cyc = cyc;
    s.inc = inc;
    recent[idx].push_back(s);
    while (recent[idx].size() > 0 && recent[idx][0].cyc + 4 * LAT < cyc) begin
      void'(recent[idx].pop_front());
    end
  endfunction

  // Value at least reached by cycle t: the current value less the increments after t.
  // After a clear-on-read the recent increments may include some the read took, which
  // only loosens the bound; it stops at zero.
  function longint unsigned lower(int idx, int unsigned t);
    longint unsigned sub = 0;
    foreach (recent[idx][k]) if (recent[idx][k].cyc > t) sub += recent[idx][k].inc;
    return (sub >= cnt[idx]) ? 0 : cnt[idx] - sub;
  endfunction

  // A clear-on-read took v out of the counter.
  function void took(int idx, longint unsigned v);
    cnt[idx] -= v;
  endfunction

  static function int bin(int unsigned len);
    if (len < 64) return -1;
    if (len == 64) return 0;
    if (len < 128) return 1;
    if (len < 256) return 2;
    if (len < 512) return 3;
    if (len < 1024) return 4;
    if (len < 1519) return 5;
    return 6;
  endfunction

  function void tx_rec(int unsigned len, int unsigned cls, bit [6:0] f, int unsigned cyc);
    int b = f[5] ? 64 : 0;
    bit ok = !f[6] && !f[0];
    int h = bin(len);
    if (f[6]) begin
      add(192 + 5, 1, cyc);
      return;
    end
    if (ok) begin
      add(b + 0, 1, cyc);
      add(b + 1, len - 18, cyc);
      add(b + 2, f[2], cyc);
      add(b + 3, f[1], cyc);
      add(b + 5, f[3], cyc);
      add(b + 6, f[4], cyc);
      if (!f[3]) begin  // a MAC control frame counts in no class
        add(128 + 4 * cls + 0, 1, cyc);
        add(128 + 4 * cls + 1, len, cyc);
      end
    end else begin
      add(b + 4, 1, cyc);
    end
    if (h >= 0) add(b + 29 + h, 1, cyc);
  endfunction

  function void rx_rec(int unsigned len, bit [14:0] f, int unsigned cyc);
    int b = f[12] ? 64 : 0;
    bit inr = !(f[1] || f[2] || f[14]);
    bit ok = inr && !(f[0] || f[5] || f[6] || f[13]);
    int h = bin(len);
    if (ok) begin
      add(b + 7, 1, cyc);
      add(b + 8, len - 18, cyc);
      add(b + 9, f[8], cyc);
      add(b + 10, f[7], cyc);
      add(b + 15, f[9], cyc);
      add(b + 16, f[11], cyc);
      add(b + 17, f[10], cyc);
    end
    add(b + 11, inr && f[0], cyc);
    add(b + 12, inr && f[6] && !f[0], cyc);
    add(b + 13, f[14], cyc);
    add(b + 14, f[5], cyc);
    add(b + 18, f[1], cyc);
    add(b + 19, f[2], cyc);
    add(b + 20, f[3], cyc);
    add(b + 21, f[4], cyc);
    if (h >= 0) add(b + 22 + h, 1, cyc);
    add(b + 36, len, cyc);
    add(b + 37, 1, cyc);
    add(192 + 9, f[6] && len_chk_drop, cyc);
  endfunction

  function void rxq_rec(int unsigned cls, int unsigned len, int unsigned reason,
                        int unsigned cyc);
    if (reason == 0) begin
      add(128 + 4 * cls + 2, 1, cyc);
      add(128 + 4 * cls + 3, len, cyc);
    end else begin
      add(192 + 5 + reason, 1, cyc);
    end
  endfunction

  // Reasons 0..4 count in the port bank, reason 5 (maximum SDU) in the class bank.
  function void txq_rec(int unsigned reason, int unsigned cls, int unsigned cyc);
    if (reason == 5) add(128 + 40 + cls, 1, cyc);
    else add(192 + reason, 1, cyc);
  endfunction

  // TransmissionOverrun of class cls: class bank n 32 + c.
  function void overrun(int unsigned cls, int unsigned cyc);
    add(128 + 32 + cls, 1, cyc);
  endfunction

  // Port event vector bit b: port n 22 (verification restart), 23 (reassembly closed),
  // 24 (schedule re-anchor).
  function void port_event(int unsigned b, int unsigned cyc);
    add(192 + 22 + b, 1, cyc);
  endfunction

  // Events in stat_if order: port n 14..19, then 20 and 21.
  function void event_pulse(int unsigned e, int unsigned cyc);
    add(192 + 14 + e, 1, cyc);
  endfunction

  function void pcs_inc(int unsigned lane, longint unsigned inc, int unsigned cyc);
    add(192 + 10 + lane, inc, cyc);
  endfunction

  // Indices that hold a counter (the others read zero).
  static function bit mapped(int idx);
    int bank = idx / 64;
    int n = idx % 64;
    if (bank < 2) return n < 38;
    if (bank == 2) return n < 48;
    return n < 25;
  endfunction
endclass
