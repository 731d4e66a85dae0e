// ============================================================================
// fv_epm_sched_queue.sv  Formal harness of one scheduler queue
// ============================================================================

module fv_epm_sched_queue
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter int CAP_MAX  = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic             [            11:0] age_cap,
    input epm_sched_alloc_t                    alloc,
    input epm_col_issue_t                      issue,
    input logic             [PART_ENTRIES-1:0] blocked,
    input epm_view_vec_t                       view,
    input epm_bank_view_t                      alloc_view,
    input logic                                alloc_hit,
    input logic                                act_seen,
    input logic             [   BANK_ID_W-1:0] act_bank,
    input logic             [       ROW_W-1:0] act_row,
    input epm_slots_vec_t                      slots,
    input epm_bank_vec_t                       bank,
    input epm_bank_ref_t    [    NEAR_ROW-1:0] near_row,
    input epm_bank_ref_t    [    NEAR_COL-1:0] near_col,
    input epm_ref_req_t                        ref_req,
    input logic                                pause,
    input logic                                col_may_issue,
    input logic                                drain,
    input logic             [       BANKS-1:0] keep
);

  logic      [PART_ENTRIES-1:0]                valid;
  logic      [PART_ENTRIES-1:0]                hit;
  logic      [PART_ENTRIES-1:0]                lat;
  logic      [PART_ENTRIES-1:0]                aged;
  logic      [PART_ENTRIES-1:0]                first;
  logic      [PART_ENTRIES-1:0][BANK_ID_W-1:0] bank_id;
  epm_cand_t                                   col_cand;
  epm_cand_t                                   row_cand;
  logic      [            11:0]                now_r;

  epm_sched_queue #(
      .IS_WRITE(IS_WRITE)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_now          (now_r),
      .i_age_cap      (age_cap),
      .i_alloc        (alloc),
      .i_issue        (issue),
      .i_blocked      (blocked),
      .i_view         (view),
      .i_alloc_view   (alloc_view),
      .i_alloc_hit    (alloc_hit),
      .i_act_seen     (act_seen),
      .i_act_bank     (act_bank),
      .i_act_row      (act_row),
      .i_slots        (slots),
      .i_bank         (bank),
      .i_near_row     (near_row),
      .i_near_col     (near_col),
      .i_ref_req      (ref_req),
      .i_pause        (pause),
      .i_col_may_issue(col_may_issue),
      .i_drain        (drain),
      .i_keep         (keep),
      .o_valid        (valid),
      .o_hit          (hit),
      .o_lat          (lat),
      .o_aged         (aged),
      .o_first        (first),
      .o_bank_id      (bank_id),
      .o_col_cand     (col_cand),
      .o_row_cand     (row_cand)
  );

  // ---- Reset in the first cycle ----
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Time and cap ----
  // The scheduler's cycle count runs from reset. The cap holds from the
  // first cycle and is kept small, so that the check reaches past it.
  logic [11:0] cap_r;

  always_ff @(posedge clk) begin
    if (!rst_n) now_r <= '0;
    else now_r <= now_r + 1'b1;
    cap_r <= age_cap;
  end

  m_cap_stable :
  assume property (@(posedge clk) !started_r || (age_cap == cap_r));
  m_cap_small :
  assume property (@(posedge clk) age_cap <= 12'(CAP_MAX));

  // ---- Entries ----
  // The tracker allocates only free entries of this queue, and the final
  // stage issues only queued ones.
  logic alloc_here;
  logic issue_here;

  assign alloc_here = alloc.valid && (alloc.is_write == IS_WRITE);
  assign issue_here = issue.valid && (issue.is_write == IS_WRITE);

  m_alloc_free :
  assume property (@(posedge clk) !alloc_here || !valid[alloc.index]);
  m_issue_queued :
  assume property (@(posedge clk) !issue_here || valid[issue.index]);
  m_alloc_issue_differ :
  assume property (@(posedge clk) !alloc_here || !issue_here || (alloc.index != issue.index));

endmodule
