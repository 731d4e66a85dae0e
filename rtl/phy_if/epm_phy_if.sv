// ============================================================================
// epm_phy_if.sv  Command slots, write data and read alignment
// ============================================================================

module epm_phy_if
  import epm_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    // Only the latencies of the timing set and the command fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input epm_timing_t i_timing,

    // Commands of this cycle from the scheduler
    input epm_sched_cmd_t i_col_cmd,
    input epm_sched_cmd_t i_row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // PHY
    output epm_phy_slots_t                       o_phy_cmd,
    output epm_phy_beats_t                       o_phy_wrdata,
    output logic           [BEATS_PER_CYCLE-1:0] o_phy_wrdata_en,
    output logic           [BEATS_PER_CYCLE-1:0] o_phy_rden,
    input  epm_phy_beats_t                       i_phy_rddata,
    input  logic           [BEATS_PER_CYCLE-1:0] i_phy_rddata_valid,

    // Write data from the data path, one cycle after the request
    output epm_slot_evt_t o_wb_read,
    input  epm_burst_t    i_wb_burst,
    output epm_slot_evt_t o_wr_data_done,

    // Aligned read bursts to the data path, each named a cycle ahead
    output epm_slot_evt_t o_rd_next,
    output epm_rd_burst_t o_rd_burst
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int STAMP_W = 8;
  localparam int LEAD_W = TIM_W + 1;
  localparam int PAIR_W = 2;
  localparam int PAIRS = BEATS_PER_CYCLE / 2;
  localparam int WINDOW = 3 * BEATS_PER_CYCLE;
  localparam int COUNT_W = $clog2(BURST_BEATS);
  localparam int QUEUE_DEPTH = PART_ENTRIES;
  localparam int DONE_STAGES = 4;

  // Shortest latency plus slot, in DRAM clocks, that leaves time to queue the
  // command, fetch the write data and load the output window.
  localparam int WR_LEAD_MIN = 12;
  localparam int RD_LEAD_MIN = 4;

  // Cycles between the fetch decision and the first write beat
  localparam int FETCH_AHEAD = 3;

  // Longest wait of a queued command, used by the lateness checks
  localparam int STAMP_AHEAD_MAX = ((1 << LEAD_W) - 1) / SLOTS;

  localparam logic [WINDOW-1:0] BURST_ENABLES = WINDOW'({BURST_BEATS{1'b1}});

  // ==========================================================================
  // Queue entries
  // ==========================================================================

  typedef struct packed {
    epm_entry_t         index;
    logic [STAMP_W-1:0] stamp;
    logic [PAIR_W-1:0]  pair;
  } wr_slot_t;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [PAIR_W-1:0]  pair;
  } rd_slot_t;

  typedef struct packed {
    epm_entry_t     index;
    epm_dram_addr_t dram;
  } rd_name_t;

  // ==========================================================================
  // Cycle stamp
  // ==========================================================================

  logic [STAMP_W-1:0] cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // ==========================================================================
  // Command register
  // ==========================================================================

  // The scheduler's picks are registered before the slot packing, so the
  // final pick ends at a flop. Every later step of this unit times from the
  // registered command, which shifts the DRAM stream by one cycle as a whole.
  /* verilator lint_off UNUSEDSIGNAL */
  epm_sched_cmd_t col_cmd_r;
  epm_sched_cmd_t row_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_cmd_r <= '0;
      row_cmd_r <= '0;
    end else begin
      col_cmd_r <= i_col_cmd;
      row_cmd_r <= i_row_cmd;
    end
  end

  // ==========================================================================
  // Command slots
  // ==========================================================================

  epm_phy_slots_t phy_cmd_nxt;
  epm_phy_slots_t phy_cmd_r;

  always_comb begin
    phy_cmd_nxt = '0;
    if (row_cmd_r.valid) begin
      phy_cmd_nxt[row_cmd_r.slot] = row_cmd_r.cmd;
    end
    if (col_cmd_r.valid) begin
      phy_cmd_nxt[col_cmd_r.slot] = col_cmd_r.cmd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phy_cmd_r <= '0;
    end else begin
      phy_cmd_r <= phy_cmd_nxt;
    end
  end

  assign o_phy_cmd = phy_cmd_r;

  // ==========================================================================
  // Column command timing
  // ==========================================================================

  // A column command in slot s of cycle t executes at DRAM clock 4(t+1)+s.
  // Its first data beat then lies lead/4 cycles after t+1, at pair lead%4.
  logic                  wr_issue;
  logic                  rd_issue;
  logic     [LEAD_W-1:0] wr_lead;
  logic     [LEAD_W-1:0] rd_lead;
  wr_slot_t              wr_new;
  rd_slot_t              rd_new;
  rd_name_t              name_new;

  assign wr_issue = col_cmd_r.valid && (col_cmd_r.cmd.cmd == CMD_WR);
  assign rd_issue = col_cmd_r.valid && (col_cmd_r.cmd.cmd == CMD_RD);
  assign wr_lead = LEAD_W'(i_timing.wr_lat) + LEAD_W'(col_cmd_r.slot);
  assign rd_lead = LEAD_W'(i_timing.rd_lat) + LEAD_W'(col_cmd_r.slot);

  assign wr_new.index = col_cmd_r.index;
  assign wr_new.stamp = cycle_r + STAMP_W'(wr_lead[LEAD_W-1:PAIR_W]) - STAMP_W'(FETCH_AHEAD - 1);
  assign wr_new.pair = wr_lead[PAIR_W-1:0];

  assign rd_new.stamp = cycle_r + STAMP_W'(rd_lead[LEAD_W-1:PAIR_W]);
  assign rd_new.pair = rd_lead[PAIR_W-1:0];

  assign name_new.index = col_cmd_r.index;
  assign name_new.dram.rank = col_cmd_r.cmd.rank;
  assign name_new.dram.bg = col_cmd_r.cmd.bg;
  assign name_new.dram.bank = col_cmd_r.cmd.bank;
  assign name_new.dram.row = col_cmd_r.cmd.row;
  assign name_new.dram.col = col_cmd_r.cmd.col;

  // ==========================================================================
  // Write data fetch
  // ==========================================================================

  logic                                 wr_queue_full;
  logic                                 wr_queue_empty;
  // The write entries already bound the queue, so its count goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(QUEUE_DEPTH+1)-1:0] wr_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_slot_t                             wr_head;
  logic                                 wr_due;

  epm_fifo #(
      .WIDTH($bits(wr_slot_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_wr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wr_issue),
      .i_data (wr_new),
      .o_full (wr_queue_full),
      .i_pop  (wr_due),
      .o_data (wr_head),
      .o_empty(wr_queue_empty),
      .o_count(wr_queue_count)
  );

  assign wr_due = !wr_queue_empty && (wr_head.stamp == cycle_r);

  // Request, then burst one cycle later
  epm_slot_evt_t              wb_read_r;
  logic          [PAIR_W-1:0] wb_read_pair_r;
  epm_slot_evt_t              wr_fill_r;
  logic          [PAIR_W-1:0] wr_fill_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_read_r.valid <= 1'b0;
      wr_fill_r.valid <= 1'b0;
    end else begin
      wb_read_r.valid <= wr_due;
      wr_fill_r.valid <= wb_read_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_read_r.index <= wr_head.index;
    wb_read_pair_r  <= wr_head.pair;
    wr_fill_r.index <= wb_read_r.index;
    wr_fill_pair_r  <= wb_read_pair_r;
  end

  assign o_wb_read = wb_read_r;

  // ==========================================================================
  // Write data window
  // ==========================================================================

  // Beats of this cycle and the next two. A burst enters one cycle before its
  // first beat and can share a cycle with the tail of the previous one.
  epm_beat_t [WINDOW-1:0] wr_beats_r;
  epm_beat_t [WINDOW-1:0] wr_beats_nxt;
  logic      [WINDOW-1:0] wr_en_r;
  logic      [WINDOW-1:0] wr_en_nxt;
  epm_beat_t [WINDOW-1:0] wr_fill_beats;
  logic      [WINDOW-1:0] wr_fill_en;
  epm_beat_t [WINDOW-1:0] wr_shift_beats;
  logic      [WINDOW-1:0] wr_shift_en;

  assign wr_shift_beats = wr_beats_r >> (BEATS_PER_CYCLE * BEAT_W);
  assign wr_shift_en    = wr_en_r >> BEATS_PER_CYCLE;
  assign wr_fill_beats  = (WINDOW * BEAT_W)'(i_wb_burst) << (2 * wr_fill_pair_r * BEAT_W);
  assign wr_fill_en     = wr_fill_r.valid ? (BURST_ENABLES << (2 * wr_fill_pair_r)) : '0;

  always_comb begin
    wr_en_nxt = wr_shift_en | wr_fill_en;
    for (int j = 0; j < WINDOW; j++) begin
      wr_beats_nxt[j] = wr_fill_en[j] ? wr_fill_beats[j] : wr_shift_beats[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= wr_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_beats_r <= wr_beats_nxt;
  end

  assign o_phy_wrdata    = wr_beats_r[BEATS_PER_CYCLE-1:0];
  assign o_phy_wrdata_en = wr_en_r[BEATS_PER_CYCLE-1:0];

  // ==========================================================================
  // Write done
  // ==========================================================================

  // Reported in the cycle after the last beat. A burst that starts on pair 0
  // ends one cycle earlier than one that starts later in its cycle.
  epm_slot_evt_t [        DONE_STAGES-1:0] done_r;
  epm_slot_evt_t [        DONE_STAGES-1:0] done_nxt;
  epm_slot_evt_t [        DONE_STAGES-1:0] done_shift;
  logic          [$clog2(DONE_STAGES)-1:0] done_stage;

  assign done_stage = (wr_fill_pair_r == '0) ? 2'd2 : 2'd3;

  assign done_shift = done_r >> $bits(epm_slot_evt_t);

  always_comb begin
    done_nxt = done_shift;
    if (wr_fill_r.valid) begin
      done_nxt[done_stage] = wr_fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= done_nxt;
    end
  end

  assign o_wr_data_done = done_r[0];

  // ==========================================================================
  // Read enables
  // ==========================================================================

  logic                                 rd_queue_full;
  logic                                 rd_queue_empty;
  logic     [$clog2(QUEUE_DEPTH+1)-1:0] rd_queue_count;
  rd_slot_t                             rd_head;
  logic                                 rd_due;

  epm_fifo #(
      .WIDTH($bits(rd_slot_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_rd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_issue),
      .i_data (rd_new),
      .o_full (rd_queue_full),
      .i_pop  (rd_due),
      .o_data (rd_head),
      .o_empty(rd_queue_empty),
      .o_count(rd_queue_count)
  );

  assign rd_due = !rd_queue_empty && (rd_head.stamp == cycle_r);

  logic [WINDOW-1:0] rden_r;
  logic [WINDOW-1:0] rden_nxt;
  logic [WINDOW-1:0] rden_fill;

  assign rden_fill = rd_due ? (BURST_ENABLES << (2 * rd_head.pair)) : '0;
  assign rden_nxt  = (rden_r >> BEATS_PER_CYCLE) | rden_fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rden_r <= '0;
    end else begin
      rden_r <= rden_nxt;
    end
  end

  assign o_phy_rden = rden_r[BEATS_PER_CYCLE-1:0];

  // ==========================================================================
  // Read burst names
  // ==========================================================================

  logic                                 name_full;
  logic                                 name_empty;
  logic     [$clog2(QUEUE_DEPTH+1)-1:0] name_count;
  rd_name_t                             name_head;
  logic                                 burst_complete;

  epm_fifo #(
      .WIDTH($bits(rd_name_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_name_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_issue),
      .i_data (name_new),
      .o_full (name_full),
      .i_pop  (burst_complete),
      .o_data (name_head),
      .o_empty(name_empty),
      .o_count(name_count)
  );

  // ==========================================================================
  // Read beat collection
  // ==========================================================================

  // Bursts are 16 contiguous beats on even positions, so a cycle holds the
  // tail of one burst from beat 0 and the head of the next up to beat 7.
  epm_beat_t  [BURST_BEATS-1:0] part_r;
  epm_beat_t  [BURST_BEATS-1:0] part_nxt;
  epm_beat_t  [BURST_BEATS-1:0] part_tail;
  logic       [    COUNT_W-1:0] part_count_r;
  logic       [    COUNT_W-1:0] part_count_nxt;
  logic       [    COUNT_W-1:0] part_count_tail;
  epm_burst_t                   burst_whole;
  logic                         head_allowed;
  logic       [  COUNT_W+1-1:0] head_from;
  logic       [      PAIRS-1:0] head_pairs;
  // The pick's index selects the beats, so its one-hot grant goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [      PAIRS-1:0] head_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     PAIR_W-1:0] head_pair;
  logic                         head_found;
  logic       [    COUNT_W-1:0] head_count;

  // Tail of the burst in progress
  // The head merge below has a block of its own. The head pick depends on
  // head_from, so one block for both would form a false loop that a simulator
  // settles by iteration.
  always_comb begin
    burst_complete  = 1'b0;
    head_allowed    = 1'b0;
    head_from       = '0;
    part_tail       = part_r;
    part_count_tail = part_count_r;
    burst_whole     = part_r;

    if (part_count_r == '0) begin
      head_allowed = 1'b1;
    end else if (i_phy_rddata_valid[0]) begin
      if (int'(part_count_r) < BURST_BEATS - BEATS_PER_CYCLE) begin
        for (int p = 0; p < BURST_BEATS; p++) begin
          if (p >= int'(part_count_r) && p < int'(part_count_r) + BEATS_PER_CYCLE) begin
            part_tail[p] = i_phy_rddata[3'(p-int'(part_count_r))];
          end
        end
        part_count_tail = part_count_r + COUNT_W'(BEATS_PER_CYCLE);
      end else begin
        for (int p = 0; p < BURST_BEATS; p++) begin
          if (p >= int'(part_count_r)) begin
            burst_whole[p] = i_phy_rddata[3'(p-int'(part_count_r))];
          end
        end
        burst_complete  = 1'b1;
        head_allowed    = 1'b1;
        head_from       = (COUNT_W + 1)'(BURST_BEATS) - (COUNT_W + 1)'(part_count_r);
        part_count_tail = '0;
      end
    end
  end

  // Head of a new burst
  always_comb begin
    part_nxt       = part_tail;
    part_count_nxt = part_count_tail;

    if (head_allowed && head_found) begin
      for (int p = 0; p < BEATS_PER_CYCLE; p++) begin
        if (p < int'(head_count)) begin
          part_nxt[p] = i_phy_rddata[3'(p+2*int'(head_pair))];
        end
      end
      part_count_nxt = head_count;
    end
  end

  for (genvar q = 0; q < PAIRS; q++) begin : g_head_pair
    assign head_pairs[q] = i_phy_rddata_valid[2*q] && (2 * q >= int'(head_from));
  end

  epm_pick_first #(
      .N(PAIRS)
  ) u_head_pick (
      .i_req  (head_pairs),
      .o_grant(head_grant),
      .o_index(head_pair),
      .o_valid(head_found)
  );

  assign head_count = COUNT_W'(BEATS_PER_CYCLE) - COUNT_W'(2 * int'(head_pair));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_count_r <= '0;
    end else begin
      part_count_r <= part_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part_nxt;
  end

  // ==========================================================================
  // Read burst output
  // ==========================================================================

  epm_rd_burst_t rd_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_burst_r.valid <= 1'b0;
    end else begin
      rd_burst_r.valid <= burst_complete;
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_complete) begin
      rd_burst_r.index <= name_head.index;
      rd_burst_r.dram  <= name_head.dram;
      rd_burst_r.burst <= burst_whole;
    end
  end

  assign o_rd_burst = rd_burst_r;

  // A burst whose tail is due completes in this cycle, because its beats
  // never pause, so it is named here from registers.
  assign o_rd_next.valid = (int'(part_count_r) >= BURST_BEATS - BEATS_PER_CYCLE);
  assign o_rd_next.index = name_head.index;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SLOTS-1:0] col_slots;
  logic [SLOTS-1:0] row_slots;

  assign col_slots = !col_cmd_r.valid ? '0 : (epm_cmd_two_slot(
      col_cmd_r.cmd.cmd
  ) ? 4'b0011 : 4'b0001) << col_cmd_r.slot;
  assign row_slots = !row_cmd_r.valid ? '0 : (epm_cmd_two_slot(
      row_cmd_r.cmd.cmd
  ) ? 4'b0011 : 4'b0001) << row_cmd_r.slot;

  a_slot_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (col_slots & row_slots) == '0)
  else $error("epm_phy_if: column and row commands share a slot");

  a_col_two_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_cmd_r.valid && epm_cmd_two_slot(
      col_cmd_r.cmd.cmd
  ) |-> col_cmd_r.slot != 2'd3)
  else $error("epm_phy_if: two-slot column command in slot 3");

  a_row_two_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_cmd_r.valid && epm_cmd_two_slot(
      row_cmd_r.cmd.cmd
  ) |-> row_cmd_r.slot != 2'd3)
  else $error("epm_phy_if: two-slot row command in slot 3");

  a_row_not_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_cmd_r.valid |-> !(row_cmd_r.cmd.cmd inside {CMD_RD, CMD_WR}))
  else $error("epm_phy_if: RD or WR on the row command port");

  a_wr_lead_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_issue |-> int'(wr_lead) >= WR_LEAD_MIN)
  else $error("epm_phy_if: write latency below the specification's minimum");

  a_rd_lead_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue |-> int'(rd_lead) >= RD_LEAD_MIN)
  else $error("epm_phy_if: read latency below the specification's minimum");

  a_wr_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_issue |-> !wr_queue_full)
  else $error("epm_phy_if: more writes in flight than write entries");

  a_rd_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue |-> !rd_queue_full && !name_full)
  else $error("epm_phy_if: more reads in flight than read entries");

  // A head stamp behind the cycle counter wraps to a large distance
  a_wr_fetch_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_queue_empty |-> int'(STAMP_W'(wr_head.stamp - cycle_r)) <= STAMP_AHEAD_MAX)
  else $error("epm_phy_if: write data fetch missed its cycle");

  a_rden_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rd_queue_empty |-> int'(STAMP_W'(rd_head.stamp - cycle_r)) <= STAMP_AHEAD_MAX)
  else $error("epm_phy_if: read enable missed its cycle");

  a_wrdata_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_shift_en & wr_fill_en) == '0)
  else $error("epm_phy_if: write bursts overlap on the data bus");

  a_rden_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((rden_r >> BEATS_PER_CYCLE) & rden_fill) == '0)
  else $error("epm_phy_if: read bursts overlap on the data bus");

  a_done_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fill_r.valid |-> !done_shift[done_stage].valid)
  else $error("epm_phy_if: two writes finish in one cycle");

  a_rddata_within_rden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_phy_rddata_valid & ~o_phy_rden) == '0)
  else $error("epm_phy_if: read data valid on a beat without a read enable");

  a_rden_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_phy_rden & ~i_phy_rddata_valid) == '0)
  else $error("epm_phy_if: read enable without read data");

  a_tail_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part_count_r != '0 |-> i_phy_rddata_valid[0])
  else $error("epm_phy_if: gap inside a read burst");

  a_names_cover_enables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_queue_count <= name_count)
  else $error("epm_phy_if: read enable queued without a burst name");

  a_burst_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_complete |-> !name_empty)
  else $error("epm_phy_if: read burst without a queued RD");

  a_burst_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_next.valid == burst_complete)
  else $error("epm_phy_if: read burst named ahead differs from the burst completed");
`endif

endmodule
