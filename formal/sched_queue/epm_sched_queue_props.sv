// ============================================================================
// epm_sched_queue_props.sv  Age-cap marking of the scheduler queue
// ============================================================================

module epm_sched_queue_props
  import epm_pkg::*;
#(
    parameter int N = PART_ENTRIES
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_alloc,
    input epm_entry_t         i_alloc_index,
    input logic               i_issue,
    input epm_entry_t         i_issue_index,
    input logic       [ 11:0] i_age_cap,
    input logic       [N-1:0] i_valid,
    input logic       [N-1:0] i_aged
);

  // ---- Watch choice ----
  // The solver picks the entry to watch. Simulation watches the next
  // allocate as soon as the previous watch ended.
  logic pick;

`ifdef FORMAL
  (* anyseq *) logic any_pick;
  assign pick = any_pick;
`else
  assign pick = 1'b1;
`endif

  // ---- Watched entry ----
  // Cycles since its allocate, saturating past the largest cap
  logic              watch_r;
  epm_entry_t        watch_index_r;
  logic       [12:0] waited_r;
  logic       [11:0] cap_r;
  logic              cap_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r     <= 1'b0;
      waited_r    <= '0;
      cap_moved_r <= 1'b0;
    end else if (i_alloc && pick && !watch_r) begin
      watch_r       <= 1'b1;
      watch_index_r <= i_alloc_index;
      waited_r      <= 13'd1;
      cap_moved_r   <= 1'b0;
    end else begin
      if (i_issue && (i_issue_index == watch_index_r)) watch_r <= 1'b0;
      if (waited_r != '1) waited_r <= waited_r + 1'b1;
      if (i_age_cap != cap_r) cap_moved_r <= 1'b1;
    end
    cap_r <= i_age_cap;
  end

  // ---- Properties ----
  // An entry queued for more than its age cap is marked aged, and not
  // before. A watch during which the cap changed is skipped.
  logic settled;

  assign settled = watch_r && i_valid[watch_index_r] && !cap_moved_r && (i_age_cap == cap_r);

  p_aged_on_time :
  assert property (@(posedge i_clk)
    !i_rst_n || !settled || (waited_r <= {1'b0, i_age_cap}) || i_aged[watch_index_r]);

  p_aged_not_early :
  assert property (@(posedge i_clk)
    !i_rst_n || !settled || (waited_r > {1'b0, i_age_cap}) || !i_aged[watch_index_r]);

endmodule
