// Lowest set bit of a vector, as a one-hot vector and an index, and the
// positions above it. A prefix OR of log depth replaces the carry chain of
// vec & -vec on the wide tables.
module pvh_axim_first #(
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

  always_comb begin
    upto = i_vec;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      upto = upto | (upto << span);
    end
  end

  assign o_above  = upto << 1;
  assign o_onehot = i_vec & ~o_above;
  assign o_any    = upto[N-1];

  always_comb begin
    o_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_onehot[i]) begin
        o_index = o_index | IDX_W'(i);
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    a_onehot : assert ($onehot0(o_onehot));
  end
`endif

endmodule
