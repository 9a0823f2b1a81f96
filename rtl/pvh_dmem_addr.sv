// Byte address of a directory block, DIR_BASE + block x 64, in two halves.
// The low half and its carry are registered when i_load is set, and the high
// half is added from that register, so o_addr is valid the cycle after the
// load. A 42-bit add does not fit in a cycle after other logic.
module pvh_dmem_addr
  import pvh_pkg::*;
(
    input  logic      i_clk,
    input  axi_addr_t i_base,
    input  logic      i_load,
    input  blk_t      i_blk,
    output axi_addr_t o_addr
);

  localparam int unsigned OFS_W = 6;
  localparam int unsigned LO_W = 21;
  localparam int unsigned HI_W = AXI_ADDR_W - OFS_W - LO_W;

  logic [LO_W:0] lo_r;
  logic [BLK_W-LO_W-1:0] blk_hi_r;
  logic [HI_W-1:0] hi;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      lo_r     <= {1'b0, i_base[OFS_W+:LO_W]} + {1'b0, i_blk[LO_W-1:0]};
      blk_hi_r <= i_blk[BLK_W-1:LO_W];
    end
  end

  assign hi = i_base[AXI_ADDR_W-1-:HI_W] + HI_W'(blk_hi_r) + HI_W'(lo_r[LO_W]);
  assign o_addr = {hi, lo_r[LO_W-1:0], i_base[OFS_W-1:0]};

endmodule
