// ============================================================================
// epm_host_if.sv  Host lane signals seen by the testbench
// ============================================================================

interface epm_host_if
  import epm_pkg::*;
(
    input logic i_clk
);

  logic         req_valid;
  epm_req_msg_t req_msg;
  logic         req_credit_valid;
  epm_credit_t  req_credit;
  logic         rsp_valid;
  epm_rsp_msg_t rsp_msg;
  logic         rsp_credit_valid;
  epm_host_t    rsp_credit_host;
  logic         port_ready;
  logic         rst_n;

  clocking cb @(posedge i_clk);
    default input #1step output #0;
    output req_valid, req_msg, rsp_credit_valid, rsp_credit_host;
    input req_credit_valid, req_credit, rsp_valid, rsp_msg, port_ready, rst_n;
  endclocking

  // Both request directions, sampled at the edge that ends their host cycle
  clocking mon_cb @(posedge i_clk);
    default input #1step;
    input req_valid, req_msg, req_credit_valid, req_credit;
  endclocking

endinterface
