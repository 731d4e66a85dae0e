// ============================================================================
// tb_fv_refresh.sv  Random run of the refresh proof harness
// ============================================================================

module tb_fv_refresh;

  import epm_pkg::*;
  import epm_tb_util_pkg::*;

  // Each mode with the bound of its own proof task, and each postponement
  // limit of the proof
  localparam int LIMITS = 3;
  localparam int RUNS = 2 * LIMITS;
  localparam int SERVICE = 4;
  localparam int REFI_MIN_ALL_BANK = 80;
  localparam int REFI_MIN_SAME_BANK = 320;
  localparam int REFI_MAX = 1024;
  localparam int BOUND_ALL_BANK = 9;
  localparam int BOUND_SAME_BANK = 60;
  localparam int CYCLES = 200000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_fv_refresh", WATCHDOG_TIME);

  logic [RUNS-1:0] done;

  initial begin
    wait (done == '1);
    finish_test();
  end

  // ---- Harnesses ----
  // The harness keeps its assumptions, which Verilator checks like
  // assertions, so a draw that breaks one fails the run.
  for (genvar run = 0; run < RUNS; run++) begin : g_run
    localparam bit SAME_BANK = run >= LIMITS;
    localparam int POSTPONE_MAX = run % LIMITS + 1;
    localparam int BOUND = SAME_BANK ? BOUND_SAME_BANK : BOUND_ALL_BANK;
    localparam int REFI_MIN = SAME_BANK ? REFI_MIN_SAME_BANK : REFI_MIN_ALL_BANK;

    logic             rst_n;
    epm_refresh_cfg_t cfg;
    epm_timing_t      timing;
    logic             temp_hot;
    logic             ref_done;
    epm_lat_wait_t    lat_wait;

    fv_epm_refresh #(
        .SAME_BANK    (SAME_BANK),
        .SERVICE      (SERVICE),
        .REFI_MIN     (REFI_MIN),
        .REFI_MAX     (REFI_MAX),
        .POSTPONE_MAX (POSTPONE_MAX),
        .SERVICE_BOUND(BOUND)
    ) u_fv (
        .clk     (clk),
        .rst_n   (rst_n),
        .cfg     (cfg),
        .timing  (timing),
        .temp_hot(temp_hot),
        .ref_done(ref_done),
        .lat_wait(lat_wait)
    );

    // ---- Stimulus ----
    // Inputs change at the falling edge, and the settings hold from the
    // first cycle. An urgent request that has waited SERVICE - 1 cycles
    // finishes.
    epm_rng rng;
    int     refi;
    int     service;
    int     waits;
    int     longest;
    longint urgent_done;
    longint refreshes;

    initial begin
      // tREFI in DRAM clocks, held for the whole run, with its own value for
      // the all-bank runs where given
      if (!$value$plusargs("refi=%d", refi)) refi = REFI_MIN;
      if (!SAME_BANK) void'($value$plusargs("refi_all_bank=%d", refi));
      if (refi < REFI_MIN || refi > REFI_MAX) $fatal(1, "+refi=%0d out of range", refi);

      rng              = new(32'h7e1f_0000 + 32'(run));
      done[run]        = 1'b0;
      rst_n            = 1'b0;
      cfg              = '0;
      cfg.enable       = 1'b1;
      cfg.same_bank    = SAME_BANK;
      cfg.t_refi       = REFI_W'(refi);
      cfg.postpone_max = 4'(POSTPONE_MAX);
      timing           = '0;
      temp_hot         = 1'b0;
      ref_done         = 1'b0;
      lat_wait         = '0;
      service          = 50;
      waits            = 20;
      longest          = 0;
      urgent_done      = 0;
      refreshes        = 0;

      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (rng.chance(1)) begin
          service = rng.range(0, 100);
          waits   = rng.range(0, 90);
        end

        // A reset now and then, with new timings
        rst_n = rng.below(40000) != 0;
        if (!rst_n) begin
          timing.t_rfcsb = TIM_LONG_W'(rng.range(0, 200));
          timing.t_rcd   = TIM_W'(rng.range(0, 40));
        end

        if (rng.chance(1)) temp_hot = !temp_hot;
        for (int bank = 0; bank < RANKS * BANKS_PER_BG; bank++) begin
          if (rng.chance(10)) lat_wait[bank] = rng.chance(waits);
        end

        ref_done = u_fv.ref_req.valid &&
            (rng.chance(service) || (u_fv.ref_req.urgent && (int'(u_fv.service_r) >= SERVICE - 1)));
      end

      check_stimulus($sformatf("run %0d refreshes", run), refreshes, CYCLES / 200);
      check_stimulus($sformatf("run %0d urgent refreshes", run), urgent_done, CYCLES / 2000);
      $display(
          "%s, T_REFI %0d, POSTPONE_MAX %0d: %0d refreshes, %0d urgent, longest urgent wait %0d of %0d",
          SAME_BANK ? "same-bank" : "all-bank", refi, POSTPONE_MAX, refreshes, urgent_done,
          longest, BOUND);
      done[run] = 1'b1;
    end

    // ---- Measures of the stimulus ----
    always @(posedge clk) begin
      if (rst_n && ref_done) begin
        refreshes++;
        if (u_fv.ref_req.urgent) urgent_done++;
      end
      for (int r = 0; r < RANKS; r++) begin
        if (int'(u_fv.urgent_wait_r[r]) > longest) longest = int'(u_fv.urgent_wait_r[r]);
      end
    end
  end

endmodule
