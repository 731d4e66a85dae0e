// ============================================================================
// tb_epm_sched_aged.svh  Aged-request corner cases of the scheduler
// ============================================================================

  // ==========================================================================
  // Aged-request cases
  // ==========================================================================

  localparam int AGED_CASE_LIMIT = 1500;

  int aged_case_failures;

  function automatic bit aged_case_mode();
    return $test$plusargs("aged_lat_hit") || $test$plusargs("aged_turnaround") ||
        $test$plusargs("page_recovery") || $test$plusargs("direction_hazard") ||
        $test$plusargs("direction_lat_stream") || $test$plusargs("write_rate");
  endfunction

  // Last ACT, column command and PRE of each bank, in cycles of this block
  // and DRAM-clock slots
  longint case_clock;
  longint case_act_at  [BANKS];
  int     case_act_slot[BANKS];
  longint case_col_at  [BANKS];
  int     case_col_slot[BANKS];
  bit     case_col_write[BANKS];
  longint case_pre_at  [BANKS];

  initial case_clock = 0;

  always @(posedge clk) begin
    int b;
    if (rst_n && col_cmd.valid) begin
      b                 = bank_index(col_cmd.cmd);
      case_col_at[b]    = case_clock;
      case_col_slot[b]  = int'(col_cmd.slot);
      case_col_write[b] = col_cmd.is_write;
    end
    if (rst_n && row_cmd.valid && row_cmd.cmd.cmd == CMD_ACT) begin
      b                = bank_index(row_cmd.cmd);
      case_act_at[b]   = case_clock;
      case_act_slot[b] = int'(row_cmd.slot);
      case_pre_at[b]   = -1;
    end
    if (rst_n && row_cmd.valid && row_cmd.cmd.cmd == CMD_PRE) begin
      case_pre_at[bank_index(row_cmd.cmd)] = case_clock;
    end
    case_clock++;
  end

  function automatic void aged_case_fail(input string text);
    $display("cycle %0d: FAILED %s", cycle, text);
    aged_case_failures++;
  endfunction

  function automatic epm_dram_addr_t case_addr(input int bg, input int bank, input int row,
                                               input int col);
    epm_dram_addr_t dram;
    dram      = '0;
    dram.bg   = BG_W'(bg);
    dram.bank = BANK_W'(bank);
    dram.row  = ROW_W'(row);
    dram.col  = COL_W'(col);
    return dram;
  endfunction

  function automatic void push_probe(input epm_dram_addr_t dram, input bit is_write);
    probe_t probe;
    probe.dram     = dram;
    probe.is_write = is_write;
    probes.push_back(probe);
  endfunction

  // Queued entry of a line, or -1
  function automatic int line_entry(input epm_dram_addr_t dram, input bit is_write);
    for (int e = 0; e < N; e++) begin
      if (is_write && wr_entry[e].queued && same_line(wr_entry[e].dram, dram)) return e;
      if (!is_write && rd_entry[e].queued && same_line(rd_entry[e].dram, dram)) return e;
    end
    return -1;
  endfunction

  // Follows one request from its allocation to its column command. The
  // entry is sampled after the edge, so a wait can read one cycle long.
  typedef struct {
    epm_dram_addr_t dram;
    bit             is_write;
    int             index;
    longint         alloc_at;
    longint         issue_at;
  } tracked_t;

  function automatic tracked_t track_new(input epm_dram_addr_t dram, input bit is_write);
    tracked_t item;
    item.dram     = dram;
    item.is_write = is_write;
    item.index    = -1;
    item.alloc_at = -1;
    item.issue_at = -1;
    return item;
  endfunction

  function automatic void track_step(inout tracked_t item);
    entry_t entry;
    if (item.issue_at >= 0) return;
    if (item.index < 0) begin
      item.index = line_entry(item.dram, item.is_write);
      if (item.index >= 0) begin
        entry         = item.is_write ? wr_entry[item.index] : rd_entry[item.index];
        item.alloc_at = entry.alloc_cycle;
      end
      return;
    end
    entry = item.is_write ? wr_entry[item.index] : rd_entry[item.index];
    if (!entry.queued || entry.alloc_cycle != item.alloc_at) item.issue_at = cycle;
  endfunction

  function automatic longint track_wait(input tracked_t item);
    return (item.issue_at < 0) ? cycle - item.alloc_at : item.issue_at - item.alloc_at;
  endfunction

  function automatic string issue_note(input tracked_t item);
    string note;
    note = "";
    if (item.issue_at < 0) note = " (not issued)";
    return note;
  endfunction

  task automatic case_config(input int rd_cap, input int wr_cap, input bit adaptive,
                             input int page_min, input int page_max);
    drain_traffic();
    set_refresh(1'b0, 1'b1);
    repeat (100) @(posedge clk);
    sched_cfg.rd_age_cap <= 12'(rd_cap);
    sched_cfg.wr_age_cap <= 12'(wr_cap);
    sched_cfg.wr_high    <= RST_WR_HIGH;
    sched_cfg.wr_low     <= RST_WR_LOW;
    page_config(adaptive, page_min, page_max);
  endtask

  task automatic case_restore();
    drain_traffic();
    @(posedge clk);
    sched_cfg.rd_age_cap <= RST_RD_AGE_CAP;
    sched_cfg.wr_age_cap <= RST_WR_AGE_CAP;
    page_config(1'b1, RST_PAGE_MIN, RST_PAGE_MAX);
  endtask

  // ---- Latency-class hit under an aged claim ----
  // A lone read H opens row X and keeps it (ADAPTIVE 0, PAGE_MAX above
  // PAGE_MIN). A bandwidth-class read M of row Y of the bank enters the
  // cycle after H's RD and is aged at once (RD_AGE_CAP 0), so it claims the
  // bank. A latency-class read L of row X follows some cycles later and is
  // aged at once too. L must issue within 200 cycles of its allocation, which
  // is tighter than the requirements' 200 cycles over idle, and M within
  // T_AGE of aging.
  task automatic aged_lat_hit();
    tracked_t       hit;
    tracked_t       miss;
    tracked_t       lat;
    epm_dram_addr_t dram;
    int             worst_lat_wait;
    int             worst_miss_wait;
    int             bank;
    bit             claim_seen;
    bank            = int'({1'b0, BG_W'(3), BANK_W'(1)});
    worst_lat_wait  = 0;
    worst_miss_wait = 0;
    case_config(0, 4095, 1'b0, 8, 64);
    for (int offset = 0; offset < 8; offset++) begin
      int row;
      row = 'h3A0 + 2 * offset;
      hit = track_new(case_addr(3, 1, row, 0), 1'b0);
      push_probe(hit.dram, 1'b0);
      while (hit.issue_at < 0) begin
        @(posedge clk);
        track_step(hit);
        if (hit.alloc_at >= 0 && track_wait(hit) > AGED_CASE_LIMIT) fail("row-opening read hung");
      end

      miss = track_new(case_addr(3, 1, row + 1, 1), 1'b0);
      push_probe(miss.dram, 1'b0);
      repeat (offset) @(posedge clk);
      dram = case_addr(3, 1, row, 2);
      lat  = track_new(dram, 1'b0);
      forced.push_back(dram);

      claim_seen = 1'b0;
      while (miss.issue_at < 0 || lat.issue_at < 0) begin
        @(posedge clk);
        track_step(miss);
        track_step(lat);
        if (lat.index >= 0 && lat.issue_at < 0 && u_sched.aged_claim_r[bank]) claim_seen = 1'b1;
        if ((miss.alloc_at >= 0 && track_wait(miss) > AGED_CASE_LIMIT) ||
            (lat.alloc_at >= 0 && track_wait(lat) > AGED_CASE_LIMIT)) begin
          break;
        end
      end

      $display("aged claim, latency-class hit %0d cycles after the miss: RD of L after %0d cycles%s, RD of M after %0d cycles%s",
               offset, track_wait(lat), issue_note(lat), track_wait(miss), issue_note(miss));
      if (track_wait(lat) > worst_lat_wait) worst_lat_wait = int'(track_wait(lat));
      if (track_wait(miss) > worst_miss_wait) worst_miss_wait = int'(track_wait(miss));
      if (lat.issue_at < 0 || miss.issue_at < 0) begin
        aged_case_fail("latency-class hit and aged miss wait on each other");
        break;
      end
      if (!claim_seen) aged_case_fail("the aged miss did not claim the bank while L waited");
      if (track_wait(lat) > 200) aged_case_fail("latency-class hit later than 200 cycles");
      if (track_wait(miss) > age_bound()) aged_case_fail("aged miss over T_AGE");
      repeat (150) @(posedge clk);
    end
    $display("aged claim: worst %0d cycles for L (limit 200), %0d for M (T_AGE %0d)",
             worst_lat_wait, worst_miss_wait, age_bound());
    case_restore();
  endtask

  // ---- Aged request against the other direction ----
  // An aged request of rank 0, bank group 0 waits while non-aged row hits of
  // the other direction go to bank groups 1 to 7 at a steady rate. Its column
  // command must issue within its cap plus T_AGE of its allocation.
  task automatic aged_turnaround(input bit probe_write, input int period);
    tracked_t probe;
    int       cap;
    int       sent;
    int       bound;
    cap = 64;
    if (probe_write) case_config(4095, cap, 1'b0, 8, 200);
    else case_config(cap, 4095, 1'b0, 8, 200);

    // Rows of the stream open first
    sent = 0;
    for (int k = 0; k < 200; k++) begin
      if (k % period == 0) begin
        push_probe(case_addr(1 + sent % 7, 0, 'h3C0, (sent / 7) % 64), !probe_write);
        sent++;
      end
      @(posedge clk);
    end

    probe = track_new(case_addr(0, 0, probe_write ? 'h3D0 : 'h3B0, 5), probe_write);
    push_probe(probe.dram, probe_write);
    for (int k = 1; probe.issue_at < 0; k++) begin
      if (k % period == 0) begin
        push_probe(case_addr(1 + sent % 7, 0, 'h3C0, (sent / 7) % 64), !probe_write);
        sent++;
      end
      @(posedge clk);
      track_step(probe);
      if (probe.alloc_at >= 0 && track_wait(probe) > AGED_CASE_LIMIT) break;
    end
    bound = cap + age_bound() + dir_bound();
    $display("aged %s beside %s every %0d cycles: %0d cycles from allocation to its %s%s, bound %0d",
             probe_write ? "write" : "read", probe_write ? "read hits" : "write hits", period,
             track_wait(probe), probe_write ? "WR" : "RD", issue_note(probe), bound);
    if (probe.issue_at < 0 || track_wait(probe) > bound) begin
      aged_case_fail($sformatf("aged %s over its cap plus T_AGE and T_DIR",
                               probe_write ? "write" : "read"));
    end
    case_restore();
  endtask

  // ---- Page timer PRE against tRAS, tRTP and tWR ----
  // A lone RD or WR keeps its row for the timer. When tRAS, tRTP or tWR
  // forbid a PRE T + 5 cycles after the bank's last command, the timer's PRE
  // must issue in the first cycle in which they allow one.
  function automatic longint first_pre_cycle(input longint at, input int slot, input int gap);
    return at + (slot + gap - (SLOTS - 1) + SLOTS - 1) / SLOTS;
  endfunction

  task automatic page_recovery_case(input string name, input bit is_write, input int page_min,
                                    input int page_max);
    int     b;
    int     timeout;
    longint expected;
    longint allowed;
    longint seen;
    case_config(4095, 4095, 1'b0, page_min, page_max);
    timeout = page_max;
    b       = int'({1'b0, BG_W'(4), BANK_W'(2)});
    for (int k = 0; k < 4; k++) begin
      case_pre_at[b] = -1;
      push_probe(case_addr(4, 2, 'h3F0 + k, k), is_write);
      for (int wait_cycles = 0; case_pre_at[b] < 0; wait_cycles++) begin
        @(posedge clk);
        if (wait_cycles > AGED_CASE_LIMIT) fail("page timer PRE never issued");
      end
      allowed = first_pre_cycle(case_act_at[b], case_act_slot[b], int'(timing.t_ras));
      if (case_col_write[b]) begin
        longint recovery;
        recovery = first_pre_cycle(case_col_at[b], case_col_slot[b],
                                   int'(timing.cwl) + 8 + int'(timing.t_wr));
        if (recovery > allowed) allowed = recovery;
      end else begin
        longint read_to_pre;
        read_to_pre = first_pre_cycle(case_col_at[b], case_col_slot[b], int'(timing.t_rtp));
        if (read_to_pre > allowed) allowed = read_to_pre;
      end
      expected = case_col_at[b] + timeout + 5;
      if (allowed > expected) expected = allowed;
      seen = case_pre_at[b];
      $display("page timer, %s %0d, T %0d: PRE %0d cycles after the %s, T + 5 is %0d, timings allow %0d, expected %0d",
               name, k, timeout, seen - case_col_at[b], is_write ? "WR" : "RD", timeout + 5,
               allowed - case_col_at[b], expected - case_col_at[b]);
      if (seen != expected) aged_case_fail("page timer PRE not in the expected cycle");
      repeat (100) @(posedge clk);
    end
    case_restore();
  endtask

  // ---- Bus direction ----
  // T_DIR of the specification: one batch, the decision delay and the
  // write-to-read turnaround
  function automatic int dir_bound();
    return (int'(timing.cwl) + 8 + int'(timing.t_wtr_l) + SLOTS - 1) / SLOTS + 20;
  endfunction

  // Cycles, up to now, since a queued write was last free of a hazard
  longint case_free_at;
  longint case_mode_bad;
  longint case_stretch_at;
  longint case_stretch_worst;
  bit     case_lat_seen;

  always @(posedge clk) begin
    bit free;
    bit lat;
    free = 1'b0;
    lat  = 1'b0;
    for (int e = 0; e < N; e++) begin
      if (wr_entry[e].queued && !wr_blocked[e]) free = 1'b1;
      if (rd_entry[e].queued && rd_entry[e].lat) lat = 1'b1;
    end
    if (free) case_free_at = cycle;
    if (rst_n && u_sched.write_mode && cycle > case_free_at + 3) case_mode_bad++;

    // Write mode while a latency-class read waits
    if (rst_n && u_sched.write_mode && lat) begin
      if (!case_lat_seen) case_stretch_at = cycle;
      case_lat_seen = 1'b1;
      if (cycle - case_stretch_at + 1 > case_stretch_worst) begin
        case_stretch_worst = cycle - case_stretch_at + 1;
      end
    end else begin
      case_lat_seen = 1'b0;
    end
  end

  // Twenty-four reads to rows of one bank, then writes to the same lines.
  // Every write waits for the RD of its line, so none of them may hold the
  // bus in write mode, and a read to another bank group sent behind them
  // must not wait for the writes.
  task automatic direction_hazard();
    tracked_t reads [24];
    tracked_t writes[24];
    tracked_t other;
    longint   start;
    bit       done;
    case_config(4095, 4095, 1'b0, 8, 8);
    case_mode_bad = 0;
    for (int k = 0; k < 24; k++) begin
      reads[k] = track_new(case_addr(2, 1, 'h100 + k, k), 1'b0);
      push_probe(reads[k].dram, 1'b0);
    end
    for (int k = 0; k < 24; k++) begin
      writes[k] = track_new(reads[k].dram, 1'b1);
      push_probe(writes[k].dram, 1'b1);
    end
    while (probes.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    other = track_new(case_addr(5, 3, 'h140, 9), 1'b0);
    push_probe(other.dram, 1'b0);
    start = cycle;
    done  = 1'b0;
    while (!done && cycle - start < 8 * AGED_CASE_LIMIT) begin
      @(posedge clk);
      track_step(other);
      done = other.issue_at >= 0;
      for (int k = 0; k < 24; k++) begin
        track_step(reads[k]);
        track_step(writes[k]);
        if (writes[k].issue_at < 0) done = 1'b0;
      end
    end
    $display("hazard-held writes: read to another bank group after %0d cycles%s, all writes issued: %0d, %0d cycles in write mode with no free write",
             track_wait(other), issue_note(other), done, case_mode_bad);
    if (!done) aged_case_fail("writes held by reads of their lines did not all issue");
    if (case_mode_bad != 0) aged_case_fail("write mode held with every queued write hazard-held");
    if (other.issue_at < 0 || track_wait(other) > 40) begin
      aged_case_fail("read to another bank group waited behind hazard-held writes");
    end
    case_restore();
  endtask

  // A latency-class read every six cycles to bank groups 1 to 7, and four
  // writes to bank group 0 that age after 64 cycles. Each write must issue
  // within its cap plus (A + 1) * (T_AGE + T_DIR), write mode must never
  // last more than one batch while a latency-class read waits, and no
  // latency-class read may wait more than 200 cycles.
  task automatic direction_lat_stream();
    tracked_t writes[4];
    int       cap;
    int       sent;
    int       bound;
    int       stream_worst;
    bit       done;
    longint   start;
    cap = 64;
    case_config(4095, cap, 1'b0, 8, 8);
    case_stretch_worst = 0;
    stream_worst          = 0;
    sent               = 0;
    for (int k = 0; k < 60; k++) begin
      if (k % 6 == 0) begin
        forced.push_back(case_addr(1 + sent % 7, sent % 4, 'h300 + (sent / 7) % 2, sent % 64));
        sent++;
      end
      @(posedge clk);
    end
    for (int k = 0; k < 4; k++) begin
      writes[k] = track_new(case_addr(0, 2, 'h3E0, k), 1'b1);
      push_probe(writes[k].dram, 1'b1);
    end
    start = cycle;
    done  = 1'b0;
    for (int k = 0; !done && k < 4 * AGED_CASE_LIMIT; k++) begin
      if (k % 6 == 0) begin
        forced.push_back(case_addr(1 + sent % 7, sent % 4, 'h300 + (sent / 7) % 2, sent % 64));
        sent++;
      end
      @(posedge clk);
      for (int e = 0; e < N; e++) begin
        if (rd_entry[e].queued && rd_entry[e].lat && cycle - rd_entry[e].alloc_cycle > stream_worst) begin
          stream_worst = int'(cycle - rd_entry[e].alloc_cycle);
        end
      end
      done = 1'b1;
      for (int w = 0; w < 4; w++) begin
        track_step(writes[w]);
        if (writes[w].issue_at < 0) done = 1'b0;
      end
    end
    for (int w = 0; w < 4; w++) begin
      bound = cap + (w + 1) * (age_bound() + dir_bound());
      $display("write %0d beside a latency-class stream: WR after %0d cycles%s, bound %0d", w,
               track_wait(writes[w]), issue_note(writes[w]), bound);
      if (writes[w].issue_at < 0 || track_wait(writes[w]) > bound) begin
        aged_case_fail("aged write starved by a latency-class read stream");
      end
    end
    $display("latency-class stream: %0d reads, worst wait %0d cycles, longest write mode with one waiting %0d cycles (batch %0d plus delay)",
             sent, stream_worst, case_stretch_worst, epm_sched_pkg::BATCH_CYCLES);
    if (case_stretch_worst > epm_sched_pkg::BATCH_CYCLES + 3) begin
      aged_case_fail("write mode outlasted one batch while a latency-class read waited");
    end
    if (stream_worst > 200) aged_case_fail("latency-class read waited more than 200 cycles");
    case_restore();
  endtask

  // Rows of bank 0 of every bank group are opened by a first pass of writes
  // and kept by the page timer. Sixteen writes then hit them, bank groups in
  // turn, and every WR after the first must follow the one before by exactly
  // tCCD_S.
  task automatic write_rate();
    tracked_t opening[BANK_GROUPS];
    longint   wr_clock[$];
    int       gap_low;
    int       gap_high;
    int       wrong;
    int       count;
    bit       opened;
    longint   start;
    case_config(4095, 4095, 1'b0, 8, 200);
    for (int g = 0; g < BANK_GROUPS; g++) begin
      opening[g] = track_new(case_addr(g, 0, 'h220, 0), 1'b1);
      push_probe(opening[g].dram, 1'b1);
    end
    start  = cycle;
    opened = 1'b0;
    while (!opened) begin
      @(posedge clk);
      opened = 1'b1;
      for (int g = 0; g < BANK_GROUPS; g++) begin
        track_step(opening[g]);
        if (opening[g].issue_at < 0) opened = 1'b0;
      end
      if (cycle - start > AGED_CASE_LIMIT) fail("row-opening writes hung");
    end
    repeat (10) @(posedge clk);

    for (int k = 0; k < 2 * BANK_GROUPS; k++) begin
      push_probe(case_addr(k % BANK_GROUPS, 0, 'h220, 1 + k / BANK_GROUPS), 1'b1);
    end
    count = 0;
    start = cycle;
    while (count < 2 * BANK_GROUPS && cycle - start < AGED_CASE_LIMIT) begin
      @(posedge clk);
      if (row_cmd.valid && row_cmd.cmd.cmd != CMD_NOP) begin
        aged_case_fail($sformatf("%s during the write pass, a row was not kept",
                                 row_cmd.cmd.cmd.name()));
      end
      if (col_cmd.valid && col_cmd.is_write) begin
        wr_clock.push_back(longint'(SLOTS) * cycle + longint'(col_cmd.slot));
        count++;
      end
    end
    gap_low  = 1 << 30;
    gap_high = 0;
    wrong    = 0;
    for (int k = 1; k < wr_clock.size(); k++) begin
      int gap;
      gap = int'(wr_clock[k] - wr_clock[k-1]);
      if (gap < gap_low) gap_low = gap;
      if (gap > gap_high) gap_high = gap;
      if (gap != int'(timing.t_ccd_s)) wrong++;
    end
    $display("write pass to eight bank groups: %0d WR, gaps %0d to %0d clocks, tCCD_S %0d, %0d gaps off",
             wr_clock.size(), gap_low, gap_high, timing.t_ccd_s, wrong);
    if (wr_clock.size() != 2 * BANK_GROUPS) aged_case_fail("write pass did not finish");
    if (wrong != 0) aged_case_fail("back-to-back writes to other bank groups not at tCCD_S");
    case_restore();
  endtask

  task automatic aged_cases();
    aged_case_failures = 0;
    if ($test$plusargs("aged_lat_hit")) aged_lat_hit();
    if ($test$plusargs("aged_turnaround")) begin
      aged_turnaround(1'b0, 10);
      aged_turnaround(1'b0, 8);
      aged_turnaround(1'b1, 2);
      aged_turnaround(1'b1, 4);
    end
    if ($test$plusargs("direction_hazard")) direction_hazard();
    if ($test$plusargs("direction_lat_stream")) direction_lat_stream();
    if ($test$plusargs("write_rate")) write_rate();
    if ($test$plusargs("page_recovery")) begin
      page_recovery_case("lone write", 1'b1, 8, 16);
      page_recovery_case("lone read", 1'b0, 1, 2);
    end
    if (u_model.violations() != 0) fail("the DDR5 model flagged a violation");
    if (aged_case_failures != 0) fail($sformatf("%0d aged-request checks failed", aged_case_failures));
  endtask
