// ============================================================================
// epm_extent_mgr_props.sv  Ownership and drain properties of the extent table
// ============================================================================

module epm_extent_mgr_props
  import epm_pkg::*;
#(
    parameter int CHECKED = EXTENTS
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_cmd_valid,
    input logic                                   i_cmd_done,
    input epm_extent_t        [EXTENTS-1:0]       i_extents,
    input logic                                   i_epoch,
    input logic               [        1:0]       i_epoch_idle
);

  // Cycles after an epoch flip before the old epoch may count as drained
  localparam int SETTLE_CYCLES = 3;

  // ---- History ----
  // verilator lint_off PROCASSINIT
  epm_extent_t [CHECKED-1:0] extent_r;
  logic                      epoch_r = 1'b0;
  logic                      next_idle_r = 1'b0;
  logic                      old_idle_r = 1'b0;
  logic        [        2:0] since_flip_r = '0;
  logic        [        1:0] open_r = '0;
  logic                      ran_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    extent_r    <= i_extents[CHECKED-1:0];
    epoch_r     <= i_epoch;
    next_idle_r <= i_epoch_idle[!i_epoch];
    old_idle_r  <= i_epoch_idle[!i_epoch];
    ran_r       <= i_rst_n;
    if (!i_rst_n || (i_epoch != epoch_r)) since_flip_r <= '0;
    else if (since_flip_r != '1) since_flip_r <= since_flip_r + 1'b1;
    if (!i_rst_n) open_r <= '0;
    else open_r <= open_r + 2'(i_cmd_valid) - 2'(i_cmd_done);
  end

  // ---- Epoch ----
  // An epoch is reused only once its requests have drained
  p_flip_onto_idle :
  assert property (@(posedge i_clk) !i_rst_n || !ran_r || (i_epoch == epoch_r) || next_idle_r);

  // ---- Commands ----
  // Exactly one end per command
  p_one_done :
  assert property (@(posedge i_clk) !i_rst_n || !ran_r || (open_r <= 2'd1));

  p_done_open :
  assert property (@(posedge i_clk) !i_rst_n || !ran_r || !i_cmd_done || (open_r == 2'd1));

  // ---- Extents ----
  for (genvar e = 0; e < CHECKED; e++) begin : g_extent
    logic was_owned;
    logic is_owned;
    logic left_drain;

    assign was_owned  = (extent_r[e].state == EXT_ACTIVE) || (extent_r[e].state == EXT_CLEARING);
    assign is_owned   = (i_extents[e].state == EXT_ACTIVE) || (i_extents[e].state == EXT_CLEARING);
    assign left_drain = (extent_r[e].state == EXT_DRAINING) && (i_extents[e].state != EXT_DRAINING);

    // An owned extent keeps its owner until it has drained
    p_owner_kept :
    assert property (@(posedge i_clk)
      !i_rst_n || !ran_r || !(was_owned && is_owned) || (i_extents[e].owner == extent_r[e].owner));

    p_owned_from_free_or_drain :
    assert property (@(posedge i_clk)
      !i_rst_n || !ran_r || was_owned || !is_owned || (extent_r[e].state == EXT_FREE) ||
      (extent_r[e].state == EXT_DRAINING));

    // A drained extent leaves only after the old epoch settled and went idle
    p_drain_waits :
    assert property (@(posedge i_clk)
      !i_rst_n || !ran_r || !left_drain ||
      (old_idle_r && (since_flip_r >= 3'(SETTLE_CYCLES))));

    // A reassigned extent is cleared before it reads as data again
    p_drain_not_active :
    assert property (@(posedge i_clk)
      !i_rst_n || !ran_r || !left_drain || (i_extents[e].state != EXT_ACTIVE));

    // A free extent is never clean, so an add always clears it
    p_free_to_clearing :
    assert property (@(posedge i_clk)
      !i_rst_n || !ran_r || (extent_r[e].state != EXT_FREE) || (i_extents[e].state != EXT_ACTIVE));
  end

endmodule
