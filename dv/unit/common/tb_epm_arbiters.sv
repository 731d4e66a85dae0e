// ============================================================================
// tb_epm_arbiters.sv  Random tests of the pick, round-robin and age units
// ============================================================================

module tb_epm_arbiters;

  import epm_tb_util_pkg::*;

  localparam int PICK_CONFIGS = 5;
  localparam int PICK_SIZES[PICK_CONFIGS] = '{1, 3, 8, 33, 64};
  localparam int RR_CONFIGS = 4;
  localparam int RR_SIZES[RR_CONFIGS] = '{1, 3, 4, 7};
  localparam int AGE_CONFIGS = 3;
  localparam int AGE_SIZES[AGE_CONFIGS] = '{1, 5, 32};
  localparam int CYCLES = 30000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;
  localparam int CONFIGS = PICK_CONFIGS + RR_CONFIGS + AGE_CONFIGS;

  // ---- Random requests ----
  // Request vector of a random density, including empty and single bits
  function automatic logic [63:0] request(epm_rng rng, int size);
    logic [63:0] vector;
    int          density;
    vector  = '0;
    density = int'(rng.below(5));
    for (int i = 0; i < size; i++) begin
      case (density)
        0: vector[i] = 1'b0;
        1: vector[i] = rng.below(size) == 0;
        2: vector[i] = rng.chance(20);
        3: vector[i] = rng.chance(50);
        default: vector[i] = rng.chance(90);
      endcase
    end
    return vector;
  endfunction

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ---- Watchdog ----
  initial watchdog("tb_epm_arbiters", WATCHDOG_TIME);

  logic [CONFIGS-1:0] done;

  // ---- Lowest-index pick ----
  for (genvar g = 0; g < PICK_CONFIGS; g++) begin : g_pick
    localparam int N = PICK_SIZES[g];
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

    logic [      N-1:0] req;
    logic [      N-1:0] grant;
    logic [INDEX_W-1:0] index;
    logic               valid;

    epm_pick_first #(
        .N(N)
    ) u_dut (
        .i_req  (req),
        .o_grant(grant),
        .o_index(index),
        .o_valid(valid)
    );

    initial begin : run
      epm_rng         rng;
      logic  [N-1:0] expected;
      int            first;

      rng = new(32'h91c0_0000 + g);
      req = '0;
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        req = N'(request(rng, N));
        if (N <= 8 && cycle < (1 << N)) req = N'(cycle);
        #1;

        first = -1;
        for (int i = N - 1; i >= 0; i--) begin
          if (req[i]) first = i;
        end
        expected = '0;
        if (first >= 0) expected[first] = 1'b1;
        if (grant !== expected || valid !== (first >= 0) ||
            (first >= 0 && int'(index) != first)) begin
          $fatal(1, "pick N=%0d: req %b gave grant %b index %0d valid %b", N, req, grant, index,
                 valid);
        end
      end
      done[g] = 1'b1;
    end
  end

  // ---- Round robin ----
  for (genvar g = 0; g < RR_CONFIGS; g++) begin : g_rr
    localparam int N = RR_SIZES[g];
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

    logic               rst_n;
    logic [      N-1:0] req;
    logic               advance;
    logic [      N-1:0] grant;
    logic [INDEX_W-1:0] index;
    logic               valid;

    epm_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_req        (req),
        .i_advance    (advance),
        .o_grant      (grant),
        .o_grant_index(index),
        .o_grant_valid(valid)
    );

    initial begin : run
      epm_rng rng;
      int    pointer;
      int    expected;
      int    waiting [N];
      int    resets;
      int    wraps;

      rng     = new(32'h91c0_1000 + g);
      rst_n   = 1'b0;
      req     = '0;
      advance = 1'b0;
      pointer = 0;
      resets  = 0;
      wraps   = 0;
      for (int i = 0; i < N; i++) waiting[i] = 0;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Reset in mid-traffic, the model pointer returns to zero
        rst_n = !(cycle < 2 || rng.below(1000) == 0);
        if (!rst_n) begin
          pointer = 0;
          resets++;
          for (int i = 0; i < N; i++) waiting[i] = 0;
        end

        req     = N'(request(rng, N));
        advance = rng.chance(70);
        #1;

        // Model: first requester at or after the pointer, wrapping
        expected = -1;
        for (int step = 0; step < N; step++) begin
          if (expected < 0 && req[(pointer+step)%N]) expected = (pointer + step) % N;
        end
        if (rst_n) begin
          if (valid !== (expected >= 0)) begin
            $fatal(1, "rr N=%0d cycle %0d: valid %b, model %0d", N, cycle, valid, expected);
          end
          if (expected >= 0 && (grant !== N'(1) << expected || int'(index) != expected)) begin
            $fatal(1, "rr N=%0d cycle %0d: req %b pointer %0d gave grant %b index %0d", N, cycle,
                   req, pointer, grant, index);
          end
          if (expected < 0 && grant !== '0) begin
            $fatal(1, "rr N=%0d cycle %0d: grant %b without requests", N, cycle, grant);
          end

          // Fairness: a requester passed over on N advances in a row is starved
          for (int i = 0; i < N; i++) begin
            if (!req[i] || (expected == i && advance)) begin
              waiting[i] = 0;
            end else if (advance && expected >= 0) begin
              waiting[i]++;
              if (waiting[i] >= N) begin
                $fatal(1, "rr N=%0d cycle %0d: requester %0d passed over %0d times", N, cycle, i,
                       waiting[i]);
              end
            end
          end
          if (advance && expected >= 0) begin
            if (expected == N - 1) wraps++;
            pointer = (expected + 1) % N;
          end
        end
      end

      if (resets == 0 || wraps < 100) begin
        $fatal(1, "rr N=%0d: stimulus too weak (resets %0d, wraps %0d)", N, resets, wraps);
      end
      done[PICK_CONFIGS+g] = 1'b1;
    end
  end

  // ---- Age matrix ----
  for (genvar g = 0; g < AGE_CONFIGS; g++) begin : g_age
    localparam int N = AGE_SIZES[g];
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

    logic               rst_n;
    logic               alloc_valid;
    logic [INDEX_W-1:0] alloc_index;
    logic               free_valid;
    logic [INDEX_W-1:0] free_index;
    logic [      N-1:0] req;
    logic [      N-1:0] oldest;
    logic               valid;

    epm_age_matrix #(
        .N(N)
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_alloc_valid(alloc_valid),
        .i_alloc_index(alloc_index),
        .i_free_valid (free_valid),
        .i_free_index (free_index),
        .i_req        (req),
        .o_oldest     (oldest),
        .o_valid      (valid)
    );

    initial begin : run
      epm_rng  rng;
      bit     in_use      [N];
      longint stamp       [N];
      longint next_stamp;
      int     candidates  [$];
      int     expected;
      int     fill_target;
      int     resets;
      int     both_cycles;
      int     full_cycles;
      int     ignored;
      longint best;

      rng         = new(32'h91c0_2000 + g);
      rst_n       = 1'b0;
      alloc_valid = 1'b0;
      alloc_index = '0;
      free_valid  = 1'b0;
      free_index  = '0;
      req         = '0;
      next_stamp  = 0;
      fill_target = N / 2;
      resets      = 0;
      both_cycles = 0;
      full_cycles = 0;
      ignored     = 0;
      for (int i = 0; i < N; i++) in_use[i] = 1'b0;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Reset in mid-traffic empties the model
        rst_n = !(cycle < 2 || rng.below(2000) == 0);
        if (!rst_n) begin
          resets++;
          for (int i = 0; i < N; i++) in_use[i] = 1'b0;
        end
        if (cycle % 400 == 0) fill_target = int'(rng.below(N + 1));

        // Requests, sometimes from entries not in use, which must be ignored
        req = N'(request(rng, N));
        for (int i = 0; i < N; i++) begin
          if (req[i] && !in_use[i]) ignored++;
        end

        // Free an entry in use, steering the occupancy toward a moving target
        candidates.delete();
        for (int i = 0; i < N; i++) begin
          if (in_use[i]) candidates.push_back(i);
        end
        free_valid = candidates.size() > 0 && rng.chance(candidates.size() > fill_target ? 70 : 25);
        if (free_valid) free_index = INDEX_W'(candidates[rng.below(candidates.size())]);

        // Allocate a different entry that is not in use
        candidates.delete();
        for (int i = 0; i < N; i++) begin
          if (!in_use[i] && !(free_valid && int'(free_index) == i)) candidates.push_back(i);
        end
        alloc_valid = candidates.size() > 0 &&
            rng.chance(candidates.size() > N - fill_target ? 70 : 25);
        if (alloc_valid) alloc_index = INDEX_W'(candidates[rng.below(candidates.size())]);
        #1;

        // Model: oldest requesting entry in use
        expected = -1;
        best     = 0;
        for (int i = 0; i < N; i++) begin
          if (req[i] && in_use[i] && (expected < 0 || stamp[i] < best)) begin
            expected = i;
            best     = stamp[i];
          end
        end
        if (rst_n) begin
          if (valid !== (expected >= 0) || (expected >= 0 && oldest !== N'(1) << expected) ||
              (expected < 0 && oldest !== '0)) begin
            $fatal(1, "age N=%0d cycle %0d: req %b gave oldest %b, model entry %0d", N, cycle, req,
                   oldest, expected);
          end
          if (alloc_valid && free_valid) both_cycles++;

          // Model update for the coming edge
          if (free_valid) in_use[free_index] = 1'b0;
          if (alloc_valid) begin
            in_use[alloc_index] = 1'b1;
            stamp[alloc_index]  = next_stamp;
            next_stamp++;
          end
          full_cycles += (candidates.size() == 0) ? 1 : 0;
        end
      end

      if (resets == 0 || ignored == 0 || (N > 1 && (both_cycles < 100 || full_cycles < 100))) begin
        $fatal(1, "age N=%0d: stimulus too weak (resets %0d, both %0d, full %0d)", N, resets,
               both_cycles, full_cycles);
      end
      done[PICK_CONFIGS+RR_CONFIGS+g] = 1'b1;
    end
  end

  // ---- End of test ----
  initial begin
    done = '0;
    wait (done == '1);
    finish_test();
  end

endmodule
