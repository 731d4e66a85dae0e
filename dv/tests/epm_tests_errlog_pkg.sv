// ============================================================================
// epm_tests_errlog_pkg.sv  Top-level tests of scrub and error log
// ============================================================================

package epm_tests_errlog_pkg;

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

  // ==========================================================================
  // Shared helpers
  // ==========================================================================

  // Error masks planted with the back door. A check-bit flip leaves the data
  // bits as written, so only the ECC outcome changes.
  localparam epm_beat_t SINGLE_CHECK_BIT = 40'h08_0000_0000;
  localparam epm_beat_t DOUBLE_CHECK_BIT = 40'h03_0000_0000;

  localparam int FIRST_SCRUB = 3;
  localparam int CLEAR_REARM = 4;

  virtual class epm_errlog_test extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    task scrub_counts(output int ce, output int ue);
      logic [31:0] data;
      env.apb.read(REG_ERR_SCRUB, data);
      ce = int'(data[15:0]);
      ue = int'(data[31:16]);
    endtask

    task counter(input epm_apb_addr_t addr, output int count);
      env.fw.read_counter(addr, count);
    endtask

    function void plant(input epm_dline_t dline, input int beat, input epm_beat_t mask);
      env.backdoor.flip(int'(dline_sc(dline)), dline_dram(dline), beat, mask);
    endfunction

    function epm_burst_t stored(input epm_dline_t dline);
      return env.backdoor.peek(int'(dline_sc(dline)), dline_dram(dline));
    endfunction

    // Wait until a back-door burst is back to its clean value
    task wait_repaired(input epm_dline_t dline, input epm_burst_t clean, input int timeout_cycles);
      int waited;
      waited = 0;
      while (stored(
          dline
      ) != clean) begin
        env.wait_cycles(32);
        waited += 32;
        if (waited > timeout_cycles) begin
          epm_log::error({"scrub write-back never repaired ", dline_text(dline)});
          return;
        end
      end
    endtask
  endclass

  // ==========================================================================
  // Host read and scrub read of one faulty line in flight together
  // ==========================================================================

  // The walker reads the lines of the first owned extent in order, one every
  // INTERVAL cycles, so the time at which it reaches line k is known to a few
  // cycles. Host reads of line k run through a window around that time while
  // the capture is re-armed and read back continuously.
  class epm_test_scrub_collide extends epm_errlog_test;
    localparam int INTERVAL = 6000;
    localparam int TRIALS = 4;
    localparam int OUTSTANDING = 3;
    localparam int TRIAL_LIMIT = 3 * INTERVAL;

    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req writes        [TRIALS];
      epm_dline_t  dlines        [TRIALS];
      epm_burst_t  clean         [TRIALS];
      int          host;
      int          base_ce;
      int          base_ue;
      int          base_scrub_ce;
      int          base_scrub_ue;
      use_queues();
      env.bring_up();
      host = mem(0);

      // Region 0 of the host's extent is cleared by its first write, so the
      // walker finds lines 0 upwards owned from the start. Scrub requests are
      // raised above the background clears, which would otherwise hold them.
      for (int k = 0; k < TRIALS; k++) begin
        writes[k] = send(host, OPC_WRITE, CLASS_BW, own_line(0, k));
        dlines[k] = own_dline(host, own_line(0, k));
      end
      env.wait_quiet();
      for (int k = 0; k < TRIALS; k++) begin
        wait_landed(dlines[k], writes[k].data);
        clean[k] = stored(dlines[k]);
      end
      env.apb.write(REG_SCRUB_RATE, 32'd64);

      // Each trial plants its error before the walker reaches line k, which
      // is one interval after it reached line k - 1, and keeps host reads of
      // the line in flight until the scrub detection has been seen
      for (int k = 0; k < TRIALS; k++) begin
        bit          uncorrectable;
        epm_host_req reads          [$];
        int          scrub_captures;
        int          host_captures;
        int          captures_seen;
        realtime     detect_after;
        realtime     detect_before;
        bit          detected;
        bit          overlap;
        int          waited;
        int          ce;
        int          ue;
        int          scrub_ce;
        int          scrub_ue;

        uncorrectable = (k % 2) == 1;
        counter(REG_ERR_CE, base_ce);
        counter(REG_ERR_UE, base_ue);
        scrub_counts(base_scrub_ce, base_scrub_ue);
        if (uncorrectable) begin
          plant(dlines[k], 5, DOUBLE_CHECK_BIT);
          env.sb.poisoned[dlines[k]] = 1'b1;
        end else begin
          plant(dlines[k], 3, SINGLE_CHECK_BIT);
        end
        // An enabled walker reads line 0 at once, so the first trial's host
        // reads are queued ahead of the enable
        if (k == 0) begin
          repeat (OUTSTANDING) reads.push_back(send(host, OPC_READ, CLASS_LAT, own_line(0, k)));
          env.apb.write(REG_SCRUB_CTRL, {24'(INTERVAL), 7'h0, 1'b1});
        end

        scrub_captures = 0;
        host_captures  = 0;
        captures_seen  = 0;
        detect_after   = 0.0;
        detect_before  = 0.0;
        detected       = 1'b0;
        waited         = 0;
        fork
          begin
            while (!detected && waited < TRIAL_LIMIT) begin
              int open;
              open = 0;
              foreach (reads[index]) begin
                if (reads[index].port < 0 || req_item(reads[index]) != null) open++;
              end
              if (open < OUTSTANDING) begin
                reads.push_back(send(host, OPC_READ, CLASS_LAT, own_line(0, k)));
              end
              env.wait_cycles(2);
              waited += 2;
            end
          end
          begin
            realtime        polled;
            logic    [31:0] info;
            int             now_ce;
            int             now_ue;
            polled = $realtime;
            while (!detected && waited < TRIAL_LIMIT) begin
              env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);
              env.apb.read(REG_FIRST_INFO, info);
              if (info[0]) begin
                captures_seen++;
                if (info[FIRST_SCRUB]) scrub_captures++;
                else host_captures++;
              end
              scrub_counts(now_ce, now_ue);
              if (now_ce != base_scrub_ce || now_ue != base_scrub_ue) begin
                detected      = 1'b1;
                detect_after  = polled;
                detect_before = $realtime;
              end
              polled = $realtime;
            end
          end
        join
        env.wait_quiet();

        // A host read of the line was in flight when the scrub read made its
        // detection
        overlap = 1'b0;
        foreach (reads[index]) begin
          if (reads[index].port >= 0 && reads[index].sent < detect_after && answer_time(
                  reads[index]
              ) > detect_before) begin
            overlap = 1'b1;
          end
        end
        if (!detected) begin
          epm_log::error($sformatf(
                         "trial %0d: no scrub detection of %s within %0d cycles",
                         k,
                         dline_text(
                             dlines[k]
                         ),
                         TRIAL_LIMIT
                         ));
        end else if (!overlap) begin
          epm_log::error($sformatf("trial %0d: no host read in flight with the scrub read", k));
        end

        // Counters: every read that fetched the line made one detection
        counter(REG_ERR_CE, ce);
        counter(REG_ERR_UE, ue);
        scrub_counts(scrub_ce, scrub_ue);
        epm_log::info($sformatf(
                      "trial %0d (%s): %0d host reads, CE +%0d UE +%0d, scrub CE +%0d UE +%0d, %0d captures (%0d scrub)",
                      k,
                      uncorrectable ? "UE" : "CE",
                      reads.size(),
                      ce - base_ce,
                      ue - base_ue,
                      scrub_ce - base_scrub_ce,
                      scrub_ue - base_scrub_ue,
                      captures_seen,
                      scrub_captures
                      ));
        if (uncorrectable) begin
          if (ue - base_ue != reads.size() + 1 || ce != base_ce ||
              scrub_ue - base_scrub_ue != 1 || scrub_ce != base_scrub_ce) begin
            epm_log::error($sformatf(
                           "trial %0d: UE +%0d and scrub UE +%0d, expected +%0d and +1, no CE",
                           k,
                           ue - base_ue,
                           scrub_ue - base_scrub_ue,
                           reads.size() + 1
                           ));
          end
        end else begin
          if (scrub_ce - base_scrub_ce != 1 || scrub_ue != base_scrub_ue || ue != base_ue ||
              ce - base_ce < 2 || ce - base_ce > reads.size() + 1) begin
            epm_log::error($sformatf(
                           "trial %0d: CE +%0d and scrub CE +%0d, expected 2 to %0d and +1, no UE",
                           k,
                           ce - base_ce,
                           scrub_ce - base_scrub_ce,
                           reads.size() + 1
                           ));
          end
          wait_repaired(dlines[k], clean[k], INTERVAL / 2);
        end

        // Only the scrub read's own detection may be captured as a scrub one
        if (scrub_captures > 1) begin
          epm_log::error(
              $sformatf(
              "trial %0d: %0d captures marked as scrub detections, at most 1", k, scrub_captures));
        end
        if (host_captures == 0) begin
          epm_log::error($sformatf("trial %0d: no host detection was captured", k));
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Walker over a changing pool
  // ==========================================================================

  // Scrub runs from reset at full rate. Lines that no owner holds carry
  // sentinels or uncorrectable errors, which the walker must neither report
  // nor write. Lines of owned regions carry correctable errors, which it must
  // report and repair.
  class epm_test_scrub_owned extends epm_errlog_test;
    localparam int PLANTED = 4;
    localparam int LINE_AHEAD = 100;
    localparam int WAIT_LIMIT = 150000;
    localparam int SKIP_LIMIT = 25000;

    int planted_ce;

    function new(input epm_env env);
      super.new(env);
      planted_ce = 0;
    endfunction

    // Correctable errors in owned lines, each with its clean burst
    task plant_owned(input int host, input int region, input int first, ref epm_dline_t dlines[$],
                     ref epm_burst_t clean[$]);
      for (int line = first; line < first + PLANTED; line++) begin
        epm_dline_t dline;
        dline = own_dline(host, own_line(region, line));
        dlines.push_back(dline);
        clean.push_back(stored(dline));
        plant(dline, line % BURST_BEATS, SINGLE_CHECK_BIT);
      end
      planted_ce += PLANTED;
    endtask

    task wait_scrub_ce(input int expected, input int limit);
      int ce;
      int ue;
      int waited;
      waited = 0;
      do begin
        scrub_counts(ce, ue);
        if (ue != 0) epm_log::error($sformatf("scrub UE counter %0d, expected 0", ue));
        if (ce > expected)
          epm_log::error($sformatf("scrub CE counter %0d, expected %0d", ce, expected));
        if (ce >= expected || ue != 0) return;
        env.wait_cycles(200);
        waited += 200;
      end while (waited < limit);
      epm_log::error($sformatf("scrub CE counter stuck at %0d, expected %0d", ce, expected));
    endtask

    // Sentinels in lines without an owner
    function void guard(input int extent, input int region, input int first, input string what);
      for (int line = first; line < first + PLANTED; line++) begin
        env.sb.add_sentinel(dline_make(epm_extent_id_t'(extent), haddr_make(0, region, line)),
                            random, what);
      end
    endfunction

    virtual task run();
      epm_dline_t            dlines [$];
      epm_burst_t            clean  [$];
      epm_extres_e           result;
      logic           [31:0] info;
      epm_dram_addr_t        dram;
      int                    count;
      use_queues();

      // Free extents below the owned ones and regions that no clear reaches
      // in this run hold sentinels.
      env.power_on();
      for (int extent = 0; extent < own_extent(mem(0)); extent++)
        guard(extent, 0, 0, "free extent");
      guard(own_extent(mem(0)), QUIET_REGION, 0, "uncleared region");
      guard(own_extent(mem(1)), QUIET_REGION, 0, "uncleared region");
      guard(free_extent(mem(0)), 0, 0, "free extent");
      env.apb.write(REG_SCRUB_RATE, 32'd64);
      env.configure();
      env.wait_ports_ready();

      // Region 0 of every owned extent is cleared once a write to it is done.
      // The walker is enabled only after the errors are planted, so it starts
      // from line 0 and meets the first owned extent's errors first. Enabled
      // earlier, it would follow that extent's clear front from wherever it
      // stood, and the order of the detections below would be a race.
      for (int index = 0; index < 3; index++)
        void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(0, 0)));
      env.wait_quiet();
      plant_owned(mem(0), 0, LINE_AHEAD, dlines, clean);
      plant_owned(mem(1), 0, LINE_AHEAD, dlines, clean);
      plant_owned(mem(2), 0, LINE_AHEAD, dlines, clean);
      env.apb.write(REG_SCRUB_CTRL, {24'd1, 7'h0, 1'b1});
      wait_scrub_ce(PLANTED, WAIT_LIMIT);

      // Release the first extent under the walker, which moves on to the
      // second. The released extent gets sentinels just ahead of the walker.
      env.fw.extent_command(EXTCMD_RELEASE, mem(0), own_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(0)));
      guard(own_extent(mem(0)), 0, LINE_AHEAD + 2 * PLANTED, "released extent");
      wait_scrub_ce(2 * PLANTED, WAIT_LIMIT);

      // Reassign the second extent under the walker. Its region 0 is not
      // cleared for the new owner, so the walker skips the extent and reaches
      // the third one well before it could have finished region 0.
      env.fw.extent_command(EXTCMD_REASSIGN, mem(2), own_extent(mem(1)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(1)));
      wait_scrub_ce(3 * PLANTED, SKIP_LIMIT);

      // Every planted correctable error was repaired in place
      foreach (dlines[index]) wait_repaired(dlines[index], clean[index], 20000);

      // Detections came from owned lines only, and the capture holds the first
      counter(REG_ERR_UE, count);
      if (count != 0) epm_log::error($sformatf("UE counter %0d, expected 0", count));
      counter(REG_ERR_CE, count);
      if (count != planted_ce)
        epm_log::error($sformatf("CE counter %0d, expected %0d", count, planted_ce));
      dram = dline_dram(dlines[0]);
      env.apb.read(REG_FIRST_INFO, info);
      if (!info[0] || info[2:1] != 2'd0 || !info[FIRST_SCRUB] || info[5:4] != dline_sc(
              dlines[0]
          ) || info[10:8] != dram.bg || info[13:12] != dram.bank) begin
        epm_log::error(
            $sformatf(
            "first-error capture 0x%08h, expected a scrub CE at %s", info, dline_text(dlines[0])));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Scrub read and host read of uncorrectable lines in one cycle
  // ==========================================================================

  // The walker reads region 0 of the first owned extent line by line, one
  // line every INTERVAL cycles. Each trial plants an uncorrectable error in
  // the walker's next line and in a line of another subchannel, and sends a
  // latency-class host read of the second so that both bursts should end in
  // one core cycle. The send time is steered from the PHY: the walker's
  // earliest burst end for line k, less the host read's shortest
  // send-to-burst time, give or take a few cycles. The two subchannels' data
  // paths are taken to be equally deep, so bursts that end in one cycle leave
  // the data paths, and make their detections, in one cycle. The test fails
  // unless enough trials reach that cycle.
  class epm_test_scrub_host_cycle extends epm_errlog_test;
    localparam int INTERVAL = 600;
    localparam int MAX_TRIALS = 60;
    localparam int HITS_WANTED = 2;
    localparam int FIRST_LINE = 4;
    localparam int REGION = 8;
    // Host lines lie past the walker's reach in this run
    localparam int HOST_BASE = 512;
    localparam int CALIBRATION = 4;

    typedef logic [SC_W+$bits(epm_dram_addr_t)-1:0] burst_key_t;

    epm_dram_addr_t reads_open[SUBCHANNELS] [$];
    int             beats     [SUBCHANNELS];
    longint         cycle;
    longint         burst_end [burst_key_t];

    function new(input epm_env env);
      super.new(env);
    endfunction

    static function burst_key_t key_of(input epm_dline_t dline);
      return {dline_sc(dline), dline_dram(dline)};
    endfunction

    // RD commands of every subchannel matched with the ends of their data
    // bursts, which return in RD order
    task watch_phy();
      epm_phy_cmd_t   cmd;
      epm_dram_addr_t dram;
      cycle = 0;
      foreach (beats[sc]) beats[sc] = 0;
      forever begin
        @(env.phy_vif.cb);
        cycle++;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = env.phy_vif.cb.cmd[sc][slot];
            if (cmd.cmd != CMD_RD) continue;
            dram.rank = cmd.rank;
            dram.bg   = cmd.bg;
            dram.bank = cmd.bank;
            dram.row  = cmd.row;
            dram.col  = cmd.col;
            reads_open[sc].push_back(dram);
          end
          for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
            if (env.phy_vif.cb.rddata_valid[sc][beat] !== 1'b1) continue;
            beats[sc]++;
            if (beats[sc] % BURST_BEATS != 0) continue;
            if (reads_open[sc].size() == 0) begin
              epm_log::error($sformatf("subchannel %0d: read burst without a RD", sc));
              continue;
            end
            dram = reads_open[sc].pop_front();
            burst_end[{SC_W'(sc), dram}] = cycle;
          end
        end
      end
    endtask

    function longint end_of(input epm_dline_t dline);
      burst_key_t key;
      key = key_of(dline);
      return burst_end.exists(key) ? burst_end[key] : 0;
    endfunction

    task wait_burst(input epm_dline_t dline, input longint after, input int limit,
                    output longint ended);
      int waited;
      waited = 0;
      while (end_of(
          dline
      ) <= after) begin
        env.wait_cycles(1);
        waited++;
        if (waited > limit)
          $fatal(1, "no read burst of %s within %0d cycles", dline_text(dline), limit);
      end
      ended = end_of(dline);
    endtask

    virtual task run();
      epm_host_req        req;
      epm_dline_t         scrub_line;
      epm_dline_t         host_line;
      epm_burst_t         planted;
      longint             walker_base;
      longint             host_delay;
      longint             scrub_end;
      longint             host_end;
      longint             pushed;
      longint             target;
      int                 hits;
      int                 trials;
      int                 offset;
      int                 base_ue;
      int                 base_ce;
      int                 base_scrub_ce;
      int                 base_scrub_ue;
      int                 ue;
      int                 ce;
      int                 scrub_ce;
      int                 scrub_ue;
      int                 host;
      int                 lower_sc;
      bit                 expect_scrub;
      logic        [31:0] info;
      int                 offsets       [$] = '{0, 1, -1, 0, 2, -2};
      use_queues();
      host = mem(0);
      env.setup.refresh.enable = 1'b0;
      env.bring_up();
      fork
        watch_phy();
      join_none

      // One owned extent, restarted so that its clear begins with a demanded
      // region on rank 1. The background clear then walks regions 0 to 7 on
      // rank 0 for the rest of the run, and the walker, enabled before it
      // has finished region 0, skips them and reads the demanded region.
      for (int index = 1; index < env.mem_hosts.size(); index++) begin
        command(EXTCMD_RELEASE, mem(index), own_extent(mem(index)), 1'b0);
      end
      command(EXTCMD_REASSIGN, host, own_extent(host), 1'b0);
      wait_answer(send(host, OPC_WRITE, CLASS_BW, own_line(REGION, HOST_BASE - 1)), 40000);
      env.apb.write(REG_SCRUB_RATE, 32'd1024);
      env.apb.write(REG_SCRUB_CTRL, {24'(INTERVAL), 7'h0, 1'b1});

      // Shortest host read delay from the queue to the end of its burst
      host_delay = longint'(INTERVAL);
      for (int index = 0; index < CALIBRATION; index++) begin
        host_line = own_dline(host, own_line(REGION, HOST_BASE + 256 + 4 * index));
        pushed    = cycle;
        req       = send(host, OPC_READ, CLASS_LAT, own_line(REGION, HOST_BASE + 256 + 4 * index));
        wait_burst(host_line, 0, 2000, host_end);
        wait_answer(req);
        if (host_end - pushed < host_delay) host_delay = host_end - pushed;
        env.wait_cycles(40);
      end
      epm_log::info($sformatf(
                    "host read: %0d cycles from the queue to the end of its burst", host_delay));

      // The walker starts looking for line k exactly k intervals after line
      // 0, and other traffic on the subchannel can only delay its burst, so
      // the earliest burst end less k intervals is taken as its base.
      walker_base = cycle + 4 * INTERVAL;
      for (int line = 0; line < FIRST_LINE; line++) begin
        wait_burst(own_dline(host, own_line(REGION, line)), 0, 4 * INTERVAL, scrub_end);
        if (scrub_end - line * INTERVAL < walker_base) walker_base = scrub_end - line * INTERVAL;
      end

      hits   = 0;
      trials = 0;
      for (int k = FIRST_LINE; k < FIRST_LINE + MAX_TRIALS && hits < HITS_WANTED; k++) begin
        scrub_line = own_dline(host, own_line(REGION, k));
        host_line  = own_dline(host, own_line(REGION, HOST_BASE + (k ^ 4)));
        trials++;

        // Errors planted and the capture re-armed ahead of the walker
        env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);
        counter(REG_ERR_CE, base_ce);
        counter(REG_ERR_UE, base_ue);
        scrub_counts(base_scrub_ce, base_scrub_ue);
        plant(scrub_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        plant(host_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        env.sb.poisoned[host_line] = 1'b1;
        planted = stored(scrub_line);

        // Host read sent to end with the walker's burst
        offset = offsets[(k-FIRST_LINE)%offsets.size()];
        target = walker_base + longint'(k * INTERVAL) - host_delay + longint'(offset);
        if (cycle >= target) begin
          epm_log::error($sformatf("trial %0d: send time passed before the errors were planted", k
                         ));
        end
        while (cycle < target) env.wait_cycles(1);
        pushed = cycle;
        req    = send(host, OPC_READ, CLASS_LAT, own_line(REGION, HOST_BASE + (k ^ 4)));
        wait_burst(scrub_line, pushed - INTERVAL, 4 * INTERVAL, scrub_end);
        wait_burst(host_line, pushed, 4 * INTERVAL, host_end);
        wait_answer(req);
        env.wait_cycles(40);
        if (host_end - pushed < host_delay) host_delay = host_end - pushed;
        if (scrub_end - k * INTERVAL < walker_base) walker_base = scrub_end - k * INTERVAL;

        // Outcome of section 5.4: poison to the host (scoreboard), both
        // detections counted, no write-back, and the first one captured
        counter(REG_ERR_CE, ce);
        counter(REG_ERR_UE, ue);
        scrub_counts(scrub_ce, scrub_ue);
        env.apb.read(REG_FIRST_INFO, info);
        lower_sc = dline_sc(scrub_line) < dline_sc(host_line) ? dline_sc(scrub_line) :
            dline_sc(host_line);
        expect_scrub = (scrub_end == host_end) ? dline_sc(scrub_line) < dline_sc(host_line) :
            scrub_end < host_end;
        epm_log::info($sformatf(
                      "trial %0d: scrub burst sc %0d ends at %0d, host burst sc %0d at %0d (%0d), capture 0x%08h",
                      k,
                      dline_sc(
                          scrub_line
                      ),
                      scrub_end,
                      dline_sc(
                          host_line
                      ),
                      host_end,
                      host_end - scrub_end,
                      info
                      ));
        if (ue - base_ue != 2 || scrub_ue - base_scrub_ue != 1 || ce != base_ce ||
            scrub_ce != base_scrub_ce) begin
          epm_log::error($sformatf(
                         "trial %0d: UE +%0d, scrub UE +%0d, CE +%0d, expected +2, +1 and 0",
                         k,
                         ue - base_ue,
                         scrub_ue - base_scrub_ue,
                         ce - base_ce
                         ));
        end
        if (stored(scrub_line) != planted) begin
          epm_log::error(
              $sformatf("trial %0d: uncorrectable %s was written back", k, dline_text(scrub_line)));
        end
        if (!info[0] || info[2:1] != 2'd1 || info[FIRST_SCRUB] != expect_scrub ||
            info[5:4] != (expect_scrub ? dline_sc(
                scrub_line
            ) : dline_sc(
                host_line
            ))) begin
          epm_log::error($sformatf(
                         "trial %0d: capture 0x%08h, expected the %s UE of subchannel %0d",
                         k,
                         info,
                         expect_scrub ? "scrub" : "host",
                         expect_scrub ? dline_sc(
                             scrub_line
                         ) : dline_sc(
                             host_line
                         )
                         ));
        end
        if (scrub_end == host_end) begin
          hits++;
          epm_log::info($sformatf(
                        "trial %0d: both bursts ended in cycle %0d, capture kept subchannel %0d",
                        k,
                        scrub_end,
                        lower_sc
                        ));
        end

        // Lines restored for the rest of the run
        plant(scrub_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        plant(host_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        env.sb.poisoned.delete(host_line);
      end

      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      epm_log::info($sformatf("%0d trials, %0d with both bursts in one cycle", trials, hits));
      if (hits < HITS_WANTED) begin
        epm_log::error($sformatf(
                       "scrub and host bursts ended in one cycle in %0d of %0d trials, expected %0d",
                       hits,
                       trials,
                       HITS_WANTED
                       ));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Counter clears, scrub capture and extent command interrupts
  // ==========================================================================

  // A scrub CE and a scrub UE are planted ahead of the walker, so every
  // counter of the error log holds a known count. Each bit of ERR_CLEAR is
  // then written alone and must clear its own counters and no other, and
  // the first report, the scrub CE, must be captured with every field of
  // its line. Extent commands ending INVALID and BUSY must each set the
  // EXTENT interrupt status.
  class epm_test_errlog_clear extends epm_errlog_test;
    localparam int INTERVAL     = 64;
    localparam int DETECT_LIMIT = 20000;
    localparam int CE_LINE      = 2;
    localparam int UE_LINE      = 3;
    localparam int COUNTERS     = 6;
    localparam int BIT_SCRUB    = 5;

    function new(input epm_env env);
      super.new(env);
    endfunction

    // CE, UE, ACCESS, MALFORM, scrub CE and scrub UE, in that order
    task read_all(output int counts[COUNTERS]);
      counter(REG_ERR_CE, counts[0]);
      counter(REG_ERR_UE, counts[1]);
      counter(REG_ERR_ACCESS, counts[2]);
      counter(REG_ERR_MALFORM, counts[3]);
      scrub_counts(counts[4], counts[5]);
    endtask

    task expect_all(input int expected[COUNTERS], input string when);
      int    counts[COUNTERS];
      string names [COUNTERS];
      names = '{"ERR_CE", "ERR_UE", "ERR_ACCESS", "ERR_MALFORM", "ERR_SCRUB.CE", "ERR_SCRUB.UE"};
      read_all(counts);
      foreach (counts[index]) begin
        if (counts[index] != expected[index]) begin
          epm_log::error($sformatf("%s %s: %0d, expected %0d", names[index], when, counts[index],
                                   expected[index]));
        end
      end
    endtask

    task expect_extent_irq(input epm_extcmd_e op, input int host, input int extent,
                           input epm_extres_e wanted, input string what);
      epm_extres_e expected;
      int          waited;
      env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_EXTENT);
      expect_interrupt(IRQ_EXTENT, 1'b0, {"EXTENT before ", what});
      repeat (2) @(env.apb_vif.cb);
      if (env.apb_vif.irq !== 1'b0) epm_log::error({"o_irq high with only EXTENT unmasked before ", what});
      command_start(op, host, extent, 1'b0, expected);
      if (expected != wanted) begin
        epm_log::error($sformatf("%s: the model expects %s, the case needs %s", what,
                                 expected.name(), wanted.name()));
      end
      command_wait(what, expected, 2000, waited);
      expect_interrupt(IRQ_EXTENT, 1'b1, {"EXTENT after ", what});
      repeat (2) @(env.apb_vif.cb);
      if (env.apb_vif.irq !== 1'b1) epm_log::error({"o_irq low with EXTENT unmasked after ", what});
    endtask

    virtual task run();
      epm_host_req    writes[2];
      epm_dline_t     ce_line;
      epm_dline_t     ue_line;
      epm_dram_addr_t dram;
      logic    [31:0] info;
      logic    [31:0] row_col;
      logic    [31:0] address;
      int             expected[COUNTERS];
      int             clear_bits[COUNTERS];
      int             ce;
      int             ue;
      int             waited;
      int             host;
      use_queues();
      host = mem(0);
      env.bring_up();

      // Two written lines of the first owned extent, one with a correctable
      // and one with an uncorrectable error in its check bits
      writes[0] = send(host, OPC_WRITE, CLASS_BW, own_line(0, CE_LINE));
      writes[1] = send(host, OPC_WRITE, CLASS_BW, own_line(0, UE_LINE));
      wait_answer(writes[0], 40000);
      wait_answer(writes[1], 40000);
      env.wait_quiet();
      ce_line = own_dline(host, own_line(0, CE_LINE));
      ue_line = own_dline(host, own_line(0, UE_LINE));
      wait_landed(ce_line, writes[0].data);
      wait_landed(ue_line, writes[1].data);
      plant(ce_line, 6, SINGLE_CHECK_BIT);
      plant(ue_line, 1, DOUBLE_CHECK_BIT);
      env.sb.poisoned[ue_line] = 1'b1;

      // Clean status, capture armed, then the walker from line 0
      env.apb.write(REG_INT_STATUS, 32'h7F);
      env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);
      env.apb.write(REG_INT_MASK, 32'(1) << IRQ_EXTENT);
      env.apb.write(REG_SCRUB_RATE, 32'd64);
      env.apb.write(REG_SCRUB_CTRL, {24'(INTERVAL), 7'h0, 1'b1});
      waited = 0;
      do begin
        env.wait_cycles(50);
        waited += 50;
        scrub_counts(ce, ue);
      end while ((ce == 0 || ue == 0) && waited < DETECT_LIMIT);
      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      if (ce == 0 || ue == 0) begin
        epm_log::error($sformatf("scrub counters CE %0d UE %0d after %0d cycles, expected 1 each",
                                 ce, ue, waited));
      end
      expect_interrupt(IRQ_CE, 1'b1, "CE after a scrub CE");
      expect_interrupt(IRQ_UE, 1'b1, "UE after a scrub UE");

      // The scrub CE came first and is captured with its line
      dram = dline_dram(ce_line);
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      if (!info[0] || info[2:1] != 2'd0 || !info[FIRST_SCRUB] || info[5:4] != dline_sc(ce_line) ||
          info[6] != dram.rank || info[10:8] != dram.bg || info[13:12] != dram.bank ||
          info[19:16] != 4'h0 || info[31:24] == 8'h0 || row_col[16:0] != dram.row ||
          row_col[29:24] != dram.col) begin
        epm_log::error($sformatf("capture 0x%08h 0x%08h, expected a scrub CE with a syndrome at %s",
                                 info, row_col, dline_text(ce_line)));
      end
      env.apb.read(REG_FIRST_HA_LO, address);
      if (address != 0) epm_log::error($sformatf("FIRST_HA_LO 0x%08h for a scrub CE", address));
      env.apb.read(REG_FIRST_HA_HI, address);
      if (address != 0) epm_log::error($sformatf("FIRST_HA_HI 0x%08h for a scrub CE", address));

      // One access error and one malformed message
      wait_answer(send(mem(1), OPC_READ, CLASS_BW, haddr_make(UNIT_NONE, 2, 9)));
      wait_answer(send(mem(1), 3'd6, CLASS_BW, own_line(0, 9)));
      env.wait_quiet();
      expected = '{1, 1, 1, 1, 1, 1};
      expect_all(expected, "before any clear");

      // Each clear bit alone: CE, UE, ACCESS, MALFORM, then REARM and SCRUB
      clear_bits = '{0, 1, 2, 3, CLEAR_REARM, BIT_SCRUB};
      foreach (clear_bits[index]) begin
        env.apb.write(REG_ERR_CLEAR, 32'(1) << clear_bits[index]);
        if (clear_bits[index] < 4) expected[clear_bits[index]] = 0;
        if (clear_bits[index] == BIT_SCRUB) begin
          expected[4] = 0;
          expected[5] = 0;
        end
        expect_all(expected, $sformatf("after ERR_CLEAR bit %0d alone", clear_bits[index]));
        env.apb.read(REG_FIRST_INFO, info);
        if (clear_bits[index] == CLEAR_REARM && info != 0) begin
          epm_log::error($sformatf("FIRST_INFO 0x%08h after the re-arm", info));
        end
        if (clear_bits[index] < CLEAR_REARM && !info[0]) begin
          epm_log::error($sformatf("ERR_CLEAR bit %0d emptied the capture", clear_bits[index]));
        end
      end

      // Extent commands ending INVALID and BUSY; every clear slot is taken
      // by the extents added at bring-up
      expect_extent_irq(EXTCMD_RELEASE, mem(1), own_extent(mem(2)), EXTRES_INVALID,
                        "a Release naming another owner");
      expect_clearing(CLEAR_SLOTS, "before the refused Add");
      expect_extent_irq(EXTCMD_ADD, mem(1), free_extent(mem(1)), EXTRES_BUSY,
                        "an Add with every clear slot busy");
      expect_interrupt(IRQ_CE, 1'b1, "CE after the extent commands");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_scrub_collide scrub_collide;
    epm_test_scrub_owned scrub_owned;
    epm_test_scrub_host_cycle scrub_host_cycle;
    epm_test_errlog_clear errlog_clear;
    case (name)
      "scrub_collide": begin
        scrub_collide = new(env);
        return scrub_collide;
      end
      "scrub_owned": begin
        scrub_owned = new(env);
        return scrub_owned;
      end
      "scrub_host_cycle": begin
        scrub_host_cycle = new(env);
        return scrub_host_cycle;
      end
      "errlog_clear": begin
        errlog_clear = new(env);
        return errlog_clear;
      end
      default: return null;
    endcase
  endfunction

endpackage
