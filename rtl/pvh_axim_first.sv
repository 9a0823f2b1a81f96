// Lowest set bit of a vector, as a one-hot vector and an index, and the
// positions above it.
module pvh_axim_first
  import pvh_pkg::*;
#(
    parameter int unsigned N = 64
) (
    input  logic [        N-1:0] i_vec,
    output logic [        N-1:0] o_onehot,
    output logic [$clog2(N)-1:0] o_index,
    output logic [        N-1:0] o_above,
    output logic                 o_any
);

  localparam int unsigned IDX_W = $clog2(N);

  // Bit i: any bit at or below i
  logic [N-1:0] upto;

  assign upto     = N'(prefix_or(PICK_W'(i_vec)));
  assign o_above  = upto << 1;
  assign o_onehot = i_vec & ~o_above;
  assign o_any    = |i_vec;
  assign o_index  = IDX_W'(onehot_index(PICK_W'(o_onehot)));

`ifndef SYNTHESIS
  always_comb begin
    a_width : assert (N <= PICK_W);
    a_onehot : assert ($onehot0(o_onehot));
  end
`endif

endmodule
