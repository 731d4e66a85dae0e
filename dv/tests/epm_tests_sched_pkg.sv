// ============================================================================
// epm_tests_sched_pkg.sv  Scheduler bounds, address map and bandwidth tests
// ============================================================================

package epm_tests_sched_pkg;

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
  import epm_tests_perf_pkg::*;

  // A request that meets no other requester enters its queue this many core
  // cycles after its message, and one more cycle covers one grant to each
  // other queue of its rank.
  localparam int ENTRY_CYCLES = QUEUE_ENTRY_CYCLES + 1;

  // Section 3.1: row bits of a device address below the extent
  localparam int ROW_IN_EXTENT_W = ROW_W - EXTENT_W;

  // Age caps that no request reaches in these runs
  localparam int CAP_NEVER = 4095;

  // ==========================================================================
  // Request stream of one host
  // ==========================================================================

  class epm_sched_stream;
    int               host;
    logic [OPC_W-1:0] opcode;
    epm_class_e       cls;
    epm_haddr_t       lines[$];
    int               depth;
    bit               on;
    int               sent;
    epm_host_req      open[$];

    function new(input int host, input logic [OPC_W-1:0] opcode, input epm_class_e cls,
                 input int depth);
      this.host   = host;
      this.opcode = opcode;
      this.cls    = cls;
      this.depth  = depth;
      on          = 1'b0;
      sent        = 0;
    endfunction
  endclass

  // ==========================================================================
  // Base of the scheduler tests
  // ==========================================================================

  virtual class epm_sched_test extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    // ---- Addresses from DRAM fields ----
    function epm_dram_addr_t dram_at(input int host, input int rank, input int bg, input int bank,
                                     input int row, input int col);
      epm_dram_addr_t dram;
      dram      = '0;
      dram.rank = 1'(rank);
      dram.bg   = BG_W'(bg);
      dram.bank = BANK_W'(bank);
      dram.row  = {epm_extent_id_t'(own_extent(host)), ROW_IN_EXTENT_W'(row)};
      dram.col  = COL_W'(col);
      return dram;
    endfunction

    // Own-unit host address of a burst of a host's extent
    function epm_haddr_t line_at(input int host, input int sc, input int rank, input int bg,
                                 input int bank, input int row, input int col);
      epm_dline_t dline;
      dline = dram_dline(sc, dram_at(host, rank, bg, bank, row, col));
      return haddr_make(UNIT_OWN, int'(dline_region(dline)), int'(dline[9:0]));
    endfunction

    // Every region that a set of lines falls in is cleared on demand
    task clear_lines(input int host, input epm_haddr_t lines[$]);
      bit regions_seen[int];
      int regions[$];
      foreach (lines[index]) begin
        if (!regions_seen.exists(int'(dline_region(own_dline(host, lines[index]))))) begin
          regions_seen[int'(dline_region(own_dline(host, lines[index])))] = 1'b1;
          regions.push_back(int'(dline_region(own_dline(host, lines[index]))));
        end
      end
      clear_regions(host, regions);
    endtask

    // ---- Section 12.4 bounds ----
    function int t_age();
      epm_timing_t timing;
      int          longest;
      timing  = env.setup.timing;
      longest = int'(timing.t_ras);
      if (int'(timing.t_rtp) > longest) longest = int'(timing.t_rtp);
      if (int'(timing.cwl) + 8 + int'(timing.t_wr) > longest) longest = int'(timing.cwl) + 8 + int'(timing.t_wr);
      return (longest + int'(timing.t_rp) + int'(timing.t_rcd) + int'(timing.t_faw) + 3) / 4 + 24;
    endfunction

    function int t_dir();
      epm_timing_t timing;
      timing = env.setup.timing;
      return (int'(timing.cwl) + 8 + int'(timing.t_wtr_l) + 3) / 4 + 20;
    endfunction

    // Latest RD or WR of an aged request, in core cycles after its message:
    // queue entry, the age cap, and one T_AGE + T_DIR for itself and for
    // each request counted in A
    function int aged_limit(input int cap, input int ahead);
      return ENTRY_CYCLES + cap + (ahead + 1) * (t_age() + t_dir());
    endfunction

    // A of section 12.4, counted from above: requests of the subchannel
    // that could have aged no later than the request and were still queued
    // once it could have aged. Entry times are known only within
    // ENTRY_CYCLES of the message.
    function int aged_ahead(input realtime sent, input int cap, input realtime others_sent[$],
                            input int others_cap[$], input realtime others_issue[$]);
      realtime aged_latest;
      realtime aged_earliest;
      int      count;
      aged_latest   = sent + (ENTRY_CYCLES + cap) * CORE_PERIOD_PS;
      aged_earliest = sent + cap * CORE_PERIOD_PS;
      count         = 0;
      foreach (others_sent[index]) begin
        if (others_sent[index] == sent) continue;
        if (others_sent[index] + others_cap[index] * CORE_PERIOD_PS <= aged_latest &&
            others_issue[index] >= aged_earliest) begin
          count++;
        end
      end
      return count;
    endfunction

    // ---- PHY command log ----
    function realtime first_cmd(input int sc, input epm_cmd_e kind, input epm_dram_addr_t dram,
                                input realtime after);
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].cmd.cmd == kind &&
            at_bank(events[index].cmd, dram) && events[index].cmd.row == dram.row &&
            events[index].cmd.col == dram.col && events[index].at >= after) begin
          return events[index].at;
        end
      end
      return NEVER;
    endfunction

    function int count_between(input int sc, input epm_cmd_e kind, input realtime from,
                               input realtime to);
      int count = 0;
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].cmd.cmd == kind && events[index].at >= from &&
            events[index].at < to) begin
          count++;
        end
      end
      return count;
    endfunction

    // ---- Streams ----
    function void prune(input epm_sched_stream stream);
      for (int index = stream.open.size() - 1; index >= 0; index--) begin
        if (stream.open[index].port >= 0 && req_item(stream.open[index]) == null) begin
          stream.open.delete(index);
        end
      end
    endfunction

    task run_stream(input epm_sched_stream stream);
      epm_host_req req;
      while (stream.on) begin
        prune(stream);
        if (stream.open.size() < stream.depth) begin
          req = send(stream.host, stream.opcode, stream.cls,
                     stream.lines[random.range(0, stream.lines.size() - 1)]);
          stream.open.push_back(req);
          stream.sent++;
        end
        env.wait_cycles(1);
      end
    endtask

    task start_stream(input epm_sched_stream stream);
      stream.on = 1'b1;
      fork
        run_stream(stream);
      join_none
    endtask

    // Credits and response slots for back-to-back traffic of the hosts that
    // own memory. The switched port's pool of 64 goes mostly to them, and a
    // latency host gets four latency credits.
    function void open_hosts(input int lat_host = -1);
      bit memory;
      for (int host = 0; host < env.hosts; host++) begin
        memory = 1'b0;
        foreach (env.mem_hosts[index]) if (env.mem_hosts[index] == host) memory = 1'b1;
        if (env.switched) begin
          env.setup.host[host].qos.credits_lat = host == lat_host ? 6'd4 : memory ? 6'd2 : 6'd0;
          env.setup.host[host].qos.credits_bw  = host == lat_host ? 6'd8 : memory ? 6'd10 : 6'd1;
          env.setup.host[host].qos.read_limit  = memory ? 9'd64 : 9'd4;
        end
        if (memory) env.agent_of(host).host_rsp_slots[host] = 64;
      end
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
    endfunction

    function epm_sched_stream other_groups(input int host, input logic [OPC_W-1:0] opcode,
                                           input int depth);
      epm_sched_stream stream;
      stream = new(host, opcode, CLASS_BW, depth);
      for (int bg = 1; bg < BANK_GROUPS; bg++) begin
        for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
          for (int col = 0; col < 64; col += 8) begin
            stream.lines.push_back(line_at(host, 0, 0, bg, bank, 0, col + host % 8));
          end
        end
      end
      return stream;
    endfunction
  endclass

  // ==========================================================================
  // Aged read against writes to the other bank groups of its rank
  // ==========================================================================

  // Three hosts write back to back to bank groups 1 to 7 of rank 0 on
  // subchannel 0, which keeps the bus in write mode, and a fourth host reads
  // bank group 0 of that rank, one read at a time. The write cap is never
  // reached, so the read is the only aged request and A is 0. With writes as
  // the victims and reads as the stream the run is its mirror.
  class epm_test_aged_vs_stream extends epm_sched_test;
    localparam int VICTIMS       = 8;
    localparam int VICTIM_CAP    = 64;
    localparam int STREAM_DEPTH  = 24;
    localparam int LOOK_BACK     = 200;
    // At most one column command per two cycles reaches the subchannel, so
    // a live stream issues at least a fifth of that in the look-back window.
    localparam int STREAM_LEAST  = LOOK_BACK / 10;

    bit              victim_write;
    epm_sched_stream streams[$];

    function new(input epm_env env, input bit victim_write);
      super.new(env);
      this.victim_write = victim_write;
    endfunction

    virtual task run();
      int             victim_host;
      int             bound;
      int             limit;
      int             worst_index;
      int             stream_cmds;
      int             during;
      epm_haddr_t     victim_lines[$];
      epm_host_req    victim;
      epm_dram_addr_t dram;
      realtime        issue;
      real            latency;
      real            worst;
      epm_cmd_e       victim_cmd;
      epm_cmd_e       stream_cmd;
      string          what;

      victim_host = mem(3);
      victim_cmd  = victim_write ? CMD_WR : CMD_RD;
      stream_cmd  = victim_write ? CMD_RD : CMD_WR;
      what        = victim_write ? "write" : "read";
      early_write(REG_SCHED1, {4'h0, 12'(victim_write ? VICTIM_CAP : CAP_NEVER), 4'h0,
                               12'(victim_write ? CAP_NEVER : VICTIM_CAP)});
      early_write(REG_CLEAR_RATE, 32'h0);
      open_hosts();
      use_queues();
      bring_up_early();

      for (int index = 0; index < 3; index++) begin
        streams.push_back(other_groups(mem(index), victim_write ? OPC_READ : OPC_WRITE,
                                       STREAM_DEPTH));
        clear_lines(mem(index), streams[index].lines);
      end
      for (int index = 0; index < VICTIMS; index++) begin
        victim_lines.push_back(line_at(victim_host, 0, 0, 0, index % BANKS_PER_BG,
                                       1 + index / BANKS_PER_BG, 5 + index));
      end
      clear_lines(victim_host, victim_lines);
      env.wait_cycles(2000);

      start_watch();
      foreach (streams[index]) start_stream(streams[index]);
      env.wait_cycles(600);

      // One victim at a time, so that it is the only aged request
      bound       = aged_limit(VICTIM_CAP, 0);
      worst       = 0.0;
      worst_index = -1;
      foreach (victim_lines[index]) begin
        victim = send(victim_host, victim_write ? OPC_WRITE : OPC_READ, CLASS_BW,
                      victim_lines[index]);
        wait_answer(victim, 40000);
        dram = own_dram(victim_host, victim.addr);
        for (int waited = 0; waited < bound + 100; waited++) begin
          if (first_cmd(0, victim_cmd, dram, victim.sent) != NEVER) break;
          env.wait_cycles(1);
        end
        issue       = first_cmd(0, victim_cmd, dram, victim.sent);
        stream_cmds = count_between(0, stream_cmd, victim.sent - LOOK_BACK * CORE_PERIOD_PS,
                                    victim.sent);
        if (issue == NEVER) begin
          epm_log::error($sformatf("aged %s %0d never issued within %0d cycles of its message",
                                   what, index, bound + 100));
          continue;
        end
        latency = (issue - victim.sent) / CORE_PERIOD_PS;
        during  = count_between(0, stream_cmd, victim.sent, issue);
        epm_log::info($sformatf("aged %s %0d: %s %.1f cycles after its message, bound %0d; %0d stream %s in the %0d cycles before it and %0d while it waited",
                                what, index, victim_cmd.name(), latency, bound,
                                stream_cmds, stream_cmd.name(), LOOK_BACK, during));
        if (latency > worst) begin
          worst       = latency;
          worst_index = index;
        end
        if (latency > real'(bound)) begin
          epm_log::error($sformatf("aged %s %0d issued %.1f cycles after its message, bound %0d (entry %0d, age cap %0d, T_AGE %0d, T_DIR %0d)",
                                   what, index, latency, bound, ENTRY_CYCLES, VICTIM_CAP, t_age(),
                                   t_dir()));
        end
        if (stream_cmds < STREAM_LEAST) begin
          epm_log::error($sformatf("only %0d stream %s in the %0d cycles before aged %s %0d, the stream did not load the subchannel",
                                   stream_cmds, stream_cmd.name(), LOOK_BACK, what, index));
        end
        env.wait_cycles(100);
      end
      epm_log::info($sformatf("aged %s against a %s stream: longest %.1f cycles from message to %s (victim %0d), bound %0d",
                              what, victim_write ? "read" : "write", worst, victim_cmd.name(),
                              worst_index, bound));

      foreach (streams[index]) streams[index].on = 1'b0;
      wait_all();
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Writes that wait for reads of their own lines
  // ==========================================================================

  // Reads to 24 rows of one bank, then writes to the same lines, all from one
  // host and class, at the reset watermarks. Every write waits for the RD of
  // its read, so none of them counts in F while the reads are queued, and
  // the bus must not stay in write mode on them. Each WR is held to the aged
  // bound of section 12.4, with A counted over the reads and writes of the
  // run.
  class epm_test_hazard_writes extends epm_sched_test;
    localparam int LINES = 24;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_haddr_t     lines[$];
      epm_host_req    reads[$];
      epm_host_req    writes[$];
      realtime        sent[$];
      int             caps[$];
      realtime        issued[$];
      epm_dram_addr_t dram;
      real            latency;
      real            longest;
      int             longest_index;
      int             read_cap;
      int             write_cap;
      int             ahead;
      int             limit;
      int             limit_of_longest;
      read_cap  = 256;
      write_cap = 1024;
      open_hosts();
      use_queues();
      bring_up_early();
      for (int index = 0; index < LINES; index++) begin
        lines.push_back(line_at(mem(0), 0, 0, 0, 0, index, index));
      end
      clear_lines(mem(0), lines);
      env.wait_cycles(2000);

      start_watch();
      foreach (lines[index]) reads.push_back(send(mem(0), OPC_READ, CLASS_BW, lines[index]));
      foreach (lines[index]) writes.push_back(send(mem(0), OPC_WRITE, CLASS_BW, lines[index]));
      foreach (writes[index]) wait_answer(writes[index], 40000);
      wait_all();
      env.wait_cycles(2000);
      stop_watch();

      // RD and WR of every line
      foreach (lines[index]) begin
        dram = own_dram(mem(0), lines[index]);
        sent.push_back(reads[index].sent);
        caps.push_back(read_cap);
        issued.push_back(first_cmd(0, CMD_RD, dram, reads[index].sent));
      end
      foreach (lines[index]) begin
        dram = own_dram(mem(0), lines[index]);
        sent.push_back(writes[index].sent);
        caps.push_back(write_cap);
        issued.push_back(first_cmd(0, CMD_WR, dram, writes[index].sent));
      end

      // Each WR after the RD of its read, and within its aged bound
      longest          = 0.0;
      longest_index    = -1;
      limit_of_longest = 0;
      foreach (lines[index]) begin
        if (issued[index] == NEVER || issued[LINES+index] == NEVER) begin
          epm_log::error($sformatf("line %0d: RD %s, WR %s", index,
                                   issued[index] == NEVER ? "missing" : "seen",
                                   issued[LINES+index] == NEVER ? "missing" : "seen"));
          continue;
        end
        if (issued[LINES+index] < issued[index]) begin
          epm_log::error($sformatf("line %0d: WR %.1f cycles before the RD of the older read", index,
                                   (issued[index] - issued[LINES+index]) / CORE_PERIOD_PS));
        end
        ahead   = aged_ahead(writes[index].sent, write_cap, sent, caps, issued);
        limit   = aged_limit(write_cap, ahead);
        latency = (issued[LINES+index] - writes[index].sent) / CORE_PERIOD_PS;
        if (latency > longest) begin
          longest          = latency;
          longest_index    = index;
          limit_of_longest = limit;
        end
        if (latency > real'(limit)) begin
          epm_log::error($sformatf("line %0d: WR %.1f cycles after the write's message, limit %0d (A at most %0d)",
                                   index, latency, limit, ahead));
        end
      end
      epm_log::info($sformatf("%0d reads to rows of one bank, then writes to their lines: last write completed %.1f cycles after the first read was sent, last WR after %.1f; longest WR %.1f cycles after its message (line %0d, limit %0d)",
                              LINES, (writes[LINES-1].answered - reads[0].sent) / CORE_PERIOD_PS,
                              (issued[2*LINES-1] - reads[0].sent) / CORE_PERIOD_PS, longest,
                              longest_index, limit_of_longest));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Writes and a Release under a steady latency-class read stream
  // ==========================================================================

  // A latency-class host keeps reads queued to rank 0 of subchannel 0 all
  // the time. A second host writes to rank 1 of that subchannel below the
  // watermark, so only the write age cap can turn the bus, and section 12.4
  // holds each WR to the aged bound. The host then writes again and releases
  // its extent, which must drain those writes. No bound is given for the
  // Release itself, so its limit is a hang guard only.
  class epm_test_lat_release extends epm_sched_test;
    localparam int WRITES        = 4;
    localparam int LAT_DEPTH     = 8;
    localparam int WRITE_CAP     = 256;
    localparam int RELEASE_GUARD = 20000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_sched_stream stream;
      epm_haddr_t      lines[$];
      epm_host_req     writes[$];
      realtime         sent[$];
      int              caps[$];
      realtime         issued[$];
      epm_extres_e     expected;
      real             latency;
      real             longest;
      int              ahead;
      int              limit;
      int              waited;
      int              lat_reads;
      int              done;
      int              lat_host;
      int              write_host;
      lat_host   = mem(1);
      write_host = mem(0);
      // The whole test takes well under 100,000 core cycles when the writes
      // and the Release drain, so a run past 200,000 is a hang
      env.cycle_limit = 200_000;
      early_write(REG_SCHED1, {4'h0, 12'(WRITE_CAP), 4'h0, 12'd256});
      early_write(REG_CLEAR_RATE, 32'h0);
      open_hosts(lat_host);
      use_queues();
      bring_up_early();

      stream = new(lat_host, OPC_READ, CLASS_LAT, LAT_DEPTH);
      for (int bg = 0; bg < BANK_GROUPS; bg++) begin
        for (int col = 0; col < 64; col += 4) stream.lines.push_back(line_at(lat_host, 0, 0, bg, 0, 0, col));
      end
      clear_lines(lat_host, stream.lines);
      for (int index = 0; index < 2 * WRITES; index++) begin
        lines.push_back(line_at(write_host, 0, 1, index % BANK_GROUPS, 1, 0, 3 + index));
      end
      clear_lines(write_host, lines);
      env.wait_cycles(2000);

      start_watch();
      start_stream(stream);
      env.wait_cycles(500);

      // Aged writes below the watermark
      for (int index = 0; index < WRITES; index++) begin
        writes.push_back(send(write_host, OPC_WRITE, CLASS_BW, lines[index]));
      end
      foreach (writes[index]) wait_answer(writes[index], 40000);
      env.wait_cycles(aged_limit(WRITE_CAP, WRITES) + 100);
      foreach (writes[index]) begin
        sent.push_back(writes[index].sent);
        caps.push_back(WRITE_CAP);
        issued.push_back(first_cmd(0, CMD_WR, own_dram(write_host, writes[index].addr), writes[index].sent));
      end
      longest = 0.0;
      foreach (writes[index]) begin
        ahead = aged_ahead(writes[index].sent, WRITE_CAP, sent, caps, issued);
        limit = aged_limit(WRITE_CAP, ahead);
        if (issued[index] == NEVER) begin
          epm_log::error($sformatf("aged write %0d not issued within %0d cycles of its message",
                                   index, aged_limit(WRITE_CAP, WRITES) + 100));
          continue;
        end
        latency = (issued[index] - writes[index].sent) / CORE_PERIOD_PS;
        if (latency > longest) longest = latency;
        if (latency > real'(limit)) begin
          epm_log::error($sformatf("aged write %0d issued %.1f cycles after its message, limit %0d (A at most %0d)",
                                   index, latency, limit, ahead));
        end
      end
      lat_reads = count_between(0, CMD_RD, writes[0].sent,
                                writes[0].sent + aged_limit(WRITE_CAP, 0) * CORE_PERIOD_PS);
      epm_log::info($sformatf("%0d writes under the latency-class stream: longest WR %.1f cycles after its message, limit %0d for the first (WR_AGE_CAP %0d, T_AGE %0d, T_DIR %0d); %0d RD on the subchannel in that time",
                              WRITES, longest, aged_limit(WRITE_CAP, 0), WRITE_CAP, t_age(), t_dir(),
                              lat_reads));
      if (lat_reads < aged_limit(WRITE_CAP, 0) / 10) begin
        epm_log::error("the latency-class stream did not keep the subchannel busy");
      end

      // Release with fresh writes queued; the drain must issue them
      for (int index = WRITES; index < 2 * WRITES; index++) begin
        writes.push_back(send(write_host, OPC_WRITE, CLASS_BW, lines[index]));
      end
      for (int index = WRITES; index < 2 * WRITES; index++) wait_answer(writes[index], 40000);
      command_start(EXTCMD_RELEASE, write_host, own_extent(write_host), 1'b0, expected);
      command_wait("Release under the latency-class stream", expected, RELEASE_GUARD, waited);
      done = 0;
      for (int index = WRITES; index < 2 * WRITES; index++) begin
        if (first_cmd(0, CMD_WR, own_dram(write_host, writes[index].addr), writes[index].sent) <= $realtime) done++;
      end
      epm_log::info($sformatf("Release with %0d writes queued ended %0d cycles after it was written (hang guard %0d); %0d of the writes had issued their WR by then; %0d latency-class reads sent",
                              WRITES, waited, RELEASE_GUARD, done, stream.sent));
      stream.on = 1'b0;
      wait_all();
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Release or Reassign in write mode with hazard-held writes
  // ==========================================================================

  // A second host sends a burst of writes to one row of rank 1 of
  // subchannel 0. They drain at one per tCCD_L_WR, so their count reaches
  // WR_HIGH and the bus is in write mode by the count before any read is
  // queued. The owner then reads four lines of rank 0 and writes them at
  // once, so each write is held by the read of its line. Section 12.4 keeps
  // the bus in write mode while the free writes stay above WR_LOW, and the
  // owner's extent is released, or reassigned to the owner, in that time.
  // The drain then makes every free write urgent, and the held writes must
  // not hold the bus, because they are not free. Section 6 drains every
  // queued write before the command ends, so each WR must be at the DRAM by
  // then, and each read returns the line's older data. After a Reassign the
  // lines read as zeros, also once the restarted clear has passed their
  // regions. Both age caps are at their largest, so no request is aged.
  class epm_test_release_write_mode extends epm_sched_test;
    localparam int LINES         = 4;
    localparam int BURST         = 30;
    localparam int COMMAND_GUARD = 20000;
    // A write is counted as queued only this long after its completion was
    // seen, and a WR leaves the count as soon as it is seen at the PHY, so
    // the count below is never above the free writes of the scheduler.
    localparam int SEEN_CYCLES   = 8;

    bit reassign;

    epm_host_req    burst[$];
    epm_dram_addr_t burst_dram;
    int             burst_sc;

    function new(input epm_env env, input bit reassign);
      super.new(env);
      this.reassign = reassign;
    endfunction

    // Free writes of the burst that were certainly queued at a time
    function int queued_low(input realtime at);
      int count;
      count = 0;
      foreach (burst[index]) begin
        if (burst[index].answered != 0.0 && burst[index].answered <= at - SEEN_CYCLES * CORE_PERIOD_PS) count++;
      end
      foreach (events[index]) begin
        if (events[index].sc == burst_sc && events[index].cmd.cmd == CMD_WR &&
            at_bank(events[index].cmd, burst_dram) && events[index].cmd.row == burst_dram.row &&
            events[index].at <= at) begin
          count--;
        end
      end
      return count;
    endfunction

    function realtime last_wr_before(input int sc, input realtime at);
      realtime last;
      last = NEVER;
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].cmd.cmd == CMD_WR && events[index].at < at) last = events[index].at;
      end
      return last;
    endfunction

    virtual task run();
      epm_haddr_t      lines[$];
      epm_haddr_t      burst_lines[$];
      epm_host_req     old[$];
      epm_host_req     reads[$];
      epm_host_req     writes[$];
      epm_host_req     after[$];
      epm_extres_e     expected;
      realtime         high_at;
      realtime         written;
      realtime         ended;
      realtime         issued;
      realtime         first_rd;
      realtime         last_wr;
      int              owner;
      int              writer;
      int              waited;
      int              queued;
      int              queued_at_command;
      int              high;
      int              low;
      int              turn_limit;
      int              reads_early;
      string           name;
      owner  = mem(0);
      writer = mem(1);
      name   = reassign ? "Reassign" : "Release";
      high   = int'(RST_WR_HIGH);
      low    = int'(RST_WR_LOW);
      env.cycle_limit = 200_000;
      early_write(REG_CLEAR_RATE, 32'(plusarg_int("clear_rate", int'(RST_CLEAR_RATE))));
      early_write(REG_SCHED1, {4'h0, 12'(CAP_NEVER), 4'h0, 12'(CAP_NEVER)});
      open_hosts();
      use_queues();
      bring_up_early();

      // Owner lines in four rows of one bank, burst lines in one row of rank 1
      for (int index = 0; index < LINES; index++) begin
        lines.push_back(line_at(owner, 0, 0, 0, 0, 1 + index, 8 + index));
      end
      clear_lines(owner, lines);
      for (int col = 0; col < BURST; col++) burst_lines.push_back(line_at(writer, 0, 1, 0, 2, 0, col));
      burst_sc   = 0;
      burst_dram = own_dram(writer, burst_lines[0]);
      clear_lines(writer, burst_lines);
      foreach (lines[index]) old.push_back(send(owner, OPC_WRITE, CLASS_BW, lines[index]));
      wait_all();
      foreach (old[index]) wait_landed(own_dline(owner, old[index].addr), old[index].data);
      env.wait_cycles(500);

      // Write mode by the count
      start_watch();
      foreach (burst_lines[index]) burst.push_back(send(writer, OPC_WRITE, CLASS_BW, burst_lines[index]));
      high_at = NEVER;
      for (int cycle = 0; cycle < 2000 && high_at == NEVER; cycle++) begin
        env.wait_cycles(1);
        if (queued_low($realtime) >= high) high_at = $realtime;
      end
      if (high_at == NEVER) begin
        epm_log::error($sformatf("the burst never had %0d writes certainly queued, so write mode by the count is not shown",
                                 high));
      end

      // Reads and held writes of the owner
      foreach (lines[index]) begin
        reads.push_back(send(owner, OPC_READ, CLASS_BW, lines[index]));
        writes.push_back(send(owner, OPC_WRITE, CLASS_BW, lines[index]));
      end
      foreach (writes[index]) wait_answer(writes[index], 40000);

      // Command with the writes still held
      written           = $realtime;
      queued_at_command = queued_low(written);
      if (reassign) command_start(EXTCMD_REASSIGN, owner, own_extent(owner), 1'b0, expected);
      else command_start(EXTCMD_RELEASE, owner, own_extent(owner), 1'b0, expected);
      command_wait($sformatf("%s in write mode with held writes", name), expected, COMMAND_GUARD,
                   waited);
      ended = $realtime;
      env.fw.check_extent(own_extent(owner));
      wait_all();
      stop_watch();

      // The case is reached only if the command met write mode by the count
      if (queued_at_command <= low) begin
        epm_log::error($sformatf("only %0d burst writes were certainly queued when the %s was written, so it did not meet write mode with held writes",
                                 queued_at_command, name));
      end

      // No RD while more than WR_LOW free writes are queued
      reads_early = 0;
      first_rd    = NEVER;
      foreach (events[index]) begin
        if (events[index].sc != 0 || events[index].cmd.cmd != CMD_RD) continue;
        if (first_rd == NEVER) first_rd = events[index].at;
        if (high_at != NEVER && events[index].at > high_at + 4 * CORE_PERIOD_PS) begin
          queued = queued_low(events[index].at);
          if (queued > low) begin
            reads_early++;
            epm_log::error($sformatf("RD at %t with at least %0d free writes queued after write mode by the count (WR_LOW %0d)",
                                     events[index].at, queued, low));
          end
        end
      end

      // One direction change and one row miss after the last free write
      turn_limit = t_dir() + t_age();
      if (first_rd == NEVER) begin
        epm_log::error("no RD of the owner's reads was seen");
      end else begin
        last_wr = last_wr_before(0, first_rd);
        epm_log::info($sformatf("first RD %.1f cycles after the last WR before it (limit %0d, T_DIR %0d, T_AGE %0d)",
                                (first_rd - last_wr) / CORE_PERIOD_PS, turn_limit, t_dir(), t_age()));
        if (last_wr != NEVER && first_rd - last_wr > turn_limit * CORE_PERIOD_PS) begin
          epm_log::error($sformatf("first RD %.1f cycles after the last free write issued, limit %0d",
                                   (first_rd - last_wr) / CORE_PERIOD_PS, turn_limit));
        end
      end

      // Every held write at the DRAM before the command ended
      foreach (writes[index]) begin
        expect_data(reads[index], old[index].data, $sformatf("%s read %0d", name, index));
        issued = first_cmd(0, CMD_WR, own_dram(owner, writes[index].addr), writes[index].sent);
        if (issued == NEVER || issued > ended) begin
          epm_log::error($sformatf("%s: held write %0d (%s) %s", name, index,
                                   dline_text(own_dline(owner, writes[index].addr)),
                                   issued == NEVER ? "never issued its WR" :
                                   $sformatf("issued its WR %.1f cycles after the command ended",
                                             (issued - ended) / CORE_PERIOD_PS)));
        end
      end
      epm_log::info($sformatf("%s written with at least %0d free writes queued (WR_HIGH %0d reached at %t) and %0d held writes, ended %0d cycles later (hang guard %0d)",
                              name, queued_at_command, high, high_at, LINES, waited, COMMAND_GUARD));

      // New tenure: zeros before and after the clear of each region
      if (reassign) begin
        for (int pass = 0; pass < 2; pass++) begin
          after.delete();
          foreach (lines[index]) after.push_back(send(owner, OPC_READ, CLASS_BW, lines[index]));
          foreach (after[index]) expect_data(after[index], '0, $sformatf("read %0d after the Reassign, pass %0d", index, pass));
          if (pass == 0) begin
            foreach (lines[index]) begin
              wait_answer(send(owner, OPC_WRITE, CLASS_BW, lines[index] ^ epm_haddr_t'(1)), 80000);
            end
          end
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // One line from two hosts across an extent move
  // ==========================================================================

  // The owner writes and reads one line back to back and its extent is
  // reassigned at once to the host whose second range maps that extent, which
  // reads, writes and reads the same line while the command runs. The extent
  // then moves back the same way. Statuses and data of the requests that meet
  // the command are left to the scoreboard, whose order is free there
  // (section 4). After each command has ended, a read of the new owner
  // returns zeros until it writes, and then its own data, also once the
  // clear has passed the region and the old owner's writes could have
  // landed.
  class epm_test_move_same_line extends epm_sched_test;
    localparam int ROUNDS        = 4;
    localparam int COMMAND_GUARD = 20000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Line of the moving extent as a host addresses it
    function epm_haddr_t moving_line(input int host, input int owner, input int line);
      return haddr_make(host == owner ? UNIT_OWN : UNIT_FOREIGN, 5, line);
    endfunction

    virtual task run();
      epm_host_req  after[$];
      epm_host_req  late_write;
      epm_host_req  check;
      epm_extres_e  expected;
      int           owner;
      int           mover;
      int           from;
      int           to;
      int           extent;
      int           waited;
      int           line;
      env.cycle_limit = 400_000;
      open_hosts();
      use_queues();
      bring_up_early();
      owner  = mem(0);
      mover  = foreign_of(owner);
      extent = own_extent(owner);
      if (mover < 0 || env.next_mem_host(mover) != owner) $fatal(1, "no host maps extent %0d", extent);
      clear_regions(owner, '{5});
      start_watch();

      for (int round = 0; round < ROUNDS; round++) begin
        from = round % 2 ? mover : owner;
        to   = round % 2 ? owner : mover;
        line = 16 * round + 3;

        // Old owner's write and read, then the move, then the new owner's
        void'(send(from, OPC_WRITE, CLASS_BW, moving_line(from, owner, line)));
        void'(send(from, OPC_READ, CLASS_BW, moving_line(from, owner, line)));
        command_start(EXTCMD_REASSIGN, to, extent, 1'b0, expected);
        void'(send(to, OPC_READ, CLASS_BW, moving_line(to, owner, line)));
        void'(send(to, OPC_WRITE, CLASS_BW, moving_line(to, owner, line)));
        void'(send(to, OPC_READ, CLASS_BW, moving_line(to, owner, line)));
        command_wait($sformatf("round %0d: Reassign of extent %0d from host %0d to host %0d", round,
                               extent, from, to), expected, COMMAND_GUARD, waited);
        env.fw.check_extent(extent);
        wait_all();

        // New tenure: zeros, then the new owner's data, before and after the
        // clear has passed the region
        check = send(to, OPC_READ, CLASS_LAT, moving_line(to, owner, line + 1));
        expect_data(check, '0, $sformatf("round %0d: unwritten line of the new owner", round));
        late_write = send(to, OPC_WRITE, CLASS_BW, moving_line(to, owner, line));
        wait_answer(late_write, 80000);
        for (int pass = 0; pass < 2; pass++) begin
          check = send(to, OPC_READ, CLASS_LAT, moving_line(to, owner, line));
          expect_data(check, late_write.data, $sformatf("round %0d pass %0d: new owner's line",
                                                        round, pass));
          if (pass == 0) begin
            wait_answer(send(to, OPC_WRITE, CLASS_BW, moving_line(to, owner, line + 512)), 80000);
            env.wait_cycles(2000);
          end
        end
        epm_log::info($sformatf("round %0d: extent %0d moved from host %0d to host %0d in %0d cycles",
                                round, extent, from, to, waited));
      end
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Refresh falling due while aged write batches run
  // ==========================================================================

  // With WR_AGE_CAP at 0 every write is aged on entry, and a bandwidth-class
  // read stream to other bank groups keeps the bus in read mode between the
  // write batches. Same-bank refresh runs at the reset tREFI2, so refreshes
  // fall due while batches run. Section 12.4 gives no bound with refresh on,
  // so each write must only reach the DRAM within a hang guard, the owed
  // count of every bank index stays within POSTPONE_MAX (section 8), and the
  // DRAM model sees no timing violation. The run counts the refreshes issued
  // inside a write batch and fails if there are none.
  class epm_test_refresh_batch extends epm_sched_test;
    localparam int STREAM_DEPTH = 24;
    localparam int WRITE_GAP    = 24;
    localparam int RUN_CYCLES   = 16000;
    localparam int BATCH_GAP    = 16;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_sched_stream stream;
      epm_haddr_t      lines[$];
      epm_host_req     writes[$];
      longint          times[BANKS_PER_BG][$];
      longint          stop;
      longint          window;
      longint          clock;
      realtime         last_wr;
      bit              rd_since;
      int              in_batch;
      int              deepest;
      int              owed;
      int              writer;
      int              reader;
      int              postpone;
      writer = mem(0);
      reader = mem(1);
      early_write(REG_SCHED1, {4'h0, 12'd0, 4'h0, 12'(CAP_NEVER)});
      early_write(REG_CLEAR_RATE, 32'h0);
      open_hosts();
      use_queues();
      bring_up_early();
      window   = longint'(env.setup.refresh.t_refi);
      postpone = int'(env.setup.refresh.postpone_max);
      if (!env.setup.refresh.enable || !env.setup.refresh.same_bank) begin
        $fatal(1, "the test needs same-bank refresh enabled");
      end

      // Writes to every bank index of bank groups 0 and 1, reads to the others
      for (int index = 0; index < 64; index++) begin
        lines.push_back(line_at(writer, 0, 0, index % 2, (index / 2) % BANKS_PER_BG, 0,
                                3 + index / (2 * BANKS_PER_BG)));
      end
      clear_lines(writer, lines);
      stream = new(reader, OPC_READ, CLASS_BW, STREAM_DEPTH);
      for (int bg = 2; bg < BANK_GROUPS; bg++) begin
        for (int col = 0; col < 64; col += 8) stream.lines.push_back(line_at(reader, 0, 0, bg, 0, 0, col));
      end
      clear_lines(reader, stream.lines);
      env.wait_cycles(1000);

      start_watch();
      start_stream(stream);
      for (int cycle = 0; cycle < RUN_CYCLES; cycle += WRITE_GAP) begin
        writes.push_back(send(writer, OPC_WRITE, CLASS_BW, lines[writes.size() % lines.size()]));
        env.wait_cycles(WRITE_GAP);
      end
      stream.on = 1'b0;
      wait_all();
      stop  = longint'($realtime / (CORE_PERIOD_PS / SLOTS) + 0.5);
      for (int index = writes.size() - lines.size(); index < writes.size(); index++) begin
        if (index >= 0) wait_landed(own_dline(writer, writes[index].addr), writes[index].data);
      end
      stop_watch();

      // Refresh launches of rank 0 per bank index, and those inside a batch
      in_batch = 0;
      last_wr  = -1.0e9;
      rd_since = 1'b1;
      foreach (events[index]) begin
        if (events[index].sc != 0) continue;
        clock = longint'(events[index].at / (CORE_PERIOD_PS / SLOTS) + 0.5);
        case (events[index].cmd.cmd)
          CMD_WR: begin
            last_wr  = events[index].at;
            rd_since = 1'b0;
          end
          CMD_RD: rd_since = 1'b1;
          CMD_REFSB, CMD_REFAB: begin
            if (events[index].cmd.rank == 1'b0) begin
              if (!rd_since && events[index].at - last_wr <= BATCH_GAP * CORE_PERIOD_PS) in_batch++;
              for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
                if (events[index].cmd.cmd == CMD_REFAB || int'(events[index].cmd.bank) == bank) begin
                  times[bank].push_back(clock);
                end
              end
            end
          end
          default: ;
        endcase
      end

      // Owed counts proven from below by the spacing of the launches
      deepest = 0;
      for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
        foreach (times[bank][next]) begin
          for (int later = next + 1; later <= times[bank].size(); later++) begin
            if (later < times[bank].size()) owed = int'((times[bank][later] - 1 - times[bank][next]) / window) - (later - next - 1);
            else owed = int'((stop - times[bank][next]) / window) - (later - next - 1);
            if (owed > deepest) deepest = owed;
          end
        end
        if (times[bank].size() == 0) begin
          epm_log::error($sformatf("no refresh of rank 0 bank index %0d on subchannel 0", bank));
        end
      end
      epm_log::info($sformatf("%0d writes aged on entry against a read stream: %0d refreshes of rank 0 inside a write batch, deepest proven owed count %0d (POSTPONE_MAX %0d), %0d RD and %0d WR on subchannel 0",
                              writes.size(), in_batch, deepest, postpone, count_cmd(0, CMD_RD),
                              count_cmd(0, CMD_WR)));
      if (deepest > postpone) begin
        epm_log::error($sformatf("a bank index owed at least %0d refreshes, POSTPONE_MAX %0d",
                                 deepest, postpone));
      end
      if (in_batch == 0) epm_log::error("no refresh fell due inside a write batch");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Longest wait of a parked write
  // ==========================================================================

  // Three hosts keep every subchannel saturated with bandwidth-class reads
  // and writes, refresh runs, and the fourth host writes to a region its
  // clear has not passed. With +park_others=n, latency-class writes of n
  // other hosts park on uncleared regions of their own first, so n other
  // demanded regions take turns with the write. The section 3.3 limit counts
  // from the head of the write's queue to its admission, neither of which is
  // seen at the ports. The check takes the write's message and its
  // completion instead and allows the request path of section 12.4 on the
  // way in and the idle controller-added limit of section 11, which covers
  // both crossings, on the way back.
  class epm_test_park_wait extends epm_sched_test;
    localparam int PARK_CYCLES  = 4096;
    localparam int IDLE_LIMIT   = 22;
    // Requests of each host queued or in flight, well above its credits and
    // read entries, so that admission always finds one waiting
    localparam int STREAM_DEPTH = 64;
    // Uncleared regions far above the background walk
    localparam int PARK_REGION  = 3000;

    int others;

    function new(input epm_env env);
      super.new(env);
      others = plusarg_int("park_others", 0);
    endfunction

    virtual task run();
      epm_sched_stream streams[$];
      epm_sched_stream stream;
      epm_host_req     demands[$];
      epm_host_req     parked;
      epm_host_req     check;
      int              limit;
      int              columns[SUBCHANNELS];
      real             waited;
      real             load;
      open_hosts();
      use_queues();
      bring_up_early();

      // Saturating streams of the other three hosts, two reads to a write
      for (int index = 1; index < 4; index++) begin
        stream = new(mem(index), OPC_READ, CLASS_BW, STREAM_DEPTH);
        for (int region = 0; region < 4; region++) begin
          for (int line = 0; line < REGION_LINES; line += 13) stream.lines.push_back(own_line(region, line));
        end
        streams.push_back(stream);
        clear_regions(mem(index), '{0, 1, 2, 3});
      end
      env.wait_cycles(2000);
      start_watch();
      foreach (streams[index]) start_stream(streams[index]);
      for (int index = 0; index < 3; index++) begin
        stream       = new(mem(index + 1), OPC_WRITE, CLASS_BW, STREAM_DEPTH / 2);
        stream.lines = streams[index].lines;
        streams.push_back(stream);
        start_stream(stream);
      end
      env.wait_cycles(1000);

      // Other demands first, then the write
      for (int index = 0; index < others; index++) begin
        demands.push_back(send(mem(index + 1), OPC_WRITE, CLASS_LAT, own_line(PARK_REGION + index, 77)));
      end
      parked = send(mem(0), OPC_WRITE, CLASS_BW, own_line(PARK_REGION + 8, 5));
      limit  = PARK_CYCLES * (others + 1) + ENTRY_CYCLES + IDLE_LIMIT;
      wait_answer(parked, 4 * limit);
      waited = (parked.answered - parked.sent) / CORE_PERIOD_PS;
      foreach (columns[sc]) begin
        columns[sc] = count_between(sc, CMD_RD, parked.sent, parked.answered) +
                      count_between(sc, CMD_WR, parked.sent, parked.answered);
      end
      load = real'(columns[0] + columns[1] + columns[2] + columns[3]) / (PEAK_LINES * waited);
      epm_log::info($sformatf("parked write with %0d other demanded regions: completion %.1f cycles after its message, limit %0d (%0d from section 3.3, entry %0d, idle limit %0d); column commands %0d %0d %0d %0d, %.1f%% of peak, %0d refreshes",
                              others, waited, limit, PARK_CYCLES * (others + 1), ENTRY_CYCLES,
                              IDLE_LIMIT, columns[0], columns[1], columns[2], columns[3],
                              100.0 * load, count_between(0, CMD_REFSB, parked.sent, parked.answered) +
                              count_between(0, CMD_REFAB, parked.sent, parked.answered)));
      if (waited > real'(limit)) begin
        epm_log::error($sformatf("parked write completed %.1f cycles after its message, limit %0d",
                                 waited, limit));
      end
      if (load < 0.5) begin
        epm_log::error($sformatf("the other hosts reached %.1f%% of peak while the write waited, so the subchannels were not saturated",
                                 100.0 * load));
      end

      // The write's data, and zeros beside it
      check = send(mem(0), OPC_READ, CLASS_BW, own_line(PARK_REGION + 8, 5));
      wait_answer(check, 40000);
      check = send(mem(0), OPC_READ, CLASS_BW, own_line(PARK_REGION + 8, 6));
      wait_answer(check, 40000);
      foreach (streams[index]) streams[index].on = 1'b0;
      wait_all(400000);
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Sequential-read bandwidth
  // ==========================================================================

  // Each streaming host reads the lines of its cleared regions in address
  // order, over and over. With +seq_hosts=1 one host streams, otherwise every
  // host that owns memory does. No limit is given for sequential reads, so
  // the run reports the figure and checks data and DRAM timing only.
  class epm_seq_source extends epm_host_source;
    int  hosts[LANES_MAX][$];
    int  turn[LANES_MAX];
    int  next_line[MAX_HOSTS];
    int  first_region;
    int  regions;
    bit  on;

    function new(input int first_region, input int regions);
      this.first_region = first_region;
      this.regions      = regions;
      on                = 1'b0;
      foreach (turn[lane]) turn[lane] = 0;
      foreach (next_line[host]) next_line[host] = 0;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      int          line;
      if (!on || hosts[lane].size() == 0) return null;
      host       = hosts[lane][turn[lane]];
      turn[lane] = (turn[lane] + 1) % hosts[lane].size();
      line       = next_line[host];
      next_line[host] = (line + 1) % (regions * REGION_LINES);
      req      = new(OPC_READ, CLASS_BW, haddr_make(UNIT_OWN, first_region + line / REGION_LINES,
                                                    line % REGION_LINES));
      req.host = epm_host_t'(host);
      return req;
    endfunction
  endclass

  class epm_test_seq_bandwidth extends epm_sched_test;
    localparam int REGIONS = 4;

    epm_seq_source sources[DIRECT_PORTS];
    epm_phy_tally  tally;

    function new(input epm_env env);
      super.new(env);
      tally = new(env.phy_vif);
    endfunction

    virtual task run();
      int              streamers;
      int              window;
      int              reads_before;
      longint unsigned reads;
      real             lines_per_cycle;
      real             ceiling;
      streamers = plusarg_int("seq_hosts", 4);
      window    = plusarg_int("bw_window", 12000);
      open_hosts();
      use_queues();
      bring_up_early();
      foreach (env.mem_hosts[index]) clear_regions(mem(index), '{0, 1, 2, 3});
      env.wait_quiet(400000);
      env.apb.write(REG_CLEAR_RATE, 32'h0);

      for (int port = 0; port < env.ports; port++) begin
        sources[port]           = new(0, REGIONS);
        env.agents[port].source = sources[port];
      end
      for (int index = 0; index < streamers && index < env.mem_hosts.size(); index++) begin
        sources[env.agent_of(mem(index)).port].hosts[env.lane_of(mem(index))].push_back(mem(index));
      end
      fork
        tally.run();
      join_none
      for (int port = 0; port < env.ports; port++) sources[port].on = 1'b1;
      env.wait_cycles(3000);

      reads_before   = env.sb.reads_checked;
      tally.reset();
      tally.counting = 1'b1;
      env.wait_cycles(window);
      tally.counting = 1'b0;
      for (int port = 0; port < env.ports; port++) sources[port].on = 1'b0;

      // A host lane carries one message per host cycle
      reads           = env.sb.reads_checked - reads_before;
      lines_per_cycle = real'(reads) / tally.cycles;
      ceiling         = CORE_PERIOD_PS / HOST_PERIOD_PS * (env.switched ? (streamers > 1 ? 2 : 1) :
                                                           (streamers < 4 ? streamers : 4));
      if (ceiling > PEAK_LINES) ceiling = PEAK_LINES;
      epm_log::info($sformatf("sequential-read bandwidth, %0d host%s streaming: %.3f lines per cycle, %.1f%% of peak (%.1f%% of the %.2f lines per cycle the host lanes can carry), %0d reads answered, %0d DRAM reads, %0d refreshes in %0d cycles",
                              streamers, streamers == 1 ? "" : "s", lines_per_cycle,
                              100.0 * lines_per_cycle / PEAK_LINES,
                              100.0 * lines_per_cycle / ceiling, ceiling, reads,
                              tally.total(tally.reads), tally.total(tally.refreshes), tally.cycles));
      if (reads == 0) epm_log::error("no sequential read was answered in the window");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Read to write turnaround across ranks
  // ==========================================================================

  // One host reads and writes, half each, eight lines of subchannel 0 in
  // region 0 (rank 0) and eight in region 8 (rank 1), keeping up to 32
  // requests in flight. tRTW binds a WR after a RD of either rank, so the
  // DDR5 model must see no WR within tRTW of any RD. The test checks the
  // same gap on its own command log and asks for enough RD to WR rank
  // switches near the limit to show the case was reached. Options:
  // +turn_window=N cycles of traffic, +turn_depth=N requests in flight.
  class epm_test_rank_turnaround extends epm_sched_test;
    localparam int REGIONS[2]  = '{0, 8};
    localparam int NEAR_CLOCKS = 32;
    localparam int NEAR_WANTED = 20;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_haddr_t     lines[$];
      epm_host_req    open[$];
      epm_host_req    req;
      epm_dline_t     dline;
      epm_dram_addr_t dram;
      int             host;
      int             window;
      int             depth;
      int             sent;
      longint         last_rd[RANKS];
      longint         gap;
      longint         closest;
      int             other;
      int             close_switches;
      int             early;
      int             t_rtw;
      host   = mem(0);
      window = plusarg_int("turn_window", 4000);
      depth  = plusarg_int("turn_depth", 32);
      t_rtw  = int'(env.setup.timing.t_rtw);
      open_hosts();
      use_queues();
      env.bring_up();

      // Eight bank groups of each rank on subchannel 0
      foreach (REGIONS[rank]) begin
        for (int group = 0; group < BANK_GROUPS; group++) begin
          lines.push_back(own_line(REGIONS[rank], 16 * group + group % 4));
          dline = own_dline(host, lines[$]);
          dram  = dline_dram(dline);
          if (dline_sc(dline) != 0 || int'(dram.rank) != rank) begin
            $fatal(1, "%s is not on subchannel 0 rank %0d", dline_text(dline), rank);
          end
        end
      end
      clear_regions(host, '{REGIONS[0], REGIONS[1]});
      env.wait_cycles(2000);

      // Mixed traffic
      start_watch();
      sent = 0;
      for (int cycle = 0; cycle < window; cycle++) begin
        for (int index = open.size() - 1; index >= 0; index--) begin
          if (open[index].port >= 0 && req_item(open[index]) == null) open.delete(index);
        end
        if (open.size() < depth) begin
          req = send(host, random.chance(50) ? OPC_READ : OPC_WRITE, CLASS_BW,
                     lines[random.range(0, lines.size() - 1)]);
          open.push_back(req);
          sent++;
        end
        env.wait_cycles(1);
      end
      stop_watch();

      // RD to WR gaps of subchannel 0. tRTW counts from the last RD of
      // either rank, and the stimulus check counts rank switches.
      foreach (last_rd[rank]) last_rd[rank] = -1_000_000;
      closest = 1_000_000;
      close_switches    = 0;
      early   = 0;
      foreach (events[index]) begin
        if (events[index].sc != 0) continue;
        case (events[index].cmd.cmd)
          CMD_RD: last_rd[events[index].cmd.rank] = events[index].clock;
          CMD_WR: begin
            other = !events[index].cmd.rank;
            if (events[index].clock - last_rd[other] < NEAR_CLOCKS) close_switches++;
            gap = events[index].clock - (last_rd[0] > last_rd[1] ? last_rd[0] : last_rd[1]);
            if (gap < closest) closest = gap;
            if (gap < t_rtw) begin
              early++;
              if (early <= 4) begin
                epm_log::error($sformatf("WR to rank %0d at DRAM clock %0d, %0d clocks after a RD to rank %0d, tRTW %0d",
                                         events[index].cmd.rank, events[index].clock, gap,
                                         last_rd[0] > last_rd[1] ? 0 : 1, t_rtw));
              end
            end
          end
          default: ;
        endcase
      end
      epm_log::info($sformatf("rank turnaround: %0d requests in %0d cycles, %0d RD and %0d WR on subchannel 0, %0d WR within %0d clocks of a RD of the other rank, closest RD to WR %0d clocks (tRTW %0d), %0d inside tRTW",
                              sent, window, count_cmd(0, CMD_RD), count_cmd(0, CMD_WR), close_switches,
                              NEAR_CLOCKS, closest, t_rtw, early));
      if (close_switches < NEAR_WANTED) begin
        epm_log::error($sformatf("only %0d WR within %0d clocks of a RD of the other rank, %0d wanted",
                                 close_switches, NEAR_CLOCKS, NEAR_WANTED));
      end
      foreach (open[index]) wait_answer(open[index], 40000);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_aged_vs_stream aged_vs_stream;
    epm_test_hazard_writes  hazard_writes;
    epm_test_lat_release    lat_release;
    epm_test_park_wait      park_wait;
    epm_test_seq_bandwidth  seq_bandwidth;
    epm_test_release_write_mode release_write_mode;
    epm_test_move_same_line     move_same_line;
    epm_test_refresh_batch      refresh_batch;
    epm_test_rank_turnaround    rank_turnaround;
    case (name)
      "aged_read": begin
        aged_vs_stream = new(env, 1'b0);
        return aged_vs_stream;
      end
      "aged_write": begin
        aged_vs_stream = new(env, 1'b1);
        return aged_vs_stream;
      end
      "hazard_writes": begin
        hazard_writes = new(env);
        return hazard_writes;
      end
      "lat_release": begin
        lat_release = new(env);
        return lat_release;
      end
      "park_wait": begin
        park_wait = new(env);
        return park_wait;
      end
      "release_write_mode": begin
        release_write_mode = new(env, 1'b0);
        return release_write_mode;
      end
      "reassign_write_mode": begin
        release_write_mode = new(env, 1'b1);
        return release_write_mode;
      end
      "move_same_line": begin
        move_same_line = new(env);
        return move_same_line;
      end
      "refresh_batch": begin
        refresh_batch = new(env);
        return refresh_batch;
      end
      "rank_turnaround": begin
        rank_turnaround = new(env);
        return rank_turnaround;
      end
      "seq_bandwidth": begin
        seq_bandwidth = new(env);
        return seq_bandwidth;
      end
      default: return null;
    endcase
  endfunction

endpackage
