// Directory-cache data store: 16 single-port banks, each with a one-entry
// write buffer for the D3 write-back. Way w of set s sits in bank
// data_bank(s, w) at row {s[SET_W-1:1], word}. Every cycle a bank serves, in
// this order, the D1 read, a buffer drain, a victim read or a fill write. A
// buffer or fill-path request that keeps losing to D1 asks the pipeline to
// hold D1 for a cycle, so that nothing starves.
module pvh_dcache_data
  import pvh_pkg::*;
#(
    parameter int unsigned SETS = FULL_SETS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ADDR_W = SET_W + 1,
    localparam int unsigned ROW_W = SET_W,
    localparam int unsigned ENT_W = $clog2(ENTRIES_PER_WORD),
    localparam int unsigned WORD_OFS_W = $clog2(DWORD_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // D1 read of one bank, word out in D2
    input  logic      [DATA_BANKS-1:0] i_rd_en,
    input  logic      [     ROW_W-1:0] i_rd_row,
    output dir_word_t                  o_rd_word,

    // D3 write into the bank's buffer: the word loads whenever D3 may
    // write, the buffer fills only when it does
    input  logic                                   i_wr_load,
    input  logic                                   i_wr_valid,
    input  way_t                                   i_wr_way,
    input  logic       [    ADDR_W-1:0]            i_wr_addr,
    input  dir_word_t                              i_wr_data,
    input  logic                                   i_wr_insert,
    input  logic       [     ENT_W-1:0]            i_wr_index,
    input  dir_entry_t                             i_wr_entry,
    output logic       [DATA_BANKS-1:0]            o_wb_full,
    output logic       [DATA_BANKS-1:0][SET_W-1:0] o_wb_set,

    // Victim reads, word out one cycle after the grant
    input  logic                   i_vrd_valid,
    input  way_t                   i_vrd_way,
    input  logic      [ADDR_W-1:0] i_vrd_addr,
    output logic                   o_vrd_grant,
    output dir_word_t              o_vrd_data,

    // Fill writes
    input  logic                   i_fwr_valid,
    input  way_t                   i_fwr_way,
    input  logic      [ADDR_W-1:0] i_fwr_addr,
    input  dir_word_t              i_fwr_data,
    output logic                   o_fwr_grant,

    // Starvation: hold D1 next cycle
    output logic o_hold_req
);

  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = 2'd2;

  typedef logic [DATA_BANKS-1:0] bank_vec_t;
  typedef logic [ROW_W-1:0] row_t;

  // Bank of a {set, word} address. Its row drops the set's low bit.
  function automatic data_bank_t bank_of(way_t way, logic [SET_W-1:0] set);
    return data_bank(set_t'(set), way);
  endfunction

  // Requests by bank
  data_bank_t wr_bank;
  data_bank_t vrd_bank;
  data_bank_t fwr_bank;
  row_t wr_row;
  row_t vrd_row;
  row_t fwr_row;

  // Write buffers
  bank_vec_t wb_full_r;
  row_t [DATA_BANKS-1:0] wb_row_r;
  dir_word_t [DATA_BANKS-1:0] wb_data_r;
  bank_vec_t wb_insert_r;
  logic [DATA_BANKS-1:0][ENT_W-1:0] wb_index_r;
  dir_entry_t [DATA_BANKS-1:0] wb_entry_r;
  dir_word_t [DATA_BANKS-1:0] wb_word;
  bank_vec_t wb_denied_r;

  // Port use per bank
  bank_vec_t drain;
  bank_vec_t vrd_gnt;
  bank_vec_t fwr_gnt;
  bank_vec_t ce;
  bank_vec_t we;
  row_t [DATA_BANKS-1:0] addr;
  dir_word_t [DATA_BANKS-1:0] wdata;
  dir_word_t [DATA_BANKS-1:0] rdata;

  // Read-out selects
  bank_vec_t rd_sel_r;
  bank_vec_t vrd_sel_r;

  // Starvation
  logic [WAIT_W-1:0] vrd_wait_r;
  logic [WAIT_W-1:0] vrd_wait_nxt;
  logic [WAIT_W-1:0] fwr_wait_r;
  logic [WAIT_W-1:0] fwr_wait_nxt;
  bank_vec_t wb_denied_nxt;
  logic hold_req_r;

  assign wr_bank  = bank_of(i_wr_way, i_wr_addr[ADDR_W-1:1]);
  assign vrd_bank = bank_of(i_vrd_way, i_vrd_addr[ADDR_W-1:1]);
  assign fwr_bank = bank_of(i_fwr_way, i_fwr_addr[ADDR_W-1:1]);
  assign wr_row   = {i_wr_addr[ADDR_W-1:2], i_wr_addr[0]};
  assign vrd_row  = {i_vrd_addr[ADDR_W-1:2], i_vrd_addr[0]};
  assign fwr_row  = {i_fwr_addr[ADDR_W-1:2], i_fwr_addr[0]};

  // Arbitration
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    localparam data_bank_t BANK = data_bank_t'(bank);

    assign drain[bank] = wb_full_r[bank] && !i_rd_en[bank];
    assign vrd_gnt[bank] = i_vrd_valid && (vrd_bank == BANK) && !i_rd_en[bank] && !wb_full_r[bank];
    assign fwr_gnt[bank] = i_fwr_valid && (fwr_bank == BANK) && !i_rd_en[bank] &&
        !wb_full_r[bank] && !vrd_gnt[bank];

    assign ce[bank] = i_rd_en[bank] || drain[bank] || vrd_gnt[bank] || fwr_gnt[bank];
    assign we[bank] = drain[bank] || fwr_gnt[bank];

    always_comb begin
      if (i_rd_en[bank]) begin
        addr[bank] = i_rd_row;
      end else if (drain[bank]) begin
        addr[bank] = wb_row_r[bank];
      end else if (vrd_gnt[bank]) begin
        addr[bank] = vrd_row;
      end else begin
        addr[bank] = fwr_row;
      end
    end

    // The new entry of a D3 write is encoded on the way out, which keeps
    // the encoder off the path from the protocol engine
    logic [ENTRY_CHK_W-1:0] insert_check;

    pvh_secded_enc #(
        .DATA_W(ENTRY_W),
        .CHK_W (ENTRY_CHK_W)
    ) u_enc (
        .i_data (wb_entry_r[bank]),
        .o_check(insert_check)
    );

    always_comb begin
      wb_word[bank] = wb_data_r[bank];
      if (wb_insert_r[bank]) begin
        wb_word[bank][WORD_OFS_W'(wb_index_r[bank])*WORD_OFS_W'(ENTRY_CW_W)+:ENTRY_CW_W] = {
          ~insert_check, wb_entry_r[bank]
        };
      end
    end

    assign wdata[bank] = drain[bank] ? wb_word[bank] : i_fwr_data;

    // A bank of the reduced build is exactly 4,096 bits, which the wrapper
    // would keep in flops. The 16 banks would then add 65,536 registers to
    // the layout, so every bank takes a macro.
    pvh_ram_sp #(
        .DEPTH      (SETS),
        .WIDTH      (DWORD_W),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce[bank]),
        .i_we   (we[bank]),
        .i_addr (addr[bank]),
        .i_wdata(wdata[bank]),
        .o_rdata(rdata[bank])
    );

    assign o_wb_set[bank] = {wb_row_r[bank][ROW_W-1:1], BANK[0]};
  end

  assign o_vrd_grant = |vrd_gnt;
  assign o_fwr_grant = |fwr_gnt;

  // Write buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_full_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
        if (i_wr_valid && (wr_bank == DATA_BANK_W'(bank))) begin
          wb_full_r[bank] <= 1'b1;
        end else if (drain[bank]) begin
          wb_full_r[bank] <= 1'b0;
        end
      end
    end
  end

  // A buffer that D3 may write is empty or drains in this cycle, because
  // the pipeline holds D1 otherwise
  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      if (i_wr_load && (wr_bank == DATA_BANK_W'(bank))) begin
        wb_row_r[bank]    <= wr_row;
        wb_data_r[bank]   <= i_wr_data;
        wb_insert_r[bank] <= i_wr_insert;
        wb_index_r[bank]  <= i_wr_index;
        wb_entry_r[bank]  <= i_wr_entry;
      end
    end
  end

  assign o_wb_full = wb_full_r;

  // Read data for D2 and for the victim reader
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_sel_r  <= '0;
      vrd_sel_r <= '0;
    end else begin
      rd_sel_r  <= i_rd_en;
      vrd_sel_r <= vrd_gnt;
    end
  end

  always_comb begin
    o_rd_word  = '0;
    o_vrd_data = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      o_rd_word  = o_rd_word | (rdata[bank] & {DWORD_W{rd_sel_r[bank]}});
      o_vrd_data = o_vrd_data | (rdata[bank] & {DWORD_W{vrd_sel_r[bank]}});
    end
  end

  // Starvation
  always_comb begin
    vrd_wait_nxt = '0;
    if (i_vrd_valid && !o_vrd_grant) begin
      vrd_wait_nxt = (vrd_wait_r == '1) ? vrd_wait_r : vrd_wait_r + 1'b1;
    end
    fwr_wait_nxt = '0;
    if (i_fwr_valid && !o_fwr_grant) begin
      fwr_wait_nxt = (fwr_wait_r == '1) ? fwr_wait_r : fwr_wait_r + 1'b1;
    end
    wb_denied_nxt = wb_full_r & i_rd_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vrd_wait_r  <= '0;
      fwr_wait_r  <= '0;
      wb_denied_r <= '0;
      hold_req_r  <= 1'b0;
    end else begin
      vrd_wait_r <= vrd_wait_nxt;
      fwr_wait_r <= fwr_wait_nxt;
      wb_denied_r <= wb_denied_nxt;
      hold_req_r  <= (vrd_wait_nxt >= WAIT_LIMIT) || (fwr_wait_nxt >= WAIT_LIMIT) ||
          |(wb_denied_nxt & wb_denied_r);
    end
  end

  assign o_hold_req = hold_req_r;

  // Assertions
`ifndef SYNTHESIS
  logic rd_odd;

  assign rd_odd = |(i_rd_en &{(DATA_BANKS / 2) {2'b10}});

  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_load |-> !wb_full_r[wr_bank] || drain[wr_bank]);
  a_write_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_load);
  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_en));
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_en & we) == '0);
  a_one_engine_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(vrd_gnt) && $onehot0(fwr_gnt));

  // No read of a set with a buffered write. D1's set gets no new write,
  // and D1 holds while a write buffered before its take is still there.
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_a_bank
    a_read_not_buffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_rd_en != '0) && wb_full_r[bank]) |->
        (o_wb_set[bank] != {i_rd_row[ROW_W-1:1], rd_odd}));
  end
`endif

endmodule
