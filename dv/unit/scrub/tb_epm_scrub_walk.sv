// ============================================================================
// tb_epm_scrub_walk.sv  Patrol walker interval and ownership
// ============================================================================

module tb_epm_scrub_walk;

  import epm_pkg::*;
  import epm_decode_pkg::*;
  import epm_tb_util_pkg::*;

  // Error reports, counters and the capture are covered by err_saturate
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int HALF_PERIOD = 834;
  localparam int NREPORTS = 10;
  localparam int INTERVAL = 400;
  localparam int LONG_INTERVAL = 1000;
  localparam int ENABLE_DELAY = 4;
  localparam int FOUND_DELAY = 3;
  localparam int LOOKUP_CYCLES = 2;
  localparam longint CYCLE_LIMIT = 400000;
  localparam longint WATCHDOG_TIME = (CYCLE_LIMIT + 1000) * 2 * HALF_PERIOD;

  // ==========================================================================
  // Clock, watchdog and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_scrub_walk", WATCHDOG_TIME);

  epm_scrub_cfg_t                 cfg;
  epm_extent_id_t                 query_extent;
  logic            [REGION_W-1:0] query_region;
  epm_ext_state_e                 query_state;
  logic                           scrub_valid;
  epm_dec_req_t                   scrub_req;
  epm_line_t                      scrub_data;
  epm_scrub_line_t                scrub_line;
  epm_err_counts_t                counts;
  epm_err_report_t                first;
  logic            [   IRQ_W-1:0] irq_events;

  epm_scrub #(
      .NREPORTS(NREPORTS)
  ) u_scrub (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .o_query_extent (query_extent),
      .o_query_region (query_region),
      .i_query_state  (query_state),
      .i_query_cleared(1'b0),
      .o_scrub_valid  (scrub_valid),
      .o_scrub_req    (scrub_req),
      .o_scrub_data   (scrub_data),
      .i_scrub_ready  (1'b1),
      .i_scrub_line   (scrub_line),
      .i_ecc_report   ('0),
      .i_report       ('0),
      .i_protocol_err (1'b0),
      .i_count_clear  ('0),
      .o_counts       (counts),
      .o_first        (first),
      .o_irq_events   (irq_events)
  );

  // ==========================================================================
  // Extent states and the scrub line return
  // ==========================================================================

  // The extent manager answers the query one cycle later
  epm_ext_state_e states[EXTENTS];

  always_ff @(posedge clk) query_state <= states[query_extent];

  // Edges are counted from reset. A hand-off is a request seen with ready
  // at an edge.
  epm_rng       rng;
  longint       edge_count;
  int           latency;
  bit           correct_next;
  longint       read_edges    [$];
  epm_dec_req_t read_reqs     [$];
  longint       finish_edge;
  longint       return_edge;
  bit           line_open;
  bit           write_due;
  epm_line_t    written_data;
  epm_line_t    returned_data;
  int           writes;

  // One process per edge, so that the count, the hand-offs and the line
  // return are seen in a fixed order
  always @(posedge clk) begin
    edge_count++;

    // Hand-offs
    if (rst_n && scrub_valid) begin
      if (!scrub_req.is_write) begin
        check(!line_open, "scrub read presented while a line is open");
        read_edges.push_back(edge_count);
        read_reqs.push_back(scrub_req);
        line_open   = 1'b1;
        return_edge = edge_count + longint'(latency);
      end else begin
        check(write_due, "scrub write-back without a corrected line");
        check(scrub_data == returned_data, "scrub write-back data differ from the corrected line");
        write_due   = 1'b0;
        line_open   = 1'b0;
        finish_edge = edge_count;
        writes++;
      end
    end

    // Line taken back at this edge
    if (rst_n && scrub_line.valid) begin
      if (scrub_line.corrected) begin
        write_due     = 1'b1;
        returned_data = scrub_line.data;
      end else begin
        line_open   = 1'b0;
        finish_edge = edge_count;
      end
    end

    // Line return for the next edge
    #1;
    scrub_line = '0;
    if (line_open && !write_due && edge_count + 1 == return_edge) begin
      scrub_line.valid     = 1'b1;
      scrub_line.sc        = read_reqs[$].sc;
      scrub_line.dram      = read_reqs[$].dram;
      scrub_line.corrected = correct_next;
      for (int w = 0; w < LINE_BITS / 32; w++) scrub_line.data[w*32+:32] = rng.next();
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  // Sets the settings just after an edge and returns that edge
  task automatic set_cfg(input bit enable, input int interval, output longint at_edge);
    @(posedge clk);
    #2;
    cfg.enable   = enable;
    cfg.interval = 24'(interval);
    at_edge      = edge_count;
  endtask

  task automatic wait_reads(input int count, input longint limit);
    longint start;
    int     already;
    start   = edge_count;
    already = read_edges.size();
    while (read_edges.size() < already + count && edge_count < start + limit) @(posedge clk);
    check(read_edges.size() >= already + count, $sformatf(
          "%0d scrub reads in %0d cycles, expected %0d", read_edges.size() - already, limit, count
          ));
    @(posedge clk);
  endtask

  function automatic void expect_edge(input longint seen, input longint expected,
                                      input string what);
    check(seen == expected, $sformatf(
          "%s: scrub read handed over at edge %0d, expected %0d", what, seen, expected));
  endfunction

  // Reads while enabled without a pause: each follows the later of the
  // previous read plus the interval and the previous finish plus three
  task automatic steady(input int count, input int interval, input string what);
    longint previous;
    longint finished;
    int     first_index;
    first_index = read_edges.size();
    for (int n = 0; n < count; n++) begin
      latency      = int'(rng.range(10, 60));
      correct_next = rng.chance(30);
      previous     = read_edges[$];
      wait_reads(1, 10 * (interval + 100));
      finished = finish_edge;
      expect_edge(read_edges[$],
                  (previous + longint'((interval == 0) ? 1 : interval) >
                                  finished + FOUND_DELAY) ? previous + longint'((interval == 0) ?
                                  1 : interval) : finished + FOUND_DELAY,
                  $sformatf("%s read %0d", what, n));
      check(read_reqs[$].extent == read_reqs[first_index-1].extent, $sformatf(
            "%s read %0d left the owned extent", what, n));
    end
  endtask

  initial begin
    longint at_edge;
    longint last;

    rng          = new(32'h5c7b_0001);
    edge_count   = 0;
    latency      = 30;
    correct_next = 1'b0;
    line_open    = 1'b0;
    write_due    = 1'b0;
    writes       = 0;
    finish_edge  = 0;
    return_edge  = 0;
    scrub_line   = '0;
    cfg          = '{enable: 1'b0, interval: 24'(INTERVAL)};
    foreach (states[e]) states[e] = EXT_FREE;
    states[0] = EXT_ACTIVE;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    // ---- First enable after reset: the interval counts as ended ----
    set_cfg(1'b1, INTERVAL, at_edge);
    wait_reads(1, 100);
    expect_edge(read_edges[0], at_edge + ENABLE_DELAY, "first enable after reset");
    check(read_reqs[0].extent == '0 && !read_reqs[0].is_write, "first scrub read not in extent 0");

    // ---- Steady rate ----
    steady(20, INTERVAL, "steady");

    // ---- Long pause: the next read comes at once ----
    while (line_open) @(posedge clk);
    set_cfg(1'b0, INTERVAL, at_edge);
    repeat (3 * INTERVAL) @(posedge clk);
    set_cfg(1'b1, INTERVAL, at_edge);
    wait_reads(1, 100);
    expect_edge(read_edges[$], at_edge + ENABLE_DELAY, "enable after a long pause");
    steady(3, INTERVAL, "after a long pause");

    // ---- Short pause: the pause counts towards the interval ----
    last = read_edges[$];
    repeat (INTERVAL / 4) @(posedge clk);
    set_cfg(1'b0, INTERVAL, at_edge);
    repeat (INTERVAL / 4) @(posedge clk);
    set_cfg(1'b1, INTERVAL, at_edge);
    wait_reads(1, 2 * INTERVAL);
    expect_edge(read_edges[$], last + INTERVAL, "across a short pause");

    // ---- A longer INTERVAL applies to the interval under way ----
    last = read_edges[$];
    repeat (INTERVAL / 2) @(posedge clk);
    set_cfg(1'b1, LONG_INTERVAL, at_edge);
    wait_reads(1, 2 * LONG_INTERVAL);
    expect_edge(read_edges[$], last + LONG_INTERVAL, "after INTERVAL grew");
    steady(3, LONG_INTERVAL, "at the long INTERVAL");

    // ---- A shorter INTERVAL below the cycles counted ends the interval ----
    // The write applies two edges after it, in the cycle the read is presented
    last = read_edges[$];
    repeat (INTERVAL + 50) @(posedge clk);
    set_cfg(1'b1, INTERVAL, at_edge);
    wait_reads(1, 100);
    expect_edge(read_edges[$], at_edge + 2, "after INTERVAL shrank");
    steady(3, INTERVAL, "after INTERVAL shrank");

    // ---- INTERVAL 0 and 1: reads follow the line finish ----
    set_cfg(1'b1, 1, at_edge);
    wait_reads(1, 2 * LONG_INTERVAL);
    steady(20, 1, "INTERVAL 1");
    set_cfg(1'b1, 0, at_edge);
    wait_reads(1, 200);
    steady(20, 0, "INTERVAL 0");

    // ---- A held line that stops being owned is skipped ----
    // Extent 0 goes Free while its next line is held, and the walker moves
    // to extent 5 after looking up extents 0 to 5.
    set_cfg(1'b1, LONG_INTERVAL, at_edge);
    wait_reads(1, 2 * LONG_INTERVAL);
    while (line_open) @(posedge clk);
    repeat (20) @(posedge clk);
    last = read_edges[$];
    states[5] = EXT_ACTIVE;
    states[0] = EXT_FREE;
    wait_reads(1, 2 * LONG_INTERVAL);
    check(read_reqs[$].extent == 5, $sformatf(
          "scrub read in extent %0d after extent 0 went Free, expected 5", read_reqs[$].extent));
    expect_edge(read_edges[$], last + LONG_INTERVAL, "first read in extent 5");

    // ---- Skipped extents take two cycles each and no interval ----
    // After a reset the walker starts at extent 0, skips 0 to 4 and reads 5
    while (line_open) @(posedge clk);
    rst_n = 1'b0;
    cfg.enable = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    set_cfg(1'b1, INTERVAL, at_edge);
    wait_reads(1, 200);
    check(read_reqs[$].extent == 5, "first read after reset not in extent 5");
    expect_edge(read_edges[$], at_edge + ENABLE_DELAY + LOOKUP_CYCLES * 5, "skip of five extents");

    check_stimulus("scrub write-backs", writes, 5);
    $display("tb_epm_scrub_walk: %0d scrub reads and %0d write-backs checked", read_edges.size(),
             writes);
    finish_test();
  end

endmodule
