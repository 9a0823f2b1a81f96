// Two-port RAM wrapper (one read, one write), one-cycle read latency. A
// read of the address being written returns the old word. Arrays of up to
// 4,096 bits stay in flops; larger ones map to fakeregfile macros, in banks
// of 64 rows when the array is deeper than that.
module pvh_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 288
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // Arrays deeper than 64 rows take banks of fakeregfile_64x64 rather than
  // one fakeregfile_128x64. The 128-row macro's M4 power straps end 24 nm
  // from its signal pins, and layouts with 2 and 8 um macro halos both left
  // router violations at those pins.
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int unsigned MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end
  end else begin : g_macro
    logic [COLS*MACRO_W-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] raddr;
    logic [MACRO_ADDR_W-1:0] waddr;
    logic [BANKS-1:0] bank_re;
    logic [BANKS-1:0] bank_we;
    logic [BANKS-1:0][COLS*MACRO_W-1:0] rdata_pad;

    assign wdata_pad = (COLS * MACRO_W)'(i_wdata);
    assign raddr     = MACRO_ADDR_W'(i_raddr);
    assign waddr     = MACRO_ADDR_W'(i_waddr);

    // Bank select. Only the addressed bank is read. Each column keeps its
    // own copy of the registered bank, so the select settles within the
    // macros' clock-to-output time and the read mux costs one gate level.
    // Like the macro outputs it steers, the copy is not reset.
    if (BANKS > 1) begin : g_banks
      logic [BANK_W-1:0] rbank;
      logic [BANK_W-1:0] wbank;

      assign rbank = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign wbank = i_waddr[ADDR_W-1:MACRO_ADDR_W];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_strobe
        assign bank_re[bank] = i_re && (rbank == BANK_W'(unsigned'(bank)));
        assign bank_we[bank] = i_we && (wbank == BANK_W'(unsigned'(bank)));
      end

      for (genvar col = 0; col < COLS; col++) begin : g_sel
        localparam int unsigned LOW = col * MACRO_W;
        localparam int unsigned USED = (WIDTH - LOW < MACRO_W) ? WIDTH - LOW : MACRO_W;

        logic [BANK_W-1:0] rbank_r;

        always_ff @(posedge i_clk) begin
          if (i_re) begin
            rbank_r <= rbank;
          end
        end

        assign o_rdata[LOW+:USED] = rdata_pad[rbank_r][LOW+:USED];
      end
    end else begin : g_one_bank
      assign bank_re = i_re;
      assign bank_we = i_we;
      assign o_rdata = rdata_pad[0][WIDTH-1:0];
    end

    // Macros
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_re[bank]),
              .wen_in   (bank_we[bank]),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(rdata_pad[bank][col*MACRO_W+:MACRO_W])
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_re[bank]),
              .wen_in   (bank_we[bank]),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(rdata_pad[bank][col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH <= 128 && DEPTH >= 2)
    else $fatal(1, "pvh_ram_1r1w: no macro mapping for depth %0d", DEPTH);
  end
`endif

endmodule
