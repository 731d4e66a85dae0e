// ============================================================================
// tb_epm_scrub.sv  Error log and patrol walker against a model
// ============================================================================

module tb_epm_scrub;

  import epm_pkg::*;
  import epm_tb_util_pkg::epm_rng;
  import epm_tb_util_pkg::watchdog;

  // Integer indices and whole reports are passed where only some bits matter
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int HALF_PERIOD = 834;
  localparam int NREPORTS = 10;
  localparam int SOURCES = SUBCHANNELS + NREPORTS;
  localparam int COUNTERS = 6;
  localparam longint CYCLE_LIMIT = 400000;
  localparam int COUNT_MAX = (1 << ERR_COUNT_W) - 1;
  localparam int COUNT_LAG = 2;
  localparam int EVENT_LAG = 1;
  localparam int HISTORY = 4;
  localparam int INTERVALS[5] = '{7, 40, 1, 0, 23};
  localparam int RESUME_SLACK = 0;

  // Device line address fields of the walk
  localparam int REGION_LINES = 1024;
  localparam int LINE_W = 31;

  // ==========================================================================
  // Clock, watchdog and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_scrub", 64'(CYCLE_LIMIT) * 2 * HALF_PERIOD);

  epm_scrub_cfg_t                    cfg;
  epm_extent_id_t                    query_extent;
  logic            [   REGION_W-1:0] query_region;
  epm_ext_state_e                    query_state;
  logic                              query_cleared;
  logic                              scrub_valid;
  epm_dec_req_t                      scrub_req;
  epm_line_t                         scrub_data;
  logic                              scrub_ready;
  epm_scrub_line_t                   scrub_line;
  epm_err_report_t [SUBCHANNELS-1:0] ecc_reports;
  epm_err_report_t [   NREPORTS-1:0] reports;
  logic                              protocol_err;
  logic            [ERR_CLEAR_W-1:0] count_clear;
  epm_err_counts_t                   counts;
  epm_err_report_t                   first;
  logic            [      IRQ_W-1:0] irq_events;

  epm_scrub #(
      .NREPORTS(NREPORTS)
  ) u_scrub (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .o_query_extent (query_extent),
      .o_query_region (query_region),
      .i_query_state  (query_state),
      .i_query_cleared(query_cleared),
      .o_scrub_valid  (scrub_valid),
      .o_scrub_req    (scrub_req),
      .o_scrub_data   (scrub_data),
      .i_scrub_ready  (scrub_ready),
      .i_scrub_line   (scrub_line),
      .i_ecc_report   (ecc_reports),
      .i_report       (reports),
      .i_protocol_err (protocol_err),
      .i_count_clear  (count_clear),
      .o_counts       (counts),
      .o_first        (first),
      .o_irq_events   (irq_events)
  );

  // ==========================================================================
  // Reference address map and pool
  // ==========================================================================

  typedef struct packed {
    logic [SC_W-1:0] sc;
    epm_dram_addr_t  dram;
  } walk_line_t;

  // DRAM fields of a device line, from the device address map
  function automatic walk_line_t dram_fields(input longint line);
    logic [36:0] address;
    walk_line_t fields;
    address          = 37'(line) << 6;
    fields.dram.col  = {address[16:13], address[7:6]};
    fields.dram.bank = address[18:17] ^ address[21:20];
    fields.dram.bg   = address[12:10] ^ address[24:22];
    fields.dram.rank = address[19];
    fields.dram.row  = address[36:20];
    fields.sc        = address[9:8];
    return fields;
  endfunction

  function automatic int extent_of(input longint line);
    return int'((line >> 22) % EXTENTS);
  endfunction

  function automatic int region_of(input longint line);
    return int'((line >> 10) % REGIONS);
  endfunction

  // Pool: each extent's state, and for a Clearing extent a cleared prefix
  // of regions plus a scattered set of demanded ones
  epm_ext_state_e ext_state    [EXTENTS];
  int             ext_front    [EXTENTS];
  int             ext_salt     [EXTENTS];
  longint         pool_changed;

  function automatic bit region_cleared(input int extent, input int region);
    return region < ext_front[extent] || ((region * 37 + ext_salt[extent]) % 11) == 0;
  endfunction

  function automatic bit line_owned(input longint line);
    int extent;
    extent = extent_of(line);
    return ext_state[extent] == EXT_ACTIVE || (ext_state[extent] == EXT_CLEARING && region_cleared(
        extent, region_of(line)
    ));
  endfunction

  // First owned line at or after a line, and the lookups skipped on the way
  function automatic longint next_owned(input longint from, output int skips);
    longint line;
    line  = from % (64'd1 << LINE_W);
    skips = 0;
    while (!line_owned(
        line
    )) begin
      if (ext_state[extent_of(line)] == EXT_CLEARING) begin
        line = ((line >> 10) + 1) << 10;
      end else begin
        line = ((line >> 22) + 1) << 22;
      end
      line = line % (64'd1 << LINE_W);
      skips++;
      if (skips > EXTENTS * REGIONS) $fatal(1, "reference pool has no owned line");
    end
    return line;
  endfunction

  // ==========================================================================
  // Models
  // ==========================================================================

  epm_rng rng;
  longint cyc;
  longint posedges;

  always @(posedge clk) posedges <= posedges + 1;

  // Error log model and its states after each past cycle, newest first. A
  // report is seen on the interrupt events and the capture one cycle later
  // and in the counters two cycles later.
  int model_count[COUNTERS];
  bit model_armed;
  epm_err_report_t model_first;
  logic [IRQ_W-1:0] model_irq;
  int count_history[HISTORY][COUNTERS];
  epm_err_report_t first_history[HISTORY];
  logic [IRQ_W-1:0] irq_history[HISTORY];
  int history_valid;
  logic [SUBCHANNELS-1:0] scrub_taken;

  // Query answer model, one cycle behind the query
  epm_ext_state_e answer_state;
  logic answer_cleared;

  // Walker model
  longint walk_from;
  bit walk_exact;
  bit read_open;
  longint open_index;
  walk_line_t open_line;
  longint line_due;
  bit expect_write;
  walk_line_t write_line;
  epm_line_t write_data;
  longint last_launch;
  longint last_idle;
  longint last_taken;
  epm_dec_req_t request_prev;
  epm_line_t data_prev;
  bit valid_prev;
  logic scrub_ready_prev;
  longint disabled_since;
  longint interval_since;
  int release_pct;
  longint resume_cycle;
  longint resume_launch;

  // Statistics
  longint n_reads;
  longint n_exact_reads;
  longint n_skipped;
  longint n_region_skips;
  longint n_write_backs;
  longint n_dropped;
  longint n_exact_gaps;
  longint n_scrub_marks;
  longint n_captures;
  longint n_saturated;
  longint n_clears;
  longint n_resets;
  longint n_multi;
  longint n_first_cycle;
  longint n_pool_changes;

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic epm_err_report_t random_report(input bit ecc);
    epm_err_report_t report;
    report.valid = 1'b1;
    report.kind = ecc ?
        (rng.chance(50) ? ERR_CE : ERR_UE) : (rng.chance(50) ? ERR_ACCESS : ERR_MALFORMED);
    report.scrub = rng.chance(10);
    report.sc = SC_W'(rng.below(4));
    report.dram = epm_dram_addr_t'({rng.next(), rng.next()});
    report.syndrome = SYND_W'(rng.next());
    report.entry = ENTRY_W'(rng.next());
    report.host = HOST_ID_W'(rng.next());
    report.haddr = HADDR_W'({rng.next(), rng.next()});
    return report;
  endfunction

  // Release, reassign or clear further the extent being walked, and keep an
  // Active extent somewhere so that the walk always finds a line
  function automatic void change_pool(input int extent);
    int other;
    case (rng.below(
        4
    ))
      0: ext_state[extent] = EXT_FREE;
      1: ext_state[extent] = EXT_DRAINING;
      2: begin
        ext_state[extent] = EXT_CLEARING;
        ext_front[extent] = 0;
        ext_salt[extent]  = int'(rng.below(11));
      end
      default: begin
        if (ext_state[extent] == EXT_CLEARING) ext_front[extent] += int'(rng.below(3));
        else ext_state[extent] = EXT_FREE;
      end
    endcase
    other = int'(rng.below(EXTENTS));
    if (ext_state[other] != EXT_CLEARING)
      ext_state[other] = rng.chance(60) ? EXT_ACTIVE : EXT_CLEARING;
    ext_front[other] = int'(rng.below(3));
    ext_salt[other]  = int'(rng.below(11));
    pool_changed     = cyc;
    n_pool_changes++;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_log();
    int seen[COUNTERS];
    seen = '{
        int'(counts.ce),
        int'(counts.ue),
        int'(counts.access),
        int'(counts.malformed),
        int'(counts.scrub_ce),
        int'(counts.scrub_ue)
    };
    if (history_valid >= COUNT_LAG && seen != count_history[COUNT_LAG-1]) begin
      $fatal(1, "cycle %0d: counts %p, expected %p", cyc, seen, count_history[COUNT_LAG-1]);
    end
    if (history_valid >= EVENT_LAG) begin
      if (first !== first_history[EVENT_LAG-1]) begin
        $fatal(1, "cycle %0d: first error %h, expected %h", cyc, first, first_history[EVENT_LAG-1]);
      end
      if (irq_events !== irq_history[EVENT_LAG-1]) begin
        $fatal(1, "cycle %0d: interrupt events %b, expected %b", cyc, irq_events,
               irq_history[EVENT_LAG-1]);
      end
    end
  endtask

  // Request seen this cycle, against the walker model
  task automatic check_request();
    longint     want;
    longint     launch;
    longint     earliest;
    int         skips;
    walk_line_t fields;
    if (valid_prev && !scrub_ready_prev) begin
      if (!scrub_valid || scrub_req !== request_prev ||
          (scrub_req.is_write && scrub_data !== data_prev)) begin
        $fatal(1, "cycle %0d: scrub request dropped or changed before it was accepted", cyc);
      end
    end
    if (!scrub_valid) return;
    if (read_open) $fatal(1, "cycle %0d: scrub request while a scrub read is open", cyc);
    if (scrub_req.source != SRC_SCRUB || scrub_req.cls != CLASS_BW || scrub_req.uncleared ||
        scrub_req.lane != '0 || scrub_req.host != '0 || scrub_req.tag != '0) begin
      $fatal(1, "cycle %0d: scrub request fields %p", cyc, scrub_req);
    end
    if (expect_write) begin
      if (!scrub_req.is_write || scrub_req.sc != write_line.sc ||
          scrub_req.dram != write_line.dram || scrub_data !== write_data) begin
        $fatal(1, "cycle %0d: expected the write-back of %h", cyc, write_line);
      end
      return;
    end
    if (scrub_req.is_write) $fatal(1, "cycle %0d: scrub write without a corrected line", cyc);
    if (valid_prev && !request_prev.is_write) return;

    // A new scrub read
    if (disabled_since >= 0 && cyc - disabled_since > 2) begin
      $fatal(1, "cycle %0d: scrub read started while disabled", cyc);
    end
    want = next_owned(walk_from, skips);
    if (walk_exact && pool_changed < cyc - 3 * (2 * skips + 3)) begin
      fields = dram_fields(want);
      if (scrub_req.sc != fields.sc || scrub_req.dram != fields.dram ||
          int'(scrub_req.extent) != extent_of(
              want
          ) || int'(scrub_req.region) != region_of(
              want
          )) begin
        $fatal(1, "cycle %0d: scrub read %h extent %0d region %0d, expected line %h", cyc, {
               scrub_req.sc, scrub_req.dram}, scrub_req.extent, scrub_req.region, want);
      end
      n_exact_reads++;
      n_skipped += skips;
      if (skips > 0 && ext_state[extent_of(want)] == EXT_CLEARING) n_region_skips++;

      // Each lookup takes two cycles and a read is presented three cycles
      // after the walker starts looking. The read waits for the interval
      // counted from the previous read's hand-off, and a new INTERVAL
      // applies two cycles after it is set.
      launch = cyc - 3 - 2 * skips;
      if (resume_cycle >= 0 && resume_launch < 0) resume_launch = launch;
      if (last_taken > interval_since + 2 && last_idle >= last_taken) begin
        earliest = last_taken + ((cfg.interval == 0) ? 1 : longint'(cfg.interval));
        if (last_idle + 3 + 2 * skips > earliest) earliest = last_idle + 3 + 2 * skips;
        if (cyc != earliest) begin
          $fatal(1, "cycle %0d: scrub read presented, expected at %0d (interval %0d)", cyc,
                 earliest, cfg.interval);
        end
        if (last_idle + 3 + 2 * skips < earliest) n_exact_gaps++;
      end
      last_launch = launch;
    end else begin
      longint line;
      line   = (longint'(scrub_req.extent) << 22) | (longint'(scrub_req.region) << 10);
      fields = dram_fields(line);
      if (scrub_req.dram.rank != fields.dram.rank || scrub_req.dram.row != fields.dram.row) begin
        $fatal(1, "cycle %0d: scrub read fields disagree with its extent and region", cyc);
      end
      if (pool_changed < cyc - 3 && !line_owned(line)) begin
        $fatal(1, "cycle %0d: scrub read of extent %0d region %0d, which has no owner", cyc,
               scrub_req.extent, scrub_req.region);
      end
      last_launch = -1;
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  int clear_pct;
  int report_pct;
  int burst_kind;
  int ready_pct;
  int return_max;

  task automatic cycle_step(input bit reset_now);
    epm_err_report_t [SOURCES-1:0] marked;
    int                            hits   [COUNTERS];
    bit                            found;
    int                            pick;

    // Outputs of this cycle
    if (rst_n) begin
      check_log();
      check_request();
    end

    // Ownership answer to last cycle's query, then the query of this one
    query_state = answer_state;
    query_cleared = answer_cleared;
    answer_state = ext_state[query_extent];
    answer_cleared = ext_state[query_extent] == EXT_CLEARING &&
        region_cleared(int'(query_extent), int'(query_region));
    if (!rst_n) begin
      answer_state   = EXT_FREE;
      answer_cleared = 1'b0;
    end

    // Handshake and line return of this cycle
    scrub_ready = rng.chance(ready_pct);
    scrub_line  = '0;
    if (rst_n && read_open && cyc >= line_due) begin
      scrub_line.valid     = 1'b1;
      scrub_line.sc        = open_line.sc;
      scrub_line.dram      = open_line.dram;
      scrub_line.corrected = rng.chance(50);
      scrub_line.poison    = rng.chance(15);
      scrub_line.cancelled = rng.chance(20);
      for (int k = 0; k < LINE_BITS / 32; k++) scrub_line.data[k*32+:32] = rng.next();
    end

    // Reports, with one on the subchannel of the scrub line that just left
    ecc_reports  = '0;
    reports      = '0;
    protocol_err = rng.chance(3);
    count_clear  = '0;
    for (int i = 0; i < SOURCES; i++) begin
      epm_err_report_t report;
      report = '0;
      if (burst_kind >= 0) begin
        if ((i < SUBCHANNELS) == (burst_kind < 2)) begin
          report      = random_report(i < SUBCHANNELS);
          report.kind = epm_err_kind_e'(burst_kind);
        end
      end else if (rng.chance(
              report_pct
          ) || (i < SUBCHANNELS && scrub_taken[i] && rng.chance(
              60
          ))) begin
        report = random_report(i < SUBCHANNELS);
      end
      if (i < SUBCHANNELS) ecc_reports[i] = report;
      else reports[i-SUBCHANNELS] = report;
    end
    for (int k = 0; k < ERR_CLEAR_W; k++) count_clear[k] = rng.chance(clear_pct);
    if (!rst_n && !reset_now && (reports != '0 || ecc_reports != '0)) n_first_cycle++;

    // Error log model, for this cycle's inputs
    marked = {reports, ecc_reports};
    for (int k = 0; k < COUNTERS; k++) hits[k] = 0;
    found = 1'b0;
    pick  = 0;
    for (int i = 0; i < SOURCES; i++) begin
      if (i < SUBCHANNELS) marked[i].scrub = rst_n && scrub_taken[i];
      if (marked[i].valid) begin
        hits[marked[i].kind]++;
        if (marked[i].scrub && i < SUBCHANNELS) begin
          hits[(marked[i].kind==ERR_CE)?4 : 5]++;
        end
        if (!found && marked[i].kind != ERR_MALFORMED) begin
          found = 1'b1;
          pick  = i;
        end
      end
    end
    if (hits[0] + hits[1] + hits[2] + hits[3] > 1) n_multi++;
    for (int k = 0; k < COUNTERS; k++) begin
      if (count_clear[(k>=4)?5 : k]) begin
        model_count[k] = hits[k];
        n_clears++;
      end else begin
        model_count[k] += hits[k];
        if (model_count[k] > COUNT_MAX) begin
          model_count[k] = COUNT_MAX;
          n_saturated++;
        end
      end
    end
    if ((model_armed || count_clear[4]) && found) begin
      model_first = marked[pick];
      model_armed = 1'b0;
      n_captures++;
      if (marked[pick].scrub) n_scrub_marks++;
    end else if (count_clear[4]) begin
      model_first = '0;
      model_armed = 1'b1;
    end
    model_irq               = '0;
    model_irq[IRQ_CE]       = hits[ERR_CE] > 0;
    model_irq[IRQ_UE]       = hits[ERR_UE] > 0;
    model_irq[IRQ_ACCESS]   = hits[ERR_ACCESS] > 0;
    model_irq[IRQ_MALFORM]  = hits[ERR_MALFORMED] > 0;
    model_irq[IRQ_PROTOCOL] = protocol_err;
    scrub_taken             = '0;
    if (scrub_line.valid) scrub_taken[scrub_line.sc] = 1'b1;

    // Walker model, for this cycle's handshake and line
    if (rst_n && scrub_valid && scrub_ready) begin
      if (scrub_req.is_write) begin
        expect_write = 1'b0;
        last_idle    = cyc;
        n_write_backs++;
      end else begin
        longint line;
        line       = (longint'(scrub_req.extent) << 22) | (longint'(scrub_req.region) << 10);
        read_open  = 1'b1;
        last_taken = cyc;
        open_line  = '{sc: scrub_req.sc, dram: scrub_req.dram};
        line_due   = cyc + 1 + longint'(rng.below(return_max));
        n_reads++;

        // The line within its region comes from the column and subchannel
        for (int l = 0; l < REGION_LINES; l++) begin
          if (dram_fields(line | l) == open_line) begin
            open_index = line | l;
            break;
          end
        end
        walk_from  = open_index + 1;
        walk_exact = 1'b1;
        if (rng.chance(release_pct)) change_pool(extent_of(open_index));
      end
    end else if (scrub_line.valid) begin
      read_open = 1'b0;
      if (scrub_line.corrected && !scrub_line.poison && !scrub_line.cancelled) begin
        expect_write = 1'b1;
        write_line   = open_line;
        write_data   = scrub_line.data;
      end else begin
        last_idle = cyc;
        if (scrub_line.corrected) n_dropped++;
      end
    end

    // History, newest first
    for (int h = HISTORY - 1; h > 0; h--) begin
      count_history[h] = count_history[h-1];
      first_history[h] = first_history[h-1];
      irq_history[h]   = irq_history[h-1];
    end
    count_history[0] = model_count;
    first_history[0] = model_first;
    irq_history[0]   = model_irq;
    history_valid++;

    valid_prev       = scrub_valid && rst_n;
    scrub_ready_prev = scrub_ready;
    request_prev     = scrub_req;
    data_prev        = scrub_data;

    // Reset applies at the coming edge
    rst_n            = !reset_now;
    if (reset_now) model_reset();
  endtask

  function automatic void model_reset();
    for (int k = 0; k < COUNTERS; k++) model_count[k] = 0;
    model_armed    = 1'b1;
    model_first    = '0;
    model_irq      = '0;
    history_valid  = 0;
    scrub_taken    = '0;
    answer_state   = EXT_FREE;
    answer_cleared = 1'b0;
    walk_from      = 0;
    walk_exact     = 1'b1;
    read_open      = 1'b0;
    expect_write   = 1'b0;
    last_launch    = -1;
    last_idle      = -1;
    last_taken     = -1;
    valid_prev     = 1'b0;
  endfunction

  task automatic run_cycles(input int cycles, input int reset_at);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      cyc = posedges;
      cycle_step(reset_at >= 0 && n >= reset_at && n < reset_at + 5);
      if (n == reset_at) n_resets++;
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : run
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd4242;
    rng = new(seed);

    // Extents 0 to 2 Free, 3 Draining, 4 Clearing, 6 Active, the rest Free
    foreach (ext_state[e]) begin
      ext_state[e] = EXT_FREE;
      ext_front[e] = 0;
      ext_salt[e]  = 0;
    end
    ext_state[3]     = EXT_DRAINING;
    ext_state[4]     = EXT_CLEARING;
    ext_front[4]     = 1;
    ext_salt[4]      = 5;
    ext_state[6]     = EXT_ACTIVE;
    ext_state[300]   = EXT_ACTIVE;
    pool_changed     = -100;
    release_pct      = 12;
    resume_cycle     = -1;
    resume_launch    = -1;

    posedges         = 0;
    cyc              = 0;
    rst_n            = 1'b0;
    cfg              = '0;
    scrub_ready      = 1'b0;
    scrub_ready_prev = 1'b0;
    scrub_line       = '0;
    ecc_reports      = '0;
    reports          = '0;
    protocol_err     = 1'b0;
    count_clear      = '0;
    disabled_since   = -1;
    interval_since   = 0;
    query_state      = EXT_FREE;
    query_cleared    = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Error log alone, mixed kinds, clears and re-arms
    clear_pct = 3;
    report_pct = 20;
    burst_kind = -1;
    ready_pct = 80;
    return_max = 12;
    run_cycles(4000, -1);

    // Saturation of each counter, then a clear
    clear_pct = 0;
    for (int kind = 0; kind < 4; kind++) begin
      burst_kind = kind;
      run_cycles(COUNT_MAX / 3, -1);
      burst_kind = -1;
      run_cycles(20, -1);
    end
    if (counts.ce != '1 || counts.ue != '1 || counts.access != '1 || counts.malformed != '1) begin
      $fatal(1, "a counter did not saturate: %h", counts);
    end
    clear_pct = 3;
    run_cycles(200, -1);

    // Walker at several intervals over a changing pool, with scrub detections
    cfg.enable = 1'b1;
    for (int i = 0; i < 5; i++) begin
      cfg.interval = 24'(INTERVALS[i]);
      interval_since = cyc;
      return_max = (INTERVALS[i] > 12) ? 8 : 20;
      run_cycles(12000, (i == 2) ? 3000 : -1);
    end

    // Disable in mid-walk: no read starts after the open one ends
    cfg.interval   = 24'd5;
    interval_since = cyc;
    run_cycles(500, -1);
    cfg.enable     = 1'b0;
    cfg.interval   = 24'd60000;
    disabled_since = cyc;
    run_cycles(500, -1);
    if (scrub_valid || read_open || expect_write) $fatal(1, "walker still busy while disabled");

    // Enabled with a short interval after a pause, the walker starts looking
    // at once, whatever interval was set while it was disabled
    cfg.enable     = 1'b1;
    cfg.interval   = 24'd5;
    disabled_since = -1;
    interval_since = cyc;
    resume_cycle   = cyc;
    resume_launch  = -1;
    run_cycles(500, -1);
    if (resume_launch < 0) begin
      $fatal(1, "walker enabled at cycle %0d made no read in 500 cycles", resume_cycle);
    end else if (resume_launch > resume_cycle + RESUME_SLACK) begin
      $fatal(1, "walker enabled at cycle %0d started looking at %0d", resume_cycle, resume_launch);
    end
    resume_cycle = -1;

    // Reset with a report in the first cycle after it
    report_pct   = 60;
    run_cycles(300, 100);

    $display("%0d scrub reads (%0d checked exactly, %0d lookups skipped, %0d region skips)",
             n_reads, n_exact_reads, n_skipped, n_region_skips);
    $display("%0d write-backs, %0d corrected lines dropped, %0d exact gaps, %0d pool changes",
             n_write_backs, n_dropped, n_exact_gaps, n_pool_changes);
    $display("%0d captures (%0d of scrub detections), %0d saturated adds, %0d clears, %0d resets",
             n_captures, n_scrub_marks, n_saturated, n_clears, n_resets);
    if (n_reads < 500 || n_exact_reads < 400 || n_skipped < 100 || n_region_skips == 0 ||
        n_write_backs == 0 || n_dropped == 0 || n_exact_gaps == 0 || n_scrub_marks == 0 ||
        n_saturated == 0 || n_clears == 0 || n_resets == 0 || n_multi == 0 ||
        n_first_cycle == 0 || n_pool_changes < 10) begin
      $fatal(1, "stimulus missed a case");
    end
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
