// ============================================================================
// epm_bank_timing.sv  Bank state and DDR5 timing counters
// ============================================================================

module epm_bank_timing
  import epm_pkg::*;
  import epm_sched_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input epm_timing_t    i_timing,
    input epm_sched_cfg_t i_cfg,

    // Commands issued this cycle
    input epm_sched_cmd_t i_col_cmd,
    input epm_sched_cmd_t i_row_cmd,

    // Readiness for the next cycle
    output epm_bank_vec_t o_bank,
    output epm_rank_vec_t o_rank
);

  localparam int FAW_ACTS = 4;
  localparam int RANK_BANKS = BANK_GROUPS * BANKS_PER_BG;

  // ---- Timing set and page settings ----
  // The page settings reach every bank's timer compare, so they are
  // registered here like the timing set.
  epm_loads_t     loads_r;
  epm_col_gaps_t  gaps_r;
  epm_sched_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_r <= '0;
      gaps_r  <= '0;
      cfg_r   <= '0;
    end else begin
      loads_r <= epm_timing_loads(i_timing);
      gaps_r  <= epm_col_gaps(i_timing);
      cfg_r   <= i_cfg;
    end
  end

  // ---- Commands ----
  // Commands enter the counters one cycle after they issued, so the path
  // from the scheduler's final pick ends here.
  epm_sched_cmd_t col_cmd_r;
  epm_sched_cmd_t row_cmd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_cmd_r <= '0;
      row_cmd_r <= '0;
    end else begin
      col_cmd_r <= i_col_cmd;
      row_cmd_r <= i_row_cmd;
    end
  end

  // ---- Banks ----
  logic                  bank_open    [BANKS];
  logic      [ROW_W-1:0] bank_row     [BANKS];
  epm_need_t             bank_act_need[BANKS];
  epm_need_t             bank_pre_need[BANKS];
  epm_need_t             bank_col_need[BANKS];
  logic                  bank_expired [BANKS];
  logic                  bank_keep    [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    epm_bank_state #(
        .BANK_ID(BANK_ID_W'(b))
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_loads       (loads_r),
        .i_cfg         (cfg_r),
        .i_col_cmd     (col_cmd_r),
        .i_row_cmd     (row_cmd_r),
        .o_open        (bank_open[b]),
        .o_row         (bank_row[b]),
        .o_act_need    (bank_act_need[b]),
        .o_pre_need    (bank_pre_need[b]),
        .o_col_need    (bank_col_need[b]),
        .o_page_expired(bank_expired[b]),
        .o_page_keep   (bank_keep[b])
    );
  end

  // ---- Rank and bank group counters ----
  logic             row_act;
  logic             row_refsb;
  logic             col_valid;
  logic             col_write;
  logic [REM_W-1:0] act_rank_rem_r  [RANKS];
  logic [REM_W-1:0] act_rank_rem_nxt[RANKS];
  logic [REM_W-1:0] refsb_rem_r     [RANKS];
  logic [REM_W-1:0] refsb_rem_nxt   [RANKS];
  logic [REM_W-1:0] faw_r           [RANKS] [   FAW_ACTS];
  logic [REM_W-1:0] faw_nxt         [RANKS] [   FAW_ACTS];
  logic [REM_W-1:0] act_bg_rem_r    [RANKS] [BANK_GROUPS];
  logic [REM_W-1:0] act_bg_rem_nxt  [RANKS] [BANK_GROUPS];
  logic [REM_W-1:0] rd_rem_r        [RANKS] [BANK_GROUPS];
  logic [REM_W-1:0] rd_rem_nxt      [RANKS] [BANK_GROUPS];
  logic [REM_W-1:0] wr_rem_r        [RANKS] [BANK_GROUPS];
  logic [REM_W-1:0] wr_rem_nxt      [RANKS] [BANK_GROUPS];

  assign row_act   = row_cmd_r.valid && (row_cmd_r.cmd.cmd == CMD_ACT);
  assign row_refsb = row_cmd_r.valid && (row_cmd_r.cmd.cmd == CMD_REFSB);
  assign col_valid = col_cmd_r.valid && epm_is_col(col_cmd_r.cmd.cmd);
  assign col_write = (col_cmd_r.cmd.cmd == CMD_WR);

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      act_rank_rem_nxt[r] = epm_rem_decay(act_rank_rem_r[r]);
      refsb_rem_nxt[r]    = epm_rem_decay(refsb_rem_r[r]);
      for (int i = 0; i < FAW_ACTS; i++) faw_nxt[r][i] = epm_rem_decay(faw_r[r][i]);

      if (row_act && (row_cmd_r.cmd.rank == 1'(r))) begin
        act_rank_rem_nxt[r] =
            epm_max_rem(act_rank_rem_nxt[r], epm_rem_load(loads_r.rrd_s, row_cmd_r.slot));
        for (int i = FAW_ACTS - 1; i > 0; i--) faw_nxt[r][i] = epm_rem_decay(faw_r[r][i-1]);
        faw_nxt[r][0] = epm_rem_load(loads_r.faw, row_cmd_r.slot);
      end

      // tREFSBRD holds ACTs to every bank of the rank, a slight excess for
      // the refreshed banks, which wait for tRFCsb anyway.
      if (row_refsb && (row_cmd_r.cmd.rank == 1'(r))) begin
        act_rank_rem_nxt[r] =
            epm_max_rem(act_rank_rem_nxt[r], epm_rem_load(loads_r.refsb_rank, row_cmd_r.slot));
        refsb_rem_nxt[r] =
            epm_max_rem(refsb_rem_nxt[r], epm_rem_load(loads_r.refsb_rank, row_cmd_r.slot));
      end

      for (int g = 0; g < BANK_GROUPS; g++) begin
        int               relation;
        logic [REM_W-1:0] rd_load;
        logic [REM_W-1:0] wr_load;
        act_bg_rem_nxt[r][g] = epm_rem_decay(act_bg_rem_r[r][g]);
        rd_rem_nxt[r][g]     = epm_rem_decay(rd_rem_r[r][g]);
        wr_rem_nxt[r][g]     = epm_rem_decay(wr_rem_r[r][g]);

        if (row_act && (row_cmd_r.cmd.rank == 1'(r)) && (row_cmd_r.cmd.bg == BG_W'(g))) begin
          act_bg_rem_nxt[r][g] =
              epm_max_rem(act_bg_rem_nxt[r][g], epm_rem_load(loads_r.rrd_l, row_cmd_r.slot));
        end

        if (col_cmd_r.cmd.rank != 1'(r)) relation = REL_OTHER_RANK;
        else if (col_cmd_r.cmd.bg == BG_W'(g)) relation = REL_SAME_BG;
        else relation = REL_OTHER_BG;
        rd_load = REM_W'(gaps_r[col_write][0][relation]);
        wr_load = REM_W'(gaps_r[col_write][1][relation]);
        if (col_valid) begin
          rd_rem_nxt[r][g] = epm_max_rem(rd_rem_nxt[r][g], epm_rem_load(rd_load, col_cmd_r.slot));
          wr_rem_nxt[r][g] = epm_max_rem(wr_rem_nxt[r][g], epm_rem_load(wr_load, col_cmd_r.slot));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RANKS; r++) begin
        act_rank_rem_r[r] <= '0;
        refsb_rem_r[r]    <= '0;
        for (int i = 0; i < FAW_ACTS; i++) faw_r[r][i] <= '0;
        for (int g = 0; g < BANK_GROUPS; g++) begin
          act_bg_rem_r[r][g] <= '0;
          rd_rem_r[r][g]     <= '0;
          wr_rem_r[r][g]     <= '0;
        end
      end
    end else begin
      act_rank_rem_r <= act_rank_rem_nxt;
      refsb_rem_r    <= refsb_rem_nxt;
      faw_r          <= faw_nxt;
      act_bg_rem_r   <= act_bg_rem_nxt;
      rd_rem_r       <= rd_rem_nxt;
      wr_rem_r       <= wr_rem_nxt;
    end
  end

  // ---- Bank readiness ----
  // Every term comes from registered counters, so a command reaches the
  // readiness three cycles after it issued. The scheduler covers the cycles
  // in between with its pick history, and keeps its own window of ACTs for
  // tFAW.
  epm_bank_vec_t bank_nxt;
  epm_rank_vec_t rank_nxt;

  for (genvar b = 0; b < BANKS; b++) begin : g_ready
    localparam int R = b / RANK_BANKS;
    localparam int G = (b / BANKS_PER_BG) % BANK_GROUPS;

    epm_need_t act_need;
    epm_need_t rd_need;
    epm_need_t wr_need;

    epm_need_t rank_need;
    epm_need_t group_need;

    assign rank_need = epm_need_max(
        epm_rem_need(act_rank_rem_r[R]), epm_rem_need(faw_r[R][FAW_ACTS-1])
    );
    assign group_need = epm_need_max(bank_act_need[b], epm_rem_need(act_bg_rem_r[R][G]));
    assign act_need = epm_need_max(rank_need, group_need);
    assign rd_need = epm_need_max(bank_col_need[b], epm_rem_need(rd_rem_r[R][G]));
    assign wr_need = epm_need_max(bank_col_need[b], epm_rem_need(wr_rem_r[R][G]));

    assign bank_nxt[b].open = bank_open[b];
    assign bank_nxt[b].row = bank_row[b];
    assign bank_nxt[b].act_ok = !bank_open[b] && epm_need_fits(act_need, 1'b1);
    assign bank_nxt[b].act_slot = act_need[1:0];
    assign bank_nxt[b].pre_ok = epm_need_fits(bank_pre_need[b], 1'b0);
    assign bank_nxt[b].pre_slot = bank_pre_need[b][1:0];
    assign bank_nxt[b].rd_ok = bank_open[b] && epm_need_fits(rd_need, 1'b1);
    assign bank_nxt[b].rd_slot = rd_need[1:0];
    assign bank_nxt[b].wr_ok = bank_open[b] && epm_need_fits(wr_need, 1'b1);
    assign bank_nxt[b].wr_slot = wr_need[1:0];
    assign bank_nxt[b].page_expired = bank_expired[b];
    assign bank_nxt[b].page_keep = bank_keep[b];
  end

  // ---- Rank readiness ----
  // REFsb readiness is given at the rank's own slot. An index whose banks
  // need a later slot waits for the next cycle.
  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    epm_need_t                                       index_limit;
    logic           [RANK_BANKS-1:0]                 open_banks;
    logic           [     SLOTS-1:0][RANK_BANKS-1:0] late;
    epm_need_mask_t                                  all_mask;
    epm_need_t                                       all_need;

    assign index_limit = epm_rem_need(refsb_rem_r[r]);

    for (genvar i = 0; i < RANK_BANKS; i++) begin : g_member
      epm_need_mask_t mask;

      assign open_banks[i] = bank_open[r*RANK_BANKS+i];
      assign mask          = epm_need_mask(bank_act_need[r*RANK_BANKS+i]);

      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
        assign late[slot][i] = mask[slot];
      end
    end

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_late
      assign all_mask[slot] = |late[slot];
    end

    assign all_need               = epm_mask_need(all_mask);
    assign rank_nxt[r].refab_ok   = (open_banks == '0) && epm_need_fits(all_need, 1'b0);
    assign rank_nxt[r].refab_slot = all_need[1:0];
    assign rank_nxt[r].refsb_slot = index_limit[1:0];

    for (genvar i = 0; i < BANKS_PER_BG; i++) begin : g_index
      logic [BANK_GROUPS-1:0] busy;

      for (genvar g = 0; g < BANK_GROUPS; g++) begin : g_group
        assign busy[g] = bank_open[r*RANK_BANKS+g*BANKS_PER_BG+i] ||
            (bank_act_need[r*RANK_BANKS+g*BANKS_PER_BG+i] > index_limit);
      end

      assign rank_nxt[r].refsb_ok[i] = epm_need_fits(index_limit, 1'b0) && (busy == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bank <= '0;
      o_rank <= '0;
    end else begin
      o_bank <= bank_nxt;
      o_rank <= rank_nxt;
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic row_two_slot;

  assign row_two_slot = epm_cmd_two_slot(row_cmd_r.cmd.cmd);

  a_two_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(row_cmd_r.valid && row_two_slot && row_cmd_r.slot == 2'd3) &&
    !(col_cmd_r.valid && col_cmd_r.slot == 2'd3))
  else $error("epm_bank_timing: two-slot command in slot 3");

  a_col_is_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_cmd_r.valid |->
    (col_cmd_r.cmd.cmd inside {CMD_RD, CMD_WR}))
  else $error("epm_bank_timing: column port carries a row command");

  a_col_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid |-> (col_write ?
      wr_rem_r[col_cmd_r.cmd.rank][col_cmd_r.cmd.bg] : rd_rem_r[col_cmd_r.cmd.rank][col_cmd_r.cmd.bg])
      <= REM_W'(col_cmd_r.slot))
  else $error("epm_bank_timing: column command before tCCD, tWTR, tRTW or the data bus allow");

  a_act_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_act |->
    act_rank_rem_r[row_cmd_r.cmd.rank] <= REM_W'(row_cmd_r.slot) &&
    act_bg_rem_r[row_cmd_r.cmd.rank][row_cmd_r.cmd.bg] <= REM_W'(row_cmd_r.slot) &&
    faw_r[row_cmd_r.cmd.rank][FAW_ACTS-1] <= REM_W'(row_cmd_r.slot))
  else $error("epm_bank_timing: ACT before tRRD, tFAW or tREFSBRD allow");

  a_refsb_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_refsb |->
    refsb_rem_r[row_cmd_r.cmd.rank] <= REM_W'(row_cmd_r.slot))
  else $error("epm_bank_timing: REFsb before tREFSBRD");

  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_cmd_r.valid && col_cmd_r.valid |->
    (row_cmd_r.slot != col_cmd_r.slot) && (row_cmd_r.slot != col_cmd_r.slot + 2'd1) &&
    !(row_two_slot && (row_cmd_r.slot + 2'd1 == col_cmd_r.slot)))
  else $error("epm_bank_timing: row and column commands share a slot");
`endif

endmodule
