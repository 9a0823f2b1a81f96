// Directory-cache tag store: two SECDED-protected copies of every set's
// eight tags in 1R1W RAMs, written together. In D1 copy A's raw tags are
// compared for the hit while both copies are checked in parallel. A nonzero
// syndrome in any valid way makes the pass repair the row from the good copy.
module pvh_dcache_tags
  import pvh_pkg::*;
#(
    parameter  int unsigned SETS  = FULL_SETS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = WAYS * TAG_CW_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // D0 read, D3 write
    input logic             i_re,
    input logic [SET_W-1:0] i_raddr,
    input logic             i_we,
    input logic [SET_W-1:0] i_waddr,
    input logic [ROW_W-1:0] i_wrow,

    // D1 compare and check
    input  logic [ WAYS-1:0]            i_valid,
    input  logic [TAG_W-1:0]            i_tag,
    output logic [ WAYS-1:0]            o_hit,
    output logic                        o_err,
    output logic [ WAYS-1:0][TAG_W-1:0] o_fixed_a,
    output logic [ WAYS-1:0][TAG_W-1:0] o_fixed_b,
    output logic [ WAYS-1:0]            o_use_b,
    output logic [ WAYS-1:0]            o_a_corr,
    output logic [ WAYS-1:0]            o_b_corr,
    output logic [ WAYS-1:0]            o_a_ue,
    output logic [ WAYS-1:0]            o_b_ue
);

  // Each copy gets its own read address net, so one gate does not drive
  // the address pins of both copies' macros. Synthesis would merge plain
  // copies.
  (* dont_touch *) logic [SET_W-1:0] raddr_a;
  (* dont_touch *) logic [SET_W-1:0] raddr_b;
  logic [ROW_W-1:0] row_a;
  logic [ROW_W-1:0] row_b;

  logic [WAYS-1:0][TAG_W-1:0] data_a;
  logic [WAYS-1:0][TAG_W-1:0] data_b;
  logic [WAYS-1:0][TAG_W-1:0] fix_a;
  logic [WAYS-1:0][TAG_W-1:0] fix_b;
  logic [WAYS-1:0][TAG_CHK_W-1:0] check_a;
  logic [WAYS-1:0][TAG_CHK_W-1:0] check_b;
  logic [WAYS-1:0][TAG_CHK_W-1:0] syn_a;
  logic [WAYS-1:0][TAG_CHK_W-1:0] syn_b;
  logic [WAYS-1:0] corr_a;
  logic [WAYS-1:0] corr_b;
  logic [WAYS-1:0] ue_a;
  logic [WAYS-1:0] ue_b;
  logic [WAYS-1:0] bad_a;
  logic [WAYS-1:0] bad_b;

  // Copies
  assign raddr_a = i_raddr;
  assign raddr_b = i_raddr;

  pvh_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_copy_a (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(raddr_a),
      .o_rdata(row_a),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wrow)
  );

  pvh_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_copy_b (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(raddr_b),
      .o_rdata(row_b),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wrow)
  );

  // Check both copies of every way
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    assign data_a[way]  = row_a[way*TAG_CW_W+:TAG_W];
    assign check_a[way] = row_a[way*TAG_CW_W+TAG_W+:TAG_CHK_W];
    assign data_b[way]  = row_b[way*TAG_CW_W+:TAG_W];
    assign check_b[way] = row_b[way*TAG_CW_W+TAG_W+:TAG_CHK_W];

    pvh_secded_dec #(
        .DATA_W(TAG_W),
        .CHK_W (TAG_CHK_W)
    ) u_dec_a (
        .i_data         (data_a[way]),
        .i_check        (check_a[way]),
        .o_data         (fix_a[way]),
        .o_syndrome     (syn_a[way]),
        .o_corrected    (corr_a[way]),
        .o_uncorrectable(ue_a[way])
    );

    pvh_secded_dec #(
        .DATA_W(TAG_W),
        .CHK_W (TAG_CHK_W)
    ) u_dec_b (
        .i_data         (data_b[way]),
        .i_check        (check_b[way]),
        .o_data         (fix_b[way]),
        .o_syndrome     (syn_b[way]),
        .o_corrected    (corr_b[way]),
        .o_uncorrectable(ue_b[way])
    );

    // Raw compare, so the check stays off the hit path
    assign o_hit[way] = i_valid[way] && (data_a[way] == i_tag);

    assign bad_a[way] = i_valid[way] && (syn_a[way] != '0);
    assign bad_b[way] = i_valid[way] && (syn_b[way] != '0);
    assign o_a_corr[way] = i_valid[way] && corr_a[way];
    assign o_b_corr[way] = i_valid[way] && corr_b[way];
    assign o_a_ue[way] = i_valid[way] && ue_a[way];
    assign o_b_ue[way] = i_valid[way] && ue_b[way];

    // Copy A unless it is beyond repair. The choice is made in D2, one mux
    // level that D1 has no room for.
    assign o_fixed_a[way] = fix_a[way];
    assign o_fixed_b[way] = fix_b[way];
    assign o_use_b[way] = ue_a[way];
  end

  assign o_err = |(bad_a | bad_b);

  // Assertions
`ifndef SYNTHESIS
  a_no_rw_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_re && i_we) |-> (i_raddr != i_waddr));
`endif

endmodule
