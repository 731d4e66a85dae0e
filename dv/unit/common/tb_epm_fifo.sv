// ============================================================================
// tb_epm_fifo.sv  Random test of epm_fifo against a queue
// ============================================================================

module tb_epm_fifo;

  import epm_tb_util_pkg::*;

  localparam int WIDTH = 16;
  localparam int CONFIGS = 6;
  localparam int DEPTHS[CONFIGS] = '{1, 2, 3, 4, 5, 8};
  localparam int CYCLES = 40000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ---- Watchdog ----
  initial watchdog("tb_epm_fifo", WATCHDOG_TIME);

  // ---- One DUT per depth ----
  logic [CONFIGS-1:0] done;

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int DEPTH = DEPTHS[g];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic               rst_n;
    logic               push;
    logic [  WIDTH-1:0] push_data;
    logic               full;
    logic               pop;
    logic [  WIDTH-1:0] head_data;
    logic               empty;
    logic [COUNT_W-1:0] count;

    epm_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push),
        .i_data (push_data),
        .o_full (full),
        .i_pop  (pop),
        .o_data (head_data),
        .o_empty(empty),
        .o_count(count)
    );

    initial begin : run
      epm_rng             rng;
      logic  [WIDTH-1:0] model        [$];
      int                push_percent;
      int                pop_percent;
      int                reset_cycles;
      bit                reset_ended;
      int                full_hits;
      int                empty_hits;
      int                full_swaps;
      int                resets;
      int                first_pushes;

      rng          = new(32'h1234_0000 + g);
      done[g]      = 1'b0;
      rst_n        = 1'b0;
      push         = 1'b0;
      pop          = 1'b0;
      push_data    = '0;
      reset_cycles = 3;
      reset_ended  = 1'b0;
      push_percent = 50;
      pop_percent  = 50;
      full_hits    = 0;
      empty_hits   = 0;
      full_swaps   = 0;
      resets       = 0;
      first_pushes = 0;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Outputs against the model
        if (rst_n) begin
          if (empty !== (model.size() == 0)) begin
            $fatal(1, "depth %0d cycle %0d: empty %b, model holds %0d", DEPTH, cycle, empty,
                   model.size());
          end
          if (full !== (model.size() == DEPTH)) begin
            $fatal(1, "depth %0d cycle %0d: full %b, model holds %0d", DEPTH, cycle, full,
                   model.size());
          end
          if (int'(count) != model.size()) begin
            $fatal(1, "depth %0d cycle %0d: count %0d, model holds %0d", DEPTH, cycle, count,
                   model.size());
          end
          if (model.size() > 0 && head_data !== model[0]) begin
            $fatal(1, "depth %0d cycle %0d: head %h, expected %h", DEPTH, cycle, head_data,
                   model[0]);
          end
          if (full) full_hits++;
          if (empty) empty_hits++;
        end

        // Traffic mix changes every few hundred cycles
        if (cycle % 300 == 0) begin
          case (rng.below(
              3
          ))
            0: begin
              push_percent = 80;
              pop_percent  = 30;
            end
            1: begin
              push_percent = 30;
              pop_percent  = 80;
            end
            default: begin
              push_percent = 60;
              pop_percent  = 60;
            end
          endcase
        end

        // Reset in mid-traffic
        if (reset_cycles > 0) begin
          reset_cycles--;
        end else if (cycle > 100 && rng.chance(1) && rng.chance(30)) begin
          reset_cycles = 1 + int'(rng.below(4));
          resets++;
        end
        reset_ended = !rst_n && (reset_cycles == 0);
        rst_n       = (reset_cycles == 0);

        // Next request, also driven during reset, where it must be ignored
        push_data   = WIDTH'(rng.next());
        pop         = (rst_n ? !empty : 1'b1) && rng.chance(pop_percent);
        push        = rng.chance(push_percent);
        if (reset_ended) begin
          push = 1'b1;
          first_pushes++;
        end
        if (rst_n && full && !pop) begin
          push = 1'b0;
        end

        // Model update for the coming edge
        if (!rst_n) begin
          model.delete();
        end else begin
          if (push && full && pop) full_swaps++;
          if (pop) void'(model.pop_front());
          if (push) model.push_back(push_data);
        end
      end

      if (full_hits == 0 || empty_hits == 0 || resets == 0 || first_pushes == 0 ||
          full_swaps == 0) begin
        $fatal(1, "depth %0d: stimulus missed a case (full %0d empty %0d swap %0d reset %0d)",
               DEPTH, full_hits, empty_hits, full_swaps, resets);
      end
      $display("depth %0d: full %0d, empty %0d, push and pop when full %0d, resets %0d", DEPTH,
               full_hits, empty_hits, full_swaps, resets);
      done[g] = 1'b1;
    end
  end

  // ---- End of test ----
  initial begin
    wait (done == '1);
    finish_test();
  end

endmodule
