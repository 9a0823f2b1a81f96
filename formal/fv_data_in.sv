// Formal harness of pvh_data_in at 4 slots: memory and DATA in beats keep
// to the port holds, the bank pipelines pop any offered head at any time,
// and no memory or DATA in queue ever overflows.
module fv_data_in
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TRACKERS-1:0] i_gen,

    input logic                         i_lr_valid,
    input logic  [$clog2(TRACKERS)-1:0] i_lr_slot,
    input logic                         i_lr_beat,
    input logic                         i_lr_poison,
    input beat_t                        i_lr_data,

    input logic                         i_dat_valid,
    input logic                         i_dat_drop,
    input logic  [$clog2(TRACKERS)-1:0] i_dat_slot,
    input logic                         i_dat_beat,
    input logic                         i_dat_poison,
    input beat_t                        i_dat_data,

    input logic                         i_io_valid,
    input logic  [$clog2(TRACKERS)-1:0] i_io_slot,
    input logic                         i_io_beat,
    input beat_t                        i_io_data,
    input strb_t                        i_io_strb,
    input logic                         i_io_last,

    input logic                              i_amo_valid,
    input logic       [$clog2(TRACKERS)-1:0] i_amo_slot,
    input dword_idx_t                        i_amo_dword,
    input logic                              i_amo_en,
    input logic       [                63:0] i_amo_data,

    input logic [BEATS-1:0][3:0] i_pop
);

  localparam int unsigned SRC_IO = 2;
  localparam int unsigned SRC_AMO = 3;

  logic [BEATS-1:0][3:0] valid;
  logic [BEATS-1:0][3:0] urgent;
  logic [5:0] overflow;
  logic lr_hold;
  logic dat_hold;

  pvh_data_in #(
      .TRACKERS(TRACKERS)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gen       (i_gen),
      .i_lr_valid  (i_lr_valid),
      .i_lr_slot   (i_lr_slot),
      .i_lr_beat   (i_lr_beat),
      .i_lr_poison (i_lr_poison),
      .i_lr_data   (i_lr_data),
      .i_dat_valid (i_dat_valid),
      .i_dat_drop  (i_dat_drop),
      .i_dat_slot  (i_dat_slot),
      .i_dat_beat  (i_dat_beat),
      .i_dat_poison(i_dat_poison),
      .i_dat_data  (i_dat_data),
      .i_io_valid  (i_io_valid),
      .i_io_slot   (i_io_slot),
      .i_io_beat   (i_io_beat),
      .i_io_data   (i_io_data),
      .i_io_strb   (i_io_strb),
      .i_io_last   (i_io_last),
      .i_amo_valid (i_amo_valid),
      .i_amo_slot  (i_amo_slot),
      .i_amo_dword (i_amo_dword),
      .i_amo_en    (i_amo_en),
      .i_amo_data  (i_amo_data),
      .o_valid     (valid),
      .o_urgent    (urgent),
      .o_slot      (),
      .o_gen       (),
      .o_poison    (),
      .o_last      (),
      .o_amo       (),
      .o_en        (),
      .o_strb      (),
      .o_data      (),
      .i_pop       (i_pop),
      .o_lr_hold   (lr_hold),
      .o_dat_hold  (dat_hold),
      .o_overflow  (overflow)
  );

  // Reset in the first cycle, and at any time later
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // A memory beat leaves pvh_axim's R register a cycle after its handshake,
  // which needs R open and the memory master out of reset
  logic lr_open_r;

  always_ff @(posedge i_clk) begin
    lr_open_r <= i_rst_n && !lr_hold;
  end

  // Port rules, and the pops that a bank pipeline can make: one offered
  // head a bank, and the shared I/O and atomic queues to one bank only
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_dat_valid || !dat_hold);
      assume (!i_lr_valid || lr_open_r);
      assume ((i_pop & ~valid) == '0);
      assume ((i_pop[0] & (i_pop[0] - 1'b1)) == '0);
      assume ((i_pop[1] & (i_pop[1] - 1'b1)) == '0);
      assume (!(i_pop[0][SRC_IO] && i_pop[1][SRC_IO]));
      assume (!(i_pop[0][SRC_AMO] && i_pop[1][SRC_AMO]));
    end
  end

  // No memory or DATA in beat meets a full queue, however the pops come
  always_comb begin
    if (i_rst_n && !init_r) begin
      a_no_overflow : assert (overflow[3:0] == '0);
    end
  end

endmodule
