// ============================================================================
// epm_tests_stress_pkg.sv  Randomized stress of extents, resets and traffic
// ============================================================================

package epm_tests_stress_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;

  // ==========================================================================
  // Stress: extent commands, port resets, scrub and temperature under traffic
  // ==========================================================================

  // Every memory host sends reads and writes of both classes to its own
  // ranges, with some requests aimed at its foreign and free ranges and a
  // few malformed ones. While the traffic runs, one event at a time is drawn:
  // a Reassign of the next owner's extent to the host and back, a Release
  // and Add of the host's own extent, the same with its free extent added in
  // between,
  // a host-port reset alone or during a Release, or a change of the patrol
  // scrub. The temperature flag of each channel is redrawn between events.
  // The scoreboard checks every response against the reference model, and
  // the cycle watchdog of the testbench is the hang check.
  class epm_test_stress extends epm_test;
    localparam int EVENTS = 6;

    epm_traffic_source traffic[DIRECT_PORTS];
    int                event_count[EVENTS];

    function new(input epm_env env);
      super.new(env);
      foreach (event_count[index]) event_count[index] = 0;
    endfunction

    // ---- Traffic ----
    function void use_traffic();
      epm_host_agent agent;
      int            port;
      int            host;
      for (port = 0; port < env.ports; port++) begin
        traffic[port]                   = new(port, -1);
        traffic[port].regions           = random.range(1, 2);
        traffic[port].read_percent      = random.range(40, 80);
        traffic[port].lat_percent       = random.range(10, 40);
        traffic[port].idle_percent      = random.range(0, 30);
        traffic[port].error_percent     = random.range(3, 12);
        traffic[port].malformed_percent = 1;
      end
      foreach (env.mem_hosts[index]) begin
        host  = mem(index);
        agent = env.agent_of(host);
        port  = agent.port;
        traffic[port].hosts.push_back(host);
        traffic[port].make_hot(host, random.range(4, 32));

        // Lines that become legal while an extent is moved here or added
        for (int line = 0; line < 16; line++) begin
          traffic[port].errors[host].push_back(haddr_make(UNIT_FOREIGN, random.range(0, 3),
                                                          random.range(0, 1023)));
          traffic[port].errors[host].push_back(haddr_make(UNIT_FREE, random.range(0, 1),
                                                          random.range(0, 1023)));
        end
        traffic[port].errors[host].push_back(haddr_make(UNIT_NONE, random.range(0, 255),
                                                        random.range(0, 1023)));
      end
      for (port = 0; port < env.ports; port++) begin
        env.agents[port].source              = traffic[port];
        env.agents[port].knobs.rsp_slots     = random.range(4, 24);
        env.agents[port].knobs.hold_max      = random.range(0, 10);
        env.agents[port].knobs.stall_percent = random.range(0, 2);
        env.agents[port].knobs.stall_max     = random.range(10, 200);
      end
    endfunction

    // ---- Events ----
    // An Add that finds every clear slot busy ends BUSY, so firmware tries
    // again once a slot may have come free
    task add_extent(input int host, input int extent);
      epm_extres_e expected;
      int          waited;
      int          tries;
      tries = 0;
      do begin
        if (tries != 0) env.wait_cycles(100);
        command_start(EXTCMD_ADD, host, extent, 1'(random.range(0, 1)), expected);
        command_wait($sformatf("Add of extent %0d for host %0d", extent, host), expected, 20000,
                     waited);
        tries++;
      end while (expected == EXTRES_BUSY && tries < 50);
      if (expected == EXTRES_BUSY) begin
        epm_log::error($sformatf("Add of extent %0d for host %0d still BUSY after %0d tries", extent,
                                 host, tries));
      end
      env.fw.check_extent(extent);
    endtask

    task port_reset(input int host);
      epm_host_req   first;
      epm_host_agent agent;
      int            port;
      port       = env.agent_of(host).port;
      agent      = env.agents[port];
      first      = new(OPC_WRITE, epm_class_e'(random.range(0, 1)),
                       haddr_make(UNIT_OWN, random.range(0, 1), random.range(0, 1023)), random.line());
      first.host = epm_host_t'(host);
      first.lane = env.lane_of(host);
      agent.urgent.push_back(first);
      env.host_reset(port, random.range(1, 20));
      env.wait_ports_ready();
      env.wait_cycles(200);
      if (!agent.first_access_prompt()) begin
        epm_log::error($sformatf("port %0d: first request after its reset not sent with the first credit",
                                 port));
      end
    endtask

    task scrub_change();
      int interval;
      if (random.chance(25)) begin
        env.apb.write(REG_SCRUB_CTRL, 32'h0);
        epm_log::info("patrol scrub off");
      end else begin
        interval = random.range(8, 128);
        env.apb.write(REG_SCRUB_RATE, 32'(random.range(0, 128)));
        env.apb.write(REG_SCRUB_CTRL, {24'(interval), 7'h0, 1'b1});
        epm_log::info($sformatf("patrol scrub on, INTERVAL %0d", interval));
      end
    endtask

    task one_event(input int round, input int choice);
      int host;
      int other;
      host   = mem(random.range(0, env.mem_hosts.size() - 1));
      other  = env.next_mem_host(host);
      event_count[choice]++;
      epm_log::info($sformatf("round %0d: event %0d for host %0d with %0d requests in flight", round,
                              choice, host, env.sb.outstanding));
      case (choice)
        0: begin
          command(EXTCMD_REASSIGN, host, own_extent(other), 1'b0);
          env.wait_cycles(random.range(200, 800));
          command(EXTCMD_REASSIGN, other, own_extent(other), 1'b0);
        end
        1: begin
          command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
          env.wait_cycles(random.range(50, 400));
          add_extent(host, own_extent(host));
        end
        2: begin
          // The clear slot of the own extent goes to the free extent
          command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
          add_extent(host, free_extent(host));
          env.wait_cycles(random.range(200, 800));
          command(EXTCMD_RELEASE, host, free_extent(host), 1'b0);
          add_extent(host, own_extent(host));
        end
        3: port_reset(host);
        4: begin
          fork
            command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
            begin
              env.wait_cycles(random.range(0, 8));
              port_reset(host);
            end
          join
          add_extent(host, own_extent(host));
        end
        default: scrub_change();
      endcase
      env.fw.check_extent(own_extent(host));
      env.fw.check_extent(own_extent(other));
    endtask

    virtual task run();
      int order[$];
      int rounds;
      int swap;
      int value;

      // Each event once per pass, in an order drawn for the pass
      rounds = plusarg_int("rounds", EVENTS);
      for (int round = 0; round < rounds; round++) order.push_back(round % EVENTS);
      for (int index = order.size() - 1; index > 0; index--) begin
        swap         = random.range(0, index);
        value        = order[index];
        order[index] = order[swap];
        order[swap]  = value;
      end

      env.setup.refresh.same_bank = random.chance(70);
      env.bring_up();
      scrub_change();
      use_traffic();
      foreach (order[round]) begin
        env.wait_cycles(random.range(200, 600));
        if (random.chance(40)) env.ctl.temp_hot = 2'(random.range(0, 3));
        one_event(round, order[round]);
      end
      for (int port = 0; port < env.ports; port++) traffic[port].remaining = 0;
      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      env.ctl.temp_hot = 2'b00;
      epm_log::info($sformatf("%0d rounds: %0d moves, %0d Release and Add, %0d with a free extent between, %0d port resets, %0d port resets in a Release, %0d scrub changes; %s refresh",
                              rounds, event_count[0], event_count[1], event_count[2], event_count[3],
                              event_count[4], event_count[5],
                              env.setup.refresh.same_bank ? "same-bank" : "all-bank"));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_stress stress;
    case (name)
      "stress": begin
        stress = new(env);
        return stress;
      end
      default: return null;
    endcase
  endfunction

endpackage
