// ============================================================================
// tb_epm_ddr5_model.sv  Directed self-test of the DDR5 device model
// ============================================================================

module tb_epm_ddr5_model;

  import epm_pkg::*;
  import epm_ddr5_ref_cfg::*;
  import epm_tb_util_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint SETTLE_CLOCKS = 160;
  localparam longint CL = longint'(REF_CL);
  localparam longint CWL = longint'(REF_CWL);
  localparam longint T_RFC = longint'(REF_T_RFC);
  localparam longint T_RFCSB = longint'(REF_T_RFCSB);
  localparam longint T_REFI = longint'(REF_T_REFI);
  localparam longint T_REFI2 = longint'(REF_T_REFI2);

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  epm_phy_slots_t         cmd_slots;
  epm_phy_beats_t         wrdata;
  logic             [7:0] wrdata_en;
  logic             [7:0] rden;
  epm_phy_beats_t         rddata;
  logic             [7:0] rddata_valid;
  epm_timing_t            timing;
  epm_refresh_cfg_t       refresh;
  logic                   temp_hot;

  // The second instance is only read through peek, so its bus stays idle.
  epm_phy_slots_t         idle_slots;
  epm_phy_beats_t         idle_beats;
  epm_refresh_cfg_t       idle_refresh;
  /* verilator lint_off UNUSEDSIGNAL */
  epm_phy_beats_t         fill_rddata;
  logic             [7:0] fill_rddata_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Models
  // ==========================================================================

  epm_ddr5_model #(
      .NAME("ddr5")
  ) u_model (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd         (cmd_slots),
      .i_wrdata      (wrdata),
      .i_wrdata_en   (wrdata_en),
      .i_rden        (rden),
      .o_rddata      (rddata),
      .o_rddata_valid(rddata_valid),
      .i_timing      (timing),
      .i_refresh     (refresh),
      .i_temp_hot    (temp_hot)
  );

  epm_ddr5_model #(
      .NAME        ("fill"),
      .FILL_GARBAGE(1'b1)
  ) u_fill (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd         (idle_slots),
      .i_wrdata      (idle_beats),
      .i_wrdata_en   (8'h00),
      .i_rden        (8'h00),
      .o_rddata      (fill_rddata),
      .o_rddata_valid(fill_rddata_valid),
      .i_timing      (timing),
      .i_refresh     (idle_refresh),
      .i_temp_hot    (1'b0)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  longint                 cycle_index;
  int                     case_number;
  string                  case_name;
  longint                 case_base;
  longint                 case_end;
  longint unsigned        expected_total;
  longint unsigned        before_total;
  longint unsigned        before_rule    [RULES];

  // Plans by DRAM clock, beat or core cycle
  epm_phy_cmd_t           cmd_plan       [longint];
  logic                   drop_plan      [longint];
  int                     wr_shift       [longint];
  int                     wr_drop        [longint];
  int                     rd_shift       [longint];
  logic                   rd_quiet       [longint];
  epm_beat_t              wdata_plan     [longint];
  logic                   wen_plan       [longint];
  logic                   rden_plan      [longint];
  logic                   reset_plan     [longint];

  // Expected read beats
  logic                   rexp_known     [longint];
  epm_beat_t              rexp_data      [longint];

  // Reference image
  epm_burst_t             ref_memory     [logic     [LINE_ID_W-1:0]];
  epm_burst_t             ref_stuck      [logic     [LINE_ID_W-1:0]];
  logic                   ref_unknown    [logic     [LINE_ID_W-1:0]];

  // Commands accepted by the model, counted on the testbench side
  epm_ddr5_counts_t       tally;
  longint unsigned        tally_refresh  [RANKS]                     [BANKS_PER_BG];

  // Driver outputs
  epm_phy_slots_t         cmd_nxt;
  epm_phy_beats_t         wrdata_nxt;
  logic             [7:0] wrdata_en_nxt;
  logic             [7:0] rden_nxt;
  logic                   rst_n_nxt;

  // ==========================================================================
  // Command builders
  // ==========================================================================

  // Builders take int fields so that the case tables read plainly, and keep
  // only the bits each field holds.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic epm_phy_cmd_t make(input epm_cmd_e kind, input int rank, input int bg,
                                        input int bank, input int row, input int col,
                                        input logic ap);
    epm_phy_cmd_t cmd;
    cmd      = '0;
    cmd.cmd  = kind;
    cmd.rank = rank[0];
    cmd.bg   = BG_W'(bg);
    cmd.bank = BANK_W'(bank);
    cmd.row  = ROW_W'(row);
    cmd.col  = COL_W'(col);
    cmd.ap   = ap;
    return cmd;
  endfunction

  function automatic epm_phy_cmd_t act(input int rank, input int bg, input int bank, input int row);
    return make(CMD_ACT, rank, bg, bank, row, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t rd(input int rank, input int bg, input int bank, input int row,
                                      input int col);
    return make(CMD_RD, rank, bg, bank, row, col, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t rda(input int rank, input int bg, input int bank, input int row,
                                       input int col);
    return make(CMD_RD, rank, bg, bank, row, col, 1'b1);
  endfunction

  function automatic epm_phy_cmd_t wr(input int rank, input int bg, input int bank, input int row,
                                      input int col);
    return make(CMD_WR, rank, bg, bank, row, col, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t wra(input int rank, input int bg, input int bank, input int row,
                                       input int col);
    return make(CMD_WR, rank, bg, bank, row, col, 1'b1);
  endfunction

  function automatic epm_phy_cmd_t pre(input int rank, input int bg, input int bank);
    return make(CMD_PRE, rank, bg, bank, 0, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t preab(input int rank);
    return make(CMD_PREAB, rank, 0, 0, 0, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t presb(input int rank, input int bank);
    return make(CMD_PRESB, rank, 0, bank, 0, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t refab(input int rank);
    return make(CMD_REFAB, rank, 0, 0, 0, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t refsb(input int rank, input int bank);
    return make(CMD_REFSB, rank, 0, bank, 0, 0, 1'b0);
  endfunction

  function automatic epm_phy_cmd_t mode(input epm_cmd_e kind, input int rank, input int address,
                                        input int data);
    epm_phy_cmd_t cmd;
    cmd         = make(kind, rank, 0, 0, 0, 0, 1'b0);
    cmd.mr_addr = MR_ADDR_W'(address);
    cmd.mr_data = MR_DATA_W'(data);
    return cmd;
  endfunction

  function automatic logic [LINE_ID_W-1:0] line_of(input epm_phy_cmd_t cmd);
    epm_dram_addr_t address;
    address.rank = cmd.rank;
    address.bg   = cmd.bg;
    address.bank = cmd.bank;
    address.row  = cmd.row;
    address.col  = cmd.col;
    return address;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Each case works on its own rows, so that no case reads another's data.
  function automatic int row(input int offset);
    return 'h100 + case_number * 8 + offset;
  endfunction

  epm_rng rng = new(32'hdd5e_0001);

  function automatic epm_beat_t random_beat();
    return BEAT_W'(rng.next64());
  endfunction

  function automatic epm_burst_t random_burst();
    epm_burst_t burst;
    for (int beat = 0; beat < BURST_BEATS; beat++) burst[beat] = random_beat();
    return burst;
  endfunction

  function automatic epm_burst_t ref_read(input logic [LINE_ID_W-1:0] line);
    epm_burst_t burst;
    burst = ref_memory.exists(line) ? ref_memory[line] : '0;
    if (ref_stuck.exists(line)) burst = burst ^ ref_stuck[line];
    return burst;
  endfunction

  function automatic void fail_case(input string text);
    fail($sformatf("%s: %s", case_name, text));
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================

  function automatic void plan(input longint offset, input epm_phy_cmd_t cmd, input logic checked);
    longint clock;
    clock = case_base + offset;
    if (clock < 4 * (cycle_index + 2))
      $fatal(1, "%s: command at %0d is in the past", case_name, clock);
    if (cmd_plan.exists(clock)) $fatal(1, "%s: slot %0d planned twice", case_name, clock);
    if (checked && epm_cmd_two_slot(cmd.cmd)) begin
      if (clock % 4 == 3) $fatal(1, "%s: two-slot command at %0d in slot 3", case_name, clock);
      if (cmd_plan.exists(clock + 1))
        $fatal(1, "%s: second slot at %0d is taken", case_name, clock);
    end
    if (checked && cmd_plan.exists(clock - 1) && epm_cmd_two_slot(cmd_plan[clock-1].cmd)) begin
      $fatal(1, "%s: command at %0d sits in a second slot", case_name, clock);
    end
    cmd_plan[clock] = cmd;
    case (cmd.cmd)
      CMD_REFAB: case_end = (clock + T_RFC > case_end) ? clock + T_RFC : case_end;
      CMD_REFSB: case_end = (clock + T_RFCSB > case_end) ? clock + T_RFCSB : case_end;
      default:   case_end = (clock > case_end) ? clock : case_end;
    endcase
  endfunction

  function automatic void at(input longint offset, input epm_phy_cmd_t cmd);
    plan(offset, cmd, 1'b1);
  endfunction

  function automatic void plan_reset(input longint first_cycle, input longint cycles);
    longint first_beat;
    longint late[$];
    for (longint cycle = first_cycle; cycle < first_cycle + cycles; cycle++) begin
      reset_plan[cycle] = 1'b1;
    end

    // The controller side of a reset drops its data, and so does the model.
    first_beat = 8 * first_cycle;
    foreach (wen_plan[beat]) if (beat >= first_beat) late.push_back(beat);
    foreach (rexp_known[beat]) if (beat >= first_beat) late.push_back(beat);
    foreach (rden_plan[beat]) if (beat >= first_beat) late.push_back(beat);
    foreach (late[entry]) begin
      wen_plan.delete(late[entry]);
      wdata_plan.delete(late[entry]);
      rden_plan.delete(late[entry]);
      rexp_known.delete(late[entry]);
      rexp_data.delete(late[entry]);
    end
    if (4 * (first_cycle + cycles) > case_end) case_end = 4 * (first_cycle + cycles);
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  function automatic void plan_write(input longint clock, input epm_phy_cmd_t cmd);
    epm_burst_t burst;
    int         shift;
    int         drop;
    longint     beat;
    burst = random_burst();
    shift = wr_shift.exists(clock) ? wr_shift[clock] : 0;
    drop  = wr_drop.exists(clock) ? wr_drop[clock] : -1;
    for (int index = 0; index < BURST_BEATS; index++) begin
      beat             = 2 * (clock + CWL) + longint'(index) + longint'(shift);
      wdata_plan[beat] = burst[index];
      if (index != drop) wen_plan[beat] = 1'b1;
    end
    if (shift != 0 || drop >= 0) begin
      ref_unknown[line_of(cmd)] = 1'b1;
    end else begin
      ref_memory[line_of(cmd)] = burst;
      ref_unknown.delete(line_of(cmd));
    end
  endfunction

  function automatic void plan_read(input longint clock, input epm_phy_cmd_t cmd);
    epm_burst_t burst;
    logic       known;
    int         shift;
    longint     beat;
    burst = ref_read(line_of(cmd));
    known = !ref_unknown.exists(line_of(cmd));
    shift = rd_shift.exists(clock) ? rd_shift[clock] : 0;
    for (int index = 0; index < BURST_BEATS; index++) begin
      beat             = 2 * (clock + CL) + longint'(index);
      rexp_known[beat] = known;
      rexp_data[beat]  = burst[index];
      if (!rd_quiet.exists(clock)) rden_plan[beat+longint'(shift)] = 1'b1;
    end
  endfunction

  function automatic void account(input longint clock, input epm_phy_cmd_t cmd);
    case (cmd.cmd)
      CMD_ACT:   tally.act++;
      CMD_RD: begin
        tally.rd++;
        if (cmd.ap) tally.rd_ap++;
        plan_read(clock, cmd);
      end
      CMD_WR: begin
        tally.wr++;
        if (cmd.ap) tally.wr_ap++;
        plan_write(clock, cmd);
      end
      CMD_PRE:   tally.pre++;
      CMD_PREAB: tally.preab++;
      CMD_PRESB: tally.presb++;
      CMD_REFAB: begin
        tally.refab++;
        for (int index = 0; index < BANKS_PER_BG; index++) tally_refresh[cmd.rank][index]++;
      end
      CMD_REFSB: begin
        tally.refsb++;
        tally_refresh[cmd.rank][cmd.bank]++;
      end
      CMD_MRW:   tally.mrw++;
      CMD_MPC:   tally.mpc++;
      default:   ;
    endcase
  endfunction

  function automatic void check_read_data();
    longint beat;
    logic   expected;
    for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
      beat     = 8 * cycle_index + longint'(lane);
      expected = rexp_known.exists(beat);
      if (rddata_valid[lane] != expected) begin
        fail_case($sformatf("read data valid is %0d at beat %0d", rddata_valid[lane], beat));
      end else if (expected && rexp_known[beat] && rddata[lane] != rexp_data[beat]) begin
        fail_case($sformatf("read beat %0d is %h, expected %h", beat, rddata[lane], rexp_data[beat]));
      end
      if (expected) begin
        rexp_known.delete(beat);
        rexp_data.delete(beat);
      end
    end
  endfunction

  function automatic void drive_step();
    longint       next;
    longint       clock;
    longint       beat;
    logic         resetting;
    epm_phy_cmd_t cmd;
    if (rst_n && cycle_index != 0) check_read_data();
    next      = cycle_index + 1;
    resetting = reset_plan.exists(next);
    rst_n_nxt = !resetting;
    for (int slot = 0; slot < SLOTS; slot++) begin
      clock = 4 * next + longint'(slot);
      cmd = cmd_plan.exists(clock) ? cmd_plan[clock] : '0;
      cmd_nxt[slot] = cmd;
      if (!resetting && cmd.cmd != CMD_NOP && !drop_plan.exists(clock)) account(clock, cmd);
      cmd_plan.delete(clock);
    end
    for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
      beat                = 8 * next + longint'(lane);
      wrdata_nxt[lane]    = wdata_plan.exists(beat) ? wdata_plan[beat] : '0;
      wrdata_en_nxt[lane] = wen_plan.exists(beat);
      rden_nxt[lane]      = rden_plan.exists(beat);
      wdata_plan.delete(beat);
      wen_plan.delete(beat);
      rden_plan.delete(beat);
    end
    reset_plan.delete(next);
    cycle_index = next;
  endfunction

  always @(posedge clk) begin
    drive_step();
    cmd_slots <= cmd_nxt;
    wrdata    <= wrdata_nxt;
    wrdata_en <= wrdata_en_nxt;
    rden      <= rden_nxt;
    rst_n     <= rst_n_nxt;
  end

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial watchdog("tb_epm_ddr5_model", 2 * longint'(WATCHDOG_CYCLES));

  // ==========================================================================
  // Case framework
  // ==========================================================================

  task automatic wait_clock(input longint clock);
    while (4 * cycle_index <= clock) @(negedge clk);
  endtask

  task automatic begin_case(input string name, input int phase);
    case_number++;
    case_name = name;
    case_base = 4 * (cycle_index + 4) + longint'(phase);
    case_end = case_base;
    before_total = u_model.violations();
    for (int rule = 0; rule < RULES; rule++) begin
      before_rule[rule] = u_model.rule_violations(epm_ddr5_rule_e'(rule));
    end
  endtask

  task automatic end_case(input epm_ddr5_rule_e rule, input int expected);
    longint unsigned total;
    longint unsigned hits;
    wait_clock(case_end + CL + SETTLE_CLOCKS);
    total = u_model.violations() - before_total;
    hits  = u_model.rule_violations(rule) - before_rule[rule];
    expected_total += longint'(expected);
    if (total != longint'(expected) || (expected != 0 && hits != longint'(expected))) begin
      fail_case(
          $sformatf(
          "expected %0d %s, model counted %0d of %0d violations", expected, rule.name(), hits, total
          ));
    end else begin
      $display("case %-44s ok, %0d %s", case_name, total, expected != 0 ? rule.name() : "");
    end
  endtask

  task automatic end_legal();
    end_case(RULE_SLOT, 0);
  endtask

  // One bank is opened for each command, then the two commands go gap
  // clocks apart. The row of each command is replaced by the case's own row.
  task automatic column_pair(input int phase, input epm_phy_cmd_t first, input epm_phy_cmd_t second,
                             input longint first_at, input longint gap, input longint close_at,
                             input epm_ddr5_rule_e rule, input bit violation, input string name);
    longint second_act;
    begin_case(name, phase);
    first.row  = ROW_W'(row(0));
    second.row = ROW_W'(row(0));

    // ACTs at tRRD_L within a group and tRRD_S across groups
    if (first.rank != second.rank) second_act = 4;
    else if (first.bg == second.bg) second_act = 12;
    else second_act = 8;
    at(0, act(int'(first.rank), int'(first.bg), int'(first.bank), row(0)));
    at(second_act, act(int'(second.rank), int'(second.bg), int'(second.bank), row(0)));

    at(first_at, first);
    at(first_at + gap, second);

    if (first.rank == second.rank) begin
      at(close_at, preab(int'(first.rank)));
    end else begin
      at(close_at, preab(0));
      at(close_at + 1, preab(1));
    end
    end_case(rule, violation ? 1 : 0);
  endtask

  // ==========================================================================
  // Cases, bank and rank timing
  // ==========================================================================

  task automatic case_stream();
    epm_ddr5_counts_t counts_start;
    epm_ddr5_counts_t counts_end;
    begin_case("legal stream over both ranks", 0);
    for (int group = 0; group < BANK_GROUPS; group++) at(8 * group, act(0, group, 0, row(0)));
    at(20, act(1, 0, 0, row(1)));
    for (int group = 0; group < BANK_GROUPS; group++)
      at(100 + 8 * group, rd(0, group, 0, row(0), 1));
    at(166, rd(1, 0, 0, row(1), 1));
    at(180, wr(0, 0, 0, row(0), 5));
    at(188, wr(0, 1, 0, row(0), 5));
    at(228, wr(0, 0, 0, row(0), 6));
    at(280, rd(0, 2, 0, row(0), 1));
    at(298, rd(0, 0, 0, row(0), 5));
    at(310, rd(0, 0, 0, row(0), 6));
    at(400, preab(0));
    at(401, preab(1));
    counts_start = u_model.counters();
    end_legal();
    counts_end = u_model.counters();
    if (counts_end.row_hits - counts_start.row_hits != 6) begin
      fail_case($sformatf("row hits %0d, expected 6", counts_end.row_hits - counts_start.row_hits));
    end
  endtask

  task automatic case_act_open();
    begin_case("ACT to an open bank", 0);
    at(0, act(0, 0, 0, row(0)));
    at(200, act(0, 0, 0, row(1)));
    at(400, preab(0));
    end_case(RULE_ACT_OPEN, 1);

    begin_case("ACT after PRE, legal", 0);
    at(0, act(0, 0, 0, row(0)));
    at(100, pre(0, 0, 0));
    at(200, act(0, 0, 0, row(1)));
    at(400, preab(0));
    end_legal();
  endtask

  task automatic case_rcd();
    begin_case("tRCD, RD one clock early", 0);
    at(0, act(0, 1, 2, row(0)));
    at(38, rd(0, 1, 2, row(0), 0));
    at(200, preab(0));
    end_case(RULE_RCD, 1);

    begin_case("tRCD, RD at the limit", 1);
    at(0, act(0, 1, 2, row(0)));
    at(39, rd(0, 1, 2, row(0), 0));
    at(200, preab(0));
    end_legal();
  endtask

  task automatic case_ras();
    begin_case("tRAS, PRE one clock early", 0);
    at(0, act(0, 2, 1, row(0)));
    at(76, pre(0, 2, 1));
    at(200, preab(0));
    end_case(RULE_RAS, 1);

    begin_case("tRAS, PRE at the limit", 0);
    at(0, act(0, 2, 1, row(0)));
    at(77, pre(0, 2, 1));
    at(200, preab(0));
    end_legal();
  endtask

  task automatic case_rp();
    begin_case("tRP, ACT one clock early", 0);
    at(0, act(0, 3, 3, row(0)));
    at(100, pre(0, 3, 3));
    at(138, act(0, 3, 3, row(1)));
    at(400, preab(0));
    end_case(RULE_RP, 1);

    begin_case("tRP kept by a PRE to the closed bank", 1);
    at(0, act(0, 3, 3, row(0)));
    at(100, pre(0, 3, 3));
    at(130, pre(0, 3, 3));
    at(131, presb(0, 3));
    at(132, preab(0));
    at(139, act(0, 3, 3, row(1)));
    at(400, preab(0));
    end_legal();

    begin_case("tRP, ACT at the limit", 1);
    at(0, act(0, 3, 3, row(0)));
    at(100, pre(0, 3, 3));
    at(139, act(0, 3, 3, row(1)));
    at(400, preab(0));
    end_legal();
  endtask

  // With tRC = tRAS + tRP only an auto-precharge can break tRC alone.
  task automatic case_rc();
    begin_case("tRC, ACT after RDA one clock early", 1);
    at(0, act(0, 4, 0, row(0)));
    at(39, rda(0, 4, 0, row(0), 2));
    at(115, act(0, 4, 0, row(1)));
    at(300, preab(0));
    end_case(RULE_RC, 1);

    begin_case("tRC, ACT after RDA at the limit", 1);
    at(0, act(0, 4, 0, row(0)));
    at(39, rda(0, 4, 0, row(0), 2));
    at(116, act(0, 4, 0, row(1)));
    at(300, preab(0));
    end_legal();
  endtask

  task automatic case_rrd();
    begin_case("tRRD_S, ACT one clock early", 1);
    at(0, act(0, 0, 0, row(0)));
    at(7, act(0, 1, 0, row(0)));
    at(200, preab(0));
    end_case(RULE_RRD_S, 1);

    begin_case("tRRD_S, ACT at the limit", 1);
    at(0, act(0, 0, 0, row(0)));
    at(8, act(0, 1, 0, row(0)));
    at(200, preab(0));
    end_legal();

    begin_case("tRRD_L, ACT one clock early", 1);
    at(0, act(0, 5, 0, row(0)));
    at(11, act(0, 5, 1, row(0)));
    at(200, preab(0));
    end_case(RULE_RRD_L, 1);

    begin_case("tRRD_L, ACT at the limit", 1);
    at(0, act(0, 5, 0, row(0)));
    at(12, act(0, 5, 1, row(0)));
    at(200, preab(0));
    end_legal();

    begin_case("tRRD across ranks, legal", 0);
    at(0, act(0, 5, 0, row(0)));
    at(4, act(1, 5, 1, row(0)));
    at(200, preab(0));
    at(201, preab(1));
    end_legal();
  endtask

  // The reference tFAW is exactly four tRRD_S, so the case widens tFAW to
  // reach it without breaking tRRD_S.
  task automatic case_faw();
    epm_timing_t wide;
    wide       = ref_timing();
    wide.t_faw = 8'd40;
    timing <= wide;
    @(negedge clk);

    begin_case("tFAW 40, fifth ACT one clock early", 1);
    for (int group = 0; group < 4; group++) at(8 * group, act(0, group, 0, row(0)));
    at(39, act(0, 4, 0, row(0)));
    at(200, preab(0));
    end_case(RULE_FAW, 1);

    begin_case("tFAW 40, fifth ACT at the limit", 1);
    for (int group = 0; group < 4; group++) at(8 * group, act(0, group, 0, row(0)));
    at(40, act(0, 4, 0, row(0)));
    at(200, preab(0));
    end_legal();

    timing <= ref_timing();
    @(negedge clk);

    begin_case("tFAW 32, fifth ACT at the limit", 1);
    for (int group = 0; group < 4; group++) at(8 * group, act(0, group, 0, row(0)));
    at(32, act(0, 4, 0, row(0)));
    at(200, preab(0));
    end_legal();
  endtask

  // ==========================================================================
  // Cases, column timing
  // ==========================================================================

  task automatic case_ccd();
    column_pair(0, rd(0, 0, 0, 0, 0), rd(0, 1, 0, 0, 0), 50, 7, 200, RULE_CCD_S, 1'b1,
                "tCCD_S, RD one clock early");
    column_pair(0, rd(0, 0, 0, 0, 0), rd(0, 1, 0, 0, 0), 50, 8, 200, RULE_CCD_S, 1'b0,
                "tCCD_S, RD at the limit");
    column_pair(1, rd(0, 6, 0, 0, 0), rd(0, 6, 1, 0, 0), 60, 11, 200, RULE_CCD_L, 1'b1,
                "tCCD_L, RD one clock early");
    column_pair(1, rd(0, 6, 0, 0, 0), rd(0, 6, 1, 0, 0), 60, 12, 200, RULE_CCD_L, 1'b0,
                "tCCD_L, RD at the limit");
    column_pair(0, wr(0, 0, 0, 0, 0), wr(0, 1, 0, 0, 0), 50, 7, 200, RULE_DATA_BUS, 1'b1,
                "WR to WR in another group, data overlap");
    column_pair(0, wr(0, 0, 0, 0, 0), wr(0, 1, 0, 0, 0), 50, 8, 200, RULE_DATA_BUS, 1'b0,
                "WR to WR in another group, back to back");
    column_pair(0, wr(0, 0, 0, 0, 0), wr(0, 0, 1, 0, 0), 60, 12, 240, RULE_CCD_L_WR, 1'b1,
                "tCCD_L_WR, WR 12 clocks apart");
    column_pair(0, wr(0, 0, 0, 0, 0), wr(0, 0, 1, 0, 0), 60, 48, 240, RULE_CCD_L_WR, 1'b0,
                "tCCD_L_WR, WR at the limit");
  endtask

  // tCCD_S binds reads alone, so with it widened past a burst a WR to
  // another group may still follow one burst later.
  task automatic case_ccd_wide();
    epm_timing_t wide;
    wide         = ref_timing();
    wide.t_ccd_s = 8'd10;
    timing <= wide;
    @(negedge clk);

    column_pair(2, rd(0, 0, 0, 0, 0), rd(0, 1, 0, 0, 0), 50, 9, 200, RULE_CCD_S, 1'b1,
                "tCCD_S 10, RD one clock early");
    column_pair(0, wr(0, 0, 0, 0, 0), wr(0, 1, 0, 0, 0), 50, 8, 200, RULE_CCD_S, 1'b0,
                "tCCD_S 10, WR to another group one burst later");

    timing <= ref_timing();
    @(negedge clk);
  endtask

  task automatic case_turnaround();
    column_pair(0, wr(0, 0, 0, 0, 0), rd(0, 1, 0, 0, 0), 50, 51, 250, RULE_WTR_S, 1'b1,
                "tWTR_S, RD one clock early");
    column_pair(0, wr(0, 0, 0, 0, 0), rd(0, 1, 0, 0, 0), 50, 52, 250, RULE_WTR_S, 1'b0,
                "tWTR_S, RD at the limit");
    column_pair(2, wr(0, 0, 0, 0, 0), rd(0, 0, 1, 0, 0), 50, 69, 250, RULE_WTR_L, 1'b1,
                "tWTR_L, RD one clock early");
    column_pair(2, wr(0, 0, 0, 0, 0), rd(0, 0, 1, 0, 0), 50, 70, 250, RULE_WTR_L, 1'b0,
                "tWTR_L, RD at the limit");
    column_pair(2, rd(0, 0, 0, 0, 0), wr(0, 1, 0, 0, 0), 50, 13, 250, RULE_RTW, 1'b1,
                "tRTW, WR one clock early");
    column_pair(2, rd(0, 0, 0, 0, 0), wr(0, 1, 0, 0, 0), 50, 14, 250, RULE_RTW, 1'b0,
                "tRTW, WR at the limit");
  endtask

  task automatic case_rank_switch();
    column_pair(2, rd(0, 0, 0, 0, 0), rd(1, 0, 0, 0, 0), 50, 9, 200, RULE_DATA_BUS, 1'b1,
                "rank switch RD to RD one clock early");
    column_pair(2, rd(0, 0, 0, 0, 0), rd(1, 0, 0, 0, 0), 50, 10, 200, RULE_DATA_BUS, 1'b0,
                "rank switch RD to RD at the limit");
    column_pair(0, wr(0, 0, 0, 0, 0), rd(1, 0, 0, 0, 0), 50, 7, 250, RULE_DATA_BUS, 1'b1,
                "rank switch WR to RD one clock early");
    column_pair(0, wr(0, 0, 0, 0, 0), rd(1, 0, 0, 0, 0), 50, 8, 250, RULE_DATA_BUS, 1'b0,
                "rank switch WR to RD at the limit");
    column_pair(2, wr(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 9, 250, RULE_DATA_BUS, 1'b1,
                "rank switch WR to WR one clock early");
    column_pair(2, wr(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 10, 250, RULE_DATA_BUS, 1'b0,
                "rank switch WR to WR at the limit");

    // tRTW holds across ranks and, at the reference timing, covers the
    // rank gap of the bus as well.
    column_pair(2, rd(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 13, 250, RULE_RTW, 1'b1,
                "tRTW across ranks, WR one clock early");
    column_pair(2, rd(1, 3, 2, 0, 0), wr(0, 5, 1, 0, 0), 50, 12, 250, RULE_RTW, 1'b1,
                "tRTW across ranks, WR two clocks early");
    column_pair(2, rd(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 14, 250, RULE_RTW, 1'b0,
                "tRTW across ranks, WR at the limit");

    begin_case("tRTW across ranks, later RD of the same rank counts", 0);
    at(0, act(0, 0, 0, row(0)));
    at(4, act(1, 0, 0, row(0)));
    at(12, act(1, 1, 0, row(0)));
    at(50, rd(0, 0, 0, row(0), 0));
    at(60, rd(1, 1, 0, row(0), 0));
    at(73, wr(1, 0, 0, row(0), 0));
    at(250, preab(0));
    at(251, preab(1));
    end_case(RULE_RTW, 1);
  endtask

  // With tRTW below the rank gap the bus alone decides a RD to WR of the
  // other rank.
  task automatic case_rank_switch_short_rtw();
    epm_timing_t short_rtw;
    short_rtw       = ref_timing();
    short_rtw.t_rtw = 8'd8;
    timing <= short_rtw;
    @(negedge clk);

    column_pair(0, rd(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 11, 250, RULE_DATA_BUS, 1'b1,
                "tRTW 8, rank switch RD to WR one clock early");
    column_pair(0, rd(0, 0, 0, 0, 0), wr(1, 0, 0, 0, 0), 50, 12, 250, RULE_DATA_BUS, 1'b0,
                "tRTW 8, rank switch RD to WR at the limit");

    timing <= ref_timing();
    @(negedge clk);
  endtask

  // ==========================================================================
  // Cases, precharge
  // ==========================================================================

  task automatic case_precharge();
    begin_case("tRTP, PRE one clock early", 0);
    at(0, act(0, 7, 2, row(0)));
    at(100, rd(0, 7, 2, row(0), 0));
    at(117, pre(0, 7, 2));
    at(300, preab(0));
    end_case(RULE_RTP, 1);

    begin_case("tRTP, PRE at the limit", 0);
    at(0, act(0, 7, 2, row(0)));
    at(100, rd(0, 7, 2, row(0), 0));
    at(118, pre(0, 7, 2));
    at(300, preab(0));
    end_legal();

    begin_case("tWR, PRE one clock early", 1);
    at(0, act(0, 7, 3, row(0)));
    at(39, wr(0, 7, 3, row(0), 0));
    at(156, pre(0, 7, 3));
    at(300, preab(0));
    end_case(RULE_WR, 1);

    begin_case("tWR, PRE at the limit", 1);
    at(0, act(0, 7, 3, row(0)));
    at(39, wr(0, 7, 3, row(0), 0));
    at(157, pre(0, 7, 3));
    at(300, preab(0));
    end_legal();

    begin_case("RDA then ACT one clock early", 0);
    at(0, act(0, 2, 2, row(0)));
    at(100, rda(0, 2, 2, row(0), 0));
    at(156, act(0, 2, 2, row(1)));
    at(300, preab(0));
    end_case(RULE_RP, 1);

    begin_case("RDA then ACT at the limit", 0);
    at(0, act(0, 2, 2, row(0)));
    at(100, rda(0, 2, 2, row(0), 0));
    at(157, act(0, 2, 2, row(1)));
    at(300, preab(0));
    end_legal();

    begin_case("WRA then ACT one clock early", 1);
    at(0, act(0, 2, 3, row(0)));
    at(39, wra(0, 2, 3, row(0), 0));
    at(195, act(0, 2, 3, row(1)));
    at(350, preab(0));
    end_case(RULE_RP, 1);

    begin_case("WRA then ACT at the limit", 1);
    at(0, act(0, 2, 3, row(0)));
    at(39, wra(0, 2, 3, row(0), 0));
    at(196, act(0, 2, 3, row(1)));
    at(350, preab(0));
    end_legal();

    begin_case("PRESB with two banks inside tRAS", 1);
    for (int group = 0; group < 4; group++) at(8 * group, act(0, group, 2, row(0)));
    at(90, presb(0, 2));
    at(300, preab(0));
    end_case(RULE_RAS, 1);

    begin_case("PRESB at the limit, then ACT", 1);
    for (int group = 0; group < 4; group++) at(8 * group, act(0, group, 2, row(0)));
    at(101, presb(0, 2));
    at(140, act(0, 0, 2, row(1)));
    at(300, preab(0));
    end_legal();

    begin_case("PREAB with banks closed", 0);
    at(0, preab(0));
    at(1, pre(0, 3, 3));
    at(2, presb(0, 1));
    end_legal();
  endtask

  task automatic case_bank_state();
    begin_case("RD to a closed bank", 0);
    at(0, rd(0, 2, 3, row(0), 0));
    end_case(RULE_BANK_CLOSED, 1);

    begin_case("RD after RDA closed the bank", 1);
    at(0, act(0, 2, 3, row(0)));
    at(39, rda(0, 2, 3, row(0), 0));
    at(60, rd(0, 2, 3, row(0), 1));
    end_case(RULE_BANK_CLOSED, 1);

    begin_case("WR to a row that is not open", 1);
    at(0, act(0, 2, 3, row(0)));
    at(39, wr(0, 2, 3, row(1), 0));
    at(300, preab(0));
    end_case(RULE_ROW_MISS, 1);
  endtask

  // ==========================================================================
  // Cases, refresh timing
  // ==========================================================================

  task automatic case_refresh_timing();
    begin_case("REFAB with a bank open", 0);
    at(0, act(0, 1, 1, row(0)));
    at(200, refab(0));
    at(1000, preab(0));
    end_case(RULE_REF_OPEN, 1);

    begin_case("REFAB one clock inside tRP", 0);
    at(0, act(0, 1, 1, row(0)));
    at(100, pre(0, 1, 1));
    at(138, refab(0));
    end_case(RULE_RP, 1);

    begin_case("REFAB at tRP", 0);
    at(0, act(0, 1, 1, row(0)));
    at(100, pre(0, 1, 1));
    at(139, refab(0));
    end_legal();

    begin_case("tRFC, ACT one clock early", 1);
    at(0, refab(0));
    at(100, act(1, 0, 0, row(0)));
    at(707, act(0, 0, 0, row(0)));
    at(900, preab(0));
    at(901, preab(1));
    end_case(RULE_RFC, 1);

    begin_case("tRFC, ACT at the limit", 1);
    at(0, refab(0));
    at(100, act(1, 0, 0, row(0)));
    at(708, act(0, 0, 0, row(0)));
    at(900, preab(0));
    at(901, preab(1));
    end_legal();

    begin_case("MRW inside tRFC", 0);
    at(0, refab(1));
    at(300, mode(CMD_MRW, 1, 'h0d, 'h21));
    end_case(RULE_RFC, 1);

    begin_case("MRW and MPC after tRFC", 0);
    at(0, refab(1));
    at(708, mode(CMD_MRW, 1, 'h0d, 'h21));
    at(712, mode(CMD_MPC, 1, 0, 'h05));
    end_legal();

    begin_case("tRFCsb, ACT to a target bank early", 1);
    at(0, refsb(0, 1));
    at(311, act(0, 3, 1, row(0)));
    at(500, preab(0));
    end_case(RULE_RFCSB, 1);

    begin_case("tRFCsb and tREFSBRD at the limit", 1);
    at(0, refsb(0, 1));
    at(72, act(0, 3, 2, row(0)));
    at(312, act(0, 3, 1, row(0)));
    at(500, preab(0));
    end_legal();

    begin_case("PRE to a target bank inside tRFCsb", 0);
    at(0, refsb(0, 1));
    at(100, pre(0, 4, 1));
    end_case(RULE_RFCSB, 1);

    begin_case("tREFSBRD, ACT one clock early", 1);
    at(0, refsb(0, 1));
    at(71, act(0, 0, 0, row(0)));
    at(400, preab(0));
    end_case(RULE_REFSBRD, 1);

    begin_case("tREFSBRD, REFSB one clock early", 0);
    at(0, refsb(0, 1));
    at(71, refsb(0, 2));
    end_case(RULE_REFSBRD, 1);

    begin_case("tREFSBRD, REFSB at the limit", 0);
    at(0, refsb(0, 1));
    at(72, refsb(0, 2));
    end_legal();

    begin_case("REFSB with a target bank open", 0);
    at(0, act(0, 5, 2, row(0)));
    at(200, refsb(0, 2));
    at(600, preab(0));
    end_case(RULE_REF_OPEN, 1);

    begin_case("REFSB beside an open bank", 0);
    at(0, act(0, 5, 2, row(0)));
    at(200, refsb(0, 3));
    at(600, preab(0));
    end_legal();
  endtask

  // ==========================================================================
  // Cases, slots and data enables
  // ==========================================================================

  task automatic case_slots();
    begin_case("ACT in slot 3", 0);
    plan(3, act(0, 0, 0, row(0)), 1'b0);
    at(200, preab(0));
    end_case(RULE_SLOT, 1);

    begin_case("ACT with a PRE in its second slot", 0);
    at(0, act(0, 0, 0, row(0)));
    plan(1, pre(0, 1, 0), 1'b0);
    drop_plan[case_base+1] = 1'b1;
    at(200, preab(0));
    end_case(RULE_SLOT, 1);

    begin_case("unknown command code", 0);
    at(0, make(epm_cmd_e'(4'd12), 0, 0, 0, 0, 0, 1'b0));
    end_case(RULE_COMMAND, 1);
  endtask

  task automatic case_enables();
    begin_case("write enables two beats late", 1);
    at(0, act(0, 6, 3, row(0)));
    at(39, wr(0, 6, 3, row(0), 0));
    wr_shift[case_base+39] = 2;
    at(300, preab(0));
    end_case(RULE_WRDATA_EN, 1);

    begin_case("write enable missing for one beat", 1);
    at(0, act(0, 6, 3, row(0)));
    at(39, wr(0, 6, 3, row(0), 1));
    wr_drop[case_base+39] = 5;
    at(300, preab(0));
    end_case(RULE_WRDATA_EN, 1);

    begin_case("write enables without a WR", 0);
    for (int beat = 0; beat < 3; beat++) wen_plan[2*(case_base+40)+longint'(beat)] = 1'b1;
    at(60, preab(0));
    end_case(RULE_WRDATA_EN, 1);

    begin_case("read enables one beat late", 1);
    at(0, act(0, 6, 3, row(0)));
    at(39, rd(0, 6, 3, row(0), 2));
    rd_shift[case_base+39] = 1;
    at(300, preab(0));
    end_case(RULE_RDEN, 1);

    begin_case("read enables missing", 1);
    at(0, act(0, 6, 3, row(0)));
    at(39, rd(0, 6, 3, row(0), 2));
    rd_quiet[case_base+39] = 1'b1;
    at(300, preab(0));
    end_case(RULE_RDEN, 1);

    begin_case("read enables without a RD", 0);
    for (int beat = 0; beat < 16; beat++) rden_plan[2*(case_base+40)+longint'(beat)] = 1'b1;
    at(60, preab(0));
    end_case(RULE_RDEN, 1);
  endtask

  // ==========================================================================
  // Cases, data
  // ==========================================================================

  task automatic case_readback();
    begin_case("readback over ranks, groups and columns", 0);
    at(0, act(0, 0, 0, row(0)));
    at(4, act(1, 7, 3, row(1)));
    at(8, act(0, 5, 2, row(2)));
    at(60, wr(0, 0, 0, row(0), 0));
    at(70, wr(1, 7, 3, row(1), 63));
    at(80, wr(0, 5, 2, row(2), 17));
    at(160, rd(0, 0, 0, row(0), 0));
    at(172, rd(1, 7, 3, row(1), 63));
    at(184, rd(0, 5, 2, row(2), 17));
    at(200, wr(0, 0, 0, row(0), 0));
    at(280, rd(0, 0, 0, row(0), 0));
    at(292, rd(0, 0, 0, row(0), 40));
    at(450, preab(0));
    at(451, preab(1));
    end_legal();
  endtask

  task automatic case_faults();
    epm_burst_t                   burst;
    epm_phy_cmd_t                 flipped;
    epm_phy_cmd_t                 doubled;
    epm_phy_cmd_t                 stuck;
    logic         [LINE_ID_W-1:0] line;
    begin_case("poke, peek and injected flips", 0);
    flipped = rd(0, 1, 1, row(0), 3);
    doubled = rd(0, 2, 1, row(1), 4);
    stuck = rd(1, 3, 0, row(2), 5);

    // Backdoor
    line = line_of(flipped);
    burst = random_burst();
    u_model.poke(flipped.rank, flipped.bg, flipped.bank, flipped.row, flipped.col, burst);
    ref_memory[line] = burst;
    if (u_model.peek(
            flipped.rank, flipped.bg, flipped.bank, flipped.row, flipped.col
        ) != burst) begin
      fail_case("peek does not return the poked burst");
    end

    // Single flip on a written line, double flip on an unwritten one
    u_model.inject_flip(flipped.rank, flipped.bg, flipped.bank, flipped.row, flipped.col, 3,
                        40'h00_0000_0080, 1'b0);
    ref_memory[line][3] ^= 40'h00_0000_0080;
    if (u_model.peek(
            flipped.rank, flipped.bg, flipped.bank, flipped.row, flipped.col
        ) != ref_memory[line]) begin
      fail_case("peek does not show the single flip");
    end
    u_model.inject_flip(doubled.rank, doubled.bg, doubled.bank, doubled.row, doubled.col, 9,
                        40'h02_0000_0001, 1'b0);
    ref_memory[line_of(doubled)]    = '0;
    ref_memory[line_of(doubled)][9] = 40'h02_0000_0001;

    // Stuck flips on a poked line
    burst = random_burst();
    u_model.poke(stuck.rank, stuck.bg, stuck.bank, stuck.row, stuck.col, burst);
    ref_memory[line_of(stuck)] = burst;
    u_model.inject_flip(stuck.rank, stuck.bg, stuck.bank, stuck.row, stuck.col, 15,
                        40'h40_0000_0004, 1'b1);
    ref_stuck[line_of(stuck)]     = '0;
    ref_stuck[line_of(stuck)][15] = 40'h40_0000_0004;
    if (u_model.peek(stuck.rank, stuck.bg, stuck.bank, stuck.row, stuck.col) != burst) begin
      fail_case("peek shows a stuck flip");
    end

    // Read every line, and rewrite the stuck one
    at(0, act(0, 1, 1, row(0)));
    at(8, act(0, 2, 1, row(1)));
    at(12, act(1, 3, 0, row(2)));
    at(60, flipped);
    at(68, doubled);
    at(80, stuck);
    at(92, stuck);
    at(120, wr(1, 3, 0, row(2), 5));
    at(200, stuck);
    at(220, rd(0, 1, 1, row(0), 9));
    at(400, preab(0));
    at(401, preab(1));
    end_legal();

    begin_case("cleared stuck flips and rewritten flips", 0);
    u_model.clear_stuck(stuck.rank, stuck.bg, stuck.bank, stuck.row, stuck.col);
    ref_stuck.delete(line_of(stuck));
    at(0, act(0, 1, 1, int'(flipped.row)));
    at(4, act(1, 3, 0, int'(stuck.row)));
    at(50, wr(0, 1, 1, int'(flipped.row), int'(flipped.col)));
    at(130, flipped);
    at(142, stuck);
    at(300, preab(0));
    at(301, preab(1));
    end_legal();
  endtask

  task automatic case_fill();
    epm_burst_t first;
    epm_burst_t second;
    case_name = "unwritten lines";
    if (u_model.peek(1'b0, 3'd6, 2'd2, 17'h1fff0, 6'd9) != '0) fail_case("unwritten line is not zero");
    first  = u_fill.peek(1'b0, 3'd6, 2'd2, 17'h1fff0, 6'd9);
    second = u_fill.peek(1'b0, 3'd6, 2'd2, 17'h1fff0, 6'd10);
    if (first == '0 || second == '0) fail_case("garbage fill returns zero");
    if (first == second) fail_case("garbage fill does not depend on the address");
    if (u_fill.peek(1'b0, 3'd6, 2'd2, 17'h1fff0, 6'd9) != first) fail_case("garbage fill is not stable");
    for (int beat = 1; beat < BURST_BEATS; beat++) begin
      if (first[beat] == first[0]) fail_case($sformatf("garbage beat %0d repeats beat 0", beat));
    end
    $display("case %-44s ok", case_name);
  endtask

  // ==========================================================================
  // Cases, refresh deadline
  // ==========================================================================

  task automatic start_refresh(input string name, input epm_refresh_cfg_t setting);
    begin_case(name, 0);
    refresh <= setting;
    case_base = 4 * cycle_index;
  endtask

  task automatic stop_refresh();
    refresh <= '0;
    @(negedge clk);
  endtask

  task automatic expect_owed(input int rank, input int index, input int owed);
    int actual;
    actual = u_model.refresh_owed(rank[0], BANK_W'(index));
    if (actual != owed)
      fail_case($sformatf("r%0d b%0d owes %0d, expected %0d", rank, index, actual, owed));
  endtask

  task automatic case_refresh_normal();
    start_refresh("all-bank refresh postponed past the limit", ref_refresh(1'b0));
    for (int interval = 0; interval < 5; interval++) at(interval * T_REFI + T_REFI / 2, refab(1));
    for (int extra = 0; extra < 5; extra++) at(5 * T_REFI + 100 + extra * 800, refab(0));
    wait_clock(case_base + 5 * T_REFI + 8);
    expect_owed(0, 0, 5);
    expect_owed(1, 0, 0);
    wait_clock(case_base + 5 * T_REFI + 4000);
    expect_owed(0, 0, 0);
    stop_refresh();
    end_case(RULE_REF_LATE, 1);

    start_refresh("all-bank refresh postponed to the limit", ref_refresh(1'b0));
    for (int extra = 0; extra < 6; extra++) at(100 + extra * 800, refab(1));
    for (int extra = 0; extra < 4; extra++) at(4 * T_REFI + 100 + extra * 800, refab(0));
    wait_clock(case_base + T_REFI - 100);
    expect_owed(1, 0, -4);
    wait_clock(case_base + 4 * T_REFI + 50);
    expect_owed(0, 0, 4);
    expect_owed(1, 0, 0);
    wait_clock(case_base + 4 * T_REFI + 4000);
    expect_owed(0, 0, 0);
    stop_refresh();
    end_legal();

    start_refresh(
        "programmed postponement above the limit",
        '{enable: 1'b1, same_bank: 1'b0, t_refi: 16'(REF_T_REFI), postpone_max: 4'd9});
    at(1000, refab(0));
    at(1004, refab(1));
    wait_clock(case_base + 2000);
    stop_refresh();
    end_case(RULE_CONFIG, 1);
  endtask

  task automatic case_refresh_same_bank();
    start_refresh("same-bank refresh of one index missed", ref_refresh(1'b1));
    for (int interval = 0; interval < 9; interval++) begin
      for (int index = 0; index < 3; index++) begin
        at(interval * T_REFI2 + 1000 + index * 100, refsb(0, index));
      end
      at(interval * T_REFI2 + 2000, refab(1));
    end
    for (int extra = 0; extra < 9; extra++) at(9 * T_REFI2 + 100 + extra * 400, refsb(0, 3));
    wait_clock(case_base + 9 * T_REFI2 + 8);
    expect_owed(0, 3, 9);
    expect_owed(0, 0, 0);
    expect_owed(1, 2, 0);
    wait_clock(case_base + 9 * T_REFI2 + 4000);
    expect_owed(0, 3, 0);
    stop_refresh();
    end_case(RULE_REF_LATE, 1);
  endtask

  // Windows are T_REFI / 2 while the flag is up. Rank 0 keeps the cool rate
  // and owes five at boundaries 10 and 11, and rank 1 keeps the hot rate.
  task automatic case_refresh_hot();
    temp_hot <= 1'b1;
    start_refresh("all-bank refresh at the cool rate while hot", ref_refresh(1'b0));
    for (int interval = 0; interval < 6; interval++) at(interval * T_REFI + T_REFI / 4, refab(0));
    for (int interval = 0; interval < 12; interval++) begin
      at(interval * T_REFI / 2 + T_REFI / 8, refab(1));
    end
    wait_clock(case_base + 6 * T_REFI - 200);
    stop_refresh();
    temp_hot <= 1'b0;
    end_case(RULE_REF_LATE, 2);

    temp_hot <= 1'b1;
    start_refresh("all-bank refresh at the hot rate while hot", ref_refresh(1'b0));
    for (int interval = 0; interval < 8; interval++) begin
      at(interval * T_REFI / 2 + T_REFI / 4, refab(0));
      at(interval * T_REFI / 2 + T_REFI / 4 + 800, refab(1));
    end
    wait_clock(case_base + 4 * T_REFI - 200);
    stop_refresh();
    temp_hot <= 1'b0;
    end_legal();
  endtask

  // ==========================================================================
  // Cases, reset
  // ==========================================================================

  task automatic case_reset();
    longint first;
    begin_case("open row survives a reset", 0);
    at(0, act(0, 6, 3, row(0)));
    wait_clock(case_base + 8);
    first = cycle_index + 4;
    plan_reset(first, 40);
    case_base = 4 * first;
    at(20, act(0, 6, 3, row(0)));
    at(40, refab(0));
    case_base = 4 * (first + 40);
    at(0, act(0, 6, 3, row(1)));
    at(200, preab(0));
    end_case(RULE_ACT_OPEN, 1);

    begin_case("banks closed by reset on request", 0);
    u_model.close_banks_after_reset(1'b1);
    at(0, act(0, 6, 2, row(0)));
    at(40, wr(0, 6, 2, row(0), 7));
    wait_clock(case_base + 120);
    first = cycle_index + 4;
    plan_reset(first, 40);
    case_base = 4 * (first + 40);
    at(0, act(0, 6, 2, row(0)));
    at(40, rd(0, 6, 2, row(0), 7));
    at(200, preab(0));
    end_case(RULE_SLOT, 0);
    u_model.close_banks_after_reset(1'b0);

    begin_case("reset drops data in flight", 0);
    at(0, act(0, 0, 0, row(0)));
    at(8, act(0, 1, 0, row(0)));
    at(50, rd(0, 1, 0, row(0), 0));
    at(64, wr(0, 0, 0, row(0), 0));
    wait_clock(case_base + 64);
    ref_unknown[line_of(wr(0, 0, 0, row(0), 0))] = 1'b1;
    first = cycle_index + 1;
    plan_reset(first, 40);
    case_base = 4 * (first + 40);
    at(0, preab(0));
    end_legal();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic check_counters();
    epm_ddr5_counts_t counts;
    counts    = u_model.counters();
    case_name = "command counters";
    if (counts.act != tally.act) fail_case($sformatf("ACT %0d, sent %0d", counts.act, tally.act));
    if (counts.rd != tally.rd) fail_case($sformatf("RD %0d, sent %0d", counts.rd, tally.rd));
    if (counts.wr != tally.wr) fail_case($sformatf("WR %0d, sent %0d", counts.wr, tally.wr));
    if (counts.rd_ap != tally.rd_ap)
      fail_case($sformatf("RDA %0d, sent %0d", counts.rd_ap, tally.rd_ap));
    if (counts.wr_ap != tally.wr_ap)
      fail_case($sformatf("WRA %0d, sent %0d", counts.wr_ap, tally.wr_ap));
    if (counts.pre != tally.pre) fail_case($sformatf("PRE %0d, sent %0d", counts.pre, tally.pre));
    if (counts.preab != tally.preab)
      fail_case($sformatf("PREAB %0d, sent %0d", counts.preab, tally.preab));
    if (counts.presb != tally.presb)
      fail_case($sformatf("PRESB %0d, sent %0d", counts.presb, tally.presb));
    if (counts.refab != tally.refab)
      fail_case($sformatf("REFAB %0d, sent %0d", counts.refab, tally.refab));
    if (counts.refsb != tally.refsb)
      fail_case($sformatf("REFSB %0d, sent %0d", counts.refsb, tally.refsb));
    if (counts.mrw != tally.mrw) fail_case($sformatf("MRW %0d, sent %0d", counts.mrw, tally.mrw));
    if (counts.mpc != tally.mpc) fail_case($sformatf("MPC %0d, sent %0d", counts.mpc, tally.mpc));
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int index = 0; index < BANKS_PER_BG; index++) begin
        if (u_model.refresh_count(rank[0], BANK_W'(index)) != tally_refresh[rank][index]) begin
          fail_case($sformatf(
               "r%0d b%0d refreshed %0d times, sent %0d",
               rank,
               index,
               u_model.refresh_count(
                   rank[0], BANK_W'(index)
               ),
               tally_refresh[rank][index]
               ));
        end
      end
    end
    if (u_model.violations() != expected_total) begin
      fail_case($sformatf("%0d violations in all, expected %0d", u_model.violations(), expected_total));
    end
    if (u_model.dram_clock() != 4 * longint'(cycle_index))
      fail_case("model and testbench clocks differ");
    if (counts.act == 0 || counts.refsb == 0) fail_case("counters were not exercised");
  endtask

  initial begin
    rst_n          = 1'b0;
    cmd_slots      = '0;
    wrdata         = '0;
    wrdata_en      = '0;
    rden           = '0;
    idle_slots     = '0;
    idle_beats     = '0;
    idle_refresh   = '0;
    timing         = ref_timing();
    refresh        = '0;
    temp_hot       = 1'b0;
    cycle_index    = 0;
    case_number    = 0;
    expected_total = 0;
    tally          = '{default: 0};
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int index = 0; index < BANKS_PER_BG; index++) tally_refresh[rank][index] = 0;
    end
    for (longint cycle = 1; cycle < 10; cycle++) reset_plan[cycle] = 1'b1;
    repeat (12) @(negedge clk);
    u_model.set_violation_fatal(1'b0);

    case_stream();
    case_act_open();
    case_rcd();
    case_ras();
    case_rp();
    case_rc();
    case_rrd();
    case_faw();
    case_ccd();
    case_ccd_wide();
    case_turnaround();
    case_rank_switch();
    case_rank_switch_short_rtw();
    case_precharge();
    case_bank_state();
    case_refresh_timing();
    case_slots();
    case_enables();
    case_readback();
    case_faults();
    case_fill();
    case_refresh_normal();
    case_refresh_same_bank();
    case_refresh_hot();
    case_reset();
    check_counters();

    finish_test();
  end

endmodule
