// Unit test of pvh_data. Tracker lifetimes (reads, write-backs, I/O
// writes and reads, atomics, merges and stashing writes) run at random on
// the slots against a byte model of each slot. The test checks DATA out,
// the line writes, the slot reads, the events, the error log and the error
// counts, with credits, back-pressure, SRAM bit errors, poison and a reset
// in mid-traffic. A stashing write's copy read is modelled apart from the
// slot's bytes, as the interface specification states: the copy is the
// read line under the written bytes, and memory gets the written bytes
// alone.
module tb_data;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = FULL_AGENTS;
  parameter int unsigned TRACKERS = FULL_TRACKERS;
  parameter int unsigned LIVES = 2500;

  localparam int unsigned MACRO_W = (TRACKERS <= 32) ? 46 : 64;
  localparam int unsigned GAP = 40;  // between writers that may overlap
  localparam int unsigned DEADLINE = 20000;
  localparam int CUT_LATENCY = 2;  // memory beat to DATA out valid at zero load

  // Loop bounds as variables keep the testbench loops from being unrolled
  int n_trk = TRACKERS;
  int n_agents = AGENTS;
  int n_line_bytes = 64;
  int n_beat_bytes = 32;
  int n_hol = 6;

  class rng_t;
    logic [63:0] state;
    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction
    function logic [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction
    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : int'(next() % 64'(n));
    endfunction
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
    function beat_t beat();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                      alloc_valid;
  trk_t                      alloc_trk;
  act_t                      act;
  logic                      lr_valid;
  rd_beat_t                  lr;
  logic                      lr_hold;
  logic                      dat_in_hold;
  logic                      dat_in_valid;
  dat_msg_t                  dat_in;
  logic       [TRACKERS-1:0] dat_expect;
  logic                      dat_drop;
  logic                      io_wr_valid;
  trk_t                      io_wr_trk;
  logic                      io_wr_beat;
  beat_t                     io_wr_data;
  strb_t                     io_wr_strb;
  logic                      io_wr_last;
  logic                      io_rd_valid;
  logic                      io_rd_ready;
  trk_t                      io_rd_trk;
  logic                      io_rd_beat;
  logic                      io_rd_data_valid;
  beat_t                     io_rd_data;
  logic                      io_rd_poison;
  logic                      amo_rd_valid;
  logic                      amo_rd_ready;
  trk_t                      amo_rd_trk;
  logic                      amo_rd_beat;
  logic                      amo_rd_data_valid;
  beat_t                     amo_rd_data;
  logic                      amo_rd_poison;
  logic                      amo_wr_valid;
  trk_t                      amo_wr_trk;
  dword_idx_t                amo_wr_dword;
  logic                      amo_wr_en;
  logic       [        63:0] amo_wr_data;
  logic                      amo_res_valid;
  logic                      amo_res_ready;
  dat_msg_t                  amo_res;
  logic                      lw_valid;
  logic                      lw_ready;
  line_wr_t                  lw;
  logic                      out_valid;
  logic                      out_ready;
  dat_msg_t                  out;
  logic       [  AGENTS-1:0] out_crd;
  logic       [TRACKERS-1:0] evt_full;
  logic       [TRACKERS-1:0] evt_wr;
  logic       [TRACKERS-1:0] evt_stash_cancel;
  err_evt_t                  err;
  err_cnt_t                  err_cnt;

  pvh_data #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_trk        (alloc_trk),
      .i_keep_valid       (1'b0),
      .i_keep_trk         ('0),
      .i_act              (act),
      .i_lr_valid         (lr_valid),
      .i_lr               (lr),
      .o_lr_hold          (lr_hold),
      .o_dat_in_hold      (dat_in_hold),
      .i_dat_in_valid     (dat_in_valid),
      .i_dat_in           (dat_in),
      .i_dat_expect       (dat_expect),
      .i_dat_drop         (dat_drop),
      .i_io_wr_valid      (io_wr_valid),
      .i_io_wr_trk        (io_wr_trk),
      .i_io_wr_beat       (io_wr_beat),
      .i_io_wr_data       (io_wr_data),
      .i_io_wr_strb       (io_wr_strb),
      .i_io_wr_last       (io_wr_last),
      .i_io_rd_valid      (io_rd_valid),
      .o_io_rd_ready      (io_rd_ready),
      .i_io_rd_trk        (io_rd_trk),
      .i_io_rd_beat       (io_rd_beat),
      .o_io_rd_data_valid (io_rd_data_valid),
      .o_io_rd_data       (io_rd_data),
      .o_io_rd_poison     (io_rd_poison),
      .i_amo_rd_valid     (amo_rd_valid),
      .o_amo_rd_ready     (amo_rd_ready),
      .i_amo_rd_trk       (amo_rd_trk),
      .i_amo_rd_beat      (amo_rd_beat),
      .o_amo_rd_data_valid(amo_rd_data_valid),
      .o_amo_rd_data      (amo_rd_data),
      .o_amo_rd_poison    (amo_rd_poison),
      .i_amo_wr_valid     (amo_wr_valid),
      .i_amo_wr_trk       (amo_wr_trk),
      .i_amo_wr_dword     (amo_wr_dword),
      .i_amo_wr_en        (amo_wr_en),
      .i_amo_wr_data      (amo_wr_data),
      .i_amo_res_valid    (amo_res_valid),
      .o_amo_res_ready    (amo_res_ready),
      .i_amo_res          (amo_res),
      .o_lw_valid         (lw_valid),
      .i_lw_ready         (lw_ready),
      .o_lw               (lw),
      .o_dat_out_valid    (out_valid),
      .i_dat_out_ready    (out_ready),
      .o_dat_out          (out),
      .i_dat_out_crd      (out_crd),
      .o_evt_full         (evt_full),
      .o_evt_wr           (evt_wr),
      .o_evt_stash_cancel (evt_stash_cancel),
      .o_err              (err),
      .o_err_cnt          (err_cnt)
  );

  // ---------------------------------------------------------------------
  // SRAM bit flips through the macro models
  // ---------------------------------------------------------------------
  localparam int unsigned COLS = (288 + MACRO_W - 1) / MACRO_W;

  if (TRACKERS <= 32) begin : g_flip
    task automatic flip(int bank, int slot, int row_bit);
      int col = row_bit / MACRO_W;
      int bit_index = row_bit % MACRO_W;
      case ({
        bank[0], 3'(col)
      })
        4'h0: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[0].g_32.u_macro.flip_bit(slot, bit_index);
        4'h1: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[1].g_32.u_macro.flip_bit(slot, bit_index);
        4'h2: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[2].g_32.u_macro.flip_bit(slot, bit_index);
        4'h3: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[3].g_32.u_macro.flip_bit(slot, bit_index);
        4'h4: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[4].g_32.u_macro.flip_bit(slot, bit_index);
        4'h5: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[5].g_32.u_macro.flip_bit(slot, bit_index);
        4'h6: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[6].g_32.u_macro.flip_bit(slot, bit_index);
        4'h8: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[0].g_32.u_macro.flip_bit(slot, bit_index);
        4'h9: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[1].g_32.u_macro.flip_bit(slot, bit_index);
        4'hA: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[2].g_32.u_macro.flip_bit(slot, bit_index);
        4'hB: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[3].g_32.u_macro.flip_bit(slot, bit_index);
        4'hC: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[4].g_32.u_macro.flip_bit(slot, bit_index);
        4'hD: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[5].g_32.u_macro.flip_bit(slot, bit_index);
        4'hE: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[6].g_32.u_macro.flip_bit(slot, bit_index);
        default: $fatal(1, "no macro column %0d", col);
      endcase
    endtask
  end else begin : g_flip
    task automatic flip(int bank, int slot, int row_bit);
      int col = row_bit / MACRO_W;
      int bit_index = row_bit % MACRO_W;
      case ({
        bank[0], 3'(col)
      })
        4'h0: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[0].g_64.u_macro.flip_bit(slot, bit_index);
        4'h1: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[1].g_64.u_macro.flip_bit(slot, bit_index);
        4'h2: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[2].g_64.u_macro.flip_bit(slot, bit_index);
        4'h3: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[3].g_64.u_macro.flip_bit(slot, bit_index);
        4'h4: dut.g_bank[0].u_bank.u_ram.g_macro.g_bank[0].g_col[4].g_64.u_macro.flip_bit(slot, bit_index);
        4'h8: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[0].g_64.u_macro.flip_bit(slot, bit_index);
        4'h9: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[1].g_64.u_macro.flip_bit(slot, bit_index);
        4'hA: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[2].g_64.u_macro.flip_bit(slot, bit_index);
        4'hB: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[3].g_64.u_macro.flip_bit(slot, bit_index);
        4'hC: dut.g_bank[1].u_bank.u_ram.g_macro.g_bank[0].g_col[4].g_64.u_macro.flip_bit(slot, bit_index);
        default: $fatal(1, "no macro column %0d", col);
      endcase
    endtask
  end

  // ---------------------------------------------------------------------
  // Tracker lifetimes as step lists
  // ---------------------------------------------------------------------
  typedef enum int {
    S_ALLOC,
    S_ACT,
    S_LR,
    S_DAT,
    S_DAT_BAD,    // write-back beat that must be refused
    S_IO_WR,
    S_IO_RD,
    S_AMO_RD,
    S_AMO_WR,
    S_AMO_RES,
    S_INJECT,
    S_GAP,
    S_WAIT_FULL,
    S_WAIT_SENT,
    S_WAIT_WR,
    S_WAIT_RES,
    S_END
  } step_e;

  typedef enum int {
    K_READ,
    K_READ_LATE,
    K_PUTX,
    K_IO_WR,
    K_IO_MERGE,
    K_IO_RD,
    K_ATOMIC,
    K_MERGE,
    K_IO_RACE,  // an owner beat races the strobed write
    K_STASH_FULL,  // full-line I/O write with DATA_STASH
    K_STASH_PART,  // partial I/O write, DATA_STASH of the copy read
    K_STASH_MERGE,  // partial I/O write over the owner's dirty data, DATA_STASH
    K_AHEAD,  // line read ahead, then sent, or dropped for the owner's beats
    KINDS
  } kind_e;

  typedef struct {
    step_e    kind;
    int       gap;
    logic     beat;
    beat_t    data;
    strb_t    strb;
    logic     poison;
    logic     last;
    logic     send;
    dat_op_e  send_op;
    wr_cond_e wr;
    int       flips;       // S_INJECT: 1 or 2 bits
    bit       stash_read;  // S_ACT: the memory read serves the stash copy
    bit       mem_rd;      // S_ACT: the line is read from memory
    bit       drop;        // S_ACT: the line read ahead is dropped
    bit       copy_word;   // S_INJECT: in a word that holds copy bytes alone
  } step_t;

  // Slot model and lifetime state
  bit                live            [ TRACKERS];
  kind_e             kind            [ TRACKERS];
  step_t             steps           [ TRACKERS] [ $];
  int                ready_at        [ TRACKERS];
  int                started_at      [ TRACKERS];
  line_addr_t        addr            [ TRACKERS];
  agent_t            dst             [ TRACKERS];
  txn_t              txn             [ TRACKERS];
  logic       [ 7:0] mbyte           [ TRACKERS] [64];
  bit                mvalid          [ TRACKERS] [64];
  bit                late            [ TRACKERS] [64];  // taken after the write condition held
  bit                late_poison     [ TRACKERS] [ 2];
  bit                mpoison         [ TRACKERS] [ 2];
  int                inj             [ TRACKERS] [ 2];  // 0 none, 1 single, 2 double
  int                inj_word        [ TRACKERS] [ 2];
  bit                full_seen       [ TRACKERS];
  bit                send_armed      [ TRACKERS];
  dat_op_e           send_op         [ TRACKERS];
  ack_cnt_t          send_acks       [ TRACKERS];
  int                send_next       [ TRACKERS];
  bit                send_done       [ TRACKERS];
  bit                wr_armed        [ TRACKERS];
  wr_cond_e          wr_cond         [ TRACKERS];
  bit                wr_done         [ TRACKERS];
  bit                io_loaded       [ TRACKERS];
  bit                alu_done        [ TRACKERS];
  bit                exp_evt_wr      [ TRACKERS];
  dword_idx_t        amo_dword       [ TRACKERS];
  logic       [63:0] amo_old         [ TRACKERS];
  bit                amo_poison      [ TRACKERS];
  bit                amo_skip        [ TRACKERS];
  bit                amo_mem         [ TRACKERS];  // the atomic's line was read from memory
  bit                res_pending     [ TRACKERS];
  dat_msg_t          res_msg         [ TRACKERS];
  bit                res_seen        [ TRACKERS];
  int                lr_cycle        [ TRACKERS] [ 2];
  bit                amo_upper       [ TRACKERS];  // the atomic's dword is in beat 1

  // Stashing writes: target, expected DATA out destination, and the copy
  // read kept apart from the slot's bytes
  agent_t            tgt             [ TRACKERS];
  agent_t            send_dst        [ TRACKERS];
  bit                stash_rd        [ TRACKERS];
  logic       [ 7:0] cbyte           [ TRACKERS] [64];
  bit                cdone           [ TRACKERS] [ 2];
  bit                cpoison         [ TRACKERS];
  bit                inj_copy        [ TRACKERS] [ 2];  // the flip is in a copy-only word
  bit                cancel_seen     [ TRACKERS];

  // Handshake ports held by one lifetime until taken
  int                io_rd_owner;
  int                io_wr_owner;
  bit                io_wr_ended;
  bit                stray_dat;
  int                amo_rd_owner;
  int                amo_res_owner;
  int                io_ret;
  int                io_ret_beat;
  int                amo_ret;
  int                amo_ret_beat;

  // Agents and the error log
  int                crd_out         [   AGENTS];
  int                crd_to_grant    [   AGENTS];
  int                crd_return_at   [   AGENTS] [ $];
  bit                crd_hold        [   AGENTS];
  bit                agent_off       [   AGENTS];
  int                last_bad_cycle;

  // A beat the trackers drop a cycle after it was taken, as one beside the
  // clean reply that ended its tracker's wait, and a refused beat in the
  // cycle of the drop, counted with it
  bit                drop_on;
  bit                drop_due;
  bit                pair_due;
  int                pair_at;
  int                n_drop;
  int                n_drop_pair;
  int                cnt_total       [ERR_TYPES];
  int                n_detail        [ERR_TYPES];

  // Error log timing and detail sources (bank 0, bank 1 and DATA in)
  localparam int COUNT_LATENCY = 2;  // bank read to o_err_cnt
  localparam int DETAIL_WAIT = 64;  // a detail older at a reset is missing
  localparam int SRC_DATA_IN = 2;

  // Flipped bits of the bank RAMs by bank, row and word. A write of the row
  // clears them. A flip from an earlier life of the slot is never judged,
  // because the slot's valid bytes were cleared since.
  logic [71:0] flip_mask    [       2] [TRACKERS][4];
  int          flip_life    [       2] [TRACKERS][4];
  int          flip_at      [       2] [TRACKERS][4];
  bit          flip_copy    [       2] [TRACKERS][4];
  int          life         [TRACKERS];
  int          send_armed_at[TRACKERS];
  int          wr_armed_at  [TRACKERS];

  // Bank reads that met a judged flip
  typedef struct {
    int         bank;
    int         row;
    int         at;
    int         corrected;
    int         uncorrectable;
    line_addr_t addr;
    bit         taken;          // by a read that reached a port
  } bank_read_t;
  bank_read_t reads_due[$];
  bank_read_t reads_counted[$];

  // Reads that reached a port and must have counted their bad words
  typedef struct {
    int    bank;
    int    row;
    int    armed_at;
    int    at;
    string what;
  } port_read_t;
  port_read_t port_reads[$];

  // Error events by the cycle of their count. A detail may be missing only
  // while its source's entry still holds an earlier event (or, for DATA in,
  // one counted in the same cycle), or when a reset clears the entry.
  typedef enum int {
    EV_PENDING,
    EV_LOGGED,
    EV_DROPPED,
    EV_LOST
  } ev_state_e;

  typedef struct {
    int         source;
    int         other;          // a second bank when two equal reads cannot be told apart, or -1
    line_addr_t addr;
    line_addr_t other_addr;
    bit         corrected;
    bit         uncorrectable;
    agent_t     agent;
    int         counted_at;
    int         logged_at;
    bit         held;           // its source's entry held an earlier event when it came
    ev_state_e  state;
  } log_event_t;
  log_event_t log_events    [$];
  int         first_pending;
  int         last_logged   [3];  // count cycle of each source's newest detail

  typedef struct {
    int     at;
    agent_t agent;
  } protocol_due_t;
  protocol_due_t protocol_due[$];

  int n_flips;
  int n_stale_reads;
  int bank_counted_at;
  int n_events[3];
  int n_logged;
  int n_dropped;
  int n_lost;
  int n_lost_bank;
  int n_held;
  int n_count_lost;
  int n_reads_lost;
  int max_detail_wait;
  int n_events_before_reset;
  int n_flips_at_reset;

  // Simultaneous errors: two reads with bad words in one cycle and a
  // refused DATA in beat in the next
  localparam int COUNT_IO_SLOT = 2;
  localparam int COUNT_AMO_SLOT = 3;
  int   count_read_at;
  bit   count_checked;
  bit   count_case;

  // Bad reads in both banks in consecutive cycles, beside refused DATA in
  // beats, so that every detail source meets its entry still held
  localparam int BUSY_PAIRS = 4;
  int   busy_read_at;
  int   busy_events;
  int   busy_held;
  int   busy_dropped;
  int   inject_pct;

  int   errors;
  int   cycle;
  int   lives_started;
  int   lives_done;
  int   n_cut;
  int   n_beats;
  int   n_lw;
  int   n_corr;
  int   n_unc;
  int   n_resets;
  int   n_late;
  int   n_stash_sent;
  int   n_stash_cancel;
  int   n_ahead_drop;  // lines read ahead and dropped
  int   n_copy_first;  // copy read complete before the memory write
  int   n_amo_skip;  // poisoned atomics on lines read from memory
  int   n_amo_kept;  // poisoned atomics on lines recalled dirty, written
  int   n_write_first;  // memory write before any copy beat
  int   n_copy_merge;  // an I/O beat merged over copy bytes
  int   n_io_order;  // owner beats taken while their slot's I/O data was not yet in
  int   stash_sent_at;
  int   stash_cancel_at;
  int   pct_out_stall;
  int   pct_lw_stall;
  int   pct_start;
  bit   traffic_on;
  bit   io_narrow;
  bit   check_cut_latency;
  int   max_live;

  // Port holds. A memory beat reaches the unit a cycle after the R
  // handshake, so it may come only if R was open in the cycle before. A
  // DATA in beat comes in its handshake cycle.
  bit   lr_open;
  bit   lr_open_next;
  int   n_lr_held;
  int   n_dat_held;
  rng_t rng;

  task automatic fail(string what);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bit model_full(int s);
    for (int b = 0; b < n_line_bytes; b++) if (!mvalid[s][b]) return 0;
    return 1;
  endfunction

  function automatic bit beat_full(int s, int beat);
    for (int b = 0; b < n_beat_bytes; b++) if (!mvalid[s][beat*32+b]) return 0;
    return 1;
  endfunction

  function automatic bit beat_empty(int s, int beat);
    for (int b = 0; b < n_beat_bytes; b++) if (mvalid[s][beat*32+b]) return 0;
    return 1;
  endfunction

  function automatic bit write_cond_met(int s);
    if (!wr_armed[s]) return 0;
    case (wr_cond[s])
      WR_FULL: return model_full(s);
      WR_IO:   return io_loaded[s];
      default: return alu_done[s];
    endcase
  endfunction

  // First writer of each byte wins, poison joins when a byte is taken. A
  // byte that comes after the write condition held may or may not be in
  // the line write, whichever read it sees.
  task automatic model_write(int s, int beat, beat_t data, strb_t strb, bit poison);
    bit took = 0;
    bit after = write_cond_met(s);
    for (int b = 0; b < n_beat_bytes; b++) begin
      if (strb[b] && !mvalid[s][beat*32+b]) begin
        mvalid[s][beat*32+b] = 1;
        late[s][beat*32+b] = after;
        mbyte[s][beat*32+b] = data[b*8+:8];
        took = 1;
      end
    end
    if (took && poison) mpoison[s][beat] = 1;
    if (took && poison && after) late_poison[s][beat] = 1;
  endtask

  // Compare the valid bytes of a beat; a word hit by a double flip is
  // known to be garbage and is skipped
  task automatic check_beat(int s, int beat, beat_t data, logic [31:0] live_mask, string what);
    for (int b = 0; b < n_beat_bytes; b++) begin
      if (live_mask[b] && !(inj[s][beat] == 2 && inj_word[s][beat] == b / 8) &&
          data[b*8+:8] !== mbyte[s][beat*32+b]) begin
        fail($sformatf(
             "%s: slot %0d beat %0d byte %0d is %h, expected %h",
             what,
             s,
             beat,
             b,
             data[b*8+:8],
             mbyte[s][beat*32+b]
             ));
        return;
      end
    end
  endtask

  function automatic logic [31:0] beat_mask(int s, int beat);
    logic [31:0] mask;
    for (int b = 0; b < n_beat_bytes; b++) mask[b] = mvalid[s][beat*32+b];
    return mask;
  endfunction

  function automatic bit exp_poison(int s, int beat);
    return mpoison[s][beat] || (inj[s][beat] == 2 && !inj_copy[s][beat]);
  endfunction

  // A stash is cancelled on the slot's own poison, a poisoned copy read, or
  // a double flip in any word the stash reads
  function automatic bit stash_poisoned(int s);
    return mpoison[s][0] || mpoison[s][1] || cpoison[s] || inj[s][0] == 2 || inj[s][1] == 2;
  endfunction

  // The line DATA_STASH carries is whole once the I/O data is in and either
  // every byte is valid or the copy read has filled both beats
  function automatic bit stash_line_ready(int s);
    return io_loaded[s] && (model_full(s) || (cdone[s][0] && cdone[s][1]));
  endfunction

  // The copy read fills every byte; the slot's valid bytes win over it
  task automatic model_copy(int s, int beat, beat_t data, bit poison);
    for (int b = 0; b < n_beat_bytes; b++) cbyte[s][beat*32+b] = data[b*8+:8];
    cdone[s][beat] = 1;
    if (poison) cpoison[s] = 1;
  endtask

  task automatic check_stash_beat(int s, int beat, beat_t data);
    for (int b = 0; b < n_beat_bytes; b++) begin
      logic [7:0] want;
      want = mvalid[s][beat*32+b] ? mbyte[s][beat*32+b] : cbyte[s][beat*32+b];
      if (!mvalid[s][beat*32+b] && !cdone[s][beat]) begin
        fail($sformatf("slot %0d beat %0d byte %0d stashed without data", s, beat, b));
        return;
      end
      if (data[b*8+:8] !== want) begin
        fail($sformatf(
             "DATA_STASH: slot %0d beat %0d byte %0d is %h, expected %h (%0s)",
             s,
             beat,
             b,
             data[b*8+:8],
             want,
             mvalid[s][beat*32+b] ? "written" : "copy"
             ));
        return;
      end
    end
  endtask

  function automatic strb_t random_strb();
    case (rng.below(
        4
    ))
      0: return strb_t'(rng.next());
      1: return strb_t'(32'hFF) << (8 * rng.below(4));
      2: return strb_t'({32{1'b1}}) >> rng.below(32);
      default: return strb_t'(rng.next()) & strb_t'(rng.next());
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Error counts and the detail log
  // ---------------------------------------------------------------------
  task automatic inject_flip(int bank, int slot, int word, int bit_index, bit copy);
    g_flip.flip(bank, slot, word * 72 + bit_index);
    flip_mask[bank][slot][word][bit_index] ^= 1'b1;
    flip_life[bank][slot][word] = life[slot];
    flip_at[bank][slot][word]   = cycle;
    flip_copy[bank][slot][word] = copy;
    n_flips++;
  endtask

  // A refused or dropped DATA in beat, counted in the given cycle
  task automatic expect_protocol(int at);
    protocol_due.push_back('{at, dat_in.src});
    last_bad_cycle = cycle;
  endtask

  task automatic read_row(int bank, int row);
    int corrected = 0;
    int uncorrectable = 0;
    int bits;
    bit stale = 0;
    for (int w = 0; w < 4; w++) begin
      if (flip_life[bank][row][w] != life[row]) begin
        stale |= (flip_mask[bank][row][w] != '0);
        continue;
      end
      bits = $countones(flip_mask[bank][row][w]);
      if (bits == 1) corrected++;
      else if (bits == 2) uncorrectable++;
      else if (bits > 2)
        fail($sformatf("bank %0d row %0d word %0d has %0d flips", bank, row, w, bits));
    end
    if (corrected + uncorrectable > 0)
      reads_due.push_back('{bank, row, cycle, corrected, uncorrectable, addr[row], 0});
    else if (stale) n_stale_reads++;
  endtask

  // Reads of the bank RAMs, and writes, which clear the row's flips. A read
  // of the row being written sees the old word.
  task automatic watch_banks();
    if (dut.g_bank[0].u_bank.i_re) read_row(0, int'(dut.g_bank[0].u_bank.i_raddr));
    if (dut.g_bank[1].u_bank.i_re) read_row(1, int'(dut.g_bank[1].u_bank.i_raddr));
    if (dut.g_bank[0].u_bank.i_we) begin
      for (int w = 0; w < 4; w++) flip_mask[0][dut.g_bank[0].u_bank.i_waddr][w] = '0;
    end
    if (dut.g_bank[1].u_bank.i_we) begin
      for (int w = 0; w < 4; w++) flip_mask[1][dut.g_bank[1].u_bank.i_waddr][w] = '0;
    end
  endtask

  // A port read of a beat that held a judged flip since before the read was
  // asked for
  function automatic bit flip_judged(int bank, int row, int armed_at, bit copy_words);
    for (int w = 0; w < 4; w++) begin
      if (flip_mask[bank][row][w] != '0 && flip_life[bank][row][w] == life[row] &&
          flip_at[bank][row][w] < armed_at && (copy_words || !flip_copy[bank][row][w]))
        return 1;
    end
    return 0;
  endfunction

  task automatic expect_read(int bank, int row, int armed_at, int at, string what, bit copy_words);
    if (flip_judged(bank, row, armed_at, copy_words))
      port_reads.push_back('{bank, row, armed_at, at, what});
  endtask

  // Each such port read takes one counted read of its row between its
  // request and its result
  task automatic settle_port_reads(bit all);
    while (port_reads.size() > 0 && (all || port_reads[0].at + COUNT_LATENCY < cycle)) begin
      port_read_t pr = port_reads.pop_front();
      bit found = 0;
      for (int i = reads_counted.size() - 1; i >= 0 && !found; i--) begin
        if (reads_counted[i].bank == pr.bank && reads_counted[i].row == pr.row &&
            !reads_counted[i].taken && reads_counted[i].at >= pr.armed_at &&
            reads_counted[i].at <= pr.at) begin
          reads_counted[i].taken = 1;
          found = 1;
        end
      end
      if (!found)
        fail($sformatf(
             "slot %0d beat %0d: %s at cycle %0d read a bad word without counting it",
             pr.row,
             pr.bank,
             pr.what,
             pr.at
             ));
    end
  endtask

  function automatic string source_name(int source);
    return (source == SRC_DATA_IN) ? "DATA in" : $sformatf("bank %0d", source);
  endfunction

  function automatic bit entry_held(int source, int at);
    for (int i = 0; i < log_events.size(); i++) begin
      if (log_events[i].state == EV_LOGGED && log_events[i].source == source &&
          log_events[i].logged_at >= at && (log_events[i].counted_at < at ||
          (source == SRC_DATA_IN && log_events[i].counted_at == at)))
        return 1;
    end
    return 0;
  endfunction

  task automatic add_event(int source, int other, line_addr_t event_addr, line_addr_t other_addr,
                           bit corrected, bit uncorrectable, agent_t agent);
    log_events.push_back('{source, other, event_addr, other_addr, corrected, uncorrectable, agent,
                         cycle, -1, 0, EV_PENDING});
    n_events[source]++;
    if (source != SRC_DATA_IN) bank_counted_at = cycle;
  endtask

  // Counts of this cycle. Each bank read counts all its bad words or, when
  // its data was not used, none.
  task automatic check_counts();
    bank_read_t due[$];
    int fits = 0;
    int fit = 0;
    int protocol = 0;

    while (reads_due.size() > 0 && reads_due[0].at <= cycle - COUNT_LATENCY) begin
      if (reads_due[0].at == cycle - COUNT_LATENCY) due.push_back(reads_due[0]);
      void'(reads_due.pop_front());
    end
    for (int m = 0; m < (1 << due.size()); m++) begin
      int corrected = 0;
      int uncorrectable = 0;
      for (int i = 0; i < due.size(); i++) begin
        if (m[i]) begin
          corrected += due[i].corrected;
          uncorrectable += due[i].uncorrectable;
        end
      end
      if (corrected == int'(err_cnt[ERR_CORRECTED]) && uncorrectable == int'(err_cnt[ERR_UNCORR]))
      begin
        fits++;
        fit = m;
      end
    end
    if (fits == 0) begin
      string found = "";
      for (int i = 0; i < due.size(); i++) begin
        found = $sformatf("%s bank %0d %0d+%0d", found, due[i].bank, due[i].corrected,
                          due[i].uncorrectable);
      end
      fail($sformatf(
           "%0d corrected and %0d uncorrectable words counted, reads found%s",
           err_cnt[ERR_CORRECTED],
           err_cnt[ERR_UNCORR],
           (found == "") ? " none" : found
           ));
    end else if (fits == 2) begin
      // Two equal reads in the two banks, one counted
      add_event(due[0].bank, due[1].bank, due[0].addr, due[1].addr, due[0].corrected != 0,
                due[0].uncorrectable != 0, '0);
      reads_counted.push_back(due[0]);
      reads_counted.push_back(due[1]);
    end else begin
      for (int i = 0; i < due.size(); i++) begin
        if (fit[i]) begin
          add_event(due[i].bank, -1, due[i].addr, '0, due[i].corrected != 0,
                    due[i].uncorrectable != 0, '0);
          reads_counted.push_back(due[i]);
        end
      end
    end

    for (int i = protocol_due.size() - 1; i >= 0; i--) begin
      if (protocol_due[i].at < cycle) fail("a protocol error was due in a cycle not checked");
      if (protocol_due[i].at <= cycle) begin
        protocol++;
        add_event(SRC_DATA_IN, -1, '0, '0, 0, 0, protocol_due[i].agent);
        protocol_due.delete(i);
      end
    end
    if (int'(err_cnt[ERR_PROTOCOL]) != protocol)
      fail($sformatf("%0d protocol errors counted, %0d made", err_cnt[ERR_PROTOCOL], protocol));
  endtask

  // An event of the same source and cycle already has its detail
  function automatic bit sibling_logged(int index);
    int at = log_events[index].counted_at;
    int source = log_events[index].source;
    for (int j = 0; j < log_events.size(); j++) begin
      if (j != index && log_events[j].counted_at == at && log_events[j].source == source &&
          log_events[j].state == EV_LOGGED)
        return 1;
    end
    return 0;
  endfunction

  // Each detail names the oldest counted event that fits, still waits for
  // one, and is no older than its source's newest detail. One whose sibling
  // of the same cycle is already logged is taken last, because the two
  // share an entry.
  task automatic check_detail();
    int hit = -1;
    int hit_alone = -1;
    bit hit_other = 0;
    bit alone_other = 0;
    if (!err.valid) return;
    if (!(err.kind inside {ERR_CORRECTED, ERR_UNCORR, ERR_PROTOCOL})) begin
      fail($sformatf("unexpected error event %s", err.kind.name()));
      return;
    end
    for (int i = first_pending; i < log_events.size() && hit_alone < 0; i++) begin
      log_event_t e = log_events[i];
      bit fits = 0;
      bit other = 0;
      int source;
      if (e.state != EV_PENDING || e.counted_at > cycle) continue;
      if (err.kind == ERR_PROTOCOL) begin
        fits = (e.source == SRC_DATA_IN && e.agent == agent_t'(err.info[11:6]));
      end else if (e.source != SRC_DATA_IN &&
                   (err.kind == ERR_UNCORR ? e.uncorrectable : e.corrected)) begin
        other = (err.addr != e.addr && e.other >= 0 && err.addr == e.other_addr);
        fits  = (err.addr == e.addr) || other;
      end
      source = other ? e.other : e.source;
      if (e.counted_at < last_logged[source]) fits = 0;
      if (fits && hit < 0) begin
        hit = i;
        hit_other = other;
      end
      if (fits && !sibling_logged(i)) begin
        hit_alone   = i;
        alone_other = other;
      end
    end
    if (hit_alone >= 0) begin
      hit = hit_alone;
      hit_other = alone_other;
    end
    if (hit < 0) begin
      fail($sformatf(
           "%s detail at %h, info %h, matches no counted event", err.kind.name(), err.addr, err.info
           ));
      return;
    end
    if (err.kind != ERR_PROTOCOL && err.info == '0) fail("bank error detail without a syndrome");
    if (hit_other) begin
      log_events[hit].source = log_events[hit].other;
      log_events[hit].addr   = log_events[hit].other_addr;
    end
    log_events[hit].other = -1;
    log_events[hit].held = entry_held(log_events[hit].source, log_events[hit].counted_at);
    log_events[hit].state = EV_LOGGED;
    log_events[hit].logged_at = cycle;
    last_logged[log_events[hit].source] = log_events[hit].counted_at;
    drop_older(hit);
    if (cycle - log_events[hit].counted_at > max_detail_wait)
      max_detail_wait = cycle - log_events[hit].counted_at;
    n_logged++;
    if (log_events[hit].held) n_held++;
    if (err.kind == ERR_UNCORR) n_unc++;
    else if (err.kind == ERR_CORRECTED) n_corr++;
  endtask

  // An event left without a detail was dropped, which only its source's
  // held entry allows
  task automatic drop_event(int index);
    log_event_t e = log_events[index];
    bit held = entry_held(e.source, e.counted_at);
    if (e.other >= 0) held |= entry_held(e.other, e.counted_at);
    log_events[index].state = EV_DROPPED;
    log_events[index].held  = held;
    if (held) begin
      n_dropped++;
      n_held++;
    end else begin
      string name = source_name(e.source);
      fail($sformatf(
           "%s event counted at cycle %0d was never logged, and its entry was free",
           name,
           e.counted_at
           ));
    end
  endtask

  // Details of one source come out in the order of their counts, so a
  // detail ends the wait of every older event of its source
  task automatic drop_older(int index);
    for (int i = first_pending; i < index; i++) begin
      if (log_events[i].state == EV_PENDING && log_events[i].other < 0 &&
          log_events[i].source == log_events[index].source &&
          log_events[i].counted_at < log_events[index].counted_at)
        drop_event(i);
    end
    while (first_pending < log_events.size() && log_events[first_pending].state != EV_PENDING)
      first_pending++;
  endtask

  task automatic settle_log();
    for (int i = first_pending; i < log_events.size(); i++) begin
      if (log_events[i].state == EV_PENDING) drop_event(i);
    end
  endtask

  // A reset clears the detail entries and every count still in the unit's
  // pipeline. Flips stay in the RAMs but are never judged again.
  task automatic log_reset();
    for (int i = first_pending; i < log_events.size(); i++) begin
      if (log_events[i].state != EV_PENDING) continue;
      if (log_events[i].counted_at + DETAIL_WAIT < cycle) begin
        drop_event(i);
      end else begin
        log_events[i].state = EV_LOST;
        n_lost++;
        if (log_events[i].source != SRC_DATA_IN) n_lost_bank++;
      end
    end
    for (int source = 0; source < 3; source++) last_logged[source] = -1;
    first_pending = log_events.size();
    n_count_lost += protocol_due.size();
    n_reads_lost += reads_due.size();
    protocol_due.delete();
    reads_due.delete();
    port_reads.delete();
    reads_counted.delete();
    for (int i = 0; i < log_events.size(); i++) begin
      if (log_events[i].source != SRC_DATA_IN && log_events[i].counted_at >= cycle - 500)
        n_events_before_reset++;
    end
    for (int s = 0; s < n_trk; s++) begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < 4; w++) begin
          if (flip_mask[b][s][w] != '0 && flip_life[b][s][w] == life[s]) n_flips_at_reset++;
        end
      end
      life[s]++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Building a lifetime
  // ---------------------------------------------------------------------
  function automatic step_t mk(step_e kind, int gap = 0);
    step_t st;
    st.kind = kind;
    st.gap = gap;
    st.beat = 0;
    st.data = rng.beat();
    st.strb = '1;
    st.poison = rng.chance(4);
    st.last = 0;
    st.send = 0;
    st.send_op = rng.chance(50) ? DAT_DATA_E : DAT_DATA_S;
    st.wr = WR_NONE;
    st.flips = 0;
    st.stash_read = 0;
    st.mem_rd = 0;
    st.drop = 0;
    st.copy_word = 0;
    return st;
  endfunction

  task automatic add_fill(int s, bit from_memory, int gap);
    step_t st;
    int first = rng.chance(20) ? 1 : 0;
    for (int i = 0; i < 2; i++) begin
      st = mk(from_memory ? S_LR : S_DAT, (i == 0) ? gap : int'(rng.below(3)));
      st.beat = 1'(first ^ i);
      steps[s].push_back(st);
    end
  endtask

  task automatic add_io_writes(int s, bit full_line);
    step_t st;
    int n = full_line ? 2 : 1 + int'(rng.below(4));
    int split = full_line ? 1 : int'(rng.below(n + 1));  // first beat in the upper half
    // The directed stashes write word 0 alone, so every other word of the
    // line is the copy's or the owner's
    if (io_narrow && !full_line) begin
      st = mk(S_IO_WR, 0);
      st.beat = 0;
      st.strb = strb_t'(32'hFF);
      st.poison = 0;
      st.last = 1;
      steps[s].push_back(st);
      return;
    end
    // A burst walks up the line, so its beats never go back to beat 0
    for (int i = 0; i < n; i++) begin
      st = mk(S_IO_WR, int'(rng.below(2)));
      st.beat = (i >= split);
      st.strb = full_line ? '1 : random_strb();
      st.poison = 0;
      st.last = (i == n - 1);
      steps[s].push_back(st);
    end
  endtask

  // The final pass of a stashing write: DATA_STASH and the memory write,
  // and for a partial write without owner data the copy read
  task automatic add_stash_act(int s, wr_cond_e wr, bit stash_read, int gap);
    step_t st = mk(S_ACT, gap);
    st.send = 1;
    st.send_op = DAT_DATA_STASH;
    st.wr = wr;
    st.stash_read = stash_read;
    steps[s].push_back(st);
  endtask

  task automatic add_copy(int s, int gap, bit poison0, bit poison1);
    step_t st;
    int first = rng.chance(20) ? 1 : 0;
    for (int i = 0; i < 2; i++) begin
      st = mk(S_LR, (i == 0) ? gap : int'(rng.below(3)));
      st.beat = 1'(first ^ i);
      st.poison = (st.beat != 0) ? poison1 : poison0;
      steps[s].push_back(st);
    end
  endtask

  // Stashing partial write with a copy read. Order 0 lets the copy race the
  // memory write, 1 sends the copy after the memory write has left, and 2
  // sends it before the I/O data reaches the slot.
  task automatic build_stash_part(int s, int order, bit poison0, bit poison1);
    case (order)
      0: begin
        add_io_writes(s, 0);
        add_stash_act(s, WR_IO, 1, int'(rng.below(3)));
        add_copy(s, 1 + int'(rng.below(20)), poison0, poison1);
      end
      1: begin
        add_io_writes(s, 0);
        add_stash_act(s, WR_IO, 1, int'(rng.below(3)));
        steps[s].push_back(mk(S_WAIT_WR));
        add_copy(s, int'(rng.below(4)), poison0, poison1);
      end
      default: begin
        add_stash_act(s, WR_IO, 1, 0);
        add_copy(s, 1, poison0, poison1);
        steps[s].push_back(mk(S_GAP, GAP));
        add_io_writes(s, 0);
      end
    endcase
    steps[s].push_back(mk(S_WAIT_SENT));
    steps[s].push_back(mk(S_WAIT_WR));
  endtask

  // Stashing full-line write; a late final pass finds the slot settled, so
  // a flip may be put into it first
  task automatic build_stash_full(int s, bit act_first, bit inject);
    if (act_first) add_stash_act(s, WR_IO, 0, 0);
    add_io_writes(s, 1);
    if (!act_first) begin
      steps[s].push_back(mk(S_WAIT_FULL));
      if (inject) add_inject(s);
      add_stash_act(s, WR_IO, 0, int'(rng.below(4)));
    end
    steps[s].push_back(mk(S_WAIT_SENT));
    steps[s].push_back(mk(S_WAIT_WR));
  endtask

  // Stashing partial write merged over the owner's dirty data. The final
  // pass may come before the owner's beats.
  task automatic build_stash_merge(int s, bit act_first, bit poison0, bit poison1);
    steps[s].push_back(mk(S_ACT));
    add_io_writes(s, 0);
    if (act_first) add_stash_act(s, WR_FULL, 0, int'(rng.below(3)));
    add_fill(s, 0, GAP);
    for (int j = steps[s].size() - 2; j < steps[s].size(); j++) begin
      steps[s][j].poison = steps[s][j].beat ? poison1 : poison0;
    end
    if (!act_first) add_stash_act(s, WR_FULL, 0, int'(rng.below(3)));
    steps[s].push_back(mk(S_WAIT_SENT));
    steps[s].push_back(mk(S_WAIT_WR));
  endtask

  task automatic add_inject(int s);
    step_t st;
    if (rng.chance(inject_pct)) begin
      st = mk(S_INJECT, 1);
      st.beat = 1'(rng.below(2));
      st.flips = rng.chance(60) ? 1 : 2;
      steps[s].push_back(st);
    end
  endtask

  task automatic build(int s, kind_e k);
    step_t st;
    steps[s].delete();
    steps[s].push_back(mk(S_ALLOC));
    case (k)
      K_READ: begin
        st = mk(S_ACT, int'(rng.below(2)));
        st.send = 1;
        st.wr = rng.chance(15) ? WR_FULL : WR_NONE;
        steps[s].push_back(st);
        add_fill(s, 1, 1 + int'(rng.below(4)));
        steps[s].push_back(mk(S_WAIT_SENT));
        if (st.wr != WR_NONE) steps[s].push_back(mk(S_WAIT_WR));
      end
      K_READ_LATE: begin
        steps[s].push_back(mk(S_ACT));
        add_fill(s, rng.chance(70), 1);
        steps[s].push_back(mk(S_WAIT_FULL));
        add_inject(s);
        st = mk(S_ACT, int'(rng.below(4)));
        st.send = 1;
        st.wr = rng.chance(40) ? WR_FULL : WR_NONE;
        steps[s].push_back(st);
        steps[s].push_back(mk(S_WAIT_SENT));
        if (st.wr != WR_NONE) steps[s].push_back(mk(S_WAIT_WR));
      end
      K_PUTX: begin
        st = mk(S_ACT);
        st.wr = WR_FULL;
        steps[s].push_back(st);
        if (rng.chance(10)) steps[s].push_back(mk(S_DAT_BAD, 1));
        add_fill(s, 0, 1 + int'(rng.below(6)));
        steps[s].push_back(mk(S_WAIT_WR));
      end
      K_IO_WR: begin
        bit act_first = rng.chance(50);
        st = mk(S_ACT);
        st.wr = WR_IO;
        if (act_first) steps[s].push_back(st);
        add_io_writes(s, rng.chance(30));
        if (!act_first) steps[s].push_back(st);
        steps[s].push_back(mk(S_WAIT_WR));
      end
      K_IO_MERGE: begin
        steps[s].push_back(mk(S_ACT));
        add_io_writes(s, 0);
        // A flip in the written bytes, which the merge then reads
        if (rng.chance(30)) begin
          st = mk(S_INJECT, 12);
          st.beat = 1'(rng.below(2));
          st.flips = rng.chance(50) ? 1 : 2;
          steps[s].push_back(st);
        end
        add_fill(s, 0, GAP);
        st = mk(S_ACT, int'(rng.below(3)));
        st.wr = WR_FULL;
        steps[s].push_back(st);
        steps[s].push_back(mk(S_WAIT_WR));
      end
      K_IO_RD: begin
        steps[s].push_back(mk(S_ACT));
        add_fill(s, rng.chance(70), 1);
        steps[s].push_back(mk(S_WAIT_FULL));
        add_inject(s);
        for (int i = 0; i < 2; i++) begin
          st = mk(S_IO_RD, int'(rng.below(3)));
          st.beat = 1'(i);
          steps[s].push_back(st);
        end
      end
      K_ATOMIC: begin
        // The line comes from memory, read at the decision that arms the
        // write or at a later one as after a clean recall, or from the
        // recalled owner's write-back
        bit from_memory = rng.chance(60);
        bit read_later = from_memory && rng.chance(40);
        st = mk(S_ACT);
        st.wr = WR_ALU;
        st.mem_rd = from_memory && !read_later;
        steps[s].push_back(st);
        if (read_later) begin
          st = mk(S_ACT, int'(rng.below(4)));
          st.mem_rd = 1;
          steps[s].push_back(st);
        end
        add_fill(s, from_memory, 1 + int'(rng.below(4)));
        steps[s].push_back(mk(S_WAIT_FULL));
        add_inject(s);
        steps[s].push_back(mk(S_AMO_RD, int'(rng.below(3))));
        steps[s].push_back(mk(S_AMO_WR, 3));
        steps[s].push_back(mk(S_AMO_RES, int'(rng.below(2))));
        steps[s].push_back(mk(S_WAIT_WR));
        steps[s].push_back(mk(S_WAIT_RES));
      end
      K_IO_RACE: begin
        st = mk(S_IO_WR);
        st.beat = 0;
        st.strb = random_strb();
        st.poison = 0;
        st.last = 1;
        steps[s].push_back(st);
        st = mk(S_ACT, int'(rng.below(3)));
        st.wr = WR_IO;
        steps[s].push_back(st);
        st = mk(S_DAT, int'(rng.below(6)));
        st.beat = 1;
        // The beat races the write, or comes after it as the tracker ends
        if (rng.chance(50)) begin
          steps[s].push_back(st);
          steps[s].push_back(mk(S_WAIT_WR));
        end else begin
          steps[s].push_back(mk(S_WAIT_WR));
          st.gap = 0;
          steps[s].push_back(st);
        end
      end
      K_AHEAD: begin
        // The park reads the line without a send. A later decision sends
        // it, or drops it and asks for the owner's beats, which the RESOLVE
        // writes to memory.
        st = mk(S_ACT);
        st.mem_rd = 1;
        steps[s].push_back(st);
        add_fill(s, 1, 1 + int'(rng.below(4)));
        steps[s].push_back(mk(S_WAIT_FULL));
        if (rng.chance(50)) begin
          st = mk(S_ACT, int'(rng.below(4)));
          st.send = 1;
          steps[s].push_back(st);
          steps[s].push_back(mk(S_WAIT_SENT));
        end else begin
          st = mk(S_ACT, int'(rng.below(4)));
          st.drop = 1;
          steps[s].push_back(st);
          add_fill(s, 0, 2 + int'(rng.below(4)));
          st = mk(S_ACT, int'(rng.below(3)));
          st.wr = WR_FULL;
          steps[s].push_back(st);
          steps[s].push_back(mk(S_WAIT_WR));
        end
      end
      K_STASH_FULL:  build_stash_full(s, rng.chance(50), 1);
      K_STASH_PART:  build_stash_part(s, int'(rng.below(3)), rng.chance(12), rng.chance(12));
      K_STASH_MERGE: build_stash_merge(s, rng.chance(50), rng.chance(12), rng.chance(12));
      default: begin  // K_MERGE: memory fills the bytes an I/O write left
        st = mk(S_ACT);
        st.send = 1;
        st.wr = WR_FULL;
        steps[s].push_back(st);
        add_io_writes(s, 0);
        add_fill(s, 1, GAP);
        steps[s].push_back(mk(S_WAIT_SENT));
        steps[s].push_back(mk(S_WAIT_WR));
      end
    endcase
    steps[s].push_back(mk(S_END));
  endtask

  task automatic start_life(int s, kind_e k);
    build(s, k);
    live[s] = 1;
    kind[s] = k;
    ready_at[s] = cycle;
    started_at[s] = cycle;
    addr[s] = line_addr_t'(rng.next());
    dst[s] = agent_t'(rng.below(AGENTS));
    tgt[s] = agent_t'(rng.below(AGENTS));
    txn[s] = txn_t'(rng.next());
    for (int b = 0; b < n_line_bytes; b++) begin
      mvalid[s][b] = 0;
      late[s][b]   = 0;
    end
    stash_rd[s] = 0;
    cdone[s][0] = 0;
    cdone[s][1] = 0;
    cpoison[s] = 0;
    inj_copy[s][0] = 0;
    inj_copy[s][1] = 0;
    cancel_seen[s] = 0;
    late_poison[s][0] = 0;
    late_poison[s][1] = 0;
    mpoison[s][0] = 0;
    mpoison[s][1] = 0;
    inj[s][0] = 0;
    inj[s][1] = 0;
    full_seen[s] = 0;
    send_armed[s] = 0;
    send_done[s] = 0;
    send_next[s] = 0;
    wr_armed[s] = 0;
    wr_done[s] = 0;
    io_loaded[s] = 0;
    alu_done[s] = 0;
    amo_skip[s] = 0;
    amo_mem[s] = 0;
    res_pending[s] = 0;
    res_seen[s] = 0;
    amo_upper[s] = 0;
    dat_expect[s] = 0;
    lives_started++;
  endtask

  task automatic advance(int s);
    void'(steps[s].pop_front());
    if (steps[s].size() > 0) ready_at[s] = cycle + 1 + steps[s][0].gap;
  endtask

  // The flood holds every fill and I/O beat until all its slots are set
  // up, and then every beat 1 until the beats 0 are in
  bit flood_hold;
  bit flood_beat0;

  function automatic bit step_ready(int s, step_e k);
    if (flood_hold && (k inside {S_LR, S_DAT, S_IO_WR})) return 0;
    if (flood_beat0 && (k inside {S_LR, S_DAT}) && steps[s].size() > 0 && steps[s][0].beat)
      return 0;
    return live[s] && steps[s].size() > 0 && steps[s][0].kind == k && ready_at[s] <= cycle;
  endfunction

  // A random live slot whose next step is k, or -1
  function automatic int pick(step_e k);
    int start = int'(rng.below(TRACKERS));
    for (int i = 0; i < n_trk; i++) begin
      int s = (start + i) % TRACKERS;
      if (step_ready(s, k)) return s;
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < n_trk; s++) begin
      live[s] = 0;
      steps[s].delete();
      exp_evt_wr[s] = 0;
      dat_expect[s] = 0;
    end
    for (int a = 0; a < n_agents; a++) begin
      crd_out[a] = 0;
      crd_to_grant[a] = 2 + rng.below(3);
      crd_return_at[a].delete();
      crd_hold[a] = 0;
    end
    io_rd_owner = -1;
    io_wr_owner = -1;
    io_wr_ended = 0;
    stray_dat = 0;
    amo_rd_owner = -1;
    amo_res_owner = -1;
    io_ret = -1;
    amo_ret = -1;
    drop_due = 0;
    pair_due = 0;
    pair_at = -1;
  endtask

  // ---------------------------------------------------------------------
  // Stimulus for one cycle
  // ---------------------------------------------------------------------
  task automatic drive();
    int s;
    alloc_valid = 0;
    alloc_trk = trk_t'(rng.next());
    act = act_t'({$bits(act_t) / 64 + 1{rng.next()}});
    act.valid = 0;
    lr_valid = 0;
    lr = rd_beat_t'({rng.beat(), rng.next()});
    dat_in_valid = 0;
    dat_in = dat_msg_t'({rng.beat(), rng.next(), rng.next()});
    io_wr_valid = 0;
    io_wr_trk = trk_t'(rng.next());
    io_wr_beat = rng.chance(50);
    io_wr_data = rng.beat();
    io_wr_strb = strb_t'(rng.next());
    io_wr_last = rng.chance(50);
    amo_wr_valid = 0;
    amo_wr_data = rng.next();
    out_ready = !rng.chance(pct_out_stall);
    lw_ready = !rng.chance(pct_lw_stall);
    out_crd = '0;
    dat_drop = drop_due;
    drop_due = 0;
    lr_open = lr_open_next;
    lr_open_next = !lr_hold;
    n_lr_held += lr_hold;

    // Agents grant DATA credits
    for (int a = 0; a < n_agents; a++) begin
      if (traffic_on && rng.chance(1)) crd_hold[a] = !crd_hold[a];
      while (crd_return_at[a].size() > 0 && crd_return_at[a][0] <= cycle) begin
        void'(crd_return_at[a].pop_front());
        crd_to_grant[a]++;
      end
      if (crd_to_grant[a] > 0 && !crd_hold[a] && !agent_off[a] && rng.chance(50)) begin
        out_crd[a] = 1;
        crd_to_grant[a]--;
        crd_out[a]++;
      end
    end

    // New lifetimes
    if (traffic_on && lives_started < LIVES && rng.chance(pct_start)) begin
      int count = 0;
      for (int i = 0; i < n_trk; i++) count += live[i];
      if (count < max_live) begin
        s = int'(rng.below(TRACKERS));
        if (!live[s]) start_life(s, kind_e'(rng.below(KINDS)));
      end
    end

    // Allocation
    s = pick(S_ALLOC);
    if (s >= 0) begin
      alloc_valid = 1;
      alloc_trk   = trk_t'(s);
      life[s]++;
      dat_expect[s] = kind[s] inside {K_PUTX, K_IO_MERGE, K_READ_LATE, K_IO_RD, K_ATOMIC,
                                      K_IO_RACE, K_STASH_MERGE};
      advance(s);
      // A beat for the slot's last tracker in the cycle it is taken again
      if (dat_expect[s] && !dat_in_hold && rng.chance(20)) begin
        dat_in_valid = 1;
        dat_in.op = DAT_WB_DATA;
        dat_in.trk = trk_t'(s);
        stray_dat = 1;
      end
    end

    // D3 decision
    s = pick(S_ACT);
    if (s >= 0) begin
      step_t st = steps[s][0];
      act.valid = 1;
      act.trk = trk_t'(s);
      act.src = dst[s];
      act.txn = txn[s];
      act.addr = addr[s];
      act.send_valid = st.send;
      act.send_op = st.send_op;
      act.send_acks = ack_cnt_t'(rng.next());
      act.wr_cond = st.wr;
      act.stash_target = tgt[s];
      act.stash_read = st.stash_read;
      act.mem_rd = st.stash_read || st.mem_rd;
      act.ahead_drop = st.drop;
      if (st.stash_read) stash_rd[s] = 1;
      // A dropped line leaves the slot empty, and only then does the
      // owner's data come
      if (st.drop) begin
        for (int b = 0; b < n_line_bytes; b++) begin
          mvalid[s][b] = 0;
          late[s][b]   = 0;
        end
        for (int beat = 0; beat < 2; beat++) begin
          mpoison[s][beat] = 0;
          late_poison[s][beat] = 0;
        end
        full_seen[s] = 0;
        dat_expect[s] = 1;
        n_ahead_drop++;
      end
      if (st.mem_rd) amo_mem[s] = 1;
      if (st.send) begin
        send_armed[s] = 1;
        send_armed_at[s] = cycle;
        send_op[s] = st.send_op;
        send_acks[s] = act.send_acks;
        send_dst[s] = (st.send_op == DAT_DATA_STASH) ? tgt[s] : dst[s];
      end
      if (st.wr != WR_NONE) begin
        wr_armed[s] = 1;
        wr_armed_at[s] = cycle;
        wr_cond[s] = st.wr;
      end
      advance(s);
    end

    // Memory read data
    s = lr_open ? pick(S_LR) : -1;
    if (s >= 0) begin
      step_t st = steps[s][0];
      lr_valid = 1;
      if (phase == P_FLOOD && flood_beat0) flood_lr++;
      lr.idx = 6'(s);
      lr.beat = st.beat;
      lr.poison = st.poison;
      lr.data = st.data;
      if (stash_rd[s]) begin
        lr_cycle[s][st.beat] = -1;
        model_copy(s, st.beat, st.data, st.poison);
      end else begin
        lr_cycle[s][st.beat] = beat_empty(s, st.beat) ? cycle : -1;
        model_write(s, st.beat, st.data, '1, st.poison);
      end
      advance(s);
    end

    // DATA in, and refused beats
    s = (stray_dat || dat_in_hold) ? -1 : pick(S_DAT);
    if (stray_dat) begin
      stray_dat = 0;
      pair_due  = 0;
    end else if (dat_in_hold) begin
      n_dat_held++;
    end else if (pair_due) begin
      int t = int'(rng.below(TRACKERS));
      pair_due = 0;
      for (int i = 0; i < n_trk && dat_expect[t]; i++) t = (t + 1) % TRACKERS;
      if (!dat_expect[t]) begin
        dat_in_valid = 1;
        dat_in.op = DAT_WB_DATA;
        dat_in.trk = trk_t'(t);
        expect_protocol(cycle + 1);
        pair_at = cycle;
        n_drop_pair++;
      end
    end else if (s >= 0 && drop_on && dat_expect[s] && cycle - last_bad_cycle > 8 &&
                 rng.chance(30)) begin
      // Taken at the port and dropped in the next cycle, so the slot never
      // sees it
      dat_in_valid = 1;
      dat_in.op = DAT_WB_DATA;
      dat_in.trk = trk_t'(s);
      drop_due = 1;
      expect_protocol(cycle + 2);
      n_drop++;
      pair_due = rng.chance(50);
    end else if (s >= 0) begin
      step_t st = steps[s][0];
      dat_in_valid = 1;
      if (phase == P_FLOOD && flood_beat0) flood_dat++;
      dat_in.op = DAT_WB_DATA;
      dat_in.trk = trk_t'(s);
      if (phase == P_IO_ORDER && kind[s] == K_IO_MERGE && !dut.io_loaded_r[s]) n_io_order++;
      dat_in.beat = st.beat;
      dat_in.poison = st.poison;
      dat_in.data = st.data;
      model_write(s, st.beat, st.data, '1, st.poison);
      advance(s);
    end else begin
      s = pick(S_DAT_BAD);
      if (s >= 0 && cycle - last_bad_cycle > 8) begin
        dat_in_valid = 1;
        dat_in.op = rng.chance(50) ? DAT_OWNER_DATA : DAT_DATA_E;
        dat_in.trk = trk_t'(s);
        expect_protocol(cycle + 1);
        advance(s);
      end else if (traffic_on && cycle - last_bad_cycle > 8 && rng.chance(1)) begin
        // A write-back for a tracker that expects none
        int t = int'(rng.below(TRACKERS));
        if (!dat_expect[t]) begin
          dat_in_valid = 1;
          dat_in.op = DAT_WB_DATA;
          dat_in.trk = trk_t'(t);
          expect_protocol(cycle + 1);
        end
      end
    end

    // I/O write data. The beats of one write come together, with bubbles.
    // The I/O port makes its next request only after a write's last beat,
    // so the cycle after that beat never carries one.
    if (io_wr_ended) s = -1;
    else if (io_wr_owner >= 0) s = step_ready(io_wr_owner, S_IO_WR) ? io_wr_owner : -1;
    else s = pick(S_IO_WR);
    io_wr_ended = 0;
    if (s >= 0) begin
      step_t st = steps[s][0];
      io_wr_valid = 1;
      if (phase == P_FLOOD && flood_beat0) flood_io++;
      io_wr_trk   = trk_t'(s);
      io_wr_beat  = st.beat;
      io_wr_data  = st.data;
      io_wr_strb  = st.strb;
      io_wr_last  = st.last;
      if (stash_rd[s] && cdone[s][st.beat]) n_copy_merge++;
      model_write(s, st.beat, st.data, st.strb, 0);
      if (st.last) io_loaded[s] = 1;
      io_wr_owner = st.last ? -1 : s;
      io_wr_ended = st.last;
      advance(s);
    end

    // Atomic result write
    s = pick(S_AMO_WR);
    if (s >= 0) begin
      amo_wr_valid = 1;
      amo_wr_trk = trk_t'(s);
      amo_wr_dword = amo_dword[s];
      // A poisoned operand poisons the result as a poisoned line does
      if (rng.chance(8)) amo_poison[s] = 1;
      amo_wr_en = !amo_poison[s];
      if (amo_wr_en) begin
        int beat = amo_dword[s][2];
        for (int b = 0; b < 8; b++) mbyte[s][amo_dword[s]*8+b] = amo_wr_data[b*8+:8];
        // The merge rewrites the beat; a single flip is corrected on the way
        if (inj[s][beat] == 1) inj[s][beat] = 0;
      end
      // Memory keeps a line that it holds, and gets a line recalled dirty
      // as it is
      alu_done[s] = 1;
      amo_skip[s] = !amo_wr_en && amo_mem[s];
      if (!amo_wr_en) begin
        if (amo_mem[s]) n_amo_skip++;
        else n_amo_kept++;
      end
      advance(s);
    end

    // Held handshakes
    if (io_rd_owner < 0) begin
      s = pick(S_IO_RD);
      if (s >= 0) begin
        io_rd_owner = s;
        io_rd_trk   = trk_t'(s);
        io_rd_beat  = steps[s][0].beat;
      end
    end
    io_rd_valid = (io_rd_owner >= 0);
    if (io_rd_owner < 0) begin
      io_rd_trk  = trk_t'(rng.below(TRACKERS));
      io_rd_beat = rng.chance(50);
    end

    if (amo_rd_owner < 0) begin
      s = pick(S_AMO_RD);
      if (s >= 0) begin
        amo_rd_owner = s;
        amo_dword[s] = dword_idx_t'(rng.below(8));
        if (amo_upper[s]) amo_dword[s][2] = 1'b1;
        amo_rd_trk  = trk_t'(s);
        amo_rd_beat = amo_dword[s][2];
      end
    end
    amo_rd_valid = (amo_rd_owner >= 0);
    if (amo_rd_owner < 0) begin
      amo_rd_trk  = trk_t'(rng.below(TRACKERS));
      amo_rd_beat = rng.chance(50);
    end

    if (amo_res_owner < 0) begin
      s = pick(S_AMO_RES);
      if (s >= 0) begin
        amo_res_owner = s;
        amo_res = '0;
        amo_res.op = DAT_ATOMIC_RESULT;
        amo_res.dst = dst[s];
        amo_res.txn = txn[s];
        amo_res.trk = trk_t'(s);
        amo_res.poison = amo_poison[s];
        amo_res.data = beat_t'(amo_old[s]);
      end
    end
    amo_res_valid = (amo_res_owner >= 0);

    // Bit flips in a settled slot, in a word that holds valid bytes
    s = pick(S_INJECT);
    if (s >= 0) begin
      int beat = steps[s][0].beat;
      int word = -1;
      int bit_a = int'(rng.below(72));
      int bit_b = (bit_a + 1 + int'(rng.below(71))) % 72;
      bit copy_word = steps[s][0].copy_word;
      if (!copy_word && beat_empty(s, beat)) beat = 1 - beat;
      for (int w = 0; w < 4; w++) begin
        bit has_valid = 0;
        for (int b = 0; b < 8; b++) has_valid |= mvalid[s][beat*32+w*8+b];
        // A copy-only word: the copy filled it and no valid byte is in it
        if (copy_word) has_valid = !has_valid && cdone[s][beat];
        if (has_valid && (word < 0 || rng.chance(50))) word = w;
      end
      if (copy_word && word < 0)
        fail($sformatf("slot %0d beat %0d has no copy-only word", s, beat));
      if (word >= 0) begin
        inj_copy[s][beat] = copy_word;
        inject_flip(beat, s, word, bit_a, copy_word);
        if (steps[s][0].flips == 2) inject_flip(beat, s, word, bit_b, copy_word);
        inj[s][beat] = steps[s][0].flips;
        inj_word[s][beat] = word;
      end
      advance(s);
    end

    // Gaps
    for (int t = 0; t < n_trk; t++) if (step_ready(t, S_GAP)) advance(t);

    // A refused beat detected together with the bad words of the reads
    if (count_case && count_read_at > 0 && cycle == count_read_at + 1) begin
      if (dat_in_hold) fail("DATA in held in the simultaneous error case");
      dat_in_valid = 1;
      dat_in.op = DAT_DATA_E;
      dat_in.trk = trk_t'(COUNT_IO_SLOT);
      expect_protocol(cycle + 1);
    end

    // Refused beats beside the busy-log reads, one for each I/O read slot
    if (busy_read_at > 0 && cycle > busy_read_at && cycle <= busy_read_at + BUSY_PAIRS) begin
      if (dat_in_hold) fail("DATA in held in the busy-log case");
      dat_in_valid = 1;
      dat_in.op = DAT_DATA_E;
      dat_in.trk = trk_t'(cycle - busy_read_at - 1);
      expect_protocol(cycle + 1);
    end
  endtask

  // ---------------------------------------------------------------------
  // Checks, sampled before the rising edge
  // ---------------------------------------------------------------------
  task automatic check_cycle();
    // Events
    for (int s = 0; s < n_trk; s++) begin
      // A poisoned atomic on a line read from memory ends its write job
      // without a write, some cycles after its result reached the slot
      if (evt_wr[s] && !exp_evt_wr[s] && amo_skip[s] && wr_armed[s]) begin
        wr_armed[s]   = 0;
        amo_skip[s]   = 0;
        exp_evt_wr[s] = 1;
      end
      if (evt_wr[s] != exp_evt_wr[s]) fail($sformatf("evt_wr[%0d] is %0b", s, evt_wr[s]));
      if (exp_evt_wr[s]) wr_done[s] = 1;
      exp_evt_wr[s] = 0;
      if (evt_full[s]) begin
        if (!live[s] || !model_full(s) || full_seen[s])
          fail($sformatf("evt_full[%0d] unexpected", s));
        full_seen[s] = 1;
      end

      // A stash is cancelled once, on a poisoned line, with no beat sent
      if (evt_stash_cancel[s]) begin
        if (!live[s] || !send_armed[s] || send_op[s] != DAT_DATA_STASH || send_done[s] ||
            cancel_seen[s]) begin
          fail($sformatf("evt_stash_cancel[%0d] unexpected", s));
        end else begin
          if (!stash_poisoned(s)) fail($sformatf("slot %0d: clean stash cancelled", s));
          if (send_next[s] != 0) fail($sformatf("slot %0d: stash cancelled after a beat", s));
          if (!stash_line_ready(s))
            fail($sformatf("slot %0d: stash cancelled before its line was whole", s));
          for (int beat = 0; beat < 2; beat++) begin
            expect_read(beat, s, send_armed_at[s], cycle, "stash cancel", 1);
          end
          cancel_seen[s] = 1;
          n_stash_cancel++;
        end
      end
    end

    // Slot read data, one cycle after the request
    if (io_rd_data_valid != (io_ret >= 0)) fail("I/O read data valid at the wrong time");
    if (io_ret >= 0) begin
      check_beat(io_ret, io_ret_beat, io_rd_data, beat_mask(io_ret, io_ret_beat), "I/O read");
      if (io_rd_poison != exp_poison(io_ret, io_ret_beat)) fail("I/O read poison wrong");
      io_ret = -1;
    end
    if (amo_rd_data_valid != (amo_ret >= 0)) fail("atomic read data valid at the wrong time");
    if (amo_ret >= 0) begin
      int s = amo_ret;
      check_beat(s, amo_ret_beat, amo_rd_data, beat_mask(s, amo_ret_beat), "atomic read");
      if (amo_rd_poison != exp_poison(s, amo_ret_beat)) fail("atomic read poison wrong");
      amo_poison[s] = amo_rd_poison;
      amo_old[s] = amo_rd_data[amo_dword[s][1:0]*64+:64];
      amo_ret = -1;
    end

    if (io_rd_valid && io_rd_ready) begin
      expect_read(io_rd_beat, io_rd_owner, cycle, cycle + 1, "I/O read", 0);
      io_ret = io_rd_owner;
      io_ret_beat = io_rd_beat;
      advance(io_rd_owner);
      io_rd_owner = -1;
    end
    if (amo_rd_valid && amo_rd_ready) begin
      expect_read(amo_rd_beat, amo_rd_owner, cycle, cycle + 1, "atomic read", 0);
      amo_ret = amo_rd_owner;
      amo_ret_beat = amo_rd_beat;
      advance(amo_rd_owner);
      amo_rd_owner = -1;
    end
    if (amo_res_valid && amo_res_ready) begin
      res_pending[amo_res_owner] = 1;
      res_msg[amo_res_owner] = amo_res;
      advance(amo_res_owner);
      amo_res_owner = -1;
    end

    // DATA out
    if (out_valid && out_ready) begin
      int s = int'(out.trk);
      n_beats++;
      if (crd_out[out.dst] == 0) fail($sformatf("DATA out to agent %0d without credit", out.dst));
      else crd_out[out.dst]--;
      crd_return_at[out.dst].push_back(cycle + 1 + rng.below(10));
      if (s >= TRACKERS || !live[s]) fail($sformatf("DATA out for idle slot %0d", s));
      else if (out.op == DAT_ATOMIC_RESULT) begin
        if (!res_pending[s] || out !== res_msg[s]) fail($sformatf("atomic result of %0d wrong", s));
        res_pending[s] = 0;
        res_seen[s] = 1;
      end else if (!send_armed[s] || send_done[s] || cancel_seen[s]) begin
        fail($sformatf("DATA out for slot %0d without a send", s));
      end else if (send_op[s] == DAT_DATA_STASH) begin
        int beat = out.beat;
        if (beat != send_next[s]) fail($sformatf("slot %0d stash beat %0d out of order", s, beat));
        if (out.op != DAT_DATA_STASH || out.dst != tgt[s] || out.txn != '0 || out.acks != '0 ||
            out.src != '0 || out.dirty != 0 || out.poison != 0)
          fail($sformatf("slot %0d: DATA_STASH header wrong", s));
        if (out.addr != addr[s])
          fail($sformatf("slot %0d: DATA_STASH names line %h, want %h", s, out.addr, addr[s]));
        if (!stash_line_ready(s))
          fail($sformatf("slot %0d: DATA_STASH beat %0d before the line was whole", s, beat));
        if (stash_poisoned(s)) fail($sformatf("slot %0d: poisoned line stashed", s));
        if (beat == 0) begin
          for (int b = 0; b < 2; b++) expect_read(b, s, send_armed_at[s], cycle, "DATA_STASH", 1);
        end
        check_stash_beat(s, beat, out.data);
        send_next[s] = beat + 1;
        if (beat == 1) begin
          send_done[s] = 1;
          n_stash_sent++;
        end
      end else begin
        int beat = out.beat;
        if (beat != send_next[s]) fail($sformatf("slot %0d beat %0d out of order", s, beat));
        if (out.op != send_op[s] || out.dst != send_dst[s] || out.txn != txn[s] ||
            out.acks != send_acks[s] || out.src != '0 || out.dirty != 0 || out.addr != '0)
          fail($sformatf("slot %0d: DATA out header wrong", s));
        if (!beat_full(s, beat))
          fail($sformatf("slot %0d beat %0d sent before it was whole", s, beat));
        check_beat(s, beat, out.data, '1, "DATA out");
        expect_read(beat, s, send_armed_at[s], cycle, "DATA out", 1);
        if (out.poison != exp_poison(s, beat))
          fail($sformatf("slot %0d beat %0d: poison %0b", s, beat, out.poison));
        if (check_cut_latency && lr_cycle[s][beat] >= 0 && cycle != lr_cycle[s][beat] + CUT_LATENCY)
          fail($sformatf(
               "memory beat %0d took %0d cycles to DATA out", beat, cycle - lr_cycle[s][beat]));
        if (lr_cycle[s][beat] >= 0 && cycle == lr_cycle[s][beat] + CUT_LATENCY) n_cut++;
        send_next[s] = beat + 1;
        if (beat == 1) send_done[s] = 1;
      end
    end

    // Line writes
    if (lw_valid && lw_ready) begin
      int s = int'(lw.trk);
      n_lw++;
      if (s >= TRACKERS || !live[s] || !wr_armed[s]) fail($sformatf("line write for slot %0d", s));
      else begin
        bit cond = (wr_cond[s] == WR_FULL) ? model_full(
            s
        ) : (wr_cond[s] == WR_IO) ? io_loaded[s] : alu_done[s];
        if (!cond) fail($sformatf("slot %0d written before its condition", s));
        if (wr_cond[s] == WR_ALU && amo_skip[s])
          fail($sformatf("slot %0d: poisoned atomic on a line from memory written", s));
        if (lw.addr != line_byte_addr(addr[s])) fail($sformatf("slot %0d: write address", s));
        for (int b = 0; b < 2; b++) expect_read(b, s, wr_armed_at[s], cycle, "line write", 0);
        if (stash_rd[s] && cdone[s][0] && cdone[s][1]) n_copy_first++;
        if (stash_rd[s] && !cdone[s][0] && !cdone[s][1]) n_write_first++;
        for (int beat = 0; beat < 2; beat++) begin
          logic [31:0] firm = beat_mask(s, beat);
          for (int b = 0; b < n_beat_bytes; b++) if (late[s][beat*32+b]) firm[b] = 0;
          if ((lw.strb[beat*32+:32] & ~beat_mask(
                  s, beat
              )) != '0 || (firm & ~lw.strb[beat*32+:32]) != '0)
            fail($sformatf("slot %0d beat %0d: strobes %h", s, beat, lw.strb[beat*32+:32]));
          if ((lw.strb[beat*32+:32] & ~firm) != '0) n_late++;
          check_beat(s, beat, lw.data[beat*256+:256], lw.strb[beat*32+:32], "line write");
          if (!late_poison[s][beat] && lw.poison[beat] != exp_poison(s, beat))
            fail($sformatf("slot %0d beat %0d: write poison %0b", s, beat, lw.poison[beat]));
        end
        wr_armed[s]   = 0;
        exp_evt_wr[s] = 1;
      end
    end

    // Error counts
    for (int k = 0; k < ERR_TYPES; k++) begin
      cnt_total[k] += int'(err_cnt[k]);
      if (!(k inside {ERR_CORRECTED, ERR_UNCORR, ERR_PROTOCOL}) && err_cnt[k] != 0)
        fail($sformatf("error count of type %0d is %0d", k, err_cnt[k]));
    end
    if (count_case && count_read_at > 0 && cycle == count_read_at + 2) begin
      // Beat 0 of one slot has two corrected words; beat 1 of the other has
      // a corrected and an uncorrectable word
      if (err_cnt[ERR_CORRECTED] != 3 || err_cnt[ERR_UNCORR] != 1 || err_cnt[ERR_PROTOCOL] != 1)
        fail($sformatf(
             "simultaneous errors counted as %0d corrected, %0d uncorrectable, %0d protocol",
             err_cnt[ERR_CORRECTED],
             err_cnt[ERR_UNCORR],
             err_cnt[ERR_PROTOCOL]
             ));
      count_checked = 1;
    end
    if (pair_at > 0 && cycle == pair_at + 1 && err_cnt[ERR_PROTOCOL] != 2)
      fail($sformatf("dropped and refused beats of one cycle counted as %0d protocol errors",
                     err_cnt[ERR_PROTOCOL]));
    if (err.valid) n_detail[err.kind]++;

    // Error log
    check_counts();
    check_detail();
    settle_port_reads(0);

    // Waits and ends
    for (int s = 0; s < n_trk; s++) begin
      if (!live[s] || steps[s].size() == 0 || ready_at[s] > cycle) continue;
      case (steps[s][0].kind)
        S_WAIT_FULL: if (full_seen[s]) advance(s);
        S_WAIT_SENT: if (send_done[s] || cancel_seen[s]) advance(s);
        S_WAIT_WR: if (wr_done[s]) advance(s);
        S_WAIT_RES: if (res_seen[s]) advance(s);
        S_END: begin
          // The slot's last event must be out before it is reused
          if (!model_full(s) || full_seen[s]) begin
            live[s] = 0;
            dat_expect[s] = 0;
            lives_done++;
          end
        end
        default: ;
      endcase
      if (live[s] && cycle - started_at[s] > DEADLINE) begin
        fail($sformatf("slot %0d (%s) stuck at step %s", s, kind[s].name(), steps[s][0].kind.name()
             ));
        live[s] = 0;
      end
    end

  endtask

  function automatic int live_count();
    int count = 0;
    for (int s = 0; s < n_trk; s++) count += live[s];
    return count;
  endfunction

  // ---------------------------------------------------------------------
  // Test phases, advanced once a cycle
  // ---------------------------------------------------------------------
  typedef enum int {
    P_IDLE,
    P_CUT,  // cut-through at zero load
    P_HOL,  // a destination without credits holds up no other slot
    P_HOL_RELEASE,
    P_COUNT,  // simultaneous errors counted
    P_STASH,  // stashes to a target without credits, and the other cases
    P_STASH_RELEASE,
    P_FLOOD,  // memory and DATA in beats for bank 0 at the ports' full rate
    P_IO_ORDER,  // owner beats under I/O writes that wait behind memory beats
    P_RANDOM,
    P_DRAIN,
    P_DROP,  // write-back beats dropped a cycle after the port took them
    P_BUSY,  // bad reads close together, so detail entries are held
    P_DONE
  } phase_e;

  phase_e phase;
  int     phase_cycles;
  int     cut_round;
  int     drop_round;
  int     reset_at;
  int     reset_left;
  int     reset_wait;

  // Every slot at once: reads from memory, write-backs and one-beat I/O
  // writes, all into beat 0 first. Both sources then offer a bank 0 beat in
  // every cycle that their ports are open, beside an I/O beat every second
  // cycle, which is twice what the bank's write stage takes.
  int flood_at;
  int flood_lr;
  int flood_dat;
  int flood_io;
  int flood_lr_held;
  int flood_dat_held;

  task automatic start_flood_lives();
    step_t st;
    for (int s = 0; s < n_trk; s++) begin
      kind_e k = (s % 4 == 3) ? K_IO_WR : (s % 4 == 1) ? K_PUTX : K_READ;
      start_life(s, k);
      steps[s].delete();
      steps[s].push_back(mk(S_ALLOC));
      st = mk(S_ACT);
      st.wr = (k == K_IO_WR) ? WR_IO : (k == K_PUTX) ? WR_FULL : WR_NONE;
      st.send = (k == K_READ);
      steps[s].push_back(st);
      if (k == K_IO_WR) begin
        st = mk(S_IO_WR);
        st.strb = random_strb();
        st.poison = 0;
        st.last = 1;
        steps[s].push_back(st);
      end else begin
        for (int beat = 0; beat < 2; beat++) begin
          st = mk((k == K_PUTX) ? S_DAT : S_LR);
          st.beat = 1'(beat);
          steps[s].push_back(st);
        end
      end
      steps[s].push_back(mk((k == K_READ) ? S_WAIT_SENT : S_WAIT_WR));
      steps[s].push_back(mk(S_END));
    end
    flood_hold = 1;
    flood_beat0 = 1;
    flood_lr = 0;
    flood_dat = 0;
    flood_io = 0;
  endtask

  function automatic bit flood_set_up();
    for (int s = 0; s < n_trk; s++) begin
      if (live[s] && !(steps[s].size() > 0 && (steps[s][0].kind inside {S_LR, S_DAT, S_IO_WR})))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit flood_beat0_left();
    for (int s = 0; s < n_trk; s++) begin
      if (live[s] && steps[s].size() > 0 && (steps[s][0].kind inside {S_LR, S_DAT}) &&
          !steps[s][0].beat)
        return 1;
    end
    return 0;
  endfunction

  // Half the slots read both beats from memory, which takes bank 0 ahead of
  // the I/O queue. The others take a strobed I/O write to beat 0 and then
  // the owner's beats a cycle later, which must still merge below it.
  task automatic start_io_order_lives();
    step_t st;
    for (int s = 0; s < n_trk; s++) begin
      bit io = (s % 2 == 1);
      start_life(s, io ? K_IO_MERGE : K_READ);
      steps[s].delete();
      steps[s].push_back(mk(S_ALLOC));
      st = mk(S_ACT);
      st.send = !io;
      steps[s].push_back(st);
      if (io) begin
        st = mk(S_IO_WR);
        st.beat = 0;
        st.strb = random_strb() | strb_t'(1);
        st.poison = 0;
        st.last = 1;
        steps[s].push_back(st);
        for (int beat = 0; beat < 2; beat++) begin
          st = mk(S_DAT, (beat == 0) ? 1 : 0);
          st.beat = 1'(beat);
          st.poison = 0;
          steps[s].push_back(st);
        end
        st = mk(S_ACT);
        st.wr = WR_FULL;
        steps[s].push_back(st);
        steps[s].push_back(mk(S_WAIT_WR));
      end else begin
        for (int beat = 0; beat < 2; beat++) begin
          st = mk(S_LR);
          st.beat = 1'(beat);
          st.poison = 0;
          steps[s].push_back(st);
        end
        steps[s].push_back(mk(S_WAIT_SENT));
      end
      steps[s].push_back(mk(S_END));
    end
    flood_hold = 1;
  endtask

  // Write-backs and owner data merged under I/O writes, whose beats the
  // port takes and the trackers may drop in the next cycle
  task automatic start_drop_lives();
    for (int s = 0; s < 12; s++) start_life(s, (s % 2 == 0) ? K_PUTX : K_IO_MERGE);
  endtask

  task automatic start_cut_life();
    int s = cut_round * 3 % TRACKERS;
    int beat = 0;
    start_life(s, K_READ);
    // An agent that holds two credits, so both beats can go at once
    for (int a = 1; a < n_agents; a++) if (crd_out[a] >= 2) dst[s] = agent_t'(a);
    for (int j = 0; j < steps[s].size(); j++) begin
      if (steps[s][j].kind == S_LR) begin
        steps[s][j].gap  = 0;
        steps[s][j].beat = 1'(beat);
        beat++;
      end
      if (steps[s][j].kind == S_ACT) steps[s][j].wr = WR_NONE;
      if (steps[s][j].kind == S_WAIT_WR) steps[s][j].kind = S_GAP;
    end
  endtask

  // Two settled slots read in one cycle: an I/O read of beat 0 and an
  // atomic read of beat 1, both with bad words
  task automatic start_count_lives();
    step_t st;
    start_life(COUNT_IO_SLOT, K_IO_RD);
    start_life(COUNT_AMO_SLOT, K_ATOMIC);
    // Keep the atomic result away from the stash phase's agent
    dst[COUNT_AMO_SLOT] = agent_t'(1);
    amo_upper[COUNT_AMO_SLOT] = 1;
    steps[COUNT_IO_SLOT].delete();
    steps[COUNT_AMO_SLOT].delete();
    for (int i = 0; i < 2; i++) begin
      int s = i ? COUNT_AMO_SLOT : COUNT_IO_SLOT;
      steps[s].push_back(mk(S_ALLOC));
      st = mk(S_ACT);
      st.wr = i ? WR_ALU : WR_NONE;
      st.mem_rd = 1;
      steps[s].push_back(st);
      for (int beat = 0; beat < 2; beat++) begin
        st = mk(S_LR, 1);
        st.beat = 1'(beat);
        st.poison = 0;
        steps[s].push_back(st);
      end
      steps[s].push_back(mk(S_WAIT_FULL));
    end
    for (int beat = 0; beat < 2; beat++) begin
      st = mk(S_IO_RD, 1000);
      st.beat = 1'(beat);
      steps[COUNT_IO_SLOT].push_back(st);
    end
    steps[COUNT_IO_SLOT].push_back(mk(S_END));
    steps[COUNT_AMO_SLOT].push_back(mk(S_AMO_RD, 1000));
    steps[COUNT_AMO_SLOT].push_back(mk(S_AMO_WR, 3));
    steps[COUNT_AMO_SLOT].push_back(mk(S_AMO_RES));
    steps[COUNT_AMO_SLOT].push_back(mk(S_WAIT_WR));
    steps[COUNT_AMO_SLOT].push_back(mk(S_WAIT_RES));
    steps[COUNT_AMO_SLOT].push_back(mk(S_END));
    count_read_at = 0;
  endtask

  task automatic count_inject();
    int a = COUNT_IO_SLOT;
    int b = COUNT_AMO_SLOT;
    int bit_a = int'(rng.below(72));
    int bit_b = (bit_a + 1 + int'(rng.below(71))) % 72;
    inject_flip(0, a, 0, int'(rng.below(72)), 0);
    inject_flip(0, a, 1, int'(rng.below(72)), 0);
    inj[a][0] = 1;
    inj_word[a][0] = 0;
    inject_flip(1, b, 0, int'(rng.below(72)), 0);
    inject_flip(1, b, 3, bit_a, 0);
    inject_flip(1, b, 3, bit_b, 0);
    inj[b][1] = 2;
    inj_word[b][1] = 3;
    count_read_at = cycle + 3;
    ready_at[a]   = count_read_at;
    ready_at[b]   = count_read_at;
  endtask

  // I/O reads of beat 0 and atomics that read beat 1, filled from memory
  task automatic start_busy_lives();
    step_t st;
    for (int s = 0; s < 2 * BUSY_PAIRS; s++) begin
      bit atomic = (s >= BUSY_PAIRS);
      start_life(s, atomic ? K_ATOMIC : K_IO_RD);
      steps[s].delete();
      steps[s].push_back(mk(S_ALLOC));
      st = mk(S_ACT);
      st.wr = atomic ? WR_ALU : WR_NONE;
      st.mem_rd = 1;
      steps[s].push_back(st);
      for (int beat = 0; beat < 2; beat++) begin
        st = mk(S_LR, 1);
        st.beat = 1'(beat);
        st.poison = 0;
        steps[s].push_back(st);
      end
      steps[s].push_back(mk(S_WAIT_FULL));
      if (atomic) begin
        amo_upper[s] = 1;
        steps[s].push_back(mk(S_AMO_RD, 1000));
        steps[s].push_back(mk(S_AMO_WR, 3));
        steps[s].push_back(mk(S_AMO_RES));
        steps[s].push_back(mk(S_WAIT_WR));
        steps[s].push_back(mk(S_WAIT_RES));
      end else begin
        st = mk(S_IO_RD, 1000);
        st.beat = 0;
        steps[s].push_back(st);
        st = mk(S_IO_RD, 10);
        st.beat = 1;
        steps[s].push_back(st);
      end
      steps[s].push_back(mk(S_END));
    end
    busy_read_at = 0;
  endtask

  function automatic bit busy_settled();
    for (int s = 0; s < 2 * BUSY_PAIRS; s++) begin
      if (!live[s] || steps[s].size() == 0 || !(steps[s][0].kind inside {S_IO_RD, S_AMO_RD}))
        return 0;
    end
    return 1;
  endfunction

  // One or two flips in a word of each slot's read beat. Pair i reads both
  // banks in cycle i, and the refused beats land their counts beside them.
  task automatic busy_inject();
    for (int s = 0; s < 2 * BUSY_PAIRS; s++) begin
      int beat = (s >= BUSY_PAIRS) ? 1 : 0;
      int word = int'(rng.below(4));
      int bit_a = int'(rng.below(72));
      int bit_b = (bit_a + 1 + int'(rng.below(71))) % 72;
      int flips = rng.chance(50) ? 2 : 1;
      inject_flip(beat, s, word, bit_a, 0);
      if (flips == 2) inject_flip(beat, s, word, bit_b, 0);
      inj[s][beat] = flips;
      inj_word[s][beat] = word;
      ready_at[s] = cycle + 3 + s % BUSY_PAIRS;
    end
    busy_read_at = cycle + 3;
  endtask

  // Directed stashes. Agent STASH_HOLD grants no credit until the phase
  // releases it; agent 1 has credits.
  localparam int STASH_SENDS = 6;
  localparam int STASH_CANCELS = 4;
  int stash_hold_agent;
  bit stash_started;

  task automatic start_stash_life(int s, kind_e k, int to);
    start_life(s, k);
    steps[s].delete();
    steps[s].push_back(mk(S_ALLOC));
    tgt[s] = agent_t'(to);
    dst[s] = agent_t'(to);
  endtask

  // A flip in a word that holds copy bytes alone, before the stash reads it.
  // It waits for the memory write, which does not judge copy words, so the
  // stash's own read is the only one that meets it.
  task automatic insert_copy_inject(int s, int beat, int flips);
    step_t st = mk(S_INJECT, 12);
    st.beat = 1'(beat);
    st.flips = flips;
    st.copy_word = 1;
    steps[s][steps[s].size()-2] = mk(S_WAIT_WR);
    steps[s][steps[s].size()-1] = st;
    steps[s].push_back(mk(S_WAIT_SENT));
  endtask

  task automatic start_stash_lives();
    int x = stash_hold_agent;
    io_narrow = 1;
    // Clean copy read, a double flip in a copy word, a single one
    for (int s = 0; s < 3; s++) begin
      start_stash_life(s, K_STASH_PART, x);
      build_stash_part(s, 0, 0, 0);
    end
    insert_copy_inject(1, 1, 2);
    insert_copy_inject(2, 0, 1);
    // Agent 1: reads, a full-line stash, poisoned and failed copy reads,
    // poisoned and clean owner data, and copies after and before the
    // memory write
    for (int s = 3; s < 5; s++) begin
      start_life(s, K_READ);
      dst[s] = agent_t'(1);
    end
    start_stash_life(5, K_STASH_FULL, 1);
    build_stash_full(5, 1, 0);
    start_stash_life(6, K_STASH_PART, 1);
    build_stash_part(6, 0, 0, 1);
    start_stash_life(7, K_STASH_PART, 1);
    build_stash_part(7, 2, 1, 0);
    start_stash_life(8, K_STASH_MERGE, 1);
    build_stash_merge(8, 0, 1, 0);
    start_stash_life(9, K_STASH_MERGE, 1);
    build_stash_merge(9, 1, 0, 0);
    start_stash_life(10, K_STASH_PART, 1);
    build_stash_part(10, 1, 0, 0);
    start_stash_life(11, K_STASH_PART, 1);
    build_stash_part(11, 2, 0, 0);
    for (int s = 0; s < 12; s++) begin
      if (s < 3 || s > 4) steps[s].push_back(mk(S_END));
    end
    io_narrow = 0;
    stash_sent_at = n_stash_sent;
    stash_cancel_at = n_stash_cancel;
  endtask

  task automatic sequencer();
    phase_cycles++;
    case (phase)
      P_IDLE: begin
        if (phase_cycles == 20) begin
          phase = P_CUT;
          phase_cycles = 0;
          cut_round = 0;
          check_cut_latency = 1;
          start_cut_life();
        end
      end
      P_CUT: begin
        if (live_count() == 0 && phase_cycles > 20) begin
          cut_round++;
          phase_cycles = 0;
          if (cut_round < 4) start_cut_life();
          else begin
            check_cut_latency = 0;
            if (n_cut != 8)
              fail($sformatf("%0d of 8 memory beats cut through at zero load", n_cut));
            // Agent 0 has granted nothing since reset
            for (int s = 0; s < n_hol; s++) begin
              start_life(s, K_READ);
              dst[s] = agent_t'((s == 0) ? 0 : 1);
            end
            phase = P_HOL;
          end
        end else if (phase_cycles > 200) begin
          fail("zero-load read did not finish");
          phase_cycles = 0;
        end
      end
      P_HOL: begin
        if (phase_cycles == 400) begin
          if (!send_done[1] || !send_done[5] || live[1] || live[5])
            fail("a send waited behind another");
          if (!live[0] || send_next[0] != 0) fail("a send went out without credit");
          agent_off[0] = 0;
          phase = P_HOL_RELEASE;
          phase_cycles = 0;
        end
      end
      P_HOL_RELEASE: begin
        if (live_count() == 0 || phase_cycles > 400) begin
          phase = P_COUNT;
          phase_cycles = 0;
          count_case = 1;
          start_count_lives();
        end
      end
      P_COUNT: begin
        if (count_read_at == 0 && steps[COUNT_IO_SLOT].size() > 0 &&
            steps[COUNT_AMO_SLOT].size() > 0 && steps[COUNT_IO_SLOT][0].kind == S_IO_RD &&
            steps[COUNT_AMO_SLOT][0].kind == S_AMO_RD) begin
          count_inject();
        end
        if ((live_count() == 0 && phase_cycles > 20) || phase_cycles > 1000) begin
          if (!count_checked) fail("simultaneous error case did not run");
          count_case = 0;
          phase = P_STASH;
          phase_cycles = 0;
          stash_started = 0;
        end
      end
      P_STASH: begin
        // The I/O read of the error case may still be waiting
        if (!stash_started) begin
          if (live_count() == 0) begin
            start_stash_lives();
            stash_started = 1;
            phase_cycles  = 0;
          end else if (phase_cycles > 2000) begin
            fail("the slots did not empty before the directed stashes");
            phase_cycles = 0;
          end
        end else if (phase_cycles == 600) begin
          for (int s = 3; s < 12; s++) begin
            if (live[s]) fail($sformatf("slot %0d waited behind a stash without credit", s));
          end
          for (int s = 0; s < 3; s++) begin
            if (!live[s] || send_next[s] != 0 || send_done[s])
              fail($sformatf("slot %0d: stash went out without credit", s));
            if (!wr_done[s]) fail($sformatf("slot %0d: memory write waited for the stash", s));
          end
          agent_off[stash_hold_agent] = 0;
          phase = P_STASH_RELEASE;
          phase_cycles = 0;
        end
      end
      P_STASH_RELEASE: begin
        if ((live_count() == 0 && phase_cycles > 20) || phase_cycles > 1000) begin
          if (live_count() != 0) fail("directed stashes did not finish");
          if (n_stash_sent - stash_sent_at != STASH_SENDS ||
              n_stash_cancel - stash_cancel_at != STASH_CANCELS)
            fail($sformatf(
                 "directed stashes: %0d sent, %0d cancelled, expected %0d and %0d",
                 n_stash_sent - stash_sent_at,
                 n_stash_cancel - stash_cancel_at,
                 STASH_SENDS,
                 STASH_CANCELS
                 ));
          phase = P_FLOOD;
          phase_cycles = 0;
          pct_out_stall = 0;
          pct_lw_stall = 0;
          start_flood_lives();
        end
      end
      P_FLOOD: begin
        if (flood_hold && flood_set_up()) begin
          flood_hold = 0;
          flood_at = cycle;
          flood_lr_held = n_lr_held;
          flood_dat_held = n_dat_held;
        end else if (!flood_hold && flood_beat0 && !flood_beat0_left()) begin
          flood_beat0 = 0;
          $display("data: flood, %0d memory, %0d DATA in and %0d I/O beats for bank 0 in %0d cycles",
                   flood_lr, flood_dat, flood_io, cycle - flood_at);
          $display("data: flood, R held %0d cycles, DATA in held %0d cycles",
                   n_lr_held - flood_lr_held, n_dat_held - flood_dat_held);
          if (n_lr_held == flood_lr_held || n_dat_held == flood_dat_held)
            fail("the flood never held R or DATA in");
        end
        if (!flood_hold && !flood_beat0 && live_count() == 0) begin
          phase = P_IO_ORDER;
          phase_cycles = 0;
          start_io_order_lives();
        end else if (phase_cycles > 4000) begin
          for (int t = 0; t < n_trk; t++) begin
            if (live[t] && steps[t].size() > 0) begin
              fail($sformatf("flood: slot %0d (%s) stuck before %s", t, kind[t].name(),
                             steps[t][0].kind.name()));
              break;
            end
          end
          fail("the flood did not finish");
          flood_hold = 0;
          flood_beat0 = 0;
          phase = P_DONE;
        end
      end
      P_IO_ORDER: begin
        if (flood_hold && flood_set_up()) flood_hold = 0;
        if (!flood_hold && live_count() == 0) begin
          $display("data: I/O order, %0d owner beats came before their slot's I/O data was in",
                   n_io_order);
          if (n_io_order == 0) fail("no owner beat came while its I/O write waited");
          phase = P_RANDOM;
          phase_cycles = 0;
          traffic_on = 1;
          reset_at = LIVES / 2 + int'(rng.below(LIVES / 4));
        end else if (phase_cycles > 4000) begin
          fail("the I/O order case did not finish");
          flood_hold = 0;
          phase = P_DONE;
        end
      end
      P_RANDOM: begin
        case (lives_started * 5 / LIVES)
          0: begin
            pct_out_stall = 10;
            pct_lw_stall = 10;
            max_live = TRACKERS;
            pct_start = 25;
          end
          1: begin
            pct_out_stall = 60;
            pct_lw_stall = 50;
            max_live = TRACKERS;
            pct_start = 25;
          end
          2: begin
            pct_out_stall = 0;
            pct_lw_stall = 0;
            max_live = TRACKERS;
            pct_start = 80;
          end
          3: begin
            pct_out_stall = 20;
            pct_lw_stall = 70;
            max_live = 8;
            pct_start = 25;
          end
          default: begin
            pct_out_stall = 30;
            pct_lw_stall = 30;
            max_live = TRACKERS;
            pct_start = 50;
          end
        endcase
        // Every lifetime that can take a flip takes one just before the
        // reset. The reset is asserted in the cycle that counts a bad read,
        // so its detail is still in the unit.
        inject_pct = (reset_at >= 0 && lives_started + n_trk >= reset_at) ? 100 : 25;
        if (reset_at >= 0 && lives_started >= reset_at) begin
          reset_wait++;
          if (bank_counted_at == cycle || reset_wait > 500) begin
            reset_left = 2 + int'(rng.below(3));
            reset_at   = -1;
            n_resets++;
          end
        end
        if (lives_started >= LIVES) begin
          phase = P_DRAIN;
          phase_cycles = 0;
          traffic_on = 0;
          for (int a = 0; a < n_agents; a++) crd_hold[a] = 0;
          pct_out_stall = 10;
          pct_lw_stall  = 10;
        end
      end
      P_DRAIN: begin
        if ((live_count() == 0 && phase_cycles > 50) || phase_cycles > DEADLINE) begin
          phase = P_DROP;
          phase_cycles = 0;
          drop_round = 0;
          drop_on = 1;
          start_drop_lives();
        end
      end
      P_DROP: begin
        if (live_count() == 0 && phase_cycles > 20) begin
          drop_round++;
          phase_cycles = 0;
          if (drop_round < 4) start_drop_lives();
          else begin
            drop_on = 0;
            phase   = P_BUSY;
            start_busy_lives();
          end
        end else if (phase_cycles > 2000) begin
          fail("write-backs with dropped beats did not finish");
          drop_on = 0;
          phase   = P_DONE;
        end
      end
      P_BUSY: begin
        if (busy_read_at == 0 && busy_settled()) busy_inject();
        if ((live_count() == 0 && phase_cycles > 20) || phase_cycles > 2000) begin
          if (busy_read_at == 0) fail("the busy-log reads never ran");
          if (live_count() != 0) fail("the busy-log lives did not finish");
          phase = P_DONE;
        end
      end
      default: ;
    endcase
  endtask

  // Inputs offered during reset, none of which may be taken
  task automatic reset_cycle();
    alloc_valid = 1;
    lr_valid = 1;
    dat_in_valid = 1;
    io_wr_valid = 1;
    amo_wr_valid = 1;
    io_rd_valid = 1;
    amo_rd_valid = 1;
    amo_res_valid = 1;
    act.valid = 1;
    dat_drop = 1;
    lr_open_next = 1;
    #4;
    if (io_rd_ready || amo_rd_ready || amo_res_ready) fail("a read port is ready in reset");
    @(posedge clk);
    #1;
    if (out_valid || lw_valid || evt_full != '0 || evt_wr != '0 || err.valid || err_cnt != '0 ||
        io_rd_data_valid || amo_rd_data_valid)
      fail("output valid in reset");
  endtask

  initial begin
    longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    errors = 0;
    cycle = 0;
    traffic_on = 0;
    drop_on = 0;
    check_cut_latency = 0;
    pct_out_stall = 0;
    pct_lw_stall = 0;
    pct_start = 25;
    max_live = TRACKERS;
    last_bad_cycle = 0;
    inject_pct = 25;
    busy_read_at = 0;
    first_pending = 0;
    for (int source = 0; source < 3; source++) last_logged[source] = -1;
    for (int s = 0; s < n_trk; s++) begin
      life[s] = 0;
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < 4; w++) begin
          flip_mask[b][s][w] = '0;
          flip_life[b][s][w] = -1;
          flip_at[b][s][w]   = 0;
          flip_copy[b][s][w] = 0;
        end
      end
    end
    phase = P_IDLE;
    phase_cycles = 0;
    flood_hold = 0;
    flood_beat0 = 0;
    n_lr_held = 0;
    n_dat_held = 0;
    lr_open_next = 1;
    reset_at = -1;
    reset_wait = 0;
    bank_counted_at = -1;
    stash_hold_agent = n_agents - 1;
    io_narrow = 0;
    for (int a = 0; a < n_agents; a++) agent_off[a] = (a == 0) || (a == stash_hold_agent);
    for (int s = 0; s < n_trk; s++) dat_expect[s] = 0;
    model_reset();
    reset_left = 3;

    while (phase != P_DONE) begin
      @(negedge clk);
      cycle++;
      if (reset_left > 0) begin
        if (rst_n !== 1'b0) log_reset();
        rst_n = 0;
        reset_cycle();
        reset_left--;
        if (reset_left == 0) begin
          model_reset();
          rst_n = 1;
        end
      end else begin
        drive();
        #4;
        check_cycle();
        sequencer();
        watch_banks();
        // The mid-traffic reset takes effect at this cycle's edge, after
        // every output of the cycle was checked
        if (reset_left > 0) begin
          log_reset();
          rst_n = 0;
        end
      end
    end
    settle_log();
    settle_port_reads(1);

    for (int s = 0; s < n_trk; s++) begin
      if (live[s]) fail($sformatf("slot %0d (%s) never finished", s, kind[s].name()));
    end
    if (n_corr == 0 || n_unc == 0) fail("corrected or uncorrectable errors never logged");
    if (n_events_before_reset == 0)
      fail("no bad word was counted in the 500 cycles before the reset");
    if (n_lost_bank == 0) fail("the reset in mid-traffic cut off no bank read's detail");
    foreach (log_events[i]) begin
      if (busy_read_at > 0 && log_events[i].counted_at >= busy_read_at &&
          log_events[i].counted_at <= busy_read_at + BUSY_PAIRS + COUNT_LATENCY) begin
        busy_events++;
        busy_held += log_events[i].held;
        busy_dropped += (log_events[i].state == EV_DROPPED);
      end
    end
    if (busy_held == 0) fail("no event of the busy-log case met a held detail entry");
    if (busy_dropped == 0) fail("no event of the busy-log case was dropped");
    if (n_resets == 0) fail("no reset in mid-traffic");
    if (n_drop == 0 || n_drop_pair == 0)
      fail($sformatf("%0d beats dropped after the port, %0d beside a refused beat", n_drop,
                     n_drop_pair));
    if (n_stash_sent == 0 || n_stash_cancel == 0) fail("stashes never sent or never cancelled");
    if (n_amo_skip == 0 || n_amo_kept == 0)
      fail($sformatf("poisoned atomics: %0d on lines from memory, %0d on dirty lines", n_amo_skip,
                     n_amo_kept));
    if (n_copy_first == 0 || n_write_first == 0 || n_copy_merge == 0)
      fail($sformatf(
           "copy read before the memory write %0d times, after it %0d, under I/O data %0d",
           n_copy_first,
           n_write_first,
           n_copy_merge
           ));
    if (n_ahead_drop == 0) fail("no line read ahead was dropped");
    for (int k = 0; k < ERR_TYPES; k++) begin
      if (cnt_total[k] < n_detail[k])
        fail($sformatf("type %0d: %0d counted, %0d logged", k, cnt_total[k], n_detail[k]));
    end

    $display("data: seed %0d, %0d lifetimes, %0d DATA out beats (%0d cut through), %0d line writes",
             seed, lives_done, n_beats, n_cut, n_lw);
    $display("data: %0d flipped bits, %0d corrected and %0d uncorrectable logged, %0d resets",
             n_flips, n_corr, n_unc, n_resets);
    $display("data: %0d bank 0, %0d bank 1 and %0d DATA in events; %0d logged, %0d dropped",
             n_events[0], n_events[1], n_events[SRC_DATA_IN], n_logged, n_dropped);
    $display("data: %0d events met a held entry, longest wait for a detail %0d cycles", n_held,
             max_detail_wait);
    $display("data: at the reset, %0d events counted in the 500 cycles before, %0d details lost",
             n_events_before_reset, n_lost);
    $display("data: at the reset, %0d details of bank reads lost", n_lost_bank);
    $display("data: at the reset, %0d flipped words live, %0d reads and %0d beats not yet counted",
             n_flips_at_reset, n_reads_lost, n_count_lost);
    $display("data: %0d reads met only flips of an earlier life of the slot", n_stale_reads);
    $display("data: busy-log case, %0d events, %0d met a held entry, %0d dropped", busy_events,
             busy_held, busy_dropped);
    $display("data: %0d line writes took a racing beat", n_late);
    $display("data: %0d beats dropped after the port, %0d beside a refused beat", n_drop,
             n_drop_pair);
    $display("data: %0d stashes sent, %0d cancelled; copy before the memory write %0d, after %0d",
             n_stash_sent, n_stash_cancel, n_copy_first, n_write_first);
    $display("data: %0d lines read ahead dropped", n_ahead_drop);
    $display("data: poisoned atomics, %0d skipped on lines from memory, %0d dirty lines written",
             n_amo_skip, n_amo_kept);
    $display("data: counted %0d corrected, %0d uncorrectable and %0d protocol errors",
             cnt_total[ERR_CORRECTED], cnt_total[ERR_UNCORR], cnt_total[ERR_PROTOCOL]);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
