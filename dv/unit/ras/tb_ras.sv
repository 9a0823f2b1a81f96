// Register block bench: an APB master, a register model, random error
// events and counts from every source, random stash events, a
// request-intake model for maintenance and recovery, a scrub target and a
// sweep model.
`timescale 1ns / 1ps

module tb_ras
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = 16,
    parameter int unsigned SETS   = 128
);

  import "DPI-C" function int unsigned hdr_count();
  import "DPI-C" function int unsigned hdr_value(input int unsigned which);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  logic sweep_start;
  logic sweep_busy;
  logic sweep_done;
  logic req_valid;
  logic req_ready;
  int_req_t req;
  logic op_done;
  logic scrub_valid;
  logic scrub_ready;
  set_t scrub_set;
  way_t scrub_way;
  logic scrub_word;
  logic scrub_ue_valid;
  line_addr_t scrub_ue_line;
  err_evt_t [ERR_SRCS-1:0] err_in;
  err_cnt_t [ERR_SRCS-1:0] err_cnt_in;
  logic stash_kept;
  logic stash_dropped;
  logic stash_cancel;
  logic stash_refused;

  pvh_ras #(
      .AGENTS(AGENTS),
      .SETS  (SETS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .o_sweep_start   (sweep_start),
      .i_sweep_busy    (sweep_busy),
      .i_sweep_done    (sweep_done),
      .o_req_valid     (req_valid),
      .i_req_ready     (req_ready),
      .o_req           (req),
      .i_op_done       (op_done),
      .o_scrub_valid   (scrub_valid),
      .i_scrub_ready   (scrub_ready),
      .o_scrub_set     (scrub_set),
      .o_scrub_way     (scrub_way),
      .o_scrub_word    (scrub_word),
      .i_scrub_ue_valid(scrub_ue_valid),
      .i_scrub_ue_line (scrub_ue_line),
      .i_err           (err_in),
      .i_err_cnt       (err_cnt_in),
      .i_stash_kept    (stash_kept),
      .i_stash_dropped (stash_dropped),
      .i_stash_cancel  (stash_cancel),
      .i_stash_refused (stash_refused)
  );

  int errors = 0;
  longint cycle = 0;
  int since_reset = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // ---------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------
  typedef struct {
    bit              enable;
    bit              scrub;
    logic [47:0]     dir_base;
    logic [31:0]     dir_blocks;
    logic [3:0]      resv_wb;
    logic [3:0]      resv_c1;
    logic [3:0]      resv_c2;
    logic [15:0]     age_limit;
    logic [15:0]     timeout;
    logic [2:0]      slice;
    logic [38:0]     hash[3];
    logic [6:0]      status;
    logic [6:0]      irq_en;
    bit              first_valid;
    bit              first_ovf;
    logic [2:0]      first_kind;
    logic [41:0]     err_addr;
    logic [15:0]     err_info;
    longint unsigned count[7];
    longint          lost;
    bit              maint_op;
    bit              maint_range;
    logic [41:0]     maint_addr;
    logic [41:0]     maint_end;
    logic [15:0]     scrub_rate;
    bit              sweep_done;
    bit              stash_en;
    logic [63:0]     stash_mask;
    longint unsigned stash_count[2];  // kept, dropped
  } regs_t;

  // Stash mask bits kept: 16, or one per agent in a larger build
  function automatic logic [63:0] stash_bits();
    logic [63:0] bits;
    for (int i = 0; i < 64; i++) bits[i] = (i < 16) || (i < AGENTS);
    return bits;
  endfunction

  localparam logic [63:0] STASH_BITS = stash_bits();

  regs_t m;

  function automatic void model_reset();
    m = '{default: 0};
    m.resv_wb = 2;
    m.resv_c1 = 1;
    m.resv_c2 = 1;
    m.age_limit = 256;
    m.scrub_rate = 1024;
    m.stash_mask = STASH_BITS;
    m.stash_count[0] = 0;
    m.stash_count[1] = 0;
    for (int i = 0; i < 3; i++) m.hash[i] = '0;
    for (int t = 0; t < 7; t++) m.count[t] = 0;
  endfunction

  // Maintenance view used for the busy bits
  int maint_left[$];
  bit maint_active = 1'b0;
  int maint_out = 0;
  int rec_out = 0;
  int quiet = 0;

  // Value a read returns, from the model; mask marks bits worth checking
  function automatic void model_read(logic [11:0] a, output logic [31:0] v,
                                     output logic [31:0] mask, output bit mapped);
    bit busy_known = (maint_active && (maint_left.size() > 0 || maint_out > 0)) ||
        (!maint_active && rec_out == 0 && quiet > 3);
    bit busy = maint_active;
    v = '0;
    mask = '1;
    mapped = 1'b1;
    case (a)
      12'h000: v = 32'h5048_0100;
      12'h004: v = {29'd0, m.scrub, 1'b0, m.enable};
      12'h008: begin
        v = {28'd0, busy, m.enable, m.sweep_done, sweep_busy};
        if (!busy_known) mask[3] = 1'b0;
      end
      12'h00C: v = m.dir_base[31:0];
      12'h010: v = 32'(m.dir_base[47:32]);
      12'h014: v = m.dir_blocks;
      12'h018: v = {12'd0, m.resv_c2, 4'd0, m.resv_c1, 4'd0, m.resv_wb};
      12'h01C: v = 32'(m.age_limit);
      12'h020: v = 32'(m.timeout);
      12'h024: v = 32'(m.slice);
      12'h028: v = m.hash[0][31:0];
      12'h02C: v = 32'(m.hash[0][38:32]);
      12'h030: v = m.hash[1][31:0];
      12'h034: v = 32'(m.hash[1][38:32]);
      12'h038: v = m.hash[2][31:0];
      12'h03C: v = 32'(m.hash[2][38:32]);
      12'h040: v = 32'(m.status);
      12'h044: v = 32'(m.irq_en);
      12'h048: v = {22'd0, m.first_ovf, m.first_valid, 5'd0, m.first_kind};
      12'h04C: v = m.err_addr[31:0];
      12'h050: v = 32'(m.err_addr[41:32]);
      12'h054: v = 32'(m.err_info);
      12'h058: v = (m.lost > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(m.lost);
      12'h080: begin
        v = {busy, 29'd0, m.maint_range, m.maint_op};
        if (!busy_known) mask[31] = 1'b0;
      end
      12'h084: v = m.maint_addr[31:0];
      12'h088: v = 32'(m.maint_addr[41:32]);
      12'h08C: v = m.maint_end[31:0];
      12'h090: v = 32'(m.maint_end[41:32]);
      12'h094: v = 32'(m.scrub_rate);
      12'h0A0: v = {31'd0, m.stash_en};
      12'h0A4: v = m.stash_mask[31:0];
      12'h0A8: v = m.stash_mask[63:32];
      12'h0B0, 12'h0B4: begin
        longint unsigned c = m.stash_count[a[2]];
        v = (c > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(c);
      end
      default: begin
        if (a >= 12'h060 && a < 12'h07C && a[1:0] == 0) begin
          longint unsigned c = m.count[(a-12'h060)>>2];
          v = (c > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(c);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  endfunction

  // Write side effects that the model applies itself; the rest is done in
  // observe where events and commands are known
  function automatic void model_write(logic [11:0] a, logic [31:0] d);
    case (a)
      12'h004: begin
        m.enable = d[0];
        m.scrub  = d[2];
      end
      12'h00C: m.dir_base[31:0] = {d[31:6], 6'd0};
      12'h010: m.dir_base[47:32] = d[15:0];
      12'h014: m.dir_blocks = d;
      12'h018: begin
        m.resv_wb = d[3:0];
        m.resv_c1 = d[11:8];
        m.resv_c2 = d[19:16];
      end
      12'h01C: m.age_limit = d[15:0];
      12'h020: m.timeout = d[15:0];
      12'h024: m.slice = d[2:0];
      12'h028: m.hash[0][31:0] = d;
      12'h02C: m.hash[0][38:32] = d[6:0];
      12'h030: m.hash[1][31:0] = d;
      12'h034: m.hash[1][38:32] = d[6:0];
      12'h038: m.hash[2][31:0] = d;
      12'h03C: m.hash[2][38:32] = d[6:0];
      12'h044: m.irq_en = d[6:0];
      12'h084: m.maint_addr[31:0] = d;
      12'h088: m.maint_addr[41:32] = d[9:0];
      12'h08C: m.maint_end[31:0] = d;
      12'h090: m.maint_end[41:32] = d[9:0];
      12'h094: m.scrub_rate = d[15:0];
      12'h0A0: m.stash_en = d[0];
      12'h0A4: m.stash_mask[31:0] = d & STASH_BITS[31:0];
      12'h0A8: m.stash_mask[63:32] = d & STASH_BITS[63:32];
      default: ;
    endcase
  endfunction

  // The slice hash, written from the address rule
  function automatic line_addr_t home_line(logic [38:0] l);
    logic [2:0] h;
    h[0] = ^(l & m.hash[0]);
    h[1] = ^(l & m.hash[1]);
    h[2] = ^(l & m.hash[2]);
    return {l, m.slice ^ h};
  endfunction

  // ---------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------
  typedef struct {
    bit          wr;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_op_t;

  apb_op_t apb_q[$];
  int apb_state = 0;  // 0 idle, 1 setup, 2 access
  apb_op_t apb_cur;
  logic [31:0] apb_exp;
  logic [31:0] apb_mask;
  bit apb_mapped;
  logic [31:0] apb_last_rdata;
  int apb_done_count = 0;
  int n_apb = 0;
  int n_slverr = 0;

  // ---------------------------------------------------------------------
  // Environment models
  // ---------------------------------------------------------------------
  int err_pct = 0;
  int req_ready_pct = 70;
  int scrub_ready_pct = 70;
  int ue_pct = 0;
  int done_due[$];
  int sweep_left = 0;
  bit sweep_pulse = 1'b0;
  bit sweep_expect = 1'b0;
  line_addr_t ue_expect[$];
  int ue_delay = -1;
  line_addr_t ue_line_next;
  int scrub_pos = 0;
  longint last_scrub = -1;
  int scrub_min_gap = 1 << 30;
  int scrub_max_gap = 0;
  int n_scrub = 0;
  int n_recover = 0;
  int n_maint = 0;
  int n_events = 0;
  int n_multi = 0;
  bit irq_expect = 1'b0;
  bit irq_seen = 1'b0;

  // Counts without details, details a cycle after their count, floods
  int cnt_only_pct = 0;
  int late_pct = 0;
  int flood_pct = 0;
  err_evt_t late_evt[ERR_SRCS];
  err_evt_t evt_prev[ERR_SRCS];
  err_cnt_t cnt_prev[ERR_SRCS];
  int n_cnt_only = 0;
  int n_late = 0;
  int n_flood = 0;
  int n_lost_down = 0;
  longint lost_peak = 0;
  int n_reg_writes[64];

  // Stash events: a kept reply, and a dropped reply, a cancel and a
  // refused hint, each counted as one drop
  int stash_pct = 0;
  bit [3:0] stash_prev;
  int n_stash_events = 0;
  int n_three_drops = 0;
  int n_stash_clear_busy = 0;
  int n_stash_saturated = 0;
  int stash_all = 0;

  task automatic drive();
    // APB
    if (apb_state == 1) begin
      penable   = 1'b1;
      apb_state = 2;
    end else if (apb_state == 0) begin
      psel = 1'b0;
      penable = 1'b0;
      if (apb_q.size() > 0) begin
        apb_cur = apb_q.pop_front();
        psel = 1'b1;
        pwrite = apb_cur.wr;
        paddr = apb_cur.addr;
        pwdata = apb_cur.wr ? apb_cur.data : $urandom;
        apb_state = 1;
      end
    end

    // Error events, several sources in one cycle. A source counts every
    // event; its detail may come with the count, a cycle later or never.
    for (int s = 0; s < ERR_SRCS; s++) begin
      err_evt_t e;
      e = '0;
      e.valid = rst_n && ($urandom_range(0, 99) < err_pct);
      e.kind = err_type_e'($urandom_range(0, ERR_TYPES - 1));
      e.addr = {$urandom, $urandom};
      e.info = 16'($urandom);
      err_cnt_in[s] = err_count_one(e.valid, e.kind);
      err_in[s] = e;
      if (late_evt[s].valid) begin
        err_in[s]   = late_evt[s];
        late_evt[s] = '0;
        n_late++;
      end else if (e.valid && $urandom_range(0, 99) < late_pct) begin
        late_evt[s] = e;
        err_in[s]   = '0;
      end
      if (rst_n && $urandom_range(0, 99) < cnt_only_pct) begin
        int t = $urandom_range(0, ERR_TYPES - 1);
        err_cnt_in[s][t] = err_cnt_in[s][t] + ERR_CNT_W'($urandom_range(1, 14));
        n_cnt_only++;
      end
      if (rst_n && $urandom_range(0, 999) < flood_pct) begin
        err_cnt_in[s] = '1;
        n_flood++;
      end
    end

    stash_kept    = rst_n && ((stash_all > 0) || ($urandom_range(0, 99) < stash_pct));
    stash_dropped = rst_n && ((stash_all > 0) || ($urandom_range(0, 99) < stash_pct));
    stash_cancel  = rst_n && ((stash_all > 0) || ($urandom_range(0, 99) < stash_pct));
    stash_refused = rst_n && ((stash_all > 0) || ($urandom_range(0, 99) < stash_pct));
    if (stash_all > 0) stash_all--;

    // Request intake with the RAS cap of two, completions later
    req_ready = ($urandom_range(0, 99) < req_ready_pct) && (maint_out + rec_out < 2);
    op_done   = 1'b0;
    if (done_due.size() > 0 && done_due[0] <= cycle) begin
      op_done = 1'b1;
    end

    scrub_ready = ($urandom_range(0, 99) < scrub_ready_pct);
    scrub_ue_valid = 1'b0;
    if (ue_delay == 0) begin
      scrub_ue_valid = 1'b1;
      scrub_ue_line  = ue_line_next;
    end

    // Sweep engine model
    sweep_done = sweep_pulse;
    sweep_busy = (sweep_left > 0);
  endtask

  task automatic observe();
    bit req_hs = req_valid && req_ready;
    bit scrub_hs = scrub_valid && scrub_ready;
    logic [ERR_SRCS-1:0] v;
    int first = -1;
    bit apb_wr_now;

    if (!rst_n) return;
    since_reset++;

    // Configuration outputs follow the model
    if (cfg.enable != m.enable || cfg.scrub_en != m.scrub || cfg.dir_base != m.dir_base ||
        cfg.dir_blocks != m.dir_blocks || cfg.resv_wb != m.resv_wb || cfg.resv_c1 != m.resv_c1 ||
        cfg.resv_c2 != m.resv_c2 || cfg.age_limit != m.age_limit || cfg.timeout != m.timeout ||
        cfg.slice != m.slice || cfg.hash0 != m.hash[0] || cfg.hash1 != m.hash[1] ||
        cfg.hash2 != m.hash[2] || cfg.scrub_rate != m.scrub_rate || cfg.stash_en != m.stash_en ||
        cfg.stash_mask != m.stash_mask)
      fail("configuration output differs from the registers");

    if (irq != irq_expect) fail($sformatf("IRQ %0b, expected %0b", irq, irq_expect));
    if (irq) irq_seen = 1'b1;
    irq_expect = ((m.status & m.irq_en) != 0);

    if (sweep_start != sweep_expect) fail("sweep start pulse");
    sweep_expect = 1'b0;

    // APB phases
    if (apb_state == 1) begin
      model_read(apb_cur.addr, apb_exp, apb_mask, apb_mapped);
    end
    if (apb_state == 2) begin
      if (!pready && since_reset > 2) fail("wait state on APB");
      if (pready) begin
        n_apb++;
        apb_done_count++;
        if (pslverr != !apb_mapped) fail($sformatf("PSLVERR at %0h", apb_cur.addr));
        if (pslverr) n_slverr++;
        if (!apb_cur.wr) begin
          apb_last_rdata = prdata;
          if (apb_mapped && ((prdata ^ apb_exp) & apb_mask) != 0)
            fail($sformatf("read %03h = %08h, expected %08h", apb_cur.addr, prdata, apb_exp));
        end
      end
    end
    apb_wr_now = (apb_state == 2) && pready && apb_cur.wr;
    if (apb_state == 2 && pready) apb_state = 0;

    // Events of the cycle before: status, first error, lost count and
    // counters, with this cycle's register write acting first
    for (int s = 0; s < ERR_SRCS; s++) begin
      v[s] = evt_prev[s].valid;
      if (v[s] && first < 0) first = s;
    end
    begin
      bit apb_wr = apb_wr_now;
      logic [11:0] a = apb_cur.addr;
      logic [31:0] d = apb_cur.data;
      bit first_clear = apb_wr && a == 12'h048 && d[8];
      bit ovf_clear = apb_wr && a == 12'h048 && (d[8] || d[9]);
      bit held = m.first_valid && !first_clear;
      bit take = (first >= 0) && !held;
      logic [6:0] seen = '0;
      int total = 0;

      for (int s = 0; s < ERR_SRCS; s++) begin
        for (int t = 0; t < 7; t++) begin
          total += int'(cnt_prev[s][t]);
          if (cnt_prev[s][t] != 0) seen[t] = 1'b1;
        end
      end
      n_events += total;
      if ($countones(v) > 1) n_multi++;

      if (apb_wr && a == 12'h040) m.status = (m.status & ~d[6:0]) | seen;
      else m.status |= seen;

      if (take) begin
        m.first_valid = 1'b1;
        m.first_ovf = (total > 1);
        m.first_kind = evt_prev[first].kind;
        m.err_addr = evt_prev[first].addr;
        m.err_info = evt_prev[first].info;
      end else begin
        if (first_clear) m.first_valid = 1'b0;
        if (held && total > 0) m.first_ovf = 1'b1;
        else if (ovf_clear) m.first_ovf = 1'b0;
      end

      if (apb_wr && a == 12'h058) begin
        m.lost = total - int'(take);
        if (m.lost < 0) m.lost = 0;
      end else if (m.lost < 64'hFFFF_FFFF) begin
        if (take && total == 0 && m.lost > 0) n_lost_down++;
        m.lost = m.lost + total - int'(take);
        if (m.lost < 0) m.lost = 0;
      end
      if (m.lost > lost_peak) lost_peak = m.lost;

      for (int t = 0; t < 7; t++) begin
        if (apb_wr && a == 12'(12'h060 + 4 * t)) m.count[t] = 0;
        for (int s = 0; s < ERR_SRCS; s++) begin
          m.count[t] += cnt_prev[s][t];
        end
      end
      for (int s = 0; s < ERR_SRCS; s++) begin
        evt_prev[s] = err_in[s];
        cnt_prev[s] = err_cnt_in[s];
      end

      // Stash counters: a write clears, then the events of the cycle
      // before add, one kept and up to three drops
      begin
        int kept = int'(stash_prev[0]);
        int drops = int'(stash_prev[1]) + int'(stash_prev[2]) + int'(stash_prev[3]);
        for (int c = 0; c < 2; c++) begin
          if (apb_wr && a == 12'(12'h0B0 + 4 * c)) begin
            m.stash_count[c] = 0;
            if ((c == 0) ? (kept > 0) : (drops > 0)) n_stash_clear_busy++;
          end
        end
        m.stash_count[0] += kept;
        m.stash_count[1] += drops;
        n_stash_events += kept + drops;
        if (drops == 3) n_three_drops++;
        stash_prev = {stash_refused, stash_cancel, stash_dropped, stash_kept};
      end

      if (apb_wr) begin
        model_write(a, d);
        if (a == 12'h004 && d[1]) sweep_expect = 1'b1;
        if (a == 12'h080 && !maint_active) begin
          m.maint_op = d[0];
          m.maint_range = d[1];
          if (d[31]) begin
            maint_active = 1'b1;
            if (!d[1]) begin
              maint_left.push_back(0);
            end else begin
              logic [38:0] lo = m.maint_addr[41:3];
              logic [38:0] hi = m.maint_end[41:3];
              for (logic [39:0] l = {1'b0, lo}; l <= {1'b0, hi}; l++)
              maint_left.push_back(int'(l - lo));
            end
          end
        end
      end
    end

    // Sweep model: busy for a while, then a done pulse
    sweep_pulse = 1'b0;
    if (sweep_start) sweep_left = $urandom_range(3, 20);
    else if (sweep_left > 0) begin
      sweep_left--;
      if (sweep_left == 0) sweep_pulse = 1'b1;
    end
    if (sweep_start) m.sweep_done = 1'b0;
    else if (sweep_done) m.sweep_done = 1'b1;

    // Requests: maintenance lines in order, recoveries for reported lines
    if (req_hs) begin
      if (req.op == OP_RECOVER) begin
        int k = -1;
        foreach (ue_expect[i]) begin
          if (ue_expect[i] == req.addr) begin
            k = i;
            break;
          end
        end
        if (k < 0) fail($sformatf("recovery of unexpected line %0h", req.addr));
        else ue_expect.delete(k);
        rec_out++;
        n_recover++;
      end else if (req.op == OP_FLUSH || req.op == OP_INVAL) begin
        if (maint_left.size() == 0) begin
          fail("maintenance request with nothing left");
        end else begin
          int k = maint_left.pop_front();
          line_addr_t want = m.maint_range ? home_line(m.maint_addr[41:3] + 39'(k)) : m.maint_addr;
          if (req.op != (m.maint_op ? OP_INVAL : OP_FLUSH)) fail("maintenance op");
          if (req.addr != want)
            fail($sformatf("maintenance line %0h, expected %0h", req.addr, want));
        end
        maint_out++;
        n_maint++;
      end else begin
        fail("request with a foreign opcode");
      end
      done_due.push_back(int'(cycle) + $urandom_range(2, 30));
      done_due.sort();
    end

    // Completions: the intake cannot say which, recoveries go first here
    if (op_done) begin
      void'(done_due.pop_front());
      if (rec_out > 0) rec_out--;
      else maint_out--;
    end
    if (maint_active && maint_left.size() == 0 && maint_out == 0) begin
      maint_active = 1'b0;
      quiet = 0;
    end
    quiet = (maint_out + rec_out == 0 && !req_valid) ? quiet + 1 : 0;

    // Scrub walk: word, then way, then set; spaced by the rate
    if (scrub_hs) begin
      int want = scrub_pos;
      int got = int'(scrub_set) * 16 + int'(scrub_way) * 2 + int'(scrub_word);
      if (got != want) fail($sformatf("scrub position %0d, expected %0d", got, want));
      scrub_pos = (scrub_pos + 1) % (SETS * 16);
      if (last_scrub >= 0) begin
        int gap = int'(cycle - last_scrub);
        int rate = (m.scrub_rate < 2) ? 2 : int'(m.scrub_rate);
        if (gap < rate) fail($sformatf("scrub gap %0d below rate %0d", gap, rate));
        if (gap < scrub_min_gap) scrub_min_gap = gap;
        if (gap > scrub_max_gap) scrub_max_gap = gap;
      end
      last_scrub = cycle;
      n_scrub++;
      if (ue_delay < 0 && $urandom_range(0, 99) < ue_pct) begin
        ue_delay = $urandom_range(1, 4);
        ue_line_next = {$urandom, $urandom};
      end
    end
    if (ue_delay == 0) begin
      ue_expect.push_back(home_line(ue_line_next[41:3]));
      ue_delay = -1;
    end else if (ue_delay > 0) begin
      ue_delay--;
    end
  endtask

  // Cycles asked for by run(). Verilator inlines a task at every call site,
  // so drive() and observe() live in this one process and run() only waits.
  int steps_left = 0;

  always begin
    @(negedge clk);
    if (steps_left > 0) begin
      drive();
      #1;
      observe();
      cycle++;
      steps_left--;
    end
  end

  task automatic run(int cycles);
    steps_left = cycles;
    wait (steps_left <= 0);
  endtask

  task automatic apb_write(logic [11:0] a, logic [31:0] d);
    int target = apb_done_count + 1;
    apb_q.push_back('{wr: 1'b1, addr: a, data: d});
    while (apb_done_count < target) run(1);
  endtask

  task automatic apb_read(logic [11:0] a, output logic [31:0] d);
    int target = apb_done_count + 1;
    apb_q.push_back('{wr: 1'b0, addr: a, data: '0});
    while (apb_done_count < target) run(1);
    d = apb_last_rdata;
  endtask

  task automatic read_all();
    logic [31:0] d;
    for (int a = 0; a < 12'h0B8; a += 4) apb_read(12'(a), d);
  endtask

  task automatic reset_all(int cycles);
    rst_n = 1'b0;
    apb_q.delete();
    apb_state = 0;
    psel = 1'b0;
    penable = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive();
      // The intake, scrub and sweep models are reset with the block
      psel = 1'b0;
      op_done = 1'b0;
      scrub_ue_valid = 1'b0;
      sweep_done = 1'b0;
      sweep_busy = 1'b0;
      #1;
      if (i > 0 && (pready || req_valid || scrub_valid || sweep_start || irq))
        fail("port active in reset");
      cycle++;
    end
    model_reset();
    for (int s = 0; s < ERR_SRCS; s++) begin
      evt_prev[s] = '0;
      cnt_prev[s] = '0;
      late_evt[s] = '0;
    end
    stash_prev = '0;
    maint_left.delete();
    maint_active = 1'b0;
    maint_out = 0;
    rec_out = 0;
    done_due.delete();
    ue_expect.delete();
    ue_delay = -1;
    sweep_left = 0;
    sweep_pulse = 1'b0;
    sweep_expect = 1'b0;
    irq_expect = 1'b0;
    scrub_pos = 0;
    last_scrub = -1;
    since_reset = 0;
    quiet = 0;
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(int limit);
    for (
        int i = 0;
        i < limit && (maint_active || rec_out > 0 || ue_expect.size() > 0 || done_due.size() > 0);
        i++
    ) begin
      run(1);
    end
    if (maint_active || ue_expect.size() > 0) fail("maintenance or recovery never finished");
  endtask

  // Flush or invalidate, one line or a range
  task automatic maint(bit inval, bit range, logic [41:0] lo, logic [41:0] hi);
    logic [31:0] d;
    apb_write(12'h084, lo[31:0]);
    apb_write(12'h088, 32'(lo[41:32]));
    apb_write(12'h08C, hi[31:0]);
    apb_write(12'h090, 32'(hi[41:32]));
    apb_write(12'h080, {1'b1, 29'd0, range, inval});
    apb_read(12'h080, d);
    apb_read(12'h008, d);
    wait_idle(5000);
    run(6);
    apb_read(12'h080, d);
    if (d[31]) fail("maintenance still busy");
  endtask

  initial begin
    int seed = 1;
    logic [31:0] d;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    model_reset();

    // Header and package agree
    begin
      int unsigned pkg[$] = '{
          REG_ID,
          REG_CTRL,
          REG_STATUS,
          REG_DIR_BASE_LO,
          REG_DIR_BASE_HI,
          REG_DIR_BLOCKS,
          REG_RESERVE,
          REG_AGE_LIMIT,
          REG_TIMEOUT,
          REG_SLICE,
          REG_HASH0_LO,
          REG_HASH0_HI,
          REG_HASH1_LO,
          REG_HASH1_HI,
          REG_HASH2_LO,
          REG_HASH2_HI,
          REG_ERR_STATUS,
          REG_ERR_IRQ_EN,
          REG_ERR_FIRST,
          REG_ERR_ADDR_LO,
          REG_ERR_ADDR_HI,
          REG_ERR_INFO,
          REG_ERR_LOST,
          REG_ERR_COUNT0,
          REG_MAINT_CMD,
          REG_MAINT_ADDR_LO,
          REG_MAINT_ADDR_HI,
          REG_MAINT_END_LO,
          REG_MAINT_END_HI,
          REG_SCRUB_RATE,
          HN_ID,
          1 << CTRL_ENABLE,
          1 << CTRL_SWEEP,
          1 << CTRL_SCRUB,
          ERR_CORRECTED,
          ERR_UNCORR,
          ERR_FATAL,
          ERR_POISON,
          ERR_MEMORY,
          ERR_PROTOCOL,
          ERR_TIMEOUT,
          ERR_TYPES,
          REG_ERR_COUNT0 + 4 * 6,
          32'h0001_0102,
          256,
          1024,
          1 << 8,
          1 << 9,
          1 << 31,
          1 << 1,
          1 << 0,
          1 << 0,
          1 << 1,
          1 << 2,
          1 << 3,
          32'hFFFF_FFFF,
          REG_STASH_CTRL,
          REG_STASH_MASK,
          REG_STASH_KEPT,
          REG_STASH_DROPPED,
          1 << 0,
          32'h0000_FFFF,
          32'h0000_FFFF,
          32'hFFFF_FFFF,
          REG_STASH_MASK_HI,
          REG_STASH_MASK,
          REG_STASH_MASK_HI,
          1 << 8
      };
      if (hdr_count() != pkg.size()) fail("header table length");
      foreach (pkg[i]) begin
        if (hdr_value(i) != pkg[i])
          fail($sformatf("header entry %0d: %0h, package %0h", i, hdr_value(i), pkg[i]));
      end
    end

    reset_all(4);

    // Reset values, unmapped offsets
    read_all();
    apb_read(12'h3FC, d);
    apb_read(12'h006, d);

    // Stash registers: reset values, then the fields a write keeps
    apb_read(12'h0A0, d);
    if (d != 32'h0) fail($sformatf("STASH_CTRL reset %08h", d));
    apb_read(12'h0A4, d);
    if (d != STASH_BITS[31:0]) fail($sformatf("STASH_MASK reset %08h", d));
    apb_read(12'h0A8, d);
    if (d != STASH_BITS[63:32]) fail($sformatf("STASH_MASK_HI reset %08h", d));
    apb_read(12'h0B0, d);
    if (d != 32'h0) fail($sformatf("STASH_KEPT reset %08h", d));
    apb_read(12'h0B4, d);
    if (d != 32'h0) fail($sformatf("STASH_DROPPED reset %08h", d));
    if (cfg.stash_en || cfg.stash_mask != STASH_BITS) fail("stash configuration out of reset");
    apb_write(12'h0A0, 32'hFFFF_FFFE);
    apb_read(12'h0A0, d);
    if (d != 32'h0 || cfg.stash_en) fail("STASH_CTRL took bits other than ENABLE");
    apb_write(12'h0A0, 32'h0000_0001);
    apb_read(12'h0A0, d);
    if (d != 32'h1 || !cfg.stash_en) fail("STASH_CTRL.ENABLE not set");
    apb_write(12'h0A4, 32'hABCD_1234);
    apb_read(12'h0A4, d);
    if (d != (32'hABCD_1234 & STASH_BITS[31:0]) ||
        cfg.stash_mask != {STASH_BITS[63:32], 32'hABCD_1234 & STASH_BITS[31:0]})
      fail("STASH_MASK field");
    apb_write(12'h0A8, 32'h5678_9ABC);
    apb_read(12'h0A8, d);
    if (d != (32'h5678_9ABC & STASH_BITS[63:32]) ||
        cfg.stash_mask != ({32'h5678_9ABC, 32'hABCD_1234} & STASH_BITS))
      fail("STASH_MASK_HI field");
    apb_write(12'h0A4, 32'h0000_0000);
    apb_write(12'h0A8, 32'h0000_0000);
    apb_read(12'h0A4, d);
    if (d != 32'h0 || cfg.stash_mask != '0) fail("STASH_MASK cleared");
    apb_write(12'h0A4, 32'hFFFF_FFFF);
    apb_write(12'h0A8, 32'hFFFF_FFFF);
    apb_write(12'h0A0, 32'h0);

    // Every offset written in a fresh order each round and read back, with
    // error events arriving from every source. CTRL and MAINT_CMD start
    // engines and are written in their own sections below.
    err_pct = 5;
    for (int round = 0; round < 6; round++) begin
      logic [11:0] order[$];
      for (int a = 0; a < 12'h0B8; a += 4) begin
        if (a != 12'h004 && a != 12'h080) order.push_back(12'(a));
      end
      order.shuffle();
      foreach (order[i]) begin
        apb_write(order[i], $urandom);
        apb_read(order[i], d);
        n_reg_writes[order[i][7:2]]++;
      end
      read_all();
    end

    // Random accesses, mapped or not
    for (int i = 0; i < 300; i++) begin
      logic [11:0] a;
      a = 12'($urandom_range(0, 12'h0B8 / 4)) * 4;
      if ($urandom_range(0, 9) == 0) a = 12'($urandom_range(0, 12'hFFF));
      if (a == 12'h004 || a == 12'h080) a = 12'h040;
      if ($urandom_range(0, 1) == 0) begin
        apb_write(a, $urandom);
        if (a < 12'h0B8 && a[1:0] == 0) n_reg_writes[a[7:2]]++;
      end else begin
        apb_read(a, d);
      end
      if ($urandom_range(0, 4) == 0) apb_write(12'h048, 32'($urandom_range(0, 3)) << 8);
      if ($urandom_range(0, 6) == 0) apb_write(12'h044, $urandom);
    end

    // Counts without details, late details and floods, with the lost
    // count read and cleared now and then
    err_pct = 3;
    cnt_only_pct = 3;
    late_pct = 80;
    flood_pct = 5;
    for (int i = 0; i < 150; i++) begin
      apb_read(12'h058, d);
      apb_read(12'h048, d);
      apb_read(12'h060 + 12'($urandom_range(0, 6) * 4), d);
      if ($urandom_range(0, 1) == 0) apb_write(12'h048, 32'h100);
      if ($urandom_range(0, 5) == 0) apb_write(12'h058, $urandom);
      if ($urandom_range(0, 9) == 0) run($urandom_range(1, 5));
    end
    cnt_only_pct = 0;
    late_pct = 0;
    flood_pct = 0;
    err_pct = 30;
    for (int i = 0; i < 100; i++) begin
      apb_read(12'h060 + 12'($urandom_range(0, 6) * 4), d);
      apb_read(12'h048, d);
      apb_read(12'h040, d);
      if ($urandom_range(0, 3) == 0) apb_write(12'h040, $urandom);
      if ($urandom_range(0, 5) == 0) apb_write(12'h060 + 12'($urandom_range(0, 6) * 4), 0);
    end
    // First error after each clear, with several sources in most cycles
    for (int i = 0; i < 60; i++) begin
      apb_write(12'h048, (i % 3 == 0) ? 32'h200 : 32'h100);
      if ($urandom_range(0, 1) == 0) run($urandom_range(0, 3));
      apb_read(12'h048, d);
      apb_read(12'h04C, d);
      apb_read(12'h050, d);
      apb_read(12'h054, d);
    end
    err_pct = 0;
    run(4);
    apb_write(12'h040, '1);
    apb_write(12'h048, 32'h300);
    run(4);
    if (irq) fail("IRQ after clearing every status bit");

    // Stash counters: random events with reads and clears, so that clears
    // meet events of their own cycle
    stash_pct = 40;
    for (int i = 0; i < 300; i++) begin
      apb_read(12'h0B0, d);
      apb_read(12'h0B4, d);
      if ($urandom_range(0, 3) == 0)
        apb_write(($urandom_range(0, 1) == 0) ? 12'h0B0 : 12'h0B4, $urandom);
      if ($urandom_range(0, 9) == 0) run($urandom_range(1, 5));
    end

    // One kept reply and three drops in a single cycle, counted exactly
    stash_pct = 0;
    run(4);
    apb_write(12'h0B0, 0);
    apb_write(12'h0B4, 0);
    run(4);
    stash_all = 1;
    run(6);
    apb_read(12'h0B0, d);
    if (d != 32'd1) fail($sformatf("STASH_KEPT %0d after one kept reply", d));
    apb_read(12'h0B4, d);
    if (d != 32'd3) fail($sformatf("STASH_DROPPED %0d after three drops in one cycle", d));

    // A clear in the cycles of a run of events keeps the events that reach
    // the counter with it
    stash_all = 12;
    run(3);
    apb_write(12'h0B4, 0);
    apb_read(12'h0B4, d);
    if (d == 0) fail("STASH_DROPPED clear lost the events of its cycle");
    run(12);

    // Carry into the high half, then saturation, from values placed in
    // the counters while no event is in flight
    for (int step = 0; step < 2; step++) begin
      logic [31:0] start;
      start = (step == 0) ? 32'h0000_FFFE : 32'hFFFF_FFF9;
      stash_pct = 0;
      run(4);
      dut.stash_count_r[0] = start;
      dut.stash_count_r[1] = start;
      m.stash_count[0] = 64'(start);
      m.stash_count[1] = 64'(start);
      stash_all = 8;
      run(12);
      apb_read(12'h0B0, d);
      if (d != ((step == 0) ? 32'h0001_0006 : 32'hFFFF_FFFF))
        fail($sformatf("STASH_KEPT %08h from %08h after eight kept replies", d, start));
      apb_read(12'h0B4, d);
      if (d != ((step == 0) ? 32'h0001_0016 : 32'hFFFF_FFFF))
        fail($sformatf("STASH_DROPPED %08h from %08h after 24 drops", d, start));
      if (d == 32'hFFFF_FFFF) n_stash_saturated++;
    end
    stash_pct = 50;
    run(20);
    apb_read(12'h0B0, d);
    apb_read(12'h0B4, d);
    if (d != 32'hFFFF_FFFF) fail("STASH_DROPPED left saturation");
    apb_write(12'h0B0, $urandom);
    apb_write(12'h0B4, $urandom);
    apb_read(12'h0B0, d);
    apb_read(12'h0B4, d);
    if (d > 32'd12) fail($sformatf("STASH_DROPPED %0d after its clear", d));
    stash_pct = 5;

    // Sweep
    apb_write(12'h004, 32'h2);
    run(30);
    apb_read(12'h008, d);
    if (!d[1]) fail("sweep done not reported");
    apb_write(12'h004, 32'h3);
    apb_read(12'h008, d);
    run(30);

    // Maintenance: one line, a range, an empty range, a busy go
    apb_write(12'h024, 32'h5);
    apb_write(12'h028, 32'h1357_9BDF);
    apb_write(12'h02C, 32'h55);
    apb_write(12'h030, 32'h2468_ACE0);
    apb_write(12'h034, 32'h2A);
    apb_write(12'h038, 32'hF0F0_0F0F);
    apb_write(12'h03C, 32'h7F);
    maint(1'b0, 1'b0, 42'h2_3456_789A, 42'h0);
    maint(1'b1, 1'b0, 42'h3FF_FFFF_FFFF, 42'h0);
    maint(1'b0, 1'b1, 42'h1000 << 3, (42'h1000 + 42'd40) << 3);
    maint(1'b1, 1'b1, (42'hFFFF_FFF0 << 3) | 42'h5, (42'h1_0000_0008 << 3) | 42'h2);
    maint(1'b0, 1'b1, 42'h2000 << 3, 42'h1FFF << 3);
    req_ready_pct = 10;
    apb_write(12'h084, 32'h800);
    apb_write(12'h08C, 32'hC00);
    apb_write(12'h080, 32'h8000_0003);
    apb_write(12'h080, 32'h8000_0000);
    apb_read(12'h080, d);
    if (!d[31] || d[1:0] != 2'b11) fail("go while busy changed the command");
    req_ready_pct = 70;
    wait_idle(20000);

    // Scrubber: walk, rate, recovery of reported lines
    apb_write(12'h094, 32'd5);
    apb_write(12'h004, 32'h5);
    ue_pct = 10;
    run(3000);
    apb_write(12'h094, 32'd1);
    scrub_ready_pct = 100;
    run(1000);
    apb_write(12'h004, 32'h1);
    run(20);
    wait_idle(2000);
    apb_write(12'h004, 32'h4);
    run(200);
    if (scrub_valid) fail("scrubbing without enable");

    // Reset in mid-traffic, then an access in the first cycle after it
    apb_write(12'h094, 32'd3);
    apb_write(12'h004, 32'h5);
    err_pct = 10;
    apb_write(12'h084, 32'h100);
    apb_write(12'h08C, 32'h900);
    apb_write(12'h080, 32'h8000_0002);
    run(50);
    reset_all(3);
    apb_q.push_back('{wr: 1'b0, addr: 12'h01C, data: 0});
    drive();
    #1;
    observe();
    cycle++;
    run(4);
    if (apb_last_rdata != 32'd256) fail("first access after reset");
    read_all();
    err_pct = 5;
    apb_write(12'h044, '1);
    run(200);
    err_pct = 0;
    run(4);
    read_all();

    $display("APB %0d (%0d errors), events %0d (%0d cycles with several), scrub passes %0d", n_apb,
             n_slverr, n_events, n_multi, n_scrub);
    $display("maintenance ops %0d, recoveries %0d, scrub gap %0d..%0d", n_maint, n_recover,
             scrub_min_gap, scrub_max_gap);
    $display(
        "counts without detail %0d, late details %0d, floods %0d, lost steps down %0d, peak %0d",
        n_cnt_only, n_late, n_flood, n_lost_down, lost_peak);
    $display("stash events %0d, cycles with three drops %0d, clears beside events %0d",
             n_stash_events, n_three_drops, n_stash_clear_busy);
    if (n_maint < 100 || n_recover < 20 || n_scrub < 500 || n_multi < 50 || n_slverr < 10 ||
        !irq_seen || scrub_min_gap != 2 || n_cnt_only < 50 || n_late < 20 || n_flood < 2 ||
        n_lost_down < 5 || lost_peak < 200 || n_three_drops < 20 || n_stash_clear_busy < 20 ||
        n_stash_saturated != 1)
      fail("coverage of the run too thin");
    // Every register but CTRL and MAINT_CMD written with random data at
    // least five times; those two are written in their own sections
    for (int a = 0; a < 12'h0B8; a += 4) begin
      if (a != 12'h004 && a != 12'h080 && n_reg_writes[a/4] < 5)
        fail($sformatf("offset %03h written %0d times", a, n_reg_writes[a/4]));
    end
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
