// ============================================================================
// epm_extent_mgr.sv  Extent table, drain epochs and clear engine
// ============================================================================

module epm_extent_mgr
  import epm_pkg::*;
#(
    parameter int CLEAR_REGIONS = REGIONS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Firmware commands
    input  logic               i_cmd_valid,
    input  epm_extcmd_t        i_cmd,
    output epm_extcmd_status_t o_cmd_status,
    output logic               o_cmd_done,

    // Table to the decoders and admission, and its writes of this cycle
    output epm_extent_t     [EXTENTS-1:0] o_extents,
    output epm_ext_update_t               o_update,

    // Drain epochs
    output logic       o_epoch,
    input  logic [1:0] i_epoch_idle,
    output logic       o_release_pending,

    // Clear slots and their maps
    output logic            [CLEAR_SLOTS-1:0] o_clear_active,
    output epm_extent_id_t  [CLEAR_SLOTS-1:0] o_clear_extent,
    output epm_clear_map_t  [CLEAR_SLOTS-1:0] o_clear_map,
    output epm_region_evt_t                   o_clear_done,

    // Zero writes into admission
    input  logic         [15:0] i_clear_min_rate,
    output logic                o_clr_valid,
    output epm_dec_req_t        o_clr_req,
    output logic                o_clr_demand,
    output logic                o_clr_demand_busy,
    input  logic                i_clr_ready,
    input  logic                i_clr_admitted,

    // Demand clear from a held write
    input epm_region_evt_t i_demand,

    // Ownership query from the patrol walker, answered one cycle later
    input  epm_extent_id_t                i_query_extent,
    input  logic           [REGION_W-1:0] i_query_region,
    output epm_ext_state_e                o_query_state,
    output logic                          o_query_cleared
);

  import epm_decode_pkg::*;

  // Cycles after an epoch flip before the old epoch's idle flag is trusted.
  // Admission stamps and the tracker's idle flags each add a register.
  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = 2;

  // ---- Clear engine ----
  epm_slot_cmd_t                    slot_start;
  logic                             reserve_valid;
  epm_slot_t                        reserve_slot;
  logic                             stop_valid;
  epm_slot_t                        stop_slot;
  logic           [CLEAR_SLOTS-1:0] slot_free;
  logic           [CLEAR_SLOTS-1:0] slot_quiet;
  logic                             finish_valid;
  epm_extent_id_t                   finish_extent;
  logic                             map_set;
  epm_slot_t                        map_set_slot;
  logic           [   REGION_W-1:0] map_set_region;

  epm_clear_engine #(
      .CLEAR_REGIONS(CLEAR_REGIONS)
  ) u_clear (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (slot_start),
      .i_reserve_valid  (reserve_valid),
      .i_reserve_slot   (reserve_slot),
      .i_stop_valid     (stop_valid),
      .i_stop_slot      (stop_slot),
      .o_slot_free      (slot_free),
      .o_slot_quiet     (slot_quiet),
      .o_finish_valid   (finish_valid),
      .o_finish_extent  (finish_extent),
      .o_clear_active   (o_clear_active),
      .o_clear_extent   (o_clear_extent),
      .o_clear_map      (o_clear_map),
      .o_clear_done     (o_clear_done),
      .o_map_set        (map_set),
      .o_map_set_slot   (map_set_slot),
      .o_map_set_region (map_set_region),
      .o_clr_valid      (o_clr_valid),
      .o_clr_req        (o_clr_req),
      .o_clr_demand     (o_clr_demand),
      .o_clr_demand_busy(o_clr_demand_busy),
      .i_clr_ready      (i_clr_ready),
      .i_clr_admitted   (i_clr_admitted),
      .i_demand         (i_demand)
  );

  // The QoS unit enforces the minimum clear rate
  logic [15:0] unused_min_rate;
  assign unused_min_rate = i_clear_min_rate;

  // ---- Registers ----
  epm_extent_t    [    EXTENTS-1:0] extent_r;
  epm_extent_t    [    EXTENTS-1:0] extent_nxt;
  epm_cmd_state_e                   state_r;
  epm_cmd_state_e                   state_nxt;
  epm_extcmd_t                      cmd_r;
  epm_slot_t                        cmd_slot_r;
  epm_slot_t                        cmd_slot_nxt;
  logic                             wait_slot_r;
  logic                             wait_slot_nxt;
  logic           [   SETTLE_W-1:0] settle_r;
  logic           [   SETTLE_W-1:0] settle_nxt;
  logic                             epoch_r;
  logic                             epoch_nxt;
  logic                             pending_r;
  logic                             pending_nxt;
  logic                             busy_r;
  logic                             busy_nxt;
  epm_extres_e                      result_r;
  epm_extres_e                      result_nxt;
  logic                             done_r;
  logic                             done_nxt;

  // ---- Command checks ----
  epm_extent_t                      entry;
  logic                             entry_free;
  logic                             entry_owned;
  logic                             needs_clear;
  logic           [CLEAR_SLOTS-1:0] own_match;
  logic           [CLEAR_SLOTS-1:0] unused_own_grant;
  epm_slot_t                        own_slot;
  logic                             unused_own_valid;
  logic           [CLEAR_SLOTS-1:0] unused_free_grant;
  epm_slot_t                        free_slot;
  logic                             free_any;

  assign entry       = extent_r[cmd_r.extent];
  assign entry_free  = (entry.state == EXT_FREE);
  assign entry_owned = (entry.state == EXT_ACTIVE) || (entry.state == EXT_CLEARING);
  assign needs_clear = cmd_r.clear || entry.dirty;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_own
    assign own_match[slot] = o_clear_active[slot] && (o_clear_extent[slot] == cmd_r.extent);
  end

  epm_pick_first #(
      .N(CLEAR_SLOTS)
  ) u_pick_own (
      .i_req  (own_match),
      .o_grant(unused_own_grant),
      .o_index(own_slot),
      .o_valid(unused_own_valid)
  );

  epm_pick_first #(
      .N(CLEAR_SLOTS)
  ) u_pick_free (
      .i_req  (slot_free),
      .o_grant(unused_free_grant),
      .o_index(free_slot),
      .o_valid(free_any)
  );

  // ---- Command sequencer ----
  // A command is evaluated one cycle after it arrives. Evaluation waits while
  // a slot finishes, so the table entry and the slot picture it reads agree.
  logic        cmd_write;
  epm_extent_t cmd_entry;
  logic        settled;
  logic        old_idle;

  assign settled  = (settle_r == SETTLE_W'(SETTLE_CYCLES));
  assign old_idle = i_epoch_idle[!epoch_r];

  always_comb begin
    state_nxt     = state_r;
    cmd_slot_nxt  = cmd_slot_r;
    wait_slot_nxt = wait_slot_r;
    settle_nxt    = settle_r;
    epoch_nxt     = epoch_r;
    pending_nxt   = pending_r;
    busy_nxt      = busy_r;
    result_nxt    = result_r;
    done_nxt      = 1'b0;
    cmd_write     = 1'b0;
    cmd_entry     = entry;
    slot_start    = '0;
    reserve_valid = 1'b0;
    reserve_slot  = own_slot;
    stop_valid    = 1'b0;
    stop_slot     = own_slot;

    unique case (state_r)
      CMD_IDLE: begin
        if (i_cmd_valid) begin
          state_nxt  = CMD_EVAL;
          busy_nxt   = 1'b1;
          result_nxt = EXTRES_PENDING;
        end
      end

      CMD_EVAL: begin
        if (!finish_valid) begin
          state_nxt  = CMD_IDLE;
          busy_nxt   = 1'b0;
          done_nxt   = 1'b1;
          result_nxt = EXTRES_INVALID;

          unique case (cmd_r.op)
            EXTCMD_ADD: begin
              if (entry_free && needs_clear && !free_any) begin
                result_nxt = EXTRES_BUSY;
              end else if (entry_free) begin
                result_nxt        = EXTRES_OK;
                cmd_write         = 1'b1;
                cmd_entry.state   = needs_clear ? EXT_CLEARING : EXT_ACTIVE;
                cmd_entry.owner   = cmd_r.host;
                slot_start.valid  = needs_clear;
                slot_start.slot   = free_slot;
                slot_start.extent = cmd_r.extent;
              end
            end

            EXTCMD_RELEASE: begin
              if (entry_owned && (entry.owner == cmd_r.host)) begin
                state_nxt       = CMD_STOP;
                busy_nxt        = 1'b1;
                done_nxt        = 1'b0;
                result_nxt      = EXTRES_PENDING;
                cmd_write       = 1'b1;
                cmd_entry.state = EXT_DRAINING;
                stop_valid      = (entry.state == EXT_CLEARING);
                cmd_slot_nxt    = own_slot;
                wait_slot_nxt   = (entry.state == EXT_CLEARING);
              end
            end

            // A clearing extent hands its own slot to the new clear
            EXTCMD_REASSIGN: begin
              if ((entry.state == EXT_ACTIVE) && !free_any) begin
                result_nxt = EXTRES_BUSY;
              end else if (entry_owned) begin
                state_nxt       = CMD_STOP;
                busy_nxt        = 1'b1;
                done_nxt        = 1'b0;
                result_nxt      = EXTRES_PENDING;
                cmd_write       = 1'b1;
                cmd_entry.state = EXT_DRAINING;
                reserve_valid   = 1'b1;
                reserve_slot    = (entry.state == EXT_CLEARING) ? own_slot : free_slot;
                cmd_slot_nxt    = reserve_slot;
                wait_slot_nxt   = (entry.state == EXT_CLEARING);
              end
            end

            default: begin
            end
          endcase
        end
      end

      // Zero writes of a stopped clear go out before the flip, so the old
      // epoch covers every one of them.
      CMD_STOP: begin
        if (!wait_slot_r || slot_quiet[cmd_slot_r]) begin
          state_nxt   = CMD_DRAIN;
          epoch_nxt   = !epoch_r;
          pending_nxt = 1'b1;
          settle_nxt  = '0;
        end
      end

      CMD_DRAIN: begin
        if (!settled) begin
          settle_nxt = settle_r + 1'b1;
        end else if (old_idle) begin
          state_nxt   = CMD_IDLE;
          pending_nxt = 1'b0;
          busy_nxt    = 1'b0;
          done_nxt    = 1'b1;
          result_nxt  = EXTRES_OK;
          cmd_write   = 1'b1;
          cmd_entry.dirty = 1'b1;
          if (cmd_r.op == EXTCMD_REASSIGN) begin
            cmd_entry.state   = EXT_CLEARING;
            cmd_entry.owner   = cmd_r.host;
            slot_start.valid  = 1'b1;
            slot_start.slot   = cmd_slot_r;
            slot_start.extent = cmd_r.extent;
          end else begin
            cmd_entry.state = EXT_FREE;
            cmd_entry.owner = '0;
          end
        end
      end

      default: begin
        state_nxt = CMD_IDLE;
      end
    endcase
  end

  // ---- Extent table ----
  // Each entry compares the two write indices itself. A write through a
  // variable index of the packed table maps to a shifter over all 3,584 bits.
  for (genvar extent = 0; extent < EXTENTS; extent++) begin : g_extent
    logic finish_hit;
    logic cmd_hit;

    assign finish_hit = finish_valid && (finish_extent == epm_extent_id_t'(extent));
    assign cmd_hit    = cmd_write && (cmd_r.extent == epm_extent_id_t'(extent));

    always_comb begin
      extent_nxt[extent] = extent_r[extent];
      if (finish_hit) begin
        extent_nxt[extent].state = EXT_ACTIVE;
        extent_nxt[extent].dirty = 1'b0;
      end
      if (cmd_hit) begin
        extent_nxt[extent] = cmd_entry;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        extent_r[extent].state <= EXT_FREE;
        extent_r[extent].owner <= '0;
        extent_r[extent].dirty <= 1'b1;
      end else begin
        extent_r[extent] <= extent_nxt[extent];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CMD_IDLE;
      cmd_r       <= '0;
      cmd_slot_r  <= '0;
      wait_slot_r <= 1'b0;
      settle_r    <= '0;
      epoch_r     <= 1'b0;
      pending_r   <= 1'b0;
      busy_r      <= 1'b0;
      result_r    <= EXTRES_OK;
      done_r      <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      cmd_slot_r  <= cmd_slot_nxt;
      wait_slot_r <= wait_slot_nxt;
      settle_r    <= settle_nxt;
      epoch_r     <= epoch_nxt;
      pending_r   <= pending_nxt;
      busy_r      <= busy_nxt;
      result_r    <= result_nxt;
      done_r      <= done_nxt;
      if ((state_r == CMD_IDLE) && i_cmd_valid) begin
        cmd_r <= i_cmd;
      end
    end
  end

  // ---- Outputs ----
  assign o_extents               = extent_r;

  assign o_update.entry_write    = cmd_write;
  assign o_update.entry_extent   = cmd_r.extent;
  assign o_update.entry          = cmd_entry;
  assign o_update.finish         = finish_valid;
  assign o_update.finish_extent  = finish_extent;
  assign o_update.flip           = (epoch_nxt != epoch_r);
  assign o_update.flip_extent    = cmd_r.extent;
  assign o_update.map_start      = slot_start.valid;
  assign o_update.map_start_slot = slot_start.slot;
  assign o_update.map_set        = map_set;
  assign o_update.map_set_slot   = map_set_slot;
  assign o_update.map_set_region = map_set_region;
  assign o_epoch                 = epoch_r;
  assign o_release_pending       = pending_r;
  assign o_cmd_status.busy       = busy_r;
  assign o_cmd_status.result     = result_r;
  assign o_cmd_done              = done_r;

  // ---- Scrub query ----
  logic           query_cleared;
  epm_ext_state_e query_state_r;
  logic           query_cleared_r;

  always_comb begin
    query_cleared = 1'b0;
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      if (o_clear_active[slot] && (o_clear_extent[slot] == i_query_extent) &&
          o_clear_map[slot][i_query_region]) begin
        query_cleared = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_state_r   <= EXT_FREE;
      query_cleared_r <= 1'b0;
    end else begin
      query_state_r   <= extent_r[i_query_extent].state;
      query_cleared_r <= query_cleared;
    end
  end

  assign o_query_state   = query_state_r;
  assign o_query_cleared = query_cleared_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic [$clog2(EXTENTS+1)-1:0] clearing_count;
  logic [$clog2(EXTENTS+1)-1:0] draining_count;
  logic                         free_clean;

  always_comb begin
    clearing_count = '0;
    draining_count = '0;
    free_clean     = 1'b0;
    for (int extent = 0; extent < EXTENTS; extent++) begin
      clearing_count = clearing_count +
          $bits(clearing_count)'(extent_r[extent].state == EXT_CLEARING);
      draining_count = draining_count +
          $bits(draining_count)'(extent_r[extent].state == EXT_DRAINING);
      free_clean = free_clean || ((extent_r[extent].state == EXT_FREE) && !extent_r[extent].dirty);
    end
  end

  a_cmd_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !busy_r)
  else $error("epm_extent_mgr: command while another runs");

  a_done_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_done |-> !busy_r && (result_r != EXTRES_PENDING))
  else $error("epm_extent_mgr: command end without a result");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |=> !o_cmd_done)
  else $error("epm_extent_mgr: command end longer than one cycle");

  a_pending_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_pending |-> busy_r)
  else $error("epm_extent_mgr: release pending without a command");

  // The model's rule: an epoch is reused only once it has drained
  a_flip_onto_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CMD_STOP) && (state_nxt == CMD_DRAIN) |-> i_epoch_idle[!epoch_r])
  else $error("epm_extent_mgr: epoch flipped onto one still in use");

  a_free_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_clean)
  else $error("epm_extent_mgr: free extent marked clean");

  a_clearing_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_count == $bits(
      clearing_count
  )'($countones(
      o_clear_active
  )))
  else $error("epm_extent_mgr: clearing extents and active slots differ");

  a_draining_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (draining_count <= 1) && ((draining_count == 0) || busy_r))
  else $error("epm_extent_mgr: draining extent outside a release");

  a_eval_clearing_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CMD_EVAL) && (entry.state == EXT_CLEARING) |-> own_match != '0)
  else $error("epm_extent_mgr: clearing extent without a slot");

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot_checks
    a_slot_extent_clearing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_clear_active[slot] |-> extent_r[o_clear_extent[slot]].state == EXT_CLEARING)
    else $error("epm_extent_mgr: slot %0d clears an extent that is not clearing", slot);
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cmd_valid, o_cmd_done, o_cmd_status, o_epoch, o_release_pending}
  ))
  else $error("epm_extent_mgr: control unknown");
`endif

endmodule
