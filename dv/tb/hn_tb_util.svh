// Shared testbench types, random numbers, memory pattern and settings

typedef logic [BEATS*BEAT_W-1:0] line_data_t;
typedef logic [BEATS*STRB_W-1:0] line_strb_t;

// Operations a test asks an agent to perform
typedef enum int {
  AOP_LOAD,
  AOP_STORE,
  AOP_IFETCH,
  AOP_EVICT,
  AOP_ATOMIC,
  AOP_RAW  // a request sent as given, whatever the line's state
} aop_e;

// Agent cache states. The two eviction states still hold the data for a
// forward that crosses the eviction, but are not readable.
typedef enum int {
  CS_I,
  CS_S,
  CS_E,
  CS_M,
  CS_EVICT_E,
  CS_EVICT_M
} cstate_e;

function automatic string cs_name(cstate_e cs);
  case (cs)
    CS_I: return "I";
    CS_S: return "S";
    CS_E: return "E";
    CS_M: return "M";
    CS_EVICT_E: return "EVICT_E";
    default: return "EVICT_M";
  endcase
endfunction

// xorshift64, so every simulator draws the same sequence for a seed
class hn_rng;
  logic [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function logic [63:0] next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next() % 64'(n));
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit pct(int p);
    return int'(below(100)) < p;
  endfunction
endclass

function automatic logic [63:0] mix64(logic [63:0] x);
  x = x ^ (x >> 33);
  x = x * 64'hFF51_AFD7_ED55_8CCD;
  x = x ^ (x >> 33);
  x = x * 64'hC4CE_B9FE_1A85_EC53;
  x = x ^ (x >> 33);
  return x;
endfunction

// Contents of memory that nobody has written, per 32-byte beat
function automatic beat_t init_beat(axi_addr_t addr);
  beat_t b;
  for (int k = 0; k < 4; k++) begin
    b[k*64+:64] = mix64(64'(addr) + 64'(k * 8) + 64'h5A5A_0000_0000_0000);
  end
  return b;
endfunction

function automatic line_data_t init_line(lidx_t idx);
  axi_addr_t a;
  a = axi_addr_t'({idx, 6'd0});
  return {init_beat(a + 32), init_beat(a)};
endfunction

function automatic line_data_t merge_line(line_data_t old, line_data_t nw, line_strb_t strb);
  line_data_t r;
  r = old;
  for (int i = 0; i < BEATS * STRB_W; i++) begin
    if (strb[i]) r[i*8+:8] = nw[i*8+:8];
  end
  return r;
endfunction

function automatic logic [63:0] amo_apply(amo_op_e amo, logic [63:0] old, logic [63:0] operand,
                                          logic [63:0] compare);
  case (amo)
    AMO_ADD:  return old + operand;
    AMO_SWAP: return operand;
    AMO_CAS:  return (old == compare) ? operand : old;
    AMO_SMIN: return ($signed(old) < $signed(operand)) ? old : operand;
    AMO_SMAX: return ($signed(old) > $signed(operand)) ? old : operand;
    AMO_UMIN: return (old < operand) ? old : operand;
    AMO_UMAX: return (old > operand) ? old : operand;
    default:  return old;
  endcase
endfunction

// Settings shared by every model
class hn_cfg;
  int agents = FULL_AGENTS;
  int trackers = FULL_TRACKERS;
  int sets = FULL_SETS;

  // Register values
  axi_addr_t dir_base = 48'h0;
  int dir_blocks = 1024;
  logic [HASH_W-1:0] slice = '0;
  lidx_t hash0 = '0;
  lidx_t hash1 = '0;
  lidx_t hash2 = '0;

  // Ready on the home's outbound channels, percent of cycles
  int fwd_ready_pct = 100;
  int rsp_out_ready_pct = 100;
  int dat_out_ready_pct = 100;

  // Agent behaviour
  int agent_delay_max = 0;  // cycles before an inbound message is taken
  int a2a_delay_min = 1;  // agent to agent transfer
  int a2a_delay_max = 1;
  int out_delay[AGENTS_MAX];  // extra cycles on every RSP and DATA to the home
  int max_outstanding = 64;  // requests in flight per agent
  int evict_slots = 0;  // PUTX and EJECT in flight beside them, 0 to share max_outstanding
  int out_credits = 4;  // FWD, RSP and DATA credits each agent grants the home
  int cache_cap = 0;  // lines held before a miss evicts one, 0 for no limit
  int stash_keep_pct = 50;  // chance of keeping a stash that no rule drops

  // Completion bound per request, in cycles
  int watchdog = 20000;
  bit trace = 0;

  function new();
    foreach (out_delay[i]) out_delay[i] = 0;
  endfunction

  function cfg_t regs();
    cfg_t c;
    c = '0;
    c.dir_base = dir_base;
    c.dir_blocks = 32'(dir_blocks);
    c.slice = slice;
    c.hash0 = hash0;
    c.hash1 = hash1;
    c.hash2 = hash2;
    return c;
  endfunction

  // Full line address of line index idx in this slice. PA[8:6] is computed
  // here rather than by the package helper, so the address checks do not
  // share the design's own code.
  function line_addr_t line_of(lidx_t idx);
    logic [HASH_W-1:0] bits;
    bits = slice ^ {^(idx & hash2), ^(idx & hash1), ^(idx & hash0)};
    return {idx, bits};
  endfunction

  // Lines usable for traffic: below the carve-out and inside the directory
  function lidx_t usable_lines();
    lidx_t by_dir;
    lidx_t by_base;
    by_dir  = lidx_t'(dir_blocks) * 16;
    by_base = lidx_t'(dir_base >> 6);
    return (by_base < by_dir) ? by_base : by_dir;
  endfunction

  // Carve-out at the top sixteenth of the memory that the directory covers
  function void place_carveout(int blocks);
    dir_blocks = blocks;
    dir_base   = axi_addr_t'(blocks) * 64 * 15;
  endfunction
endclass
