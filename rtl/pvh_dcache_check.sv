// D2 of the directory-cache pipeline. The word read in D1 arrives from its
// way's macro, and all eight entries are checked and corrected at once, so
// D3 can write back the whole corrected word. The tag row is re-encoded
// from the corrected tags, and the tag of a block to be allocated is encoded
// for D3. An uncorrectable entry is flagged here and rebuilt in D3.
module pvh_dcache_check
  import pvh_pkg::*;
#(
    parameter  int unsigned SETS  = FULL_SETS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = WAYS * TAG_CW_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // D1 result
    input logic                         i_d1_go,
    input logic                         i_d1_live,
    input logic                         i_d1_scrub,
    input pass_t                        i_d1_pass,
    input logic  [SET_W-1:0]            i_d1_set,
    input logic                         i_d1_word,
    input way_t                         i_d1_way,
    input logic                         i_d1_hit,
    input logic                         i_d1_hit_pending,
    input logic                         i_d1_rd,
    input logic                         i_d1_vic_ok,
    input way_t                         i_d1_vic_way,
    input logic                         i_d1_vic_evict,
    input logic  [TAG_W-1:0]            i_d1_tag,
    input logic                         i_tag_err,
    input logic  [ WAYS-1:0][TAG_W-1:0] i_tag_fixed_a,
    input logic  [ WAYS-1:0][TAG_W-1:0] i_tag_fixed_b,
    input logic  [ WAYS-1:0]            i_tag_use_b,
    input logic  [ WAYS-1:0]            i_tag_a_corr,
    input logic  [ WAYS-1:0]            i_tag_b_corr,
    input logic  [ WAYS-1:0]            i_tag_a_ue,
    input logic  [ WAYS-1:0]            i_tag_b_ue,

    // Word read in D1
    input dir_word_t i_rd_word,

    // D2 pass and its results, taken into D3
    output logic                                               o_d2_valid,
    output logic                                               o_d2_scrub,
    output pass_t                                              o_d2_pass,
    output logic       [           SET_W-1:0]                  o_d2_set,
    output logic                                               o_d2_word,
    output way_t                                               o_d2_way,
    output logic                                               o_d2_hit,
    output logic                                               o_d2_hit_pending,
    output logic                                               o_d2_rd,
    output logic                                               o_d2_tag_err,
    output logic       [            WAYS-1:0]                  o_d2_a_corr,
    output logic       [            WAYS-1:0]                  o_d2_b_corr,
    output logic       [            WAYS-1:0]                  o_d2_a_ue,
    output logic       [            WAYS-1:0]                  o_d2_b_ue,
    output logic                                               o_d2_vic_ok,
    output way_t                                               o_d2_vic_way,
    output logic                                               o_d2_vic_evict,
    output logic       [           ROW_W-1:0]                  o_row_fixed,
    output logic       [        TAG_CW_W-1:0]                  o_tag_new,
    output dir_word_t                                          o_word_fixed,
    output dir_entry_t                                         o_entry,
    output logic                                               o_entry_ue,
    output logic       [ENTRIES_PER_WORD-1:0]                  o_ent_corr,
    output logic       [ENTRIES_PER_WORD-1:0]                  o_ent_ue,
    output logic       [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] o_ent_syn
);

  localparam int unsigned ENT_W = $clog2(ENTRIES_PER_WORD);

  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [WAYS-1:0][TAG_W-1:0] tag_vec_t;

  logic d2_valid_r;
  logic d2_scrub_r;
  pass_t d2_pass_r;
  logic [SET_W-1:0] d2_set_r;
  logic d2_word_r;
  way_t d2_way_r;
  logic d2_hit_r;
  logic d2_hit_pending_r;
  logic d2_rd_r;
  logic d2_tag_err_r;
  tag_vec_t d2_tag_fixed_a_r;
  tag_vec_t d2_tag_fixed_b_r;
  way_vec_t d2_tag_use_b_r;
  way_vec_t d2_a_corr_r;
  way_vec_t d2_b_corr_r;
  way_vec_t d2_a_ue_r;
  way_vec_t d2_b_ue_r;
  logic d2_vic_ok_r;
  way_t d2_vic_way_r;
  logic d2_vic_evict_r;
  logic [TAG_W-1:0] d2_tag_r;
  dir_entry_t [ENTRIES_PER_WORD-1:0] ent_fixed;
  logic [ENT_IDX_W-1:0] d2_entry;
  logic [ENT_W-1:0] d2_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= i_d1_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d1_go) begin
      d2_scrub_r       <= i_d1_scrub;
      d2_pass_r        <= i_d1_pass;
      d2_set_r         <= i_d1_set;
      d2_word_r        <= i_d1_word;
      d2_way_r         <= i_d1_way;
      d2_hit_r         <= i_d1_hit;
      d2_hit_pending_r <= i_d1_hit_pending;
      d2_rd_r          <= i_d1_rd;
      d2_tag_err_r     <= i_tag_err;
      d2_tag_fixed_a_r <= i_tag_fixed_a;
      d2_tag_fixed_b_r <= i_tag_fixed_b;
      d2_tag_use_b_r   <= i_tag_use_b;
      d2_a_corr_r      <= i_tag_a_corr;
      d2_b_corr_r      <= i_tag_b_corr;
      d2_a_ue_r        <= i_tag_a_ue;
      d2_b_ue_r        <= i_tag_b_ue;
      d2_vic_ok_r      <= i_d1_vic_ok;
      d2_vic_way_r     <= i_d1_vic_way;
      d2_vic_evict_r   <= i_d1_vic_evict;
      d2_tag_r         <= i_d1_tag;
    end
  end

  // Entries
  for (genvar entry = 0; entry < ENTRIES_PER_WORD; entry++) begin : g_entry
    dir_cw_t cw;
    logic [ENTRY_W-1:0] fixed;
    logic [ENTRY_CHK_W-1:0] check_flip;
    logic corrected;
    logic uncorrectable;

    assign cw = i_rd_word[entry*ENTRY_CW_W+:ENTRY_CW_W];

    pvh_secded_dec #(
        .DATA_W(ENTRY_W),
        .CHK_W (ENTRY_CHK_W)
    ) u_dec (
        .i_data         (cw.entry),
        .i_check        (~cw.check_n),
        .o_data         (fixed),
        .o_syndrome     (o_ent_syn[entry]),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable)
    );

    // A flipped check bit shows as a one-hot syndrome
    assign check_flip = $onehot(o_ent_syn[entry]) ? o_ent_syn[entry] : '0;
    assign ent_fixed[entry] = dir_entry_t'(fixed);
    assign o_word_fixed[entry*ENTRY_CW_W+:ENTRY_CW_W] = {cw.check_n ^ check_flip, fixed};
    assign o_ent_corr[entry] = d2_rd_r && corrected;
    assign o_ent_ue[entry] = d2_rd_r && uncorrectable;
  end

  assign d2_entry = entry_index(d2_pass_r.addr);
  assign d2_index = d2_entry[ENT_W-1:0];
  assign o_entry = ent_fixed[d2_index];
  assign o_entry_ue = o_ent_ue[d2_index];

  // Tags
  for (genvar way = 0; way < WAYS; way++) begin : g_tag_enc
    logic [TAG_W-1:0] fixed;
    logic [TAG_CHK_W-1:0] check;

    // Copy A unless it is beyond repair
    assign fixed = d2_tag_use_b_r[way] ? d2_tag_fixed_b_r[way] : d2_tag_fixed_a_r[way];

    pvh_secded_enc #(
        .DATA_W(TAG_W),
        .CHK_W (TAG_CHK_W)
    ) u_enc (
        .i_data (fixed),
        .o_check(check)
    );

    assign o_row_fixed[way*TAG_CW_W+:TAG_CW_W] = {check, fixed};
  end

  pvh_secded_enc #(
      .DATA_W(TAG_W),
      .CHK_W (TAG_CHK_W)
  ) u_enc_tag_new (
      .i_data (d2_tag_r),
      .o_check(o_tag_new[TAG_W+:TAG_CHK_W])
  );

  assign o_tag_new[0+:TAG_W] = d2_tag_r;

  assign o_d2_valid = d2_valid_r;
  assign o_d2_scrub = d2_scrub_r;
  assign o_d2_pass = d2_pass_r;
  assign o_d2_set = d2_set_r;
  assign o_d2_word = d2_word_r;
  assign o_d2_way = d2_way_r;
  assign o_d2_hit = d2_hit_r;
  assign o_d2_hit_pending = d2_hit_pending_r;
  assign o_d2_rd = d2_rd_r;
  assign o_d2_tag_err = d2_tag_err_r;
  assign o_d2_a_corr = d2_a_corr_r;
  assign o_d2_b_corr = d2_b_corr_r;
  assign o_d2_a_ue = d2_a_ue_r;
  assign o_d2_b_ue = d2_b_ue_r;
  assign o_d2_vic_ok = d2_vic_ok_r;
  assign o_d2_vic_way = d2_vic_way_r;
  assign o_d2_vic_evict = d2_vic_evict_r;

  // Assertions
`ifndef SYNTHESIS
  a_word_matches_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d2_valid_r && !d2_scrub_r) |-> (d2_entry[ENT_IDX_W-1] == d2_word_r));
  a_tag_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d2_valid_r |-> ((d2_a_ue_r | d2_b_ue_r | d2_a_corr_r | d2_b_corr_r) == '0) || d2_tag_err_r);
`endif

endmodule
