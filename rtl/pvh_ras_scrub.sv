// Directory scrubber: offers set, way and word to the directory cache, one
// pass every SCRUB_RATE cycles (at least two), while scrubbing is enabled
// and no recovery is waiting.
module pvh_ras_scrub
  import pvh_pkg::*;
#(
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_run,
    input logic [15:0] i_rate,

    output logic o_scrub_valid,
    input  logic i_scrub_ready,
    output set_t o_scrub_set,
    output way_t o_scrub_way,
    output logic o_scrub_word
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;

  logic scrub_valid_r;
  logic [15:0] scrub_timer_r;
  logic [SET_W-1:0] scrub_set_r;
  way_t scrub_way_r;
  logic scrub_word_r;
  logic scrub_fire;

  assign scrub_fire = scrub_valid_r && i_scrub_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_valid_r <= 1'b0;
      scrub_timer_r <= '0;
      scrub_set_r   <= '0;
      scrub_way_r   <= '0;
      scrub_word_r  <= 1'b0;
    end else if (scrub_fire) begin
      scrub_valid_r <= 1'b0;
      scrub_timer_r <= (i_rate > 16'd2) ? i_rate - 16'd2 : '0;
      scrub_word_r  <= !scrub_word_r;
      if (scrub_word_r) begin
        scrub_way_r <= scrub_way_r + 1'b1;
        if (scrub_way_r == way_t'(WAYS - 1)) begin
          scrub_set_r <= (scrub_set_r == SET_W'(SETS - 1)) ? '0 : scrub_set_r + 1'b1;
        end
      end
    end else if (!scrub_valid_r) begin
      if (scrub_timer_r != '0) begin
        scrub_timer_r <= scrub_timer_r - 1'b1;
      end else if (i_run) begin
        scrub_valid_r <= 1'b1;
      end
    end
  end

  assign o_scrub_valid = scrub_valid_r;
  assign o_scrub_set   = set_t'(scrub_set_r);
  assign o_scrub_way   = scrub_way_r;
  assign o_scrub_word  = scrub_word_r;

`ifndef SYNTHESIS
  a_scrub_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scrub_valid && !i_scrub_ready |=> o_scrub_valid && $stable(
      o_scrub_set
  ) && $stable(
      o_scrub_way
  ) && $stable(
      o_scrub_word
  ));
  a_scrub_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(scrub_set_r) < SETS);
`endif

endmodule
