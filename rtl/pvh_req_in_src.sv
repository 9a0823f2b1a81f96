// Inbound credits and source queues of the request intake. Each agent holds
// credits for REQ, RSP in and DATA in, returned one pulse a cycle a source,
// and its requests wait in a queue of REQ_CREDITS entries until the intake
// takes the head. The head's kind, class and grant flag are kept in
// registers beside the queue, so the pick starts from flops. A transfer
// from a source with no credit is refused here and reported to the parent
// as an error.
module pvh_req_in_src
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned SRC_W  = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    // The enable's next value, which the head's ready flag takes with it
    input logic i_en_nxt,

    // Inbound transfers
    input  logic     i_req_fire,
    input  req_msg_t i_req,
    output logic     o_req_ok,
    input  logic     i_rsp_fire,
    input  agent_t   i_rsp_src,
    output logic     o_rsp_ok,
    input  logic     i_dat_fire,
    input  agent_t   i_dat_src,
    output logic     o_dat_ok,

    // Credit pulses
    output logic [AGENTS-1:0] o_req_crd,
    output logic [AGENTS-1:0] o_rsp_crd,
    output logic [AGENTS-1:0] o_dat_crd,

    // Queue heads, with registered flags
    input  logic       [AGENTS-1:0]      i_pop,
    output logic       [AGENTS-1:0]      o_head_valid,
    output logic       [AGENTS-1:0]      o_head_ready,
    output logic       [AGENTS-1:0]      o_head_wb,
    output logic       [AGENTS-1:0]      o_head_amo,
    output logic       [AGENTS-1:0]      o_head_granted,
    output logic       [AGENTS-1:0][1:0] o_head_cls,
    output req_entry_t [AGENTS-1:0]      o_head
);

  localparam int unsigned Q_DEPTH = REQ_CREDITS;
  localparam int unsigned QPTR_W = $clog2(Q_DEPTH);
  localparam int unsigned QCNT_W = $clog2(Q_DEPTH + 1);
  localparam int unsigned CRD_W = 3;

  typedef logic [SRC_W-1:0] src_t;

  typedef struct packed {
    logic       wb;
    logic       amo;
    logic       granted;
    logic [1:0] cls;
  } head_flags_t;

  function automatic head_flags_t flags_of(req_op_e op, qos_t qos, logic granted);
    head_flags_t flags;
    flags.wb      = (op == REQ_PUTX) || (op == REQ_EJECT);
    flags.amo     = (op == REQ_ATOMIC);
    flags.granted = granted;
    flags.cls     = (qos == 2'd3) ? 2'd2 : qos;
    return flags;
  endfunction

  // ---------------------------------------------------------------------
  // Sources: range check and index
  // ---------------------------------------------------------------------
  logic req_src_ok;
  logic rsp_src_ok;
  logic dat_src_ok;
  src_t req_src;
  src_t rsp_src;
  src_t dat_src;

  assign req_src = i_req.src[SRC_W-1:0];
  assign rsp_src = i_rsp_src[SRC_W-1:0];
  assign dat_src = i_dat_src[SRC_W-1:0];

  if (AGENTS < AGENTS_MAX) begin : g_src_range
    assign req_src_ok = (i_req.src < agent_t'(AGENTS));
    assign rsp_src_ok = (i_rsp_src < agent_t'(AGENTS));
    assign dat_src_ok = (i_dat_src < agent_t'(AGENTS));
  end else begin : g_src_full
    assign req_src_ok = 1'b1;
    assign rsp_src_ok = 1'b1;
    assign dat_src_ok = 1'b1;
  end

  // ---------------------------------------------------------------------
  // Inbound credits. A source holds held_r credits; owed_r are returned
  // credits not yet pulsed, one per cycle a source.
  // ---------------------------------------------------------------------
  logic [ CRD_W-1:0] req_held_r[AGENTS];
  logic [ CRD_W-1:0] req_owed_r[AGENTS];
  logic [AGENTS-1:0] req_crd_r;
  logic [ CRD_W-1:0] rsp_held_r[AGENTS];
  logic [ CRD_W-1:0] rsp_owed_r[AGENTS];
  logic [AGENTS-1:0] rsp_crd_r;
  logic [ CRD_W-1:0] dat_held_r[AGENTS];
  logic [ CRD_W-1:0] dat_owed_r[AGENTS];
  logic [AGENTS-1:0] dat_crd_r;

  logic [AGENTS-1:0] req_take;
  logic [AGENTS-1:0] req_ret;
  logic [AGENTS-1:0] rsp_take;
  logic [AGENTS-1:0] dat_take;

  logic [AGENTS-1:0] req_has;
  logic [AGENTS-1:0] rsp_has;
  logic [AGENTS-1:0] dat_has;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      req_has[s] = (req_held_r[s] != '0);
      rsp_has[s] = (rsp_held_r[s] != '0);
      dat_has[s] = (dat_held_r[s] != '0);
    end
  end

  assign o_req_ok = req_src_ok && req_has[req_src];
  assign o_rsp_ok = rsp_src_ok && rsp_has[rsp_src];
  assign o_dat_ok = dat_src_ok && dat_has[dat_src];

  // Each source checks its own credit, so no source select sits between the
  // port and the queue write
  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      req_take[s] = i_req_fire && req_src_ok && (req_src == src_t'(s)) && req_has[s];
      rsp_take[s] = i_rsp_fire && rsp_src_ok && (rsp_src == src_t'(s)) && rsp_has[s];
      dat_take[s] = i_dat_fire && dat_src_ok && (dat_src == src_t'(s)) && dat_has[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        req_held_r[s] <= '0;
        req_owed_r[s] <= CRD_W'(REQ_CREDITS);
        rsp_held_r[s] <= '0;
        rsp_owed_r[s] <= CRD_W'(RSP_IN_CREDITS);
        dat_held_r[s] <= '0;
        dat_owed_r[s] <= CRD_W'(DAT_IN_CREDITS);
      end
      req_crd_r <= '0;
      rsp_crd_r <= '0;
      dat_crd_r <= '0;
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        // A credit counts as held from the cycle its pulse is driven
        req_held_r[s] <= req_held_r[s] + CRD_W'(req_crd_r[s]) - CRD_W'(req_take[s]);
        rsp_held_r[s] <= rsp_held_r[s] + CRD_W'(rsp_crd_r[s]) - CRD_W'(rsp_take[s]);
        dat_held_r[s] <= dat_held_r[s] + CRD_W'(dat_crd_r[s]) - CRD_W'(dat_take[s]);
        req_crd_r[s] <= i_en && ((req_owed_r[s] != '0) || req_ret[s]);
        rsp_crd_r[s] <= i_en && ((rsp_owed_r[s] != '0) || rsp_take[s]);
        dat_crd_r[s] <= i_en && ((dat_owed_r[s] != '0) || dat_take[s]);
        req_owed_r[s] <= req_owed_r[s] + CRD_W'(req_ret[s])
            - CRD_W'(i_en && ((req_owed_r[s] != '0) || req_ret[s]));
        rsp_owed_r[s] <= rsp_owed_r[s] + CRD_W'(rsp_take[s])
            - CRD_W'(i_en && ((rsp_owed_r[s] != '0) || rsp_take[s]));
        dat_owed_r[s] <= dat_owed_r[s] + CRD_W'(dat_take[s])
            - CRD_W'(i_en && ((dat_owed_r[s] != '0) || dat_take[s]));
      end
    end
  end

  assign o_req_crd = req_crd_r;
  assign o_rsp_crd = rsp_crd_r;
  assign o_dat_crd = dat_crd_r;

  // ---------------------------------------------------------------------
  // Source queues
  // ---------------------------------------------------------------------
  // Every head and the entry behind it are read in every cycle, so the
  // queues are registers. The array is packed so that synthesis keeps it as
  // registers and does not take the 64 queues of the 64-agent build for one
  // memory over the size that the RAM wrapper maps to a macro.
  req_entry_t [AGENTS-1:0][Q_DEPTH-1:0] q_mem_r;
  logic [QPTR_W-1:0] q_rd_r[AGENTS];
  logic [QPTR_W-1:0] q_wr_r[AGENTS];
  logic [QCNT_W-1:0] q_cnt_r[AGENTS];
  req_entry_t q_in;

  assign q_in = '{
          op: i_req.op,
          txn: i_req.txn,
          addr: i_req.addr,
          qos: i_req.qos,
          granted: i_req.granted,
          amo: i_req.amo,
          dword: i_req.dword
      };

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      o_head[s] = q_mem_r[s][q_rd_r[s]];
    end
  end

  // Head flags, registered from the head of the next cycle. The entry behind
  // the head and the arriving request are decoded from registers and the
  // port, so the pop only selects. The ready flag is the valid flag while
  // the home is enabled, kept apart so the pick does not wait for the
  // enable's fanout.
  logic [AGENTS-1:0] head_valid_r;
  logic [AGENTS-1:0] head_ready_r;
  head_flags_t head_flags_r[AGENTS];
  logic [AGENTS-1:0] head_valid_nxt;
  head_flags_t head_flags_nxt[AGENTS];
  head_flags_t in_flags;

  assign in_flags = flags_of(i_req.op, i_req.qos, i_req.granted);

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      logic [QPTR_W-1:0] behind;
      logic more;
      behind = q_rd_r[s] + 1'b1;
      more = (q_cnt_r[s] > QCNT_W'(1'b1));
      head_valid_nxt[s] = req_take[s] || more || ((q_cnt_r[s] != '0) && !i_pop[s]);
      if (i_pop[s]) begin
        head_flags_nxt[s] = more ? flags_of(q_mem_r[s][behind].op, q_mem_r[s][behind].qos,
                                            q_mem_r[s][behind].granted) : in_flags;
      end else if (q_cnt_r[s] != '0) begin
        head_flags_nxt[s] = head_flags_r[s];
      end else begin
        head_flags_nxt[s] = in_flags;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      head_ready_r <= '0;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        head_flags_r[s] <= '0;
      end
    end else begin
      head_valid_r <= head_valid_nxt;
      head_ready_r <= i_en_nxt ? head_valid_nxt : '0;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        head_flags_r[s] <= head_flags_nxt[s];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      o_head_valid[s]   = head_valid_r[s];
      o_head_ready[s]   = head_ready_r[s];
      o_head_wb[s]      = head_flags_r[s].wb;
      o_head_amo[s]     = head_flags_r[s].amo;
      o_head_granted[s] = head_flags_r[s].granted;
      o_head_cls[s]     = head_flags_r[s].cls;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        q_rd_r[s]  <= '0;
        q_wr_r[s]  <= '0;
        q_cnt_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        if (req_take[s]) begin
          q_wr_r[s] <= q_wr_r[s] + 1'b1;
        end
        if (i_pop[s]) begin
          q_rd_r[s] <= q_rd_r[s] + 1'b1;
        end
        q_cnt_r[s] <= q_cnt_r[s] + QCNT_W'(req_take[s]) - QCNT_W'(i_pop[s]);
      end
    end
  end

  // Queue storage holds no control state
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      if (req_take[s]) begin
        q_mem_r[s][q_wr_r[s]] <= q_in;
      end
    end
  end

  // A REQ credit comes back when its request leaves the queue
  assign req_ret = i_pop;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar s = 0; s < AGENTS; s++) begin : g_src_asserts
    a_req_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(req_held_r[s]) + 4'(req_owed_r[s]) + 4'(req_crd_r[s]) + 4'(q_cnt_r[s])
        == 4'(REQ_CREDITS));
    a_rsp_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(rsp_held_r[s]) + 4'(rsp_owed_r[s]) + 4'(rsp_crd_r[s]) == 4'(RSP_IN_CREDITS));
    a_dat_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(dat_held_r[s]) + 4'(dat_owed_r[s]) + 4'(dat_crd_r[s]) == 4'(DAT_IN_CREDITS));
    a_head_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_ready_r[s] == (head_valid_r[s] && i_en));
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[s] |-> q_cnt_r[s] != '0);
    // The registered flags follow the head
    a_head_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (head_valid_r[s] == (q_cnt_r[s] != '0)) &&
        (!head_valid_r[s] || (head_flags_r[s] == flags_of(
        o_head[s].op, o_head[s].qos, o_head[s].granted
    ))));
  end
`endif

endmodule
