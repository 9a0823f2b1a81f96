// Simulation form of the D3 decision proof, bound into pvh_dcache_decide.
// The rule the proof assumes of D1 is checked here as an assertion.
module pvh_dcache_decide_sva
  import pvh_pkg::*;
#(
    parameter int unsigned SETS  = FULL_SETS,
    parameter int unsigned SET_W = $clog2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_d2_valid,
    input logic                         i_d2_scrub,
    input pass_t                        i_d2_pass,
    input logic  [           SET_W-1:0] i_d2_set,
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
    input logic  [            WAYS-1:0] i_cur_pending,
    input logic  [            WAYS-1:0] i_cur_cand,
    input logic                         i_vcrd_avail,
    input logic                         i_vq_space,
    input logic                         i_probe_hit,
    input logic                         i_proto_we,
    input act_t                         i_proto_act,

    input logic      o_proto_valid,
    input logic      o_proto_hit,
    input act_t      o_act,
    input logic      o_fill_req_valid,
    input fill_req_t o_fill_req,
    input logic      o_vcrd_take,
    input logic      o_post_valid,
    input logic      o_park_upd,
    input trk_t      o_park_trk,
    input logic      o_park_fill,
    input way_t      o_park_way,
    input logic      o_tag_we,
    input logic      o_word_write
);

  typedef logic [SET_W-1:0] index_t;

  // The pass in D3 as the model keeps it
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
  logic   ahead_r;
  logic   read_op_r;
  logic   d2_read_op;

  assign d2_read_op = (i_d2_pass.kind == PASS_LOOKUP) &&
      (i_d2_pass.op inside {OP_GETS, OP_GET_INSTR, OP_GETX});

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
      set_r         <= i_d2_set;
      way_r         <= i_d2_way;
      hit_r         <= i_d2_hit;
      hit_pending_r <= i_d2_hit_pending;
      rd_r          <= i_d2_rd;
      vic_ok_r      <= i_d2_vic_ok;
      vic_way_r     <= i_d2_vic_way;
      vic_evict_r   <= i_d2_vic_evict;
      fixed_r       <= ((i_ent_corr | i_ent_ue) != '0);
      ahead_r       <= i_d2_pass.ahead;
      read_op_r     <= d2_read_op;
    end
  end

  // Outcome as the design document states it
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

  // D1 as the proof assumes it
  a_hit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_d2_valid && !i_d2_scrub && !i_d2_pass.bad_addr && i_d2_hit && !i_d2_hit_pending |->
      i_d2_rd);

  // One outcome a pass, seen by pvh_proto or in the unit's own action
  a_model_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk_pass |-> $onehot(
      {serve, park, replay}
  ));
  a_serve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_proto_valid == serve) && (o_proto_hit == hit_serve));
  act_t served_act;

  always_comb begin
    served_act            = i_proto_act;
    served_act.mem_rd     = i_proto_act.mem_rd && !ahead_r;
    served_act.ahead_drop = ahead_r && !(i_proto_act.mem_rd && !i_proto_act.stash_read);
  end

  a_serve_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve |-> o_act == served_act);

  // Read ahead by a read that parks on a fill, once
  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_pass && !serve |->
      (o_act.mem_rd == ((hit_park || miss_alloc) && read_op_r && !ahead_r)) &&
      !o_act.ahead_drop && !o_act.send_valid);
  a_own_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_pass && !serve |-> o_act.valid && (o_act.trk == trk_r) && (o_act.park == park) &&
                             (o_act.replay == replay) && (o_act.park_set == set_t'(set_r)));
  a_no_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trk_pass |-> o_act == '0);

  // Park reason and way
  a_park_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_park || miss_alloc |-> (o_act.park_on == PARK_FILL) &&
                                 (o_act.park_way == (miss_alloc ? vic_way_r : way_r)));
  a_park_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss_park_way |-> o_act.park_on == PARK_WAY);
  a_park_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss_no_credit || blind_park |-> o_act.park_on == PARK_VCRD);

  // Fill request and credit
  a_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fill_req_valid == miss_alloc) && (o_vcrd_take == (miss_alloc && vic_evict_r)));
  a_alloc_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss_alloc |-> (o_fill_req.way == vic_way_r) && (o_fill_req.trk == trk_r) &&
                     (o_fill_req.set == set_t'(set_r)));

  // Park table
  a_park_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_park_upd == trk_pass) && (o_park_fill == (hit_park || miss_alloc)));
  a_park_table_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_park_fill |-> (o_park_trk == trk_r) && (o_park_way == (miss_alloc ? vic_way_r : way_r)));

  // Tag and word write-back, posted entry
  a_tag_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_we == ((pass_r && tag_err_r) || miss_alloc));
  a_word_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_write == (pass_r && rd_r && !tag_err_r &&
                       ((scrub_r && fixed_r) || (hit_serve && (i_proto_we || fixed_r)))));
  a_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid == (blind_serve && i_proto_we));

endmodule

bind pvh_dcache_decide pvh_dcache_decide_sva #(
    .SETS(SETS)
) u_dcache_decide_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_d2_valid      (i_d2_valid),
    .i_d2_scrub      (i_d2_scrub),
    .i_d2_pass       (i_d2_pass),
    .i_d2_set        (i_d2_set),
    .i_d2_way        (i_d2_way),
    .i_d2_hit        (i_d2_hit),
    .i_d2_hit_pending(i_d2_hit_pending),
    .i_d2_rd         (i_d2_rd),
    .i_d2_tag_err    (i_d2_tag_err),
    .i_d2_vic_ok     (i_d2_vic_ok),
    .i_d2_vic_way    (i_d2_vic_way),
    .i_d2_vic_evict  (i_d2_vic_evict),
    .i_ent_corr      (i_ent_corr),
    .i_ent_ue        (i_ent_ue),
    .i_cur_pending   (i_cur_pending),
    .i_cur_cand      (i_cur_cand),
    .i_vcrd_avail    (i_vcrd_avail),
    .i_vq_space      (i_vq_space),
    .i_probe_hit     (i_probe_hit),
    .i_proto_we      (i_proto_we),
    .i_proto_act     (i_proto_act),
    .o_proto_valid   (o_proto_valid),
    .o_proto_hit     (o_proto_hit),
    .o_act           (o_act),
    .o_fill_req_valid(o_fill_req_valid),
    .o_fill_req      (o_fill_req),
    .o_vcrd_take     (o_vcrd_take),
    .o_post_valid    (o_post_valid),
    .o_park_upd      (o_park_upd),
    .o_park_trk      (o_park_trk),
    .o_park_fill     (o_park_fill),
    .o_park_way      (o_park_way),
    .o_tag_we        (o_tag_we),
    .o_word_write    (o_word_write)
);
