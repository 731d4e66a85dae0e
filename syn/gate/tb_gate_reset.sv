// ============================================================================
// tb_gate_reset.sv  Known control outputs of the netlist after reset
// ============================================================================

`timescale 1ps / 1fs

module tb_gate_reset;

  import epm_pkg::*;
  import epm_reg_pkg::*;

  localparam realtime CORE_PERIOD_PS = 1667.0;
  localparam realtime HOST_PERIOD_PS = 2000.0;

  // The testbench's power-on holds every reset for 24 core cycles
  localparam int RESET_CYCLES = 24;
  localparam int CHECK_CYCLES = 200;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  logic                    core_clk;
  logic [DIRECT_PORTS-1:0] host_clk;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD_PS / 2) core_clk = ~core_clk;
  end

  // Host clocks start at the testbench's phase offsets
  for (genvar port = 0; port < DIRECT_PORTS; port++) begin : g_host_clk
    localparam realtime PHASE_PS = (port == 0) ? 0.0 : (port == 1) ? 410.0 : (port == 2) ? 1030.0 :
        1570.0;

    initial begin
      host_clk[port] = 1'b0;
      #(PHASE_PS);
      forever #(HOST_PERIOD_PS / 2) host_clk[port] = ~host_clk[port];
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                                  core_rst_n;
  logic           [                   DIRECT_PORTS-1:0]  host_rst_n;
  logic                                                  psel;
  logic                                                  penable;
  logic                                                  pwrite;
  epm_apb_addr_t                                         paddr;
  logic           [                     APB_DATA_W-1:0]  pwdata;
  logic           [                     APB_DATA_W-1:0]  prdata;
  logic                                                  pready;
  logic                                                  pslverr;
  logic                                                  irq;
  logic           [                                1:0]  temp_hot;
  logic           [                   DIRECT_PORTS-1:0]  req_valid;
  epm_req_msg_t   [                   DIRECT_PORTS-1:0]  req_msg;
  logic           [                   DIRECT_PORTS-1:0]  req_credit_valid;
  epm_credit_t    [                   DIRECT_PORTS-1:0]  req_credit;
  logic           [                   DIRECT_PORTS-1:0]  rsp_valid;
  epm_rsp_msg_t   [                   DIRECT_PORTS-1:0]  rsp_msg;
  logic           [                   DIRECT_PORTS-1:0]  rsp_credit_valid;
  epm_host_t      [                   DIRECT_PORTS-1:0]  rsp_credit_host;
  logic           [                   DIRECT_PORTS-1:0]  port_ready;
  epm_phy_slots_t [                    SUBCHANNELS-1:0]  phy_cmd;
  epm_phy_beats_t [                    SUBCHANNELS-1:0]  phy_wrdata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_wrdata_en;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rden;
  epm_phy_beats_t [                    SUBCHANNELS-1:0]  phy_rddata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rddata_valid;

  epm_direct_top u_dut (
      .i_clk             (core_clk),
      .i_rst_n           (core_rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .i_temp_hot        (temp_hot),
      .i_host_clk        (host_clk),
      .i_host_rst_n      (host_rst_n),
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
  // Control outputs
  // ==========================================================================

  // A command slot is valid when its command is not NOP, so the command field
  // of every slot is checked whole. Data, address and credit fields that ride
  // with a valid are left out.
  localparam int OUTPUTS = 6 + SUBCHANNELS * (SLOTS + 2);

  int    errors;
  int    checked;
  int    x_cycles[OUTPUTS];
  string names   [OUTPUTS];

  // Values are zero-extended, which keeps their unknown bits
  task automatic check_known(input int index, input string name, input logic [63:0] value);
    names[index] = name;
    if ($isunknown(value)) begin
      if (x_cycles[index] == 0) begin
        $display("gate-reset: %s is %h in core cycle %0d after reset", name, value, checked + 1);
      end
      x_cycles[index]++;
      errors++;
    end
  endtask

  task automatic check_outputs();
    int index;
    check_known(0, "o_pready", 64'(pready));
    check_known(1, "o_pslverr", 64'(pslverr));
    check_known(2, "o_irq", 64'(irq));
    check_known(3, "o_req_credit_valid", 64'(req_credit_valid));
    check_known(4, "o_rsp_valid", 64'(rsp_valid));
    check_known(5, "o_port_ready", 64'(port_ready));
    index = 6;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        check_known(index, $sformatf("o_phy_cmd[%0d][%0d].cmd", sc, slot),
                    64'(phy_cmd[sc][slot].cmd));
        index++;
      end
      check_known(index, $sformatf("o_phy_wrdata_en[%0d]", sc), 64'(phy_wrdata_en[sc]));
      check_known(index + 1, $sformatf("o_phy_rden[%0d]", sc), 64'(phy_rden[sc]));
      index += 2;
    end
    checked++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Inputs that a valid qualifies stay X, so that the check also shows a
  // control output that follows data presented without its valid.
  initial begin
    core_rst_n       = 1'b0;
    host_rst_n       = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'bx;
    paddr            = 'x;
    pwdata           = 'x;
    temp_hot         = '0;
    req_valid        = '0;
    req_msg          = 'x;
    rsp_credit_valid = '0;
    rsp_credit_host  = 'x;
    phy_rddata       = 'x;
    phy_rddata_valid = '0;
    errors           = 0;
    checked          = 0;
    for (int index = 0; index < OUTPUTS; index++) x_cycles[index] = 0;

    // ---- Power-on reset ----
    repeat (RESET_CYCLES) @(posedge core_clk);
    host_rst_n <= '1;
    @(posedge core_clk);
    core_rst_n <= 1'b1;

    // ---- Idle after reset ----
    repeat (CHECK_CYCLES) begin
      @(negedge core_clk);
      check_outputs();
    end

    // ---- Result ----
    if (checked != CHECK_CYCLES) begin
      $display("gate-reset: FAIL, %0d of %0d cycles checked", checked, CHECK_CYCLES);
    end else if (errors == 0) begin
      $display("gate-reset: PASS, %0d control outputs known in each of %0d core cycles after reset",
               OUTPUTS, checked);
    end else begin
      int unknown;
      unknown = 0;
      for (int index = 0; index < OUTPUTS; index++) begin
        if (x_cycles[index] != 0) begin
          $display("gate-reset: %s unknown in %0d of %0d cycles", names[index], x_cycles[index],
                   checked);
          unknown++;
        end
      end
      $display("gate-reset: FAIL, %0d of %0d control outputs unknown after reset", unknown, OUTPUTS);
    end
    $finish;
  end

endmodule
