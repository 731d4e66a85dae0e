// ============================================================================
// tb_epm_cdc_fifo.sv  Random two-clock test of epm_cdc_fifo
// ============================================================================

module tb_epm_cdc_fifo #(
    parameter int WIDTH = 32
);

  import epm_tb_util_pkg::*;

  localparam int SEQ_W = 24;
  localparam int TAG_W = WIDTH - SEQ_W;
  localparam int CONFIGS = 2;
  localparam int WORDS = 30000;
  localparam int FAST_PERIOD = 1667;  // 600 MHz
  localparam int SLOW_PERIOD = 2000;  // 500 MHz
  localparam longint WATCHDOG_TIME = 64'd400_000_000;

  // Ready must be low once the other side has been in reset this many cycles
  localparam int READY_LAG = 6;
  // Ready must be back this many cycles after both resets have ended
  localparam int READY_RETURN = 100;
  // Longest wait for the next delivered word with words outstanding
  localparam int PROGRESS_LIMIT = 3000;

  // ---- Watchdog ----
  initial watchdog("tb_epm_cdc_fifo", WATCHDOG_TIME);

  // ---- One DUT per clock pairing ----
  logic [CONFIGS-1:0] done;

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int DEPTH_LOG2 = (g == 0) ? 3 : 2;
    localparam int WR_PERIOD = (g == 0) ? SLOW_PERIOD : FAST_PERIOD;
    localparam int RD_PERIOD = (g == 0) ? FAST_PERIOD : SLOW_PERIOD;

    logic             wr_clk;
    logic             wr_rst_n;
    logic             wr_push;
    logic [WIDTH-1:0] wr_data;
    logic             wr_full;
    logic             wr_ready;
    logic             rd_clk;
    logic             rd_rst_n;
    logic             rd_pop;
    logic [WIDTH-1:0] rd_data;
    logic             rd_empty;
    logic             rd_ready;

    epm_cdc_fifo #(
        .WIDTH     (WIDTH),
        .DEPTH_LOG2(DEPTH_LOG2)
    ) u_dut (
        .i_wr_clk  (wr_clk),
        .i_wr_rst_n(wr_rst_n),
        .i_wr_push (wr_push),
        .i_wr_data (wr_data),
        .o_wr_full (wr_full),
        .o_wr_ready(wr_ready),
        .i_rd_clk  (rd_clk),
        .i_rd_rst_n(rd_rst_n),
        .i_rd_pop  (rd_pop),
        .o_rd_data (rd_data),
        .o_rd_empty(rd_empty),
        .o_rd_ready(rd_ready)
    );

    // ---- Clocks with unrelated phases ----
    initial begin
      wr_clk = 1'b0;
      #(137 + 411 * g);
      forever begin
        #(WR_PERIOD / 2) wr_clk = 1'b1;
        #(WR_PERIOD - WR_PERIOD / 2) wr_clk = 1'b0;
      end
    end

    initial begin
      rd_clk = 1'b0;
      #(905 - 263 * g);
      forever begin
        #(RD_PERIOD / 2) rd_clk = 1'b1;
        #(RD_PERIOD - RD_PERIOD / 2) rd_clk = 1'b0;
      end
    end

    // ---- Scoreboard state ----
    // Words carry a sequence number and a random tag. A word may be dropped
    // only if the write side stopped after it was pushed, and a word pushed
    // before the read side stopped must not come out after that stop.
    logic   [TAG_W-1:0] tag_of          [WORDS];
    int                 last_pushed;
    int                 droppable_upto;
    int                 cut;
    int                 last_delivered;
    bit                 traffic_done;
    bit                 drained;
    int                 wr_resets_alone;
    int                 rd_resets_alone;
    int                 wr_first_pushes;
    int                 rd_first_pops;
    int                 full_hits;
    int                 dropped;
    int                 quick_resets;
    longint             reset_seen_time;

    initial begin
      last_pushed     = -1;
      droppable_upto  = -1;
      cut             = -1;
      last_delivered  = -1;
      traffic_done    = 1'b0;
      drained         = 1'b0;
      wr_resets_alone = 0;
      rd_resets_alone = 0;
      wr_first_pushes = 0;
      rd_first_pops   = 0;
      full_hits       = 0;
      dropped         = 0;
      quick_resets    = 0;
      reset_seen_time = 0;
    end

    // ---- Write side ----
    initial begin : write_side
      epm_rng rng;
      int    reset_left;
      bit    reset_alone;
      bit    ready_before;
      bit    want_first;
      int    push_percent;
      int    other_reset_cycles;
      bit    both_up;
      int    cycle;
      int    quick_reset_in;
      bit    quick_fire;

      rng                = new(32'h5eed_0100 + g);
      wr_rst_n           = 1'b0;
      wr_push            = 1'b0;
      wr_data            = '0;
      reset_left         = 4;
      reset_alone        = 1'b0;
      ready_before       = 1'b0;
      want_first         = 1'b1;
      push_percent       = 70;
      other_reset_cycles = 0;
      both_up            = 1'b0;
      cycle              = 0;
      quick_reset_in     = 0;
      quick_fire         = 1'b0;

      while (!drained) begin
        @(negedge wr_clk);
        cycle++;

        // Ready and reset checks
        if (!wr_rst_n && (wr_ready || !wr_full)) begin
          $fatal(1, "config %0d: write side ready or not full in its own reset", g);
        end
        other_reset_cycles = rd_rst_n ? 0 : other_reset_cycles + 1;
        if (other_reset_cycles > READY_LAG && wr_ready) begin
          $fatal(1, "config %0d: write side ready while the read side is in reset", g);
        end
        both_up = wr_rst_n && rd_rst_n && ($time - reset_seen_time > 64'(READY_RETURN * WR_PERIOD));
        if (both_up && !wr_ready) begin
          $fatal(1, "config %0d: write side not ready long after both resets", g);
        end
        if (ready_before && !wr_ready) begin
          droppable_upto = last_pushed;
        end
        if (wr_full && wr_ready) full_hits++;

        // Own reset, mostly alone, sometimes just after ready returns
        quick_fire = (quick_reset_in == 1);
        if (quick_reset_in > 0) quick_reset_in--;
        if (!ready_before && wr_ready && rng.chance(15)) begin
          quick_reset_in = 1 + int'(rng.below(6));
          quick_resets++;
        end
        if (reset_left > 0) begin
          reset_left--;
          if (!rd_rst_n) reset_alone = 1'b0;
          if (reset_left == 0 && reset_alone) wr_resets_alone++;
        end else if (!traffic_done && cycle > 50 && (quick_fire || (rng.chance(
                1
            ) && rng.chance(
                20
            )))) begin
          reset_left = rng.chance(30) ? 1 : 1 + int'(rng.below(40));
          reset_alone = rd_rst_n;
          want_first = 1'b1;
          droppable_upto = last_pushed;
        end
        wr_rst_n = (reset_left == 0);
        if (!wr_rst_n) reset_seen_time = $time + 64'(WR_PERIOD);

        // Push with changing pressure
        if (cycle % 500 == 0) begin
          push_percent = int'(rng.below(101));
        end
        wr_push = 1'b0;
        if (wr_rst_n && wr_ready && !wr_full && !traffic_done && (want_first || rng.chance(
                push_percent
            ))) begin
          if (want_first) wr_first_pushes++;
          want_first = 1'b0;
          last_pushed++;
          tag_of[last_pushed] = TAG_W'(rng.next());
          wr_data = {SEQ_W'(last_pushed), tag_of[last_pushed]};
          wr_push = 1'b1;
          if (last_pushed == WORDS - 1) traffic_done = 1'b1;
        end else begin
          wr_data = WIDTH'(rng.next());
        end
        ready_before = wr_ready && wr_rst_n;
      end
    end

    // ---- Read side ----
    initial begin : read_side
      epm_rng             rng;
      int                reset_left;
      bit                reset_alone;
      bit                ready_before;
      bit                want_first;
      int                pop_percent;
      int                other_reset_cycles;
      bit                both_up;
      int                idle_cycles;
      int                settle_cycles;
      int                cycle;
      int                quick_reset_in;
      bit                quick_fire;
      int                seq;
      logic  [TAG_W-1:0] tag;

      rng                = new(32'h5eed_0200 + g);
      rd_rst_n           = 1'b0;
      rd_pop             = 1'b0;
      reset_left         = 3;
      reset_alone        = 1'b0;
      ready_before       = 1'b0;
      want_first         = 1'b1;
      pop_percent        = 70;
      other_reset_cycles = 0;
      both_up            = 1'b0;
      idle_cycles        = 0;
      settle_cycles      = 0;
      cycle              = 0;
      quick_reset_in     = 0;
      quick_fire         = 1'b0;

      while (!drained) begin
        @(negedge rd_clk);
        cycle++;

        // Ready and reset checks
        if (!rd_rst_n && (rd_ready || !rd_empty)) begin
          $fatal(1, "config %0d: read side ready or not empty in its own reset", g);
        end
        if (!rd_ready && !rd_empty) begin
          $fatal(1, "config %0d: read side not empty while not ready", g);
        end
        other_reset_cycles = wr_rst_n ? 0 : other_reset_cycles + 1;
        if (other_reset_cycles > READY_LAG && rd_ready) begin
          $fatal(1, "config %0d: read side ready while the write side is in reset", g);
        end
        both_up = wr_rst_n && rd_rst_n && ($time - reset_seen_time > 64'(READY_RETURN * RD_PERIOD));
        if (both_up && !rd_ready) begin
          $fatal(1, "config %0d: read side not ready long after both resets", g);
        end
        if (ready_before && !rd_ready) begin
          cut = last_pushed;
        end

        // Own reset, mostly alone, sometimes just after ready returns
        quick_fire = (quick_reset_in == 1);
        if (quick_reset_in > 0) quick_reset_in--;
        if (!ready_before && rd_ready && rng.chance(15)) begin
          quick_reset_in = 1 + int'(rng.below(6));
          quick_resets++;
        end
        if (reset_left > 0) begin
          reset_left--;
          if (!wr_rst_n) reset_alone = 1'b0;
          if (reset_left == 0 && reset_alone) rd_resets_alone++;
        end else if (!traffic_done && cycle > 50 && (quick_fire || (rng.chance(
                1
            ) && rng.chance(
                20
            )))) begin
          reset_left  = rng.chance(30) ? 1 : 1 + int'(rng.below(40));
          reset_alone = wr_rst_n;
          want_first  = 1'b1;
          cut         = last_pushed;
        end
        rd_rst_n = (reset_left == 0);
        if (!rd_rst_n) reset_seen_time = $time + 64'(RD_PERIOD);

        // Pop with changing backpressure, checking each delivered word
        if (cycle % 400 == 0) begin
          pop_percent = int'(rng.below(101));
        end
        rd_pop = 1'b0;
        if (rd_rst_n && !rd_empty && (want_first || traffic_done || rng.chance(pop_percent))) begin
          if (want_first) rd_first_pops++;
          want_first = 1'b0;
          rd_pop     = 1'b1;
          seq        = int'(rd_data[WIDTH-1-:SEQ_W]);
          tag        = rd_data[TAG_W-1:0];
          if (seq > last_pushed) begin
            $fatal(1, "config %0d: word %0d delivered but never pushed", g, seq);
          end
          if (seq <= last_delivered) begin
            $fatal(1, "config %0d: word %0d delivered after word %0d", g, seq, last_delivered);
          end
          if (seq <= cut) begin
            $fatal(1, "config %0d: word %0d delivered after the flush that ended it", g, seq);
          end
          if (tag !== tag_of[seq]) begin
            $fatal(1, "config %0d: word %0d carries tag %h, pushed with %h", g, seq, tag,
                   tag_of[seq]);
          end
          if (seq - 1 > last_delivered && seq - 1 > droppable_upto) begin
            $fatal(1, "config %0d: word %0d lost without a flush", g, seq - 1);
          end
          dropped += seq - 1 - last_delivered;
          last_delivered = seq;
        end

        // Progress and end of test
        idle_cycles = (rd_pop || last_delivered == last_pushed) ? 0 : idle_cycles + 1;
        if (idle_cycles > PROGRESS_LIMIT) begin
          $fatal(1, "config %0d: no word delivered for %0d cycles", g, idle_cycles);
        end
        // The last pushes need a few cycles to cross before the FIFO looks empty
        settle_cycles = (traffic_done && rd_empty && rd_ready && wr_ready && both_up) ?
            settle_cycles + 1 : 0;
        if (settle_cycles > 20) begin
          if (last_delivered != last_pushed && last_pushed > droppable_upto) begin
            $fatal(1, "config %0d: words up to %0d pushed, only %0d delivered", g, last_pushed,
                   last_delivered);
          end
          drained = 1'b1;
        end
        ready_before = rd_ready && rd_rst_n;
      end

      if (wr_resets_alone < 10 || rd_resets_alone < 10 || full_hits == 0 || quick_resets < 10) begin
        $fatal(1, "config %0d: stimulus too weak (write resets %0d, read resets %0d, full %0d)", g,
               wr_resets_alone, rd_resets_alone, full_hits);
      end
      $display("config %0d: %0d words, %0d dropped at resets, %0d write and %0d read resets alone",
               g, WORDS, dropped, wr_resets_alone, rd_resets_alone);
      $display("config %0d: %0d first pushes and %0d first pops after a reset, full %0d cycles", g,
               wr_first_pushes, rd_first_pops, full_hits);
      $display("config %0d: %0d resets placed just after ready returned", g, quick_resets);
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
