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
    input  logic  i_pass_bad,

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
  logic [DATA_BANKS-1:0] rd_en;
  dset_t rd_row;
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
  logic d3_valid;
  logic d3_scrub;
  dset_t d3_set;
  way_t d3_way;
  logic d3_word;
  way_vec_t cur_pending;
  way_vec_t cur_cand;
  logic vq_take;
  blk_t victim_blk;
  logic alloc;
  way_t vic_way;
  logic vic_evict;
  logic touch;
  way_t touch_way;
  way_vec_t drop;
  logic park_upd;
  trk_t park_trk;
  logic park_fill;
  way_t park_way;
  logic tag_we;
  logic [ROW_W-1:0] tag_wrow;
  logic word_may_write;
  logic word_write;
  dir_word_t word_out;
  logic word_insert;
  logic [ENT_W-1:0] word_index;
  logic err_push;
  blk_t err_blk;
  ent_vec_t log_ent_corr;
  ent_vec_t log_ent_ue;
  syn_vec_t log_ent_syn;
  way_vec_t log_a_corr;
  way_vec_t log_b_corr;
  way_vec_t log_a_ue;
  way_vec_t log_b_ue;
  way_vec_t log_fatal;
  logic ue_load;
  blk_t ue_blk;
  ent_vec_t ue_mask;

  // Sub-units
  logic [DATA_BANKS-1:0] wb_full;
  logic [DATA_BANKS-1:0][SET_W-1:0] wb_set;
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
      .i_pass_bad      (i_pass_bad),
      .i_scrub_valid   (i_scrub_valid),
      .o_scrub_ready   (o_scrub_ready),
      .i_scrub_set     (i_scrub_set),
      .i_scrub_way     (i_scrub_way),
      .i_scrub_word    (i_scrub_word),
      .i_d2_valid      (d2_valid),
      .i_d2_set        (d2_set),
      .i_d2_scrub      (d2_scrub),
      .i_d3_valid      (d3_valid),
      .i_d3_set        (d3_set),
      .i_d3_scrub      (d3_scrub),
      .i_d3_way        (d3_way),
      .i_d3_may_write  (word_may_write),
      .i_wb_full       (wb_full),
      .i_wb_set        (wb_set),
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
      .o_rd_row        (rd_row),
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

  // ---------------------------------------------------------------------
  // D3: decide, write back, act
  // ---------------------------------------------------------------------

  pvh_dcache_decide #(
      .AGENTS(AGENTS),
      .SETS  (SETS)
  ) u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_d2_valid      (d2_valid),
      .i_d2_scrub      (d2_scrub),
      .i_d2_pass       (d2_pass),
      .i_d2_set        (d2_set),
      .i_d2_word       (d2_word),
      .i_d2_way        (d2_way),
      .i_d2_hit        (d2_hit),
      .i_d2_hit_pending(d2_hit_pending),
      .i_d2_rd         (d2_rd),
      .i_d2_tag_err    (d2_tag_err),
      .i_d2_a_corr     (d2_a_corr),
      .i_d2_b_corr     (d2_b_corr),
      .i_d2_a_ue       (d2_a_ue),
      .i_d2_b_ue       (d2_b_ue),
      .i_d2_vic_ok     (d2_vic_ok),
      .i_d2_vic_way    (d2_vic_way),
      .i_d2_vic_evict  (d2_vic_evict),
      .i_row_fixed     (row_fixed),
      .i_tag_new       (tag_new),
      .i_word_fixed    (word_fixed),
      .i_entry         (d2_entry_fixed),
      .i_entry_ue      (d2_entry_ue),
      .i_ent_corr      (ent_corr),
      .i_ent_ue        (ent_ue),
      .i_ent_syn       (ent_syn),
      .o_d3_valid      (d3_valid),
      .o_d3_scrub      (d3_scrub),
      .o_d3_set        (d3_set),
      .o_d3_way        (d3_way),
      .o_d3_word       (d3_word),
      .i_cur_pending   (cur_pending),
      .i_cur_cand      (cur_cand),
      .o_proto_valid   (o_proto_valid),
      .o_proto_pass    (o_proto_pass),
      .o_proto_hit     (o_proto_hit),
      .o_proto_entry   (o_proto_entry),
      .o_proto_ue      (o_proto_ue),
      .i_proto_entry   (i_proto_entry),
      .i_proto_we      (i_proto_we),
      .i_proto_act     (i_proto_act),
      .o_act           (o_act),
      .o_fill_req_valid(o_fill_req_valid),
      .o_fill_req      (o_fill_req),
      .i_vcrd_avail    (i_vcrd_avail),
      .i_vq_space      (vq_space),
      .o_vcrd_take     (vq_take),
      .o_vcrd_blk      (victim_blk),
      .o_probe_valid   (o_probe_valid),
      .o_probe_blk     (o_probe_blk),
      .i_probe_hit     (i_probe_hit),
      .o_post_valid    (o_post_valid),
      .o_post          (o_post),
      .o_alloc         (alloc),
      .o_vic_way       (vic_way),
      .o_vic_evict     (vic_evict),
      .o_touch         (touch),
      .o_touch_way     (touch_way),
      .o_drop          (drop),
      .o_park_upd      (park_upd),
      .o_park_trk      (park_trk),
      .o_park_fill     (park_fill),
      .o_park_way      (park_way),
      .o_tag_we        (tag_we),
      .o_tag_wrow      (tag_wrow),
      .o_word_may_write(word_may_write),
      .o_word_write    (word_write),
      .o_word          (word_out),
      .o_insert        (word_insert),
      .o_index         (word_index),
      .o_err_push      (err_push),
      .o_err_blk       (err_blk),
      .o_ent_corr      (log_ent_corr),
      .o_ent_ue        (log_ent_ue),
      .o_ent_syn       (log_ent_syn),
      .o_tag_a_corr    (log_a_corr),
      .o_tag_b_corr    (log_b_corr),
      .o_tag_a_ue      (log_a_ue),
      .o_tag_b_ue      (log_b_ue),
      .o_tag_fatal     (log_fatal),
      .o_ue_load       (ue_load),
      .o_ue_blk        (ue_blk),
      .o_ue_mask       (ue_mask)
  );

  assign o_vcrd_take = vq_take;
  assign o_vcrd_blk  = victim_blk;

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
      .i_waddr  (d3_set),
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
      .i_d3_set        (d3_set),
      .i_alloc         (alloc),
      .i_alloc_way     (vic_way),
      .i_alloc_evict   (vic_evict),
      .i_touch         (touch),
      .i_touch_way     (touch_way),
      .i_dirty         (word_write),
      .i_dirty_way     (d3_way),
      .i_drop          (drop),
      .i_park_upd      (park_upd),
      .i_park_trk      (park_trk),
      .i_park_fill     (park_fill),
      .i_park_way      (park_way),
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
      .i_rd_row   (rd_row),
      .o_rd_word  (rd_word),
      .i_wr_load  (word_may_write),
      .i_wr_valid (word_write),
      .i_wr_way   (d3_way),
      .i_wr_addr  ({d3_set, d3_word}),
      .i_wr_data  (word_out),
      .i_wr_insert(word_insert),
      .i_wr_index (word_index),
      .i_wr_entry (i_proto_entry),
      .o_wb_full  (wb_full),
      .o_wb_set   (wb_set),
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
      .i_vq_push     (vq_take),
      .i_vq_set      (d3_set),
      .i_vq_way      (vic_way),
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
      .i_blk           (err_blk),
      .i_set           (d3_set),
      .i_way           (d3_way),
      .i_word          (d3_word),
      .i_ent_corr      (log_ent_corr),
      .i_ent_ue        (log_ent_ue),
      .i_ent_syn       (log_ent_syn),
      .i_tag_a_corr    (log_a_corr),
      .i_tag_b_corr    (log_b_corr),
      .i_tag_a_ue      (log_a_ue),
      .i_tag_b_ue      (log_b_ue),
      .i_tag_fatal     (log_fatal),
      .o_count         (err_count),
      .o_err           (o_err),
      .o_err_cnt       (o_err_cnt),
      .i_ue_load       (ue_load),
      .i_ue_blk        (ue_blk),
      .i_ue_word       (d3_word),
      .i_ue_mask       (ue_mask),
      .o_ue_busy       (ue_busy),
      .o_scrub_ue_valid(o_scrub_ue_valid),
      .o_scrub_ue_line (o_scrub_ue_line)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // One-hot hit once the tags check clean
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d1_go && !d1_scrub && !tag_err) |-> $onehot0(
      hit_vec
  ));

  // No fill write to a way that is being evicted
  a_fill_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwr_valid |-> fb_pending && !fb_evicting);

  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_push |-> (32'(err_count) < ERR_DEPTH));
`endif

endmodule
