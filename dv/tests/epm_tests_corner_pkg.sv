// ============================================================================
// epm_tests_corner_pkg.sv  Corner, reset, refresh and scheduler tests
// ============================================================================

package epm_tests_corner_pkg;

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

  localparam realtime DRAM_PERIOD_PS = CORE_PERIOD_PS / SLOTS;

  // Scrub counters, not yet in the register package
  localparam epm_apb_addr_t ERR_SCRUB_ADDR = 16'h0524;

  // Section 12.4: a request that meets every grant condition and no other
  // requester enters its queue at most this many core cycles after its
  // message. A pick reaches the PHY two cycles later.
  localparam int QUEUE_ENTRY_CYCLES = 15;
  localparam int PICK_TO_PHY_CYCLES = 2;

  // Region 512 sets device address bit 25, a row bit above both hashes, so
  // its lines fall in the banks of region 0 in another row
  localparam int OTHER_ROW_REGION = 512;

  // ==========================================================================
  // PHY command record
  // ==========================================================================

  class epm_corner_event;
    int           sc;
    epm_phy_cmd_t cmd;
    longint       clock;
    realtime      at;
  endclass

  // ==========================================================================
  // Base of the corner tests
  // ==========================================================================

  virtual class epm_corner_test extends epm_test;
    epm_corner_event events[$];
    bit              watching;
    bit              watcher_started;
    longint          dram_now;

    // Registers written before the block is enabled
    epm_apb_addr_t   early_addr[$];
    logic [31:0]     early_data[$];

    function new(input epm_env env);
      super.new(env);
      watching        = 1'b0;
      watcher_started = 1'b0;
      dram_now        = 0;

      // Scheduler tests may run with refresh off, so that a refresh cannot
      // hide the policy they measure
      if (plusarg_int("refresh", 1) == 0) env.setup.refresh.enable = 1'b0;
    endfunction

    // ---- Bring-up ----
    function void early_write(input epm_apb_addr_t addr, input logic [31:0] data);
      early_addr.push_back(addr);
      early_data.push_back(data);
    endfunction

    task bring_up_early();
      env.power_on();
      foreach (early_addr[index]) env.apb.write(early_addr[index], early_data[index]);
      env.configure();
      env.wait_ports_ready();
    endtask

    // ---- PHY command log of every subchannel ----
    task start_watch();
      if (!watcher_started) begin
        watcher_started = 1'b1;
        fork
          watch();
        join_none
      end
      events.delete();
      watching = 1'b1;
    endtask

    function void stop_watch();
      watching = 1'b0;
    endfunction

    local task watch();
      epm_phy_cmd_t    cmd;
      epm_corner_event item;
      forever begin
        @(env.phy_vif.cb);
        dram_now += SLOTS;
        if (!watching) continue;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = env.phy_vif.cb.cmd[sc][slot];
            if (cmd.cmd == CMD_NOP) continue;
            item       = new();
            item.sc    = sc;
            item.cmd   = cmd;
            item.clock = dram_now + slot;
            item.at    = $realtime - CORE_PERIOD_PS + slot * DRAM_PERIOD_PS;
            events.push_back(item);
          end
        end
      end
    endtask

    function int count_cmd(input int sc, input epm_cmd_e kind);
      int count = 0;
      foreach (events[index]) if (events[index].sc == sc && events[index].cmd.cmd == kind) count++;
      return count;
    endfunction

    static function bit at_bank(input epm_phy_cmd_t cmd, input epm_dram_addr_t dram);
      return cmd.rank == dram.rank && cmd.bg == dram.bg && cmd.bank == dram.bank;
    endfunction

    // ---- Addresses ----
    // Line col of the bank numbered bank_bits among the banks that a region
    // holds on one subchannel, taken from the address map
    static function epm_haddr_t bank_line(input int region, input int sc, input int bank_bits,
                                          input int col);
      return haddr_make(UNIT_OWN, region, region_line(region, sc, bank_bits, col));
    endfunction

    function epm_dram_addr_t own_dram(input int host, input epm_haddr_t addr);
      return dline_dram(own_dline(host, addr));
    endfunction

    // Stimulus check: two lines in one bank and different rows
    function void expect_other_row(input int host, input epm_haddr_t line, input epm_haddr_t other);
      epm_dram_addr_t dram;
      epm_dram_addr_t other_dram;
      dram       = own_dram(host, line);
      other_dram = own_dram(host, other);
      if (dline_sc(own_dline(host, line)) != dline_sc(own_dline(host, other)) ||
          !epm_region_banks::same_bank(dram, other_dram) || dram.row == other_dram.row) begin
        $fatal(1, "%s and %s are not two rows of one bank", dline_text(own_dline(host, line)),
               dline_text(own_dline(host, other)));
      end
    endfunction

    // ---- Traffic helpers ----
    // One demand write per region has each region cleared ahead of the walk
    task clear_regions(input int host, input int regions[$]);
      epm_host_req writes[$];
      foreach (regions[index]) begin
        writes.push_back(send(host, OPC_WRITE, CLASS_BW, own_line(regions[index], 1023)));
      end
      foreach (writes[index]) wait_answer(writes[index], 80000);
    endtask

    // Queued requests all sent, then every answer in
    task wait_all(input int timeout_cycles = 200000);
      int  waited;
      bit  pending;
      waited = 0;
      do begin
        pending = 1'b0;
        for (int port = 0; port < env.ports; port++) begin
          if (queue[port] != null && queue[port].size() != 0) pending = 1'b1;
        end
        if (pending) env.wait_cycles(1);
        waited++;
        if (waited > timeout_cycles) $fatal(1, "queued requests never sent");
      end while (pending);
      env.wait_cycles(4);
      env.wait_quiet(timeout_cycles);
    endtask

    task wait_host_cycles(input int host, input int cycles);
      int vif_index;
      vif_index = env.switched ? env.lane_of(host) : env.agent_of(host).port;
      repeat (cycles) @(env.lane_vif[vif_index].cb);
    endtask

    function epm_status_e status_of(input epm_host_req req);
      return req.rsp_status;
    endfunction

    function epm_line_t data_of(input epm_host_req req);
      return req.rsp_data;
    endfunction

    task expect_status(input epm_host_req req, input epm_status_e expected, input string what);
      wait_answer(req, 40000);
      if (status_of(req) != expected) begin
        epm_log::error($sformatf("%s: %s answered %s, expected %s", what, req.text(),
                                 status_of(req).name(), expected.name()));
      end
    endtask

    task expect_data(input epm_host_req req, input epm_line_t expected, input string what);
      wait_answer(req, 40000);
      if (data_of(req) != expected) begin
        epm_log::error($sformatf("%s: %s returned %0h, expected %0h", what, req.text(),
                                 data_of(req), expected));
      end
    endtask

    // Extent command written without waiting for its end
    task extent_start(input epm_extcmd_e op, input int host, input int extent);
      epm_extres_e expected;
      command_start(op, host, extent, 1'b0, expected);
    endtask

    task extent_wait(output logic [31:0] status);
      int polls;
      polls = 0;
      do begin
        env.apb.read(REG_EXT_STATUS, status);
        polls++;
        if (polls > 20000) $fatal(1, "extent command never finished");
      end while (status[0]);
      env.model.command_end($realtime);
    endtask

    task check_violations(input string what);
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        if (env.backdoor.violations(sc) != 0) begin
          epm_log::error($sformatf("%s: DRAM model of subchannel %0d counted %0d violations", what,
                                   sc, env.backdoor.violations(sc)));
        end
      end
    endtask
  endclass

  // ==========================================================================
  // R3-1: release and reassign of a Clearing extent with a held write
  // ==========================================================================

  class epm_test_release_held extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_extres_e result;
      epm_host_req held;
      epm_host_req behind;
      epm_host_req after;
      use_queues();
      env.bring_up();

      // A write far ahead of the walk is held while its region is demanded
      held   = send(mem(0), OPC_WRITE, CLASS_BW, own_line(4000, 5));
      behind = send(mem(0), OPC_READ, CLASS_BW, own_line(0, 7));
      env.wait_cycles(60);
      if (req_item(held) == null) epm_log::error("write to an uncleared region answered at once");
      env.fw.extent_command(EXTCMD_RELEASE, mem(0), own_extent(mem(0)), 1'b0, result);
      after = send(mem(0), OPC_READ, CLASS_BW, own_line(0, 9));
      wait_answer(held, 20000);
      wait_answer(behind, 20000);
      expect_status(after, STS_ACCESS, "read after the release");

      // Same with a Reassign to another host
      held   = send(mem(1), OPC_WRITE, CLASS_BW, own_line(3000, 5));
      behind = send(mem(1), OPC_WRITE, CLASS_BW, own_line(0, 11));
      env.wait_cycles(60);
      if (req_item(held) == null) epm_log::error("write to an uncleared region answered at once");
      env.fw.extent_command(EXTCMD_REASSIGN, mem(2), own_extent(mem(1)), 1'b0, result);
      after = send(mem(1), OPC_READ, CLASS_BW, own_line(0, 9));
      wait_answer(held, 20000);
      wait_answer(behind, 20000);
      expect_status(after, STS_ACCESS, "read after the reassign");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // R3-2: four clear slots, a fifth command and a core reset
  // ==========================================================================

  class epm_test_clear_slots extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_extres_e result;
      use_queues();
      env.bring_up();

      // Every mem host's extent is Clearing
      expect_clearing(CLEAR_SLOTS, "after bring-up");
      env.fw.extent_command(EXTCMD_ADD, mem(0), free_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(free_extent(mem(0)));

      // A Clearing extent keeps its own slot when it is reassigned
      env.fw.extent_command(EXTCMD_REASSIGN, mem(2), own_extent(mem(1)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(1)));
      expect_clearing(CLEAR_SLOTS, "after the reassign");

      // A release frees a slot for the next Add
      env.fw.extent_command(EXTCMD_RELEASE, mem(2), own_extent(mem(2)), 1'b0, result);
      expect_clearing(CLEAR_SLOTS - 1, "after the release");
      env.fw.extent_command(EXTCMD_ADD, mem(0), free_extent(mem(0)), 1'b1, result);
      env.fw.check_extent(free_extent(mem(0)));
      expect_clearing(CLEAR_SLOTS, "after the add");

      // Core reset with four slots busy and traffic in flight
      for (int line = 0; line < 12; line++) begin
        void'(send(mem(0), OPC_WRITE, CLASS_BW, own_line(0, line)));
        void'(send(mem(3), OPC_READ, CLASS_LAT, own_line(0, line)));
      end
      env.wait_cycles(30);
      env.core_reset(8);
      expect_clearing(0, "after the core reset");
      env.fw.check_extent(free_extent(mem(0)));
      foreach (env.mem_hosts[index]) env.fw.check_extent(own_extent(mem(index)));
      env.configure();
      env.wait_ports_ready();
      expect_clearing(CLEAR_SLOTS, "after the new bring-up");
      env.fw.extent_command(EXTCMD_ADD, mem(1), free_extent(mem(1)), 1'b0, result);
      foreach (env.mem_hosts[index]) begin
        void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(0, 3)));
        void'(send(mem(index), OPC_READ, CLASS_BW, own_line(0, 3)));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // R3-4: row-hit reads of one bank at tCCD_L
  // ==========================================================================

  class epm_test_history_row_hit extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_dram_addr_t dram;
      longint         last;
      longint         gap;
      longint         min_gap;
      int             close;
      int             reads;
      longint         t_ccd_l;
      use_queues();
      env.agent_of(mem(0)).host_rsp_slots[mem(0)] = 40;
      env.bring_up();
      clear_regions(mem(0), '{0});
      env.wait_cycles(200);

      dram    = own_dram(mem(0), bank_line(0, 0, 0, 0));
      t_ccd_l = longint'(env.setup.timing.t_ccd_l);
      start_watch();
      for (int round = 0; round < 4; round++) begin
        for (int col = 0; col < 64; col++) begin
          void'(send(mem(0), OPC_READ, col % 4 == 0 ? CLASS_LAT : CLASS_BW,
                     bank_line(0, 0, 0, col)));
        end
      end
      wait_all();
      stop_watch();

      last    = -1;
      min_gap = 1 << 30;
      close   = 0;
      reads   = 0;
      foreach (events[index]) begin
        if (events[index].sc != 0 || events[index].cmd.cmd != CMD_RD ||
            !at_bank(events[index].cmd, dram)) begin
          continue;
        end
        reads++;
        if (last >= 0) begin
          gap = events[index].clock - last;
          if (gap < min_gap) min_gap = gap;
          if (gap < 16) close++;
        end
        last = events[index].clock;
      end
      epm_log::info($sformatf("%0d RD to one bank, closest %0d DRAM clocks apart (tCCD_L %0d), %0d pairs under 16 clocks",
                              reads, min_gap, t_ccd_l, close));
      if (reads < 200) epm_log::error($sformatf("only %0d RD to the bank", reads));
      if (min_gap < t_ccd_l) epm_log::error("RD to RD of one bank under tCCD_L");
      if (close == 0) begin
        epm_log::error("row-hit RDs of one bank never closer than 16 DRAM clocks: a column pick masks its bank");
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // R3-5 and the history edge: random row misses under a binding tFAW
  // ==========================================================================

  class epm_test_history_timing extends epm_corner_test;
    int edge_clocks;
    int faw;
    int write_percent;

    function new(input epm_env env, input int edge_clocks, input int faw, input int write_percent);
      super.new(env);
      this.edge_clocks   = edge_clocks;
      this.faw           = faw;
      this.write_percent = write_percent;
    endfunction

    virtual task run();
      int     regions[$];
      int     region;
      longint acts[RANKS][$];
      longint span;
      int     binding;
      int     at_edge;
      longint last_rd[RANKS][BANK_GROUPS];
      epm_phy_cmd_t cmd;
      use_queues();
      if (faw > 0) env.setup.timing.t_faw = TIM_W'(faw);
      if (edge_clocks > 0) begin
        env.setup.timing.t_ccd_l    = TIM_W'(edge_clocks);
        env.setup.timing.t_rrd_l    = TIM_W'(edge_clocks);
        env.setup.timing.t_ccd_l_wr = TIM_W'(edge_clocks);
        env.setup.timing.t_rtp      = TIM_W'(edge_clocks);
      end
      env.agent_of(mem(0)).host_rsp_slots[mem(0)] = 40;
      env.bring_up();

      // Regions 0 to 3 and 16 to 19 give 16 banks of rank 0, two rows each
      regions = '{0, 1, 2, 3, 16, 17, 18, 19};
      clear_regions(mem(0), regions);
      start_watch();
      for (int count = 0; count < 900; count++) begin
        region = regions[random.range(0, regions.size() - 1)];
        void'(send(mem(0), random.chance(write_percent) ? OPC_WRITE : OPC_READ,
                   random.chance(20) ? CLASS_LAT : CLASS_BW,
                   bank_line(region, 0, random.range(0, 3), random.range(0, 63))));
      end
      wait_all();
      stop_watch();

      // Fifth ACT of a rank against the fourth one back
      binding = 0;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (events[index].sc != 0 || cmd.cmd != CMD_ACT) continue;
        acts[cmd.rank].push_back(events[index].clock);
        if (acts[cmd.rank].size() >= 5) begin
          span = events[index].clock - acts[cmd.rank][acts[cmd.rank].size()-5];
          if (span < longint'(env.setup.timing.t_faw)) begin
            epm_log::error($sformatf("five ACTs of rank %0d within %0d DRAM clocks, tFAW %0d",
                                     cmd.rank, span, env.setup.timing.t_faw));
          end
          if (span < longint'(env.setup.timing.t_faw) + longint'(env.setup.timing.t_rrd_s)) begin
            binding++;
          end
        end
      end

      // Same-group column pairs at the programmed edge
      at_edge = 0;
      foreach (last_rd[rank, group]) last_rd[rank][group] = -1000;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (events[index].sc != 0 || cmd.cmd != CMD_RD) continue;
        if (events[index].clock - last_rd[cmd.rank][cmd.bg] == longint'(env.setup.timing.t_ccd_l)) begin
          at_edge++;
        end
        last_rd[cmd.rank][cmd.bg] = events[index].clock;
      end
      epm_log::info($sformatf("%0d ACTs on subchannel 0, %0d within tFAW + tRRD_S of the fourth ACT back, %0d same-group RD pairs at exactly tCCD_L %0d",
                              acts[0].size() + acts[1].size(), binding, at_edge,
                              env.setup.timing.t_ccd_l));
      if (faw > 0 && binding < 10) epm_log::error("the traffic never brought tFAW close to binding");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Corner: a same-bank refresh falls due while latency reads wait on it
  // ==========================================================================

  class epm_test_refresh_lat_wait extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req   reads[$];
      epm_host_req   req;
      realtime       worst;
      realtime       latency;
      int            windows;
      longint        refi;
      longint        first;
      int            paid[BANKS_PER_BG];
      int            owed_max;
      int            index_paid;
      longint        start;
      int            postpone;
      epm_phy_cmd_t  cmd;
      use_queues();
      postpone                           = 4;
      env.setup.refresh.same_bank        = 1'b1;
      env.setup.refresh.t_refi           = REFI_W'(4680);
      env.setup.refresh.postpone_max     = 4'(postpone);
      env.bring_up();
      refi = longint'(env.setup.refresh.t_refi);

      // Rows 0 and 1 of bank index 0 in bank groups 0 and 1 of rank 0
      clear_regions(mem(0), '{0, 1, 16, 17});
      env.wait_cycles(500);
      start_watch();
      start   = dram_now;
      windows = 10;
      worst   = 0.0;
      while (dram_now - start < longint'(windows) * refi) begin
        for (int stream = 0; stream < 2; stream++) begin
          reads.push_back(send(mem(0), OPC_READ, CLASS_LAT,
                               bank_line(stream ? 16 + random.range(0, 1) : random.range(0, 1), 0,
                                         stream, random.range(0, 63))));
        end
        while (reads.size() != 0) begin
          req = reads.pop_front();
          wait_answer(req);
          latency = req.answered - req.sent;
          if (latency > worst) worst = latency;
          if (latency > 300 * CORE_PERIOD_PS) begin
            epm_log::info($sformatf("slow latency-class read %s: sent %t, answered %t", req.text(),
                                    req.sent, req.answered));
          end
        end
      end
      stop_watch();

      // REFsb per bank index of rank 0 on subchannel 0, and the deepest lag
      // of index 0 behind the programmed rate
      foreach (paid[index]) paid[index] = 0;
      owed_max = 0;
      first    = -1;
      index_paid = 0;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (events[index].sc != 0 || cmd.cmd != CMD_REFSB || cmd.rank != 1'b0) continue;
        paid[cmd.bank]++;
        if (cmd.bank == 0) epm_log::info($sformatf("REFsb of rank 0 bank index 0 at %t", events[index].at));
        if (cmd.bank == 0) begin
          index_paid++;
          if (int'((events[index].clock - start) / refi) - index_paid + 1 > owed_max) begin
            owed_max = int'((events[index].clock - start) / refi) - index_paid + 1;
          end
        end
      end
      epm_log::info($sformatf("REFsb of rank 0 per bank index over %0d windows: %0d %0d %0d %0d, index 0 at most %0d windows behind; worst latency-class read %.1f cycles",
                              windows, paid[0], paid[1], paid[2], paid[3], owed_max,
                              worst / CORE_PERIOD_PS));
      foreach (paid[index]) begin
        if (paid[index] < windows - postpone - 1) begin
          epm_log::error($sformatf("bank index %0d got %0d REFsb in %0d windows, POSTPONE_MAX %0d",
                                   index, paid[index], windows, postpone));
        end
      end
      if (owed_max > postpone + 1) begin
        epm_log::error($sformatf("bank index 0 fell %0d windows behind, POSTPONE_MAX %0d", owed_max,
                                 postpone));
      end
      if (worst / CORE_PERIOD_PS > 260.0) begin
        epm_log::error($sformatf("a latency-class read took %.1f cycles", worst / CORE_PERIOD_PS));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Corner: reads of buffered writes at the drain watermark
  // ==========================================================================

  class epm_test_drain_hit extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_haddr_t  lines[$];
      epm_host_req reads[$];
      int          high;
      use_queues();
      env.bring_up();
      high = int'(RST_WR_HIGH);
      clear_regions(mem(1), '{0});
      clear_regions(mem(2), '{0});

      // Reads of another host keep subchannel 0 busy, so writes collect
      for (int count = 0; count < 300; count++) begin
        void'(send(mem(2), OPC_READ, CLASS_BW, bank_line(0, 0, random.range(0, 3),
                                                         random.range(0, 63))));
      end
      env.wait_cycles(100);
      for (int round = 0; round < 3; round++) begin
        lines.delete();
        for (int index = 0; index < high + 2; index++) begin
          lines.push_back(bank_line(0, 0, index % 4, (7 * index + 13 * round) % 64));
        end
        for (int index = 0; index < high; index++) void'(send(mem(1), OPC_WRITE, CLASS_BW,
                                                              lines[index]));
        // The write that reaches the watermark and a read of it, back to back
        void'(send(mem(1), OPC_WRITE, CLASS_BW, lines[high - 1]));
        void'(send(mem(1), OPC_READ, CLASS_BW, lines[high - 1]));
        foreach (lines[index]) void'(send(mem(1), OPC_READ, CLASS_LAT, lines[index]));
        foreach (lines[index]) void'(send(mem(1), OPC_READ, CLASS_BW, lines[index]));
        env.wait_cycles(200);
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Protocol counterexamples T1 to T7
  // ==========================================================================

  class epm_test_model_t extends epm_corner_test;
    int variant;

    function new(input epm_env env, input int variant);
      super.new(env);
      this.variant = variant;
    endfunction

    local task release_own(input int host);
      epm_extres_e result;
      env.fw.extent_command(EXTCMD_RELEASE, host, own_extent(host), 1'b0, result);
      env.fw.check_extent(own_extent(host));
    endtask

    // T1: write B k host cycles after write A to one line
    local task write_write_gap();
      epm_host_req first[17];
      epm_host_req second[17];
      epm_haddr_t  line;
      for (int gap = 0; gap <= 16; gap++) begin
        line        = bank_line(0, 0, gap % 4, gap);
        first[gap]  = send(mem(0), OPC_WRITE, CLASS_BW, line);
        if (gap > 0) begin
          wait_sent(first[gap]);
          wait_host_cycles(mem(0), gap - 1);
        end
        second[gap] = send(mem(0), OPC_WRITE, CLASS_BW, line);
        env.wait_cycles(60);
      end
      wait_all();
      for (int gap = 0; gap <= 16; gap++) void'(send(mem(0), OPC_READ, CLASS_BW, second[gap].addr));
      wait_all();
      for (int gap = 0; gap <= 16; gap++) begin
        wait_landed(own_dline(mem(0), second[gap].addr), second[gap].data);
      end
      release_own(mem(0));
    endtask

    // T2: write W k host cycles after read R of one line
    local task read_write_gap();
      epm_host_req old[17];
      epm_host_req read[17];
      epm_host_req write[17];
      epm_haddr_t  line;
      for (int gap = 0; gap <= 16; gap++) begin
        old[gap] = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, gap % 4, 20 + gap));
      end
      wait_all();
      for (int gap = 0; gap <= 16; gap++) wait_landed(own_dline(mem(0), old[gap].addr), old[gap].data);
      for (int gap = 0; gap <= 16; gap++) begin
        line      = old[gap].addr;
        read[gap] = send(mem(0), OPC_READ, CLASS_BW, line);
        if (gap > 0) begin
          wait_sent(read[gap]);
          wait_host_cycles(mem(0), gap - 1);
        end
        write[gap] = send(mem(0), OPC_WRITE, CLASS_BW, line);
        env.wait_cycles(60);
      end
      wait_all();
      for (int gap = 0; gap <= 16; gap++) begin
        expect_data(read[gap], old[gap].data, $sformatf("T2 gap %0d", gap));
        void'(send(mem(0), OPC_READ, CLASS_BW, write[gap].addr));
      end
      wait_all();
      release_own(mem(0));
    endtask

    // T3: write, forwarded read, write; then behind a read stream
    local task write_read_write();
      epm_host_req first[$];
      epm_host_req read[$];
      epm_host_req last[$];
      epm_haddr_t  line;
      clear_regions(mem(1), '{0});
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          for (int count = 0; count < 200; count++) begin
            void'(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, 0, random.range(0, 3),
                                                             random.range(0, 63))));
          end
          env.wait_cycles(40);
        end
        for (int index = 0; index < 4; index++) begin
          line = bank_line(0, 0, index, 40 + 4 * round + index);
          first.push_back(send(mem(0), OPC_WRITE, CLASS_BW, line));
          read.push_back(send(mem(0), OPC_READ, CLASS_BW, line));
          last.push_back(send(mem(0), OPC_WRITE, CLASS_BW, line));
        end
        wait_all();
      end
      foreach (read[index]) expect_data(read[index], first[index].data, "T3 forwarded read");
      foreach (last[index]) void'(send(mem(0), OPC_READ, CLASS_LAT, last[index].addr));
      wait_all();
      foreach (last[index]) wait_landed(own_dline(mem(0), last[index].addr), last[index].data);
      release_own(mem(0));
    endtask

    // T4: forwarded read whose copy is delayed while write slots are reused
    local task forward_pin();
      epm_host_req write;
      epm_host_req read;
      for (int count = 0; count < 24; count++) begin
        void'(send(mem(0), OPC_READ, CLASS_BW, bank_line(0, 1, count % 4, count)));
      end
      write = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, 0, 50));
      read  = send(mem(0), OPC_READ, CLASS_LAT, bank_line(0, 0, 0, 50));
      for (int count = 0; count < 48; count++) begin
        void'(send(mem(0), OPC_WRITE, CLASS_LAT, bank_line(0, 0, count % 4, count)));
      end
      wait_all();
      expect_data(read, write.data, "T4 forwarded read");
      release_own(mem(0));
    endtask

    // T6: read of a busy bank, then a write to its line
    local task read_busy_bank();
      epm_host_req old[8];
      epm_host_req read[8];
      clear_regions(mem(0), '{OTHER_ROW_REGION});
      expect_other_row(mem(0), bank_line(0, 0, 0, 0), bank_line(OTHER_ROW_REGION, 0, 0, 0));
      for (int index = 0; index < 8; index++) begin
        old[index] = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, 0, 4 * index));
      end
      wait_all();
      for (int index = 0; index < 8; index++) begin
        wait_landed(own_dline(mem(0), old[index].addr), old[index].data);
      end
      for (int index = 0; index < 8; index++) begin
        // Another row of the same bank first, so the read waits for a row change
        void'(send(mem(0), OPC_READ, CLASS_BW, bank_line(OTHER_ROW_REGION, 0, 0, index)));
        read[index] = send(mem(0), OPC_READ, CLASS_BW, old[index].addr);
        void'(send(mem(0), OPC_WRITE, CLASS_BW, old[index].addr));
        env.wait_cycles(30);
      end
      wait_all();
      foreach (read[index]) expect_data(read[index], old[index].data, "T6 read before write");
      release_own(mem(0));
    endtask

    // T7: two writes to one line with the write queue at its high watermark
    local task write_write_drain();
      epm_host_req second[4];
      for (int round = 0; round < 4; round++) begin
        if (round >= 2) begin
          // Filler lines keep clear of the column 5 lines of the rounds
          for (int count = 0; count < int'(RST_WR_HIGH) + 2; count++) begin
            void'(send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, count % 4, 8 + count / 4)));
          end
        end
        void'(send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, round, 5)));
        second[round] = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, round, 5));
        wait_all();
        void'(send(mem(0), OPC_READ, CLASS_BW, bank_line(0, 0, round, 5)));
      end
      wait_all();
      foreach (second[round]) wait_landed(own_dline(mem(0), second[round].addr), second[round].data);
      release_own(mem(0));
    endtask

    virtual task run();
      use_queues();
      env.agent_of(mem(0)).host_rsp_slots[mem(0)] = variant == 4 ? 1 : 24;
      env.bring_up();
      clear_regions(mem(0), '{0});
      case (variant)
        1:       write_write_gap();
        2:       read_write_gap();
        3:       write_read_write();
        4:       forward_pin();
        6:       read_busy_bank();
        default: write_write_drain();
      endcase
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Protocol counterexamples E1 and E3 to E6
  // ==========================================================================

  class epm_test_model_e extends epm_corner_test;
    int variant;

    function new(input epm_env env, input int variant);
      super.new(env);
      this.variant = variant;
    endfunction


    // E1: queued requests of a host without tokens across a Reassign
    local task queued_reassign();
      epm_extres_e result;
      epm_host_req queued[$];
      epm_host_req reads[$];
      int          other;
      other = foreign_of(mem(0));
      env.fw.extent_command(EXTCMD_RELEASE, mem(2), own_extent(mem(2)), 1'b0, result);
      for (int index = 0; index < 6; index++) begin
        queued.push_back(send(mem(0), OPC_READ, CLASS_BW, own_line(index, 9)));
        queued.push_back(send(mem(0), OPC_WRITE, CLASS_BW, own_line(index, 10)));
      end
      env.wait_cycles(300);
      env.fw.extent_command(EXTCMD_REASSIGN, other, own_extent(mem(0)), 1'b0, result);
      env.setup.host[mem(0)].qos.cap_mode    = 1'b0;
      env.setup.host[mem(0)].qos.token_rate  = 16'd256;
      env.setup.host[mem(0)].qos.token_depth = 16'd64;
      env.fw.program_host(mem(0), env.setup.host[mem(0)]);
      env.fw.commit();
      foreach (queued[index]) expect_status(queued[index], STS_ACCESS, "E1 queued request");
      for (int index = 0; index < 6; index++) begin
        reads.push_back(send(other, OPC_READ, CLASS_BW, haddr_make(UNIT_FOREIGN, index, 10)));
      end
      foreach (reads[index]) expect_data(reads[index], '0, "E1 new owner's read");
    endtask

    // E3: a host that takes no responses holds up no release
    local task stalled_release();
      epm_extres_e   result;
      epm_host_agent agent;
      clear_regions(mem(1), '{0});
      agent = env.agent_of(mem(1));
      agent.stall_left = 1_000_000;
      for (int count = 0; count < 40; count++) begin
        void'(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, count % 4, count % 4, count)));
      end
      env.wait_cycles(400);
      env.fw.extent_command(EXTCMD_RELEASE, mem(0), own_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(0)));
      agent.stall_left = 0;
    endtask

    // E4: a second Release written while the first drains is ignored
    local task release_during_release();
      epm_extres_e result;
      logic [31:0] status;
      clear_regions(mem(1), '{0});
      for (int count = 0; count < 64; count++) begin
        void'(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, count % 4, count % 4, count)));
      end
      env.wait_cycles(30);
      extent_start(EXTCMD_RELEASE, mem(0), own_extent(mem(0)));
      env.apb.write(REG_EXT_CMD, {8'h0, 1'b0, 3'(EXTCMD_RELEASE), 4'h0, epm_host_t'(mem(1)), 7'h0,
                                  epm_extent_id_t'(own_extent(mem(1)))});
      extent_wait(status);
      if (status[7:4] != EXTRES_OK) epm_log::error($sformatf("E4 first Release ended %0d", status[7:4]));
      env.fw.check_extent(own_extent(mem(0)));
      env.fw.check_extent(own_extent(mem(1)));
      wait_all();
      env.fw.extent_command(EXTCMD_RELEASE, mem(1), own_extent(mem(1)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(1)));
      void'(send(mem(0), OPC_READ, CLASS_BW, own_line(0, 1)));
      void'(send(mem(1), OPC_READ, CLASS_BW, own_line(0, 1)));
    endtask

    // E5: Release written at 16 cycle offsets into a read stream
    local task release_offsets();
      epm_extres_e result;
      epm_host_req reads[$];
      logic [31:0] status;
      realtime     done;
      for (int offset = 0; offset < 16; offset++) begin
        if (offset > 0) begin
          env.fw.extent_command(EXTCMD_ADD, mem(0), own_extent(mem(0)), 1'b0, result);
          clear_regions(mem(0), '{0});
        end
        reads.delete();
        for (int count = 0; count < 40; count++) begin
          reads.push_back(send(mem(0), OPC_READ, count % 3 ? CLASS_BW : CLASS_LAT,
                               bank_line(0, count % 4, count % 4, count)));
        end
        env.wait_cycles(8 + offset);
        extent_start(EXTCMD_RELEASE, mem(0), own_extent(mem(0)));
        extent_wait(status);
        done = $realtime;
        wait_all();
        foreach (reads[index]) begin
          if (status_of(reads[index]) == STS_OK &&
              reads[index].answered > done + 60 * CORE_PERIOD_PS) begin
            epm_log::error($sformatf("E5 offset %0d: %s answered OK %.1f cycles after the release ended",
                                     offset, reads[index].text(),
                                     (reads[index].answered - done) / CORE_PERIOD_PS));
          end
        end
      end
    endtask

    // E6: Add of a dirty extent to a new host
    local task dirty_add();
      epm_extres_e result;
      epm_host_req old;
      epm_host_req first;
      epm_host_req write;
      epm_host_req second;
      int          other;
      other = foreign_of(mem(0));
      old   = send(mem(0), OPC_WRITE, CLASS_BW, own_line(2000, 3));
      wait_answer(old, 80000);
      wait_landed(own_dline(mem(0), old.addr), old.data);
      env.fw.extent_command(EXTCMD_RELEASE, mem(0), own_extent(mem(0)), 1'b0, result);
      env.fw.extent_command(EXTCMD_ADD, other, own_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(0)));
      first  = send(other, OPC_READ, CLASS_BW, haddr_make(UNIT_FOREIGN, 2000, 3));
      write  = send(other, OPC_WRITE, CLASS_BW, haddr_make(UNIT_FOREIGN, 2000, 3));
      second = send(other, OPC_READ, CLASS_BW, haddr_make(UNIT_FOREIGN, 2000, 3));
      expect_data(first, '0, "E6 read before the clear");
      expect_data(second, write.data, "E6 read after the held write");
    endtask

    virtual task run();
      use_queues();
      if (variant == 1) begin
        env.setup.host[mem(0)].qos.cap_mode    = 1'b1;
        env.setup.host[mem(0)].qos.token_rate  = 16'd0;
        env.setup.host[mem(0)].qos.token_depth = 16'd0;
      end
      env.bring_up();
      case (variant)
        1:       queued_reassign();
        3:       stalled_release();
        4:       release_during_release();
        5:       release_offsets();
        default: dirty_add();
      endcase
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Resets of one port alone, and two resets of one port close together
  // ==========================================================================

  class epm_test_reset_each extends epm_tests_pkg::epm_test_random;
    bit twice;

    function new(input epm_env env, input bit twice);
      super.new(env);
      this.twice = twice;
    endfunction

    local task reset_port(input int host, input int gap);
      epm_host_req   first;
      epm_host_agent agent;
      int            port;
      int            rises;
      port  = env.agent_of(host).port;
      agent = env.agents[port];
      rises = agent.ready_rises;
      epm_log::info($sformatf("host-port %0d reset with %0d requests in flight%s", port,
                              env.sb.outstanding, twice ? $sformatf(", again %0d host cycles later", gap) : ""));
      first      = new(OPC_WRITE, CLASS_LAT, haddr_make(UNIT_OWN, 1, 9), random.line());
      first.host = epm_host_t'(host);
      first.lane = env.lane_of(host);
      agent.urgent.push_back(first);
      env.host_reset(port, random.range(1, 12));
      if (twice) begin
        if (gap < 0) begin
          // Second reset just after the port came back
          env.wait_ports_ready();
          env.wait_cycles(3);
        end else begin
          repeat (gap) @(env.lane_vif[env.switched ? 0 : port].cb);
        end
        env.host_reset(port, random.range(1, 4));
      end
      env.wait_ports_ready();
      env.wait_cycles(200);
      if (agent.ready_rises == rises) epm_log::error($sformatf("port %0d never went down", port));
      if (!agent.first_access_prompt()) begin
        epm_log::error($sformatf("port %0d: first request after its reset not sent with the first credit",
                                 port));
      end
    endtask

    virtual task run();
      int gaps[$];
      env.bring_up();
      use_traffic();
      gaps = '{0, 3, 9, -1};
      foreach (env.mem_hosts[index]) begin
        if (!twice && env.switched && index > 0) break;
        env.wait_cycles(random.range(1500, 3000));
        reset_port(mem(index), gaps[index % gaps.size()]);
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Corner: reset under full traffic during an extent update
  // ==========================================================================

  class epm_test_reset_extent extends epm_tests_pkg::epm_test_random;
    bit core;

    function new(input epm_env env, input bit core);
      super.new(env);
      this.core = core;
    endfunction

    local task command_write(input epm_extcmd_e op, input int host, input int extent);
      epm_extcmd_t command;
      command.op     = op;
      command.clear  = 1'b0;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(extent);
      void'(env.model.command_start(command, $realtime));
      env.apb.write(REG_EXT_CMD, {8'h0, 1'b0, 3'(op), 4'h0, epm_host_t'(host), 7'h0,
                                  epm_extent_id_t'(extent)});
    endtask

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

    local task check_prompt(input string after);
      for (int port = 0; port < env.ports; port++) begin
        if (!env.agents[port].first_access_prompt()) begin
          epm_log::error($sformatf("port %0d: first request after %s not sent with the first credit",
                                   port, after));
        end
      end
    endtask

    local task core_rounds();
      logic [31:0] status;
      for (int round = 0; round < 2; round++) begin
        env.wait_cycles(random.range(2000, 3000));
        epm_log::info($sformatf("core reset during a %s with %0d requests in flight",
                                round ? "Reassign" : "Release", env.sb.outstanding));
        command_write(round ? EXTCMD_REASSIGN : EXTCMD_RELEASE, mem(2), own_extent(mem(1)));
        env.wait_cycles(random.range(0, 20));
        env.core_reset(random.range(2, 20));
        env.apb.read(REG_EXT_STATUS, status);
        if (status[0] || status[7:4] != 4'h0) begin
          epm_log::error($sformatf("EXT_STATUS 0x%08h after the core reset", status));
        end
        foreach (env.mem_hosts[index]) env.fw.check_extent(own_extent(mem(index)));
        first_requests();
        env.configure();
        env.wait_ports_ready();
        env.wait_cycles(200);
        check_prompt("a core reset");
      end
    endtask

    local task host_rounds();
      epm_extres_e   result;
      epm_host_req   first;
      epm_host_agent agent;
      int            port;
      int            host;
      foreach (env.mem_hosts[index]) begin
        host  = mem(index);
        port  = env.agent_of(host).port;
        agent = env.agents[port];
        env.wait_cycles(random.range(1500, 2500));
        epm_log::info($sformatf("host-port %0d reset during the Release of host %0d's extent", port,
                                host));
        first      = new(OPC_WRITE, CLASS_BW, haddr_make(UNIT_FREE, 0, 9), random.line());
        first.host = epm_host_t'(host);
        first.lane = env.lane_of(host);
        agent.urgent.push_back(first);
        fork
          env.fw.extent_command(EXTCMD_RELEASE, host, own_extent(host), 1'b0, result);
          begin
            env.wait_cycles(random.range(0, 6));
            env.host_reset(port, random.range(1, 12));
          end
        join
        env.wait_ports_ready();
        env.wait_cycles(200);
        if (!agent.first_access_prompt()) begin
          epm_log::error($sformatf("port %0d: first request after its reset not sent with the first credit",
                                   port));
        end
        env.fw.check_extent(own_extent(host));
        env.fw.extent_command(EXTCMD_ADD, host, own_extent(host), 1'b0, result);
      end
    endtask

    virtual task run();
      env.bring_up();
      use_traffic();
      if (core) core_rounds();
      else host_rounds();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Core reset and host-port reset overlapping, in both orders
  // ==========================================================================

  // Round 0 puts a core reset inside a host-port reset, round 1 a host-port
  // reset inside a core reset, and rounds 2 and 3 repeat them with a Release
  // written just before. A probe message is driven while both domains are in
  // reset, with the tag that the port's first request after the reset
  // reuses, aimed at a sentinel line.
  class epm_test_reset_overlap extends epm_tests_pkg::epm_test_random;
    localparam int PROBE_REGION = QUIET_REGION + 100;

    bit watching;

    function new(input epm_env env);
      super.new(env);
      watching = 1'b0;
    endfunction

    // Once o_port_ready has fallen it stays low while the core or the
    // port's host side is in reset. The fall itself may lag the reset by
    // the port's synchronizers, whose depth is not specified.
    local task watch_ready();
      int lane;
      bit fallen[DIRECT_PORTS];
      foreach (fallen[port]) fallen[port] = 1'b0;
      while (watching) begin
        @(env.ctl.core_cb);
        for (int port = 0; port < env.ports; port++) begin
          lane = env.switched ? 0 : port;
          if (env.lane_vif[lane].port_ready !== 1'b1) begin
            fallen[port] = 1'b1;
          end else if (fallen[port] && (env.ctl.core_rst_n !== 1'b1 ||
                                        env.ctl.host_rst_n[port] !== 1'b1)) begin
            epm_log::error($sformatf("port %0d: o_port_ready rose again with core reset %b and host reset %b",
                                     port, !env.ctl.core_rst_n, !env.ctl.host_rst_n[port]));
          end
        end
      end
      for (int port = 0; port < env.ports; port++) begin
        if (!fallen[port]) epm_log::error($sformatf("port %0d: o_port_ready never fell", port));
      end
    endtask

    local task first_requests(input int probe_host, input int probe_tag);
      epm_host_req   first;
      epm_host_agent agent;
      foreach (env.mem_hosts[index]) begin
        first      = new(OPC_READ, CLASS_BW, haddr_make(UNIT_OWN, 0, 9));
        first.host = epm_host_t'(mem(index));
        first.lane = env.lane_of(mem(index));
        if (mem(index) == probe_host) first.tag = probe_tag;
        agent      = env.agent_of(mem(index));
        agent.urgent.push_back(first);
      end
    endtask

    local function epm_host_req probe(input int host, input int round, output int tag);
      epm_host_req req;
      epm_haddr_t  addr;
      addr     = haddr_make(UNIT_OWN, PROBE_REGION + round, random.range(0, 1023));
      tag      = random.range(0, TAGS - 1);
      req      = new(OPC_WRITE, epm_class_e'(random.range(0, 1)), addr, random.line());
      req.host = epm_host_t'(host);
      req.lane = env.lane_of(host);
      req.tag  = tag;
      env.sb.add_sentinel(own_dline(host, addr), random, "line of a message sent during reset");
      return req;
    endfunction

    local task release_start(input int host);
      epm_extcmd_t command;
      command.op     = EXTCMD_RELEASE;
      command.clear  = 1'b0;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(own_extent(host));
      void'(env.model.command_start(command, $realtime));
      env.apb.write(REG_EXT_CMD, {5'h0, 3'(EXTCMD_RELEASE), 4'h0, epm_host_t'(host), 7'h0,
                                  epm_extent_id_t'(own_extent(host))});
      env.wait_cycles(random.range(0, 20));
    endtask

    local task overlap(input int round);
      epm_host_agent agent;
      epm_host_req   message;
      logic [31:0]   status;
      int            host;
      int            port;
      int            tag;
      bit            core_inside;
      core_inside = (round % 2) == 0;
      host        = mem(random.range(0, env.mem_hosts.size() - 1));
      port        = env.agent_of(host).port;
      agent       = env.agents[port];
      message     = probe(host, round, tag);
      epm_log::info($sformatf("round %0d: %s with %0d requests in flight%s", round,
                              core_inside ? $sformatf("core reset inside the reset of host-port %0d", port) :
                                            $sformatf("reset of host-port %0d inside a core reset", port),
                              env.sb.outstanding, round >= 2 ? ", Release just written" : ""));
      if (round >= 2) release_start(mem(1));

      watching = 1'b1;
      fork
        watch_ready();
      join_none
      if (core_inside) begin
        env.set_host_reset(port, 1'b0);
        repeat (random.range(1, 6)) @(env.lane_vif[env.switched ? 0 : port].cb);
        env.core_reset_start();
        env.wait_cycles(random.range(2, 8));
        agent.probes.push_back(message);
        env.wait_cycles(random.range(4, 12));
        env.core_reset_end();
        env.wait_cycles(random.range(1, 40));
        env.set_host_reset(port, 1'b1);
      end else begin
        env.core_reset_start();
        env.wait_cycles(random.range(1, 6));
        env.set_host_reset(port, 1'b0);
        repeat (2) @(env.lane_vif[env.switched ? 0 : port].cb);
        agent.probes.push_back(message);
        env.wait_cycles(random.range(4, 12));
        env.core_reset_end();
        env.wait_cycles(random.range(1, 40));
        env.set_host_reset(port, 1'b1);
      end
      env.wait_cycles(2);
      watching = 1'b0;
      if (agent.probes.size() != 0 || message.port < 0) begin
        epm_log::error($sformatf("round %0d: the probe message was not driven during the reset", round));
      end

      // Core state as after a core reset alone
      env.apb.read(REG_EXT_STATUS, status);
      if (status[0] || status[7:4] != 4'h0) begin
        epm_log::error($sformatf("round %0d: EXT_STATUS 0x%08h after the resets", round, status));
      end
      foreach (env.mem_hosts[index]) env.fw.check_extent(own_extent(mem(index)));

      first_requests(host, tag);
      env.configure();
      env.wait_ports_ready();
      env.wait_cycles(200);
      for (int index = 0; index < env.ports; index++) begin
        if (!env.agents[index].first_access_prompt()) begin
          epm_log::error($sformatf("round %0d: port %0d did not take its first request with the first credit",
                                   round, index));
        end
      end
    endtask

    virtual task run();
      env.bring_up();
      use_traffic();
      for (int round = 0; round < 4; round++) begin
        env.wait_cycles(random.range(1500, 3000));
        overlap(round);
      end

      // Every core reset left the extents dirty, and each region written
      // after it waits for its own demand clear, so the traffic stops here.
      env.wait_cycles(1000);
      for (int port = 0; port < env.ports; port++) traffic[port].remaining = 0;
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Refresh rate per bank index, with one channel hot
  // ==========================================================================

  class epm_test_refresh_rate extends epm_corner_test;
    bit same_bank;

    function new(input epm_env env, input bit same_bank);
      super.new(env);
      this.same_bank = same_bank;
    endfunction

    virtual task run();
      logic [31:0] temp;
      longint      refi;
      int          windows;
      int          expected;
      int          count[SUBCHANNELS][RANKS][BANKS_PER_BG];
      epm_phy_cmd_t cmd;
      use_queues();
      env.setup.refresh.same_bank    = same_bank;
      env.setup.refresh.t_refi       = REFI_W'(4680);
      env.setup.refresh.postpone_max = 4'd1;
      env.bring_up();
      refi = longint'(env.setup.refresh.t_refi);
      foreach (env.mem_hosts[index]) begin
        for (int count_index = 0; count_index < 200; count_index++) begin
          void'(send(mem(index), random.chance(50) ? OPC_WRITE : OPC_READ, CLASS_BW,
                     own_line(0, random.range(0, 1023))));
        end
      end
      env.ctl.temp_hot = 2'b01;
      env.wait_cycles(16);
      env.apb.read(REG_TEMP, temp);
      if (temp[1:0] != 2'b01) epm_log::error($sformatf("TEMP.HOT reads %0b with channel 0 hot", temp[1:0]));

      // The flag takes effect at the next window
      env.wait_cycles(int'(3 * refi / SLOTS));
      windows = 8;
      start_watch();
      env.wait_cycles(int'(windows * refi / SLOTS));
      stop_watch();
      foreach (count[sc, rank, index]) count[sc][rank][index] = 0;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (cmd.cmd == CMD_REFSB) count[events[index].sc][cmd.rank][cmd.bank]++;
        if (cmd.cmd == CMD_REFAB) begin
          for (int bank = 0; bank < BANKS_PER_BG; bank++) count[events[index].sc][cmd.rank][bank]++;
        end
      end
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        expected = sc < 2 ? 2 * windows : windows;
        for (int rank = 0; rank < RANKS; rank++) begin
          epm_log::info($sformatf("subchannel %0d rank %0d: %s %0d %0d %0d %0d in %0d windows, expected %0d each",
                                  sc, rank, same_bank ? "REFsb per bank index" : "REFab",
                                  count[sc][rank][0], count[sc][rank][1], count[sc][rank][2],
                                  count[sc][rank][3], windows, expected));
          for (int index = 0; index < BANKS_PER_BG; index++) begin
            if (count[sc][rank][index] < expected - 2 || count[sc][rank][index] > expected + 2) begin
              epm_log::error($sformatf("subchannel %0d rank %0d bank index %0d: %0d refreshes, expected %0d",
                                       sc, rank, index, count[sc][rank][index], expected));
            end
          end
        end
      end
      env.ctl.temp_hot = 2'b00;
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Firmware command queue under traffic
  // ==========================================================================

  class epm_test_fwq_traffic extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    local task push(input int sc, input epm_fw_op_e op, input int rank, input int mr_addr,
                    input int mr_data, input int wait_cycles);
      env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'(wait_cycles), 8'(mr_data), 8'(mr_addr)});
      env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), {27'h0, 1'(rank), 1'b0, 3'(op)});
    endtask

    virtual task run();
      int           sc;
      epm_phy_cmd_t expected[$];
      epm_phy_cmd_t item;
      epm_phy_cmd_t cmd;
      int           found;
      longint       first;
      longint       last;
      longint       mpc_at;
      longint       second_mrw_at;
      bit           open_bank[RANKS][BANK_GROUPS][BANKS_PER_BG];
      int           host_cmds;
      int           other_cmds;
      use_queues();
      env.bring_up();
      clear_regions(mem(0), '{0});
      sc = 1;
      foreach (env.mem_hosts[index]) begin
        for (int count = 0; count < 400; count++) begin
          void'(send(mem(index), random.chance(40) ? OPC_WRITE : OPC_READ,
                     random.chance(20) ? CLASS_LAT : CLASS_BW, index == 0 ?
                     bank_line(0, random.range(0, 3), random.range(0, 3), random.range(0, 63)) :
                     own_line(0, random.range(0, 1023))));
        end
      end
      env.wait_cycles(300);
      start_watch();
      env.apb.write(REG_INT_STATUS, 32'h40);
      push(sc, FW_MRW, 0, 13, 'h5A, 0);
      push(sc, FW_MPC, 0, 0, 'h11, 0);
      push(sc, FW_WAIT, 0, 0, 0, 50);
      push(sc, FW_MRW, 1, 10, 'h33, 0);
      push(sc, FW_REFAB, 0, 0, 0, 0);
      env.fw.wait_fwq_idle(sc);
      env.wait_cycles(100);
      stop_watch();
      expect_interrupt(IRQ_FWQ, 1'b1, "FWQ");

      // Pushed commands in order, with their fields
      item = '0; item.cmd = CMD_MRW; item.rank = 1'b0; item.mr_addr = 8'd13; item.mr_data = 8'h5A;
      expected.push_back(item);
      item = '0; item.cmd = CMD_MPC; item.rank = 1'b0; item.mr_data = 8'h11;
      expected.push_back(item);
      item = '0; item.cmd = CMD_MRW; item.rank = 1'b1; item.mr_addr = 8'd10; item.mr_data = 8'h33;
      expected.push_back(item);
      item = '0; item.cmd = CMD_REFAB; item.rank = 1'b0;
      expected.push_back(item);
      found  = 0;
      first  = -1;
      last   = -1;
      mpc_at = -1;
      second_mrw_at = -1;
      foreach (open_bank[rank, group, bank]) open_bank[rank][group][bank] = 1'b0;
      foreach (events[index]) begin
        if (events[index].sc != sc) continue;
        cmd = events[index].cmd;
        if (found < expected.size() && cmd.cmd == expected[found].cmd &&
            cmd.rank == expected[found].rank) begin
          if ((cmd.cmd == CMD_MRW && (cmd.mr_addr != expected[found].mr_addr ||
                                      cmd.mr_data != expected[found].mr_data)) ||
              (cmd.cmd == CMD_MPC && cmd.mr_data != expected[found].mr_data)) begin
            epm_log::error($sformatf("firmware command %0d carries mr 0x%02h data 0x%02h", found,
                                     cmd.mr_addr, cmd.mr_data));
          end
          for (int group = 0; group < BANK_GROUPS; group++) begin
            for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
              if (open_bank[cmd.rank][group][bank]) begin
                epm_log::error($sformatf("%s to rank %0d with bg%0d b%0d open", cmd.cmd.name(),
                                         cmd.rank, group, bank));
              end
            end
          end
          if (found == 0) first = events[index].clock;
          if (found == 1) mpc_at = events[index].clock;
          if (found == 2) second_mrw_at = events[index].clock;
          last = events[index].clock;
          found++;
        end
        case (cmd.cmd)
          CMD_ACT: open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b1;
          CMD_PRE: open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b0;
          CMD_RD, CMD_WR: if (cmd.ap) open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b0;
          CMD_PREAB: begin
            for (int group = 0; group < BANK_GROUPS; group++) begin
              for (int bank = 0; bank < BANKS_PER_BG; bank++) open_bank[cmd.rank][group][bank] = 1'b0;
            end
          end
          CMD_PRESB: begin
            for (int group = 0; group < BANK_GROUPS; group++) open_bank[cmd.rank][group][cmd.bank] = 1'b0;
          end
          default: ;
        endcase
      end
      if (found != expected.size()) begin
        epm_log::error($sformatf("only %0d of %0d firmware commands reached the PHY in order", found,
                                 expected.size()));
      end else begin
        if (second_mrw_at - mpc_at < 50 * SLOTS) begin
          epm_log::error($sformatf("wait of 50 cycles left %0d DRAM clocks", second_mrw_at - mpc_at));
        end
        host_cmds  = 0;
        other_cmds = 0;
        foreach (events[index]) begin
          cmd = events[index].cmd;
          if (cmd.cmd != CMD_ACT && cmd.cmd != CMD_RD && cmd.cmd != CMD_WR) continue;
          if (events[index].clock <= first || events[index].clock >= last) continue;
          if (events[index].sc == sc) host_cmds++;
          else other_cmds++;
        end
        epm_log::info($sformatf("firmware sequence ran over %0d DRAM clocks, %0d host commands on other subchannels meanwhile",
                                last - first, other_cmds));
        if (host_cmds != 0) begin
          epm_log::error($sformatf("%0d host commands on subchannel %0d while its firmware queue ran",
                                   host_cmds, sc));
        end
        if (other_cmds == 0) epm_log::error("traffic on the other subchannels stopped");
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Scheduler: read and write age caps
  // ==========================================================================

  // Section 12.4 bounds an aged request by T_AGE + T_DIR cycles from the
  // moment it became aged, only while it is the only aged request of its
  // subchannel and refresh is off. The row-miss read comes from a second
  // host, so that no request of its own queue stands ahead of it and it
  // enters its queue within QUEUE_ENTRY_CYCLES plus one grant to the
  // stream's host. The stream keeps few enough reads in flight that none of
  // them ages while the miss waits.
  // An earlier version sent the miss behind the stream in the stream's own
  // queue and timed it from its message to its response, which the section
  // does not bound. With refresh on the section gives no bound, and the run
  // checks responses only.
  class epm_test_sched_age extends epm_corner_test;
    localparam int FEED_DEPTH    = 12;
    localparam int ENTRY_CYCLES  = QUEUE_ENTRY_CYCLES + 1;

    bit          feeding;
    epm_host_req fed[$];

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Row hits to bank 0 of region 0, at most FEED_DEPTH in flight
    local task feed();
      int in_flight;
      while (feeding) begin
        in_flight = 0;
        for (int index = fed.size() - 1; index >= 0; index--) begin
          if (fed[index].port < 0 || req_item(fed[index]) != null) in_flight++;
          else fed.delete(index);
        end
        if (in_flight < FEED_DEPTH) begin
          fed.push_back(send(mem(0), OPC_READ, CLASS_BW, bank_line(0, 0, 0, random.range(0, 63))));
        end
        env.wait_cycles(1);
      end
    endtask

    function int age_bound();
      epm_timing_t timing;
      int          longest;
      timing  = env.setup.timing;
      longest = int'(timing.t_ras);
      if (int'(timing.t_rtp) > longest) longest = int'(timing.t_rtp);
      if (int'(timing.cwl) + 8 + int'(timing.t_wr) > longest) longest = int'(timing.cwl) + 8 + int'(timing.t_wr);
      return (longest + int'(timing.t_rp) + int'(timing.t_rcd) + int'(timing.t_faw) + 3) / 4 + 24 +
             (int'(timing.cwl) + 8 + int'(timing.t_wtr_l) + 3) / 4 + 20;
    endfunction

    // First command of a kind to a line at or after a time
    function realtime first_cmd(input epm_cmd_e kind, input epm_dram_addr_t dram,
                                input realtime after);
      foreach (events[index]) begin
        if (events[index].sc == 0 && events[index].cmd.cmd == kind &&
            at_bank(events[index].cmd, dram) && events[index].cmd.row == dram.row &&
            events[index].cmd.col == dram.col && events[index].at >= after) begin
          return events[index].at;
        end
      end
      return NEVER;
    endfunction

    virtual task run();
      int             read_cap;
      int             write_cap;
      int             bound;
      bit             bounded;
      epm_host_req    victim;
      epm_host_req    write;
      real            latency;
      realtime        issue;
      read_cap  = 128;
      write_cap = 256;
      bound     = age_bound();
      bounded   = !env.setup.refresh.enable;
      early_write(REG_SCHED1, {4'h0, 12'(write_cap), 4'h0, 12'(read_cap)});
      use_queues();
      env.agent_of(mem(0)).host_rsp_slots[mem(0)] = 40;
      bring_up_early();
      clear_regions(mem(0), '{0});
      clear_regions(mem(1), '{0});
      start_watch();
      feeding = 1'b1;
      fork
        feed();
      join_none
      env.wait_cycles(400);

      // Another row of the same bank, from the second host
      victim = send(mem(1), OPC_READ, CLASS_BW, bank_line(0, 0, 0, 7));
      wait_answer(victim);
      issue = first_cmd(CMD_RD, own_dram(mem(1), victim.addr), victim.sent);
      latency = (issue - victim.sent) / CORE_PERIOD_PS;
      epm_log::info($sformatf("row-miss read behind row hits: RD %.1f cycles after its message, response after %.1f; bound %0s",
                              latency, (victim.answered - victim.sent) / CORE_PERIOD_PS,
                              bounded ? $sformatf("%0d (entry %0d, RD_AGE_CAP %0d, T_AGE + T_DIR %0d)",
                                                  ENTRY_CYCLES + read_cap + bound, ENTRY_CYCLES,
                                                  read_cap, bound) :
                                        "none with refresh on"));
      if (bounded && latency > real'(ENTRY_CYCLES + read_cap + bound)) begin
        epm_log::error($sformatf("aged read issued %.1f cycles after its message, bound %0d",
                                 latency, ENTRY_CYCLES + read_cap + bound));
      end

      // A lone write under the same read stream; its completion leaves
      // admission in the cycle it is queued
      env.wait_cycles(200);
      write = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, 0, 1, 9));
      wait_answer(write);
      env.wait_cycles(write_cap + bound + 50);
      feeding = 1'b0;
      stop_watch();
      issue = first_cmd(CMD_WR, own_dram(mem(0), write.addr), write.sent);
      if (issue == NEVER) begin
        epm_log::error($sformatf("write not issued within %0d cycles of its completion",
                                 write_cap + bound + 50));
      end else begin
        latency = (issue - write.answered) / CORE_PERIOD_PS;
        epm_log::info($sformatf("lone write issued %.1f cycles after its completion, WR_AGE_CAP %0d, T_AGE + T_DIR %0d",
                                latency, write_cap, bound));
        if (bounded && latency > real'(write_cap + bound)) begin
          epm_log::error($sformatf("aged write took %.1f cycles, bound %0d", latency,
                                   write_cap + bound));
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Scheduler: aged row hits against an aged row miss
  // ==========================================================================

  // The stream keeps enough row hits to one bank in flight that each of them
  // waits past RD_AGE_CAP, so aged hits are queued all the time, and a read
  // of another host misses the row. The bound taken is
  // (A + 1) * (T_AGE + T_DIR) from the moment the miss became aged, with A
  // the aged requests queued ahead of it. A is counted from above as the stream reads sent before the miss
  // could have entered its queue whose RD came after it could have aged.
  // MIN_RATE 0 keeps aged zero writes out of subchannel 0.
  class epm_test_sched_age_hits extends epm_test_sched_age;
    localparam int HIT_DEPTH   = 24;
    localparam int READ_CAP    = 32;
    localparam int HOLD_CYCLES = 4000;

    bit          streaming;
    epm_host_req hits[$];

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Columns in turn, so that no two reads in flight share a line and each
    // RD is matched to its own read
    local task stream();
      epm_host_req open[$];
      while (streaming) begin
        for (int index = open.size() - 1; index >= 0; index--) begin
          if (open[index].port >= 0 && req_item(open[index]) == null) open.delete(index);
        end
        if (open.size() < HIT_DEPTH) begin
          open.push_back(send(mem(0), OPC_READ, CLASS_BW, bank_line(0, 0, 0, hits.size() % 64)));
          hits.push_back(open[$]);
        end
        env.wait_cycles(1);
      end
    endtask

    virtual task run();
      epm_host_req miss;
      realtime     issue;
      realtime     hit_issue;
      realtime     entered;
      realtime     aged;
      real         latency;
      int          ahead;
      int          aged_hits;
      int          bound;
      int          limit;
      early_write(REG_SCHED1, {4'h0, 12'd1024, 4'h0, 12'(READ_CAP)});
      early_write(REG_CLEAR_RATE, 32'h0);
      use_queues();
      env.agent_of(mem(0)).host_rsp_slots[mem(0)] = 40;
      bring_up_early();
      clear_regions(mem(0), '{0});
      clear_regions(mem(1), '{0});
      start_watch();
      streaming = 1'b1;
      fork
        stream();
      join_none
      env.wait_cycles(400);

      // Another row of the same bank, from the second host
      miss = send(mem(1), OPC_READ, CLASS_BW, bank_line(0, 0, 0, 7));
      wait_sent(miss);
      for (int waited = 0; waited < HOLD_CYCLES && req_item(miss) != null; waited++) env.wait_cycles(1);
      streaming = 1'b0;
      wait_answer(miss);
      wait_all();
      stop_watch();

      // Aged requests that can stand ahead of the miss, and the hits that aged
      entered   = miss.sent + QUEUE_ENTRY_CYCLES * CORE_PERIOD_PS;
      aged      = miss.sent + READ_CAP * CORE_PERIOD_PS;
      ahead     = 0;
      aged_hits = 0;
      foreach (hits[index]) begin
        if (hits[index].port < 0) continue;
        hit_issue = first_cmd(CMD_RD, own_dram(mem(0), hits[index].addr), hits[index].sent);
        if (hit_issue - hits[index].sent > (QUEUE_ENTRY_CYCLES + READ_CAP) * CORE_PERIOD_PS) aged_hits++;
        if (hits[index].sent <= entered && hit_issue >= aged) ahead++;
      end
      bound   = age_bound();
      limit   = QUEUE_ENTRY_CYCLES + READ_CAP + (ahead + 1) * bound;
      issue   = first_cmd(CMD_RD, own_dram(mem(1), miss.addr), miss.sent);
      latency = (issue - miss.sent) / CORE_PERIOD_PS;
      epm_log::info($sformatf("row miss behind aged row hits: RD %.1f cycles after its message, limit %0d (entry %0d, RD_AGE_CAP %0d, at most %0d aged ahead, T_AGE + T_DIR %0d); %0d of %0d hits waited past the cap",
                              latency, limit, QUEUE_ENTRY_CYCLES, READ_CAP, ahead, bound, aged_hits,
                              hits.size()));
      if (aged_hits < hits.size() / 2) epm_log::error("fewer than half of the row hits reached the age cap");
      if (issue == NEVER) epm_log::error("the row miss never issued its RD");
      else if (latency > real'(limit)) begin
        epm_log::error($sformatf("aged row miss issued %.1f cycles after its message, limit %0d",
                                 latency, limit));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Scheduler: page close
  // ==========================================================================

  // Section 12.4 closes a row by auto-precharge unless a queued request hits
  // it, or the bank's page timeout is above PAGE_MIN. With ADAPTIVE at 0 and
  // PAGE_MIN equal to PAGE_MAX the timeout never is, so a row-hit stream keeps
  // its page only while the next hit is already queued. The test checks that
  // rule on a deep row-hit stream and on lone reads to alternating rows.
  // The rows of the test lie far above the regions that the background clear
  // walks during the run, because a queued zero write to a row would keep it
  // open as well. No WR to those rows may appear while the test watches.
  class epm_test_page_close extends epm_corner_test;
    localparam int HIT_READS   = 60;
    localparam int HIT_DEPTH   = 16;
    localparam int LONE_READS  = 30;
    localparam int QUEUED_CYCLES = QUEUE_ENTRY_CYCLES + PICK_TO_PHY_CYCLES;

    function new(input epm_env env);
      super.new(env);
    endfunction

    local function int outstanding(input epm_host_req reads[$]);
      int count = 0;
      foreach (reads[index]) if (reads[index].port < 0 || req_item(reads[index]) != null) count++;
      return count;
    endfunction

    virtual task run();
      epm_host_req    reads[$];
      epm_dram_addr_t drams[$];
      realtime        issued[$];
      bit             ap[$];
      int             phase[$];
      epm_dram_addr_t dram;
      logic [16:0]    other_row;
      bit             must_keep;
      bit             may_keep;
      int             kept[2];
      int             closed[2];
      int             acts[2];
      int             wrong;
      early_write(REG_PAGE, {15'h0, 1'b0, 8'd8, 8'd8});
      use_queues();
      bring_up_early();
      clear_regions(mem(0), '{QUIET_REGION, QUIET_REGION + 1, QUIET_REGION + OTHER_ROW_REGION});
      expect_other_row(mem(0), bank_line(QUIET_REGION, 0, 0, 0),
                       bank_line(QUIET_REGION + OTHER_ROW_REGION, 0, 0, 0));
      dram      = own_dram(mem(0), bank_line(QUIET_REGION, 0, 0, 0));
      other_row = own_dram(mem(0), bank_line(QUIET_REGION + OTHER_ROW_REGION, 0, 0, 0)).row;
      start_watch();

      // Row hits to distinct lines, HIT_DEPTH in flight. A region holds 32
      // lines of the bank, and the next region adds the other half of the row.
      for (int index = 0; index < HIT_READS; index++) begin
        while (outstanding(reads) >= HIT_DEPTH) env.wait_cycles(1);
        reads.push_back(send(mem(0), OPC_READ, CLASS_BW,
                             bank_line(QUIET_REGION + index / 32, 0, 0, index % 32)));
        phase.push_back(0);
        env.wait_cycles(1);
      end
      foreach (reads[index]) wait_answer(reads[index]);
      env.wait_cycles(100);

      // Lone reads to alternating rows of the same bank
      for (int index = 0; index < LONE_READS; index++) begin
        reads.push_back(send(mem(0), OPC_READ, CLASS_BW,
                             index % 2 ? bank_line(QUIET_REGION + OTHER_ROW_REGION, 0, 0, index) :
                                         bank_line(QUIET_REGION, 0, 0, index)));
        phase.push_back(1);
        wait_answer(reads[$]);
        env.wait_cycles(5);
      end
      env.wait_cycles(100);
      stop_watch();

      // RD of every read
      foreach (reads[index]) begin
        drams.push_back(own_dram(mem(0), reads[index].addr));
        issued.push_back(NEVER);
        ap.push_back(1'b0);
        foreach (events[event_index]) begin
          if (events[event_index].sc == 0 && events[event_index].cmd.cmd == CMD_RD &&
              at_bank(events[event_index].cmd, drams[index]) &&
              events[event_index].cmd.row == drams[index].row &&
              events[event_index].cmd.col == drams[index].col &&
              events[event_index].at >= reads[index].sent) begin
            issued[index] = events[event_index].at;
            ap[index]     = events[event_index].cmd.ap;
            break;
          end
        end
        if (issued[index] == NEVER) epm_log::error({reads[index].text(), " never reached the PHY"});
      end
      acts = '{0, 0};
      foreach (events[event_index]) begin
        if (events[event_index].sc == 0 && events[event_index].cmd.cmd == CMD_ACT &&
            at_bank(events[event_index].cmd, dram)) begin
          acts[events[event_index].at < reads[HIT_READS].sent ? 0 : 1]++;
        end
        if (events[event_index].sc == 0 && events[event_index].cmd.cmd == CMD_WR &&
            at_bank(events[event_index].cmd, dram) &&
            (events[event_index].cmd.row == dram.row || events[event_index].cmd.row == other_row)) begin
          epm_log::error($sformatf("WR to row 0x%05h under test at %0t, a request the test does not count",
                                   events[event_index].cmd.row, events[event_index].at));
        end
      end

      // Auto-precharge exactly when no other read to the row was queued
      kept   = '{0, 0};
      closed = '{0, 0};
      wrong  = 0;
      foreach (reads[index]) begin
        if (issued[index] == NEVER) continue;
        must_keep = 1'b0;
        may_keep  = 1'b0;
        foreach (reads[other]) begin
          if (other == index || drams[other].row != drams[index].row) continue;
          if (issued[other] <= issued[index]) continue;
          if (reads[other].sent <= issued[index]) may_keep = 1'b1;
          if (reads[other].sent + QUEUED_CYCLES * CORE_PERIOD_PS <= issued[index]) must_keep = 1'b1;
        end
        if (ap[index]) closed[phase[index]]++;
        else kept[phase[index]]++;
        if ((must_keep && ap[index]) || (!may_keep && !ap[index])) begin
          wrong++;
          epm_log::error($sformatf("%s: RD at %0t %s auto-precharge, while another read to the row was %s",
                                   reads[index].text(), issued[index], ap[index] ? "with" : "without",
                                   must_keep ? "queued" : "not yet sent"));
        end
      end
      epm_log::info($sformatf("row-hit stream of distinct lines: %0d RD kept the row open, %0d closed it, %0d ACT; lone reads to alternating rows: %0d kept, %0d closed, %0d ACT; %0d RD against the auto-precharge rule",
                              kept[0], closed[0], acts[0], kept[1], closed[1], acts[1], wrong));
      if (kept[0] == 0 || closed[1] == 0) begin
        epm_log::error("the streams did not reach both sides of the auto-precharge rule");
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Error log: counters, capture, interrupt status, mask and clear
  // ==========================================================================

  class epm_test_error_log extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    local task expect_capture(input int kind, input bit scrub, input epm_dline_t dline,
                              input string what);
      logic [31:0]    info;
      logic [31:0]    row_col;
      epm_dram_addr_t dram;
      dram = dline_dram(dline);
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      if (!info[0] || int'(info[2:1]) != kind || info[3] != scrub || info[5:4] != dline_sc(dline) ||
          info[6] != dram.rank || info[10:8] != dram.bg || info[13:12] != dram.bank ||
          row_col[16:0] != dram.row || row_col[29:24] != dram.col) begin
        epm_log::error($sformatf("%s: capture 0x%08h 0x%08h, expected kind %0d at %s", what, info,
                                 row_col, kind, dline_text(dline)));
      end
      if (kind == 0 && info[31:24] == 8'h0) epm_log::error({what, ": CE captured with a zero syndrome"});
      if (info[19:16] != 4'h0) epm_log::error({what, ": HOST field set for an ECC detection"});
      env.apb.read(REG_FIRST_HA_LO, info);
      env.apb.read(REG_FIRST_HA_HI, row_col);
      if (info != 0 || row_col != 0) epm_log::error({what, ": host address set for an ECC detection"});
    endtask

    local task expect_cleared_capture(input string what);
      logic [31:0] value;
      epm_apb_addr_t addrs[4];
      addrs = '{REG_FIRST_INFO, REG_FIRST_RC, REG_FIRST_HA_LO, REG_FIRST_HA_HI};
      foreach (addrs[index]) begin
        env.apb.read(addrs[index], value);
        if (value != 0) epm_log::error($sformatf("%s: 0x%04h reads 0x%08h after re-arming", what,
                                                 addrs[index], value));
      end
    endtask

    local task expect_irq(input bit expected, input string what);
      @(env.apb_vif.cb);
      if (env.apb_vif.irq !== expected) begin
        epm_log::error($sformatf("o_irq %b %s, expected %b", env.apb_vif.irq, what, expected));
      end
    endtask

    virtual task run();
      epm_extres_e result;
      epm_host_req access;
      epm_host_req dropped;
      epm_host_req writes[2];
      epm_dline_t  lines[2];
      logic [31:0] info;
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      int          counts[4];
      epm_apb_addr_t counters[4];
      use_queues();
      env.setup.host[mem(2)].qos.credits_lat = 0;
      env.bring_up();
      clear_regions(mem(0), '{0});
      counters = '{REG_ERR_CE, REG_ERR_UE, REG_ERR_ACCESS, REG_ERR_MALFORM};

      // Start from a clean status
      env.apb.write(REG_INT_STATUS, 32'h7F);
      env.apb.expect_read(REG_INT_STATUS, 32'h7F, 32'h0, "INT_STATUS after clearing");
      env.apb.write(REG_INT_MASK, 32'h7F);
      expect_irq(1'b0, "with no status");

      // Access error: counted and captured with its host line address
      access = send(mem(1), OPC_READ, CLASS_BW, haddr_make(UNIT_NONE, 1, 2));
      wait_answer(access);
      expect_irq(1'b1, "after an access error");
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_HA_LO, low);
      env.apb.read(REG_FIRST_HA_HI, high);
      if (info != {12'h0, 4'(mem(1)), 12'h0, 1'b0, 2'd2, 1'b1} || {high[9:0], low} != access.addr) begin
        epm_log::error($sformatf("access capture 0x%08h 0x%03h_%08h, expected host %0d at 0x%011h",
                                 info, high[9:0], low, mem(1), access.addr));
      end
      env.apb.expect_read(REG_FIRST_RC, '1, 32'h0, "FIRST_RC of an access error at decode");

      // Malformed messages are counted and not captured
      void'(send(mem(1), 3'd0, CLASS_BW, own_line(0, 1)));
      void'(send(mem(1), 3'd5, CLASS_LAT, own_line(0, 2)));

      // One correctable and one uncorrectable line
      for (int index = 0; index < 2; index++) begin
        writes[index] = send(mem(0), OPC_WRITE, CLASS_BW, bank_line(0, index, 2, 17 + index));
        lines[index]  = own_dline(mem(0), writes[index].addr);
      end
      wait_all();
      for (int index = 0; index < 2; index++) wait_landed(lines[index], writes[index].data);
      env.backdoor.flip(int'(dline_sc(lines[0])), dline_dram(lines[0]), 6, 40'h00_0000_0100);
      env.backdoor.flip(int'(dline_sc(lines[1])), dline_dram(lines[1]), 2, 40'h00_0400_0010);
      env.sb.corrupted[lines[0]] = 1'b1;
      env.sb.poisoned[lines[1]]  = 1'b1;
      wait_answer(send(mem(0), OPC_READ, CLASS_BW, writes[0].addr));
      wait_answer(send(mem(0), OPC_READ, CLASS_LAT, writes[1].addr));

      // Message without a credit, an extent command and a firmware queue run
      dropped           = send(mem(2), OPC_WRITE, CLASS_LAT, own_line(0, 50));
      dropped.no_credit = 1'b1;
      env.fw.extent_command(EXTCMD_RELEASE, mem(3), own_extent(mem(3)), 1'b0, result);
      env.apb.write(fwq_addr(2, FWQ_DATA_OFS), {4'h0, 12'd20, 16'h0});
      env.apb.write(fwq_addr(2, FWQ_PUSH_OFS), 32'(FW_WAIT));
      env.fw.wait_fwq_idle(2);
      wait_all();
      env.wait_cycles(100);

      expect_counter(REG_ERR_CE, 1, "CE");
      expect_counter(REG_ERR_UE, 1, "UE");
      expect_counter(REG_ERR_ACCESS, 1, "ACCESS");
      expect_counter(REG_ERR_MALFORM, 2, "MALFORMED");
      env.apb.expect_read(REG_INT_STATUS, 32'h7F, 32'h7F, "INT_STATUS with every cause");
      env.apb.read(REG_FIRST_INFO, status);
      if (status != info) epm_log::error("the capture changed after the first report");

      // Mask: each cause alone raises o_irq
      for (int cause = 0; cause < IRQ_W; cause++) begin
        env.apb.write(REG_INT_MASK, 32'(1) << cause);
        expect_irq(1'b1, $sformatf("with cause %0d unmasked", cause));
      end
      env.apb.write(REG_INT_MASK, 32'h0);
      expect_irq(1'b0, "with every cause masked");

      // W1C clears one bit at a time
      env.apb.write(REG_INT_MASK, 32'h7F);
      for (int cause = 0; cause < IRQ_W; cause++) begin
        env.apb.write(REG_INT_STATUS, 32'(1) << cause);
        env.apb.expect_read(REG_INT_STATUS, 32'h7F, 32'h7F & ~((32'h2 << cause) - 1),
                            $sformatf("INT_STATUS after clearing bit %0d", cause));
      end
      expect_irq(1'b0, "after clearing every cause");

      // Counter clears act on their own counter only
      for (int index = 0; index < 4; index++) env.fw.read_counter(counters[index], counts[index]);
      for (int index = 0; index < 4; index++) begin
        env.apb.write(REG_ERR_CLEAR, 32'(1) << index);
        counts[index] = 0;
        for (int other = 0; other < 4; other++) begin
          expect_counter(counters[other], counts[other], $sformatf("after clearing counter %0d",
                                                                    index));
        end
      end

      // Re-arm: the next report is captured, whatever its kind
      env.apb.write(REG_ERR_CLEAR, 32'h10);
      expect_cleared_capture("first re-arm");
      wait_answer(send(mem(0), OPC_READ, CLASS_BW, writes[1].addr));
      expect_capture(1, 1'b0, lines[1], "UE after re-arming");
      wait_answer(send(mem(0), OPC_READ, CLASS_BW, writes[0].addr));
      expect_capture(1, 1'b0, lines[1], "CE after the UE");
      env.apb.write(REG_ERR_CLEAR, 32'h10);
      expect_cleared_capture("second re-arm");
      wait_answer(send(mem(0), OPC_READ, CLASS_LAT, writes[0].addr));
      expect_capture(0, 1'b0, lines[0], "CE after re-arming");
      expect_counter(REG_ERR_CE, 2, "CE after re-arming");
      expect_counter(REG_ERR_UE, 1, "UE after re-arming");
      env.apb.expect_read(ERR_SCRUB_ADDR, '1, 32'h0, "ERR_SCRUB with host detections only");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Patrol scrub: rate, correctable write-back and the dropped write-back
  // ==========================================================================

  class epm_test_scrub extends epm_corner_test;
    // The background clears of the other extents take idle capacity ahead of
    // the patrol scrub, so one line can take more than 64 cycles. The interval
    // is set well above that, so that it alone sets the rate.
    localparam int INTERVAL = 256;
    localparam int UNIT_ZERO = 'h600;
    bit reassign;

    function new(input epm_env env, input bit reassign);
      super.new(env);
      this.reassign = reassign;
    endfunction


    // E2: a write-back pending across a Reassign never reaches the new owner
    task write_back_reassign(input epm_dline_t line);
      epm_extres_e result;
      epm_host_req host_write;
      epm_host_req demand;
      epm_host_req read;
      epm_haddr_t  addr;
      int          other;
      int          found;
      int          start;
      other      = foreign_of(mem(0));
      addr       = haddr_make(UNIT_OWN, int'(dline_region(line)), int'(line[9:0]));
      host_write = send(mem(0), OPC_WRITE, CLASS_BW, addr);
      wait_answer(host_write, 80000);
      wait_landed(line, host_write.data);
      env.backdoor.flip(int'(dline_sc(line)), dline_dram(line), 4, 40'h00_0000_0004);
      env.sb.corrupted[line] = 1'b1;
      env.fw.extent_command(EXTCMD_RELEASE, mem(2), own_extent(mem(2)), 1'b0, result);
      for (int count = 0; count < 400; count++) begin
        void'(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, int'(dline_sc(line)), count % 4,
                                                         count % 64)));
      end
      start = events.size();
      wait_rd(line, start, found);
      env.fw.extent_command(EXTCMD_REASSIGN, other, 0, 1'b0, result);

      // The new owner demands the line's region, then reads the line
      demand = send(other, OPC_WRITE, CLASS_BW, haddr_make(UNIT_ZERO, int'(dline_region(line)),
                                                           int'(line[9:0] ^ 10'h200)));
      read   = send(other, OPC_READ, CLASS_BW, haddr_make(UNIT_ZERO, int'(dline_region(line)),
                                                          int'(line[9:0])));
      wait_answer(demand, 80000);
      expect_data(read, '0, "E2 new owner's read");
      wait_all();
      env.wait_cycles(1500);
      stop_watch();
      if (burst_data(env.backdoor.peek(int'(dline_sc(line)), dline_dram(line))) != '0) begin
        epm_log::error($sformatf("%s does not hold the clear's zeros", dline_text(line)));
      end
      env.finish();
    endtask

    static function epm_dline_t dline_of(input int sc, input epm_phy_cmd_t cmd);
      return dram_dline(sc, cmd_dram(cmd));
    endfunction

    // Index of the first RD of a line at or after a position of the log
    function int find_rd(input epm_dline_t line, input int from);
      for (int index = from; index < events.size(); index++) begin
        if (events[index].cmd.cmd == CMD_RD && dline_of(events[index].sc, events[index].cmd) == line) begin
          return index;
        end
      end
      return -1;
    endfunction

    task wait_rd(input epm_dline_t line, input int from, output int found);
      int waited;
      waited = 0;
      found  = -1;
      while (found < 0) begin
        env.wait_cycles(1);
        found = find_rd(line, from);
        waited++;
        if (waited > 200 * INTERVAL) $fatal(1, "scrub never read %s", dline_text(line));
      end
    endtask

    virtual task run();
      epm_dline_t     walk[$];
      longint         stride;
      bit             constant;
      epm_dline_t     target;
      epm_dline_t     race;
      epm_burst_t     original;
      epm_host_req    host_write;
      epm_host_req    late;
      epm_haddr_t     race_addr;
      logic [31:0]    info;
      int             reads;
      int             found;
      int             writes_after;
      int             start;
      use_queues();

      // Host 0 owns extent 0, where a walk from the bottom of the device starts
      env.setup.host[mem(0)].set_range(0, UNIT_OWN, 1, 0);
      env.setup.host[mem(0)].set_range(4, UNIT_OWN, 1, 0);
      env.setup.host[mem(0)].extents.delete();
      env.setup.host[mem(0)].extents.push_back(0);
      env.setup.host[foreign_of(mem(0))].set_range(5, UNIT_ZERO, 1, 0);
      env.bring_up();
      clear_regions(mem(1), '{0});
      clear_regions(mem(0), '{0});
      wait_all();

      // Rate with no host traffic: every RD at the PHY is a scrub read
      env.apb.write(REG_SCRUB_CTRL, {24'(INTERVAL), 8'h1});
      env.wait_cycles(300);
      start_watch();
      env.wait_cycles(100 * INTERVAL);
      reads = 0;
      foreach (events[index]) begin
        if (events[index].cmd.cmd == CMD_RD) begin
          reads++;
          walk.push_back(dline_of(events[index].sc, events[index].cmd));
        end
      end
      epm_log::info($sformatf("%0d scrub reads in %0d cycles at INTERVAL %0d, first %s", reads,
                              100 * INTERVAL, INTERVAL, walk.size() ? dline_text(walk[0]) : "none"));
      if (reads < 97 || reads > 101) begin
        epm_log::error($sformatf("%0d scrub reads in %0d cycles, expected 100", reads,
                                 100 * INTERVAL));
      end

      // The walk order is not specified; a constant stride is needed to aim
      // at a line ahead of it
      constant = walk.size() > 2;
      stride   = walk.size() > 1 ? longint'(walk[1]) - longint'(walk[0]) : 0;
      for (int index = 2; index < walk.size(); index++) begin
        if (longint'(walk[index]) - longint'(walk[index-1]) != stride) constant = 1'b0;
      end
      if (!constant || stride == 0) begin
        epm_log::error("the scrub walk has no constant stride, so no line ahead of it can be chosen");
        env.finish();
        return;
      end

      // Correctable error ahead of the walk, written back corrected
      env.apb.write(REG_ERR_CLEAR, 32'h3F);
      target   = epm_dline_t'(longint'(walk[$]) + 20 * stride);
      original = env.backdoor.peek(int'(dline_sc(target)), dline_dram(target));
      env.backdoor.flip(int'(dline_sc(target)), dline_dram(target), 9, 40'h00_0000_0800);
      start = events.size();
      wait_rd(target, start, found);
      env.wait_cycles(300);
      if (env.backdoor.peek(int'(dline_sc(target)), dline_dram(target)) != original) begin
        epm_log::error($sformatf("scrub did not write %s back corrected", dline_text(target)));
      end
      expect_counter(REG_ERR_CE, 1, "CE after the scrub");
      env.apb.expect_read(ERR_SCRUB_ADDR, '1, 32'h1, "ERR_SCRUB after one scrub CE");
      env.apb.read(REG_FIRST_INFO, info);
      if (!info[0] || info[2:1] != 2'd0 || !info[3]) begin
        epm_log::error($sformatf("scrub CE capture 0x%08h, expected a valid CE with SCRUB set", info));
      end

      // DR-02: a host write admitted after the scrub read drops the write-back
      race = epm_dline_t'(longint'(target) + 60 * stride);
      if (reassign && dline_extent(race) == 0) write_back_reassign(race);
      if (dline_extent(race) != 0) begin
        epm_log::error($sformatf("scrub walk ahead is at %s, outside host %0d's extent 0",
                                 dline_text(race), mem(0)));
        env.finish();
        return;
      end
      race_addr  = haddr_make(UNIT_OWN, int'(dline_region(race)), int'(race[9:0]));
      host_write = send(mem(0), OPC_WRITE, CLASS_BW, race_addr);
      wait_answer(host_write, 80000);
      wait_landed(race, host_write.data);
      env.backdoor.flip(int'(dline_sc(race)), dline_dram(race), 4, 40'h00_0000_0004);
      for (int count = 0; count < 400; count++) begin
        void'(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, int'(dline_sc(race)), count % 4,
                                                         count % 64)));
      end
      start = events.size();
      wait_rd(race, start, found);
      late = send(mem(0), OPC_WRITE, CLASS_LAT, race_addr);
      wait_answer(late);
      wait_all();
      env.wait_cycles(1500);
      stop_watch();
      writes_after = 0;
      for (int index = found; index < events.size(); index++) begin
        if (events[index].cmd.cmd == CMD_WR && dline_of(events[index].sc, events[index].cmd) == race) begin
          writes_after++;
        end
      end
      epm_log::info($sformatf("%0d WR to %s after its scrub read", writes_after, dline_text(race)));
      if (writes_after != 1) begin
        epm_log::error($sformatf("%0d WR to %s after its scrub read, so the write-back was not dropped",
                                 writes_after, dline_text(race)));
      end
      if (burst_data(env.backdoor.peek(int'(dline_sc(race)), dline_dram(race))) != late.data) begin
        epm_log::error($sformatf("%s does not hold the host write that followed the scrub read",
                                 dline_text(race)));
      end
      void'(send(mem(0), OPC_READ, CLASS_BW, race_addr));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Scheduler: write drain between the watermarks
  // ==========================================================================

  // Two hosts stream row hits to bank groups 0 and 1 of subchannel 0, so a RD
  // is allowed in nearly every cycle and tRTW keeps every write out until the
  // drain starts (section 12.4). The writes are spread over bank groups 2 to 7,
  // one region each, so that tCCD_L_WR (12 cycles) does not hold a drain below
  // one write per two cycles. An earlier version sent every write to one bank
  // group, where no scheduler could drain faster than one write per tCCD_L_WR.
  // MIN_RATE 0 keeps zero writes of the clear out of the queue while the reads
  // run.
  // Section 12.4 moves the bus by the watermarks alone while no urgent read
  // or write is queued. Both age caps are set to their largest value, and
  // every request is checked to have issued before it could become aged, so
  // the batch rules never apply in this run.
  class epm_test_sched_drain extends epm_corner_test;
    localparam int WRITES       = 64;
    localparam int WRITE_GAP    = 6;
    localparam int DRAIN_CYCLES = 150;
    localparam int SCHED_WRITES = 32;
    localparam int AGE_CAP      = 4095;
    // Writes sent and not yet queued, at one write per WRITE_GAP cycles
    localparam int ON_THE_WAY   = (QUEUE_ENTRY_CYCLES + WRITE_GAP - 1) / WRITE_GAP;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // Host writes sent (most) or completed (least) and not issued at a time
    local function int queued(input epm_host_req writes[$], input realtime issued[$],
                              input realtime now, input bit most);
      int count = 0;
      foreach (writes[index]) begin
        if ((most ? writes[index].sent : writes[index].answered) <= now && issued[index] >= now) begin
          count++;
        end
      end
      return count;
    endfunction

    virtual task run();
      int             high;
      int             low;
      int             regions[$];
      epm_host_req    writes[$];
      epm_host_req    reads[$];
      epm_dram_addr_t drams[$];
      realtime        issued[$];
      realtime        longest_wait;
      realtime        first;
      realtime        above;
      realtime        longest;
      realtime        settled;
      bit             host_write;
      int             zero_writes;
      int             at_first;
      int             lowest;
      int             peak;
      int             region;
      high = 16;
      low  = 4;
      early_write(REG_SCHED0, {18'h0, 6'(low), 2'h0, 6'(high)});
      early_write(REG_SCHED1, {4'h0, 12'(AGE_CAP), 4'h0, 12'(AGE_CAP)});
      early_write(REG_CLEAR_RATE, 32'h0);
      use_queues();
      bring_up_early();
      regions = '{2, 3, 4, 5, 6, 7};
      clear_regions(mem(0), regions);
      clear_regions(mem(1), '{0});
      clear_regions(mem(2), '{1});

      // A demand write completes once the zero writes of its region have been
      // admitted, and a full write queue of them may still be waiting for
      // tCCD_L_WR in one bank group.
      env.wait_cycles(SCHED_WRITES * 12 + 100);

      // Row hits on subchannel 0 while a third host writes. The two readers
      // own different extents, so they keep to different bank groups.
      for (int count = 0; count < 500; count++) begin
        reads.push_back(send(mem(1), OPC_READ, CLASS_BW, bank_line(0, 0, 0, random.range(0, 63))));
        reads.push_back(send(mem(2), OPC_READ, CLASS_BW, bank_line(1, 0, 1, random.range(0, 63))));
      end
      env.wait_cycles(200);
      start_watch();
      for (int count = 0; count < WRITES; count++) begin
        region = regions[count % regions.size()];
        writes.push_back(send(mem(0), OPC_WRITE, CLASS_BW,
                              bank_line(region, 0, count / regions.size() % 4,
                                        count / (4 * regions.size()))));
        drams.push_back(own_dram(mem(0), writes[count].addr));
        env.wait_cycles(WRITE_GAP);
      end
      wait_all();
      stop_watch();

      // First WR of each write at or after its completion
      foreach (writes[index]) begin
        issued.push_back(NEVER);
        foreach (events[event_index]) begin
          if (events[event_index].sc == 0 && events[event_index].cmd.cmd == CMD_WR &&
              at_bank(events[event_index].cmd, drams[index]) &&
              events[event_index].cmd.row == drams[index].row &&
              events[event_index].cmd.col == drams[index].col &&
              events[event_index].at >= writes[index].sent) begin
            issued[index] = events[event_index].at;
            break;
          end
        end
        if (issued[index] == NEVER) epm_log::error({writes[index].text(), " never reached the PHY"});
      end
      // No request may have waited long enough to become aged
      longest_wait = 0.0;
      foreach (issued[index]) begin
        if (issued[index] != NEVER && issued[index] - writes[index].sent > longest_wait) begin
          longest_wait = issued[index] - writes[index].sent;
        end
      end
      foreach (reads[index]) begin
        if (reads[index].answered - reads[index].sent > longest_wait) begin
          longest_wait = reads[index].answered - reads[index].sent;
        end
      end
      if (longest_wait >= AGE_CAP * CORE_PERIOD_PS) begin
        epm_log::error($sformatf("a request waited %.1f cycles, so it may have become aged and the watermark rules alone do not apply",
                                 longest_wait / CORE_PERIOD_PS));
      end

      first = NEVER;
      foreach (issued[index]) if (issued[index] < first) first = issued[index];
      if (first == NEVER) begin
        env.finish();
        return;
      end

      // Zero writes queued before the reads began and issued in the drain
      zero_writes = 0;
      foreach (events[event_index]) begin
        if (events[event_index].sc != 0 || events[event_index].cmd.cmd != CMD_WR ||
            events[event_index].at < first ||
            events[event_index].at > first + DRAIN_CYCLES * CORE_PERIOD_PS) begin
          continue;
        end
        host_write = 1'b0;
        foreach (writes[index]) if (issued[index] == events[event_index].at) host_write = 1'b1;
        if (!host_write) zero_writes++;
      end

      // The first write goes in the first drain, which starts at WR_HIGH
      // queued writes and runs until WR_LOW or fewer are left.
      at_first = queued(writes, issued, first, 1'b1);
      lowest   = WRITES;
      settled  = NEVER;
      for (realtime now = first; now <= first + DRAIN_CYCLES * CORE_PERIOD_PS; now += CORE_PERIOD_PS) begin
        if (queued(writes, issued, now, 1'b1) < lowest) lowest = queued(writes, issued, now, 1'b1);
        if (settled == NEVER && lowest <= low + ON_THE_WAY) settled = now;
      end

      // Completed writes are certainly queued, and a drain must bring
      // WR_HIGH + 2 of them down quickly.
      above   = 0.0;
      longest = 0.0;
      peak    = 0;
      for (realtime now = writes[0].sent; now < env.sb.last_response; now += CORE_PERIOD_PS) begin
        if (queued(writes, issued, now, 1'b0) > peak) peak = queued(writes, issued, now, 1'b0);
        if (queued(writes, issued, now, 1'b0) >= high + 2) above += CORE_PERIOD_PS;
        else above = 0.0;
        if (above > longest) longest = above;
      end

      epm_log::info($sformatf("first host WR with at most %0d host writes and %0d zero writes queued; fewest sent and not issued within %0d cycles: %0d%s; most completed and not issued %0d, longest stretch at WR_HIGH + 2 or more %.1f cycles (WR_HIGH %0d, WR_LOW %0d)",
                              at_first, zero_writes, DRAIN_CYCLES, lowest,
                              settled == NEVER ? "" :
                              $sformatf(" after %.1f cycles", (settled - first) / CORE_PERIOD_PS),
                              peak, longest / CORE_PERIOD_PS, high, low));
      if (at_first + zero_writes < high) begin
        epm_log::error("the first write went with fewer than WR_HIGH writes queued");
      end
      if (lowest > low + ON_THE_WAY) begin
        epm_log::error($sformatf("the drain did not bring the writes down to WR_LOW within %0d cycles",
                                 DRAIN_CYCLES));
      end
      if (longest > DRAIN_CYCLES * CORE_PERIOD_PS) begin
        epm_log::error("writes stayed above the high watermark without draining");
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Refresh postponement under latency-class load
  // ==========================================================================

  // Latency-class reads of one host keep bank index 0 (same-bank mode) or
  // the whole rank (all-bank mode) of subchannel 0 rank 0 busy, so that its
  // refresh is skipped until it turns urgent, while three hosts saturate
  // every subchannel with the bandwidth class. Reads spread over two bank
  // indices left each of them idle often enough for a normal REFsb, so the
  // same-bank run loads one index only. The controller's window phase
  // is not visible, so owed counts are bounded from both sides: after any
  // refresh the count is at least zero and every span of n windows adds at
  // least n, and since CTRL.ENABLE it can have earned at most one more than
  // the whole windows that have passed.
  class epm_test_refresh_postpone extends epm_corner_test;
    localparam int LAT_DEPTH     = 8;
    localparam int BW_PENDING    = 32;
    // A latency read sent this many cycles before a refresh launch is queued
    // at the refresh's pick, with a margin for the host clock
    localparam int WAITING_CYCLES = QUEUE_ENTRY_CYCLES + PICK_TO_PHY_CYCLES + 4;
    localparam longint NO_CLOCK   = 64'h7FFF_FFFF_FFFF_FFFF;
    localparam longint ENABLE_MARGIN = 64;

    bit          same_bank;
    bit          hot;
    int          postpone;
    int          windows;
    int          lat_regions[$];
    int          lat_banks  [$];
    bit          feeding;
    epm_host_req lat_reads  [$];
    epm_host_req lat_open   [$];

    // RD launches of subchannel 0 by line, in DRAM clocks
    longint      rd_clocks[longint][$];

    function new(input epm_env env, input bit same_bank, input bit hot);
      super.new(env);
      this.same_bank = same_bank;
      this.hot       = hot;
      postpone       = 4;
      windows        = 16;
    endfunction

    static function longint dram_clock(input realtime at);
      return longint'(at / DRAM_PERIOD_PS + 0.5);
    endfunction

    // ---- Traffic ----
    local task feed_latency();
      epm_haddr_t addr;
      while (feeding) begin
        for (int index = lat_open.size() - 1; index >= 0; index--) begin
          if (lat_open[index].port >= 0 && req_item(lat_open[index]) == null) lat_open.delete(index);
        end
        if (lat_open.size() < LAT_DEPTH) begin
          addr = bank_line(lat_regions[random.range(0, lat_regions.size() - 1)], 0,
                           lat_banks[random.range(0, lat_banks.size() - 1)], random.range(0, 63));
          lat_open.push_back(send(mem(0), OPC_READ, CLASS_LAT, addr));
          lat_reads.push_back(lat_open[$]);
        end
        env.wait_cycles(1);
      end
    endtask

    local task feed_bandwidth();
      int port;
      while (feeding) begin
        for (int index = 1; index < env.mem_hosts.size(); index++) begin
          port = env.agent_of(mem(index)).port;
          while (queue[port].size() < BW_PENDING) begin
            void'(send(mem(index), random.chance(33) ? OPC_WRITE : OPC_READ, CLASS_BW,
                       own_line(0, random.range(0, 1023))));
          end
        end
        env.wait_cycles(8);
      end
    endtask

    // ---- Refresh accounting ----
    // Refresh launches per subchannel, rank and bank index; a REFab pays
    // every index of its rank
    local function void refresh_times(ref longint times[SUBCHANNELS][RANKS][BANKS_PER_BG][$]);
      epm_phy_cmd_t cmd;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (cmd.cmd == CMD_REFSB) begin
          times[events[index].sc][cmd.rank][cmd.bank].push_back(dram_clock(events[index].at));
        end else if (cmd.cmd == CMD_REFAB) begin
          for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
            times[events[index].sc][cmd.rank][bank].push_back(dram_clock(events[index].at));
          end
        end
      end
    endfunction

    // Deepest owed count that the launches prove, up to the stop clock. Since
    // CTRL.ENABLE, at least one credit has been earned per whole window. The
    // enable reaches the refresh engine a few core cycles after its APB write,
    // so the span from it is shortened by ENABLE_MARGIN DRAM clocks.
    static function int owed_proven(input longint times[$], input longint stop,
                                    input longint window, input longint enabled);
      int deepest;
      int owed;
      deepest = 0;
      foreach (times[next]) begin
        owed = int'((times[next] - 1 - enabled - ENABLE_MARGIN) / window) - next;
        if (owed > deepest) deepest = owed;
      end
      owed = int'((stop - enabled - ENABLE_MARGIN) / window) - times.size();
      if (owed > deepest) deepest = owed;
      foreach (times[first]) begin
        for (int next = first + 1; next <= times.size(); next++) begin
          if (next < times.size()) owed = int'((times[next] - 1 - times[first]) / window) - (next - first - 1);
          else owed = int'((stop - times[first]) / window) - (next - first - 1);
          if (owed > deepest) deepest = owed;
        end
      end
      return deepest;
    endfunction

    // Highest owed count possible just before a launch. In same-bank mode
    // the highest count of any index of the rank is taken, because a count
    // kept per rank in rounds of four is that one.
    local function int owed_possible(ref longint times[SUBCHANNELS][RANKS][BANKS_PER_BG][$],
                                     input longint clock, input longint enabled,
                                     input longint window);
      int highest;
      int paid;
      highest = 0;
      for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
        paid = 0;
        foreach (times[0][0][bank][index]) if (times[0][0][bank][index] < clock) paid++;
        if (int'((clock - enabled) / window) + 1 - paid > highest) begin
          highest = int'((clock - enabled) / window) + 1 - paid;
        end
      end
      return highest;
    endfunction

    local function bit latency_bank(input int bank);
      foreach (lat_banks[index]) if (lat_banks[index] == bank) return 1'b1;
      return 1'b0;
    endfunction

    // ---- Latency reads waiting at a launch ----
    local function void index_reads();
      epm_phy_cmd_t   cmd;
      epm_dram_addr_t dram;
      foreach (events[index]) begin
        cmd = events[index].cmd;
        if (events[index].sc != 0 || cmd.cmd != CMD_RD) continue;
        dram      = '0;
        dram.rank = cmd.rank;
        dram.bg   = cmd.bg;
        dram.bank = cmd.bank;
        dram.row  = cmd.row;
        dram.col  = cmd.col;
        rd_clocks[longint'(dram)].push_back(dram_clock(events[index].at));
      end
    endfunction

    local function longint rd_after(input epm_dram_addr_t dram, input longint from);
      longint key;
      key = longint'(dram);
      if (!rd_clocks.exists(key)) return NO_CLOCK;
      foreach (rd_clocks[key][index]) if (rd_clocks[key][index] >= from) return rd_clocks[key][index];
      return NO_CLOCK;
    endfunction

    local function bit latency_waits(input int bank, input longint clock);
      epm_dram_addr_t dram;
      longint         sent;
      foreach (lat_reads[index]) begin
        if (lat_reads[index].port < 0) continue;
        dram = own_dram(mem(0), lat_reads[index].addr);
        if (dram.rank != 1'b0 || (same_bank && int'(dram.bank) != bank)) continue;
        sent = dram_clock(lat_reads[index].sent);
        if (sent > clock - longint'(WAITING_CYCLES * SLOTS)) continue;
        if (rd_after(dram, sent) > clock) return 1'b1;
      end
      return 1'b0;
    endfunction

    virtual task run();
      longint times[SUBCHANNELS][RANKS][BANKS_PER_BG][$];
      longint window;
      longint enabled;
      longint stop;
      int     deepest;
      int     loaded_deepest;
      int     possible;
      int     urgent_waits;
      int     early_waits;
      bit     loaded;
      use_queues();
      env.setup.refresh.same_bank    = same_bank;
      env.setup.refresh.t_refi       = REFI_W'(4680);
      env.setup.refresh.postpone_max = 4'(postpone);
      window = longint'(env.setup.refresh.t_refi) / (hot ? 2 : 1);
      // The same-bank run reads two rows of one bank, so that its reads miss
      // and one of them waits at every moment
      if (same_bank) begin
        lat_regions = '{0, OTHER_ROW_REGION};
        lat_banks   = '{0};
      end else begin
        lat_regions = '{0, 1};
        lat_banks   = '{0, 1, 2, 3};
      end

      // The flag is up long before CTRL.ENABLE, so every window is short
      env.power_on();
      if (hot) env.ctl.temp_hot = 2'b11;
      start_watch();
      env.configure();
      env.wait_ports_ready();
      enabled = dram_clock(env.fw.enabled_at);
      clear_regions(mem(0), lat_regions);
      for (int index = 1; index < env.mem_hosts.size(); index++) clear_regions(mem(index), '{0});

      feeding = 1'b1;
      fork
        feed_latency();
        feed_bandwidth();
      join_none
      env.wait_cycles(int'(longint'(windows) * window / SLOTS));
      feeding = 1'b0;
      stop = dram_clock($realtime);
      wait_all();
      stop_watch();

      // Never more than POSTPONE_MAX owed
      refresh_times(times);
      loaded_deepest = 0;
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        for (int rank = 0; rank < RANKS; rank++) begin
          for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
            deepest = owed_proven(times[sc][rank][bank], stop, window, enabled);
            loaded  = sc == 0 && rank == 0 && (!same_bank || latency_bank(bank));
            if (loaded && deepest > loaded_deepest) loaded_deepest = deepest;
            if (deepest > postpone) begin
              epm_log::error($sformatf("subchannel %0d rank %0d bank index %0d owed at least %0d refreshes, POSTPONE_MAX %0d",
                                       sc, rank, bank, deepest, postpone));
            end
            if (!same_bank) break;
          end
        end
      end

      // A refresh launched while a latency read waits on its banks must be urgent
      index_reads();
      urgent_waits = 0;
      early_waits  = 0;
      for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
        foreach (times[0][0][bank][position]) begin
          if (!latency_waits(bank, times[0][0][bank][position])) continue;
          possible = owed_possible(times, times[0][0][bank][position], enabled, window);
          if (possible >= postpone - 1) begin
            urgent_waits++;
          end else begin
            early_waits++;
            epm_log::error($sformatf("%s of rank 0 bank index %0d at DRAM clock %0d while a latency-class read waited, with at most %0d owed",
                                     same_bank ? "REFsb" : "REFab", bank,
                                     times[0][0][bank][position], possible));
          end
        end
        if (!same_bank) break;
      end

      epm_log::info($sformatf("%s, %s, POSTPONE_MAX %0d, window %0d DRAM clocks: deepest proven owed count %0d under latency load, %0d refreshes urgent with a latency read waiting, %0d not urgent, %0d latency-class reads",
                              same_bank ? "same-bank" : "all-bank", hot ? "hot" : "cool", postpone,
                              window, loaded_deepest, urgent_waits, early_waits, lat_reads.size()));
      if (loaded_deepest < postpone - 1) begin
        epm_log::error($sformatf("latency-class load postponed refresh by at most %0d windows, so the limit was not reached",
                                 loaded_deepest));
      end
      if (urgent_waits == 0) epm_log::error("no urgent refresh was launched while a latency-class read waited");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_release_held     release_held;
    epm_test_clear_slots      clear_slots;
    epm_test_history_row_hit  history_row_hit;
    epm_test_history_timing   history_timing;
    epm_test_refresh_lat_wait refresh_lat_wait;
    epm_test_drain_hit        drain_hit;
    epm_test_model_t          model_t;
    epm_test_model_e          model_e;
    epm_test_reset_each       reset_each;
    epm_test_reset_extent     reset_extent;
    epm_test_refresh_rate     refresh_rate;
    epm_test_fwq_traffic      fwq_traffic;
    epm_test_sched_age        sched_age;
    epm_test_page_close       page_close;
    epm_test_error_log        error_log;
    epm_test_scrub            scrub;
    epm_test_sched_drain      sched_drain;
    epm_test_refresh_postpone refresh_postpone;
    epm_test_reset_overlap    reset_overlap;
    epm_test_sched_age_hits   sched_age_hits;
    case (name)
      "release_held": begin
        release_held = new(env);
        return release_held;
      end
      "clear_slots": begin
        clear_slots = new(env);
        return clear_slots;
      end
      "history_row_hit": begin
        history_row_hit = new(env);
        return history_row_hit;
      end
      "history_faw": begin
        history_timing = new(env, 0, plusarg_int("faw", 48), 0);
        return history_timing;
      end
      "history_edge": begin
        history_timing = new(env, plusarg_int("edge", 16), 0, 40);
        return history_timing;
      end
      "refresh_lat_wait": begin
        refresh_lat_wait = new(env);
        return refresh_lat_wait;
      end
      "drain_hit": begin
        drain_hit = new(env);
        return drain_hit;
      end
      "model_t1", "model_t2", "model_t3", "model_t4", "model_t6", "model_t7": begin
        model_t = new(env, name.substr(7, 7).atoi());
        return model_t;
      end
      "model_e1", "model_e3", "model_e4", "model_e5", "model_e6": begin
        model_e = new(env, name.substr(7, 7).atoi());
        return model_e;
      end
      "reset_each": begin
        reset_each = new(env, 1'b0);
        return reset_each;
      end
      "reset_twice": begin
        reset_each = new(env, 1'b1);
        return reset_each;
      end
      "reset_extent_core": begin
        reset_extent = new(env, 1'b1);
        return reset_extent;
      end
      "reset_extent_host": begin
        reset_extent = new(env, 1'b0);
        return reset_extent;
      end
      "reset_overlap": begin
        reset_overlap = new(env);
        return reset_overlap;
      end
      "refresh_same_bank": begin
        refresh_rate = new(env, 1'b1);
        return refresh_rate;
      end
      "refresh_all_bank": begin
        refresh_rate = new(env, 1'b0);
        return refresh_rate;
      end
      "refresh_postpone": begin
        refresh_postpone = new(env, 1'b0, 1'b0);
        return refresh_postpone;
      end
      "refresh_postpone_hot": begin
        refresh_postpone = new(env, 1'b0, 1'b1);
        return refresh_postpone;
      end
      "refresh_steer": begin
        refresh_postpone = new(env, 1'b1, 1'b0);
        return refresh_postpone;
      end
      "fwq_traffic": begin
        fwq_traffic = new(env);
        return fwq_traffic;
      end
      "sched_age": begin
        sched_age = new(env);
        return sched_age;
      end
      "sched_age_hits": begin
        sched_age_hits = new(env);
        return sched_age_hits;
      end
      "sched_drain": begin
        sched_drain = new(env);
        return sched_drain;
      end
      "page_close": begin
        page_close = new(env);
        return page_close;
      end
      "scrub": begin
        scrub = new(env, 1'b0);
        return scrub;
      end
      "model_e2": begin
        scrub = new(env, 1'b1);
        return scrub;
      end
      "error_log": begin
        error_log = new(env);
        return error_log;
      end
      default: return null;
    endcase
  endfunction

endpackage
