// ============================================================================
// epm_tests_feature_pkg.sv  Extent, credit, commit, QoS and histogram tests
// ============================================================================

package epm_tests_feature_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;

  localparam int EXT_INFO_STATE_W = 2;

  // ==========================================================================
  // Shared steps
  // ==========================================================================

  virtual class epm_feature_test extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    // Response credits granted by the host on top of its usual slots
    function void grant(input int host, input int count);
      epm_host_agent agent;
      agent = env.agent_of(host);
      for (int slot = 0; slot < count; slot++) begin
        agent.rsp_to_grant[slot % agent.lanes][host]++;
      end
    endfunction

    // Once traffic has stopped every host holds all its request credits
    task check_credits_home();
      epm_host_agent agent;
      env.wait_cycles(400);
      for (int host = 0; host < env.hosts; host++) begin
        agent = env.agent_of(host);
        for (int cls = 0; cls < 2; cls++) begin
          if (agent.credits[host][cls] != agent.credit_limit[host][cls]) begin
            epm_log::error($sformatf("host %0d holds %0d %s credits after traffic, expected %0d", host,
                                     agent.credits[host][cls], cls ? "latency" : "bandwidth",
                                     agent.credit_limit[host][cls]));
          end
        end
      end
    endtask

    // Reads on a fixed list of lines of one host
    function epm_traffic_source line_traffic(input int host, input epm_haddr_t lines[$],
                                             input int lat_percent);
      epm_traffic_source traffic;
      traffic                   = new(env.agent_of(host).port, -1);
      traffic.read_percent      = 100;
      traffic.lat_percent       = lat_percent;
      traffic.error_percent     = 0;
      traffic.malformed_percent = 0;
      traffic.idle_percent      = 0;
      traffic.hot_percent       = 100;
      traffic.hosts.push_back(host);
      traffic.hot[host]         = lines;
      return traffic;
    endfunction

    // Plain traffic on the own ranges of some hosts, without errors
    function epm_traffic_source own_traffic(input int port, input int count);
      epm_traffic_source traffic;
      traffic                   = new(port, count);
      traffic.error_percent     = 0;
      traffic.malformed_percent = 0;
      traffic.regions           = 4;
      return traffic;
    endfunction

    function int tags_held(input int host);
      int count;
      count = 0;
      for (int tag = 0; tag < TAGS; tag++) if (env.agent_of(host).tag_busy[host][tag] != 0) count++;
      return count;
    endfunction

    function real mean_latency(input realtime total, input int count);
      return count == 0 ? 0.0 : total / count / CORE_PERIOD_PS;
    endfunction
  endclass

  // Several sources on one port, asked in turn, so that every host of a
  // switched port can use either lane
  class epm_mixed_source extends epm_host_source;
    epm_host_source parts[$];
    int             turn;
    int             lane_count[MAX_HOSTS][LANES_MAX];

    function new();
      turn = 0;
      foreach (lane_count[host, lane]) lane_count[host][lane] = 0;
    endfunction

    virtual function int pending();
      int total;
      total = 0;
      foreach (parts[index]) total += parts[index].pending();
      return total;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      for (int tried = 0; tried < parts.size(); tried++) begin
        req  = parts[turn].next(lane, now);
        turn = (turn + 1) % parts.size();
        if (req != null) begin
          lane_count[int'(req.host)][lane]++;
          return req;
        end
      end
      return null;
    endfunction
  endclass

  // ==========================================================================
  // Release with reads in flight
  // ==========================================================================

  class epm_test_release_reads extends epm_feature_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_agent agent;
      epm_extres_e   expected;
      logic [31:0]   info;
      logic [31:0]   status;
      int            host;
      int            extent;
      int            waited;
      int            draining;
      int            late;
      use_queues();
      host   = mem(0);
      extent = own_extent(host);
      agent  = env.agent_of(host);
      agent.host_rsp_slots[host] = 8;
      env.bring_up();

      // Lines written and completed
      for (int line = 0; line < 64; line++) void'(send(host, OPC_WRITE, CLASS_BW, own_line(0, 5 * line)));
      env.wait_quiet();

      // Reads in flight while the host takes its responses slowly
      agent.knobs.hold_min = 20;
      agent.knobs.hold_max = 60;
      for (int line = 0; line < 64; line++) begin
        void'(send(host, OPC_READ, line % 3 == 0 ? CLASS_LAT : CLASS_BW, own_line(0, 5 * line)));
      end
      while (queue[agent.port].size() != 0 || agent.has_waiting()) env.wait_cycles(1);
      env.wait_cycles(10);
      epm_log::info($sformatf("release with %0d requests in flight", env.sb.outstanding));
      command_start(EXTCMD_RELEASE, host, extent, 1'b0, expected);

      // Reads sent after the command was written must get ACCESS
      late = 0;
      for (int line = 0; line < 8; line++) begin
        void'(send(host, OPC_READ, CLASS_BW, own_line(1, line)));
        late++;
      end
      env.apb.write(REG_EXT_SEL, 32'(extent));
      draining = 0;
      do begin
        env.apb.read(REG_EXT_INFO, info);
        env.apb.read(REG_EXT_STATUS, status);
        if (status[0] && epm_ext_state_e'(info[EXT_INFO_STATE_W-1:0]) == EXT_DRAINING) draining++;
      end while (status[0] && draining < 4);
      epm_log::info($sformatf("EXT_INFO read Draining %0d times while the release was busy",
                              draining));
      command_wait("release with reads in flight", expected, 20000, waited);
      env.fw.check_extent(extent);
      agent.knobs.hold_min = 0;
      agent.knobs.hold_max = 0;
      env.wait_quiet();

      // After the release every access by the old owner gets ACCESS
      for (int line = 0; line < 8; line++) begin
        void'(send(host, line % 2 ? OPC_WRITE : OPC_READ, CLASS_BW, own_line(0, 5 * line)));
      end
      env.wait_quiet();

      // Added again, the extent reads zeros where it was written
      command(EXTCMD_ADD, host, extent, 1'b0);
      for (int line = 0; line < 16; line++) void'(send(host, OPC_READ, CLASS_LAT, own_line(0, 5 * line)));
      env.wait_quiet();
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Release not held up by a stalled host
  // ==========================================================================

  class epm_test_release_stalled extends epm_feature_test;
    localparam int RELEASE_LIMIT = 4000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_agent agent;
      int            stalled;
      int            other;
      int            sent_before;
      use_queues();
      stalled = mem(0);
      other   = mem(2);

      // Each lane's requests go out in order in this testbench, so in the
      // switched build the other host uses the lane the stalled one does not
      if (env.switched && env.lane_of(other) == env.lane_of(stalled)) other = mem(1);
      env.setup.host[stalled].qos.read_limit = 9'd4;
      agent = env.agent_of(stalled);
      agent.host_rsp_slots[stalled] = 0;
      env.bring_up();

      for (int line = 0; line < 32; line++) void'(send(other, OPC_WRITE, CLASS_BW, own_line(0, 3 * line)));
      env.wait_quiet();

      // The stalled host takes no responses and its reads past the limit
      // wait in the pool.
      for (int line = 0; line < 48; line++) begin
        void'(send(stalled, OPC_READ, line % 4 == 0 ? CLASS_LAT : CLASS_BW, own_line(0, line)));
      end
      env.wait_cycles(600);
      epm_log::info($sformatf("stalled host has %0d requests sent", agent.sent_count));

      // Another host releases its extent with reads in flight
      for (int line = 0; line < 32; line++) void'(send(other, OPC_READ, CLASS_BW, own_line(0, 3 * line)));
      env.wait_cycles(20);
      command(EXTCMD_RELEASE, other, own_extent(other), 1'b0, RELEASE_LIMIT);

      // The stalled host's own extent: pooled reads fail at admission
      command(EXTCMD_RELEASE, stalled, own_extent(stalled), 1'b0, RELEASE_LIMIT);

      // The stalled host resumes and every request is answered
      grant(stalled, 64);
      env.wait_quiet();
      for (int line = 0; line < 4; line++) void'(send(other, OPC_READ, CLASS_BW, own_line(0, line)));
      env.wait_quiet();
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Every tag of a host in flight, and a host without response credits
  // ==========================================================================

  class epm_test_tags_all extends epm_feature_test;
    // Allowed growth of another host's mean read latency while one host
    // holds back its responses
    localparam real SLOWDOWN_FACTOR = 1.25;
    localparam real SLOWDOWN_CYCLES = 8.0;

    function new(input epm_env env);
      super.new(env);
    endfunction

    task sequential_reads(input int host, input int count, output real mean);
      epm_host_req req;
      realtime     total;
      total = 0.0;
      for (int index = 0; index < count; index++) begin
        req = send(host, OPC_READ, CLASS_BW, own_line(0, 37 * index % 1024));
        wait_answer(req);
        total += answer_time(req) - req.sent;
        env.wait_cycles(random.range(5, 40));
      end
      mean = mean_latency(total, count);
    endtask

    virtual task run();
      epm_host_agent agent;
      int            holder;
      int            other;
      int            reads;
      int            held;
      int            waited;
      real           base_mean;
      real           held_mean;
      real           after_mean;
      use_queues();
      holder = mem(0);
      other  = mem(2);
      agent  = env.agent_of(holder);
      env.bring_up();

      // Lines in the DRAM for both hosts, so that every read takes a read
      // entry and a DRAM access
      for (int index = 0; index < TAGS + 32; index++) begin
        void'(send(holder, OPC_WRITE, CLASS_BW, own_line(1, 7 * index % 1024)));
      end
      for (int index = 0; index < 24; index++) void'(send(other, OPC_WRITE, CLASS_BW,
                                                          own_line(0, 37 * index % 1024)));
      env.wait_quiet();
      env.wait_cycles(2000);
      sequential_reads(other, 24, base_mean);

      // The holder stops granting response credits, then sends reads up to
      // its read limit and writes, until every tag is in flight
      agent.withhold[holder] = 1'b1;
      env.wait_cycles(20);
      held  = agent.rsp_held[holder];
      reads = int'(env.setup.host[holder].qos.read_limit);
      if (reads > TAGS) reads = TAGS;
      for (int index = 0; index < TAGS + held; index++) begin
        void'(send(holder, index < reads + held ? OPC_READ : OPC_WRITE,
                   index % 4 ? CLASS_BW : CLASS_LAT, own_line(1, 7 * index % 1024)));
      end
      waited = 0;
      while (tags_held(holder) < TAGS && waited < 20000) begin
        env.wait_cycles(10);
        waited += 10;
      end
      epm_log::info($sformatf("host %0d has %0d tags in flight (%0d reads sent after its last %0d credits)",
                              holder, tags_held(holder), reads, held));
      if (tags_held(holder) != TAGS) begin
        epm_log::error($sformatf("host %0d reached only %0d tags in flight", holder,
                                 tags_held(holder)));
      end
      env.wait_cycles(1000);

      // Another host is not slowed by the one that takes no responses. The
      // lone figure is the lower of one taken before and one after, since
      // the writes above may still be draining during the first.
      sequential_reads(other, 24, held_mean);
      agent.withhold[holder] = 1'b0;
      grant(holder, TAGS);
      env.wait_quiet();
      env.wait_cycles(2000);
      sequential_reads(other, 24, after_mean);
      if (after_mean < base_mean) base_mean = after_mean;
      epm_log::info($sformatf("host %0d mean read latency %.1f cycles alone, %.1f while host %0d holds %0d responses",
                              other, base_mean, held_mean, holder, TAGS));
      if (held_mean > base_mean * SLOWDOWN_FACTOR + SLOWDOWN_CYCLES) begin
        epm_log::error($sformatf("host %0d slowed from %.1f to %.1f cycles by a host without response credits",
                                 other, base_mean, held_mean));
      end
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Request credits of every host and class spent and returned
  // ==========================================================================

  // Reads of many hosts over every lane; a request is only handed to the
  // driver while its host holds a credit of its class, so that one host
  // never blocks a lane for the others.
  class epm_credit_source extends epm_host_source;
    epm_host_agent agent;
    int            left[MAX_HOSTS][2];
    int            next_host;
    int            made;

    function new(input epm_host_agent agent);
      this.agent = agent;
      next_host  = 0;
      made       = 0;
      foreach (left[host, cls]) left[host][cls] = 0;
    endfunction

    virtual function int pending();
      int total = 0;
      foreach (left[host, cls]) total += left[host][cls];
      return total;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      for (int step = 0; step < 2 * MAX_HOSTS; step++) begin
        host = (next_host + step / 2) % MAX_HOSTS;
        for (int cls = 0; cls < 2; cls++) begin
          if (left[host][cls] == 0 || agent.credits[host][cls] == 0) continue;
          left[host][cls]--;
          made++;
          next_host = (host + 1) % MAX_HOSTS;
          req       = new(OPC_READ, epm_class_e'(cls),
                          haddr_make(UNIT_OWN, cls, (13 * made + host) % 1024));
          req.host  = epm_host_t'(host);
          return req;
        end
      end
      return null;
    endfunction
  endclass

  class epm_test_credits_all extends epm_feature_test;
    localparam int READ_LIMIT = 2;

    int lowest[MAX_HOSTS][2];
    bit watching;

    function new(input epm_env env);
      super.new(env);
    endfunction

    task watch_credits();
      epm_host_agent agent;
      while (watching) begin
        @(env.ctl.core_cb);
        for (int host = 0; host < env.hosts; host++) begin
          agent = env.agent_of(host);
          for (int cls = 0; cls < 2; cls++) begin
            if (agent.ready && agent.credits[host][cls] < lowest[host][cls]) begin
              lowest[host][cls] = agent.credits[host][cls];
            end
          end
        end
      end
    endtask

    virtual task run();
      epm_credit_source sources[DIRECT_PORTS];
      epm_host_agent    agent;
      for (int host = 0; host < env.hosts; host++) begin
        env.setup.host[host].qos.read_limit = 9'(READ_LIMIT);
        env.agent_of(host).host_rsp_slots[host] = 0;
      end
      env.bring_up();
      foreach (lowest[host, cls]) lowest[host][cls] = 1000;
      watching = 1'b1;
      fork
        watch_credits();
      join_none

      // More reads of each class than the host has credits. With no
      // response credits and a read limit, the reads past the limit stay in
      // the pool and keep their credits; hosts without memory keep theirs
      // until the error response is sent.
      for (int port = 0; port < env.ports; port++) begin
        sources[port]          = new(env.agents[port]);
        env.agents[port].source = sources[port];
      end
      for (int host = 0; host < env.hosts; host++) begin
        agent = env.agent_of(host);
        for (int cls = 0; cls < 2; cls++) begin
          sources[agent.port].left[host][cls] = agent.credit_limit[host][cls] + READ_LIMIT + 2;
        end
      end
      env.wait_cycles(3000);
      for (int host = 0; host < env.hosts; host++) begin
        for (int cls = 0; cls < 2; cls++) begin
          if (lowest[host][cls] != 0) begin
            epm_log::error($sformatf("host %0d never spent its last %s credit (lowest %0d)", host,
                                     cls ? "latency" : "bandwidth", lowest[host][cls]));
          end
        end
      end

      // Response credits open, and every credit comes home
      for (int host = 0; host < env.hosts; host++) grant(host, 96);
      for (int port = 0; port < env.ports; port++) begin
        foreach (sources[port].left[host, cls]) begin
          while (sources[port].left[host][cls] != 0) env.wait_cycles(10);
        end
      end
      env.wait_quiet();
      watching = 1'b0;
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Clear slots, zero reads and demand clear
  // ==========================================================================

  class epm_test_extent_clear extends epm_feature_test;
    localparam int OLD_REGION    = 3000;
    localparam int DEMAND_REGION = 3001;
    localparam int DRAIN_CYCLES  = 2000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req req;
      epm_dline_t  dline;
      epm_line_t   stored;
      int          owner;
      int          taker;
      use_queues();
      owner = mem(1);
      taker = mem(0);
      env.bring_up();

      // Four extents clearing after bring-up fill every slot
      expect_clearing(CLEAR_SLOTS, "after four adds");
      command(EXTCMD_ADD, mem(2), free_extent(mem(2)), 1'b0);
      command(EXTCMD_ADD, mem(2), free_extent(mem(2)), 1'b1);
      expect_clearing(CLEAR_SLOTS, "after two refused adds");

      // A clearing extent moves to another host in its own slot
      command(EXTCMD_REASSIGN, mem(2), own_extent(mem(3)), 1'b0);
      expect_clearing(CLEAR_SLOTS, "after a reassign of a clearing extent");
      command(EXTCMD_RELEASE, mem(3), own_extent(mem(3)), 1'b0);
      command(EXTCMD_RELEASE, mem(2), own_extent(mem(3)), 1'b0);
      expect_clearing(CLEAR_SLOTS - 1, "after a release");

      // The old owner's data, far past the background clear
      for (int line = 0; line < 16; line++) begin
        void'(send(owner, OPC_WRITE, CLASS_BW, own_line(OLD_REGION, 64 * line)));
        void'(send(owner, OPC_WRITE, CLASS_BW, own_line(DEMAND_REGION, 64 * line)));
      end
      env.wait_quiet();
      for (int line = 0; line < 16; line++) begin
        dline = dline_make(epm_extent_id_t'(own_extent(owner)), own_line(DEMAND_REGION, 64 * line));
        wait_landed(dline, landed_value(dline));
      end

      // Reassigned with the old owner's reads in flight; the taker reaches
      // the extent through its foreign range and reads zeros
      for (int line = 0; line < 16; line++) void'(send(owner, OPC_READ, CLASS_BW,
                                                       own_line(OLD_REGION, 64 * line)));
      env.wait_cycles(10);
      command(EXTCMD_REASSIGN, taker, own_extent(owner), 1'b0);
      expect_clearing(CLEAR_SLOTS - 1, "after a reassign");
      for (int line = 0; line < 16; line++) begin
        void'(send(taker, OPC_READ, line % 2 ? CLASS_LAT : CLASS_BW,
                   haddr_make(UNIT_FOREIGN, OLD_REGION, 64 * line)));
        void'(send(owner, OPC_READ, CLASS_BW, own_line(OLD_REGION, 64 * line)));
      end
      env.wait_quiet();

      // A write to an uncleared region waits for its demand clear; the rest
      // of the region then holds zeros in the DRAM as well. The check starts
      // from the write's completion, because wait_quiet does not see requests
      // still in the test's queues, and every zero write of the region was
      // admitted before that completion.
      req = send(taker, OPC_WRITE, CLASS_BW, haddr_make(UNIT_FOREIGN, DEMAND_REGION, 64 * 3 + 1));
      void'(send(taker, OPC_READ, CLASS_BW, req.addr));
      for (int line = 0; line < 16; line++) void'(send(taker, OPC_READ, CLASS_LAT,
                                                       haddr_make(UNIT_FOREIGN, DEMAND_REGION,
                                                                  64 * line)));
      wait_answer(req);
      env.wait_quiet();
      env.wait_cycles(DRAIN_CYCLES);
      for (int line = 0; line < 16; line++) begin
        dline  = dline_make(epm_extent_id_t'(own_extent(owner)), own_line(DEMAND_REGION, 64 * line));
        stored = burst_data(env.backdoor.peek(int'(dline_sc(dline)), dline_dram(dline)));
        if (stored != '0) begin
          epm_log::error($sformatf("%s holds old data %0d cycles after the demand clear of its region",
                                   dline_text(dline), DRAIN_CYCLES));
        end
      end
      env.finish();
    endtask

    // Value the owner's completed write left in the line
    function epm_line_t landed_value(input epm_dline_t dline);
      epm_line_t value;
      if (!env.model.settled_value(dline, $realtime, value)) value = '0;
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Demand clear across a restarted clear
  // ==========================================================================

  // A write parks on an uncleared region and its demand clear starts. The
  // extent's clear then restarts (Reassign to the same host, Reassign to
  // another host, Release and Add), and a write of the new tenure to the
  // same region must again be served at demand priority.
  class epm_test_extent_restart extends epm_feature_test;
    localparam int REGION_BASE = 2000;
    localparam int ROUNDS      = 6;

    // One demanded region is 1,024 zero writes in one bank group of each
    // subchannel, about 3,100 cycles at tCCD_L_WR. The background walk is
    // far below the regions used here.
    localparam int DEMAND_CYCLES = 10000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Waits for the answer of a parked write and reports a late one
    task wait_parked(input epm_host_req req, input string what);
      int waited;
      waited = 0;
      while (req.port < 0 || req_item(req) != null) begin
        env.wait_cycles(1);
        waited++;
        if (waited == DEMAND_CYCLES) begin
          epm_log::error($sformatf("%s not answered %0d cycles after it was queued", what,
                                   DEMAND_CYCLES));
        end
      end
      epm_log::info($sformatf("%s answered after %0d cycles", what, waited));
    endtask

    virtual task run();
      epm_host_req first;
      epm_host_req second;
      int          owner;
      int          taker;
      int          extent;
      int          region;
      int          writer;
      epm_haddr_t  addr;
      use_queues();
      owner  = mem(1);
      taker  = mem(0);
      extent = own_extent(owner);
      env.bring_up();

      for (int round = 0; round < ROUNDS; round++) begin
        region = REGION_BASE + round;

        // The owner's write parks and raises its demand, which the restart
        // meets early or while the demanded walk runs
        first = send(owner, OPC_WRITE, CLASS_BW, own_line(region, 5));
        env.wait_cycles(round % 2 ? 400 : 20);

        writer = owner;
        case (round / 2)
          0: command(EXTCMD_REASSIGN, owner, extent, 1'b0);
          1: begin
            command(EXTCMD_REASSIGN, taker, extent, 1'b0);
            writer = taker;
          end
          default: begin
            command(EXTCMD_RELEASE, owner, extent, 1'b0);
            command(EXTCMD_ADD, owner, extent, 1'b0);
          end
        endcase
        wait_parked(first, $sformatf("round %0d: write parked before the restart", round));

        // The new tenure's write to the same region
        addr   = (writer == owner) ? own_line(region, 6) : haddr_make(UNIT_FOREIGN, region, 6);
        second = send(writer, OPC_WRITE, CLASS_BW, addr);
        wait_parked(second, $sformatf("round %0d: write of the new tenure", round));
        void'(send(writer, OPC_READ, CLASS_BW, addr));
        env.wait_quiet();
        if (writer != owner) command(EXTCMD_REASSIGN, owner, extent, 1'b0);
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Extent commands under random traffic
  // ==========================================================================

  class epm_test_extent_traffic extends epm_feature_test;
    epm_traffic_source traffic[DIRECT_PORTS];

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_agent agent;
      int            host;
      int            other;
      int            port;
      int            extent;
      int            choice;
      int            requests;
      requests = plusarg_int("requests", 2400);
      env.bring_up();

      // Own lines, and lines of the next owner's extent, which become legal
      // while that extent is reassigned here
      for (port = 0; port < env.ports; port++) begin
        traffic[port]               = own_traffic(port, requests * env.mem_hosts.size() / env.ports);
        traffic[port].error_percent = 15;
        traffic[port].idle_percent  = random.range(0, 30);
      end
      foreach (env.mem_hosts[index]) begin
        agent = env.agent_of(mem(index));
        port  = agent.port;
        traffic[port].hosts.push_back(mem(index));
        traffic[port].make_hot(mem(index), 16);
        for (int line = 0; line < 24; line++) begin
          traffic[port].errors[mem(index)].push_back(haddr_make(UNIT_FOREIGN, random.range(0, 3),
                                                                random.range(0, 1023)));
        end
      end
      for (port = 0; port < env.ports; port++) begin
        env.agents[port].source              = traffic[port];
        env.agents[port].knobs.rsp_slots     = random.range(4, 24);
        env.agents[port].knobs.hold_max      = random.range(0, 10);
      end

      // Commands at random while the traffic runs
      for (int round = 0; round < 10; round++) begin
        env.wait_cycles(random.range(800, 2500));
        host   = mem(random.range(0, env.mem_hosts.size() - 1));
        other  = env.next_mem_host(host);
        extent = own_extent(other);
        choice = random.range(0, 2);
        epm_log::info($sformatf("round %0d: %0d requests in flight", round, env.sb.outstanding));
        case (choice)
          0: begin
            // Reassign the next owner's extent here, then back
            command(EXTCMD_REASSIGN, host, extent, 1'b0);
            env.wait_cycles(random.range(500, 1500));
            command(EXTCMD_REASSIGN, other, extent, 1'b0);
          end
          1: begin
            command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
            env.wait_cycles(random.range(100, 800));
            command(EXTCMD_ADD, host, own_extent(host), random.range(0, 1));
          end
          default: begin
            // Release naming the wrong owner is refused
            command(EXTCMD_RELEASE, host, extent, 1'b0);
          end
        endcase
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Shadow commit under traffic
  // ==========================================================================

  class epm_test_shadow_commit extends epm_feature_test;
    localparam int UNIT_A = 'h600;
    localparam int UNIT_B = 'h700;
    localparam int UNIT_C = 'h680;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Two ranges swap bases and maps, and a third range and the latency
    // class come and go together, so a half-applied commit shows as wrong
    // data or an ACCESS response.
    function void settings(input int host, input bit swapped);
      epm_host_setup setup;
      setup = env.setup.host[host];
      if (swapped) begin
        setup.set_range(5, UNIT_B, 1, free_extent(host));
        setup.set_range(6, UNIT_A, 1, own_extent(host));
        setup.set_range(7, UNIT_C, 1, own_extent(host));
      end else begin
        setup.set_range(5, UNIT_A, 1, own_extent(host));
        setup.set_range(6, UNIT_B, 1, free_extent(host));
        setup.ranges[7] = '0;
      end
      setup.qos.lat_enable = swapped;
    endfunction

    virtual task run();
      epm_traffic_source reader;
      epm_traffic_source others[DIRECT_PORTS];
      epm_mixed_source   mixed;
      epm_haddr_t        lines[$];
      int                host;
      int                port;
      int                rounds;
      use_queues();
      host   = mem(0);
      rounds = plusarg_int("commits", 24);
      env.bring_up();

      // A second extent for the host, in a slot freed by another host
      command(EXTCMD_RELEASE, mem(3), own_extent(mem(3)), 1'b0);
      command(EXTCMD_ADD, host, free_extent(host), 1'b0);
      for (int line = 0; line < 16; line++) begin
        void'(send(host, OPC_WRITE, CLASS_BW, own_line(0, 8 * line)));
        void'(send(host, OPC_WRITE, CLASS_BW, haddr_make(UNIT_FREE, 0, 8 * line)));
      end

      // The hosts of a switched port share its lanes, so a host whose writes
      // park on an uncleared region would hold both lanes. Their traffic
      // stays in a region cleared here.
      if (env.switched) begin
        for (int index = 1; index <= 2; index++) begin
          void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(0, 1)));
        end
      end
      env.wait_quiet();
      settings(host, 1'b0);
      env.fw.program_host(host, env.setup.host[host]);
      env.fw.commit();

      // Reads of the swapped units, and plain traffic of two other hosts
      for (int line = 0; line < 16; line++) begin
        lines.push_back(haddr_make(UNIT_A, 0, 8 * line));
        lines.push_back(haddr_make(UNIT_B, 0, 8 * line));
        lines.push_back(haddr_make(UNIT_C, 0, 8 * line));
      end
      reader = line_traffic(host, lines, 50);
      queue[env.agent_of(host).port].items[env.lane_of(host)].delete();
      env.agent_of(host).source = reader;
      if (env.switched) begin
        // One port: the reader and two other hosts share both lanes
        mixed = new();
        mixed.parts.push_back(reader);
        for (int index = 1; index <= 2; index++) begin
          others[index]             = own_traffic(0, -1);
          others[index].lat_percent = 0;
          others[index].regions     = 1;
          others[index].hosts.push_back(mem(index));
          mixed.parts.push_back(others[index]);
        end
        env.agents[0].source = mixed;
      end else begin
        for (int index = 1; index <= 2; index++) begin
          port                      = env.agent_of(mem(index)).port;
          others[port]              = own_traffic(port, -1);
          others[port].lat_percent  = 0;
          others[port].hosts.push_back(mem(index));
          env.agents[port].source = others[port];
        end
      end

      for (int round = 0; round < rounds; round++) begin
        env.wait_cycles(random.range(60, 400));
        settings(host, round % 2 == 0);
        env.fw.program_host(host, env.setup.host[host]);
        env.fw.commit();
      end
      reader.remaining = 0;
      foreach (others[index]) if (others[index] != null) others[index].remaining = 0;
      env.wait_quiet();
      epm_log::info($sformatf("%0d commits, %0d responses to requests live across a commit",
                              rounds, env.sb.commit_caught));
      if (env.sb.commit_caught < rounds) begin
        epm_log::error($sformatf("only %0d requests were live across a commit", env.sb.commit_caught));
      end
      if (env.switched) begin
        for (int index = 0; index <= 2; index++) begin
          epm_log::info($sformatf("host %0d: %0d requests on lane 0, %0d on lane 1", mem(index),
                                  mixed.lane_count[mem(index)][0], mixed.lane_count[mem(index)][1]));
          if (mixed.lane_count[mem(index)][0] < rounds || mixed.lane_count[mem(index)][1] < rounds) begin
            epm_log::error($sformatf("host %0d did not use both lanes", mem(index)));
          end
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Token buckets
  // ==========================================================================

  class epm_test_qos_tokens extends epm_feature_test;
    localparam int  CAP_RATE       = 16;
    localparam real RATE_TOLERANCE = 0.05;
    // Latency-class limits over idle, from the specification's targets
    localparam real LAT_MAX_OVER   = 200.0;

    function new(input epm_env env);
      super.new(env);
    endfunction

    function epm_traffic_source saturate(input int host);
      epm_traffic_source traffic;
      traffic                   = own_traffic(env.agent_of(host).port, -1);
      traffic.read_percent      = 100;
      traffic.lat_percent       = 0;
      traffic.idle_percent      = 0;
      traffic.hot_percent       = 0;
      traffic.regions           = 8;
      traffic.hosts.push_back(host);
      env.agent_of(host).source = traffic;
      return traffic;
    endfunction

    // Lines answered for host over a window, in lines per core cycle, and
    // the load hints its responses carried
    task measure(input int host, input int window, output real rate, output int hints[4]);
      int start_count;
      int start_hints[4];
      start_count = env.sb.host_answered[host];
      start_hints = env.sb.hint_count[host];
      env.wait_cycles(window);
      rate = real'(env.sb.host_answered[host] - start_count) / window;
      foreach (hints[hint]) hints[hint] = env.sb.hint_count[host][hint] - start_hints[hint];
    endtask

    // The hint of a response can be bounded from the ports where the pool
    // and tracker are known to be empty or the host known to be out of
    // profile.
    function void check_hints(input int host, input int hints[4], input int lowest,
                              input string when);
      int below;
      below = 0;
      for (int hint = 0; hint < lowest; hint++) below += hints[hint];
      epm_log::info($sformatf("host %0d load hints %s: %0d light, %0d moderate, %0d heavy, %0d severe",
                              host, when, hints[0], hints[1], hints[2], hints[3]));
      if (below != 0) begin
        epm_log::error($sformatf("host %0d: %0d responses %s with a load hint below %0d", host,
                                 below, when, lowest));
      end
    endfunction

    task probe(input int host, input int count, output real worst, output int hints[4]);
      epm_host_req req;
      real         cycles;
      int          start_hints[4];
      start_hints = env.sb.hint_count[host];
      worst = 0.0;
      for (int index = 0; index < count; index++) begin
        req = send(host, OPC_READ, CLASS_LAT, own_line(index % 8, 29 * index % 1024));
        wait_answer(req);
        cycles = (answer_time(req) - req.sent) / CORE_PERIOD_PS;
        if (cycles > worst) worst = cycles;
        env.wait_cycles(random.range(20, 60));
      end
      foreach (hints[hint]) hints[hint] = env.sb.hint_count[host][hint] - start_hints[hint];
    endtask

    virtual task run();
      epm_traffic_source capped_traffic;
      epm_traffic_source free_traffic;
      int                capped;
      int                spender;
      int                prober;
      int                window;
      real               rate;
      real               limit;
      real               idle_worst;
      real               load_worst;
      int                hints[4];
      int                probe_hints[4];
      use_queues();
      capped  = mem(0);
      spender = mem(1);
      prober  = mem(2);
      window  = plusarg_int("qos_window", 6000);
      env.setup.host[capped].qos.cap_mode    = 1'b1;
      env.setup.host[capped].qos.token_rate  = 16'(CAP_RATE);
      env.setup.host[spender].qos.cap_mode   = 1'b0;
      env.setup.host[spender].qos.token_rate = 16'(CAP_RATE);
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      env.bring_up();
      limit = real'(CAP_RATE) / 256.0;

      // Cleared regions, so that reads go to the DRAM
      foreach (env.mem_hosts[index]) begin
        for (int region = 0; region < 8; region++) begin
          void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(region, 0)));
        end
      end
      env.wait_quiet();

      // Lone reads on an idle block: empty pool, full bucket, free tracker
      probe(prober, 24, idle_worst, hints);
      check_hints(prober, hints, 0, "on an idle block");
      if (hints[0] != 24) begin
        epm_log::error($sformatf("host %0d: %0d of 24 lone reads on an idle block carried a hint other than light",
                                 prober, 24 - hints[0]));
      end

      // Capped host alone, after its bucket has emptied
      capped_traffic = saturate(capped);
      env.wait_cycles(2000);
      measure(capped, window, rate, hints);
      check_hints(capped, hints, 2, "while capped and out of profile");
      epm_log::info($sformatf("capped host %0d alone: %.4f lines per cycle, programmed %.4f",
                              capped, rate, limit));
      if (rate > limit * (1.0 + RATE_TOLERANCE) || rate < limit * (1.0 - RATE_TOLERANCE)) begin
        epm_log::error($sformatf("capped host %0d ran at %.4f lines per cycle, programmed %.4f",
                                 capped, rate, limit));
      end
      capped_traffic.remaining = 0;
      env.wait_quiet();

      // Work-conserving host alone uses the idle bandwidth
      free_traffic = saturate(spender);
      env.wait_cycles(500);
      measure(spender, window / 4, rate, hints);
      check_hints(spender, hints, 0, "while using idle bandwidth");
      epm_log::info($sformatf("work-conserving host %0d alone: %.4f lines per cycle, programmed %.4f",
                              spender, rate, limit));
      if (rate < 2.0 * limit) begin
        epm_log::error($sformatf("work-conserving host %0d ran at only %.4f lines per cycle",
                                 spender, rate));
      end

      // Both together: the cap holds and a latency-class host keeps its bound
      capped_traffic.remaining = -1;
      env.agent_of(capped).source = capped_traffic;
      env.wait_cycles(1000);
      fork
        measure(capped, window / 2, rate, hints);
        probe(prober, 16, load_worst, probe_hints);
      join
      epm_log::info($sformatf("under load: capped host %.4f lines per cycle, latency-class worst %.1f cycles against %.1f idle",
                              rate, load_worst, idle_worst));
      if (rate > limit * (1.0 + RATE_TOLERANCE)) begin
        epm_log::error($sformatf("capped host %0d ran at %.4f lines per cycle beside another host",
                                 capped, rate));
      end
      if (load_worst > idle_worst + LAT_MAX_OVER) begin
        epm_log::error($sformatf("latency-class read took %.1f cycles under load, idle worst %.1f",
                                 load_worst, idle_worst));
      end
      capped_traffic.remaining = 0;
      free_traffic.remaining   = 0;
      env.wait_quiet();
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Latency histograms
  // ==========================================================================

  class epm_test_histogram extends epm_feature_test;
    localparam int  SHIFT = 4;
    // Host-side latency less the histogram's, in core cycles: both crossings,
    // the request beat and the response register. An assumption of the
    // testbench, since the specification gives no crossing time.
    localparam real CROSSING_MAX = 24.0;

    function new(input epm_env env);
      super.new(env);
    endfunction

    static function int bin_of(input real cycles);
      int bin;
      if (cycles < 0.0) return 0;
      bin = int'($floor(cycles)) >> SHIFT;
      return bin > BINS - 1 ? BINS - 1 : bin;
    endfunction

    task read_bins(input int lane, input int host, output int counts[BINS]);
      logic [31:0] data;
      for (int bin = 0; bin < BINS; bin++) begin
        env.apb.read(bin_addr(lane, host, bin), data);
        counts[bin] = int'(data);
      end
    endtask

    function int lanes();
      return env.switched ? SWITCHED_LANES : DIRECT_PORTS;
    endfunction

    // Samples of a lane and host live in [after, ...) and answered by now
    function void pick(input int lane, input int host, input realtime sent_after,
                       input realtime answered_after, ref epm_lat_rec_t found[$]);
      found.delete();
      foreach (env.sb.lat_samples[index]) begin
        // A direct-build port has one lane, numbered 0 in its agent
        if ((env.direct ? host : env.sb.lat_samples[index].lane) == lane &&
            env.sb.lat_samples[index].host == host &&
            env.sb.lat_samples[index].sent > sent_after &&
            env.sb.lat_samples[index].answered > answered_after) begin
          found.push_back(env.sb.lat_samples[index]);
        end
      end
    endfunction

    // Every bin against the host-side samples, each of which may fall
    // CROSSING_MAX cycles lower in the histogram
    task check_bins(input int lane, input int host, input string when);
      epm_lat_rec_t samples[$];
      int           counts[BINS];
      int           total;
      int           low;
      int           high;
      real          cycles;
      read_bins(lane, host, counts);
      pick(lane, host, 0.0, 0.0, samples);
      total = 0;
      foreach (counts[bin]) total += counts[bin];
      if (total != samples.size()) begin
        epm_log::error($sformatf("lane %0d host %0d histogram %s holds %0d reads, testbench saw %0d",
                                 lane, host, when, total, samples.size()));
      end
      for (int boundary = 1; boundary < BINS; boundary++) begin
        low   = 0;
        high  = 0;
        total = 0;
        for (int bin = 0; bin < boundary; bin++) total += counts[bin];
        foreach (samples[index]) begin
          cycles = (samples[index].answered - samples[index].sent) / CORE_PERIOD_PS;
          if (bin_of(cycles) < boundary) low++;
          if (bin_of(cycles - CROSSING_MAX) < boundary) high++;
        end
        if (total < low || total > high) begin
          epm_log::error($sformatf("lane %0d host %0d histogram %s: %0d reads below bin %0d, testbench allows %0d to %0d",
                                   lane, host, when, total, boundary, low, high));
        end
      end
      epm_log::info($sformatf("lane %0d host %0d %s: %p", lane, host, when, counts));
    endtask

    task run_traffic(input int count);
      epm_traffic_source traffic[DIRECT_PORTS];
      for (int port = 0; port < env.ports; port++) begin
        traffic[port]              = own_traffic(port, count);
        traffic[port].read_percent = 70;
        env.agents[port].source    = traffic[port];
      end
      foreach (env.mem_hosts[index]) traffic[env.agent_of(mem(index)).port].hosts.push_back(mem(index));
    endtask

    virtual task run();
      epm_lat_rec_t samples[$];
      int           counts[BINS];
      int           total;
      realtime      clear_start;
      realtime      clear_end;
      int           clear_cycles;
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      env.bring_up();
      env.apb.expect_read(REG_HIST_CTRL, '1, 32'(RST_HIST_SHIFT), "HIST_CTRL");
      env.apb.write(REG_HIST_CTRL, 32'(SHIFT));
      clear_cycles = env.switched ? MAX_HOSTS * BINS : BINS;
      env.apb.write(REG_HIST_CLEAR, 32'h1);
      env.wait_cycles(clear_cycles + 8);
      env.sb.keep_samples = 1'b1;

      run_traffic(plusarg_int("requests", 600));
      env.wait_quiet();
      env.wait_cycles(200);
      for (int lane = 0; lane < lanes(); lane++) begin
        foreach (env.mem_hosts[index]) begin
          if (env.direct && mem(index) != lane) continue;
          check_bins(lane, mem(index), "after traffic");
        end
      end

      // Host blocks that saw no reads read zero
      for (int lane = 0; lane < lanes(); lane++) begin
        for (int host = 0; host < MAX_HOSTS; host += 3) begin
          if (env.direct && host == lane) continue;
          pick(lane, host, 0.0, 0.0, samples);
          if (samples.size() != 0) continue;
          read_bins(lane, host, counts);
          total = 0;
          foreach (counts[bin]) total += counts[bin];
          if (total != 0) epm_log::error($sformatf("lane %0d host %0d histogram holds %0d reads, expected none",
                                                   lane, host, total));
        end
      end

      // Cleared under traffic: reads sent after the clear has ended are all
      // counted, and none answered before it began
      run_traffic(plusarg_int("requests", 600));
      env.wait_cycles(1500);
      clear_start = $realtime;
      env.apb.write(REG_HIST_CLEAR, 32'h1);
      clear_end = $realtime + (clear_cycles + 8) * CORE_PERIOD_PS;
      env.wait_quiet();
      env.wait_cycles(200);
      foreach (env.mem_hosts[index]) begin
        for (int lane = 0; lane < lanes(); lane++) begin
          if (env.direct && mem(index) != lane) continue;
          read_bins(lane, mem(index), counts);
          total = 0;
          foreach (counts[bin]) total += counts[bin];
          pick(lane, mem(index), clear_end, 0.0, samples);
          if (total < samples.size()) begin
            epm_log::error($sformatf("lane %0d host %0d: %0d reads counted after the clear, %0d sent after it ended",
                                     lane, mem(index), total, samples.size()));
          end
          pick(lane, mem(index), 0.0, clear_start, samples);
          if (total > samples.size()) begin
            epm_log::error($sformatf("lane %0d host %0d: %0d reads counted after the clear, only %0d answered after it began",
                                     lane, mem(index), total, samples.size()));
          end
          epm_log::info($sformatf("lane %0d host %0d: %0d reads counted after a clear under traffic",
                                  lane, mem(index), total));
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // QoS settings applied by a shadow commit under traffic
  // ==========================================================================

  // A capped host runs at its token rate. Its rate and LAT_ENABLE are
  // written to the shadow registers while it saturates and then committed,
  // so the rate must stay the old one until the commit and be the new one
  // after it, and its latency-class reads must turn from MALFORMED to OK at
  // the same commit.
  class epm_test_qos_commit extends epm_feature_test;
    localparam int  OLD_RATE       = 16;
    localparam int  NEW_RATE       = 40;
    localparam real RATE_TOLERANCE = 0.05;
    localparam int  PROBE_GAP      = 150;
    localparam int  SETTLE         = 400;

    epm_host_req probes[$];
    bit          probing;

    function new(input epm_env env);
      super.new(env);
    endfunction

    function epm_traffic_source saturate(input int host, input int regions);
      epm_traffic_source traffic;
      traffic              = own_traffic(env.agent_of(host).port, -1);
      traffic.read_percent = 100;
      traffic.lat_percent  = 0;
      traffic.idle_percent = 0;
      traffic.hot_percent  = 0;
      traffic.regions      = regions;
      traffic.hosts.push_back(host);
      return traffic;
    endfunction

    // Latency-class reads of the capped host, queued beside its traffic
    task probe_loop(input int host);
      epm_host_agent agent;
      epm_host_req   req;
      int            line;
      agent = env.agent_of(host);
      line  = 0;
      while (probing) begin
        req      = new(OPC_READ, CLASS_LAT, own_line(line % 4, 37 * line % 1024));
        req.host = epm_host_t'(host);
        agent.urgent.push_back(req);
        probes.push_back(req);
        line++;
        env.wait_cycles(PROBE_GAP);
      end
    endtask

    // Bandwidth-class lines answered for the host over a window, in lines
    // per core cycle; the latency-class probes are not counted
    task measure(input int host, input int window, output real rate);
      int      start_count;
      int      probes_in;
      realtime first;
      realtime last;
      start_count = env.sb.host_answered[host];
      first       = $realtime;
      env.wait_cycles(window);
      last      = $realtime;
      probes_in = 0;
      foreach (probes[index]) begin
        if (probes[index].answered > first && probes[index].answered <= last) probes_in++;
      end
      rate = real'(env.sb.host_answered[host] - start_count - probes_in) / window;
    endtask

    function void check_rate(input int host, input real rate, input int programmed,
                             input string when);
      real expected;
      expected = real'(programmed) / 256.0;
      epm_log::info($sformatf("capped host %0d %s: %.4f lines per cycle, expected %.4f", host,
                              when, rate, expected));
      if (rate > expected * (1.0 + RATE_TOLERANCE) || rate < expected * (1.0 - RATE_TOLERANCE)) begin
        epm_log::error($sformatf("capped host %0d %s ran at %.4f lines per cycle, expected %.4f within %0.0f%%",
                                 host, when, rate, expected, 100.0 * RATE_TOLERANCE));
      end
    endfunction

    // Probes sent and answered wholly under one setting must carry its
    // outcome; those that met a commit may carry either.
    function void check_probes(input realtime enable_start, input realtime enable_end,
                               input realtime disable_start, input realtime disable_end,
                               output int malformed, output int accepted);
      malformed = 0;
      accepted  = 0;
      foreach (probes[index]) begin
        epm_host_req req;
        req = probes[index];
        if (req.port < 0) continue;
        if (req.sent > enable_end && req.answered < disable_start) begin
          if (req.rsp_status != STS_OK) begin
            epm_log::error($sformatf("%s: %s while LAT_ENABLE was committed as 1", req.text(),
                                     req.rsp_status.name()));
          end else accepted++;
        end else if (req.answered < enable_start || req.sent > disable_end) begin
          if (req.rsp_status != STS_MALFORMED) begin
            epm_log::error($sformatf("%s: %s while LAT_ENABLE was committed as 0", req.text(),
                                     req.rsp_status.name()));
          end else malformed++;
        end
      end
    endfunction

    virtual task run();
      epm_traffic_source capped_traffic;
      epm_traffic_source other_traffic;
      epm_host_setup     setup;
      int                capped;
      int                other;
      int                window;
      int                malformed;
      int                accepted;
      real               rate;
      realtime           enable_start;
      realtime           enable_end;
      realtime           disable_start;
      realtime           disable_end;
      use_queues();
      capped = mem(0);
      other  = mem(1);
      window = plusarg_int("qos_window", 3000);
      setup  = env.setup.host[capped];
      setup.qos.cap_mode   = 1'b1;
      setup.qos.token_rate = 16'(OLD_RATE);
      setup.qos.lat_enable = 1'b0;
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      env.bring_up();

      // Cleared regions, so that reads go to the DRAM
      for (int region = 0; region < 4; region++) begin
        void'(send(capped, OPC_WRITE, CLASS_BW, own_line(region, 0)));
        void'(send(other, OPC_WRITE, CLASS_BW, own_line(region, 0)));
      end
      env.wait_quiet();

      // Another host's traffic keeps the block busy throughout
      other_traffic              = saturate(other, 4);
      other_traffic.read_percent = 70;
      other_traffic.idle_percent = 40;
      env.agent_of(other).source = other_traffic;
      capped_traffic             = saturate(capped, 4);
      env.agent_of(capped).source = capped_traffic;
      probing = 1'b1;
      fork
        probe_loop(capped);
      join_none
      env.wait_cycles(2000);

      // Old settings live
      measure(capped, window, rate);
      check_rate(capped, rate, OLD_RATE, "before the shadow write");

      // New settings in the shadow registers only
      setup.qos.token_rate = 16'(NEW_RATE);
      setup.qos.lat_enable = 1'b1;
      env.fw.program_host(capped, setup);
      measure(capped, window, rate);
      check_rate(capped, rate, OLD_RATE, "with new settings in the shadow registers");

      // Committed
      enable_start = $realtime;
      env.fw.commit();
      enable_end = $realtime;
      env.wait_cycles(SETTLE);
      measure(capped, window, rate);
      check_rate(capped, rate, NEW_RATE, "after the commit");

      // Back to the old settings with a second commit
      setup.qos.token_rate = 16'(OLD_RATE);
      setup.qos.lat_enable = 1'b0;
      env.fw.program_host(capped, setup);
      measure(capped, window / 2, rate);
      check_rate(capped, rate, NEW_RATE, "with the old settings in the shadow registers");
      disable_start = $realtime;
      env.fw.commit();
      disable_end = $realtime;
      env.wait_cycles(SETTLE);
      measure(capped, window, rate);
      check_rate(capped, rate, OLD_RATE, "after the second commit");

      probing = 1'b0;
      capped_traffic.remaining = 0;
      other_traffic.remaining  = 0;
      env.wait_quiet();

      // The class switched at the commits and only there
      check_probes(enable_start, enable_end, disable_start, disable_end, malformed, accepted);
      epm_log::info($sformatf("%0d latency-class probes: %0d MALFORMED while disabled, %0d OK while enabled",
                              probes.size(), malformed, accepted));
      if (malformed < 8 || accepted < 8) begin
        epm_log::error($sformatf("too few probes on each side of the commits (%0d MALFORMED, %0d OK)",
                                 malformed, accepted));
      end
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Writes held by the token bucket across a restart of their extent
  // ==========================================================================

  // A capped host with an empty bucket keeps its writes in its QoS queue
  // while its own extent is reassigned to it, or released and added back.
  // Every request admitted after the command gets ACCESS, and the command
  // ends only when every request admitted before it has finished, so an OK
  // write completion well after the end breaks the rule. Such a write, if
  // it did complete OK, must then read back with its data, before and after
  // the restarted clear has passed its region.
  class epm_test_held_write_reassign extends epm_feature_test;
    localparam int HELD_RATE    = 2;
    localparam int HELD_WRITES  = 8;
    // Completion after the command end, in core cycles, beyond which a
    // write cannot have been admitted before the command
    localparam int END_MARGIN   = 200;

    function new(input epm_env env);
      super.new(env);
    endfunction

    task restart_case(input int host, input int first_line, input bit reassign);
      epm_host_req writes    [$];
      bit          late_write[$];
      epm_host_req reads [$];
      epm_host_req req;
      epm_extres_e expected;
      int          extent;
      int          waited;
      int          late;
      int          late_ok;
      realtime     ended;
      string       name;
      extent = own_extent(host);
      name   = reassign ? "reassign to the same host" : "release and add back";

      // Region 0 cleared by a first write, which parks until it is
      wait_answer(send(host, OPC_WRITE, CLASS_BW, own_line(0, first_line + 63)), 40000);
      env.wait_cycles(400);

      // Writes behind an empty bucket
      for (int index = 0; index < HELD_WRITES; index++) begin
        writes.push_back(send(host, OPC_WRITE, CLASS_BW, own_line(0, first_line + index)));
      end
      env.wait_cycles(60);
      if (reassign) begin
        command_start(EXTCMD_REASSIGN, host, extent, 1'b0, expected);
        command_wait(name, expected, 20000, waited);
      end else begin
        command_start(EXTCMD_RELEASE, host, extent, 1'b0, expected);
        command_wait(name, expected, 20000, waited);
        ended = $realtime;
        command_start(EXTCMD_ADD, host, extent, 1'b0, expected);
        command_wait(name, expected, 20000, waited);
      end
      if (reassign) ended = $realtime;
      env.fw.check_extent(extent);
      foreach (writes[index]) wait_answer(writes[index], 20000);

      late    = 0;
      late_ok = 0;
      foreach (writes[index]) begin
        req = writes[index];
        late_write.push_back(req.answered > ended + END_MARGIN * CORE_PERIOD_PS);
        if (!late_write[index]) continue;
        late++;
        if (req.rsp_status == STS_OK) begin
          late_ok++;
          epm_log::error($sformatf("%s: %s completed OK %0.0f cycles after the command ended",
                                   name, req.text(), (req.answered - ended) / CORE_PERIOD_PS));
        end
      end
      epm_log::info($sformatf("%s: %0d of %0d held writes answered after the command ended, %0d of them OK",
                              name, late, HELD_WRITES, late_ok));
      if (late < 2) begin
        epm_log::error($sformatf("%s: only %0d writes were still held when the command ended",
                                 name, late));
      end

      // A write completed OK after the command belongs to the new tenure
      // and is read back, then again once the clear has passed its region.
      // Writes completed before it are left to the scoreboard, since the
      // restart may zero them.
      for (int pass = 0; pass < 2; pass++) begin
        reads.delete();
        foreach (writes[index]) begin
          reads.push_back(send(host, OPC_READ, CLASS_LAT, writes[index].addr));
        end
        foreach (reads[index]) wait_answer(reads[index], 20000);
        foreach (writes[index]) begin
          if (!late_write[index] || writes[index].rsp_status != STS_OK) continue;
          if (reads[index].rsp_status != STS_OK || reads[index].rsp_data != writes[index].data) begin
            epm_log::error($sformatf("%s: read %0d of a write completed OK at %t: %s, data %s",
                                     name, pass, writes[index].answered,
                                     reads[index].rsp_status.name(),
                                     reads[index].rsp_data == '0 ? "zero" :
                                     reads[index].rsp_data == writes[index].data ? "written" :
                                     "other"));
          end
        end
        // A write to another line of the region parks until the restarted
        // clear has passed it
        if (pass == 0) begin
          wait_answer(send(host, OPC_WRITE, CLASS_BW, own_line(0, first_line + 40)), 40000);
        end
      end
      env.wait_quiet();
    endtask

    virtual task run();
      epm_host_setup setup;
      int            host;
      use_queues();
      host  = mem(0);
      setup = env.setup.host[host];
      setup.qos.cap_mode    = 1'b1;
      setup.qos.token_rate  = 16'(HELD_RATE);
      setup.qos.token_depth = 16'd1;
      env.bring_up();

      restart_case(host, 0, 1'b1);
      restart_case(host, 16, 1'b0);
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Load hint levels with a known pool
  // ==========================================================================

  // With READ_LIMIT 1 a host's reads are granted one at a time, each after the
  // response of the one before has entered the response FIFO. When a response
  // is made, the requests of the host left in the pool are exactly those not
  // yet answered, so every hint follows from the load hint rule alone. The
  // first phase walks the pool level through every value, and two hosts out
  // of profile add the token level, one with CAP_MODE 0 and one with
  // CAP_MODE 1. A response is checked only when the last request was sent
  // long enough before it to be in the pool, by the crossing times that the
  // scoreboard assumes.
  class epm_test_load_hint extends epm_feature_test;
    localparam int SWITCHED_LAT = 2;
    localparam int SWITCHED_BW  = 10;
    localparam int UNCHECKED    = 3;

    function new(input epm_env env);
      super.new(env);
    endfunction

    task hint_case(input int host, input int lat_reads, input int bw_reads, input int token_level,
                   input string name);
      epm_host_req reads[$];
      epm_host_req order[$];
      epm_host_req item;
      realtime     last_sent;
      int          credits;
      int          queued;
      int          expected;
      int          checked;
      int          wrong;
      int          seen[4];
      credits = int'(env.setup.host[host].qos.credits_lat) +
                int'(env.setup.host[host].qos.credits_bw);
      for (int index = 0; index < lat_reads + bw_reads; index++) begin
        reads.push_back(send(host, OPC_READ, index < lat_reads ? CLASS_LAT : CLASS_BW,
                             own_line(0, 3 * index + 1)));
      end
      foreach (reads[index]) wait_answer(reads[index], 40000);

      // Answer order, which is grant order
      last_sent = 0.0;
      foreach (reads[index]) begin
        if (reads[index].sent > last_sent) last_sent = reads[index].sent;
        item = reads[index];
        order.push_back(item);
        for (int slot = order.size() - 1; slot > 0 && order[slot-1].answered > item.answered; slot--) begin
          order[slot]   = order[slot-1];
          order[slot-1] = item;
        end
      end

      checked = 0;
      wrong   = 0;
      seen    = '{0, 0, 0, 0};
      foreach (order[index]) begin
        queued   = order.size() - 1 - index;
        expected = pool_level(queued, credits);
        if (queued > 0 && token_level > expected) expected = token_level;
        if (order[index].answered - (HINT_OUT_CYCLES + 2) * CORE_PERIOD_PS <
            last_sent + HINT_IN_CYCLES * CORE_PERIOD_PS) begin
          continue;
        end
        checked++;
        seen[expected]++;
        if (order[index].rsp_hint != expected) begin
          wrong++;
          epm_log::error($sformatf("%s: %s answered with %0d requests pooled, hint %0d, expected %0d",
                                   name, order[index].text(), queued, order[index].rsp_hint,
                                   expected));
        end
      end
      epm_log::info($sformatf("%s: %0d of %0d hints checked (%0d light, %0d moderate, %0d heavy, %0d severe expected), %0d wrong",
                              name, checked, order.size(), seen[0], seen[1], seen[2], seen[3],
                              wrong));
      if (checked < order.size() - UNCHECKED) begin
        epm_log::error($sformatf("%s: only %0d of %0d responses came late enough to be checked",
                                 name, checked, order.size()));
      end
    endtask

    virtual task run();
      epm_host_setup setup;
      int            pool_host;
      int            soft_host;
      int            capped_host;
      use_queues();
      pool_host   = mem(0);
      soft_host   = mem(1);
      capped_host = mem(2);
      for (int host = 0; host < env.hosts; host++) begin
        setup = env.setup.host[host];
        if (env.switched) begin
          setup.qos.credits_lat = (host == pool_host || host == soft_host || host == capped_host) ?
              6'(SWITCHED_LAT) : 6'd1;
          setup.qos.credits_bw  = (host == pool_host || host == soft_host || host == capped_host) ?
              6'(SWITCHED_BW) : 6'd1;
        end
        if (host == pool_host || host == soft_host || host == capped_host) begin
          setup.qos.read_limit = 9'd1;
        end
      end
      env.setup.host[soft_host].qos.token_rate    = 16'd0;
      env.setup.host[soft_host].qos.token_depth   = 16'd1;
      env.setup.host[capped_host].qos.cap_mode    = 1'b1;
      env.setup.host[capped_host].qos.token_rate  = 16'd1;
      env.setup.host[capped_host].qos.token_depth = 16'd1;
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      env.bring_up();

      // Region 0 of each host cleared, so that every read goes to the DRAM
      wait_answer(send(pool_host, OPC_WRITE, CLASS_BW, own_line(0, 0)), 40000);
      wait_answer(send(soft_host, OPC_WRITE, CLASS_BW, own_line(0, 0)), 40000);
      wait_answer(send(capped_host, OPC_WRITE, CLASS_BW, own_line(0, 0)), 40000);
      env.wait_quiet();

      hint_case(pool_host, int'(env.setup.host[pool_host].qos.credits_lat),
                int'(env.setup.host[pool_host].qos.credits_bw), 0, "pool level");
      env.wait_quiet();
      hint_case(soft_host, 0, int'(env.setup.host[soft_host].qos.credits_bw), 1,
                "out of profile, CAP_MODE 0");
      env.wait_quiet();
      hint_case(capped_host, 0, int'(env.setup.host[capped_host].qos.credits_bw), 2,
                "out of profile, CAP_MODE 1");
      env.wait_quiet();
      check_credits_home();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Page policy at the PHY interface
  // ==========================================================================

  // One host reads four rows of one bank (subchannel 1, rank 1, bank group 7,
  // bank 0), one read in flight: a row-hit stream, then reads that change row
  // every time, then an idle stretch for the page timer. A reference of the
  // bank replays every command the PHY saw for it since reset, keeps the page
  // timeout T by the rules of the scheduling section, and checks the
  // auto-precharge bit of each of the host's RDs and the cycle of each timer
  // precharge. A request enters its queue between its message and 15 cycles
  // later, and a request of the clear is taken to be queued for at most
  // FOREIGN_WINDOW cycles before its command, so a RD or PRE whose outcome
  // depends on where in those windows a request lies is not checked.
  class epm_test_page_policy extends epm_tests_corner_pkg::epm_corner_test;
    localparam int SC             = 1;
    localparam int RANK           = 1;
    localparam int GROUP          = 7;
    localparam int ROWS           = 4;
    localparam int FIRST_ROW      = 64;
    localparam int HIT_READS      = 16;
    localparam int MISS_READS     = 16;
    localparam int REGROW_READS   = 8;
    localparam int PAIRS          = 6;
    localparam int ENTRY_MAX      = 15;
    localparam int TIMER_DELAY    = 5;
    // WR_AGE_CAP plus T_AGE at the reset values, twice
    localparam int FOREIGN_WINDOW = 2 * (1024 + 81);

    int          adaptive;
    int          page_min;
    int          page_max;
    // The row changes must bring T down to PAGE_MIN, which lone reads reach
    // only when PAGE_MIN is above their round trip
    int          floor;
    int          step;
    epm_dram_addr_t bank;

    // Host reads: message cycle, RD cycle, row and phase (0 hits, 1 row
    // changes, 2 hits again, 3 and 4 the first and second read of a pair,
    // 5 a step down)
    epm_host_req reads [$];
    longint      sent  [$];
    longint      issued[$];
    int          row_of[$];
    int          phase [$];

    // Commands of other requests to the bank: cycle and row
    longint      foreign_at [$];
    int          foreign_row[$];

    // Core cycles with a row command on the subchannel
    bit          row_busy[longint];

    // Reference state of the bank
    int          t_now;
    longint      t_from[$];
    int          t_value[$];

    // Results
    int          checked_rd;
    int          skipped_rd;
    int          timer_checked;
    int          timer_values[int];
    int          kept_hits;
    int          closed_misses;
    int          pair_checked;
    int          pair_closed;

    function new(input epm_env env);
      super.new(env);
      adaptive = plusarg_int("page_adaptive", 1);
      page_min = plusarg_int("page_min", 8);
      page_max = plusarg_int("page_max", 64);
      floor    = plusarg_int("page_floor", 0);
      step     = plusarg_int("page_step", 1);
    endfunction

    // ---- Addresses ----
    // Row k of the extent in bank 0 of the watched bank group
    function epm_haddr_t row_line(input int row, input int col);
      epm_dram_addr_t dram;
      epm_dline_t     dline;
      dram      = '0;
      dram.rank = 1'(RANK);
      dram.bg   = BG_W'(GROUP);
      dram.row  = {epm_extent_id_t'(own_extent(mem(0))), 8'(row)};
      dram.col  = COL_W'(col);
      dline     = dram_dline(SC, dram);
      return haddr_make(UNIT_OWN, int'(dline_region(dline)), int'(dline[9:0]));
    endfunction

    // ---- Page timeout ----
    function void set_t(input longint cycle, input int value);
      t_now = value;
      t_from.push_back(cycle);
      t_value.push_back(value);
    endfunction

    function void grow(input longint cycle);
      if (!adaptive) return;
      set_t(cycle, 2 * t_now >= page_max ? page_max : 2 * t_now + 1);
    endfunction

    function void halve(input longint cycle);
      if (!adaptive) return;
      set_t(cycle, t_now / 2 <= page_min ? page_min : t_now / 2);
    endfunction

    // T as the commands issued up to a cycle have left it
    function int t_at(input longint cycle);
      int value;
      value = adaptive ? page_min : page_max;
      foreach (t_from[index]) if (t_from[index] <= cycle) value = t_value[index];
      return value;
    endfunction

    // ---- Requests that may be queued ----
    // Host read j may be queued in a cycle when it entered by then and its
    // RD is later; it surely is when its latest entry is by then.
    function bit read_queued(input int index, input longint cycle, input longint entered_by,
                             input bit surely);
      longint entry;
      entry = surely ? sent[index] + ENTRY_MAX : sent[index];
      return entry <= entered_by && (issued[index] < 0 || issued[index] > cycle);
    endfunction

    function bit foreign_queued(input int index, input longint cycle, input longint entered_by);
      return foreign_at[index] > cycle && foreign_at[index] - FOREIGN_WINDOW <= entered_by;
    endfunction

    // A request to the row (hit) or to another row (miss) of the bank,
    // entered by one cycle and queued in another
    function bit request_at(input int row, input bit hit, input longint cycle,
                            input longint entered_by, input bit surely, input int skip);
      foreach (reads[index]) begin
        if (index == skip || (row_of[index] == row) != hit) continue;
        if (read_queued(index, cycle, entered_by, surely)) return 1'b1;
      end
      if (surely) return 1'b0;
      foreach (foreign_at[index]) begin
        if ((foreign_row[index] == row) != hit) continue;
        if (foreign_queued(index, cycle, entered_by)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // ---- Log of the bank ----
    function longint cycle_of(input realtime at);
      epm_tests_corner_pkg::epm_corner_event first;
      realtime base;
      first = events[0];
      base  = first.at - (first.clock % SLOTS) * (CORE_PERIOD_PS / SLOTS);
      return first.clock / SLOTS + longint'($floor((at - base) / CORE_PERIOD_PS + 1.0e-6));
    endfunction

    function bit on_bank(input epm_phy_cmd_t cmd);
      return cmd.rank == bank.rank && cmd.bg == bank.bg && cmd.bank == bank.bank;
    endfunction

    function int host_read_of(input epm_phy_cmd_t cmd, input longint cycle);
      foreach (reads[index]) begin
        epm_dram_addr_t dram;
        dram = own_dram(mem(0), reads[index].addr);
        if (issued[index] >= 0 || cycle < sent[index]) continue;
        if (dram.row == cmd.row && dram.col == cmd.col) return index;
      end
      return -1;
    endfunction

    function int row_index(input logic [16:0] row);
      for (int k = 0; k < ROWS; k++) begin
        if (own_dram(mem(0), row_line(FIRST_ROW + k, 0)).row == row) return FIRST_ROW + k;
      end
      return -1 - int'(row);
    endfunction

    // Cycles from due up to a limit in which the timer may rightly be held:
    // another row command took the cycle, or a hit may have been queued
    // Commands of the subchannel in a span of cycles, for a failure report
    function string commands_near(input longint from, input longint to);
      string  text;
      longint cycle;
      text = "";
      foreach (events[index]) begin
        cycle = events[index].clock / SLOTS;
        if (events[index].sc != SC || cycle < from || cycle > to) continue;
        text = {text, $sformatf(" [%0d slot %0d %s r%0d bg%0d b%0d row 0x%0h ap %0d]", cycle,
                                events[index].clock % SLOTS, events[index].cmd.cmd.name(),
                                events[index].cmd.rank, events[index].cmd.bg,
                                events[index].cmd.bank, events[index].cmd.row,
                                events[index].cmd.ap)};
      end
      return text;
    endfunction

    function longint first_unexcused(input int row, input longint due, input longint limit);
      for (longint cycle = due; cycle < limit; cycle++) begin
        if (row_busy.exists(cycle)) continue;
        if (request_at(row, 1'b1, cycle, cycle, 1'b0, -1)) continue;
        return cycle;
      end
      return -1;
    endfunction

    // ---- Replay ----
    task replay();
      epm_phy_cmd_t cmd;
      longint       cycle;
      longint       last;
      longint       due;
      longint       late;
      bit           open;
      int           open_row;
      bit           first_column;
      bit           has_record;
      int           record_row;
      int           row;
      int           index;
      int           t_old;
      bit           keep_sure;
      bit           keep_may;
      bit           prev_act;
      longint       prev_rd;

      // Host RDs and the other requests' commands
      foreach (events[event_index]) begin
        cmd   = events[event_index].cmd;
        cycle = events[event_index].clock / SLOTS;
        if (events[event_index].sc != SC) continue;
        if (cmd.cmd inside {CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB}) begin
          row_busy[cycle] = 1'b1;
        end
        if (!(cmd.cmd inside {CMD_RD, CMD_WR}) || !on_bank(cmd)) continue;
        index = cmd.cmd == CMD_RD ? host_read_of(cmd, cycle) : -1;
        if (index >= 0) begin
          issued[index] = cycle;
        end else begin
          foreign_at.push_back(cycle);
          foreign_row.push_back(row_index(cmd.row));
        end
      end
      foreach (reads[index]) begin
        if (issued[index] < 0) epm_log::error({reads[index].text(), " never reached the PHY"});
      end

      open         = 1'b0;
      open_row     = 0;
      first_column = 1'b0;
      has_record   = 1'b0;
      record_row   = 0;
      last         = 0;
      prev_act     = 1'b0;
      prev_rd      = -1;
      t_now        = adaptive ? page_min : page_max;
      foreach (events[event_index]) begin
        cmd   = events[event_index].cmd;
        cycle = events[event_index].clock / SLOTS;
        if (events[event_index].sc != SC) continue;
        if (cmd.cmd == CMD_PREAB && cmd.rank == bank.rank ||
            cmd.cmd == CMD_PRESB && cmd.rank == bank.rank && cmd.bank == bank.bank) begin
          if (open) has_record = 1'b0;
          open = 1'b0;
          continue;
        end
        if (!on_bank(cmd) || !(cmd.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE})) continue;
        row = row_index(cmd.row);

        // An open row left past its timeout must have been held
        if (open && cmd.cmd != CMD_PRE) begin
          due  = last + t_now + TIMER_DELAY;
          late = cycle > due ? first_unexcused(open_row, due, cycle) : -1;
          if (late >= 0) begin
            epm_log::error($sformatf("row %0d open until %s in cycle %0d, past its timeout %0d from cycle %0d with no hit queued in cycle %0d",
                                     open_row, cmd.cmd.name(), cycle, t_now, last, late));
          end
        end

        case (cmd.cmd)
          CMD_ACT: begin
            if (has_record && record_row == row) grow(cycle);
            open         = 1'b1;
            open_row     = row;
            first_column = 1'b1;
            last         = cycle;
            prev_act     = 1'b1;
          end
          CMD_PRE: begin
            due = last + t_now + TIMER_DELAY;
            if (cycle < due) begin
              if (!request_at(open_row, 1'b0, cycle, cycle, 1'b0, -1)) begin
                epm_log::error($sformatf("PRE of row %0d in cycle %0d, %0d cycles after the bank's last command with T %0d and no request missing the row",
                                         open_row, cycle, cycle - last, t_now));
              end
            end else begin
              late = cycle > due ? first_unexcused(open_row, due, cycle) : -1;
              if (late >= 0) begin
                epm_log::error($sformatf("timer PRE of row %0d in cycle %0d, due in cycle %0d (T %0d after cycle %0d), subchannel commands:%s",
                                         open_row, cycle, due, t_now, last,
                                         commands_near(last, cycle)));
              end else if (!request_at(open_row, 1'b0, cycle, cycle, 1'b0, -1)) begin
                timer_checked++;
                timer_values[t_now] = 1;
              end
            end
            if (cycle - last <= t_now) begin
              halve(cycle);
              has_record = 1'b0;
            end else begin
              has_record = 1'b1;
              record_row = open_row;
            end
            open = 1'b0;
          end
          default: begin
            // RD or WR: the host's RDs are checked against the keep rule
            index = cmd.cmd == CMD_RD ? host_read_of_issued(cycle) : -1;
            if (index >= 0) begin
              t_old     = t_at(cycle - 4);
              keep_sure = request_at(row, 1'b1, cycle, cycle - 1, 1'b1, index) ||
                          (t_old > page_min && !request_at(row, 1'b0, cycle - 2, cycle - 3, 1'b0, index));
              keep_may  = request_at(row, 1'b1, cycle, cycle - 1, 1'b0, index) ||
                          (t_old > page_min && !request_at(row, 1'b0, cycle - 2, cycle - 3, 1'b1, index));
              if (keep_sure == keep_may) begin
                checked_rd++;
                if (phase[index] == 3) pair_checked++;
                if (cmd.ap == keep_sure) begin
                  epm_log::error($sformatf("%s: RD in cycle %0d %s auto-precharge, T %0d (PAGE_MIN %0d), expected %s",
                                           reads[index].text(), cycle, cmd.ap ? "with" : "without",
                                           t_old, page_min, keep_sure ? "the row kept open" : "auto-precharge"));
                end
              end else skipped_rd++;
              if (phase[index] == 0 && prev_rd >= 0 && !prev_act) kept_hits++;
              if (phase[index] == 1 && cmd.ap) closed_misses++;
              if (phase[index] == 3 && cmd.ap) pair_closed++;
              prev_rd  = cycle;
              prev_act = 1'b0;
            end
            if (open && !first_column) grow(cycle);
            first_column = 1'b0;
            last         = cycle;
            if (cmd.ap) begin
              open       = 1'b0;
              has_record = 1'b1;
              record_row = row;
            end
          end
        endcase
      end

      // The row left open at the end must have been closed by the timer
      if (open) begin
        due  = last + t_now + TIMER_DELAY;
        late = first_unexcused(open_row, due, events[$].clock / SLOTS);
        if (late >= 0) begin
          epm_log::error($sformatf("row %0d still open at the end, past its timeout %0d from cycle %0d",
                                   open_row, t_now, last));
        end
      end
    endtask

    function int host_read_of_issued(input longint cycle);
      foreach (issued[index]) if (issued[index] == cycle) return index;
      return -1;
    endfunction

    // ---- Traffic ----
    function int read_start(input int row, input int col, input int in_phase);
      reads.push_back(send(mem(0), OPC_READ, CLASS_BW, row_line(row, col)));
      row_of.push_back(row);
      phase.push_back(in_phase);
      issued.push_back(-1);
      sent.push_back(-1);
      return reads.size() - 1;
    endfunction

    task read_end(input int index);
      wait_answer(reads[index]);
      sent[index] = cycle_of(reads[index].sent);
    endtask

    task read_one(input int row, input int col, input int in_phase);
      read_end(read_start(row, col, in_phase));
      env.wait_cycles(random.range(0, 3));
    endtask

    virtual task run();
      int regions[$];
      int row;
      int previous;
      int region;
      epm_dram_addr_t dram;
      early_write(REG_PAGE, {15'h0, 1'(adaptive), 8'(page_max), 8'(page_min)});
      use_queues();

      // The log starts before the block is enabled, so the reference sees
      // every command to the bank since the core reset
      env.power_on();
      foreach (early_addr[index]) env.apb.write(early_addr[index], early_data[index]);
      start_watch();
      env.configure();
      env.wait_ports_ready();
      bank = own_dram(mem(0), row_line(FIRST_ROW, 0));
      for (int k = 0; k < ROWS; k++) begin
        dram = own_dram(mem(0), row_line(FIRST_ROW + k, 5));
        if (dline_sc(own_dline(mem(0), row_line(FIRST_ROW + k, 5))) != SC || dram.rank != RANK ||
            dram.bg != GROUP || dram.bank != bank.bank || dram.row == bank.row && k != 0) begin
          $fatal(1, "row %0d of the page test is not in the watched bank: %s", k,
                 dline_text(own_dline(mem(0), row_line(FIRST_ROW + k, 5))));
        end
        for (int col = 0; col < 64; col++) begin
          region = int'(dline_region(own_dline(mem(0), row_line(FIRST_ROW + k, col))));
          if (!(region inside {regions})) regions.push_back(region);
        end
      end
      clear_regions(mem(0), regions);
      env.wait_cycles(1500);

      // Row hits, one read in flight
      for (int index = 0; index < HIT_READS; index++) read_one(FIRST_ROW, 8 + index, 0);

      // Every read to another row than the one before
      previous = FIRST_ROW;
      for (int index = 0; index < MISS_READS; index++) begin
        do row = FIRST_ROW + random.range(0, ROWS - 1);
        while (row == previous);
        read_one(row, 30 + index, 1);
        previous = row;
      end

      // Row hits again on the last row, then idle for the timer
      for (int index = 0; index < REGROW_READS; index++) read_one(previous, 50 + index, 2);
      env.wait_cycles(page_max + 100);

      // Two lone reads to two other rows, so that the second precharges
      // within T, then idle for the timer at the new T
      if (step) begin
        row = FIRST_ROW + (previous - FIRST_ROW + 1) % ROWS;
        read_one(row, 56, 5);
        read_one(FIRST_ROW + (row - FIRST_ROW + 1) % ROWS, 57, 5);
        env.wait_cycles(page_max + 100);
      end

      // Pairs to two rows sent together, so that the first RD meets a
      // queued miss
      for (int index = 0; index < PAIRS; index++) begin
        int first;
        int second;
        first  = read_start(FIRST_ROW + index % ROWS, 60 + index % 4, 3);
        second = read_start(FIRST_ROW + (index + 1) % ROWS, 60 + index % 4, 4);
        read_end(first);
        read_end(second);
        env.wait_cycles(page_max + 100);
      end
      stop_watch();
      replay();

      epm_log::info($sformatf("ADAPTIVE %0d PAGE_MIN %0d PAGE_MAX %0d: %0d of %0d row hits found their row open, %0d of %0d row changes closed by auto-precharge, %0d RD checked, %0d left out, %0d timer PRE checked (T %p), %0d of %0d first reads of a pair closed by auto-precharge, %0d commands of other requests to the bank",
                              adaptive, page_min, page_max, kept_hits, HIT_READS - 1,
                              closed_misses, MISS_READS, checked_rd, skipped_rd, timer_checked,
                              timer_values, pair_closed, PAIRS, foreign_at.size()));
      if (checked_rd < (HIT_READS + MISS_READS) * 3 / 4) begin
        epm_log::error($sformatf("only %0d of %0d RD could be checked", checked_rd,
                                 HIT_READS + MISS_READS));
      end
      if (pair_checked < PAIRS / 2) begin
        epm_log::error($sformatf("the first RD of only %0d of %0d pairs could be checked",
                                 pair_checked, PAIRS));
      end
      if (page_max > page_min && timer_checked == 0) begin
        epm_log::error("no timer precharge could be checked");
      end
      if (page_max > page_min) begin
        // Hits keep their row once T is above PAGE_MIN, at most three grows in
        if (kept_hits < HIT_READS - 1 - (adaptive ? 3 : 0)) begin
          epm_log::error($sformatf("only %0d of %0d row hits found their row open", kept_hits,
                                   HIT_READS - 1));
        end
      end else if (kept_hits != 0) begin
        epm_log::error($sformatf("%0d row hits found their row open with PAGE_MAX at PAGE_MIN",
                                 kept_hits));
      end
      if (adaptive && floor) begin
        // A few misses bring T from PAGE_MAX to PAGE_MIN, and then every RD
        // closes its row
        if (closed_misses < MISS_READS - 4) begin
          epm_log::error($sformatf("only %0d of %0d row changes closed their row at once",
                                   closed_misses, MISS_READS));
        end
      end
      if (adaptive) begin
        if (timer_values.num() < 2) begin
          epm_log::error("timer precharges were checked at one value of T only");
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_release_reads   release_reads;
    epm_test_release_stalled release_stalled;
    epm_test_tags_all        tags_all;
    epm_test_credits_all     credits_all;
    epm_test_extent_clear    extent_clear;
    epm_test_extent_restart  extent_restart;
    epm_test_extent_traffic  extent_traffic;
    epm_test_shadow_commit   shadow_commit;
    epm_test_qos_tokens      qos_tokens;
    epm_test_histogram       histogram;
    epm_test_qos_commit      qos_commit;
    epm_test_held_write_reassign held_write_reassign;
    epm_test_load_hint       load_hint;
    epm_test_page_policy     page_policy;
    case (name)
      "corner_release_reads": begin
        release_reads = new(env);
        return release_reads;
      end
      "release_stalled": begin
        release_stalled = new(env);
        return release_stalled;
      end
      "tags_all": begin
        tags_all = new(env);
        return tags_all;
      end
      "credits_all": begin
        credits_all = new(env);
        return credits_all;
      end
      "extent_clear": begin
        extent_clear = new(env);
        return extent_clear;
      end
      "extent_restart": begin
        extent_restart = new(env);
        return extent_restart;
      end
      "extent_traffic": begin
        extent_traffic = new(env);
        return extent_traffic;
      end
      "shadow_commit": begin
        shadow_commit = new(env);
        return shadow_commit;
      end
      "qos_tokens": begin
        qos_tokens = new(env);
        return qos_tokens;
      end
      "histogram": begin
        histogram = new(env);
        return histogram;
      end
      "qos_commit": begin
        qos_commit = new(env);
        return qos_commit;
      end
      "held_write_reassign": begin
        held_write_reassign = new(env);
        return held_write_reassign;
      end
      "load_hint": begin
        load_hint = new(env);
        return load_hint;
      end
      "page_policy": begin
        page_policy = new(env);
        return page_policy;
      end
      default: return null;
    endcase
  endfunction

endpackage
