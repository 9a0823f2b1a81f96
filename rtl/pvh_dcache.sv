// Directory cache and its four-stage pass pipeline. D0 takes a tracker or
// scrub pass whose set has nothing in flight and reads the tags and way
// state, D1 finds the hit or a victim and reads the data word, and D2
// corrects all eight entries of the word. In D3 pvh_proto decides, the word
// and tags are written back and the decision goes out. A lookup that misses
// allocates a way and fetches the block through pvh_dmem, and a pass that
// cannot be served parks or replays.
module pvh_dcache
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Tracker passes
    input  logic  i_pass_valid,
    output logic  o_pass_ready,
    input  pass_t i_pass,
    input  logic  i_pass_kill,

    // Scrub passes by location
    input  logic       i_scrub_valid,
    output logic       o_scrub_ready,
    input  set_t       i_scrub_set,
    input  way_t       i_scrub_way,
    input  logic       i_scrub_word,
    output logic       o_scrub_ue_valid,
    output line_addr_t o_scrub_ue_line,

    // Protocol engine in D3
    output logic       o_proto_valid,
    output pass_t      o_proto_pass,
    output logic       o_proto_hit,
    output dir_entry_t o_proto_entry,
    output logic       o_proto_ue,
    input  dir_entry_t i_proto_entry,
    input  logic       i_proto_we,
    input  act_t       i_proto_act,

    // D3 decision to every unit
    output act_t o_act,

    // Directory memory side
    output logic      o_fill_req_valid,
    output fill_req_t o_fill_req,
    input  logic      i_vcrd_avail,
    output logic      o_vcrd_take,
    output blk_t      o_vcrd_blk,
    output logic      o_victim_valid,
    input  logic      i_victim_ready,
    output victim_t   o_victim,
    input  logic      i_fill_valid,
    output logic      o_fill_ready,
    input  fill_t     i_fill,
    output logic      o_probe_valid,
    output blk_t      o_probe_blk,
    input  logic      i_probe_hit,
    output logic      o_post_valid,
    output post_t     o_post,

    // Wake-ups for parked passes
    output logic o_install_valid,
    output set_t o_install_set,
    output way_t o_install_way,
    output logic o_way_free_valid,
    output set_t o_way_free_set,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ADDR_W = SET_W + 1;
  localparam int unsigned PLRU_W = WAYS - 1;
  localparam int unsigned ROW_W = WAYS * TAG_CW_W;
  localparam int unsigned ENT_W = $clog2(ENTRIES_PER_WORD);
  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam int unsigned ROW_OFS_W = $clog2(ROW_W);
  localparam int unsigned WORD_OFS_W = $clog2(DWORD_W);
  // Block indexes whose upper bits fit the stored tag
  localparam longint unsigned TAG_LIMIT = 64'd1 << TAG_W;

  // The way-free pick works on groups of eight sets
  if (SETS < 16 || SETS > FULL_SETS || (SETS & (SETS - 1)) != 0) begin : g_sets_check
    $error("pvh_dcache: SETS must be a power of two from 16 to %0d", FULL_SETS);
  end

  typedef logic [SET_W-1:0] dset_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [WAYS-1:0][TAG_W-1:0] tag_vec_t;
  typedef logic [ENTRIES_PER_WORD-1:0] ent_vec_t;
  typedef logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] syn_vec_t;

  // ---------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------

  // D0
  blk_t pass_blk;
  logic [ENT_IDX_W-1:0] pass_index;
  dset_t pass_set;
  dset_t scrub_set;
  logic pass_busy;
  logic scrub_busy;
  logic hold;
  logic hold_write;
  logic err_room;
  logic scrub_idle;
  logic take_pass;
  logic take_scrub;
  logic take;
  dset_t d0_set;
  logic tag_re;
  dset_t tag_raddr;
  way_vec_t snap_valid;
  way_vec_t snap_dirty;
  way_vec_t snap_pending;
  way_vec_t snap_evicting;
  way_vec_t snap_protected;
  logic [PLRU_W-1:0] snap_plru;

  // D1
  logic d1_valid_r;
  logic d1_scrub_r;
  logic d1_first_r;
  logic d1_kill_r;
  pass_t d1_pass_r;
  dset_t d1_set_r;
  logic d1_word_r;
  way_t d1_scrub_way_r;
  logic [TAG_W-1:0] d1_tag_r;
  way_vec_t d1_valid_ways_r;
  way_vec_t d1_dirty_r;
  way_vec_t d1_pending_r;
  way_vec_t d1_evicting_r;
  way_vec_t d1_protected_r;
  logic [PLRU_W-1:0] d1_plru_r;
  logic d1_kill_now;
  logic d1_dead;
  way_vec_t hit_vec;
  logic tag_err;
  tag_vec_t tag_fixed;
  way_vec_t tag_a_corr;
  way_vec_t tag_b_corr;
  way_vec_t tag_a_ue;
  way_vec_t tag_b_ue;
  way_vec_t rd_en;
  way_vec_t cand;
  way_vec_t cand_free;
  way_t victim_way;
  way_t d1_way;

  // D2
  logic d2_valid_r;
  logic d2_scrub_r;
  pass_t d2_pass_r;
  dset_t d2_set_r;
  logic d2_word_r;
  way_t d2_way_r;
  logic d2_hit_r;
  logic d2_hit_pending_r;
  logic d2_rd_r;
  logic d2_tag_err_r;
  tag_vec_t d2_tag_fixed_r;
  way_vec_t d2_a_corr_r;
  way_vec_t d2_b_corr_r;
  way_vec_t d2_a_ue_r;
  way_vec_t d2_b_ue_r;
  logic d2_vic_ok_r;
  way_t d2_vic_way_r;
  logic d2_vic_evict_r;
  logic [TAG_W-1:0] d2_tag_r;
  dir_word_t rd_word;
  dir_word_t word_fixed;
  dir_entry_t [ENTRIES_PER_WORD-1:0] ent_fixed;
  syn_vec_t ent_syn;
  ent_vec_t ent_corr;
  ent_vec_t ent_ue;
  logic [ENT_IDX_W-1:0] d2_entry;
  logic [ENT_W-1:0] d2_index;
  logic [ROW_W-1:0] row_fixed;
  logic [TAG_CW_W-1:0] tag_new;

  // D3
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
  way_vec_t cur_pending;
  way_vec_t cur_cand;
  blk_t d3_blk;
  logic [ENT_IDX_W-1:0] d3_entry;
  logic [ENT_W-1:0] d3_index;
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
  act_t own_act;
  logic [ENTRY_CHK_W-1:0] new_check;
  dir_cw_t new_cw;
  logic trk_write;
  logic scrub_write;
  logic word_write;
  logic word_may_write;
  dir_word_t word_out;
  logic tag_we;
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
  logic err_push;
  logic ue_load;

  // Sub-units
  way_vec_t wb_full;
  logic [WAYS-1:0][ADDR_W-1:0] wb_addr;
  logic data_hold_req;
  logic vq_space;
  logic vrd_valid;
  way_t vrd_way;
  logic [ADDR_W-1:0] vrd_addr;
  logic vrd_grant;
  dir_word_t vrd_data;
  logic fwr_valid;
  way_t fwr_way;
  logic [ADDR_W-1:0] fwr_addr;
  dir_word_t fwr_data;
  logic fwr_grant;
  logic evict_done;
  dset_t evict_set;
  way_t evict_way;
  dset_t fb_set;
  way_t fb_way;
  logic fb_evicting;
  logic fb_pending;
  logic inst_valid;
  dset_t inst_set;
  way_t inst_way;
  logic inst_dirty;
  logic [ERR_COUNT_W-1:0] err_count;
  logic ue_busy;

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  function automatic way_t first_way(way_vec_t vec);
    way_t way;
    logic found;
    way   = '0;
    found = 1'b0;
    for (int unsigned index = 0; index < WAYS; index++) begin
      if (vec[index] && !found) begin
        way   = WAY_W'(index);
        found = 1'b1;
      end
    end
    return way;
  endfunction

  // Bit offset of a way's tag in a row
  function automatic logic [ROW_OFS_W-1:0] tag_lsb(way_t way);
    return ROW_OFS_W'(way) * ROW_OFS_W'(TAG_CW_W);
  endfunction

  function automatic way_t onehot_way(way_vec_t vec);
    way_t way;
    way = '0;
    for (int unsigned index = 0; index < WAYS; index++) begin
      if (vec[index]) begin
        way = way | WAY_W'(index);
      end
    end
    return way;
  endfunction

  // Follow the tree, turning away from a subtree with no candidate
  function automatic way_t plru_pick(logic [PLRU_W-1:0] bits, way_vec_t mask);
    logic [3:0] half;
    logic [1:0] quarter;
    logic right;
    logic [1:0] node;
    way_t way;
    right = bits[0] ? (mask[7:4] != '0) : (mask[3:0] == '0);
    half = right ? mask[7:4] : mask[3:0];
    way[2] = right;
    right = bits[1+way[2]] ? (half[3:2] != '0) : (half[1:0] == '0);
    quarter = right ? half[3:2] : half[1:0];
    way[1] = right;
    node = {way[2], way[1]};
    way[0] = bits[3+node] ? quarter[1] : !quarter[0];
    return way;
  endfunction

  // ---------------------------------------------------------------------
  // D0: take a pass for a free set, read tags and way state
  // ---------------------------------------------------------------------

  assign pass_blk   = block_index(i_pass.addr);
  assign pass_index = entry_index(i_pass.addr);
  assign pass_set   = pass_blk[SET_W-1:0];
  assign scrub_set  = i_scrub_set[SET_W-1:0];

  // Stall rule 1
  always_comb begin
    pass_busy  = (d1_valid_r && (d1_set_r == pass_set)) || (d2_valid_r && (d2_set_r == pass_set)) ||
        (d3_valid_r && (d3_set_r == pass_set));
    scrub_busy = (d1_valid_r && (d1_set_r == scrub_set)) ||
        (d2_valid_r && (d2_set_r == scrub_set)) || (d3_valid_r && (d3_set_r == scrub_set));
    for (int unsigned way = 0; way < WAYS; way++) begin
      pass_busy  = pass_busy || (wb_full[way] && (wb_addr[way][ADDR_W-1:1] == pass_set));
      scrub_busy = scrub_busy || (wb_full[way] && (wb_addr[way][ADDR_W-1:1] == scrub_set));
    end
  end

  // Stall rule 2: a D3 write to a full buffer needs a cycle without a D1 read
  always_comb begin
    hold_write = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      hold_write = hold_write || (wb_full[way] && word_may_write && (d3_way_r == WAY_W'(way)));
    end
  end

  assign hold = d1_valid_r && (hold_write || data_hold_req);

  // Every pass in flight may queue one error record
  assign err_room = (32'(err_count) + 32'(d1_valid_r) + 32'(d2_valid_r) + 32'(d3_valid_r)) <
      ERR_DEPTH;
  assign scrub_idle = !(d1_valid_r && d1_scrub_r) && !(d2_valid_r && d2_scrub_r) &&
      !(d3_valid_r && d3_scrub_r) && !ue_busy;

  assign o_pass_ready = i_rst_n && !hold && !pass_busy && err_room;
  assign take_pass = i_pass_valid && o_pass_ready;
  assign o_scrub_ready = i_rst_n && !hold && !scrub_busy && err_room && scrub_idle && !take_pass;
  assign take_scrub = i_scrub_valid && o_scrub_ready;
  assign take = take_pass || take_scrub;
  assign d0_set = take_pass ? pass_set : scrub_set;

  // A held D1 reads its own set again
  assign tag_re = take || hold;
  assign tag_raddr = hold ? d1_set_r : d0_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d1_scrub_r <= 1'b0;
      d1_first_r <= 1'b0;
      d1_kill_r  <= 1'b0;
    end else begin
      d1_valid_r <= take || hold;
      d1_first_r <= take_pass;
      d1_kill_r  <= hold && d1_dead;
      if (take) begin
        d1_scrub_r <= take_scrub;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      d1_pass_r       <= i_pass;
      d1_set_r        <= d0_set;
      d1_word_r       <= take_pass ? pass_index[ENT_IDX_W-1] : i_scrub_word;
      d1_scrub_way_r  <= i_scrub_way;
      d1_tag_r        <= pass_blk[SET_W+:TAG_W];
      d1_valid_ways_r <= snap_valid;
      d1_dirty_r      <= snap_dirty;
      d1_pending_r    <= snap_pending;
      d1_evicting_r   <= snap_evicting;
      d1_protected_r  <= snap_protected;
      d1_plru_r       <= snap_plru;
    end
  end

  // ---------------------------------------------------------------------
  // D1: hit or victim, data read
  // ---------------------------------------------------------------------

  // The kill names the tracker pass taken in the cycle before
  assign d1_kill_now = d1_first_r && i_pass_kill;
  assign d1_dead = d1_kill_r || d1_kill_now;

  always_comb begin
    if (d1_scrub_r) begin
      rd_en = way_vec_t'(1) << d1_scrub_way_r;
      rd_en = rd_en & d1_valid_ways_r & ~d1_pending_r & ~d1_evicting_r;
    end else begin
      rd_en = hit_vec & ~d1_pending_r & {WAYS{!d1_pass_r.bad_addr}};
    end
    rd_en = rd_en & {WAYS{d1_valid_r && !hold}};
  end

  // Victim: an empty way first, else pseudo-LRU among the candidates
  assign cand = ~(d1_pending_r | d1_evicting_r | d1_protected_r);
  assign cand_free = cand & ~d1_valid_ways_r;
  assign victim_way = (cand_free != '0) ? first_way(cand_free) : plru_pick(d1_plru_r, cand);
  assign d1_way = d1_scrub_r ? d1_scrub_way_r : onehot_way(hit_vec);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= d1_valid_r && !hold && !d1_dead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r && !hold) begin
      d2_scrub_r       <= d1_scrub_r;
      d2_pass_r        <= d1_pass_r;
      d2_set_r         <= d1_set_r;
      d2_word_r        <= d1_word_r;
      d2_way_r         <= d1_way;
      d2_hit_r         <= hit_vec != '0;
      d2_hit_pending_r <= (hit_vec & d1_pending_r) != '0;
      d2_rd_r          <= rd_en != '0;
      d2_tag_err_r     <= tag_err;
      d2_tag_fixed_r   <= tag_fixed;
      d2_a_corr_r      <= tag_a_corr;
      d2_b_corr_r      <= tag_b_corr;
      d2_a_ue_r        <= tag_a_ue;
      d2_b_ue_r        <= tag_b_ue;
      d2_vic_ok_r      <= cand != '0;
      d2_vic_way_r     <= victim_way;
      d2_vic_evict_r   <= d1_valid_ways_r[victim_way] && d1_dirty_r[victim_way];
      d2_tag_r         <= d1_tag_r;
    end
  end

  // ---------------------------------------------------------------------
  // D2: check and correct the word, re-encode the tag row
  // ---------------------------------------------------------------------

  // An uncorrectable entry is rebuilt as shared by every agent with the
  // recover bit set, so the next look-up of its line recovers it and the
  // word never goes back with the bad code word in it.
  localparam dir_entry_t REBUILT = '{
      reserved: '0,
      recover: 1'b1,
      sharers: agent_vec_t'((AGENTS_MAX + 1)'(1) << AGENTS) - 1'b1,
      owner: '0,
      state: DIR_S
  };

  logic [ENTRY_CHK_W-1:0] rebuilt_check;

  pvh_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (ENTRY_CHK_W)
  ) u_enc_rebuilt (
      .i_data (REBUILT),
      .o_check(rebuilt_check)
  );

  for (genvar entry = 0; entry < ENTRIES_PER_WORD; entry++) begin : g_entry
    dir_cw_t cw;
    logic [ENTRY_W-1:0] fixed;
    logic [ENTRY_CHK_W-1:0] check_flip;
    logic corrected;
    logic uncorrectable;

    assign cw = rd_word[entry*ENTRY_CW_W+:ENTRY_CW_W];

    pvh_secded_dec #(
        .DATA_W(ENTRY_W),
        .CHK_W (ENTRY_CHK_W)
    ) u_dec (
        .i_data         (cw.entry),
        .i_check        (~cw.check_n),
        .o_data         (fixed),
        .o_syndrome     (ent_syn[entry]),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable)
    );

    // A flipped check bit shows as a one-hot syndrome
    assign check_flip = $onehot(ent_syn[entry]) ? ent_syn[entry] : '0;
    assign ent_fixed[entry] = dir_entry_t'(fixed);
    assign word_fixed[entry*ENTRY_CW_W+:ENTRY_CW_W] =
        uncorrectable ? {~rebuilt_check, REBUILT} : {cw.check_n ^ check_flip, fixed};
    assign ent_corr[entry] = d2_rd_r && corrected;
    assign ent_ue[entry] = d2_rd_r && uncorrectable;
  end

  assign d2_entry = entry_index(d2_pass_r.addr);
  assign d2_index = d2_entry[ENT_W-1:0];

  for (genvar way = 0; way < WAYS; way++) begin : g_tag_enc
    logic [TAG_CHK_W-1:0] check;

    pvh_secded_enc #(
        .DATA_W(TAG_W),
        .CHK_W (TAG_CHK_W)
    ) u_enc (
        .i_data (d2_tag_fixed_r[way]),
        .o_check(check)
    );

    assign row_fixed[way*TAG_CW_W+:TAG_CW_W] = {check, d2_tag_fixed_r[way]};
  end

  pvh_secded_enc #(
      .DATA_W(TAG_W),
      .CHK_W (TAG_CHK_W)
  ) u_enc_tag_new (
      .i_data (d2_tag_r),
      .o_check(tag_new[TAG_W+:TAG_CHK_W])
  );

  assign tag_new[0+:TAG_W] = d2_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r <= 1'b0;
    end else begin
      d3_valid_r <= d2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      d3_scrub_r       <= d2_scrub_r;
      d3_pass_r        <= d2_pass_r;
      d3_set_r         <= d2_set_r;
      d3_word_r        <= d2_word_r;
      d3_way_r         <= d2_way_r;
      d3_hit_r         <= d2_hit_r;
      d3_hit_pending_r <= d2_hit_pending_r;
      d3_rd_r          <= d2_rd_r;
      d3_tag_err_r     <= d2_tag_err_r;
      d3_row_r         <= row_fixed;
      d3_a_corr_r      <= d2_a_corr_r;
      d3_b_corr_r      <= d2_b_corr_r;
      d3_a_ue_r        <= d2_a_ue_r;
      d3_b_ue_r        <= d2_b_ue_r;
      d3_vic_ok_r      <= d2_vic_ok_r;
      d3_vic_way_r     <= d2_vic_way_r;
      d3_vic_evict_r   <= d2_vic_evict_r;
      d3_tag_new_r     <= tag_new;
      d3_word_data_r   <= word_fixed;
      d3_entry_r       <= ent_fixed[d2_index];
      d3_entry_ue_r    <= ent_ue[d2_index];
      d3_ent_corr_r    <= ent_corr;
      d3_ent_ue_r      <= ent_ue;
      d3_ent_syn_r     <= ent_syn;
    end
  end

  // ---------------------------------------------------------------------
  // D3: decide, write back, act
  // ---------------------------------------------------------------------

  assign d3_blk = block_index(d3_pass_r.addr);
  assign d3_entry = entry_index(d3_pass_r.addr);
  assign d3_index = d3_entry[ENT_W-1:0];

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

  assign vcrd_ok = !d3_vic_evict_r || (i_vcrd_avail && vq_space);
  assign alloc = trk_lookup_miss && d3_vic_ok_r && vcrd_ok;

  // Parks re-check the current state and replay when the event is in
  assign park_fill = (trk_on_pending && cur_pending[d3_way_r]) || alloc;
  assign park_way = trk_lookup_miss && !d3_vic_ok_r && (cur_cand == '0);
  assign park_vcrd = (trk_lookup_miss && d3_vic_ok_r && !vcrd_ok) || (trk_blind && !post_ok);
  assign replay = trk_tag_err || (trk_on_pending && !cur_pending[d3_way_r]) ||
      (trk_lookup_miss && !d3_vic_ok_r && (cur_cand != '0));
  assign park_fill_way = alloc ? d3_vic_way_r : d3_way_r;

  always_comb begin
    own_act = '0;
    own_act.valid = 1'b1;
    own_act.trk = d3_pass_r.trk;
    own_act.park = park_fill || park_way || park_vcrd;
    own_act.park_on = park_way ? PARK_WAY : park_vcrd ? PARK_VCRD : PARK_FILL;
    own_act.park_set = set_t'(d3_set_r);
    own_act.park_way = park_fill_way;
    own_act.replay = replay;
    own_act.src = d3_pass_r.src;
    own_act.txn = d3_pass_r.txn;
    own_act.addr = d3_pass_r.addr;
    own_act.op = d3_pass_r.op;
  end

  always_comb begin
    if (served) begin
      o_act = i_proto_act;
    end else if (is_trk) begin
      o_act = own_act;
    end else begin
      o_act = '0;
    end
  end

  // Protocol engine
  assign o_proto_valid = served;
  assign o_proto_pass = d3_pass_r;
  assign o_proto_hit = trk_serve_hit;
  assign o_proto_entry = trk_serve_hit ? d3_entry_r : '0;
  assign o_proto_ue = trk_serve_hit && d3_entry_ue_r;

  // New entry and word write-back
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

  always_comb begin
    word_out = d3_word_data_r;
    if (trk_serve_hit && i_proto_we) begin
      word_out[WORD_OFS_W'(d3_index)*WORD_OFS_W'(ENTRY_CW_W)+:ENTRY_CW_W] = new_cw;
    end
  end

  // Tags: repair the row or install the new block's tag
  always_comb begin
    tag_wrow = d3_row_r;
    if (alloc) begin
      tag_wrow[tag_lsb(d3_vic_way_r)+:TAG_CW_W] = d3_tag_new_r;
    end
  end

  assign tag_we = (d3_valid_r && d3_tag_err_r) || alloc;

  // Blocks rebuilt from the set and a stored tag
  assign scrub_blk = blk_t'({d3_row_r[tag_lsb(d3_way_r)+:TAG_W], d3_set_r});
  assign victim_blk = blk_t'({d3_row_r[tag_lsb(d3_vic_way_r)+:TAG_W], d3_set_r});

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
  assign o_probe_valid = d2_valid_r && !d2_scrub_r && !d2_tag_err_r && !d2_pass_r.bad_addr &&
      !d2_hit_r && (d2_pass_r.kind != PASS_LOOKUP);
  assign o_probe_blk = block_index(d2_pass_r.addr);

  assign o_post_valid = trk_blind && post_ok && i_proto_we;
  assign o_post.blk = d3_blk;
  assign o_post.index = d3_entry;
  assign o_post.cw = new_cw;

  // Errors. Entry errors count only when the word goes back corrected.
  assign log_entries = d3_valid_r && !d3_tag_err_r && d3_rd_r && (d3_scrub_r || trk_serve_hit);
  assign log_ent_corr = d3_ent_corr_r & {ENTRIES_PER_WORD{log_entries}};
  assign log_ent_ue = d3_ent_ue_r & {ENTRIES_PER_WORD{log_entries}};
  assign log_a_corr = d3_a_corr_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_b_corr = d3_b_corr_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_a_ue = d3_a_ue_r & ~d3_b_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_b_ue = d3_b_ue_r & ~d3_a_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign log_fatal = d3_a_ue_r & d3_b_ue_r & {WAYS{d3_valid_r && d3_tag_err_r}};
  assign err_push = (log_ent_corr | log_ent_ue) != '0 ||
      (log_a_corr | log_b_corr | log_a_ue | log_b_ue | log_fatal) != '0;
  assign ue_load = d3_valid_r && d3_scrub_r && !d3_tag_err_r && d3_rd_r && (d3_ent_ue_r != '0);

  // ---------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------

  pvh_dcache_tags #(
      .SETS(SETS)
  ) u_tags (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_re    (tag_re),
      .i_raddr (tag_raddr),
      .i_we    (tag_we),
      .i_waddr (d3_set_r),
      .i_wrow  (tag_wrow),
      .i_valid (d1_valid_ways_r),
      .i_tag   (d1_tag_r),
      .o_hit   (hit_vec),
      .o_err   (tag_err),
      .o_fixed (tag_fixed),
      .o_a_corr(tag_a_corr),
      .o_b_corr(tag_b_corr),
      .o_a_ue  (tag_a_ue),
      .o_b_ue  (tag_b_ue)
  );

  pvh_dcache_state #(
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_set        (d0_set),
      .o_rd_valid      (snap_valid),
      .o_rd_dirty      (snap_dirty),
      .o_rd_pending    (snap_pending),
      .o_rd_evicting   (snap_evicting),
      .o_rd_protected  (snap_protected),
      .o_rd_plru       (snap_plru),
      .i_cur_set       (d2_set_r),
      .o_cur_pending   (cur_pending),
      .o_cur_cand      (cur_cand),
      .i_fb_set        (fb_set),
      .i_fb_way        (fb_way),
      .o_fb_evicting   (fb_evicting),
      .o_fb_pending    (fb_pending),
      .i_d3_set        (d3_set_r),
      .i_alloc         (alloc),
      .i_alloc_way     (d3_vic_way_r),
      .i_alloc_evict   (d3_vic_evict_r),
      .i_touch         (trk_serve_hit || alloc),
      .i_touch_way     (alloc ? d3_vic_way_r : d3_way_r),
      .i_dirty         (word_write),
      .i_dirty_way     (d3_way_r),
      .i_drop          (log_fatal),
      .i_park_upd      (is_trk),
      .i_park_trk      (d3_pass_r.trk),
      .i_park_fill     (park_fill),
      .i_park_way      (park_fill_way),
      .i_inst_valid    (inst_valid),
      .i_inst_set      (inst_set),
      .i_inst_way      (inst_way),
      .i_inst_dirty    (inst_dirty),
      .i_evict_done    (evict_done),
      .i_evict_set     (evict_set),
      .i_evict_way     (evict_way),
      .o_install_valid (o_install_valid),
      .o_install_set   (o_install_set),
      .o_install_way   (o_install_way),
      .o_way_free_valid(o_way_free_valid),
      .o_way_free_set  (o_way_free_set)
  );

  pvh_dcache_data #(
      .SETS(SETS)
  ) u_data (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  ({d1_set_r, d1_word_r}),
      .o_rd_word  (rd_word),
      .i_wr_load  (word_may_write),
      .i_wr_valid (word_write),
      .i_wr_way   (d3_way_r),
      .i_wr_addr  ({d3_set_r, d3_word_r}),
      .i_wr_data  (word_out),
      .o_wb_full  (wb_full),
      .o_wb_addr  (wb_addr),
      .i_vrd_valid(vrd_valid),
      .i_vrd_way  (vrd_way),
      .i_vrd_addr (vrd_addr),
      .o_vrd_grant(vrd_grant),
      .o_vrd_data (vrd_data),
      .i_fwr_valid(fwr_valid),
      .i_fwr_way  (fwr_way),
      .i_fwr_addr (fwr_addr),
      .i_fwr_data (fwr_data),
      .o_fwr_grant(fwr_grant),
      .o_hold_req (data_hold_req)
  );

  pvh_dcache_fill #(
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_vq_push     (o_vcrd_take),
      .i_vq_set      (d3_set_r),
      .i_vq_way      (d3_vic_way_r),
      .i_vq_blk      (victim_blk),
      .o_vq_space    (vq_space),
      .o_vrd_valid   (vrd_valid),
      .o_vrd_way     (vrd_way),
      .o_vrd_addr    (vrd_addr),
      .i_vrd_grant   (vrd_grant),
      .i_vrd_data    (vrd_data),
      .o_victim_valid(o_victim_valid),
      .i_victim_ready(i_victim_ready),
      .o_victim      (o_victim),
      .o_evict_done  (evict_done),
      .o_evict_set   (evict_set),
      .o_evict_way   (evict_way),
      .i_fill_valid  (i_fill_valid),
      .o_fill_ready  (o_fill_ready),
      .i_fill        (i_fill),
      .o_fill_set    (fb_set),
      .o_fill_way    (fb_way),
      .i_fill_blocked(fb_evicting),
      .o_fwr_valid   (fwr_valid),
      .o_fwr_way     (fwr_way),
      .o_fwr_addr    (fwr_addr),
      .o_fwr_data    (fwr_data),
      .i_fwr_grant   (fwr_grant),
      .o_inst_valid  (inst_valid),
      .o_inst_set    (inst_set),
      .o_inst_way    (inst_way),
      .o_inst_dirty  (inst_dirty)
  );

  pvh_dcache_err #(
      .SETS (SETS),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_push          (err_push),
      .i_blk           (d3_scrub_r ? scrub_blk : d3_blk),
      .i_set           (d3_set_r),
      .i_way           (d3_way_r),
      .i_word          (d3_word_r),
      .i_ent_corr      (log_ent_corr),
      .i_ent_ue        (log_ent_ue),
      .i_ent_syn       (d3_ent_syn_r),
      .i_tag_a_corr    (log_a_corr),
      .i_tag_b_corr    (log_b_corr),
      .i_tag_a_ue      (log_a_ue),
      .i_tag_b_ue      (log_b_ue),
      .i_tag_fatal     (log_fatal),
      .o_count         (err_count),
      .o_err           (o_err),
      .i_ue_load       (ue_load),
      .i_ue_blk        (scrub_blk),
      .i_ue_word       (d3_word_r),
      .i_ue_mask       (d3_ent_ue_r),
      .o_ue_busy       (ue_busy),
      .o_scrub_ue_valid(o_scrub_ue_valid),
      .o_scrub_ue_line (o_scrub_ue_line)
  );

  // Every event is counted in the cycle after D3 finds it, whatever becomes
  // of its record
  err_cnt_t err_cnt_nxt;
  err_cnt_t err_cnt_r;

  always_comb begin
    err_cnt_nxt = '0;
    err_cnt_nxt[ERR_CORRECTED] =
        ERR_CNT_W'(unsigned'($countones({log_ent_corr, log_a_corr, log_b_corr})));
    err_cnt_nxt[ERR_UNCORR] = ERR_CNT_W'(unsigned'($countones({log_ent_ue, log_a_ue, log_b_ue})));
    err_cnt_nxt[ERR_FATAL] = ERR_CNT_W'(unsigned'($countones(log_fatal)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r <= err_cnt_nxt;
    end
  end

  assign o_err_cnt = err_cnt_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Stall rule 1: one pass per set in D1 to D3, none behind a buffered write
  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!(d1_valid_r && d2_valid_r) || (d1_set_r != d2_set_r)) &&
      (!(d1_valid_r && d3_valid_r) || (d1_set_r != d3_set_r)) &&
      (!(d2_valid_r && d3_valid_r) || (d2_set_r != d3_set_r)));
  a_take_free_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_pass |-> !pass_busy) and (take_scrub |-> !scrub_busy));
  a_tracker_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_pass && take_scrub));

  // Stall rule 2: a held D1 reads nothing and takes nothing
  a_hold_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> (rd_en == '0) && !take);

  // One-hot hit once the tags check clean
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d1_valid_r && !d1_scrub_r && !tag_err) |-> $onehot0(
      hit_vec
  ));

  // No write to a way that is pending or being evicted
  a_write_settled_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_write |-> !cur_pending[d3_way_r]);
  a_fill_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwr_valid |-> fb_pending && !fb_evicting);

  // Exactly one outcome for every tracker pass in D3
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_trk |-> $onehot(
      {served, park_fill, park_way, park_vcrd, replay}
  ));
  a_proto_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      served |-> i_proto_act.valid && (i_proto_act.trk == d3_pass_r.trk));
  a_proto_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !served |-> !i_proto_act.valid);
  a_proto_agents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (served && i_proto_we) |-> ((32'(i_proto_entry.sharers) >> AGENTS) == 0));

  // Stored tags hold every block index below the 32-bit DIR_BLOCKS
  a_tag_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_pass && !i_pass.bad_addr) |->
      ((BLK_W - SET_W + 1)'(pass_blk[BLK_W-1:SET_W]) < (BLK_W - SET_W + 1)'(TAG_LIMIT)));
  a_scrub_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_valid |-> (32'(i_scrub_set) < SETS));
  a_word_matches_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d2_valid_r && !d2_scrub_r) |-> (d2_entry[ENT_IDX_W-1] == d2_word_r));
  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_push |-> (32'(err_count) < ERR_DEPTH));
`endif

endmodule
