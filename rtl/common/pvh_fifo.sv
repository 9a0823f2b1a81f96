// Synchronous FIFO in flops. With OUT_REG the head entry is kept in a
// register of its own, so o_data leaves a flop instead of the read mux. The
// head is loaded in the cycle of the push or pop that makes it the head, so
// the output shows the same entry in the same cycle as without it.
module pvh_fifo #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter bit          OUT_REG = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] store_r  [DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= advance(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= advance(rd_ptr_r);
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // Storage holds no control state
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      store_r[wr_ptr_r] <= i_data;
    end
  end

  // Head entry. A pop selects between two values formed from registers
  // alone, so a late pop only steers the last multiplexer.
  if (OUT_REG) begin : g_out_reg
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] head_keep;
    logic [WIDTH-1:0] head_next;

    assign head_keep = (count_r == '0) ? i_data : head_r;
    assign head_next = (count_r == CNT_W'(1)) ? i_data : store_r[advance(rd_ptr_r)];

    always_ff @(posedge i_clk) begin
      head_r <= i_pop ? head_next : head_keep;
    end

    assign o_data = head_r;
  end else begin : g_out_mux
    assign o_data = store_r[rd_ptr_r];
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  if (OUT_REG) begin : g_out_reg_check
    a_head_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_empty |-> (o_data == store_r[rd_ptr_r]));
  end
`endif

endmodule
