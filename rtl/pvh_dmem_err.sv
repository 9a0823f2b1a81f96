// Error log of the directory fills. Each checked read beat with an error
// leaves a record in a short queue, and the log reports one entry of the
// head record a cycle. Counts are taken per beat as it arrives, so a record
// dropped on a full queue still counts and sets the lost flag.
module pvh_dmem_err
  import pvh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Checked beat
    input logic                                         i_valid,
    input logic                                         i_error,
    input blk_t                                         i_blk,
    input logic                                         i_beat,
    input logic                                         i_poison,
    input logic [ENTRIES_PER_WORD-1:0]                  i_corr,
    input logic [ENTRIES_PER_WORD-1:0]                  i_ue,
    input logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] i_syndrome,

    output err_evt_t o_err,
    output err_cnt_t o_err_cnt
);

  localparam int unsigned ERR_RECS = 4;

  // Error record of one read beat
  typedef struct packed {
    blk_t                                         blk;
    logic                                         beat;
    logic                                         poison;
    logic [ENTRIES_PER_WORD-1:0]                  corr;
    logic [ENTRIES_PER_WORD-1:0]                  ue;
    logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] syndrome;
  } err_rec_t;

  localparam int unsigned ERR_REC_W = $bits(err_rec_t);

  err_rec_t rec_in;
  err_rec_t rec_head;
  logic rec_push;
  logic rec_pop;
  logic rec_full;
  logic rec_empty;
  logic [$clog2(ERR_RECS+1)-1:0] rec_count;
  logic [ENTRIES_PER_WORD-1:0] rec_done_r;
  logic [ENTRIES_PER_WORD-1:0] rec_left;
  logic [ENTRIES_PER_WORD-1:0] rec_pick;
  logic [ENTRY_CHK_W-1:0] rec_syndrome;
  logic [2:0] rec_entry;
  logic lost_r;
  err_evt_t err_nxt;
  err_cnt_t err_cnt_nxt;
  err_cnt_t err_cnt_r;

  // Record queue
  assign rec_in = '{
          blk: i_blk,
          beat: i_beat,
          poison: i_poison,
          corr: i_corr,
          ue: i_ue,
          syndrome: i_syndrome
      };
  assign rec_push = i_valid && i_error && !rec_full;

  pvh_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_RECS)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rec_push),
      .i_data (rec_in),
      .o_full (rec_full),
      .i_pop  (rec_pop),
      .o_data (rec_head),
      .o_empty(rec_empty),
      .o_count(rec_count)
  );

  // Lowest entry of the head record not yet reported
  assign rec_left = (rec_head.corr | rec_head.ue) & ~rec_done_r;
  assign rec_pick = rec_left & ~(rec_left - 1'b1);
  assign rec_pop  = !rec_empty && (rec_head.poison || (rec_left == rec_pick));

  always_comb begin
    rec_entry    = '0;
    rec_syndrome = '0;
    for (int unsigned e = 0; e < ENTRIES_PER_WORD; e++) begin
      if (rec_pick[e]) begin
        rec_entry    = 3'(e);
        rec_syndrome = rec_head.syndrome[e];
      end
    end
  end

  // Event
  always_comb begin
    err_nxt       = '0;
    err_nxt.valid = !rec_empty;
    err_nxt.addr  = rebuild_line(i_cfg, {rec_head.blk, rec_head.beat, rec_entry});
    err_nxt.info  = {lost_r, 8'd0, rec_syndrome};
    if (rec_head.poison) begin
      err_nxt.kind = ERR_POISON;
      err_nxt.addr = rebuild_line(i_cfg, {rec_head.blk, rec_head.beat, 3'd0});
      err_nxt.info = {lost_r, 15'd0};
    end else if ((rec_head.ue & rec_pick) != '0) begin
      err_nxt.kind = ERR_UNCORR;
    end else begin
      err_nxt.kind = ERR_CORRECTED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_done_r <= '0;
      lost_r     <= 1'b0;
      o_err      <= '0;
    end else begin
      o_err <= err_nxt;
      if (rec_pop) begin
        rec_done_r <= '0;
      end else if (!rec_empty) begin
        rec_done_r <= rec_done_r | rec_pick;
      end
      // A beat that finds the record queue full sets the lost flag, which
      // the next event carries.
      if (i_valid && i_error && rec_full) begin
        lost_r <= 1'b1;
      end else if (!rec_empty) begin
        lost_r <= 1'b0;
      end
    end
  end

  // Counts
  always_comb begin
    err_cnt_nxt = '0;
    if (i_valid) begin
      if (i_poison) begin
        err_cnt_nxt[ERR_POISON] = ERR_CNT_W'(1);
      end else begin
        err_cnt_nxt[ERR_CORRECTED] = ERR_CNT_W'(unsigned'($countones(i_corr)));
        err_cnt_nxt[ERR_UNCORR] = ERR_CNT_W'(unsigned'($countones(i_ue)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r <= err_cnt_nxt;
    end
  end

  assign o_err_cnt = err_cnt_r;

  // Queue depth, which the pops do not need
  logic unused_count;
  assign unused_count = ^rec_count;

  // Assertions
`ifndef SYNTHESIS
  a_record_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_push |-> i_poison || ((i_corr | i_ue) != '0));
  a_head_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rec_empty |-> rec_head.poison || (rec_left != '0));
`endif

endmodule
