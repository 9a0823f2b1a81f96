// Formal harness of pvh_dcache_decide at 4 agents and 16 sets, with the D2
// pass, the current way state, the credits and pvh_proto as free inputs.
module fv_dcache_decide
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = 4,
    parameter int unsigned SETS   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_d2_valid,
    input logic                         i_d2_scrub,
    input pass_t                        i_d2_pass,
    input logic  [    $clog2(SETS)-1:0] i_d2_set,
    input logic                         i_d2_word,
    input way_t                         i_d2_way,
    input logic                         i_d2_hit,
    input logic                         i_d2_hit_pending,
    input logic                         i_d2_rd,
    input logic                         i_d2_tag_err,
    input logic                         i_d2_vic_ok,
    input way_t                         i_d2_vic_way,
    input logic                         i_d2_vic_evict,
    input logic  [ENTRIES_PER_WORD-1:0] i_ent_corr,
    input logic  [ENTRIES_PER_WORD-1:0] i_ent_ue,

    input logic [WAYS-1:0] i_cur_pending,
    input logic [WAYS-1:0] i_cur_cand,
    input logic            i_vcrd_avail,
    input logic            i_vq_space,
    input logic            i_probe_hit,

    input logic i_proto_we,
    input act_t i_proto_act
);

  localparam int unsigned SET_W = $clog2(SETS);

  typedef logic [SET_W-1:0] index_t;

  // Reset in the first cycle, and at any time later
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // D1 reads the word of every tracker hit on a way that is not pending
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_d2_valid && !i_d2_scrub && !i_d2_pass.bad_addr && i_d2_hit &&
                !i_d2_hit_pending) || i_d2_rd);
    end
  end

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  logic      proto_valid;
  logic      proto_hit;
  act_t      act;
  logic      fill_req_valid;
  fill_req_t fill_req;
  logic      vcrd_take;
  logic      post_valid;
  logic      park_upd;
  trk_t      park_trk;
  logic      park_fill;
  way_t      park_way;
  logic      tag_we;
  logic      word_write;

  // The word, the tag row and the entries do not reach the decision, so
  // they are held at zero to keep the state small
  pvh_dcache_decide #(
      .AGENTS(AGENTS),
      .SETS  (SETS)
  ) u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_d2_valid      (i_d2_valid),
      .i_d2_scrub      (i_d2_scrub),
      .i_d2_pass       (i_d2_pass),
      .i_d2_set        (i_d2_set),
      .i_d2_word       (i_d2_word),
      .i_d2_way        (i_d2_way),
      .i_d2_hit        (i_d2_hit),
      .i_d2_hit_pending(i_d2_hit_pending),
      .i_d2_rd         (i_d2_rd),
      .i_d2_tag_err    (i_d2_tag_err),
      .i_d2_a_corr     ('0),
      .i_d2_b_corr     ('0),
      .i_d2_a_ue       ('0),
      .i_d2_b_ue       ('0),
      .i_d2_vic_ok     (i_d2_vic_ok),
      .i_d2_vic_way    (i_d2_vic_way),
      .i_d2_vic_evict  (i_d2_vic_evict),
      .i_row_fixed     ('0),
      .i_tag_new       ('0),
      .i_word_fixed    ('0),
      .i_entry         ('0),
      .i_entry_ue      (1'b0),
      .i_ent_corr      (i_ent_corr),
      .i_ent_ue        (i_ent_ue),
      .i_ent_syn       ('0),
      .o_d3_valid      (),
      .o_d3_scrub      (),
      .o_d3_set        (),
      .o_d3_way        (),
      .o_d3_word       (),
      .i_cur_pending   (i_cur_pending),
      .i_cur_cand      (i_cur_cand),
      .o_proto_valid   (proto_valid),
      .o_proto_pass    (),
      .o_proto_hit     (proto_hit),
      .o_proto_entry   (),
      .o_proto_ue      (),
      .i_proto_entry   ('0),
      .i_proto_we      (i_proto_we),
      .i_proto_act     (i_proto_act),
      .o_act           (act),
      .o_fill_req_valid(fill_req_valid),
      .o_fill_req      (fill_req),
      .i_vcrd_avail    (i_vcrd_avail),
      .i_vq_space      (i_vq_space),
      .o_vcrd_take     (vcrd_take),
      .o_vcrd_blk      (),
      .o_probe_valid   (),
      .o_probe_blk     (),
      .i_probe_hit     (i_probe_hit),
      .o_post_valid    (post_valid),
      .o_post          (),
      .o_alloc         (),
      .o_vic_way       (),
      .o_vic_evict     (),
      .o_touch         (),
      .o_touch_way     (),
      .o_drop          (),
      .o_park_upd      (park_upd),
      .o_park_trk      (park_trk),
      .o_park_fill     (park_fill),
      .o_park_way      (park_way),
      .o_tag_we        (tag_we),
      .o_tag_wrow      (),
      .o_word_may_write(),
      .o_word_write    (word_write),
      .o_word          (),
      .o_insert        (),
      .o_index         (),
      .o_err_push      (),
      .o_err_blk       (),
      .o_ent_corr      (),
      .o_ent_ue        (),
      .o_ent_syn       (),
      .o_tag_a_corr    (),
      .o_tag_b_corr    (),
      .o_tag_a_ue      (),
      .o_tag_b_ue      (),
      .o_tag_fatal     (),
      .o_ue_load       (),
      .o_ue_blk        (),
      .o_ue_mask       ()
  );

  // ---------------------------------------------------------------------
  // Model: the pass in D3 and its outcome as the design document states it
  // ---------------------------------------------------------------------
  logic   pass_r;
  logic   scrub_r;
  logic   tag_err_r;
  logic   bad_r;
  logic   lookup_r;
  trk_t   trk_r;
  index_t set_r;
  way_t   way_r;
  logic   hit_r;
  logic   hit_pending_r;
  logic   rd_r;
  logic   vic_ok_r;
  way_t   vic_way_r;
  logic   vic_evict_r;
  logic   fixed_r;
  pass_t  copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= 1'b0;
    end else begin
      pass_r <= i_d2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d2_valid) begin
      scrub_r       <= i_d2_scrub;
      tag_err_r     <= i_d2_tag_err;
      bad_r         <= i_d2_pass.bad_addr;
      lookup_r      <= (i_d2_pass.kind == PASS_LOOKUP);
      trk_r         <= i_d2_pass.trk;
      copy_r        <= i_d2_pass;
      set_r         <= i_d2_set;
      way_r         <= i_d2_way;
      hit_r         <= i_d2_hit;
      hit_pending_r <= i_d2_hit_pending;
      rd_r          <= i_d2_rd;
      vic_ok_r      <= i_d2_vic_ok;
      vic_way_r     <= i_d2_vic_way;
      vic_evict_r   <= i_d2_vic_evict;
      fixed_r       <= ((i_ent_corr | i_ent_ue) != '0);
    end
  end

  logic trk_pass;
  logic clean;
  logic hit_serve;
  logic hit_park;
  logic hit_replay;
  logic miss_alloc;
  logic miss_no_credit;
  logic miss_park_way;
  logic miss_replay;
  logic blind_serve;
  logic blind_park;
  logic serve;
  logic park;
  logic replay;

  // A tag error replays, a bad address is answered by pvh_proto, and the
  // rest follow the hit, the victim and the re-check of the current state
  assign trk_pass = pass_r && !scrub_r;
  assign clean = trk_pass && !tag_err_r && !bad_r;
  assign hit_serve = clean && hit_r && !hit_pending_r;
  assign hit_park = clean && hit_r && hit_pending_r && i_cur_pending[way_r];
  assign hit_replay = clean && hit_r && hit_pending_r && !i_cur_pending[way_r];
  assign miss_alloc = clean && !hit_r && lookup_r && vic_ok_r &&
      (!vic_evict_r || (i_vcrd_avail && i_vq_space));
  assign miss_no_credit = clean && !hit_r && lookup_r && vic_ok_r && vic_evict_r &&
      !(i_vcrd_avail && i_vq_space);
  assign miss_park_way = clean && !hit_r && lookup_r && !vic_ok_r && (i_cur_cand == '0);
  assign miss_replay = clean && !hit_r && lookup_r && !vic_ok_r && (i_cur_cand != '0);
  assign blind_serve = clean && !hit_r && !lookup_r && (i_probe_hit || i_vcrd_avail);
  assign blind_park = clean && !hit_r && !lookup_r && !(i_probe_hit || i_vcrd_avail);

  assign serve = (trk_pass && !tag_err_r && bad_r) || hit_serve || blind_serve;
  assign park = hit_park || miss_alloc || miss_no_credit || miss_park_way || blind_park;
  assign replay = (trk_pass && tag_err_r) || hit_replay || miss_replay;

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  // The model gives every tracker pass exactly one outcome
  a_model_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !trk_pass || ((32'(serve) + 32'(park) + 32'(replay)) == 1));

  // pvh_proto sees exactly the passes to serve, and only a clean hit as a hit
  a_serve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) proto_valid == serve);
  a_serve_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) proto_hit == hit_serve);
  // Its action is pvh_proto's, but for the request copies, which come
  // from the pass itself
  act_t served_act;

  // A pass whose line was read ahead reads nothing, and drops the line
  // unless the action reads memory for the requester
  always_comb begin
    served_act            = i_proto_act;
    served_act.mem_rd     = i_proto_act.mem_rd && !copy_r.ahead;
    served_act.ahead_drop = copy_r.ahead && !(i_proto_act.mem_rd && !i_proto_act.stash_read);
    served_act.valid      = 1'b1;
    served_act.trk        = trk_r;
    served_act.src        = copy_r.src;
    served_act.txn        = copy_r.txn;
    served_act.addr       = copy_r.addr;
    served_act.op         = copy_r.op;
  end

  a_serve_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve || (act == served_act));

  // Every other tracker pass parks or replays with its own action
  a_own_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(trk_pass && !serve) || (act.valid && (act.trk == trk_r) && (act.park == park) &&
                                (act.replay == replay) && (act.park_set == set_t'(set_r))));
  a_no_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk_pass || (act == '0));

  // A LOOKUP of a GETS, GET_INSTR or GETX that parks on a fill reads its
  // line ahead once, and no other park or replay reads or drops a line
  logic read_op;

  assign read_op = lookup_r &&
      ((copy_r.op == OP_GETS) || (copy_r.op == OP_GET_INSTR) || (copy_r.op == OP_GETX));

  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(trk_pass && !serve) ||
      ((act.mem_rd == ((hit_park || miss_alloc) && read_op && !copy_r.ahead)) &&
       !act.ahead_drop && !act.send_valid && !act.stash_read));

  // Park reason and way
  a_park_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(hit_park || miss_alloc) || ((act.park_on == PARK_FILL) &&
                                    (act.park_way == (miss_alloc ? vic_way_r : way_r))));
  a_park_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !miss_park_way || (act.park_on == PARK_WAY));
  a_park_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(miss_no_credit || blind_park) || (act.park_on == PARK_VCRD));

  // A fill is requested by exactly the allocating miss, into its victim, and
  // a dirty victim takes a credit
  a_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_req_valid == miss_alloc);
  a_alloc_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !miss_alloc || ((fill_req.way == vic_way_r) && (fill_req.trk == trk_r) &&
                      (fill_req.set == set_t'(set_r))));
  a_alloc_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vcrd_take == (miss_alloc && vic_evict_r));

  // The park table hears of every tracker pass, and of the way a fill
  // park waits on
  a_park_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (park_upd == trk_pass) && (!trk_pass || (park_trk == trk_r)) &&
      (park_fill == (hit_park || miss_alloc)));
  a_park_table_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !park_fill || (park_way == (miss_alloc ? vic_way_r : way_r)));

  // Tags are written for a repair or an allocation only
  a_tag_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_we == ((pass_r && tag_err_r) || miss_alloc));

  // Only a served clean hit or a scrub writes the word back, and only a
  // served blind pass posts its entry
  a_word_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_write == (pass_r && rd_r && !tag_err_r &&
                     ((scrub_r && fixed_r) || (hit_serve && (i_proto_we || fixed_r)))));
  a_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_valid == (blind_serve && i_proto_we));

  // Scenarios the proof covers
  c_hit_served :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_serve && word_write);
  c_alloc_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss_alloc && vcrd_take);
  c_park_on_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_park);
  c_park_on_credit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss_no_credit);
  c_park_on_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss_park_way);
  c_replay_installed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_replay);
  c_replay_candidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss_replay);
  c_blind_posted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) post_valid);
  c_read_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) trk_pass && !serve && act.mem_rd);
  c_ahead_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      serve && copy_r.ahead && i_proto_act.mem_rd && act.send_valid && !act.mem_rd);
  c_ahead_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act.ahead_drop);

endmodule
