// Testbench reach into the home's SRAM macro models: read and write strobes
// of the directory-cache data and data-buffer macros and of the tag RAMs,
// bit flips through the models' flip_bit hook, row peeks, the
// directory-cache pipeline's D1 hold and D0's offers, and the interrupt pin.
// Only this file names instance paths inside the design.

`define HN_TAG_RAM(copy) tb_top.u_dut.u_dcache.u_tags.copy
`ifdef PVH_REDUCED
`define HN_DCD_MACRO(b) tb_top.u_dut.u_dcache.u_data.g_bank[b].u_ram.g_macro.g_col[0].g_64.u_macro
`define HN_TAG_MACRO(copy, bank, c) `HN_TAG_RAM(copy).g_macro.g_bank[bank].g_col[c].g_32.u_macro
`define HN_DBUF_MACRO(b, c) tb_top.u_dut.u_data.g_bank[b].u_bank.u_ram.g_macro.g_bank[0].g_col[c].g_32.u_macro
`else
`define HN_DCD_MACRO(b) tb_top.u_dut.u_dcache.u_data.g_bank[b].u_ram.g_macro.g_col[0].g_256.u_macro
`define HN_TAG_MACRO(copy, bank, c) `HN_TAG_RAM(copy).g_macro.g_bank[bank].g_col[c].g_64.u_macro
`define HN_DBUF_MACRO(b, c) tb_top.u_dut.u_data.g_bank[b].u_bank.u_ram.g_macro.g_bank[0].g_col[c].g_64.u_macro
`endif

interface hn_sram_if (
    input logic clk
);
  import pvh_pkg::*;

  // RAM kinds
  localparam int KIND_DCD = 0;  // directory-cache data, one macro per bank
  localparam int KIND_TAG = 1;  // tag copies A and B
  localparam int KIND_DBUF = 2;  // data-buffer banks, one per beat
  localparam int KINDS = 3;

  // Wrapper widths, and the macro column width the wrapper packs them in
  localparam int DCD_W = DWORD_W;
  localparam int TAG_ROW_W = WAYS * TAG_CW_W;
  localparam int DBUF_W = BEAT_W + 4 * 8;
`ifdef PVH_REDUCED
  localparam int DCD_ROWS = PNR_SETS * WORDS_PER_BLOCK / 2;  // one set parity a bank
  localparam int TAG_ROWS = PNR_SETS;
  localparam int TAG_BANK_ROWS = 32;
  localparam int DBUF_ROWS = PNR_TRACKERS;
  localparam int COL_W = 46;
  localparam int COLS = 7;
`else
  localparam int DCD_ROWS = FULL_SETS * WORDS_PER_BLOCK / 2;
  localparam int TAG_ROWS = FULL_SETS;
  localparam int TAG_BANK_ROWS = 64;
  localparam int DBUF_ROWS = FULL_TRACKERS;
  localparam int COL_W = 64;
  localparam int COLS = 5;
`endif
  localparam int ROW_MAX = 336;  // at least COLS * COL_W in either build

  typedef logic [ROW_MAX-1:0] row_t;

  // Strobes and addresses of the cycle in progress, for the edge to come
  logic [DATA_BANKS-1:0] dcd_rd;
  logic [DATA_BANKS-1:0] dcd_wr;
  int unsigned dcd_addr[DATA_BANKS];
  logic [1:0] tag_rd;
  logic [1:0] tag_wr;
  int unsigned tag_raddr[2];
  int unsigned tag_waddr[2];
  logic [1:0] dbuf_rd;
  logic [1:0] dbuf_wr;
  int unsigned dbuf_raddr[2];
  int unsigned dbuf_waddr[2];

  logic irq;

  // A pass waits in D1, and whether a D3 write to a full buffer holds it
  logic d1_hold;
  logic d1_hold_write;

  // A scrub pass offered to D0 and taken, and a tracker pass offered
  logic scrub_offer;
  logic scrub_take;
  logic pass_offer;

  // Pipeline and line-write rates of the eviction mixes: passes entering
  // D0, PUTX trackers held and allocated (one tracker a data-buffer row), ready line-write slots, pushes,
  // pushes held by a full FIFO, and W beats
  logic pass_fire;
  int unsigned putx_live;
  int unsigned putx_alloc;
  int unsigned lw_ready;
  logic lw_push;
  logic lw_blocked;
  logic w_beat;

  // Data-buffer read port per bank: a merge that waits for an I/O or
  // atomic read request, and an I/O or atomic read taken
  logic [1:0] merge_port_wait;
  logic [1:0] slot_read;
  // A write waits in a queue or in a write stage of the data buffer
  logic dbuf_write_pending;

  // The netlist is flat, so the gate-level build has no macro paths
`ifndef PVH_GLS
  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_dcd
    assign dcd_rd[b]   = `HN_DCD_MACRO(b).ce_in && !`HN_DCD_MACRO(b).we_in;
    assign dcd_wr[b]   = `HN_DCD_MACRO(b).ce_in && `HN_DCD_MACRO(b).we_in;
    assign dcd_addr[b] = int'(`HN_DCD_MACRO(b).addr_in);
  end

  assign pass_fire = tb_top.u_dut.u_dcache.u_front.i_pass_valid &&
      tb_top.u_dut.u_dcache.u_front.o_pass_ready;
  assign lw_push = tb_top.u_dut.u_data.u_lw.o_lw_valid && tb_top.u_dut.u_data.u_lw.i_lw_ready;
  assign lw_blocked = tb_top.u_dut.u_data.u_lw.o_lw_valid && !tb_top.u_dut.u_data.u_lw.i_lw_ready;
  assign w_beat = tb_top.u_dut.o_m_wvalid && tb_top.u_dut.i_m_wready;
  assign merge_port_wait = tb_top.u_dut.u_data.merge_due & tb_top.u_dut.u_data.port_asked;
  assign slot_read = tb_top.u_dut.u_data.io_take | tb_top.u_dut.u_data.amo_take;
  assign dbuf_write_pending = (tb_top.u_dut.u_data.head_valid != '0) ||
      tb_top.u_dut.u_data.g_bank[0].u_pipe.x_valid_r || tb_top.u_dut.u_data.g_bank[1].u_pipe.x_valid_r;

  logic [DBUF_ROWS-1:0] putx_held;
  logic [DBUF_ROWS-1:0] putx_held_r;

  always_comb begin
    for (int t = 0; t < DBUF_ROWS; t++) begin
      putx_held[t] = tb_top.u_dut.u_tt.valid_v[t] && (tb_top.u_dut.u_tt.info[t].op == OP_PUTX);
    end
    putx_live = $countones(putx_held);
    putx_alloc = $countones(putx_held & ~putx_held_r);
    lw_ready = $countones(tb_top.u_dut.u_data.u_lw.lw_ready_now);
  end

  always_ff @(posedge clk) putx_held_r <= putx_held;

  assign d1_hold = tb_top.u_dut.u_dcache.u_front.hold;
  assign d1_hold_write = tb_top.u_dut.u_dcache.u_front.hold &&
      tb_top.u_dut.u_dcache.u_front.hold_write;

  assign scrub_offer = tb_top.u_dut.u_dcache.u_front.i_scrub_valid;
  assign scrub_take = tb_top.u_dut.u_dcache.u_front.i_scrub_valid &&
      tb_top.u_dut.u_dcache.u_front.o_scrub_ready;
  assign pass_offer = tb_top.u_dut.u_dcache.u_front.i_pass_valid;

  // The tag strobes are taken at the wrapper, whose row numbers run across
  // its macro banks
  assign tag_rd[0] = `HN_TAG_RAM(u_copy_a).i_re;
  assign tag_wr[0] = `HN_TAG_RAM(u_copy_a).i_we;
  assign tag_raddr[0] = int'(`HN_TAG_RAM(u_copy_a).i_raddr);
  assign tag_waddr[0] = int'(`HN_TAG_RAM(u_copy_a).i_waddr);
  assign tag_rd[1] = `HN_TAG_RAM(u_copy_b).i_re;
  assign tag_wr[1] = `HN_TAG_RAM(u_copy_b).i_we;
  assign tag_raddr[1] = int'(`HN_TAG_RAM(u_copy_b).i_raddr);
  assign tag_waddr[1] = int'(`HN_TAG_RAM(u_copy_b).i_waddr);

  for (genvar b = 0; b < BEATS; b++) begin : g_dbuf
    assign dbuf_rd[b] = `HN_DBUF_MACRO(b, 0).ren_in;
    assign dbuf_wr[b] = `HN_DBUF_MACRO(b, 0).wen_in;
    assign dbuf_raddr[b] = int'(`HN_DBUF_MACRO(b, 0).raddr_in);
    assign dbuf_waddr[b] = int'(`HN_DBUF_MACRO(b, 0).waddr_in);
  end
`else
  assign dcd_rd = '0;
  assign dcd_wr = '0;
  assign dcd_addr = '{default: 0};
  assign d1_hold = 1'b0;
  assign d1_hold_write = 1'b0;
  assign scrub_offer = 1'b0;
  assign scrub_take = 1'b0;
  assign pass_offer = 1'b0;
  assign pass_fire = 1'b0;
  assign putx_live = 0;
  assign putx_alloc = 0;
  assign lw_ready = 0;
  assign lw_push = 1'b0;
  assign lw_blocked = 1'b0;
  assign w_beat = 1'b0;
  assign merge_port_wait = '0;
  assign slot_read = '0;
  assign dbuf_write_pending = 1'b0;
  assign tag_rd = '0;
  assign tag_wr = '0;
  assign tag_raddr = '{default: 0};
  assign tag_waddr = '{default: 0};
  assign dbuf_rd = '0;
  assign dbuf_wr = '0;
  assign dbuf_raddr = '{default: 0};
  assign dbuf_waddr = '{default: 0};
`endif

  function automatic int unit_count(int kind);
    return (kind == KIND_DCD) ? DATA_BANKS : 2;
  endfunction

  function automatic int rows(int kind);
    case (kind)
      KIND_DCD: return DCD_ROWS;
      KIND_TAG: return TAG_ROWS;
      default:  return DBUF_ROWS;
    endcase
  endfunction

  function automatic int width(int kind);
    case (kind)
      KIND_DCD: return DCD_W;
      KIND_TAG: return TAG_ROW_W;
      default:  return DBUF_W;
    endcase
  endfunction

  // The strobes seen now take effect at the next rising edge
  function automatic bit rd(int kind, int unit);
    case (kind)
      KIND_DCD: return dcd_rd[unit];
      KIND_TAG: return tag_rd[unit];
      default:  return dbuf_rd[unit];
    endcase
  endfunction

  function automatic bit wr(int kind, int unit);
    case (kind)
      KIND_DCD: return dcd_wr[unit];
      KIND_TAG: return tag_wr[unit];
      default:  return dbuf_wr[unit];
    endcase
  endfunction

  function automatic int raddr(int kind, int unit);
    case (kind)
      KIND_DCD: return int'(dcd_addr[unit]);
      KIND_TAG: return int'(tag_raddr[unit]);
      default:  return int'(dbuf_raddr[unit]);
    endcase
  endfunction

  function automatic int waddr(int kind, int unit);
    case (kind)
      KIND_DCD: return int'(dcd_addr[unit]);
      KIND_TAG: return int'(tag_waddr[unit]);
      default:  return int'(dbuf_waddr[unit]);
    endcase
  endfunction

  // One bit of a row as the wrapper sees it, at once
  function automatic void flip(int kind, int unit, int addr, int bit_index);
    int col;
    int b;
    int bank;
    int row;
`ifdef PVH_GLS
    $fatal(1, "hn_sram_if: no macro flips in the gate-level build");
`else
    if (kind == KIND_DCD) begin
      case (unit)
        0: `HN_DCD_MACRO(0).flip_bit(addr, bit_index);
        1: `HN_DCD_MACRO(1).flip_bit(addr, bit_index);
        2: `HN_DCD_MACRO(2).flip_bit(addr, bit_index);
        3: `HN_DCD_MACRO(3).flip_bit(addr, bit_index);
        4: `HN_DCD_MACRO(4).flip_bit(addr, bit_index);
        5: `HN_DCD_MACRO(5).flip_bit(addr, bit_index);
        6: `HN_DCD_MACRO(6).flip_bit(addr, bit_index);
        7: `HN_DCD_MACRO(7).flip_bit(addr, bit_index);
        8: `HN_DCD_MACRO(8).flip_bit(addr, bit_index);
        9: `HN_DCD_MACRO(9).flip_bit(addr, bit_index);
        10: `HN_DCD_MACRO(10).flip_bit(addr, bit_index);
        11: `HN_DCD_MACRO(11).flip_bit(addr, bit_index);
        12: `HN_DCD_MACRO(12).flip_bit(addr, bit_index);
        13: `HN_DCD_MACRO(13).flip_bit(addr, bit_index);
        14: `HN_DCD_MACRO(14).flip_bit(addr, bit_index);
        default: `HN_DCD_MACRO(15).flip_bit(addr, bit_index);
      endcase
      return;
    end
    col = bit_index / COL_W;
    b   = bit_index % COL_W;
    if (kind == KIND_TAG) begin
      bank = addr / TAG_BANK_ROWS;
      row  = addr % TAG_BANK_ROWS;
      case (unit * 16 + bank * 8 + col)
        0: `HN_TAG_MACRO(u_copy_a, 0, 0).flip_bit(row, b);
        1: `HN_TAG_MACRO(u_copy_a, 0, 1).flip_bit(row, b);
        2: `HN_TAG_MACRO(u_copy_a, 0, 2).flip_bit(row, b);
        3: `HN_TAG_MACRO(u_copy_a, 0, 3).flip_bit(row, b);
        4: `HN_TAG_MACRO(u_copy_a, 0, 4).flip_bit(row, b);
        16: `HN_TAG_MACRO(u_copy_b, 0, 0).flip_bit(row, b);
        17: `HN_TAG_MACRO(u_copy_b, 0, 1).flip_bit(row, b);
        18: `HN_TAG_MACRO(u_copy_b, 0, 2).flip_bit(row, b);
        19: `HN_TAG_MACRO(u_copy_b, 0, 3).flip_bit(row, b);
        20: `HN_TAG_MACRO(u_copy_b, 0, 4).flip_bit(row, b);
`ifdef PVH_REDUCED
        5: `HN_TAG_MACRO(u_copy_a, 0, 5).flip_bit(row, b);
        6: `HN_TAG_MACRO(u_copy_a, 0, 6).flip_bit(row, b);
        21: `HN_TAG_MACRO(u_copy_b, 0, 5).flip_bit(row, b);
        22: `HN_TAG_MACRO(u_copy_b, 0, 6).flip_bit(row, b);
`else
        8: `HN_TAG_MACRO(u_copy_a, 1, 0).flip_bit(row, b);
        9: `HN_TAG_MACRO(u_copy_a, 1, 1).flip_bit(row, b);
        10: `HN_TAG_MACRO(u_copy_a, 1, 2).flip_bit(row, b);
        11: `HN_TAG_MACRO(u_copy_a, 1, 3).flip_bit(row, b);
        12: `HN_TAG_MACRO(u_copy_a, 1, 4).flip_bit(row, b);
        24: `HN_TAG_MACRO(u_copy_b, 1, 0).flip_bit(row, b);
        25: `HN_TAG_MACRO(u_copy_b, 1, 1).flip_bit(row, b);
        26: `HN_TAG_MACRO(u_copy_b, 1, 2).flip_bit(row, b);
        27: `HN_TAG_MACRO(u_copy_b, 1, 3).flip_bit(row, b);
        28: `HN_TAG_MACRO(u_copy_b, 1, 4).flip_bit(row, b);
`endif
        default: $fatal(1, "hn_sram_if: no tag row %0d column %0d", addr, col);
      endcase
    end else begin
      case (unit * 8 + col)
        0: `HN_DBUF_MACRO(0, 0).flip_bit(addr, b);
        1: `HN_DBUF_MACRO(0, 1).flip_bit(addr, b);
        2: `HN_DBUF_MACRO(0, 2).flip_bit(addr, b);
        3: `HN_DBUF_MACRO(0, 3).flip_bit(addr, b);
        4: `HN_DBUF_MACRO(0, 4).flip_bit(addr, b);
`ifdef PVH_REDUCED
        5: `HN_DBUF_MACRO(0, 5).flip_bit(addr, b);
        6: `HN_DBUF_MACRO(0, 6).flip_bit(addr, b);
        13: `HN_DBUF_MACRO(1, 5).flip_bit(addr, b);
        14: `HN_DBUF_MACRO(1, 6).flip_bit(addr, b);
`endif
        8: `HN_DBUF_MACRO(1, 0).flip_bit(addr, b);
        9: `HN_DBUF_MACRO(1, 1).flip_bit(addr, b);
        10: `HN_DBUF_MACRO(1, 2).flip_bit(addr, b);
        11: `HN_DBUF_MACRO(1, 3).flip_bit(addr, b);
        12: `HN_DBUF_MACRO(1, 4).flip_bit(addr, b);
        default: $fatal(1, "hn_sram_if: no data-buffer column %0d", col);
      endcase
    end
`endif
  endfunction

  // A whole row as stored, columns concatenated in wrapper order
  function automatic row_t peek(int kind, int unit, int addr);
    row_t r;
    logic [COL_W-1:0] c[COLS];
    int row;
    r = '0;
`ifdef PVH_GLS
    $fatal(1, "hn_sram_if: no macro reads in the gate-level build");
`else
    if (kind == KIND_DCD) begin
      case (unit)
        0: r[DCD_W-1:0] = `HN_DCD_MACRO(0).mem[addr];
        1: r[DCD_W-1:0] = `HN_DCD_MACRO(1).mem[addr];
        2: r[DCD_W-1:0] = `HN_DCD_MACRO(2).mem[addr];
        3: r[DCD_W-1:0] = `HN_DCD_MACRO(3).mem[addr];
        4: r[DCD_W-1:0] = `HN_DCD_MACRO(4).mem[addr];
        5: r[DCD_W-1:0] = `HN_DCD_MACRO(5).mem[addr];
        6: r[DCD_W-1:0] = `HN_DCD_MACRO(6).mem[addr];
        7: r[DCD_W-1:0] = `HN_DCD_MACRO(7).mem[addr];
        8: r[DCD_W-1:0] = `HN_DCD_MACRO(8).mem[addr];
        9: r[DCD_W-1:0] = `HN_DCD_MACRO(9).mem[addr];
        10: r[DCD_W-1:0] = `HN_DCD_MACRO(10).mem[addr];
        11: r[DCD_W-1:0] = `HN_DCD_MACRO(11).mem[addr];
        12: r[DCD_W-1:0] = `HN_DCD_MACRO(12).mem[addr];
        13: r[DCD_W-1:0] = `HN_DCD_MACRO(13).mem[addr];
        14: r[DCD_W-1:0] = `HN_DCD_MACRO(14).mem[addr];
        default: r[DCD_W-1:0] = `HN_DCD_MACRO(15).mem[addr];
      endcase
      return r;
    end
    row = addr % TAG_BANK_ROWS;
    if (kind == KIND_TAG && unit == 0 && addr < TAG_BANK_ROWS) begin
      c[0] = `HN_TAG_MACRO(u_copy_a, 0, 0).mem[row];
      c[1] = `HN_TAG_MACRO(u_copy_a, 0, 1).mem[row];
      c[2] = `HN_TAG_MACRO(u_copy_a, 0, 2).mem[row];
      c[3] = `HN_TAG_MACRO(u_copy_a, 0, 3).mem[row];
      c[4] = `HN_TAG_MACRO(u_copy_a, 0, 4).mem[row];
`ifdef PVH_REDUCED
      c[5] = `HN_TAG_MACRO(u_copy_a, 0, 5).mem[row];
      c[6] = `HN_TAG_MACRO(u_copy_a, 0, 6).mem[row];
`endif
    end else if (kind == KIND_TAG && addr < TAG_BANK_ROWS) begin
      c[0] = `HN_TAG_MACRO(u_copy_b, 0, 0).mem[row];
      c[1] = `HN_TAG_MACRO(u_copy_b, 0, 1).mem[row];
      c[2] = `HN_TAG_MACRO(u_copy_b, 0, 2).mem[row];
      c[3] = `HN_TAG_MACRO(u_copy_b, 0, 3).mem[row];
      c[4] = `HN_TAG_MACRO(u_copy_b, 0, 4).mem[row];
`ifdef PVH_REDUCED
      c[5] = `HN_TAG_MACRO(u_copy_b, 0, 5).mem[row];
      c[6] = `HN_TAG_MACRO(u_copy_b, 0, 6).mem[row];
`else
    end else if (kind == KIND_TAG && unit == 0) begin
      c[0] = `HN_TAG_MACRO(u_copy_a, 1, 0).mem[row];
      c[1] = `HN_TAG_MACRO(u_copy_a, 1, 1).mem[row];
      c[2] = `HN_TAG_MACRO(u_copy_a, 1, 2).mem[row];
      c[3] = `HN_TAG_MACRO(u_copy_a, 1, 3).mem[row];
      c[4] = `HN_TAG_MACRO(u_copy_a, 1, 4).mem[row];
    end else if (kind == KIND_TAG) begin
      c[0] = `HN_TAG_MACRO(u_copy_b, 1, 0).mem[row];
      c[1] = `HN_TAG_MACRO(u_copy_b, 1, 1).mem[row];
      c[2] = `HN_TAG_MACRO(u_copy_b, 1, 2).mem[row];
      c[3] = `HN_TAG_MACRO(u_copy_b, 1, 3).mem[row];
      c[4] = `HN_TAG_MACRO(u_copy_b, 1, 4).mem[row];
`endif
    end else if (unit == 0) begin
      c[0] = `HN_DBUF_MACRO(0, 0).mem[addr];
      c[1] = `HN_DBUF_MACRO(0, 1).mem[addr];
      c[2] = `HN_DBUF_MACRO(0, 2).mem[addr];
      c[3] = `HN_DBUF_MACRO(0, 3).mem[addr];
      c[4] = `HN_DBUF_MACRO(0, 4).mem[addr];
`ifdef PVH_REDUCED
      c[5] = `HN_DBUF_MACRO(0, 5).mem[addr];
      c[6] = `HN_DBUF_MACRO(0, 6).mem[addr];
`endif
    end else begin
      c[0] = `HN_DBUF_MACRO(1, 0).mem[addr];
      c[1] = `HN_DBUF_MACRO(1, 1).mem[addr];
      c[2] = `HN_DBUF_MACRO(1, 2).mem[addr];
      c[3] = `HN_DBUF_MACRO(1, 3).mem[addr];
      c[4] = `HN_DBUF_MACRO(1, 4).mem[addr];
`ifdef PVH_REDUCED
      c[5] = `HN_DBUF_MACRO(1, 5).mem[addr];
      c[6] = `HN_DBUF_MACRO(1, 6).mem[addr];
`endif
    end
    for (int k = 0; k < COLS; k++) r[k*COL_W+:COL_W] = c[k];
`endif
    return r;
  endfunction
  // Preset of the protocol error counter, so a test reaches its saturation
  // in a few events instead of 2^32. The force holds for one edge and the
  // counter then goes on from the preset value.
  logic [31:0] preset_value;

  task automatic preset_protocol_count(logic [31:0] value);
    preset_value = value;
`ifdef PVH_GLS
    $fatal(1, "hn_sram_if: no counter preset in the gate-level build");
`else
    force tb_top.u_dut.u_ras.err_count_r[ERR_PROTOCOL] = preset_value;
    @(posedge clk);
    #1;
    release tb_top.u_dut.u_ras.err_count_r[ERR_PROTOCOL];
`endif
  endtask

endinterface

`undef HN_DCD_MACRO
`undef HN_TAG_MACRO
`undef HN_TAG_RAM
`undef HN_DBUF_MACRO
