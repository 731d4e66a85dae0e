// ============================================================================
// epm_sched_issue.sv  Final pick against the recent picks
// ============================================================================

module epm_sched_issue
  import epm_pkg::*;
  import epm_sched_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input epm_timing_t i_timing,

    // First-stage picks, of which a few fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input epm_cand_t    i_rd_col,
    input epm_cand_t    i_wr_col,
    input epm_cand_t    i_rd_row,
    input epm_cand_t    i_wr_row,
    input epm_cand_t    i_page_row,
    input epm_special_t i_special,
    /* verilator lint_on UNUSEDSIGNAL */

    // Policy and request state
    input logic          i_write_mode,
    input logic          i_rd_col_shared,
    input logic          i_wr_col_shared,
    input epm_ref_req_t  i_ref_req,
    input logic          i_ref_keep,
    input epm_lat_wait_t i_lat_wait,
    input logic          i_fw_valid,

    // Commands of this cycle
    output epm_sched_cmd_t o_col_cmd,
    output epm_sched_cmd_t o_row_cmd,
    output logic           o_ref_done,
    output logic           o_fw_done,
    output logic           o_col_last,

    // Banks whose state the readiness has not caught up with
    output logic          [BANKS-1:0] o_hold,
    output epm_bank_ref_t             o_last_row,
    output epm_bank_ref_t             o_last_close,
    output logic          [BANKS-1:0] o_recent,

    // Row that the ready vector shows open for the first time this cycle
    output logic                 o_act_seen,
    output logic [BANK_ID_W-1:0] o_act_bank,
    output logic [    ROW_W-1:0] o_act_row
);

  localparam int ROW_CANDS = 5;
  localparam int SPECIAL = 0;
  localparam int RD_ROW = 1;
  localparam int WR_ROW = 2;
  localparam int PAGE_ROW = 3;
  localparam int LAT_ROW = 4;

  // ---- Pick history ----
  // Entry 0 holds the commands of the last cycle. The need tables are a
  // cycle behind the timing set, which only changes while the channel is
  // idle.
  epm_sched_cmd_t [HISTORY-1:0] col_hist_r;
  epm_sched_cmd_t [HISTORY-1:0] row_hist_r;
  epm_col_gaps_t                gaps_r;
  epm_col_needs_t               col_needs_r;
  epm_act_needs_t               act_needs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_hist_r  <= '0;
      row_hist_r  <= '0;
      gaps_r      <= '0;
      col_needs_r <= '0;
      act_needs_r <= '0;
    end else begin
      col_hist_r  <= {col_hist_r[HISTORY-2:0], o_col_cmd};
      row_hist_r  <= {row_hist_r[HISTORY-2:0], o_row_cmd};
      gaps_r      <= epm_col_gaps(i_timing);
      col_needs_r <= epm_col_needs(gaps_r);
      act_needs_r <= epm_act_needs(i_timing);
    end
  end

  assign o_col_last = col_hist_r[0].valid;

  // The ACT of three cycles back shows in the ready vector of this cycle.
  assign o_act_seen = row_hist_r[2].valid && (row_hist_r[2].cmd.cmd == CMD_ACT);
  assign o_act_bank = {row_hist_r[2].cmd.rank, row_hist_r[2].cmd.bg, row_hist_r[2].cmd.bank};
  assign o_act_row  = row_hist_r[2].cmd.row;

  // The picks two to HISTORY cycles back are folded into a table one cycle
  // ahead, so the final stage compares with the last cycle's picks only.
  epm_hist_tab_t tab_nxt;
  epm_hist_tab_t tab_r;

  always_comb begin
    tab_nxt = '0;
    for (int back = 0; back < HISTORY - 1; back++) begin
      tab_nxt = epm_hist_add(tab_nxt, col_hist_r[back], back + 2, col_needs_r, act_needs_r);
      tab_nxt = epm_hist_add(tab_nxt, row_hist_r[back], back + 2, col_needs_r, act_needs_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_r <= '0;
    end else begin
      tab_r <= tab_nxt;
    end
  end

  function automatic epm_need_t history_need(input epm_phy_cmd_t cmd, input epm_need_t need);
    epm_need_mask_t mask;
    mask = epm_need_mask(need) | epm_hist_lookup(tab_r, cmd) |
        epm_need_mask(epm_history_need(cmd, col_hist_r[0], 1, col_needs_r, act_needs_r)) |
        epm_need_mask(epm_history_need(cmd, row_hist_r[0], 1, col_needs_r, act_needs_r));
    return epm_mask_need(mask);
  endfunction

  // ---- Bank holds ----
  // A bank that took an ACT, a PRE or an auto-precharge is held out of the
  // first-stage picks until the readiness shows it, because its pick would
  // only fail against the history. The readiness stage reads the vector,
  // which covers the two cycles before last. The first stage compares with
  // the last cycle's commands itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bank_command(input epm_sched_cmd_t cmd);
    return cmd.valid &&
        ((cmd.cmd.cmd inside {CMD_ACT, CMD_PRE}) || (epm_is_col(cmd.cmd.cmd) && cmd.cmd.ap));
  endfunction

  function automatic logic [BANKS-1:0] bank_onehot(input epm_sched_cmd_t cmd);
    return bank_command(cmd) ? epm_bank_decode({cmd.cmd.rank, cmd.cmd.bg, cmd.cmd.bank}) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold <= '0;
    end else begin
      o_hold <= bank_onehot(o_row_cmd) | bank_onehot(o_col_cmd) | bank_onehot(row_hist_r[0]) |
          bank_onehot(col_hist_r[0]);
    end
  end

  assign o_last_row   = epm_bank_ref(bank_command(row_hist_r[0]), row_hist_r[0].cmd);
  assign o_last_close = epm_bank_ref(bank_command(col_hist_r[0]), col_hist_r[0].cmd);

  // ---- Recent banks ----
  // Banks that took a command in the last three cycles, which the page
  // expiry in the ready vector does not show yet
  localparam int RECENT = 3;

  always_comb begin
    o_recent = '0;
    for (int back = 0; back < RECENT; back++) begin
      o_recent = o_recent | epm_bank_touch(row_hist_r[back].valid, row_hist_r[back].cmd) |
          epm_bank_touch(col_hist_r[back].valid, col_hist_r[back].cmd);
    end
  end

  // ---- ACT window ----
  // The scheduler issues every ACT, so it keeps the rank's last four ACT
  // times itself, as clocks still to wait for tFAW, and checks the fifth
  // exactly. Entry 3 is the oldest.
  localparam int FAW_ACTS = 4;

  logic [SLOTS-1:0][   REM_W-1:0]            faw_load_r;
  logic [RANKS-1:0][FAW_ACTS-1:0][REM_W-1:0] faw_r;

  // Loads for each slot are ready ahead of the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) faw_load_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        faw_load_r[slot] <= epm_rem_load(REM_W'(i_timing.t_faw), 2'(slot));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int i = 0; i < FAW_ACTS; i++) faw_r[r][i] <= '0;
      end
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        if (o_row_cmd.valid && o_row_cmd.cmd.cmd == CMD_ACT && o_row_cmd.cmd.rank == 1'(r)) begin
          faw_r[r][0] <= faw_load_r[o_row_cmd.slot];
          for (int i = 1; i < FAW_ACTS; i++) faw_r[r][i] <= epm_rem_decay(faw_r[r][i-1]);
        end else begin
          for (int i = 0; i < FAW_ACTS; i++) faw_r[r][i] <= epm_rem_decay(faw_r[r][i]);
        end
      end
    end
  end

  function automatic epm_need_t faw_need(input logic rank);
    logic [REM_W-1:0] rem;
    rem = faw_r[rank][FAW_ACTS-1];
    return (rem >= REM_W'(SLOTS)) ? NOT_THIS_CYCLE : NEED_W'(rem);
  endfunction

  // ---- Column pick ----
  // Two column commands never go in adjacent cycles, which lets the first
  // stage predict whether its last pick can still go. Only the kind of the
  // bus direction issues.
  epm_need_t rd_need;
  epm_need_t wr_need;
  logic      rd_go;
  logic      wr_go;
  logic      take_write;
  logic      col_go;
  /* verilator lint_off UNUSEDSIGNAL */
  epm_cand_t col;
  /* verilator lint_on UNUSEDSIGNAL */
  epm_need_t col_need;

  assign rd_need    = history_need(i_rd_col.cmd, i_rd_col.slot);
  assign wr_need    = history_need(i_wr_col.cmd, i_wr_col.slot);
  assign rd_go      = i_rd_col.valid && !col_hist_r[0].valid && epm_need_fits(rd_need, 1'b1);
  assign wr_go      = i_wr_col.valid && !col_hist_r[0].valid && epm_need_fits(wr_need, 1'b1);
  assign take_write = i_write_mode;
  assign col        = take_write ? i_wr_col : i_rd_col;
  assign col_need   = take_write ? wr_need : rd_need;
  assign col_go     = take_write ? wr_go : rd_go;

  // ---- Row pick ----
  epm_phy_cmd_t row_cmd      [ROW_CANDS];
  epm_need_t    row_base     [ROW_CANDS];
  logic         row_valid    [ROW_CANDS];
  epm_need_t    row_slot     [ROW_CANDS];
  logic         row_ok       [ROW_CANDS];
  logic         special_live;

  // A refresh or firmware pick is dropped if its request has moved on. Only
  // registered requests are read, so no request input reaches the commands
  // in its own cycle. A firmware command stays offered until it is done. The
  // refresh engine may withdraw a request in any cycle, so it flags a request
  // that it keeps for the next cycle. A picked refresh that was not kept
  // leaves the row port idle in its cycle.
  epm_ref_req_t ref_req_r;
  logic         ref_keep_r;
  logic         fw_valid_r;
  logic         ref_done_r;
  logic         fw_done_r;
  logic         special_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_req_r  <= '0;
      ref_keep_r <= 1'b0;
      fw_valid_r <= 1'b0;
      ref_done_r <= 1'b0;
      fw_done_r  <= 1'b0;
    end else begin
      ref_req_r  <= i_ref_req;
      ref_keep_r <= i_ref_keep;
      fw_valid_r <= i_fw_valid;
      ref_done_r <= o_ref_done;
      fw_done_r  <= o_fw_done;
    end
  end

  always_comb begin
    if (i_special.from_fw) begin
      special_live = fw_valid_r && !fw_done_r;
    end else begin
      special_live = ref_req_r.valid && !ref_done_r && (ref_req_r.rank == i_special.cmd.rank) &&
          (ref_req_r.same_bank == (i_special.cmd.cmd inside {CMD_PRESB, CMD_REFSB})) &&
          (!ref_req_r.same_bank || (ref_req_r.bank == i_special.cmd.bank)) &&
          (ref_req_r.urgent || (ref_req_r.same_bank ?
                                !i_lat_wait[{ref_req_r.rank, ref_req_r.bank}] :
                                (i_lat_wait[ref_req_r.rank*BANKS_PER_BG+:BANKS_PER_BG] == '0)));
    end
  end

  assign special_kept = i_special.from_fw || ref_keep_r;

  always_comb begin
    row_cmd[SPECIAL]    = i_special.cmd;
    row_base[SPECIAL]   = i_special.slot;
    row_valid[SPECIAL]  = i_special.valid && special_live;
    row_cmd[RD_ROW]     = i_rd_row.cmd;
    row_base[RD_ROW]    = i_rd_row.slot;
    row_valid[RD_ROW]   = i_rd_row.valid && !i_rd_row.lat;
    row_cmd[LAT_ROW]    = i_rd_row.cmd;
    row_base[LAT_ROW]   = i_rd_row.slot;
    row_valid[LAT_ROW]  = i_rd_row.valid && i_rd_row.lat;
    row_cmd[WR_ROW]     = i_wr_row.cmd;
    row_base[WR_ROW]    = i_wr_row.slot;
    row_valid[WR_ROW]   = i_wr_row.valid;
    row_cmd[PAGE_ROW]   = i_page_row.cmd;
    row_base[PAGE_ROW]  = i_page_row.slot;
    row_valid[PAGE_ROW] = i_page_row.valid;
  end

  // Each row candidate works out its slot for every place the column
  // command may take, alongside the column pick, and the pick then selects.
  localparam int COL_PLACES = SLOTS;

  epm_need_t       row_place_slot[ROW_CANDS] [COL_PLACES];
  logic            row_place_ok  [ROW_CANDS] [COL_PLACES];
  logic            row_meets_rd  [ROW_CANDS];
  logic            row_meets_wr  [ROW_CANDS];
  logic      [1:0] col_place;

  // Place 0 has no column command, place p has it in slot p - 1.
  assign col_place = col_go ? (col_need[1:0] + 2'd1) : 2'd0;

  for (genvar c = 0; c < ROW_CANDS; c++) begin : g_row
    epm_need_t need;
    epm_need_t window;
    logic      two_slot;
    logic      wide;

    assign window   = (row_cmd[c].cmd == CMD_ACT) ? faw_need(row_cmd[c].rank) : '0;
    assign need     = epm_need_max(history_need(row_cmd[c], row_base[c]), window);
    assign two_slot = epm_cmd_two_slot(row_cmd[c].cmd);
    assign wide     = epm_is_wide(row_cmd[c].cmd);

    for (genvar place = 0; place < COL_PLACES; place++) begin : g_place
      assign row_place_slot[c][place] = epm_row_slot(need, two_slot, place != 0, 2'(place - 1));
      assign row_place_ok[c][place]   = epm_need_fits(row_place_slot[c][place], two_slot);
    end

    // A row command leaves the bank, or the rank, of the column command alone.
    assign row_meets_rd[c] = (row_cmd[c].rank == i_rd_col.cmd.rank) && (wide ||
        ((row_cmd[c].bg == i_rd_col.cmd.bg) && (row_cmd[c].bank == i_rd_col.cmd.bank)));
    assign row_meets_wr[c] = (row_cmd[c].rank == i_wr_col.cmd.rank) && (wide ||
        ((row_cmd[c].bg == i_wr_col.cmd.bg) && (row_cmd[c].bank == i_wr_col.cmd.bank)));

    assign row_slot[c] = row_place_slot[c][col_place];
    assign row_ok[c]   = row_valid[c] && row_place_ok[c][col_place] &&
        !(col_go && (take_write ? row_meets_wr[c] : row_meets_rd[c]));
  end

  // Urgent refresh and firmware, latency-class reads, other refresh steps,
  // aged entries, then reads and writes in drain order, then page closes.
  // The order is worked out for every column place alongside the column
  // pick, which then selects one.
  localparam int ORDER = 7;

  logic                 row_turn_r;
  logic [          2:0] place_index [COL_PLACES];
  logic                 place_go    [COL_PLACES];
  logic [ROW_CANDS-1:0] place_cand  [COL_PLACES];
  logic                 rd_row_aged;
  logic                 wr_row_aged;
  logic                 row_go;
  logic [          2:0] order_index;
  logic [          2:0] row_pick;

  for (genvar place = 0; place < COL_PLACES; place++) begin : g_order
    logic             ok          [ROW_CANDS];
    logic             rd_aged;
    logic             wr_aged;
    logic             write_first;
    logic [ORDER-1:0] order_req;
    logic [ORDER-1:0] order_grant;

    for (genvar c = 0; c < ROW_CANDS; c++) begin : g_cand
      assign ok[c] = row_valid[c] && row_place_ok[c][place] &&
          !((place != 0) && (take_write ? row_meets_wr[c] : row_meets_rd[c]));
    end

    assign rd_aged = ok[RD_ROW] && i_rd_row.aged;
    assign wr_aged = ok[WR_ROW] && i_wr_row.aged;

    always_comb begin
      if (rd_aged && wr_aged) write_first = row_turn_r;
      else if (rd_aged || wr_aged) write_first = wr_aged;
      else write_first = i_write_mode;
    end

    assign order_req = {
      ok[PAGE_ROW],
      ok[WR_ROW],
      ok[RD_ROW],
      write_first && ok[WR_ROW],
      ok[SPECIAL],
      ok[LAT_ROW],
      ok[SPECIAL] && (i_special.urgent || i_special.from_fw)
    };

    epm_pick_first #(
        .N(ORDER)
    ) u_row_order (
        .i_req  (order_req),
        .o_grant(order_grant),
        .o_index(place_index[place]),
        .o_valid(place_go[place])
    );

    assign place_cand[place][SPECIAL]  = order_grant[0] || order_grant[2];
    assign place_cand[place][LAT_ROW]  = order_grant[1];
    assign place_cand[place][WR_ROW]   = order_grant[3] || order_grant[5];
    assign place_cand[place][RD_ROW]   = order_grant[4];
    assign place_cand[place][PAGE_ROW] = order_grant[6];
  end

  // ---- Row command select ----
  // The command fields are gathered by AND-OR from one-hot selects, because a
  // binary pick decoded ahead of a wide multiplexer made the path from the
  // column candidate to the row command port the longest of the unit.
  logic         [COL_PLACES-1:0] place_sel;
  logic         [ ROW_CANDS-1:0] pick_sel;
  epm_phy_cmd_t                  pick_cmd;
  logic         [           1:0] pick_slot;

  assign place_sel[0] = !col_go;
  for (genvar place = 1; place < COL_PLACES; place++) begin : g_place_sel
    assign place_sel[place] = col_go && (col_need[1:0] == 2'(place - 1));
  end

  always_comb begin
    pick_sel  = '0;
    pick_cmd  = '0;
    pick_slot = '0;
    for (int place = 0; place < COL_PLACES; place++) begin
      for (int c = 0; c < ROW_CANDS; c++) begin
        if (place_sel[place] && place_cand[place][c]) begin
          pick_sel[c] = 1'b1;
          pick_slot   = pick_slot | row_place_slot[c][place][1:0];
        end
      end
    end
    for (int c = 0; c < ROW_CANDS; c++) begin
      pick_cmd = pick_cmd | (pick_sel[c] ? row_cmd[c] : '0);
    end
  end

  assign order_index = place_index[col_place];
  assign row_go      = place_go[col_place];
  assign rd_row_aged = row_ok[RD_ROW] && i_rd_row.aged;
  assign wr_row_aged = row_ok[WR_ROW] && i_wr_row.aged;

  always_comb begin
    case (order_index)
      3'd1:    row_pick = 3'(LAT_ROW);
      3'd3:    row_pick = 3'(WR_ROW);
      3'd4:    row_pick = 3'(RD_ROW);
      3'd5:    row_pick = 3'(WR_ROW);
      3'd6:    row_pick = 3'(PAGE_ROW);
      default: row_pick = 3'(SPECIAL);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_turn_r <= 1'b0;
    end else if (row_go && rd_row_aged && wr_row_aged &&
                 (row_pick inside {3'(RD_ROW), 3'(WR_ROW)})) begin
      row_turn_r <= (row_pick == 3'(RD_ROW));
    end
  end

  // ---- Outputs ----
  always_comb begin
    o_col_cmd = '0;
    o_col_cmd.valid = col_go;
    o_col_cmd.slot = col_need[1:0];
    o_col_cmd.cmd = col.cmd;
    o_col_cmd.cmd.ap = take_write ? !i_wr_col_shared : !i_rd_col_shared;
    o_col_cmd.is_write = col.is_write;
    o_col_cmd.index = col.index;

    o_row_cmd = '0;
    o_row_cmd.valid = (pick_sel != '0) && (!pick_sel[SPECIAL] || special_kept);
    o_row_cmd.slot = pick_slot;
    o_row_cmd.cmd = pick_cmd;
    o_row_cmd.is_write = pick_sel[WR_ROW];
    o_row_cmd.index    = ((pick_sel[RD_ROW] || pick_sel[LAT_ROW]) ? i_rd_row.index : '0) |
        (pick_sel[WR_ROW] ? i_wr_row.index : '0);
  end

  assign o_ref_done = row_go && (row_pick == 3'(SPECIAL)) && special_kept && !i_special.from_fw &&
      i_special.finishes;
  assign o_fw_done = row_go && (row_pick == 3'(SPECIAL)) && i_special.from_fw && i_special.finishes;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_col_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_cmd.valid |-> epm_need_fits(
      col_need, 1'b1
  ))
  else $error("epm_sched_issue: column command outside its slots");

  a_no_adjacent_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_cmd.valid |-> !col_hist_r[0].valid)
  else $error("epm_sched_issue: column commands in adjacent cycles");

  a_fw_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fw_done |=> !i_fw_valid)
  else $error("epm_sched_issue: firmware command still offered after it issued");

  a_ref_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_done |=> !i_ref_req.valid)
  else $error("epm_sched_issue: refresh still requested after it issued");

  // The table and the last cycle's picks give the need that a compare with
  // every cycle of the history gives.
  function automatic epm_need_t full_need(input epm_phy_cmd_t cmd, input epm_need_t need);
    epm_need_mask_t mask;
    mask = epm_need_mask(need);
    for (int back = 0; back < HISTORY; back++) begin
      mask = mask | epm_need_mask(
          epm_history_need(cmd, col_hist_r[back], back + 1, col_needs_r, act_needs_r));
      mask = mask | epm_need_mask(
          epm_history_need(cmd, row_hist_r[back], back + 1, col_needs_r, act_needs_r));
    end
    return epm_mask_need(mask);
  endfunction

  logic table_ok;

  always_comb begin
    table_ok = (rd_need == full_need(i_rd_col.cmd, i_rd_col.slot)) &&
        (wr_need == full_need(i_wr_col.cmd, i_wr_col.slot));
    for (int c = 0; c < ROW_CANDS; c++) begin
      if (history_need(row_cmd[c], row_base[c]) != full_need(row_cmd[c], row_base[c])) begin
        table_ok = 1'b0;
      end
    end
  end

  a_table_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      col_needs_r
  ) && $stable(
      act_needs_r
  ) |-> table_ok)
  else $error("epm_sched_issue: history table differs from the full history compare");

  // A timer PRE candidate is never held by the history
  a_page_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_page_row.valid |-> history_need(
      i_page_row.cmd, '0
  ) == '0)
  else $error("epm_sched_issue: page timer PRE offered for a bank that the history holds");

  // The registered keep flag stands for this cycle's request
  a_special_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_go && (row_pick == 3'(SPECIAL)) |->
    (special_kept == (i_special.from_fw ? i_fw_valid : i_ref_req.valid)))
  else $error("epm_sched_issue: keep flag differs from the request of its cycle");

  // The one-hot select takes the candidate and slot of the binary pick
  a_row_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_go == (pick_sel != '0)) &&
    (!row_go || ((pick_sel == (ROW_CANDS'(1) << row_pick)) &&
                 (pick_slot == row_slot[row_pick][1:0]))))
  else $error("epm_sched_issue: one-hot row select differs from the pick");

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ref_done && o_fw_done))
  else $error("epm_sched_issue: refresh and firmware done together");
`endif

endmodule
