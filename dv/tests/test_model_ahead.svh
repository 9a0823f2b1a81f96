// Reads ahead as the reference model places them: an owner's own request
// answered with ERROR, and look-ups that wait for a way
class hn_test_model_ahead extends hn_test_ahead;

  // Memory read latency while the look-ups of one set wait for a way
  localparam int SLOW_MEMORY = 800;

  req_op_e owner_reads[3] = '{REQ_GETS, REQ_GET_INSTR, REQ_GETX};

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"model_ahead_error", "model_ahead_park_way"};
  endfunction

  // A fill is picked one every two cycles from the trackers' misses, and
  // leaves about 12 cycles after its allocation with memory always ready,
  // so a read ahead has its fill well within this
  function int fill_lag();
    return 2 * cfg.trackers + 64;
  endfunction

  // ---------------------------------------------------------------------
  // The owner's own request to a cold block
  // ---------------------------------------------------------------------

  // The owner holds the line in M or E and its directory block is evicted.
  // It then sends GETS, GET_INSTR or GETX for the line, which misses and
  // gets ERROR, and the line stays with it. In some rounds another agent's
  // GETS to the line follows two cycles later, so two read requests wait on
  // the line and the model must tell their reads apart, and in some the
  // line read is held so that its data comes late.
  task test_model_ahead_error();
    int reads_total;
    int fills_total;
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_FILL_LAG, fill_lag());
    reads_total = 0;
    fills_total = 0;
    for (int r = 0; r < 12; r++) begin
      hn_op op;
      hn_op other;
      line_addr_t x;
      longint blk;
      int owner;
      int reads;
      int r0;
      int f0;
      bit dirty;
      bit with_other;
      string what;
      dirty = (r % 2 == 0);
      with_other = (r % 4) >= 2;
      blk = 700 + longint'(r);
      x = bl(blk, 3);
      owner = ag(r);
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      expect_op(op, "DATA_E", dirty ? CS_M : CS_E, "owner's request");
      evict_cold(blk, ag(r + 1), 2);

      what = $sformatf(
          "round %0d: %s from the owner to a cold block%s",
          r,
          owner_reads[r%3].name(),
          with_other ? " beside a GETS" : ""
      );
      r0 = reads_of(x);
      f0 = fills_of(x);
      op = mk(AOP_RAW, owner, x);
      op.raw_op = owner_reads[r%3];
      if (with_other) begin
        env.push(op);
        wait_cycles(2);
        other = start(AOP_LOAD, ag(r + 5), x);
        wait_op(op);
        wait_op(other);
        reads = reads_of(x) - r0;
        last_fills = fills_of(x) - f0;
      end else begin
        run_cold(op, (r % 4) == 1 ? HOLD_SHORT : 0, 0, 0, reads);
      end
      expect_that(op.done && op.error, $sformatf("%s: answered with ERROR (got %s)", what, op.how));
      expect_that(last_fills == 1, $sformatf("%s: %0d fills of its block, want 1", what, last_fills
                  ));
      if (with_other) begin
        expect_op(other, "OWNER", CS_S, what);
        expect_that(reads <= 2, $sformatf("%s: %0d reads of the line for two requests", what, reads
                    ));
      end else begin
        expect_that(reads <= 1, $sformatf("%s: %0d reads of the line", what, reads));
      end
      wait_idle();
      expect_state(owner, x, with_other ? CS_S : (dirty ? CS_M : CS_E), what);
      reads_total += reads;
      fills_total += last_fills;
    end
    $display("METRIC model_ahead_error_line_reads=%0d", reads_total);
    $display("METRIC model_ahead_error_fills=%0d", fills_total);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Look-ups that wait for a way
  // ---------------------------------------------------------------------

  // WAYS + 1 GETS to never-used lines of as many blocks of one set start
  // together, with memory slow enough that every fill is still out when
  // the last look-up comes. The first WAYS allocate a way each and may read
  // their line ahead, and the last finds every way pending and waits on
  // PARK_WAY, where it must not read. Its fill then goes out only after
  // one of the others has installed. Every request gets DATA_E after one
  // read of its line, and the model checks with its fill lag that no read
  // ahead left long before its block's fill.
  task test_model_ahead_park_way();
    int max_lag;
    int ahead;
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_FILL_LAG, fill_lag());
    env.mem.rd_lat_min = SLOW_MEMORY;
    env.mem.rd_lat_max = SLOW_MEMORY;
    max_lag = 0;
    ahead = 0;
    for (int r = 0; r < 2; r++) begin
      hn_op ops[$];
      line_addr_t lines[WAYS+1];
      longint line_ar[WAYS+1];
      longint fill_ar[WAYS+1];
      longint first_fill;
      longint last_fill;
      longint t0;
      bit all_done;
      for (int k = 0; k <= WAYS; k++) begin
        lines[k]   = bl(longint'(800 + r * 3) + longint'(k) * cfg.sets, 2 + k);
        line_ar[k] = -1;
        fill_ar[k] = -1;
      end
      for (int k = 0; k <= WAYS; k++) ops.push_back(start(AOP_LOAD, ag(k + r), lines[k]));
      t0 = env.now;
      all_done = 0;
      while (!all_done && env.now - t0 < longint'(cfg.watchdog) + 1000) begin
        @(negedge vif.clk);
        foreach (env.mem.rds[i]) begin
          for (int k = 0; k <= WAYS; k++) begin
            if (line_ar[k] < 0 && env.mem.rds[i].addr == line_byte_addr(lines[k]))
              line_ar[k] = env.now;
            if (fill_ar[k] < 0 && env.mem.rds[i].addr == fill_addr(lines[k])) fill_ar[k] = env.now;
          end
        end
        all_done = 1;
        foreach (ops[i]) all_done &= ops[i].done;
      end
      wait_ops(ops);
      first_fill = -1;
      last_fill  = -1;
      for (int k = 0; k <= WAYS; k++) begin
        string what;
        what = $sformatf("round %0d: GETS %0d of %0d to one set", r, k, WAYS + 1);
        expect_op(ops[k], "DATA_E", CS_E, what);
        expect_that(line_ar[k] >= 0 && fill_ar[k] >= 0, $sformatf(
                    "%s: line read at %0d, block fill at %0d", what, line_ar[k], fill_ar[k]));
        if (line_ar[k] >= 0 && fill_ar[k] >= 0 && line_ar[k] < fill_ar[k]) begin
          ahead++;
          if (int'(fill_ar[k] - line_ar[k]) > max_lag) max_lag = int'(fill_ar[k] - line_ar[k]);
        end
        if (fill_ar[k] >= 0 && (first_fill < 0 || fill_ar[k] < first_fill)) first_fill = fill_ar[k];
        if (fill_ar[k] > last_fill) last_fill = fill_ar[k];
      end
      // the last fill waited for an install, so a look-up did wait for a way
      expect_that(last_fill - first_fill > longint'(SLOW_MEMORY) / 2, $sformatf(
                  "round %0d: fills from %0d to %0d, so no look-up waited for a way",
                  r,
                  first_fill,
                  last_fill
                  ));
      wait_idle();
    end
    env.mem.rd_lat_min = NORMAL_LATENCY;
    env.mem.rd_lat_max = NORMAL_LATENCY;
    $display("METRIC model_ahead_park_way_reads_before_fill=%0d", ahead);
    $display("METRIC model_ahead_park_way_max_lag=%0d", max_lag);
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "model_ahead_error": test_model_ahead_error();
      "model_ahead_park_way": test_model_ahead_park_way();
      default: ;
    endcase
  endtask

endclass
