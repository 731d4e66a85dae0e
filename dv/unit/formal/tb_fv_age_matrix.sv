// ============================================================================
// tb_fv_age_matrix.sv  Random run of the age matrix proof harness
// ============================================================================

module tb_fv_age_matrix;

  import epm_tb_util_pkg::*;

  localparam int N = 4;
  localparam int INDEX_W = 2;
  localparam int READY = 2;
  localparam int BOUND = 7;
  localparam int CYCLES = 200000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_fv_age_matrix", WATCHDOG_TIME);

  // ---- Harness ----
  // The harness keeps its assumptions, which Verilator checks like
  // assertions, so a draw that breaks one fails the run.
  logic               rst_n;
  logic               alloc_valid;
  logic [INDEX_W-1:0] alloc_index;
  logic [      N-1:0] req;

  fv_epm_age_matrix #(
      .N      (N),
      .INDEX_W(INDEX_W),
      .READY  (READY),
      .BOUND  (BOUND)
  ) u_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index),
      .req        (req)
  );

  // ---- Stimulus ----
  // Inputs change at the falling edge, from the harness state of the last
  // rising edge. An entry that has idled for READY - 1 cycles must request.
  epm_rng rng;
  int     density;
  int     longest;
  longint issues;

  initial begin
    rng         = new(32'h5eed_a9e1);
    rst_n       = 1'b0;
    alloc_valid = 1'b0;
    alloc_index = '0;
    req         = '0;
    density     = 50;
    longest     = 0;
    issues      = 0;

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (rng.chance(1)) density = rng.range(5, 95);
      rst_n = rng.below(20000) != 0;

      alloc_valid = 1'b0;
      if (rng.chance(density) && (u_fv.live_r != '1)) begin
        int pick;
        pick = rng.range(0, N - 1);
        while (u_fv.live_r[pick]) pick = (pick + 1) % N;
        alloc_valid = 1'b1;
        alloc_index = INDEX_W'(pick);
      end else begin
        alloc_index = INDEX_W'(rng.range(0, N - 1));
      end

      for (int i = 0; i < N; i++) begin
        req[i] = rng.chance(100 - density) ||
            (u_fv.live_r[i] && (int'(u_fv.idle_r[i]) >= READY - 1));
      end
    end

    check_stimulus("issues", issues, CYCLES / 4);
    check_stimulus("longest wait to issue", longint'(longest), BOUND - 2);
    $display("issues %0d, longest wait %0d cycles, bound %0d", issues, longest, BOUND);
    finish_test();
  end

  // ---- Measures of the stimulus ----
  always @(posedge clk) begin
    if (rst_n && u_fv.found) begin
      issues++;
      for (int i = 0; i < N; i++) begin
        if (u_fv.oldest[i] && (int'(u_fv.wait_r[i]) > longest)) longest = int'(u_fv.wait_r[i]);
      end
    end
  end

endmodule
