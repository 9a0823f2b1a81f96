// Bit errors injected by the testbench: flips in the home's SRAM macro
// models through hn_sram_if, and in directory blocks on their way back from
// the memory model. Random flips land in the row a macro is about to read,
// so every one of them is read at least once, and a row gets no second
// random flip until the design has written it again.

typedef logic [335:0] sram_row_t;

class hn_sram_inject;
  static virtual hn_sram_if vif;

  localparam int KIND_DCD = 0;
  localparam int KIND_TAG = 1;
  localparam int KIND_DBUF = 2;
  localparam int KINDS = 3;

  // Code word sizes inside a row
  localparam int DCD_CW = 32;
  localparam int TAG_CW = 35;
  localparam int DBUF_LANE = 64;

  hn_env env;
  hn_cfg cfg;
  hn_rng rng;
  bit on;

  // Reads per flip for each kind, 0 for none, and whether a flip is two
  // bits of one code word. The gap between flips is drawn around the rate,
  // so the number of flips follows the number of reads.
  int rate[KINDS];
  bit dbl;
  // Directory-block reads from memory per flip, 0 for none
  int mem_rate;
  bit mem_dbl;
  int gap[KINDS];
  int mem_gap;

  // Rows holding a flip the design has not yet rewritten
  bit latent[longint];

  // Flip the next row written in one macro, right after the write. With an
  // operation given, only a write to the slot of the home tracker that its
  // DBID named counts, because a slot row is the tracker id and other
  // trackers may write the macro first (a line read ahead, for example).
  int arm_kind = -1;
  int arm_unit;
  bit arm_dbl;
  hn_op arm_op;
  int arm_row = -1;  // row whose write was seen, flipped at the next step
  int armed_hit = -1;  // row flipped by the last armed injection

  // Counters
  longint reads[KINDS];
  int flips[KINDS];
  int mem_reads;
  int mem_flips;
  longint mem_seen;

  // Row contents saved for a later comparison
  sram_row_t snap_rows[longint];

  function new(hn_env e, hn_cfg c, longint unsigned seed);
    env = e;
    cfg = c;
    rng = new(seed ^ 64'h5EED_F11B);
    foreach (rate[k]) rate[k] = 0;
    foreach (gap[k]) gap[k] = -1;
    mem_gap = -1;
  endfunction

  // Reads until the next flip: the first somewhere in one rate, then half
  // to one and a half rates apart
  function int next_gap(int r, bit first);
    if (first) return rng.range(1, r);
    return rng.range(r / 2, r + r / 2);
  endfunction

  function longint key(int kind, int unit, int addr);
    return (longint'(kind) << 32) | (longint'(unit) << 24) | longint'(addr);
  endfunction

  function string kind_name(int kind);
    case (kind)
      KIND_DCD: return "directory-cache data";
      KIND_TAG: return "tag";
      default:  return "data buffer";
    endcase
  endfunction

  // Bits to flip in a row: one anywhere in the row, or two in one code word
  function void pick_bits(int kind, bit two, output int b0, output int b1);
    int w;
    int base;
    int span;
    w  = vif.width(kind);
    b1 = -1;
    if (!two) begin
      b0 = int'(rng.below(w));
      return;
    end
    case (kind)
      KIND_DCD: begin
        base = int'(rng.below(ENTRIES_PER_WORD)) * DCD_CW;
        span = DCD_CW;
      end
      KIND_TAG: begin
        base = int'(rng.below(WAYS)) * TAG_CW;
        span = TAG_CW;
      end
      default: begin
        // the upper half of a 64-bit data lane is inside one code word
        // whichever way the check bits are packed around the data
        base = int'(rng.below(BEAT_W / DBUF_LANE)) * DBUF_LANE + DBUF_LANE / 2;
        span = DBUF_LANE / 2;
      end
    endcase
    b0 = base + int'(rng.below(span));
    do b1 = base + int'(rng.below(span)); while (b1 == b0);
  endfunction

  // A flip now, on behalf of a test, remembered as latent
  function void flip_now(int kind, int unit, int addr, int bit_index);
    vif.flip(kind, unit, addr, bit_index);
    latent[key(kind, unit, addr)] = 1;
    env.chk.note($sformatf("flip %s %0d row %0d bit %0d", kind_name(kind), unit, addr, bit_index));
  endfunction

  function void inject(int kind, int unit, int addr, bit two);
    int b0;
    int b1;
    pick_bits(kind, two, b0, b1);
    flip_now(kind, unit, addr, b0);
    if (b1 >= 0) flip_now(kind, unit, addr, b1);
    flips[kind]++;
  endfunction

  // Both copies of a tag row bad at once is fatal by design, so never inject that
  function bit may_flip(int kind, int unit, int addr);
    if (latent.exists(key(kind, unit, addr))) return 0;
    if (kind == KIND_TAG && latent.exists(key(kind, 1 - unit, addr))) return 0;
    return 1;
  endfunction

  function void arm(int kind, int unit, bit two, hn_op op = null);
    arm_kind  = kind;
    arm_unit  = unit;
    arm_dbl   = two;
    arm_op    = op;
    arm_row   = -1;
    armed_hit = -1;
  endfunction

  function void disarm();
    arm_kind  = -1;
    arm_op    = null;
    arm_row   = -1;
    armed_hit = -1;
  endfunction

  function bit arm_takes(int kind, int unit, int addr);
    if (arm_kind != kind || arm_unit != unit || arm_row >= 0) return 0;
    return arm_op == null || (arm_op.trk >= 0 && addr == arm_op.trk);
  endfunction

  // One cycle, at the falling edge: the strobes shown are those of the
  // rising edge to come
  function void step();
    if (arm_row >= 0) begin
      inject(arm_kind, arm_unit, arm_row, arm_dbl);
      armed_hit = arm_row;
      arm_row   = -1;
      arm_kind  = -1;
      arm_op    = null;
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int unit = 0; unit < vif.unit_count(kind); unit++) begin
        bit w;
        int wa;
        w  = vif.wr(kind, unit);
        wa = vif.waddr(kind, unit);
        if (w) begin
          latent.delete(key(kind, unit, wa));
          if (arm_takes(kind, unit, wa)) arm_row = wa;
        end
        if (vif.rd(kind, unit)) begin
          int ra;
          ra = vif.raddr(kind, unit);
          reads[kind]++;
          if (on && rate[kind] > 0) begin
            if (gap[kind] < 0) gap[kind] = next_gap(rate[kind], 1);
            if (gap[kind] > 1) begin
              gap[kind]--;
            end else if (may_flip(kind, unit, ra) && !(w && wa == ra)) begin
              // a flip that is due waits for a row that may take it
              inject(kind, unit, ra, dbl);
              gap[kind] = next_gap(rate[kind], 0);
            end
          end
        end
      end
    end
    step_mem();
  endfunction

  function bit in_carveout(axi_addr_t a);
    return a >= cfg.dir_base && a < cfg.dir_base + axi_addr_t'(cfg.dir_blocks) * 64;
  endfunction

  // Directory-block reads accepted since the last step, still waiting for
  // their latency in the memory model
  function void step_mem();
    int fresh;
    int n;
    fresh = int'(env.mem.n_ar - mem_seen);
    mem_seen = env.mem.n_ar;
    n = env.mem.rds.size();
    for (int i = (n > fresh ? n - fresh : 0); i < n; i++) begin
      hn_mem_rd r;
      r = env.mem.rds[i];
      if (!in_carveout(r.addr)) continue;
      mem_reads++;
      if (!on || mem_rate <= 0 || r.sent != 0) continue;
      if (mem_gap < 0) mem_gap = next_gap(mem_rate, 1);
      if (mem_gap > 1) begin
        mem_gap--;
      end else begin
        int k;
        beat_t m;
        mem_gap = next_gap(mem_rate, 0);
        k = int'(rng.below(r.beats));
        m = mem_mask(mem_dbl);
        r.data[k] = r.data[k] ^ m;
        mem_flips++;
        env.chk.note($sformatf("flip memory read %h beat %0d mask %h", r.addr, k, m));
      end
    end
  endfunction

  // One bit anywhere in a beat, or two in one 32-bit entry
  function beat_t mem_mask(bit two);
    beat_t m;
    int base;
    int b0;
    int b1;
    m = '0;
    if (!two) begin
      m[rng.below(BEAT_W)] = 1'b1;
      return m;
    end
    base = int'(rng.below(BEAT_W / ENTRY_CW_W)) * ENTRY_CW_W;
    b0   = int'(rng.below(ENTRY_CW_W));
    do b1 = int'(rng.below(ENTRY_CW_W)); while (b1 == b0);
    m[base+b0] = 1'b1;
    m[base+b1] = 1'b1;
    return m;
  endfunction

  // Saved rows of one kind, and the rows that differ from them now
  function void snap(int kind);
    foreach (snap_rows[k]) if ((k >> 32) == longint'(kind)) snap_rows.delete(k);
    for (int unit = 0; unit < vif.unit_count(kind); unit++) begin
      for (int a = 0; a < vif.rows(kind); a++)
      snap_rows[key(kind, unit, a)] = vif.peek(kind, unit, a);
    end
  endfunction

  function void changed(int kind, ref longint keys[$]);
    keys.delete();
    for (int unit = 0; unit < vif.unit_count(kind); unit++) begin
      for (int a = 0; a < vif.rows(kind); a++) begin
        if (vif.peek(kind, unit, a) !== snap_rows[key(kind, unit, a)])
          keys.push_back(key(kind, unit, a));
      end
    end
  endfunction

  function int unit_of(longint k);
    return int'((k >> 24) & 8'hFF);
  endfunction

  function int addr_of(longint k);
    return int'(k & 24'hFF_FFFF);
  endfunction

  // Every bit position of the first and the last row of each RAM, flipped
  // and restored at once, shows up where peek puts it. The two rows sit in
  // different macros where a RAM is split by rows.
  function bit self_check();
    bit ok;
    ok = 1;
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int unit = 0; unit < vif.unit_count(kind); unit++) begin
        int ends[2];
        ends = '{0, vif.rows(kind) - 1};
        foreach (ends[e]) begin
          sram_row_t was;
          int addr;
          addr = ends[e];
          was  = vif.peek(kind, unit, addr);
          for (int b = 0; b < vif.width(kind); b++) begin
            sram_row_t want;
            want = was;
            want[b] = ~want[b];
            vif.flip(kind, unit, addr, b);
            if (vif.peek(kind, unit, addr) !== want) ok = 0;
            vif.flip(kind, unit, addr, b);
          end
          if (vif.peek(kind, unit, addr) !== was) ok = 0;
        end
      end
    end
    return ok;
  endfunction

  function void report();
    for (int kind = 0; kind < KINDS; kind++) begin
      $display("injected %0d %s flips in %0d reads", flips[kind], kind_name(kind), reads[kind]);
    end
    $display("injected %0d flips in %0d directory-block reads from memory", mem_flips, mem_reads);
  endfunction
endclass
