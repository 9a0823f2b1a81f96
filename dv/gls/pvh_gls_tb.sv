`timescale 1ns / 1ps

// Reset check of the reduced build's netlist. Every register starts
// unknown; the testbench holds reset with all inputs idle, checks that every
// valid, ready and credit output is low from power-up on, releases reset and
// checks that no handshake, credit or interrupt output is unknown from the
// last reset cycle on. Define PVH_GLS_RTL to run the same check on the RTL.
module pvh_gls_tb;
  import pvh_pkg::*;

  localparam int unsigned AGENTS = PNR_AGENTS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;

  logic                        i_clk;
  logic                        i_rst_n;

  logic                        i_req_valid;
  logic                        o_req_ready;
  req_msg_t                    i_req;
  logic      [     AGENTS-1:0] o_req_crd;

  logic                        o_fwd_valid;
  logic                        i_fwd_ready;
  fwd_msg_t                    o_fwd;
  logic      [     AGENTS-1:0] i_fwd_crd;

  logic                        o_rsp_out_valid;
  logic                        i_rsp_out_ready;
  rsp_msg_t                    o_rsp_out;
  logic      [     AGENTS-1:0] i_rsp_out_crd;

  logic                        i_rsp_in_valid;
  logic                        o_rsp_in_ready;
  rsp_msg_t                    i_rsp_in;
  logic      [     AGENTS-1:0] o_rsp_in_crd;

  logic                        o_dat_out_valid;
  logic                        i_dat_out_ready;
  dat_msg_t                    o_dat_out;
  logic      [     AGENTS-1:0] i_dat_out_crd;

  logic                        i_dat_in_valid;
  logic                        o_dat_in_ready;
  dat_msg_t                    i_dat_in;
  logic      [     AGENTS-1:0] o_dat_in_crd;

  logic                        o_m_awvalid;
  logic                        i_m_awready;
  logic      [   AXI_ID_W-1:0] o_m_awid;
  axi_addr_t                   o_m_awaddr;
  logic      [            7:0] o_m_awlen;
  logic      [            2:0] o_m_awsize;
  logic      [            1:0] o_m_awburst;
  logic                        o_m_wvalid;
  logic                        i_m_wready;
  logic      [ AXI_DATA_W-1:0] o_m_wdata;
  logic      [ AXI_STRB_W-1:0] o_m_wstrb;
  logic                        o_m_wlast;
  logic                        o_m_wuser;
  logic                        i_m_bvalid;
  logic                        o_m_bready;
  logic      [   AXI_ID_W-1:0] i_m_bid;
  logic      [            1:0] i_m_bresp;
  logic                        o_m_arvalid;
  logic                        i_m_arready;
  logic      [   AXI_ID_W-1:0] o_m_arid;
  axi_addr_t                   o_m_araddr;
  logic      [            7:0] o_m_arlen;
  logic      [            2:0] o_m_arsize;
  logic      [            1:0] o_m_arburst;
  logic                        i_m_rvalid;
  logic                        o_m_rready;
  logic      [   AXI_ID_W-1:0] i_m_rid;
  logic      [ AXI_DATA_W-1:0] i_m_rdata;
  logic      [            1:0] i_m_rresp;
  logic                        i_m_rlast;
  logic                        i_m_ruser;

  logic                        i_s_awvalid;
  logic                        o_s_awready;
  logic      [    IO_ID_W-1:0] i_s_awid;
  axi_addr_t                   i_s_awaddr;
  logic      [            7:0] i_s_awlen;
  logic      [            2:0] i_s_awsize;
  logic      [            1:0] i_s_awburst;
  logic      [IO_AWUSER_W-1:0] i_s_awuser;
  logic                        i_s_wvalid;
  logic                        o_s_wready;
  logic      [ AXI_DATA_W-1:0] i_s_wdata;
  logic      [ AXI_STRB_W-1:0] i_s_wstrb;
  logic                        i_s_wlast;
  logic                        o_s_bvalid;
  logic                        i_s_bready;
  logic      [    IO_ID_W-1:0] o_s_bid;
  logic      [            1:0] o_s_bresp;
  logic                        i_s_arvalid;
  logic                        o_s_arready;
  logic      [    IO_ID_W-1:0] i_s_arid;
  axi_addr_t                   i_s_araddr;
  logic      [            7:0] i_s_arlen;
  logic      [            2:0] i_s_arsize;
  logic      [            1:0] i_s_arburst;
  logic                        o_s_rvalid;
  logic                        i_s_rready;
  logic      [    IO_ID_W-1:0] o_s_rid;
  logic      [ AXI_DATA_W-1:0] o_s_rdata;
  logic      [            1:0] o_s_rresp;
  logic                        o_s_rlast;

  logic                        i_psel;
  logic                        i_penable;
  logic                        i_pwrite;
  logic      [ APB_ADDR_W-1:0] i_paddr;
  logic      [           31:0] i_pwdata;
  logic      [           31:0] o_prdata;
  logic                        o_pready;
  logic                        o_pslverr;

  logic                        o_irq;

`ifdef PVH_GLS_RTL
  pvh_top #(
      .AGENTS    (PNR_AGENTS),
      .TRACKERS  (PNR_TRACKERS),
      .SETS      (PNR_SETS),
      .AXI_READS (PNR_AXI_READS),
      .AXI_WRITES(PNR_AXI_WRITES)
  ) u_dut (
      .*
  );
`else
  pvh_top u_dut (.*);
`endif

  // Clock
  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // Idle inputs: no valid, every ready high, no credit returned
  initial begin
    i_rst_n         = 1'b0;

    i_req_valid     = 1'b0;
    i_req           = '0;
    i_fwd_ready     = 1'b1;
    i_fwd_crd       = '0;
    i_rsp_out_ready = 1'b1;
    i_rsp_out_crd   = '0;
    i_rsp_in_valid  = 1'b0;
    i_rsp_in        = '0;
    i_dat_out_ready = 1'b1;
    i_dat_out_crd   = '0;
    i_dat_in_valid  = 1'b0;
    i_dat_in        = '0;

    i_m_awready     = 1'b1;
    i_m_wready      = 1'b1;
    i_m_bvalid      = 1'b0;
    i_m_bid         = '0;
    i_m_bresp       = '0;
    i_m_arready     = 1'b1;
    i_m_rvalid      = 1'b0;
    i_m_rid         = '0;
    i_m_rdata       = '0;
    i_m_rresp       = '0;
    i_m_rlast       = 1'b0;
    i_m_ruser       = 1'b0;

    i_s_awvalid     = 1'b0;
    i_s_awid        = '0;
    i_s_awaddr      = '0;
    i_s_awlen       = '0;
    i_s_awsize      = '0;
    i_s_awburst     = '0;
    i_s_awuser      = '0;
    i_s_wvalid      = 1'b0;
    i_s_wdata       = '0;
    i_s_wstrb       = '0;
    i_s_wlast       = 1'b0;
    i_s_bready      = 1'b1;
    i_s_arvalid     = 1'b0;
    i_s_arid        = '0;
    i_s_araddr      = '0;
    i_s_arlen       = '0;
    i_s_arsize      = '0;
    i_s_arburst     = '0;
    i_s_rready      = 1'b1;

    i_psel          = 1'b0;
    i_penable       = 1'b0;
    i_pwrite        = 1'b0;
    i_paddr         = '0;
    i_pwdata        = '0;
  end

  int unsigned errors = 0;
  int unsigned checks = 0;

  // One control output; the name goes into the message
  task automatic check(input string name, input logic [AGENTS-1:0] value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) begin
        $error("%0t: %s is unknown (%b)", $time, name, value);
      end
    end
  endtask

  // One valid, ready or credit output in reset
  task automatic check_low(input string name, input logic [AGENTS-1:0] value);
    checks++;
    if (value !== '0) begin
      errors++;
      if (errors <= 20) begin
        $error("%0t: %s is not low in reset (%b)", $realtime, name, value);
      end
    end
  endtask

  task automatic check_reset_low();
    check_low("o_req_ready", AGENTS'(o_req_ready));
    check_low("o_req_crd", o_req_crd);
    check_low("o_fwd_valid", AGENTS'(o_fwd_valid));
    check_low("o_rsp_out_valid", AGENTS'(o_rsp_out_valid));
    check_low("o_rsp_in_ready", AGENTS'(o_rsp_in_ready));
    check_low("o_rsp_in_crd", o_rsp_in_crd);
    check_low("o_dat_out_valid", AGENTS'(o_dat_out_valid));
    check_low("o_dat_in_ready", AGENTS'(o_dat_in_ready));
    check_low("o_dat_in_crd", o_dat_in_crd);
    check_low("o_m_awvalid", AGENTS'(o_m_awvalid));
    check_low("o_m_wvalid", AGENTS'(o_m_wvalid));
    check_low("o_m_bready", AGENTS'(o_m_bready));
    check_low("o_m_arvalid", AGENTS'(o_m_arvalid));
    check_low("o_m_rready", AGENTS'(o_m_rready));
    check_low("o_s_awready", AGENTS'(o_s_awready));
    check_low("o_s_wready", AGENTS'(o_s_wready));
    check_low("o_s_bvalid", AGENTS'(o_s_bvalid));
    check_low("o_s_arready", AGENTS'(o_s_arready));
    check_low("o_s_rvalid", AGENTS'(o_s_rvalid));
    check_low("o_pready", AGENTS'(o_pready));
  endtask

  task automatic check_outputs();
    check("o_req_ready", AGENTS'(o_req_ready));
    check("o_req_crd", o_req_crd);
    check("o_fwd_valid", AGENTS'(o_fwd_valid));
    check("o_rsp_out_valid", AGENTS'(o_rsp_out_valid));
    check("o_rsp_in_ready", AGENTS'(o_rsp_in_ready));
    check("o_rsp_in_crd", o_rsp_in_crd);
    check("o_dat_out_valid", AGENTS'(o_dat_out_valid));
    check("o_dat_in_ready", AGENTS'(o_dat_in_ready));
    check("o_dat_in_crd", o_dat_in_crd);
    check("o_m_awvalid", AGENTS'(o_m_awvalid));
    check("o_m_wvalid", AGENTS'(o_m_wvalid));
    check("o_m_bready", AGENTS'(o_m_bready));
    check("o_m_arvalid", AGENTS'(o_m_arvalid));
    check("o_m_rready", AGENTS'(o_m_rready));
    check("o_s_awready", AGENTS'(o_s_awready));
    check("o_s_wready", AGENTS'(o_s_wready));
    check("o_s_bvalid", AGENTS'(o_s_bvalid));
    check("o_s_arready", AGENTS'(o_s_arready));
    check("o_s_rvalid", AGENTS'(o_s_rvalid));
    check("o_pready", AGENTS'(o_pready));
    check("o_irq", AGENTS'(o_irq));
  endtask

  // Power-up and reset, release, then sample between clock edges
  initial begin
    #0.5;
    check_reset_low();
    repeat (RESET_CYCLES) begin
      @(posedge i_clk);
      @(negedge i_clk);
      check_reset_low();
    end
    check_outputs();
    i_rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge i_clk);
      check_outputs();
    end

    if (errors == 0) begin
      $display("PASS: %0d checks of control outputs, none unknown or high in reset", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks found a control output unknown or high in reset",
             errors, checks);
    end
  end

endmodule
