// Single-port RAM wrapper, one-cycle read latency, no write mask. Arrays
// of up to 4,096 bits stay in flops unless FORCE_MACRO is set; larger ones
// map to fakeram7 macros.
module pvh_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    parameter bit FORCE_MACRO = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_ce,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;

  if (BITS <= 4096 && !FORCE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end
        o_rdata <= mem_r[i_addr];
      end
    end
  end else begin : g_macro
    logic [COLS*MACRO_W-1:0] wdata_pad;
    logic [COLS*MACRO_W-1:0] rdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_pad  = (COLS * MACRO_W)'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign o_rdata    = rdata_pad[WIDTH-1:0];

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_DEPTH == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[col*MACRO_W+:MACRO_W])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH <= 256 && DEPTH >= 2)
    else $fatal(1, "pvh_ram_sp: no macro for depth %0d", DEPTH);
  end
`endif

endmodule
