// ============================================================================
// tb_epm_datapath.sv  PHY interface and data path against a DDR5 model
// ============================================================================

module tb_epm_datapath;

  // Integer indices and whole addresses are passed where only some bits matter
  /* verilator lint_off UNUSEDSIGNAL */

  import epm_pkg::*;
  import epm_ddr5_ref_cfg::*;
  import epm_tb_util_pkg::epm_rng;
  import epm_tb_util_pkg::watchdog;
  import epm_secded_ref_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int HALF_PERIOD = 834;
  localparam int SC = 1;
  localparam longint CYCLE_LIMIT = 400000;
  localparam longint READ_AGE_LIMIT = 4000;
  localparam longint AGE_CAP = 100;
  localparam longint LONG_AGO = -(64'sd1 <<< 40);

  // Banks that carry data, and one bank per rank that only opens and closes
  localparam int DATA_RANKS = 2;
  localparam int DATA_GROUPS = 4;
  localparam int DATA_BANKS = 2;
  localparam int DATA_COLS = 8;
  localparam int POOL_LINES = DATA_RANKS * DATA_GROUPS * DATA_BANKS * DATA_COLS;
  localparam int SPARE_BG = 7;
  localparam int SPARE_BANK = 3;

  // Read path budget from the first read beat at the PHY to o_line_valid
  localparam int BUDGET_CLEAN = 3;
  localparam int BUDGET_CORRECTED = 4;

  // Read kinds
  localparam int READ_DRAM = 0;
  localparam int READ_COPY = 1;
  localparam int READ_ZERO = 2;

  // ==========================================================================
  // Clock, watchdog and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_datapath", 64'(CYCLE_LIMIT) * 2 * HALF_PERIOD);

  epm_timing_t                            timing;
  epm_refresh_cfg_t                       refresh_cfg;
  epm_sched_cmd_t                         col_cmd;
  epm_sched_cmd_t                         row_cmd;
  epm_phy_slots_t                         phy_cmd;
  epm_phy_beats_t                         phy_wrdata;
  logic             [BEATS_PER_CYCLE-1:0] phy_wrdata_en;
  logic             [BEATS_PER_CYCLE-1:0] phy_rden;
  epm_phy_beats_t                         phy_rddata;
  logic             [BEATS_PER_CYCLE-1:0] phy_rddata_valid;
  epm_slot_evt_t                          wb_read;
  epm_burst_t                             wb_burst;
  epm_slot_evt_t                          wr_data_done;
  epm_slot_evt_t                          rd_next;
  epm_rd_burst_t                          rd_burst;
  epm_wb_write_t                          wb_write;
  epm_local_rd_t                          local_rd;
  epm_slot_evt_t                          fwd_done;
  epm_slot_evt_t                          line_next;
  logic                                   line_valid;
  epm_dp_line_t                           line;
  logic                                   line_ready;
  epm_err_report_t                        err_report;

  epm_phy_if u_phy_if (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_timing          (timing),
      .i_col_cmd         (col_cmd),
      .i_row_cmd         (row_cmd),
      .o_phy_cmd         (phy_cmd),
      .o_phy_wrdata      (phy_wrdata),
      .o_phy_wrdata_en   (phy_wrdata_en),
      .o_phy_rden        (phy_rden),
      .i_phy_rddata      (phy_rddata),
      .i_phy_rddata_valid(phy_rddata_valid),
      .o_wb_read         (wb_read),
      .i_wb_burst        (wb_burst),
      .o_wr_data_done    (wr_data_done),
      .o_rd_next         (rd_next),
      .o_rd_burst        (rd_burst)
  );

  epm_datapath #(
      .SC(SC)
  ) u_datapath (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wb_write  (wb_write),
      .i_wb_read   (wb_read),
      .o_wb_burst  (wb_burst),
      .i_local_rd  (local_rd),
      .o_fwd_done  (fwd_done),
      .i_rd_next   (rd_next),
      .i_rd_burst  (rd_burst),
      .o_line_next (line_next),
      .o_line_valid(line_valid),
      .o_line      (line),
      .i_line_ready(line_ready),
      .o_err_report(err_report)
  );

  epm_ddr5_model #(
      .NAME("sc1")
  ) u_dram (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd         (phy_cmd),
      .i_wrdata      (phy_wrdata),
      .i_wrdata_en   (phy_wrdata_en),
      .i_rden        (phy_rden),
      .o_rddata      (phy_rddata),
      .o_rddata_valid(phy_rddata_valid),
      .i_timing      (timing),
      .i_refresh     (refresh_cfg),
      .i_temp_hot    (1'b0)
  );

  // ==========================================================================
  // Phases
  // ==========================================================================

  typedef struct packed {
    int rd_lat;
    int wr_lat;
    int cycles;
    int write_pct;
    int read_pct;
    int zero_pct;
    int copy_pct;
    int inject_pct;
    int ready_pct;
    int issue_pct;
    bit reset;
  } phase_t;

  localparam int PHASES = 8;

  // Phase 0 is the directed latency measurement
  localparam phase_t PHASE_LIST[PHASES] = '{
      '{40, 38, 0, 0, 0, 0, 0, 0, 100, 100, 1'b0},
      '{40, 38, 20000, 45, 45, 5, 20, 4, 90, 100, 1'b0},
      '{13, 12, 20000, 50, 50, 5, 20, 4, 95, 100, 1'b1},
      '{41, 39, 20000, 40, 50, 10, 30, 5, 30, 100, 1'b0},
      '{150, 131, 20000, 45, 45, 5, 20, 4, 85, 100, 1'b0},
      '{22, 29, 20000, 45, 45, 10, 20, 4, 80, 100, 1'b1},
      '{255, 250, 20000, 45, 45, 5, 10, 4, 90, 100, 1'b0},
      '{47, 45, 20000, 40, 60, 25, 40, 6, 15, 60, 1'b1}
  };

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    logic   is_write;
    int     slot;
    longint ready_cycle;
    int     forced_slot;
  } col_op_t;

  typedef struct {
    longint first;
    longint last;
    logic   rank;
  } bus_burst_t;

  typedef struct {
    epm_err_kind_e  kind;
    epm_dram_addr_t dram;
    logic [7:0]     syndrome;
  } exp_report_t;

  epm_rng rng;
  longint cyc;
  longint posedges;

  always @(posedge clk) posedges <= posedges + 1;

  // Line image and fault masks, by DRAM line
  epm_line_t golden[epm_dram_addr_t];
  epm_burst_t masks[epm_dram_addr_t];
  int wr_inflight[epm_dram_addr_t];
  int rd_inflight[epm_dram_addr_t];
  bit unknown[epm_dram_addr_t];
  int unissued[epm_dram_addr_t][$];
  epm_dram_addr_t pool[POOL_LINES];
  logic [ROW_W-1:0] open_row[DATA_RANKS][DATA_GROUPS][DATA_BANKS];

  // Write entries
  bit w_busy[PART_ENTRIES];
  bit w_issued[PART_ENTRIES];
  bit w_done[PART_ENTRIES];
  int w_pins[PART_ENTRIES];
  epm_line_t w_data[PART_ENTRIES];
  epm_dram_addr_t w_line[PART_ENTRIES];

  // Read entries
  bit r_busy[PART_ENTRIES];
  int r_kind[PART_ENTRIES];
  bit r_issued[PART_ENTRIES];
  longint r_start[PART_ENTRIES];
  epm_dram_addr_t r_line[PART_ENTRIES];
  epm_line_t r_exp_data[PART_ENTRIES];
  bit r_exp_poison[PART_ENTRIES];
  bit r_exp_corrected[PART_ENTRIES];

  col_op_t pending[$];
  exp_report_t r_exp_report[PART_ENTRIES];
  bit r_exp_error[PART_ENTRIES];

  // Report due in the cycle after a faulty line was taken
  bit report_due;
  int report_slot;

  // Scheduler history, in DRAM clocks
  longint last_rd_bg[RANKS][BANK_GROUPS];
  longint last_wr_bg[RANKS][BANK_GROUPS];
  longint last_rd_rank[RANKS];
  bus_burst_t bursts[$];
  bit spare_open[RANKS];
  longint spare_act[RANKS];
  longint spare_pre[RANKS];
  bit spare_enable;

  // Phase control
  int phase;
  longint phase_cycle;
  bit draining;
  int reset_left;
  bit reset_done;
  int quiet_left;
  bit first_after_reset;
  epm_phy_slots_t slots_prev;
  epm_phy_slots_t slots_due;

  // Latency measurement
  int lat_step;
  bit lat_waiting;
  longint lat_first_beat;
  int lat_results[4];

  // Statistics
  longint n_writes;
  longint n_reads;
  longint n_copies;
  longint n_zeros;
  longint n_ce;
  longint n_ue;
  longint n_injected;
  longint n_back_to_back;
  longint n_resets;
  longint n_first_cycle;
  longint n_stalls;
  longint n_late;
  longint n_slot_pairs[4];

  // Tracker lookup model
  bit     looked_valid;
  int     looked_index;
  bit     offer_taken;
  bit     late_cycle;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic epm_line_t random_line();
    epm_line_t data;
    case (rng.below(
        20
    ))
      0: data = '0;
      1: data = '1;
      default: begin
        for (int k = 0; k < LINE_BITS / 32; k++) data[k*32+:32] = rng.next();
      end
    endcase
    return data;
  endfunction

  function automatic epm_line_t golden_of(input epm_dram_addr_t address);
    return golden.exists(address) ? golden[address] : '0;
  endfunction

  function automatic epm_burst_t masks_of(input epm_dram_addr_t address);
    return masks.exists(address) ? masks[address] : '0;
  endfunction

  function automatic int writes_in_flight(input epm_dram_addr_t address);
    return wr_inflight.exists(address) ? wr_inflight[address] : 0;
  endfunction

  function automatic int reads_in_flight(input epm_dram_addr_t address);
    return rd_inflight.exists(address) ? rd_inflight[address] : 0;
  endfunction

  function automatic bit is_unknown(input epm_dram_addr_t address);
    return unknown.exists(address) && unknown[address];
  endfunction

  function automatic int free_write_slot();
    int start;
    start = int'(rng.below(PART_ENTRIES));
    for (int n = 0; n < PART_ENTRIES; n++) begin
      if (!w_busy[(start+n)%PART_ENTRIES]) return (start + n) % PART_ENTRIES;
    end
    return -1;
  endfunction

  function automatic int free_read_slot();
    int start;
    start = int'(rng.below(PART_ENTRIES));
    for (int n = 0; n < PART_ENTRIES; n++) begin
      if (!r_busy[(start+n)%PART_ENTRIES]) return (start + n) % PART_ENTRIES;
    end
    return -1;
  endfunction

  function automatic bit idle();
    for (int i = 0; i < PART_ENTRIES; i++) begin
      if (w_busy[i] || r_busy[i]) return 1'b0;
    end
    return pending.size() == 0 && !report_due;
  endfunction

  // Clock after the last write data of a bank group
  function automatic longint write_end(input int rank, input int group);
    return last_wr_bg[rank][group] + longint'(timing.cwl) + 8;
  endfunction

  // Timing rules of the specification for a column command at clock t
  function automatic bit column_legal(input bit is_write, input epm_dram_addr_t address,
                                      input longint t);
    longint first;
    int     rank;
    int     group;
    rank  = int'(address.rank);
    group = int'(address.bg);
    if (!is_write) begin
      if (t - last_rd_bg[rank][group] < longint'(timing.t_ccd_l)) return 1'b0;
      if (t < write_end(rank, group) + longint'(timing.t_wtr_l)) return 1'b0;
      for (int other = 0; other < BANK_GROUPS; other++) begin
        if (other != group) begin
          if (t - last_rd_bg[rank][other] < longint'(timing.t_ccd_s)) return 1'b0;
          if (t < write_end(rank, other) + longint'(timing.t_wtr_s)) return 1'b0;
        end
      end
      first = t + longint'(timing.cl);
    end else begin
      if (t - last_wr_bg[rank][group] < longint'(timing.t_ccd_l_wr)) return 1'b0;
      foreach (last_rd_rank[read_rank]) begin
        if (t - last_rd_rank[read_rank] < longint'(timing.t_rtw)) return 1'b0;
      end
      for (int other = 0; other < BANK_GROUPS; other++) begin
        if (other != group && t - last_wr_bg[rank][other] < longint'(timing.t_ccd_s)) return 1'b0;
      end
      first = t + longint'(timing.cwl);
    end
    foreach (bursts[b]) begin
      longint gap;
      gap = (bursts[b].rank != address.rank) ? longint'(timing.t_rtrs) : 0;
      if (first < bursts[b].last + gap && bursts[b].first < first + 8 + gap) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void record_column(input bit is_write, input epm_dram_addr_t address,
                                        input longint t);
    longint first;
    if (is_write) begin
      last_wr_bg[address.rank][address.bg] = t;
      first = t + longint'(timing.cwl);
    end else begin
      last_rd_bg[address.rank][address.bg] = t;
      last_rd_rank[address.rank] = t;
      first = t + longint'(timing.cl);
    end
    foreach (bursts[b]) begin
      if (first == bursts[b].last) n_back_to_back++;
    end
    bursts.push_back('{first: first, last: first + 8, rank: address.rank});
    if (bursts.size() > 16) void'(bursts.pop_front());
  endfunction

  function automatic epm_phy_cmd_t column_command(input bit is_write,
                                                  input epm_dram_addr_t address);
    epm_phy_cmd_t cmd;
    cmd      = '0;
    cmd.cmd  = is_write ? CMD_WR : CMD_RD;
    cmd.rank = address.rank;
    cmd.bg   = address.bg;
    cmd.bank = address.bank;
    cmd.row  = address.row;
    cmd.col  = address.col;
    return cmd;
  endfunction

  function automatic epm_phy_cmd_t row_command(
      input epm_cmd_e kind, input logic rank, input logic [BG_W-1:0] bg,
      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row);
    epm_phy_cmd_t cmd;
    cmd      = '0;
    cmd.cmd  = kind;
    cmd.rank = rank;
    cmd.bg   = bg;
    cmd.bank = bank;
    cmd.row  = row;
    return cmd;
  endfunction

  // Expected outcome of a DRAM read issued now
  function automatic void expect_read(input int slot, input epm_dram_addr_t address);
    epm_line_t        data;
    epm_burst_t       fault;
    epm_beat_t        beat;
    logic       [7:0] syndrome;
    bit               any_ce;
    bit               any_ue;
    int               first;
    logic       [7:0] first_syndrome;
    data           = golden_of(address);
    fault          = masks_of(address);
    any_ce         = 1'b0;
    any_ue         = 1'b0;
    first          = -1;
    first_syndrome = '0;
    for (int k = 0; k < BURST_BEATS; k++) begin
      beat     = ref_encode(data[k*DATA_BEAT_W+:DATA_BEAT_W]) ^ fault[k];
      syndrome = ref_syndrome(beat);
      if (syndrome != '0) begin
        if (first < 0) begin
          first          = k;
          first_syndrome = syndrome;
        end
        if (ref_locate(syndrome) < 0) any_ue = 1'b1;
        else any_ce = 1'b1;
      end
    end
    r_exp_data[slot]      = data;
    r_exp_poison[slot]    = any_ue;
    r_exp_corrected[slot] = any_ce && !any_ue;
    r_exp_error[slot]  = (first >= 0);
    r_exp_report[slot] = '{kind: any_ue ? ERR_UE : ERR_CE, dram: address, syndrome: first_syndrome};
  endfunction

  function automatic void program_timing(input int rd_lat, input int wr_lat);
    timing        = ref_timing();
    timing.rd_lat = TIM_W'(rd_lat);
    timing.wr_lat = TIM_W'(wr_lat);
    timing.cl     = TIM_W'(rd_lat);
    timing.cwl    = TIM_W'(wr_lat);
  endfunction

  function automatic void wipe_transactions();
    looked_valid = 1'b0;
    offer_taken  = 1'b0;
    late_cycle   = 1'b0;
    for (int i = 0; i < PART_ENTRIES; i++) begin
      w_busy[i] = 1'b0;
      r_busy[i] = 1'b0;
      w_pins[i] = 0;
    end
    foreach (wr_inflight[address]) begin
      if (wr_inflight[address] > 0) unknown[address] = 1'b1;
    end
    wr_inflight.delete();
    rd_inflight.delete();
    unissued.delete();
    pending.delete();
    report_due = 1'b0;
  endfunction

  // The PHY interface registers the scheduler's command and drives the slots
  // from a second register, so the slots of a command are due two cycles on
  function automatic void shift_slots();
    slots_due  = slots_prev;
    slots_prev = '0;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_outputs();
    epm_phy_slots_t expected;

    // Command slots two cycles after the scheduler
    expected = slots_due;
    if (phy_cmd !== expected) begin
      $fatal(1, "cycle %0d: PHY slots %h, expected %h", cyc, phy_cmd, expected);
    end

    // Write data done
    if (wr_data_done.valid) begin
      int         slot;
      epm_burst_t stored;
      epm_burst_t encoded;
      slot = int'(wr_data_done.index);
      if (!w_busy[slot] || !w_issued[slot] || w_done[slot]) begin
        $fatal(1, "cycle %0d: write done for entry %0d, which has no write in flight", cyc, slot);
      end
      stored = u_dram.peek(w_line[slot].rank, w_line[slot].bg, w_line[slot].bank, w_line[slot].row,
                           w_line[slot].col);
      encoded = ref_encode_line(w_data[slot]);
      if (stored !== encoded) begin
        $fatal(1, "cycle %0d: write entry %0d stored %h, reference encoding %h", cyc, slot, stored,
               encoded);
      end
      w_done[slot] = 1'b1;
      wr_inflight[w_line[slot]]--;
      if (wr_inflight[w_line[slot]] == 0) unknown[w_line[slot]] = 1'b0;
    end

    // Forward copy done
    if (fwd_done.valid) begin
      int slot;
      slot = int'(fwd_done.index);
      if (!w_busy[slot] || w_pins[slot] == 0) begin
        $fatal(1, "cycle %0d: forward done for write entry %0d without a copy", cyc, slot);
      end
      w_pins[slot]--;
    end

    // ECC report in the cycle after its faulty line was taken
    if (err_report.valid != report_due) begin
      $fatal(1, "cycle %0d: ECC report valid %b, expected %b", cyc, err_report.valid, report_due);
    end
    if (report_due) begin
      exp_report_t want;
      want = r_exp_report[report_slot];
      if (err_report.kind != want.kind || err_report.dram != want.dram ||
          err_report.syndrome != want.syndrome || err_report.sc != SC_W'(SC) ||
          int'(err_report.entry) != report_slot || err_report.scrub || err_report.host != '0 ||
          err_report.haddr != '0) begin
        $fatal(1,
               "cycle %0d: report %s %h syndrome %h sc %0d entry %0d, expected %s %h syndrome %h entry %0d",
               cyc, err_report.kind.name(), err_report.dram, err_report.syndrome, err_report.sc,
               err_report.entry, want.kind.name(), want.dram, want.syndrome, report_slot);
      end
      if (want.kind == ERR_CE) n_ce++;
      else n_ue++;
    end

    // Ages
    for (int i = 0; i < PART_ENTRIES; i++) begin
      if (r_busy[i] && cyc - r_start[i] > READ_AGE_LIMIT) begin
        $fatal(1, "cycle %0d: read entry %0d (kind %0d, issued %b) waits since cycle %0d", cyc, i,
               r_kind[i], r_issued[i], r_start[i]);
      end
    end
  endtask

  // The tracker looks up the entry of every index taken while the output is
  // free, and the line that follows must be that entry. A line missing in
  // the cycle after its index is a corrected line, which comes one cycle late
  // with no index offered in between.
  task automatic check_early_index();
    if (line_valid && (!looked_valid || int'(line.index) != looked_index)) begin
      $fatal(1, "cycle %0d: line for entry %0d, but entry %0d was looked up", cyc, line.index,
             looked_index);
    end
    if (late_cycle) begin
      if (!line_valid) $fatal(1, "cycle %0d: late line did not come", cyc);
      late_cycle = 1'b0;
    end
    if (offer_taken && !line_valid) begin
      if (line_next.valid) $fatal(1, "cycle %0d: index offered while a late line is due", cyc);
      late_cycle = 1'b1;
      n_late++;
    end
    offer_taken = line_next.valid && (!line_valid || line_ready);
    if (offer_taken) begin
      looked_valid = 1'b1;
      looked_index = int'(line_next.index);
    end
  endtask

  task automatic take_line();
    int slot;
    slot = int'(line.index);
    if (!r_busy[slot] || (r_kind[slot] == READ_DRAM && !r_issued[slot])) begin
      $fatal(1, "cycle %0d: line for read entry %0d, which expects none", cyc, slot);
    end
    if (line.poison !== r_exp_poison[slot] || line.corrected !== r_exp_corrected[slot]) begin
      $fatal(1, "cycle %0d: entry %0d poison %b corrected %b, expected %b %b", cyc, slot,
             line.poison, line.corrected, r_exp_poison[slot], r_exp_corrected[slot]);
    end
    if (!r_exp_poison[slot] && line.data !== r_exp_data[slot]) begin
      $fatal(1, "cycle %0d: entry %0d (kind %0d) data %h, expected %h", cyc, slot, r_kind[slot],
             line.data, r_exp_data[slot]);
    end
    if (r_kind[slot] == READ_DRAM) rd_inflight[r_line[slot]]--;
    r_busy[slot] = 1'b0;
    report_due   = (r_kind[slot] == READ_DRAM) && r_exp_error[slot];
    report_slot  = slot;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic allocate_write(input epm_dram_addr_t address);
    int slot;
    slot = free_write_slot();
    if (slot < 0 || wb_write.valid) return;
    w_busy[slot]   = 1'b1;
    w_issued[slot] = 1'b0;
    w_done[slot]   = 1'b0;
    w_pins[slot]   = 0;
    w_data[slot]   = random_line();
    w_line[slot]   = address;
    unissued[address].push_back(slot);
    pending.push_back('{is_write: 1'b1, slot: slot, ready_cycle: cyc + 1, forced_slot: -1});
    wb_write = '{valid: 1'b1, index: epm_entry_t'(slot), data: w_data[slot]};
    n_writes++;
  endtask

  task automatic allocate_read(input epm_dram_addr_t address, input bit zero,
                               input int forced_slot);
    int slot;
    int tail;
    slot = free_read_slot();
    if (slot < 0) return;
    tail = (unissued.exists(address) && unissued[address].size() > 0) ? unissued[address][$] : -1;
    if ((zero || tail >= 0) && local_rd.valid) return;
    r_busy[slot]   = 1'b1;
    r_issued[slot] = 1'b0;
    r_start[slot]  = cyc;
    r_line[slot]   = address;
    if (zero) begin
      r_kind[slot] = READ_ZERO;
      r_exp_data[slot] = '0;
      r_exp_poison[slot] = 1'b0;
      r_exp_corrected[slot] = 1'b0;
      local_rd = '{valid: 1'b1, zero: 1'b1, read_index: epm_entry_t'(slot), write_index: '0};
      n_zeros++;
    end else if (tail >= 0) begin
      r_kind[slot]          = READ_COPY;
      r_exp_data[slot]      = w_data[tail];
      r_exp_poison[slot]    = 1'b0;
      r_exp_corrected[slot] = 1'b0;
      w_pins[tail]++;
      local_rd = '{
          valid: 1'b1,
          zero: 1'b0,
          read_index: epm_entry_t'(slot),
          write_index: epm_entry_t'(tail)
      };
      n_copies++;
    end else begin
      r_kind[slot] = READ_DRAM;
      pending.push_back('{is_write: 1'b0, slot: slot, ready_cycle: cyc + 1,
                        forced_slot: forced_slot});
      n_reads++;
    end
  endtask

  // Flip stored bits of a quiet line
  task automatic inject_fault();
    epm_dram_addr_t address;
    epm_burst_t     fault;
    int             beat;
    int             other;
    address = pool[rng.below(POOL_LINES)];
    if (writes_in_flight(
            address
        ) != 0 || reads_in_flight(
            address
        ) != 0 || is_unknown(
            address
        ) || masks_of(
            address
        ) != '0) begin
      return;
    end
    fault = '0;
    beat  = int'(rng.below(BURST_BEATS));
    other = (beat + 1 + int'(rng.below(BURST_BEATS - 1))) % BURST_BEATS;
    case (rng.below(
        10
    ))
      0, 1, 2, 3, 4, 5: fault[beat] = BEAT_W'(1) << rng.below(BEAT_W);
      6: begin
        fault[beat]  = BEAT_W'(1) << rng.below(BEAT_W);
        fault[other] = BEAT_W'(1) << rng.below(BEAT_W);
      end
      7, 8: begin
        int first_bit;
        first_bit = int'(rng.below(BEAT_W));
        fault[beat] = (BEAT_W'(1) << first_bit) |
            (BEAT_W'(1) << ((first_bit + 1 + int'(rng.below(BEAT_W - 1))) % BEAT_W));
      end
      default: begin
        int first_bit;
        first_bit = int'(rng.below(BEAT_W));
        fault[beat] = BEAT_W'(1) << rng.below(BEAT_W);
        fault[other] = (BEAT_W'(1) << first_bit) |
            (BEAT_W'(1) << ((first_bit + 1 + int'(rng.below(BEAT_W - 1))) % BEAT_W));
      end
    endcase
    masks[address] = fault;
    for (int k = 0; k < BURST_BEATS; k++) begin
      if (fault[k] != '0) begin
        u_dram.inject_flip(address.rank, address.bg, address.bank, address.row, address.col, k,
                           fault[k], 1'b0);
      end
    end
    n_injected++;
  endtask

  // Spare bank: ACT and PRE in the row slots, away from the data banks
  task automatic choose_row(output epm_sched_cmd_t cmd, output logic [SLOTS-1:0] used);
    longint               clock;
    int                   slot;
    epm_cmd_e             kind;
    logic     [ROW_W-1:0] row;
    cmd  = '0;
    used = '0;
    if (!spare_enable || quiet_left > 0 || reset_left > 0) return;
    for (int rank = 0; rank < RANKS; rank++) begin
      kind = CMD_NOP;
      if (!spare_open[rank]) begin
        slot  = int'(rng.below(3));
        clock = 4 * (cyc + 1) + longint'(slot);
        if (clock >= spare_pre[rank] + longint'(timing.t_rp) &&
            clock >= spare_act[rank] + longint'(timing.t_rc)) begin
          kind = CMD_ACT;
        end
      end else begin
        slot  = int'(rng.below(4));
        clock = 4 * (cyc + 1) + longint'(slot);
        if (clock >= spare_act[rank] + longint'(timing.t_ras)) kind = CMD_PRE;
      end
      if (kind != CMD_NOP && rng.chance(50)) begin
        row = (kind == CMD_ACT) ? ROW_W'(rng.next()) : '0;
        cmd = '{
            valid: 1'b1,
            slot: 2'(slot),
            cmd: row_command(kind, 1'(rank), BG_W'(SPARE_BG), BANK_W'(SPARE_BANK), row),
            is_write: 1'b0,
            index: '0
        };
        spare_open[rank] = (kind == CMD_ACT);
        if (kind == CMD_ACT) spare_act[rank] = clock;
        else spare_pre[rank] = clock;
        used = ((kind == CMD_ACT) ? 4'b0011 : 4'b0001) << slot;
        return;
      end
    end
  endtask

  // First legal pending column command, oldest first
  task automatic choose_column(input logic [SLOTS-1:0] row_used, input int issue_pct,
                               output epm_sched_cmd_t cmd);
    longint base;
    cmd  = '0;
    base = 4 * (cyc + 1);
    if (!rng.chance(issue_pct)) return;
    foreach (pending[p]) begin
      col_op_t        op;
      epm_dram_addr_t address;

      // Age cap, so that writes cannot hold a read back for ever
      if (p > 0 && cyc - pending[0].ready_cycle > AGE_CAP) break;
      op = pending[p];
      if (op.ready_cycle > cyc) continue;
      address = op.is_write ? w_line[op.slot] : r_line[op.slot];
      if (op.is_write && unissued[address][0] != op.slot) continue;
      for (int slot = 0; slot < 3; slot++) begin
        if (op.forced_slot >= 0 && slot != op.forced_slot) continue;
        if ((row_used & (4'b0011 << slot)) != '0) continue;
        if (!column_legal(op.is_write, address, base + longint'(slot))) continue;

        // Issue
        cmd = '{
            valid: 1'b1,
            slot: 2'(slot),
            cmd: column_command(op.is_write, address),
            is_write: op.is_write,
            index: epm_entry_t'(op.slot)
        };
        record_column(op.is_write, address, base + longint'(slot));
        n_slot_pairs[(slot+(op.is_write?int'(timing.wr_lat) : int'(timing.rd_lat)))%4]++;
        if (op.is_write) begin
          w_issued[op.slot] = 1'b1;
          void'(unissued[address].pop_front());
          golden[address] = w_data[op.slot];
          masks[address] = '0;
          wr_inflight[address] = writes_in_flight(address) + 1;
        end else begin
          r_issued[op.slot] = 1'b1;
          expect_read(op.slot, address);
          rd_inflight[address] = reads_in_flight(address) + 1;
        end
        pending.delete(p);
        return;
      end
    end
  endtask

  // ==========================================================================
  // Latency measurement
  // ==========================================================================

  // Aligned and unaligned bursts, clean and with one flipped bit
  task automatic latency_step();
    epm_dram_addr_t address;
    epm_line_t      data;
    epm_burst_t     burst;
    int             aligned_slot;
    if (lat_waiting) return;
    if (lat_step >= 4) begin
      lat_step = 5;
      return;
    end
    address = pool[lat_step];
    data    = random_line();
    burst   = ref_encode_line(data);
    if (lat_step >= 2) burst[3] = burst[3] ^ (BEAT_W'(1) << 17);
    u_dram.poke(address.rank, address.bg, address.bank, address.row, address.col, burst);
    golden[address] = data;
    masks[address]  = (lat_step >= 2) ? (epm_burst_t'(1) << (3 * BEAT_W + 17)) : '0;
    aligned_slot    = (4 - int'(timing.rd_lat) % 4) % 4;
    allocate_read(address, 1'b0, (lat_step % 2 == 0) ? aligned_slot : aligned_slot + 1);
    lat_waiting    = 1'b1;
    lat_first_beat = -1;
  endtask

  task automatic latency_watch();
    if (!lat_waiting) return;
    if (lat_first_beat < 0 && phy_rddata_valid != '0) lat_first_beat = cyc;
    if (line_valid && line_ready) begin
      lat_results[lat_step] = int'(cyc - lat_first_beat);
      lat_waiting = 1'b0;
      lat_step++;
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  task automatic cycle_step();
    phase_t                     current;
    epm_sched_cmd_t             row;
    epm_sched_cmd_t             col;
    logic           [SLOTS-1:0] row_used;
    bit                         reset_now;

    current   = PHASE_LIST[phase];

    // Reset in mid-traffic
    reset_now = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      reset_now = (reset_left > 0);
    end else if (current.reset && !reset_done && !draining && phase_cycle == 2500) begin
      quiet_left = 4;
    end
    if (quiet_left > 0) begin
      quiet_left--;
      if (quiet_left == 0) begin
        reset_left = 30;
        reset_now  = 1'b1;
        reset_done = 1'b1;
        n_resets++;
        wipe_transactions();
      end
    end
    first_after_reset = !rst_n && !reset_now;

    // Outputs of this cycle
    col_cmd = '0;
    row_cmd = '0;
    wb_write = '0;
    local_rd = '0;
    if (!reset_now && rst_n) begin
      check_outputs();
    end
    line_ready = rng.chance(current.ready_pct) || phase == 0;
    report_due = 1'b0;
    if (!reset_now && rst_n) begin
      latency_watch();
      check_early_index();
      if (line_valid && line_ready) take_line();
      if (line_valid && !line_ready) n_stalls++;
    end

    // Free finished write entries
    for (int i = 0; i < PART_ENTRIES; i++) begin
      if (w_busy[i] && w_done[i] && w_pins[i] == 0) w_busy[i] = 1'b0;
    end

    rst_n = !reset_now;
    shift_slots();
    if (reset_now) return;

    // First cycle after reset: a write, a zero fill and a DRAM read at once
    if (first_after_reset) begin
      epm_dram_addr_t address;
      int             tries;
      tries = 0;
      do begin
        address = pool[rng.below(POOL_LINES)];
        tries++;
      end while (is_unknown(
          address
      ) && tries < 100);
      allocate_read(address, 1'b0, -1);
      if (pending.size() != 1 || pending[0].is_write) begin
        $fatal(1, "cycle %0d: first read after reset not queued", cyc);
      end
      pending[0].ready_cycle = cyc;
      allocate_read(pool[rng.below(POOL_LINES)], 1'b1, -1);
      allocate_write(pool[rng.below(POOL_LINES)]);
      choose_column('0, 100, col);
      if (!col.valid || col.cmd.cmd != CMD_RD) begin
        $fatal(1, "cycle %0d: no RD issued in the first cycle after reset", cyc);
      end
      n_first_cycle++;
    end else begin
      // New requests
      if (phase == 0) begin
        latency_step();
      end else if (!draining) begin
        if (rng.chance(current.write_pct)) allocate_write(pool[rng.below(POOL_LINES)]);
        if (rng.chance(current.read_pct)) begin
          epm_dram_addr_t address;
          int             pick;
          address = pool[rng.below(POOL_LINES)];
          if (rng.chance(current.copy_pct)) begin
            pick = int'(rng.below(PART_ENTRIES));
            if (w_busy[pick] && !w_issued[pick]) address = w_line[pick];
          end
          if (!is_unknown(address)) begin
            allocate_read(address, rng.chance(current.zero_pct), -1);
          end
        end
        if (rng.chance(current.inject_pct)) inject_fault();
      end

      // Commands
      choose_row(row, row_used);
      choose_column(row_used, current.issue_pct, col);
      row_cmd = row;
    end
    col_cmd = col;

    for (int slot = 0; slot < SLOTS; slot++) begin
      if (row_cmd.valid && int'(row_cmd.slot) == slot) slots_prev[slot] = row_cmd.cmd;
      if (col_cmd.valid && int'(col_cmd.slot) == slot) slots_prev[slot] = col_cmd.cmd;
    end
  endtask

  // ==========================================================================
  // Bring-up
  // ==========================================================================

  // Open every data bank once, far apart for tRRD and tFAW
  task automatic open_banks();
    int n;
    n = 0;
    for (int rank = 0; rank < DATA_RANKS; rank++) begin
      for (int group = 0; group < DATA_GROUPS; group++) begin
        for (int bank = 0; bank < DATA_BANKS; bank++) begin
          open_row[rank][group][bank] = ROW_W'(rng.next());
          for (int col = 0; col < DATA_COLS; col++) begin
            epm_dram_addr_t address;
            address.rank = 1'(rank);
            address.bg   = BG_W'(group);
            address.bank = BANK_W'(bank);
            address.row  = open_row[rank][group][bank];
            address.col  = COL_W'(col * 5 + rank);
            pool[n]      = address;
            n++;
          end
          @(negedge clk);
          check_outputs();
          row_cmd = '{
              valid: 1'b1,
              slot: 2'd0,
              cmd:
              row_command
              (
                  CMD_ACT, 1'(rank), BG_W'(group), BANK_W'(bank), open_row[rank][group][bank]
              ),
              is_write: 1'b0,
              index: '0
          };
          shift_slots();
          slots_prev[0] = row_cmd.cmd;
          cyc = posedges;
          repeat (4) begin
            @(negedge clk);
            cyc = posedges;
            check_outputs();
            row_cmd = '0;
            shift_slots();
          end
        end
      end
    end
    repeat (20) begin
      @(negedge clk);
      cyc = posedges;
      check_outputs();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : run
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd20251;
    rng = new(seed);

    // Reference code sanity: distinct odd-weight columns, balanced rows
    for (int a = 0; a < BEAT_W; a++) begin
      if ($countones(ref_column(a)) % 2 != 1) $fatal(1, "reference column %0d has even weight", a);
      for (int b = a + 1; b < BEAT_W; b++) begin
        if (ref_column(a) == ref_column(b)) $fatal(1, "reference columns %0d and %0d equal", a, b);
      end
    end
    for (int r = 0; r < 8; r++) begin
      int ones;
      ones = 0;
      for (int a = 0; a < DATA_BEAT_W; a++) ones += int'(ref_column(a) [r]);
      if (ones != 12) $fatal(1, "reference check bit %0d covers %0d data bits", r, ones);
    end

    // Initial state
    posedges    = 0;
    cyc         = 0;
    rst_n       = 1'b0;
    col_cmd     = '0;
    row_cmd     = '0;
    wb_write    = '0;
    local_rd    = '0;
    line_ready  = 1'b0;
    slots_prev  = '0;
    slots_due   = '0;
    refresh_cfg = '0;
    program_timing(PHASE_LIST[0].rd_lat, PHASE_LIST[0].wr_lat);
    for (int rank = 0; rank < RANKS; rank++) begin
      last_rd_rank[rank] = LONG_AGO;
      spare_open[rank]   = 1'b0;
      spare_act[rank]    = LONG_AGO;
      spare_pre[rank]    = LONG_AGO;
      for (int group = 0; group < BANK_GROUPS; group++) begin
        last_rd_bg[rank][group] = LONG_AGO;
        last_wr_bg[rank][group] = LONG_AGO;
      end
    end
    for (int i = 0; i < PART_ENTRIES; i++) begin
      w_busy[i] = 1'b0;
      r_busy[i] = 1'b0;
      w_pins[i] = 0;
    end
    spare_enable = 1'b0;
    phase        = 0;
    phase_cycle  = 0;
    draining     = 1'b0;
    reset_left   = 0;
    reset_done   = 1'b0;
    quiet_left   = 0;
    lat_step     = 0;
    lat_waiting  = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    cyc   = posedges;
    open_banks();
    spare_enable = 1'b1;

    // Phases
    while (phase < PHASES) begin
      @(negedge clk);
      cyc = posedges;
      cycle_step();
      phase_cycle++;
      if (phase != 0 && phase_cycle == longint'(PHASE_LIST[phase].cycles)) draining = 1'b1;
      if ((phase == 0 && lat_step == 5 && idle()) ||
          (draining && idle() && reset_left == 0 && quiet_left == 0)) begin
        // Settle, then the next latency pair
        repeat (80) begin
          @(negedge clk);
          cyc = posedges;
          cycle_step();
        end
        if (!idle()) $fatal(1, "phase %0d: traffic after the drain", phase);
        if (PHASE_LIST[phase].reset && !reset_done)
          $fatal(1, "phase %0d: reset not applied", phase);
        $display("phase %0d done at cycle %0d (RD_LAT %0d, WR_LAT %0d)", phase, cyc,
                 PHASE_LIST[phase].rd_lat, PHASE_LIST[phase].wr_lat);
        phase++;
        phase_cycle = 0;
        draining    = 1'b0;
        reset_done  = 1'b0;
        if (phase < PHASES) program_timing(PHASE_LIST[phase].rd_lat, PHASE_LIST[phase].wr_lat);
      end
    end

    // Results
    $display("read path, first beat to line valid: clean %0d / %0d, corrected %0d / %0d cycles",
             lat_results[0], lat_results[1], lat_results[2], lat_results[3]);
    $display("(aligned / burst starting at beat 2 of its cycle)");
    $display("%0d writes, %0d DRAM reads, %0d copies, %0d zero fills", n_writes, n_reads, n_copies,
             n_zeros);
    $display("%0d faults injected, %0d CE and %0d UE reports checked", n_injected, n_ce, n_ue);
    $display("%0d back-to-back bursts, %0d output stalls, %0d resets, %0d first-cycle accesses",
             n_back_to_back, n_stalls, n_resets, n_first_cycle);
    $display("%0d corrected lines a cycle behind their early index", n_late);
    $display("burst start pairs: %0d %0d %0d %0d", n_slot_pairs[0], n_slot_pairs[1],
             n_slot_pairs[2], n_slot_pairs[3]);

    if (lat_results[0] > BUDGET_CLEAN || lat_results[2] > BUDGET_CORRECTED) begin
      $fatal(1, "read path latency over budget: clean %0d (budget %0d), corrected %0d (budget %0d)",
             lat_results[0], BUDGET_CLEAN, lat_results[2], BUDGET_CORRECTED);
    end
    if (lat_results[2] != lat_results[0] + 1 || lat_results[3] != lat_results[1] + 1) begin
      $fatal(1, "correction should add exactly one cycle");
    end
    if (n_ce == 0 || n_ue == 0 || n_copies == 0 || n_zeros == 0 || n_back_to_back == 0 ||
        n_stalls == 0 || n_late == 0 || n_resets == 0 || n_first_cycle == 0 || n_slot_pairs[0] == 0 ||
        n_slot_pairs[1] == 0 || n_slot_pairs[2] == 0 || n_slot_pairs[3] == 0) begin
      $fatal(1, "stimulus missed a case");
    end
    if (u_dram.violations() != 0) begin
      $fatal(1, "DDR5 model reported %0d violations", u_dram.violations());
    end
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
