// ============================================================================
// tb_epm_qos.sv  Ingress QoS unit testbench
// ============================================================================

module tb_epm_qos #(
    parameter bit SWITCHED = 1'b0
);
  import epm_pkg::*;
  import epm_tb_util_pkg::*;

  localparam int NLANES = SWITCHED ? 2 : 4;
  localparam int NHOSTS = SWITCHED ? MAX_HOSTS : NLANES;
  localparam int SC = SUBCHANNELS;
  localparam int BANK_SLOTS = 32;
  localparam int STALL_LIMIT = 4000;
  localparam int FAILURE_LIMIT = 20;
  localparam longint WATCHDOG_TIME = 64'd300_000 * 10;
  localparam int unsigned DEFAULT_SEED = 32'd1;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  initial watchdog("tb_epm_qos", WATCHDOG_TIME);

  // ---- DUT ----
  epm_qos_host_t   [  MAX_HOSTS-1:0]             qos_host;
  epm_qos_global_t                               qos_global;
  logic            [     NLANES-1:0]             req_valid;
  epm_dec_req_t    [     NLANES-1:0]             req;
  epm_line_t       [     NLANES-1:0]             req_data;
  logic            [     NLANES-1:0]             lane_flush;
  logic                                          release_pending;
  epm_extent_id_t                                release_extent;
  logic                                          clr_valid;
  epm_dec_req_t                                  clr_req;
  logic                                          clr_demand;
  logic                                          clr_demand_busy;
  logic                                          clr_ready;
  logic                                          scrub_valid;
  epm_dec_req_t                                  scrub_req;
  epm_line_t                                     scrub_data;
  logic                                          scrub_ready;
  logic            [CLEAR_SLOTS-1:0]             clear_active;
  epm_extent_id_t  [CLEAR_SLOTS-1:0]             clear_extent;
  epm_region_evt_t                               clear_done;
  epm_region_evt_t                               demand;
  logic            [         SC-1:0][ ENTRY_W:0] free_read;
  logic            [         SC-1:0][ ENTRY_W:0] free_write;
  epm_retire_evt_t [     NLANES-1:0]             port_retire;
  epm_retire_evt_t [            5:0]             trk_retire;
  logic            [            1:0]             adm_valid;
  epm_dec_req_t    [            1:0]             adm_req;
  epm_line_t       [            1:0]             adm_data;
  epm_credit_evt_t [            1:0]             credit_evt;
  logic            [  MAX_HOSTS-1:0][HINT_W-1:0] hint;

  epm_qos #(
      .NLANES  (NLANES),
      .SWITCHED(SWITCHED)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qos_host    (qos_host),
      .i_qos_global  (qos_global),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .i_req_data    (req_data),
      .i_lane_flush  (lane_flush),
      .i_release_pending(release_pending),
      .i_release_extent (release_extent),
      .i_clr_valid   (clr_valid),
      .i_clr_req     (clr_req),
      .i_clr_demand  (clr_demand),
      .i_clr_demand_busy(clr_demand_busy),
      .o_clr_ready   (clr_ready),
      .i_scrub_valid (scrub_valid),
      .i_scrub_req   (scrub_req),
      .i_scrub_data  (scrub_data),
      .o_scrub_ready (scrub_ready),
      .i_clear_active(clear_active),
      .i_clear_extent(clear_extent),
      .i_clear_done  (clear_done),
      .o_demand      (demand),
      .i_free_read   (free_read),
      .i_free_write  (free_write),
      .i_port_retire (port_retire),
      .i_trk_retire  (trk_retire),
      .o_adm_valid   (adm_valid),
      .o_adm_req     (adm_req),
      .o_adm_data    (adm_data),
      .o_credit_evt  (credit_evt),
      .o_hint        (hint)
  );

  // ---- Requests ----
  // The request record is private to this testbench, so it is not in its own file
  // verilator lint_off DECLFILENAME
  class request_c;
    int           id;
    int           host;
    int           cls;
    int           lane;
    int           arrival;
    bit           is_write;
    bit           held;
    epm_dec_req_t fields;
    epm_line_t    data;
  endclass
  // verilator lint_on DECLFILENAME

  // ---- Stimulus settings, changed by each phase ----
  bit              [   NLANES-1:0] lane_enable;
  int                              arrival_pct;
  int                              write_pct;
  int                              lat_pct;
  bit              [       SC-1:0] sc_mask;
  bit              [MAX_HOSTS-1:0] host_enable;
  bit              [MAX_HOSTS-1:0] host_lat_only;
  bit              [MAX_HOSTS-1:0] host_bw_only;
  int                              retire_min;
  int                              retire_max;
  int                              free_min;
  int                              free_max;
  bit                              tracker_frozen;
  int                              uncleared_pct;
  int                              same_line_pct;
  int                              host_sc           [MAX_HOSTS];
  bit                              clear_source_on;
  bit                              clear_demand_flag;
  bit                              scrub_source_on;
  bit                              demand_responder;

  // ---- Test state ----
  epm_rng                          rng;
  int unsigned                     cycle = 0;
  epm_stall_watchdog               stall = new("admission", STALL_LIMIT);
  int                              next_id = 1;

  request_c                        queue_of          [MAX_HOSTS] [   2] [$];
  request_c                        last_write        [MAX_HOSTS] [   2];
  request_c                        by_tag            [MAX_HOSTS] [TAGS];
  int                              tag_busy          [MAX_HOSTS] [TAGS];
  int                              credits           [MAX_HOSTS] [   2];
  int                              granted           [MAX_HOSTS] [   2];
  int                              returned          [MAX_HOSTS] [   2];
  int                              lane_slots        [   NLANES];

  // Tracker model
  int                              free_model_read   [       SC];
  int                              free_model_write  [       SC];
  int                              free_due          [        $];
  int                              free_sc           [        $];
  bit                              free_write_kind   [        $];

  // Outstanding reads and their retire events
  int                              reads_granted     [MAX_HOSTS];
  int                              max_outstanding   [MAX_HOSTS];
  int                              retire_due        [        $];
  int                              retire_host       [        $];
  int                              retire_lane       [        $];
  int                              retires_by_cycle  [MAX_HOSTS] [   $];

  // Background sources
  epm_dec_req_t                    clear_sent        [        $];
  bit                              clear_sent_demand [        $];
  epm_dec_req_t                    scrub_sent        [        $];
  epm_line_t                       scrub_sent_data   [        $];
  int                              clear_serial;
  int                              scrub_serial;
  int                              demand_reply_due;
  epm_region_evt_t                 demand_seen;

  // Measurements
  int                              reads_past_park;
  int                              grants_by_sc      [       SC];
  int                              park_cls;
  int                              sc_mark           [       SC];
  int grants_total, grants_lat, grants_bw, bypass_grants, clear_grants, scrub_grants;
  int grants_of_host[MAX_HOSTS];
  int first_grant_delay[$];
  int lat_delays[$];
  int two_grant_cycles;
  int last_bypass_cycle = -10;
  int last_grant_cycle[MAX_HOSTS];
  int clear_beside_bypass;
  int deferred_cycles;

  function automatic epm_line_t random_line();
    epm_line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = rng.next();
    return value;
  endfunction

  // ---- Settings ----
  task automatic default_settings();
    for (int host = 0; host < MAX_HOSTS; host++) begin
      qos_host[host].lat_enable  = 1'b1;
      qos_host[host].cap_mode    = 1'b0;
      qos_host[host].token_rate  = 16'd256;
      qos_host[host].token_depth = 16'd64;
      qos_host[host].read_limit  = SWITCHED ? 9'd16 : 9'd128;
      qos_host[host].credits_lat = SWITCHED ? 6'd1 : 6'd8;
      qos_host[host].credits_bw  = SWITCHED ? 6'd3 : 6'd24;
    end
    qos_global.rsv_read       = 5'd4;
    qos_global.rsv_write      = 5'd2;
    qos_global.clear_min_rate = 16'd16;
    qos_global.scrub_min_rate = 16'd0;
  endtask

  task automatic reset_credits(int host);
    credits[host][CLASS_LAT] = int'(qos_host[host].credits_lat);
    credits[host][CLASS_BW]  = int'(qos_host[host].credits_bw);
  endtask

  task automatic traffic(int arrival, int writes, int lat);
    arrival_pct = arrival;
    write_pct   = writes;
    lat_pct     = lat;
  endtask

  // ---- Arrivals ----
  // A shot is one directed request on one lane, sent in the next cycle
  int shot_lane[NLANES];
  int shot_host[NLANES];
  int shot_cls[NLANES];
  int shot_write[NLANES];
  int shot_sc[NLANES];

  task automatic shot(int lane, int host, int cls, bit is_write, int sc);
    shot_lane[lane]  = 1;
    shot_host[lane]  = host;
    shot_cls[lane]   = cls;
    shot_write[lane] = is_write;
    shot_sc[lane]    = sc;
  endtask

  task automatic drive_arrivals();
    req_valid = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      request_c r;
      int       host;
      int       cls;
      int       tag;
      int       sc;
      bit       is_write;
      bit       is_shot;

      req[lane]       = '0;
      req_data[lane]  = '0;
      is_shot         = (shot_lane[lane] != 0);
      shot_lane[lane] = 0;
      if (lane_flush[lane]) continue;
      if (!is_shot && (!lane_enable[lane] || !rng.chance(32'(arrival_pct)))) continue;
      if (SWITCHED && lane_slots[lane] >= BANK_SLOTS) continue;

      if (SWITCHED) begin
        int enabled[$];
        enabled.delete();
        for (int h = 0; h < NHOSTS; h++) if (host_enable[h]) enabled.push_back(h);
        if (enabled.size() == 0) continue;
        host = enabled[rng.below(32'(enabled.size()))];
      end else begin
        host = lane;
      end
      if (!is_shot && !host_enable[host]) continue;
      cls = rng.chance(32'(lat_pct)) ? CLASS_LAT : CLASS_BW;
      if (host_lat_only[host]) cls = CLASS_LAT;
      if (host_bw_only[host]) cls = CLASS_BW;
      is_write = rng.chance(32'(write_pct));
      do sc = rng.range(0, SC - 1); while (!sc_mask[sc]);
      if (host_sc[host] >= 0) sc = host_sc[host];
      if (is_shot) begin
        host     = SWITCHED ? shot_host[lane] : lane;
        cls      = shot_cls[lane];
        is_write = shot_write[lane];
        sc       = shot_sc[lane];
      end
      if (credits[host][cls] == 0) begin
        if (is_shot) fail("directed request without a credit");
        continue;
      end
      tag = -1;
      for (int i = 0; i < TAGS; i++) begin
        if (!tag_busy[host][i]) begin
          tag = i;
          break;
        end
      end
      if (tag < 0) continue;

      r    = new();
      r.id = next_id;
      next_id++;
      r.host             = host;
      r.cls              = cls;
      r.lane             = lane;
      // The monitor labels this cycle one higher, at the edge that ends it
      r.arrival          = int'(cycle) + 1;
      r.is_write         = is_write;
      r.data             = r.is_write ? random_line() : '0;
      r.fields           = '0;
      r.fields.source    = SRC_HOST;
      r.fields.is_write  = r.is_write;
      r.fields.cls       = epm_class_e'(cls);
      r.fields.lane      = epm_lane_t'(lane);
      r.fields.host      = epm_host_t'(host);
      r.fields.tag       = epm_tag_t'(tag);
      r.fields.sc        = 2'(sc);
      r.fields.dram.row  = 17'(r.id);
      r.fields.dram.col  = 6'(rng.next());
      r.fields.extent    = 9'(100 + host);
      r.fields.region    = 12'(rng.range(0, 7));
      r.held             = r.is_write && rng.chance(32'(uncleared_pct));
      r.fields.uncleared = r.held;
      // A read of the line of the last write of its host and class
      if (!r.is_write && last_write[host][cls] != null && rng.chance(32'(same_line_pct))) begin
        r.fields.sc   = last_write[host][cls].fields.sc;
        r.fields.dram = last_write[host][cls].fields.dram;
      end
      if (r.is_write) last_write[host][cls] = r;

      credits[host][cls]--;
      tag_busy[host][tag] = 1;
      by_tag[host][tag]   = r;
      queue_of[host][cls].push_back(r);
      lane_slots[lane]++;

      req_valid[lane] = 1'b1;
      req[lane]       = r.fields;
      req_data[lane]  = r.data;
      // The direct build ignores the message's host and lane fields
      if (!SWITCHED) begin
        req[lane].host = epm_host_t'(rng.next());
        req[lane].lane = epm_lane_t'(rng.next());
      end
    end
  endtask

  // ---- Background sources ----
  task automatic drive_background();
    if (clr_valid && clr_ready) begin
      clear_sent.push_back(clr_req);
      clear_sent_demand.push_back(clr_demand);
    end
    if (scrub_valid && scrub_ready) begin
      scrub_sent.push_back(scrub_req);
      scrub_sent_data.push_back(scrub_data);
    end
    if (!clr_valid || clr_ready) begin
      clr_valid        = clear_source_on;
      clr_req          = '0;
      clr_req.source   = SRC_CLEAR;
      clr_req.is_write = 1'b1;
      clr_req.sc       = 2'(rng.range(0, SC - 1));
      clr_req.dram.row = 17'(clear_serial);
      clear_serial++;
      clr_req.extent = 9'd300;
      clr_demand     = clear_demand_flag;
    end
    if (!scrub_valid || scrub_ready) begin
      scrub_valid        = scrub_source_on;
      scrub_req          = '0;
      scrub_req.source   = SRC_SCRUB;
      scrub_req.is_write = rng.chance(50);
      scrub_req.sc       = 2'(rng.range(0, SC - 1));
      scrub_req.dram.row = 17'(scrub_serial);
      scrub_serial++;
      scrub_data = scrub_req.is_write ? random_line() : '0;
    end
  endtask

  // ---- Tracker and port models ----
  task automatic drive_models();
    // Entries free up after a random stay in the tracker
    while (!tracker_frozen && free_due.size() > 0 && free_due[0] <= int'(cycle)) begin
      int sc;
      void'(free_due.pop_front());
      sc = free_sc.pop_front();
      if (free_write_kind.pop_front()) free_model_write[sc] = free_model_write[sc] + 1;
      else free_model_read[sc] = free_model_read[sc] + 1;
    end
    for (int sc = 0; sc < SC; sc++) begin
      free_read[sc]  = (ENTRY_W + 1)'(free_model_read[sc]);
      free_write[sc] = (ENTRY_W + 1)'(free_model_write[sc]);
    end

    // Read retire events, one per source a cycle
    port_retire = '0;
    trk_retire  = '0;
    for (int i = 0; i < retire_due.size(); i++) begin
      if (retire_due[i] > int'(cycle)) continue;
      if (retire_lane[i] >= 0 && !port_retire[retire_lane[i]].valid) begin
        port_retire[retire_lane[i]].valid = 1'b1;
        port_retire[retire_lane[i]].host  = epm_host_t'(retire_host[i]);
      end else if (retire_lane[i] < 0 && !trk_retire[-retire_lane[i]-1].valid) begin
        trk_retire[-retire_lane[i]-1].valid = 1'b1;
        trk_retire[-retire_lane[i]-1].host  = epm_host_t'(retire_host[i]);
      end else begin
        continue;
      end
      retire_due.delete(i);
      retire_host.delete(i);
      retire_lane.delete(i);
      i--;
    end

    // The clear engine answers a demand a few cycles later, and reports other
    // regions, never used by the held writes, as its walk passes them
    clear_done = '0;
    if (demand_responder && rng.below(10) == 0) begin
      clear_done.valid = 1'b1;
      clear_done.extent = 9'(100 + rng.range(0, 1));
      clear_done.region = (clear_done.extent == 9'd100) ? 12'(8 + rng.range(0, 7)) :
          12'(rng.range(0, 7));
    end
    if (demand_responder && demand.valid) begin
      if (demand_reply_due < 0) begin
        demand_reply_due = int'(cycle) + rng.range(2, 8);
        demand_seen      = demand;
      end else if (int'(cycle) >= demand_reply_due) begin
        clear_done       = demand_seen;
        demand_reply_due = -1;
      end
    end
  endtask

  // ---- Release of an extent ----
  // The epoch flip of a Release is driven at the same edge as the arrivals,
  // and its cycle is labelled like theirs.
  bit release_rise;
  int release_hold_cycles;
  int stale_label = -1;
  int stale_extent = -1;
  int stale_grants;

  task automatic drive_release();
    if (release_rise) begin
      release_rise    = 1'b0;
      release_pending = 1'b1;
      stale_label     = int'(cycle) + 1;
    end else if (release_hold_cycles > 0) begin
      release_hold_cycles--;
    end else begin
      release_pending = 1'b0;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_release();
      drive_arrivals();
      drive_background();
      drive_models();
    end
  end

  // ---- Monitor ----
  int retire_seen_total[MAX_HOSTS];

  function automatic int retires_until(int host, int upto);
    int count;
    count = 0;
    foreach (retires_by_cycle[host][i]) begin
      if (retires_by_cycle[host][i] <= upto) count++;
    end
    return count;
  endfunction

  // Arrival to stage B of a request that goes through the pool, alone and
  // beside a bypassed read of the same cycle
  localparam int POOL_PATH_CYCLES = 3;
  localparam int BESIDE_BYPASS_CYCLES = 4;
  localparam int GRANT_TO_STAGE_B = 2;

  // Host and lane of the token commit phase
  localparam int COMMIT_HOST = 3;
  localparam int COMMIT_LANE = SWITCHED ? 0 : 3;

  // Reservations seen by stage A. Its grant comes two cycles before stage B
  // and uses the settings of the cycle before the grant, because they pass a
  // register in the unit.
  localparam int RSV_WINDOW = 4;

  int rsv_read_seen [RSV_WINDOW];
  int rsv_write_seen[RSV_WINDOW];

  function automatic int lowest_seen(int values[RSV_WINDOW]);
    int lowest;
    lowest = values[0];
    for (int i = 1; i < RSV_WINDOW; i++) if (values[i] < lowest) lowest = values[i];
    return lowest;
  endfunction

  task automatic monitor();
    bit [1:0] host_write_lane_valid;
    int       host_write_lane       [2];

    for (int i = RSV_WINDOW - 1; i > 0; i--) begin
      rsv_read_seen[i]  = rsv_read_seen[i-1];
      rsv_write_seen[i] = rsv_write_seen[i-1];
    end
    rsv_read_seen[0]  = int'(qos_global.rsv_read);
    rsv_write_seen[0] = int'(qos_global.rsv_write);

    // Retire events of this cycle
    for (int lane = 0; lane < NLANES; lane++) begin
      if (port_retire[lane].valid) retires_by_cycle[port_retire[lane].host].push_back(int'(cycle));
    end
    for (int e = 0; e < 6; e++) begin
      if (trk_retire[e].valid) retires_by_cycle[trk_retire[e].host].push_back(int'(cycle));
    end

    if (&adm_valid && adm_req[0].sc == adm_req[1].sc) fail("two admissions to one subchannel");
    if (adm_valid != '0) begin
      stall.progress(cycle);
      if (&adm_valid) two_grant_cycles++;
    end

    host_write_lane_valid = '0;
    for (int k = 0; k < 2; k++) begin
      epm_dec_req_t got;
      int           sc;
      bit           lat;

      if (!adm_valid[k]) continue;
      got = adm_req[k];
      sc  = int'(got.sc);
      lat = (got.source == SRC_HOST) && (got.cls == CLASS_LAT);
      grants_total++;
      grants_by_sc[sc]++;

      // Resources reserved at stage A
      if (got.is_write) begin
        if (free_model_write[sc] < 1 + (lat ? 0 : lowest_seen(rsv_write_seen))) begin
          fail($sformatf(
               "write to subchannel %0d admitted with %0d free entries (rsv %p lat %0d src %0d k %0d)",
               sc,
               free_model_write[sc],
               rsv_write_seen,
               lat,
               got.source,
               k
               ));
        end
        free_model_write[sc]--;
      end else begin
        if (free_model_read[sc] < 1 + (lat ? 0 : lowest_seen(rsv_read_seen))) begin
          fail($sformatf(
               "read to subchannel %0d admitted with %0d free entries", sc, free_model_read[sc]));
        end
        free_model_read[sc]--;
      end
      free_due.push_back(int'(cycle) + rng.range(free_min, free_max));
      free_sc.push_back(sc);
      free_write_kind.push_back(got.is_write);

      if (got.source == SRC_HOST) begin
        request_c r;
        int       host;
        host = int'(got.host);
        if (host >= NHOSTS || !tag_busy[host][got.tag]) fail("grant for a request never sent");
        r = by_tag[host][got.tag];
        if (queue_of[host][r.cls].size() != 0 && queue_of[host][r.cls][0] == r) begin
          void'(queue_of[host][r.cls].pop_front());
        end else if (queue_of[host][r.cls].size() > 1 && queue_of[host][r.cls][1] == r &&
                     !r.is_write && queue_of[host][r.cls][0].held &&
                     {queue_of[host][r.cls][0].fields.sc, queue_of[host][r.cls][0].fields.dram} !=
                     {r.fields.sc, r.fields.dram}) begin
          // A read of another line passes a write parked for its region
          queue_of[host][r.cls].delete(1);
          reads_past_park++;
        end else begin
          fail($sformatf(
               "host %0d class %0d request %0d granted out of arrival order", host, r.cls, r.id));
        end
        if (got.is_write != r.is_write || got.sc != r.fields.sc || got.dram != r.fields.dram ||
            got.extent != r.fields.extent || got.region != r.fields.region || int'(got.lane) != r.lane ||
            int'(got.cls) != r.cls) begin
          fail($sformatf("granted request %0d fields differ from the arrival", r.id));
        end
        if (r.is_write && adm_data[k] != r.data) fail($sformatf("write %0d data differs", r.id));
        if (r.held && !hold_released(r) && !got.stale)
          fail($sformatf("held write %0d granted before its region was cleared", r.id));

        // Requests of a released extent queued when its epoch flipped are
        // stale. Those fetched in the flip cycle or the next may be either.
        if (r.fields.extent == 9'(stale_extent) && r.arrival <= stale_label) begin
          if (!got.stale && int'(cycle) >= stale_label + 2)
            fail($sformatf("request %0d of released extent %0d not marked stale", r.id, stale_extent));
        end else if (got.stale) begin
          fail($sformatf("request %0d marked stale without a release of its extent", r.id));
        end
        if (got.stale) stale_grants++;
        if (r.is_write) begin
          // One write a cycle from any pool bank
          for (int other = 0; other < k; other++) begin
            if (host_write_lane_valid[other] && host_write_lane[other] == r.lane) begin
              fail("two writes from one pool bank in a cycle");
            end
          end
          host_write_lane_valid[k] = 1'b1;
          host_write_lane[k]       = r.lane;
        end else begin
          int limit_cycle;
          // Retires reach the limit two cycles after the event, stage A sits one
          // (bypass) or two cycles before stage B
          limit_cycle = int'(cycle) - ((int'(cycle) == r.arrival + 1) ? 3 : 4);
          reads_granted[host]++;
          if (reads_granted[host] - retires_until(host, int'(cycle)) > max_outstanding[host]) begin
            max_outstanding[host] = reads_granted[host] - retires_until(host, int'(cycle));
          end
          if (reads_granted[host] - retires_until(
                  host, limit_cycle
              ) > int'(qos_host[host].read_limit)) begin
            fail($sformatf("host %0d over its outstanding-read limit", host));
          end
          retire_due.push_back(int'(cycle) + rng.range(retire_min, retire_max));
          retire_host.push_back(host);
          retire_lane.push_back(rng.chance(25) ? -1 - rng.range(0, 5) : r.lane);
        end
        granted[host][r.cls]++;
        grants_of_host[host]++;
        if (r.cls == CLASS_LAT) begin
          grants_lat++;
          lat_delays.push_back(int'(cycle) - r.arrival);
        end else grants_bw++;
        if (int'(cycle) == r.arrival + 1) begin
          bypass_grants++;
          last_bypass_cycle = int'(cycle);
        end
        first_grant_delay.push_back(int'(cycle) - r.arrival);
        last_grant_cycle[host] = int'(cycle);
        tag_busy[host][got.tag] = 0;
      end else if (got.source == SRC_CLEAR) begin
        clear_grants++;
        if (int'(cycle) == last_bypass_cycle + 1) clear_beside_bypass++;
        if (clear_sent.size() == 0 || got != clear_sent[0])
          fail("clear request out of order or altered");
        if (!got.is_write || adm_data[k] != '0) fail("clear grant is not a zero write");
        void'(clear_sent.pop_front());
        void'(clear_sent_demand.pop_front());
      end else if (got.source == SRC_SCRUB) begin
        scrub_grants++;
        if (scrub_sent.size() == 0 || got != scrub_sent[0])
          fail("scrub request out of order or altered");
        if (got.is_write && adm_data[k] != scrub_sent_data[0])
          fail("scrub write-back data differs");
        void'(scrub_sent.pop_front());
        void'(scrub_sent_data.pop_front());
      end else begin
        fail("grant with an unknown source");
      end
    end

    // Credits: one per host grant, never ahead of the grants
    for (int k = 0; k < 2; k++) begin
      int host;
      int cls;
      if (!credit_evt[k].valid) continue;
      host = int'(credit_evt[k].host);
      cls  = int'(credit_evt[k].cls);
      returned[host][cls]++;
      if (returned[host][cls] > granted[host][cls])
        fail($sformatf("credit for host %0d without a grant", host));
      if (!SWITCHED && int'(credit_evt[k].lane) != host) fail("direct credit on another lane");
      credits[host][cls]++;
      lane_slots[credit_evt[k].lane]--;
    end

    if (u_dut.u_fetch.defer_busy) deferred_cycles++;

    stall.check(cycle, work_waiting());
  endtask

  function automatic bit work_waiting();
    for (int host = 0; host < NHOSTS; host++) begin
      for (int cls = 0; cls < 2; cls++) if (queue_of[host][cls].size() != 0) return 1'b1;
    end
    return (clear_sent.size() != 0) || (scrub_sent.size() != 0);
  endfunction

  // Held writes: released once their region was reported cleared
  epm_region_evt_t cleared         [$];
  int              cleared_cycle   [$];
  int              slot_left_cycle;

  function automatic bit hold_released(request_c r);
    foreach (cleared[i]) begin
      if (cleared[i].extent == r.fields.extent && cleared[i].region == r.fields.region &&
          cleared_cycle[i] >= r.arrival) begin
        return 1'b1;
      end
    end
    return !(clear_active[0] && clear_extent[0] == r.fields.extent) ||
        (slot_left_cycle >= r.arrival);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_cycle = cycle;
      if (clear_done.valid) begin
        cleared.push_back(clear_done);
        cleared_cycle.push_back(int'(cycle));
      end
      monitor();
    end
  end

  // ---- Lane flush ----
  // Every queued request of the lane's hosts is dropped, with no grant and no
  // credit, and the port starts again with its full credits.
  // The flush is driven between edges, as the arrivals are. Driven at an
  // edge it raced the monitor, which then counted a grant of the cycle before
  // for a request that the flush had already dropped.
  task automatic start_flush(int lane);
    @(negedge clk);
    for (int l = 0; l < NLANES; l++) begin
      if (SWITCHED || l == lane) lane_flush[l] = 1'b1;
    end
    for (int host = 0; host < NHOSTS; host++) begin
      if (!SWITCHED && host != lane) continue;
      for (int cls = 0; cls < 2; cls++) begin
        while (queue_of[host][cls].size() > 0) begin
          request_c r;
          r = queue_of[host][cls].pop_front();
          tag_busy[host][r.fields.tag] = 0;
        end
      end
      reset_credits(host);
      granted[host]  = '{0, 0};
      returned[host] = '{0, 0};
    end
    for (int l = 0; l < NLANES; l++) begin
      if (SWITCHED || l == lane) lane_slots[l] = 0;
    end
  endtask

  task automatic end_flush();
    @(negedge clk);
    lane_flush = '0;
  endtask

  // ---- Helpers for the phases ----
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(int limit);
    arrival_pct     = 0;
    clear_source_on = 1'b0;
    scrub_source_on = 1'b0;
    tracker_frozen  = 1'b0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (!work_waiting() && !clr_valid && !scrub_valid) break;
    end
    wait_cycles(10);
    if (work_waiting()) fail("requests left after the drain");
  endtask

  task automatic note_phase(string name);
    check_phase = name;
    $display("tb_epm_qos: cycle %0d phase %s", cycle, name);
  endtask

  function automatic int count_delays(int delay);
    int count;
    count = 0;
    foreach (first_grant_delay[i]) if (first_grant_delay[i] == delay) count++;
    return count;
  endfunction

  // ---- Sequence ----
  initial begin
    int unsigned seed;
    int mark;
    int grants_before;
    int expected;
    int held_read;
    int held_write;

    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    rng           = new(seed);
    failure_limit = FAILURE_LIMIT;
    check_phase   = "reset";

    default_settings();
    foreach (host_sc[host]) host_sc[host] = -1;
    req_valid         = '0;
    req               = '0;
    req_data          = '0;
    lane_flush        = '0;
    release_pending   = 1'b0;
    release_extent    = '0;
    release_rise      = 1'b0;
    release_hold_cycles = 0;
    clr_valid         = 1'b0;
    clr_req           = '0;
    clr_demand        = 1'b0;
    clr_demand_busy   = 1'b0;
    scrub_valid       = 1'b0;
    scrub_req         = '0;
    scrub_data        = '0;
    clear_active      = '0;
    clear_extent      = '0;
    clear_done        = '0;
    port_retire       = '0;
    trk_retire        = '0;
    lane_enable       = '1;
    host_enable       = '1;
    host_lat_only     = '0;
    host_bw_only      = '0;
    sc_mask           = '1;
    retire_min        = 20;
    retire_max        = 300;
    free_min          = 5;
    free_max          = 200;
    tracker_frozen    = 1'b0;
    uncleared_pct     = 0;
    clear_source_on   = 1'b0;
    clear_demand_flag = 1'b0;
    scrub_source_on   = 1'b0;
    demand_responder  = 1'b0;
    demand_reply_due  = -1;
    slot_left_cycle   = -1;
    traffic(0, 0, 0);
    for (int sc = 0; sc < SC; sc++) begin
      free_model_read[sc]  = PART_ENTRIES;
      free_model_write[sc] = PART_ENTRIES;
      free_read[sc]        = 6'(PART_ENTRIES);
      free_write[sc]       = 6'(PART_ENTRIES);
    end
    for (int host = 0; host < MAX_HOSTS; host++) reset_credits(host);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait_cycles(5);

    // ---- Idle path ----
    // A read reaching an idle unit is in stage B the next cycle. A write takes
    // stage A and the pool read. A second read of the same cycle does too, one
    // cycle later, because stage A grants nothing in the cycle after a bypass.
    note_phase("idle path");
    retire_min = 2;
    retire_max = 10;
    for (int i = 0; i < 40; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b0,
           rng.range(0, SC - 1));
      wait_cycles(12);
    end
    if (count_delays(1) != 40 || first_grant_delay.size() != 40)
      fail($sformatf("idle reads did not take one cycle: %p", first_grant_delay));
    first_grant_delay.delete();
    for (int i = 0; i < 20; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b1,
           rng.range(0, SC - 1));
      wait_cycles(12);
    end
    if (count_delays(POOL_PATH_CYCLES) != 20)
      fail($sformatf("idle writes did not take %0d cycles", POOL_PATH_CYCLES));
    first_grant_delay.delete();
    for (int i = 0; i < 20; i++) begin
      shot(0, 0, CLASS_LAT, 1'b0, 0);
      shot(1, 1, CLASS_LAT, 1'b0, 1);
      wait_cycles(12);
    end
    if (count_delays(1) != 20 || count_delays(BESIDE_BYPASS_CYCLES) != 20)
      fail($sformatf("two idle reads: expected one bypass and one stage A: %p", first_grant_delay));
    first_grant_delay.delete();

    // ---- Idle path beside the background clear ----
    // Zero writes waiting for idle capacity leave the bypass open. Eight
    // writes held in every partition keep the clear off idle capacity, and a
    // minimum rate of 0 keeps it from rank 3.
    note_phase("bypass beside a waiting clear");
    wait (free_due.size() == 0);
    qos_global.clear_min_rate = 16'd0;
    for (int sc = 0; sc < SC; sc++) free_model_write[sc] = PART_ENTRIES - 8;
    clear_source_on = 1'b1;
    wait_cycles(20);
    mark = clear_grants;
    for (int i = 0; i < 40; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b0,
           rng.range(0, SC - 1));
      wait_cycles(12);
    end
    if (clear_sent.size() == 0) fail("no zero write waited in the clear queue");
    if (clear_grants != mark) fail("zero write granted without idle capacity");
    if (count_delays(1) != 40 || first_grant_delay.size() != 40)
      fail($sformatf("reads beside a waiting clear did not bypass: %p", first_grant_delay));
    first_grant_delay.delete();

    // A clear behind its minimum rate, or lifted by a demand walk, ranks
    // above the bandwidth class, so a read takes stage A. No write room keeps
    // the clear waiting.
    note_phase("stage A beside a raised clear");
    qos_global.clear_min_rate = 16'd1024;
    for (int sc = 0; sc < SC; sc++) free_model_write[sc] = int'(qos_global.rsv_write);
    wait_cycles(20);
    for (int i = 0; i < 20; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b0,
           rng.range(0, SC - 1));
      wait_cycles(12);
    end
    clr_demand_busy = 1'b1;
    wait_cycles(20);
    for (int i = 0; i < 20; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b0,
           rng.range(0, SC - 1));
      wait_cycles(12);
    end
    if (count_delays(POOL_PATH_CYCLES) != 40 || first_grant_delay.size() != 40)
      fail($sformatf("reads beside a raised clear did not take stage A: %p", first_grant_delay));
    first_grant_delay.delete();
    clr_demand_busy = 1'b0;
    qos_global.clear_min_rate = 16'd0;
    for (int sc = 0; sc < SC; sc++) free_model_write[sc] = PART_ENTRIES;
    drain(5000);

    // With idle capacity the clear is granted in most cycles. A read still
    // bypasses, and a zero write granted in the cycle before is deferred
    // behind it at stage B.
    note_phase("bypass beside a running clear");
    free_min = 2;
    free_max = 20;
    clear_source_on = 1'b1;
    for (int i = 0; i < 200; i++) begin
      int lane;
      lane = rng.range(0, NLANES - 1);
      shot(lane, SWITCHED ? rng.range(0, NHOSTS - 1) : lane, rng.range(0, 1), 1'b0,
           rng.range(0, SC - 1));
      wait_cycles(rng.range(12, 30));
    end
    if (first_grant_delay.size() != 200 || count_delays(1) != 200)
      fail($sformatf("reads beside a running clear did not bypass: %p", first_grant_delay));
    check_stimulus("zero writes admitted in the cycle after a bypass", clear_beside_bypass, 1);
    check_stimulus("cycles with deferred zero writes", deferred_cycles, 1);
    $display("tb_epm_qos: beside a running clear %0d zero writes followed a bypass, %0d cycles deferred",
             clear_beside_bypass, deferred_cycles);
    first_grant_delay.delete();
    drain(5000);
    default_settings();
    free_min = 5;
    free_max = 200;

    // ---- Random traffic ----
    note_phase("random");
    retire_min = 20;
    retire_max = 300;
    traffic(60, 35, 25);
    clear_source_on = 1'b1;
    scrub_source_on = 1'b1;
    mark = int'(cycle);
    while (int'(cycle) < mark + 30000) begin
      wait_cycles(1);
      if (rng.below(2000) == 0) begin
        int lane;
        lane = rng.range(0, NLANES - 1);
        start_flush(lane);
        wait_cycles(rng.range(1, 12));
        end_flush();
      end
      if (rng.below(5000) == 0) begin
        @(negedge clk);
        qos_global.rsv_read  = 5'(rng.range(0, 8));
        qos_global.rsv_write = 5'(rng.range(0, 8));
      end
    end
    check_stimulus("cycles with two admissions", two_grant_cycles, 1000);
    drain(5000);
    default_settings();

    // ---- Latency class first ----
    // A bandwidth backlog on subchannel 0 must not delay a latency read there
    note_phase("latency first");
    first_grant_delay.delete();
    qos_host[0].credits_bw = 6'd24;
    reset_credits(0);
    retire_min = 2;
    retire_max = 10;
    host_bw_only[0] = 1'b1;
    host_lat_only[SWITCHED?1 : NLANES-1] = 1'b1;
    host_enable = '0;
    host_enable[0] = 1'b1;
    sc_mask = 4'b0001;
    free_min = 2;
    free_max = 6;
    traffic(100, 30, 0);
    lane_enable = '0;
    lane_enable[0] = 1'b1;
    wait_cycles(200);
    first_grant_delay.delete();
    lat_delays.delete();
    for (int i = 0; i < 50; i++) begin
      shot(NLANES - 1, 1, CLASS_LAT, 1'b0, 0);
      wait_cycles(rng.range(8, 20));
    end
    if (lat_delays.size() != 50) fail("latency reads lost behind the bandwidth backlog");
    foreach (lat_delays[i]) begin
      if (lat_delays[i] != POOL_PATH_CYCLES)
        fail($sformatf("latency read took %0d cycles behind a backlog", lat_delays[i]));
    end
    host_bw_only = '0;
    host_lat_only = '0;
    host_enable = '1;
    lane_enable = '1;
    sc_mask = '1;
    drain(5000);

    // ---- Latency reservation ----
    note_phase("reservation");
    qos_host[1].credits_lat = 6'd8;
    reset_credits(1);
    wait (free_due.size() == 0);
    tracker_frozen = 1'b1;
    wait_cycles(2);
    held_read = free_model_read[0] - int'(qos_global.rsv_read);
    held_write = free_model_write[0] - int'(qos_global.rsv_write);
    free_model_read[0] = int'(qos_global.rsv_read);
    free_model_write[0] = int'(qos_global.rsv_write);
    wait_cycles(2);
    grants_before = grants_total;
    for (int i = 0; i < 6; i++) begin
      shot(0, 0, CLASS_BW, 1'b0, 0);
      wait_cycles(2);
      shot(0, 0, CLASS_BW, 1'b1, 0);
      wait_cycles(2);
    end
    wait_cycles(20);
    if (grants_total != grants_before) fail("bandwidth class took reserved entries");
    // The latency host takes every reserved entry and nothing more
    for (int i = 0; i < 8; i++) begin
      shot(NLANES - 1, 1, CLASS_LAT, i < int'(qos_global.rsv_write) || i == 7, 0);
      wait_cycles(6);
    end
    wait_cycles(20);
    if (grants_total != grants_before + int'(qos_global.rsv_read) + int'(qos_global.rsv_write)) begin
      fail($sformatf(
           "latency class got %0d entries, not the %0d reserved",
           grants_total - grants_before,
           int'(qos_global.rsv_read) + int'(qos_global.rsv_write)
           ));
    end
    free_model_read[0] += held_read;
    free_model_write[0] += held_write;
    tracker_frozen = 1'b0;
    drain(5000);

    // ---- Outstanding-read limit ----
    note_phase("read limit");
    qos_host[0].read_limit = 9'd3;
    retire_min = 100;
    retire_max = 200;
    host_enable = '0;
    host_enable[0] = 1'b1;
    lane_enable = '0;
    lane_enable[0] = 1'b1;
    traffic(100, 0, 30);
    mark = reads_granted[0];
    max_outstanding[0] = 0;
    wait_cycles(2000);
    if (reads_granted[0] - mark < 20) fail("limited host made too little progress");
    if (max_outstanding[0] != 3)
      fail($sformatf("limited host reached %0d outstanding reads, not 3", max_outstanding[0]));
    drain(5000);
    qos_host[0].read_limit = SWITCHED ? 9'd16 : 9'd128;
    retire_min = 20;
    retire_max = 300;
    host_enable = '1;
    lane_enable = '1;

    // ---- Token bucket, cap mode and work conserving ----
    note_phase("cap mode");
    qos_host[1].cap_mode    = 1'b1;
    qos_host[1].token_rate  = 16'd64;
    qos_host[1].token_depth = 16'd8;
    qos_host[1].credits_bw  = 6'd24;
    reset_credits(1);
    host_enable = '0;
    host_enable[1] = 1'b1;
    host_bw_only[1] = 1'b1;
    free_min = 2;
    free_max = 10;
    retire_min = 2;
    retire_max = 10;
    traffic(100, 40, 0);
    wait_cycles(500);
    mark = grants_of_host[1];
    wait_cycles(4000);
    expected = 4000 * 64 / 256;
    if (grants_of_host[1] - mark > expected + 8 + 2 || grants_of_host[1] - mark < expected * 9 / 10) begin
      fail($sformatf(
           "capped host got %0d grants in 4000 cycles, expected about %0d",
           grants_of_host[1] - mark,
           expected
           ));
    end
    $display("tb_epm_qos: capped host %0d grants in 4000 cycles at 1/4 line a cycle",
             grants_of_host[1] - mark);
    qos_host[1].cap_mode = 1'b0;
    wait_cycles(100);
    mark = grants_of_host[1];
    wait_cycles(4000);
    if (grants_of_host[1] - mark < 2 * expected)
      fail("work-conserving host held to its token rate");
    $display("tb_epm_qos: work-conserving host %0d grants in 4000 cycles",
             grants_of_host[1] - mark);
    drain(5000);
    default_settings();
    reset_credits(1);
    host_enable = '1;
    host_bw_only = '0;
    free_min = 5;
    free_max = 200;
    retire_min = 20;
    retire_max = 300;

    // ---- Commit of the token settings ----
    // Host 3, with a full bucket, gets RATE 0, DEPTH 0 and CAP_MODE 1 in one
    // cycle, with its read limit changed beside them, and CAP_MODE is either
    // set already or set by the same change. One bandwidth-class read of host
    // 3 arrives at the empty unit, from the cycle before the change to three
    // cycles after it. Every setting is new for admission from the cycle after
    // the change, and a read that skips stage A is tested in its arrival
    // cycle, so the reads of the cycle before and of the change cycle pass and
    // the later ones wait. A waiting read is
    // released by a RATE raise or a CAP_MODE clear, and either change lets
    // stage A grant it in the next cycle, two cycles before stage B.
    note_phase("token commit");
    host_enable = '0;
    host_enable[COMMIT_HOST] = 1'b1;
    traffic(0, 0, 0);
    retire_min = 2;
    retire_max = 10;
    for (int capped_before = 1; capped_before >= 0; capped_before--) begin
      for (int offset = -1; offset <= 3; offset++) begin
        int commit_cycle;
        int release_cycle;
        bit by_rate;

        by_rate = ((offset + capped_before) % 2) == 0;
        @(negedge clk);
        qos_host[COMMIT_HOST].cap_mode    = capped_before[0];
        qos_host[COMMIT_HOST].token_rate  = 16'd256;
        qos_host[COMMIT_HOST].token_depth = 16'd64;
        qos_host[COMMIT_HOST].read_limit  = SWITCHED ? 9'd16 : 9'd128;
        wait_cycles(80);
        mark = grants_of_host[COMMIT_HOST];

        // A shot taken at an edge arrives in the cycle that the next falling
        // edge starts, like the settings driven at that edge
        commit_cycle = -1;
        for (int step = -2; step <= 3; step++) begin
          @(posedge clk);
          if (step == offset) shot(COMMIT_LANE, COMMIT_HOST, CLASS_BW, 1'b0, 1);
          @(negedge clk);
          if (step == 0) begin
            commit_cycle = int'(cycle) + 1;
            qos_host[COMMIT_HOST].cap_mode    = 1'b1;
            qos_host[COMMIT_HOST].token_rate  = 16'd0;
            qos_host[COMMIT_HOST].token_depth = 16'd0;
            qos_host[COMMIT_HOST].read_limit  = 9'd8;
          end
        end
        wait_cycles(30);

        if (offset <= 0) begin
          if (grants_of_host[COMMIT_HOST] != mark + 1 ||
              last_grant_cycle[COMMIT_HOST] != commit_cycle + offset + 1)
            fail($sformatf(
                 "read arriving %0d cycles after a token commit (cap %0d) not in stage B at %0d",
                 offset,
                 capped_before,
                 commit_cycle + offset + 1
                 ));
          continue;
        end
        if (grants_of_host[COMMIT_HOST] != mark || queue_of[COMMIT_HOST][CLASS_BW].size() != 1) begin
          fail($sformatf(
               "read arriving %0d cycles after a token commit (cap %0d) admitted out of profile",
               offset,
               capped_before
               ));
          continue;
        end

        // A deeper bucket gives no tokens while the rate is 0
        @(negedge clk);
        qos_host[COMMIT_HOST].token_depth = 16'd64;
        wait_cycles(20);
        if (grants_of_host[COMMIT_HOST] != mark) fail("capped read admitted with no tokens");

        @(negedge clk);
        release_cycle = int'(cycle) + 1;
        if (by_rate) qos_host[COMMIT_HOST].token_rate = 16'd256;
        else qos_host[COMMIT_HOST].cap_mode = 1'b0;
        wait_cycles(10);
        if (grants_of_host[COMMIT_HOST] != mark + 1 ||
            last_grant_cycle[COMMIT_HOST] != release_cycle + 1 + GRANT_TO_STAGE_B)
          fail($sformatf(
               "capped read released by a %s change at %0d reached stage B at %0d, expected %0d",
               by_rate ? "RATE" : "CAP_MODE",
               release_cycle,
               last_grant_cycle[COMMIT_HOST],
               release_cycle + 1 + GRANT_TO_STAGE_B
               ));
      end
    end

    // An empty capped bucket whose RATE is raised from 0 to 1/4 line holds k/4
    // line in the k-th cycle of the new rate, so its host is in profile from
    // the fourth. A read arriving in the fourth cycle skips stage A, and a
    // read arriving in the third waits for stage A to grant it in the fourth.
    for (int arrive = 3; arrive <= 4; arrive++) begin
      int release_cycle;
      int expected_cycle;

      @(negedge clk);
      qos_host[COMMIT_HOST].cap_mode    = 1'b1;
      qos_host[COMMIT_HOST].token_rate  = 16'd0;
      qos_host[COMMIT_HOST].token_depth = 16'd0;
      wait_cycles(5);
      @(negedge clk);
      qos_host[COMMIT_HOST].token_depth = 16'd64;
      wait_cycles(5);
      mark = grants_of_host[COMMIT_HOST];
      release_cycle = -1;
      for (int step = 0; step <= 4; step++) begin
        @(posedge clk);
        if (step == arrive) shot(COMMIT_LANE, COMMIT_HOST, CLASS_BW, 1'b0, 1);
        @(negedge clk);
        if (step == 0) begin
          release_cycle = int'(cycle) + 1;
          qos_host[COMMIT_HOST].token_rate = 16'd64;
        end
      end
      wait_cycles(20);
      expected_cycle = release_cycle + 4 + ((arrive == 4) ? 1 : GRANT_TO_STAGE_B);
      if (grants_of_host[COMMIT_HOST] != mark + 1 ||
          last_grant_cycle[COMMIT_HOST] != expected_cycle)
        fail($sformatf(
             "read arriving %0d cycles after a RATE raise reached stage B at %0d, expected %0d",
             arrive,
             last_grant_cycle[COMMIT_HOST],
             expected_cycle
             ));
    end
    default_settings();
    host_enable = '1;
    retire_min  = 20;
    retire_max  = 300;
    drain(5000);

    // ---- Held writes ----
    note_phase("held writes");
    clear_active[0] = 1'b1;
    clear_extent[0] = 9'(100);
    demand_responder = 1'b1;
    uncleared_pct = 30;
    same_line_pct = 30;
    traffic(50, 50, 30);
    mark = grants_total;
    wait_cycles(6000);
    if (cleared.size() < 20) fail("held writes raised too few demands");
    check_stimulus("reads past a parked write", reads_past_park, 1);
    $display("tb_epm_qos: %0d reads passed a parked write", reads_past_park);
    drain(5000);

    // A latency-class read of another line passes a parked write, a read of its
    // line waits, and the park is released when its extent leaves the slots.
    // Only the queue head is seen, so requests behind the waiting read wait too.
    // The switched build has one latency credit per host, so it uses the
    // bandwidth class here.
    park_cls = SWITCHED ? CLASS_BW : CLASS_LAT;
    same_line_pct = 0;
    demand_responder = 1'b0;
    uncleared_pct = 100;
    host_enable = '0;
    host_enable[0] = 1'b1;
    shot(0, 0, park_cls, 1'b1, 2);
    wait_cycles(1);
    uncleared_pct = 0;
    shot(0, 0, park_cls, 1'b0, 1);
    wait_cycles(2);
    same_line_pct = 100;
    shot(0, 0, park_cls, 1'b0, 3);
    wait_cycles(2);
    same_line_pct = 0;
    wait_cycles(30);
    if (!demand.valid || demand.extent != 9'(100)) fail("held write raised no demand");
    if (queue_of[0][park_cls].size() != 2)
      fail($sformatf(
           "parked write or the read of its line admitted, or the other read held back (%0d queued)",
           queue_of[0][park_cls].size()
           ));
    clear_active[0] = 1'b0;
    slot_left_cycle = int'(cycle);
    wait_cycles(10);
    if (queue_of[0][park_cls].size() != 0)
      fail("parked write not released when its extent left the slots");
    drain(5000);

    // Both parks of host 0 wait on one extent while only one of them is
    // demanded. A Reassign takes the extent out of its slot for one cycle and
    // restarts its clear, and both writes go back to admission.
    clear_active[0] = 1'b1;
    uncleared_pct   = 100;
    shot(0, 0, CLASS_LAT, 1'b1, 2);
    wait_cycles(1);
    shot(0, 0, CLASS_BW, 1'b1, 1);
    wait_cycles(2);
    uncleared_pct = 0;
    wait_cycles(30);
    if (queue_of[0][CLASS_LAT].size() != 1 || queue_of[0][CLASS_BW].size() != 1)
      fail("write to an uncleared region admitted before its extent left the slots");
    clear_active[0] = 1'b0;
    slot_left_cycle = int'(cycle);
    wait_cycles(1);
    clear_active[0] = 1'b1;
    wait_cycles(20);
    if (queue_of[0][CLASS_LAT].size() != 0 || queue_of[0][CLASS_BW].size() != 0)
      fail($sformatf(
           "parked writes not sent back after their extent left the slots (%0d latency, %0d bandwidth)",
           queue_of[0][CLASS_LAT].size(),
           queue_of[0][CLASS_BW].size()
           ));
    clear_active[0] = 1'b0;
    host_enable = '1;
    drain(5000);

    // ---- Stale requests ----
    // Requests of host 0 (extent 100) and host 1 (extent 101) wait in the pool
    // while the tracker is full, behind a write of host 0 parked on extent
    // 100. A Release of extent 100 flips the epoch, and one more request of
    // host 0 arrives in the flip cycle itself: it was decoded in the cycle
    // before, the last one that can see the extent still owned. Every request
    // of extent 100 queued up to the flip, that one and the parked write
    // included, must reach stage B stale, and the parked write must come back
    // although its clear slot stays. Host 1 and a later arrival of host 0 must
    // not be stale.
    note_phase("stale requests");
    wait (free_due.size() == 0);
    traffic(0, 0, 0);
    host_enable = '0;
    host_enable[1:0] = 2'b11;
    qos_host[0].credits_bw = 6'd8;
    qos_host[1].credits_bw = 6'd8;
    reset_credits(0);
    reset_credits(1);
    tracker_frozen = 1'b1;
    wait_cycles(2);
    held_read  = free_model_read[0];
    held_write = free_model_write[0];
    free_model_read[0]  = 0;
    free_model_write[0] = 0;
    grants_before = grants_total;
    clear_active[0] = 1'b1;
    clear_extent[0] = 9'(100);
    uncleared_pct   = 100;
    shot(0, 0, CLASS_BW, 1'b1, 0);
    wait_cycles(2);
    uncleared_pct = 0;
    for (int i = 0; i < 3; i++) begin
      shot(0, 0, CLASS_BW, 1'b0, 0);
      shot(1, 1, CLASS_BW, 1'b0, 0);
      wait_cycles(2);
    end
    wait_cycles(10);
    stale_extent        = 100;
    release_extent      = 9'(100);
    release_rise        = 1'b1;
    release_hold_cycles = 20;
    shot(0, 0, CLASS_BW, 1'b0, 0);
    wait_cycles(30);
    shot(0, 0, CLASS_BW, 1'b0, 0);
    wait_cycles(10);
    if (grants_total != grants_before)
      fail("requests of the stale phase admitted while the tracker was full");
    stale_grants = 0;
    free_model_read[0]  = held_read;
    free_model_write[0] = held_write;
    tracker_frozen = 1'b0;
    wait_cycles(100);
    if (queue_of[0][CLASS_BW].size() != 0 || queue_of[1][CLASS_BW].size() != 0)
      fail("requests of the stale phase not admitted");
    if (stale_grants != 5)
      fail($sformatf("%0d stale grants, expected the parked write and four reads", stale_grants));
    $display("tb_epm_qos: %0d requests of the released extent reached stage B stale", stale_grants);
    clear_active[0] = 1'b0;
    default_settings();
    reset_credits(0);
    reset_credits(1);
    host_enable = '1;
    drain(5000);

    // ---- Lane flush ----
    note_phase("lane flush");
    wait (free_due.size() == 0);
    tracker_frozen = 1'b1;
    wait_cycles(2);
    // The tracker's free counts fall only by admissions, which stage A counts
    // itself, so the counts are lowered here while no request waits
    for (int sc = 0; sc < SC; sc++) begin
      free_model_read[sc]  = 0;
      free_model_write[sc] = 0;
    end
    wait_cycles(2);
    traffic(100, 50, 30);
    wait_cycles(60);
    arrival_pct = 0;
    wait_cycles(2);
    start_flush(NLANES - 1);
    wait_cycles(8);
    end_flush();
    wait_cycles(2);
    tracker_frozen = 1'b0;
    for (int sc = 0; sc < SC; sc++) begin
      free_model_read[sc]  = PART_ENTRIES;
      free_model_write[sc] = PART_ENTRIES;
    end
    free_due.delete();
    free_sc.delete();
    free_write_kind.delete();
    traffic(60, 40, 20);
    wait_cycles(3000);
    drain(5000);

    // ---- Background clear ----
    // Under saturating bandwidth traffic the clear keeps its minimum rate, and
    // demand clears go ahead of the bandwidth class.
    note_phase("clear rate");

    // With reads held in every partition the clear only gets its minimum rate
    qos_global.clear_min_rate = 16'd0;
    free_min = 300;
    free_max = 600;
    host_bw_only = '1;
    traffic(100, 0, 0);
    wait_cycles(300);
    clear_source_on = 1'b1;
    mark = clear_grants;
    wait_cycles(2000);
    if (clear_grants != mark)
      fail($sformatf(
           "clear got %0d grants at rate 0 with reads on every subchannel", clear_grants - mark));
    qos_global.clear_min_rate = 16'd100;
    wait_cycles(100);
    mark = clear_grants;
    wait_cycles(4096);
    if (clear_grants - mark < 400 * 9 / 10 || clear_grants - mark > 400 * 11 / 10 + 2) begin
      fail($sformatf(
           "clear got %0d grants in 4096 cycles at 100 per 1,024 under reads", clear_grants - mark
           ));
    end
    $display("tb_epm_qos: clear %0d grants in 4096 cycles at 100 per 1,024 under reads",
             clear_grants - mark);
    clear_source_on = 1'b0;
    drain(5000);

    qos_global.clear_min_rate = 16'd128;
    for (int host = 0; host < MAX_HOSTS; host++) qos_host[host].token_rate = 16'd4096;
    free_min = 1;
    free_max = 3;
    retire_min = 2;
    retire_max = 10;
    host_bw_only = '1;
    traffic(100, 30, 0);
    clear_source_on = 1'b1;
    wait_cycles(200);
    mark = clear_grants;
    wait_cycles(4096);
    if (clear_grants - mark < 4 * 128 * 9 / 10) begin
      fail($sformatf("background clear got %0d grants in 4096 cycles", clear_grants - mark));
    end
    $display("tb_epm_qos: background clear %0d grants in 4096 cycles", clear_grants - mark);
    clear_demand_flag = 1'b1;
    wait_cycles(20);
    mark = clear_grants;
    wait_cycles(1000);
    if (clear_grants - mark < 800) fail("demand clear did not go ahead of the bandwidth class");
    $display("tb_epm_qos: demand clear %0d grants in 1000 cycles", clear_grants - mark);
    clear_demand_flag = 1'b0;
    drain(5000);
    default_settings();
    host_bw_only = '0;

    // ---- Subchannel fairness ----
    // Every host keeps to one subchannel and every subchannel is saturated at
    // one level, so the rotation over subchannels must share the two grants.
    note_phase("subchannel fairness");
    for (int host = 0; host < MAX_HOSTS; host++) begin
      qos_host[host].token_rate = 16'd4096;
      host_sc[host] = host % SC;
    end
    free_min = 1;
    free_max = 3;
    retire_min = 2;
    retire_max = 10;
    host_bw_only = '1;
    traffic(100, 0, 0);
    wait_cycles(200);
    mark = grants_total;
    foreach (grants_by_sc[sc]) sc_mark[sc] = grants_by_sc[sc];
    wait_cycles(4000);
    $display("tb_epm_qos: grants per subchannel in 4000 cycles: %0d %0d %0d %0d",
             grants_by_sc[0] - sc_mark[0], grants_by_sc[1] - sc_mark[1],
             grants_by_sc[2] - sc_mark[2], grants_by_sc[3] - sc_mark[3]);
    foreach (grants_by_sc[sc]) begin
      if ((grants_by_sc[sc] - sc_mark[sc]) * 5 < grants_total - mark)
        fail($sformatf(
             "subchannel %0d got %0d of %0d grants",
             sc,
             grants_by_sc[sc] - sc_mark[sc],
             grants_total - mark
             ));
    end
    drain(5000);
    default_settings();
    foreach (host_sc[host]) host_sc[host] = -1;
    host_bw_only = '0;

    // ---- End ----
    wait_cycles(400);
    for (int host = 0; host < NHOSTS; host++) begin
      for (int cls = 0; cls < 2; cls++) begin
        check(returned[host][cls] == granted[host][cls],
              $sformatf("host %0d credits not all returned", host));
        check(queue_of[host][cls].size() == 0,
              $sformatf("host %0d requests never admitted", host));
      end
    end
    for (int lane = 0; lane < NLANES; lane++) begin
      check(lane_slots[lane] == 0, $sformatf("lane %0d pool slots not all freed", lane));
    end
    $display(
        "tb_epm_qos: %0d grants (%0d latency, %0d bandwidth, %0d bypass, %0d clear, %0d scrub)",
        grants_total, grants_lat, grants_bw, bypass_grants, clear_grants, scrub_grants);
    check_stimulus("latency-class grants", grants_lat, 1);
    check_stimulus("bandwidth-class grants", grants_bw, 1);
    check_stimulus("bypass grants", bypass_grants, 1);
    check_stimulus("clear grants", clear_grants, 1);
    check_stimulus("scrub grants", scrub_grants, 1);
    finish_test();
  end

endmodule
