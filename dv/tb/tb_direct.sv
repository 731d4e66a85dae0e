// ============================================================================
// tb_direct.sv  Testbench top of the direct build
// ============================================================================

module tb_direct;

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

  // Host clocks start at distinct offsets, so that the four ports meet the
  // core clock at different phases.
  localparam realtime HOST_PHASE_PS[DIRECT_PORTS] = '{0.0, 410.0, 1030.0, 1570.0};

  logic [DIRECT_PORTS-1:0] host_clk;

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  epm_ctl_if ctl (
      .i_core_clk(core_clk),
      .i_host_clk(host_clk)
  );

  // ==========================================================================
  // Host lanes
  // ==========================================================================

  logic         [DIRECT_PORTS-1:0] req_valid;
  epm_req_msg_t [DIRECT_PORTS-1:0] req_msg;
  logic         [DIRECT_PORTS-1:0] req_credit_valid;
  epm_credit_t  [DIRECT_PORTS-1:0] req_credit;
  logic         [DIRECT_PORTS-1:0] rsp_valid;
  epm_rsp_msg_t [DIRECT_PORTS-1:0] rsp_msg;
  logic         [DIRECT_PORTS-1:0] rsp_credit_valid;
  epm_host_t    [DIRECT_PORTS-1:0] rsp_credit_host;
  logic         [DIRECT_PORTS-1:0] port_ready;

  for (genvar port = 0; port < DIRECT_PORTS; port++) begin : gen_port
    logic clk;

    initial begin
      clk = 1'b0;
      #(HOST_PHASE_PS[port]);
      forever #(HOST_PERIOD_PS / 2) clk = ~clk;
    end

    assign host_clk[port] = clk;

    epm_host_if lane (.i_clk(clk));

    assign req_valid[port]        = lane.req_valid;
    assign req_msg[port]          = lane.req_msg;
    assign rsp_credit_valid[port] = lane.rsp_credit_valid;
    assign rsp_credit_host[port]  = lane.rsp_credit_host;
    assign lane.req_credit_valid  = req_credit_valid[port];
    assign lane.req_credit        = req_credit[port];
    assign lane.rsp_valid         = rsp_valid[port];
    assign lane.rsp_msg           = rsp_msg[port];
    assign lane.port_ready        = port_ready[port];
    assign lane.rst_n             = ctl.host_rst_n[port];

    epm_cover_host u_cover (
        .i_clk         (clk),
        .i_rst_n       (ctl.host_rst_n[port]),
        .i_req_valid   (req_valid[port]),
        .i_req_msg     (req_msg[port]),
        .i_credit_valid(req_credit_valid[port]),
        .i_credit      (req_credit[port]),
        .i_rsp_valid   (rsp_valid[port]),
        .i_rsp_msg     (rsp_msg[port])
    );
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  epm_direct_top u_dut (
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
      .i_host_rst_n      (ctl.host_rst_n),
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

  epm_tb_probe u_probe (.i_clk(core_clk));

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    virtual epm_host_if lanes[LANES_MAX];

    lanes[0] = gen_port[0].lane;
    lanes[1] = gen_port[1].lane;
    lanes[2] = gen_port[2].lane;
    lanes[3] = gen_port[3].lane;
    start_test(1'b0, lanes);
  end

`include "epm_tb_start.svh"

endmodule
