// ============================================================================
// tb_epm_sched_queue_aged.sv  Aged flag of the queue's column pick
// ============================================================================

module tb_epm_sched_queue_aged;

  import epm_pkg::*;
  import epm_sched_pkg::*;
  import epm_tb_util_pkg::*;

  localparam int HALF_PERIOD = 834;
  localparam int AGE_CAP = 16;
  // Cycles kept clear of the age cap's edge, so that no check depends on the
  // exact cycle in which the queue marks an entry aged
  localparam int MARGIN = 4;
  localparam int FLOOR = 6;
  localparam longint WATCHDOG_TIME = 64'(400) * 2 * HALF_PERIOD;

  localparam logic [BANK_ID_W-1:0] MISS_BANK = BANK_ID_W'(1);
  localparam logic [BANK_ID_W-1:0] HIT_BANK = BANK_ID_W'(2);
  localparam logic [ROW_W-1:0] MISS_OPEN_ROW = ROW_W'(9);
  localparam logic [ROW_W-1:0] MISS_ROW = ROW_W'(5);
  localparam logic [ROW_W-1:0] HIT_ROW = ROW_W'(7);

  // ---- Clock and watchdog ----
  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_sched_queue_aged", WATCHDOG_TIME);

  // ---- Design ----
  logic                                   rst_n;
  epm_sched_alloc_t                       alloc;
  epm_bank_view_t                         alloc_view;
  logic                                   alloc_hit;
  epm_view_vec_t                          view;
  epm_bank_vec_t                          bank;
  logic             [               11:0] now;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [   PART_ENTRIES-1:0] valid;
  logic             [   PART_ENTRIES-1:0] hit;
  logic             [   PART_ENTRIES-1:0] lat;
  logic             [   PART_ENTRIES-1:0] aged;
  logic             [   PART_ENTRIES-1:0] first;
  logic             [PART_ENTRIES-1:0][BANK_ID_W-1:0] bank_id;
  epm_cand_t                              row_cand;
  /* verilator lint_on UNUSEDSIGNAL */
  epm_cand_t                              col_cand;

  epm_sched_queue #(
      .IS_WRITE(1'b0),
      .OWN_ROW (2)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_now          (now),
      .i_age_cap      (12'(AGE_CAP)),
      .i_alloc        (alloc),
      .i_issue        ('0),
      .i_blocked      ('0),
      .i_view         (view),
      .i_alloc_view   (alloc_view),
      .i_alloc_hit    (alloc_hit),
      .i_act_seen     (1'b0),
      .i_act_bank     ('0),
      .i_act_row      ('0),
      .i_slots        ('0),
      .i_bank         (bank),
      .i_near_row     ('0),
      .i_near_col     ('0),
      .i_ref_req      ('0),
      .i_pause        (1'b0),
      .i_col_may_issue(1'b0),
      .i_drain        (1'b0),
      .i_keep         ('0),
      .o_valid        (valid),
      .o_hit          (hit),
      .o_lat          (lat),
      .o_aged         (aged),
      .o_first        (first),
      .o_bank_id      (bank_id),
      .o_col_cand     (col_cand),
      .o_row_cand     (row_cand)
  );

  // ---- Banks ----
  // Every bank takes a RD and no row command. The miss entry's bank is open
  // on another row, so it never becomes column-ready, and the hit entry's
  // bank is open on its own row.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      view[b]          = '0;
      view[b].rd_ok    = 1'b1;
      view[b].wr_ok    = 1'b1;
      view[b].pre_free = 1'b1;
      view[b].pre_aged = 1'b1;
      view[b].pre_lat  = 1'b1;
      bank[b]          = '0;
    end
    bank[MISS_BANK].open = 1'b1;
    bank[MISS_BANK].row  = MISS_OPEN_ROW;
    bank[HIT_BANK].open  = 1'b1;
    bank[HIT_BANK].row   = HIT_ROW;
    alloc_view           = view[{alloc.dram.rank, alloc.dram.bg, alloc.dram.bank}];
    alloc_hit            = bank[{alloc.dram.rank, alloc.dram.bg, alloc.dram.bank}].open &&
        (bank[{alloc.dram.rank, alloc.dram.bg, alloc.dram.bank}].row == alloc.dram.row);
  end

  // ---- Time ----
  int cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now   <= '0;
      cycle <= 0;
    end else begin
      now   <= now + 1'b1;
      cycle <= cycle + 1;
    end
  end

  // ---- Stimulus ----
  int miss_entered = -1;
  int hit_entered = -1;

  task automatic enter(input int index, input logic [BANK_ID_W-1:0] bank_index,
                       input logic [ROW_W-1:0] row, output int entered);
    alloc           <= '0;
    alloc.valid     <= 1'b1;
    alloc.is_write  <= 1'b0;
    alloc.index     <= ENTRY_W'(index);
    alloc.dram.rank <= bank_index[BANK_ID_W-1];
    alloc.dram.bg   <= bank_index[BANK_W+:BG_W];
    alloc.dram.bank <= bank_index[BANK_W-1:0];
    alloc.dram.row  <= row;
    alloc.cls       <= CLASS_BW;
    entered = cycle;
    @(posedge clk);
    alloc <= '0;
  endtask

  // ---- Checks ----
  // The column pick carries the aged flag of the entry it picked. While the
  // miss entry is aged and the hit entry is not, the pick is the hit entry
  // and is not aged, and once the hit entry has aged too it is.
  int fresh_checks = 0;
  int aged_checks = 0;

  always @(posedge clk) begin
    if (rst_n && (hit_entered >= 0) && (cycle > hit_entered + 2)) begin
      int hit_age;
      int miss_age;
      hit_age  = cycle - hit_entered;
      miss_age = cycle - miss_entered;
      check(col_cand.valid && (col_cand.index == ENTRY_W'(1)),
            $sformatf("cycle %0d: column pick is not the hit entry", cycle));
      if ((hit_age < AGE_CAP - MARGIN) && (miss_age > AGE_CAP + MARGIN)) begin
        check(!col_cand.aged,
              $sformatf("cycle %0d: pick of age %0d marked aged beside an aged miss", cycle,
                        hit_age));
        fresh_checks++;
      end
      if (hit_age > AGE_CAP + MARGIN) begin
        check(col_cand.aged, $sformatf("cycle %0d: pick of age %0d not marked aged", cycle,
                                       hit_age));
        aged_checks++;
      end
    end
  end

  initial begin
    alloc = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Aged miss first, then a fresh hit to another bank
    enter(0, MISS_BANK, MISS_ROW, miss_entered);
    repeat (AGE_CAP + 2 * MARGIN) @(posedge clk);
    enter(1, HIT_BANK, HIT_ROW, hit_entered);
    repeat (2 * AGE_CAP + 2 * MARGIN) @(posedge clk);

    check(!col_cand.valid || (col_cand.index != ENTRY_W'(0)), "aged miss picked for a column");
    check_stimulus("checks of a fresh pick beside an aged miss", fresh_checks, FLOOR);
    check_stimulus("checks of an aged pick", aged_checks, FLOOR);
    finish_test();
  end

endmodule
