// ============================================================================
// epm_tb_top.svh  Core clock, PHY models and test start of both tops
// ============================================================================

  // ==========================================================================
  // Core clock
  // ==========================================================================

  logic core_clk;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD_PS / 2) core_clk = ~core_clk;
  end

  // ==========================================================================
  // Register and PHY monitors
  // ==========================================================================

  epm_apb_if apb (.i_clk(core_clk));

  epm_phy_mon_if phy_mon (.i_clk(core_clk));

  epm_phy_slots_t [SUBCHANNELS-1:0]                      phy_cmd;
  epm_phy_beats_t [SUBCHANNELS-1:0]                      phy_wrdata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_wrdata_en;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rden;
  epm_phy_beats_t [SUBCHANNELS-1:0]                      phy_rddata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rddata_valid;

  assign phy_mon.cmd          = phy_cmd;
  assign phy_mon.rddata_valid = phy_rddata_valid;

  // ==========================================================================
  // DRAM models
  // ==========================================================================

  epm_tb_dram u_dram (
      .i_clk         (core_clk),
      .i_rst_n       (ctl.core_rst_n),
      .i_cmd         (phy_cmd),
      .i_wrdata      (phy_wrdata),
      .i_wrdata_en   (phy_wrdata_en),
      .i_rden        (phy_rden),
      .o_rddata      (phy_rddata),
      .o_rddata_valid(phy_rddata_valid),
      .i_timing      (ctl.timing),
      .i_refresh     (ctl.refresh)
  );

  // ==========================================================================
  // Test start
  // ==========================================================================

  task automatic start_test(input bit switched, input virtual epm_host_if lanes[LANES_MAX]);
    epm_backdoor backdoor;
    epm_env      env;
    epm_test     test;
    string       name;

    backdoor = u_dram.backdoor();
    env      = new(switched, ctl, apb, lanes, phy_mon, backdoor);

    $timeformat(-9, 3, " ns", 14);
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    env.test_name = name;
    test          = make_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    env.cycle_limit = longint'(plusarg_int("cycle_limit", 1_500_000));
    epm_log::info($sformatf("test %s", name));
    env.start();
    test.run();
  endtask
