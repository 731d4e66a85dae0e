// ============================================================================
// tb_epm_sched.sv  Scheduler, timing tracker and refresh unit test
// ============================================================================

module tb_epm_sched;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_ddr5_ref_cfg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int N = PART_ENTRIES;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint ENTRY_PATIENCE = 4000;
  localparam int RING_BEATS = 4096;
  localparam int RATE_WARMUP = 400;
  localparam int RATE_WINDOW = 8000;
  localparam real READ_TARGET = 80.0;
  localparam real MIX_TARGET = 70.0;
  localparam int MIX_CYCLES = 36000;
  localparam int STORM_CYCLES = 14000;
  localparam int STEER_CYCLES = 5000;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                                   clk;
  logic                                   rst_n;
  epm_timing_t                            timing;
  epm_sched_cfg_t                         sched_cfg;
  epm_refresh_cfg_t                       refresh_cfg;
  logic                                   temp_hot;
  logic                                   drain_writes;

  epm_sched_alloc_t                       alloc;
  logic             [              N-1:0] wr_blocked;
  epm_col_issue_t                         col_issue;
  epm_bank_vec_t                          bank_ready;
  epm_rank_vec_t                          rank_ready;
  epm_ref_req_t                           ref_req;
  logic                                   ref_keep;
  logic                                   ref_done;
  epm_lat_wait_t                          lat_wait;
  epm_fw_issue_t                          fw_issue;
  logic                                   fw_pause;
  logic                                   fw_done;
  logic                                   fw_push;
  epm_fw_cmd_t                            fw_cmd;
  logic             [                4:0] fw_count;
  logic                                   fw_idle;
  epm_sched_cmd_t                         col_cmd;
  epm_sched_cmd_t                         row_cmd;

  epm_phy_slots_t                         phy_cmd;
  epm_phy_beats_t                         phy_wrdata;
  logic             [BEATS_PER_CYCLE-1:0] phy_wrdata_en;
  logic             [BEATS_PER_CYCLE-1:0] phy_rden;
  /* verilator lint_off UNUSEDSIGNAL */
  epm_phy_beats_t                         phy_rddata;
  logic             [BEATS_PER_CYCLE-1:0] phy_rddata_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Design
  // ==========================================================================

  epm_sched u_sched (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_timing      (timing),
      .i_cfg         (sched_cfg),
      .i_drain_writes(drain_writes),
      .i_alloc       (alloc),
      .i_wr_blocked  (wr_blocked),
      .o_col_issue   (col_issue),
      .i_bank        (bank_ready),
      .i_rank        (rank_ready),
      .i_ref_req     (ref_req),
      .i_ref_keep    (ref_keep),
      .o_ref_done    (ref_done),
      .o_lat_wait    (lat_wait),
      .i_fw_issue    (fw_issue),
      .i_fw_pause    (fw_pause),
      .o_fw_done     (fw_done),
      .o_col_cmd     (col_cmd),
      .o_row_cmd     (row_cmd)
  );

  epm_bank_timing u_bank_timing (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_timing (timing),
      .i_cfg    (sched_cfg),
      .i_col_cmd(col_cmd),
      .i_row_cmd(row_cmd),
      .o_bank   (bank_ready),
      .o_rank   (rank_ready)
  );

  epm_refresh u_refresh (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_enable  (1'b1),
      .i_cfg     (refresh_cfg),
      .i_timing  (timing),
      .i_temp_hot(temp_hot),
      .o_ref_req (ref_req),
      .o_ref_keep(ref_keep),
      .i_ref_done(ref_done),
      .i_lat_wait(lat_wait),
      .i_fw_push (fw_push),
      .i_fw_cmd  (fw_cmd),
      .o_fw_count(fw_count),
      .o_fw_issue(fw_issue),
      .o_fw_pause(fw_pause),
      .i_fw_done (fw_done),
      .o_fw_idle (fw_idle)
  );

  // ==========================================================================
  // DDR5 device model
  // ==========================================================================

  epm_ddr5_model #(
      .NAME             ("sc0"),
      .POSTPONE_LIMIT_AB(REF_POSTPONE_AB),
      .POSTPONE_LIMIT_SB(REF_POSTPONE_SB)
  ) u_model (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd         (phy_cmd),
      .i_wrdata      (phy_wrdata),
      .i_wrdata_en   (phy_wrdata_en),
      .i_rden        (phy_rden),
      .o_rddata      (phy_rddata),
      .o_rddata_valid(phy_rddata_valid),
      .i_timing      (timing),
      .i_refresh     (refresh_cfg),
      .i_temp_hot    (temp_hot)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    bit             queued;
    bit             held;
    epm_dram_addr_t dram;
    bit             lat;
    longint         alloc_cycle;
    longint         seq;
    longint         free_at;
    bit             probe;
  } entry_t;

  typedef struct {
    epm_cmd_e cmd;
    bit       rank;
    int       mr_addr;
    int       mr_data;
    int       min_gap;
  } fw_expect_t;

  // Time: edges seen, the device model's cycle number
  longint      cycle;
  longint      seq_next;

  // Tracker stand-in
  entry_t      rd_entry       [         N];
  entry_t      wr_entry       [         N];

  // Traffic knobs
  int          p_alloc;
  int          p_write;
  int          p_lat;
  int          ranks_used;
  int          rows_per_bank;
  int          cols_used;
  bit          rate_mode;
  bit          storm_mode;
  longint      storm_end;
  int          free_min;
  int          free_max;
  bit          trickle_mode;
  bit          order_mode;
  longint      order_from;

  // Addresses of latency-class reads to allocate next, ahead of the traffic
  epm_dram_addr_t forced[$];

  // Bandwidth-class probes to allocate next, and their waits to the column
  // command
  typedef struct {
    epm_dram_addr_t dram;
    bit             is_write;
  } probe_t;

  probe_t      probes[$];
  bit          next_probe;
  longint      probe_samples[$];
  int          probe_aged_peak;
  bit          probe_drain;

  // Writes on the rank of a latency-class read between its ACT and its RD
  bit          hold_on;
  longint      hold_act_at;
  int          hold_writes;
  longint      hold_gaps[$];

  // Traffic to one row per bank group, from bank group stream_bg up
  bit          stream_mode;
  int          stream_bg;
  int          stream_groups;
  int          stream_depth;

  // Reads and writes to eight lines of each rank, kept at most turn_depth
  // in flight
  bit          turn_mode;
  int          turn_depth;

  // Last RD of the subchannel, in DRAM clocks, for tRTW across ranks
  longint      last_rd_clock;
  bit          last_rd_rank;
  int          turn_rank_pairs;

  // Traffic to bank index 0 of both ranks only
  bit          index_mode;

  // Latency-class waits, allocate to column command
  bit          lat_on;
  longint      lat_samples[$];

  // Recent commands, printed for a slow latency-class read with +trace_lat
  typedef struct {
    longint       at;
    epm_phy_cmd_t cmd;
    bit           urgent;
    bit           drain;
  } trace_t;

  bit          trace_lat;
  trace_t      trace[$];
  longint      idle_wait;

  // PHY stand-in beat plans
  bit          wr_beat        [RING_BEATS];
  bit          rd_beat        [RING_BEATS];

  // Firmware
  fw_expect_t  fw_expect      [         $];
  epm_fw_cmd_t fw_to_push     [         $];
  int          fw_gap_pending;
  longint      fw_last_cycle;
  int          fw_checked;

  // Refresh: debt in DRAM clocks times the rate, per rank and bank index
  longint      debt           [     RANKS] [BANKS_PER_BG];
  longint      debt_peak;
  int          refresh_count;
  int          urgent_count;

  // Same-bank refreshes while latency-class reads hold bank index 0
  bit          steer_on;
  int          steer_other;
  int          steer_other_urgent;
  int          steer_held;
  int          steer_cycles;

  // Page model: each bank's open row and timeout T, kept from the commands
  // as the specification gives them, with the history of T by cycle
  typedef struct {
    longint at;
    int     raw;
  } page_step_t;

  bit          page_open      [BANKS];
  int          page_row       [BANKS];
  int          page_raw       [BANKS];
  bit          page_used      [BANKS];
  longint      page_last      [BANKS];
  bit          page_reopen    [BANKS];
  int          page_reopen_row[BANKS];
  page_step_t  page_steps     [BANKS] [$];
  bit          page_exact;
  int          page_checked;
  int          page_kept;
  int          page_timer;
  int          page_timer_exact;
  int          page_halved;
  int          page_grown;

  // Column rate measurement
  longint      rate_cols;
  longint      rate_writes;
  bit          rate_on;

  // Scenario counts, each of which must be seen
  longint      seen_drain;
  longint      seen_cancel;
  longint      seen_hot;
  longint      seen_blocked;
  longint      seen_forward;
  bit          last_drain;
  bit          last_hot;
  bit          last_request;

  // Statistics
  longint      worst_lat;
  longint      worst_other;
  longint      count_alloc;
  longint      count_col;
  longint      count_lat;
  longint      count_act;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic string addr_text(input epm_dram_addr_t dram);
    return $sformatf("r%0d bg%0d b%0d row 0x%05h col %0d", dram.rank, dram.bg, dram.bank, dram.row,
                     dram.col);
  endfunction

  function automatic epm_dram_addr_t cmd_addr(input epm_phy_cmd_t cmd);
    epm_dram_addr_t dram;
    dram.rank = cmd.rank;
    dram.bg   = cmd.bg;
    dram.bank = cmd.bank;
    dram.row  = cmd.row;
    dram.col  = cmd.col;
    return dram;
  endfunction

  function automatic bit same_line(input epm_dram_addr_t first, input epm_dram_addr_t second);
    return first == second;
  endfunction

  function automatic bit write_pending(input epm_dram_addr_t dram);
    for (int e = 0; e < N; e++) begin
      if (wr_entry[e].queued && same_line(wr_entry[e].dram, dram)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic epm_dram_addr_t random_addr();
    epm_dram_addr_t dram;
    if (stream_mode) begin
      dram.rank = 1'b0;
      dram.bg   = BG_W'(stream_bg + int'($urandom_range(stream_groups - 1)));
      dram.bank = '0;
      dram.row  = ROW_W'(16'h100 + dram.bg);
      dram.col  = COL_W'($urandom_range(COL_W'('1)));
      return dram;
    end
    if (turn_mode) begin
      dram      = '0;
      dram.rank = 1'($urandom_range(1));
      dram.bg   = BG_W'($urandom_range(BANK_GROUPS - 1));
      dram.row  = ROW_W'(16'h40);
      dram.col  = COL_W'(dram.bg);
      return dram;
    end
    if (rate_mode) begin
      dram.rank = 1'b0;
      dram.bg   = BG_W'(seq_next % BANK_GROUPS);
      dram.bank = '0;
      dram.row  = ROW_W'(16'h100 + dram.bg);
      dram.col  = order_mode ? COL_W'(seq_next / BANK_GROUPS) : COL_W'($urandom_range(COL_W'('1)));
      return dram;
    end
    dram.rank = (ranks_used > 1) ? 1'($urandom_range(1)) : 1'b0;
    dram.bg   = BG_W'($urandom_range(BANK_GROUPS - 1));
    dram.bank = BANK_W'($urandom_range(BANKS_PER_BG - 1));
    dram.row  = ROW_W'($urandom_range(rows_per_bank - 1) * 97 + 5);
    dram.col  = COL_W'($urandom_range(cols_used - 1));
    if (index_mode) dram.bank = '0;
    return dram;
  endfunction

  function automatic void fail(input string text);
    $fatal(1, "cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Observation of the commands of this cycle
  // ==========================================================================

  function automatic void trace_add();
    trace_t item;
    item.at     = cycle;
    item.urgent = ref_req.urgent;
    item.drain  = u_sched.write_mode;
    if (row_cmd.valid) begin
      item.cmd = row_cmd.cmd;
      trace.push_back(item);
    end
    if (col_cmd.valid) begin
      item.cmd = col_cmd.cmd;
      trace.push_back(item);
    end
    while (trace.size() != 0 && trace[0].at + 600 < cycle) void'(trace.pop_front());
  endfunction

  // Commands to the slow read's bank, its rank's refreshes and its bank
  // group's column commands, from its allocate on
  function automatic void trace_slow(input entry_t entry);
    $display("slow latency read: %0d cycles, %s, allocated at %0d, issued at %0d",
             cycle - entry.alloc_cycle, addr_text(entry.dram), entry.alloc_cycle, cycle);
    foreach (trace[index]) begin
      epm_phy_cmd_t cmd;
      cmd = trace[index].cmd;
      if (trace[index].at < entry.alloc_cycle - 40 || cmd.rank != entry.dram.rank) continue;
      if ((cmd.bg == entry.dram.bg && cmd.bank == entry.dram.bank) ||
          (cmd.cmd inside {CMD_REFAB, CMD_PREAB, CMD_REFSB, CMD_PRESB}) ||
          (!(cmd.cmd inside {CMD_RD, CMD_WR}) && trace[index].at + 40 >= cycle) ||
          (cmd.cmd == CMD_WR && trace[index].at + 24 >= cycle)) begin
        $display("  %0d %s bg%0d b%0d row 0x%05h%s%s", trace[index].at, cmd.cmd.name(), cmd.bg,
                 cmd.bank, cmd.row, trace[index].urgent ? " urgent" : "",
                 trace[index].drain ? " drain" : "");
      end
    end
  endfunction

  function automatic void check_column();
    entry_t         entry;
    epm_dram_addr_t dram;
    longint         clock;
    if (!col_cmd.valid) return;
    if (!col_issue.valid || col_issue.index != col_cmd.index ||
        col_issue.is_write != col_cmd.is_write) begin
      fail("column issue does not match the column command");
    end
    if (col_cmd.cmd.cmd != (col_cmd.is_write ? CMD_WR : CMD_RD)) begin
      fail($sformatf(
           "column command %s for a %s entry",
           col_cmd.cmd.cmd.name(),
           col_cmd.is_write ? "write" : "read"
           ));
    end
    entry = col_cmd.is_write ? wr_entry[col_cmd.index] : rd_entry[col_cmd.index];
    dram  = cmd_addr(col_cmd.cmd);

    // tRTW holds a WR after a RD of either rank
    clock = longint'(SLOTS) * cycle + longint'(col_cmd.slot);
    if (col_cmd.is_write && last_rd_clock >= 0) begin
      if (clock - last_rd_clock < longint'(timing.t_rtw)) begin
        fail($sformatf("WR to rank %0d %0d clocks after a RD, tRTW %0d", col_cmd.cmd.rank,
                       clock - last_rd_clock, timing.t_rtw));
      end
      if (col_cmd.cmd.rank != last_rd_rank && clock - last_rd_clock < 40) turn_rank_pairs++;
    end
    if (!col_cmd.is_write) begin
      last_rd_clock = clock;
      last_rd_rank  = col_cmd.cmd.rank;
    end
    if (!entry.queued) begin
      fail($sformatf(
           "%s entry %0d issued but not queued (issued twice or never allocated)",
           col_cmd.is_write ? "write" : "read",
           col_cmd.index
           ));
    end
    if (!same_line(entry.dram, dram)) begin
      fail($sformatf(
           "entry %0d issued to %s, allocated for %s",
           col_cmd.index,
           addr_text(
               dram
           ),
           addr_text(
               entry.dram
           )
           ));
    end

    // Same-line order: a write goes after every older access to its line
    if (col_cmd.is_write) begin
      for (int e = 0; e < N; e++) begin
        if (rd_entry[e].queued && same_line(
                rd_entry[e].dram, dram
            ) && rd_entry[e].seq < entry.seq) begin
          fail($sformatf("write %0d to %s passed older read %0d", col_cmd.index, addr_text(dram), e
               ));
        end
        if (wr_entry[e].queued && same_line(
                wr_entry[e].dram, dram
            ) && wr_entry[e].seq < entry.seq) begin
          fail($sformatf("write %0d to %s passed older write %0d", col_cmd.index, addr_text(dram), e
               ));
        end
      end
    end

    // First come first served among writes that are all ready
    if (order_mode && col_cmd.is_write && cycle >= order_from) begin
      for (int e = 0; e < N; e++) begin
        if (wr_entry[e].queued && wr_entry[e].seq < entry.seq) begin
          fail($sformatf("write %0d issued ahead of older ready write %0d", col_cmd.index, e));
        end
      end
    end
    if (entry.probe) probe_samples.push_back(cycle - entry.alloc_cycle);
    if (hold_on && entry.lat && !col_cmd.is_write && hold_act_at >= 0) begin
      hold_gaps.push_back(cycle - hold_act_at);
      hold_act_at = -1;
    end
    if (lat_on && entry.lat && !col_cmd.is_write) begin
      lat_samples.push_back(cycle - entry.alloc_cycle);
      if (trace_lat && cycle - entry.alloc_cycle > idle_wait + 60) trace_slow(entry);
    end
    if (rate_on && col_cmd.is_write) rate_writes++;

    entry.queued  = 1'b0;
    entry.free_at = cycle + longint'($urandom_range(free_max, free_min));
    if (col_cmd.is_write) wr_entry[col_cmd.index] = entry;
    else rd_entry[col_cmd.index] = entry;
    count_col++;
    if (rate_on) rate_cols++;
  endfunction

  // A refresh that is not urgent must find no latency-class read waiting on
  // its banks that was queued before this cycle.
  function automatic void check_refresh();
    bit same_bank;
    if (!row_cmd.valid || !(row_cmd.cmd.cmd inside {CMD_REFSB, CMD_REFAB})) return;
    if (fw_done) return;
    if (!ref_done) fail("refresh command without refresh done");
    refresh_count++;
    if (ref_req.urgent) begin
      urgent_count++;
      return;
    end
    same_bank = (row_cmd.cmd.cmd == CMD_REFSB);
    for (int e = 0; e < N; e++) begin
      if (rd_entry[e].queued && rd_entry[e].lat && rd_entry[e].alloc_cycle < cycle &&
          rd_entry[e].dram.rank == row_cmd.cmd.rank &&
          (!same_bank || rd_entry[e].dram.bank == row_cmd.cmd.bank)) begin
        fail($sformatf(
             "%s r%0d b%0d, not urgent, while latency read %0d to %s waits",
             row_cmd.cmd.cmd.name(),
             row_cmd.cmd.rank,
             row_cmd.cmd.bank,
             e,
             addr_text(
                 rd_entry[e].dram
             )
             ));
      end
    end
  endfunction

  function automatic void settle_debt();
    int limit;
    if (row_cmd.valid && row_cmd.cmd.cmd == CMD_REFSB) begin
      debt[row_cmd.cmd.rank][row_cmd.cmd.bank] -= longint'(refresh_cfg.t_refi);
    end
    if (row_cmd.valid && row_cmd.cmd.cmd == CMD_REFAB) begin
      for (int i = 0; i < BANKS_PER_BG; i++) begin
        debt[row_cmd.cmd.rank][i] -= longint'(refresh_cfg.t_refi);
      end
    end
    if (!refresh_cfg.enable) begin
      for (int r = 0; r < RANKS; r++) for (int i = 0; i < BANKS_PER_BG; i++) debt[r][i] = 0;
      return;
    end

    // One window of slack for the flag taking effect at a window end, one
    // for a credit being earned at the end of its window
    limit = int'(refresh_cfg.postpone_max) + 2;
    for (int r = 0; r < RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_BG; i++) begin
        debt[r][i] += longint'(SLOTS) * (temp_hot ? 2 : 1);
        if (debt[r][i] > debt_peak) debt_peak = debt[r][i];
        if (debt[r][i] > longint'(limit) * longint'(refresh_cfg.t_refi)) begin
          fail($sformatf(
               "r%0d index %0d refresh debt %0d clocks, more than %0d windows",
               r,
               i,
               debt[r][i],
               limit
               ));
        end
      end
    end
  endfunction

  function automatic void check_firmware();
    fw_expect_t wanted;
    bit         is_fw;
    if (!row_cmd.valid) return;

    // Refresh closes banks with PREab too, so the source is read from the
    // scheduler's own refresh-or-firmware pick.
    is_fw = (row_cmd.cmd.cmd inside {CMD_MRW, CMD_MPC, CMD_PREAB, CMD_REFAB}) &&
        u_sched.special_cand.from_fw;
    if (row_cmd.cmd.cmd inside {CMD_MRW, CMD_MPC} && !is_fw) begin
      fail("MRW or MPC issued without a firmware command");
    end
    if (!is_fw) return;
    if (fw_expect.size() == 0)
      fail($sformatf("firmware command %s not pushed", row_cmd.cmd.cmd.name()));
    wanted = fw_expect[0];
    if (cycle - fw_last_cycle < longint'(wanted.min_gap)) begin
      fail($sformatf(
           "%s %0d cycles after the previous firmware command, WAIT %0d",
           row_cmd.cmd.cmd.name(),
           cycle - fw_last_cycle,
           wanted.min_gap
           ));
    end
    if (row_cmd.cmd.rank != wanted.rank) fail("firmware command on the wrong rank");

    // A PREab may close the rank ahead of MRW, MPC or REFab
    if (row_cmd.cmd.cmd == CMD_PREAB && wanted.cmd != CMD_PREAB) return;
    if (row_cmd.cmd.cmd != wanted.cmd) begin
      fail($sformatf(
           "firmware order: %s issued, %s expected", row_cmd.cmd.cmd.name(), wanted.cmd.name()));
    end
    if (row_cmd.cmd.cmd inside {CMD_MRW, CMD_MPC} &&
        (int'(row_cmd.cmd.mr_addr) != wanted.mr_addr || int'(row_cmd.cmd.mr_data) != wanted.mr_data))
    begin
      fail("firmware MRW or MPC fields changed");
    end
    if (!fw_done) fail("firmware command without firmware done");
    void'(fw_expect.pop_front());
    fw_last_cycle = cycle;
    fw_checked++;
  endfunction

  // Host commands must stop once the pause has been seen for two cycles.
  bit pause_seen;

  function automatic void check_pause();
    if (pause_seen && fw_pause) begin
      if (col_cmd.valid) fail("column command during a firmware pause");
      if (row_cmd.valid && row_cmd.cmd.cmd == CMD_ACT) fail("ACT during a firmware pause");
    end
    pause_seen = fw_pause;
  endfunction

  // ==========================================================================
  // Page model
  // ==========================================================================

  function automatic int bank_index(input epm_phy_cmd_t cmd);
    return int'({cmd.rank, cmd.bg, cmd.bank});
  endfunction

  function automatic int page_limit(input int raw);
    if (!sched_cfg.page_adaptive) return int'(sched_cfg.page_max);
    if (raw < int'(sched_cfg.page_min)) return int'(sched_cfg.page_min);
    if (raw > int'(sched_cfg.page_max)) return int'(sched_cfg.page_max);
    return raw;
  endfunction

  function automatic void page_set(input int b, input int raw);
    page_step_t step;
    page_raw[b] = raw;
    step.at     = cycle;
    step.raw    = raw;
    page_steps[b].push_back(step);
    while (page_steps[b].size() > 1 && page_steps[b][1].at + 8 < cycle) begin
      void'(page_steps[b].pop_front());
    end
  endfunction

  function automatic void page_grow(input int b);
    int timeout;
    timeout = page_limit(page_raw[b]);
    page_set(b, (timeout >= int'(sched_cfg.page_max) / 2) ? int'(sched_cfg.page_max) :
             2 * timeout + 1);
    page_grown++;
  endfunction

  function automatic void page_halve(input int b);
    int timeout;
    timeout = page_limit(page_raw[b]);
    page_set(b, (timeout / 2 <= int'(sched_cfg.page_min)) ? int'(sched_cfg.page_min) :
             timeout / 2);
    page_halved++;
  endfunction

  // T as the commands issued up to a cycle left it
  function automatic int page_at(input int b, input longint at);
    int raw;
    raw = 0;
    foreach (page_steps[b][index]) if (page_steps[b][index].at <= at) raw = page_steps[b][index].raw;
    return page_limit(raw);
  endfunction

  function automatic bit bank_busy(input int b);
    for (int e = 0; e < N; e++) begin
      if (rd_entry[e].queued && int'({rd_entry[e].dram.rank, rd_entry[e].dram.bg,
                                      rd_entry[e].dram.bank}) == b) begin
        return 1'b1;
      end
      if (wr_entry[e].queued && int'({wr_entry[e].dram.rank, wr_entry[e].dram.bg,
                                      wr_entry[e].dram.bank}) == b) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit page_queued(input int b, input int row, input bit same_row,
                                     input longint entered_by, input int skip_index,
                                     input bit skip_write);
    epm_dram_addr_t dram;
    for (int e = 0; e < N; e++) begin
      for (int kind = 0; kind < 2; kind++) begin
        entry_t entry;
        entry = kind ? wr_entry[e] : rd_entry[e];
        if (!entry.queued || entry.alloc_cycle > entered_by) continue;
        if (e == skip_index && kind == int'(skip_write)) continue;
        dram = entry.dram;
        if (int'({dram.rank, dram.bg, dram.bank}) != b) continue;
        if ((int'(dram.row) == row) == same_row) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The auto-precharge bit of every RD and WR follows the row rule of the
  // specification, and T moves as its table gives.
  function automatic void page_column();
    int b;
    int row;
    bit shared;
    bit missed;
    bit keep;
    if (!col_cmd.valid) return;
    b      = bank_index(col_cmd.cmd);
    row    = int'(col_cmd.cmd.row);
    shared = page_queued(b, row, 1'b1, cycle - 1, int'(col_cmd.index), col_cmd.is_write);
    missed = page_queued(b, row, 1'b0, cycle - 3, -1, 1'b0);
    keep   = shared || (page_at(b, cycle - 4) > int'(sched_cfg.page_min) && !missed);
    if (col_cmd.cmd.ap == keep) begin
      fail($sformatf(
           "%s to %s %s auto-precharge: queued hit %0d, queued miss %0d, T %0d, PAGE_MIN %0d",
           col_cmd.cmd.cmd.name(),
           addr_text(
               cmd_addr(col_cmd.cmd)
           ),
           col_cmd.cmd.ap ? "with" : "without",
           shared,
           missed,
           page_at(
               b, cycle - 4
           ),
           sched_cfg.page_min
           ));
    end
    page_checked++;
    if (!col_cmd.cmd.ap && !shared) page_kept++;
    if (page_used[b]) page_grow(b);
    page_used[b] = 1'b1;
    page_last[b] = cycle;
    if (col_cmd.cmd.ap) begin
      page_open[b]       = 1'b0;
      page_reopen[b]     = 1'b1;
      page_reopen_row[b] = row;
    end
  endfunction

  // A PREab or PREsb forgets the row of a bank it closes
  function automatic void page_close(input int b);
    if (page_open[b]) page_reopen[b] = 1'b0;
    page_open[b] = 1'b0;
  endfunction

  function automatic void page_row_cmd();
    int b;
    int timeout;
    if (!row_cmd.valid) return;
    b = bank_index(row_cmd.cmd);
    case (row_cmd.cmd.cmd)
      CMD_ACT: begin
        if (page_reopen[b] && page_reopen_row[b] == int'(row_cmd.cmd.row)) page_grow(b);
        page_reopen[b] = 1'b0;
        page_used[b]   = 1'b0;
        page_last[b]   = cycle;
        page_open[b]   = 1'b1;
        page_row[b]    = int'(row_cmd.cmd.row);
      end
      CMD_PRE: begin
        timeout = page_limit(page_raw[b]);
        if (page_open[b] && cycle - page_last[b] <= longint'(timeout)) begin
          page_halve(b);
          page_reopen[b] = 1'b0;
        end else if (page_open[b]) begin
          page_reopen[b]     = 1'b1;
          page_reopen_row[b] = page_row[b];
          page_timer++;
          // With lone requests nothing else takes the row slot, so the timer's
          // PRE comes exactly T + 5 cycles after the bank's last command.
          if (page_exact && !bank_busy(b)) begin
            if (cycle - page_last[b] != longint'(timeout) + 5) begin
              fail($sformatf("page timer PRE %0d cycles after the last command, T %0d",
                             cycle - page_last[b], timeout));
            end
            page_timer_exact++;
          end
        end
        page_open[b] = 1'b0;
      end
      CMD_PREAB: begin
        for (int i = 0; i < BANKS / RANKS; i++) page_close(int'(row_cmd.cmd.rank) * BANKS / RANKS + i);
      end
      CMD_PRESB: begin
        for (int g = 0; g < BANK_GROUPS; g++) begin
          page_close(int'({row_cmd.cmd.rank, BG_W'(g), row_cmd.cmd.bank}));
        end
      end
      default: ;
    endcase
  endfunction

  // A row that no request hits must be closed by the timer in time
  function automatic void page_late();
    if (!page_exact) return;
    for (int b = 0; b < BANKS; b++) begin
      if (page_open[b] && !bank_busy(b) &&
          cycle - page_last[b] > longint'(page_limit(page_raw[b])) + 5) begin
        fail($sformatf("bank %0d still open %0d cycles after its last command, T %0d", b,
                       cycle - page_last[b], page_limit(page_raw[b])));
      end
    end
  endfunction

  // ==========================================================================
  // PHY stand-in
  // ==========================================================================

  // Commands of cycle t go out at DRAM clock 4(t+1)+slot, with write data and
  // read enables on the beats that CWL and CL give.
  function automatic void plan_beats(input epm_sched_cmd_t cmd);
    longint clock;
    longint first;
    if (!cmd.valid || !(cmd.cmd.cmd inside {CMD_RD, CMD_WR})) return;
    clock = longint'(SLOTS) * (cycle + 1) + longint'(cmd.slot);
    first = 2 * (clock + ((cmd.cmd.cmd == CMD_WR) ? longint'(timing.cwl) : longint'(timing.cl)));
    for (longint beat = first; beat < first + BURST_BEATS; beat++) begin
      if (cmd.cmd.cmd == CMD_WR) wr_beat[beat%RING_BEATS] = 1'b1;
      else rd_beat[beat%RING_BEATS] = 1'b1;
    end
  endfunction

  function automatic epm_phy_slots_t pack_slots();
    epm_phy_slots_t slots;
    slots = '0;
    if (col_cmd.valid) slots[col_cmd.slot] = col_cmd.cmd;
    if (row_cmd.valid) begin
      if (col_cmd.valid && (row_cmd.slot == col_cmd.slot || row_cmd.slot == col_cmd.slot + 1 ||
                            (epm_cmd_two_slot(
              row_cmd.cmd.cmd
          ) && row_cmd.slot + 1 == col_cmd.slot))) begin
        fail("row and column commands overlap in the slots");
      end
      slots[row_cmd.slot] = row_cmd.cmd;
    end
    return slots;
  endfunction

  // ==========================================================================
  // Tracker stand-in
  // ==========================================================================

  function automatic void release_entries();
    for (int e = 0; e < N; e++) begin
      if (rd_entry[e].held && !rd_entry[e].queued && cycle >= rd_entry[e].free_at) begin
        rd_entry[e].held = 1'b0;
      end
      if (wr_entry[e].held && !wr_entry[e].queued && cycle >= wr_entry[e].free_at) begin
        wr_entry[e].held = 1'b0;
      end
    end
  endfunction

  function automatic epm_sched_alloc_t next_alloc();
    epm_sched_alloc_t next;
    int               free_list[$];
    bit               is_write;
    int               index;
    next       = '0;
    next_probe = 1'b0;
    if (probes.size() != 0) begin
      for (int e = 0; e < N; e++) begin
        if (probes[0].is_write ? !wr_entry[e].held : !rd_entry[e].held) free_list.push_back(e);
      end
      if (free_list.size() == 0) return next;
      next.valid    = 1'b1;
      next.is_write = probes[0].is_write;
      next.index    = ENTRY_W'(free_list[0]);
      next.dram     = probes[0].dram;
      next.cls      = CLASS_BW;
      next_probe    = 1'b1;
      void'(probes.pop_front());
      return next;
    end
    if (forced.size() != 0) begin
      for (int e = 0; e < N; e++) begin
        if (!rd_entry[e].held) free_list.push_back(e);
      end
      if (free_list.size() == 0) return next;
      next.valid = 1'b1;
      next.index = ENTRY_W'(free_list[0]);
      next.dram  = forced.pop_front();
      next.cls   = CLASS_LAT;
      return next;
    end
    if (int'($urandom_range(99)) >= p_alloc) return next;
    if (stream_mode && queued_count() >= stream_depth) return next;
    if (turn_mode && queued_count() >= turn_depth) return next;
    is_write = (!rate_mode || order_mode) && (int'($urandom_range(99)) < p_write);

    // A few writes to the other rank, below the watermark, while reads run
    // at the full column rate
    if (rate_mode && trickle_mode && queued_writes() < 6 && $urandom_range(19) == 0) begin
      for (int e = 0; e < N; e++) begin
        if (!wr_entry[e].held) free_list.push_back(e);
      end
      if (free_list.size() == 0) return next;
      next.valid    = 1'b1;
      next.is_write = 1'b1;
      next.index    = ENTRY_W'(free_list[0]);
      next.dram     = random_addr();
      next.dram.rank = 1'b1;
      next.cls      = CLASS_BW;
      return next;
    end
    for (int e = 0; e < N; e++) begin
      if (is_write ? !wr_entry[e].held : !rd_entry[e].held) free_list.push_back(e);
    end
    if (free_list.size() == 0) return next;
    index = free_list[$urandom_range(free_list.size()-1)];
    next.valid = 1'b1;
    next.is_write = is_write;
    next.index = ENTRY_W'(index);
    next.dram = random_addr();
    next.cls = (!is_write && (storm_mode || int'($urandom_range(99)) < p_lat)) ? CLASS_LAT :
        CLASS_BW;
    if (storm_mode) next.dram.rank = 1'b0;

    // A read of a line with a write still queued is served by forwarding
    if (!is_write && write_pending(next.dram)) begin
      next.valid = 1'b0;
      seen_forward++;
    end
    return next;
  endfunction

  function automatic void record_alloc(input epm_sched_alloc_t next);
    entry_t entry;
    if (!next.valid) return;
    entry.queued      = 1'b1;
    entry.held        = 1'b1;
    entry.dram        = next.dram;
    entry.lat         = (next.cls == CLASS_LAT);
    entry.alloc_cycle = cycle + 1;
    entry.seq         = seq_next++;
    entry.free_at     = 0;
    entry.probe       = next_probe;
    if (next.is_write) wr_entry[next.index] = entry;
    else rd_entry[next.index] = entry;
    count_alloc++;
    if (entry.lat) count_lat++;
  endfunction

  // Registered like the tracker's: covers every write allocated so far
  function automatic logic [N-1:0] blocked_writes();
    logic [N-1:0] blocked;
    blocked = '0;
    for (int w = 0; w < N; w++) begin
      if (!wr_entry[w].queued) continue;
      for (int e = 0; e < N; e++) begin
        if (rd_entry[e].queued && rd_entry[e].seq < wr_entry[w].seq && same_line(
                rd_entry[e].dram, wr_entry[w].dram
            )) begin
          blocked[w] = 1'b1;
        end
        if (wr_entry[e].queued && wr_entry[e].seq < wr_entry[w].seq && same_line(
                wr_entry[e].dram, wr_entry[w].dram
            )) begin
          blocked[w] = 1'b1;
        end
      end
    end
    return blocked;
  endfunction

  // Latency-class reads go ahead of everything, so a latency storm may hold
  // other entries back. Their wait counts from the end of the storm.
  function automatic longint waited(input entry_t entry);
    if (entry.lat) return cycle - entry.alloc_cycle;
    if (storm_mode) return 0;
    return cycle - ((entry.alloc_cycle > storm_end) ? entry.alloc_cycle : storm_end);
  endfunction

  function automatic void check_patience();
    for (int e = 0; e < N; e++) begin
      if (rd_entry[e].queued && rd_entry[e].lat && waited(rd_entry[e]) > worst_lat) begin
        worst_lat = waited(rd_entry[e]);
      end
      if (rd_entry[e].queued && !rd_entry[e].lat && waited(rd_entry[e]) > worst_other) begin
        worst_other = waited(rd_entry[e]);
      end
      if (wr_entry[e].queued && waited(wr_entry[e]) > worst_other)
        worst_other = waited(wr_entry[e]);
      if (rd_entry[e].queued && waited(rd_entry[e]) > ENTRY_PATIENCE) begin
        fail($sformatf(
             "read %0d to %s waited %0d cycles", e, addr_text(rd_entry[e].dram), waited(rd_entry[e])
             ));
      end
      if (wr_entry[e].queued && waited(wr_entry[e]) > ENTRY_PATIENCE) begin
        fail(
            $sformatf(
            "write %0d to %s waited %0d cycles", e, addr_text(wr_entry[e].dram), waited(wr_entry[e])
            ));
      end
    end
  endfunction

  function automatic int queued_writes();
    int count;
    count = 0;
    for (int e = 0; e < N; e++) count += int'(wr_entry[e].queued);
    return count;
  endfunction

  // The ACT of the latency-class read goes to bank 0 of bank group 0, rank 0.
  // A write picked before the ACT showed may still issue in the next cycle.
  function automatic void hold_watch();
    if (!hold_on) return;
    if (col_cmd.valid && col_cmd.cmd.cmd == CMD_WR && col_cmd.cmd.rank == 1'b0 &&
        hold_act_at >= 0 && cycle > hold_act_at + 1) begin
      hold_writes++;
    end
    if (row_cmd.valid && row_cmd.cmd.cmd == CMD_ACT && row_cmd.cmd.rank == 1'b0 &&
        row_cmd.cmd.bg == '0 && row_cmd.cmd.bank == '0) begin
      hold_act_at = cycle;
    end
  endfunction

  // Aged entries and drains seen while a probe waits
  function automatic void probe_watch();
    bit waiting;
    int aged;
    waiting = 1'b0;
    for (int e = 0; e < N; e++) begin
      waiting = waiting || (rd_entry[e].queued && rd_entry[e].probe) ||
          (wr_entry[e].queued && wr_entry[e].probe);
    end
    if (!waiting) return;
    aged = $countones(u_sched.rd_valid & u_sched.rd_aged) +
        $countones(u_sched.wr_valid & u_sched.wr_aged);
    if (aged > probe_aged_peak) probe_aged_peak = aged;
    if (drain_writes) probe_drain = 1'b1;
  endfunction

  function automatic int queued_count();
    int count;
    count = 0;
    for (int e = 0; e < N; e++) count += int'(rd_entry[e].queued) + int'(wr_entry[e].queued);
    return count;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk) begin
    epm_sched_alloc_t next;
    if (rst_n) begin
      if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
      if (!$isunknown(col_cmd.valid) && !$isunknown(row_cmd.valid)) begin
        if (trace_lat) trace_add();
        page_column();
        page_row_cmd();
        page_late();
        check_column();
        check_refresh();
        check_firmware();
        check_pause();
        settle_debt();
        probe_watch();
        hold_watch();
        if (u_sched.write_mode && !last_drain) seen_drain++;
        if (temp_hot != last_hot) seen_hot++;
        if (last_request && !ref_req.valid && !ref_done && refresh_cfg.enable) seen_cancel++;
        if (wr_blocked != '0) seen_blocked++;
        last_drain   = u_sched.write_mode;
        last_hot     = temp_hot;
        last_request = ref_req.valid && !ref_done;
        if (row_cmd.valid && row_cmd.cmd.cmd == CMD_ACT) count_act++;
        if (steer_on) begin
          steer_cycles++;
          if (lat_wait[0] && lat_wait[BANKS_PER_BG]) steer_held++;
          if (row_cmd.valid && row_cmd.cmd.cmd == CMD_REFSB && row_cmd.cmd.bank != '0) begin
            steer_other++;
            if (ref_req.urgent) steer_other_urgent++;
          end
        end
      end else begin
        fail("scheduler output unknown");
      end
      plan_beats(col_cmd);
      phy_cmd <= pack_slots();
      release_entries();
      check_patience();

      next = next_alloc();
      record_alloc(next);
      alloc      <= next;
      wr_blocked <= blocked_writes();

      fw_push    <= 1'b0;
      if (fw_to_push.size() != 0 && int'(fw_count) < FWQ_DEPTH - 1 && !fw_push) begin
        fw_push <= 1'b1;
        fw_cmd  <= fw_to_push.pop_front();
      end
    end else begin
      phy_cmd    <= '0;
      alloc      <= '0;
      wr_blocked <= '0;
      fw_push    <= 1'b0;
      fw_cmd     <= '0;
    end

    // Beats of the next cycle
    for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
      longint beat;
      beat = longint'(BEATS_PER_CYCLE) * (cycle + 1) + longint'(lane);
      phy_wrdata_en[lane] <= wr_beat[beat%RING_BEATS];
      phy_rden[lane]      <= rd_beat[beat%RING_BEATS];
      phy_wrdata[lane]    <= BEAT_W'(beat);
      wr_beat[beat%RING_BEATS] = 1'b0;
      rd_beat[beat%RING_BEATS] = 1'b0;
    end

    if (cycle > WATCHDOG_CYCLES) fail("watchdog: test did not finish");
    cycle++;
  end

  // ==========================================================================
  // Firmware sequences
  // ==========================================================================

  task automatic fw_queue_cmd(input epm_fw_op_e op, input bit rank, input int address,
                              input int data, input int wait_cycles);
    epm_fw_cmd_t cmd;
    fw_expect_t  wanted;
    cmd             = '0;
    cmd.op          = op;
    cmd.rank        = rank;
    cmd.mr_addr     = MR_ADDR_W'(address);
    cmd.mr_data     = MR_DATA_W'(data);
    cmd.wait_cycles = 12'(wait_cycles);
    fw_to_push.push_back(cmd);
    if (op == FW_WAIT) begin
      fw_gap_pending += wait_cycles;
      return;
    end
    wanted.rank    = rank;
    wanted.mr_addr = address;
    wanted.mr_data = data;
    wanted.min_gap = fw_gap_pending;
    case (op)
      FW_MRW:   wanted.cmd = CMD_MRW;
      FW_MPC:   wanted.cmd = CMD_MPC;
      FW_PREAB: wanted.cmd = CMD_PREAB;
      default:  wanted.cmd = CMD_REFAB;
    endcase
    fw_expect.push_back(wanted);
    fw_gap_pending = 0;
  endtask

  task automatic fw_sequence(input bit rank);
    fw_queue_cmd(FW_PREAB, rank, 0, 0, 0);
    fw_queue_cmd(FW_WAIT, rank, 0, 0, 40);
    fw_queue_cmd(FW_MRW, rank, 8'h0D, 8'h5A, 0);
    fw_queue_cmd(FW_MPC, !rank, 0, 8'h0F, 0);
    fw_queue_cmd(FW_WAIT, rank, 0, 0, 12);
    fw_queue_cmd(FW_REFAB, rank, 0, 0, 0);
    fw_queue_cmd(FW_MRW, !rank, 8'h02, 8'hA5, 0);
  endtask

  task automatic wait_fw_idle();
    int guard;
    guard = 0;
    while (fw_to_push.size() != 0 || fw_expect.size() != 0 || !fw_idle) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) fail("firmware queue did not finish");
    end
    if (fw_count != '0) fail("firmware count not zero when idle");
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic drain_traffic();
    int guard;
    p_alloc = 0;
    guard   = 0;
    while (queued_count() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) fail("queues did not drain");
    end
  endtask

  task automatic set_refresh(input bit enable, input bit same_bank);
    @(posedge clk);
    refresh_cfg        <= ref_refresh(same_bank);
    refresh_cfg.enable <= enable;
  endtask

  task automatic mixed_traffic(input int cycles, input int lat_percent);
    for (int step = 0; step < cycles; step += 500) begin
      // Alternate read-heavy and write bursts across the watermarks
      p_alloc = 40 + int'($urandom_range(55));
      p_write = ((step / 500) % 4 == 1) ? 85 : 25;
      p_lat   = lat_percent;
      if ($urandom_range(9) == 0) temp_hot <= !temp_hot;
      drain_writes <= ($urandom_range(7) == 0);
      repeat (500) @(posedge clk);
    end
    drain_writes <= 1'b0;
  endtask

  task automatic refresh_storm(input int cycles);
    int urgent_before;
    urgent_before = urgent_count;
    storm_mode    = 1'b1;
    p_alloc       = 90;
    p_write       = 0;
    rows_per_bank = 2;
    repeat (cycles) @(posedge clk);
    storm_mode    = 1'b0;
    storm_end     = cycle;
    rows_per_bank = 4;
    $display("refresh storm: %0d urgent refreshes", urgent_count - urgent_before);
    if (urgent_count == urgent_before) fail("latency-class storm never made a refresh urgent");
  endtask

  // Latency-class reads to bank index 0 of both ranks, topped up every
  // cycle, keep that index waited on. The same-bank refreshes of the other
  // three indices must then go ahead before they turn urgent, at least one
  // round per rank, while index 0 is postponed.
  function automatic int steer_waiting(input bit rank);
    int count;
    count = 0;
    for (int e = 0; e < N; e++) begin
      count += int'(rd_entry[e].queued && rd_entry[e].lat && rd_entry[e].dram.rank == rank &&
                    rd_entry[e].dram.bank == '0);
    end
    foreach (forced[index]) count += int'(forced[index].rank == rank);
    return count;
  endfunction

  task automatic refresh_steering();
    epm_dram_addr_t dram;
    drain_traffic();
    set_refresh(1'b0, 1'b1);
    repeat (20) @(posedge clk);
    set_refresh(1'b1, 1'b1);
    steer_other        = 0;
    steer_other_urgent = 0;
    steer_held         = 0;
    steer_cycles       = 0;
    steer_on           = 1'b1;
    for (int step = 0; step < STEER_CYCLES; step++) begin
      for (int r = 0; r < RANKS; r++) begin
        if (steer_waiting(1'(r)) < 2) begin
          dram      = random_addr();
          dram.rank = 1'(r);
          dram.bank = '0;
          forced.push_back(dram);
        end
      end
      @(posedge clk);
    end
    steer_on = 1'b0;
    while (forced.size() != 0) @(posedge clk);
    drain_traffic();
    $display("refresh steering: %0d REFsb to indices 1 to 3 (%0d urgent), index 0 waited on in %0d of %0d cycles",
             steer_other, steer_other_urgent, steer_held, steer_cycles);
    if (steer_held < steer_cycles * 9 / 10) fail("latency-class reads did not hold bank index 0");
    if (steer_other < RANKS * (BANKS_PER_BG - 1)) begin
      fail("same-bank refreshes of the free indices did not go");
    end
    if (steer_other_urgent != 0) fail("a free index was refreshed only once urgent");
  endtask

  // Reads and writes, half each, to eight lines of each rank. A WR often
  // follows a RD of the other rank closely, where tRTW must hold.
  task automatic rank_turnaround(input int cycles);
    int pairs_before;
    drain_traffic();
    pairs_before = turn_rank_pairs;
    turn_mode    = 1'b1;
    turn_depth   = 32;
    p_alloc      = 100;
    p_write      = 50;
    p_lat        = 0;
    repeat (cycles) @(posedge clk);
    drain_traffic();
    turn_mode = 1'b0;
    $display("rank turnaround: %0d WR within 40 clocks of a RD of the other rank, tRTW %0d",
             turn_rank_pairs - pairs_before, timing.t_rtw);
    if (turn_rank_pairs == pairs_before) fail("no WR followed a RD of the other rank closely");
  endtask

  // With the reference set tFAW equals four tRRD_S and never binds, so this
  // set stretches tFAW and the bank-group gaps and runs one rank of misses.
  task automatic stretched_timing(input int cycles);
    @(posedge clk);
    timing.t_faw   <= 8'd48;
    timing.t_ccd_l <= 8'd16;
    timing.t_rtrs  <= 8'd4;
    timing.t_rrd_l <= 8'd14;
    repeat (4) @(posedge clk);
    ranks_used    = 1;
    rows_per_bank = 8;
    for (int step = 0; step < cycles; step += 500) begin
      p_alloc = 70 + int'($urandom_range(30));
      p_write = ((step / 500) % 3 == 2) ? 60 : 10;
      p_lat   = 5;
      repeat (500) @(posedge clk);
    end
    drain_traffic();
    ranks_used    = 2;
    rows_per_bank = 4;
    @(posedge clk);
    timing <= ref_timing();
    repeat (4) @(posedge clk);
  endtask

  // Entries are held for their data transfer as the tracker holds them.
  // The top-level tests measure the same targets on the whole controller.
  task automatic measure_mix(input string name, input int write_percent, output real percent);
    real rate;
    rows_per_bank = 64;
    cols_used     = 64;
    p_alloc       = 100;
    p_write       = write_percent;
    p_lat         = 0;
    free_min      = 24;
    free_max      = 36;
    repeat (RATE_WARMUP) @(posedge clk);
    rate_cols = 0;
    rate_on   = 1'b1;
    repeat (RATE_WINDOW) @(posedge clk);
    rate_on = 1'b0;
    rate    = real'(rate_cols) / real'(RATE_WINDOW);
    percent = 200.0 * rate;
    $display("column rate on %s: %0d in %0d cycles, %.3f a cycle, %.1f%% of peak", name, rate_cols,
             RATE_WINDOW, rate, percent);
    drain_traffic();
    rows_per_bank = 4;
    cols_used     = 8;
    free_min      = 8;
    free_max      = 60;
  endtask

  task automatic measure_rate();
    real rate;
    rate_mode = 1'b1;
    p_alloc   = 100;
    free_min  = 2;
    free_max  = 4;
    repeat (RATE_WARMUP) @(posedge clk);
    rate_cols = 0;
    rate_on   = 1'b1;
    repeat (RATE_WINDOW) @(posedge clk);
    rate_on = 1'b0;
    rate    = real'(rate_cols) / real'(RATE_WINDOW);
    $display("column rate on row hits to eight bank groups: %0d in %0d cycles, %.3f a cycle",
             rate_cols, RATE_WINDOW, rate);
    if (rate_cols < RATE_WINDOW / 2 - 1) fail("one column command every two cycles not sustained");
    drain_traffic();
    rate_mode = 1'b0;
    free_min  = 8;
    free_max  = 60;
  endtask

  // Writes to eight bank groups, every one a row hit once the rows are open,
  // must issue oldest first.
  task automatic write_order();
    rate_mode  = 1'b1;
    order_mode = 1'b1;
    p_alloc    = 100;
    p_write    = 100;
    free_min   = 2;
    free_max   = 4;
    order_from = cycle + 300;
    rate_on    = 1'b1;
    rate_cols  = 0;
    repeat (2000) @(posedge clk);
    rate_on = 1'b0;
    $display("write order: %0d writes issued oldest first", rate_cols);
    if (rate_cols < 800) fail("writes to open rows did not run at the column rate");
    drain_traffic();
    order_mode = 1'b0;
    rate_mode  = 1'b0;
    free_min   = 8;
    free_max   = 60;
  endtask

  // Reads at the full column rate leave no cycle for a write below the
  // watermark and its age cap, whatever the write queue offers.
  task automatic write_trickle();
    @(posedge clk);
    sched_cfg.wr_age_cap <= 12'hFFF;
    rate_mode    = 1'b1;
    trickle_mode = 1'b1;
    p_alloc      = 100;
    free_min     = 2;
    free_max     = 4;
    repeat (RATE_WARMUP) @(posedge clk);
    rate_cols   = 0;
    rate_writes = 0;
    rate_on     = 1'b1;
    repeat (800) @(posedge clk);
    rate_on = 1'b0;
    $display("write trickle: %0d reads and %0d writes in 800 cycles, %0d writes queued",
             rate_cols - rate_writes, rate_writes, queued_writes());
    if (queued_writes() == 0) fail("no write queued during the trickle");
    if (rate_writes != 0) fail("a write went while reads were ready every cycle");
    if (rate_cols < 399) fail("reads did not run at the column rate beside queued writes");
    trickle_mode = 1'b0;
    drain_traffic();
    rate_mode = 1'b0;
    free_min  = 8;
    free_max  = 60;
    @(posedge clk);
    sched_cfg.wr_age_cap <= RST_WR_AGE_CAP;
  endtask

  // Timing sets whose same-group gaps end at the edge of the pick history
  // (four core cycles, 16 DRAM clocks) and on either side of it. Each set is
  // written with the channel idle, and traffic starts in the same cycle.
  task automatic history_edge();
    ranks_used    = 1;
    rows_per_bank = 2;
    cols_used     = 64;
    for (int gap = 11; gap <= 21; gap++) begin
      drain_traffic();
      repeat (200) @(posedge clk);
      timing            <= ref_timing();
      timing.t_ccd_l    <= 8'(gap);
      timing.t_ccd_l_wr <= 8'(gap + 4);
      timing.t_rrd_l    <= 8'(gap);
      timing.t_rrd_s    <= 8'(gap - 3);
      timing.t_faw      <= 8'(4 * gap);
      timing.t_wtr_l    <= 8'(gap - 8);
      timing.t_rtw      <= 8'(gap + 2);
      timing.t_rtrs     <= 8'(gap % 4);
      p_alloc = 100;
      p_write = (gap % 2 == 0) ? 30 : 60;
      p_lat   = 5;
      repeat (700) @(posedge clk);
    end
    drain_traffic();
    repeat (200) @(posedge clk);
    timing        <= ref_timing();
    ranks_used    = 2;
    rows_per_bank = 4;
    cols_used     = 8;
    p_lat         = 0;
    repeat (4) @(posedge clk);
    $display("history edge: tCCD_L and tRRD_L from 11 to 21 clocks checked by the model");
  endtask

  // A row miss behind a stream of row hits to its bank waits for its age
  // cap and then for the row change. The bound is the specification's, with
  // one cycle added for the PHY interface register.
  function automatic int age_bound();
    int clocks;
    clocks = int'(timing.t_ras);
    if (int'(timing.t_rtp) > clocks) clocks = int'(timing.t_rtp);
    if (int'(timing.cwl) + 8 + int'(timing.t_wr) > clocks) begin
      clocks = int'(timing.cwl) + 8 + int'(timing.t_wr);
    end
    clocks += int'(timing.t_rp) + int'(timing.t_rcd) + int'(timing.t_faw);
    return (clocks + SLOTS - 1) / SLOTS + 24;
  endfunction

  task automatic age_cap(input string name, input bit probe_write);
    int     cap;
    longint worst;
    probe_t probe;
    drain_traffic();
    repeat (100) @(posedge clk);
    // Only the probe's kind has a cap within reach, so the stream never ages
    cap = 128;
    sched_cfg.rd_age_cap <= probe_write ? 12'hFFF : 12'(cap);
    sched_cfg.wr_age_cap <= probe_write ? 12'(cap) : 12'hFFF;
    stream_mode     = 1'b1;
    stream_bg       = 0;
    stream_groups   = 1;
    stream_depth    = 16;
    p_alloc         = 100;
    p_write         = probe_write ? 0 : 100;
    p_lat           = 0;
    free_min        = 2;
    free_max        = 4;
    probe_aged_peak = 0;
    probe_drain     = 1'b0;
    probe_samples.delete();
    repeat (300) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      probe.dram      = '0;
      probe.dram.row  = ROW_W'(17'h1000 + k);
      probe.dram.col  = COL_W'(k);
      probe.is_write  = probe_write;
      probes.push_back(probe);
      while (probe_samples.size() <= k) @(posedge clk);
      repeat (int'($urandom_range(40, 10))) @(posedge clk);
    end
    stream_mode = 1'b0;
    drain_traffic();
    free_min = 8;
    free_max = 60;
    @(posedge clk);
    sched_cfg.rd_age_cap <= RST_RD_AGE_CAP;
    sched_cfg.wr_age_cap <= RST_WR_AGE_CAP;
    worst = 0;
    foreach (probe_samples[k]) if (probe_samples[k] > worst) worst = probe_samples[k];
    $display("age cap, %s: worst %0d cycles from the cap to the column command, bound %0d",
             name, worst + 1 - cap, age_bound() + dir_bound());
    if (probe_drain) fail("a Release drain ran while an age-cap probe waited");
    if (probe_aged_peak > 1) fail("entries other than the probe aged while it waited");
    if (worst + 1 - cap > age_bound() + dir_bound()) begin
      fail("aged row miss over the specification's bound");
    end
  endtask

  // A row miss behind a row-hit stream of its own kind whose entries age
  // too. The hits that age after the miss must stop at its claim, so its wait
  // from aging to the column command stays within (A + 1) * (T_AGE + T_DIR),
  // where A counts the requests that aged before it and were still queued.
  task automatic aged_stream(input string name, input bit is_write);
    int     cap;
    int     bound;
    int     worst_margin;
    int     older;
    int     waits[$];
    longint aged_at;
    probe_t probe;
    drain_traffic();
    repeat (100) @(posedge clk);
    cap = 24;
    sched_cfg.rd_age_cap <= is_write ? 12'hFFF : 12'(cap);
    sched_cfg.wr_age_cap <= is_write ? 12'(cap) : 12'hFFF;
    stream_mode     = 1'b1;
    stream_bg       = 0;
    stream_groups   = 1;
    stream_depth    = 16;
    p_alloc         = 100;
    p_write         = is_write ? 100 : 0;
    p_lat           = 0;
    free_min        = 2;
    free_max        = 4;
    probe_drain     = 1'b0;
    worst_margin    = 1 << 30;
    probe_samples.delete();
    repeat (300) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      int index;
      probe.dram     = '0;
      probe.dram.row = ROW_W'(17'h1400 + k);
      probe.dram.col = COL_W'(k);
      probe.is_write = is_write;
      probes.push_back(probe);
      while (probes.size() != 0) @(posedge clk);
      @(posedge clk);
      index = -1;
      for (int e = 0; e < N; e++) begin
        entry_t entry;
        entry = is_write ? wr_entry[e] : rd_entry[e];
        if (entry.queued && entry.probe) index = e;
      end
      if (index < 0) fail("aged-stream probe not queued");
      aged_at = (is_write ? wr_entry[index].alloc_cycle : rd_entry[index].alloc_cycle) + cap;
      while (cycle < aged_at) @(posedge clk);
      older = 0;
      for (int e = 0; e < N; e++) begin
        if (!is_write && rd_entry[e].queued && !rd_entry[e].probe &&
            rd_entry[e].alloc_cycle + cap < aged_at) begin
          older++;
        end
        if (is_write && wr_entry[e].queued && !wr_entry[e].probe &&
            wr_entry[e].alloc_cycle + cap < aged_at) begin
          older++;
        end
      end
      while (probe_samples.size() <= k) @(posedge clk);
      waits.push_back(int'(probe_samples[k]) + 1 - cap);
      bound = (older + 1) * (age_bound() + dir_bound());
      if (bound - waits[k] < worst_margin) worst_margin = bound - waits[k];
      $display("aged stream, %s: probe %0d waited %0d cycles after aging, %0d aged before it, bound %0d",
               name, k, waits[k], older, bound);
      if (waits[k] > bound) fail("aged miss behind aging hits over the specification's bound");
      repeat (int'($urandom_range(40, 10))) @(posedge clk);
    end
    stream_mode = 1'b0;
    drain_traffic();
    free_min = 8;
    free_max = 60;
    @(posedge clk);
    sched_cfg.rd_age_cap <= RST_RD_AGE_CAP;
    sched_cfg.wr_age_cap <= RST_WR_AGE_CAP;
    if (probe_drain) fail("a Release drain ran while an aged-stream probe waited");
  endtask

  // Latency-class reads to a closed bank of a rank whose open rows take a
  // stream of writes. Writes stop on the rank from the read's ACT, so the RD
  // follows the ACT after tRCD and not after a write-to-read turnaround.
  task automatic lat_write_hold();
    epm_dram_addr_t dram;
    longint         worst;
    int             bound;
    drain_traffic();
    repeat (100) @(posedge clk);
    stream_mode   = 1'b1;
    stream_bg     = 1;
    stream_groups = BANK_GROUPS - 1;
    stream_depth  = 20;
    p_alloc       = 100;
    p_write       = 100;
    p_lat         = 0;
    free_min      = 2;
    free_max      = 4;
    hold_writes   = 0;
    hold_act_at   = -1;
    hold_gaps.delete();
    repeat (300) @(posedge clk);
    hold_on = 1'b1;
    for (int k = 0; k < 16; k++) begin
      dram     = '0;
      dram.row = ROW_W'(17'h1800 + k);
      dram.col = COL_W'(k);
      forced.push_back(dram);
      while (hold_gaps.size() <= k) @(posedge clk);
      repeat (int'($urandom_range(30, 8))) @(posedge clk);
    end
    hold_on     = 1'b0;
    stream_mode = 1'b0;
    drain_traffic();
    free_min = 8;
    free_max = 60;
    worst    = 0;
    foreach (hold_gaps[k]) if (hold_gaps[k] > worst) worst = hold_gaps[k];
    bound = (int'(timing.t_rcd) + SLOTS - 1) / SLOTS + 5;
    $display("write hold: %0d latency-class reads, ACT to RD at most %0d cycles (bound %0d), %0d writes between",
             hold_gaps.size(), worst, bound, hold_writes);
    if (hold_writes != 0) fail("writes issued on the rank between a latency-class ACT and its RD");
    if (worst > bound) fail("latency-class RD later than tRCD after its ACT beside a write stream");
  endtask

  // Lone requests to one bank, each sent a gap after the previous one
  // issued. With rows alternating every request, each one misses.
  task automatic page_stream(input int count, input int gap, input bit alternate,
                             input bit is_write, output int acts);
    probe_t probe;
    int     act_before;
    act_before = count_act;
    probe_samples.delete();
    for (int k = 0; k < count; k++) begin
      probe.dram      = '0;
      probe.dram.bg   = BG_W'(2);
      probe.dram.bank = BANK_W'(1);
      probe.dram.row  = ROW_W'((alternate && k % 2 == 1) ? 17'h2A1 : 17'h2A0);
      probe.dram.col  = COL_W'(k);
      probe.is_write  = is_write;
      probes.push_back(probe);
      while (probe_samples.size() <= k) @(posedge clk);
      repeat (gap) @(posedge clk);
    end
    repeat (300) @(posedge clk);
    acts = count_act - act_before;
  endtask

  task automatic page_config(input bit adaptive, input int page_min, input int page_max);
    @(posedge clk);
    sched_cfg.page_adaptive <= adaptive;
    sched_cfg.page_min      <= 8'(page_min);
    sched_cfg.page_max      <= 8'(page_max);
    repeat (4) @(posedge clk);
  endtask

  // Serial row-hit streams must learn to keep their row, rows that each
  // request misses must go back to auto-precharge, and with ADAPTIVE at 0
  // PAGE_MAX decides alone. The page model checks every RD, WR and timer PRE.
  task automatic page_policy();
    int acts;
    int kept_before;
    int timer_before;
    drain_traffic();
    set_refresh(1'b0, 1'b1);
    repeat (200) @(posedge clk);
    page_config(1'b1, 8, 64);
    page_exact = 1'b1;

    kept_before  = page_kept;
    timer_before = page_timer_exact;
    page_stream(24, 30, 1'b0, 1'b0, acts);
    $display("page, serial reads to one row: %0d ACT for 24 reads, %0d kept open, %0d timer PRE",
             acts, page_kept - kept_before, page_timer_exact - timer_before);
    if (acts > 4) fail("a serial read stream to one row did not learn to keep it open");
    if (page_timer_exact == timer_before) fail("the page timer never closed a kept row");

    page_stream(16, 30, 1'b0, 1'b1, acts);
    $display("page, serial writes to one row: %0d ACT for 16 writes", acts);
    if (acts > 2) fail("a serial write stream to a kept row lost it");

    kept_before = page_kept;
    page_stream(16, 8, 1'b1, 1'b0, acts);
    $display("page, reads to alternating rows: %0d ACT for 16 reads, %0d kept open, T now %0d",
             acts, page_kept - kept_before, page_limit(page_raw[int'({1'b0, BG_W'(2), BANK_W'(1)})]));
    if (page_limit(page_raw[int'({1'b0, BG_W'(2), BANK_W'(1)})]) != 8) begin
      fail("misses did not bring T down to PAGE_MIN");
    end

    page_config(1'b0, 8, 24);
    kept_before  = page_kept;
    timer_before = page_timer_exact;
    page_stream(8, 60, 1'b1, 1'b0, acts);
    $display("page, ADAPTIVE 0 and PAGE_MAX 24: %0d kept open, %0d timer PRE",
             page_kept - kept_before, page_timer_exact - timer_before);
    if (page_kept == kept_before) fail("ADAPTIVE 0 with PAGE_MAX above PAGE_MIN kept no row open");

    page_config(1'b0, 8, 100);
    for (int k = 0; k < 6; k++) begin
      probe_t probe;
      probe.dram      = '0;
      probe.dram.bg   = BG_W'(2);
      probe.dram.bank = BANK_W'(1);
      probe.is_write  = 1'b0;
      probe.dram.row  = ROW_W'(17'h2A0 + 2 * k);
      probe.dram.col  = COL_W'(k);
      probes.push_back(probe);
      probe.dram.row  = ROW_W'(17'h2A1 + 2 * k);
      probes.push_back(probe);
      repeat (250) @(posedge clk);
    end
    $display("page, pairs with PAGE_MAX 100: %0d timer PRE checked", page_timer_exact);

    // Lone reads to two banks, the lower bank number first, so that the
    // second bank's timer falls due a few cycles after the first one's PRE
    timer_before = page_timer_exact;
    for (int gap = 0; gap < 9; gap++) begin
      probe_t probe;
      probe.dram      = '0;
      probe.dram.bg   = BG_W'(0);
      probe.dram.bank = BANK_W'(3);
      probe.dram.row  = ROW_W'(17'h2C0 + gap);
      probe.dram.col  = COL_W'(gap);
      probe.is_write  = 1'b0;
      probes.push_back(probe);
      repeat (gap) @(posedge clk);
      probe.dram.bg   = BG_W'(5);
      probe.dram.bank = BANK_W'(2);
      probes.push_back(probe);
      repeat (250) @(posedge clk);
    end
    $display("page, lone reads to two banks: %0d timer PRE checked",
             page_timer_exact - timer_before);
    if (page_timer_exact - timer_before != 18) fail("two banks' timer PREs were not all checked");

    page_config(1'b0, 16, 16);
    kept_before = page_kept;
    page_stream(8, 30, 1'b0, 1'b0, acts);
    $display("page, ADAPTIVE 0 and PAGE_MAX equal to PAGE_MIN: %0d kept open, %0d ACT", page_kept -
             kept_before, acts);
    if (page_kept != kept_before) fail("a lone request kept its row with PAGE_MAX at PAGE_MIN");

    page_exact = 1'b0;
    page_config(1'b1, int'(RST_PAGE_MIN), int'(RST_PAGE_MAX));
  endtask

  // Idle wait of a latency-class read to a closed bank, allocate to RD

  task automatic idle_latency();
    longint worst;
    epm_dram_addr_t dram;
    drain_traffic();
    repeat (200) @(posedge clk);
    worst = 0;
    for (int k = 0; k < 8; k++) begin
      dram      = '0;
      dram.rank = 1'(k % 2);
      dram.bg   = BG_W'(k);
      dram.bank = BANK_W'(k / 2);
      dram.row  = ROW_W'(17'h1F00 + k);
      lat_samples.delete();
      lat_on = 1'b1;
      forced.push_back(dram);
      repeat (100) @(posedge clk);
      lat_on = 1'b0;
      if (lat_samples.size() != 1) fail("idle latency-class read did not issue");
      if (lat_samples[0] > worst) worst = lat_samples[0];
    end
    idle_wait = worst;
    $display("latency class, idle: %0d cycles from allocate to RD", idle_wait);
  endtask

  // Latency-class reads among saturating two-to-one traffic with refresh
  // running. The bounds are the specification's, over the idle wait.
  bit latency_missed;

  function automatic void latency_judge(input string name);
    longint sorted[$];
    longint p999;
    longint worst;
    int     index;
    sorted = lat_samples;
    sorted.sort();
    if (sorted.size() < 1000) fail($sformatf("%0d latency-class samples", sorted.size()));
    index = (sorted.size() * 999 + 999) / 1000 - 1;
    p999  = sorted[index] - idle_wait;
    worst = sorted[sorted.size()-1] - idle_wait;
    $display("latency class, %s: %0d reads, 99.9th percentile %0d and worst %0d cycles over idle",
             name, sorted.size(), p999, worst);
    if (p999 > 80 || worst > 200) begin
      $display("latency class, %s: over the specification's bounds of 80 and 200 cycles", name);
      latency_missed = 1'b1;
    end
  endfunction

  // Saturating two-to-one traffic with refresh restarted in the given mode,
  // then latency-class sampling from the end of the warm-up
  task automatic latency_traffic_start(input bit same_bank, input bit hot, input bit one_index,
                                       input int lat_percent);
    set_refresh(1'b0, same_bank);
    repeat (20) @(posedge clk);
    set_refresh(1'b1, same_bank);
    temp_hot      <= hot;
    index_mode    = one_index;
    rows_per_bank = 64;
    cols_used     = 64;
    p_alloc       = 100;
    p_write       = 33;
    p_lat         = lat_percent;
    free_min      = 24;
    free_max      = 36;
    repeat (RATE_WARMUP) @(posedge clk);
    lat_samples.delete();
    lat_on = 1'b1;
  endtask

  task automatic latency_traffic_stop(input string name);
    lat_on = 1'b0;
    latency_judge(name);
    p_lat = 0;
    drain_traffic();
    index_mode    = 1'b0;
    temp_hot      <= 1'b0;
    rows_per_bank = 4;
    cols_used     = 8;
    free_min      = 8;
    free_max      = 60;
  endtask

  task automatic loaded_latency(input string name, input bit same_bank, input bit hot,
                                input int cycles);
    latency_traffic_start(same_bank, hot, 1'b0, 15);
    repeat (cycles) @(posedge clk);
    latency_traffic_stop(name);
  endtask

  // All traffic goes to bank index 0 of both ranks with same-bank refresh at
  // the doubled rate, so REFsb of that index often starts just before a
  // latency-class read arrives. One latency-class read is kept in flight,
  // the share of one subchannel when a host keeps four in flight across
  // four, among saturating two-to-one bandwidth traffic.
  function automatic int lat_in_flight();
    int count;
    count = forced.size();
    for (int e = 0; e < N; e++) count += int'(rd_entry[e].queued && rd_entry[e].lat);
    return count;
  endfunction

  task automatic index_latency(input string name, input int cycles);
    latency_traffic_start(1'b1, 1'b1, 1'b1, 0);
    repeat (cycles) begin
      if (lat_in_flight() == 0) forced.push_back(random_addr());
      @(posedge clk);
    end
    while (forced.size() != 0) @(posedge clk);
    latency_traffic_stop(name);
  endtask

`include "tb_epm_sched_aged.svh"

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int  seed;
    real percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_lat = $test$plusargs("trace_lat");
    void'($urandom(seed));

    cycle          = 0;
    seq_next       = 0;
    p_alloc        = 0;
    p_write        = 0;
    p_lat          = 0;
    ranks_used     = 2;
    rows_per_bank  = 4;
    cols_used      = 8;
    rate_mode      = 1'b0;
    storm_mode     = 1'b0;
    storm_end      = 0;
    worst_lat      = 0;
    worst_other    = 0;
    free_min       = 8;
    free_max       = 60;
    fw_gap_pending = 0;
    fw_last_cycle  = 0;
    fw_checked     = 0;
    refresh_count  = 0;
    urgent_count   = 0;
    seen_drain     = 0;
    seen_cancel    = 0;
    seen_hot       = 0;
    seen_blocked   = 0;
    seen_forward   = 0;
    last_drain     = 1'b0;
    last_hot       = 1'b0;
    last_request   = 1'b0;
    debt_peak      = 0;
    rate_on        = 1'b0;
    rate_cols      = 0;
    count_alloc    = 0;
    count_col      = 0;
    count_lat      = 0;
    count_act      = 0;
    pause_seen     = 1'b0;
    trickle_mode   = 1'b0;
    order_mode     = 1'b0;
    order_from     = 0;
    lat_on         = 1'b0;
    rate_writes    = 0;
    idle_wait      = 0;
    latency_missed = 1'b0;
    steer_on       = 1'b0;
    stream_mode    = 1'b0;
    stream_bg      = 0;
    stream_groups  = 1;
    stream_depth   = N;
    turn_mode      = 1'b0;
    index_mode     = 1'b0;
    turn_depth     = N;
    last_rd_clock  = -1;
    last_rd_rank   = 1'b0;
    turn_rank_pairs = 0;
    next_probe     = 1'b0;
    probe_aged_peak = 0;
    probe_drain    = 1'b0;
    hold_on        = 1'b0;
    hold_act_at    = -1;
    hold_writes    = 0;
    for (int e = 0; e < N; e++) begin
      rd_entry[e] = '{default: 0};
      wr_entry[e] = '{default: 0};
    end
    for (int beat = 0; beat < RING_BEATS; beat++) begin
      wr_beat[beat] = 1'b0;
      rd_beat[beat] = 1'b0;
    end
    for (int r = 0; r < RANKS; r++) for (int i = 0; i < BANKS_PER_BG; i++) debt[r][i] = 0;
    for (int b = 0; b < BANKS; b++) begin
      page_open[b]   = 1'b0;
      page_row[b]    = 0;
      page_raw[b]    = 0;
      page_used[b]   = 1'b0;
      page_last[b]   = 0;
      page_reopen[b] = 1'b0;
    end
    page_exact       = 1'b0;
    page_checked     = 0;
    page_kept        = 0;
    page_timer       = 0;
    page_timer_exact = 0;
    page_halved      = 0;
    page_grown       = 0;

    timing                  = ref_timing();
    refresh_cfg             = ref_refresh(1'b1);
    refresh_cfg.enable      = 1'b0;
    sched_cfg.wr_high       = RST_WR_HIGH;
    sched_cfg.wr_low        = RST_WR_LOW;
    sched_cfg.rd_age_cap    = RST_RD_AGE_CAP;
    sched_cfg.wr_age_cap    = RST_WR_AGE_CAP;
    sched_cfg.page_min      = RST_PAGE_MIN;
    sched_cfg.page_max      = RST_PAGE_MAX;
    sched_cfg.page_adaptive = 1'b1;
    temp_hot                = 1'b0;
    drain_writes            = 1'b0;
    rst_n                   = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Latency class under load, run on its own, in every refresh mode or in
    // the same-bank modes alone with +same_bank_only
    if ($test$plusargs("latency")) begin
      idle_latency();
      loaded_latency("same-bank refresh", 1'b1, 1'b0, 80000);
      loaded_latency("same-bank refresh, temperature flag", 1'b1, 1'b1, 80000);
      if (!$test$plusargs("same_bank_only")) begin
        loaded_latency("all-bank refresh", 1'b0, 1'b0, 80000);
        loaded_latency("all-bank refresh, temperature flag", 1'b0, 1'b1, 80000);
      end
      if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
      if (latency_missed) fail("latency class over the specification's bounds");
      $display("TEST PASSED");
      $finish;
    end

    // WR after a RD of the other rank, run on its own
    if ($test$plusargs("rank_turnaround")) begin
      rank_turnaround(4000);
      if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
      $display("TEST PASSED");
      $finish;
    end

    // Latency class with traffic on one bank index and the temperature flag
    if ($test$plusargs("hot_index")) begin
      idle_latency();
      index_latency("bank index 0, same-bank refresh, temperature flag", 48000);
      if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
      if (latency_missed) fail("latency class over the specification's bounds");
      $display("TEST PASSED");
      $finish;
    end

    // Aged-request corner cases, run on their own
    if (aged_case_mode()) begin
      aged_cases();
      $display("TEST PASSED");
      $finish;
    end

    // Issue order among ready writes, and writes held while reads are ready
    write_order();
    write_trickle();

    // Bandwidth targets with refresh off and with each refresh mode running,
    // run on their own
    if ($test$plusargs("bandwidth")) begin
      measure_mix("random reads, refresh off", 0, percent);
      measure_mix("two-to-one mix, refresh off", 33, percent);
      set_refresh(1'b1, 1'b0);
      measure_mix("random reads, all-bank refresh", 0, percent);
      measure_mix("two-to-one mix, all-bank refresh", 33, percent);
      set_refresh(1'b0, 1'b1);
      repeat (20) @(posedge clk);
      set_refresh(1'b1, 1'b1);
      measure_mix("random reads, same-bank refresh", 0, percent);
      if (percent < READ_TARGET) fail("random reads below the specification's 80%% of peak");
      measure_mix("two-to-one mix, same-bank refresh", 33, percent);
      if (percent < MIX_TARGET) fail("two-to-one mix below the specification's 70%% of peak");
      if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
      $display("TEST PASSED");
      $finish;
    end

    // Page policy and timer
    page_policy();

    // Age caps and the write hold around latency-class reads
    age_cap("read behind write hits", 1'b0);
    age_cap("write behind read hits", 1'b1);
    aged_stream("reads", 1'b0);
    aged_stream("writes", 1'b1);
    lat_write_hold();

    // Column rate on row hits
    measure_rate();

    // Same-bank refresh steered around a waited-on bank index
    refresh_steering();

    // Same-bank refresh with mixed traffic, firmware and a latency storm
    set_refresh(1'b1, 1'b1);
    mixed_traffic(MIX_CYCLES / 2, 10);
    fw_sequence(1'b0);
    mixed_traffic(4000, 10);
    wait_fw_idle();
    refresh_storm(STORM_CYCLES);
    mixed_traffic(MIX_CYCLES / 2, 20);

    // Wide watermarks and row hits keep the drain on and a write always
    // ready, so aged reads must find their way past it.
    @(posedge clk);
    sched_cfg.wr_high <= 6'd30;
    sched_cfg.wr_low  <= 6'd2;
    p_alloc       = 100;
    p_write       = 50;
    p_lat         = 0;
    rows_per_bank = 1;
    cols_used     = 64;
    repeat (MIX_CYCLES / 4) @(posedge clk);
    rows_per_bank = 4;
    cols_used     = 8;
    @(posedge clk);
    sched_cfg.wr_high <= RST_WR_HIGH;
    sched_cfg.wr_low  <= RST_WR_LOW;
    drain_traffic();
    $display("same-bank phase: %0d refreshes, %0d urgent, worst debt %0d clocks", refresh_count,
             urgent_count, debt_peak);

    // All-bank refresh
    set_refresh(1'b0, 1'b1);
    repeat (20) @(posedge clk);
    set_refresh(1'b1, 1'b0);
    temp_hot <= 1'b0;
    mixed_traffic(MIX_CYCLES / 2, 3);
    fw_sequence(1'b1);
    mixed_traffic(4000, 3);
    wait_fw_idle();
    refresh_storm(STORM_CYCLES / 2);
    mixed_traffic(MIX_CYCLES / 2, 5);
    drain_traffic();

    // Stretched timing, refresh off
    set_refresh(1'b0, 1'b0);
    stretched_timing(12000);
    history_edge();

    // Final checks
    repeat (200) @(posedge clk);
    if (queued_count() != 0) fail("entries left in the queues");
    if (fw_checked != 10) fail($sformatf("%0d firmware commands checked, 10 expected", fw_checked));
    if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
    $display("allocated %0d entries (%0d latency class), issued %0d, %0d ACT", count_alloc,
             count_lat, count_col, count_act);
    $display("refreshes %0d (%0d urgent), worst debt %0d clocks", refresh_count, urgent_count,
             debt_peak);
    $display("seen: %0d drain entries, %0d withdrawn refresh requests, %0d hot flag changes",
             seen_drain, seen_cancel, seen_hot);
    $display("seen: %0d cycles with blocked writes, %0d reads served by forwarding", seen_blocked,
             seen_forward);
    $display("worst wait: %0d cycles for a latency-class read, %0d for other entries", worst_lat,
             worst_other);
    $display("page: %0d RD and WR checked, %0d lone ones kept their row, %0d timer PRE, T grew %0d and halved %0d times",
             page_checked, page_kept, page_timer, page_grown, page_halved);
    if (seen_drain == 0) fail("write drain never entered");
    if (seen_cancel == 0) fail("no refresh request was withdrawn");
    if (seen_hot == 0) fail("temperature flag never changed");
    if (seen_blocked == 0) fail("no write was ever blocked by a hazard");
    if (count_col != count_alloc) fail("issued count differs from allocated count");
    $display("TEST PASSED");
    $finish;
  end

endmodule
