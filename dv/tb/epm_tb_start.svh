// ============================================================================
// epm_tb_start.svh  DRAM models and test start of both tops
// ============================================================================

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
      .i_refresh     (ctl.refresh),
      .i_temp_hot    (ctl.temp_hot)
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
