// Flush and invalidate by line or by range, and recovery of lines that the
// scrubber found uncorrectable. Both feed one request register towards
// pvh_req_in, recoveries first. A range walks the line index L from the
// first line to the last and rebuilds each line's slice bits, and BUSY
// stays set until every request it sent has completed.
module pvh_ras_maint
  import pvh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // MAINT_CMD write in the APB access phase
    input logic i_cmd_wr,
    input logic i_cmd_op,
    input logic i_cmd_range,
    input logic i_cmd_go,

    // Register values
    input cfg_t       i_cfg,
    input line_addr_t i_maint_addr,
    input line_addr_t i_maint_end,

    // MAINT_CMD read back
    output logic o_busy,
    output logic o_op,
    output logic o_range,

    // Lines found by the scrubber
    input  logic       i_scrub_ue_valid,
    input  line_addr_t i_scrub_ue_line,
    output logic       o_ueq_empty,

    // Internal requests
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output int_req_t o_req,
    input  logic     i_op_done
);

  localparam int unsigned UEQ_DEPTH = 8;
  localparam int unsigned OUT_W = 4;
  localparam int unsigned STEP_LOW_W = 20;
  localparam int unsigned STEP_HIGH_W = LIDX_W - STEP_LOW_W;

  logic maint_op_r;
  logic maint_range_r;
  logic maint_busy_r;
  logic maint_start_r;
  logic maint_issue_r;
  line_addr_t maint_cur_r;
  lidx_t maint_last_r;
  logic [OUT_W-1:0] outstanding_r;
  logic offered_r;
  logic ready_r;
  logic req_valid_r;
  int_req_t req_r;

  // Recovery queue
  logic ueq_full;
  logic ueq_empty;
  logic ueq_pop;
  line_addr_t ueq_line;
  logic [$clog2(UEQ_DEPTH+1)-1:0] ueq_count;

  // A report that finds the queue full is dropped; the line is recovered
  // when a lookup next finds the entry.
  pvh_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(UEQ_DEPTH)
  ) u_ueq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_scrub_ue_valid && !ueq_full),
      .i_data (i_scrub_ue_line),
      .o_full (ueq_full),
      .i_pop  (ueq_pop),
      .o_data (ueq_line),
      .o_empty(ueq_empty),
      .o_count(ueq_count)
  );

  assign o_ueq_empty = ueq_empty;

  // Engine and request register
  logic maint_go;
  logic req_free;
  logic load_rec;
  logic load_maint;
  logic sent;
  lidx_t cur_idx;
  lidx_t next_idx;
  logic [STEP_LOW_W-1:0] cur_low;
  logic [STEP_HIGH_W-1:0] cur_high;
  logic maint_at_end;

  assign maint_go = i_cmd_wr && i_cmd_go && !maint_busy_r;
  // The request register loads only when empty, which keeps the intake's
  // ready off the recovery queue and the engine state.
  assign req_free = !req_valid_r;
  assign load_rec = req_free && !ueq_empty;
  assign load_maint = req_free && ueq_empty && maint_issue_r;
  assign ueq_pop = load_rec;
  assign sent = offered_r && ready_r;
  assign cur_idx = line_index(maint_cur_r);
  assign maint_at_end = !maint_range_r || (cur_idx == maint_last_r);

  // The step to the next line is split at bit 20, so that both halves
  // count up side by side and the carry only selects.
  assign {cur_high, cur_low} = cur_idx;
  assign next_idx = {(cur_low == '1) ? cur_high + 1'b1 : cur_high, cur_low + 1'b1};

  // The engine starts a cycle after GO, which keeps the APB write off the
  // address registers. MAINT_ADDR and MAINT_END cannot change in that
  // cycle, because the next APB access phase is a cycle later still.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_op_r    <= 1'b0;
      maint_range_r <= 1'b0;
      maint_busy_r  <= 1'b0;
      maint_start_r <= 1'b0;
      maint_issue_r <= 1'b0;
      req_valid_r   <= 1'b0;
      offered_r     <= 1'b0;
      ready_r       <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (i_cmd_wr && !maint_busy_r) begin
        maint_op_r    <= i_cmd_op;
        maint_range_r <= i_cmd_range;
      end

      maint_start_r <= maint_go;

      if (maint_go) begin
        maint_busy_r <= 1'b1;
      end else if (maint_start_r) begin
        maint_issue_r <= !maint_range_r || (line_index(i_maint_end) >= line_index(i_maint_addr));
      end else if (load_maint && maint_at_end) begin
        maint_issue_r <= 1'b0;
      end else if (maint_busy_r && !maint_issue_r && !req_valid_r && !sent &&
                   (outstanding_r == '0)) begin
        maint_busy_r <= 1'b0;
      end

      if (load_rec || load_maint) begin
        req_valid_r <= 1'b1;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end

      // A sent request is counted a cycle late, from the registered valid
      // and ready, so the intake's ready reaches no adder. The idle check
      // above looks at that registered handshake too.
      offered_r     <= req_valid_r;
      ready_r       <= i_req_ready;
      outstanding_r <= outstanding_r + OUT_W'(sent) - OUT_W'(i_op_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (maint_start_r) begin
      maint_cur_r  <= i_maint_addr;
      maint_last_r <= line_index(i_maint_end);
    end else if (load_maint) begin
      maint_cur_r <= {next_idx, maint_cur_r[HASH_W-1:0]};
    end

    if (load_rec) begin
      req_r.op   <= OP_RECOVER;
      req_r.addr <= rebuild_line(i_cfg, line_index(ueq_line));
      req_r.tag  <= txn_t'(1);
      req_r.hint <= '0;
    end else if (load_maint) begin
      req_r.op   <= maint_op_r ? OP_INVAL : OP_FLUSH;
      req_r.addr <= maint_range_r ? rebuild_line(i_cfg, cur_idx) : maint_cur_r;
      req_r.tag  <= txn_t'(0);
      req_r.hint <= '0;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;
  assign o_busy = maint_busy_r;
  assign o_op = maint_op_r;
  assign o_range = maint_range_r;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (outstanding_r + OUT_W'(sent) <= OUT_W'(RAS_TRK_CAP)) &&
    !(i_op_done && (outstanding_r == '0) && !sent));
  a_ueq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ueq_count) <= UEQ_DEPTH);
  a_next_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_issue_r |-> next_idx == cur_idx + 1'b1);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_start_r |-> maint_busy_r && !maint_issue_r && !load_maint);
`endif

endmodule
