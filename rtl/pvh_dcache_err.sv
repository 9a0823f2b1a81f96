// Directory-cache error reporting. Every error a pass finds in D3 is counted
// at once. A pass with errors also queues one record holding every tag and
// entry error it saw, and the records are then reported one error a cycle.
// Uncorrectable entries found by the scrubber are handed to pvh_ras one line
// a cycle.
module pvh_dcache_err
  import pvh_pkg::*;
#(
    parameter  int unsigned SETS    = FULL_SETS,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Error record from D3
    input  logic                                             i_push,
    input  blk_t                                             i_blk,
    input  logic     [           SET_W-1:0]                  i_set,
    input  way_t                                             i_way,
    input  logic                                             i_word,
    input  logic     [ENTRIES_PER_WORD-1:0]                  i_ent_corr,
    input  logic     [ENTRIES_PER_WORD-1:0]                  i_ent_ue,
    input  logic     [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] i_ent_syn,
    input  logic     [            WAYS-1:0]                  i_tag_a_corr,
    input  logic     [            WAYS-1:0]                  i_tag_b_corr,
    input  logic     [            WAYS-1:0]                  i_tag_a_ue,
    input  logic     [            WAYS-1:0]                  i_tag_b_ue,
    input  logic     [            WAYS-1:0]                  i_tag_fatal,
    output logic     [         COUNT_W-1:0]                  o_count,
    output err_evt_t                                         o_err,
    output err_cnt_t                                         o_err_cnt,

    // Scrubbed uncorrectable entries
    input  logic                              i_ue_load,
    input  blk_t                              i_ue_blk,
    input  logic                              i_ue_word,
    input  logic       [ENTRIES_PER_WORD-1:0] i_ue_mask,
    output logic                              o_ue_busy,
    output logic                              o_scrub_ue_valid,
    output line_addr_t                        o_scrub_ue_line
);

  localparam int unsigned IDX_W = $clog2(ENTRIES_PER_WORD);

  typedef struct packed {
    blk_t blk;
    logic [SET_W-1:0] set;
    way_t way;
    logic word;
    logic [ENTRIES_PER_WORD-1:0] ent_corr;
    logic [ENTRIES_PER_WORD-1:0] ent_ue;
    logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] ent_syn;
    logic [WAYS-1:0] tag_a_corr;
    logic [WAYS-1:0] tag_b_corr;
    logic [WAYS-1:0] tag_a_ue;
    logic [WAYS-1:0] tag_b_ue;
    logic [WAYS-1:0] tag_fatal;
  } rec_t;

  rec_t push_rec;
  rec_t head_rec;
  logic fifo_empty;
  logic fifo_full;
  logic fifo_pop;

  // Record being reported
  logic work_valid_r;
  rec_t work_r;
  rec_t work_nxt;
  logic work_left;
  err_evt_t evt;
  err_evt_t err_r;

  // Scrub reporter
  logic [ENTRIES_PER_WORD-1:0] ue_mask_r;
  blk_t ue_blk_r;
  logic ue_word_r;
  logic [IDX_W-1:0] ue_pick;
  logic ue_valid_r;
  line_addr_t ue_line_r;


  function automatic line_addr_t entry_line(cfg_t cfg, blk_t blk, logic word,
                                            logic [IDX_W-1:0] index);
    return rebuild_line(cfg, lidx_t'({blk, word, index}));
  endfunction

  // Record queue
  always_comb begin
    push_rec.blk        = i_blk;
    push_rec.set        = i_set;
    push_rec.way        = i_way;
    push_rec.word       = i_word;
    push_rec.ent_corr   = i_ent_corr;
    push_rec.ent_ue     = i_ent_ue;
    push_rec.ent_syn    = i_ent_syn;
    push_rec.tag_a_corr = i_tag_a_corr;
    push_rec.tag_b_corr = i_tag_b_corr;
    push_rec.tag_a_ue   = i_tag_a_ue;
    push_rec.tag_b_ue   = i_tag_b_ue;
    push_rec.tag_fatal  = i_tag_fatal;
  end

  pvh_fifo #(
      .WIDTH($bits(rec_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (push_rec),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (head_rec),
      .o_empty(fifo_empty),
      .o_count(o_count)
  );

  assign fifo_pop = !work_valid_r && !fifo_empty;

  // One error a cycle, the worst first
  always_comb begin
    logic [IDX_W-1:0] index;
    work_nxt = work_r;
    evt = '0;
    evt.valid = work_valid_r;
    if (work_r.tag_fatal != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.tag_fatal)));
      work_nxt.tag_fatal[index] = 1'b0;
      evt.kind = ERR_FATAL;
      evt.info = {1'b1, 1'b0, 4'd0, way_t'(index), set_t'(work_r.set)};
    end else if (work_r.tag_a_ue != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.tag_a_ue)));
      work_nxt.tag_a_ue[index] = 1'b0;
      evt.kind = ERR_UNCORR;
      evt.info = {1'b1, 1'b0, 4'd0, way_t'(index), set_t'(work_r.set)};
    end else if (work_r.tag_b_ue != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.tag_b_ue)));
      work_nxt.tag_b_ue[index] = 1'b0;
      evt.kind = ERR_UNCORR;
      evt.info = {1'b1, 1'b1, 4'd0, way_t'(index), set_t'(work_r.set)};
    end else if (work_r.tag_a_corr != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.tag_a_corr)));
      work_nxt.tag_a_corr[index] = 1'b0;
      evt.kind = ERR_CORRECTED;
      evt.info = {1'b1, 1'b0, 4'd0, way_t'(index), set_t'(work_r.set)};
    end else if (work_r.tag_b_corr != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.tag_b_corr)));
      work_nxt.tag_b_corr[index] = 1'b0;
      evt.kind = ERR_CORRECTED;
      evt.info = {1'b1, 1'b1, 4'd0, way_t'(index), set_t'(work_r.set)};
    end else if (work_r.ent_ue != '0) begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.ent_ue)));
      work_nxt.ent_ue[index] = 1'b0;
      evt.kind = ERR_UNCORR;
      evt.addr = entry_line(i_cfg, work_r.blk, work_r.word, index);
      evt.info = {2'b00, work_r.way, work_r.ent_syn[index], work_r.word, index};
    end else begin
      index = IDX_W'(lowest_index(PICK_W'(work_r.ent_corr)));
      work_nxt.ent_corr[index] = 1'b0;
      evt.kind = ERR_CORRECTED;
      evt.addr = entry_line(i_cfg, work_r.blk, work_r.word, index);
      evt.info = {2'b00, work_r.way, work_r.ent_syn[index], work_r.word, index};
    end
  end

  assign work_left = (work_nxt.tag_fatal | work_nxt.tag_a_ue | work_nxt.tag_b_ue |
      work_nxt.tag_a_corr | work_nxt.tag_b_corr | work_nxt.ent_ue | work_nxt.ent_corr) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_valid_r <= 1'b0;
      err_r        <= '0;
    end else begin
      if (fifo_pop) begin
        work_valid_r <= 1'b1;
      end else if (work_valid_r) begin
        work_valid_r <= work_left;
      end
      err_r <= evt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      work_r <= head_rec;
    end else if (work_valid_r) begin
      work_r <= work_nxt;
    end
  end

  assign o_err = err_r;

  // Every event is counted in the cycle after D3 finds it, whatever becomes
  // of its record
  err_cnt_t err_cnt_nxt;
  err_cnt_t err_cnt_r;

  always_comb begin
    err_cnt_nxt = '0;
    err_cnt_nxt[ERR_CORRECTED] =
        ERR_CNT_W'(unsigned'($countones({i_ent_corr, i_tag_a_corr, i_tag_b_corr})));
    err_cnt_nxt[ERR_UNCORR] = ERR_CNT_W'(unsigned'($countones({i_ent_ue, i_tag_a_ue, i_tag_b_ue})));
    err_cnt_nxt[ERR_FATAL] = ERR_CNT_W'(unsigned'($countones(i_tag_fatal)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r <= err_cnt_nxt;
    end
  end

  assign o_err_cnt = err_cnt_r;

  // Scrub reporter
  assign ue_pick   = IDX_W'(lowest_index(PICK_W'(ue_mask_r)));
  assign o_ue_busy = (ue_mask_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ue_mask_r  <= '0;
      ue_valid_r <= 1'b0;
    end else begin
      if (i_ue_load) begin
        ue_mask_r <= i_ue_mask;
      end else if (o_ue_busy) begin
        ue_mask_r[ue_pick] <= 1'b0;
      end
      ue_valid_r <= o_ue_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ue_load) begin
      ue_blk_r  <= i_ue_blk;
      ue_word_r <= i_ue_word;
    end
    if (o_ue_busy) begin
      ue_line_r <= entry_line(i_cfg, ue_blk_r, ue_word_r, ue_pick);
    end
  end

  assign o_scrub_ue_valid = ue_valid_r;
  assign o_scrub_ue_line  = ue_line_r;

  // Assertions
`ifndef SYNTHESIS
  a_record_has_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (i_ent_corr | i_ent_ue | i_tag_a_corr | i_tag_b_corr | i_tag_a_ue | i_tag_b_ue |
      i_tag_fatal) != '0);
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !fifo_full);
  a_ue_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ue_load |-> !o_ue_busy);
  a_fatal_both_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> ((i_tag_fatal & (i_tag_a_ue | i_tag_b_ue)) == '0));
`endif

endmodule
