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
  // Commit timing against the request crossing
  // ==========================================================================

  // Host 3 owns the only extent, and its bandwidth-class reads go to one line
  // of region 0 written at the start. The core and host edges are taken from
  // the clocks, the access phase of each COMMIT from the APB signals, and the
  // pool-write cycle of a request from the crossing figure of section 10.
  // An assertion of the design stops the run through Verilator's $stop at its
  // first failure, so the run exits nonzero and fails.
  virtual class epm_commit_timing_test extends epm_test;
    localparam int      CAPPED         = 3;
    localparam int      LINE           = 77;
    localparam int      FULL_RATE      = 256;
    localparam int      FULL_DEPTH     = 64;
    // A core edge this close to a host edge cannot be placed by prediction
    localparam realtime EDGE_MARGIN_PS = 2.0;

    epm_host_agent agent;
    int            lane;
    epm_haddr_t    addr;
    realtime       core_edge;
    realtime       core_period;
    realtime       commit_starts[$];
    realtime       closest_edges;

    function new(input epm_env env);
      super.new(env);
      core_edge     = 0.0;
      core_period   = CORE_PERIOD_PS;
      closest_edges = HOST_PERIOD_PS;
      addr          = own_line(0, LINE);
    endfunction

    // ---- Clock and bus watchers ----
    task watch_core();
      forever begin
        @(posedge env.ctl.i_core_clk);
        if (core_edge != 0.0) core_period = $realtime - core_edge;
        core_edge = $realtime;
      end
    endtask

    // The first cycle of each COMMIT access phase, seen in its middle
    task watch_commits();
      bit access;
      bit previous;
      previous = 1'b0;
      forever begin
        @(negedge env.ctl.i_core_clk);
        access = env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 &&
            env.apb_vif.pwrite === 1'b1 && env.apb_vif.paddr === REG_COMMIT;
        if (access && !previous) commit_starts.push_back(core_edge);
        previous = access;
      end
    endtask

    // First core edge strictly after a time, from the last edge seen
    function realtime core_edge_after(input realtime at);
      realtime next;
      realtime gap;
      next = core_edge + core_period * ($floor((at - core_edge) / core_period) + 1.0);
      gap  = next - at;
      if (core_period - gap < gap) gap = core_period - gap;
      if (gap < closest_edges) closest_edges = gap;
      return next;
    endfunction

    function bit edge_clear_of(input realtime at);
      realtime next;
      next = core_edge_after(at);
      return next - at >= EDGE_MARGIN_PS && at - (next - core_period) >= EDGE_MARGIN_PS;
    endfunction

    // First host edge strictly after a time
    function realtime host_edge_after(input realtime at);
      realtime origin;
      origin = agent.cycle_start;
      return origin + HOST_PERIOD_PS * ($floor((at - origin) / HOST_PERIOD_PS) + 1.0);
    endfunction

    // Start of the pool-write cycle of a request sampled at a host edge
    function realtime pool_start(input realtime sample_edge);
      return core_edge_after(sample_edge + HOST_PERIOD_PS) + 4.0 * core_period;
    endfunction

    function int cycles_between(input realtime from, input realtime to);
      return int'((to - from) / core_period);
    endfunction

    static function string cycle_text(input int offset);
      if (offset > 0) return $sformatf("c + %0d", offset);
      if (offset < 0) return $sformatf("c - %0d", -offset);
      return "c";
    endfunction

    // ---- Setup ----
    task start_block();
      epm_host_req write;
      for (int host = 0; host < env.hosts; host++) env.setup.host[host].extents.delete();
      env.setup.host[CAPPED].extents.push_back(own_extent(CAPPED));
      use_queues();
      env.power_on();
      env.apb.write(REG_CLEAR_RATE, 32'h0);
      env.configure();
      env.wait_ports_ready();
      agent = env.agent_of(CAPPED);
      lane  = env.lane_of(CAPPED);
      fork
        watch_core();
        watch_commits();
      join_none

      // Data of its own in the line read by every round
      write = send(CAPPED, OPC_WRITE, CLASS_BW, addr);
      wait_answer(write, 80000);
      env.wait_cycles(200);
      agent.log_returns = 1'b1;
    endtask

    // Shadow QoS of the capped host, applied by the next COMMIT
    task set_qos(input bit cap_mode, input int rate, input int depth);
      epm_qos_host_t qos;
      qos             = env.fw.shadow_qos[CAPPED];
      qos.cap_mode    = cap_mode;
      qos.token_rate  = 16'(rate);
      qos.token_depth = 16'(depth);
      env.apb.write(qos_addr(CAPPED, QOS_CTRL_OFS), {30'h0, qos.cap_mode, qos.lat_enable});
      env.apb.write(qos_addr(CAPPED, QOS_TOKEN_OFS), {qos.token_depth, qos.token_rate});
      env.fw.shadow_qos[CAPPED] = qos;
    endtask

    // COMMIT whose setup phase begins at the current core edge
    task commit_now(output realtime access_start);
      int count;
      count = commit_starts.size();
      env.fw.commit();
      if (commit_starts.size() != count + 1) begin
        $fatal(1, "%0d COMMIT access phases seen for one write", commit_starts.size() - count);
      end
      access_start = commit_starts[$];
    endtask

    function bit answered(input epm_host_req req);
      return req.port >= 0 && req_item(req) == null;
    endfunction

    // One answer, status OK, for the host since a count taken earlier; the
    // scoreboard has checked the data against the model
    function void check_one_answer(input epm_host_req req, input int answers_before, input string what);
      int count;
      count = env.sb.host_answered[CAPPED] - answers_before;
      if (count != 1) epm_log::error($sformatf("%s: %0d responses for host %0d, expected 1", what,
                                               count, CAPPED));
      if (!answered(req)) epm_log::error($sformatf("%s: %s never answered", what, req.text()));
      else if (req.rsp_status != STS_OK) begin
        epm_log::error($sformatf("%s: %s answered %s", what, req.text(), req.rsp_status.name()));
      end
    endfunction
  endclass

  // ==========================================================================
  // COMMIT that lowers DEPTH, read crossing beside it
  // ==========================================================================

  // Each round fills the capped host's bucket, writes RATE 0 and DEPTH 0 to
  // the shadow and sends one read whose pool-write cycle lies at c + offset
  // from the access phase c of the COMMIT that applies them. From c + 2 on
  // the read is admitted under the new settings, so it must find the host
  // out of profile and wait until a later COMMIT refills the bucket. Before
  // that the empty bypass may take it under the old settings, so only its
  // single correct answer is checked.
  class epm_test_commit_depth_cut extends epm_commit_timing_test;
    localparam int FILL_CYCLES  = 100;
    localparam int WATCH_CYCLES = 200;
    localparam int TAIL_CYCLES  = 100;
    localparam int PASSES       = 3;
    localparam int OFFSET_FIRST = -1;
    localparam int OFFSET_LAST  = 3;

    int held  [OFFSET_LAST - OFFSET_FIRST + 1];
    int served[OFFSET_LAST - OFFSET_FIRST + 1];

    function new(input epm_env env);
      super.new(env);
      foreach (held[index]) begin
        held[index]   = 0;
        served[index] = 0;
      end
    endfunction

    // Sends a read to be written into the pool in cycle c + offset and
    // places the COMMIT's access phase c to match
    task read_at_commit(input epm_host_req req, input int offset, output realtime access_start,
                        output realtime pool);
      realtime sample_edge;
      realtime setup_edge;
      int      seen;
      do begin
        @(negedge agent.vif[lane].i_clk);
        sample_edge = agent.cycle_start + HOST_PERIOD_PS;
      end while (!edge_clear_of(sample_edge + HOST_PERIOD_PS));
      pool = pool_start(sample_edge);
      if (agent.credits[CAPPED][CLASS_BW] == 0) begin
        $fatal(1, "host %0d holds no bandwidth-class credit for the timed read", CAPPED);
      end
      req.host = epm_host_t'(CAPPED);
      agent.send_now(lane, req);

      // The driver's clocking block lowers the valid only when its own value
      // changes, so the message placed from mid-cycle is taken down here.
      @(negedge agent.vif[lane].i_clk);
      agent.vif[lane].req_valid = 1'b0;

      setup_edge = pool - (offset + 1) * core_period;
      while ($realtime < setup_edge - core_period / 2) env.wait_cycles(1);
      if ($realtime - setup_edge > 1.0 || setup_edge - $realtime > 1.0) begin
        $fatal(1, "COMMIT setup edge missed: at %t, wanted %t", $realtime, setup_edge);
      end
      commit_now(access_start);
      seen = cycles_between(access_start, pool);
      if (seen != offset) begin
        $fatal(1, "read placed at %s, wanted %s (COMMIT access phase at %t, pool write at %t)",
               cycle_text(seen), cycle_text(offset), access_start, pool);
      end
    endtask

    task round(input int pass, input int offset);
      epm_host_req req;
      realtime     access_start;
      realtime     pool;
      int          answers_before;
      int          waited;
      bit          early;
      string       what;

      // Full bucket under the cap
      set_qos(1'b1, FULL_RATE, FULL_DEPTH);
      env.fw.commit();
      env.wait_cycles(FILL_CYCLES + random.range(0, 5));

      // Lowering COMMIT with the read beside it
      set_qos(1'b1, 0, 0);
      answers_before = env.sb.host_answered[CAPPED];
      req    = new(OPC_READ, CLASS_BW, addr);
      read_at_commit(req, offset, access_start, pool);
      what = $sformatf("pass %0d, read written into the pool in %s", pass, cycle_text(offset));

      // No answer while the capped host has no tokens
      waited = 0;
      while (waited < WATCH_CYCLES && !answered(req)) begin
        env.wait_cycles(1);
        waited++;
      end
      early = answered(req);
      if (early) served[offset - OFFSET_FIRST]++;
      else held[offset - OFFSET_FIRST]++;
      epm_log::info($sformatf("%s (COMMIT access phase at %t): %s", what, access_start,
                              early ? $sformatf("answered %0d cycles after the pool write",
                                                cycles_between(pool, req.answered)) :
                                      $sformatf("held for %0d cycles", WATCH_CYCLES)));
      if (offset >= 2 && early) begin
        epm_log::error($sformatf("%s: answered %0d cycles after the pool write, while host %0d was capped with RATE 0 and DEPTH 0",
                                 what, cycles_between(pool, req.answered), CAPPED));
      end

      // A refilling COMMIT releases it
      set_qos(1'b1, FULL_RATE, FULL_DEPTH);
      env.fw.commit();
      wait_answer(req, 2000);
      env.wait_cycles(TAIL_CYCLES);
      check_one_answer(req, answers_before, what);
    endtask

    virtual task run();
      start_block();
      for (int pass = 0; pass < PASSES; pass++) begin
        for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) round(pass, offset);
      end
      for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
        epm_log::info($sformatf("pool write in %s: %0d reads answered before the refill, %0d held",
                                cycle_text(offset), served[offset - OFFSET_FIRST], held[offset - OFFSET_FIRST]));
      end
      epm_log::info($sformatf("closest core edge to a host edge used for placing: %.3f ps",
                              closest_edges));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Bucket settings released by one COMMIT
  // ==========================================================================

  // A read of the capped host waits in the pool with no tokens, and one
  // COMMIT releases it in one of three ways: CAP_MODE cleared, RATE raised
  // or DEPTH raised. Every setting takes effect in the same core cycle, so
  // the read's credit must come back in the same host cycle in all three,
  // at every phase of the COMMIT against the host clock. Stage A grants in
  // c + 2 under the new settings, the credit enters the return FIFO four
  // cycles after the grant and reaches the host in the host cycle that
  // begins at the third host edge after that cycle ends (sections 10 and
  // 12.4), which is checked as well.
  class epm_test_commit_same_cycle extends epm_commit_timing_test;
    localparam int      SETTLE_CYCLES = 20;
    localparam int      HOLD_CYCLES   = 40;
    localparam int      TAIL_CYCLES   = 100;
    localparam int      PHASES        = 6;
    localparam int      VARIANTS      = 3;
    localparam int      GRANT_AFTER   = 2;
    localparam int      CREDIT_AFTER  = 4;
    localparam realtime PHASE_STEP_PS = HOST_PERIOD_PS / PHASES;

    realtime phase_origin;
    realtime seen_after[PHASES][VARIANTS];

    function new(input epm_env env);
      super.new(env);
    endfunction

    static function string variant_text(input int variant);
      case (variant)
        0:       return "CAP_MODE cleared";
        1:       return "RATE 0 to 256";
        default: return "DEPTH 0 to 64";
      endcase
    endfunction

    // Offset of a core edge within the host cycle
    function realtime host_offset(input realtime at);
      realtime offset;
      offset = at - agent.cycle_start;
      return offset - HOST_PERIOD_PS * $floor(offset / HOST_PERIOD_PS);
    endfunction

    // Six core edges fall at six offsets within the host cycle, spaced by a
    // sixth of it; the phase numbers them from the first one seen.
    function int phase_of(input realtime at);
      int step;
      step = int'((host_offset(at) - phase_origin) / PHASE_STEP_PS);
      return ((step % PHASES) + PHASES) % PHASES;
    endfunction

    // Host edge at which the testbench samples the credit of a grant in c + 2
    function realtime credit_expected(input realtime access_start);
      realtime fifo_end;
      realtime first;
      realtime gap;
      fifo_end = access_start + (GRANT_AFTER + CREDIT_AFTER + 1) * core_period;
      first    = host_edge_after(fifo_end);
      gap      = first - fifo_end;
      if (HOST_PERIOD_PS - gap < gap) gap = HOST_PERIOD_PS - gap;
      if (gap < closest_edges) closest_edges = gap;
      if (gap < EDGE_MARGIN_PS) begin
        epm_log::error($sformatf("core edge at %t lies %.3f ps from a host edge, too close to place the credit",
                                 fifo_end, gap));
      end
      return first + 3.0 * HOST_PERIOD_PS;
    endfunction

    task variant_round(input int phase, input int variant);
      epm_host_req req;
      realtime     access_start;
      realtime     expected;
      realtime     seen;
      int          answers_before;
      int          returns;
      int          waited;
      string       what;
      what = $sformatf("phase %0d, %s", phase, variant_text(variant));

      // Empty bucket under the cap, then the variant's held settings
      set_qos(1'b1, 0, 0);
      env.fw.commit();
      env.wait_cycles(SETTLE_CYCLES);
      if (variant == 1) set_qos(1'b1, 0, FULL_DEPTH);
      if (variant == 2) set_qos(1'b1, FULL_RATE, 0);
      if (variant != 0) begin
        env.fw.commit();
        env.wait_cycles(SETTLE_CYCLES);
      end

      // Read held in the pool
      answers_before = env.sb.host_answered[CAPPED];
      returns = agent.returns[CAPPED][CLASS_BW].size();
      req     = send(CAPPED, OPC_READ, CLASS_BW, addr);
      wait_sent(req);
      env.wait_cycles(HOLD_CYCLES);
      if (answered(req) || agent.returns[CAPPED][CLASS_BW].size() != returns) begin
        epm_log::error($sformatf("%s: read admitted before the releasing COMMIT", what));
      end

      // Releasing COMMIT at the phase
      if (variant == 0) set_qos(1'b0, 0, 0);
      else set_qos(1'b1, FULL_RATE, FULL_DEPTH);
      do env.wait_cycles(1); while (phase_of($realtime + core_period) != phase);
      commit_now(access_start);
      expected = credit_expected(access_start);

      waited = 0;
      while (agent.returns[CAPPED][CLASS_BW].size() == returns && waited < 400) begin
        env.wait_cycles(1);
        waited++;
      end
      if (agent.returns[CAPPED][CLASS_BW].size() == returns) begin
        epm_log::error($sformatf("%s: no credit within %0d cycles of the COMMIT", what, waited));
        seen = NEVER;
      end else begin
        seen = agent.returns[CAPPED][CLASS_BW][returns];
      end
      seen_after[phase][variant] = seen - access_start;
      epm_log::info($sformatf("%s: COMMIT access phase at %t (%.1f ps into the host cycle), credit seen at %t, %.2f host cycles later, expected at %t",
                              what, access_start, host_offset(access_start), seen,
                              (seen - access_start) / HOST_PERIOD_PS, expected));
      if (seen != NEVER && (seen - expected > HOST_PERIOD_PS / 2 ||
                            expected - seen > HOST_PERIOD_PS / 2)) begin
        epm_log::error($sformatf("%s: credit seen at %t, %0d host cycles from %t, where a grant in c + 2 puts it",
                                 what, seen, int'((seen - expected) / HOST_PERIOD_PS), expected));
      end

      wait_answer(req, 2000);
      env.wait_cycles(TAIL_CYCLES);
      check_one_answer(req, answers_before, what);
    endtask

    virtual task run();
      realtime difference;
      start_block();
      env.wait_cycles(1);
      phase_origin = host_offset($realtime);
      phase_origin = phase_origin - PHASE_STEP_PS * $floor(phase_origin / PHASE_STEP_PS);
      for (int phase = 0; phase < PHASES; phase++) begin
        for (int variant = 0; variant < VARIANTS; variant++) variant_round(phase, variant);
        for (int variant = 1; variant < VARIANTS; variant++) begin
          difference = seen_after[phase][variant] - seen_after[phase][0];
          if (difference > HOST_PERIOD_PS / 2 || -difference > HOST_PERIOD_PS / 2) begin
            epm_log::error($sformatf("phase %0d: credit after %s %0d host cycles from that after %s",
                                     phase, variant_text(variant),
                                     int'(difference / HOST_PERIOD_PS), variant_text(0)));
          end
        end
      end
      epm_log::info($sformatf("closest core edge to a host edge used for placing: %.3f ps",
                              closest_edges));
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
    epm_test_commit_depth_cut  commit_depth_cut;
    epm_test_commit_same_cycle commit_same_cycle;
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
      "commit_depth_cut": begin
        commit_depth_cut = new(env);
        return commit_depth_cut;
      end
      "commit_same_cycle": begin
        commit_same_cycle = new(env);
        return commit_same_cycle;
      end
      default: return null;
    endcase
  endfunction

endpackage
