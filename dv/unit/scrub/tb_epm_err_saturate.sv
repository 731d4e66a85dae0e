// ============================================================================
// tb_epm_err_saturate.sv  Error counters held at 65,535 and cleared
// ============================================================================

module tb_epm_err_saturate;

  import epm_pkg::*;
  import epm_tb_util_pkg::*;

  // The capture, scrub data and query address are not checked here
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int HALF_PERIOD = 834;
  localparam int NREPORTS = 10;
  localparam int COUNTERS = 6;
  localparam int COUNT_MAX = (1 << ERR_COUNT_W) - 1;
  localparam int COUNT_LAG = 2;
  localparam int QUIET_CYCLES = 8;
  localparam int HELD_CYCLES = 5000;
  localparam int RESUME_CYCLES = 2000;
  localparam int HOST_PERCENT = 50;
  localparam longint CYCLE_LIMIT = 1000000;
  localparam longint WATCHDOG_TIME = (CYCLE_LIMIT + 10000) * 2 * HALF_PERIOD;

  // Counters in the order of their clear bits, the scrub pair sharing one
  localparam int CNT_CE = 0;
  localparam int CNT_UE = 1;
  localparam int CNT_ACCESS = 2;
  localparam int CNT_MALFORMED = 3;
  localparam int CNT_SCRUB_CE = 4;
  localparam int CNT_SCRUB_UE = 5;
  localparam int CLEAR_SCRUB = 5;
  localparam string NAMES[COUNTERS] = '{"CE", "UE", "ACCESS", "MALFORM", "SCRUB.CE", "SCRUB.UE"};

  // ==========================================================================
  // Clock, watchdog and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_err_saturate", WATCHDOG_TIME);

  epm_scrub_cfg_t                    cfg;
  epm_extent_id_t                    query_extent;
  logic            [   REGION_W-1:0] query_region;
  logic                              scrub_valid;
  epm_dec_req_t                      scrub_req;
  epm_line_t                         scrub_data;
  epm_scrub_line_t                   scrub_line;
  epm_err_report_t [SUBCHANNELS-1:0] ecc_reports;
  epm_err_report_t [   NREPORTS-1:0] reports;
  logic            [ERR_CLEAR_W-1:0] count_clear;
  epm_err_counts_t                   counts;
  epm_err_report_t                   first;
  logic            [      IRQ_W-1:0] irq_events;

  // Every line is owned and every request is taken at once
  epm_scrub #(
      .NREPORTS(NREPORTS)
  ) u_scrub (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .o_query_extent (query_extent),
      .o_query_region (query_region),
      .i_query_state  (EXT_ACTIVE),
      .i_query_cleared(1'b0),
      .o_scrub_valid  (scrub_valid),
      .o_scrub_req    (scrub_req),
      .o_scrub_data   (scrub_data),
      .i_scrub_ready  (1'b1),
      .i_scrub_line   (scrub_line),
      .i_ecc_report   (ecc_reports),
      .i_report       (reports),
      .i_protocol_err (1'b0),
      .i_count_clear  (count_clear),
      .o_counts       (counts),
      .o_first        (first),
      .o_irq_events   (irq_events)
  );

  // ==========================================================================
  // Model and stimulus state
  // ==========================================================================

  epm_rng                           rng;
  longint                           cycles;
  bit                               host_on;
  logic           [ERR_CLEAR_W-1:0] clear_next;

  // Counters after each past cycle, newest first
  int                               model         [ COUNTERS];
  int                               history       [COUNT_LAG] [COUNTERS];
  logic           [      IRQ_W-1:0] irq_expected;
  int                               history_valid;

  // Scrub read taken at the last edge, its line, then its detection
  bit                               line_due;
  logic           [       SC_W-1:0] line_sc;
  epm_dram_addr_t                   line_dram;
  bit                               detect_due;
  logic           [       SC_W-1:0] detect_sc;
  bit                               detect_ue;

  // Statistics per counter
  longint                           reached       [ COUNTERS];
  longint                           held_reports  [ COUNTERS];
  longint                           scrub_lines;

  // ==========================================================================
  // Cycle
  // ==========================================================================

  function automatic epm_err_report_t make_report(input epm_err_kind_e kind, input int sc);
    epm_err_report_t report;
    report       = '0;
    report.valid = 1'b1;
    report.kind  = kind;
    report.sc    = SC_W'(sc);
    report.dram  = epm_dram_addr_t'(rng.next64());
    report.host  = HOST_ID_W'(rng.next());
    return report;
  endfunction

  task automatic check_outputs();
    int seen[COUNTERS];
    seen = '{
        int'(counts.ce),
        int'(counts.ue),
        int'(counts.access),
        int'(counts.malformed),
        int'(counts.scrub_ce),
        int'(counts.scrub_ue)
    };
    if (history_valid >= COUNT_LAG) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (seen[k] != history[COUNT_LAG-1][k]) begin
          fail($sformatf(
               "cycle %0d: ERR_%s %0d, expected %0d",
               cycles,
               NAMES[k],
               seen[k],
               history[COUNT_LAG-1][k]
               ));
        end
      end
    end
    if (history_valid >= 1 && irq_events !== irq_expected) begin
      fail($sformatf("cycle %0d: interrupt events %b, expected %b", cycles, irq_events, irq_expected
           ));
    end
  endtask

  // Drives one cycle's inputs at the falling edge and advances the model
  task automatic step();
    int hits[COUNTERS];

    @(negedge clk);
    cycles++;
    check_outputs();

    // Line of the scrub read taken at the last edge, then its detection
    scrub_line = '0;
    if (line_due) begin
      scrub_line.valid = 1'b1;
      scrub_line.sc    = line_sc;
      scrub_line.dram  = line_dram;
      scrub_lines++;
    end

    ecc_reports = '0;
    reports     = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      if (detect_due && int'(detect_sc) == sc) begin
        ecc_reports[sc] = make_report(detect_ue ? ERR_UE : ERR_CE, sc);
      end else if (host_on && rng.chance(HOST_PERCENT)) begin
        ecc_reports[sc] = make_report(rng.chance(50) ? ERR_UE : ERR_CE, sc);
      end
    end
    for (int i = 0; i < NREPORTS; i++) begin
      if (host_on && rng.chance(HOST_PERCENT)) begin
        reports[i] = make_report(rng.chance(50) ? ERR_MALFORMED : ERR_ACCESS, 0);
      end
    end
    count_clear = clear_next;
    clear_next  = '0;

    // Reports of this cycle, the scrub detection counted twice
    for (int k = 0; k < COUNTERS; k++) hits[k] = 0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      if (ecc_reports[sc].valid) hits[ecc_reports[sc].kind]++;
    end
    for (int i = 0; i < NREPORTS; i++) begin
      if (reports[i].valid) hits[reports[i].kind]++;
    end
    if (detect_due) hits[detect_ue?CNT_SCRUB_UE : CNT_SCRUB_CE]++;

    // Saturating counts; a clear is only given in a cycle without reports
    for (int k = 0; k < COUNTERS; k++) begin
      if (count_clear[(k>=CNT_SCRUB_CE)?CLEAR_SCRUB : k]) begin
        if (hits[k] != 0) $fatal(1, "clear of ERR_%s given with a report", NAMES[k]);
        model[k] = 0;
      end else if (hits[k] != 0) begin
        if (model[k] == COUNT_MAX) held_reports[k]++;
        else if (model[k] + hits[k] >= COUNT_MAX) reached[k]++;
        model[k] = (model[k] + hits[k] > COUNT_MAX) ? COUNT_MAX : model[k] + hits[k];
      end
    end
    irq_expected              = '0;
    irq_expected[IRQ_CE]      = hits[CNT_CE] != 0;
    irq_expected[IRQ_UE]      = hits[CNT_UE] != 0;
    irq_expected[IRQ_ACCESS]  = hits[CNT_ACCESS] != 0;
    irq_expected[IRQ_MALFORM] = hits[CNT_MALFORMED] != 0;
    for (int h = COUNT_LAG - 1; h > 0; h--) history[h] = history[h-1];
    history[0] = model;
    history_valid++;

    // Handshake at the coming edge; every line is read clean, so no write-back
    detect_due = line_due;
    detect_sc  = line_sc;
    if (line_due) detect_ue = !detect_ue;
    line_due = 1'b0;
    if (scrub_valid) begin
      if (scrub_req.is_write) fail($sformatf("cycle %0d: write-back of a clean line", cycles));
      line_due  = 1'b1;
      line_sc   = scrub_req.sc;
      line_dram = scrub_req.dram;
    end
  endtask

  task automatic run_cycles(input int count);
    repeat (count) step();
  endtask

  // Stops every report and lets the walker finish its line
  task automatic go_quiet();
    host_on    = 1'b0;
    cfg.enable = 1'b0;
    run_cycles(QUIET_CYCLES);
    if (scrub_valid || line_due || detect_due) $fatal(1, "walker still busy after disable");
  endtask

  task automatic clear_counters(input logic [ERR_CLEAR_W-1:0] bits);
    clear_next = bits;
    run_cycles(QUIET_CYCLES);
  endtask

  function automatic bit all_held();
    foreach (model[k]) if (model[k] != COUNT_MAX) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : run
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd65535;
    rng           = new(seed);

    cycles        = 0;
    host_on       = 1'b0;
    clear_next    = '0;
    irq_expected  = '0;
    history_valid = 0;
    line_due      = 1'b0;
    detect_due    = 1'b0;
    detect_ue     = 1'b0;
    scrub_lines   = 0;
    foreach (model[k]) begin
      model[k]        = 0;
      reached[k]      = 0;
      held_reports[k] = 0;
    end
    cfg         = '{enable: 1'b0, interval: 24'd1};
    scrub_line  = '0;
    ecc_reports = '0;
    reports     = '0;
    count_clear = '0;
    rst_n       = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Host reports and scrub detections until every counter has held at
    // 65,535 for a while
    host_on    = 1'b1;
    cfg.enable = 1'b1;
    while (!all_held() && cycles < CYCLE_LIMIT) run_cycles(1000);
    run_cycles(HELD_CYCLES);
    go_quiet();
    check_eq("ERR_CE held", counts.ce, COUNT_MAX);
    check_eq("ERR_UE held", counts.ue, COUNT_MAX);
    check_eq("ERR_ACCESS held", counts.access, COUNT_MAX);
    check_eq("ERR_MALFORM held", counts.malformed, COUNT_MAX);
    check_eq("ERR_SCRUB.CE held", counts.scrub_ce, COUNT_MAX);
    check_eq("ERR_SCRUB.UE held", counts.scrub_ue, COUNT_MAX);

    // Each clear acts on its own counters only
    for (int bit_index = 0; bit_index < ERR_CLEAR_W; bit_index++) begin
      clear_counters(ERR_CLEAR_W'(1) << bit_index);
    end
    check_eq("counters after the clears", counts, '0);

    // Counting resumes from zero
    host_on    = 1'b1;
    cfg.enable = 1'b1;
    run_cycles(RESUME_CYCLES);
    go_quiet();
    check(counts.ce > 0 && counts.ce < COUNT_MAX, "ERR_CE did not count again after its clear");
    check(counts.scrub_ue > 0 && counts.scrub_ue < COUNT_MAX,
          "ERR_SCRUB.UE did not count again after its clear");

    $display("%0d cycles, %0d scrub lines", cycles, scrub_lines);
    for (int k = 0; k < COUNTERS; k++) begin
      $display("ERR_%s: reached 65,535 %0d times, %0d reports while held", NAMES[k], reached[k],
               held_reports[k]);
      check_stimulus({"times ERR_", NAMES[k], " reached 65,535"}, reached[k], 1);
      check_stimulus({"reports while held of ERR_", NAMES[k]}, held_reports[k], 100);
    end
    finish_test();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
