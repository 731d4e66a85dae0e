// ============================================================================
// epm_tests_perf_pkg.sv  Measured targets and background clear rate
// ============================================================================

package epm_tests_perf_pkg;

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
  import epm_ddr5_ref_cfg::*;

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam real IDLE_LIMIT_CYCLES = 22.0;
  localparam real READ_BW_LIMIT     = 0.80;
  localparam real MIXED_BW_LIMIT    = 0.70;
  localparam real P999_OVER_IDLE    = 80.0;
  localparam real MAX_OVER_IDLE     = 200.0;
  localparam real PEAK_LINES        = 2.0;
  localparam real CLEAR_RATE_SPAN   = 0.10;
  localparam int  RATE_PERIOD       = 1024;

  // Regions 0 to 15 of an extent reach every bank of every subchannel
  localparam int  BANK_REGIONS      = 16;

  // ==========================================================================
  // PHY command tally
  // ==========================================================================

  // Writes are told apart by the clear region they land in: host traffic
  // only writes regions that were cleared before counting started, so a
  // write anywhere else belongs to the background clear.
  class epm_phy_tally;
    virtual epm_phy_mon_if vif;
    bit                    counting;
    bit                    host_region [int];
    longint unsigned       reads       [SUBCHANNELS];
    longint unsigned       host_writes [SUBCHANNELS];
    longint unsigned       clear_writes[SUBCHANNELS];
    longint unsigned       refreshes   [SUBCHANNELS];
    longint unsigned       cycles;

    function new(input virtual epm_phy_mon_if vif);
      this.vif = vif;
      counting = 1'b0;
      reset();
    endfunction

    function void reset();
      cycles = 0;
      foreach (reads[sc]) begin
        reads[sc]        = 0;
        host_writes[sc]  = 0;
        clear_writes[sc] = 0;
        refreshes[sc]    = 0;
      end
    endfunction

    static function int region_key(input int extent, input int region);
      return extent * REGIONS + region;
    endfunction

    // Inverse of the device address map for a RD or WR
    static function int key_of(input epm_phy_cmd_t cmd);
      epm_dline_t line;
      line = dram_dline(0, cmd_dram(cmd));
      return region_key(int'(dline_extent(line)), int'(dline_region(line)));
    endfunction

    function void mark(input int extent, input int first, input int count);
      for (int region = first; region < first + count; region++) begin
        host_region[region_key(extent, region)] = 1'b1;
      end
    endfunction

    task run();
      epm_phy_cmd_t cmd;
      forever begin
        @(vif.cb);
        if (!counting) continue;
        cycles++;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = vif.cb.cmd[sc][slot];
            case (cmd.cmd)
              CMD_RD: reads[sc]++;
              CMD_WR: begin
                if (host_region.exists(key_of(cmd))) host_writes[sc]++;
                else clear_writes[sc]++;
              end
              CMD_REFAB, CMD_REFSB: refreshes[sc]++;
              default: ;
            endcase
          end
        end
      end
    endtask

    function longint unsigned total(input longint unsigned counts[SUBCHANNELS]);
      total = 0;
      foreach (counts[sc]) total += counts[sc];
    endfunction
  endclass

  // ==========================================================================
  // Traffic of the measurements
  // ==========================================================================

  // One source per port. Each host stays on its own lane, so that no lane
  // pools more messages than its bank holds. The latency host, if any,
  // sends random latency-class reads with a few in flight; every other host
  // of the lane sends bandwidth-class traffic back to back.
  class epm_perf_source extends epm_host_source;
    epm_random   random;
    bit          direct;
    int          noise[LANES_MAX][$];
    int          first[MAX_HOSTS];
    int          count[MAX_HOSTS];
    int          listed[MAX_HOSTS][$];
    int          subchannel[MAX_HOSTS];
    int          read_percent;
    bit          noise_on;

    int          lat_host;
    int          lat_lane;
    int          lat_in_flight;
    int          lat_gap;
    bit          lat_on;
    realtime     lat_next;
    epm_host_req lat_pending[$];

    function new(input int port, input bit direct);
      random        = new(32'(48 + port));
      this.direct   = direct;
      read_percent  = 100;
      noise_on      = 1'b0;
      lat_host      = -1;
      lat_lane      = 0;
      lat_in_flight = 4;
      lat_gap       = 8;
      lat_on        = 1'b0;
      lat_next      = 0.0;
      foreach (first[host]) begin
        first[host]      = 0;
        count[host]      = 1;
        subchannel[host] = -1;
      end
    endfunction

    function void set_regions(input int host, input int first, input int count);
      this.first[host] = first;
      this.count[host] = count;
    endfunction

    // A host given a list of regions draws each line's region from it
    function void set_region_list(input int host, input int regions[$]);
      listed[host] = regions;
    endfunction

    // A host given a subchannel reads and writes lines of that subchannel only
    function void set_subchannel(input int host, input int sc);
      subchannel[host] = sc;
    endfunction

    function void add_noise(input int host, input int lane, input int weight = 1);
      repeat (weight) noise[lane].push_back(host);
    endfunction

    // Bits 3:2 of the line in its region select the subchannel
    function epm_haddr_t line_of(input int host);
      int line;
      line = random.range(0, 1023);
      if (subchannel[host] >= 0) line = (line & ~12) | (subchannel[host] << 2);
      if (listed[host].size() != 0) begin
        return haddr_make(UNIT_OWN, listed[host][random.range(0, listed[host].size() - 1)], line);
      end
      return haddr_make(UNIT_OWN, first[host] + random.range(0, count[host] - 1), line);
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      if (lat_on && lane == lat_lane && lat_pending.size() < lat_in_flight && now >= lat_next) begin
        req      = new(OPC_READ, CLASS_LAT, line_of(lat_host));
        req.host = epm_host_t'(lat_host);
        lat_pending.push_back(req);
        lat_next = now + random.range(0, lat_gap) * HOST_PERIOD_PS;
        return req;
      end
      if (!noise_on || noise[lane].size() == 0) return null;
      host     = noise[lane][random.range(0, noise[lane].size() - 1)];
      req      = new(random.chance(read_percent) ? OPC_READ : OPC_WRITE, CLASS_BW, line_of(host));
      req.host = epm_host_t'(host);
      if (req.opcode == OPC_WRITE) req.data = random.line();
      return req;
    endfunction
  endclass

  // ==========================================================================
  // Base of the measurements
  // ==========================================================================

  virtual class epm_perf_test extends epm_test;
    epm_phy_tally   tally;
    epm_perf_source sources[DIRECT_PORTS];

    function new(input epm_env env);
      super.new(env);
      tally         = new(env.phy_vif);
      traffic_quiet = 1'b0;
    endfunction

    task start_tally();
      fork
        tally.run();
      join_none
    endtask

    // One demand write in each region has the clear engine zero it first;
    // the write completes once its region is cleared.
    task clear_regions(input int host, input int first, input int count);
      for (int region = first; region < first + count; region++) begin
        void'(send(host, OPC_WRITE, CLASS_BW, own_line(region, 0)));
      end
      tally.mark(own_extent(host), first, count);
    endtask

    // First of the span regions of the memory host at a position. Regions 0
    // to 15 of an extent reach every bank once, so with a span of 8 the four
    // hosts reach every bank, each bank in two rows, for 32 cleared regions.
    function int first_region(input int index, input int span);
      return (span * index) % BANK_REGIONS;
    endfunction

    task program_clear_rate(input int rate);
      env.apb.write(REG_CLEAR_RATE, 32'(rate));
      epm_log::info($sformatf("CLEAR_RATE.MIN_RATE set to %0d zero writes per %0d cycles", rate,
                              RATE_PERIOD));
    endtask

    // Hands every port to a measurement source, latency host on the port
    // and lane its queue would use
    function void use_sources(input int lat_host);
      epm_host_agent agent;
      for (int port = 0; port < env.ports; port++) begin
        sources[port]          = new(port, env.direct);
        env.agents[port].source = sources[port];
      end
      if (lat_host >= 0) begin
        agent                               = env.agent_of(lat_host);
        sources[agent.port].lat_host        = lat_host;
        sources[agent.port].lat_lane        = env.lane_of(lat_host);
      end
    endfunction

    function void noise_on(input bit on);
      for (int port = 0; port < env.ports; port++) sources[port].noise_on = on;
    endfunction

    // Every host that owns memory sends back to back into regions it has
    // cleared first. With one_subchannel each of them keeps to a subchannel
    // of its own.
    task saturate(input int span, input int read_percent, input int clear_rate,
                  input bit one_subchannel = 1'b0);
      foreach (env.mem_hosts[index]) clear_regions(mem(index), first_region(index, span), span);
      env.wait_quiet(400000);
      program_clear_rate(clear_rate);
      use_sources(-1);
      foreach (env.mem_hosts[index]) begin
        sources[env.agent_of(mem(index)).port].add_noise(mem(index), env.lane_of(mem(index)));
        sources[env.agent_of(mem(index)).port].set_regions(mem(index), first_region(index, span),
                                                           span);
        if (one_subchannel) begin
          sources[env.agent_of(mem(index)).port].set_subchannel(mem(index), index % SUBCHANNELS);
        end
      end
      for (int port = 0; port < env.ports; port++) sources[port].read_percent = read_percent;
      noise_on(1'b1);
    endtask

    // ------------------------------------------------------------------------
    // Idle read to a closed bank
    // ------------------------------------------------------------------------

    // Sends one read and measures it against the PHY commands. front is the
    // request at the host port to the ACT, back the first read beat to the
    // response at the host port, total the request-to-response time, all in
    // core cycles. refresh counts refresh commands, writes the writes of
    // others between the request and the data.
    task idle_read(input int host, input epm_class_e cls, input epm_haddr_t addr,
                   output bit found, output real front, output real back, output real total,
                   output int refresh, output int writes);
      epm_host_req    req;
      epm_dline_t     dline;
      epm_dram_addr_t dram;
      epm_phy_event   act;
      epm_phy_event   read;
      realtime        burst;
      realtime        answered;
      int             sc;
      req   = send(host, OPC_READ, cls, addr);
      dline = dline_make(epm_extent_id_t'(own_extent(host)), req.addr);
      dram  = dline_dram(dline);
      sc    = int'(dline_sc(dline));
      env.phy.record_sc = sc;
      env.phy.clear_records();
      env.phy.recording = 1'b1;
      wait_answer(req);
      answered          = answer_time(req);
      idle_sent         = req.sent;
      env.phy.recording = 1'b0;
      // The ACT of the read is the last one to its bank before its RD; a
      // zero write of the clear may have opened the same row earlier.
      read  = null;
      act   = null;
      foreach (env.phy.events[index]) begin
        if (env.phy.events[index].at < req.sent || !same_bank(env.phy.events[index].cmd, dram)) begin
          continue;
        end
        if (env.phy.events[index].cmd.cmd == CMD_ACT && read == null) act = env.phy.events[index];
        if (env.phy.events[index].cmd.cmd == CMD_RD && env.phy.events[index].cmd.row == dram.row &&
            env.phy.events[index].cmd.col == dram.col && read == null) begin
          read = env.phy.events[index];
        end
      end
      burst = (read == null) ? NEVER : env.phy.first_burst(sc, read.at);
      found = act != null && act.cmd.row == dram.row && burst != NEVER;
      front   = 0.0;
      back    = 0.0;
      refresh = 0;
      writes  = 0;

      // A refresh of the read's bank still running when the request was sent,
      // or a REFsb of its rank still within tREFSBRD, makes the sample not
      // idle as well
      if (env.phy.last_refab[sc][dram.rank] +
          real'(env.setup.timing.t_rfc) * CORE_PERIOD_PS / SLOTS > req.sent ||
          env.phy.last_refsb[sc][dram.rank][dram.bank] +
          real'(env.setup.timing.t_rfcsb) * CORE_PERIOD_PS / SLOTS > req.sent) begin
        refresh++;
      end
      for (int index = 0; index < BANKS_PER_BG; index++) begin
        if (env.phy.last_refsb[sc][dram.rank][index] +
            real'(env.setup.timing.t_refsbrd) * CORE_PERIOD_PS / SLOTS > req.sent) begin
          refresh++;
        end
      end
      // The response is at the port from the host edge before the one that
      // sampled it.
      total   = (answered - HOST_PERIOD_PS - req.sent) / CORE_PERIOD_PS;
      if (!found) begin
        epm_log::info($sformatf("%s: no ACT of its own before the RD for %s, not a closed-bank read",
                                req.text(), dline_text(dline)));
        return;
      end
      front = (act.at - req.sent) / CORE_PERIOD_PS;
      back  = (answered - HOST_PERIOD_PS - burst) / CORE_PERIOD_PS;
      foreach (env.phy.events[index]) begin
        if (env.phy.events[index] == act || env.phy.events[index].at < req.sent ||
            env.phy.events[index].at >= burst) begin
          continue;
        end
        case (env.phy.events[index].cmd.cmd)
          CMD_REFAB, CMD_REFSB, CMD_PREAB, CMD_PRESB: refresh++;
          CMD_WR:                                     writes++;
          default:                                    ;
        endcase
      end
      epm_log::info($sformatf("idle read %s: %.2f to ACT + %.2f from first beat = %.2f added, %.2f request to response, %0d writes and %0d refresh commands ahead of the data",
                              req.text(), front, back, front + back, total, writes, refresh));
    endtask

    static function bit same_bank(input epm_phy_cmd_t cmd, input epm_dram_addr_t dram);
      return cmd.rank == dram.rank && cmd.bg == dram.bg && cmd.bank == dram.bank;
    endfunction

    // ------------------------------------------------------------------------
    // Quiet ranks and closed banks
    // ------------------------------------------------------------------------

    // Core cycles a rank of a subchannel must have been left alone by every
    // other request before a sample is sent to it
    localparam int QUIET_CYCLES = 150;
    localparam int PICK_LIMIT = 20000;

    // Cleared regions that pick_line draws from, and the send time of the
    // last idle_read
    int      sample_regions[$];
    realtime idle_sent;

    // Last core cycle with any command on each rank, the last with an ACT,
    // RD, WR or PRE, and the open state of every bank, from the PHY
    // interface. With traffic_quiet set a pick ignores refresh commands,
    // which the sample itself then checks for.
    longint cycle;
    bit     traffic_quiet;
    longint rank_busy[SUBCHANNELS][RANKS];
    longint rank_traffic[SUBCHANNELS][RANKS];
    bit     bank_open[SUBCHANNELS][RANKS][BANK_GROUPS][BANKS_PER_BG];
    longint bank_used[SUBCHANNELS][RANKS][BANK_GROUPS][BANKS_PER_BG];
    int     act_count[SUBCHANNELS][RANKS];
    int     wr_count [SUBCHANNELS][RANKS];

    task watch_banks();
      epm_phy_cmd_t cmd;
      cycle = 0;
      foreach (rank_busy[sc, rank]) begin
        rank_busy[sc][rank] = -1000000;
        rank_traffic[sc][rank] = -1000000;
        act_count[sc][rank] = 0;
        wr_count[sc][rank]  = 0;
      end
      foreach (bank_open[sc, rank, group, bank]) begin
        bank_open[sc][rank][group][bank] = 1'b0;
        bank_used[sc][rank][group][bank] = -1000000;
      end
      forever begin
        @(env.phy_vif.cb);
        cycle++;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = env.phy_vif.cb.cmd[sc][slot];
            case (cmd.cmd)
              CMD_ACT: begin
                bank_open[sc][cmd.rank][cmd.bg][cmd.bank] = 1'b1;
                rank_busy[sc][cmd.rank] = cycle;
                rank_traffic[sc][cmd.rank] = cycle;
                act_count[sc][cmd.rank]++;
              end
              CMD_RD, CMD_WR: begin
                if (cmd.cmd == CMD_WR) wr_count[sc][cmd.rank]++;
                if (cmd.ap) bank_open[sc][cmd.rank][cmd.bg][cmd.bank] = 1'b0;
                rank_busy[sc][cmd.rank] = cycle;
                rank_traffic[sc][cmd.rank] = cycle;
              end
              CMD_PRE: begin
                bank_open[sc][cmd.rank][cmd.bg][cmd.bank] = 1'b0;
                rank_busy[sc][cmd.rank] = cycle;
                rank_traffic[sc][cmd.rank] = cycle;
              end
              CMD_PREAB, CMD_REFAB: begin
                for (int group = 0; group < BANK_GROUPS; group++) begin
                  for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
                    bank_open[sc][cmd.rank][group][bank] = 1'b0;
                  end
                end
                rank_busy[sc][cmd.rank] = cycle;
              end
              CMD_PRESB, CMD_REFSB: begin
                for (int group = 0; group < BANK_GROUPS; group++) begin
                  bank_open[sc][cmd.rank][group][cmd.bank] = 1'b0;
                end
                rank_busy[sc][cmd.rank] = cycle;
              end
              default: ;
            endcase
          end
        end
      end
    endtask

    // A line of the host's cleared sample regions whose rank no other request
    // has touched for QUIET_CYCLES and whose bank is closed, the bank used
    // longest ago first. The search waits while every rank is busy.
    task pick_line(input int host, output epm_haddr_t addr, output bit found, output int sc_picked,
                   output int rank_picked);
      epm_haddr_t     candidate;
      epm_dram_addr_t dram;
      int             sc;
      int             waited;
      longint         oldest;
      found  = 1'b0;
      waited = 0;
      while (!found && waited < PICK_LIMIT) begin
        oldest = cycle;
        foreach (sample_regions[region]) begin
          for (int line = region; line < 1024; line += 37) begin
            candidate = own_line(sample_regions[region], line);
            dram      = dline_dram(own_dline(host, candidate));
            sc        = int'(dline_sc(own_dline(host, candidate)));
            if (cycle - (traffic_quiet ? rank_traffic[sc][dram.rank] : rank_busy[sc][dram.rank]) <
                QUIET_CYCLES) begin
              continue;
            end
            if (bank_open[sc][dram.rank][dram.bg][dram.bank]) continue;
            if (bank_used[sc][dram.rank][dram.bg][dram.bank] < oldest) begin
              oldest = bank_used[sc][dram.rank][dram.bg][dram.bank];
              addr   = candidate;
              found  = 1'b1;
            end
          end
        end
        if (!found) begin
          env.wait_cycles(10);
          waited += 10;
        end
      end
      if (found) begin
        dram = dline_dram(own_dline(host, addr));
        sc   = int'(dline_sc(own_dline(host, addr)));
        bank_used[sc][dram.rank][dram.bg][dram.bank] = cycle;
        sc_picked   = sc;
        rank_picked = int'(dram.rank);
      end
    endtask

    // Attempts, and the attempts taken again, of quiet_sample
    int idle_attempts;
    int idle_busy;
    int idle_skipped;

    // One accepted idle sample. Attempt n reads for hosts[n % size] with
    // classes[n % size]. An attempt that saw another ACT or a WR on its rank
    // counts in idle_busy and one with a refresh ahead of its data in
    // idle_skipped, and either is taken again. accepted stays clear once
    // attempt_limit attempts have been made or no line could be picked.
    task quiet_sample(input int hosts[$], input epm_class_e classes[$], input int attempt_limit,
                      output bit accepted, output real front, output real back, output real total);
      epm_haddr_t addr;
      epm_class_e cls;
      bit         picked;
      bit         found;
      int         refresh;
      int         writes;
      int         host;
      int         sc;
      int         rank;
      int         acts;
      int         wrs;
      accepted = 1'b0;
      while (!accepted && idle_attempts < attempt_limit) begin
        host = hosts[idle_attempts % hosts.size()];
        cls  = classes[idle_attempts % classes.size()];
        pick_line(host, addr, picked, sc, rank);
        if (!picked) begin
          epm_log::error($sformatf("no quiet rank with a closed bank for host %0d within %0d cycles",
                                   host, PICK_LIMIT));
          return;
        end
        idle_attempts++;
        acts = act_count[sc][rank];
        wrs  = wr_count[sc][rank];
        idle_read(host, cls, addr, found, front, back, total, refresh, writes);
        acts = act_count[sc][rank] - acts;
        wrs  = wr_count[sc][rank] - wrs;
        env.wait_cycles(400 + random.range(0, 11));
        if (!found || acts != 1 || wrs != 0) idle_busy++;
        else if (refresh != 0) idle_skipped++;
        else accepted = 1'b1;
      end
    endtask

    // ------------------------------------------------------------------------
    // Idle figure of the latency-class targets
    // ------------------------------------------------------------------------

    localparam int IDLE_WANTED   = 16;
    localparam int IDLE_ATTEMPTS = 64;

    // Host edges take five positions against the core clock, repeating
    // every 10 ns.
    localparam int HOST_PHASES   = 5;

    // Worst request-to-response time of latency-class reads to closed banks,
    // each sent to a rank that no zero write or other request has reached
    // for QUIET_CYCLES, with exactly one ACT and no WR on that rank and no
    // refresh ahead of its data. The random gap after each read moves the
    // samples over the clock phases, and sampling goes on until every phase
    // has a sample. watch_banks must be running, and
    // sample_regions must hold cleared regions of the host on both ranks,
    // because the clear keeps one rank busy at a time.
    task idle_figure(input int host, output real idle, output int samples);
      bit    accepted;
      real   front;
      real   back;
      real   total;
      int    phase;
      int    phase_samples[HOST_PHASES];
      bit    every_phase;
      string counts;
      idle          = 0.0;
      samples       = 0;
      idle_attempts = 0;
      idle_busy     = 0;
      idle_skipped  = 0;
      every_phase   = 1'b0;
      foreach (phase_samples[index]) phase_samples[index] = 0;
      traffic_quiet = 1'b1;
      while (samples < IDLE_WANTED || !every_phase) begin
        quiet_sample('{host}, '{CLASS_LAT}, IDLE_ATTEMPTS, accepted, front, back, total);
        if (!accepted) break;
        samples++;
        if (total > idle) idle = total;
        phase = int'(longint'($floor(idle_sent / HOST_PERIOD_PS + 0.25)) % HOST_PHASES);
        phase_samples[phase]++;
        every_phase = 1'b1;
        foreach (phase_samples[index]) if (phase_samples[index] == 0) every_phase = 1'b0;
      end
      counts = "";
      foreach (phase_samples[index]) counts = {counts, $sformatf(" %0d", phase_samples[index])};
      epm_log::info($sformatf("idle figure %.2f cycles from %0d samples, by host clock phase%s; of %0d attempts, %0d met a write or an open bank after the pick and %0d a refresh",
                              idle, samples, counts, idle_attempts, idle_busy, idle_skipped));
      if (samples < IDLE_WANTED) begin
        epm_log::error($sformatf("only %0d idle samples in %0d attempts", samples, idle_attempts));
      end
      if (!every_phase) begin
        epm_log::error($sformatf("idle samples missed a host clock phase (samples by phase%s)",
                                 counts));
      end
    endtask

    // ------------------------------------------------------------------------
    // Setup of the saturating measurements
    // ------------------------------------------------------------------------

    // Credits and response slots for back-to-back traffic. In the switched
    // build the port's 64 credits go mostly to the hosts that own memory,
    // with at most 32 on each lane.
    function void saturating_setup(input int lat_host);
      int memory;
      for (int host = 0; host < env.hosts; host++) begin
        memory = 0;
        foreach (env.mem_hosts[index]) if (env.mem_hosts[index] == host) memory = 1;
        if (env.switched) begin
          env.setup.host[host].qos.credits_lat = (host == lat_host) ? 6'd4 : 6'd0;
          env.setup.host[host].qos.credits_bw  = (host == lat_host) ? 6'd1 : memory ? 6'd12 : 6'd1;
          env.setup.host[host].qos.read_limit  = (host == lat_host) ? 9'd16 : memory ? 9'd64 : 9'd4;
          env.agent_of(host).host_rsp_slots[host] = memory ? 64 : 4;
        end
      end
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
    endfunction
  endclass

  // ==========================================================================
  // Idle closed-bank read latency
  // ==========================================================================

  class epm_test_latency extends epm_perf_test;
    localparam int SAMPLES_WANTED = 32;
    localparam int ATTEMPT_LIMIT = 64;
    // Regions cleared for the samples, two on each rank
    localparam int SAMPLE_REGIONS[4] = '{0, 1, 8, 9};

    function new(input epm_env env);
      super.new(env);
      foreach (SAMPLE_REGIONS[region]) sample_regions.push_back(SAMPLE_REGIONS[region]);
    endfunction

    virtual task run();
      bit  accepted;
      real front;
      real back;
      real total;
      real worst;
      real worst_total;
      int  samples;
      use_queues();
      env.bring_up();
      fork
        watch_banks();
      join_none

      // Two regions of each rank of every extent cleared by a demand write
      foreach (env.mem_hosts[index]) begin
        foreach (SAMPLE_REGIONS[region]) begin
          void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(SAMPLE_REGIONS[region], 0)));
        end
      end
      env.wait_quiet();
      env.wait_cycles(3000);

      // Each sample goes to a rank that the background clear has left alone,
      // so no zero write opens its bank or holds its ACT. A refresh of the
      // rank still makes a sample not idle, and a zero write that reaches
      // the rank after the pick does too, and such a sample is taken again.
      worst         = 0.0;
      worst_total   = 0.0;
      samples       = 0;
      idle_attempts = 0;
      idle_busy     = 0;
      idle_skipped  = 0;
      while (samples < SAMPLES_WANTED) begin
        quiet_sample(env.mem_hosts, '{CLASS_LAT, CLASS_BW}, ATTEMPT_LIMIT, accepted, front, back,
                     total);
        if (!accepted) break;
        samples++;
        if (front + back > worst) worst = front + back;
        if (total > worst_total) worst_total = total;
      end
      epm_log::info($sformatf("idle closed-bank latency: worst %.2f core cycles added over %0d samples, limit %.0f",
                              worst, samples, IDLE_LIMIT_CYCLES));
      epm_log::info($sformatf("worst idle request-to-response time %.2f core cycles; of %0d attempts, %0d met a write or an open bank after the pick and %0d a refresh, and were taken again",
                              worst_total, idle_attempts, idle_busy, idle_skipped));
      if (samples < SAMPLES_WANTED) begin
        epm_log::error($sformatf("only %0d idle latency samples in %0d attempts", samples,
                                 idle_attempts));
      end
      if (idle_busy > idle_attempts / 4) begin
        epm_log::error($sformatf("%0d of %0d samples met other traffic on their rank", idle_busy,
                                 idle_attempts));
      end
      if (worst > IDLE_LIMIT_CYCLES) begin
        epm_log::error($sformatf("idle closed-bank latency %.2f cycles is over the limit of %.0f",
                                 worst, IDLE_LIMIT_CYCLES));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Read that meets a background zero write to its bank
  // ==========================================================================

  // Each sample waits for a zero write of the background clear to open a
  // row of a bank, and sends at once a read of another row of that bank from
  // a cleared region, so the read has to wait for the write's recovery and
  // a precharge before its ACT. Its added latency is measured as the idle
  // one is.
  class epm_test_latency_zero_write extends epm_test_latency;
    localparam int ZERO_SAMPLES = 16;
    localparam int MEET_LIMIT = 40000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Last WR of each subchannel and the cycle it issued
    epm_phy_cmd_t last_wr   [SUBCHANNELS];
    longint       last_wr_at[SUBCHANNELS];

    task watch_writes();
      foreach (last_wr_at[sc]) last_wr_at[sc] = -1;
      forever begin
        @(env.phy_vif.cb);
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (env.phy_vif.cb.cmd[sc][slot].cmd == CMD_WR) begin
              last_wr[sc]    = env.phy_vif.cb.cmd[sc][slot];
              last_wr_at[sc] = cycle;
            end
          end
        end
      end
    endtask

    // Lines of the cleared sample regions of every memory host by bank
    int          line_host[int][$];
    epm_haddr_t  line_addr[int][$];
    logic [16:0] line_row [int][$];

    static function int bank_key(input int sc, input epm_dram_addr_t dram);
      return ((sc * RANKS + int'(dram.rank)) * BANK_GROUPS + int'(dram.bg)) * BANKS_PER_BG +
          int'(dram.bank);
    endfunction

    function void index_lines();
      epm_dline_t     dline;
      epm_dram_addr_t dram;
      int             key;
      foreach (env.mem_hosts[index]) begin
        foreach (SAMPLE_REGIONS[region]) begin
          for (int line = 0; line < 1024; line++) begin
            dline = own_dline(mem(index), own_line(SAMPLE_REGIONS[region], line));
            dram  = dline_dram(dline);
            key   = bank_key(int'(dline_sc(dline)), dram);
            line_host[key].push_back(mem(index));
            line_addr[key].push_back(own_line(SAMPLE_REGIONS[region], line));
            line_row[key].push_back(17'(dram.row));
          end
        end
      end
    endfunction

    // A line on the bank of a WR issued in the last two cycles, in another row
    task meet_write(output int host, output epm_haddr_t addr, output bit found);
      epm_dram_addr_t dram;
      int             key;
      int             waited;
      found  = 1'b0;
      waited = 0;
      while (!found && waited < MEET_LIMIT) begin
        env.wait_cycles(1);
        waited++;
        for (int sc = 0; sc < SUBCHANNELS && !found; sc++) begin
          if (last_wr_at[sc] < 0 || cycle - last_wr_at[sc] > 1) continue;
          dram.rank = last_wr[sc].rank;
          dram.bg   = last_wr[sc].bg;
          dram.bank = last_wr[sc].bank;
          key       = bank_key(sc, dram);
          if (!line_addr.exists(key)) continue;
          foreach (line_addr[key][index]) begin
            if (line_row[key][index] != 17'(last_wr[sc].row)) begin
              host  = line_host[key][index];
              addr  = line_addr[key][index];
              found = 1'b1;
              break;
            end
          end
        end
      end
    endtask

    // Section 12.2: controller-added latency of a read that meets a zero
    // write of the background clear on its bank, from the programmed timings
    function int zero_write_limit();
      epm_timing_t timing;
      timing = env.setup.timing;
      return int'(IDLE_LIMIT_CYCLES) + (int'(timing.cwl) + 8 + int'(timing.t_wr) + 3) / 4 +
          (int'(timing.t_rp) + 3) / 4 + 2;
    endfunction

    virtual task run();
      epm_haddr_t addr;
      bit         met;
      bit         found;
      real        front;
      real        back;
      real        total;
      int         refresh;
      int         writes;
      real        worst;
      int         samples;
      int         host;
      int         limit;
      use_queues();
      env.bring_up();
      fork
        watch_banks();
        watch_writes();
      join_none
      foreach (env.mem_hosts[index]) begin
        foreach (SAMPLE_REGIONS[region]) begin
          void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(SAMPLE_REGIONS[region], 0)));
        end
      end
      env.wait_quiet();
      env.wait_cycles(3000);
      index_lines();

      worst   = 0.0;
      samples = 0;
      for (int attempt = 0; attempt < 2 * ZERO_SAMPLES && samples < ZERO_SAMPLES; attempt++) begin
        meet_write(host, addr, met);
        if (!met) begin
          epm_log::error($sformatf("no zero write met a bank of a cleared line within %0d cycles",
                                   MEET_LIMIT));
          break;
        end
        idle_read(host, attempt % 2 ? CLASS_LAT : CLASS_BW, addr, found, front, back, total,
                  refresh, writes);
        env.wait_cycles(200);
        if (!found || refresh != 0) continue;
        samples++;
        if (front + back > worst) worst = front + back;
      end
      limit = zero_write_limit();
      epm_log::info($sformatf("read meeting a zero write to its bank: worst %.2f core cycles added over %0d samples, limit T_ZW %0d",
                              worst, samples, limit));
      if (samples < ZERO_SAMPLES) begin
        epm_log::error($sformatf("only %0d samples met a zero write to their bank", samples));
      end
      if (worst > real'(limit)) begin
        epm_log::error($sformatf("a read that met a zero write to its bank added %.2f core cycles, over T_ZW of %0d",
                                 worst, limit));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Random-read and mixed bandwidth
  // ==========================================================================

  class epm_test_bandwidth extends epm_perf_test;
    real   limit;
    int    read_percent;
    string what;

    function new(input epm_env env);
      super.new(env);
      limit        = READ_BW_LIMIT;
      read_percent = 100;
      what         = "random-read";
    endfunction

    virtual task run();
      int              span;
      int              window;
      int              reads_before;
      longint unsigned reads;
      longint unsigned host_writes;
      longint unsigned clear_writes;
      real             lines_per_cycle;
      real             fraction;
      span    = plusarg_int("bw_span", 8);
      window  = plusarg_int("bw_window", 12000);
      use_queues();
      saturating_setup(-1);
      env.bring_up();
      start_tally();

      // The clear stays out of the window: the regions of the traffic are
      // cleared on demand first, and the clear gets no minimum rate.
      saturate(span, read_percent, 0);
      env.wait_cycles(3000);

      reads_before  = env.sb.reads_checked;
      tally.reset();
      tally.counting = 1'b1;
      probe_window   = 1'b1;
      env.wait_cycles(window);
      tally.counting = 1'b0;
      probe_window   = 1'b0;
      noise_on(1'b0);

      // The probe prints its table of the window before any check can stop the run
      env.wait_cycles(2);

      // Reads are counted as answered, writes as they reach the DRAM
      reads           = env.sb.reads_checked - reads_before;
      host_writes     = tally.total(tally.host_writes);
      clear_writes    = tally.total(tally.clear_writes);
      lines_per_cycle = real'(reads + (read_percent < 100 ? host_writes : 0)) / tally.cycles;
      fraction        = lines_per_cycle / PEAK_LINES;
      epm_log::info($sformatf("%s bandwidth: %.3f lines per cycle, %.1f%% of peak (limit %.0f%%), %0d reads answered, %0d DRAM reads, %0d host writes and %0d clear writes at the DRAM, %0d refreshes in %0d cycles",
                              what, lines_per_cycle, 100.0 * fraction, 100.0 * limit, reads,
                              tally.total(tally.reads), host_writes, clear_writes,
                              tally.total(tally.refreshes), tally.cycles));
      if (fraction < limit) begin
        epm_log::error($sformatf("%s bandwidth %.1f%% of peak is under the limit of %.0f%%", what,
                                 100.0 * fraction, 100.0 * limit));
      end
      env.finish();
    endtask
  endclass

  class epm_test_bandwidth_mixed extends epm_test_bandwidth;
    function new(input epm_env env);
      super.new(env);
      limit        = MIXED_BW_LIMIT;
      read_percent = 67;
      what         = "two-to-one mixed";
    endfunction
  endclass

  // ==========================================================================
  // Latency class under load
  // ==========================================================================

  // Options: +lat_refresh=all for all-bank refresh, +lat_hot=1 for the
  // temperature flag, +lat_samples=N, and +lat_budget=N cycles to collect
  // them in. +lat_window=N runs the latency host for exactly N cycles
  // instead and asks for at least +lat_min=N reads. +lat_regions=pair puts
  // every host on its regions 0 and 8, bank index 0 of both ranks, and
  // +lat_depth=N sets the latency reads in flight (CREDITS_LAT otherwise).
  class epm_test_lat_load extends epm_perf_test;
    localparam int PAIR[2]       = '{0, 8};
    localparam int DRAIN_LIMIT   = 20000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      string       mode;
      string       layout;
      string       conditions;
      string       tail;
      bit          hot;
      bit          pair;
      int          wanted;
      int          window;
      int          lat_host;
      int          port;
      real         idle;
      int          idle_samples;
      real         samples[$];
      real         sorted [$];
      real         p999;
      real         longest;
      int          rank;
      int          budget;
      int          waited;
      int          drain;
      epm_host_req req;
      if (!$value$plusargs("lat_refresh=%s", mode)) mode = "same_bank";
      if (!$value$plusargs("lat_regions=%s", layout)) layout = "span";
      pair   = layout == "pair";
      hot    = plusarg_int("lat_hot", 0) != 0;
      window = plusarg_int("lat_window", 0);
      wanted = window != 0 ? plusarg_int("lat_min", 1000) : plusarg_int("lat_samples", 2000);
      budget = window != 0 ? window : plusarg_int("lat_budget", 60000);
      lat_host = mem(0);
      if (mode == "all") begin
        env.setup.refresh              = ref_refresh(1'b0);
        env.setup.refresh.postpone_max = RST_POSTPONE;
      end
      use_queues();
      saturating_setup(lat_host);
      env.bring_up();
      env.ctl.temp_hot = hot ? 2'b11 : 2'b00;
      fork
        watch_banks();
      join_none
      foreach (env.mem_hosts[index]) begin
        if (pair) begin
          clear_regions(mem(index), PAIR[0], 1);
          clear_regions(mem(index), PAIR[1], 1);
        end else begin
          clear_regions(mem(index), first_region(index, 8), 8);
        end
      end
      // Idle samples go to regions 0 and 8 of the latency host, one on each
      // rank, so that one rank is always free of the clear
      if (!pair) clear_regions(lat_host, PAIR[1], 1);
      foreach (PAIR[index]) sample_regions.push_back(PAIR[index]);
      env.wait_quiet(400000);
      env.wait_cycles(2000);
      idle_figure(lat_host, idle, idle_samples);

      // Every other host saturates
      use_sources(lat_host);
      port = env.agent_of(lat_host).port;
      sources[port].lat_in_flight = plusarg_int("lat_depth",
                                                int'(env.setup.host[lat_host].qos.credits_lat));
      foreach (env.mem_hosts[index]) begin
        sources[env.agent_of(mem(index)).port].set_regions(mem(index), first_region(index, 8), 8);
        if (pair) sources[env.agent_of(mem(index)).port].set_region_list(mem(index), '{PAIR[0], PAIR[1]});
      end
      // In the switched build only the hosts that own memory reach the
      // DRAM; the others load the port with requests that end in ACCESS.
      for (int host = 0; host < env.hosts; host++) begin
        if (host == lat_host) continue;
        sources[env.agent_of(host).port].add_noise(host, env.lane_of(host),
                                                   env.switched && env.model.ext_owner[
                                                   own_extent(host)] == host ? 4 : 1);
      end
      for (int index = 0; index < env.ports; index++) sources[index].read_percent = 67;
      noise_on(1'b1);
      env.wait_cycles(3000);

      // Reads still in flight when sending stops are answered under the
      // same load and counted, so the slowest ones are not left out.
      sources[port].lat_on = 1'b1;
      waited = 0;
      drain  = 0;
      while ((sources[port].lat_on || sources[port].lat_pending.size() != 0) &&
             drain < DRAIN_LIMIT) begin
        env.wait_cycles(1);
        if (sources[port].lat_on) waited++;
        else drain++;
        for (int index = sources[port].lat_pending.size() - 1; index >= 0; index--) begin
          req = sources[port].lat_pending[index];
          if (req.port < 0 || req_item(req) != null) continue;
          samples.push_back((answer_time(req) - HOST_PERIOD_PS - req.sent) / CORE_PERIOD_PS);
          sources[port].lat_pending.delete(index);
        end
        if ((window == 0 && samples.size() >= wanted) || waited >= budget) begin
          sources[port].lat_on = 1'b0;
        end
      end
      noise_on(1'b0);
      if (sources[port].lat_pending.size() != 0) begin
        epm_log::error($sformatf("%0d latency-class reads unanswered %0d cycles after the last was sent",
                                 sources[port].lat_pending.size(), DRAIN_LIMIT));
      end
      if (samples.size() < wanted) begin
        epm_log::error($sformatf("only %0d of %0d latency-class reads answered in %0d cycles",
                                 samples.size(), wanted, budget));
      end
      epm_log::info($sformatf("%0d latency-class reads answered in %0d cycles, %0d in flight at most",
                              samples.size(), waited, sources[port].lat_in_flight));

      if (samples.size() == 0) begin
        epm_log::error("no latency-class read was answered under load");
        env.finish();
        return;
      end

      // Nearest-rank percentile
      sorted = samples;
      sorted.sort();
      rank    = (999 * sorted.size() + 999) / 1000;
      p999    = sorted[rank - 1];
      longest = sorted[sorted.size() - 1];
      tail    = "";
      for (int index = sorted.size() - 1; index >= 0 && index >= sorted.size() - 5; index--) begin
        tail = {tail, $sformatf(" %.2f", sorted[index] - idle)};
      end
      epm_log::info($sformatf("five longest latency-class reads over idle:%s", tail));

      // Texts are set by branch, because a conditional operator pads the
      // shorter literal to the width of the longer one.
      if (mode == "all") conditions = "all-bank refresh";
      else conditions = "same-bank refresh";
      if (hot) conditions = {conditions, ", temperature flag set"};
      if (pair) conditions = {conditions, ", regions 0 and 8"};
      epm_log::info($sformatf("latency class under load (%s, %0d noisy hosts): idle %.2f cycles from %0d samples, 99.9th percentile %.2f (%.2f over idle, limit %.0f), longest %.2f (%.2f over idle, limit %.0f) over %0d reads",
                              conditions, env.hosts - 1, idle,
                              idle_samples, p999, p999 - idle, P999_OVER_IDLE, longest,
                              longest - idle, MAX_OVER_IDLE, sorted.size()));
      if (p999 - idle > P999_OVER_IDLE) begin
        epm_log::error($sformatf("99.9th percentile %.2f cycles over idle is past the limit of %.0f",
                                 p999 - idle, P999_OVER_IDLE));
      end
      if (longest - idle > MAX_OVER_IDLE) begin
        epm_log::error($sformatf("longest latency-class read %.2f cycles over idle is past the limit of %.0f",
                                 longest - idle, MAX_OVER_IDLE));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Background clear under saturating reads
  // ==========================================================================

  // With every subchannel saturated by host reads the clear advances by
  // exactly its minimum rate, and not at all at rate 0. Option:
  // +clear_rate=N zero writes per 1,024 cycles.
  class epm_test_clear_rate extends epm_perf_test;
    localparam real FULL_RATE = 1.0;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // On an idle block every cycle is idle capacity, so the clear runs at
    // its full rate of one zero write a cycle.
    task idle_clear(input int window);
      real rate;
      env.wait_cycles(2000);
      tally.reset();
      tally.counting = 1'b1;
      env.wait_cycles(window);
      tally.counting = 1'b0;
      rate = real'(tally.total(tally.clear_writes)) / tally.cycles;
      epm_log::info($sformatf("background clear on an idle block: %0d zero writes at the PHY in %0d cycles, %.3f per cycle (full rate %.1f, limit %.0f%% of it)",
                              tally.total(tally.clear_writes), tally.cycles, rate, FULL_RATE,
                              100.0 * (1.0 - CLEAR_RATE_SPAN)));
      if (rate < (1.0 - CLEAR_RATE_SPAN) * FULL_RATE) begin
        epm_log::error($sformatf("the clear made %.3f zero writes per cycle on an idle block", rate));
      end
      env.finish();
    endtask

    virtual task run();
      int             rate;
      int             window;
      int             reads_before;
      real            expected;
      real            seen;
      epm_ext_state_e state;
      int             owner;
      bit             dirty;
      rate   = plusarg_int("clear_rate", 0);
      window = plusarg_int("clear_window", 8192);
      use_queues();
      saturating_setup(-1);
      env.bring_up();
      start_tally();
      if (plusarg_int("clear_idle", 0) != 0) begin
        idle_clear(window);
        return;
      end
      // Each host reads one subchannel of its own. Reads that spread over
      // every subchannel let one subchannel run dry for a moment whenever a
      // host's queue head waits on another one, and the idle-capacity rule
      // then rightly admits a zero write there.
      saturate(4, 100, rate, 1'b1);
      env.wait_cycles(3000);

      reads_before = env.sb.reads_checked;
      tally.reset();
      tally.counting = 1'b1;
      env.wait_cycles(window);
      tally.counting = 1'b0;
      noise_on(1'b0);

      expected = real'(rate) * tally.cycles / RATE_PERIOD;
      seen     = real'(tally.total(tally.clear_writes));
      epm_log::info($sformatf("background clear under saturating reads: %0d zero writes at the PHY in %0d cycles, expected %.1f at MIN_RATE %0d (within %.0f%%), host reads %.3f lines per cycle",
                              tally.total(tally.clear_writes), tally.cycles, expected, rate,
                              100.0 * CLEAR_RATE_SPAN,
                              real'(env.sb.reads_checked - reads_before) / tally.cycles));
      if (rate == 0 && seen != 0.0) begin
        epm_log::error($sformatf("the clear advanced by %0.0f zero writes with MIN_RATE 0", seen));
      end
      if (rate != 0 && (seen < (1.0 - CLEAR_RATE_SPAN) * expected ||
                        seen > (1.0 + CLEAR_RATE_SPAN) * expected)) begin
        epm_log::error($sformatf("the clear made %0.0f zero writes, expected %.1f within %.0f%%",
                                 seen, expected, 100.0 * CLEAR_RATE_SPAN));
      end

      // Every extent is still being cleared
      foreach (env.mem_hosts[index]) begin
        env.fw.extent_state(own_extent(mem(index)), state, owner, dirty);
        if (state != EXT_CLEARING) begin
          epm_log::error($sformatf("extent %0d is %s, expected still Clearing",
                                   own_extent(mem(index)), state.name()));
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Latency-class read next to a write held for its clear region
  // ==========================================================================

  // A write to a region the clear has not reached waits for that region.
  // A latency-class read of the same host to a cleared line must not wait
  // with it, and a latency-class read of the written line must return the
  // write's data, which the scoreboard checks. Option: +held_lat=1 holds a
  // latency-class write instead of a bandwidth-class one.
  class epm_test_held_write extends epm_perf_test;
    localparam int HELD_MIN_CYCLES = 200;
    localparam int FAR_REGION      = 3000;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      int          host;
      real         idle;
      int          idle_samples;
      epm_class_e  cls;
      epm_host_req write;
      epm_host_req other;
      epm_host_req same;
      real         held;
      real         waited;
      cls = plusarg_int("held_lat", 0) != 0 ? CLASS_LAT : CLASS_BW;
      use_queues();
      env.bring_up();
      host = mem(0);
      fork
        watch_banks();
      join_none
      clear_regions(host, 0, 4);
      clear_regions(host, 8, 1);
      sample_regions = '{0, 8};
      env.wait_quiet();
      env.wait_cycles(2000);
      idle_figure(host, idle, idle_samples);

      for (int trial = 0; trial < 3; trial++) begin
        write = send(host, OPC_WRITE, cls, own_line(FAR_REGION + trial, 5 + trial));
        other = send(host, OPC_READ, CLASS_LAT, own_line(1 + trial % 3, 100 + 16 * trial));
        same  = send(host, OPC_READ, CLASS_LAT, write.addr);
        wait_answer(write, 60000);
        wait_answer(other);
        wait_answer(same);
        held   = (answer_time(write) - write.sent) / CORE_PERIOD_PS;
        waited = (answer_time(other) - HOST_PERIOD_PS - other.sent) / CORE_PERIOD_PS;
        epm_log::info($sformatf("%s write to uncleared region %0d completed after %.1f cycles; latency-class read of a cleared line took %.1f cycles (idle %.1f, limit %.0f over idle)",
                                cls == CLASS_LAT ? "latency-class" : "bandwidth-class",
                                FAR_REGION + trial, held, waited, idle, MAX_OVER_IDLE));
        if (held < HELD_MIN_CYCLES) begin
          epm_log::error($sformatf("write to region %0d completed after %.1f cycles, so it was not held for a clear",
                                   FAR_REGION + trial, held));
        end
        if (answer_time(other) >= answer_time(write) || waited - idle > MAX_OVER_IDLE) begin
          epm_log::error($sformatf("latency-class read waited %.1f cycles behind the held %s write",
                                   waited, cls == CLASS_LAT ? "latency-class" : "bandwidth-class"));
        end
        env.wait_cycles(500);
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Demand clear behind background zero writes that cannot be admitted
  // ==========================================================================

  // Three hosts saturate subchannel 0 with reads at MIN_RATE 0, so the
  // background zero writes queued for admission stop at the first one to
  // subchannel 0. The fourth host, owner of the walked extent, then writes a
  // line of the region the group walk is in. Its write must complete while the reads go
  // on, and the lines of the pass the walk had reached must read zero, then
  // keep host data written after the clear. Option: +starved_limit=N cycles.
  class epm_test_clear_demand_starved extends epm_perf_test;
    localparam int STALL_CYCLES = 3000;
    localparam int STILL_CYCLES = 1000;
    localparam int CHECK_LINES  = 16;

    int      last_extent;
    int      last_region;
    int      last_k;
    realtime last_at;

    function new(input epm_env env);
      super.new(env);
      last_extent = -1;
    endfunction

    // Write number within its region, from the address map and the zero
    // write order of the specification
    static function int clear_k(input epm_phy_cmd_t cmd, input int sc);
      epm_dline_t  dline;
      logic [15:6] line;
      dline = dram_dline(sc, cmd_dram(cmd));
      line  = dline[9:0];
      return int'({line[15:13], line[7:6], line[12:10], line[9:8]});
    endfunction

    static function int clear_line(input int k);
      logic [9:0] kk;
      kk = 10'(k);
      return int'({kk[9:7], kk[4:2], kk[1:0], kk[6:5]});
    endfunction

    // Last zero write at the PHY interface
    task watch_clear();
      epm_phy_cmd_t cmd;
      int           key;
      forever begin
        @(env.phy_vif.cb);
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = env.phy_vif.cb.cmd[sc][slot];
            if (cmd.cmd != CMD_WR) continue;
            key = epm_phy_tally::key_of(cmd);
            if (tally.host_region.exists(key)) continue;
            last_extent = key / REGIONS;
            last_region = key % REGIONS;
            last_k      = clear_k(cmd, sc);
            last_at     = $realtime;
          end
        end
      end
    endtask

    function void reads_on(input int owner, input bit on);
      foreach (env.mem_hosts[index]) begin
        int port;
        if (mem(index) == owner) continue;
        port = env.agent_of(mem(index)).port;
        sources[port].noise_on = on;
      end
    endfunction

    virtual task run();
      int          limit;
      int          host;
      int          region;
      int          pass;
      int          waited;
      real         held;
      epm_host_req write;
      epm_host_req check[$];
      limit = plusarg_int("starved_limit", 40000);
      use_queues();
      saturating_setup(-1);
      env.bring_up();
      fork
        watch_clear();
      join_none

      // Regions for the reads, cleared first, while the group walk runs on
      // idle capacity
      foreach (env.mem_hosts[index]) clear_regions(mem(index), first_region(index, 4), 4);
      env.wait_quiet(400000);
      program_clear_rate(0);
      host = -1;
      foreach (env.mem_hosts[index]) if (own_extent(mem(index)) == last_extent) host = mem(index);
      if (host < 0) begin
        epm_log::error($sformatf("no zero write of a host's extent was seen (last extent %0d)",
                                 last_extent));
        env.finish();
        return;
      end

      // The other three hosts read subchannel 0 back to back
      foreach (env.mem_hosts[index]) begin
        int port;
        if (mem(index) == host) continue;
        port = env.agent_of(mem(index)).port;
        sources[port] = new(port, env.direct);
        env.agents[port].source = sources[port];
        sources[port].add_noise(mem(index), env.lane_of(mem(index)));
        sources[port].set_regions(mem(index), first_region(index, 4), 4);
        sources[port].set_subchannel(mem(index), 0);
        sources[port].read_percent = 100;
      end
      reads_on(host, 1'b1);
      env.wait_cycles(STALL_CYCLES);
      if ($realtime - last_at < STILL_CYCLES * CORE_PERIOD_PS) begin
        epm_log::error($sformatf("the background clear did not stop under the reads (last zero write %.0f cycles ago)",
                                 ($realtime - last_at) / CORE_PERIOD_PS));
      end

      // The walk's region: after the last write of a pass on subchannel 3 the
      // next member's writes are the ones waiting
      region = last_region;
      pass   = last_k / 8;
      if (last_k % 8 == 7) begin
        if (region % 8 != 7) region++;
        else begin
          region -= 7;
          pass++;
        end
      end
      epm_log::info($sformatf("last zero write: extent %0d region %0d write %0d; host %0d demands region %0d from pass %0d",
                              last_extent, last_region, last_k, host, region, pass));

      write = send(host, OPC_WRITE, CLASS_BW, own_line(region, clear_line(8 * pass + 20)));
      waited = 0;
      while ((write.port < 0 || req_item(write) != null) && waited < limit) begin
        env.wait_cycles(1);
        waited++;
      end
      if (waited >= limit) begin
        epm_log::error($sformatf("write to region %0d not answered within %0d cycles while the reads go on",
                                 region, limit));
        reads_on(host, 1'b0);
        wait_answer(write, 400000);
      end else begin
        held = (answer_time(write) - write.sent) / CORE_PERIOD_PS;
        epm_log::info($sformatf("write to region %0d completed after %.1f cycles with subchannel 0 saturated (limit %0d)",
                                region, held, limit));
      end

      // Lines of the pass the walk had reached and the next one
      for (int k = 8 * pass; k < 8 * pass + CHECK_LINES; k++) begin
        check.push_back(send(host, OPC_READ, CLASS_BW, own_line(region, clear_line(k))));
      end
      foreach (check[i]) wait_answer(check[i], 100000);
      check.delete();
      for (int k = 8 * pass; k < 8 * pass + CHECK_LINES; k++) begin
        check.push_back(send(host, OPC_WRITE, CLASS_BW, own_line(region, clear_line(k))));
      end
      foreach (check[i]) wait_answer(check[i], 100000);
      check.delete();
      reads_on(host, 1'b0);
      env.wait_quiet(400000);
      env.wait_cycles(2000);
      for (int k = 8 * pass; k < 8 * pass + CHECK_LINES; k++) begin
        check.push_back(send(host, OPC_READ, CLASS_BW, own_line(region, clear_line(k))));
      end
      foreach (check[i]) wait_answer(check[i]);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_latency         latency;
    epm_test_latency_zero_write latency_zero_write;
    epm_test_bandwidth       bandwidth;
    epm_test_bandwidth_mixed bandwidth_mixed;
    epm_test_lat_load        lat_load;
    epm_test_clear_rate      clear_rate;
    epm_test_held_write      held_write;
    epm_test_clear_demand_starved clear_demand_starved;
    case (name)
      "latency": begin
        latency = new(env);
        return latency;
      end
      "latency_zero_write": begin
        latency_zero_write = new(env);
        return latency_zero_write;
      end
      "bandwidth": begin
        bandwidth = new(env);
        return bandwidth;
      end
      "bandwidth_mixed": begin
        bandwidth_mixed = new(env);
        return bandwidth_mixed;
      end
      "lat_load": begin
        lat_load = new(env);
        return lat_load;
      end
      "clear_rate": begin
        clear_rate = new(env);
        return clear_rate;
      end
      "held_write": begin
        held_write = new(env);
        return held_write;
      end
      "clear_demand_starved": begin
        clear_demand_starved = new(env);
        return clear_demand_starved;
      end
      default: return null;
    endcase
  endfunction

endpackage
