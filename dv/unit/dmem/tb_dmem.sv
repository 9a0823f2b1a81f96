// Unit test of pvh_dmem: directed cases, then random traffic against a model
// of the directory in memory, the directory cache and the memory master.
module tb_dmem;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = 16;
  parameter int unsigned TRACKERS = 64;
  parameter int unsigned SETS = 128;

  localparam int unsigned NBLK = 256;  // directory blocks in the test
  localparam int unsigned VICTIM_SLOTS = 8;

  // ---------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;

  always #5 clk = ~clk;

  logic fill_req_valid;
  fill_req_t fill_req;
  logic vcrd_avail;
  logic vcrd_take;
  blk_t vcrd_blk;
  logic vcrd_free;
  logic victim_valid;
  logic victim_ready;
  victim_t victim;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic probe_valid;
  blk_t probe_blk;
  logic probe_hit;
  logic post_valid;
  post_t post;
  logic sweep_start;
  logic sweep_busy;
  logic sweep_done;
  logic rd_valid;
  logic rd_ready;
  axi_addr_t rd_addr;
  logic [5:0] rd_idx;
  logic rdata_valid;
  rd_beat_t rdata;
  logic wr_valid;
  logic wr_ready;
  axi_addr_t wr_addr;
  logic [5:0] wr_idx;
  logic [BEATS*STRB_W-1:0] wr_strb;
  dir_block_t wr_data;
  logic wr_done_valid;
  logic [5:0] wr_done_idx;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_dmem #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_fill_req_valid(fill_req_valid),
      .i_fill_req      (fill_req),
      .o_vcrd_avail    (vcrd_avail),
      .i_vcrd_take     (vcrd_take),
      .i_vcrd_blk      (vcrd_blk),
      .o_vcrd_free     (vcrd_free),
      .i_victim_valid  (victim_valid),
      .o_victim_ready  (victim_ready),
      .i_victim        (victim),
      .o_fill_valid    (fill_valid),
      .i_fill_ready    (fill_ready),
      .o_fill          (fill),
      .i_probe_valid   (probe_valid),
      .i_probe_blk     (probe_blk),
      .o_probe_hit     (probe_hit),
      .i_post_valid    (post_valid),
      .i_post          (post),
      .i_sweep_start   (sweep_start),
      .o_sweep_busy    (sweep_busy),
      .o_sweep_done    (sweep_done),
      .o_rd_valid      (rd_valid),
      .i_rd_ready      (rd_ready),
      .o_rd_addr       (rd_addr),
      .o_rd_idx        (rd_idx),
      .i_rdata_valid   (rdata_valid),
      .i_rdata         (rdata),
      .o_wr_valid      (wr_valid),
      .i_wr_ready      (wr_ready),
      .o_wr_addr       (wr_addr),
      .o_wr_idx        (wr_idx),
      .o_wr_strb       (wr_strb),
      .o_wr_data       (wr_data),
      .i_wr_done_valid (wr_done_valid),
      .i_wr_done_idx   (wr_done_idx),
      .o_err           (err),
      .o_err_cnt       (err_cnt)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int unsigned trace_blk = '1;  // +trace=N prints the traffic of block N

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // ---------------------------------------------------------------------
  // Reference SECDED: odd-weight columns, weight 3 then weight 5, in
  // increasing order; check bits stored inverted above the 25 data bits
  // ---------------------------------------------------------------------
  logic [6:0] columns[25];

  function automatic void build_columns();
    int n = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int pattern = 0; pattern < 128; pattern++) begin
        if ($countones(pattern) == weight && n < 25) begin
          columns[n] = 7'(pattern);
          n++;
        end
      end
    end
  endfunction

  function automatic logic [6:0] ref_check(logic [24:0] data);
    logic [6:0] c = '0;
    for (int i = 0; i < 25; i++) if (data[i]) c ^= columns[i];
    return c;
  endfunction

  function automatic logic [31:0] ref_encode(logic [24:0] data);
    return {~ref_check(data), data};
  endfunction

  // Decode result: 0 clean, 1 corrected, 2 uncorrectable
  typedef struct packed {
    logic [1:0]  status;
    logic [31:0] word;
    logic [6:0]  syndrome;
  } ref_dec_t;

  logic [31:0] recover_word;
  logic [31:0] idle_word;

  function automatic ref_dec_t ref_decode(logic [31:0] stored);
    ref_dec_t r;
    r.syndrome = ref_check(stored[24:0]) ^ ~stored[31:25];
    r.status = 2'd0;
    r.word = stored;
    if (r.syndrome == '0) return r;
    if ($countones(r.syndrome) == 1) begin
      r.status = 2'd1;
      r.word   = ref_encode(stored[24:0]);
      return r;
    end
    for (int i = 0; i < 25; i++) begin
      if (r.syndrome == columns[i]) begin
        r.status = 2'd1;
        r.word   = ref_encode(stored[24:0] ^ (25'd1 << i));
        return r;
      end
    end
    r.status = 2'd2;
    r.word   = recover_word;
    return r;
  endfunction

  function automatic logic [31:0] random_word();
    return ref_encode(25'($urandom));
  endfunction

  function automatic logic [511:0] random_block();
    logic [511:0] b;
    for (int e = 0; e < 16; e++) b[e*32+:32] = random_word();
    return b;
  endfunction

  // Line address of entry e of block blk, slice bits rebuilt from the hash
  function automatic line_addr_t ref_line(int unsigned blk, int unsigned e);
    logic [38:0] idx;
    logic [ 2:0] bits;
    idx  = {35'(blk), 4'(e)};
    bits = cfg.slice ^ {^(idx & cfg.hash2), ^(idx & cfg.hash1), ^(idx & cfg.hash0)};
    return {idx, bits};
  endfunction

  function automatic axi_addr_t ref_addr(int unsigned blk);
    return cfg.dir_base + 48'(blk) * 48'd64;
  endfunction

  // ---------------------------------------------------------------------
  // Shared model state
  // ---------------------------------------------------------------------
  logic [511:0] mem[int unsigned];  // memory, by block
  logic [511:0] refdir[int unsigned];  // what memory must hold once writes drain

  // Per tracker: the outstanding fill
  bit trk_busy[TRACKERS];
  int unsigned trk_blk[TRACKERS];
  set_t trk_set[TRACKERS];
  way_t trk_way[TRACKERS];
  logic [511:0] trk_clean[TRACKERS];  // refdir when the fill was asked for
  logic [511:0] trk_exp[TRACKERS];  // decoded data, built as beats go out
  bit trk_exp_dirty[TRACKERS];
  int trk_beats[TRACKERS];
  bit trk_read[TRACKERS];

  typedef struct packed {
    err_type_e  kind;
    line_addr_t addr;
    logic [6:0] syndrome;
  } exp_err_t;

  exp_err_t exp_errs[$];
  int cnt_exp[ERR_TYPES];  // events by type, from the model
  int cnt_seen[ERR_TYPES];  // o_err_cnt summed
  int cnt_max = 0;  // most events counted in one cycle
  bit err_tolerant = 0;  // overflow test: events may be lost
  int err_seen = 0;
  int err_lost_flags = 0;

  // Knobs for the memory side
  int rd_ready_pct = 100;
  int wr_ready_pct = 100;
  int rd_lat_min = 2;
  int rd_lat_max = 10;
  int b_lat_min = 1;
  int b_lat_max = 12;
  int flip1_per_mil = 0;  // per entry
  int flip2_per_mil = 0;
  int poison_per_mil = 0;  // per beat

  // Counters seen by the checks
  int victim_writes = 0;
  int post_writes = 0;
  int sweep_writes = 0;
  int reads_issued = 0;
  int vcrd_frees = 0;
  bit sweeping = 0;
  bit sweep_written[int unsigned];

  // Write log for directed checks
  typedef struct {
    int unsigned blk;
    logic [63:0] strb;
    logic [511:0] data;
    longint at;
  } wr_log_t;
  wr_log_t wr_log[$];

  typedef struct {
    int unsigned blk;
    longint at;
  } rd_log_t;
  rd_log_t rd_log[$];

  // ---------------------------------------------------------------------
  // Memory side: reads, read beats with error injection, writes, B
  // ---------------------------------------------------------------------
  typedef struct {
    int unsigned trk;
    logic [511:0] data;
    longint ready_at;
    int next_beat;
  } rd_job_t;

  typedef struct {
    logic [5:0] id;
    longint at;
  } b_job_t;

  rd_job_t rd_jobs[$];
  b_job_t b_jobs[$];
  bit wr_id_busy[64];

  function automatic logic [31:0] flip_bits(logic [31:0] w, int n);
    int a = $urandom_range(31, 0);
    int b;
    w[a] = ~w[a];
    if (n == 2) begin
      do b = $urandom_range(31, 0); while (b == a);
      w[b] = ~w[b];
    end
    return w;
  endfunction

  always @(posedge clk) memory_step();

  task automatic memory_step();
    int due[$];
    if (!rst_n) begin
      rdata_valid <= 1'b0;
      wr_done_valid <= 1'b0;
      rd_ready <= 1'b0;
      wr_ready <= 1'b0;
      rd_jobs.delete();
      b_jobs.delete();
      foreach (wr_id_busy[i]) wr_id_busy[i] = 0;
    end else begin
      // Read requests, snapshot taken before this cycle's write lands
      if (rd_valid && rd_ready) begin
        int unsigned t = rd_idx;
        rd_job_t j;
        reads_issued++;
        check(t < TRACKERS && trk_busy[t] && !trk_read[t], $sformatf("read for idle tracker %0d", t
              ));
        if (t < TRACKERS && trk_busy[t]) begin
          check(rd_addr == ref_addr(trk_blk[t]), $sformatf(
                "read address %h for block %0d", rd_addr, trk_blk[t]));
          check(mem.exists(trk_blk[t]) && mem[trk_blk[t]] == trk_clean[t], $sformatf(
                "read of block %0d before its pending write reached memory", trk_blk[t]));
          trk_read[t] = 1;
          if (trk_blk[t] == trace_blk)
            $display("%0d: read block %0d trk %0d", cycle, trk_blk[t], t);
          rd_log.push_back('{blk: trk_blk[t], at: cycle});
          j.trk = t;
          j.data = mem.exists(trk_blk[t]) ? mem[trk_blk[t]] : '0;
          j.ready_at = cycle + $urandom_range(rd_lat_max, rd_lat_min);
          j.next_beat = 0;
          rd_jobs.push_back(j);
        end
      end

      // Writes
      if (wr_valid && wr_ready) begin
        int unsigned blk;
        axi_addr_t offset;
        bit full;
        offset = wr_addr - cfg.dir_base;
        blk = 32'(offset >> 6);
        check(offset[5:0] == 0 && blk < NBLK, $sformatf("write address %h", wr_addr));
        check(!wr_id_busy[wr_idx], $sformatf("write id %0d reused while outstanding", wr_idx));
        wr_id_busy[wr_idx] = 1;
        for (int e = 0; e < 16; e++) begin
          check(wr_strb[e*4+:4] == 4'h0 || wr_strb[e*4+:4] == 4'hf, "strobe not whole entries");
        end
        full = (wr_strb == '1);
        if (!mem.exists(blk)) mem[blk] = '0;
        for (int by = 0; by < 64; by++) begin
          if (wr_strb[by]) mem[blk][by*8+:8] = wr_data[by*8+:8];
        end
        wr_log.push_back('{blk: blk, strb: wr_strb, data: wr_data, at: cycle});
        if (blk == trace_blk) $display("%0d: write block %0d strb %h", cycle, blk, wr_strb);
        if (sweeping) begin
          sweep_writes++;
          check(full && wr_data == {16{idle_word}}, $sformatf("sweep write of block %0d", blk));
          check(!sweep_written.exists(blk), $sformatf("block %0d swept twice", blk));
          sweep_written[blk] = 1;
        end else begin
          if (full) victim_writes++;
          else post_writes++;
          if (held_blocks.exists(blk) && held_blocks[blk] > 0) held_blocks[blk]--;
          else fail($sformatf("write of block %0d that the buffer does not hold", blk));
        end
        b_jobs.push_back('{id: wr_idx, at: cycle + $urandom_range(b_lat_max, b_lat_min)});
      end

      // B responses, one a cycle, any order among the due ones
      wr_done_valid <= 1'b0;
      begin
        due.delete();
        foreach (b_jobs[i]) if (b_jobs[i].at <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          int k = due[$urandom_range(due.size()-1, 0)];
          wr_done_valid <= 1'b1;
          wr_done_idx   <= b_jobs[k].id;
          wr_id_busy[b_jobs[k].id] = 0;
          b_jobs.delete(k);
        end
      end

      // Read beats, interleaved across reads
      rdata_valid <= 1'b0;
      begin
        due.delete();
        foreach (rd_jobs[i]) if (rd_jobs[i].ready_at <= cycle) due.push_back(i);
        if (due.size() > 0 && $urandom_range(99, 0) < 85) begin
          int k = due[$urandom_range(due.size()-1, 0)];
          int unsigned t = rd_jobs[k].trk;
          int beat = rd_jobs[k].next_beat;
          rd_beat_t rb;
          bit poison;
          poison = ($urandom_range(999, 0) < poison_per_mil);
          rb.idx = 6'(t);
          rb.beat = 1'(beat);
          rb.poison = poison;
          for (int e = 0; e < 8; e++) begin
            logic [31:0] clean = rd_jobs[k].data[(beat*8+e)*32+:32];
            logic [31:0] sent = clean;
            ref_dec_t d;
            int roll = $urandom_range(999, 0);
            if (roll < flip1_per_mil) sent = flip_bits(clean, 1);
            else if (roll < flip1_per_mil + flip2_per_mil) sent = flip_bits(clean, 2);
            rb.data[e*32+:32] = sent;
            d = ref_decode(sent);
            if (sent != clean && d.status == 2'd1) begin
              check(d.word == clean, "reference decoder miscorrects");
            end
            if (poison) begin
              trk_exp[t][(beat*8+e)*32+:32] = recover_word;
            end else begin
              trk_exp[t][(beat*8+e)*32+:32] = d.word;
              if (d.status == 2'd1) begin
                cnt_exp[ERR_CORRECTED]++;
                exp_errs.push_back('{ERR_CORRECTED, ref_line(trk_blk[t], beat * 8 + e), d.syndrome
                                   });
              end else if (d.status == 2'd2) begin
                cnt_exp[ERR_UNCORR]++;
                exp_errs.push_back('{ERR_UNCORR, ref_line(trk_blk[t], beat * 8 + e), d.syndrome});
              end
            end
            if (poison || d.status != 2'd0) trk_exp_dirty[t] = 1;
          end
          if (poison) begin
            cnt_exp[ERR_POISON]++;
            exp_errs.push_back('{ERR_POISON, ref_line(trk_blk[t], beat * 8), 7'd0});
          end
          rdata_valid <= 1'b1;
          rdata <= rb;
          trk_beats[t]++;
          if (beat == 1) rd_jobs.delete(k);
          else rd_jobs[k].next_beat = 1;
        end
      end

      rd_ready <= ($urandom_range(99, 0) < rd_ready_pct);
      wr_ready <= ($urandom_range(99, 0) < wr_ready_pct);
    end
  endtask

  // ---------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------
  always @(posedge clk) error_step();

  task automatic error_step();
    if (rst_n) begin
      int n = 0;
      for (int k = 0; k < ERR_TYPES; k++) begin
        cnt_seen[k] += int'(err_cnt[k]);
        n += int'(err_cnt[k]);
      end
      if (n > cnt_max) cnt_max = n;
    end
    if (rst_n && err.valid) begin
      err_seen++;
      if (err.info[15]) err_lost_flags++;
      if (err_tolerant) begin
        // Events may be missing, but those that come keep their order
        while (exp_errs.size() > 0 &&
               !(exp_errs[0].kind == err.kind && exp_errs[0].addr == err.addr)) begin
          void'(exp_errs.pop_front());
        end
        check(exp_errs.size() > 0, $sformatf(
              "unexpected error event %s %h", err.kind.name(), err.addr));
        if (exp_errs.size() > 0) void'(exp_errs.pop_front());
      end else begin
        check(exp_errs.size() > 0, $sformatf(
              "unexpected error event %s %h", err.kind.name(), err.addr));
        if (exp_errs.size() > 0) begin
          exp_err_t x = exp_errs.pop_front();
          check(
              err.kind == x.kind && err.addr == x.addr && err.info[6:0] == x.syndrome &&
                !err.info[15],
              $sformatf(
              "error event %s %h %h, expected %s %h %h",
              err.kind.name(),
              err.addr,
              err.info,
              x.kind.name(),
              x.addr,
              x.syndrome
              ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Directory cache side: commands from the test, fill checks, credits
  // ---------------------------------------------------------------------
  typedef struct {
    int unsigned trk;
    int unsigned blk;
  } fill_cmd_t;

  typedef struct {
    int unsigned blk;
    int unsigned index;
    logic [31:0] word;
  } post_cmd_t;

  typedef struct {
    int unsigned blk;
    logic [511:0] data;
    longint not_before;
  } victim_cmd_t;

  fill_cmd_t fill_cmds[$];
  post_cmd_t post_cmds[$];
  int take_cmds = 0;
  int unsigned take_blks[$];  // block of each credit take still to come
  int held_blocks[int unsigned];  // buffer entries by block, as far as the model knows

  // A post goes through two steps like a blind write in the pipeline: the
  // probe while the pass is in D2, then the post in D3 if its block is held
  // or a credit is there, else the pass parks and comes back later
  bit post_probing = 0;
  bit post_d3 = 0;
  post_cmd_t post_cur;
  int posts_new = 0;
  int posts_merged = 0;
  int posts_parked = 0;

  assign post_valid = post_d3 && (probe_hit || vcrd_avail);
  assign post = '{blk: blk_t'(post_cur.blk), index: 4'(post_cur.index), cw: post_cur.word};
  victim_cmd_t transit[$];
  int fill_ready_pct = 100;

  int credits = VICTIM_SLOTS;
  int takes_total = 0;
  int takes_before = 0;  // takes decided up to the edge before the previous one
  int fills_done = 0;

  // Block states of the cache model
  localparam int B_MEM = 0, B_PEND = 1, B_CACHED = 2;
  int bstate[int unsigned];
  logic [511:0] cached[int unsigned];
  bit cached_dirty[int unsigned];

  always @(posedge clk) cache_step();

  task automatic cache_step();
    bit took;
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
      vcrd_take <= 1'b0;
      victim_valid <= 1'b0;
      probe_valid <= 1'b0;
      post_probing = 0;
      post_d3 = 0;
      fill_ready <= 1'b0;
    end else begin
      // Credits: avail seen now reflects the takes of two edges back and
      // the free pulse seen now
      if (vcrd_free) begin
        vcrd_frees++;
        credits++;
      end
      check(
          vcrd_avail == ((VICTIM_SLOTS - takes_before - posts_new + vcrd_frees) > 0), $sformatf(
          "vcrd_avail %0d, model credits %0d", vcrd_avail,
          VICTIM_SLOTS - takes_before - posts_new + vcrd_frees
          ));
      takes_before = takes_total;
      check(vcrd_frees <= victim_writes + post_writes,
            "credit freed before the buffer write was accepted");

      // The post in D3 in the cycle that just ended
      if (post_d3) begin
        if (probe_hit) begin
          check(held_blocks.exists(post_cur.blk) && held_blocks[post_cur.blk] > 0, $sformatf(
                "post of block %0d merged, but no entry holds it", post_cur.blk));
          posts_merged++;
        end else if (vcrd_avail) begin
          if (!held_blocks.exists(post_cur.blk)) held_blocks[post_cur.blk] = 0;
          held_blocks[post_cur.blk]++;
          posts_new++;
          credits--;
        end else begin
          posts_parked++;
          post_cmds.push_front(post_cur);
        end
        post_d3 = 0;
      end
      if (post_probing) begin
        post_probing = 0;
        post_d3 = 1;
      end

      // Victim handshake
      if (victim_valid && victim_ready) void'(transit.pop_front());

      // Fill handshake
      if (fill_valid && fill_ready) begin
        int unsigned t = fill.trk;
        check(t < TRACKERS && trk_busy[t] && trk_beats[t] == 2, $sformatf(
              "fill for tracker %0d that has no finished read", t));
        if (t < TRACKERS && trk_busy[t]) begin
          check(fill.set == trk_set[t] && fill.way == trk_way[t], "fill set or way");
          check(fill.data == trk_exp[t], $sformatf("fill data of block %0d", trk_blk[t]));
          check(fill.dirty == trk_exp_dirty[t], $sformatf(
                "fill dirty %0d, expected %0d", fill.dirty, trk_exp_dirty[t]));
          bstate[trk_blk[t]] = B_CACHED;
          cached[trk_blk[t]] = fill.data;
          cached_dirty[trk_blk[t]] = fill.dirty;
          trk_busy[t] = 0;
          fills_done++;
        end
      end

      // Fill requests, never ahead of the credit take of the block's victim
      // or of a post of the block still to come. In the design such a post
      // would look up again and find the block pending.
      fill_req_valid <= 1'b0;
      if (fill_cmds.size() > 0 && !taking(fill_cmds[0].blk) && !posting(fill_cmds[0].blk)) begin
        fill_cmd_t c = fill_cmds.pop_front();
        fill_req_valid <= 1'b1;
        fill_req <= '{
            trk: trk_t'(c.trk),
            blk: blk_t'(c.blk),
            set: set_t'(c.blk % SETS),
            way: way_t'($urandom)
        };
      end

      // Credit takes, with the victim data a few cycles later
      // Not while a post is in D2 or D3, which holds the one D3 slot
      vcrd_take <= 1'b0;
      took = 0;
      if (take_cmds > 0 && credits > 0 && !post_d3) begin
        took = 1;
        take_cmds--;
        credits--;
        takes_total++;
        vcrd_take <= 1'b1;
        vcrd_blk <= blk_t'(take_blks[0]);
        if (!held_blocks.exists(take_blks[0])) held_blocks[take_blks[0]] = 0;
        held_blocks[take_blks[0]]++;
        void'(take_blks.pop_front());
      end

      // Posts. A post leaves D3 after its block's eviction, never with it.
      probe_valid <= 1'b0;
      if (post_cmds.size() > 0 && !took && !post_d3) begin
        if (!taking(post_cmds[0].blk)) begin
          post_cur = post_cmds.pop_front();
          post_probing = 1;
          probe_valid <= 1'b1;
          probe_blk <= blk_t'(post_cur.blk);
        end
      end

      // Victim data in take order
      if (transit.size() > 0 && transit[0].not_before <= cycle) begin
        victim_valid <= 1'b1;
        victim <= '{blk: blk_t'(transit[0].blk), data: transit[0].data};
      end else if (victim_valid && victim_ready) begin
        victim_valid <= 1'b0;
      end

      fill_ready <= ($urandom_range(99, 0) < fill_ready_pct);
    end
  endtask

  function automatic bit taking(int unsigned blk);
    foreach (take_blks[i]) if (take_blks[i] == blk) return 1;
    return 0;
  endfunction

  function automatic bit posting(int unsigned blk);
    if ((post_probing || post_d3) && post_cur.blk == blk) return 1;
    foreach (post_cmds[i]) if (post_cmds[i].blk == blk) return 1;
    return 0;
  endfunction

  // Test-side helpers, called at a clock edge
  task automatic ask_fill(int unsigned trk, int unsigned blk);
    if (blk == trace_blk) $display("%0d: fill block %0d trk %0d", cycle, blk, trk);
    trk_busy[trk] = 1;
    trk_blk[trk] = blk;
    trk_set[trk] = set_t'(blk % SETS);
    trk_clean[trk] = refdir.exists(blk) ? refdir[blk] : '0;
    trk_exp_dirty[trk] = 0;
    trk_beats[trk] = 0;
    trk_read[trk] = 0;
    bstate[blk] = B_PEND;
    fill_cmds.push_back('{trk: trk, blk: blk});
  endtask

  // The set and way the DUT returns are checked against what was sent
  always @(posedge clk) begin
    if (rst_n && fill_req_valid) trk_way[fill_req.trk] = fill_req.way;
  end

  // Evict a block as a dirty victim: the credit now, the data later
  task automatic evict(int unsigned blk, logic [511:0] data, int delay);
    if (blk == trace_blk) $display("%0d: evict block %0d", cycle, blk);
    refdir[blk] = data;
    bstate[blk] = B_MEM;
    take_cmds++;
    take_blks.push_back(blk);
    transit.push_back('{blk: blk, data: data, not_before: cycle + 1 + delay});
  endtask

  task automatic post_entry(int unsigned blk, int unsigned index, logic [31:0] word);
    if (blk == trace_blk) $display("%0d: post block %0d entry %0d", cycle, blk, index);
    if (!refdir.exists(blk)) refdir[blk] = mem.exists(blk) ? mem[blk] : '0;
    refdir[blk][index*32+:32] = word;
    post_cmds.push_back('{blk: blk, index: index, word: word});
  endtask

  task automatic backdoor(int unsigned blk, logic [511:0] data);
    mem[blk] = data;
    refdir[blk] = data;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until nothing has moved for a while
  task automatic wait_idle(int limit);
    int n = 0;
    int quiet = 0;
    while (n < limit && quiet < 30) begin
      @(posedge clk);
      n++;
      if (fill_cmds.size() > 0 || post_cmds.size() > 0 || post_probing || post_d3 ||
          take_cmds > 0 || transit.size() > 0 ||
          rd_jobs.size() > 0 || b_jobs.size() > 0 || busy_trackers() > 0 || wr_valid ||
          rd_valid || fill_valid || (credits != VICTIM_SLOTS)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    check(n < limit, "traffic did not drain");
  endtask

  function automatic int busy_trackers();
    int n = 0;
    foreach (trk_busy[i]) n += trk_busy[i];
    return n;
  endfunction

  function automatic bit mem_matches_refdir();
    foreach (refdir[b]) begin
      if (!mem.exists(b) || mem[b] !== refdir[b]) begin
        fail($sformatf("block %0d in memory differs from the model", b));
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    sweep_start = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    credits = VICTIM_SLOTS;
    takes_total = 0;
    takes_before = 0;
    vcrd_frees = 0;
    victim_writes = 0;
    post_writes = 0;
    posts_new = 0;
    foreach (trk_busy[i]) trk_busy[i] = 0;
    transit.delete();
    take_blks.delete();
    held_blocks.delete();
    wait_cycles(2);
  endtask

  // The counts must match the model exactly, also where details were lost
  task automatic check_counts(string where);
    wait_cycles(3);
    for (int k = 0; k < ERR_TYPES; k++) begin
      check(cnt_seen[k] == cnt_exp[k], $sformatf("%s: %0d events of type %0d counted, %0d expected",
                                                 where, cnt_seen[k], k, cnt_exp[k]));
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------
  task automatic test_sweep(int unsigned blocks);
    longint started;
    longint done_at = -1;
    int dones = 0;
    $display("-- sweep of %0d blocks", blocks);
    cfg.dir_blocks = blocks;
    sweep_written.delete();
    sweep_writes = 0;
    sweeping = 1;
    @(posedge clk);
    sweep_start <= 1'b1;
    @(posedge clk);
    sweep_start <= 1'b0;
    started = cycle;
    for (int n = 0; n < 20000 && dones == 0; n++) begin
      @(posedge clk);
      if (sweep_done) begin
        dones++;
        done_at = cycle;
        check(b_jobs.size() == 0, "sweep done before every write was acknowledged");
      end else if (cycle > started + 1) begin
        check(sweep_busy, "sweep busy dropped early");
      end
    end
    check(dones == 1, "no sweep done pulse");
    check(sweep_writes == blocks, $sformatf("%0d sweep writes for %0d blocks", sweep_writes, blocks
          ));
    wait_cycles(5);
    check(!sweep_busy, "sweep busy after done");
    check(sweep_writes == blocks, "write after sweep done");
    sweeping = 0;
    for (int unsigned b = 0; b < blocks; b++) refdir[b] = mem[b];
  endtask

  task automatic test_fill_errors();
    logic [511:0] clean;
    logic [511:0] stored;
    $display("-- fill with correctable and uncorrectable entries");
    // Block 5: a data bit in entry 3, a check bit in entry 12, two bits in entry 6
    clean  = random_block();
    stored = clean;
    stored[3*32+7] ^= 1'b1;
    stored[12*32+27] ^= 1'b1;
    stored[6*32+2] ^= 1'b1;
    stored[6*32+20] ^= 1'b1;
    backdoor(5, stored);
    ask_fill(1, 5);
    // Block 9: never swept, all zero
    backdoor(9, '0);
    ask_fill(2, 9);
    // Block 17: clean
    backdoor(17, random_block());
    ask_fill(3, 17);
    wait_idle(2000);
    check(fills_done == 3, $sformatf("%0d fills done", fills_done));
    check(exp_errs.size() == 0, "error events missing");
    // The expected data was decoded by the model; tie it to the clean block too
    check(cached[5][3*32+:32] == clean[3*32+:32] && cached[5][12*32+:32] == clean[12*32+:32],
          "corrected entries differ from the written ones");
    check(cached[5][6*32+:32] == recover_word, "uncorrectable entry not in recovery");
    check_counts("fill errors");
    check(cached_dirty[5] && cached_dirty[9] && !cached_dirty[17], "dirty flags");
    for (int e = 0; e < 16; e++) begin
      check(cached[9][e*32+:32] == recover_word, "zero block not recovered");
    end
  endtask

  task automatic test_poison();
    $display("-- poisoned fill beats");
    backdoor(21, random_block());
    poison_per_mil = 1000;
    ask_fill(4, 21);
    wait_idle(2000);
    poison_per_mil = 0;
    check(exp_errs.size() == 0, "poison events missing");
    check(cached[21] == {16{recover_word}} && cached_dirty[21], "poisoned block not recovered");
  endtask

  task automatic test_victims();
    int n;
    $display("-- victim buffer");
    wr_ready_pct = 0;
    for (int i = 0; i < VICTIM_SLOTS; i++) evict(40 + i, random_block(), i % 3);
    wait_cycles(30);
    check(!vcrd_avail, "credit left with every slot taken");
    check(transit.size() == 0, "victims not taken in");
    n = wr_log.size();
    wr_ready_pct = 100;
    wait_idle(2000);
    check(wr_log.size() == n + VICTIM_SLOTS, "victim writes");
    for (int i = n; i < wr_log.size(); i++) begin
      check(wr_log[i].strb == '1, "victim write not full");
      check(wr_log[i].data == refdir[wr_log[i].blk], "victim write data");
    end
    check(vcrd_avail && vcrd_frees == VICTIM_SLOTS, "credits not returned");
  endtask

  task automatic test_posts();
    int n;
    int parked;
    logic [511:0] v;
    logic [63:0] want;
    $display("-- posted entry writes");

    // A lone post writes its entry alone
    backdoor(59, random_block());
    n = wr_log.size();
    post_entry(59, 7, random_word());
    wait_idle(2000);
    want = '0;
    want[7*4+:4] = 4'hf;
    check(wr_log.size() == n + 1 && wr_log[n].blk == 59 && wr_log[n].strb == want,
          "lone post write");
    check(mem[59] == refdir[59], "lone post in memory");

    // AWREADY held low: a victim holds the write register, and three posts
    // to one block merge into one entry behind it
    wr_ready_pct = 0;
    backdoor(60, random_block());
    evict(62, random_block(), 0);
    wait_cycles(10);
    n = wr_log.size();
    post_entry(60, 2, random_word());
    post_entry(60, 9, random_word());
    post_entry(60, 15, random_word());
    wait_cycles(20);
    check(wr_log.size() == n, "write accepted with AWREADY low");
    wr_ready_pct = 100;
    wait_idle(2000);
    check(wr_log.size() == n + 2, $sformatf("%0d writes for a victim and three posts",
                                            wr_log.size() - n));
    if (wr_log.size() == n + 2) begin
      want = '0;
      want[2*4+:4]  = 4'hf;
      want[9*4+:4]  = 4'hf;
      want[15*4+:4] = 4'hf;
      check(wr_log[n].blk == 62 && wr_log[n].strb == '1, "victim write first");
      check(wr_log[n+1].blk == 60 && wr_log[n+1].strb == want, "merged post strobes");
    end
    check(mem[60] == refdir[60] && mem[62] == refdir[62], "posted entries in memory");

    // A post to a block in the victim buffer joins the victim write
    wr_ready_pct = 0;
    v = random_block();
    evict(63, random_block(), 0);
    evict(61, v, 0);
    wait_cycles(10);
    post_entry(61, 4, random_word());
    wait_cycles(10);
    n = wr_log.size();
    wr_ready_pct = 100;
    wait_idle(2000);
    check(wr_log.size() == n + 2, "writes for two victims and a merged post");
    for (int i = n; i < wr_log.size(); i++) begin
      check(wr_log[i].strb == '1 && wr_log[i].data == refdir[wr_log[i].blk],
            "post not merged into the victim");
    end

    // A post to a victim whose credit is taken but whose data is late:
    // the posted entry wins over the readout
    n = wr_log.size();
    evict(64, random_block(), 40);
    wait_cycles(4);
    post_entry(64, 11, random_word());
    post_entry(64, 0, random_word());
    wait_idle(2000);
    check(wr_log.size() == n + 1 && wr_log[n].blk == 64 && wr_log[n].strb == '1,
          "post into a victim in transit");
    check(mem[64] == refdir[64], "posted entries lost under the late victim data");

    // No credit: every entry holds a victim, AWREADY is low, and a post to
    // another block parks until a write is accepted
    wr_ready_pct = 0;
    for (int i = 0; i < VICTIM_SLOTS; i++) evict(65 + i, random_block(), 0);
    wait_cycles(20);
    check(!vcrd_avail, "credit left with every entry taken");
    backdoor(58, random_block());
    parked = posts_parked;
    n = wr_log.size();
    post_entry(58, 3, random_word());
    post_entry(58, 12, random_word());
    wait_cycles(60);
    check(posts_parked > parked + 10, "post without a credit did not park");
    check(post_cmds.size() > 0 || post_d3 || post_probing, "post went in without a credit");
    wr_ready_pct = 100;
    wait_idle(3000);
    check(wr_log.size() == n + VICTIM_SLOTS + 1, $sformatf(
          "%0d writes for the victims and the parked posts", wr_log.size() - n));
    check(mem[58] == refdir[58], "parked posts in memory");
    $display("   posts: %0d new entries, %0d merged, %0d parked passes", posts_new,
             posts_merged, posts_parked);
  endtask

  task automatic test_fill_after_write();
    int n;
    int r;
    int done_before;
    $display("-- fill of a block with a write pending");
    done_before = fills_done;
    wr_ready_pct = 0;
    r = rd_log.size();
    n = wr_log.size();
    // Victim in the write register
    backdoor(70, random_block());
    evict(70, random_block(), 0);
    wait_cycles(10);
    ask_fill(5, 70);
    // Victim in the buffer behind it
    backdoor(74, random_block());
    evict(74, random_block(), 0);
    wait_cycles(10);
    ask_fill(6, 74);
    // Posts held in the buffer
    backdoor(71, random_block());
    backdoor(73, random_block());
    post_entry(71, 1, random_word());
    post_entry(73, 8, random_word());
    wait_cycles(10);
    ask_fill(7, 71);
    ask_fill(8, 73);
    // Unrelated block goes straight through
    backdoor(75, random_block());
    ask_fill(10, 75);
    wait_cycles(6);
    // Victim still on its way: the credit is taken with its block, the data
    // comes late. Only the fill of that block waits for the data.
    backdoor(72, random_block());
    evict(72, random_block(), 60);
    wait_cycles(2);
    ask_fill(9, 72);
    backdoor(76, random_block());
    ask_fill(11, 76);
    wait_cycles(50);
    check(rd_log.size() == r + 2, "read issued while a write was pending");
    for (int i = r; i < rd_log.size(); i++) begin
      check(rd_log[i].blk == 75 || rd_log[i].blk == 76, $sformatf(
            "read of block %0d while its write was pending", rd_log[i].blk));
    end
    wr_ready_pct = 100;
    wait_idle(3000);
    check(fills_done == done_before + 7, "held fills did not finish");
    for (int i = r; i < rd_log.size(); i++) begin
      bit seen = (rd_log[i].blk == 76) || (rd_log[i].blk == 75);
      for (int k = n; k < wr_log.size(); k++) begin
        if (wr_log[k].blk == rd_log[i].blk && wr_log[k].at < rd_log[i].at) seen = 1;
      end
      check(seen, $sformatf("read of block %0d not after its write", rd_log[i].blk));
    end
  endtask

  task automatic test_error_overflow();
    int expected;
    int quiet;
    $display("-- error log overflow");
    err_tolerant = 1;
    err_seen = 0;
    err_lost_flags = 0;
    expected = 0;
    for (int i = 0; i < 8; i++) begin
      expected += 16;
      backdoor(80 + i, '0);
      ask_fill(8 + i, 80 + i);
    end
    wait_idle(4000);
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      quiet = err.valid ? 0 : quiet + 1;
    end
    check(expected == 128, "model expects 128 events");
    check_counts("error overflow");
    check(cnt_max >= 8, $sformatf("at most %0d events counted in one cycle", cnt_max));
    check(err_seen <= 128, "more events than bad entries");
    check(err_seen == 128 || err_lost_flags > 0, "events lost without the lost flag");
    exp_errs.delete();
    err_tolerant = 0;
    $display("   %0d of 128 events logged, %0d with the lost flag", err_seen, err_lost_flags);
  endtask

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------
  task automatic test_random(int cycles_total);
    int unsigned blocks[$];
    $display("-- random traffic, %0d cycles", cycles_total);
    for (int i = 0; i < 24; i++) blocks.push_back(100 + i * 5);
    foreach (blocks[i]) begin
      backdoor(blocks[i], random_block());
      bstate[blocks[i]] = B_MEM;
    end
    flip1_per_mil  = 3;
    flip2_per_mil  = 1;
    poison_per_mil = 2;
    rd_ready_pct   = 70;
    wr_ready_pct   = 60;
    fill_ready_pct = 70;
    for (int n = 0; n < cycles_total; n++) begin
      @(posedge clk);
      // Long write stalls now and then
      if ((n % 700) == 350) wr_ready_pct = 0;
      if ((n % 700) == 500) wr_ready_pct = 60;
      // Fill a block that memory holds
      if ($urandom_range(99, 0) < 20) begin
        int unsigned b = blocks[$urandom_range(blocks.size()-1, 0)];
        int unsigned t = $urandom_range(TRACKERS - 1, 0);
        if (bstate[b] == B_MEM && !trk_busy[t]) ask_fill(t, b);
      end
      // Evict a cached block, dirty or clean
      if ($urandom_range(99, 0) < 15) begin
        int unsigned b = blocks[$urandom_range(blocks.size()-1, 0)];
        if (bstate[b] == B_CACHED) begin
          logic [511:0] d = cached[b];
          bit modified = ($urandom_range(1, 0) == 1);
          if (modified) d[$urandom_range(15, 0)*32+:32] = random_word();
          if (modified || cached_dirty[b]) begin
            if (take_cmds < credits) evict(b, d, $urandom_range(6, 0));
          end else begin
            check(d == refdir[b], "clean block differs from memory");
            bstate[b] = B_MEM;
          end
        end
      end
      // Post an entry of a block that is not cached
      if ($urandom_range(99, 0) < 4) begin
        int unsigned b = blocks[$urandom_range(blocks.size()-1, 0)];
        if (bstate[b] == B_MEM) post_entry(b, $urandom_range(15, 0), random_word());
      end
    end
    // Drain: write every dirty block back
    flip1_per_mil  = 0;
    flip2_per_mil  = 0;
    poison_per_mil = 0;
    wr_ready_pct   = 80;
    wait_idle(5000);
    foreach (blocks[i]) begin
      if (bstate[blocks[i]] == B_CACHED) begin
        if (cached_dirty[blocks[i]] || cached[blocks[i]] != refdir[blocks[i]]) begin
          evict(blocks[i], cached[blocks[i]], 0);
        end
        bstate[blocks[i]] = B_MEM;
      end
    end
    wait_idle(5000);
    check(exp_errs.size() == 0, $sformatf("%0d error events missing", exp_errs.size()));
    check_counts("random traffic");
    check(mem_matches_refdir(), "memory differs from the model");
    $display("   %0d fills, %0d reads, %0d victim writes, %0d post writes", fills_done,
             reads_issued, victim_writes, post_writes);
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_blk));
    void'($urandom(seed));
    build_columns();
    // recover, sharers, owner, state S
    recover_word = ref_encode({1'b1, 16'((32'd1 << AGENTS) - 1), 6'd0, 2'd1});
    idle_word = ref_encode('0);

    cfg = '0;
    cfg.dir_base = 48'h0000_0123_4000 + 48'($urandom_range(255, 0)) * 48'd64;
    cfg.slice = 3'($urandom);
    cfg.hash0 = 39'({$urandom, $urandom});
    cfg.hash1 = 39'({$urandom, $urandom});
    cfg.hash2 = 39'({$urandom, $urandom});
    reset_dut();

    test_sweep(0);
    test_sweep(NBLK);
    test_fill_errors();
    test_poison();
    test_victims();
    test_posts();
    test_fill_after_write();
    test_error_overflow();
    test_random(20000);
    check(mem_matches_refdir(), "final memory");

    if (errors == 0 && checks > 1000)
      $display("TEST unit_dmem PASS (%0d checks, seed %0d)", checks, seed);
    else $display("TEST unit_dmem FAIL (%0d errors, %0d checks, seed %0d)", errors, checks, seed);
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST unit_dmem FAIL (timeout)");
    $finish;
  end

endmodule
