// ============================================================================
// epm_qos_hold.sv  Parked uncleared writes and demand clears
// ============================================================================

module epm_qos_hold
  import epm_pkg::*;
#(
    parameter  int QUEUES     = 8,
    parameter  int NPOOLS     = 4,
    parameter  int POOL_SLOTS = 32,
    localparam int QUEUE_W    = $clog2(QUEUES),
    localparam int POOL_W     = (NPOOLS > 1) ? $clog2(NPOOLS) : 1,
    localparam int SLOT_W     = $clog2(POOL_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue heads
    input logic [QUEUES-1:0]             i_head_valid,
    input logic [QUEUES-1:0]             i_head_hold,
    input logic [QUEUES-1:0][SLOT_W-1:0] i_head_slot,
    input logic [QUEUES-1:0][  SC_W-1:0] i_head_sc,
    input logic [QUEUES-1:0][POOL_W-1:0] i_queue_pool,
    input logic [NPOOLS-1:0]             i_pool_flush,

    // Extent and region of every pool slot
    input epm_extent_id_t [NPOOLS-1:0][POOL_SLOTS-1:0]               i_slot_extent,
    input logic           [NPOOLS-1:0][POOL_SLOTS-1:0][REGION_W-1:0] i_slot_region,
    input logic           [NPOOLS-1:0][POOL_SLOTS-1:0]               i_slot_stale,

    // Clear engine
    input  logic            [CLEAR_SLOTS-1:0] i_clear_active,
    input  epm_extent_id_t  [CLEAR_SLOTS-1:0] i_clear_extent,
    input  epm_region_evt_t                   i_clear_done,
    output epm_region_evt_t                   o_demand,

    // Parks, one per queue
    output logic [QUEUES-1:0]             o_park_take,
    output logic [QUEUES-1:0]             o_park_valid,
    output logic [QUEUES-1:0]             o_park_ready,
    output logic [QUEUES-1:0][SLOT_W-1:0] o_park_slot,
    output logic [QUEUES-1:0][  SC_W-1:0] o_park_sc,
    input  logic [QUEUES-1:0]             i_park_grant,

    // Parks of the next cycle when not granted
    output logic [QUEUES-1:0]             o_keep_valid,
    output logic [QUEUES-1:0]             o_keep_ready,
    output logic [QUEUES-1:0][SLOT_W-1:0] o_keep_slot,
    output logic [QUEUES-1:0][  SC_W-1:0] o_keep_sc
);

  // Cycles a demand stays raised before the next waiting park is shown
  localparam int TURN_CYCLES = 4;
  localparam int TURN_W = $clog2(TURN_CYCLES);

  // ---- Parks ----
  // An uncleared host write leaves its queue head for the park of its queue and
  // keeps its pool slot, so that reads behind it go on. It waits there until its
  // region is reported cleared or its extent leaves the clear slots. A second
  // uncleared write stays at the queue head until the park is free.
  logic           [QUEUES-1:0]               park_valid_r;
  logic           [QUEUES-1:0]               park_ready_r;
  logic           [QUEUES-1:0][  SLOT_W-1:0] park_slot_r;
  logic           [QUEUES-1:0][    SC_W-1:0] park_sc_r;
  epm_extent_id_t [QUEUES-1:0]               park_extent_r;
  logic           [QUEUES-1:0][REGION_W-1:0] park_region_r;
  logic           [QUEUES-1:0]               park_done;
  logic           [QUEUES-1:0]               park_in_slot;
  logic           [QUEUES-1:0]               park_left;
  logic           [QUEUES-1:0]               queue_flush;
  logic           [QUEUES-1:0]               park_release;
  logic           [QUEUES-1:0]               park_stale;

  for (genvar q = 0; q < QUEUES; q++) begin : g_take
    assign queue_flush[q] = i_pool_flush[i_queue_pool[q]];
    assign o_park_take[q] = i_head_valid[q] && i_head_hold[q] && !park_valid_r[q] &&
        !queue_flush[q];
  end

  // ---- Demand pick ----
  // One demand is raised at a time, and it passes to the next waiting park
  // after TURN_CYCLES, so that the clear engine sees every park and can clear
  // several regions together. A park is released by the done event of its own
  // region, whichever demand raised it. A stale park is released in the next
  // cycle, so it raises no demand.
  logic [ QUEUES-1:0] waiting;
  logic [ QUEUES-1:0] unused_pick;
  logic [QUEUE_W-1:0] pick_index;
  logic               pick_valid;
  logic [ POOL_W-1:0] pick_pool;
  logic               capture;
  logic               turn_over;
  logic               demand_gone;

  assign waiting = park_valid_r & ~park_ready_r & park_in_slot & ~park_stale & ~park_done;

  epm_rr_arb #(
      .N(QUEUES)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (waiting),
      .i_advance    (capture),
      .o_grant      (unused_pick),
      .o_grant_index(pick_index),
      .o_grant_valid(pick_valid)
  );

  logic                          demand_valid_r;
  logic           [ QUEUE_W-1:0] demand_queue_r;
  epm_extent_id_t                demand_extent_r;
  logic           [REGION_W-1:0] demand_region_r;
  logic           [  TURN_W-1:0] demand_age_r;

  assign pick_pool = i_queue_pool[pick_index];
  assign turn_over = (demand_age_r == TURN_W'(TURN_CYCLES - 1));
  assign demand_gone = park_release[demand_queue_r] || !waiting[demand_queue_r] ||
      queue_flush[demand_queue_r];
  assign capture = (!demand_valid_r || turn_over || demand_gone) && pick_valid &&
      !i_pool_flush[pick_pool];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_valid_r  <= 1'b0;
      demand_queue_r  <= '0;
      demand_extent_r <= '0;
      demand_region_r <= '0;
      demand_age_r    <= '0;
    end else if (capture) begin
      demand_valid_r  <= 1'b1;
      demand_queue_r  <= pick_index;
      demand_extent_r <= park_extent_r[pick_index];
      demand_region_r <= park_region_r[pick_index];
      demand_age_r    <= '0;
    end else if (demand_valid_r && demand_gone) begin
      demand_valid_r <= 1'b0;
    end else if (demand_valid_r && !turn_over) begin
      demand_age_r <= demand_age_r + 1'b1;
    end
  end

  // A Release or Reassign takes a clearing extent out of its slot or marks its
  // pool slots stale, so every write parked on it goes back to stage B for the
  // ownership check. A Reassign of a clearing extent keeps the slot.
  for (genvar q = 0; q < QUEUES; q++) begin : g_park
    always_comb begin
      park_in_slot[q] = 1'b0;
      for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
        park_in_slot[q] = park_in_slot[q] ||
            (i_clear_active[slot] && (i_clear_extent[slot] == park_extent_r[q]));
      end
    end

    assign park_stale[q] = i_slot_stale[i_queue_pool[q]][park_slot_r[q]];
    assign park_left[q] = park_valid_r[q] && (!park_in_slot[q] || park_stale[q]);
    assign park_done[q] = park_valid_r[q] && i_clear_done.valid &&
        (i_clear_done.extent == park_extent_r[q]) && (i_clear_done.region == park_region_r[q]);
    assign park_release[q] = park_done[q] || park_left[q];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        park_valid_r[q] <= 1'b0;
        park_ready_r[q] <= 1'b0;
        park_slot_r[q]  <= '0;
        park_sc_r[q]    <= '0;
        park_extent_r[q] <= '0;
        park_region_r[q] <= '0;
      end else if (queue_flush[q] || i_park_grant[q]) begin
        park_valid_r[q] <= 1'b0;
        park_ready_r[q] <= 1'b0;
      end else if (o_park_take[q]) begin
        park_valid_r[q] <= 1'b1;
        park_ready_r[q] <= 1'b0;
        park_slot_r[q]  <= i_head_slot[q];
        park_sc_r[q]    <= i_head_sc[q];
        park_extent_r[q] <= i_slot_extent[i_queue_pool[q]][i_head_slot[q]];
        park_region_r[q] <= i_slot_region[i_queue_pool[q]][i_head_slot[q]];
      end else if (park_release[q]) begin
        park_ready_r[q] <= 1'b1;
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_keep
    assign o_keep_valid[q] = !queue_flush[q] && (o_park_take[q] || park_valid_r[q]);
    assign o_keep_ready[q] = !queue_flush[q] && !o_park_take[q] &&
        (park_ready_r[q] || park_release[q]);
    assign o_keep_slot[q] = o_park_take[q] ? i_head_slot[q] : park_slot_r[q];
    assign o_keep_sc[q] = o_park_take[q] ? i_head_sc[q] : park_sc_r[q];
  end

  assign o_park_valid    = park_valid_r;
  assign o_park_ready    = park_ready_r;
  assign o_park_slot     = park_slot_r;
  assign o_park_sc       = park_sc_r;
  assign o_demand.valid  = demand_valid_r;
  assign o_demand.extent = demand_extent_r;
  assign o_demand.region = demand_region_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_demand_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) demand_valid_r && $past(
      demand_valid_r && !capture
  ) |-> $stable(
      demand_extent_r
  ) && $stable(
      demand_region_r
  ))
  else $error("epm_qos_hold: demand changed while raised");

  a_grant_ready_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_park_grant & ~park_ready_r) == '0)
  else $error("epm_qos_hold: a park was granted before its region was cleared");

  a_demanded_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    demand_valid_r && !queue_flush[demand_queue_r] |->
      park_valid_r[demand_queue_r] && !park_ready_r[demand_queue_r])
  else $error("epm_qos_hold: demand raised for a park that does not wait");

  a_demand_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    demand_valid_r && !queue_flush[demand_queue_r] && $past(
      demand_valid_r
  ) |-> park_extent_r[demand_queue_r] == demand_extent_r)
  else $error("epm_qos_hold: demand names another extent than its park");

  a_ready_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (park_ready_r & ~park_valid_r) == '0)
  else $error("epm_qos_hold: released park without a write");
`endif

endmodule
