// ============================================================================
// tb_epm_clear_race.sv  Demand and park races of the clear engine
// ============================================================================

module tb_epm_clear_race
  import epm_pkg::*;
  import epm_decode_pkg::*;
  import epm_tb_util_pkg::*;
#(
    parameter int CLEAR_REGIONS = 16
);

  localparam int LINES = 1024;
  localparam int QUEUES = 2;
  localparam int POOL_SLOTS = 4;
  localparam int POOL_SLOT_W = $clog2(POOL_SLOTS);
  localparam int ADMIT_DELAY = 3;
  localparam int CLEAR_LIMIT = 8 * CLEAR_REGIONS * LINES;

  // The engine registers each admission report, so a region completes in
  // the cycle after its last zero write is admitted
  localparam int REPORT_DELAY = 1;

  // Last zero write of a region held at the admission head
  localparam int HOLD_RACE = 10;
  localparam int HOLD_WINDOW = 12;
  localparam int HOLD_PARK = 8;

  // Park release after its region is cleared, from the hold's demand turn,
  // its demand register, the engine's demand register, the reply and the
  // done event, with slack for one reply that waits behind a completion
  localparam int PARK_BOUND = 16;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---- Engine ----
  epm_slot_cmd_t                                                    start;
  logic            [CLEAR_SLOTS-1:0]                                slot_free;
  logic            [CLEAR_SLOTS-1:0]                                slot_quiet;
  logic                                                             finish_valid;
  epm_extent_id_t                                                   finish_extent;
  logic            [CLEAR_SLOTS-1:0]                                clear_active;
  epm_extent_id_t  [CLEAR_SLOTS-1:0]                                clear_extent;
  epm_clear_map_t  [CLEAR_SLOTS-1:0]                                clear_map;
  epm_region_evt_t                                                  clear_done;
  logic                                                             unused_map_set;
  epm_slot_t                                                        unused_map_set_slot;
  logic            [   REGION_W-1:0]                                unused_map_set_region;
  logic                                                             clr_valid;
  epm_dec_req_t                                                     clr_req;
  logic                                                             clr_demand;
  logic                                                             clr_demand_busy;
  logic                                                             clr_ready;
  logic                                                             clr_admitted;
  epm_region_evt_t                                                  engine_demand;
  epm_region_evt_t                                                  tb_demand;
  bit                                                               use_hold;

  // ---- Parks ----
  logic            [     QUEUES-1:0]                                head_valid;
  logic            [     QUEUES-1:0]                                head_hold;
  logic            [     QUEUES-1:0][POOL_SLOT_W-1:0]               head_slot;
  logic            [     QUEUES-1:0][       SC_W-1:0]               head_sc;
  logic            [     QUEUES-1:0][            0:0]               queue_pool;
  epm_extent_id_t  [            0:0][ POOL_SLOTS-1:0]               slot_extent;
  logic            [            0:0][ POOL_SLOTS-1:0][REGION_W-1:0] slot_region;
  epm_region_evt_t                                                  hold_demand;
  logic            [     QUEUES-1:0]                                park_take;
  logic            [     QUEUES-1:0]                                park_valid;
  logic            [     QUEUES-1:0]                                park_ready;
  logic            [     QUEUES-1:0][POOL_SLOT_W-1:0]               unused_park_slot;
  logic            [     QUEUES-1:0][       SC_W-1:0]               unused_park_sc;
  logic            [     QUEUES-1:0]                                unused_keep_valid;
  logic            [     QUEUES-1:0]                                unused_keep_ready;
  logic            [     QUEUES-1:0][POOL_SLOT_W-1:0]               unused_keep_slot;
  logic            [     QUEUES-1:0][       SC_W-1:0]               unused_keep_sc;
  logic            [     QUEUES-1:0]                                park_grant;

  assign engine_demand = use_hold ? hold_demand : tb_demand;

  epm_clear_engine #(
      .CLEAR_REGIONS(CLEAR_REGIONS)
  ) u_engine (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_reserve_valid  (1'b0),
      .i_reserve_slot   ('0),
      .i_stop_valid     (1'b0),
      .i_stop_slot      ('0),
      .o_slot_free      (slot_free),
      .o_slot_quiet     (slot_quiet),
      .o_finish_valid   (finish_valid),
      .o_finish_extent  (finish_extent),
      .o_clear_active   (clear_active),
      .o_clear_extent   (clear_extent),
      .o_clear_map      (clear_map),
      .o_clear_done     (clear_done),
      .o_map_set        (unused_map_set),
      .o_map_set_slot   (unused_map_set_slot),
      .o_map_set_region (unused_map_set_region),
      .o_clr_valid      (clr_valid),
      .o_clr_req        (clr_req),
      .o_clr_demand     (clr_demand),
      .o_clr_demand_busy(clr_demand_busy),
      .i_clr_ready      (clr_ready),
      .i_clr_admitted   (clr_admitted),
      .i_demand         (engine_demand)
  );

  epm_qos_hold #(
      .QUEUES    (QUEUES),
      .NPOOLS    (1),
      .POOL_SLOTS(POOL_SLOTS)
  ) u_hold (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_head_valid  (head_valid),
      .i_head_hold   (head_hold),
      .i_head_slot   (head_slot),
      .i_head_sc     (head_sc),
      .i_queue_pool  (queue_pool),
      .i_pool_flush  (1'b0),
      .i_slot_extent (slot_extent),
      .i_slot_region (slot_region),
      .i_slot_stale  ('0),
      .i_clear_active(clear_active),
      .i_clear_extent(clear_extent),
      .i_clear_done  (clear_done),
      .o_demand      (hold_demand),
      .o_park_take   (park_take),
      .o_park_valid  (park_valid),
      .o_park_ready  (park_ready),
      .o_park_slot   (unused_park_slot),
      .o_park_sc     (unused_park_sc),
      .i_park_grant  (park_grant),
      .o_keep_valid  (unused_keep_valid),
      .o_keep_ready  (unused_keep_ready),
      .o_keep_slot   (unused_keep_slot),
      .o_keep_sc     (unused_keep_sc)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // One clear at a time. Write k of every region must follow write k - 1,
  // whichever walk sends it, and never follow the region's done event.
  int cycle = 0;
  bit clearing = 1'b0;
  int clear_slot;
  int clear_extent_id;
  int next_k              [CLEAR_REGIONS];
  int admitted            [CLEAR_REGIONS];
  int completed_at        [CLEAR_REGIONS];
  bit done_seen           [CLEAR_REGIONS];
  bit demand_walked       [CLEAR_REGIONS];
  int last_bg_region;
  int last_open_at = -100;

  // Demand to completion, against the limit of 4,096 cycles for the region
  // and for each other demanded region open when the demand was raised
  localparam int DEMAND_REGION_LIMIT = 4096;
  int demand_first_at[CLEAR_REGIONS];
  int demand_others[CLEAR_REGIONS];
  int demand_waits = 0;
  int demand_wait_max = 0;

  typedef struct {
    int region;
    int k;
    bit demand;
    int ready_at;
  } zero_write_t;

  zero_write_t handed           [$];

  // Held last write of one region
  int          hold_region = -1;
  int          hold_cycles;
  bit          hold_armed;
  int          hold_admit_at;
  int          hold_handed_at;

  // ---- Planned stimulus ----
  typedef struct {
    int from;
    int length;
    int region;
  } demand_plan_t;

  demand_plan_t demand_plan[$];

  typedef struct {
    int at;
    int queue;
    int region;
  } park_plan_t;

  park_plan_t park_plan    [     $];
  int         park_taken_at[QUEUES];
  int         park_region  [QUEUES];
  bit         park_watch   [QUEUES];

  // ---- Trial state ----
  typedef enum {
    TRIAL_NONE,
    TRIAL_RACE,
    TRIAL_WINDOW,
    TRIAL_PARK,
    TRIAL_RESUME
  } trial_e;

  trial_e trial_kind = TRIAL_NONE;
  int     trial_offset;
  int     trial_region;
  int     trial_k;
  bit     trial_fired;
  int     trial_raised_at;
  int     trial_order;
  int     trial_orders            [3];

  // ---- Stimulus reached ----
  int     seen_busy_four = 0;
  int     seen_race_offset        [int];
  int     seen_window_inside = 0;
  int     seen_window_before = 0;
  int     seen_window_after = 0;
  int     seen_park_late = 0;
  int     park_late_max = 0;
  int     seen_park_early = 0;
  int     seen_park_pair = 0;
  int     seen_resume_after = 0;
  int     seen_resume_step        [int];
  int     seen_duplicate = 0;

  // ---- Device address from the DRAM fields, by the address map ----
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

  // Regions whose demand walk has started and whose last write is not admitted
  function automatic int demand_walks_open();
    int count = 0;
    for (int r = 0; r < CLEAR_REGIONS; r++) begin
      if (demand_walked[r] && admitted[r] < LINES) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Zero writes
  // ==========================================================================

  task automatic take_zero_write();
    logic        [36:0] d;
    int                 extent;
    int                 region;
    int                 k;
    zero_write_t        w;

    d      = device_address(clr_req);
    extent = int'(d[36:28]);
    region = int'(d[27:16]);
    k      = int'({d[15:13], d[7:6], d[12:10], d[9:8]});
    if (clr_req.source != SRC_CLEAR || !clr_req.is_write) fail("zero write is not a clear write");
    if (!clearing || extent != clear_extent_id) begin
      fail($sformatf("cycle %0d: zero write to extent %0d, which is not clearing", cycle, extent));
      return;
    end
    if (int'(clr_req.extent) != extent || int'(clr_req.region) != region)
      fail($sformatf(
           "cycle %0d: zero write names extent %0d region %0d, address has %0d %0d",
           cycle,
           clr_req.extent,
           clr_req.region,
           extent,
           region
           ));
    if (region >= CLEAR_REGIONS) begin
      fail($sformatf("cycle %0d: zero write to region %0d beyond the clear", cycle, region));
      return;
    end
    if (done_seen[region] || clear_map[clear_slot][region])
      fail($sformatf(
           "cycle %0d: zero write %0d of region %0d after its done event", cycle, k, region));
    if (k != next_k[region])
      fail($sformatf(
           "cycle %0d: region %0d zero write %0d (%s walk), expected write %0d",
           cycle,
           region,
           k,
           clr_demand ? "demand" : "background",
           next_k[region]
           ));
    next_k[region] = k + 1;

    // First write of a demand walk, against the background walk's last write
    if (clr_demand && !clr_demand_busy)
      fail($sformatf("cycle %0d: demand zero write without the demand busy flag", cycle));
    if (clr_demand && !demand_walked[region]) begin
      demand_walked[region] = 1'b1;
      if (trial_kind == TRIAL_RESUME && trial_fired && last_bg_region >= 0) begin
        if (region == last_bg_region && k > 0) begin
          seen_resume_step[k] = 1;
        end else if (region > last_bg_region) begin
          seen_resume_after++;
        end
      end
    end
    if (!clr_demand) last_bg_region = region;

    if (region == hold_region && k == LINES - 1) hold_handed_at = cycle;

    // Triggers of the window and resume trials
    if (!clr_demand && !trial_fired) begin
      if (trial_kind == TRIAL_WINDOW && region == trial_region && k == LINES - 8) begin
        trial_fired     = 1'b1;
        trial_raised_at = cycle + 1 + trial_offset;
        plan_demand(trial_raised_at, 4, region);
      end
      if (trial_kind == TRIAL_RESUME && region == trial_region && k == trial_k) begin
        trial_fired = 1'b1;
        for (int i = 0; i < 3; i++) begin
          if (trial_orders[i] >= 0) plan_demand(cycle + 1 + 5 * i, 4, trial_orders[i]);
        end
      end
    end

    w.region   = region;
    w.k        = k;
    w.demand   = clr_demand;
    w.ready_at = cycle + ADMIT_DELAY;
    handed.push_back(w);
  endtask

  task automatic note_demand(int region);
    if (use_hold || demand_first_at[region] >= 0 || admitted[region] == LINES) return;
    demand_first_at[region] = cycle;
    demand_others[region]   = 0;
    for (int r = 0; r < CLEAR_REGIONS; r++) begin
      if (r != region && demand_first_at[r] >= 0 && admitted[r] < LINES) demand_others[region]++;
    end
  endtask

  task automatic check_demand_wait(int region);
    int waited;
    int limit;
    if (demand_first_at[region] < 0) return;
    waited = cycle - demand_first_at[region];
    limit  = DEMAND_REGION_LIMIT * (demand_others[region] + 1);
    demand_waits++;
    if (waited > demand_wait_max) demand_wait_max = waited;
    if (waited > limit)
      fail($sformatf(
           "cycle %0d: region %0d cleared %0d cycles after its demand, limit %0d with %0d other demanded regions",
           cycle,
           region,
           waited,
           limit,
           demand_others[region]
           ));
  endtask

  task automatic plan_demand(int from, int length, int region);
    demand_plan_t p;
    p.from   = from;
    p.length = length;
    p.region = region;
    demand_plan.push_back(p);
  endtask

  task automatic plan_park(int at, int queue, int region);
    park_plan_t p;
    p.at     = at;
    p.queue  = queue;
    p.region = region;
    park_plan.push_back(p);
  endtask

  // ==========================================================================
  // Inputs for the next clock edge
  // ==========================================================================

  task automatic drive();
    start        = '0;
    clr_ready    = 1'b1;
    clr_admitted = 1'b0;
    tb_demand    = '0;
    head_valid   = '0;
    head_hold    = '0;
    park_grant   = park_ready;

    // Admission in order, one report a cycle
    if (handed.size() != 0) begin
      if (handed[0].region == hold_region && handed[0].k == LINES - 1 && !hold_armed) begin
        hold_armed         = 1'b1;
        hold_admit_at      = cycle + hold_cycles;
        handed[0].ready_at = hold_admit_at;
        held_write_armed();
      end
      if (handed[0].ready_at <= cycle) begin
        clr_admitted = 1'b1;
        admitted[handed[0].region]++;
        if (admitted[handed[0].region] == LINES) begin
          completed_at[handed[0].region] = cycle;
          check_demand_wait(handed[0].region);
        end
        void'(handed.pop_front());
      end
    end

    // Demands
    for (int i = demand_plan.size() - 1; i >= 0; i--) begin
      if (cycle >= demand_plan[i].from + demand_plan[i].length) demand_plan.delete(i);
    end
    foreach (demand_plan[i]) begin
      if (cycle >= demand_plan[i].from) begin
        tb_demand.valid  = 1'b1;
        tb_demand.extent = epm_extent_id_t'(clear_extent_id);
        tb_demand.region = REGION_W'(demand_plan[i].region);
        note_demand(demand_plan[i].region);
        break;
      end
    end

    // Host writes reaching their queue head
    for (int i = park_plan.size() - 1; i >= 0; i--) begin
      if (park_plan[i].at == cycle) begin
        int q;
        q                 = park_plan[i].queue;
        head_valid[q]     = 1'b1;
        head_hold[q]      = 1'b1;
        head_slot[q]      = POOL_SLOT_W'(q);
        head_sc[q]        = '0;
        slot_extent[0][q] = epm_extent_id_t'(clear_extent_id);
        slot_region[0][q] = REGION_W'(park_plan[i].region);
        park_plan.delete(i);
      end
    end
  endtask

  // Stimulus timed from the admission cycle of a held last write
  task automatic held_write_armed();
    case (trial_kind)
      TRIAL_RACE: begin
        plan_demand(hold_admit_at + trial_offset, 4, trial_region);
        if (demand_walks_open() >= 4) seen_busy_four++;
      end
      TRIAL_PARK: begin
        // The done event is seen in the cycle after the region completes
        plan_park(hold_admit_at + REPORT_DELAY + 1 + trial_offset, 0, trial_region);
        if (trial_offset % 2 != 0)
          plan_park(hold_admit_at + REPORT_DELAY + 2 + trial_offset, 1, trial_region);
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Outputs before the next clock edge
  // ==========================================================================

  task automatic observe();
    if (clr_valid && clr_ready) take_zero_write();

    // Done events: a completion, or a reply to a demand
    if (clear_done.valid && clearing && int'(clear_done.extent) == clear_extent_id &&
        int'(clear_done.region) < CLEAR_REGIONS) begin
      int region;
      region = int'(clear_done.region);
      if (admitted[region] != LINES)
        fail($sformatf(
             "cycle %0d: done event of region %0d after %0d of %0d zero writes",
             cycle,
             region,
             admitted[region],
             LINES
             ));
      done_seen[region] = 1'b1;
    end

    // Demand busy flag: raised while a demand walk holds a region, and
    // lowered within two cycles of the last one's completion
    if (demand_walks_open() != 0) begin
      last_open_at = cycle;
      if (!clr_demand_busy)
        fail($sformatf("cycle %0d: demand walk open without the demand busy flag", cycle));
    end else if (clr_demand_busy && cycle > last_open_at + REPORT_DELAY + 2) begin
      fail($sformatf(
           "cycle %0d: demand busy flag with no demand walk since cycle %0d", cycle, last_open_at));
    end

    if (clearing) begin
      for (int r = 0; r < CLEAR_REGIONS; r++) begin
        if (clear_map[clear_slot][r] && admitted[r] != LINES)
          fail($sformatf(
               "cycle %0d: map bit of region %0d set after %0d zero writes", cycle, r, admitted[r]
               ));
        if (admitted[r] == LINES && !done_seen[r] && cycle > completed_at[r] + REPORT_DELAY + 1)
          fail($sformatf(
               "cycle %0d: region %0d completed in cycle %0d without a done event",
               cycle,
               r,
               completed_at[r]
               ));
      end
    end

    // Parks
    for (int q = 0; q < QUEUES; q++) begin
      if (head_valid[q]) begin
        if (!park_take[q]) fail($sformatf("cycle %0d: park %0d did not take its write", cycle, q));
        park_taken_at[q] = cycle;
        park_region[q]   = int'(slot_region[0][q]);
        park_watch[q]    = 1'b1;
      end
      if (park_watch[q] && park_ready[q]) begin
        int region;
        int from;
        region = park_region[q];
        park_watch[q] = 1'b0;
        if (admitted[region] != LINES)
          fail($sformatf(
               "cycle %0d: park %0d released before region %0d was cleared", cycle, q, region));
        from = (park_taken_at[q] > completed_at[region]) ? park_taken_at[q] : completed_at[region];
        if (cycle - from > PARK_BOUND)
          fail($sformatf(
               "cycle %0d: park %0d taken in cycle %0d released %0d cycles after region %0d was cleared in cycle %0d, limit %0d",
               cycle,
               q,
               park_taken_at[q],
               cycle - from,
               region,
               completed_at[region],
               PARK_BOUND
               ));
        if (park_taken_at[q] > completed_at[region] + REPORT_DELAY + 1) begin
          seen_park_late++;
          if (cycle - park_taken_at[q] > park_late_max) park_late_max = cycle - park_taken_at[q];
        end else seen_park_early++;
      end
      if (park_watch[q] && admitted[park_region[q]] == LINES &&
          cycle > completed_at[park_region[q]] + PARK_BOUND &&
          cycle > park_taken_at[q] + PARK_BOUND) begin
        fail($sformatf(
             "cycle %0d: park %0d for cleared region %0d never released", cycle, q, park_region[q]
             ));
        park_watch[q] = 1'b0;
      end
    end

    // End of the clear
    if (finish_valid) begin
      if (!clearing || int'(finish_extent) != clear_extent_id)
        fail($sformatf(
             "cycle %0d: finish of extent %0d, which is not clearing", cycle, finish_extent));
      for (int r = 0; r < CLEAR_REGIONS; r++) begin
        if (next_k[r] != LINES || admitted[r] != LINES)
          fail($sformatf(
               "cycle %0d: clear finished with region %0d at %0d zero writes", cycle, r, next_k[r]
               ));
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    #1;
    observe();
    @(posedge clk);
    cycle++;
  endtask

  // ==========================================================================
  // Trials
  // ==========================================================================

  task automatic begin_clear(int trial, trial_e kind);
    int slot;
    slot = trial % CLEAR_SLOTS;
    while (!slot_free[slot]) step();
    clear_slot      = slot;
    clear_extent_id = 64 + trial;
    for (int r = 0; r < CLEAR_REGIONS; r++) begin
      next_k[r]          = 0;
      admitted[r]        = 0;
      completed_at[r]    = 1 << 30;
      demand_first_at[r] = -1;
      done_seen[r]       = 1'b0;
      demand_walked[r]   = 1'b0;
    end
    last_bg_region = -1;
    hold_region    = -1;
    hold_armed     = 1'b0;
    hold_handed_at = -1;
    trial_kind     = kind;
    trial_fired    = 1'b0;
    @(negedge clk);
    drive();
    start.valid  = 1'b1;
    start.slot   = epm_slot_t'(slot);
    start.extent = epm_extent_id_t'(clear_extent_id);
    #1;
    observe();
    @(posedge clk);
    cycle++;
    clearing = 1'b1;
  endtask

  // Runs the clear to its end and checks that every region finished
  task automatic end_clear();
    int limit;
    limit = CLEAR_LIMIT;
    while (!finish_valid && limit > 0) begin
      step();
      limit--;
    end
    if (limit == 0) $fatal(1, "clear of extent %0d did not finish", clear_extent_id);
    step();
    step();
    for (int r = 0; r < CLEAR_REGIONS; r++) begin
      if (admitted[r] != LINES || !done_seen[r])
        fail($sformatf(
             "extent %0d region %0d: %0d zero writes admitted, done event %0b",
             clear_extent_id,
             r,
             admitted[r],
             done_seen[r]
             ));
    end
    clearing   = 1'b0;
    trial_kind = TRIAL_NONE;
    demand_plan.delete();
    park_plan.delete();
  endtask

  task automatic wait_until_k(int region, int k);
    int limit;
    limit = CLEAR_LIMIT;
    while (next_k[region] < k && limit > 0) begin
      step();
      limit--;
    end
    if (limit == 0) $fatal(1, "region %0d never reached zero write %0d", region, k);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // A demand for region R in each cycle from t - 4 to t + 2 around its
  // completion t, the cycle after the admission of its last write, with four
  // demand walks busy, a fifth demand waiting and duplicate demands for R
  // before it
  task automatic race_trial(int trial, int offset);
    int region;
    region       = 9;
    trial_offset = offset;
    trial_region = region;
    begin_clear(trial, TRIAL_RACE);
    plan_demand(cycle + 2, 4, region);
    wait_until_k(region, 400);

    // Duplicate while a walk is free
    plan_demand(cycle + 1, 4, region);
    wait_cycles(6);
    if (next_k[region] < 400 + 6 - 2) fail("demand walk stalled by a duplicate demand");
    seen_duplicate++;

    // Three more walks, a fifth demand that waits, and a duplicate
    for (int i = 0; i < 3; i++) plan_demand(cycle + 1 + 5 * i, 4, region + 1 + i);
    plan_demand(cycle + 16, 4, region + 4);
    plan_demand(cycle + 21, 4, region);
    hold_region = region;
    hold_cycles = HOLD_RACE;
    end_clear();
    seen_race_offset[offset] = 1;
  endtask

  // A demand for a region in each cycle from eight writes before the
  // background walk hands off its last write until after that write's delayed
  // admission
  task automatic window_trial(int trial, int offset);
    int region;
    region       = offset % 8;
    trial_offset = offset;
    trial_region = region;
    begin_clear(trial, TRIAL_WINDOW);
    hold_region = region;
    hold_cycles = HOLD_WINDOW;
    while (!hold_armed || cycle <= hold_admit_at + REPORT_DELAY + 2) step();
    if (!trial_fired) begin
      fail($sformatf("window trial %0d: the walk never reached region %0d", trial, region));
    end else if (trial_raised_at < hold_handed_at) begin
      seen_window_before++;
    end else if (trial_raised_at <= hold_admit_at) begin
      seen_window_inside++;
    end else begin
      seen_window_after++;
    end
    end_clear();
  endtask

  // A write to region R parked in each cycle from t - 4 to t + 3 around R's
  // done event t, with a second park of R one cycle later in odd trials
  task automatic park_trial(int trial, int offset);
    int region;
    region       = (trial * 3) % 8;
    trial_offset = offset;
    trial_region = region;
    use_hold     = 1'b1;
    begin_clear(trial, TRIAL_PARK);
    hold_region = region;
    hold_cycles = HOLD_PARK;
    if (offset % 2 != 0) seen_park_pair++;
    end_clear();
    for (int q = 0; q < QUEUES; q++) begin
      if (park_watch[q]) fail($sformatf("park %0d still waits at the end of the clear", q));
      park_watch[q] = 1'b0;
    end
    wait_cycles(PARK_BOUND);
    if (park_valid != '0) fail("a park is still full after the clear");
    use_hold = 1'b0;
  endtask

  // Demands for the region the background walk is writing, the one it has
  // just finished sending and the next one, with the walk at write k of its
  // region. Only the current region is taken over, from write k.
  task automatic resume_trial(int trial, int offset);
    int current;
    int earlier;
    int later;
    trial_offset = offset;
    trial_region = 1 + trial % 4;
    trial_k      = (16 * offset + offset % 16) % LINES;
    current      = trial_region;
    earlier      = current - 1;
    later        = current + 1;
    case (trial % 3)
      0: trial_orders = '{current, earlier, later};
      1: trial_orders = '{earlier, current, later};
      default: trial_orders = '{later, earlier, current};
    endcase
    begin_clear(trial, TRIAL_RESUME);
    end_clear();
    if (!trial_fired)
      fail($sformatf(
           "resume trial %0d: region %0d write %0d never reached", trial, trial_region, trial_k));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial watchdog("tb_epm_clear_race", 64'd80_000_000);

  // +only=race, window, park or resume runs one kind of trial, for debug
  initial begin
    int    trial;
    string only;
    if (!$value$plusargs("only=%s", only)) only = "";
    start        = '0;
    clr_ready    = 1'b0;
    clr_admitted = 1'b0;
    tb_demand    = '0;
    use_hold     = 1'b0;
    head_valid   = '0;
    head_hold    = '0;
    head_slot    = '0;
    head_sc      = '0;
    queue_pool   = '0;
    slot_extent  = '0;
    slot_region  = '0;
    park_grant   = '0;
    foreach (park_watch[q]) park_watch[q] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    trial = 0;

    for (int offset = -3; offset <= 2 + REPORT_DELAY; offset++) begin
      if (only == "" || only == "race") race_trial(trial, offset);
      trial++;
    end
    $display("demand races around a region completion: %0d trials, %0d with four walks busy",
             seen_race_offset.num(), seen_busy_four);

    for (int offset = 0; offset <= 7 + ADMIT_DELAY + HOLD_WINDOW + 3; offset++) begin
      if (only == "" || only == "window") window_trial(trial, offset);
      trial++;
    end
    $display(
        "demands around a handed last write: %0d before, %0d between hand-off and admission, %0d after",
        seen_window_before, seen_window_inside, seen_window_after);

    for (int offset = -4; offset <= 3; offset++) begin
      if (only == "" || only == "park") park_trial(trial, offset);
      trial++;
    end
    $display(
        "parks around a done event: %0d before it, %0d after it (released within %0d cycles, limit %0d), %0d trials with two parks",
        seen_park_early, seen_park_late, park_late_max, PARK_BOUND, seen_park_pair);

    for (int offset = 0; offset < 64; offset++) begin
      if (only == "" || only == "resume") resume_trial(trial, offset);
      trial++;
    end
    $display("demand walks taking over the walked region at %0d write positions, %0d ahead of it",
             seen_resume_step.num(), seen_resume_after);

    $display("demanded regions cleared: %0d, longest from demand to completion %0d cycles",
             demand_waits, demand_wait_max);

    if (only != "") $fatal(1, "only the %s trials ran", only);
    check_stimulus("race trials with four demand walks busy", seen_busy_four, 6);
    check_stimulus("duplicate demands", seen_duplicate, 6);
    check_stimulus("demanded regions timed to completion", demand_waits, 100);
    check_stimulus("demands between hand-off and admission", seen_window_inside, HOLD_WINDOW);
    check_stimulus("parks written after the done event", seen_park_late, 3);
    check_stimulus("parks written before the done event", seen_park_early, 3);
    check_stimulus("takeovers of the walked region", seen_resume_step.num(), 32);
    check_stimulus("demand walks ahead of the background walk", seen_resume_after, 16);
    finish_test();
  end

endmodule
