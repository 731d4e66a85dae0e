// ============================================================================
// tb_epm_extent_mgr.sv  Extent manager and clear engine unit testbench
// ============================================================================

module tb_epm_extent_mgr
  import epm_pkg::*;
  import epm_tb_util_pkg::watchdog;
#(
    parameter int CLEAR_REGIONS = REGIONS,
    parameter int RANDOM_CYCLES = 250000
);

  localparam int LINES = 1024;
  localparam int WATCHDOG_CYCLES = RANDOM_CYCLES + 40 * CLEAR_REGIONS * LINES + 400000;
  localparam int DEMAND_REPLY_LIMIT = 4;
  localparam int MULTI_MAX = 6;
  localparam int MULTI_TURN = 4;
  localparam int MULTI_LIMIT = 4 * MULTI_MAX * LINES;
  localparam int DRAIN_SLACK = 8;

  // Extents the random phase works on
  localparam int POOL = 9;
  localparam int EXTENT_POOL[POOL] = '{0, 1, 2, 7, 64, 255, 300, 510, 511};

  // Extents of the directed commands
  localparam int DIRECTED_FIRST = 40;
  localparam int DIRECTED_LAST = 48;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---- DUT ----
  logic                                 cmd_valid;
  epm_extcmd_t                          cmd;
  epm_extcmd_status_t                   cmd_status;
  logic                                 cmd_done;
  epm_extent_t        [    EXTENTS-1:0] extents;
  epm_ext_update_t                      update;
  logic                                 epoch;
  logic               [            1:0] epoch_idle;
  logic                                 release_pending;
  logic               [CLEAR_SLOTS-1:0] clear_active;
  epm_extent_id_t     [CLEAR_SLOTS-1:0] clear_extent;
  epm_clear_map_t     [CLEAR_SLOTS-1:0] clear_map;
  epm_region_evt_t                      clear_done;
  logic                                 clr_valid;
  epm_dec_req_t                         clr_req;
  logic                                 clr_demand;
  logic                                 clr_demand_busy;
  logic                                 clr_ready;
  logic                                 clr_admitted;
  epm_region_evt_t                      demand;
  epm_extent_id_t                       query_extent = '0;
  logic               [   REGION_W-1:0] query_region = '0;
  epm_ext_state_e                       query_state;
  logic                                 query_cleared;

  epm_extent_mgr #(
      .CLEAR_REGIONS(CLEAR_REGIONS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_cmd_status     (cmd_status),
      .o_cmd_done       (cmd_done),
      .o_extents        (extents),
      .o_update         (update),
      .o_epoch          (epoch),
      .i_epoch_idle     (epoch_idle),
      .o_release_pending(release_pending),
      .o_clear_active   (clear_active),
      .o_clear_extent   (clear_extent),
      .o_clear_map      (clear_map),
      .o_clear_done     (clear_done),
      .i_clear_min_rate (16'd16),
      .o_clr_valid      (clr_valid),
      .o_clr_req        (clr_req),
      .o_clr_demand     (clr_demand),
      .o_clr_demand_busy(clr_demand_busy),
      .i_clr_ready      (clr_ready),
      .i_clr_admitted   (clr_admitted),
      .i_demand         (demand),
      .i_query_extent   (query_extent),
      .i_query_region   (query_region),
      .o_query_state    (query_state),
      .o_query_cleared  (query_cleared)
  );

  // ---- Scrub query ----
  // A new query every cycle, whose answer must match the table and clear
  // maps seen when it was asked
  epm_ext_state_e query_state_want = EXT_FREE;
  logic           query_cleared_want = 1'b0;
  bit             query_armed = 1'b0;

  always @(negedge clk) begin
    if (query_armed && rst_n &&
        (query_state != query_state_want || query_cleared != query_cleared_want)) begin
      $fatal(1, "scrub query of extent %0d region %0d: %s %0d, expected %s %0d", query_extent,
             query_region, query_state.name(), query_cleared, query_state_want.name(),
             query_cleared_want);
    end
    query_extent       = epm_extent_id_t'(EXTENT_POOL[$urandom_range(0, POOL-1)]);
    query_region       = REGION_W'($urandom_range(0, CLEAR_REGIONS - 1));
    query_state_want   = extents[query_extent].state;
    query_cleared_want = 1'b0;
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      if (clear_active[slot] && clear_extent[slot] == query_extent &&
          clear_map[slot][query_region]) begin
        query_cleared_want = 1'b1;
      end
    end
    query_armed = rst_n;
  end

  // ---- Update port ----
  // The writes named on the update port must be exactly the change of the
  // table, the epoch and the maps at the next clock edge. Sampled at the
  // edge, where every input has been stable since the falling edge.
  epm_extent_t     [    EXTENTS-1:0] extents_seen;
  epm_clear_map_t  [CLEAR_SLOTS-1:0] maps_seen;
  logic                              epoch_seen;
  epm_ext_update_t                   update_seen;
  bit                                update_armed = 1'b0;
  int unsigned                       seen_update_entry = 0;
  int unsigned                       seen_update_finish = 0;
  int unsigned                       seen_update_flip = 0;
  int unsigned                       seen_update_set = 0;
  int unsigned                       seen_update_start = 0;

  always @(posedge clk) begin
    if (update_armed) begin
      epm_extent_t    [    EXTENTS-1:0] extents_want;
      epm_clear_map_t [CLEAR_SLOTS-1:0] maps_want;
      extents_want = extents_seen;
      maps_want    = maps_seen;
      if (update_seen.finish) begin
        extents_want[update_seen.finish_extent].state = EXT_ACTIVE;
        extents_want[update_seen.finish_extent].dirty = 1'b0;
        seen_update_finish++;
      end
      if (update_seen.entry_write) begin
        extents_want[update_seen.entry_extent] = update_seen.entry;
        seen_update_entry++;
      end
      if (update_seen.map_set) begin
        maps_want[update_seen.map_set_slot][update_seen.map_set_region] = 1'b1;
        seen_update_set++;
      end
      if (update_seen.map_start) begin
        maps_want[update_seen.map_start_slot] = '0;
        seen_update_start++;
      end
      if (update_seen.flip) seen_update_flip++;
      if (extents != extents_want)
        $fatal(1, "extent table changed other than the update port said");
      if (clear_map != maps_want) $fatal(1, "clear maps changed other than the update port said");
      if ((epoch != epoch_seen) != update_seen.flip)
        $fatal(1, "epoch flip %0b, update port said %0b", epoch != epoch_seen, update_seen.flip);
    end
    extents_seen = extents;
    maps_seen    = clear_map;
    epoch_seen   = epoch;
    update_seen  = update;
    update_armed = rst_n;
  end

  // ---- Reference model ----
  // Extent table as the commands and the observed clears leave it
  epm_extent_t model[EXTENTS];

  // One clear of one extent, from the command that started it. The class is
  // local to this testbench, not a file of its own.
  /* verilator lint_off DECLFILENAME */
  class tenure_c;
    int             next_count     [];
    int             admitted       [];
    bit             done           [];
    int             regions_done;
    int             last_bg_region;
    bit             stopped;
    epm_clear_map_t map;

    function new();
      next_count     = new[CLEAR_REGIONS];
      admitted       = new[CLEAR_REGIONS];
      done           = new[CLEAR_REGIONS];
      regions_done   = 0;
      last_bg_region = -1;
      stopped        = 1'b0;
      map            = '0;
      foreach (next_count[r]) begin
        next_count[r] = 0;
        admitted[r]   = 0;
        done[r]       = 1'b0;
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  tenure_c                   tenure            [int];

  // Inputs of the last extent table comparison, none before the first
  epm_extent_t [EXTENTS-1:0] checked_extents;
  epm_extent_t               checked_model     [EXTENTS];
  int                        checked_skip = -2;

  // Zero writes taken by the pretend QoS unit, admitted in order
  typedef struct {
    int extent;
    int region;
    int line;
    int ready_at;
  } zero_write_t;

  zero_write_t qos_queue[$];

  // Pretend tracker entries, host requests and zero writes, by drain epoch
  typedef struct {
    int extent;
    bit epoch;
    int ends;
  } live_t;

  live_t live[$];

  // Region completions. The engine registers each admission report, so a
  // region whose last zero write is admitted completes in the next cycle, and
  // its done event is seen one observation later.
  typedef struct {
    int extent;
    int region;
  } region_t;

  region_t           due_report                     [$];
  region_t           due_now                        [$];
  region_t           due_next                       [$];

  // ---- Test state ----
  int unsigned       cycle = 0;
  int unsigned       errors = 0;
  int                admit_pause_until = 0;
  int                ready_percent = 70;
  int                admit_percent = 80;
  int                min_delay = 2;
  int                max_delay = 10;
  int                traffic_percent = 30;
  int                live_max = 300;
  bit                demands_on = 1'b0;

  // Demand model
  bit                dem_on = 1'b0;
  int                dem_extent;
  int                dem_region;
  int                dem_raised_at;
  bit                dem_reply_expected;
  bit                dem_watch;
  bit                dem_stale_seen;
  int                dem_low_until = 0;
  int                dem_last_extent = -1;
  int                dem_last_region = -1;
  bit                dem_last_reply_expected = 1'b0;
  bit                dem_pulse = 1'b0;
  int                pulses = 0;

  // Idle flags reach the manager idle_delay cycles after the admissions
  // they count, up to the three cycles the drain rule allows for
  logic        [1:0] idle_history                   [$];
  int                idle_delay = 1;
  int                inject_cycle = -1;
  int                inject_extent = 0;
  int                injected = 0;

  // Directed demand races
  bit                race_mode = 1'b0;
  int                race_left = 0;
  bit                race_fire = 1'b0;
  int                race_extent;
  int                race_region;
  int                races = 0;
  bit                collide_mode = 1'b0;
  int                collisions = 0;

  // Demands raised in the cycle their region completes, each answered by the
  // completion's own done event and no other
  bit                finish_mode = 1'b0;
  int                finishes = 0;
  int                finish_extent = -1;
  int                finish_region = -1;
  int                finish_until = 0;
  int                finish_dones = 0;

  // Several demands at once, each shown for MULTI_TURN cycles in turn
  typedef struct {
    int extent;
    int region;
    int raised_at;
  } multi_demand_t;

  bit            multi_mode = 1'b0;
  multi_demand_t multi                      [$];
  int            multi_turn = 0;
  int            multi_answered = 0;
  int            multi_parallel = 0;
  int            recent_demand_writes       [$];

  // Command in flight
  bit            cmd_busy_tb = 1'b0;
  epm_extcmd_t   cmd_tb;
  epm_extres_e   cmd_expect;
  epm_extent_t   cmd_post;
  bit            cmd_drains;
  int            cmd_issued_at;
  bit            cmd_epoch_at_issue;
  int            cmd_quiet_since;
  bit            cmd_flipped;
  bit            cmd_waited;

  // Coverage of the cases the test must reach
  int unsigned   seen_result                [4];
  int unsigned   seen_add_clear_flag = 0;
  int unsigned   seen_release_active = 0;
  int unsigned   seen_release_clearing = 0;
  int unsigned   seen_reassign_active = 0;
  int unsigned   seen_reassign_clearing = 0;
  int unsigned   seen_busy_four = 0;
  int unsigned   seen_drain_wait = 0;
  int unsigned   seen_clear_complete = 0;
  int unsigned   seen_demand_walk = 0;
  int unsigned   seen_demand_reply = 0;
  int            reply_longest = 0;
  int unsigned   seen_demand_marked = 0;
  int unsigned   seen_reset_mid = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic int clearing_count();
    int count = 0;
    foreach (model[e]) if (model[e].state == EXT_CLEARING) count++;
    return count;
  endfunction

  function automatic bit entry_equal(epm_extent_t got, epm_extent_t want);
    if (got.state != want.state || got.dirty != want.dirty) return 1'b0;
    if (want.state != EXT_FREE && got.owner != want.owner) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int slot_of(int extent);
    for (int slot = 0; slot < CLEAR_SLOTS; slot++)
    if (clear_active[slot] && int'(clear_extent[slot]) == extent) return slot;
    return -1;
  endfunction

  // ---- Reset of the model ----
  task automatic model_reset();
    foreach (model[e]) begin
      model[e].state = EXT_FREE;
      model[e].owner = '0;
      model[e].dirty = 1'b1;
    end
    tenure.delete();
    qos_queue.delete();
    live.delete();
    idle_history.delete();
    due_report.delete();
    due_now.delete();
    due_next.delete();
    dem_on      = 1'b0;
    dem_watch   = 1'b0;
    cmd_busy_tb = 1'b0;
  endtask

  // ---- Zero write decode ----
  // Device byte address rebuilt from the DRAM fields by the address map rules
  function automatic logic [36:0] device_address(epm_dec_req_t r);
    logic [36:0] d;
    d[36:20] = r.dram.row;
    d[19]    = r.dram.rank;
    d[18:17] = r.dram.bank ^ r.dram.row[1:0];
    d[16:13] = r.dram.col[5:2];
    d[12:10] = r.dram.bg ^ r.dram.row[4:2];
    d[9:8]   = r.sc;
    d[7:6]   = r.dram.col[1:0];
    d[5:0]   = '0;
    return d;
  endfunction

  task automatic take_zero_write();
    logic        [36:0] d;
    int                 extent;
    int                 region;
    int                 line;
    int                 count;
    zero_write_t        w;
    tenure_c            t;

    d      = device_address(clr_req);
    extent = int'(d[36:28]);
    region = int'(d[27:16]);
    line   = int'(d[15:6]);
    // Write number within the region: the subchannel (bits 9:8) turns
    // fastest, then bits 12:10, then bits 7:6, then bits 15:13
    count  = int'({d[15:13], d[7:6], d[12:10], d[9:8]});
    if (clr_req.source != SRC_CLEAR || !clr_req.is_write)
      fail("zero write with a wrong source or not a write");
    if (int'(clr_req.extent) != extent || int'(clr_req.region) != region)
      fail($sformatf(
           "zero write extent %0d region %0d, address says %0d %0d",
           clr_req.extent,
           clr_req.region,
           extent,
           region
           ));
    if (!tenure.exists(extent)) begin
      fail($sformatf("zero write to extent %0d, which is not clearing", extent));
      return;
    end
    t = tenure[extent];
    if (region >= CLEAR_REGIONS) begin
      fail($sformatf("zero write to region %0d beyond the walk", region));
      return;
    end
    if (count != t.next_count[region])
      fail($sformatf(
           "extent %0d region %0d: zero write %0d (line %0d), expected write %0d",
           extent,
           region,
           count,
           line,
           t.next_count[region]
           ));
    if (t.done[region])
      fail($sformatf("extent %0d region %0d: zero write after it was cleared", extent, region));
    if (count == 0 && !clr_demand) begin
      if (region <= t.last_bg_region)
        fail(
            $sformatf(
            "extent %0d: walk started region %0d after region %0d", extent, region, t.last_bg_region
            ));
      t.last_bg_region = region;
    end
    t.next_count[region] = count + 1;

    // Demanded region first
    if (dem_watch && !t.stopped && cycle >= dem_raised_at + 2) begin
      if (extent == dem_extent && region == dem_region) begin
        if (!clr_demand && dem_stale_seen) fail("demanded region written without the demand flag");
        dem_stale_seen = 1'b1;
        if (clr_demand) seen_demand_walk++;
      end else if (tenure.exists(
              dem_extent
          ) && tenure[dem_extent].next_count[dem_region] < LINES) begin
        if (dem_stale_seen)
          fail($sformatf(
               "zero write to extent %0d region %0d while demanded region %0d waits",
               extent,
               region,
               dem_region
               ));
        dem_stale_seen = 1'b1;
      end
    end

    // Directed races: demand a region just as the walk reaches or leaves it
    if (race_mode && !dem_on && !race_fire && !clr_demand && !t.stopped &&
        count == LINES - 1 - race_left) begin
      if (race_left == 0) begin
        race_fire   = 1'b1;
        race_region = region;
      end else if (region + 1 < CLEAR_REGIONS) begin
        race_fire   = 1'b1;
        race_region = region + 1;
      end
      race_extent = extent;
    end

    // Demand walks of several regions take turns
    if (multi_mode && clr_demand) begin
      int distinct[int];
      recent_demand_writes.push_back(extent * REGIONS + region);
      if (recent_demand_writes.size() > 8) void'(recent_demand_writes.pop_front());
      foreach (recent_demand_writes[i]) distinct[recent_demand_writes[i]] = 1;
      if (distinct.num() >= 2) multi_parallel++;
    end

    w.extent   = extent;
    w.region   = region;
    w.line     = line;
    w.ready_at = cycle + $urandom_range(min_delay, max_delay);
    qos_queue.push_back(w);
  endtask

  // ---- Observation, once per cycle after the clock edge ----
  task automatic observe();
    epm_clear_map_t want_map;
    bit             done_matched;
    int             skip_extent;

    // Region completions of the last admission
    due_now = due_next;
    due_next.delete();
    done_matched = 1'b0;
    foreach (due_now[i]) begin
      tenure_c t;
      if (!clear_done.valid || int'(clear_done.extent) != due_now[i].extent ||
          int'(clear_done.region) != due_now[i].region)
        fail($sformatf(
             "region %0d of extent %0d cleared without its done event",
             due_now[i].region,
             due_now[i].extent
             ));
      else done_matched = 1'b1;
      t = tenure[due_now[i].extent];
      t.done[due_now[i].region] = 1'b1;
      t.map[due_now[i].region] = 1'b1;
      t.regions_done++;
      if (t.regions_done == CLEAR_REGIONS) begin
        model[due_now[i].extent].state = EXT_ACTIVE;
        model[due_now[i].extent].dirty = 1'b0;
        tenure.delete(due_now[i].extent);
        seen_clear_complete++;
      end
    end

    // Demand raised as its region completed
    if (clear_done.valid && int'(clear_done.extent) == finish_extent &&
        int'(clear_done.region) == finish_region && cycle <= finish_until) begin
      finish_dones++;
      if (finish_dones > 1)
        fail($sformatf(
             "second done event for extent %0d region %0d, demanded as it completed",
             finish_extent,
             finish_region
             ));
    end

    // Any other done event answers a demand
    if (clear_done.valid && !done_matched && multi_mode) begin
      bit asked;
      int extent;
      int region;
      extent = int'(clear_done.extent);
      region = int'(clear_done.region);
      asked  = 1'b0;
      foreach (multi[i]) if (multi[i].extent == extent && multi[i].region == region) asked = 1'b1;
      if (!asked)
        fail($sformatf(
             "done event for extent %0d region %0d that no demand asked for", extent, region));
      else if (tenure.exists(
              extent
          ) && !tenure[extent].stopped && region < CLEAR_REGIONS && !tenure[extent].done[region])
        fail($sformatf(
             "demand for extent %0d region %0d answered before it was cleared", extent, region));
    end else if (clear_done.valid && !done_matched) begin
      if (!(int'(clear_done.extent) == dem_last_extent && int'(clear_done.region) == dem_last_region))
        fail($sformatf(
             "done event for extent %0d region %0d that nothing asked for",
             clear_done.extent,
             clear_done.region
             ));
      else if (!dem_last_reply_expected && tenure.exists(
              dem_last_extent
          ) && !tenure[dem_last_extent].stopped && !tenure[dem_last_extent].done[dem_last_region])
        fail("demand answered for a region that is not cleared");
    end

    // Extent table
    // The comparison depends only on the table, the model and the command in
    // flight, so it is repeated only when one of them changed. This halves the
    // run time of the full-size clear and gives the same verdict.
    skip_extent = cmd_busy_tb ? int'(cmd_tb.extent) : -1;
    if (extents !== checked_extents || model != checked_model || skip_extent != checked_skip) begin
      foreach (model[e]) begin
        if (e == skip_extent) continue;
        if (!entry_equal(extents[e], model[e]))
          fail($sformatf(
               "extent %0d: state %0d owner %0d dirty %0d, model %0d %0d %0d",
               e,
               extents[e].state,
               extents[e].owner,
               extents[e].dirty,
               model[e].state,
               model[e].owner,
               model[e].dirty
               ));
        if (extents[e].state == EXT_FREE && !extents[e].dirty)
          fail($sformatf("extent %0d free and clean", e));
      end
      checked_extents = extents;
      checked_model   = model;
      checked_skip    = skip_extent;
    end

    // Slots and maps
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      int extent;
      if (!clear_active[slot]) continue;
      extent = int'(clear_extent[slot]);
      if (cmd_busy_tb && extent == int'(cmd_tb.extent)) continue;
      if (!tenure.exists(extent) || tenure[extent].stopped) begin
        fail($sformatf("slot %0d clears extent %0d, which is not clearing", slot, extent));
        continue;
      end
      want_map = tenure[extent].map;
      if (clear_map[slot] != want_map)
        fail($sformatf(
             "slot %0d map of extent %0d differs from the admitted zero writes", slot, extent));
    end
    foreach (tenure[extent]) begin
      if (!tenure[extent].stopped && slot_of(
              extent
          ) < 0 && !(cmd_busy_tb && extent == int'(cmd_tb.extent)))
        fail($sformatf("clearing extent %0d has no slot", extent));
    end

    // Release pending from the flip to the end
    if (release_pending != (cmd_busy_tb && cmd_drains && !cmd_done && epoch != cmd_epoch_at_issue))
      fail($sformatf("release pending %0b out of step", release_pending));
    if (!cmd_busy_tb && cmd_status.busy) fail("busy without a command");
  endtask

  // ---- Environment inputs for the next clock edge ----
  task automatic drive();
    int live_count[2];
    int slot;

    // Pretend tracker: idle flags first, then this cycle's admissions
    live_count = '{0, 0};
    for (int i = live.size() - 1; i >= 0; i--) begin
      if (live[i].ends <= cycle) live.delete(i);
    end
    foreach (live[i]) live_count[live[i].epoch]++;
    idle_history.push_back({live_count[1] == 0, live_count[0] == 0});
    while (idle_history.size() > idle_delay) void'(idle_history.pop_front());
    epoch_idle = idle_history[0];

    // One request admitted at a chosen cycle, for the drain races
    if (cycle == inject_cycle &&
        (extents[inject_extent].state == EXT_ACTIVE || extents[inject_extent].state == EXT_CLEARING)) begin
      live.push_back('{inject_extent, epoch, cycle + 200});
      injected++;
    end

    if ($urandom_range(0, 99) < traffic_percent) begin
      int extent;
      extent = ($urandom_range(0, 1) != 0) ? EXTENT_POOL[$urandom_range(0, POOL-1)] :
          $urandom_range(DIRECTED_FIRST, DIRECTED_LAST);
      if (extents[extent].state == EXT_ACTIVE || extents[extent].state == EXT_CLEARING)
        live.push_back('{extent, epoch, cycle + $urandom_range(1, live_max)});
    end

    // Zero writes offered now are taken at the next edge
    clr_ready = ($urandom_range(0, 99) < ready_percent);
    if (clr_valid && clr_ready) take_zero_write();

    // Admissions in order, one a cycle
    due_next = due_report;
    due_report.delete();
    clr_admitted = 1'b0;
    if (qos_queue.size() != 0 && qos_queue[0].ready_at <= cycle && cycle >= admit_pause_until &&
        $urandom_range(
            0, 99
        ) < admit_percent) begin
      zero_write_t w;
      w = qos_queue.pop_front();
      clr_admitted = 1'b1;
      live.push_back('{w.extent, epoch, cycle + $urandom_range(1, 60)});
      if (tenure.exists(w.extent) && !tenure[w.extent].stopped) begin
        tenure_c t;
        t = tenure[w.extent];
        t.admitted[w.region]++;
        if (t.admitted[w.region] == LINES) due_report.push_back('{w.extent, w.region});
      end
    end

    // Demand registered in the cycle its region completes
    if (finish_mode && !dem_on && due_next.size() != 0 && cycle >= dem_low_until) begin
      dem_extent              = due_next[0].extent;
      dem_region              = due_next[0].region;
      dem_on                  = 1'b1;
      dem_pulse               = 1'b0;
      dem_raised_at           = cycle;
      dem_last_extent         = dem_extent;
      dem_last_region         = dem_region;
      dem_reply_expected      = 1'b0;
      dem_watch               = 1'b0;
      dem_stale_seen          = 1'b0;
      dem_last_reply_expected = 1'b0;
      finish_extent           = dem_extent;
      finish_region           = dem_region;
      finish_until            = cycle + 2 * DEMAND_REPLY_LIMIT;
      finish_dones            = 0;
      finishes++;
    end

    // Demand, held until answered or until its extent leaves the slots
    if (dem_on) begin
      bit answered;
      answered = clear_done.valid && int'(clear_done.extent) == dem_extent &&
          int'(clear_done.region) == dem_region;
      if (answered && dem_reply_expected) begin
        seen_demand_reply++;
        if (int'(cycle) - dem_raised_at > reply_longest)
          reply_longest = int'(cycle) - dem_raised_at;
      end
      if (answered && !dem_reply_expected && tenure.exists(dem_extent) && dem_watch)
        seen_demand_marked++;
      if (dem_reply_expected && !answered && cycle > dem_raised_at + DEMAND_REPLY_LIMIT)
        fail($sformatf(
             "no answer to demand for extent %0d region %0d within %0d cycles (raised %0d, slot %0d, state %0d, command %0b op %0d extent %0d)",
             dem_extent,
             dem_region,
             DEMAND_REPLY_LIMIT,
             dem_raised_at,
             slot_of(
                 dem_extent
             ),
             extents[dem_extent].state,
             cmd_busy_tb,
             cmd_tb.op,
             cmd_tb.extent
             ));
      if (answered || (!dem_reply_expected && slot_of(dem_extent) < 0)) begin
        dem_on        = 1'b0;
        dem_watch     = 1'b0;
        dem_low_until = cycle + $urandom_range(1, 4);
      end
    end else if (collide_mode && due_next.size() != 0 && cycle >= dem_low_until) begin
      // A reply due in the cycle a region completes
      dem_extent = -1;
      foreach (EXTENT_POOL[i]) if (slot_of(EXTENT_POOL[i]) < 0) dem_extent = EXTENT_POOL[i];
      dem_region              = $urandom_range(0, CLEAR_REGIONS - 1);
      dem_on                  = 1'b1;
      dem_raised_at           = cycle;
      dem_last_extent         = dem_extent;
      dem_last_region         = dem_region;
      dem_reply_expected      = 1'b1;
      dem_watch               = 1'b0;
      dem_stale_seen          = 1'b0;
      dem_last_reply_expected = 1'b1;
      dem_pulse               = 1'b0;
      collisions++;
    end else if (race_fire) begin
      race_fire = 1'b0;
      races++;
      dem_extent = race_extent;
      dem_region = race_region;
      dem_on = 1'b1;
      dem_raised_at = cycle;
      dem_last_extent = dem_extent;
      dem_last_region = dem_region;
      dem_reply_expected = clear_map[slot_of(dem_extent)][dem_region];
      dem_watch = !dem_reply_expected && tenure[dem_extent].next_count[dem_region] < LINES;
      dem_stale_seen = 1'b0;
      dem_last_reply_expected = dem_reply_expected;
      dem_pulse = ($urandom_range(0, 1) != 0);
      if (dem_pulse) pulses++;
    end else if (demands_on && cycle >= dem_low_until && $urandom_range(0, 199) == 0) begin
      int pick;
      pick = $urandom_range(0, 9);
      slot = $urandom_range(0, CLEAR_SLOTS - 1);
      if (pick < 7 && clear_active[slot]) begin
        dem_extent = int'(clear_extent[slot]);
        dem_region = $urandom_range(0, CLEAR_REGIONS - 1);
      end else if (pick < 9) begin
        dem_extent = EXTENT_POOL[$urandom_range(0, POOL-1)];
        dem_region = $urandom_range(0, CLEAR_REGIONS - 1);
      end else begin
        dem_extent = EXTENT_POOL[$urandom_range(0, POOL-1)];
        dem_region = $urandom_range(0, REGIONS - 1);
      end
      slot = slot_of(dem_extent);
      dem_on = 1'b1;
      dem_raised_at = cycle;
      dem_last_extent = dem_extent;
      dem_last_region = dem_region;
      dem_reply_expected = (slot < 0) || (dem_region >= CLEAR_REGIONS) || clear_map[slot][dem_region];
      dem_watch = !dem_reply_expected && tenure.exists(dem_extent) &&
          tenure[dem_extent].next_count[dem_region] < LINES;
      dem_stale_seen = 1'b0;
      dem_last_reply_expected = dem_reply_expected;
      dem_pulse = ($urandom_range(0, 3) == 0);
      if (dem_pulse) pulses++;
    end

    // A pulse is shown for one cycle only and is still followed to its answer
    demand.valid  = dem_on && !(dem_pulse && cycle != dem_raised_at);
    demand.extent = 9'(dem_extent);
    demand.region = 12'(dem_region);

    if (multi_mode) begin
      for (int i = multi.size() - 1; i >= 0; i--) begin
        if (clear_done.valid && int'(clear_done.extent) == multi[i].extent &&
            int'(clear_done.region) == multi[i].region) begin
          multi.delete(i);
          multi_answered++;
        end else if (cycle > multi[i].raised_at + MULTI_LIMIT) begin
          fail($sformatf(
               "no answer to demand for extent %0d region %0d within %0d cycles",
               multi[i].extent,
               multi[i].region,
               MULTI_LIMIT
               ));
          multi.delete(i);
        end
      end
      slot = $urandom_range(0, CLEAR_SLOTS - 1);
      if (multi.size() < MULTI_MAX && clear_active[slot] && $urandom_range(0, 29) == 0) begin
        multi_demand_t m;
        bit            twice;
        m.extent    = int'(clear_extent[slot]);
        m.region    = $urandom_range(0, CLEAR_REGIONS - 1);
        m.raised_at = cycle;
        twice       = 1'b0;
        foreach (multi[i])
        if (multi[i].extent == m.extent && multi[i].region == m.region) twice = 1'b1;
        if (!twice) multi.push_back(m);
      end
      if (cycle % MULTI_TURN == 0) multi_turn++;
      demand = '0;
      if (multi.size() != 0) begin
        demand.valid  = 1'b1;
        demand.extent = 9'(multi[multi_turn%multi.size()].extent);
        demand.region = 12'(multi[multi_turn%multi.size()].region);
      end
    end
  endtask

  // ---- Command bookkeeping ----
  task automatic command_check();
    int outstanding;
    if (!cmd_busy_tb) return;

    // Entry of the command while it runs
    if (cmd_drains && cycle >= cmd_issued_at + 2 && !cmd_done) begin
      if (extents[cmd_tb.extent].state != EXT_DRAINING)
        fail($sformatf("extent %0d not draining during its release", cmd_tb.extent));
    end

    // Progress of a drain. Before the flip the stopped clear's zero writes
    // must be admitted, after it the old epoch must empty.
    if (cmd_drains && !cmd_done) begin
      bit flipped;
      outstanding = 0;
      flipped     = (epoch != cmd_epoch_at_issue);
      if (!flipped) begin
        foreach (qos_queue[i]) if (qos_queue[i].extent == int'(cmd_tb.extent)) outstanding++;
        if (clr_valid && clr_req.extent == cmd_tb.extent) outstanding++;
      end else begin
        foreach (live[i]) if (live[i].epoch != epoch) outstanding++;
        if (outstanding != 0 && !cmd_waited) begin
          cmd_waited = 1'b1;
          seen_drain_wait++;
        end
      end
      if (outstanding != 0 || flipped != cmd_flipped || cycle < admit_pause_until)
        cmd_quiet_since = cycle;
      cmd_flipped = flipped;
      if (cycle > cmd_quiet_since + DRAIN_SLACK)
        fail($sformatf(
             "release of extent %0d does not end although nothing is in flight", cmd_tb.extent));
    end

    if (!cmd_done) return;

    // End of the command
    if (cmd_status.busy || cmd_status.result != cmd_expect)
      fail($sformatf(
           "command op %0d extent %0d host %0d: result %0d, expected %0d",
           cmd_tb.op,
           cmd_tb.extent,
           cmd_tb.host,
           cmd_status.result,
           cmd_expect
           ));
    if (!entry_equal(extents[cmd_tb.extent], cmd_post))
      fail($sformatf(
           "extent %0d after command: state %0d owner %0d dirty %0d, expected %0d %0d %0d",
           cmd_tb.extent,
           extents[cmd_tb.extent].state,
           extents[cmd_tb.extent].owner,
           extents[cmd_tb.extent].dirty,
           cmd_post.state,
           cmd_post.owner,
           cmd_post.dirty
           ));
    if (cmd_drains) begin
      if (epoch == cmd_epoch_at_issue) fail("release ended without an epoch flip");
      foreach (live[i])
      if (live[i].extent == int'(cmd_tb.extent))
        fail($sformatf("extent %0d released with a request still in flight", cmd_tb.extent));
      foreach (qos_queue[i])
      if (qos_queue[i].extent == int'(cmd_tb.extent))
        fail($sformatf("extent %0d released with a zero write still queued", cmd_tb.extent));
    end else if (epoch != cmd_epoch_at_issue) begin
      fail("epoch flipped by a command that does not release");
    end

    seen_result[cmd_status.result == EXTRES_OK ? 0 : cmd_status.result == EXTRES_INVALID ? 1 :
                cmd_status.result == EXTRES_BUSY ? 2 : 3]++;
    if (cmd_tb.extent < EXTENTS && tenure.exists(
            int'(cmd_tb.extent)
        ) && tenure[int'(cmd_tb.extent)].stopped)
      tenure.delete(int'(cmd_tb.extent));
    model[cmd_tb.extent] = cmd_post;
    if (cmd_post.state == EXT_CLEARING && cmd_expect == EXTRES_OK)
      tenure[int'(cmd_tb.extent)] = new();
    cmd_busy_tb = 1'b0;
  endtask

  // ---- One cycle ----
  // All per-cycle work runs in this one process, and the sequence below only
  // waits for it, so the two never race on a clock edge.
  event stepped;

  always @(negedge clk) begin
    cycle++;
    cmd_valid = 1'b0;
    if (rst_n) begin
      observe();
      command_check();
      drive();
    end else begin
      clr_ready    = 1'b0;
      clr_admitted = 1'b0;
      demand       = '0;
      epoch_idle   = 2'b11;
    end
    ->stepped;
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // ---- Commands ----
  task automatic predict(epm_extcmd_t c, output epm_extres_e result, output epm_extent_t post,
                         output bit drains);
    epm_extent_t entry;
    bit          owned;
    bit          needs_clear;

    entry       = model[c.extent];
    post        = entry;
    drains      = 1'b0;
    result      = EXTRES_INVALID;
    owned       = (entry.state == EXT_ACTIVE) || (entry.state == EXT_CLEARING);
    needs_clear = c.clear || entry.dirty;
    case (c.op)
      EXTCMD_ADD: begin
        if (entry.state == EXT_FREE) begin
          if (needs_clear && clearing_count() == CLEAR_SLOTS) begin
            result = EXTRES_BUSY;
          end else begin
            result     = EXTRES_OK;
            post.state = needs_clear ? EXT_CLEARING : EXT_ACTIVE;
            post.owner = c.host;
          end
        end
      end
      EXTCMD_RELEASE: begin
        if (owned && entry.owner == c.host) begin
          result     = EXTRES_OK;
          post.state = EXT_FREE;
          post.dirty = 1'b1;
          drains     = 1'b1;
        end
      end
      EXTCMD_REASSIGN: begin
        if (owned) begin
          if (entry.state == EXT_ACTIVE && clearing_count() == CLEAR_SLOTS) begin
            result = EXTRES_BUSY;
          end else begin
            result     = EXTRES_OK;
            post.state = EXT_CLEARING;
            post.owner = c.host;
            post.dirty = 1'b1;
            drains     = 1'b1;
          end
        end
      end
      default: ;
    endcase
  endtask

  // Issue at this negedge; admissions pause so no clear finishes under it
  task automatic issue(epm_extcmd_t c);
    epm_extent_t entry;
    entry = model[c.extent];
    predict(c, cmd_expect, cmd_post, cmd_drains);
    if (cmd_expect == EXTRES_OK) begin
      if (c.op == EXTCMD_ADD && c.clear) seen_add_clear_flag++;
      if (c.op == EXTCMD_RELEASE && entry.state == EXT_ACTIVE) seen_release_active++;
      if (c.op == EXTCMD_RELEASE && entry.state == EXT_CLEARING) seen_release_clearing++;
      if (c.op == EXTCMD_REASSIGN && entry.state == EXT_ACTIVE) seen_reassign_active++;
      if (c.op == EXTCMD_REASSIGN && entry.state == EXT_CLEARING) seen_reassign_clearing++;
    end
    if (cmd_expect == EXTRES_BUSY) seen_busy_four++;
    cmd_valid          = 1'b1;
    cmd                = c;
    cmd_tb             = c;
    cmd_busy_tb        = 1'b1;
    cmd_issued_at      = cycle;
    cmd_epoch_at_issue = epoch;
    cmd_quiet_since    = cycle;
    cmd_flipped        = 1'b0;
    cmd_waited         = 1'b0;
    admit_pause_until  = cycle + 3;
  endtask

  // The stopped clear of a released extent no longer sets map bits
  task automatic note_stop();
    if (cmd_drains && tenure.exists(int'(cmd_tb.extent)))
      tenure[int'(cmd_tb.extent)].stopped = 1'b1;
  endtask

  task automatic run(epm_extcmd_e op, int extent, int host, bit clear, epm_extres_e want);
    epm_extcmd_t c;
    int          limit;
    c.op     = op;
    c.extent = 9'(extent);
    c.host   = 4'(host);
    c.clear  = clear;
    issue(c);
    if (cmd_expect != want)
      fail($sformatf(
           "directed command op %0d extent %0d: model predicts %0d, test expects %0d",
           op,
           extent,
           cmd_expect,
           want
           ));
    step();
    step();
    note_stop();
    limit = 20000;
    while (cmd_busy_tb && limit > 0) begin
      step();
      limit--;
    end
    if (cmd_busy_tb) $fatal(1, "command op %0d extent %0d never ended", op, extent);
  endtask

  // Wait until every clear has finished
  task automatic settle_clears(int limit);
    while (tenure.size() != 0 && limit > 0) begin
      step();
      limit--;
    end
    if (tenure.size() != 0) $fatal(1, "clears did not finish");
  endtask

  // ---- Core reset ----
  task automatic core_reset(int cycles);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) step();
    // Outputs of a reset block
    if (clr_valid || clear_active != '0 || cmd_status.busy || cmd_done || release_pending || epoch)
      fail("control outputs not idle in reset");
    foreach (model[e])
      if (extents[e].state != EXT_FREE || !extents[e].dirty)
        fail($sformatf("extent %0d not free and dirty after reset", e));
    rst_n = 1'b1;
  endtask

  // ---- Watchdog ----
  initial watchdog("tb_epm_extent_mgr", 10 * WATCHDOG_CYCLES);

  // ---- Sequence ----
  initial begin
    int unsigned seed;
    int          start;
    int          clear_cycles;
    bit          measure_only;

    if (!$value$plusargs("seed=%d", seed)) seed = 32'd8191;
    measure_only = $test$plusargs("measure");
    void'($urandom(seed));

    cmd_valid    = 1'b0;
    cmd          = '0;
    clr_ready    = 1'b0;
    clr_admitted = 1'b0;
    demand       = '0;
    epoch_idle   = 2'b11;
    model_reset();
    core_reset(4);

    // Full-rate clear of one extent, timed from the command end
    ready_percent   = 100;
    admit_percent   = 100;
    min_delay       = 3;
    max_delay       = 3;
    traffic_percent = 0;
    run(EXTCMD_ADD, 40, 1, 1'b0, EXTRES_OK);
    start = cycle;
    while (model[40].state != EXT_ACTIVE) begin
      step();
      if (cycle > start + 4 * CLEAR_REGIONS * LINES) $fatal(1, "full-rate clear did not finish");
    end
    clear_cycles = cycle - start;
    $display("full-rate clear of %0d regions: %0d cycles (%0.1f a region)", CLEAR_REGIONS,
             clear_cycles, real'(clear_cycles) / CLEAR_REGIONS);
    if (clear_cycles > CLEAR_REGIONS * LINES + 20)
      fail($sformatf(
           "full-rate clear took %0d cycles, more than one zero write a cycle allows", clear_cycles
           ));
    if (measure_only) begin
      // One more edge, so that the extent cover point samples the Active state
      step();
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Directed commands
    ready_percent   = 70;
    admit_percent   = 80;
    min_delay       = 2;
    max_delay       = 10;
    traffic_percent = 30;
    demands_on      = 1'b1;

    run(EXTCMD_ADD, 40, 2, 1'b0, EXTRES_INVALID);
    run(EXTCMD_RELEASE, 40, 2, 1'b0, EXTRES_INVALID);
    run(EXTCMD_RELEASE, 41, 1, 1'b0, EXTRES_INVALID);
    run(EXTCMD_REASSIGN, 41, 1, 1'b0, EXTRES_INVALID);
    run(EXTCMD_NONE, 40, 1, 1'b0, EXTRES_INVALID);
    run(epm_extcmd_e'(3'd4), 40, 1, 1'b0, EXTRES_INVALID);
    run(epm_extcmd_e'(3'd7), 40, 1, 1'b0, EXTRES_INVALID);

    // Demands that meet the walk at a region boundary, at full rate, with the
    // walk one to three lines from the end of a region or just past it
    ready_percent   = 100;
    admit_percent   = 100;
    min_delay       = 3;
    max_delay       = 3;
    traffic_percent = 0;
    demands_on      = 1'b0;
    race_mode       = 1'b1;
    for (int round = 0; round < 4; round++) begin
      race_left = round;
      run(EXTCMD_ADD, DIRECTED_FIRST + 1 + round, 2, 1'b0, EXTRES_OK);
      settle_clears(4 * CLEAR_REGIONS * LINES);
    end
    race_mode = 1'b0;

    // Demand replies in the cycle of a region completion
    collide_mode = 1'b1;
    run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    settle_clears(4 * CLEAR_REGIONS * LINES);
    collide_mode = 1'b0;

    // Demands raised in the cycle their region completes
    finish_mode  = 1'b1;
    for (int round = 0; round < 2; round++) begin
      run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      settle_clears(4 * CLEAR_REGIONS * LINES);
    end
    finish_mode = 1'b0;

    // A request admitted in the last cycle before the flip, with idle flags
    // as late as the drain rule allows and nothing else in flight
    idle_delay  = 3;
    for (int round = 0; round < 3; round++) begin
      wait_cycles(100);
      if (live.size() != 0) fail("requests still in flight before the flip race");
      inject_cycle  = cycle + 1;
      inject_extent = DIRECTED_FIRST + 1;
      run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      settle_clears(4 * CLEAR_REGIONS * LINES);
    end
    idle_delay   = 1;

    // Demand replies in the cycle of a region completion
    collide_mode = 1'b1;
    run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    settle_clears(4 * CLEAR_REGIONS * LINES);
    collide_mode = 1'b0;

    // A request admitted in the last cycle before the flip, with idle flags
    // as late as the drain rule allows and nothing else in flight
    idle_delay   = 3;
    for (int round = 0; round < 3; round++) begin
      wait_cycles(100);
      if (live.size() != 0) fail("requests still in flight before the flip race");
      inject_cycle  = cycle + 1;
      inject_extent = DIRECTED_FIRST + 1;
      run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
      settle_clears(4 * CLEAR_REGIONS * LINES);
    end
    idle_delay = 1;

    // Releases with no traffic and slow admission, so only the stopped
    // clear's zero writes hold them up
    min_delay  = 20;
    max_delay  = 40;
    run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    wait_cycles(700);
    run(EXTCMD_RELEASE, DIRECTED_FIRST + 1, 2, 1'b0, EXTRES_OK);
    run(EXTCMD_REASSIGN, DIRECTED_FIRST + 2, 3, 1'b0, EXTRES_OK);
    wait_cycles(700);
    run(EXTCMD_REASSIGN, DIRECTED_FIRST + 2, 4, 1'b0, EXTRES_OK);
    settle_clears(4 * CLEAR_REGIONS * LINES);
    for (int extent = DIRECTED_FIRST + 2; extent <= DIRECTED_FIRST + 4; extent++)
    run(EXTCMD_RELEASE, extent, model[extent].owner, 1'b0, EXTRES_OK);

    ready_percent   = 70;
    admit_percent   = 80;
    min_delay       = 2;
    max_delay       = 10;
    traffic_percent = 30;
    demands_on      = 1'b1;

    // Release of an active extent under traffic
    wait_cycles(200);
    run(EXTCMD_RELEASE, 40, 1, 1'b0, EXTRES_OK);

    // Four clears, then a fifth needs a slot
    run(EXTCMD_ADD, 40, 3, 1'b1, EXTRES_OK);
    run(EXTCMD_ADD, 41, 4, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, 42, 5, 1'b1, EXTRES_OK);
    run(EXTCMD_ADD, 43, 6, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, 44, 7, 1'b0, EXTRES_BUSY);
    wait_cycles(3000);

    // A clearing extent keeps its slot through a Reassign, so the command
    // ends OK with every slot taken and the fifth Add is still refused
    begin
      int slot_before;
      slot_before = slot_of(42);
      run(EXTCMD_REASSIGN, 42, 8, 1'b0, EXTRES_OK);
      if ($countones(clear_active) != CLEAR_SLOTS || slot_of(42) != slot_before)
        fail($sformatf(
             "reassign of a clearing extent: %0d slots active, extent 42 in slot %0d, was %0d",
             $countones(
                 clear_active
             ),
             slot_of(
                 42
             ),
             slot_before
             ));
    end
    run(EXTCMD_ADD, 44, 7, 1'b0, EXTRES_BUSY);
    wait_cycles(1000);

    // Release of a clearing extent
    run(EXTCMD_RELEASE, 41, 4, 1'b0, EXTRES_OK);
    settle_clears(40 * CLEAR_REGIONS * LINES);

    // Reassign of an active extent, and busy when every slot is taken
    run(EXTCMD_REASSIGN, 40, 9, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, 45, 1, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, 46, 1, 1'b0, EXTRES_OK);
    run(EXTCMD_ADD, 47, 1, 1'b0, EXTRES_OK);
    run(EXTCMD_REASSIGN, 43, 2, 1'b0, EXTRES_BUSY);
    run(EXTCMD_REASSIGN, 45, 2, 1'b0, EXTRES_OK);
    wait_cycles(2000);

    // Core reset in the middle of a drain with clears running
    traffic_percent = 60;
    live_max        = 2000;
    begin
      epm_extcmd_t c;
      c.op     = EXTCMD_RELEASE;
      c.extent = 9'd43;
      c.host   = 4'd6;
      c.clear  = 1'b0;
      issue(c);
      step();
      step();
      note_stop();
      wait_cycles(48);
      if (!cmd_status.busy || !release_pending)
        fail($sformatf(
             "release not pending before the reset (busy %0b pending %0b expect %0d state %0d)",
             cmd_status.busy,
             release_pending,
             cmd_expect,
             extents[43].state
             ));
      else seen_reset_mid++;
    end
    core_reset(3);
    live_max        = 300;
    traffic_percent = 30;

    // A command in the first cycle after the reset
    run(EXTCMD_ADD, 48, 3, 1'b0, EXTRES_OK);
    settle_clears(40 * CLEAR_REGIONS * LINES);

    // Several demands shown in turn, over four clears with traffic
    run(EXTCMD_ADD, 45, 5, 1'b1, EXTRES_OK);
    run(EXTCMD_ADD, 46, 6, 1'b1, EXTRES_OK);
    run(EXTCMD_ADD, 47, 7, 1'b1, EXTRES_OK);
    demands_on = 1'b0;
    multi_mode = 1'b1;
    for (int round = 0; round < 3; round++) begin
      settle_clears(40 * CLEAR_REGIONS * LINES);
      run(EXTCMD_RELEASE, 45 + round, model[45+round].owner, 1'b0, EXTRES_OK);
      run(EXTCMD_ADD, 45 + round, 9, 1'b0, EXTRES_OK);
      run(EXTCMD_REASSIGN, 48, 10 + round, 1'b0, EXTRES_OK);
    end
    settle_clears(40 * CLEAR_REGIONS * LINES);
    while (multi.size() != 0) step();
    multi_mode = 1'b0;
    demands_on = 1'b1;

    // Random commands
    start = cycle;
    while (cycle < start + RANDOM_CYCLES) begin
      epm_extcmd_t c;
      int          pick;
      int          extent;

      extent = EXTENT_POOL[$urandom_range(0, POOL-1)];
      pick = $urandom_range(0, 99);
      c.extent = 9'(extent);
      c.clear = ($urandom_range(0, 3) == 0);
      c.host = 4'($urandom_range(0, 15));
      if (pick < 35) begin
        c.op = EXTCMD_ADD;
      end else if (pick < 70) begin
        c.op = EXTCMD_RELEASE;
        if ($urandom_range(0, 4) != 0) c.host = model[extent].owner;
      end else if (pick < 92) begin
        c.op = EXTCMD_REASSIGN;
      end else begin
        c.op = ($urandom_range(0, 1) != 0) ? EXTCMD_NONE : epm_extcmd_e'(3'($urandom_range(4, 7)));
      end
      idle_delay = $urandom_range(1, 3);
      issue(c);
      step();
      step();
      note_stop();
      while (cmd_busy_tb) step();
      wait_cycles($urandom_range(0, 1500));
    end
    demands_on = 1'b0;
    settle_clears(40 * CLEAR_REGIONS * LINES);
    wait_cycles(20);

    $display(
        "results ok %0d invalid %0d busy %0d, demand races %0d, reply collisions %0d, drain injections %0d",
        seen_result[0], seen_result[1], seen_result[2], races, collisions, injected);
    $display(
        "add with clear flag %0d, release active %0d clearing %0d, reassign active %0d clearing %0d",
        seen_add_clear_flag, seen_release_active, seen_release_clearing, seen_reassign_active,
        seen_reassign_clearing);
    $display(
        "busy %0d, drain waits %0d, clears done %0d, demand walks %0d replies %0d marked %0d, reset mid-drain %0d",
        seen_busy_four, seen_drain_wait, seen_clear_complete, seen_demand_walk, seen_demand_reply,
        seen_demand_marked, seen_reset_mid);
    $display(
        "demands shown in turn: %0d answered, %0d demand writes beside another demanded region",
        multi_answered, multi_parallel);
    $display("demands shown for one cycle %0d, demands raised as their region completed %0d",
             pulses, finishes);
    $display("longest reply to a demand that needs no clear: %0d cycles", reply_longest);
    $display("update port: %0d entry writes, %0d finishes, %0d flips, %0d map sets, %0d map starts",
             seen_update_entry, seen_update_finish, seen_update_flip, seen_update_set,
             seen_update_start);
    if (seen_result[0] == 0 || seen_result[1] == 0 || seen_result[2] == 0 || seen_release_active == 0 ||
        seen_release_clearing == 0 || seen_reassign_active == 0 || seen_reassign_clearing == 0 ||
        seen_busy_four == 0 || seen_drain_wait == 0 || seen_clear_complete == 0 ||
        seen_demand_walk == 0 || seen_demand_reply == 0 || seen_reset_mid == 0 || races < 8 ||
        collisions < 4 || injected < 3 || multi_answered < 20 || multi_parallel == 0 ||
        pulses < 8 || finishes < 4 || seen_update_entry == 0 || seen_update_finish == 0 ||
        seen_update_flip == 0 || seen_update_set == 0 || seen_update_start == 0)
      fail("a required case was never reached");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
