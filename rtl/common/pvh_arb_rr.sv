// Round-robin arbiter. The grant is combinational; the pointer moves past
// the winner when i_advance is set.
module pvh_arb_rr
  import pvh_pkg::*;
#(
    parameter int unsigned N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_index,
    output logic                 o_valid
);

  localparam int unsigned IDX_W = $clog2(N);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked;
  logic [N-1:0] upto_masked;
  logic [N-1:0] upto_all;
  logic         any_masked;

  assign masked = i_req & mask_r;

  // Lowest set bit, first among those at or after the pointer
  assign upto_masked = N'(prefix_or(PICK_W'(masked)));
  assign upto_all = N'(prefix_or(PICK_W'(i_req)));
  assign any_masked = |masked;
  assign o_grant = any_masked ? (masked & ~(upto_masked << 1)) : (i_req & ~(upto_all << 1));
  assign o_valid = |i_req;
  assign o_index = IDX_W'(onehot_index(PICK_W'(o_grant)));

  // Pointer: every position above the winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= (any_masked ? upto_masked : upto_all) << 1;
    end
  end

`ifndef SYNTHESIS
  a_width :
  assert property (@(posedge i_clk) N <= PICK_W);
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
