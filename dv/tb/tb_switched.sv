// ============================================================================
// tb_switched.sv  Testbench top of the switched build
// ============================================================================

module tb_switched;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;
  import epm_test_registry_pkg::*;

`include "epm_tb_top.svh"

  // ==========================================================================
  // Host clocks
  // ==========================================================================

  localparam realtime HOST_PHASE_PS = 730.0;

  logic host_clk;

  initial begin
    host_clk = 1'b0;
    #(HOST_PHASE_PS);
    forever #(HOST_PERIOD_PS / 2) host_clk = ~host_clk;
  end

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  epm_ctl_if ctl (
      .i_core_clk(core_clk),
      .i_host_clk({DIRECT_PORTS{host_clk}})
  );

  // ==========================================================================
  // Host lanes
  // ==========================================================================

  logic         [SWITCHED_LANES-1:0] req_valid;
  epm_req_msg_t [SWITCHED_LANES-1:0] req_msg;
  logic         [SWITCHED_LANES-1:0] req_credit_valid;
  epm_credit_t  [SWITCHED_LANES-1:0] req_credit;
  logic         [SWITCHED_LANES-1:0] rsp_valid;
  epm_rsp_msg_t [SWITCHED_LANES-1:0] rsp_msg;
  logic         [SWITCHED_LANES-1:0] rsp_credit_valid;
  epm_host_t    [SWITCHED_LANES-1:0] rsp_credit_host;
  logic                              port_ready;

  for (genvar lane = 0; lane < SWITCHED_LANES; lane++) begin : gen_lane
    epm_host_if lane_if (.i_clk(host_clk));

    assign req_valid[lane]          = lane_if.req_valid;
    assign req_msg[lane]            = lane_if.req_msg;
    assign rsp_credit_valid[lane]   = lane_if.rsp_credit_valid;
    assign rsp_credit_host[lane]    = lane_if.rsp_credit_host;
    assign lane_if.req_credit_valid = req_credit_valid[lane];
    assign lane_if.req_credit       = req_credit[lane];
    assign lane_if.rsp_valid        = rsp_valid[lane];
    assign lane_if.rsp_msg          = rsp_msg[lane];
    assign lane_if.port_ready       = port_ready;
    assign lane_if.rst_n            = ctl.host_rst_n[0];

    epm_cover_host #(
        .SWITCHED(1'b1)
    ) u_cover (
        .i_clk         (host_clk),
        .i_rst_n       (ctl.host_rst_n[0]),
        .i_req_valid   (req_valid[lane]),
        .i_req_msg     (req_msg[lane]),
        .i_credit_valid(req_credit_valid[lane]),
        .i_credit      (req_credit[lane]),
        .i_rsp_valid   (rsp_valid[lane]),
        .i_rsp_msg     (rsp_msg[lane])
    );
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  epm_switched_top u_dut (
      .i_clk             (core_clk),
      .i_rst_n           (ctl.core_rst_n),
      .i_psel            (apb.psel),
      .i_penable         (apb.penable),
      .i_pwrite          (apb.pwrite),
      .i_paddr           (apb.paddr),
      .i_pwdata          (apb.pwdata),
      .o_prdata          (apb.prdata),
      .o_pready          (apb.pready),
      .o_pslverr         (apb.pslverr),
      .o_irq             (apb.irq),
      .i_temp_hot        (ctl.temp_hot),
      .i_host_clk        (host_clk),
      .i_host_rst_n      (ctl.host_rst_n[0]),
      .i_req_valid       (req_valid),
      .i_req_msg         (req_msg),
      .o_req_credit_valid(req_credit_valid),
      .o_req_credit      (req_credit),
      .o_rsp_valid       (rsp_valid),
      .o_rsp_msg         (rsp_msg),
      .i_rsp_credit_valid(rsp_credit_valid),
      .i_rsp_credit_host (rsp_credit_host),
      .o_port_ready      (port_ready),
      .o_phy_cmd         (phy_cmd),
      .o_phy_wrdata      (phy_wrdata),
      .o_phy_wrdata_en   (phy_wrdata_en),
      .o_phy_rden        (phy_rden),
      .i_phy_rddata      (phy_rddata),
      .i_phy_rddata_valid(phy_rddata_valid)
  );

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    virtual epm_host_if lanes[LANES_MAX];

    lanes[0] = gen_lane[0].lane_if;
    lanes[1] = gen_lane[1].lane_if;
    start_test(1'b1, lanes);
  end

`include "epm_tb_start.svh"

endmodule
