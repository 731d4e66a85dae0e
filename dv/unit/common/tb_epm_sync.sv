// ============================================================================
// tb_epm_sync.sv  Random test of the synchronizer wrappers
// ============================================================================

module tb_epm_sync;

  import epm_tb_util_pkg::*;

  localparam int CYCLES = 20000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;
  localparam int SYNC_CONFIGS = 3;
  localparam int SYNC_WIDTHS[SYNC_CONFIGS] = '{1, 5, 12};
  localparam int SYNC_STAGES[SYNC_CONFIGS] = '{2, 3, 2};
  localparam int RESET_CONFIGS = 2;
  localparam int RESET_STAGES[RESET_CONFIGS] = '{2, 4};
  localparam int CONFIGS = SYNC_CONFIGS + RESET_CONFIGS;

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ---- Watchdog ----
  initial watchdog("tb_epm_sync", WATCHDOG_TIME);

  logic [CONFIGS-1:0] done;

  // ---- Bit and bus synchronizer ----
  for (genvar g = 0; g < SYNC_CONFIGS; g++) begin : g_sync
    localparam int WIDTH = SYNC_WIDTHS[g];
    localparam int STAGES = SYNC_STAGES[g];
    localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'(32'h5a5 >> g);

    logic             rst_n;
    logic [WIDTH-1:0] data_in;
    logic [WIDTH-1:0] data_out;

    epm_sync #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE),
        .STAGES     (STAGES)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_data (data_in),
        .o_data (data_out)
    );

    initial begin : run
      epm_rng             rng;
      logic  [WIDTH-1:0] history[$];
      int                resets;

      rng     = new(32'h3c5a_0000 + g);
      rst_n   = 1'b0;
      data_in = '0;
      resets  = 0;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Output is the input of STAGES cycles ago, or the reset value
        if (cycle > 0) begin
          if (history.size() < STAGES) begin
            if (data_out !== RESET_VALUE) begin
              $fatal(1, "sync %0d cycle %0d: %h, expected reset value %h", g, cycle, data_out,
                     RESET_VALUE);
            end
          end else if (data_out !== history[0]) begin
            $fatal(1, "sync %0d cycle %0d: %h, expected %h", g, cycle, data_out, history[0]);
          end
          if (history.size() == STAGES) void'(history.pop_front());
        end

        rst_n = !(cycle < 2 || rng.chance(1));
        if (!rst_n) begin
          history.delete();
          resets++;
        end
        data_in = WIDTH'(rng.next());
        if (rst_n) history.push_back(data_in);
      end

      if (resets < 50) $fatal(1, "sync %0d: only %0d resets", g, resets);
      done[g] = 1'b1;
    end
  end

  // ---- Reset synchronizer ----
  for (genvar g = 0; g < RESET_CONFIGS; g++) begin : g_reset
    localparam int STAGES = RESET_STAGES[g];

    logic rst_in_n;
    logic rst_out_n;

    epm_reset_sync #(
        .STAGES(STAGES)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_in_n),
        .o_rst_n(rst_out_n)
    );

    initial begin : run
      epm_rng rng;
      logic  history[$];
      int    pulses;
      int    hold;

      rng      = new(32'h3c5a_1000 + g);
      rst_in_n = 1'b0;
      pulses   = 0;
      hold     = 3;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Both edges of the reset arrive STAGES cycles late
        if (history.size() == STAGES) begin
          if (rst_out_n !== history[0]) begin
            $fatal(1, "reset sync %0d cycle %0d: %b, expected %b", g, cycle, rst_out_n, history[0]);
          end
          void'(history.pop_front());
        end

        // Random levels held from one to six cycles
        if (hold == 0) begin
          rst_in_n = rng.chance(60);
          hold     = 1 + int'(rng.next() % 6);
          if (!rst_in_n) pulses++;
        end
        hold--;
        history.push_back(rst_in_n);
      end

      if (pulses < 100) $fatal(1, "reset sync %0d: only %0d resets", g, pulses);
      done[SYNC_CONFIGS+g] = 1'b1;
    end
  end

  // ---- End of test ----
  initial begin
    done = '0;
    wait (done == '1);
    finish_test();
  end

endmodule
