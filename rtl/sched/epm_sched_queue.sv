// ============================================================================
// epm_sched_queue.sv  Read or write queue with first-stage picks
// ============================================================================

module epm_sched_queue
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter int OWN_ROW  = 2
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [11:0] i_now,
    input logic [11:0] i_age_cap,

    // Entries in and out
    input epm_sched_alloc_t                    i_alloc,
    input epm_col_issue_t                      i_issue,
    input logic             [PART_ENTRIES-1:0] i_blocked,

    // Readiness inputs
    input epm_view_vec_t                i_view,
    input epm_bank_view_t               i_alloc_view,
    input logic                         i_alloc_hit,
    input logic                         i_act_seen,
    input logic          [BANK_ID_W-1:0] i_act_bank,
    input logic          [    ROW_W-1:0] i_act_row,
    input epm_slots_vec_t               i_slots,
    // Full bank state, read by the hit assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input epm_bank_vec_t                i_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input epm_bank_ref_t [NEAR_ROW-1:0] i_near_row,
    input epm_bank_ref_t [NEAR_COL-1:0] i_near_col,
    input epm_ref_req_t                 i_ref_req,
    input logic                         i_pause,
    input logic                         i_col_may_issue,
    input logic                         i_drain,
    input logic          [    BANKS-1:0] i_keep,

    // Entry view for the scheduler
    output logic [PART_ENTRIES-1:0]                o_valid,
    output logic [PART_ENTRIES-1:0]                o_hit,
    output logic [PART_ENTRIES-1:0]                o_lat,
    output logic [PART_ENTRIES-1:0]                o_aged,
    output logic [PART_ENTRIES-1:0]                o_first,
    output logic [PART_ENTRIES-1:0][BANK_ID_W-1:0] o_bank_id,

    // First-stage picks, registered
    output epm_cand_t o_col_cand,
    output epm_cand_t o_row_cand
);

  localparam int N = PART_ENTRIES;

  typedef struct packed {
    logic [BANK_ID_W-1:0] bank_id;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic                 lat;
  } entry_t;

  // ---- Allocate and issue ----
  logic           alloc;
  logic           issue;
  logic   [N-1:0] alloc_onehot;
  logic   [N-1:0] issue_onehot;
  logic   [N-1:0] valid_r;
  logic   [N-1:0] valid_nxt;
  entry_t         entry_r      [N];
  entry_t         alloc_entry;

  assign alloc               = i_alloc.valid && (i_alloc.is_write == IS_WRITE);
  assign issue               = i_issue.valid && (i_issue.is_write == IS_WRITE);

  assign alloc_entry.bank_id = {i_alloc.dram.rank, i_alloc.dram.bg, i_alloc.dram.bank};
  assign alloc_entry.row     = i_alloc.dram.row;
  assign alloc_entry.col     = i_alloc.dram.col;
  assign alloc_entry.lat     = !IS_WRITE && (i_alloc.cls == CLASS_LAT);

  for (genvar e = 0; e < N; e++) begin : g_onehot
    assign alloc_onehot[e] = alloc && (i_alloc.index == ENTRY_W'(e));
    assign issue_onehot[e] = issue && (i_issue.index == ENTRY_W'(e));
  end

  assign valid_nxt = (valid_r & ~issue_onehot) | alloc_onehot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < N; e++) begin
      if (alloc_onehot[e]) entry_r[e] <= alloc_entry;
    end
  end

  // ---- Open-row hits ----
  // Each entry keeps whether the open row of its bank is its own. It is set
  // from the allocate bundle and again when the ready vector first shows an
  // ACT to its bank, and it is read together with the bank's open state.
  logic [N-1:0] track_r;
  logic [N-1:0] track_now;

  for (genvar e = 0; e < N; e++) begin : g_track
    logic seen;

    assign seen = i_act_seen && (i_act_bank == entry_r[e].bank_id);
    assign track_now[e] = seen ? (i_act_row == entry_r[e].row) : track_r[e];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        track_r[e] <= 1'b0;
      end else begin
        track_r[e] <= alloc_onehot[e] ? i_alloc_hit : track_now[e];
      end
    end
  end

  // ---- Readiness stage ----
  // Each entry looks up its bank for a command two cycles on. A new entry
  // does the same from the allocate bundle, so it can be picked next cycle.
  logic [N-1:0] col_rdy_r;
  logic [N-1:0] act_rdy_r;
  logic [N-1:0] pre_rdy_r;
  logic [N-1:0] pre_free_r;
  logic [N-1:0] pre_aged_r;
  logic [N-1:0] pre_lat_r;
  logic [N-1:0] aged_r;
  logic [N-1:0] first_r;
  logic [11:0]  stamp_r   [N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_rdy_r  <= '0;
      act_rdy_r  <= '0;
      pre_rdy_r  <= '0;
      pre_free_r <= '0;
      pre_aged_r <= '0;
      pre_lat_r  <= '0;
      aged_r     <= '0;
      first_r    <= '0;
    end else begin
      for (int e = 0; e < N; e++) begin
        epm_bank_view_t view;
        logic           hit;
        logic           lat;
        logic           aged;
        logic           first;
        logic           claimed;
        view    = alloc_onehot[e] ? i_alloc_view : i_view[entry_r[e].bank_id];
        hit     = alloc_onehot[e] ? i_alloc_hit : track_now[e];
        lat     = alloc_onehot[e] ? alloc_entry.lat : entry_r[e].lat;
        aged    = (alloc_onehot[e] ? (i_age_cap == '0) : aged_r[e]) || (IS_WRITE && i_drain);
        // A hit that ages while its bank is claimed waits for the claim to
        // end, so that a stream of aging hits cannot hold an older claim off.
        // It does not reopen its row after the claim's precharge either, or
        // the two would take turns on the bank.
        first   = aged && ((first_r[e] && !alloc_onehot[e]) || !view.aged_claim || !hit);
        claimed = (view.lat_claim && !lat) || (view.aged_claim && !lat && !first);
        col_rdy_r[e]  <= valid_nxt[e] && hit && (IS_WRITE ? view.wr_ok : view.rd_ok) && !claimed;
        act_rdy_r[e]  <= valid_nxt[e] && view.act_ok && (lat || !aged || first || !view.aged_claim);
        pre_rdy_r[e]  <= valid_nxt[e] && view.pre_ok && !hit;
        pre_free_r[e] <= view.pre_free;
        pre_aged_r[e] <= view.pre_aged;
        pre_lat_r[e]  <= view.pre_lat;
        first_r[e]    <= valid_nxt[e] && first;
        aged_r[e]     <= alloc_onehot[e] ? (i_age_cap == '0) :
            (valid_nxt[e] && (aged_r[e] || ((i_now - stamp_r[e]) >= i_age_cap)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < N; e++) begin
      if (alloc_onehot[e]) stamp_r[e] <= i_now;
    end
  end

  // ---- Entry view ----
  for (genvar e = 0; e < N; e++) begin : g_view
    assign o_lat[e]     = entry_r[e].lat;
    assign o_bank_id[e] = entry_r[e].bank_id;
  end

  assign o_valid = valid_r;
  assign o_hit   = track_r;
  assign o_aged  = aged_r;
  assign o_first = first_r;

  // ---- Pick masks ----
  // A scheduled refresh holds back bandwidth-class ACTs and every write to
  // its banks, and once urgent every ACT and column command. A same-bank
  // refresh also holds back bandwidth-class reads, because a row-hit stream
  // would otherwise keep its bank open until the refresh turns urgent.
  // A miss precharges a row kept by hits only when it outranks them.
  logic [N-1:0] target;
  logic [N-1:0] act_block;
  logic [N-1:0] col_block;
  logic [N-1:0] pre_allow;
  logic [N-1:0] col_mask;
  logic [N-1:0] row_mask;
  logic [N-1:0] base;

  for (genvar e = 0; e < N; e++) begin : g_mask
    logic [  BANK_W-1:0] index;
    logic                rank;
    logic [NEAR_ROW-1:0] near_row;
    logic [NEAR_COL-1:0] near_col;

    assign rank = entry_r[e].bank_id[BANK_ID_W-1];
    assign index = entry_r[e].bank_id[BANK_W-1:0];

    assign target[e] = i_ref_req.valid && (rank == i_ref_req.rank) &&
        (!i_ref_req.same_bank || (index == i_ref_req.bank));
    assign act_block[e] = target[e] && (IS_WRITE || i_ref_req.urgent || !entry_r[e].lat);
    assign col_block[e] = target[e] &&
        (IS_WRITE || i_ref_req.urgent || (i_ref_req.same_bank && !entry_r[e].lat));
    assign pre_allow[e] = pre_free_r[e] || (entry_r[e].lat && pre_lat_r[e]) ||
        ((aged_r[e] || (IS_WRITE && i_drain)) && pre_aged_r[e]);

    // Banks of the last cycle's commands and of the final-stage candidates
    for (genvar n = 0; n < NEAR_ROW; n++) begin : g_near_row
      assign near_row[n] = i_near_row[n].valid && (i_near_row[n].bank == entry_r[e].bank_id);
    end
    for (genvar n = 0; n < NEAR_COL; n++) begin : g_near_col
      assign near_col[n] = i_near_col[n].valid && (i_near_col[n].bank == entry_r[e].bank_id);
    end

    // A latency-class or aged entry stays eligible beside its own pick, so
    // that a pick that misses its slot is offered again at once. A column
    // pick that did issue is offered in the next cycle, which takes no column
    // command anyway, and a second ACT or PRE fails against the history in
    // the final stage. Masked, such a pick is offered only every other cycle.
    // A RD stream at tCCD_L to its bank group then takes exactly the cycles in
    // which its RD would fit, and a RD stream at tCCD_S those of an ACT, for
    // as long as the stream lasts.
    assign col_mask[e] = (near_col != '0) || (!(entry_r[e].lat || aged_r[e]) &&
        o_col_cand.valid && i_col_may_issue && (o_col_cand.index == ENTRY_W'(e)));
    assign row_mask[e] = (entry_r[e].lat || aged_r[e]) ?
        ((near_row & ~(NEAR_ROW'(1) << OWN_ROW)) != '0) :
        ((near_row != '0) || (o_row_cand.valid && (o_row_cand.index == ENTRY_W'(e))));
  end

  assign base = valid_r & ~i_blocked & {N{!i_pause}};

  // ---- Column pick ----
  logic [N-1:0] col_req;
  logic [N-1:0] col_first;
  logic [N-1:0] col_oldest;
  logic         col_found;

  assign col_req = base & col_rdy_r & ~col_block & ~col_mask;
  assign col_first = ((col_req & o_lat) != '0) ? (col_req & o_lat) :
      (((col_req & aged_r) != '0) ? (col_req & aged_r) : col_req);

  epm_age_matrix #(
      .N(N)
  ) u_col_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(alloc),
      .i_alloc_index(i_alloc.index),
      .i_free_valid (issue),
      .i_free_index (i_issue.index),
      .i_req        (col_first),
      .o_oldest     (col_oldest),
      .o_valid      (col_found)
  );

  // ---- Row pick ----
  logic [N-1:0] row_req;
  logic [N-1:0] row_first;
  logic [N-1:0] row_oldest;
  logic         row_found;

  assign row_req = base & ~row_mask & ((act_rdy_r & ~act_block) | (pre_rdy_r & pre_allow));
  assign row_first = ((row_req & o_lat) != '0) ? (row_req & o_lat) :
      (((row_req & aged_r) != '0) ? (row_req & aged_r) : row_req);

  epm_age_matrix #(
      .N(N)
  ) u_row_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(alloc),
      .i_alloc_index(i_alloc.index),
      .i_free_valid (issue),
      .i_free_index (i_issue.index),
      .i_req        (row_first),
      .o_oldest     (row_oldest),
      .o_valid      (row_found)
  );

  // ---- Candidate registers ----
  epm_cand_t        col_nxt;
  epm_cand_t        row_nxt;

  // The picks are one-hot, so the fields are gathered with AND-OR.
  entry_t           col_entry;
  entry_t           row_entry;
  logic       [1:0] col_slot;
  logic       [1:0] row_slot;
  logic             col_aged;
  logic             row_aged;
  logic             row_act;
  epm_entry_t       col_index;
  epm_entry_t       row_index;

  always_comb begin
    col_entry = '0;
    row_entry = '0;
    col_slot  = '0;
    row_slot  = '0;
    col_aged  = 1'b0;
    row_aged  = 1'b0;
    row_act   = 1'b0;
    col_index = '0;
    row_index = '0;
    for (int e = 0; e < N; e++) begin
      col_entry = col_entry | (col_oldest[e] ? entry_r[e] : '0);
      row_entry = row_entry | (row_oldest[e] ? entry_r[e] : '0);
      col_aged  = col_aged | (col_oldest[e] && aged_r[e]);
      row_aged  = row_aged | (row_oldest[e] && aged_r[e]);
      row_act   = row_act | (row_oldest[e] && act_rdy_r[e]);
      col_index = col_index | (col_oldest[e] ? ENTRY_W'(e) : '0);
      row_index = row_index | (row_oldest[e] ? ENTRY_W'(e) : '0);
    end

    // Slots of the picked banks, from the same ready vector as the picks
    col_slot = IS_WRITE ? i_slots[col_entry.bank_id].wr_slot : i_slots[col_entry.bank_id].rd_slot;
    row_slot = row_act ? i_slots[row_entry.bank_id].act_slot : i_slots[row_entry.bank_id].pre_slot;

    col_nxt          = '0;
    col_nxt.valid    = col_found;
    col_nxt.is_write = IS_WRITE;
    col_nxt.index    = col_index;
    col_nxt.slot     = {1'b0, col_slot};
    col_nxt.cmd.cmd  = IS_WRITE ? CMD_WR : CMD_RD;
    col_nxt.cmd.rank = col_entry.bank_id[BANK_ID_W-1];
    col_nxt.cmd.bg   = col_entry.bank_id[BANK_W+:BG_W];
    col_nxt.cmd.bank = col_entry.bank_id[BANK_W-1:0];
    col_nxt.cmd.row  = col_entry.row;
    col_nxt.cmd.col  = col_entry.col;
    col_nxt.lat      = col_entry.lat;
    col_nxt.aged     = col_aged;
    col_nxt.keep     = i_keep[col_entry.bank_id];

    row_nxt          = '0;
    row_nxt.valid    = row_found;
    row_nxt.is_write = IS_WRITE;
    row_nxt.index    = row_index;
    row_nxt.slot     = {1'b0, row_slot};
    row_nxt.cmd.cmd  = row_act ? CMD_ACT : CMD_PRE;
    row_nxt.cmd.rank = row_entry.bank_id[BANK_ID_W-1];
    row_nxt.cmd.bg   = row_entry.bank_id[BANK_W+:BG_W];
    row_nxt.cmd.bank = row_entry.bank_id[BANK_W-1:0];
    row_nxt.cmd.row  = row_entry.row;
    row_nxt.lat      = row_entry.lat;
    row_nxt.aged     = row_aged;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_cand <= '0;
      o_row_cand <= '0;
    end else begin
      o_col_cand <= col_nxt;
      o_row_cand <= row_nxt;
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[i_alloc.index])
  else $error("epm_sched_queue: allocate of an entry already queued");

  a_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> valid_r[i_issue.index])
  else $error("epm_sched_queue: issue of an entry not queued");

  a_cand_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      col_oldest
  ) && $onehot0(
      row_oldest
  ))
  else $error("epm_sched_queue: first-stage pick not one-hot");

  for (genvar e = 0; e < N; e++) begin : g_check
    a_hit_tracked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[e] && i_bank[entry_r[e].bank_id].open |->
      track_now[e] == (i_bank[entry_r[e].bank_id].row == entry_r[e].row))
    else $error("epm_sched_queue: tracked row hit differs from the bank state");
  end

  a_cand_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((col_oldest & ~col_req) == '0) &&
                   ((row_oldest & ~row_req) == '0))
  else $error("epm_sched_queue: pick of an entry that did not request");
`endif

endmodule
