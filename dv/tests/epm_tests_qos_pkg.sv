// ============================================================================
// epm_tests_qos_pkg.sv  Token bucket, commit and load-hint tests
// ============================================================================

package epm_tests_qos_pkg;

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
  // Request sources
  // ==========================================================================

  // Bandwidth-class traffic of several hosts of one port, each request on a
  // lane drawn at random. A host's request is handed out only while the host
  // holds a credit of the class, so that a host held by its bucket never
  // blocks a lane for the others.
  class epm_stream_source extends epm_host_source;
    epm_host_agent agent;
    epm_random     random;
    int            hosts       [$];
    int            remaining   [MAX_HOSTS];
    int            read_percent[MAX_HOSTS];
    int            idle_percent[MAX_HOSTS];
    int            regions     [MAX_HOSTS];
    int            lane_next   [MAX_HOSTS];
    int            turn;
    int            lane_count  [MAX_HOSTS][LANES_MAX];

    function new(input epm_host_agent agent, input logic [31:0] salt);
      this.agent = agent;
      random     = new(salt);
      turn       = 0;
      foreach (remaining[host]) begin
        remaining[host]    = 0;
        read_percent[host] = 100;
        idle_percent[host] = 0;
        regions[host]      = 1;
        lane_next[host]    = 0;
      end
      foreach (lane_count[host, lane]) lane_count[host][lane] = 0;
    endfunction

    // A count of -1 never runs out
    function void add(input int host, input int count, input int region_count);
      foreach (hosts[index]) if (hosts[index] == host) begin
        remaining[host] = count;
        regions[host]   = region_count;
        return;
      end
      hosts.push_back(host);
      remaining[host] = count;
      regions[host]   = region_count;
    endfunction

    function void stop(input int host);
      remaining[host] = 0;
    endfunction

    virtual function int pending();
      foreach (hosts[index]) if (remaining[hosts[index]] != 0) return 1;
      return 0;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      for (int step = 0; step < hosts.size(); step++) begin
        host = hosts[(turn + step) % hosts.size()];
        if (remaining[host] == 0 || agent.credits[host][CLASS_BW] == 0) continue;
        if (lane != lane_next[host] || random.chance(idle_percent[host])) continue;
        turn            = (turn + step + 1) % hosts.size();
        lane_next[host] = random.range(0, agent.lanes - 1);
        req             = new(random.chance(read_percent[host]) ? OPC_READ : OPC_WRITE,
                              CLASS_BW, haddr_make(UNIT_OWN, random.range(0, regions[host] - 1),
                                                   random.range(0, 1023)));
        req.host        = epm_host_t'(host);
        if (req.opcode == OPC_WRITE) req.data = random.line();
        if (remaining[host] > 0) remaining[host]--;
        lane_count[host][lane]++;
        return req;
      end
      return null;
    endfunction
  endclass

  // Directed requests queued per host, handed to either lane in turn while
  // their host holds a credit of their class
  class epm_credit_queue_source extends epm_host_source;
    epm_host_agent agent;
    epm_host_req   items[MAX_HOSTS][$];
    int            turn;

    function new(input epm_host_agent agent);
      this.agent = agent;
      turn       = 0;
    endfunction

    function void push(input epm_host_req req);
      items[int'(req.host)].push_back(req);
    endfunction

    virtual function int pending();
      int total = 0;
      foreach (items[host]) total += items[host].size();
      return total;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      int host;
      for (int step = 0; step < MAX_HOSTS; step++) begin
        host = (turn + step) % MAX_HOSTS;
        if (items[host].size() == 0) continue;
        if (agent.credits[host][int'(items[host][0].cls)] == 0) continue;
        turn = (host + 1) % MAX_HOSTS;
        return items[host].pop_front();
      end
      return null;
    endfunction
  endclass

  // Directed requests first, then the stream
  class epm_mixed_two extends epm_host_source;
    epm_host_source first;
    epm_host_source second;

    function new(input epm_host_source first, input epm_host_source second);
      this.first  = first;
      this.second = second;
    endfunction

    virtual function int pending();
      return first.pending() + second.pending();
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      req = first.next(lane, now);
      if (req == null) req = second.next(lane, now);
      return req;
    endfunction
  endclass

  // ==========================================================================
  // Shared steps
  // ==========================================================================

  virtual class epm_qos_test extends epm_test;
    epm_stream_source       streams[DIRECT_PORTS];
    epm_credit_queue_source directed[DIRECT_PORTS];

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Every port takes its traffic from a stream and a directed queue
    function void use_sources();
      epm_mixed_two mixed;
      for (int port = 0; port < env.ports; port++) begin
        streams[port]           = new(env.agents[port], 32'(96 + port));
        directed[port]          = new(env.agents[port]);
        mixed                   = new(directed[port], streams[port]);
        env.agents[port].source = mixed;
      end
    endfunction

    function epm_stream_source stream_of(input int host);
      return streams[env.agent_of(host).port];
    endfunction

    function epm_host_req issue(input int host, input logic [OPC_W-1:0] opcode,
                                input epm_class_e cls, input epm_haddr_t addr);
      epm_host_req req;
      req      = new(opcode, cls, addr, opcode == OPC_WRITE ? random.line() : '0);
      req.host = epm_host_t'(host);
      directed[env.agent_of(host).port].push(req);
      return req;
    endfunction

    // One write in each region has the clear engine zero it first
    task clear_regions(input int hosts[$], input int count);
      epm_host_req writes[$];
      foreach (hosts[index]) begin
        for (int region = 0; region < count; region++) begin
          writes.push_back(issue(hosts[index], OPC_WRITE, CLASS_BW, own_line(region, 1023)));
        end
      end
      foreach (writes[index]) wait_answer(writes[index], 80000);
    endtask

    // Answers between two times that a measurement leaves out
    virtual function int excluded_answers(input realtime first, input realtime last);
      return 0;
    endfunction

    // Lines answered for a host over a window, in lines per core cycle
    task measure(input int host, input int window, output real rate, output int hints[4]);
      int      start_count;
      int      start_hints[4];
      realtime first;
      start_count = env.sb.host_answered[host];
      start_hints = env.sb.hint_count[host];
      first       = $realtime;
      env.wait_cycles(window);
      rate = real'(env.sb.host_answered[host] - start_count - excluded_answers(first, $realtime)) /
          window;
      foreach (hints[hint]) hints[hint] = env.sb.hint_count[host][hint] - start_hints[hint];
    endtask

    function void check_rate(input int host, input real rate, input int programmed,
                             input real tolerance, input string when);
      real expected;
      expected = real'(programmed) / 256.0;
      epm_log::info($sformatf("capped host %0d %s: %.4f lines per cycle, programmed %.4f", host,
                              when, rate, expected));
      if (rate > expected * (1.0 + tolerance) || rate < expected * (1.0 - tolerance)) begin
        epm_log::error($sformatf("capped host %0d %s ran at %.4f lines per cycle, programmed %.4f within %0.0f%%",
                                 host, when, rate, expected, 100.0 * tolerance));
      end
    endfunction

    function void check_lanes(input int host, input int least);
      epm_stream_source stream;
      stream = stream_of(host);
      epm_log::info($sformatf("host %0d: %0d requests on lane 0, %0d on lane 1", host,
                              stream.lane_count[host][0], stream.lane_count[host][1]));
      if (env.switched && (stream.lane_count[host][0] < least ||
                           stream.lane_count[host][1] < least)) begin
        epm_log::error($sformatf("host %0d sent fewer than %0d requests on one of the lanes", host,
                                 least));
      end
    endfunction

    // Latency-class reads one at a time; the worst request-to-response time
    task probe(input int host, input int count, input int regions, output real worst,
               output int hints[4]);
      epm_host_req req;
      real         cycles;
      int          start_hints[4];
      start_hints = env.sb.hint_count[host];
      worst       = 0.0;
      for (int index = 0; index < count; index++) begin
        req = issue(host, OPC_READ, CLASS_LAT, own_line(index % regions, 29 * index % 1024));
        wait_answer(req);
        cycles = (answer_time(req) - req.sent) / CORE_PERIOD_PS;
        if (cycles > worst) worst = cycles;
        env.wait_cycles(random.range(20, 60));
      end
      foreach (hints[hint]) hints[hint] = env.sb.hint_count[host][hint] - start_hints[hint];
    endtask

    // In the switched build the port's pool of 64 messages is shared, so the
    // hosts under test get most of it and the others one credit each.
    function void share_pool(input int busy[$], input int credits_lat, input int credits_bw,
                             input int read_limit, input int other_limit);
      epm_host_setup setup;
      bit            is_busy;
      if (!env.switched) return;
      for (int host = 0; host < env.hosts; host++) begin
        setup   = env.setup.host[host];
        is_busy = 1'b0;
        foreach (busy[index]) if (busy[index] == host) is_busy = 1'b1;
        setup.qos.credits_lat = is_busy ? 6'(credits_lat) : 6'd1;
        setup.qos.credits_bw  = is_busy ? 6'(credits_bw) : 6'd1;
        setup.qos.read_limit  = is_busy ? 9'(read_limit) : 9'(other_limit);
      end
    endfunction
  endclass

  // ==========================================================================
  // Token buckets with the hosts spread over both lanes
  // ==========================================================================

  // A capped host is held to its rate alone and beside a work-conserving
  // host, which alone uses the idle bandwidth, while a latency-class host's
  // worst read stays within the specification's maximum over its idle worst.
  class epm_test_qos_tokens_lanes extends epm_qos_test;
    localparam int  CAP_RATE       = 16;
    localparam real RATE_TOLERANCE = 0.05;
    localparam real LAT_MAX_OVER   = 200.0;
    localparam int  REGIONS        = 2;

    function new(input epm_env env);
      super.new(env);
    endfunction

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

    virtual task run();
      int          capped;
      int          spender;
      int          prober;
      int          window;
      real         rate;
      real         limit;
      real         idle_worst;
      real         load_worst;
      int          hints[4];
      int          probe_hints[4];
      capped  = mem(0);
      spender = mem(1);
      prober  = mem(2);
      window  = plusarg_int("qos_window", 6000);
      share_pool('{capped, spender, prober}, 2, 10, 56, 4);
      env.setup.host[capped].qos.cap_mode    = 1'b1;
      env.setup.host[capped].qos.token_rate  = 16'(CAP_RATE);
      env.setup.host[spender].qos.cap_mode   = 1'b0;
      env.setup.host[spender].qos.token_rate = 16'(CAP_RATE);
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      use_sources();
      env.bring_up();
      limit = real'(CAP_RATE) / 256.0;
      clear_regions('{capped, spender, prober}, REGIONS);
      env.wait_quiet();

      // Lone reads on an idle block
      probe(prober, 24, REGIONS, idle_worst, hints);
      check_hints(prober, hints, 0, "on an idle block");
      if (hints[0] != 24) begin
        epm_log::error($sformatf("host %0d: %0d of 24 lone reads on an idle block carried a hint other than light",
                                 prober, 24 - hints[0]));
      end

      // Capped host alone, after its bucket has emptied
      stream_of(capped).add(capped, -1, REGIONS);
      env.wait_cycles(2000);
      measure(capped, window, rate, hints);
      check_hints(capped, hints, 2, "while capped and out of profile");
      check_rate(capped, rate, CAP_RATE, RATE_TOLERANCE, "alone");
      stream_of(capped).stop(capped);
      env.wait_quiet();

      // Work-conserving host alone uses the idle bandwidth
      stream_of(spender).add(spender, -1, REGIONS);
      env.wait_cycles(500);
      measure(spender, window / 4, rate, hints);
      epm_log::info($sformatf("work-conserving host %0d alone: %.4f lines per cycle, programmed %.4f",
                              spender, rate, limit));
      if (rate < 2.0 * limit) begin
        epm_log::error($sformatf("work-conserving host %0d ran at only %.4f lines per cycle",
                                 spender, rate));
      end

      // Both together: the cap holds and the latency-class host keeps its bound
      stream_of(capped).add(capped, -1, REGIONS);
      env.wait_cycles(1000);
      fork
        measure(capped, window / 2, rate, hints);
        probe(prober, 16, REGIONS, load_worst, probe_hints);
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
      stream_of(capped).stop(capped);
      stream_of(spender).stop(spender);
      env.wait_quiet();
      check_lanes(capped, 100);
      check_lanes(spender, 100);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // QoS settings by shadow commit, hosts spread over both lanes
  // ==========================================================================

  // The capped host's rate and latency-class enable follow the live
  // settings only: unchanged by a shadow write, changed by each commit.
  class epm_test_qos_commit_lanes extends epm_qos_test;
    localparam int  OLD_RATE       = 16;
    localparam int  NEW_RATE       = 40;
    localparam real RATE_TOLERANCE = 0.05;
    localparam int  PROBE_GAP      = 150;
    localparam int  SETTLE         = 400;
    localparam int  REGIONS        = 2;

    epm_host_req probes[$];
    bit          probing;

    function new(input epm_env env);
      super.new(env);
    endfunction

    task probe_loop(input int host);
      epm_host_req req;
      int          line;
      line = 0;
      while (probing) begin
        req = issue(host, OPC_READ, CLASS_LAT, own_line(line % REGIONS, 37 * line % 1024));
        probes.push_back(req);
        line++;
        env.wait_cycles(PROBE_GAP);
      end
    endtask

    // Latency-class probes answered in a window are not bandwidth
    virtual function int excluded_answers(input realtime first, input realtime last);
      int count = 0;
      foreach (probes[index]) begin
        if (probes[index].answered > first && probes[index].answered <= last) count++;
      end
      return count;
    endfunction

    // Probes sent and answered wholly under one setting carry its outcome;
    // those that met a commit may carry either.
    function void check_probes(input realtime enable_start, input realtime enable_end,
                               input realtime disable_start, input realtime disable_end,
                               output int malformed, output int accepted);
      epm_host_req req;
      malformed = 0;
      accepted  = 0;
      foreach (probes[index]) begin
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
      epm_host_setup setup;
      int            capped;
      int            other;
      int            window;
      int            malformed;
      int            accepted;
      int            hints[4];
      real           rate;
      realtime       enable_start;
      realtime       enable_end;
      realtime       disable_start;
      realtime       disable_end;
      capped = mem(0);
      other  = mem(1);
      window = plusarg_int("qos_window", 3000);
      share_pool('{capped, other}, 2, 12, 56, 4);
      setup  = env.setup.host[capped];
      setup.qos.cap_mode   = 1'b1;
      setup.qos.token_rate = 16'(OLD_RATE);
      setup.qos.lat_enable = 1'b0;
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      use_sources();
      env.bring_up();
      clear_regions('{capped, other}, REGIONS);
      env.wait_quiet();

      // Another host's traffic keeps the block busy throughout
      stream_of(other).add(other, -1, REGIONS);
      stream_of(other).read_percent[other] = 70;
      stream_of(other).idle_percent[other] = 40;
      stream_of(capped).add(capped, -1, REGIONS);
      probing = 1'b1;
      fork
        probe_loop(capped);
      join_none
      env.wait_cycles(2000);

      // Old settings live
      measure(capped, window, rate, hints);
      check_rate(capped, rate, OLD_RATE, RATE_TOLERANCE, "before the shadow write");

      // New settings in the shadow registers only
      setup.qos.token_rate = 16'(NEW_RATE);
      setup.qos.lat_enable = 1'b1;
      env.fw.program_host(capped, setup);
      measure(capped, window, rate, hints);
      check_rate(capped, rate, OLD_RATE, RATE_TOLERANCE, "with new settings in the shadow registers");

      // Committed
      enable_start = $realtime;
      env.fw.commit();
      enable_end = $realtime;
      env.wait_cycles(SETTLE);
      measure(capped, window, rate, hints);
      check_rate(capped, rate, NEW_RATE, RATE_TOLERANCE, "after the commit");

      // Back to the old settings with a second commit
      setup.qos.token_rate = 16'(OLD_RATE);
      setup.qos.lat_enable = 1'b0;
      env.fw.program_host(capped, setup);
      measure(capped, window / 2, rate, hints);
      check_rate(capped, rate, NEW_RATE, RATE_TOLERANCE, "with the old settings in the shadow registers");
      disable_start = $realtime;
      env.fw.commit();
      disable_end = $realtime;
      env.wait_cycles(SETTLE);
      measure(capped, window, rate, hints);
      check_rate(capped, rate, OLD_RATE, RATE_TOLERANCE, "after the second commit");

      probing = 1'b0;
      stream_of(capped).stop(capped);
      stream_of(other).stop(other);
      env.wait_quiet();

      // The class switched at the commits and only there
      check_probes(enable_start, enable_end, disable_start, disable_end, malformed, accepted);
      epm_log::info($sformatf("%0d latency-class probes: %0d MALFORMED while disabled, %0d OK while enabled",
                              probes.size(), malformed, accepted));
      if (malformed < 8 || accepted < 8) begin
        epm_log::error($sformatf("too few probes on each side of the commits (%0d MALFORMED, %0d OK)",
                                 malformed, accepted));
      end
      check_lanes(capped, 50);
      check_lanes(other, 50);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Tracker level of the load hint
  // ==========================================================================

  // Firmware waits on every subchannel stop every host command, so requests
  // admitted meanwhile keep their tracker entries and the free count F of
  // section 12.3 follows from the ports. Each filler host reads and writes
  // lines of one subchannel only. With RSV_READ at 0 its 32 reads take every
  // read entry of the subchannel, and its writes fill the write entries up
  // to RSV_WRITE free. Zero writes of the background clear may hold up to 8
  // write entries of a subchannel taken before the reads arrived (section
  // 12.2, minimum rate 0), so the expected level is the one that every
  // count of them allows. Probes are messages outside every range, answered
  // ACCESS at decode without entering the pool, from hosts whose pool level
  // is known to be lower than the expected tracker level.
  class epm_test_load_hint_tracker extends epm_qos_test;
    localparam int ENTRIES          = TRACKER_ENTRIES;
    localparam int SC_ENTRIES       = PART_ENTRIES;
    localparam int CLEAR_HELD_MAX   = 8;
    localparam int FIRMWARE_WAIT    = 4095;
    localparam int FIRMWARE_WAITS   = 3;
    localparam int SETTLE_CYCLES    = 300;
    localparam int PROBES           = 8;
    localparam int WRITES_MODERATE  = 17;
    localparam int RSV_MODERATE     = 8;
    localparam int RSV_HEAVY        = 2;

    int fillers[$];
    int probers[$];
    int probe_wrong;
    int probe_count[4];

    function new(input epm_env env);
      super.new(env);
      probe_wrong = 0;
      probe_count = '{0, 0, 0, 0};
    endfunction

    // Tracker level of section 12.3 for a free count
    static function int tracker_level(input int free_entries);
      if (free_entries < 16) return 2;
      if (free_entries < 64) return 1;
      return 0;
    endfunction

    // Level for every free count in [low, high], or -1 when they differ
    static function int level_of_span(input int low, input int high);
      return tracker_level(low) == tracker_level(high) ? tracker_level(low) : -1;
    endfunction

    // Line k of a filler's subchannel in region 0
    static function epm_haddr_t sc_line(input int sc, input int index);
      return haddr_make(UNIT_OWN, 0, ((index >> 2) << 4) | (sc << 2) | (index & 3));
    endfunction

    task set_reserve(input int reserve_read, input int reserve_write);
      env.apb.write(REG_QOS_RSV, {19'h0, 5'(reserve_write), 3'h0, 5'(reserve_read)});
    endtask

    task block_subchannels();
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'(FIRMWARE_WAIT), 16'h0});
        for (int count = 0; count < FIRMWARE_WAITS; count++) begin
          env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
        end
      end
    endtask

    task expect_blocked(input string when);
      logic [31:0] status;
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        env.apb.read(fwq_addr(sc, FWQ_STATUS_OFS), status);
        if (status[FWQ_STATUS_IDLE]) begin
          epm_log::error($sformatf("firmware queue %0d idle %s, so the tracker was not held", sc,
                                   when));
        end
      end
    endtask

    // Every filler's credits of a class home, so its requests were admitted
    task wait_admitted(input epm_class_e cls, input string what);
      epm_host_agent agent;
      int            waited;
      bit            pending;
      waited = 0;
      do begin
        env.wait_cycles(8);
        waited += 8;
        pending = 1'b0;
        foreach (fillers[index]) begin
          agent = env.agent_of(fillers[index]);
          if (directed[agent.port].items[fillers[index]].size() != 0 ||
              agent.credits[fillers[index]][cls] != agent.credit_limit[fillers[index]][cls]) begin
            pending = 1'b1;
          end
        end
        if (waited > 4000) begin
          epm_log::error($sformatf("%s not all admitted after %0d cycles", what, waited));
          pending = 1'b0;
        end
      end while (pending);
      env.wait_cycles(SETTLE_CYCLES);
    endtask

    // Probes from every prober in turn; each answer's hint against the level
    task probe_level(input int expected, input string when);
      epm_host_req req;
      int          wrong;
      wrong = 0;
      for (int round = 0; round < PROBES; round++) begin
        foreach (probers[index]) begin
          req = issue(probers[index], OPC_READ, CLASS_BW,
                      haddr_make(UNIT_NONE, random.range(0, 4095), random.range(0, 1023)));
          wait_answer(req);
          if (req.rsp_status != STS_ACCESS) begin
            epm_log::error($sformatf("%s: probe %s answered %s, expected ACCESS", when, req.text(),
                                     req.rsp_status.name()));
          end
          if (req.rsp_hint != expected) begin
            wrong++;
            epm_log::error($sformatf("%s: probe %s carried load hint %0d, expected %0d", when,
                                     req.text(), req.rsp_hint, expected));
          end
          env.wait_cycles(random.range(4, 24));
        end
      end
      probe_wrong += wrong;
      probe_count[expected] += PROBES * probers.size();
      epm_log::info($sformatf("%s: %0d probes, expected hint %0d, %0d wrong", when,
                              PROBES * probers.size(), expected, wrong));
    endtask

    virtual task run();
      epm_host_setup setup;
      longint        commands[SUBCHANNELS];
      int            expected;
      int            used_low;
      int            used_high;
      int            filler;
      use_sources();
      if (env.switched) begin
        fillers = '{mem(0), mem(1), mem(2), mem(3)};
        probers = '{1, 2, 3, 4};
        for (int host = 0; host < env.hosts; host++) env.setup.host[host].qos.read_limit = 9'd8;
        foreach (fillers[index]) env.setup.host[fillers[index]].qos.read_limit = 9'd40;
      end else begin
        fillers = '{mem(0), mem(1), mem(2), mem(3)};
        probers = '{mem(0), mem(1), mem(2), mem(3)};
      end
      foreach (fillers[index]) begin
        setup = env.setup.host[fillers[index]];
        setup.qos.token_depth = 16'd1024;
      end
      env.power_on();
      env.apb.write(REG_CLEAR_RATE, 32'h0);
      env.configure();
      env.wait_ports_ready();
      clear_regions(fillers, 1);
      env.wait_quiet();
      set_reserve(0, 20);
      probe_level(0, "idle block");

      // Hold every subchannel, then let the clear take what it may
      block_subchannels();
      env.wait_cycles(SETTLE_CYCLES);
      for (int sc = 0; sc < SUBCHANNELS; sc++) commands[sc] = env.phy.reads[sc] + env.phy.writes[sc];

      // Reads: every read entry in use
      foreach (fillers[index]) begin
        for (int line = 0; line < SC_ENTRIES; line++) begin
          void'(issue(fillers[index], OPC_READ, CLASS_BW, sc_line(index, line)));
        end
      end
      wait_admitted(CLASS_BW, "reads");
      used_low  = SUBCHANNELS * SC_ENTRIES;
      used_high = used_low + SUBCHANNELS * CLEAR_HELD_MAX;
      expected  = level_of_span(ENTRIES - used_high, ENTRIES - used_low);
      probe_level(expected, "every read entry in use");

      // Writes up to RSV_MODERATE free entries; each subchannel holds
      // between WRITES_MODERATE and SC_ENTRIES - RSV_MODERATE writes
      set_reserve(0, RSV_MODERATE);
      foreach (fillers[index]) begin
        for (int line = 0; line < WRITES_MODERATE; line++) begin
          void'(issue(fillers[index], OPC_WRITE, CLASS_BW, sc_line(index, 64 + line)));
        end
      end
      env.wait_cycles(SETTLE_CYCLES);
      used_low  = SUBCHANNELS * (SC_ENTRIES + WRITES_MODERATE);
      used_high = SUBCHANNELS * (2 * SC_ENTRIES - RSV_MODERATE);
      expected  = level_of_span(ENTRIES - used_high, ENTRIES - used_low);
      probe_level(expected, "write entries filled to 8 free");

      // Writes up to RSV_HEAVY free entries
      set_reserve(0, RSV_HEAVY);
      foreach (fillers[index]) begin
        for (int line = WRITES_MODERATE; line < SC_ENTRIES - RSV_HEAVY; line++) begin
          void'(issue(fillers[index], OPC_WRITE, CLASS_BW, sc_line(index, 64 + line)));
        end
      end
      env.wait_cycles(SETTLE_CYCLES);
      used_low  = SUBCHANNELS * (2 * SC_ENTRIES - RSV_HEAVY);
      expected  = level_of_span(ENTRIES - used_low, ENTRIES - used_low);
      probe_level(expected, "write entries filled to 2 free");

      // The hold lasted through every probe
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        if (env.phy.reads[sc] + env.phy.writes[sc] != commands[sc]) begin
          epm_log::error($sformatf("subchannel %0d issued %0d RD or WR while held", sc,
                                   env.phy.reads[sc] + env.phy.writes[sc] - commands[sc]));
        end
      end
      expect_blocked("before the last probe was answered");

      // Released, drained, and light again
      for (int sc = 0; sc < SUBCHANNELS; sc++) env.fw.wait_fwq_idle(sc);
      set_reserve(RST_RSV_READ, RST_RSV_WRITE);
      env.wait_quiet();
      env.wait_cycles(SETTLE_CYCLES);
      probe_level(0, "after the hold");

      epm_log::info($sformatf("%0d probes: %0d expected light, %0d moderate, %0d heavy, %0d wrong",
                              probe_count[0] + probe_count[1] + probe_count[2], probe_count[0],
                              probe_count[1], probe_count[2], probe_wrong));
      if (probe_count[1] == 0 || probe_count[2] == 0) begin
        epm_log::error("the moderate or the heavy tracker level was never probed");
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Token level across requests dropped after their grant
  // ==========================================================================

  // A capped host keeps its bandwidth-class credits in use with reads, so
  // its grants follow its bucket. Its port is reset in mid-stream, and later
  // its extent is released with about a pool's worth of reads waiting, which
  // the stage B recheck then drops with ACCESS. Section 12.1 keeps the line
  // of each such grant spent. Every credit that comes back after the
  // advertisement marks one grant, which the reference bucket spends, and
  // each grant must find the bucket in profile. The lines granted over the
  // whole span must not exceed the bucket's allowance, and over a steady
  // window they must reach the programmed rate, so that the bucket is known
  // to be the limit.
  class epm_test_token_drop extends epm_test;
    localparam int RATE        = 32;
    localparam int DEPTH       = 16;
    localparam int IDLE_CYCLES = 600;
    localparam int STEADY      = 800;
    // A credit arrives 7.6 to 8.8 core cycles after its grant when no other
    // credit of the lane is ahead of it (section 10), so the grant lies in
    // the window below before the arrival. Each credit that may have been
    // ahead of it, one that arrived in the host cycle before it or in a run
    // of such cycles, adds a core cycle in the return FIFO and a host cycle
    // in the crossing.
    localparam int  SEEN_MIN   = 6;
    localparam int  SEEN_MAX   = 10;
    localparam real SEEN_AHEAD = 2.2;
    // Reads of the pool passed decode this long before the Release
    localparam int DECODE_GAP  = 60;
    localparam int DROPS_LEAST = 10;

    int  capped;
    int  port;
    bit  feeding;
    epm_host_req reads[$];

    function new(input epm_env env);
      super.new(env);
    endfunction

    task feed();
      while (feeding) begin
        if (queue[port].size() < 2) begin
          reads.push_back(send(capped, OPC_READ, CLASS_BW,
                               own_line(random.range(0, 3), random.range(0, 1023))));
        end
        env.wait_cycles(1);
      end
    endtask

    task start_feed();
      feeding = 1'b1;
      fork
        feed();
      join_none
    endtask

    // Every read handed to the port, none waiting for a credit
    task stop_feed();
      int waited;
      feeding = 1'b0;
      waited  = 0;
      while (queue[port].size() != 0 || env.agents[port].waiting[0] != null) begin
        env.wait_cycles(1);
        waited++;
        if (waited > 20000) $fatal(1, "the capped host's reads were never all sent");
      end
    endtask

    function int returns_between(input realtime from, input realtime to);
      int count;
      count = 0;
      foreach (env.agents[port].returns[capped][CLASS_BW][index]) begin
        if (env.agents[port].returns[capped][CLASS_BW][index] > from &&
            env.agents[port].returns[capped][CLASS_BW][index] <= to) count++;
      end
      return count;
    endfunction

    virtual task run();
      epm_token_ref  bucket;
      epm_host_agent agent;
      epm_extres_e   expected;
      realtime       start;
      realtime       steady_from;
      realtime       released;
      realtime       seen;
      realtime       previous;
      int            ahead;
      real           level;
      real           lowest;
      int            waited;
      int            granted;
      int            steady;
      int            steady_least;
      int            drops;
      int            out_of_profile;
      capped = mem(0);
      port   = env.agent_of(capped).port;
      agent  = env.agents[port];
      env.setup.host[capped].qos.cap_mode    = 1'b1;
      env.setup.host[capped].qos.token_rate  = 16'(RATE);
      env.setup.host[capped].qos.token_depth = 16'(DEPTH);
      use_queues();
      env.bring_up();
      agent.log_returns = 1'b1;

      // Full bucket, then the stream
      env.wait_cycles(IDLE_CYCLES);
      start  = $realtime;
      bucket = new(RATE, DEPTH, start);
      start_feed();
      env.wait_cycles(400);
      steady_from = $realtime;
      env.wait_cycles(STEADY);
      steady = returns_between(steady_from, $realtime);

      // Port reset with the pool full of granted-to-be reads
      stop_feed();
      agent.paused = 1'b1;
      epm_log::info($sformatf("host-port %0d reset with %0d requests in flight", port,
                              env.sb.outstanding));
      env.host_reset(port, 8);
      env.wait_ports_ready();
      waited = 0;
      while (agent.credits[capped][CLASS_BW] < agent.credit_limit[capped][CLASS_BW] ||
             agent.credits[capped][CLASS_LAT] < agent.credit_limit[capped][CLASS_LAT]) begin
        env.wait_cycles(1);
        waited++;
        if (waited > 2000) $fatal(1, "the port's credits were never all advertised");
      end
      agent.paused = 1'b0;
      start_feed();
      env.wait_cycles(800);

      // Release with the pool full of reads that passed decode
      stop_feed();
      env.wait_cycles(DECODE_GAP);
      released = $realtime;
      command_start(EXTCMD_RELEASE, capped, own_extent(capped), 1'b0, expected);
      command_wait("Release with a full pool", expected, 20000, waited);
      env.wait_quiet();
      env.wait_cycles(100);

      // Each grant in profile
      out_of_profile = 0;
      lowest         = real'(DEPTH * 256);
      previous = NEVER;
      ahead    = 0;
      foreach (agent.returns[capped][CLASS_BW][index]) begin
        seen = agent.returns[capped][CLASS_BW][index];
        if (previous != NEVER && seen - previous < 1.5 * CORE_PERIOD_PS) ahead++;
        else ahead = 0;
        previous = seen;
        if (seen <= start) continue;
        level = bucket.level_at(seen - SEEN_MIN * CORE_PERIOD_PS);
        if (level < lowest) lowest = level;
        if (level < 256.0) begin
          out_of_profile++;
          if (out_of_profile <= 8) begin
            epm_log::error($sformatf("grant seen at %t with the bucket at %.0f tokens at most, below one line",
                                     seen, level));
          end
        end
        bucket.spend(seen - (SEEN_MAX + SEEN_AHEAD * ahead) * CORE_PERIOD_PS);
      end

      // Lines over the whole span and over the steady window
      granted      = returns_between(start, $realtime);
      steady_least = RATE * STEADY / 256 - 2;
      drops        = 0;
      foreach (reads[index]) begin
        if (reads[index].sent < released && reads[index].rsp_status == STS_ACCESS) drops++;
      end
      epm_log::info($sformatf("RATE %0d, DEPTH %0d: %0d grants in %0d cycles, allowed %0d; %0d in the steady %0d cycles (at least %0d); lowest bucket at a grant %.0f tokens; %0d reads dropped by the recheck after the Release",
                              RATE, DEPTH, granted, int'(($realtime - start) / CORE_PERIOD_PS),
                              bucket.allowed($realtime), steady, STEADY, steady_least, lowest,
                              drops));
      if (out_of_profile != 0) begin
        epm_log::error($sformatf("%0d grants found the reference bucket below one line", out_of_profile));
      end
      if (granted > bucket.allowed($realtime)) begin
        epm_log::error($sformatf("%0d grants, the bucket allows %0d", granted, bucket.allowed($realtime)));
      end
      if (steady < steady_least) begin
        epm_log::error($sformatf("only %0d grants in the steady window, so the bucket was not the limit",
                                 steady));
      end
      if (drops < DROPS_LEAST) begin
        epm_log::error($sformatf("only %0d reads were dropped by the recheck after the Release, fewer than %0d",
                                 drops, DROPS_LEAST));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_qos_tokens_lanes  qos_tokens_lanes;
    epm_test_qos_commit_lanes  qos_commit_lanes;
    epm_test_load_hint_tracker load_hint_tracker;
    epm_test_token_drop        token_drop;
    case (name)
      "qos_tokens_lanes": begin
        qos_tokens_lanes = new(env);
        return qos_tokens_lanes;
      end
      "qos_commit_lanes": begin
        qos_commit_lanes = new(env);
        return qos_commit_lanes;
      end
      "load_hint_tracker": begin
        load_hint_tracker = new(env);
        return load_hint_tracker;
      end
      "token_drop": begin
        token_drop = new(env);
        return token_drop;
      end
      default: return null;
    endcase
  endfunction

endpackage
