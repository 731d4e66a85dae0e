// ============================================================================
// epm_tracker.sv  Transaction tracker, hazards and response moves
// ============================================================================

module epm_tracker
  import epm_pkg::*;
  import epm_decode_pkg::*;
#(
    parameter int NLANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admission stage B
    input  logic           [1:0] i_adm_valid,
    input  epm_dec_req_t   [1:0] i_adm_req,
    input  epm_line_t      [1:0] i_adm_data,
    output epm_short_rsp_t [1:0] o_adm_rsp,
    output logic                 o_clr_admitted,

    // Extent state for the recheck and zero fill
    input  epm_extent_t    [    EXTENTS-1:0] i_extents,
    input  epm_ext_update_t                  i_update,
    input  logic           [CLEAR_SLOTS-1:0] i_clear_active,
    input  epm_extent_id_t [CLEAR_SLOTS-1:0] i_clear_extent,
    input  epm_clear_map_t [CLEAR_SLOTS-1:0] i_clear_map,
    input  logic                             i_epoch,
    output logic           [            1:0] o_epoch_idle,

    // Port generations
    input  logic [NLANES-1:0] i_lane_gen,
    output logic [NLANES-1:0] o_lane_old_busy,

    // Resources to admission stage A
    output logic            [SUBCHANNELS-1:0][ENTRY_W:0] o_free_read,
    output logic            [SUBCHANNELS-1:0][ENTRY_W:0] o_free_write,
    output epm_retire_evt_t [            5:0]            o_retire,

    // Scheduler queues
    output epm_sched_alloc_t [SUBCHANNELS-1:0] o_sched_alloc,
    output logic [SUBCHANNELS-1:0][PART_ENTRIES-1:0] o_wr_blocked,
    input epm_col_issue_t [SUBCHANNELS-1:0] i_col_issue,

    // Data paths
    output epm_wb_write_t [SUBCHANNELS-1:0] o_wb_write,
    output epm_local_rd_t [SUBCHANNELS-1:0] o_local_rd,
    input  epm_slot_evt_t [SUBCHANNELS-1:0] i_fwd_done,
    input  epm_slot_evt_t [SUBCHANNELS-1:0] i_wr_data_done,
    input  epm_slot_evt_t [SUBCHANNELS-1:0] i_dp_line_next,
    input  logic          [SUBCHANNELS-1:0] i_dp_line_valid,
    input  epm_dp_line_t  [SUBCHANNELS-1:0] i_dp_line,
    output logic          [SUBCHANNELS-1:0] o_dp_line_ready,

    // Lines to the port lanes
    output logic          [NLANES-1:0] o_line_valid,
    output epm_line_rsp_t [NLANES-1:0] o_line,
    input  logic          [NLANES-1:0] i_line_ready,

    // Scrub lines and errors
    output epm_scrub_line_t       o_scrub_line,
    output epm_err_report_t [1:0] o_err_report
);

  localparam int LANE_INDEX_W = $clog2(NLANES);

  // ---- Host line address ----
  // Bits 21:0 of the host line address are the device line offset within its
  // extent, so they are rebuilt from the DRAM fields. Bits 41:22 travel with
  // the request.
  function automatic epm_haddr_t host_line(epm_dec_req_t req);
    logic unused_bits;
    unused_bits = ^req;
    return {req.haddr_high, epm_extent_offset(req.sc, req.dram)};
  endfunction

  // ---- Stage B table reads ----
  // Stage B reads the extent entry and the clear state of each request into
  // registers, and the recheck uses them in the next cycle, where the
  // partition allocates. Table writes of the read's own cycle are forwarded,
  // so the recheck sees the table as it stands at the end of stage B. A
  // request read in the cycle its extent's drain epoch flips is rejected as
  // stale, like the requests already in the pool.
  logic            [1:0]                  check_valid_r;
  epm_dec_req_t    [1:0]                  check_req_r;
  epm_extent_t     [1:0]                  check_entry_r;
  logic            [1:0]                  check_zero_r;
  logic            [1:0]                  check_flip_r;
  logic            [1:0]                  check_gen_r;

  for (genvar k = 0; k < 2; k++) begin : g_read
    epm_extent_t                   read_entry;
    logic        [CLEAR_SLOTS-1:0] read_map;

    always_comb begin
      read_entry = i_extents[i_adm_req[k].extent];
      if (i_update.finish && (i_update.finish_extent == i_adm_req[k].extent)) begin
        read_entry.state = EXT_ACTIVE;
        read_entry.dirty = 1'b0;
      end
      if (i_update.entry_write && (i_update.entry_extent == i_adm_req[k].extent)) begin
        read_entry = i_update.entry;
      end
    end

    for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_map
      always_comb begin
        read_map[slot] = i_clear_map[slot][i_adm_req[k].region];
        if (i_update.map_set && (i_update.map_set_slot == CLEAR_SLOT_W'(slot)) &&
            (i_update.map_set_region == i_adm_req[k].region)) begin
          read_map[slot] = 1'b1;
        end
        if (i_update.map_start && (i_update.map_start_slot == CLEAR_SLOT_W'(slot))) begin
          read_map[slot] = 1'b0;
        end
      end
    end

    // Zero fill is decided here from the clear slots as they stand after
    // this cycle, so that the recheck reads no clear slot. A slot changes only
    // at a map start, which writes its extent as Clearing, at a finish, which
    // sets the last map bit, and at a stop or a reserve, which moves its
    // extent out of Clearing, so that the recheck drops the request anyway.
    logic read_zero;

    always_comb begin
      read_zero = 1'b0;
      for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
        logic           active;
        epm_extent_id_t extent;

        active = i_clear_active[slot];
        extent = i_clear_extent[slot];
        if (i_update.map_start && (i_update.map_start_slot == CLEAR_SLOT_W'(slot))) begin
          active = 1'b1;
          extent = i_update.entry_extent;
        end
        if (active && (extent == i_adm_req[k].extent) && !read_map[slot]) begin
          read_zero = 1'b1;
        end
      end
      if (i_update.finish && (i_update.finish_extent == i_adm_req[k].extent)) begin
        read_zero = 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        check_valid_r[k] <= 1'b0;
      end else begin
        check_valid_r[k] <= i_adm_valid[k];
      end
    end

    always_ff @(posedge i_clk) begin
      check_req_r[k]   <= i_adm_req[k];
      check_entry_r[k] <= read_entry;
      check_zero_r[k]  <= read_zero;
      check_flip_r[k]  <= i_update.flip && (i_update.flip_extent == i_adm_req[k].extent);
      check_gen_r[k]   <= i_lane_gen[i_adm_req[k].lane[LANE_INDEX_W-1:0]];
    end
  end

  // ---- Recheck ----
  // Host requests are rechecked against the extent table, and reads are zero
  // filled against the clear maps, because either can change while a request
  // waits in QoS.
  logic [1:0] host_request;
  logic [1:0] owner_ok;
  logic [1:0] reject;
  logic [1:0] zero_fill;
  logic [1:0] writeback_drop;
  logic [1:0] scrub_unowned;
  logic [1:0] accept;

  for (genvar k = 0; k < 2; k++) begin : g_check
    epm_ext_state_e state;
    epm_host_t      owner;

    assign state = check_entry_r[k].state;
    assign owner = check_entry_r[k].owner;
    assign host_request[k] = (check_req_r[k].source == SRC_HOST);
    assign owner_ok[k]     = ((state == EXT_ACTIVE) || (state == EXT_CLEARING)) &&
        (owner == check_req_r[k].host);
    assign reject[k] = check_valid_r[k] && host_request[k] &&
        (!owner_ok[k] || check_req_r[k].stale || check_flip_r[k]);

    assign zero_fill[k] = check_zero_r[k];

    // A scrub request whose line lost its owner while it waited is served by
    // zero fill if a read, and dropped if a write-back.
    assign scrub_unowned[k] = (check_req_r[k].source == SRC_SCRUB) &&
        (((state != EXT_ACTIVE) && (state != EXT_CLEARING)) || zero_fill[k]);

    assign accept[k] = check_valid_r[k] && !reject[k] && !writeback_drop[k] &&
        !(check_req_r[k].is_write && scrub_unowned[k]);
  end

  // ---- Scrub watch ----
  // The scrubber reads one line at a time. Any write admitted to that line after
  // the scrub read cancels the corrected write-back, here and in the scrub line.
  logic                      watch_valid_r;
  logic           [SC_W-1:0] watch_sc_r;
  epm_dram_addr_t            watch_line_r;
  logic                      watch_hit_r;
  logic           [     1:0] watch_write;
  logic           [     1:0] scrub_read;

  for (genvar k = 0; k < 2; k++) begin : g_watch
    logic watch_match;

    assign watch_match    = watch_valid_r && (check_req_r[k].sc == watch_sc_r) &&
        (check_req_r[k].dram == watch_line_r);
    assign watch_write[k] = check_valid_r[k] && !reject[k] && check_req_r[k].is_write &&
        (check_req_r[k].source != SRC_SCRUB) && watch_match;
    assign scrub_read[k]  = check_valid_r[k] && !check_req_r[k].is_write &&
        (check_req_r[k].source == SRC_SCRUB);
    assign writeback_drop[k] = check_valid_r[k] && check_req_r[k].is_write &&
        (check_req_r[k].source == SRC_SCRUB) && (!watch_match || watch_hit_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_valid_r <= 1'b0;
      watch_sc_r    <= '0;
      watch_line_r  <= '0;
      watch_hit_r   <= 1'b0;
    end else if (scrub_read != '0) begin
      watch_valid_r <= 1'b1;
      watch_sc_r    <= scrub_read[1] ? check_req_r[1].sc : check_req_r[0].sc;
      watch_line_r  <= scrub_read[1] ? check_req_r[1].dram : check_req_r[0].dram;
      watch_hit_r   <= 1'b0;
    end else if (watch_write != '0) begin
      watch_hit_r <= 1'b1;
    end
  end

  // ---- Partitions ----
  logic           [SUBCHANNELS-1:0]             part_valid;
  epm_dec_req_t   [SUBCHANNELS-1:0]             part_req;
  epm_line_t      [SUBCHANNELS-1:0]             part_data;
  logic           [SUBCHANNELS-1:0]             part_drop;
  logic           [SUBCHANNELS-1:0]             part_zero;
  logic           [SUBCHANNELS-1:0]             line_free;
  logic           [SUBCHANNELS-1:0]             line_lookup;
  epm_entry_t     [SUBCHANNELS-1:0]             line_index;
  logic           [SUBCHANNELS-1:0]             line_entry_valid;
  logic           [SUBCHANNELS-1:0]             line_scrub;
  logic           [SUBCHANNELS-1:0]             line_old;
  logic           [SUBCHANNELS-1:0][NLANES-1:0] line_route;
  epm_host_t      [SUBCHANNELS-1:0]             line_host;
  epm_tag_t       [SUBCHANNELS-1:0]             line_tag;
  epm_class_e     [SUBCHANNELS-1:0]             line_cls;
  epm_dram_addr_t [SUBCHANNELS-1:0]             line_dram;
  logic           [SUBCHANNELS-1:0][       1:0] epoch_live;
  logic           [SUBCHANNELS-1:0][NLANES-1:0] lane_old;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_part
    logic second;
    logic second_check;

    // The two grants never share a subchannel
    assign second = i_adm_valid[1] && (int'(i_adm_req[1].sc) == sc);
    assign part_valid[sc] = second || (i_adm_valid[0] && (int'(i_adm_req[0].sc) == sc));
    assign part_req[sc] = second ? i_adm_req[1] : i_adm_req[0];
    assign part_data[sc] = second ? i_adm_data[1] : i_adm_data[0];

    // Recheck result in the allocation cycle
    assign second_check = check_valid_r[1] && (int'(check_req_r[1].sc) == sc);
    assign part_drop[sc] = second_check ? !accept[1] : !accept[0];
    assign part_zero[sc] = second_check ? (zero_fill[1] || scrub_unowned[1]) :
        (zero_fill[0] || scrub_unowned[0]);

    epm_tracker_part #(
        .NLANES(NLANES)
    ) u_part (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_adm_valid       (part_valid[sc]),
        .i_adm_write       (part_req[sc].is_write),
        .i_adm_source      (part_req[sc].source),
        .i_adm_cls         (part_req[sc].cls),
        .i_adm_lane        (part_req[sc].lane),
        .i_adm_host        (part_req[sc].host),
        .i_adm_tag         (part_req[sc].tag),
        .i_adm_dram        (part_req[sc].dram),
        .i_adm_data        (part_data[sc]),
        .i_req_drop        (part_drop[sc]),
        .i_req_zero        (part_zero[sc]),
        .i_epoch           (i_epoch),
        .i_lane_gen        (i_lane_gen),
        .o_free_read       (o_free_read[sc]),
        .o_free_write      (o_free_write[sc]),
        .o_sched_alloc     (o_sched_alloc[sc]),
        .o_wr_blocked      (o_wr_blocked[sc]),
        .i_col_issue       (i_col_issue[sc]),
        .o_wb_write        (o_wb_write[sc]),
        .o_local_rd        (o_local_rd[sc]),
        .i_fwd_done        (i_fwd_done[sc]),
        .i_wr_data_done    (i_wr_data_done[sc]),
        .i_line_lookup      (line_lookup[sc]),
        .i_line_lookup_index(i_dp_line_next[sc].index),
        .i_line_free       (line_free[sc]),
        .o_line_index      (line_index[sc]),
        .o_line_entry_valid(line_entry_valid[sc]),
        .o_line_scrub      (line_scrub[sc]),
        .o_line_old        (line_old[sc]),
        .o_line_route      (line_route[sc]),
        .o_line_host       (line_host[sc]),
        .o_line_tag        (line_tag[sc]),
        .o_line_cls        (line_cls[sc]),
        .o_line_dram       (line_dram[sc]),
        .o_epoch_live      (epoch_live[sc]),
        .o_lane_old        (lane_old[sc])
    );
  end

  // ---- Admission responses ----
  // Write completions and rejects leave in the allocation cycle, from the
  // registered recheck. A response whose lane has moved to a new generation
  // since stage B is dropped.
  epm_short_rsp_t  [1:0] rsp;
  epm_retire_evt_t [1:0] reject_retire;
  epm_err_report_t [1:0] err;
  logic                  clr_admitted_r;

  for (genvar k = 0; k < 2; k++) begin : g_rsp
    always_comb begin
      rsp[k].valid = check_valid_r[k] && host_request[k] &&
          (reject[k] || check_req_r[k].is_write) &&
          (check_gen_r[k] == i_lane_gen[check_req_r[k].lane[LANE_INDEX_W-1:0]]);
      rsp[k].lane = check_req_r[k].lane;
      rsp[k].opcode = check_req_r[k].is_write ? OPC_WRITE : OPC_READ;
      rsp[k].host = check_req_r[k].host;
      rsp[k].tag = check_req_r[k].tag;
      rsp[k].status = reject[k] ? STS_ACCESS : STS_OK;

      reject_retire[k].valid = reject[k] && !check_req_r[k].is_write;
      reject_retire[k].host = check_req_r[k].host;

      err[k].valid = reject[k];
      err[k].kind = ERR_ACCESS;
      err[k].scrub = 1'b0;
      err[k].sc = check_req_r[k].sc;
      err[k].dram = check_req_r[k].dram;
      err[k].syndrome = '0;
      err[k].entry = '0;
      err[k].host = check_req_r[k].host;
      err[k].haddr = host_line(check_req_r[k]);
    end
  end

  // Clear writes are never rejected
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_admitted_r <= 1'b0;
    end else begin
      clr_admitted_r <= (i_adm_valid[0] && (i_adm_req[0].source == SRC_CLEAR)) ||
          (i_adm_valid[1] && (i_adm_req[1].source == SRC_CLEAR));
    end
  end

  assign o_adm_rsp = rsp;
  assign o_err_report   = err;
  assign o_clr_admitted = clr_admitted_r;

  // ---- Response moves ----
  // Each lane takes one line a cycle, round robin over the subchannels. Scrub
  // lines and lines of an old lane generation are consumed at once. The read
  // entry of a line was looked up a cycle ahead from its early index, which is
  // taken whenever the data path output is free for the line behind it.
  logic [SUBCHANNELS-1:0]                  to_scrub;
  logic [SUBCHANNELS-1:0]                  to_drop;
  logic [     NLANES-1:0][SUBCHANNELS-1:0] lane_request;
  logic [     NLANES-1:0][SUBCHANNELS-1:0] lane_grant;
  logic [     NLANES-1:0]                  lane_valid;
  logic [SUBCHANNELS-1:0]                  lane_taken;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_route
    assign to_scrub[sc] = i_dp_line_valid[sc] && line_scrub[sc];
    assign to_drop[sc]  = i_dp_line_valid[sc] && !line_scrub[sc] && line_old[sc];
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_lane
    logic [SC_W-1:0] grant_index;

    for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_request
      assign lane_request[lane][sc] = i_dp_line_valid[sc] && line_route[sc][lane];
    end

    epm_rr_arb #(
        .N(SUBCHANNELS)
    ) u_lane_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (lane_request[lane]),
        .i_advance    (i_line_ready[lane]),
        .o_grant      (lane_grant[lane]),
        .o_grant_index(grant_index),
        .o_grant_valid(lane_valid[lane])
    );

    assign o_line_valid[lane]  = lane_valid[lane];
    assign o_line[lane].host   = line_host[grant_index];
    assign o_line[lane].tag    = line_tag[grant_index];
    assign o_line[lane].cls    = line_cls[grant_index];
    assign o_line[lane].poison = i_dp_line[grant_index].poison;
    assign o_line[lane].data   = i_dp_line[grant_index].data;
  end

  always_comb begin
    lane_taken = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      if (i_line_ready[lane]) begin
        lane_taken = lane_taken | lane_grant[lane];
      end
    end
  end

  assign line_free       = to_scrub | to_drop | lane_taken;
  assign o_dp_line_ready = line_free;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_lookup
    assign line_lookup[sc] = i_dp_line_next[sc].valid && (!i_dp_line_valid[sc] || line_free[sc]);
  end

  // ---- Scrub lines ----
  always_comb begin
    o_scrub_line = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      if (to_scrub[sc]) begin
        o_scrub_line.valid     = 1'b1;
        o_scrub_line.sc        = SC_W'(sc);
        o_scrub_line.dram      = line_dram[sc];
        o_scrub_line.poison    = i_dp_line[sc].poison;
        o_scrub_line.corrected = i_dp_line[sc].corrected;
        o_scrub_line.cancelled = watch_hit_r || (watch_write != '0);
        o_scrub_line.data      = i_dp_line[sc].data;
      end
    end
  end

  // ---- Retire events ----
  epm_retire_evt_t [SUBCHANNELS-1:0] drop_retire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_retire_r <= '0;
    end else begin
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        drop_retire_r[sc].valid <= to_drop[sc];
        drop_retire_r[sc].host  <= line_host[sc];
      end
    end
  end

  assign o_retire = {drop_retire_r, reject_retire};

  // ---- Drain epochs and generations ----
  logic [       1:0] epoch_idle_r;
  logic [NLANES-1:0] lane_old_busy_r;
  logic [NLANES-1:0] lane_old_any;

  always_comb begin
    lane_old_any = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      lane_old_any = lane_old_any | lane_old[sc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_idle_r    <= 2'b11;
      lane_old_busy_r <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        logic live;

        live = ((i_adm_valid != '0) && (int'(i_epoch) == epoch));
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          live = live || epoch_live[sc][epoch];
        end
        epoch_idle_r[epoch] <= !live;
      end

      lane_old_busy_r <= lane_old_any;
    end
  end

  assign o_epoch_idle    = epoch_idle_r;
  assign o_lane_old_busy = lane_old_busy_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_grants_two_subchannels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &i_adm_valid |-> i_adm_req[0].sc != i_adm_req[1].sc)
  else $error("epm_tracker: two grants to one subchannel");

  a_one_clear_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_adm_valid[0] && i_adm_valid[1] && i_adm_req[0].source == SRC_CLEAR &&
      i_adm_req[1].source == SRC_CLEAR))
  else $error("epm_tracker: two clear writes in one cycle");

  a_one_scrub_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(to_scrub))
  else $error("epm_tracker: two scrub lines in one cycle");

  a_one_scrub_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(scrub_read))
  else $error("epm_tracker: two scrub reads in one cycle");

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_line_checks
    a_line_entry_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_line_valid[sc] |-> line_entry_valid[sc])
    else $error("epm_tracker: data path line %0d for a free read entry", sc);

    a_line_looked_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_line_valid[sc] |-> i_dp_line[sc].index == line_index[sc])
    else $error("epm_tracker: data path line %0d is not the entry looked up for it", sc);
  end

  // Zero fill decided in stage B against the clear slots of the recheck cycle
  for (genvar k = 0; k < 2; k++) begin : g_zero_checks
    logic [CLEAR_SLOTS-1:0] map_r;
    logic                   zero_live;
    logic                   owned;

    always_ff @(posedge i_clk) begin
      map_r <= g_read[k].read_map;
    end

    always_comb begin
      zero_live = 1'b0;
      for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
        if (i_clear_active[slot] && (i_clear_extent[slot] == check_req_r[k].extent) &&
            !map_r[slot]) begin
          zero_live = 1'b1;
        end
      end
    end

    assign owned = (check_entry_r[k].state == EXT_ACTIVE) ||
        (check_entry_r[k].state == EXT_CLEARING);

    a_zero_fill_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r[k] && owned |-> zero_fill[k] == zero_live)
    else $error("epm_tracker: zero fill of request %0d differs from the clear slots", k);
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_lane_checks
    a_line_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid[lane] && !i_line_ready[lane] |=> o_line_valid[lane] ||
        ($past(i_lane_gen[lane]) != $past(i_lane_gen[lane], 2)))
    else $error("epm_tracker: line to lane %0d withdrawn before it was taken", lane);

    // The lines compare the generation from a register, so an old line is
    // still offered in the cycle of the flip
    a_no_line_at_flip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(i_lane_gen[lane]) |-> !i_line_ready[lane])
    else $error("epm_tracker: lane %0d took a line in the cycle its generation flipped", lane);
  end
`endif

endmodule
