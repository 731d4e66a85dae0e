// ============================================================================
// epm_tests_edge_pkg.sv  Edge cases of extents, admission and resets
// ============================================================================

package epm_tests_edge_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_phy_monitor_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;
  import epm_tests_corner_pkg::*;

  // Section 12.4: a request that meets every grant condition and no other
  // requester enters its queue at most this many core cycles after its
  // message, and its pick reaches the PHY two cycles later
  localparam int ENTRY_LIMIT_CYCLES = 15;
  localparam int PICK_CYCLES        = 2;

  // ==========================================================================
  // Base
  // ==========================================================================

  virtual class epm_edge_test extends epm_corner_test;
    // DRAM line watch: once the line holds the expected value it must keep it
    bit         line_watch_started;
    bit         line_watch_on;
    bit         line_seen;
    bit         line_broken;
    realtime    line_broken_at;
    epm_dline_t line_dline;
    epm_line_t  line_value;

    function new(input epm_env env);
      super.new(env);
      line_watch_started = 1'b0;
      line_watch_on      = 1'b0;
    endfunction

    task set_read_limit(input int host, input int limit);
      env.setup.host[host].qos.read_limit = 9'(limit);
      env.fw.program_host(host, env.setup.host[host]);
      env.fw.commit();
    endtask

    function bit same_line_cmd(input epm_phy_cmd_t cmd, input epm_dram_addr_t dram);
      return cmd.rank == dram.rank && cmd.bg == dram.bg && cmd.bank == dram.bank &&
             cmd.row == dram.row && cmd.col == dram.col;
    endfunction

    // ---- DRAM line watch ----
    task watch_line_start(input epm_dline_t dline, input epm_line_t value);
      line_dline  = dline;
      line_value  = value;
      line_seen   = 1'b0;
      line_broken = 1'b0;
      if (!line_watch_started) begin
        line_watch_started = 1'b1;
        fork
          watch_line();
        join_none
      end
      line_watch_on = 1'b1;
    endtask

    local task watch_line();
      epm_line_t now;
      forever begin
        env.wait_cycles(1);
        if (!line_watch_on || line_broken) continue;
        now = burst_data(env.backdoor.peek(int'(dline_sc(line_dline)), dline_dram(line_dline)));
        if (now == line_value) line_seen = 1'b1;
        else if (line_seen) begin
          line_broken    = 1'b1;
          line_broken_at = $realtime;
        end
      end
    endtask

    function void watch_line_stop();
      line_watch_on = 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Stale mark of an epoch flip
  // ==========================================================================

  // A stream of reads and writes of one host to its own extent meets the
  // epoch flip of a Release, followed 100 cycles later by an Add to the same
  // host, or of a Reassign to the same host. The command is written 0 to 23
  // core cycles after the first message, so the flip falls on a different
  // message of the stream in each round. A read limit of 0 holds every read
  // in the pool and every write goes to an uncleared region and parks, so no
  // message of the stream is admitted before the flip.
  //
  // Section 2.4 answers ACCESS to a request that passed decode and whose
  // extent was released or reassigned while it waited. A read decoded after
  // the flip is answered ACCESS at decode, before the read limit is lifted,
  // so the first such read marks the flip in the stream. Every message ahead
  // of it passed decode before the flip or in its cycle and must be ACCESS.
  // After a Release every message of the stream must be ACCESS, since the
  // Add comes after the whole stream has been decoded. The reference model
  // accepts either outcome for a host that gets its own extent back, so
  // these checks are made here.
  class epm_test_stale_flip extends epm_edge_test;
    localparam int OFFSETS      = 24;
    localparam int PARK_REGION  = 3000;
    localparam int READ_REGION  = 3500;
    localparam int ADD_GAP      = 100;
    localparam int DECODE_GUARD = 10;

    int host;
    int extent;
    int read_limit;
    int count_bw;
    int count_lat;
    int round_count;
    int flips_inside;

    function new(input epm_env env);
      super.new(env);
      host   = mem(0);
      extent = own_extent(host);

      // The switched host gets most of the port's pool for its stream
      if (env.switched) begin
        for (int other = 0; other < env.hosts; other++) begin
          env.setup.host[other].qos.credits_bw  = (other == host) ? 6'd16 : 6'd1;
          env.setup.host[other].qos.credits_lat = (other == host) ? 6'd4 : 6'd1;
        end
      end
      read_limit  = int'(env.setup.host[host].qos.read_limit);
      count_bw    = int'(env.setup.host[host].qos.credits_bw);
      count_lat   = int'(env.setup.host[host].qos.credits_lat);
      round_count = 0;
      flips_inside = 0;
    endfunction

    local task flip_round(input int offset, input bit reassign);
      epm_host_req stream[$];
      epm_host_req req;
      epm_extres_e expected;
      epm_class_e  cls;
      logic [OPC_W-1:0] opcode;
      realtime     add_at;
      realtime     lifted;
      int          step;
      int          lat_sent;
      int          waited;
      int          boundary;
      int          early;
      int          strict;
      string       what;
      what = $sformatf("%s offset %0d", reassign ? "Reassign" : "Release", offset);
      set_read_limit(host, 0);

      // Stream
      step     = (count_bw + count_lat) / count_lat;
      lat_sent = 0;
      for (int index = 0; index < count_bw + count_lat; index++) begin
        if (lat_sent < count_lat && index % step == 1) begin
          cls    = CLASS_LAT;
          opcode = (lat_sent % 2) ? OPC_WRITE : OPC_READ;
          lat_sent++;
        end else begin
          cls    = CLASS_BW;
          opcode = (index % 4 == 3) ? OPC_WRITE : OPC_READ;
        end
        stream.push_back(send(host, opcode, cls, opcode == OPC_WRITE ?
                              own_line(PARK_REGION + round_count, index) :
                              own_line(READ_REGION, index)));
      end
      round_count++;

      // Command
      wait_sent(stream[0]);
      env.wait_cycles(offset);
      command_start(reassign ? EXTCMD_REASSIGN : EXTCMD_RELEASE, host, extent, 1'b0, expected);
      command_wait(what, expected, 20000, waited);
      add_at = NEVER;
      if (!reassign) begin
        env.wait_cycles(ADD_GAP);
        add_at = $realtime;
        command(EXTCMD_ADD, host, extent, 1'b0);
      end
      env.fw.check_extent(extent);

      // Lift the read limit once the stream is out
      wait_sent(stream[$]);
      env.wait_cycles(60);
      lifted = $realtime;
      set_read_limit(host, read_limit);
      foreach (stream[index]) wait_answer(stream[index], 20000);

      boundary = stream.size();
      early    = 0;
      foreach (stream[index]) begin
        req = stream[index];
        if (req.opcode == OPC_READ && req.answered < lifted) begin
          early++;
          if (boundary == stream.size()) boundary = index;
          if (req.rsp_status != STS_ACCESS) begin
            epm_log::error($sformatf("%s: %s answered %s while the read limit was 0", what,
                                     req.text(), req.rsp_status.name()));
          end
        end
      end

      strict = 0;
      foreach (stream[index]) begin
        req = stream[index];
        if (index >= boundary &&
            (reassign || req.sent > add_at - DECODE_GUARD * CORE_PERIOD_PS)) continue;
        strict++;
        if (req.rsp_status != STS_ACCESS) begin
          epm_log::error($sformatf("%s: message %0d of the stream, %s, passed decode before the flip and was answered %s, expected ACCESS",
                                   what, index, req.text(), req.rsp_status.name()));
        end
      end
      if (boundary > 0 && boundary < stream.size()) flips_inside++;
      epm_log::info($sformatf("%s: first read decoded after the flip is message %0d of %0d, %0d reads answered at decode, %0d messages checked for ACCESS",
                              what, boundary, stream.size(), early, strict));
    endtask

    virtual task run();
      use_queues();
      env.bring_up();
      for (int offset = 0; offset < OFFSETS; offset++) begin
        flip_round(offset, 1'b0);
        flip_round(offset, 1'b1);
      end

      // The flip must fall inside the stream, or the rounds test nothing
      epm_log::info($sformatf("flip inside the stream in %0d of %0d rounds", flips_inside,
                              2 * OFFSETS));
      if (flips_inside < OFFSETS) begin
        epm_log::error($sformatf("flip inside the stream in only %0d of %0d rounds", flips_inside,
                                 2 * OFFSETS));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Protocol counterexample E7
  // ==========================================================================

  // A read of a line of an uncleared region of a Clearing extent meets a
  // Release written 0 to 15 core cycles after the read's message, in both
  // classes. The line holds data of an earlier tenure in the DRAM, so a read
  // sent to the DRAM would return it. Every read must return zeros or end
  // with ACCESS, and no RD to the line may reach the PHY.
  class epm_test_model_e7 extends epm_edge_test;
    localparam int OFFSETS = 16;
    localparam int REGION  = 2500;
    localparam int LINE    = 77;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req    old;
      epm_host_req    read;
      epm_extres_e    expected;
      epm_haddr_t     addr;
      epm_dline_t     dline;
      epm_dram_addr_t dram;
      epm_class_e     cls;
      int             host;
      int             extent;
      int             waited;
      int             zeros    [2];
      int             refused  [2];
      int             reads_seen;
      use_queues();
      env.bring_up();
      host   = mem(0);
      extent = own_extent(host);
      addr   = own_line(REGION, LINE);
      dline  = own_dline(host, addr);
      dram   = dline_dram(dline);

      // Old data in the line, then a new tenure with its region uncleared
      old = send(host, OPC_WRITE, CLASS_BW, addr);
      wait_answer(old, 80000);
      wait_landed(dline, old.data);
      command(EXTCMD_RELEASE, host, extent, 1'b0);
      command(EXTCMD_ADD, host, extent, 1'b0);
      start_watch();

      for (int kind = 0; kind < 2; kind++) begin
        cls           = kind ? CLASS_BW : CLASS_LAT;
        zeros[kind]   = 0;
        refused[kind] = 0;
        for (int offset = 0; offset < OFFSETS; offset++) begin
          read = send(host, OPC_READ, cls, addr);
          wait_sent(read);
          env.wait_cycles(offset);
          command_start(EXTCMD_RELEASE, host, extent, 1'b0, expected);
          command_wait($sformatf("E7 Release, %s read, offset %0d", kind ? "bw" : "lat", offset),
                       expected, 20000, waited);
          wait_answer(read, 20000);
          if (read.rsp_status == STS_ACCESS) refused[kind]++;
          else if (read.rsp_status == STS_OK && read.rsp_data == '0) zeros[kind]++;
          else begin
            epm_log::error($sformatf("E7 offset %0d: %s answered %s with data %0h, expected zeros or ACCESS",
                                     offset, read.text(), read.rsp_status.name(), read.rsp_data));
          end
          command(EXTCMD_ADD, host, extent, 1'b0);
        end
        epm_log::info($sformatf("E7 %s reads: %0d zeros, %0d ACCESS", kind ? "bw" : "lat",
                                zeros[kind], refused[kind]));
        if (zeros[kind] == 0 || refused[kind] == 0) begin
          epm_log::error($sformatf("E7 %s reads: the Release offsets did not straddle the read's admission (%0d zeros, %0d ACCESS)",
                                   kind ? "bw" : "lat", zeros[kind], refused[kind]));
        end
      end
      stop_watch();

      reads_seen = 0;
      foreach (events[index]) begin
        if (events[index].sc == int'(dline_sc(dline)) && events[index].cmd.cmd == CMD_RD &&
            same_line_cmd(events[index].cmd, dram)) begin
          reads_seen++;
        end
      end
      if (reads_seen != 0) begin
        epm_log::error($sformatf("E7: %0d RD to %s reached the PHY", reads_seen, dline_text(dline)));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Protocol counterexample E8
  // ==========================================================================

  // Each round has two tenures of one extent, each begun by a Reassign to
  // the same host. In the first, write A to region 0 parks while the clear
  // walks that region, and write B to another line of the region waits
  // behind it. B was flagged at decode, so it parks only once A has been
  // admitted, after its region was cleared, and its demand reads a set bit.
  // The next Reassign is written 11 to 2 cycles ahead of A's expected
  // answer, taken from A's delay in the previous round, so that its flip
  // falls between A's admission and B's. B then ends with ACCESS, and the
  // round counts as a race. In the second tenure write D1 goes to B's line
  // at once and parks. The DRAM line must keep D1 once it holds it, until
  // the walk of that tenure has passed region 0, and a read after the
  // region's clear returns D1.
  class epm_test_model_e8 extends epm_edge_test;
    // The walk passes a region in about 1,164 cycles on an idle block
    localparam int CHECK_CYCLES = 1800;
    localparam int LEADS        = 10;

    int rounds;

    function new(input epm_env env);
      super.new(env);
      rounds = plusarg_int("e8_rounds", 14);
    endfunction

    virtual task run();
      epm_host_req first;
      epm_host_req second;
      epm_host_req checked;
      epm_host_req read;
      epm_extres_e expected;
      realtime     target;
      realtime     tenure;
      realtime     written;
      real         delay;
      int          host;
      int          extent;
      int          waited;
      int          lead;
      int          races;
      use_queues();
      env.bring_up();
      host   = mem(0);
      extent = own_extent(host);
      races  = 0;

      // Calibration tenure: one parked write to region 0
      command(EXTCMD_REASSIGN, host, extent, 1'b0);
      first = send(host, OPC_WRITE, CLASS_BW, own_line(0, 900));
      wait_answer(first, 20000);
      delay = (first.answered - first.sent) / CORE_PERIOD_PS;
      epm_log::info($sformatf("E8 calibration: parked write to region 0 answered %.1f cycles after its message",
                              delay));

      for (int round = 0; round < rounds; round++) begin
        lead = round % LEADS - 11;

        // Race tenure
        command(EXTCMD_REASSIGN, host, extent, 1'b0);
        first  = send(host, OPC_WRITE, CLASS_BW, own_line(0, 100 + round));
        second = send(host, OPC_WRITE, CLASS_BW, own_line(0, 200 + round));
        wait_sent(first);
        target = first.sent + (delay + lead) * CORE_PERIOD_PS;
        while ($realtime < target) env.wait_cycles(1);
        written = $realtime;
        command_start(EXTCMD_REASSIGN, host, extent, 1'b0, expected);
        command_wait($sformatf("E8 round %0d Reassign", round), expected, 20000, waited);
        tenure = $realtime;
        wait_answer(first, 20000);
        wait_answer(second, 20000);
        if (first.rsp_status == STS_OK && second.rsp_status == STS_ACCESS) races++;
        epm_log::info($sformatf("E8 round %0d: Reassign written %0d cycles from A's expected answer, A %s at %.1f and B %s at %.1f cycles from the write",
                                round, lead, first.rsp_status.name(),
                                (first.answered - written) / CORE_PERIOD_PS,
                                second.rsp_status.name(),
                                (second.answered - written) / CORE_PERIOD_PS));
        if (first.rsp_status == STS_OK) delay = (first.answered - first.sent) / CORE_PERIOD_PS;

        // Check tenure
        checked = send(host, OPC_WRITE, CLASS_BW, own_line(0, 200 + round));
        watch_line_start(own_dline(host, checked.addr), checked.data);
        while ($realtime < tenure + CHECK_CYCLES * CORE_PERIOD_PS) env.wait_cycles(16);
        expect_status(checked, STS_OK, "E8 write D1");
        read = send(host, OPC_READ, CLASS_BW, checked.addr);
        expect_data(read, checked.data, "E8 read after the clear");
        env.wait_cycles(64);
        watch_line_stop();
        if (!line_seen) begin
          epm_log::error($sformatf("E8 round %0d: D1 never reached %s", round,
                                   dline_text(line_dline)));
        end
        if (line_broken) begin
          epm_log::error($sformatf("E8 round %0d: %s was overwritten %.1f cycles after the Reassign, after it held D1",
                                   round, dline_text(line_dline),
                                   (line_broken_at - tenure) / CORE_PERIOD_PS));
        end
      end

      // At least one Reassign must have fallen between A and B
      epm_log::info($sformatf("E8: B refused after A was admitted in %0d of %0d rounds", races,
                              rounds));
      if (races == 0) begin
        epm_log::error($sformatf("E8: no Reassign of %0d rounds fell between the admissions of A and B",
                                 rounds));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Queue entry beside a read that takes the empty bypass
  // ==========================================================================

  // Pairs of reads from two hosts, on different subchannels and to closed
  // banks of quiet ranks, are sent together (the same host edge on the two
  // lanes of the switched port, 0 to 2 core cycles apart on two direct
  // ports). The first read of a pair is taken to have used the empty bypass
  // when its request-to-ACT time is under BYPASS_FRONT cycles, two cycles
  // below the fastest stage A figure of the idle latency tests. Section
  // 12.4 bounds the queue entry of each read by 15 core cycles from its
  // message, taken here as its ACT less the two cycles of the pick.
  class epm_test_bypass_entry extends epm_tests_perf_pkg::epm_test_latency;
    localparam real BYPASS_FRONT = 14.0;

    int             pairs;
    int             target_sc  [2];
    epm_dram_addr_t target_dram[2];
    bit             target_wait[2];
    realtime        target_act [2];

    function new(input epm_env env);
      super.new(env);
      pairs = plusarg_int("pairs", 48);
      if (plusarg_int("refresh", 1) == 0) env.setup.refresh.enable = 1'b0;
      target_wait = '{1'b0, 1'b0};
    endfunction

    task watch_acts();
      epm_phy_cmd_t cmd;
      forever begin
        @(env.phy_vif.cb);
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = env.phy_vif.cb.cmd[sc][slot];
            if (cmd.cmd != CMD_ACT) continue;
            for (int index = 0; index < 2; index++) begin
              if (target_wait[index] && sc == target_sc[index] &&
                  cmd.rank == target_dram[index].rank && cmd.bg == target_dram[index].bg &&
                  cmd.bank == target_dram[index].bank && cmd.row == target_dram[index].row) begin
                target_wait[index] = 1'b0;
                target_act[index]  = $realtime - CORE_PERIOD_PS + slot * CORE_PERIOD_PS / SLOTS;
              end
            end
          end
        end
      end
    endtask

    virtual task run();
      epm_haddr_t  addr     [2];
      epm_host_req req      [2];
      int          hosts    [2];
      int          rank     [2];
      real         front    [2];
      bit          found;
      int          tries;
      int          beside;
      int          others;
      int          missed;
      real         worst_beside;
      real         worst_other;
      real         worst_first;
      use_queues();
      env.bring_up();
      fork
        watch_banks();
        watch_acts();
      join_none
      hosts[0] = mem(0);
      hosts[1] = mem(1);
      foreach (hosts[index]) begin
        foreach (SAMPLE_REGIONS[region]) begin
          void'(send(hosts[index], OPC_WRITE, CLASS_BW, own_line(SAMPLE_REGIONS[region], 0)));
        end
      end
      env.wait_quiet();
      env.wait_cycles(3000);

      beside       = 0;
      others       = 0;
      missed       = 0;
      worst_beside = 0.0;
      worst_other  = 0.0;
      worst_first  = 0.0;
      for (int pair = 0; pair < pairs; pair++) begin
        pick_line(hosts[0], addr[0], found, target_sc[0], rank[0]);
        if (!found) $fatal(1, "no quiet rank for the first read of pair %0d", pair);
        tries = 0;
        do begin
          pick_line(hosts[1], addr[1], found, target_sc[1], rank[1]);
          tries++;
        end while (found && target_sc[1] == target_sc[0] && tries < 16);
        if (!found || target_sc[1] == target_sc[0]) begin
          $fatal(1, "no quiet rank on another subchannel for pair %0d", pair);
        end
        foreach (addr[index]) begin
          target_dram[index] = dline_dram(own_dline(hosts[index], addr[index]));
          target_wait[index] = 1'b1;
        end
        req[0] = send(hosts[0], OPC_READ, pair % 2 ? CLASS_BW : CLASS_LAT, addr[0]);
        if (pair % 3 != 0) env.wait_cycles(pair % 3 - 1);
        req[1] = send(hosts[1], OPC_READ, CLASS_BW, addr[1]);
        wait_answer(req[0]);
        wait_answer(req[1]);
        env.wait_cycles(300 + random.range(0, 11));
        if (target_wait[0] || target_wait[1]) begin
          // A zero write opened the row first, so the read had no ACT of its own
          target_wait = '{1'b0, 1'b0};
          missed++;
          continue;
        end
        foreach (req[index]) front[index] = (target_act[index] - req[index].sent) / CORE_PERIOD_PS;
        foreach (req[index]) begin
          if (front[index] - PICK_CYCLES > ENTRY_LIMIT_CYCLES) begin
            epm_log::error($sformatf("pair %0d: %s reached its ACT %.2f cycles after its message, so it entered its queue later than %0d cycles (%s)",
                                     pair, req[index].text(), front[index], ENTRY_LIMIT_CYCLES,
                                     index == 0 ? "first read" :
                                     front[0] < BYPASS_FRONT ? "beside a bypassed read" :
                                     "beside a read through stage A"));
          end
        end
        if (front[0] > worst_first) worst_first = front[0];
        if (front[0] < BYPASS_FRONT) begin
          beside++;
          if (front[1] > worst_beside) worst_beside = front[1];
        end else begin
          others++;
          if (front[1] > worst_other) worst_other = front[1];
        end
        epm_log::info($sformatf("pair %0d: first read ACT %.2f, second read ACT %.2f cycles after their messages, sent %.2f cycles apart",
                                pair, front[0], front[1],
                                (req[1].sent - req[0].sent) / CORE_PERIOD_PS));
      end

      epm_log::info($sformatf("queue entry beside a bypassed read: %0d pairs, worst message-to-ACT %.2f cycles (entry %.2f, limit %0d)",
                              beside, worst_beside, worst_beside - PICK_CYCLES,
                              ENTRY_LIMIT_CYCLES));
      epm_log::info($sformatf("queue entry beside a read through stage A: %0d pairs, worst message-to-ACT %.2f cycles; worst first read %.2f; %0d pairs met an open row",
                              others, worst_other, worst_first, missed));
      if (beside == 0) begin
        epm_log::error($sformatf("no first read of %0d pairs took the empty bypass, so the bound beside a bypassed read was not measured",
                                 pairs));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Read of a buffered write at the drain watermark
  // ==========================================================================

  // As the drain_hit corner, with WR_HIGH and WR_LOW set before the block is
  // enabled. Reads of another host keep subchannel 0 in read mode, so the
  // writes collect until the one that reaches WR_HIGH, which is followed at
  // once by a second write to its line and a read of that line. A bank of a
  // region holds 32 lines of subchannel 0, so every line of a round and of
  // the three rounds is a line of its own. Writes past
  // the 28th are of the latency class, so a WR_HIGH of 32 can be reached past
  // the entries that the bandwidth class leaves free. Each read is checked
  // against the reference model, the watermark read and the reads after a
  // second write against the data of the write ahead of them in their own
  // class, and the DRAM must end with the last write to every line.
  class epm_test_drain_edge extends epm_edge_test;
    localparam int LAT_FROM = 28;
    localparam int ROUNDS   = 3;

    int high;
    int low;
    int writer;
    int loader;

    function new(input epm_env env);
      super.new(env);
      high   = plusarg_int("wr_high", int'(RST_WR_HIGH));
      low    = plusarg_int("wr_low", 8);
      writer = mem(1);
      loader = mem(2);
      early_write(REG_SCHED0, {18'h0, 6'(low), 2'h0, 6'(high)});
      if (env.switched) begin
        for (int host = 0; host < env.hosts; host++) begin
          env.setup.host[host].qos.credits_bw  = (host == writer) ? 6'd24 :
                                                 (host == loader) ? 6'd16 : 6'd1;
          env.setup.host[host].qos.credits_lat = (host == writer) ? 6'd8 :
                                                 (host == loader) ? 6'd1 : 6'd0;
        end
      end
    endfunction

    function epm_class_e write_class(input int index);
      return index >= LAT_FROM ? CLASS_LAT : CLASS_BW;
    endfunction

    virtual task run();
      epm_haddr_t  lines [$];
      epm_line_t   final_data[$];
      epm_host_req req;
      epm_host_req mark;
      epm_host_req mark_read;
      epm_host_req seconds[$];
      epm_host_req second_reads[$];
      int          count;
      longint unsigned writes_before;
      use_queues();
      bring_up_early();
      epm_log::info($sformatf("WR_HIGH %0d, WR_LOW %0d", high, low));
      clear_regions(writer, '{0});
      clear_regions(loader, '{0});

      for (int index = 0; index < 300; index++) begin
        void'(send(loader, OPC_READ, CLASS_BW, bank_line(0, 0, random.range(0, 3),
                                                         random.range(0, 63))));
      end
      env.wait_cycles(100);
      count = (high > 8 ? high : 8) + 2;
      if (count > 34) count = 34;
      for (int round = 0; round < ROUNDS; round++) begin
        writes_before = env.phy.writes[0];
        lines.delete();
        final_data.delete();
        seconds.delete();
        second_reads.delete();
        for (int index = 0; index < count; index++) begin
          lines.push_back(bank_line(0, 0, index % 4, index / 4 + 9 * round));
          final_data.push_back('0);
        end

        // Writes up to the watermark, then a second write and a read of the last
        for (int index = 0; index < count; index++) begin
          req = send(writer, OPC_WRITE, write_class(index), lines[index]);
          final_data[index] = req.data;
          if (index == high - 1) begin
            mark              = send(writer, OPC_WRITE, write_class(index), lines[index]);
            mark_read         = send(writer, OPC_READ, write_class(index), lines[index]);
            final_data[index] = mark.data;
          end
        end

        // Reads of every line in both classes, then second writes and reads
        foreach (lines[index]) void'(send(writer, OPC_READ, CLASS_LAT, lines[index]));
        foreach (lines[index]) void'(send(writer, OPC_READ, CLASS_BW, lines[index]));
        for (int index = 0; index < 4; index++) begin
          seconds.push_back(send(writer, OPC_WRITE, write_class(index), lines[index]));
          second_reads.push_back(send(writer, OPC_READ, write_class(index), lines[index]));
          final_data[index] = seconds[index].data;
        end

        expect_data(mark_read, mark.data, "read behind the watermark write");
        foreach (second_reads[index]) begin
          expect_data(second_reads[index], seconds[index].data, "read behind a second write");
        end
        foreach (lines[index]) wait_landed(own_dline(writer, lines[index]), final_data[index]);
        epm_log::info($sformatf("round %0d: %0d WR on subchannel 0, every line holds its last write",
                                round, env.phy.writes[0] - writes_before));
        env.wait_cycles(200);
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Core reset in the cycles of an extent table write
  // ==========================================================================

  // Under random traffic that does not run out, each round writes an Add of
  // a host's free extent and drives the core reset low a fixed number of
  // core cycles after the setup phase of that APB write: 2 to 9 cycles, one
  // round each, so one round falls in the cycle of the table write whatever
  // its latency within that span. Two more rounds reset in the cycle after a
  // poll of EXT_STATUS first reads the end of a Release drain, which is the
  // drain's table write. After each reset EXT_STATUS must be idle, every
  // extent Free and dirty, and a request sent with the first credit and an
  // APB read in the first cycle after the reset must be served.
  class epm_test_reset_table extends epm_tests_pkg::epm_test_random;
    localparam int FIRST_DELAY  = 2;
    localparam int ADD_ROUNDS   = 8;
    localparam int DRAIN_ROUNDS = 2;

    function new(input epm_env env);
      super.new(env);
    endfunction

    local task first_requests();
      epm_host_req   first;
      epm_host_agent agent;
      foreach (env.mem_hosts[index]) begin
        first      = new(OPC_READ, CLASS_BW, haddr_make(UNIT_OWN, 0, 9));
        first.host = epm_host_t'(mem(index));
        first.lane = env.lane_of(mem(index));
        agent      = env.agent_of(mem(index));
        agent.urgent.push_back(first);
      end
    endtask

    local task after_reset(input string what, input int extent);
      logic [31:0] status;
      env.apb.read(REG_EXT_STATUS, status);
      if (status[0] || status[7:4] != 4'h0) begin
        epm_log::error($sformatf("%s: EXT_STATUS 0x%08h after the core reset", what, status));
      end
      env.fw.check_extent(extent);
      foreach (env.mem_hosts[index]) env.fw.check_extent(own_extent(mem(index)));
      first_requests();
      env.configure();
      env.wait_ports_ready();
      env.wait_cycles(200);
      for (int port = 0; port < env.ports; port++) begin
        if (!env.agents[port].first_access_prompt()) begin
          epm_log::error($sformatf("%s: port %0d did not send its first request with the first credit",
                                   what, port));
        end
      end
    endtask

    local task add_round(input int delay);
      epm_extcmd_t command;
      int          host;
      int          extent;
      string       what;
      host           = mem(delay % env.mem_hosts.size());
      extent         = free_extent(host);
      what           = $sformatf("Add of extent %0d, reset %0d cycles after the setup phase",
                                 extent, delay);
      command.op     = EXTCMD_ADD;
      command.clear  = 1'b0;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(extent);
      epm_log::info($sformatf("%s, %0d requests in flight", what, env.sb.outstanding));
      void'(env.model.command_start(command, $realtime));
      @(env.ctl.core_cb);
      fork
        env.apb.write(REG_EXT_CMD, {8'h0, 1'b0, 3'(EXTCMD_ADD), 4'h0, epm_host_t'(host), 7'h0,
                                    epm_extent_id_t'(extent)});
        begin
          repeat (delay) @(env.ctl.core_cb);
          env.ctl.core_rst_n <= 1'b0;
        end
      join
      env.wait_cycles(random.range(2, 8));
      env.core_reset_end();
      after_reset(what, extent);
    endtask

    local task drain_round(input int round);
      epm_extcmd_t command;
      logic [31:0] status;
      bit          slverr;
      int          host;
      int          polls;
      string       what;
      host           = mem(2 + round);
      what           = $sformatf("end of the Release drain of extent %0d", own_extent(host));
      command.op     = EXTCMD_RELEASE;
      command.clear  = 1'b0;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(own_extent(host));
      epm_log::info($sformatf("reset at the %s, %0d requests in flight", what,
                              env.sb.outstanding));
      void'(env.model.command_start(command, $realtime));
      env.apb.write(REG_EXT_CMD, {8'h0, 1'b0, 3'(EXTCMD_RELEASE), 4'h0, epm_host_t'(host), 7'h0,
                                  epm_extent_id_t'(own_extent(host))});
      polls = 0;
      do begin
        env.apb.transfer(1'b0, REG_EXT_STATUS, 32'h0, status, slverr);
        polls++;
        if (polls > 20000) $fatal(1, "Release drain never ended");
      end while (status[0]);
      env.ctl.core_rst_n <= 1'b0;
      env.wait_cycles(random.range(2, 8));
      env.core_reset_end();
      after_reset(what, own_extent(host));
    endtask

    virtual task run();
      env.bring_up();
      use_traffic();
      for (int port = 0; port < env.ports; port++) traffic[port].remaining = -1;
      for (int round = 0; round < ADD_ROUNDS; round++) begin
        env.wait_cycles(random.range(600, 1200));
        add_round(FIRST_DELAY + round);
      end
      for (int round = 0; round < DRAIN_ROUNDS; round++) begin
        env.wait_cycles(random.range(600, 1200));
        drain_round(round);
      end
      env.wait_cycles(1000);
      for (int port = 0; port < env.ports; port++) traffic[port].remaining = 0;
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_stale_flip   stale_flip;
    epm_test_model_e7     model_e7;
    epm_test_model_e8     model_e8;
    epm_test_bypass_entry bypass_entry;
    epm_test_drain_edge   drain_edge;
    epm_test_reset_table  reset_table;
    case (name)
      "stale_flip": begin
        stale_flip = new(env);
        return stale_flip;
      end
      "model_e7": begin
        model_e7 = new(env);
        return model_e7;
      end
      "model_e8": begin
        model_e8 = new(env);
        return model_e8;
      end
      "bypass_entry": begin
        bypass_entry = new(env);
        return bypass_entry;
      end
      "drain_edge": begin
        drain_edge = new(env);
        return drain_edge;
      end
      "reset_table": begin
        reset_table = new(env);
        return reset_table;
      end
      default: return null;
    endcase
  endfunction

endpackage
