// ============================================================================
// epm_env_pkg.sv  Testbench environment and random traffic source
// ============================================================================

package epm_env_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_apb_agent_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_phy_monitor_pkg::*;

  // ==========================================================================
  // Host address plan
  // ==========================================================================

  // Each host sees the same host address units; the ranges behind them
  // differ per host.
  localparam int UNIT_OWN     = 'h100;
  localparam int UNIT_FOREIGN = 'h200;
  localparam int UNIT_FREE    = 'h300;
  localparam int UNIT_END     = 'h400;
  localparam int UNIT_NONE    = 'h500;

  localparam int END_EXTENT   = 510;

  // Core cycles without a RD or a nonzero write beat that end a quiet wait
  localparam int QUIET_DRAM_CYCLES = 64;

  // Core cycles a test runs on after it is quiet, so that a duplicate
  // response still reaches the scoreboard. A full response buffer drains in
  // 128 host cycles, about 154 core cycles.
  localparam int FINISH_TAIL_CYCLES = 256;

  // A posted write can still wait in its scheduler queue after quiet, behind
  // zero writes of the background clear, which do not end a quiet wait. The
  // end of a test polls the DRAM image until it matches the model, for at
  // most IMAGE_WAIT_CYCLES after quiet.
  localparam int IMAGE_WAIT_CYCLES = 4000;
  localparam int IMAGE_POLL_CYCLES = 64;

  // Regions that traffic and the background clear leave alone in a run of
  // under two million cycles, used for lines of other owners
  localparam int QUIET_REGION = 2048;

  function automatic int own_extent(input int host);
    return 8 + 16 * host;
  endfunction

  function automatic int free_extent(input int host);
    return 300 + host;
  endfunction

  function automatic int shadow_extent(input int host);
    return 400 + host;
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  class epm_traffic_source extends epm_host_source;
    epm_random  random;
    int         port;
    int         hosts    [$];
    int         remaining;
    int         read_percent;
    int         lat_percent;
    int         error_percent;
    int         malformed_percent;
    int         idle_percent;
    int         hot_percent;
    int         regions;
    int         first_region;
    epm_haddr_t hot      [MAX_HOSTS][$];
    epm_haddr_t errors   [MAX_HOSTS][$];

    function new(input int port, input int count);
      this.port         = port;
      random            = new(32'(16 + port));
      remaining         = count;
      read_percent      = 60;
      lat_percent       = 20;
      error_percent     = 3;
      malformed_percent = 1;
      idle_percent      = 10;
      hot_percent       = 30;
      regions           = 4;
      first_region      = 0;
    endfunction

    function epm_haddr_t own_line();
      return haddr_make(UNIT_OWN, first_region + random.range(0, regions - 1),
                        random.range(0, 1023));
    endfunction

    function void make_hot(input int host, input int count);
      hot[host].delete();
      for (int index = 0; index < count; index++) hot[host].push_back(own_line());
    endfunction

    // A source without a count never runs out.
    virtual function int pending();
      return (hosts.size() == 0) ? 0 : remaining;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      if (remaining == 0 || hosts.size() == 0 || random.chance(idle_percent)) return null;
      host       = hosts[random.range(0, hosts.size() - 1)];
      req        = new();
      req.host   = epm_host_t'(host);
      req.opcode = random.chance(read_percent) ? OPC_READ : OPC_WRITE;
      req.cls    = random.chance(lat_percent) ? CLASS_LAT : CLASS_BW;
      if (random.chance(malformed_percent)) begin
        req.opcode = random.chance(50) ? 3'd0 : 3'(random.range(3, 7));
      end
      if (errors[host].size() != 0 && random.chance(error_percent)) begin
        req.addr = errors[host][random.range(0, errors[host].size() - 1)];
      end else if (hot[host].size() != 0 && random.chance(hot_percent)) begin
        req.addr = hot[host][random.range(0, hot[host].size() - 1)];
      end else begin
        req.addr = own_line();
      end
      if (req.opcode == OPC_WRITE) req.data = random.line();
      if (remaining > 0) remaining--;
      return req;
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class epm_env;
    virtual epm_ctl_if                ctl;
    virtual epm_apb_if                apb_vif;
    virtual epm_host_if               lane_vif [LANES_MAX];
    virtual epm_phy_mon_if            phy_vif;

    bit                               switched;
    bit                               direct;
    int                               ports;
    int                               hosts;
    int                               mem_hosts[$];
    int                               lane_map [MAX_HOSTS];
    epm_backdoor                      backdoor;
    epm_pool_model                    model;
    epm_scoreboard                    sb;
    epm_apb_agent                     apb;
    epm_firmware                      fw;
    epm_host_agent                    agents   [DIRECT_PORTS];
    epm_phy_monitor                   phy;
    epm_pool_setup                    setup;
    epm_random                        random;

    longint unsigned                  core_cycles;
    longint unsigned                  cycle_limit;
    int                               stall_limit;
    string                            test_name;

    // Direct build: lane p is port p. Switched build: lanes 0 and 1 are the
    // two lanes of port 0.
    function new(input bit switched, input virtual epm_ctl_if ctl,
                 input virtual epm_apb_if apb_vif, input virtual epm_host_if lane_vif[LANES_MAX],
                 input virtual epm_phy_mon_if phy_vif, input epm_backdoor backdoor);
      // A negated bit member passed to a bit argument arrives unmasked in
      // this simulator release, so the direct flag is held on its own.
      this.switched = switched;
      direct        = (switched == 1'b0);
      this.ctl      = ctl;
      this.apb_vif  = apb_vif;
      this.lane_vif = lane_vif;
      this.phy_vif  = phy_vif;
      this.backdoor = backdoor;
      ports         = switched ? 1 : DIRECT_PORTS;
      hosts         = switched ? MAX_HOSTS : DIRECT_PORTS;
      if (switched) mem_hosts = '{0, 5, 10, 15};
      else mem_hosts = '{0, 1, 2, 3};
      // Switched build: the lane that carries each host's directed requests.
      // Tests may move any host to either lane.
      foreach (lane_map[host]) lane_map[host] = host % SWITCHED_LANES;
      random        = new(32'hE57E);
      model         = new(hosts);
      sb            = new(model, backdoor, ports, direct);
      apb           = new(apb_vif);
      fw            = new(apb, model);
      phy           = new(phy_vif);
      for (int port = 0; port < ports; port++) begin
        agents[port] = new(port, direct, sb);
        if (switched) begin
          for (int lane = 0; lane < SWITCHED_LANES; lane++) agents[port].add_lane(lane_vif[lane]);
          for (int host = 0; host < hosts; host++) agents[port].host_ids.push_back(host);
        end else begin
          agents[port].add_lane(lane_vif[port]);
          agents[port].host_ids.push_back(port);
        end
      end
      setup         = default_setup();
      core_cycles   = 0;
      cycle_limit   = 1_500_000;
      stall_limit   = 50_000;
    endfunction

    function epm_host_agent agent_of(input int host);
      return agents[switched ? 0 : host];
    endfunction

    function int lane_of(input int host);
      return switched ? lane_map[host] : 0;
    endfunction

    // Next host that owns memory, for ranges onto another owner's extent
    function int next_mem_host(input int host);
      foreach (mem_hosts[index]) if (mem_hosts[index] > host) return mem_hosts[index];
      return mem_hosts[0];
    endfunction

    // ========================================================================
    // Setup
    // ========================================================================

    // Range 0 owns one extent; ranges 1 to 3 lead to another host's extent,
    // a free extent and the end of the extent table; range 4 shadows range 0
    // and must lose to it.
    function epm_pool_setup default_setup();
      epm_pool_setup value;
      value = new(hosts);
      for (int host = 0; host < hosts; host++) begin
        if (switched) begin
          value.host[host].qos.read_limit  = 9'd16;
          value.host[host].qos.credits_lat = RST_SW_CREDITS_LAT;
          value.host[host].qos.credits_bw  = RST_SW_CREDITS_BW;
        end
        value.host[host].set_range(0, UNIT_OWN, 1, own_extent(host));
        value.host[host].set_range(1, UNIT_FOREIGN, 1, own_extent(next_mem_host(host)));
        value.host[host].set_range(2, UNIT_FREE, 1, free_extent(host));
        value.host[host].set_range(3, UNIT_END, 4, END_EXTENT);
        value.host[host].set_range(4, UNIT_OWN, 1, shadow_extent(host));
      end
      foreach (mem_hosts[index]) value.host[mem_hosts[index]].extents.push_back(
          own_extent(mem_hosts[index]));
      return value;
    endfunction

    // Lines that a host may address but must never touch, each guarded by a
    // sentinel burst in the DRAM model
    function void error_targets(input int host, input int per_kind, ref epm_haddr_t targets[$]);
      epm_haddr_t addr;
      for (int index = 0; index < per_kind; index++) begin
        addr = haddr_make(UNIT_FOREIGN, QUIET_REGION + random.range(0, 63), random.range(0, 1023));
        targets.push_back(addr);
        sb.add_sentinel(dline_make(epm_extent_id_t'(own_extent(next_mem_host(host))), addr),
                        random, "other owner's line");

        addr = haddr_make(UNIT_FREE, random.range(0, 4095), random.range(0, 1023));
        targets.push_back(addr);
        sb.add_sentinel(dline_make(epm_extent_id_t'(free_extent(host)), addr), random,
                        "free extent line");

        addr = haddr_make(UNIT_END + random.range(0, 1), random.range(0, 4095), random.range(0, 1023));
        targets.push_back(addr);
        sb.add_sentinel(dline_make(epm_extent_id_t'(END_EXTENT + haddr_unit(addr) - UNIT_END), addr),
                        random, "free extent line at the table end");

        // Past extent 511 the index would wrap to extent 0 or 1
        addr = haddr_make(UNIT_END + 2 + random.range(0, 1), random.range(0, 4095),
                          random.range(0, 1023));
        targets.push_back(addr);
        sb.add_sentinel(dline_make(epm_extent_id_t'(haddr_unit(addr) - UNIT_END - 2), addr),
                        random, "wrapped extent index");

        targets.push_back(haddr_make(UNIT_NONE + random.range(0, 255), random.range(0, 4095),
                                     random.range(0, 1023)));
      end
    endfunction

    // ========================================================================
    // Processes
    // ========================================================================

    task start();
      fork
        count_cycles();
        phy.run();
      join_none
      for (int port = 0; port < ports; port++) begin
        automatic int index = port;
        fork
          agents[index].run();
        join_none
      end
    endtask

    local task count_cycles();
      longint unsigned quiet;
      int              answered;
      quiet    = 0;
      answered = 0;
      forever begin
        @(ctl.core_cb);
        core_cycles++;
        sb.tick($realtime);
        if (core_cycles > cycle_limit) begin
          sb.in_flight_report();
          $fatal(1, "watchdog: %s ran past %0d core cycles", test_name, cycle_limit);
        end
        if (sb.outstanding > 0 && sb.answered == answered) quiet++;
        else quiet = 0;
        answered = sb.answered;
        if (quiet > longint'(stall_limit)) begin
          sb.in_flight_report();
          $fatal(1, "watchdog: %0d requests in flight and no response for %0d core cycles",
                 sb.outstanding, stall_limit);
        end
      end
    endtask

    task wait_cycles(input int cycles);
      repeat (cycles) @(ctl.core_cb);
    endtask

    // ========================================================================
    // Resets
    // ========================================================================

    task power_on();
      ctl.timing     = setup.timing;
      ctl.refresh    = setup.refresh;
      ctl.core_rst_n = 1'b0;
      ctl.host_rst_n = '0;
      ctl.temp_hot   = '0;
      apb.idle();
      wait_cycles(24);
      for (int port = 0; port < ports; port++) set_host_reset(port, 1'b1);
      @(ctl.core_cb);
      ctl.core_rst_n <= 1'b1;
      @(ctl.core_cb);
    endtask

    task set_host_reset(input int port, input bit value);
      @(lane_vif[switched ? 0 : port].cb);
      ctl.host_rst_n[port] <= value;
    endtask

    // Core reset for a number of cycles; an APB read of ID is placed in the
    // first cycle after the reset ends.
    task core_reset(input int cycles);
      core_reset_start();
      wait_cycles(cycles);
      core_reset_end();
    endtask

    task core_reset_start();
      @(ctl.core_cb);
      ctl.core_rst_n <= 1'b0;
    endtask

    task core_reset_end();
      wait_ports_down();
      sb.core_reset($realtime);
      fw.forget_shadows();
      ctl.core_rst_n <= 1'b1;
      apb.expect_read(REG_ID, 32'hFFFF_FFFF, EPM_ID_VALUE, "ID in the first cycle after reset");
    endtask

    task host_reset(input int port, input int host_cycles);
      set_host_reset(port, 1'b0);
      repeat (host_cycles) @(lane_vif[switched ? 0 : port].cb);
      ctl.host_rst_n[port] <= 1'b1;
    endtask

    task wait_ports_down();
      int waited;
      waited = 0;
      for (int port = 0; port < ports; port++) begin
        while (agents[port].ready) begin
          @(ctl.core_cb);
          waited++;
          if (waited > 10000) $fatal(1, "port %0d kept o_port_ready high through a core reset", port);
        end
      end
    endtask

    task wait_ports_ready(input int timeout_cycles = 20000);
      int waited;
      waited = 0;
      for (int port = 0; port < ports; port++) begin
        while (!agents[port].ready) begin
          @(ctl.core_cb);
          waited++;
          if (waited > timeout_cycles) $fatal(1, "port %0d never became ready", port);
        end
      end
    endtask

    // ========================================================================
    // Configuration
    // ========================================================================

    task configure();
      epm_host_agent agent;
      ctl.timing  = setup.timing;
      ctl.refresh = setup.refresh;
      for (int host = 0; host < hosts; host++) begin
        agent                               = agent_of(host);
        agent.credit_limit[host][CLASS_BW]  = int'(setup.host[host].qos.credits_bw);
        agent.credit_limit[host][CLASS_LAT] = int'(setup.host[host].qos.credits_lat);
      end
      fw.configure(setup, switched);
    endtask

    task bring_up();
      power_on();
      configure();
      wait_ports_ready();
    endtask

    // ========================================================================
    // Ending
    // ========================================================================

    // Quiet: every agent has handed out its queued requests, every sent
    // request is answered, and the DRAM has been idle for idle_cycles.
    task wait_quiet(input int timeout_cycles = 200000, input int idle_cycles = QUIET_DRAM_CYCLES);
      int waited;
      bit busy;
      waited = 0;
      do begin
        @(ctl.core_cb);
        waited++;
        busy = sb.outstanding != 0 || phy.idle_cycles() < longint'(idle_cycles);
        for (int port = 0; port < ports; port++) busy |= agents[port].has_waiting();
        if (waited > timeout_cycles) begin
          sb.in_flight_report();
          $fatal(1, "not quiet after %0d cycles: %0d requests in flight, DRAM idle for %0d cycles",
                 waited, sb.outstanding, phy.idle_cycles());
        end
      end while (busy);
    endtask

    function void print_statistics();
      epm_log::info($sformatf("%0d requests sent, %0d responses: %0d OK, %0d MALFORMED, %0d ACCESS, %0d ABORT",
                              sb.sent_count, sb.answered, sb.status_count[STS_OK],
                              sb.status_count[STS_MALFORMED], sb.status_count[STS_ACCESS],
                              sb.status_count[STS_ABORT]));
      epm_log::info($sformatf("%0d reads and %0d writes checked, %0d abandoned, %0d poisoned",
                              sb.reads_checked, sb.writes_checked, sb.abandoned_count,
                              sb.poison_seen));
      for (int cls = 0; cls < 2; cls++) begin
        if (sb.read_latency_count[cls] == 0) continue;
        epm_log::info($sformatf("%s reads: mean %.1f, max %.1f core cycles request to response",
                                cls ? "latency-class" : "bandwidth-class",
                                sb.read_latency_sum[cls] / sb.read_latency_count[cls] / CORE_PERIOD_PS,
                                sb.read_latency_max[cls] / CORE_PERIOD_PS));
      end
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        epm_log::info($sformatf("subchannel %0d: %0d RD, %0d WR, %0d refreshes", sc, phy.reads[sc],
                                phy.writes[sc], phy.refreshes[sc]));
      end
    endfunction

    // Final invariants, then the verdict
    task finish(input int drain_cycles = FINISH_TAIL_CYCLES);
      int compared;
      int skipped;
      longint unsigned violations;
      int waited;
      wait_quiet();
      wait_cycles(drain_cycles);
      waited = drain_cycles;
      while (waited < IMAGE_WAIT_CYCLES &&
             sb.check_image($realtime, compared, skipped, 1'b0) != 0) begin
        wait_cycles(IMAGE_POLL_CYCLES);
        waited += IMAGE_POLL_CYCLES;
      end
      for (int port = 0; port < ports; port++) begin
        if (agents[port].tags_in_use != 0) begin
          epm_log::error($sformatf("port %0d: %0d tags still in use", port, agents[port].tags_in_use));
        end
      end
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        violations = backdoor.violations(sc);
        if (violations != 0) begin
          epm_log::error($sformatf("subchannel %0d DRAM model counted %0d violations", sc, violations));
        end
      end
      void'(sb.check_sentinels());
      void'(sb.check_image($realtime, compared, skipped));
      print_statistics();
      epm_log::info(sb.hints.summary());
      epm_log::info($sformatf("%0d sentinel lines checked, %0d written lines compared with the DRAM image %0d cycles after quiet, %0d left out with more than one legal value",
                              sb.sentinels.size(), compared, waited, skipped));
      if (epm_log::errors != 0) $fatal(1, "%s failed with %0d errors", test_name, epm_log::errors);
      $display("TEST PASSED");
      $finish;
    endtask
  endclass

endpackage
