// ============================================================================
// epm_clear_engine.sv  Clear slots, region maps and zero-write walk
// ============================================================================

module epm_clear_engine
  import epm_pkg::*;
  import epm_decode_pkg::*;
#(
    parameter int CLEAR_REGIONS = REGIONS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot control from the command sequencer
    input  epm_slot_cmd_t                    i_start,
    input  logic                             i_reserve_valid,
    input  epm_slot_t                        i_reserve_slot,
    input  logic                             i_stop_valid,
    input  epm_slot_t                        i_stop_slot,
    output logic           [CLEAR_SLOTS-1:0] o_slot_free,
    output logic           [CLEAR_SLOTS-1:0] o_slot_quiet,
    output logic                             o_finish_valid,
    output epm_extent_id_t                   o_finish_extent,

    // Slots and their maps
    output logic            [CLEAR_SLOTS-1:0] o_clear_active,
    output epm_extent_id_t  [CLEAR_SLOTS-1:0] o_clear_extent,
    output epm_clear_map_t  [CLEAR_SLOTS-1:0] o_clear_map,
    output epm_region_evt_t                   o_clear_done,

    // Zero writes into admission
    output logic         o_clr_valid,
    output epm_dec_req_t o_clr_req,
    output logic         o_clr_demand,
    input  logic         i_clr_ready,
    input  logic         i_clr_admitted,

    // Demand clear from a held write
    input epm_region_evt_t i_demand
);

  // ---- Parameter checks ----
  if ((CLEAR_REGIONS < 1) || (CLEAR_REGIONS > REGIONS)) begin : g_bad_regions
    $error("epm_clear_engine: CLEAR_REGIONS must be 1 to REGIONS");
  end

  localparam int LINES_PER_REGION = 1 << REGION_LINE_W;
  localparam int WALK_W = REGION_W + 1;

  // Zero writes between the engine and their admission reports. Sized well
  // above the QoS clear queue and pipeline, so a full-rate walk never waits.
  localparam int CLEAR_INFLIGHT = 16;
  localparam int INFLIGHT_W = $clog2(CLEAR_INFLIGHT + 1);
  localparam int WRITE_W = $bits(epm_clear_write_t);
  localparam logic [WALK_W-1:0] WALK_END = WALK_W'(CLEAR_REGIONS);
  localparam logic [REGION_LINE_W-1:0] LAST_LINE = REGION_LINE_W'(LINES_PER_REGION - 1);

  // ---- Slot registers ----
  epm_slot_state_e [CLEAR_SLOTS-1:0]                 slot_state_r;
  epm_extent_id_t  [CLEAR_SLOTS-1:0]                 slot_extent_r;
  epm_clear_map_t  [CLEAR_SLOTS-1:0]                 map_r;
  logic            [CLEAR_SLOTS-1:0][    WALK_W-1:0] next_region_r;
  logic            [CLEAR_SLOTS-1:0][    WALK_W-1:0] cleared_r;
  logic            [CLEAR_SLOTS-1:0][INFLIGHT_W-1:0] inflight_r;
  logic            [CLEAR_SLOTS-1:0]                 recent_valid_r;
  logic            [CLEAR_SLOTS-1:0][  REGION_W-1:0] recent_region_r;

  logic            [CLEAR_SLOTS-1:0]                 slot_active;
  logic            [CLEAR_SLOTS-1:0]                 slot_start;
  logic            [CLEAR_SLOTS-1:0]                 slot_reserve;
  logic            [CLEAR_SLOTS-1:0]                 slot_stop;
  logic            [CLEAR_SLOTS-1:0]                 slot_kill;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot_flags
    assign slot_active[slot] = (slot_state_r[slot] == SLOT_ACTIVE);
    assign slot_start[slot] = i_start.valid && (i_start.slot == epm_slot_t'(slot));
    assign slot_reserve[slot] = i_reserve_valid && (i_reserve_slot == epm_slot_t'(slot));
    assign slot_stop[slot] = i_stop_valid && (i_stop_slot == epm_slot_t'(slot));
    assign slot_kill[slot] = slot_reserve[slot] || slot_stop[slot];
  end

  // ---- Writes awaiting admission ----
  // Admission reports arrive in request order, so the head of this FIFO names
  // the write each report belongs to.
  logic                              load;
  epm_clear_write_t                  load_write;
  logic                              inflight_full;
  logic                              unused_inflight_empty;
  logic             [   WRITE_W-1:0] head_bits;
  epm_clear_write_t                  head;
  logic             [INFLIGHT_W-1:0] inflight_count;

  epm_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(CLEAR_INFLIGHT)
  ) u_inflight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (load),
      .i_data (load_write),
      .o_full (inflight_full),
      .i_pop  (i_clr_admitted),
      .o_data (head_bits),
      .o_empty(unused_inflight_empty),
      .o_count(inflight_count)
  );

  assign head = head_bits;

  // ---- Region completion ----
  logic [CLEAR_SLOTS-1:0] region_set;
  logic [CLEAR_SLOTS-1:0] slot_finish;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_complete
    assign region_set[slot]  = i_clr_admitted && head.last &&
        (head.slot == epm_slot_t'(slot)) && slot_active[slot];
    assign slot_finish[slot] = region_set[slot] && (cleared_r[slot] == WALK_END - 1'b1);
  end

  assign o_finish_valid  = |slot_finish;
  assign o_finish_extent = slot_extent_r[head.slot];

  // ---- Demand intake ----
  // A demand stays raised until it is answered, so only a new extent and
  // region, or a rise after a gap, is taken. It is resolved in the cycle it
  // arrives, and one that must wait for the demand walk is held in pend_r.
  epm_region_evt_t demand_seen_r;
  epm_region_evt_t pend_r;
  epm_region_evt_t reply_r;
  logic            demand_new;
  epm_region_evt_t current;

  assign demand_new = i_demand.valid && !(demand_seen_r.valid &&
      (demand_seen_r.extent == i_demand.extent) && (demand_seen_r.region == i_demand.region));
  assign current = demand_new ? i_demand : pend_r;

  // ---- Demand resolution ----
  epm_clear_cursor_t                   background_r;
  epm_clear_cursor_t                   demanded_r;
  logic              [CLEAR_SLOTS-1:0] pend_match;
  logic              [CLEAR_SLOTS-1:0] unused_pend_grant;
  epm_slot_t                           pend_slot;
  logic                                pend_in_slot;
  logic                                pend_cleared;
  logic                                pend_outside;
  logic                                pend_walked;
  logic                                pend_in_background;
  logic                                pend_in_demanded;
  logic                                pend_recent;
  logic                                pend_reply;
  logic                                reply_go;
  logic                                mark_background;
  logic                                demanded_start;
  logic                                pend_wait;
  logic                                done_busy;

  // ---- Map reads ----
  // Every slot reads its own map before the slot is chosen, so no read
  // indexes all four maps at once.
  logic              [CLEAR_SLOTS-1:0] pend_bit;
  logic              [CLEAR_SLOTS-1:0] walk_bit;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_map_read
    assign pend_bit[slot] = map_r[slot][current.region];
    assign walk_bit[slot] = map_r[slot][next_region_r[slot][REGION_W-1:0]];
  end

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_pend_match
    assign pend_match[slot] = slot_active[slot] && (slot_extent_r[slot] == current.extent);
  end

  epm_pick_first #(
      .N(CLEAR_SLOTS)
  ) u_pick_pend (
      .i_req  (pend_match),
      .o_grant(unused_pend_grant),
      .o_index(pend_slot),
      .o_valid(pend_in_slot)
  );

  // Active slots clear distinct extents, so at most one slot matches and each
  // test is an OR over the slots rather than a read through pend_slot.
  logic [CLEAR_SLOTS-1:0] slot_walked;
  logic [CLEAR_SLOTS-1:0] slot_recent;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_pend_tests
    assign slot_walked[slot] = ({1'b0, current.region} < next_region_r[slot]);
    assign slot_recent[slot] = recent_valid_r[slot] && (recent_region_r[slot] == current.region);
  end

  assign pend_cleared = |(pend_match & pend_bit);
  assign pend_outside = ({1'b0, current.region} >= WALK_END);
  assign pend_walked = |(pend_match & slot_walked);
  assign pend_in_background = background_r.busy && pend_match[background_r.slot] &&
      (background_r.region == current.region);
  assign pend_in_demanded   = demanded_r.busy && pend_match[demanded_r.slot] &&
      (demanded_r.region == current.region);
  assign pend_recent = |(pend_match & slot_recent);
  assign pend_reply = !pend_in_slot || pend_cleared || pend_outside;

  assign reply_go = current.valid && pend_reply;
  assign mark_background = current.valid && !pend_reply && pend_in_background;
  assign pend_wait       = current.valid && !pend_reply && !pend_in_background &&
      (pend_walked || pend_in_demanded || pend_recent);
  assign demanded_start  = current.valid && !pend_reply && !pend_in_background &&
      !pend_walked && !pend_in_demanded && !pend_recent && !demanded_r.busy;

  // A reply that meets a region completion or an earlier reply waits in
  // reply_r, because both use the single done event. A newer reply replaces
  // it, since the QoS unit only moves on once the older demand is settled.
  assign done_busy = (region_set != '0) || reply_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_seen_r <= '0;
      pend_r        <= '0;
      reply_r       <= '0;
    end else begin
      demand_seen_r <= i_demand;

      pend_r <= current;
      if (reply_go || mark_background || pend_wait || demanded_start) begin
        pend_r.valid <= 1'b0;
      end

      if (reply_go && done_busy) begin
        reply_r <= current;
      end else if (region_set == '0) begin
        reply_r.valid <= 1'b0;
      end
    end
  end

  // ---- Background walk ----
  // The walk stays on one slot, in region order, until that slot has no
  // region left to start. The next region is picked in the cycle that sends
  // the last write of the current one. A region already finished by a demand
  // costs one cycle to pass.
  logic      [CLEAR_SLOTS-1:0] walk_eligible;
  logic      [CLEAR_SLOTS-1:0] unused_walk_grant;
  epm_slot_t                   first_slot;
  logic                        walk_valid;
  logic                        walk_keep;
  epm_slot_t                   walk_slot;
  logic      [   REGION_W-1:0] walk_region;
  logic                        walk_skip;
  logic                        walk_step;
  logic                        walk_ending;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_walk_eligible
    assign walk_eligible[slot] = slot_active[slot] && (next_region_r[slot] < WALK_END);
  end

  epm_pick_first #(
      .N(CLEAR_SLOTS)
  ) u_pick_walk (
      .i_req  (walk_eligible),
      .o_grant(unused_walk_grant),
      .o_index(first_slot),
      .o_valid(walk_valid)
  );

  assign walk_keep = walk_eligible[background_r.slot];
  assign walk_slot = walk_keep ? background_r.slot : first_slot;
  assign walk_region = next_region_r[walk_slot][REGION_W-1:0];
  assign walk_skip   = walk_bit[walk_slot] ||
      (recent_valid_r[walk_slot] && (recent_region_r[walk_slot] == walk_region)) ||
      (demanded_r.busy && (demanded_r.slot == walk_slot) && (demanded_r.region == walk_region));
  assign walk_step = (!background_r.busy || walk_ending) && walk_valid && !demanded_start;

  // ---- Request register ----
  logic                             out_valid_r;
  epm_dec_req_t                     out_req_r;
  logic                             out_demand_r;
  logic                             use_demanded;
  epm_clear_cursor_t                cursor;
  logic              [ DLINE_W-1:0] cursor_line;
  logic              [    SC_W-1:0] cursor_sc;
  epm_dram_addr_t                   cursor_dram;
  logic              [REGION_W-1:0] unused_cursor_region;
  logic                             cursor_last;

  assign use_demanded      = demanded_r.busy;
  assign cursor            = use_demanded ? demanded_r : background_r;
  assign cursor_last       = (cursor.line == LAST_LINE);
  assign cursor_line       = {slot_extent_r[cursor.slot], cursor.region, cursor.line};
  assign load              = cursor.busy && (!out_valid_r || i_clr_ready) && !inflight_full;

  assign walk_ending       = load && !use_demanded && cursor_last;

  assign load_write.slot   = cursor.slot;
  assign load_write.region = cursor.region;
  assign load_write.last   = cursor_last;

  epm_dram_map u_map (
      .i_line  (cursor_line),
      .o_sc    (cursor_sc),
      .o_dram  (cursor_dram),
      .o_region(unused_cursor_region)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_demand_r <= 1'b0;
    end else if (load) begin
      out_valid_r  <= 1'b1;
      out_demand_r <= cursor.demand;
    end else if (i_clr_ready) begin
      out_valid_r  <= 1'b0;
      out_demand_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_req_r.source     <= SRC_CLEAR;
      out_req_r.is_write   <= 1'b1;
      out_req_r.cls        <= CLASS_BW;
      out_req_r.lane       <= '0;
      out_req_r.host       <= '0;
      out_req_r.tag        <= '0;
      out_req_r.sc         <= cursor_sc;
      out_req_r.dram       <= cursor_dram;
      out_req_r.extent     <= slot_extent_r[cursor.slot];
      out_req_r.region     <= cursor.region;
      out_req_r.uncleared  <= 1'b0;
      out_req_r.same_line  <= 1'b0;
      out_req_r.stale      <= 1'b0;
      out_req_r.haddr_high <= '0;
    end
  end

  assign o_clr_valid  = out_valid_r;
  assign o_clr_req    = out_req_r;
  assign o_clr_demand = out_demand_r;

  // ---- Cursors ----
  epm_clear_cursor_t background_nxt;
  epm_clear_cursor_t demanded_nxt;

  always_comb begin
    background_nxt = background_r;
    demanded_nxt   = demanded_r;

    if (load && use_demanded) begin
      demanded_nxt.line = demanded_r.line + 1'b1;
      demanded_nxt.busy = !cursor_last;
    end
    if (load && !use_demanded) begin
      background_nxt.line = background_r.line + 1'b1;
      background_nxt.busy = !cursor_last;
    end

    if (demanded_start) begin
      demanded_nxt.busy   = 1'b1;
      demanded_nxt.slot   = pend_slot;
      demanded_nxt.region = current.region;
      demanded_nxt.line   = '0;
      demanded_nxt.demand = 1'b1;
    end

    // A demand on the region being walked marks its remaining writes
    if (mark_background) begin
      background_nxt.demand = 1'b1;
    end
    if (walk_step) begin
      background_nxt.slot = walk_slot;
    end
    if (walk_step && !walk_skip) begin
      background_nxt.busy   = 1'b1;
      background_nxt.region = walk_region;
      background_nxt.line   = '0;
      background_nxt.demand = 1'b0;
    end

    if (slot_kill[demanded_nxt.slot]) begin
      demanded_nxt.busy = 1'b0;
    end
    if (slot_kill[background_nxt.slot]) begin
      background_nxt.busy = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      background_r <= '0;
      demanded_r   <= '0;
    end else begin
      background_r <= background_nxt;
      demanded_r   <= demanded_nxt;
    end
  end

  // ---- Slot updates ----
  logic [CLEAR_SLOTS-1:0] load_slot;
  logic [CLEAR_SLOTS-1:0] pop_slot;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot
    assign load_slot[slot] = load && (cursor.slot == epm_slot_t'(slot));
    assign pop_slot[slot]  = i_clr_admitted && (head.slot == epm_slot_t'(slot));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_state_r[slot]    <= SLOT_FREE;
        slot_extent_r[slot]   <= '0;
        next_region_r[slot]   <= '0;
        cleared_r[slot]       <= '0;
        inflight_r[slot]      <= '0;
        recent_valid_r[slot]  <= 1'b0;
        recent_region_r[slot] <= '0;
      end else begin
        if (slot_start[slot]) begin
          slot_state_r[slot]  <= SLOT_ACTIVE;
          slot_extent_r[slot] <= i_start.extent;
        end else if (slot_reserve[slot]) begin
          slot_state_r[slot] <= SLOT_RESERVED;
        end else if (slot_stop[slot] || slot_finish[slot]) begin
          slot_state_r[slot] <= SLOT_FREE;
        end

        if (slot_start[slot]) begin
          next_region_r[slot] <= '0;
        end else if (walk_step && (walk_slot == epm_slot_t'(slot))) begin
          next_region_r[slot] <= next_region_r[slot] + 1'b1;
        end

        if (slot_start[slot]) begin
          cleared_r[slot] <= '0;
        end else if (region_set[slot]) begin
          cleared_r[slot] <= cleared_r[slot] + 1'b1;
        end

        if (load_slot[slot] && !pop_slot[slot]) begin
          inflight_r[slot] <= inflight_r[slot] + 1'b1;
        end else if (pop_slot[slot] && !load_slot[slot]) begin
          inflight_r[slot] <= inflight_r[slot] - 1'b1;
        end

        if (slot_start[slot]) begin
          recent_valid_r[slot] <= 1'b0;
        end else if (load_slot[slot] && use_demanded && cursor_last) begin
          recent_valid_r[slot]  <= 1'b1;
          recent_region_r[slot] <= demanded_r.region;
        end
      end
    end

    // Cleared on every start, so a new clear begins with an empty map
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        map_r[slot] <= '0;
      end else if (slot_start[slot]) begin
        map_r[slot] <= '0;
      end else if (region_set[slot]) begin
        map_r[slot][head.region] <= 1'b1;
      end
    end

    assign o_slot_free[slot]  = (slot_state_r[slot] == SLOT_FREE) && (inflight_r[slot] == '0);
    assign o_slot_quiet[slot] = (inflight_r[slot] == '0);
  end

  // ---- Done events ----
  epm_region_evt_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else if (region_set != '0) begin
      done_r.valid  <= 1'b1;
      done_r.extent <= slot_extent_r[head.slot];
      done_r.region <= head.region;
    end else if (reply_r.valid) begin
      done_r <= reply_r;
    end else if (reply_go) begin
      done_r <= current;
    end else begin
      done_r.valid <= 1'b0;
    end
  end

  assign o_clear_active = slot_active;
  assign o_clear_extent = slot_extent_r;
  assign o_clear_map    = map_r;
  assign o_clear_done   = done_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic [INFLIGHT_W+SLOT_W-1:0] inflight_sum;

  always_comb begin
    inflight_sum = '0;
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      inflight_sum = inflight_sum + (INFLIGHT_W + SLOT_W)'(inflight_r[slot]);
    end
  end

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clr_valid && !i_clr_ready |=> o_clr_valid && $stable(
      o_clr_req
  ) && $stable(
      o_clr_demand
  ))
  else $error("epm_clear_engine: zero write changed before it was taken");

  a_admitted_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clr_admitted |-> inflight_count != '0)
  else $error("epm_clear_engine: admission report without a zero write in flight");

  a_inflight_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inflight_sum == (INFLIGHT_W + SLOT_W)'(inflight_count))
  else $error("epm_clear_engine: per-slot in-flight counts do not match the FIFO");

  a_one_slot_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_start.valid, i_reserve_valid, i_stop_valid}
  ))
  else $error("epm_clear_engine: two slot commands in one cycle");

  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start.valid |-> o_slot_quiet[i_start.slot] && !slot_active[i_start.slot])
  else $error("epm_clear_engine: clear started on a busy slot");

  a_cursor_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!background_r.busy || slot_active[background_r.slot]) &&
      (!demanded_r.busy || slot_active[demanded_r.slot]))
  else $error("epm_clear_engine: walk on a slot that is not clearing");

  a_two_cursors_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    background_r.busy && demanded_r.busy |->
      (background_r.slot != demanded_r.slot) || (background_r.region != demanded_r.region))
  else $error("epm_clear_engine: demand and background walk one region");

  a_pend_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_match))
  else $error("epm_clear_engine: demand matches two slots");

  a_walk_region_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_step && !walk_skip |-> !map_r[walk_slot][walk_region])
  else $error("epm_clear_engine: walk started on a cleared region");

  a_finish_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_finish_valid |-> inflight_r[head.slot] == INFLIGHT_W'(1))
  else $error("epm_clear_engine: slot finished with zero writes in flight");

  a_done_pulse_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_clr_valid, o_clear_done.valid, o_clear_active, o_finish_valid}
  ))
  else $error("epm_clear_engine: control output unknown");

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot_checks
    a_bit_set_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      region_set[slot] |-> !map_r[slot][head.region])
    else $error("epm_clear_engine: region of slot %0d cleared twice", slot);

    // A map bit only rises while its slot clears, and a new clear starts empty
    a_map_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_active[slot] && !slot_start[slot] |=> (($past(
        map_r[slot]
    ) & ~map_r[slot]) == '0))
    else $error("epm_clear_engine: map bit of slot %0d fell", slot);

    a_map_starts_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_start[slot] |=> map_r[slot] == '0)
    else $error("epm_clear_engine: slot %0d started with a map bit set", slot);

    a_cleared_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cleared_r[slot] <= WALK_END)
    else $error("epm_clear_engine: slot %0d cleared more regions than it has", slot);

    for (genvar other = slot + 1; other < CLEAR_SLOTS; other++) begin : g_pair
      a_one_slot_per_extent :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_active[slot] && slot_active[other] |-> slot_extent_r[slot] != slot_extent_r[other])
      else $error("epm_clear_engine: slots %0d and %0d clear one extent", slot, other);
    end
  end
`endif

endmodule
