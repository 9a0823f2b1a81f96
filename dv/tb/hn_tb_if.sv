// Pins the tests drive themselves, and the home's reset and handshake
// outputs that they watch
interface hn_tb_if (
    input logic clk
);
  import pvh_pkg::*;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Valid, ready and credit outputs other than APB
  logic rst_n;
  logic req_ready;
  agent_vec_t req_crd;
  logic fwd_valid;
  logic rsp_out_valid;
  logic rsp_in_ready;
  agent_vec_t rsp_in_crd;
  logic dat_out_valid;
  logic dat_in_ready;
  agent_vec_t dat_in_crd;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;

  // Names of the valid, ready and credit outputs that are high now
  function automatic string active_outputs();
    string s;
    s = "";
    if (req_ready) s = {s, " o_req_ready"};
    if (req_crd != 0) s = {s, $sformatf(" o_req_crd=%h", req_crd)};
    if (fwd_valid) s = {s, " o_fwd_valid"};
    if (rsp_out_valid) s = {s, " o_rsp_out_valid"};
    if (rsp_in_ready) s = {s, " o_rsp_in_ready"};
    if (rsp_in_crd != 0) s = {s, $sformatf(" o_rsp_in_crd=%h", rsp_in_crd)};
    if (dat_out_valid) s = {s, " o_dat_out_valid"};
    if (dat_in_ready) s = {s, " o_dat_in_ready"};
    if (dat_in_crd != 0) s = {s, $sformatf(" o_dat_in_crd=%h", dat_in_crd)};
    if (m_awvalid) s = {s, " o_m_awvalid"};
    if (m_wvalid) s = {s, " o_m_wvalid"};
    if (m_bready) s = {s, " o_m_bready"};
    if (m_arvalid) s = {s, " o_m_arvalid"};
    if (m_rready) s = {s, " o_m_rready"};
    if (s_awready) s = {s, " o_s_awready"};
    if (s_wready) s = {s, " o_s_wready"};
    if (s_bvalid) s = {s, " o_s_bvalid"};
    if (s_arready) s = {s, " o_s_arready"};
    if (s_rvalid) s = {s, " o_s_rvalid"};
    if (pready) s = {s, " o_pready"};
    return s;
  endfunction
endinterface
