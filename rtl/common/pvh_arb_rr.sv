// Round-robin arbiter. The grant is combinational; the pointer moves past
// the winner when i_advance is set.
module pvh_arb_rr #(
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
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_any;
  logic [N-1:0] grant_upto;

  // Bit i set when any bit at or below i is set, in log2(N) levels
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  assign masked = i_req & mask_r;

  // Lowest set bit, first among those at or after the pointer
  assign grant_masked = masked & ~(prefix_or(masked) << 1);
  assign grant_any = i_req & ~(prefix_or(i_req) << 1);
  assign o_grant = (masked != '0) ? grant_masked : grant_any;
  assign o_valid = (i_req != '0);

  // The grant is one-hot, so each index bit is an OR of grant bits
  always_comb begin
    o_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      o_index = o_index | (IDX_W'(i) & {IDX_W{o_grant[i]}});
    end
  end

  // Pointer: every position above the winner
  assign grant_upto = prefix_or(o_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= grant_upto << 1;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
