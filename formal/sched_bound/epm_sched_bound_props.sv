// ============================================================================
// epm_sched_bound_props.sv  Issue bound of aged scheduler requests
// ============================================================================

module epm_sched_bound_props
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter int ENTRIES = PART_ENTRIES
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input epm_timing_t      i_timing,
    input epm_sched_cfg_t   i_cfg,
    input logic             i_drain_writes,
    input logic [PART_ENTRIES-1:0] i_wr_blocked,
    input epm_col_issue_t   i_col_issue,
    input logic             i_fw_pause,
    // Valid bits and a few fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input epm_sched_alloc_t i_alloc,
    input epm_ref_req_t     i_ref_req,
    input epm_fw_issue_t    i_fw_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Entries 0 to ENTRIES-1 are reads, the rest writes
  localparam int E = 2 * ENTRIES;
  localparam int COUNT_W = $clog2(E + 1);
  localparam int WAIT_W = 14;
  localparam int QUIET_W = 11;

  // ---- Bound ----
  // One term T_AGE + T_DIR from the programmed timings, in core cycles
  logic [ TIM_W+1:0] write_end;
  logic [ TIM_W+1:0] open_span;
  logic [WAIT_W-1:0] age_sum;
  logic [WAIT_W-1:0] dir_sum;
  logic [WAIT_W-1:0] term;

  always_comb begin
    write_end = {2'b0, i_timing.cwl} + 10'd8 + {2'b0, i_timing.t_wr};
    open_span = {2'b0, i_timing.t_ras};
    if ({2'b0, i_timing.t_rtp} > open_span) open_span = {2'b0, i_timing.t_rtp};
    if (write_end > open_span) open_span = write_end;
    age_sum = WAIT_W'(open_span) + WAIT_W'(i_timing.t_rp) + WAIT_W'(i_timing.t_rcd) +
        WAIT_W'(i_timing.t_faw);
    dir_sum = WAIT_W'(i_timing.cwl) + WAIT_W'(8) + WAIT_W'(i_timing.t_wtr_l);
    term = ((age_sum + WAIT_W'(3)) >> 2) + WAIT_W'(24) + ((dir_sum + WAIT_W'(3)) >> 2) +
        WAIT_W'(20);
  end

  // ---- Conditions of the bound ----
  // Refresh and firmware count as enabled from their request until the
  // longest refresh of the programmed timings has ended. A reset ends every
  // refresh, so the count starts full.
  logic [QUIET_W-1:0] quiet_r;
  logic [QUIET_W-1:0] quiet_need;
  logic               special;
  logic               settings_moved;
  epm_timing_t        timing_r;
  epm_sched_cfg_t     cfg_r;

  assign special = i_ref_req.valid || i_fw_issue.valid || i_fw_pause;
  assign quiet_need = QUIET_W'(((i_timing.t_rfc > i_timing.t_rfcsb) ?
                                i_timing.t_rfc : i_timing.t_rfcsb) >> 2) + QUIET_W'(8);
  assign settings_moved = (i_timing != timing_r) || (i_cfg != cfg_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '1;
    end else if (special) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
    timing_r <= i_timing;
    cfg_r    <= i_cfg;
  end

  // ---- Queue model ----
  logic [E-1:0] enter;
  logic [E-1:0] leave;
  logic [E-1:0] queued;
  logic [E-1:0] aged;
  logic [E-1:0] lat;
  logic [E-1:0] queued_r;
  logic [E-1:0] aged_r;
  logic [E-1:0] lat_r;
  logic [E-1:0] held;
  logic         lat_queued;
  logic         calm;

  for (genvar e = 0; e < E; e++) begin : g_entry
    localparam bit IS_WRITE = (e >= ENTRIES);
    localparam int INDEX = e % ENTRIES;

    logic [11:0] since_r;
    logic [11:0] since;
    logic [11:0] cap;

    assign enter[e] = i_alloc.valid && (i_alloc.is_write == IS_WRITE) &&
        (i_alloc.index == ENTRY_W'(INDEX));
    assign leave[e] = i_col_issue.valid && (i_col_issue.is_write == IS_WRITE) &&
        (i_col_issue.index == ENTRY_W'(INDEX));
    assign queued[e] = queued_r[e] || enter[e];
    assign lat[e] = enter[e] ? (!IS_WRITE && (i_alloc.cls == CLASS_LAT)) : lat_r[e];
    assign since = enter[e] ? '0 : since_r;
    assign cap = IS_WRITE ? i_cfg.wr_age_cap : i_cfg.rd_age_cap;
    assign aged[e] = queued[e] && (aged_r[e] || (since >= cap));
    if (IS_WRITE) begin : g_write
      assign held[e] = i_wr_blocked[INDEX];
    end else begin : g_read
      assign held[e] = 1'b0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queued_r[e] <= 1'b0;
        aged_r[e]   <= 1'b0;
        lat_r[e]    <= 1'b0;
        since_r     <= '0;
      end else begin
        queued_r[e] <= queued[e] && !leave[e];
        aged_r[e]   <= aged[e] && !leave[e];
        lat_r[e]    <= lat[e];
        if (since != '1) since_r <= since + 1'b1;
        else since_r <= since;
      end
    end
  end

  assign lat_queued = (queued & lat) != '0;
  assign calm = !lat_queued && !i_drain_writes && !special && (quiet_r >= quiet_need) &&
      !settings_moved;

  // ---- Bound of each entry ----
  // A holds the other requests that are aged in the cycle the entry ages and
  // do not issue in it. A write held by an older access to its line waits
  // for that access and is not checked.
  logic [E-1:0] checked_r;
  logic [E-1:0] late;
  logic [WAIT_W-1:0] limit_of[E];

  for (genvar e = 0; e < E; e++) begin : g_bound
    logic [WAIT_W-1:0]  wait_r;
    logic [WAIT_W-1:0]  limit_r;
    logic [COUNT_W-1:0] others;
    logic               ages;

    assign others = COUNT_W'($countones(aged & ~leave & ~(E'(1) << e)));
    assign ages = aged[e] && !aged_r[e];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        checked_r[e] <= 1'b0;
        wait_r       <= '0;
        limit_r      <= '0;
      end else begin
        if (enter[e]) checked_r[e] <= calm;
        else if (!calm || held[e]) checked_r[e] <= 1'b0;
        if (ages) begin
          limit_r <= (WAIT_W'(others) + WAIT_W'(1)) * term;
          wait_r  <= WAIT_W'(1);
        end else if (wait_r != '1) begin
          wait_r <= wait_r + 1'b1;
        end
      end
    end

    assign limit_of[e] = limit_r;
    assign late[e] = checked_r[e] && calm && aged_r[e] && !leave[e] && (wait_r >= limit_r);
  end

  // ---- Properties ----
  // An aged request issues its RD or WR within (A + 1) * (T_AGE + T_DIR)
  // core cycles of aging, while the conditions of the bound hold.
  p_issue_bound :
  assert property (@(posedge i_clk) !i_rst_n || (late == '0))
  else $error("epm_sched_bound_props: aged request not issued within its bound (late %h, term %0d, limit of the first %0d)",
              late, term, limit_of[$clog2(late & -late)]);

  // ---- Reach ----
`ifndef FORMAL
  // Requests that issued aged with the bound in force, reported at the end
  longint served;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) served <= 0;
    else if (calm) served <= served + longint'($countones(leave & aged_r & checked_r));
  end

  final $display("%m: %0d aged requests issued within the checked bound", served);
`endif

endmodule
