// Formal harness of pvh_fifo at three depths, and at two of them with the
// registered head. Each copy counts pushes and pops in a model and follows
// one entry, chosen at its push, to the pop that must return it, so nothing
// is lost, duplicated or reordered.
module fv_fifo #(
    parameter int unsigned WIDTH = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [4:0]            i_push,
    input logic [4:0]            i_pop,
    input logic [4:0][WIDTH-1:0] i_data,
    input logic [4:0]            i_track
);

  localparam int unsigned DEPTHS[5] = '{1, 3, 4, 1, 4};
  localparam bit OUT_REGS[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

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

  for (genvar n = 0; n < 5; n++) begin : g_depth
    localparam int unsigned DEPTH = DEPTHS[n];
    localparam int unsigned CNT_W = $clog2(DEPTH + 1);

    logic             full;
    logic             empty;
    logic [WIDTH-1:0] data;
    logic [CNT_W-1:0] count;

    pvh_fifo #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(OUT_REGS[n])
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_push[n]),
        .i_data (i_data[n]),
        .o_full (full),
        .i_pop  (i_pop[n]),
        .o_data (data),
        .o_empty(empty),
        .o_count(count)
    );

    // Callers never push into a full FIFO without a pop, nor pop an empty one
    always_comb begin
      if (i_rst_n) begin
        assume (!i_push[n] || !full || i_pop[n]);
        assume (!i_pop[n] || !empty);
      end
    end

    // Occupancy model
    logic [CNT_W-1:0] model_cnt_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        model_cnt_r <= '0;
      end else begin
        model_cnt_r <= model_cnt_r + CNT_W'(i_push[n]) - CNT_W'(i_pop[n]);
      end
    end

    // Followed entry and the number of entries ahead of it
    logic             trk_r;
    logic [WIDTH-1:0] trk_data_r;
    logic [CNT_W-1:0] trk_ahead_r;
    logic             trk_start;
    logic             trk_out;

    assign trk_start = i_push[n] && i_track[n] && !trk_r;
    assign trk_out   = trk_r && i_pop[n] && (trk_ahead_r == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        trk_r <= 1'b0;
        trk_ahead_r <= '0;
      end else if (trk_start) begin
        trk_r <= 1'b1;
        trk_ahead_r <= model_cnt_r - CNT_W'(i_pop[n]);
      end else if (trk_r && i_pop[n]) begin
        trk_r <= (trk_ahead_r != '0);
        trk_ahead_r <= trk_ahead_r - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (trk_start) begin
        trk_data_r <= i_data[n];
      end
    end

    // Properties
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_cnt_r);
    a_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (model_cnt_r == '0));
    a_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (model_cnt_r == CNT_W'(DEPTH)));
    a_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !trk_out || (data == trk_data_r));
    a_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !trk_r || (trk_ahead_r < model_cnt_r));
  end

endmodule
