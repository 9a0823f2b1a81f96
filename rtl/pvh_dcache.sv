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

  // D0 and D1
  logic tag_re;
  dset_t tag_raddr;
  way_vec_t tag_valid;
  logic [TAG_W-1:0] tag_cmp;
  logic [1:0][SET_W-1:0] snap_set;
  logic [1:0][WAYS-1:0] snap_valid;
  logic [1:0][WAYS-1:0] snap_dirty;
  logic [1:0][WAYS-1:0] snap_pending;
  logic [1:0][WAYS-1:0] snap_evicting;
  logic [1:0][WAYS-1:0] snap_protected;
  logic [1:0][PLRU_W-1:0] snap_plru;
  way_vec_t rd_en;
  logic [ADDR_W-1:0] rd_addr;
  way_vec_t hit_vec;
  logic tag_err;
  tag_vec_t tag_fixed_a;
  tag_vec_t tag_fixed_b;
  way_vec_t tag_use_b;
  way_vec_t tag_a_corr;
  way_vec_t tag_b_corr;
  way_vec_t tag_a_ue;
  way_vec_t tag_b_ue;
  logic d1_go;
  logic d1_live;
  logic d1_scrub;
  pass_t d1_pass;
  dset_t d1_set;
  logic d1_word;
  way_t d1_way;
  logic d1_hit;
  logic d1_hit_pending;
  logic d1_rd;
  logic d1_vic_ok;
  way_t d1_vic_way;
  logic d1_vic_evict;
  logic [TAG_W-1:0] d1_tag;

  // D2
  logic d2_valid;
  logic d2_scrub;
  pass_t d2_pass;
  dset_t d2_set;
  logic d2_word;
  way_t d2_way;
  logic d2_hit;
  logic d2_hit_pending;
  logic d2_rd;
  logic d2_tag_err;
  way_vec_t d2_a_corr;
  way_vec_t d2_b_corr;
  way_vec_t d2_a_ue;
  way_vec_t d2_b_ue;
  logic d2_vic_ok;
  way_t d2_vic_way;
  logic d2_vic_evict;
  dir_word_t rd_word;
  dir_word_t word_fixed;
  dir_entry_t d2_entry_fixed;
  logic d2_entry_ue;
  ent_vec_t ent_corr;
  ent_vec_t ent_ue;
  syn_vec_t ent_syn;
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

  // Bit offset of a way's tag in a row
  function automatic logic [ROW_OFS_W-1:0] tag_lsb(way_t way);
    return ROW_OFS_W'(way) * ROW_OFS_W'(TAG_CW_W);
  endfunction


  // ---------------------------------------------------------------------
  // D0 and D1
  // ---------------------------------------------------------------------

  pvh_dcache_front #(
      .SETS     (SETS),
      .ERR_DEPTH(ERR_DEPTH)
  ) u_front (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pass_valid    (i_pass_valid),
      .o_pass_ready    (o_pass_ready),
      .i_pass          (i_pass),
      .i_pass_kill     (i_pass_kill),
      .i_scrub_valid   (i_scrub_valid),
      .o_scrub_ready   (o_scrub_ready),
      .i_scrub_set     (i_scrub_set),
      .i_scrub_way     (i_scrub_way),
      .i_scrub_word    (i_scrub_word),
      .i_d2_valid      (d2_valid),
      .i_d2_set        (d2_set),
      .i_d2_scrub      (d2_scrub),
      .i_d3_valid      (d3_valid_r),
      .i_d3_set        (d3_set_r),
      .i_d3_scrub      (d3_scrub_r),
      .i_d3_way        (d3_way_r),
      .i_d3_may_write  (word_may_write),
      .i_wb_full       (wb_full),
      .i_wb_addr       (wb_addr),
      .i_data_hold_req (data_hold_req),
      .i_err_count     (err_count),
      .i_ue_busy       (ue_busy),
      .o_tag_re        (tag_re),
      .o_tag_raddr     (tag_raddr),
      .o_tag_valid     (tag_valid),
      .o_tag           (tag_cmp),
      .i_hit           (hit_vec),
      .o_snap_set      (snap_set),
      .i_snap_valid    (snap_valid),
      .i_snap_dirty    (snap_dirty),
      .i_snap_pending  (snap_pending),
      .i_snap_evicting (snap_evicting),
      .i_snap_protected(snap_protected),
      .i_snap_plru     (snap_plru),
      .o_rd_en         (rd_en),
      .o_rd_addr       (rd_addr),
      .o_d1_go         (d1_go),
      .o_d1_live       (d1_live),
      .o_d1_scrub      (d1_scrub),
      .o_d1_pass       (d1_pass),
      .o_d1_set        (d1_set),
      .o_d1_word       (d1_word),
      .o_d1_way        (d1_way),
      .o_d1_hit        (d1_hit),
      .o_d1_hit_pending(d1_hit_pending),
      .o_d1_rd         (d1_rd),
      .o_d1_vic_ok     (d1_vic_ok),
      .o_d1_vic_way    (d1_vic_way),
      .o_d1_vic_evict  (d1_vic_evict),
      .o_d1_tag        (d1_tag)
  );

  // ---------------------------------------------------------------------
  // D2
  // ---------------------------------------------------------------------

  pvh_dcache_check #(
      .SETS(SETS)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_d1_go         (d1_go),
      .i_d1_live       (d1_live),
      .i_d1_scrub      (d1_scrub),
      .i_d1_pass       (d1_pass),
      .i_d1_set        (d1_set),
      .i_d1_word       (d1_word),
      .i_d1_way        (d1_way),
      .i_d1_hit        (d1_hit),
      .i_d1_hit_pending(d1_hit_pending),
      .i_d1_rd         (d1_rd),
      .i_d1_vic_ok     (d1_vic_ok),
      .i_d1_vic_way    (d1_vic_way),
      .i_d1_vic_evict  (d1_vic_evict),
      .i_d1_tag        (d1_tag),
      .i_tag_err       (tag_err),
      .i_tag_fixed_a   (tag_fixed_a),
      .i_tag_fixed_b   (tag_fixed_b),
      .i_tag_use_b     (tag_use_b),
      .i_tag_a_corr    (tag_a_corr),
      .i_tag_b_corr    (tag_b_corr),
      .i_tag_a_ue      (tag_a_ue),
      .i_tag_b_ue      (tag_b_ue),
      .i_rd_word       (rd_word),
      .o_d2_valid      (d2_valid),
      .o_d2_scrub      (d2_scrub),
      .o_d2_pass       (d2_pass),
      .o_d2_set        (d2_set),
      .o_d2_word       (d2_word),
      .o_d2_way        (d2_way),
      .o_d2_hit        (d2_hit),
      .o_d2_hit_pending(d2_hit_pending),
      .o_d2_rd         (d2_rd),
      .o_d2_tag_err    (d2_tag_err),
      .o_d2_a_corr     (d2_a_corr),
      .o_d2_b_corr     (d2_b_corr),
      .o_d2_a_ue       (d2_a_ue),
      .o_d2_b_ue       (d2_b_ue),
      .o_d2_vic_ok     (d2_vic_ok),
      .o_d2_vic_way    (d2_vic_way),
      .o_d2_vic_evict  (d2_vic_evict),
      .o_row_fixed     (row_fixed),
      .o_tag_new       (tag_new),
      .o_word_fixed    (word_fixed),
      .o_entry         (d2_entry_fixed),
      .o_entry_ue      (d2_entry_ue),
      .o_ent_corr      (ent_corr),
      .o_ent_ue        (ent_ue),
      .o_ent_syn       (ent_syn)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r <= 1'b0;
    end else begin
      d3_valid_r <= d2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid) begin
      d3_scrub_r       <= d2_scrub;
      d3_pass_r        <= d2_pass;
      d3_set_r         <= d2_set;
      d3_word_r        <= d2_word;
      d3_way_r         <= d2_way;
      d3_hit_r         <= d2_hit;
      d3_hit_pending_r <= d2_hit_pending;
      d3_rd_r          <= d2_rd;
      d3_tag_err_r     <= d2_tag_err;
      d3_row_r         <= row_fixed;
      d3_a_corr_r      <= d2_a_corr;
      d3_b_corr_r      <= d2_b_corr;
      d3_a_ue_r        <= d2_a_ue;
      d3_b_ue_r        <= d2_b_ue;
      d3_vic_ok_r      <= d2_vic_ok;
      d3_vic_way_r     <= d2_vic_way;
      d3_vic_evict_r   <= d2_vic_evict;
      d3_tag_new_r     <= tag_new;
      d3_word_data_r   <= word_fixed;
      d3_entry_r       <= d2_entry_fixed;
      d3_entry_ue_r    <= d2_entry_ue;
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
  localparam dir_entry_t REBUILT = '{
      reserved: '0,
      recover: 1'b1,
      sharers: agent_vec_t'((AGENTS_MAX + 1)'(1) << AGENTS) - 1'b1,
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
  assign o_probe_valid = d2_valid && !d2_scrub && !d2_tag_err && !d2_pass.bad_addr && !d2_hit &&
      (d2_pass.kind != PASS_LOOKUP);
  assign o_probe_blk = block_index(d2_pass.addr);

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
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_re     (tag_re),
      .i_raddr  (tag_raddr),
      .i_we     (tag_we),
      .i_waddr  (d3_set_r),
      .i_wrow   (tag_wrow),
      .i_valid  (tag_valid),
      .i_tag    (tag_cmp),
      .o_hit    (hit_vec),
      .o_err    (tag_err),
      .o_fixed_a(tag_fixed_a),
      .o_fixed_b(tag_fixed_b),
      .o_use_b  (tag_use_b),
      .o_a_corr (tag_a_corr),
      .o_b_corr (tag_b_corr),
      .o_a_ue   (tag_a_ue),
      .o_b_ue   (tag_b_ue)
  );

  pvh_dcache_state #(
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_set        (snap_set),
      .o_rd_valid      (snap_valid),
      .o_rd_dirty      (snap_dirty),
      .o_rd_pending    (snap_pending),
      .o_rd_evicting   (snap_evicting),
      .o_rd_protected  (snap_protected),
      .o_rd_plru       (snap_plru),
      .i_cur_set       (d2_set),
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
      .i_rd_addr  (rd_addr),
      .o_rd_word  (rd_word),
      .i_wr_load  (word_may_write),
      .i_wr_valid (word_write),
      .i_wr_way   (d3_way_r),
      .i_wr_addr  ({d3_set_r, d3_word_r}),
      .i_wr_data  (word_out),
      .i_wr_insert(trk_serve_hit && i_proto_we),
      .i_wr_index (d3_index),
      .i_wr_entry (i_proto_entry),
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
      .o_err_cnt       (o_err_cnt),
      .i_ue_load       (ue_load),
      .i_ue_blk        (scrub_blk),
      .i_ue_word       (d3_word_r),
      .i_ue_mask       (d3_ent_ue_r),
      .o_ue_busy       (ue_busy),
      .o_scrub_ue_valid(o_scrub_ue_valid),
      .o_scrub_ue_line (o_scrub_ue_line)
  );


  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Stall rule 1: one pass per set in D2 and D3
  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(d2_valid && d3_valid_r) || (d2_set != d3_set_r));

  // One-hot hit once the tags check clean
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d1_go && !d1_scrub && !tag_err) |-> $onehot0(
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

  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_push |-> (32'(err_count) < ERR_DEPTH));
  a_post_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid |-> i_probe_hit || i_vcrd_avail);
`endif

endmodule
