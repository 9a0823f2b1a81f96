// Unit test of pvh_dcache: directed cases, the pass rate of hit streams over
// the data banks, then random passes from a set of tracker models against a
// behavioral model of the directory cache, the directory in memory and the
// protocol table, with bit errors injected into the tag and data macros,
// back-pressure on the memory side and a reset in mid-traffic.
module tb_dcache;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = 16;
  parameter int unsigned TRACKERS = 64;
  parameter int unsigned SETS = 128;

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned NT = TRACKERS;
  localparam int unsigned ROW_W = WAYS * TAG_CW_W;
  localparam int unsigned LIVE_LIMIT = 20000;
  localparam int unsigned PROT_SLACK = 4;
  localparam int unsigned VQ_DEPTH = 8;
  localparam int unsigned MAX_LATENCY = 12;

  // Tag macro geometry, as the RAM wrapper picks it
  localparam int unsigned TM_DEPTH = (SETS <= 32) ? 32 : 64;
  localparam int unsigned TM_W = (TM_DEPTH == 32) ? 46 : 64;
  localparam int unsigned TM_COLS = (ROW_W + TM_W - 1) / TM_W;
  localparam int unsigned TM_BANKS = (SETS + TM_DEPTH - 1) / TM_DEPTH;
  localparam agent_vec_t AGENT_MASK = agent_vec_t'((64'd1 << AGENTS) - 1);
  localparam sharer_vec_t SHARER_MASK = sharer_vec_t'(AGENT_MASK);
  localparam dir_entry_t REBUILT = '{
      recover: 1'b1,
      sharers: SHARER_MASK,
      owner: '0,
      state: DIR_S
  };

  typedef logic [SET_W-1:0] dset_t;

  // ---------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;

  always #5 clk = ~clk;

  logic pass_valid;
  logic pass_ready;
  pass_t pass;
  logic pass_kill;
  logic pass_bad;
  logic scrub_valid;
  logic scrub_ready;
  set_t scrub_set;
  way_t scrub_way;
  logic scrub_word;
  logic scrub_ue_valid;
  line_addr_t scrub_ue_line;
  logic proto_valid;
  pass_t proto_pass;
  logic proto_hit;
  dir_entry_t proto_entry_in;
  logic proto_ue;
  dir_entry_t proto_entry_out;
  logic proto_we;
  act_t proto_act;
  act_t act;
  logic fill_req_valid;
  fill_req_t fill_req;
  logic vcrd_avail;
  logic vcrd_take;
  blk_t vcrd_blk;
  logic probe_valid;
  blk_t probe_blk;
  logic probe_hit;
  logic victim_valid;
  logic victim_ready;
  victim_t victim;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic post_valid;
  post_t post;
  logic install_valid;
  set_t install_set;
  way_t install_way;
  logic way_free_valid;
  set_t way_free_set;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_dcache #(
    .AGENTS  (AGENTS),
    .TRACKERS(TRACKERS),
    .SETS    (SETS)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg),
    .i_pass_valid    (pass_valid),
    .o_pass_ready    (pass_ready),
    .i_pass          (pass),
    .i_pass_kill     (pass_kill),
    .i_pass_bad      (pass_bad),
    .i_scrub_valid   (scrub_valid),
    .o_scrub_ready   (scrub_ready),
    .i_scrub_set     (scrub_set),
    .i_scrub_way     (scrub_way),
    .i_scrub_word    (scrub_word),
    .o_scrub_ue_valid(scrub_ue_valid),
    .o_scrub_ue_line (scrub_ue_line),
    .o_proto_valid   (proto_valid),
    .o_proto_pass    (proto_pass),
    .o_proto_hit     (proto_hit),
    .o_proto_entry   (proto_entry_in),
    .o_proto_ue      (proto_ue),
    .i_proto_entry   (proto_entry_out),
    .i_proto_we      (proto_we),
    .i_proto_act     (proto_act),
    .o_act           (act),
    .o_fill_req_valid(fill_req_valid),
    .o_fill_req      (fill_req),
    .i_vcrd_avail    (vcrd_avail),
    .o_vcrd_take     (vcrd_take),
    .o_vcrd_blk      (vcrd_blk),
    .o_victim_valid  (victim_valid),
    .i_victim_ready  (victim_ready),
    .o_victim        (victim),
    .i_fill_valid    (fill_valid),
    .o_fill_ready    (fill_ready),
    .i_fill          (fill),
    .o_probe_valid   (probe_valid),
    .o_probe_blk     (probe_blk),
    .i_probe_hit     (probe_hit),
    .o_post_valid    (post_valid),
    .o_post          (post),
    .o_install_valid (install_valid),
    .o_install_set   (install_set),
    .o_install_way   (install_way),
    .o_way_free_valid(way_free_valid),
    .o_way_free_set  (way_free_set),
    .o_err           (err),
    .o_err_cnt       (err_cnt)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------
  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;
  int unsigned run_cycles;

  // Statistics
  int unsigned n_pass;
  int unsigned n_served;
  int unsigned n_hit;
  int unsigned n_park_fill;
  int unsigned n_ahead_read;
  int unsigned n_ahead_used;
  int unsigned n_ahead_drop;
  int unsigned n_park_way;
  int unsigned n_park_vcrd;
  int unsigned n_replay;
  int unsigned n_alloc;
  int unsigned n_victim;
  int unsigned n_post;
  int unsigned n_post_merge;
  int unsigned n_post_park;
  int unsigned n_install;
  int unsigned n_kill;
  int unsigned n_scrub;
  int unsigned n_err_evt;
  int unsigned n_scrub_ue;
  int unsigned n_data_flip;
  int unsigned n_tag_flip;
  int unsigned n_ambiguous;
  int unsigned n_fatal;
  int unsigned n_entry_ue;
  int unsigned n_hold_write;
  int unsigned n_hold_data;
  int unsigned lat_sum;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned n_lat3;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // ---------------------------------------------------------------------
  // SECDED, written from the code's definition: odd-weight columns, every
  // weight-3 pattern of 7 bits in increasing order, then weight 5
  // ---------------------------------------------------------------------
  function automatic logic [6:0] code_check(logic [27:0] data, int width);
    // verilator no_inline_task
    logic [6:0] check;
    int column;
    check  = '0;
    column = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int pattern = 0; pattern < 128 && column < width; pattern++) begin
        if ($countones(pattern) == weight) begin
          if (data[column]) check ^= 7'(pattern);
          column++;
        end
      end
    end
    return check;
  endfunction

  // status: 0 clean, 1 corrected, 2 uncorrectable
  typedef struct packed {
    logic [1:0]  status;
    logic [6:0]  syndrome;
    logic [27:0] data;
  } decoded_t;

  function automatic decoded_t code_decode(logic [27:0] data, logic [6:0] check, int width);
    // verilator no_inline_task
    decoded_t result;
    int column;
    result.data = data;
    result.syndrome = code_check(data, width) ^ check;
    result.status = 2'd0;
    if (result.syndrome != '0) begin
      result.status = 2'd2;
      if ($countones(result.syndrome) == 1) begin
        result.status = 2'd1;
      end else begin
        column = 0;
        for (int weight = 3; weight <= 5; weight += 2) begin
          for (int pattern = 0; pattern < 128 && column < width; pattern++) begin
            if ($countones(pattern) == weight) begin
              if (7'(pattern) == result.syndrome) begin
                result.data[column] = !result.data[column];
                result.status = 2'd1;
              end
              column++;
            end
          end
        end
      end
    end
    return result;
  endfunction

  function automatic dir_cw_t entry_cw(dir_entry_t entry);
    // verilator no_inline_task
    return {~code_check(28'(entry), ENTRY_W), entry};
  endfunction

  function automatic decoded_t entry_decode(dir_cw_t cw);
    // verilator no_inline_task
    return code_decode(28'(cw.entry), ~cw.check_n, ENTRY_W);
  endfunction

  function automatic logic [TAG_CW_W-1:0] tag_cw(logic [TAG_W-1:0] tag);
    // verilator no_inline_task
    return {code_check(tag, TAG_W), tag};
  endfunction

  function automatic decoded_t tag_decode(logic [TAG_CW_W-1:0] cw);
    // verilator no_inline_task
    return code_decode(cw[TAG_W-1:0], cw[TAG_CW_W-1:TAG_W], TAG_W);
  endfunction

  // Line address with the slice bits rebuilt
  function automatic line_addr_t make_line(lidx_t index);
    logic [2:0] bits;
    bits[0] = ^(index & cfg.hash0);
    bits[1] = ^(index & cfg.hash1);
    bits[2] = ^(index & cfg.hash2);
    return {index, bits ^ cfg.slice};
  endfunction

  // ---------------------------------------------------------------------
  // Tree pseudo-LRU: node n has children 2n+1 (left) and 2n+2 (right), a
  // set bit sends the next victim right
  // ---------------------------------------------------------------------
  function automatic logic [6:0] lru_touch(logic [6:0] bits, int way);
    // verilator no_inline_task
    int node;
    int low;
    int size;
    node = 0;
    low  = 0;
    size = 8;
    while (size > 1) begin
      if (way >= low + size / 2) begin
        bits[node] = 1'b0;
        node = 2 * node + 2;
        low = low + size / 2;
      end else begin
        bits[node] = 1'b1;
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    return bits;
  endfunction

  function automatic int lru_pick(logic [6:0] bits, logic [7:0] mask);
    // verilator no_inline_task
    int   node;
    int   low;
    int   size;
    logic left_any;
    logic right_any;
    logic go_right;
    node = 0;
    low  = 0;
    size = 8;
    while (size > 1) begin
      left_any  = 1'b0;
      right_any = 1'b0;
      for (int i = 0; i < size / 2; i++) begin
        left_any |= mask[low+i];
        right_any |= mask[low+size/2+i];
      end
      go_right = bits[node] ? right_any : !left_any;
      if (go_right) begin
        node = 2 * node + 2;
        low  = low + size / 2;
      end else begin
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    return low;
  endfunction

  // ---------------------------------------------------------------------
  // Directory in memory and the value each entry must have
  // ---------------------------------------------------------------------
  dir_block_t mem  [ blk_t];
  dir_entry_t truth[lidx_t];

  function automatic dir_entry_t random_entry();
    dir_entry_t entry;
    entry = '0;
    entry.state = dir_state_e'($urandom_range(3));
    entry.owner = agent_t'($urandom_range(AGENTS - 1));
    entry.sharers = sharer_vec_t'($urandom()) & SHARER_MASK;
    return entry;
  endfunction

  function automatic void touch_block(blk_t blk);
    dir_block_t data;
    dir_entry_t entry;
    if (!mem.exists(blk)) begin
      for (int i = 0; i < 16; i++) begin
        entry = random_entry();
        data[i*ENTRY_CW_W+:ENTRY_CW_W] = entry_cw(entry);
        truth[{blk, 4'(i)}] = entry;
      end
      mem[blk] = data;
    end
  endfunction

  // After a reset or a lost block the truth is what memory holds
  function automatic void truth_from_memory(blk_t blk);
    decoded_t dec;
    touch_block(blk);
    for (int i = 0; i < 16; i++) begin
      dec = entry_decode(mem[blk][i*ENTRY_CW_W+:ENTRY_CW_W]);
      if (dec.status != 2'd2) begin
        truth[{blk, 4'(i)}] = dir_entry_t'(dec.data[ENTRY_W-1:0]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Cache model
  // ---------------------------------------------------------------------
  bit m_valid[SETS][WAYS];
  bit m_pending[SETS][WAYS];
  bit m_evicting[SETS][WAYS];
  bit m_dirty[SETS][WAYS];
  blk_t m_blk[SETS][WAYS];
  dir_block_t m_data[SETS][WAYS];
  logic [TAG_CW_W-1:0] m_tag_a[SETS][WAYS];
  logic [TAG_CW_W-1:0] m_tag_b[SETS][WAYS];
  bit m_filled[SETS][WAYS];
  dir_block_t m_fill_data[SETS][WAYS];
  bit m_fill_dirty[SETS][WAYS];
  int m_free_since[SETS][WAYS];
  logic [6:0] m_lru[SETS];

  // Trackers parked on a way that have not sent a pass through D3 since
  function automatic int parked_count(int set, int way);
    int count;
    count = 0;
    for (int t = 0; t < NT; t++) begin
      if (t_park_active[t] && t_park_set[t] == set && t_park_way[t] == way) count++;
    end
    return count;
  endfunction

  // Candidate ways: sure, and possibly (a protection may still be
  // clearing)
  function automatic logic [7:0] cand_mask(int set, bit maybe);
    logic [7:0] mask;
    for (int w = 0; w < WAYS; w++) begin
      mask[w] = !m_pending[set][w] && !m_evicting[set][w] && (parked_count(set, w) == 0) &&
        (maybe || (int'(cycle) >= m_free_since[set][w] + int'(PROT_SLACK)));
    end
    return mask;
  endfunction

  function automatic logic [7:0] valid_mask(int set);
    logic [7:0] mask;
    for (int w = 0; w < WAYS; w++) mask[w] = m_valid[set][w];
    return mask;
  endfunction

  function automatic int predict_victim(int set, logic [7:0] cand);
    logic [7:0] empty;
    empty = cand & ~valid_mask(set);
    for (int w = 0; w < WAYS; w++) begin
      if (empty[w]) return w;
    end
    return lru_pick(m_lru[set], cand);
  endfunction

  function automatic int lookup(int set, blk_t blk);
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[set][w] && m_blk[set][w] == blk) return w;
    end
    return -1;
  endfunction

  function automatic bit tag_trouble(int set);
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[set][w] && (tag_decode(
          m_tag_a[set][w]
        ).status != 0 || tag_decode(
          m_tag_b[set][w]
        ).status != 0))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected error events and scrub reports
  err_evt_t   exp_err[$];
  line_addr_t exp_ue [$];

  function automatic void expect_err(err_type_e kind, line_addr_t addr, logic [15:0] info);
    err_evt_t evt;
    evt.valid = 1'b1;
    evt.kind  = kind;
    evt.addr  = addr;
    evt.info  = info;
    exp_err.push_back(evt);
    cnt_exp[kind]++;
  endfunction

  // Tag repair by a pass that read the set
  function automatic void model_tag_repair(int set);
    decoded_t dec_a;
    decoded_t dec_b;
    logic [15:0] info;
    blk_t blk;
    for (int w = 0; w < WAYS; w++) begin
      if (!m_valid[set][w]) continue;
      dec_a = tag_decode(m_tag_a[set][w]);
      dec_b = tag_decode(m_tag_b[set][w]);
      info  = {1'b1, 1'b0, 4'd0, 3'(w), 7'(set)};
      if (dec_a.status == 2 && dec_b.status == 2) begin
        expect_err(ERR_FATAL, '0, info);
        blk = m_blk[set][w];
        m_valid[set][w] = 1'b0;
        // The cached copy is gone and memory is what remains
        if (!m_pending[set][w] && m_dirty[set][w]) truth_from_memory(blk);
      end else begin
        if (dec_a.status == 1) expect_err(ERR_CORRECTED, '0, info);
        if (dec_a.status == 2) expect_err(ERR_UNCORR, '0, info);
        if (dec_b.status == 1) expect_err(ERR_CORRECTED, '0, info | 16'h4000);
        if (dec_b.status == 2) expect_err(ERR_UNCORR, '0, info | 16'h4000);
        m_tag_a[set][w] = tag_cw(m_blk[set][w][SET_W+:TAG_W]);
        m_tag_b[set][w] = tag_cw(m_blk[set][w][SET_W+:TAG_W]);
      end
    end
  endfunction

  // Check and correct one stored word. Returns whether anything was
  // corrected. Every correction is logged, uncorrectable entries go to ue_mask.
  function automatic bit model_word_fix(int set, int way, int word, output logic [7:0] ue_mask,
                                        input bit log_corr);
    decoded_t dec;
    dir_cw_t cw;
    bit any;
    blk_t blk;
    any = 1'b0;
    ue_mask = '0;
    blk = m_blk[set][way];
    for (int e = 0; e < 8; e++) begin
      cw  = m_data[set][way][(word*8+e)*ENTRY_CW_W+:ENTRY_CW_W];
      dec = entry_decode(cw);
      if (dec.status == 1) begin
        any = 1'b1;
        m_data[set][way][(word*8+e)*ENTRY_CW_W+:ENTRY_CW_W] =
          entry_cw(dir_entry_t'(dec.data[ENTRY_W-1:0]));
        if (log_corr) begin
          expect_err(ERR_CORRECTED, make_line({blk, 1'(word), 3'(e)}), {
                     2'b00, 3'(way), dec.syndrome, 1'(word), 3'(e)});
        end
      end else if (dec.status == 2) begin
        // Logged once and rebuilt as shared by every agent with recover set
        ue_mask[e] = 1'b1;
        any = 1'b1;
        expect_err(ERR_UNCORR, make_line({blk, 1'(word), 3'(e)}), {
                   2'b00, 3'(way), dec.syndrome, 1'(word), 3'(e)});
        m_data[set][way][(word*8+e)*ENTRY_CW_W+:ENTRY_CW_W] = entry_cw(REBUILT);
        truth[{blk, 1'(word), 3'(e)}] = REBUILT;
      end
    end
    return any;
  endfunction

  // ---------------------------------------------------------------------
  // Tracker models
  // ---------------------------------------------------------------------
  typedef enum int {
    T_IDLE,
    T_WANT,
    T_FLIGHT,
    T_PARK_FILL,
    T_PARK_WAY,
    T_PARK_VCRD,
    T_DELAY
  } tstate_e;

  tstate_e t_state[NT];
  pass_t t_pass[NT];
  bit t_first[NT];
  bit t_resolve_next[NT];
  int t_start[NT];
  int t_resume[NT];
  int t_hs[NT];
  int t_wait_set[NT];
  int t_wait_way[NT];
  bit t_park_active[NT];
  int t_park_set[NT];
  int t_park_way[NT];
  logic [7:0] t_snap_pending[NT];
  logic [7:0] t_snap_sure[NT];
  logic [7:0] t_snap_maybe[NT];
  bit line_busy[lidx_t];

  // Traffic knobs
  int unsigned p_new;
  int unsigned p_hot;
  int unsigned p_wake_delay;
  int unsigned p_resolve;
  int unsigned p_kill;
  int unsigned p_bad;
  int unsigned p_scrub;
  int unsigned p_data_flip;
  int unsigned p_tag_flip;
  int unsigned p_victim_ready;
  int unsigned fill_lat_max;
  int unsigned credits_total;
  bit traffic_on;
  bit inject_on;

  // Directed hit streams
  bit stream_on;
  int stream_set[$];
  int stream_way[$];
  int stream_next;
  int stream_taken;
  int stream_first;
  int stream_last;
  int stream_hold_write;
  int stream_hold_data;

  // Blocks: a few hot sets with more blocks than ways, and cold ones
  blk_t hot_blk[$];

  function automatic blk_t pick_block();
    if ($urandom_range(99) < p_hot && hot_blk.size() > 0) begin
      return hot_blk[$urandom_range(hot_blk.size()-1)];
    end
    return blk_t'({20'($urandom()), dset_t'($urandom())});
  endfunction

  function automatic pass_t new_pass(int t, lidx_t index, bit bad);
    pass_t p;
    p = '0;
    p.kind = PASS_LOOKUP;
    p.trk = trk_t'(t);
    p.op = trk_op_e'($urandom_range(11));
    p.src = agent_t'($urandom_range(AGENTS - 1));
    p.txn = txn_t'($urandom());
    p.addr = make_line(index);
    p.amo = amo_op_e'($urandom_range(6));
    p.dword = dword_idx_t'($urandom());
    p.bad_addr = bad;
    return p;
  endfunction

  function automatic void start_op(int t);
    lidx_t index;
    bit found;
    bit bad;
    found = 1'b0;
    bad   = ($urandom_range(999) < p_bad);
    for (int tries = 0; tries < 8 && !found; tries++) begin
      index = {pick_block(), 4'($urandom())};
      if (bad) begin
        // Far outside the directory, never cached
        index[LIDX_W-1-:2] = 2'b11;
      end
      found = !line_busy.exists(index);
    end
    if (!found) return;
    if (!bad) begin
      line_busy[index] = 1'b1;
      touch_block(block_index(make_line(index)));
    end
    t_pass[t] = new_pass(t, index, bad);
    t_first[t] = 1'b1;
    t_resolve_next[t] = 1'b0;
    t_start[t] = int'(cycle);
    t_state[t] = T_WANT;
  endfunction

  function automatic void end_op(int t);
    if (!t_pass[t].bad_addr) line_busy.delete(line_index(t_pass[t].addr));
    t_state[t] = T_IDLE;
  endfunction

  // ---------------------------------------------------------------------
  // Protocol table stand-in, combinational like pvh_proto
  // ---------------------------------------------------------------------
  always_comb begin
    proto_act = '0;
    proto_we = 1'b0;
    proto_entry_out = '0;
    if (proto_valid) begin
      proto_act.valid = 1'b1;
      proto_act.trk = proto_pass.trk;
      proto_act.src = proto_pass.src;
      proto_act.txn = proto_pass.txn;
      proto_act.addr = proto_pass.addr;
      proto_act.op = proto_pass.op;
      proto_act.mem_rd = !proto_hit || proto_pass.txn[6];
      proto_act.stash_read = proto_act.mem_rd && proto_pass.txn[7] && proto_pass.txn[4];
      proto_act.rsp_valid = proto_hit;
      proto_act.rsp_op = rsp_op_e'(proto_pass.txn[3:0]);
      proto_act.send_acks = ack_cnt_t'(proto_pass.txn);
      proto_act.need.comp_ack = proto_pass.txn[5];
      proto_act.reply_from = agent_vec_t'(proto_entry_in.sharers);
      if (proto_pass.bad_addr) begin
        proto_act.error = 1'b1;
      end else if (proto_ue) begin
        proto_we = 1'b1;
        proto_entry_out.state = DIR_S;
        proto_entry_out.sharers = SHARER_MASK;
        proto_entry_out.recover = 1'b1;
        proto_act.recover = 1'b1;
      end else if (proto_pass.kind == PASS_LOOKUP) begin
        proto_we = proto_pass.txn[0];
        proto_entry_out.state = dir_state_e'(proto_pass.txn[2:1]);
        proto_entry_out.owner = proto_pass.src;
        proto_entry_out.sharers = (proto_entry_in.sharers ^ (sharer_vec_t'(1) << proto_pass.src)) &
            SHARER_MASK;
      end else begin
        proto_we = 1'b1;
        proto_entry_out.state = (proto_pass.kind == PASS_RECOVER) ? DIR_I : DIR_S;
        proto_entry_out.owner = (proto_pass.kind == PASS_RECOVER) ? '0 : proto_pass.owner;
        proto_entry_out.sharers = sharer_vec_t'({proto_pass.reply, proto_pass.txn, proto_pass.owner}) & SHARER_MASK;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Memory side model
  // ---------------------------------------------------------------------
  typedef struct {
    blk_t blk;
    int set;
    int way;
    dir_block_t data;
    int taken;
  } victim_rec_t;

  typedef struct {
    trk_t trk;
    blk_t blk;
    int   set;
    int   way;
    int   ready;
  } fill_rec_t;

  typedef struct {
    blk_t blk;
    logic [ENT_IDX_W-1:0] index;
    dir_cw_t cw;
  } post_rec_t;

  victim_rec_t exp_victim[$];
  fill_rec_t fills[$];
  post_rec_t held_posts[$];
  int credits;

  // Entries of pvh_dmem's block buffer: a victim from its credit take, free
  // some time after it is handed over, or posted entries
  typedef struct {
    blk_t blk;
    int   free_at;  // -1 while the victim data is still to come
  } buf_rec_t;

  buf_rec_t bufs[$];
  int cnt_exp[ERR_TYPES];  // error events by type since the last reset
  int cnt_seen[ERR_TYPES];  // o_err_cnt summed
  int cnt_max;  // most events counted in one cycle
  bit probe_seen;  // the probe of the pass now in D3
  blk_t probe_seen_blk;

  // Whether the buffer holds a block for a probe now, keeping the entry
  // for the post that may follow two cycles later
  function automatic bit buffer_holds(blk_t blk);
    foreach (bufs[i]) begin
      if (bufs[i].blk == blk) begin
        if (bufs[i].free_at >= 0 && bufs[i].free_at <= int'(cycle) + 1) return 1'b0;
        if (bufs[i].free_at >= 0 && bufs[i].free_at < int'(cycle) + 4) bufs[i].free_at = int'(cycle) + 4;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  bit vcrd_free_r;
  int handed_now;

  function automatic bit victim_outstanding(blk_t blk);
    foreach (exp_victim[i]) begin
      if (exp_victim[i].blk == blk) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Data banks as the design document maps them: way w of set s in bank
  // {w ^ (s[3:1] ^ s[6:4]), s[0]}, row {s >> 1, word}, with set bits above
  // SETS taken as zero
  // ---------------------------------------------------------------------
  function automatic int bank_of(int set, int way);
    int key;
    key = ((set >> 1) & 7) ^ ((set >> 4) & 7);
    return ((way ^ key) << 1) | (set & 1);
  endfunction

  function automatic int row_of(int set, int word);
    return (set >> 1) * 2 + word;
  endfunction

  // ---------------------------------------------------------------------
  // Error injection through the macro models, between clock edges
  // ---------------------------------------------------------------------
  logic dflip_req;
  int dflip_bank;
  int dflip_addr;
  logic [DWORD_W-1:0] dflip_bits;
  logic tflip_req;
  int tflip_addr;
  logic [ROW_W-1:0] tflip_bits_a;
  logic [ROW_W-1:0] tflip_bits_b;

  // Data bank macros, as the RAM wrapper picks them for SETS rows
  if (SETS <= 64) begin : g_dflip_small
    for (genvar b = 0; b < DATA_BANKS; b++) begin : g_bank
      always @(negedge clk) begin
        if (dflip_req && dflip_bank == b) begin
          for (int i = 0; i < DWORD_W; i++) begin
            if (dflip_bits[i])
              dut.u_data.g_bank[b].u_ram.g_macro.g_col[0].g_64.u_macro.flip_bit(dflip_addr, i);
          end
        end
      end
    end
  end else begin : g_dflip_big
    for (genvar b = 0; b < DATA_BANKS; b++) begin : g_bank
      always @(negedge clk) begin
        if (dflip_req && dflip_bank == b) begin
          for (int i = 0; i < DWORD_W; i++) begin
            if (dflip_bits[i])
              dut.u_data.g_bank[b].u_ram.g_macro.g_col[0].g_256.u_macro.flip_bit(dflip_addr, i);
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < TM_BANKS; bank++) begin : g_tflip
    for (genvar c = 0; c < TM_COLS; c++) begin : g_col
      if (TM_DEPTH == 32) begin : g_32
        always @(negedge clk) begin
          if (tflip_req && tflip_addr / TM_DEPTH == bank) begin
            for (int i = c * TM_W; i < (c + 1) * TM_W && i < ROW_W; i++) begin
              if (tflip_bits_a[i])
                dut.u_tags.u_copy_a.g_macro.g_bank[bank].g_col[c].g_32.u_macro.flip_bit(
                    tflip_addr % TM_DEPTH, i - c * TM_W);
              if (tflip_bits_b[i])
                dut.u_tags.u_copy_b.g_macro.g_bank[bank].g_col[c].g_32.u_macro.flip_bit(
                    tflip_addr % TM_DEPTH, i - c * TM_W);
            end
          end
        end
      end else begin : g_64
        always @(negedge clk) begin
          if (tflip_req && tflip_addr / TM_DEPTH == bank) begin
            for (int i = c * TM_W; i < (c + 1) * TM_W && i < ROW_W; i++) begin
              if (tflip_bits_a[i])
                dut.u_tags.u_copy_a.g_macro.g_bank[bank].g_col[c].g_64.u_macro.flip_bit(
                    tflip_addr % TM_DEPTH, i - c * TM_W);
              if (tflip_bits_b[i])
                dut.u_tags.u_copy_b.g_macro.g_bank[bank].g_col[c].g_64.u_macro.flip_bit(
                    tflip_addr % TM_DEPTH, i - c * TM_W);
            end
          end
        end
      end
    end
  end

  // A set may take a flip only while nothing reads or writes it, so that
  // the model knows which pass sees it first. Only the timing of the
  // injection looks inside the design.
  function automatic bit set_quiet(int set);
    if (dut.u_front.take && int'(dut.u_front.d0_set) == set) return 1'b0;
    if (dut.u_front.d1_valid_r && int'(dut.u_front.d1_set_r) == set) return 1'b0;
    if (dut.u_check.d2_valid_r && int'(dut.u_check.d2_set_r) == set) return 1'b0;
    if (dut.u_decide.d3_valid_r && int'(dut.u_decide.d3_set_r) == set) return 1'b0;
    for (int b = 0; b < DATA_BANKS; b++) begin
      if (dut.wb_full[b] && int'(dut.wb_set[b]) == set) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Entries and tag copies that already hold one flip, for double errors
  typedef struct {
    int set;
    int way;
    int word;
    int entry;
  } flip_loc_t;
  flip_loc_t single_flips[$];

  function automatic void inject();
    int set;
    int way;
    int word;
    int entry;
    int bit_index;
    int other;
    int mode;
    decoded_t dec;
    logic [ROW_W-1:0] bits_a;
    logic [ROW_W-1:0] bits_b;
    dflip_req <= 1'b0;
    tflip_req <= 1'b0;
    if (!inject_on) return;

    // Data: a settled way, an entry with at most one flip so far, often the
    // second flip of an entry that has one
    if ($urandom_range(9999) < p_data_flip) begin
      if (single_flips.size() > 0 && $urandom_range(3) == 0) begin
        other = $urandom_range(single_flips.size() - 1);
        set   = single_flips[other].set;
        way   = single_flips[other].way;
        word  = single_flips[other].word;
        entry = single_flips[other].entry;
        single_flips.delete(other);
      end else begin
        set   = $urandom_range(SETS - 1);
        way   = $urandom_range(WAYS - 1);
        word  = $urandom_range(1);
        entry = $urandom_range(7);
      end
      if (m_valid[set][way] && !m_pending[set][way] && !m_evicting[set][way] && set_quiet(
          set
        )) begin
        dec = entry_decode(m_data[set][way][(word*8+entry)*ENTRY_CW_W+:ENTRY_CW_W]);
        if (dec.status != 2) begin
          bit_index = $urandom_range(ENTRY_CW_W - 1);
          m_data[set][way][(word*8+entry)*ENTRY_CW_W+bit_index] ^= 1'b1;
          if (dec.status == 0) single_flips.push_back('{set, way, word, entry});
          dflip_req  <= 1'b1;
          dflip_bank <= bank_of(set, way);
          dflip_addr <= row_of(set, word);
          dflip_bits <= DWORD_W'(1) << (entry * ENTRY_CW_W + bit_index);
          n_data_flip++;
        end
      end
    end

    // Tags of a valid way whose copies are clean: a single flip in one
    // copy, a double flip in one copy, or double flips in both
    if ($urandom_range(9999) < p_tag_flip) begin
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      if (m_valid[set][way] && set_quiet(set) && !tag_trouble(set)) begin
        bits_a = '0;
        bits_b = '0;
        mode = $urandom_range(19);
        bit_index = $urandom_range(TAG_CW_W - 1);
        other = (bit_index + $urandom_range(1, TAG_CW_W - 1)) % TAG_CW_W;
        if (mode < 8) begin
          bits_a[way*TAG_CW_W+bit_index] = 1'b1;
        end else if (mode < 16) begin
          bits_b[way*TAG_CW_W+bit_index] = 1'b1;
        end else if (mode == 16) begin
          bits_a[way*TAG_CW_W+bit_index] = 1'b1;
          bits_a[way*TAG_CW_W+other] = 1'b1;
        end else if (mode == 17) begin
          bits_b[way*TAG_CW_W+bit_index] = 1'b1;
          bits_b[way*TAG_CW_W+other] = 1'b1;
          bits_a[way*TAG_CW_W+other] = 1'b1;
        end else if (mode == 18) begin
          bits_b[way*TAG_CW_W+bit_index] = 1'b1;
          bits_b[way*TAG_CW_W+other] = 1'b1;
        end else begin
          bits_a[way*TAG_CW_W+bit_index] = 1'b1;
          bits_a[way*TAG_CW_W+other] = 1'b1;
          bits_b[way*TAG_CW_W+bit_index] = 1'b1;
          bits_b[way*TAG_CW_W+other] = 1'b1;
          n_fatal++;
        end
        for (int w = 0; w < WAYS; w++) begin
          m_tag_a[set][w] ^= bits_a[w*TAG_CW_W+:TAG_CW_W];
          m_tag_b[set][w] ^= bits_b[w*TAG_CW_W+:TAG_CW_W];
        end
        tflip_req <= 1'b1;
        tflip_addr <= set;
        tflip_bits_a <= bits_a;
        tflip_bits_b <= bits_b;
        n_tag_flip++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Pass outcome in D3
  // ---------------------------------------------------------------------
  typedef enum int {
    O_SERVED,
    O_PARK_FILL,
    O_PARK_WAY,
    O_PARK_VCRD,
    O_REPLAY
  } outcome_e;

  function automatic string outcome_name(outcome_e o);
    // verilator no_inline_task
    case (o)
      O_SERVED: return "served";
      O_PARK_FILL: return "park-fill";
      O_PARK_WAY: return "park-way";
      O_PARK_VCRD: return "park-vcrd";
      default: return "replay";
    endcase
  endfunction

  function automatic act_t own_act(pass_t p, outcome_e o, int set, int way);
    // verilator no_inline_task
    act_t a;
    a = '0;
    a.valid = 1'b1;
    a.trk = p.trk;
    a.park = (o != O_REPLAY);
    a.park_on = (o == O_PARK_WAY) ? PARK_WAY : (o == O_PARK_VCRD) ? PARK_VCRD : PARK_FILL;
    a.park_set = set_t'(set);
    a.park_way = way_t'(way);
    a.replay = (o == O_REPLAY);
    // A read's LOOKUP that parks on a fill reads its line ahead, once
    a.mem_rd = (o == O_PARK_FILL) && (p.kind == PASS_LOOKUP) && !p.ahead &&
        (p.op inside {OP_GETS, OP_GET_INSTR, OP_GETX});
    a.src = p.src;
    a.txn = p.txn;
    a.addr = p.addr;
    a.op = p.op;
    return a;
  endfunction

  // A tracker's pass has reached D3: it no longer counts as parked
  function automatic void unpark(int t);
    int set;
    int way;
    if (!t_park_active[t]) return;
    t_park_active[t] = 1'b0;
    set = t_park_set[t];
    way = t_park_way[t];
    if (!m_pending[set][way] && parked_count(set, way) == 0) m_free_since[set][way] = int'(cycle);
  endfunction

  function automatic void d3_check(int t);
    pass_t p;
    act_t want_act;
    blk_t blk;
    int set;
    int idx;
    int word;
    int hit_way;
    outcome_e got;
    int got_way;
    logic [7:0] ue_mask;
    logic [7:0] cand_now;
    dir_cw_t cw;
    decoded_t dec;
    bit any_fix;
    bit bad_word;
    int victim_way;
    int latency;
    dir_block_t old_data;
    bit victim_dirty;

    p = t_pass[t];
    blk = block_index(p.addr);
    set = int'(blk[SET_W-1:0]);
    idx = int'(entry_index(p.addr));
    word = idx / 8;
    latency = int'(cycle) - t_hs[t];
    lat_sum += latency;
    if (latency < lat_min) lat_min = latency;
    if (latency > lat_max) lat_max = latency;
    if (latency == 3) n_lat3++;
    if (latency < 3 || latency > MAX_LATENCY) fail($sformatf("trk %0d latency %0d", t, latency));

    // What the design did
    if (proto_valid) begin
      got = O_SERVED;
      got_way = 0;
      if (proto_pass != p) fail($sformatf("trk %0d proto pass differs", t));
      // A line read ahead is used when the table reads memory, and dropped
      // otherwise
      want_act = proto_act;
      want_act.mem_rd = proto_act.mem_rd && !p.ahead;
      want_act.ahead_drop = p.ahead && !(proto_act.mem_rd && !proto_act.stash_read);
      if (act != want_act) fail($sformatf("trk %0d act is not the protocol table's", t));
      if (p.ahead) begin
        if (act.ahead_drop) n_ahead_drop++;
        else n_ahead_used++;
      end
      t_pass[t].ahead = 1'b0;
    end else begin
      got_way = int'(act.park_way);
      if (act.replay) got = O_REPLAY;
      else if (act.park_on == PARK_WAY) got = O_PARK_WAY;
      else if (act.park_on == PARK_VCRD) got = O_PARK_VCRD;
      else got = O_PARK_FILL;
      if (act != own_act(p, got, set, got_way)) begin
        fail($sformatf("trk %0d own act fields: %p", t, act));
      end
      if (act.mem_rd) begin
        t_pass[t].ahead = 1'b1;
        n_ahead_read++;
      end
    end

    unpark(t);
    hit_way = p.bad_addr ? -1 : lookup(set, blk);

    // Tag errors anywhere in the set: repair and replay
    if (tag_trouble(set)) begin
      if (got != O_REPLAY)
        fail($sformatf("trk %0d tag error, expected replay, got %s", t, outcome_name(got)));
      if (fill_req_valid || post_valid) fail("tag error pass allocated or posted");
      model_tag_repair(set);
      n_replay++;
      t_state[t] = T_WANT;
      return;
    end

    if (p.bad_addr) begin
      if (got != O_SERVED || proto_hit || proto_entry_in != '0 || proto_ue)
        fail($sformatf("trk %0d bad address not handed over as a miss", t));
      if (fill_req_valid || post_valid) fail("bad address allocated or posted");
      n_served++;
      end_op(t);
      return;
    end

    if (hit_way >= 0) begin
      if (t_snap_pending[t][hit_way]) begin
        // Found the way waiting for its fill
        if (m_pending[set][hit_way]) begin
          if (got != O_PARK_FILL || got_way != hit_way)
            fail($sformatf(
                 "trk %0d expected park-fill way %0d, got %s way %0d",
                 t,
                 hit_way,
                 outcome_name(
                   got
                 ),
                 got_way
                 ));
          t_state[t] = T_PARK_FILL;
          t_wait_set[t] = set;
          t_wait_way[t] = hit_way;
          t_park_active[t] = 1'b1;
          t_park_set[t] = set;
          t_park_way[t] = hit_way;
          n_park_fill++;
        end else begin
          if (got != O_REPLAY)
            fail($sformatf("trk %0d fill already in, expected replay, got %s", t, outcome_name(got)
                 ));
          t_state[t] = T_WANT;
          n_replay++;
        end
        if (fill_req_valid || post_valid) fail("pending hit allocated or posted");
        return;
      end

      // Served hit
      if (got != O_SERVED || !proto_hit) begin
        fail($sformatf(
             "trk %0d expected served hit in way %0d, got %s", t, hit_way, outcome_name(got)));
        t_state[t] = T_WANT;
        return;
      end
      cw = m_data[set][hit_way][idx*ENTRY_CW_W+:ENTRY_CW_W];
      dec = entry_decode(cw);
      bad_word = (dec.status == 2);
      if (proto_ue != bad_word)
        fail($sformatf("trk %0d entry ue %0b expected %0b", t, proto_ue, bad_word));
      if (!bad_word && proto_entry_in != truth[line_index(p.addr)])
        fail($sformatf("trk %0d entry %h expected %h", t, proto_entry_in, truth[line_index(p.addr)]
             ));
      if (fill_req_valid || post_valid) fail("served hit allocated or posted");
      any_fix = model_word_fix(set, hit_way, word, ue_mask, 1'b1);
      if (bad_word) begin
        n_entry_ue++;
      end
      if (proto_we) begin
        m_data[set][hit_way][idx*ENTRY_CW_W+:ENTRY_CW_W] = entry_cw(proto_entry_out);
        truth[line_index(p.addr)] = proto_entry_out;
      end
      if (proto_we || any_fix) m_dirty[set][hit_way] = 1'b1;
      m_lru[set] = lru_touch(m_lru[set], hit_way);
      n_served++;
      n_hit++;
      after_served(t);
      return;
    end

    // Miss of a resolution or recovery: blind write to memory, merged into a
    // buffer entry of the block, or into a free one, or the pass parks
    if (p.kind != PASS_LOOKUP) begin
      if (fill_req_valid || vcrd_take) fail("resolution pass allocated");
      if (!probe_seen || probe_seen_blk != blk) fail($sformatf("trk %0d blind miss not probed", t));
      if (!probe_hit && !vcrd_avail) begin
        if (got != O_PARK_VCRD) begin
          fail($sformatf("trk %0d blind miss without a credit, got %s", t, outcome_name(got)));
          t_state[t] = T_WANT;
          return;
        end
        if (post_valid) fail("post without a credit");
        t_state[t] = T_PARK_VCRD;
        n_park_vcrd++;
        n_post_park++;
        return;
      end
      if (got != O_SERVED || proto_hit) begin
        fail($sformatf("trk %0d expected blind miss, got %s", t, outcome_name(got)));
        t_state[t] = T_WANT;
        return;
      end
      if (post_valid != proto_we) fail("post missing or unexpected");
      if (post_valid && probe_hit) begin
        n_post_merge++;
      end else if (post_valid) begin
        if (credits <= 0) fail("post took a credit while none is available");
        credits--;
        bufs.push_back('{blk, int'(cycle) + $urandom_range(2, 40)});
      end
      if (post_valid) begin
        if (post.blk != blk || post.index != entry_index(
            p.addr
          ) || post.cw != entry_cw(
            proto_entry_out
          ))
          fail($sformatf("trk %0d post fields", t));
        apply_post(blk, entry_index(p.addr), entry_cw(proto_entry_out));
        truth[line_index(p.addr)] = proto_entry_out;
        n_post++;
      end
      n_served++;
      end_op(t);
      return;
    end

    // Lookup miss
    if (post_valid) fail("lookup miss posted");
    if (probe_seen) fail("lookup miss probed the buffer");
    if (got == O_SERVED) begin
      fail($sformatf("trk %0d lookup miss served", t));
      return;
    end
    cand_now = cand_mask(set, 1'b1);
    if (t_snap_sure[t] != t_snap_maybe[t]) n_ambiguous++;
    case (got)
      O_PARK_FILL: begin
        if (!fill_req_valid) begin
          fail($sformatf("trk %0d park-fill on a miss without a fill request", t));
          return;
        end
        victim_way = int'(fill_req.way);
        if (fill_req.trk != p.trk || fill_req.blk != blk || int'(fill_req.set) != set ||
            got_way != victim_way)
          fail($sformatf("trk %0d fill request fields %p", t, fill_req));
        if (!t_snap_maybe[t][victim_way])
          fail($sformatf(
               "trk %0d victim way %0d was no candidate (%b)", t, victim_way, t_snap_maybe[t]));
        if (t_snap_sure[t] == t_snap_maybe[t] && victim_way != predict_victim(set, t_snap_sure[t]))
          fail($sformatf(
               "trk %0d victim way %0d, expected %0d (cand %b lru %b valid %b)",
               t,
               victim_way,
               predict_victim(
                 set, t_snap_sure[t]
               ),
               t_snap_sure[t],
               m_lru[set],
               valid_mask(
                 set
               )
               ));
        // Dirty victims need a credit and are read out later
        victim_dirty = m_valid[set][victim_way] && m_dirty[set][victim_way];
        if (victim_dirty) begin
          if (!vcrd_take) fail("dirty victim without a credit take");
          if (credits <= 0) fail("credit taken while none is available");
          if (exp_victim.size() + handed_now >= VQ_DEPTH) fail("victim queue overflow");
          if (vcrd_blk != m_blk[set][victim_way]) fail("credit taken for another block");
          credits--;
          bufs.push_back('{m_blk[set][victim_way], -1});
          exp_victim.push_back('{m_blk[set][victim_way], set, victim_way, m_data[set][victim_way],
                               int'(cycle)});
        end else if (vcrd_take) begin
          fail("credit taken for a clean victim");
        end
        if (m_valid[set][victim_way] && !m_dirty[set][victim_way]) begin
          // A clean victim must match memory
          old_data = m_data[set][victim_way];
          for (int e = 0; e < 16; e++) begin
            if (entry_decode(
                old_data[e*ENTRY_CW_W+:ENTRY_CW_W]
              ).status != 2 && entry_decode(
                mem[m_blk[set][victim_way]][e*ENTRY_CW_W+:ENTRY_CW_W]
              ).status != 2 && entry_decode(
                old_data[e*ENTRY_CW_W+:ENTRY_CW_W]
              ).data != entry_decode(
                mem[m_blk[set][victim_way]][e*ENTRY_CW_W+:ENTRY_CW_W]
              ).data)
              fail($sformatf("clean victim %h differs from memory", m_blk[set][victim_way]));
          end
        end
        m_valid[set][victim_way] = 1'b1;
        m_pending[set][victim_way] = 1'b1;
        m_evicting[set][victim_way] = victim_dirty;
        m_dirty[set][victim_way] = 1'b0;
        m_blk[set][victim_way] = blk;
        m_filled[set][victim_way] = 1'b0;
        m_tag_a[set][victim_way] = tag_cw(blk[SET_W+:TAG_W]);
        m_tag_b[set][victim_way] = tag_cw(blk[SET_W+:TAG_W]);
        m_lru[set] = lru_touch(m_lru[set], victim_way);
        fills.push_back('{p.trk, blk, set, victim_way, int'(cycle) + $urandom_range(3, fill_lat_max)
                        });
        t_state[t] = T_PARK_FILL;
        t_wait_set[t] = set;
        t_wait_way[t] = victim_way;
        t_park_active[t] = 1'b1;
        t_park_set[t] = set;
        t_park_way[t] = victim_way;
        n_alloc++;
        n_park_fill++;
      end
      O_PARK_VCRD: begin
        if (fill_req_valid || vcrd_take) fail("park-vcrd allocated");
        if (t_snap_maybe[t] == '0) fail($sformatf("trk %0d park-vcrd without a candidate", t));
        if (t_snap_sure[t] == t_snap_maybe[t]) begin
          victim_way = predict_victim(set, t_snap_sure[t]);
          if (!(m_valid[set][victim_way] && m_dirty[set][victim_way]))
            fail($sformatf("trk %0d park-vcrd with a clean victim", t));
        end
        if (vcrd_avail && exp_victim.size() + handed_now < VQ_DEPTH)
          fail($sformatf("trk %0d park-vcrd with a credit available", t));
        t_state[t] = T_PARK_VCRD;
        n_park_vcrd++;
      end
      O_PARK_WAY: begin
        if (fill_req_valid || vcrd_take) fail("park-way allocated");
        if (t_snap_sure[t] != '0 || cand_mask(set, 1'b0) != '0)
          fail($sformatf(
               "trk %0d park-way with a candidate (%b, now %b)",
               t,
               t_snap_sure[t],
               cand_mask(
                 set, 1'b0
               )
               ));
        t_state[t] = T_PARK_WAY;
        t_wait_set[t] = set;
        n_park_way++;
      end
      default: begin
        if (fill_req_valid || vcrd_take) fail("replay allocated");
        if (t_snap_sure[t] != '0 || cand_now == '0)
          fail($sformatf(
               "trk %0d unexpected replay of a miss (%b, now %b)", t, t_snap_sure[t], cand_now));
        t_state[t] = T_WANT;
        n_replay++;
      end
    endcase
  endfunction

  function automatic void after_served(int t);
    if (t_pass[t].kind == PASS_LOOKUP && $urandom_range(99) < p_resolve) begin
      t_pass[t].kind = ($urandom_range(4) == 0) ? PASS_RECOVER : PASS_RESOLVE;
      t_pass[t].owner = agent_t'($urandom_range(AGENTS - 1));
      t_pass[t].reply = rsp_op_e'($urandom_range(6, 12));
      t_pass[t].reply_data = 1'($urandom());
      t_pass[t].txn = txn_t'($urandom());
      t_first[t] = 1'b0;
      t_resume[t] = int'(cycle) + $urandom_range(1, 150);
      t_state[t] = T_DELAY;
    end else begin
      end_op(t);
    end
  endfunction

  function automatic void apply_post(blk_t blk, logic [ENT_IDX_W-1:0] index, dir_cw_t cw);
    if (victim_outstanding(blk)) begin
      held_posts.push_back('{blk, index, cw});
    end else begin
      touch_block(blk);
      mem[blk][index*ENTRY_CW_W+:ENTRY_CW_W] = cw;
    end
  endfunction

  // Scrub pass, effects known when it is taken: nothing else can reach the
  // set before it leaves the pipeline
  function automatic void scrub_taken(int set, int way, int word);
    logic [7:0] ue_mask;
    bit any_fix;
    n_scrub++;
    if (tag_trouble(set)) begin
      model_tag_repair(set);
      return;
    end
    if (!m_valid[set][way] || m_pending[set][way] || m_evicting[set][way]) return;
    any_fix = model_word_fix(set, way, word, ue_mask, 1'b1);
    if (any_fix) m_dirty[set][way] = 1'b1;
    for (int e = 0; e < 8; e++) begin
      if (ue_mask[e]) begin
        exp_ue.push_back(make_line({m_blk[set][way], 1'(word), 3'(e)}));
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reset of the design and of everything the model keeps for it
  // ---------------------------------------------------------------------
  function automatic void model_reset();
    blk_t blks[$];
    for (int s = 0; s < SETS; s++) begin
      m_lru[s] = '0;
      for (int w = 0; w < WAYS; w++) begin
        m_valid[s][w] = 1'b0;
        m_pending[s][w] = 1'b0;
        m_evicting[s][w] = 1'b0;
        m_dirty[s][w] = 1'b0;
        m_filled[s][w] = 1'b0;
        m_free_since[s][w] = -1000;
      end
    end
    for (int t = 0; t < NT; t++) begin
      t_state[t] = T_IDLE;
      t_park_active[t] = 1'b0;
    end
    line_busy.delete();
    exp_err.delete();
    exp_ue.delete();
    exp_victim.delete();
    fills.delete();
    held_posts.delete();
    bufs.delete();
    for (int k = 0; k < ERR_TYPES; k++) begin
      cnt_exp[k]  = 0;
      cnt_seen[k] = 0;
    end
    single_flips.delete();
    credits = int'(credits_total);
    // Dirty cached copies are lost with the reset
    foreach (mem[b]) blks.push_back(b);
    foreach (blks[i]) truth_from_memory(blks[i]);
  endfunction

  // ---------------------------------------------------------------------
  // Cycle step: observe cycle `cycle`, then drive the next one
  // ---------------------------------------------------------------------
  int   cand_trk;
  logic cand_valid;
  logic cand_late_bad;
  bit   expect_first;
  int   reset_left;
  int   kill_trk;
  int   scrub_hold;

  // A woken tracker asks for its pass at once or some time later
  function automatic void wake(int t);
    if ($urandom_range(99) < p_wake_delay) begin
      t_state[t]  = T_DELAY;
      t_resume[t] = int'(cycle) + $urandom_range(1, 60);
    end else begin
      t_state[t] = T_WANT;
    end
  endfunction

  function automatic void observe();
    int t;
    int set;
    int way;
    bit found;

    // How often stall rule 2 held D1 (observed only, never checked against)
    if (dut.u_front.hold && dut.u_front.hold_write) n_hold_write++;
    if (dut.u_front.hold && !dut.u_front.hold_write) n_hold_data++;

    // Way free: something in the set became a candidate
    if (way_free_valid) begin
      set   = int'(way_free_set);
      found = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        if (!m_pending[set][w] && parked_count(
            set, w
          ) == 0 && int'(cycle) - m_free_since[set][w] < 64)
          found = 1'b1;
      end
      if (!found) fail($sformatf("way-free for set %0d without a freed way", set));
      for (int i = 0; i < NT; i++) begin
        if (t_state[i] == T_PARK_WAY && t_wait_set[i] == set) wake(i);
      end
    end

    if (vcrd_free_r) begin
      for (int i = 0; i < NT; i++) begin
        if (t_state[i] == T_PARK_VCRD) wake(i);
      end
    end

    // Victim handed over, which still holds its queue entry in this cycle
    handed_now = (victim_valid && victim_ready) ? 1 : 0;
    if (victim_valid && victim_ready) begin
      n_victim++;
      if (exp_victim.size() == 0) begin
        fail("unexpected victim");
      end else begin
        if (victim.blk != exp_victim[0].blk || victim.data != exp_victim[0].data)
          fail($sformatf("victim %h, expected %h", victim.blk, exp_victim[0].blk));
        m_evicting[exp_victim[0].set][exp_victim[0].way] = 1'b0;
        mem[exp_victim[0].blk] = victim.data;
        // Posts that came behind it
        for (int i = 0; i < held_posts.size(); i++) begin
          if (held_posts[i].blk == exp_victim[0].blk) begin
            mem[held_posts[i].blk][held_posts[i].index*ENTRY_CW_W+:ENTRY_CW_W] = held_posts[i].cw;
            held_posts.delete(i);
            i--;
          end
        end
        foreach (bufs[i]) begin
          if (bufs[i].blk == exp_victim[0].blk && bufs[i].free_at < 0) begin
            bufs[i].free_at = int'(cycle) + $urandom_range(2, 40);
            break;
          end
        end
        exp_victim.pop_front();
      end
    end

    // Fill taken
    if (fill_valid && fill_ready) begin
      set = int'(fill.set);
      way = int'(fill.way);
      m_filled[set][way] = 1'b1;
      m_fill_data[set][way] = fill.data;
      m_fill_dirty[set][way] = fill.dirty;
    end

    // Error counts, whatever becomes of the records
    begin
      int n;
      n = 0;
      for (int k = 0; k < ERR_TYPES; k++) begin
        cnt_seen[k] += int'(err_cnt[k]);
        n += int'(err_cnt[k]);
      end
      if (n > cnt_max) cnt_max = n;
    end

    // Errors
    if (err.valid) begin
      n_err_evt++;
      found = 1'b0;
      foreach (exp_err[i]) begin
        if (exp_err[i] == err) begin
          exp_err.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) fail($sformatf("unexpected error event %p", err));
    end
    if (scrub_ue_valid) begin
      n_scrub_ue++;
      found = 1'b0;
      foreach (exp_ue[i]) begin
        if (exp_ue[i] == scrub_ue_line) begin
          exp_ue.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) fail($sformatf("unexpected scrub report %h", scrub_ue_line));
    end

    // D3
    if (act.valid || proto_valid) begin
      t = int'(act.trk);
      if (t >= int'(NT) || t_state[t] != T_FLIGHT) begin
        fail($sformatf("act for tracker %0d with no pass in flight", t));
      end else begin
        t_state[t] = T_IDLE;
        d3_check(t);
      end
    end else if (fill_req_valid || post_valid || vcrd_take) begin
      fail("memory-side request without a decision");
    end

    // Passes still in flight past their time
    for (int i = 0; i < NT; i++) begin
      if (t_state[i] == T_FLIGHT && int'(cycle) - t_hs[i] > int'(MAX_LATENCY))
        fail($sformatf("trk %0d pass lost", i));
    end

    // Kill of the pass taken last cycle
    if (pass_kill) begin
      t_state[kill_trk]  = T_DELAY;
      t_resume[kill_trk] = int'(cycle) + $urandom_range(2, 40);
      t_first[kill_trk]  = 1'b0;
      n_kill++;
    end

    // Scrub taken
    if (scrub_valid && scrub_ready) begin
      scrub_taken(int'(scrub_set), int'(scrub_way), int'(scrub_word));
    end

    if (expect_first && !(pass_valid && pass_ready))
      fail("pass refused in the first cycle after reset");
    expect_first = 1'b0;

    // Stream passes: first and last take, and the D1 holds between
    if (stream_on && stream_taken < stream_set.size()) begin
      if (pass_valid && pass_ready) begin
        if (stream_taken == 0) stream_first = int'(cycle);
        stream_last = int'(cycle);
        stream_taken++;
      end
      if (stream_taken > 0 && dut.u_front.hold) begin
        if (dut.u_front.hold_write) stream_hold_write++;
        else stream_hold_data++;
      end
    end

    // Tracker pass taken: snapshot of what D0 reads
    if (pass_valid && pass_ready) begin
      t = int'(pass.trk);
      n_pass++;
      set = int'(block_index(pass.addr) & blk_t'(SETS - 1));
      t_state[t] = T_FLIGHT;
      t_hs[t] = int'(cycle);
      for (int w = 0; w < WAYS; w++) t_snap_pending[t][w] = m_pending[set][w];
      t_snap_sure[t]  = cand_mask(set, 1'b0);
      t_snap_maybe[t] = cand_mask(set, 1'b1);
    end

    // Install: fill written, pending clears. It is announced in its own
    // cycle, so D0 and D3 of this cycle still see the way pending, and a pass
    // that D3 parks on it now is woken by the same announcement.
    if (install_valid) begin
      set = int'(install_set);
      way = int'(install_way);
      n_install++;
      if (!m_pending[set][way] || !m_filled[set][way] || m_evicting[set][way]) begin
        fail($sformatf(
             "install of %0d/%0d not expected (pending %0b filled %0b evicting %0b)",
             set,
             way,
             m_pending[set][way],
             m_filled[set][way],
             m_evicting[set][way]
             ));
      end else begin
        m_pending[set][way] = 1'b0;
        m_filled[set][way] = 1'b0;
        m_data[set][way] = m_fill_data[set][way];
        m_dirty[set][way] = m_fill_dirty[set][way];
        if (parked_count(set, way) == 0) m_free_since[set][way] = int'(cycle);
      end
      for (int i = 0; i < NT; i++) begin
        if (t_state[i] == T_PARK_FILL && t_wait_set[i] == set && t_wait_way[i] == way) wake(i);
      end
    end

    // Liveness
    for (int i = 0; i < NT; i++) begin
      if (t_state[i] != T_IDLE && int'(cycle) - t_start[i] > int'(LIVE_LIMIT)) begin
        fail($sformatf("trk %0d stuck in state %0d", i, t_state[i]));
        t_start[i] = int'(cycle);
      end
    end
  endfunction

  function automatic void drive();
    int pick;
    int count;
    fill_rec_t rec;

    // Tracker activity
    for (int t = 0; t < NT; t++) begin
      if (t_state[t] == T_IDLE && traffic_on && $urandom_range(999) < p_new) start_op(t);
      if (t_state[t] == T_DELAY && int'(cycle) >= t_resume[t]) t_state[t] = T_WANT;
    end

    // Registered pass candidate, held until taken. A first lookup may carry
    // its bad address flag in the cycle after its take, as one from the
    // allocation register does.
    pass_kill <= 1'b0;
    pass_bad  <= 1'b0;
    if (pass_valid && pass_ready) begin
      pass_bad <= cand_late_bad;
      if (t_first[cand_trk] && t_pass[cand_trk].kind == PASS_LOOKUP && $urandom_range(
          99
        ) < p_kill) begin
        pass_kill <= 1'b1;
        kill_trk  <= cand_trk;
      end
      t_first[cand_trk] = 1'b0;
      cand_valid = 1'b0;
    end
    if (stream_on) begin
      stream_offer();
    end else if (!cand_valid && $urandom_range(9) < 8) begin
      count = 0;
      for (int t = 0; t < NT; t++) if (t_state[t] == T_WANT) count++;
      if (count > 0) begin
        pick = $urandom_range(count - 1);
        for (int t = 0; t < NT; t++) begin
          if (t_state[t] == T_WANT) begin
            if (pick == 0) begin
              cand_trk   = t;
              cand_valid = 1'b1;
              cand_late_bad = t_first[t] && t_pass[t].bad_addr && ($urandom_range(1) == 0);
            end
            pick--;
          end
        end
      end
    end
    pass_valid <= cand_valid;
    if (cand_valid) begin
      pass <= t_pass[cand_trk];
      if (cand_late_bad) pass.bad_addr <= 1'b0;
    end

    // Scrubber
    if (scrub_valid && scrub_ready) begin
      scrub_valid <= 1'b0;
    end else if (!scrub_valid && traffic_on && $urandom_range(999) < p_scrub) begin
      scrub_valid <= 1'b1;
      scrub_set   <= set_t'($urandom_range(SETS - 1));
      scrub_way   <= way_t'($urandom());
      scrub_word  <= 1'($urandom());
    end

    // Fills, oldest ready first, held behind victims of the same block
    if (fill_valid && fill_ready) fill_valid <= 1'b0;
    if (!fill_valid || fill_ready) begin
      for (int i = 0; i < fills.size(); i++) begin
        if (int'(cycle) >= fills[i].ready && !victim_outstanding(
            fills[i].blk
          ) && $urandom_range(
            3
          ) != 0) begin
          rec = fills[i];
          touch_block(rec.blk);
          fill_valid <= 1'b1;
          fill.trk   <= rec.trk;
          fill.set   <= set_t'(rec.set);
          fill.way   <= way_t'(rec.way);
          fill.dirty <= ($urandom_range(9) == 0);
          fill.data  <= mem[rec.blk];
          fills.delete(i);
          break;
        end
      end
    end

    victim_ready <= ($urandom_range(99) < p_victim_ready);

    // Credits come back once an entry is written, one a cycle
    vcrd_free_r  <= 1'b0;
    for (int i = 0; i < bufs.size(); i++) begin
      if (bufs[i].free_at >= 0 && int'(cycle) >= bufs[i].free_at) begin
        credits++;
        bufs.delete(i);
        vcrd_free_r <= 1'b1;
        break;
      end
    end
    vcrd_avail <= (credits > 0);
    probe_hit  <= probe_valid && buffer_holds(probe_blk);
    probe_seen = probe_valid;
    probe_seen_blk = probe_blk;

    inject();
  endfunction

  // ---------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------
  function automatic void knobs();
    p_new = $urandom_range(5, 60);
    p_wake_delay = $urandom_range(0, 60);
    p_hot = ($urandom_range(2) == 0) ? $urandom_range(0, 30) : $urandom_range(60, 95);
    p_resolve = $urandom_range(10, 40);
    p_kill = $urandom_range(0, 10);
    p_bad = $urandom_range(0, 20);
    p_scrub = $urandom_range(5, 60);
    p_data_flip = $urandom_range(10, 100);
    p_tag_flip = $urandom_range(2, 25);
    p_victim_ready = $urandom_range(30, 100);
    fill_lat_max = $urandom_range(8, 120);
    credits_total = $urandom_range(1, 10);
  endfunction

  function automatic void pick_hot_blocks();
    int sets;
    int blocks;
    hot_blk.delete();
    sets   = $urandom_range(1, 4);
    blocks = $urandom_range(WAYS + 2, 3 * WAYS);
    for (int s = 0; s < sets; s++) begin
      int set;
      set = $urandom_range(SETS - 1);
      for (int i = 0; i < blocks; i++) begin
        hot_blk.push_back(blk_t'({20'($urandom_range(1, 1 << 20)), dset_t'(set)}));
      end
    end
  endfunction

  // A pass offered in the first cycle out of reset must be taken
  function automatic void first_access();
    start_op(0);
    if (t_state[0] != T_WANT) return;
    t_first[0] = 1'b0;
    cand_trk   = 0;
    cand_valid = 1'b1;
    pass_valid <= 1'b1;
    pass <= t_pass[0];
    expect_first = 1'b1;
  endfunction

  // Directed: a miss and its replay each decide exactly three cycles after
  // D0 when the pipeline is idle
  task automatic zero_load();
    lidx_t index;
    int hs;
    index = {blk_t'({20'd7, dset_t'(1)}), 4'd5};
    touch_block(block_index(make_line(index)));
    line_busy[index] = 1'b1;
    t_pass[0] = new_pass(0, index, 1'b0);
    t_start[0] = int'(cycle);
    t_state[0] = T_WANT;
    t_first[0] = 1'b0;
    repeat (400) begin
      @(posedge clk);
      #1;
      if (t_state[0] == T_IDLE) break;
    end
    if (t_state[0] != T_IDLE) fail("zero-load lookup did not finish");
    if (lat_max != 3) fail($sformatf("zero-load latency %0d", lat_max));
  endtask

  // ---------------------------------------------------------------------
  // Directed: pass rate of hit streams. By the bank mapping, passes of one
  // way in set order or in sets a quarter apart never meet the bank of the
  // pass before, and random sets and ways rarely do. Stall rule 2 holds D1
  // only when two passes in a row and the pass two behind them meet in one
  // bank, so each of these streams must run at one pass a cycle, within
  // STREAM_MARGIN. A stream that reads one bank on every pass is measured
  // and printed, with no target. Each figure is printed beside what a cycle
  // model of the two stall rules alone gives for the same stream.
  // ---------------------------------------------------------------------
  localparam int unsigned STREAM_PASSES = 512;
  localparam real STREAM_MARGIN = 0.95;
  localparam int unsigned STREAM_BUSY = 4;  // passes apart that stall rule 1 may still see

  function automatic void start_directed(int t, lidx_t index, bit write);
    line_busy[index] = 1'b1;
    touch_block(block_index(make_line(index)));
    t_pass[t] = new_pass(t, index, 1'b0);
    t_pass[t].txn[0] = write;
    t_first[t] = 1'b0;
    t_resolve_next[t] = 1'b0;
    t_start[t] = int'(cycle);
    t_state[t] = T_WANT;
  endfunction

  function automatic bit all_idle();
    for (int t = 0; t < NT; t++) if (t_state[t] != T_IDLE) return 1'b0;
    return (fills.size() == 0) && (exp_victim.size() == 0);
  endfunction

  // The next stream pass becomes the candidate as soon as the last one is
  // taken, on a free tracker and a line no tracker holds
  function automatic void stream_offer();
    int set;
    int way;
    lidx_t index;
    if (cand_valid || stream_next >= stream_set.size()) return;
    set = stream_set[stream_next];
    way = stream_way[stream_next];
    for (int t = 0; t < NT; t++) begin
      if (t_state[t] == T_IDLE) begin
        for (int e = 0; e < 16; e++) begin
          index = {m_blk[set][way], 4'((stream_next + e) % 16)};
          if (!line_busy.exists(index)) begin
            start_directed(t, index, 1'b1);
            cand_trk = t;
            cand_valid = 1'b1;
            cand_late_bad = 1'b0;
            stream_next++;
            return;
          end
        end
        return;
      end
    end
  endfunction

  // Fill every way of every set, so that stream passes all hit
  task automatic stream_warm();
    lidx_t queue[$];
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (!m_valid[s][w]) queue.push_back({blk_t'({20'(5000 + w), dset_t'(s)}), 4'd0});
      end
    end
    repeat (LIVE_LIMIT) begin
      @(posedge clk);
      #1;
      for (int t = 0; t < NT && queue.size() > 0; t++) begin
        if (t_state[t] == T_IDLE) start_directed(t, queue.pop_front(), 1'b0);
      end
      if (queue.size() == 0 && all_idle()) break;
    end
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (!m_valid[s][w] || m_pending[s][w]) fail($sformatf("warm-up left %0d/%0d empty", s, w));
      end
    end
  endtask

  // Cycles the two stall rules alone take for the stream, one pass offered
  // a cycle: rule 1 against D1..D3 and the buffers, rule 2 against the bank
  // of the D3 write
  function automatic int rule_cycles();
    int d1;
    int d2;
    int d3;
    int next;
    int first;
    int last;
    int buf_set[DATA_BANKS];
    bit hold;
    bit busy;
    int b1;
    int b3;
    d1 = -1;
    d2 = -1;
    d3 = -1;
    next = 0;
    first = -1;
    last = 0;
    foreach (buf_set[b]) buf_set[b] = -1;
    for (int t = 0; next < stream_set.size() || d1 >= 0 || d2 >= 0 || d3 >= 0; t++) begin
      b1   = (d1 >= 0) ? bank_of(stream_set[d1], stream_way[d1]) : -1;
      b3   = (d3 >= 0) ? bank_of(stream_set[d3], stream_way[d3]) : -1;
      hold = (d3 >= 0) && (buf_set[b3] >= 0) && (b1 == b3);
      busy = 1'b0;
      if (next < stream_set.size()) begin
        foreach (buf_set[b]) busy |= (buf_set[b] == stream_set[next]);
        busy |= (d1 >= 0 && stream_set[d1] == stream_set[next]);
        busy |= (d2 >= 0 && stream_set[d2] == stream_set[next]);
        busy |= (d3 >= 0 && stream_set[d3] == stream_set[next]);
      end
      foreach (buf_set[b]) begin
        if (buf_set[b] >= 0 && (b != b1 || hold)) buf_set[b] = -1;
      end
      if (d3 >= 0) buf_set[b3] = stream_set[d3];
      d3 = d2;
      if (hold) begin
        d2 = -1;
      end else begin
        d2 = d1;
        d1 = -1;
        if (next < stream_set.size() && !busy) begin
          d1 = next;
          if (first < 0) first = t;
          last = t;
          next++;
        end
      end
    end
    return last - first + 1;
  endfunction

  task automatic stream_run(string name, bit check);
    real rate;
    real rule_rate;
    int  cycles;
    int  same;
    stream_next = 0;
    stream_taken = 0;
    stream_hold_write = 0;
    stream_hold_data = 0;
    stream_on = 1'b1;
    repeat (LIVE_LIMIT) begin
      @(posedge clk);
      #1;
      if (stream_taken == stream_set.size() && all_idle()) break;
    end
    stream_on = 1'b0;
    if (stream_taken != stream_set.size()) begin
      fail($sformatf("stream %s: %0d of %0d passes taken", name, stream_taken, stream_set.size()));
      return;
    end
    same = 0;
    for (int i = 1; i < stream_set.size(); i++) begin
      if (bank_of(stream_set[i], stream_way[i]) == bank_of(stream_set[i-1], stream_way[i-1]))
        same++;
    end
    cycles = stream_last - stream_first + 1;
    rate = real'(stream_taken) / real'(cycles);
    rule_rate = real'(stream_set.size()) / real'(rule_cycles());
    $display("stream %s: %0d passes in %0d cycles, %0.3f a cycle, %0.3f by the stall rules alone",
             name, stream_taken, cycles, rate, rule_rate);
    $display("stream %s: %0d passes in the bank of the pass before", name, same);
    $display("stream %s: D1 holds %0d for a D3 write, %0d for a waiting buffer or the fill path",
             name, stream_hold_write, stream_hold_data);
    if (check && rate < STREAM_MARGIN)
      fail($sformatf("stream %s: %0.3f passes a cycle, below %0.2f", name, rate, STREAM_MARGIN));
  endtask

  // A set drawn at random that none of the last STREAM_BUSY passes used
  function automatic int fresh_set();
    int set;
    bit used;
    do begin
      set  = $urandom_range(SETS - 1);
      used = 1'b0;
      for (int i = 1; i <= STREAM_BUSY && i <= stream_set.size(); i++) begin
        used |= (stream_set[stream_set.size()-i] == set);
      end
    end while (used);
    return set;
  endfunction

  task automatic stream_tests();
    int way;
    int bank;
    int saved_resolve;
    saved_resolve = p_resolve;
    p_resolve = 0;
    stream_warm();
    way = $urandom_range(WAYS - 1);

    // One way, sets in order
    stream_set.delete();
    stream_way.delete();
    for (int i = 0; i < STREAM_PASSES; i++) begin
      stream_set.push_back(i % SETS);
      stream_way.push_back(way);
    end
    stream_run("one way, set order", 1'b1);

    // One way, sets a quarter apart (0, 32, 64, 96, 1, 33 ... of 128), which
    // a split by set parity alone put in one bank four passes in a row
    stream_set.delete();
    stream_way.delete();
    for (int i = 0; i < STREAM_PASSES; i++) begin
      stream_set.push_back(((i % 4) * (SETS / 4) + i / 4) % SETS);
      stream_way.push_back(way);
    end
    stream_run("one way, sets a quarter apart", 1'b1);

    // One way, sets at random
    stream_set.delete();
    stream_way.delete();
    for (int i = 0; i < STREAM_PASSES; i++) begin
      stream_set.push_back(fresh_set());
      stream_way.push_back(way);
    end
    stream_run("one way, random sets", 1'b1);

    // Sets and ways at random
    stream_set.delete();
    stream_way.delete();
    for (int i = 0; i < STREAM_PASSES; i++) begin
      stream_set.push_back(fresh_set());
      stream_way.push_back($urandom_range(WAYS - 1));
    end
    stream_run("random ways", 1'b1);

    // Every pass in one bank: the sets of its parity in order, each in the
    // way that the mapping puts there
    bank = $urandom_range(DATA_BANKS - 1);
    stream_set.delete();
    stream_way.delete();
    for (int i = 0; i < STREAM_PASSES; i++) begin
      int set;
      set = ((2 * i) % SETS) | (bank & 1);
      stream_set.push_back(set);
      for (int w = 0; w < WAYS; w++) begin
        if (bank_of(set, w) == bank) stream_way.push_back(w);
      end
    end
    stream_run("one bank", 1'b0);
    p_resolve = saved_resolve;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 30000;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    lat_min = 1000;
    lat_max = 0;
    cfg = '0;
    cfg.slice = HASH_W'($urandom());
    cfg.hash0 = lidx_t'({$urandom(), $urandom()});
    cfg.hash1 = lidx_t'({$urandom(), $urandom()});
    cfg.hash2 = lidx_t'({$urandom(), $urandom()});
    knobs();
    pick_hot_blocks();
    traffic_on = 1'b0;
    inject_on = 1'b0;
    dflip_req = 1'b0;
    tflip_req = 1'b0;
    victim_ready = 1'b1;
    expect_first = 1'b0;
    stream_on = 1'b0;
    credits_total = 4;
    scrub_set = '0;
    scrub_way = '0;
    scrub_word = 1'b0;
    pass = '0;
    fill = '0;

    reset_left = 5;
    @(posedge rst_n);
    #1;

    // Directed, then random traffic with errors
    zero_load();
    stream_tests();
    traffic_on = 1'b1;
    inject_on  = 1'b1;
    repeat (run_cycles / 2) @(posedge clk);

    // Reset in mid-traffic, new knobs, then a pass in the first cycle
    #1;
    knobs();
    pick_hot_blocks();
    reset_left = $urandom_range(2, 6);
    @(posedge rst_n);
    #1;
    repeat (run_cycles / 2) @(posedge clk);

    // Drain
    #1;
    traffic_on = 1'b0;
    inject_on  = 1'b0;
    repeat (LIVE_LIMIT) begin
      bit busy;
      @(posedge clk);
      #1;
      busy = (exp_victim.size() != 0) || (fills.size() != 0) || (exp_err.size() != 0) ||
          (exp_ue.size() != 0);
      for (int t = 0; t < NT; t++) busy |= (t_state[t] != T_IDLE);
      if (!busy) break;
    end
    for (int t = 0; t < NT; t++) begin
      if (t_state[t] != T_IDLE)
        fail($sformatf("trk %0d never finished (state %0d)", t, t_state[t]));
    end
    if (exp_err.size() != 0)
      fail($sformatf("%0d error events never reported, first %p", exp_err.size(), exp_err[0]));
    if (exp_ue.size() != 0) fail($sformatf("%0d scrub reports missing", exp_ue.size()));
    for (int k = 0; k < ERR_TYPES; k++) begin
      if (cnt_seen[k] != cnt_exp[k])
        fail($sformatf("%0d events of type %0d counted, %0d expected", cnt_seen[k], k, cnt_exp[k]));
    end
    if (exp_victim.size() != 0) fail($sformatf("%0d victims never handed over", exp_victim.size()));
    if (n_alloc == 0 || n_hit == 0 || n_victim == 0 || n_install == 0)
      fail("traffic did not reach allocation, hits, victims and installs");
    if (n_ahead_read == 0 || n_ahead_used == 0 || n_ahead_drop == 0)
      fail("no line read ahead, used and dropped");

    $display("passes %0d served %0d hits %0d allocs %0d park-fill %0d park-way %0d park-vcrd %0d",
             n_pass, n_served, n_hit, n_alloc, n_park_fill, n_park_way, n_park_vcrd);
    $display("lines read ahead %0d, used %0d, dropped %0d", n_ahead_read, n_ahead_used,
             n_ahead_drop);
    $display("replays %0d kills %0d victims %0d installs %0d scrubs %0d", n_replay, n_kill,
             n_victim, n_install, n_scrub);
    $display("posts %0d, merged %0d, parked without a credit %0d", n_post, n_post_merge,
             n_post_park);
    $display(
      "flips data %0d tag %0d (fatal %0d), error events %0d, entry ue %0d, scrub reports %0d",
      n_data_flip, n_tag_flip, n_fatal, n_err_evt, n_entry_ue, n_scrub_ue);
    $display("error events counted %0d corrected, %0d uncorrectable, %0d fatal, up to %0d a cycle",
             cnt_seen[ERR_CORRECTED], cnt_seen[ERR_UNCORR], cnt_seen[ERR_FATAL], cnt_max);
    $display("ambiguous victim choices %0d, D1 holds for a buffer %0d, for the fill path %0d",
             n_ambiguous, n_hold_write, n_hold_data);
    $display("latency min %0d avg %0.2f max %0d, at 3 cycles %0d of %0d", lat_min,
             real'(lat_sum) / real'(n_served + n_park_fill + n_park_way + n_park_vcrd + n_replay),
             lat_max, n_lat3, n_served + n_park_fill + n_park_way + n_park_vcrd + n_replay);
    if (errors == 0) begin
      $display("TEST unit_dcache PASS seed %0d", seed);
      $finish;
    end else begin
      $display("TEST unit_dcache FAIL seed %0d errors %0d", seed, errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    // Reset for reset_left - 1 cycles, then release
    if (reset_left > 0) begin
      if (reset_left == 1 && !rst_n) begin
        model_reset();
        vcrd_avail <= (credits > 0);
        rst_n <= 1'b1;
        if (traffic_on) first_access();
      end else begin
        rst_n <= 1'b0;
        pass_valid <= 1'b0;
        scrub_valid <= 1'b0;
        fill_valid <= 1'b0;
        pass_kill <= 1'b0;
        pass_bad <= 1'b0;
        vcrd_free_r <= 1'b0;
        probe_hit <= 1'b0;
        dflip_req <= 1'b0;
        tflip_req <= 1'b0;
        cand_valid = 1'b0;
      end
      reset_left--;
    end else if (rst_n) begin
      observe();
      drive();
    end
    cycle++;
  end

endmodule
