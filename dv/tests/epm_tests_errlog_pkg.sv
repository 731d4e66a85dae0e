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
  import epm_tests_corner_pkg::*;

  // ==========================================================================
  // Shared helpers
  // ==========================================================================

  // Error masks planted with the back door. A check-bit flip leaves the data
  // bits as written, so only the ECC outcome changes.
  localparam epm_beat_t SINGLE_CHECK_BIT = 40'h08_0000_0000;
  localparam epm_beat_t DOUBLE_CHECK_BIT = 40'h03_0000_0000;

  localparam int FIRST_SCRUB = 3;
  localparam int CLEAR_REARM = 4;
  localparam int KIND_CE = 0;
  localparam int KIND_UE = 1;

  // FIRST_INFO: VALID 0, KIND 2:1, SCRUB 3, SC 5:4, RANK 6, BG 10:8,
  // BANK 13:12, HOST 19:16, SYNDROME 31:24. FIRST_RC: ROW 16:0, COL 29:24.
  // Every other bit reads zero.
  localparam logic [31:0] CAPTURE_INFO_UNLISTED = 32'h00F0_C880;
  localparam logic [31:0] CAPTURE_RC_UNLISTED = 32'hC0FE_0000;

  // ERR_CE, ERR_UE, ERR_SCRUB.CE and ERR_SCRUB.UE
  localparam int COUNTS = 4;

  // INTERVAL that keeps the walker from starting a look of its own
  localparam logic [23:0] WALKER_PAUSE = 24'hFF_FFFF;
  // Cycles between the two writes of a walker step, longer than the lookup
  // of the first owned line past the free extents below it
  localparam int STEP_GAP = 60;

  virtual class epm_errlog_test extends epm_corner_test;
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

    task read_counts(output int counts[COUNTS]);
      counter(REG_ERR_CE, counts[0]);
      counter(REG_ERR_UE, counts[1]);
      scrub_counts(counts[2], counts[3]);
    endtask

    // Counter growth against the expected growth of each
    function void expect_delta(input string what, input int earlier[COUNTS],
                               input int later[COUNTS], input int ce, input int ue,
                               input int scrub_ce, input int scrub_ue);
      int expected[COUNTS];
      expected = '{ce, ue, scrub_ce, scrub_ue};
      if (later[0] - earlier[0] != ce || later[1] - earlier[1] != ue ||
          later[2] - earlier[2] != scrub_ce || later[3] - earlier[3] != scrub_ue) begin
        epm_log::error($sformatf(
                       "%s: CE +%0d UE +%0d scrub CE +%0d scrub UE +%0d, expected +%0d +%0d +%0d +%0d",
                       what, later[0] - earlier[0], later[1] - earlier[1], later[2] - earlier[2],
                       later[3] - earlier[3], expected[0], expected[1], expected[2], expected[3]));
      end
    endfunction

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
      while (stored(dline) != clean) begin
        env.wait_cycles(32);
        waited += 32;
        if (waited > timeout_cycles) begin
          epm_log::error({"scrub write-back never repaired ", dline_text(dline)});
          return;
        end
      end
    endtask

    // Capture of an ECC detection of a line, every field of its kind
    task check_line_capture(input string what, input int kind, input epm_dline_t dline,
                            output logic [31:0] info, output logic [7:0] syndrome);
      logic           [31:0] row_col;
      logic           [31:0] low;
      logic           [31:0] high;
      epm_dram_addr_t        dram;
      dram = dline_dram(dline);
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      env.apb.read(REG_FIRST_HA_LO, low);
      env.apb.read(REG_FIRST_HA_HI, high);
      syndrome = info[31:24];
      if (!info[0] || int'(info[2:1]) != kind || info[5:4] != dline_sc(dline) ||
          info[6] != dram.rank || info[10:8] != dram.bg || info[13:12] != dram.bank ||
          info[19:16] != 4'h0 || row_col[16:0] != dram.row || row_col[29:24] != dram.col) begin
        epm_log::error($sformatf("%s: capture 0x%08h 0x%08h, expected a %s detection at %s", what,
                                 info, row_col, kind == KIND_UE ? "UE" : "CE", dline_text(dline)));
      end
      if ((info & CAPTURE_INFO_UNLISTED) != 0 || (row_col & CAPTURE_RC_UNLISTED) != 0) begin
        epm_log::error($sformatf("%s: unlisted capture bits set in 0x%08h 0x%08h", what, info,
                                 row_col));
      end
      if (low != 0 || high != 0) begin
        epm_log::error($sformatf("%s: host address 0x%08h_%08h captured for an ECC detection",
                                 what, high, low));
      end
    endtask

    // The walker hands exactly one read to admission: INTERVAL 1 ends the
    // interval at once, and the pause written after the hand-off applies to
    // the next interval. The hand-off must come within the gap, and the line
    // must not finish inside it, so the line's subchannel is held meanwhile.
    task step_walker();
      env.apb.write(REG_SCRUB_CTRL, {24'd1, 7'h0, 1'b1});
      env.wait_cycles(STEP_GAP);
      env.apb.write(REG_SCRUB_CTRL, {WALKER_PAUSE, 7'h0, 1'b1});
    endtask

    // A wait with a second one queued behind it keeps the firmware queue
    // busy, so that no new command starts on the subchannel for its length
    task hold_subchannel(input int sc, input int cycles);
      env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'(cycles), 16'h0});
      env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
      env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'd1, 16'h0});
      env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
    endtask
  endclass

  // ==========================================================================
  // Host read and scrub read of one uncorrectable line together
  // ==========================================================================

  // The walker skips the free extents below the first owned one and takes
  // the lines of its region 0 in order, and each trial steps it by exactly
  // one line. A firmware wait holds every command of the line's subchannel
  // while the scrub read is handed to admission with the host reads of the
  // line in flight, so every read of the line fetches it from the DRAM once
  // the wait ends. The host reads are either queued well ahead of the hand-off
  // or arrive at the port just before it, so that admission may take the two
  // in either order. The last trials plant a correctable fault instead.
  class epm_test_scrub_collide extends epm_errlog_test;
    localparam int TRIALS = 7;
    // Core cycles of the firmware wait, and the limits on the RDs after it.
    // Zero writes queued before the wait are aged when it ends and may issue
    // between the RDs of the line.
    localparam int HOLD = 1200;
    localparam int FIRST_RD_LIMIT = 200;
    localparam int NEXT_RD_LIMIT = 200;
    // Cycles from a request's arrival until it is surely queued
    localparam int QUEUE_DELAY = 100;
    // Cycles allowed from a push until no new command starts on the subchannel
    localparam int STOP_CYCLES = 32;

    function new(input epm_env env);
      super.new(env);
      env.setup.refresh.enable = 1'b0;
    endfunction

    // RDs of a line at the PHY interface since a position of the log
    function void line_reads(input int from, input epm_dline_t dline, ref longint clocks[$]);
      epm_dram_addr_t dram;
      dram = dline_dram(dline);
      clocks.delete();
      for (int index = from; index < events.size(); index++) begin
        if (events[index].sc == int'(dline_sc(dline)) && events[index].cmd.cmd == CMD_RD &&
            at_bank(events[index].cmd, dram) && events[index].cmd.row == dram.row &&
            events[index].cmd.col == dram.col) begin
          clocks.push_back(events[index].clock);
        end
      end
    endfunction

    function int line_writes(input int from, input epm_dline_t dline);
      epm_dram_addr_t dram;
      dram = dline_dram(dline);
      line_writes = 0;
      for (int index = from; index < events.size(); index++) begin
        if (events[index].sc == int'(dline_sc(dline)) && events[index].cmd.cmd == CMD_WR &&
            at_bank(events[index].cmd, dram) && events[index].cmd.row == dram.row &&
            events[index].cmd.col == dram.col) begin
          line_writes++;
        end
      end
    endfunction

    // ACT, RD and WR of a subchannel between two DRAM clocks
    function int commands_between(input int sc, input longint first, input longint last);
      commands_between = 0;
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].clock >= first && events[index].clock < last &&
            events[index].cmd.cmd inside {CMD_ACT, CMD_RD, CMD_WR}) begin
          commands_between++;
        end
      end
    endfunction

    virtual task run();
      epm_host_req writes     [TRIALS];
      epm_dline_t  dlines     [TRIALS];
      epm_burst_t  clean      [TRIALS];
      bit          arrive_late[TRIALS];
      epm_class_e  host_class [TRIALS];
      int          host_reads [TRIALS];
      bit          correctable[TRIALS];
      int          host;
      int          reached;
      int          scrub_captures;
      use_queues();
      host = mem(0);
      env.bring_up();

      arrive_late = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
      host_class  = '{CLASS_LAT, CLASS_BW, CLASS_LAT, CLASS_BW, CLASS_BW, CLASS_LAT, CLASS_BW};
      host_reads  = '{1, 1, 1, 2, 2, 1, 1};
      correctable = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

      // The first writes have region 0 cleared on demand, and their data
      // reach the DRAM before any fault is planted
      for (int k = 0; k < TRIALS; k++) begin
        writes[k] = send(host, OPC_WRITE, CLASS_BW, own_line(0, k));
        dlines[k] = own_dline(host, own_line(0, k));
      end
      foreach (writes[k]) wait_answer(writes[k], 80000);
      foreach (writes[k]) begin
        wait_landed(dlines[k], writes[k].data);
        clean[k] = stored(dlines[k]);
      end
      env.apb.write(REG_SCRUB_RATE, 32'd1024);
      start_watch();

      reached        = 0;
      scrub_captures = 0;
      for (int k = 0; k < TRIALS; k++) begin
        epm_dline_t         dline;
        epm_host_req        reads   [$];
        epm_burst_t         planted;
        longint             held_from;
        longint             held_to;
        longint             clocks  [$];
        realtime            stepped;
        logic        [31:0] info;
        logic        [31:0] status;
        logic        [ 7:0] syndrome;
        int                 start;
        int                 sc;
        int                 base    [COUNTS];
        int                 now     [COUNTS];
        int                 waited;
        bit                 hit;
        string              what;

        dline = dlines[k];
        sc    = int'(dline_sc(dline));
        what  = $sformatf("trial %0d (%s, %0d %s host read%s %s)", k,
                          correctable[k] ? "CE" : "UE", host_reads[k],
                          host_class[k] == CLASS_LAT ? "latency-class" : "bandwidth-class",
                          host_reads[k] > 1 ? "s" : "",
                          arrive_late[k] ? "arriving at the hand-off" : "queued ahead");

        // Fault planted, capture re-armed, status and counters taken
        if (correctable[k]) begin
          plant(dline, 3 + k, SINGLE_CHECK_BIT);
        end else begin
          plant(dline, 3 + k, DOUBLE_CHECK_BIT);
          env.sb.poisoned[dline] = 1'b1;
        end
        planted = stored(dline);
        env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_CE | 32'(1) << IRQ_UE);
        env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);
        read_counts(base);

        // Subchannel held, host reads in flight, then the walker's hand-off
        start     = events.size();
        held_from = dram_now;
        hold_subchannel(sc, HOLD);
        held_to = held_from + longint'(HOLD * SLOTS);
        for (int index = 0; index < host_reads[k]; index++) begin
          reads.push_back(send(host, OPC_READ, host_class[k], own_line(0, k)));
        end
        wait_sent(reads[$]);
        if (!arrive_late[k]) env.wait_cycles(QUEUE_DELAY);
        stepped = $realtime;
        step_walker();
        if (dram_now >= held_to - longint'(QUEUE_DELAY * SLOTS)) begin
          epm_log::error($sformatf("%s: the hand-off was not well ahead of the wait's end", what));
        end
        foreach (reads[index]) wait_answer(reads[index], HOLD + 4000);
        waited = 0;
        do begin
          env.wait_cycles(8);
          waited += 8;
          line_reads(start, dline, clocks);
        end while (clocks.size() < host_reads[k] + 1 && waited < 4000);
        env.wait_cycles(200);

        // Collision point: every host read in flight at the hand-off, no
        // command of the subchannel while it was held, then every RD of the
        // line right after the wait
        line_reads(start, dline, clocks);
        hit = clocks.size() == host_reads[k] + 1 && clocks[0] >= held_to &&
            clocks[0] - held_to <= longint'(FIRST_RD_LIMIT * SLOTS);
        for (int index = 1; index < clocks.size(); index++) begin
          if (clocks[index] - clocks[index-1] > longint'(NEXT_RD_LIMIT * SLOTS)) hit = 1'b0;
        end
        foreach (reads[index]) begin
          if (reads[index].sent >= stepped || answer_time(reads[index]) <= stepped) hit = 1'b0;
        end
        if (commands_between(sc, held_from + longint'(STOP_CYCLES * SLOTS), held_to) != 0) begin
          epm_log::error($sformatf("%s: commands on subchannel %0d during the firmware wait", what,
                                   sc));
        end
        epm_log::info($sformatf("%s: %0d RDs of %s, the first %0d DRAM clocks after the wait",
                                what, clocks.size(), dline_text(dline),
                                clocks.size() != 0 ? clocks[0] - held_to : -1));
        if (hit) begin
          reached++;
        end else begin
          epm_log::error($sformatf(
                         "%s: collision not reached, %0d RDs of the line, expected %0d within %0d cycles of the wait's end and %0d of each other",
                         what, clocks.size(), host_reads[k] + 1, FIRST_RD_LIMIT, NEXT_RD_LIMIT));
        end

        // Every detection counted, the scrub one also on its own
        read_counts(now);
        if (correctable[k]) expect_delta(what, base, now, host_reads[k] + 1, 0, 1, 0);
        else expect_delta(what, base, now, 0, host_reads[k] + 1, 0, 1);
        env.apb.read(REG_INT_STATUS, status);
        if (status[IRQ_CE] != correctable[k] || status[IRQ_UE] != !correctable[k]) begin
          epm_log::error($sformatf("%s: INT_STATUS 0x%02h, expected only the %s bit of the two",
                                   what, status, correctable[k] ? "CE" : "UE"));
        end

        // The capture keeps one of them, with every field but SCRUB fixed
        check_line_capture(what, correctable[k] ? KIND_CE : KIND_UE, dline, info, syndrome);
        if (syndrome != (correctable[k] ? SINGLE_CHECK_BIT[39:32] : DOUBLE_CHECK_BIT[39:32])) begin
          epm_log::error($sformatf("%s: syndrome 0x%02h, expected the planted check bits", what,
                                   syndrome));
        end
        if (info[FIRST_SCRUB]) scrub_captures++;

        // A correctable line is written back once, an uncorrectable one never
        if (correctable[k]) begin
          wait_repaired(dline, clean[k], 4000);
          if (line_writes(start, dline) != 1) begin
            epm_log::error($sformatf("%s: %0d WRs of the line, expected the one write-back", what,
                                     line_writes(start, dline)));
          end
        end else begin
          if (stored(dline) != planted || line_writes(start, dline) != 0) begin
            epm_log::error($sformatf("%s: uncorrectable %s was written (%0d WRs)", what,
                                     dline_text(dline), line_writes(start, dline)));
          end
          plant(dline, 3 + k, DOUBLE_CHECK_BIT);
          env.sb.poisoned.delete(dline);
        end
      end

      epm_log::info($sformatf("collision reached in %0d of %0d trials, %0d captures of the scrub read",
                              reached, TRIALS, scrub_captures));
      if (reached != TRIALS) begin
        epm_log::error($sformatf("collision reached in %0d of %0d trials", reached, TRIALS));
      end
      stop_watch();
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

  // The walker reads region 8 of the first owned extent line by line, one
  // line every INTERVAL cycles. Each trial plants an uncorrectable error in
  // the walker's next line and in a line of the paired subchannel (0 with 1,
  // 2 with 3), and sends a latency-class host read of the second so that
  // both bursts end close together at the PHY interface, the send time
  // steered by the walker's earliest burst ends and the host read's shortest
  // delay. The data path depth of each subchannel is not known, so the
  // detection order is read from the error log: the capture takes the
  // earlier detection, or the lower subchannel's when both are made in one
  // cycle. Over the trials of one pair the capture must therefore be the
  // lower subchannel's exactly when the higher one's burst ends at least T
  // cycles after the lower one's, for one T. A trial whose bursts end T
  // cycles apart, with a trial at T - 1 that captured the higher subchannel,
  // had both detections in one cycle, and the test fails unless enough
  // trials reach that case.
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

    // Subchannel pair, higher burst end less lower burst end, and whether
    // the lower subchannel's detection was captured, per trial
    int             trial_pair [$];
    longint         trial_delta[$];
    bit             trial_lower[$];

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

    // Capture fields of an ECC detection of a line by a host or scrub read
    static function bit captured_is(input logic [31:0] info, input logic [31:0] row_col,
                                    input epm_dline_t dline, input bit scrub);
      epm_dram_addr_t dram;
      dram = dline_dram(dline);
      return info[3] == scrub && info[5:4] == dline_sc(dline) && info[6] == dram.rank &&
          info[10:8] == dram.bg && info[13:12] == dram.bank && row_col[16:0] == dram.row &&
          row_col[29:24] == dram.col;
    endfunction

    // Trials with both detections in one cycle, from the threshold of each
    // subchannel pair. With report set, a capture order that no single
    // threshold explains is an error.
    function int same_cycle_trials(input bit report = 1'b0);
      longint threshold;
      bit     bracketed;
      same_cycle_trials = 0;
      for (int pair = 0; pair < SUBCHANNELS / 2; pair++) begin
        threshold = longint'(INTERVAL);
        foreach (trial_pair[index]) begin
          if (trial_pair[index] == pair && trial_lower[index] && trial_delta[index] < threshold)
            threshold = trial_delta[index];
        end
        bracketed = 1'b0;
        foreach (trial_pair[index]) begin
          if (trial_pair[index] != pair || trial_lower[index]) continue;
          if (trial_delta[index] == threshold - 1) bracketed = 1'b1;
          if (trial_delta[index] >= threshold && report) begin
            epm_log::error($sformatf(
                           "subchannels %0d and %0d: the higher one captured with its burst %0d cycles behind, the lower one captured from %0d",
                           2 * pair, 2 * pair + 1, trial_delta[index], threshold));
          end
        end
        if (report && threshold < longint'(INTERVAL)) begin
          epm_log::info($sformatf(
                        "subchannels %0d and %0d: the lower one is captured from %0d cycles between the burst ends%s",
                        2 * pair, 2 * pair + 1, threshold, bracketed ? "" : ", not bracketed below"));
        end

        // The data paths are equally deep (section 5.2), so bursts that end
        // in one cycle make their detections in one cycle
        if (report && bracketed && threshold != 0) begin
          epm_log::error($sformatf(
                         "subchannels %0d and %0d: detections in one cycle for bursts %0d cycles apart, expected 0",
                         2 * pair, 2 * pair + 1, threshold));
        end
        if (!bracketed) continue;
        foreach (trial_pair[index]) begin
          if (trial_pair[index] == pair && trial_delta[index] == threshold) same_cycle_trials++;
        end
      end
    endfunction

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
      int                 pair;
      epm_dline_t         lower;
      longint             delta;
      logic        [31:0] info;
      logic        [31:0] row_col;
      int                 offsets       [$] = '{0, 1, -1, 2, -2, 3, -3, 4, -4};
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
        // detections counted, no write-back, and one of the two captured
        counter(REG_ERR_CE, ce);
        counter(REG_ERR_UE, ue);
        scrub_counts(scrub_ce, scrub_ue);
        env.apb.read(REG_FIRST_INFO, info);
        env.apb.read(REG_FIRST_RC, row_col);
        pair  = int'(dline_sc(scrub_line)) / 2;
        lower = dline_sc(scrub_line) < dline_sc(host_line) ? scrub_line : host_line;
        delta = dline_sc(scrub_line) < dline_sc(host_line) ? host_end - scrub_end :
            scrub_end - host_end;
        epm_log::info($sformatf(
                      "trial %0d: scrub burst sc %0d ends at %0d, host burst sc %0d at %0d, capture 0x%08h",
                      k, dline_sc(scrub_line), scrub_end, dline_sc(host_line), host_end, info));
        if (ue - base_ue != 2 || scrub_ue - base_scrub_ue != 1 || ce != base_ce ||
            scrub_ce != base_scrub_ce) begin
          epm_log::error($sformatf(
                         "trial %0d: UE +%0d, scrub UE +%0d, CE +%0d, expected +2, +1 and 0",
                         k, ue - base_ue, scrub_ue - base_scrub_ue, ce - base_ce));
        end
        if (stored(scrub_line) != planted) begin
          epm_log::error(
              $sformatf("trial %0d: uncorrectable %s was written back", k, dline_text(scrub_line)));
        end
        if (!info[0] || info[2:1] != 2'd1 || !(captured_is(info, row_col, scrub_line, 1'b1) ||
                                                captured_is(info, row_col, host_line, 1'b0))) begin
          epm_log::error($sformatf(
                         "trial %0d: capture 0x%08h 0x%08h is neither the scrub UE of %s nor the host UE of %s",
                         k, info, row_col, dline_text(scrub_line), dline_text(host_line)));
        end
        trial_pair.push_back(pair);
        trial_delta.push_back(delta);
        trial_lower.push_back(info[5:4] == dline_sc(lower));
        hits = same_cycle_trials();

        // Lines restored for the rest of the run
        plant(scrub_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        plant(host_line, k % BURST_BEATS, DOUBLE_CHECK_BIT);
        env.sb.poisoned.delete(host_line);
      end

      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      hits = same_cycle_trials(1'b1);
      epm_log::info($sformatf("%0d trials, %0d with both detections in one cycle", trials, hits));
      if (hits < HITS_WANTED) begin
        epm_log::error($sformatf("detections in one cycle in %0d of %0d trials, expected %0d", hits,
                                 trials, HITS_WANTED));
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
