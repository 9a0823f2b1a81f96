// Error reporting of the data buffer. Every event is counted by type in the
// cycle it is detected. The detail log keeps one event per source until
// the output takes it, and drops later ones of a source that is still full.
module pvh_data_err
  import pvh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // A beat lost at a full write queue, one bit a queue
    input logic [5:0] i_overflow,

    // Bank reads that found bad words
    input logic       [BEATS-1:0]       i_rd_corr,
    input logic       [BEATS-1:0]       i_rd_unc,
    input logic       [BEATS-1:0][ 2:0] i_rd_corr_words,
    input logic       [BEATS-1:0][ 2:0] i_rd_unc_words,
    input logic       [BEATS-1:0][15:0] i_rd_info,
    input line_addr_t [BEATS-1:0]       i_rd_addr,

    // DATA in beat refused at the port, and one taken in the cycle before
    // and dropped from the port register
    input logic        i_dat_bad,
    input logic [15:0] i_dat_info,
    input logic        i_dat_late,
    input logic [15:0] i_dat_late_info,

    output err_evt_t o_err,
    output err_cnt_t o_err_cnt
);

  localparam int unsigned QUEUES = 6;

  // Sources, in reporting order
  localparam int unsigned ERR_INS = 4;
  localparam int unsigned EIN_FATAL = 0;
  localparam int unsigned EIN_BANK0 = 1;
  localparam int unsigned EIN_PROTO = 3;

  err_evt_t [ERR_INS-1:0] err_new;
  err_evt_t [ERR_INS-1:0] err_hold_r;
  err_evt_t               err_r;
  logic     [ERR_INS-1:0] err_pick;
  err_cnt_t               cnt_nxt;
  err_cnt_t               cnt_r;

  // Counts
  always_comb begin
    cnt_nxt = '0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      cnt_nxt[ERR_FATAL] = cnt_nxt[ERR_FATAL] + ERR_CNT_W'(i_overflow[queue]);
    end
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      cnt_nxt[ERR_CORRECTED] = cnt_nxt[ERR_CORRECTED] + ERR_CNT_W'(i_rd_corr_words[bank]);
      cnt_nxt[ERR_UNCORR] = cnt_nxt[ERR_UNCORR] + ERR_CNT_W'(i_rd_unc_words[bank]);
    end
    cnt_nxt[ERR_PROTOCOL] = ERR_CNT_W'(i_dat_bad) + ERR_CNT_W'(i_dat_late);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  assign o_err_cnt = cnt_r;

  // Details
  always_comb begin
    err_new = '0;
    err_new[EIN_FATAL].valid = (i_overflow != '0);
    err_new[EIN_FATAL].kind = ERR_FATAL;
    err_new[EIN_FATAL].info = 16'(i_overflow);
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      err_new[EIN_BANK0+bank].valid = i_rd_corr[bank] || i_rd_unc[bank];
      err_new[EIN_BANK0+bank].kind  = i_rd_unc[bank] ? ERR_UNCORR : ERR_CORRECTED;
      err_new[EIN_BANK0+bank].addr  = i_rd_addr[bank];
      err_new[EIN_BANK0+bank].info  = i_rd_info[bank];
    end
    // The dropped beat came a cycle earlier, so its details win
    err_new[EIN_PROTO].valid = i_dat_bad || i_dat_late;
    err_new[EIN_PROTO].kind = ERR_PROTOCOL;
    err_new[EIN_PROTO].info = i_dat_late ? i_dat_late_info : i_dat_info;

    err_pick = '0;
    for (int unsigned src = ERR_INS; src > 0; src--) begin
      if (err_hold_r[src-1].valid) begin
        err_pick = '0;
        err_pick[src-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_hold_r  <= '0;
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= (err_pick != '0);
      for (int unsigned src = 0; src < ERR_INS; src++) begin
        if (err_pick[src]) begin
          err_hold_r[src].valid <= 1'b0;
        end
        if (err_new[src].valid && (!err_hold_r[src].valid || err_pick[src])) begin
          err_hold_r[src] <= err_new[src];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned src = 0; src < ERR_INS; src++) begin
      if (err_pick[src]) begin
        err_r.kind <= err_hold_r[src].kind;
        err_r.addr <= err_hold_r[src].addr;
        err_r.info <= err_hold_r[src].info;
      end
    end
  end

  assign o_err = err_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_rd_corr_words[0]) + 32'(i_rd_corr_words[1]) < (1 << ERR_CNT_W) &&
      32'(i_rd_unc_words[0]) + 32'(i_rd_unc_words[1]) < (1 << ERR_CNT_W));
`endif

endmodule
