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
    output logic                              o_map_set,
    output epm_slot_t                         o_map_set_slot,
    output logic            [   REGION_W-1:0] o_map_set_region,

    // Zero writes into admission
    output logic         o_clr_valid,
    output epm_dec_req_t o_clr_req,
    output logic         o_clr_demand,
    output logic         o_clr_demand_busy,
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
  localparam logic [REGION_LINE_W-1:0] LAST_COUNT = REGION_LINE_W'(LINES_PER_REGION - 1);

  // Demanded regions cleared together
  localparam int DEMAND_WALKS = 4;
  localparam int DEMAND_W = $clog2(DEMAND_WALKS);

  // ---- Slot registers ----
  epm_slot_state_e [CLEAR_SLOTS-1:0]                 slot_state_r;
  epm_extent_id_t  [CLEAR_SLOTS-1:0]                 slot_extent_r;
  epm_clear_map_t  [CLEAR_SLOTS-1:0]                 map_r;
  logic            [CLEAR_SLOTS-1:0][    WALK_W-1:0] next_region_r;
  logic            [CLEAR_SLOTS-1:0][    WALK_W-1:0] cleared_r;
  logic            [CLEAR_SLOTS-1:0]                 last_region_r;
  logic            [CLEAR_SLOTS-1:0][INFLIGHT_W-1:0] inflight_r;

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

  // ---- Admission report ----
  // The report is registered and takes effect one cycle after the admission.
  // Unregistered, it reached the update port through the finish and the
  // command sequencer in one cycle.
  logic admitted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted_r <= 1'b0;
    end else begin
      admitted_r <= i_clr_admitted;
    end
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
      .i_pop  (admitted_r),
      .o_data (head_bits),
      .o_empty(unused_inflight_empty),
      .o_count(inflight_count)
  );

  assign head = head_bits;

  // ---- Region completion ----
  logic [CLEAR_SLOTS-1:0] region_set;
  logic [CLEAR_SLOTS-1:0] slot_finish;

  // The count compare is registered (last_region_r), because the report
  // reaches the update port through the finish in the same cycle.
  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_complete
    assign region_set[slot]  = admitted_r && head.last &&
        (head.slot == epm_slot_t'(slot)) && slot_active[slot];
    assign slot_finish[slot] = region_set[slot] && last_region_r[slot];
  end

  assign o_finish_valid  = |slot_finish;
  assign o_finish_extent = slot_extent_r[head.slot];

  // ---- Demand intake ----
  // The demand is registered on arrival, so that the demand port does not
  // reach the walk registers in one cycle, and is resolved in the next cycle
  // against the walks and maps of that cycle. A demand stays raised until it
  // is answered, so only a new extent and region, or a rise after a gap, is
  // taken. One that finds every demand walk busy is held in pend_r until a
  // walk is free or the next demand replaces it.
  epm_region_evt_t demand_r;
  logic            demand_new_r;
  epm_region_evt_t pend_r;
  epm_region_evt_t reply_r;
  epm_region_evt_t done_r;
  epm_region_evt_t current;
  logic            demand_arrives;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_r     <= '0;
      demand_new_r <= 1'b0;
    end else begin
      demand_r     <= i_demand;
      demand_new_r <= demand_arrives;
    end
  end

  assign current = demand_new_r ? demand_r : pend_r;

  // ---- Map reads ----
  // The map bits of a demand are read in its arrival cycle and travel with
  // it, and the background walk reads the bit of the region it goes to next.
  // Both share one read of every map, the demand first, and both are
  // write-first, so a region completion or a slot start in the read's cycle
  // is forwarded into the read register.
  logic [   REGION_W-1:0] read_region;
  logic [CLEAR_SLOTS-1:0] read_bits;
  logic [   REGION_W-1:0] walk_region;
  logic [CLEAR_SLOTS-1:0] demand_bits;
  logic [CLEAR_SLOTS-1:0] demand_bits_r;
  logic [CLEAR_SLOTS-1:0] pend_bits_r;
  logic [CLEAR_SLOTS-1:0] current_bits;
  logic [CLEAR_SLOTS-1:0] current_bits_fwd;

  function automatic logic forward_bit(logic bit_in, logic set, logic start, logic same_region);
    return (bit_in || (set && same_region)) && !start;
  endfunction

  assign demand_arrives = i_demand.valid && !(demand_r.valid &&
      (demand_r.extent == i_demand.extent) && (demand_r.region == i_demand.region));
  assign read_region = demand_arrives ? i_demand.region : walk_region;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_demand_read
    assign read_bits[slot] = map_r[slot][read_region];
    assign demand_bits[slot] = forward_bit(
        read_bits[slot], region_set[slot], slot_start[slot], head.region == i_demand.region
    );
    assign current_bits_fwd[slot] = forward_bit(
        current_bits[slot], region_set[slot], slot_start[slot], head.region == current.region
    );
  end

  assign current_bits = demand_new_r ? demand_bits_r : pend_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_bits_r <= '0;
      pend_bits_r   <= '0;
    end else begin
      demand_bits_r <= demand_bits;
      pend_bits_r   <= current_bits_fwd;
    end
  end

  // ---- Demand resolution ----
  epm_clear_cursor_t                    background_r;
  epm_clear_cursor_t [DEMAND_WALKS-1:0] demanded_r;
  logic              [DEMAND_WALKS-1:0] settling_r;
  logic              [DEMAND_WALKS-1:0] demand_busy;
  logic              [DEMAND_WALKS-1:0] demand_held;
  logic              [DEMAND_WALKS-1:0] demand_same;
  logic              [DEMAND_WALKS-1:0] unused_free_grant;
  logic              [    DEMAND_W-1:0] free_walk;
  logic                                 free_valid;
  logic              [ CLEAR_SLOTS-1:0] pend_match;
  logic              [ CLEAR_SLOTS-1:0] unused_pend_grant;
  epm_slot_t                            pend_slot;
  logic                                 pend_in_slot;
  logic                                 pend_cleared;
  logic                                 pend_outside;
  logic                                 pend_walked;
  logic                                 pend_in_background;
  logic                                 pend_in_demanded;
  logic                                 pend_reply;
  logic                                 pend_answer;
  logic                                 done_echo;
  logic                                 reply_go;
  logic                                 demanded_start;
  logic                                 pend_wait;
  logic                                 done_busy;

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

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_pend_tests
    assign slot_walked[slot] = ({1'b0, current.region} < next_region_r[slot]);
  end

  assign pend_cleared = |(pend_match & current_bits);
  assign pend_outside = ({1'b0, current.region} >= WALK_END);
  assign pend_walked = |(pend_match & slot_walked);
  assign pend_in_background = background_r.busy && pend_match[background_r.slot] &&
      (current.region == background_r.region);

  // A demand walk holds its region until the last write has been admitted
  for (genvar walk = 0; walk < DEMAND_WALKS; walk++) begin : g_demand_tests
    assign demand_busy[walk] = demanded_r[walk].busy;
    assign demand_held[walk] = demanded_r[walk].busy || settling_r[walk];
    assign demand_same[walk] = demand_held[walk] && pend_match[demanded_r[walk].slot] &&
        (demanded_r[walk].region == current.region);
  end

  assign pend_in_demanded = |demand_same;

  epm_pick_first #(
      .N(DEMAND_WALKS)
  ) u_pick_free (
      .i_req  (~demand_held),
      .o_grant(unused_free_grant),
      .o_index(free_walk),
      .o_valid(free_valid)
  );

  assign pend_reply = !pend_in_slot || pend_cleared || pend_outside;

  // A demand for the region of this cycle's done event is answered by that
  // event and sends no second one. This happens when the region completes in
  // the cycle its demand is registered.
  assign pend_answer = current.valid && pend_reply;
  assign done_echo = done_r.valid && (done_r.extent == current.extent) &&
      (done_r.region == current.region);
  assign reply_go = pend_answer && !done_echo;
  assign pend_wait = current.valid && !pend_reply && !pend_in_background &&
      (pend_walked || pend_in_demanded);
  assign demanded_start = current.valid && !pend_reply && free_valid &&
      (pend_in_background || !(pend_walked || pend_in_demanded));

  // A reply that meets a region completion or an earlier reply waits in
  // reply_r, because both use the single done event. A newer reply replaces
  // it, and the QoS unit raises the older demand again on its park's next turn.
  assign done_busy = (region_set != '0) || reply_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r  <= '0;
      reply_r <= '0;
    end else begin
      pend_r <= current;
      if (pend_answer || pend_wait || demanded_start) begin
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
  // The walk stays on one slot until that slot has no region left to start,
  // and takes its regions one at a time in ascending order. A region that is
  // cleared or held by a demand walk is passed over, which costs a cycle. The
  // next region starts in the cycle that sends the last write of the current
  // one, once the map read of that region has returned.
  logic      [CLEAR_SLOTS-1:0] walk_eligible;
  logic      [CLEAR_SLOTS-1:0] unused_walk_grant;
  epm_slot_t                   first_slot;
  logic                        walk_valid;
  logic                        walk_keep;
  epm_slot_t                   walk_slot;
  logic                        walk_held;
  logic                        walk_read;
  logic                        walk_step;
  logic                        walk_start;
  logic                        walk_ending;
  logic                        next_bit;
  epm_slot_t                   next_slot_r;
  logic      [   REGION_W-1:0] next_region_read_r;
  logic                        next_bit_r;
  logic                        next_read_r;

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

  assign walk_keep   = walk_eligible[background_r.slot];
  assign walk_slot   = walk_keep ? background_r.slot : first_slot;
  assign walk_region = next_region_r[walk_slot][REGION_W-1:0];

  always_comb begin
    walk_held = 1'b0;
    for (int walk = 0; walk < DEMAND_WALKS; walk++) begin
      if (demand_held[walk] && (demanded_r[walk].slot == walk_slot) &&
          (demanded_r[walk].region == walk_region)) begin
        walk_held = 1'b1;
      end
    end
  end

  assign next_bit = forward_bit(
      read_bits[walk_slot], region_set[walk_slot], slot_start[walk_slot], head.region == walk_region
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_read_r        <= 1'b0;
      next_slot_r        <= '0;
      next_region_read_r <= '0;
      next_bit_r         <= 1'b0;
    end else begin
      next_read_r        <= walk_valid && !demand_arrives;
      next_slot_r        <= walk_slot;
      next_region_read_r <= walk_region;
      next_bit_r         <= next_bit;
    end
  end

  // A region completion in the step cycle belongs to a region that a demand
  // walk still holds, so walk_held covers it.
  assign walk_read = next_read_r && (next_slot_r == walk_slot) &&
      (next_region_read_r == walk_region);
  assign walk_step = (!background_r.busy || walk_ending) && walk_valid && walk_read &&
      !demanded_start;
  assign walk_start = walk_step && !next_bit_r && !walk_held;

  // ---- Request register ----
  logic                               out_valid_r;
  epm_dec_req_t                       out_req_r;
  logic                               out_demand_r;
  logic                               load_background;
  logic                               cursor_busy;
  epm_slot_t                          cursor_slot;
  logic           [     REGION_W-1:0] cursor_region;
  logic           [REGION_LINE_W-1:0] cursor_count;
  logic           [      DLINE_W-1:0] cursor_line;
  logic           [         SC_W-1:0] cursor_sc;
  epm_dram_addr_t                     cursor_dram;
  logic           [     REGION_W-1:0] unused_cursor_region;
  logic                               cursor_last;

  // Demand walks take turns, one write each
  logic           [ DEMAND_WALKS-1:0] unused_turn_grant;
  logic           [     DEMAND_W-1:0] turn;
  logic                               use_demanded;

  epm_rr_arb #(
      .N(DEMAND_WALKS)
  ) u_turn (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (demand_busy),
      .i_advance    (load),
      .o_grant      (unused_turn_grant),
      .o_grant_index(turn),
      .o_grant_valid(use_demanded)
  );

  assign cursor_busy = use_demanded || background_r.busy;
  assign cursor_slot = use_demanded ? demanded_r[turn].slot : background_r.slot;
  assign cursor_region = use_demanded ? demanded_r[turn].region : background_r.region;
  assign cursor_count = use_demanded ? demanded_r[turn].count : background_r.count;
  assign cursor_last = (cursor_count == LAST_COUNT);
  assign cursor_line = {slot_extent_r[cursor_slot], cursor_region, epm_clear_line(cursor_count)};

  // The background walk waits in the cycle a demand starts, so that the
  // position a demand takes over is not moved under it.
  assign load = cursor_busy && (!out_valid_r || i_clr_ready) && !inflight_full && !demanded_start;
  assign load_background = load && !use_demanded;

  assign load_write.slot = cursor_slot;
  assign load_write.region = cursor_region;
  assign load_write.last = cursor_last;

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
      out_demand_r <= use_demanded;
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
      out_req_r.extent     <= slot_extent_r[cursor_slot];
      out_req_r.region     <= cursor_region;
      out_req_r.uncleared  <= 1'b0;
      out_req_r.same_line  <= 1'b0;
      out_req_r.stale      <= 1'b0;
      out_req_r.haddr_high <= '0;
    end
  end

  assign o_clr_valid  = out_valid_r;
  assign o_clr_req    = out_req_r;
  assign o_clr_demand = out_demand_r;

  // Zero writes are admitted in order, so a demand walk's writes queue behind
  // background writes already sent, which may wait for idle capacity without
  // end. The QoS unit lifts the whole clear queue while a demand walk holds a
  // region, until that region's last write has been admitted.
  // A stopped slot's zero writes already handed over must be admitted before
  // its Release or Reassign can flip the epoch. On idle capacity alone they
  // can wait without end under a steady host stream, so they lift the queue
  // like a demand walk until the last of them is admitted.
  logic                   demand_busy_r;
  logic [CLEAR_SLOTS-1:0] slot_stopping;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_stopping
    assign slot_stopping[slot] = !slot_active[slot] && (inflight_r[slot] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_busy_r <= 1'b0;
    end else begin
      demand_busy_r <= |demand_held || |slot_stopping;
    end
  end

  assign o_clr_demand_busy = demand_busy_r;

  assign walk_ending = load_background && cursor_last;

  // ---- Cursors ----
  epm_clear_cursor_t                    background_nxt;
  epm_clear_cursor_t [DEMAND_WALKS-1:0] demanded_nxt;
  logic              [DEMAND_WALKS-1:0] settling_nxt;

  always_comb begin
    background_nxt = background_r;
    demanded_nxt   = demanded_r;
    settling_nxt   = settling_r;

    for (int walk = 0; walk < DEMAND_WALKS; walk++) begin
      if (load && use_demanded && (turn == DEMAND_W'(walk))) begin
        demanded_nxt[walk].count = demanded_r[walk].count + 1'b1;
        demanded_nxt[walk].busy  = !cursor_last;
        settling_nxt[walk]       = cursor_last;
      end
      if (settling_r[walk] && region_set[demanded_r[walk].slot] &&
          (head.region == demanded_r[walk].region)) begin
        settling_nxt[walk] = 1'b0;
      end

      // A demand for the background walk's region goes on from its next write
      if (demanded_start && (free_walk == DEMAND_W'(walk))) begin
        demanded_nxt[walk].busy   = 1'b1;
        demanded_nxt[walk].slot   = pend_slot;
        demanded_nxt[walk].region = current.region;
        demanded_nxt[walk].count  = pend_in_background ? background_r.count : '0;
      end

      if (slot_kill[demanded_nxt[walk].slot]) begin
        demanded_nxt[walk].busy = 1'b0;
        settling_nxt[walk]      = 1'b0;
      end
    end

    // Background position
    if (load_background) begin
      background_nxt.count = background_r.count + 1'b1;
      background_nxt.busy  = !cursor_last;
    end
    if (demanded_start && pend_in_background) begin
      background_nxt.busy = 1'b0;
    end

    // Next region
    if (walk_start) begin
      background_nxt.busy   = 1'b1;
      background_nxt.slot   = walk_slot;
      background_nxt.region = walk_region;
      background_nxt.count  = '0;
    end

    if (slot_kill[background_nxt.slot]) begin
      background_nxt.busy = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      background_r <= '0;
      demanded_r   <= '0;
      settling_r   <= '0;
    end else begin
      background_r <= background_nxt;
      demanded_r   <= demanded_nxt;
      settling_r   <= settling_nxt;
    end
  end

  // ---- Slot updates ----
  logic [CLEAR_SLOTS-1:0] load_slot;
  logic [CLEAR_SLOTS-1:0] pop_slot;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot
    assign load_slot[slot] = load && (cursor_slot == epm_slot_t'(slot));
    assign pop_slot[slot]  = admitted_r && (head.slot == epm_slot_t'(slot));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_state_r[slot]  <= SLOT_FREE;
        slot_extent_r[slot] <= '0;
        next_region_r[slot] <= '0;
        cleared_r[slot]     <= '0;
        last_region_r[slot] <= 1'b0;
        inflight_r[slot]    <= '0;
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
          cleared_r[slot]     <= '0;
          last_region_r[slot] <= (WALK_END == WALK_W'(1));
        end else if (region_set[slot]) begin
          cleared_r[slot]     <= cleared_r[slot] + 1'b1;
          last_region_r[slot] <= (cleared_r[slot] + 1'b1 == WALK_END - 1'b1);
        end

        if (load_slot[slot] && !pop_slot[slot]) begin
          inflight_r[slot] <= inflight_r[slot] + 1'b1;
        end else if (pop_slot[slot] && !load_slot[slot]) begin
          inflight_r[slot] <= inflight_r[slot] - 1'b1;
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

  assign o_clear_active   = slot_active;
  assign o_clear_extent   = slot_extent_r;
  assign o_clear_map      = map_r;
  assign o_clear_done     = done_r;

  assign o_map_set        = |region_set;
  assign o_map_set_slot   = head.slot;
  assign o_map_set_region = head.region;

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

  // The registered report of the last cycle has not yet left the FIFO
  a_admitted_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clr_admitted |-> inflight_count > INFLIGHT_W'(admitted_r))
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
    !background_r.busy || slot_active[background_r.slot])
  else $error("epm_clear_engine: walk on a slot that is not clearing");

  for (genvar walk = 0; walk < DEMAND_WALKS; walk++) begin : g_walk_checks
    a_demand_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      demand_held[walk] |-> slot_active[demanded_r[walk].slot])
    else $error("epm_clear_engine: demand walk %0d on a slot that is not clearing", walk);

    a_two_cursors_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      background_r.busy && demand_held[walk] |->
        (background_r.slot != demanded_r[walk].slot) ||
        (background_r.region != demanded_r[walk].region))
    else $error("epm_clear_engine: demand walk %0d and the background walk share a region", walk);

    a_settling_one_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(settling_r[walk] && demand_busy[walk]))
    else $error("epm_clear_engine: demand walk %0d busy while settling", walk);

    for (genvar other = walk + 1; other < DEMAND_WALKS; other++) begin : g_walk_pair
      a_walks_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        demand_held[walk] && demand_held[other] |->
          (demanded_r[walk].slot != demanded_r[other].slot) ||
          (demanded_r[walk].region != demanded_r[other].region))
      else $error("epm_clear_engine: demand walks %0d and %0d share a region", walk, other);
    end
  end

  a_background_behind_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    background_r.busy |-> {1'b0, background_r.region} < next_region_r[background_r.slot])
  else $error("epm_clear_engine: background walk ahead of its slot position");

  a_pend_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_match))
  else $error("epm_clear_engine: demand matches two slots");

  // The region's last write comes from the walk, which then leaves it
  a_background_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    background_r.busy |-> !map_r[background_r.slot][background_r.region])
  else $error("epm_clear_engine: background walk holds a cleared region");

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

    a_last_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_region_r[slot] == (cleared_r[slot] == WALK_END - 1'b1))
    else $error("epm_clear_engine: slot %0d last-region flag disagrees with its count", slot);

    for (genvar other = slot + 1; other < CLEAR_SLOTS; other++) begin : g_pair
      a_one_slot_per_extent :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_active[slot] && slot_active[other] |-> slot_extent_r[slot] != slot_extent_r[other])
      else $error("epm_clear_engine: slots %0d and %0d clear one extent", slot, other);
    end
  end
`endif

endmodule
