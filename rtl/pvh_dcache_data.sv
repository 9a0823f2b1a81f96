// Directory-cache data store: one single-port macro per way, each with a
// one-entry write buffer for the D3 write-back. Every cycle a macro serves,
// in this order, the D1 read, a buffer drain, a victim read or a fill write.
// A buffer or fill-path request that keeps losing to D1 asks the pipeline to
// hold D1 for a cycle, so that nothing starves.
module pvh_dcache_data
  import pvh_pkg::*;
#(
    parameter int unsigned SETS = FULL_SETS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ADDR_W = SET_W + 1,
    localparam int unsigned ENT_W = $clog2(ENTRIES_PER_WORD),
    localparam int unsigned WORD_OFS_W = $clog2(DWORD_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // D1 read, word out in D2
    input  logic      [  WAYS-1:0] i_rd_en,
    input  logic      [ADDR_W-1:0] i_rd_addr,
    output dir_word_t              o_rd_word,

    // D3 write into the way's buffer: the word loads whenever D3 may write,
    // the buffer fills only when it does
    input  logic                                i_wr_load,
    input  logic                                i_wr_valid,
    input  way_t                                i_wr_way,
    input  logic       [ADDR_W-1:0]             i_wr_addr,
    input  dir_word_t                           i_wr_data,
    input  logic                                i_wr_insert,
    input  logic       [ ENT_W-1:0]             i_wr_index,
    input  dir_entry_t                          i_wr_entry,
    output logic       [  WAYS-1:0]             o_wb_full,
    output logic       [  WAYS-1:0][ADDR_W-1:0] o_wb_addr,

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

  // Write buffers
  logic [WAYS-1:0] wb_full_r;
  logic [WAYS-1:0][ADDR_W-1:0] wb_addr_r;
  dir_word_t [WAYS-1:0] wb_data_r;
  logic [WAYS-1:0] wb_insert_r;
  logic [WAYS-1:0][ENT_W-1:0] wb_index_r;
  dir_entry_t [WAYS-1:0] wb_entry_r;
  dir_word_t [WAYS-1:0] wb_word;
  logic [WAYS-1:0] wb_denied_r;

  // Port use per macro
  logic [WAYS-1:0] drain;
  logic [WAYS-1:0] vrd_gnt;
  logic [WAYS-1:0] fwr_gnt;
  logic [WAYS-1:0] ce;
  logic [WAYS-1:0] we;
  logic [WAYS-1:0][ADDR_W-1:0] addr;
  dir_word_t [WAYS-1:0] wdata;
  dir_word_t [WAYS-1:0] rdata;

  // Read-out selects
  logic [WAYS-1:0] rd_sel_r;
  logic [WAYS-1:0] vrd_sel_r;

  // Starvation
  logic [WAIT_W-1:0] vrd_wait_r;
  logic [WAIT_W-1:0] vrd_wait_nxt;
  logic [WAIT_W-1:0] fwr_wait_r;
  logic [WAIT_W-1:0] fwr_wait_nxt;
  logic [WAYS-1:0] wb_denied_nxt;
  logic hold_req_r;

  // Arbitration
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    assign drain[way] = wb_full_r[way] && !i_rd_en[way];
    assign vrd_gnt[way] = i_vrd_valid && (i_vrd_way == way_t'(way)) && !i_rd_en[way] &&
        !wb_full_r[way];
    assign fwr_gnt[way] = i_fwr_valid && (i_fwr_way == way_t'(way)) && !i_rd_en[way] &&
        !wb_full_r[way] && !vrd_gnt[way];

    assign ce[way] = i_rd_en[way] || drain[way] || vrd_gnt[way] || fwr_gnt[way];
    assign we[way] = drain[way] || fwr_gnt[way];

    always_comb begin
      if (i_rd_en[way]) begin
        addr[way] = i_rd_addr;
      end else if (drain[way]) begin
        addr[way] = wb_addr_r[way];
      end else if (vrd_gnt[way]) begin
        addr[way] = i_vrd_addr;
      end else begin
        addr[way] = i_fwr_addr;
      end
    end

    // The new entry of a D3 write is encoded on the way out, which keeps
    // the encoder off the path from the protocol engine
    logic [ENTRY_CHK_W-1:0] insert_check;

    pvh_secded_enc #(
        .DATA_W(ENTRY_W),
        .CHK_W (ENTRY_CHK_W)
    ) u_enc (
        .i_data (wb_entry_r[way]),
        .o_check(insert_check)
    );

    always_comb begin
      wb_word[way] = wb_data_r[way];
      if (wb_insert_r[way]) begin
        wb_word[way][WORD_OFS_W'(wb_index_r[way])*WORD_OFS_W'(ENTRY_CW_W)+:ENTRY_CW_W] = {
          ~insert_check, wb_entry_r[way]
        };
      end
    end

    assign wdata[way] = drain[way] ? wb_word[way] : i_fwr_data;

    pvh_ram_sp #(
        .DEPTH(2 * SETS),
        .WIDTH(DWORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce[way]),
        .i_we   (we[way]),
        .i_addr (addr[way]),
        .i_wdata(wdata[way]),
        .o_rdata(rdata[way])
    );
  end

  assign o_vrd_grant = |vrd_gnt;
  assign o_fwr_grant = |fwr_gnt;

  // Write buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_full_r <= '0;
    end else begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (i_wr_valid && (i_wr_way == WAY_W'(way))) begin
          wb_full_r[way] <= 1'b1;
        end else if (drain[way]) begin
          wb_full_r[way] <= 1'b0;
        end
      end
    end
  end

  // A buffer that D3 may write is empty or drains in this cycle, because
  // the pipeline holds D1 otherwise
  always_ff @(posedge i_clk) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (i_wr_load && (i_wr_way == WAY_W'(way))) begin
        wb_addr_r[way]   <= i_wr_addr;
        wb_data_r[way]   <= i_wr_data;
        wb_insert_r[way] <= i_wr_insert;
        wb_index_r[way]  <= i_wr_index;
        wb_entry_r[way]  <= i_wr_entry;
      end
    end
  end

  assign o_wb_full = wb_full_r;
  assign o_wb_addr = wb_addr_r;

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
    for (int unsigned way = 0; way < WAYS; way++) begin
      o_rd_word  = o_rd_word | (rdata[way] & {DWORD_W{rd_sel_r[way]}});
      o_vrd_data = o_vrd_data | (rdata[way] & {DWORD_W{vrd_sel_r[way]}});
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
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_load |-> !wb_full_r[i_wr_way] || drain[i_wr_way]);
  a_write_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_load);
  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_en));
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_en & we) == '0);
  a_one_engine_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(vrd_gnt) && $onehot0(fwr_gnt));

  // Stall rule 1 keeps a set with a buffered write out of D1
  for (genvar way = 0; way < WAYS; way++) begin : g_a_way
    a_read_not_buffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_rd_en != '0) && wb_full_r[way]) |->
        (wb_addr_r[way][ADDR_W-1:1] != i_rd_addr[ADDR_W-1:1]));
  end
`endif

endmodule
