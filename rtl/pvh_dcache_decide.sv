// D3 of the directory-cache pipeline. A tracker pass is served by pvh_proto,
// allocates a way and parks on its fill, parks on a busy way or a victim
// credit, or replays, and the choice is made from registers and the current
// way state alone. A read parked on a fill reads its line ahead, and the
// tracker's later decision uses that line or drops it. The corrected word
// and tag row go back to their macros, and every error found in D2 is
// handed to the error log.
module pvh_dcache_decide
  import pvh_pkg::*;
#(
    parameter  int unsigned AGENTS = FULL_AGENTS,
    parameter  int unsigned SETS   = FULL_SETS,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned ROW_W  = WAYS * TAG_CW_W,
    localparam int unsigned ENT_W  = $clog2(ENTRIES_PER_WORD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // D2 result
    input logic                                               i_d2_valid,
    input logic                                               i_d2_scrub,
    input pass_t                                              i_d2_pass,
    input logic       [           SET_W-1:0]                  i_d2_set,
    input logic                                               i_d2_word,
    input way_t                                               i_d2_way,
    input logic                                               i_d2_hit,
    input logic                                               i_d2_hit_pending,
    input logic                                               i_d2_rd,
    input logic                                               i_d2_tag_err,
    input logic       [            WAYS-1:0]                  i_d2_a_corr,
    input logic       [            WAYS-1:0]                  i_d2_b_corr,
    input logic       [            WAYS-1:0]                  i_d2_a_ue,
    input logic       [            WAYS-1:0]                  i_d2_b_ue,
    input logic                                               i_d2_vic_ok,
    input way_t                                               i_d2_vic_way,
    input logic                                               i_d2_vic_evict,
    input logic       [           ROW_W-1:0]                  i_row_fixed,
    input logic       [        TAG_CW_W-1:0]                  i_tag_new,
    input dir_word_t                                          i_word_fixed,
    input dir_entry_t                                         i_entry,
    input logic                                               i_entry_ue,
    input logic       [ENTRIES_PER_WORD-1:0]                  i_ent_corr,
    input logic       [ENTRIES_PER_WORD-1:0]                  i_ent_ue,
    input logic       [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] i_ent_syn,

    // D3 for the stall rules
    output logic             o_d3_valid,
    output logic             o_d3_scrub,
    output logic [SET_W-1:0] o_d3_set,
    output way_t             o_d3_way,
    output logic             o_d3_word,

    // Way state of the set in D3
    input logic [WAYS-1:0] i_cur_pending,
    input logic [WAYS-1:0] i_cur_cand,

    // Protocol engine
    output logic       o_proto_valid,
    output pass_t      o_proto_pass,
    output logic       o_proto_hit,
    output dir_entry_t o_proto_entry,
    output logic       o_proto_ue,
    input  dir_entry_t i_proto_entry,
    input  logic       i_proto_we,
    input  act_t       i_proto_act,

    output act_t o_act,

    // Directory memory side
    output logic      o_fill_req_valid,
    output fill_req_t o_fill_req,
    input  logic      i_vcrd_avail,
    input  logic      i_vq_space,
    output logic      o_vcrd_take,
    output blk_t      o_vcrd_blk,
    output logic      o_probe_valid,
    output blk_t      o_probe_blk,
    input  logic      i_probe_hit,
    output logic      o_post_valid,
    output post_t     o_post,

    // Way state updates and the park table
    output logic            o_alloc,
    output way_t            o_vic_way,
    output logic            o_vic_evict,
    output logic            o_touch,
    output way_t            o_touch_way,
    output logic [WAYS-1:0] o_drop,
    output logic            o_park_upd,
    output trk_t            o_park_trk,
    output logic            o_park_fill,
    output way_t            o_park_way,

    // Tag and word write-back
    output logic                  o_tag_we,
    output logic      [ROW_W-1:0] o_tag_wrow,
    output logic                  o_word_may_write,
    output logic                  o_word_write,
    output dir_word_t             o_word,
    output logic                  o_insert,
    output logic      [ENT_W-1:0] o_index,

    // Error log
    output logic                                         o_err_push,
    output blk_t                                         o_err_blk,
    output logic [ENTRIES_PER_WORD-1:0]                  o_ent_corr,
    output logic [ENTRIES_PER_WORD-1:0]                  o_ent_ue,
    output logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] o_ent_syn,
    output logic [            WAYS-1:0]                  o_tag_a_corr,
    output logic [            WAYS-1:0]                  o_tag_b_corr,
    output logic [            WAYS-1:0]                  o_tag_a_ue,
    output logic [            WAYS-1:0]                  o_tag_b_ue,
    output logic [            WAYS-1:0]                  o_tag_fatal,
    output logic                                         o_ue_load,
    output blk_t                                         o_ue_blk,
    output logic [ENTRIES_PER_WORD-1:0]                  o_ue_mask
);

  localparam int unsigned ROW_OFS_W = $clog2(ROW_W);

  typedef logic [SET_W-1:0] dset_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [ENTRIES_PER_WORD-1:0] ent_vec_t;
  typedef logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] syn_vec_t;

  // D3 registers
  logic d3_valid_r;
  logic d3_scrub_r;
  pass_t d3_pass_r;
  dset_t d3_set_r;
  logic d3_word_r;
  way_t d3_way_r;
  logic d3_hit_r;
  logic d3_hit_pending_r;
  logic d3_rd_r;
  logic d3_tag_err_r;
  logic [ROW_W-1:0] d3_row_r;
  way_vec_t d3_a_corr_r;
  way_vec_t d3_b_corr_r;
  way_vec_t d3_a_ue_r;
  way_vec_t d3_b_ue_r;
  logic d3_vic_ok_r;
  way_t d3_vic_way_r;
  logic d3_vic_evict_r;
  logic [TAG_CW_W-1:0] d3_tag_new_r;
  dir_word_t d3_word_data_r;
  dir_entry_t d3_entry_r;
  logic d3_entry_ue_r;
  ent_vec_t d3_ent_corr_r;
  ent_vec_t d3_ent_ue_r;
  syn_vec_t d3_ent_syn_r;

  // Decision
  blk_t d3_blk;
  logic [ENT_IDX_W-1:0] d3_entry;
  logic is_trk;
  logic trk_tag_err;
  logic trk_bad;
  logic trk_hit;
  logic trk_serve_hit;
  logic trk_on_pending;
  logic trk_miss;
  logic trk_blind;
  logic trk_lookup_miss;
  logic served;
  logic vcrd_ok;
  logic post_ok;
  logic alloc;
  logic park_fill;
  logic park_way;
  logic park_vcrd;
  logic replay;
  way_t park_fill_way;
  logic ahead_op;
  logic read_ahead;
  logic ahead_use;
  act_t own_act;

  // Write-back and errors
  logic [ENTRY_CHK_W-1:0] new_check;
  dir_cw_t new_cw;
  logic trk_write;
  logic scrub_write;
  logic word_write;
  logic word_may_write;
  dir_word_t word_out;
  logic [ROW_W-1:0] tag_wrow;
  blk_t scrub_blk;
  blk_t victim_blk;
  logic log_entries;
  ent_vec_t log_ent_corr;
  ent_vec_t log_ent_ue;
  way_vec_t log_a_corr;
  way_vec_t log_b_corr;
  way_vec_t log_a_ue;
  way_vec_t log_b_ue;
  way_vec_t log_fatal;

  // Bit offset of a way's tag in a row
  function automatic logic [ROW_OFS_W-1:0] tag_lsb(way_t way);
    return ROW_OFS_W'(way) * ROW_OFS_W'(TAG_CW_W);
  endfunction

  // ---------------------------------------------------------------------
  // D3 registers
  // ---------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r <= 1'b0;
    end else begin
      d3_valid_r <= i_d2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d2_valid) begin
      d3_scrub_r       <= i_d2_scrub;
      d3_pass_r        <= i_d2_pass;
      d3_set_r         <= i_d2_set;
      d3_word_r        <= i_d2_word;
      d3_way_r         <= i_d2_way;
      d3_hit_r         <= i_d2_hit;
      d3_hit_pending_r <= i_d2_hit_pending;
      d3_rd_r          <= i_d2_rd;
      d3_tag_err_r     <= i_d2_tag_err;
      d3_row_r         <= i_row_fixed;
      d3_a_corr_r      <= i_d2_a_corr;
      d3_b_corr_r      <= i_d2_b_corr;
      d3_a_ue_r        <= i_d2_a_ue;
      d3_b_ue_r        <= i_d2_b_ue;
      d3_vic_ok_r      <= i_d2_vic_ok;
      d3_vic_way_r     <= i_d2_vic_way;
      d3_vic_evict_r   <= i_d2_vic_evict;
      d3_tag_new_r     <= i_tag_new;
      d3_word_data_r   <= i_word_fixed;
      d3_entry_r       <= i_entry;
      d3_entry_ue_r    <= i_entry_ue;
      d3_ent_corr_r    <= i_ent_corr;
      d3_ent_ue_r      <= i_ent_ue;
      d3_ent_syn_r     <= i_ent_syn;
    end
  end

  assign o_d3_valid = d3_valid_r;
  assign o_d3_scrub = d3_scrub_r;
  assign o_d3_set = d3_set_r;
  assign o_d3_way = d3_way_r;
  assign o_d3_word = d3_word_r;

  // ---------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------

  assign d3_blk = block_index(d3_pass_r.addr);
  assign d3_entry = entry_index(d3_pass_r.addr);

  // Every term comes from registers or the current way state, so the
  // decision is settled before pvh_proto's outputs arrive
  assign is_trk = d3_valid_r && !d3_scrub_r;
  assign trk_tag_err = is_trk && d3_tag_err_r;
  assign trk_bad = is_trk && !d3_tag_err_r && d3_pass_r.bad_addr;
  assign trk_hit = is_trk && !d3_tag_err_r && !d3_pass_r.bad_addr && d3_hit_r;
  assign trk_serve_hit = trk_hit && !d3_hit_pending_r;
  assign trk_on_pending = trk_hit && d3_hit_pending_r;
  assign trk_miss = is_trk && !d3_tag_err_r && !d3_pass_r.bad_addr && !d3_hit_r;
  assign trk_blind = trk_miss && (d3_pass_r.kind != PASS_LOOKUP);
  assign trk_lookup_miss = trk_miss && (d3_pass_r.kind == PASS_LOOKUP);

  // A blind write merges into a buffer entry of its block or needs a credit
  assign post_ok = i_probe_hit || i_vcrd_avail;
  assign served = trk_bad || trk_serve_hit || (trk_blind && post_ok);

  assign vcrd_ok = !d3_vic_evict_r || (i_vcrd_avail && i_vq_space);
  assign alloc = trk_lookup_miss && d3_vic_ok_r && vcrd_ok;

  // Parks re-check the current state and replay when the event is in
  assign park_fill = (trk_on_pending && i_cur_pending[d3_way_r]) || alloc;
  assign park_way = trk_lookup_miss && !d3_vic_ok_r && (i_cur_cand == '0);
  assign park_vcrd = (trk_lookup_miss && d3_vic_ok_r && !vcrd_ok) || (trk_blind && !post_ok);
  assign replay = trk_tag_err || (trk_on_pending && !i_cur_pending[d3_way_r]) ||
      (trk_lookup_miss && !d3_vic_ok_r && (i_cur_cand != '0));
  assign park_fill_way = alloc ? d3_vic_way_r : d3_way_r;

  // Read ahead
  assign ahead_op = (d3_pass_r.kind == PASS_LOOKUP) &&
      ((d3_pass_r.op == OP_GETS) || (d3_pass_r.op == OP_GET_INSTR) || (d3_pass_r.op == OP_GETX));
  assign read_ahead = park_fill && ahead_op && !d3_pass_r.ahead;
  assign ahead_use = i_proto_act.mem_rd && !i_proto_act.stash_read;

  always_comb begin
    own_act = '0;
    own_act.park = park_fill || park_way || park_vcrd;
    own_act.park_on = park_way ? PARK_WAY : park_vcrd ? PARK_VCRD : PARK_FILL;
    own_act.park_set = set_t'(d3_set_r);
    own_act.park_way = park_fill_way;
    own_act.replay = replay;
    own_act.mem_rd = read_ahead;
  end

  // A served pass with its line in the slot reads nothing, and drops the
  // line unless the action reads memory for the requester
  always_comb begin
    if (served) begin
      o_act = i_proto_act;
      o_act.mem_rd = i_proto_act.mem_rd && !d3_pass_r.ahead;
      o_act.ahead_drop = d3_pass_r.ahead && !ahead_use;
    end else if (is_trk) begin
      o_act = own_act;
    end else begin
      o_act = '0;
    end

    // Both sources copy these from the pass, so they come straight from the
    // D3 registers and stay off the late select by served
    o_act.valid = is_trk;
    o_act.trk   = is_trk ? d3_pass_r.trk : '0;
    o_act.src   = is_trk ? d3_pass_r.src : '0;
    o_act.txn   = is_trk ? d3_pass_r.txn : '0;
    o_act.addr  = is_trk ? d3_pass_r.addr : '0;
    o_act.op    = is_trk ? d3_pass_r.op : trk_op_e'(0);
  end

  // Protocol engine
  assign o_proto_valid = served;
  assign o_proto_pass = d3_pass_r;
  assign o_proto_hit = trk_serve_hit;
  assign o_proto_entry = trk_serve_hit ? d3_entry_r : '0;
  assign o_proto_ue = trk_serve_hit && d3_entry_ue_r;

  // Way state and park table
  assign o_alloc = alloc;
  assign o_vic_way = d3_vic_way_r;
  assign o_vic_evict = d3_vic_evict_r;
  assign o_touch = trk_serve_hit || alloc;
  assign o_touch_way = alloc ? d3_vic_way_r : d3_way_r;
  assign o_drop = log_fatal;
  assign o_park_upd = is_trk;
  assign o_park_trk = d3_pass_r.trk;
  assign o_park_fill = park_fill;
  assign o_park_way = park_fill_way;

  // ---------------------------------------------------------------------
  // New entry and word write-back
  // ---------------------------------------------------------------------
  localparam dir_entry_t REBUILT = '{
      recover: 1'b1,
      sharers: build_sharers(AGENTS),
      owner: '0,
      state: DIR_S
  };

  logic [ENTRY_CHK_W-1:0] rebuilt_check;
  dir_cw_t rebuilt_cw;

  pvh_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (ENTRY_CHK_W)
  ) u_enc_rebuilt (
      .i_data (REBUILT),
      .o_check(rebuilt_check)
  );

  assign rebuilt_cw = '{check_n: ~rebuilt_check, entry: REBUILT};

  pvh_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (ENTRY_CHK_W)
  ) u_enc_entry (
      .i_data (i_proto_entry),
      .o_check(new_check)
  );

  assign new_cw.check_n = ~new_check;
  assign new_cw.entry = i_proto_entry;

  assign trk_write = trk_serve_hit && (i_proto_we || ((d3_ent_corr_r | d3_ent_ue_r) != '0));
  assign scrub_write = d3_valid_r && d3_scrub_r && !d3_tag_err_r && d3_rd_r &&
      ((d3_ent_corr_r | d3_ent_ue_r) != '0);
  assign word_write = trk_write || scrub_write;
  assign word_may_write = d3_valid_r && d3_rd_r && !d3_tag_err_r;

  // An uncorrectable entry goes back rebuilt as shared by every agent with
  // the recover bit set, so the next look-up of its line recovers it
  always_comb begin
    word_out = d3_word_data_r;
    for (int unsigned entry = 0; entry < ENTRIES_PER_WORD; entry++) begin
      if (d3_ent_ue_r[entry]) begin
        word_out[entry*ENTRY_CW_W+:ENTRY_CW_W] = rebuilt_cw;
      end
    end
  end

  assign o_word_may_write = word_may_write;
  assign o_word_write = word_write;
  assign o_word = word_out;
  assign o_insert = trk_serve_hit && i_proto_we;
  assign o_index = d3_entry[ENT_W-1:0];

  // Tags: repair the row or install the new block's tag
  always_comb begin
    tag_wrow = d3_row_r;
    if (alloc) begin
      tag_wrow[tag_lsb(d3_vic_way_r)+:TAG_CW_W] = d3_tag_new_r;
    end
  end

  assign o_tag_we = (d3_valid_r && d3_tag_err_r) || alloc;
  assign o_tag_wrow = tag_wrow;

  // Blocks rebuilt from the set and a stored tag
  assign scrub_blk = blk_t'({d3_row_r[tag_lsb(d3_way_r)+:TAG_W], d3_set_r});
  assign victim_blk = blk_t'({d3_row_r[tag_lsb(d3_vic_way_r)+:TAG_W], d3_set_r});

  // ---------------------------------------------------------------------
  // Directory memory side
  // ---------------------------------------------------------------------

  // Fill request, victim credit, posted entry write
  assign o_fill_req_valid = alloc;
  assign o_fill_req.trk = d3_pass_r.trk;
  assign o_fill_req.blk = d3_blk;
  assign o_fill_req.set = set_t'(d3_set_r);
  assign o_fill_req.way = d3_vic_way_r;
  assign o_vcrd_take = alloc && d3_vic_evict_r;
  assign o_vcrd_blk = victim_blk;

  // A blind write in D2 asks pvh_dmem whether its block is already held
  // there, and the registered answer meets the pass in D3
  assign o_probe_valid = i_d2_valid && !i_d2_scrub && !i_d2_tag_err && !i_d2_pass.bad_addr &&
      !i_d2_hit && (i_d2_pass.kind != PASS_LOOKUP);
  assign o_probe_blk = block_index(i_d2_pass.addr);

  assign o_post_valid = trk_blind && post_ok && i_proto_we;
  assign o_post.blk = d3_blk;
  assign o_post.index = d3_entry;
  assign o_post.cw = new_cw;

  // ---------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------

  // Entry errors count only when the word goes back corrected
  assign log_entries = d3_valid_r && !d3_tag_err_r && d3_rd_r && (d3_scrub_r || trk_serve_hit);
  assign log_ent_corr = d3_ent_corr_r & {ENTRIES_PER_WORD{log_entries}};
  assign log_ent_ue = d3_ent_ue_r & {ENTRIES_PER_WORD{log_entries}};
  assign log_a_corr = d3_a_corr_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_b_corr = d3_b_corr_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_a_ue = d3_a_ue_r & ~d3_b_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_b_ue = d3_b_ue_r & ~d3_a_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_fatal = d3_a_ue_r & d3_b_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};

  assign o_err_push = (log_ent_corr | log_ent_ue) != '0 ||
      (log_a_corr | log_b_corr | log_a_ue | log_b_ue | log_fatal) != '0;
  assign o_err_blk = d3_scrub_r ? scrub_blk : d3_blk;
  assign o_ent_corr = log_ent_corr;
  assign o_ent_ue = log_ent_ue;
  assign o_ent_syn = d3_ent_syn_r;
  assign o_tag_a_corr = log_a_corr;
  assign o_tag_b_corr = log_b_corr;
  assign o_tag_a_ue = log_a_ue;
  assign o_tag_b_ue = log_b_ue;
  assign o_tag_fatal = log_fatal;

  assign o_ue_load = d3_valid_r && d3_scrub_r && !d3_tag_err_r && d3_rd_r && (d3_ent_ue_r != '0);
  assign o_ue_blk = scrub_blk;
  assign o_ue_mask = d3_ent_ue_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam sharer_vec_t BUILD_SHARERS = build_sharers(AGENTS);

  // Stall rule 1: one pass per set in D2 and D3
  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_d2_valid && d3_valid_r) || (i_d2_set != d3_set_r));

  // No write to a way that is pending or being evicted
  a_write_settled_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_write |-> !i_cur_pending[d3_way_r]);

  // Exactly one outcome for every tracker pass in D3
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_trk |-> $onehot(
      {served, park_fill, park_way, park_vcrd, replay}
  ));
  a_proto_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      served |-> i_proto_act.valid && (i_proto_act.trk == d3_pass_r.trk) &&
      (i_proto_act.src == d3_pass_r.src) && (i_proto_act.txn == d3_pass_r.txn) &&
      (i_proto_act.addr == d3_pass_r.addr) && (i_proto_act.op == d3_pass_r.op));
  a_proto_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !served |-> !i_proto_act.valid);
  a_proto_agents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (served && i_proto_we) |->
      ((i_proto_entry.sharers & ~BUILD_SHARERS) == '0) && (32'(i_proto_entry.owner) < AGENTS));

  a_post_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid |-> i_probe_hit || i_vcrd_avail);

  // A pass whose line is in the slot never reads it again, and only a
  // served pass drops it
  a_ahead_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_trk && d3_pass_r.ahead |-> !o_act.mem_rd);
  a_ahead_drop_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_act.ahead_drop |-> served && d3_pass_r.ahead);
`endif

endmodule
