// ============================================================================
// tb_epm_ram_1r1w.sv  Random test of epm_ram_1r1w against an array
// ============================================================================

module tb_epm_ram_1r1w;

  import epm_tb_util_pkg::*;

  localparam int CONFIGS = 3;
  localparam int WIDTHS[CONFIGS] = '{512, 40, 7};
  localparam int DEPTHS[CONFIGS] = '{32, 24, 2};
  localparam int CYCLES = 30000;
  localparam int HALF_PERIOD = 834;
  localparam longint WATCHDOG_TIME = 64'(CYCLES + 1000) * 2 * HALF_PERIOD;

  // ---- Clock ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ---- Watchdog ----
  initial watchdog("tb_epm_ram_1r1w", WATCHDOG_TIME);

  // ---- One DUT per shape ----
  logic [CONFIGS-1:0] done;

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int WIDTH = WIDTHS[g];
    localparam int DEPTH = DEPTHS[g];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;

    epm_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk    (clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );

    initial begin : run
      epm_rng             rng;
      logic  [WIDTH-1:0] model         [DEPTH];
      bit                written       [DEPTH];
      logic  [WIDTH-1:0] expected;
      bit                expect_known;
      bit                read_issued;
      logic  [WIDTH-1:0] last_data;
      int                checked_reads;
      int                collisions;
      int                holds;

      rng           = new(32'h7a3e_0000 + g);
      wr_en         = 1'b0;
      rd_en         = 1'b0;
      wr_addr       = '0;
      rd_addr       = '0;
      wr_data       = '0;
      expected      = '0;
      expect_known  = 1'b0;
      read_issued   = 1'b0;
      last_data     = '0;
      checked_reads = 0;
      collisions    = 0;
      holds         = 0;
      for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Read data against the array, or held when no read was issued
        if (read_issued) begin
          if (expect_known) begin
            if (rd_data !== expected) begin
              $fatal(1, "config %0d cycle %0d: read %h, expected %h", g, cycle, rd_data, expected);
            end
            checked_reads++;
          end
        end else if (cycle > 0) begin
          if (rd_data !== last_data) begin
            $fatal(1, "config %0d cycle %0d: read data changed without a read", g, cycle);
          end
          holds++;
        end
        last_data = rd_data;

        // Next accesses, often to one address
        wr_en = rng.chance(cycle < 4 * DEPTH ? 90 : 50);
        rd_en = rng.chance(60);
        wr_addr = ADDR_W'(rng.below(DEPTH));
        rd_addr = rng.chance(25) ? wr_addr : ADDR_W'(rng.below(DEPTH));
        for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
          wr_data = WIDTH'({wr_data, rng.next()});
        end
        if (wr_en && rd_en && wr_addr == rd_addr && written[rd_addr]) collisions++;

        // The read sees the array before this cycle's write
        read_issued  = rd_en;
        expect_known = rd_en && written[rd_addr];
        if (rd_en) expected = model[rd_addr];
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
      end

      if (checked_reads < 1000 || collisions < 100 || holds < 1000) begin
        $fatal(1, "config %0d: stimulus too weak (reads %0d, collisions %0d, holds %0d)", g,
               checked_reads, collisions, holds);
      end
      $display("config %0d (%0d x %0d): %0d reads checked, %0d same-address, %0d holds", g, DEPTH,
               WIDTH, checked_reads, collisions, holds);
      done[g] = 1'b1;
    end
  end

  // ---- End of test ----
  initial begin
    done = '0;
    wait (done == '1);
    finish_test();
  end

endmodule
