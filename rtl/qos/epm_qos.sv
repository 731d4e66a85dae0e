// ============================================================================
// epm_qos.sv  Ingress pools, token buckets and admission stage A
// ============================================================================

module epm_qos
  import epm_pkg::*;
#(
    parameter int NLANES   = 4,
    parameter bit SWITCHED = 1'b0
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input epm_qos_host_t   [MAX_HOSTS-1:0] i_qos_host,
    input epm_qos_global_t                 i_qos_global,

    // Decoded requests, one per lane a cycle
    input logic         [NLANES-1:0] i_req_valid,
    input epm_dec_req_t [NLANES-1:0] i_req,
    input epm_line_t    [NLANES-1:0] i_req_data,
    input logic         [NLANES-1:0] i_lane_flush,

    // Release or Reassign draining, and its extent
    input logic           i_release_pending,
    input epm_extent_id_t i_release_extent,

    // Background sources
    input  logic         i_clr_valid,
    input  epm_dec_req_t i_clr_req,
    input  logic         i_clr_demand,
    input  logic         i_clr_demand_busy,
    output logic         o_clr_ready,
    input  logic         i_scrub_valid,
    input  epm_dec_req_t i_scrub_req,
    input  epm_line_t    i_scrub_data,
    output logic         o_scrub_ready,

    // Held writes and demand clears
    input  logic            [CLEAR_SLOTS-1:0] i_clear_active,
    input  epm_extent_id_t  [CLEAR_SLOTS-1:0] i_clear_extent,
    input  epm_region_evt_t                   i_clear_done,
    output epm_region_evt_t                   o_demand,

    // Tracker resources
    input logic            [SUBCHANNELS-1:0][ENTRY_W:0] i_free_read,
    input logic            [SUBCHANNELS-1:0][ENTRY_W:0] i_free_write,
    input epm_retire_evt_t [     NLANES-1:0]            i_port_retire,
    input epm_retire_evt_t [            5:0]            i_trk_retire,

    // Admission stage B inputs to the tracker
    output logic         [1:0] o_adm_valid,
    output epm_dec_req_t [1:0] o_adm_req,
    output epm_line_t    [1:0] o_adm_data,

    // Credits and load hints to the ports
    output epm_credit_evt_t [          1:0]             o_credit_evt,
    output logic            [MAX_HOSTS-1:0][HINT_W-1:0] o_hint
);

  // ---- Sizes ----
  localparam int NHOSTS = SWITCHED ? MAX_HOSTS : NLANES;
  localparam int NPOOLS = SWITCHED ? 1 : NLANES;
  localparam int POOL_LANES = SWITCHED ? NLANES : 1;
  localparam int POOL_HOSTS = SWITCHED ? MAX_HOSTS : 1;
  localparam int BANK_SLOTS = SWITCHED ? POOL_SWITCHED : POOL_DIRECT;
  localparam int POOL_SLOTS = POOL_LANES * BANK_SLOTS;
  localparam int SLOT_W = $clog2(POOL_SLOTS);
  localparam int BANK_SLOT_W = $clog2(BANK_SLOTS);
  localparam int POOL_QUEUES = 2 * POOL_HOSTS;
  localparam int QUEUES = 2 * NHOSTS;
  localparam int QUEUE_W = $clog2(QUEUES);
  localparam int COUNT_W = $clog2(POOL_SLOTS + 1);
  localparam int REQUESTERS = QUEUES + 2;
  localparam int CLEAR_REQ = QUEUES;
  localparam int SCRUB_REQ = QUEUES + 1;
  localparam int POOL_W = (NPOOLS > 1) ? $clog2(NPOOLS) : 1;
  localparam int LIMIT_W = 9;
  localparam int RETIRES = NLANES + 6 + 4;
  localparam int HOST_INDEX_W = $clog2(NHOSTS);
  localparam int LANE_INDEX_W = $clog2(NLANES);
  localparam int LEVELS = 7;
  localparam int LEVEL_W = $clog2(LEVELS);

  // ---- Settings ----
  // Every setting passes one register in this unit, so a commit reaches all of
  // them in the same cycle. The look-ahead registers of stage A and the token
  // buckets take the settings from the ports, because they form the next
  // cycle's values.
  logic [NHOSTS-1:0] cap_mode_r;
  logic [      15:0] clear_min_rate_r;
  logic [      15:0] scrub_min_rate_r;
  logic [       4:0] rsv_read_r;
  logic [       4:0] rsv_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_mode_r       <= '0;
      clear_min_rate_r <= '0;
      scrub_min_rate_r <= '0;
      rsv_read_r       <= '0;
      rsv_write_r      <= '0;
    end else begin
      for (int host = 0; host < NHOSTS; host++) begin
        cap_mode_r[host] <= i_qos_host[host].cap_mode;
      end
      clear_min_rate_r <= i_qos_global.clear_min_rate;
      scrub_min_rate_r <= i_qos_global.scrub_min_rate;
      rsv_read_r       <= i_qos_global.rsv_read;
      rsv_write_r      <= i_qos_global.rsv_write;
    end
  end

  // ---- Arrivals ----
  logic         [      NLANES-1:0] lane_flush;
  epm_dec_req_t [      NLANES-1:0] arrive_req;
  epm_dec_req_t [      NLANES-1:0] pool_req;
  logic         [      NLANES-1:0] bypass;
  logic                            bypass_go;
  logic                            bypass_stage;
  logic         [HOST_INDEX_W-1:0] bypass_stage_host;
  epm_dec_req_t                    bypass_stage_req;

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_arrive
    assign lane_flush[lane] = SWITCHED ? (|i_lane_flush) : i_lane_flush[lane];

    always_comb begin
      arrive_req[lane]        = i_req[lane];
      arrive_req[lane].source = SRC_HOST;
      arrive_req[lane].lane   = epm_lane_t'(lane);
      if (!SWITCHED) begin
        arrive_req[lane].host = epm_host_t'(lane);
      end
    end
  end

  // ---- Stale requests ----
  // The drain epoch flips after the extent shows Draining, and a request
  // decoded after that gets ACCESS at decode. Every host request of the extent
  // still in the pool at the flip was decoded before the command, so it is
  // marked and gets ACCESS at stage B, even if the extent is handed back to
  // its host before the request is granted.
  logic release_pending_r;
  logic stale_mark;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_pending_r <= 1'b0;
    end else begin
      release_pending_r <= i_release_pending;
    end
  end

  assign stale_mark = i_release_pending && !release_pending_r;

  // ---- Pools ----
  logic         [QUEUES-1:0]                  head_valid;
  logic         [QUEUES-1:0][     SLOT_W-1:0] head_slot;
  logic         [QUEUES-1:0][       SC_W-1:0] head_sc;
  logic         [QUEUES-1:0]                  head_write;
  logic         [QUEUES-1:0]                  head_hold;
  logic         [QUEUES-1:0]                  head_same;
  logic         [QUEUES-1:0][    COUNT_W-1:0] queue_count;
  logic         [QUEUES-1:0]                  keep_valid;
  logic         [QUEUES-1:0][     SLOT_W-1:0] keep_slot;
  logic         [QUEUES-1:0][       SC_W-1:0] keep_sc;
  logic         [QUEUES-1:0]                  keep_write;
  logic         [QUEUES-1:0]                  keep_hold;
  logic         [QUEUES-1:0]                  keep_same;
  logic         [QUEUES-1:0]                  next_valid;
  logic         [QUEUES-1:0][     SLOT_W-1:0] next_slot;
  logic         [QUEUES-1:0][       SC_W-1:0] next_sc;
  logic         [QUEUES-1:0]                  next_write;
  logic         [QUEUES-1:0]                  next_hold;
  logic         [QUEUES-1:0]                  next_same;
  logic         [QUEUES-1:0]                  pop;
  logic         [QUEUES-1:0]                  bypass_pop;
  logic         [NPOOLS-1:0]                  pool_empty;
  logic         [NPOOLS-1:0]                  pool_flush;
  epm_dec_req_t [NPOOLS-1:0][ POOL_SLOTS-1:0] pool_header;
  logic         [NPOOLS-1:0][            1:0] release_valid;
  logic         [       1:0][     SLOT_W-1:0] release_slot;
  logic         [NLANES-1:0]                  ram_rd_en;
  logic         [NLANES-1:0][BANK_SLOT_W-1:0] ram_rd_index;
  epm_line_t    [NLANES-1:0]                  ram_rd_data;

  for (genvar pool = 0; pool < NPOOLS; pool++) begin : g_pool
    localparam int QB = pool * POOL_QUEUES;

    assign pool_flush[pool] = lane_flush[pool*POOL_LANES];

    epm_qos_pool #(
        .LANES     (POOL_LANES),
        .HOSTS     (POOL_HOSTS),
        .BANK_SLOTS(BANK_SLOTS)
    ) u_pool (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (pool_flush[pool]),
        .i_req_valid    (i_req_valid[pool*POOL_LANES+:POOL_LANES]),
        .i_req          (pool_req[pool*POOL_LANES+:POOL_LANES]),
        .i_req_data     (i_req_data[pool*POOL_LANES+:POOL_LANES]),
        .i_bypass       (bypass[pool*POOL_LANES+:POOL_LANES]),
        .i_stale_mark   (stale_mark),
        .i_stale_extent (i_release_extent),
        .o_head_valid   (head_valid[QB+:POOL_QUEUES]),
        .o_head_slot    (head_slot[QB+:POOL_QUEUES]),
        .o_head_sc      (head_sc[QB+:POOL_QUEUES]),
        .o_head_write   (head_write[QB+:POOL_QUEUES]),
        .o_head_hold    (head_hold[QB+:POOL_QUEUES]),
        .o_head_same    (head_same[QB+:POOL_QUEUES]),
        .o_count        (queue_count[QB+:POOL_QUEUES]),
        .o_keep_valid   (keep_valid[QB+:POOL_QUEUES]),
        .o_keep_slot    (keep_slot[QB+:POOL_QUEUES]),
        .o_keep_sc      (keep_sc[QB+:POOL_QUEUES]),
        .o_keep_write   (keep_write[QB+:POOL_QUEUES]),
        .o_keep_hold    (keep_hold[QB+:POOL_QUEUES]),
        .o_keep_same    (keep_same[QB+:POOL_QUEUES]),
        .o_next_valid   (next_valid[QB+:POOL_QUEUES]),
        .o_next_slot    (next_slot[QB+:POOL_QUEUES]),
        .o_next_sc      (next_sc[QB+:POOL_QUEUES]),
        .o_next_write   (next_write[QB+:POOL_QUEUES]),
        .o_next_hold    (next_hold[QB+:POOL_QUEUES]),
        .o_next_same    (next_same[QB+:POOL_QUEUES]),
        .o_empty        (pool_empty[pool]),
        .i_pop          (pop[QB+:POOL_QUEUES]),
        .o_bypass_pop   (bypass_pop[QB+:POOL_QUEUES]),
        .o_header       (pool_header[pool]),
        .i_release_valid(release_valid[pool]),
        .i_release_slot (release_slot),
        .i_rd_en        (ram_rd_en[pool*POOL_LANES+:POOL_LANES]),
        .i_rd_index     (ram_rd_index[pool*POOL_LANES+:POOL_LANES]),
        .o_rd_data      (ram_rd_data[pool*POOL_LANES+:POOL_LANES])
    );
  end

  // ---- Queue pools and lanes ----
  // Queue q belongs to host q/2, class q%2. A direct pool is one host on one
  // lane, and the switched pool's slot index carries the lane in its top bit.
  logic [QUEUES-1:0][POOL_W-1:0] queue_pool;
  logic [QUEUES-1:0]             queue_flush;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_map
    if (SWITCHED) begin : g_switched
      assign queue_pool[q] = '0;
    end else begin : g_direct
      assign queue_pool[q] = POOL_W'(q >> 1);
    end
    assign queue_flush[q] = pool_flush[queue_pool[q]];
  end

  // ---- Last write of each queue ----
  // A read entering the pool is marked when it goes to the line of the last
  // write of its queue. Writes never pass a parked write, so a read that
  // reaches its queue head while the park is full finds exactly that write
  // ahead of it.
  localparam int LINE_KEY_W = SC_W + LINE_ID_W;

  logic [QUEUES-1:0]                 last_valid_r;
  logic [QUEUES-1:0][LINE_KEY_W-1:0] last_line_r;
  logic [QUEUES-1:0]                 last_valid_nxt;
  logic [QUEUES-1:0][LINE_KEY_W-1:0] last_line_nxt;

  always_comb begin
    last_valid_nxt = last_valid_r;
    last_line_nxt  = last_line_r;
    for (int lane = 0; lane < NLANES; lane++) begin
      logic [   QUEUE_W-1:0] queue;
      logic [LINE_KEY_W-1:0] line;

      queue = QUEUE_W'(2 * int'(arrive_req[lane].host) + int'(arrive_req[lane].cls));
      line = {arrive_req[lane].sc, arrive_req[lane].dram};

      pool_req[lane] = arrive_req[lane];
      pool_req[lane].stale = arrive_req[lane].stale ||
          (stale_mark && (arrive_req[lane].extent == i_release_extent));
      pool_req[lane].same_line = !arrive_req[lane].is_write && last_valid_nxt[queue] &&
          (last_line_nxt[queue] == line);
      if (i_req_valid[lane] && arrive_req[lane].is_write) begin
        last_valid_nxt[queue] = 1'b1;
        last_line_nxt[queue]  = line;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
      last_line_r  <= '0;
    end else begin
      last_valid_r <= last_valid_nxt;
      last_line_r  <= last_line_nxt;
    end
  end

  // ---- Token buckets ----
  logic [NHOSTS-1:0] in_profile;
  logic [NHOSTS-1:0] profile_one;
  logic [NHOSTS-1:0] profile_two;
  logic [NHOSTS-1:0] grant_spend;
  logic [NHOSTS-1:0] bypass_spend_host;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_bucket
    epm_qos_bucket u_bucket (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rate      (i_qos_host[host].token_rate),
        .i_depth     (i_qos_host[host].token_depth),
        .i_spend     (grant_spend[host]),
        .i_spend_late(bypass_spend_host[host]),
        .o_in_profile(in_profile[host]),
        .o_next_one  (profile_one[host]),
        .o_next_two  (profile_two[host])
    );
  end

  // ---- Tracker room and outstanding reads ----
  // Grants in the pool read cycle and in stage B are not yet in the free
  // counts, at most one of each per subchannel.
  logic            [SUBCHANNELS-1:0][        1:0] busy_read;
  logic            [SUBCHANNELS-1:0][        1:0] busy_write;
  logic            [SUBCHANNELS-1:0]              grant_read_sc;
  logic            [SUBCHANNELS-1:0]              grant_write_sc;
  logic            [SUBCHANNELS-1:0]              read_ok_lat;
  logic            [SUBCHANNELS-1:0]              read_ok_bw;
  logic            [SUBCHANNELS-1:0]              write_ok_lat;
  logic            [SUBCHANNELS-1:0]              write_ok_bw;
  logic            [SUBCHANNELS-1:0]              read_ok_lat_nxt;
  logic            [SUBCHANNELS-1:0]              read_ok_bw_nxt;
  logic            [SUBCHANNELS-1:0]              write_ok_lat_nxt;
  logic            [SUBCHANNELS-1:0]              write_ok_bw_nxt;
  logic            [SUBCHANNELS-1:0]              clear_idle_ok_nxt;
  logic            [     NHOSTS-1:0][        1:0] read_grants;
  logic            [     NHOSTS-1:0]              below_one;
  logic            [     NHOSTS-1:0]              below_one_nxt;
  logic            [     NHOSTS-1:0]              below_two_nxt;
  logic            [     NHOSTS-1:0][LIMIT_W-1:0] read_limit;
  epm_retire_evt_t [    RETIRES-1:0]              retire;
  epm_retire_evt_t [            3:0]              kill_retire;

  assign retire = {kill_retire, i_trk_retire, i_port_retire};

  // ---- Pool read cycle and stage B ----
  logic [1:0]           fetch_valid;
  logic [1:0][SC_W-1:0] fetch_sc;
  logic [1:0]           fetch_write;
  logic [1:0]           stage_valid;
  logic [1:0][SC_W-1:0] stage_sc;
  logic [1:0]           stage_write;
  logic [1:0]           fetch_clear;
  logic [1:0]           defer_valid;
  logic [1:0][SC_W-1:0] defer_sc;
  logic                 defer_busy;

  always_comb begin
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      busy_read[sc]  = '0;
      busy_write[sc] = '0;
      for (int k = 0; k < 2; k++) begin
        if (fetch_valid[k] && (int'(fetch_sc[k]) == sc)) begin
          busy_read[sc]  = busy_read[sc] + 2'(!fetch_write[k]);
          busy_write[sc] = busy_write[sc] + 2'(fetch_write[k]);
        end
        if (stage_valid[k] && (int'(stage_sc[k]) == sc)) begin
          busy_read[sc]  = busy_read[sc] + 2'(!stage_write[k]);
          busy_write[sc] = busy_write[sc] + 2'(stage_write[k]);
        end
        if (defer_valid[k] && (int'(defer_sc[k]) == sc)) begin
          busy_write[sc] = busy_write[sc] + 2'd1;
        end
      end
    end
  end

  for (genvar host = 0; host < NHOSTS; host++) begin : g_limit
    assign read_limit[host] = i_qos_host[host].read_limit;
  end

  epm_qos_budget #(
      .NHOSTS (NHOSTS),
      .RETIRES(RETIRES),
      .LIMIT_W(LIMIT_W)
  ) u_budget (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rsv_read         (i_qos_global.rsv_read),
      .i_rsv_write        (i_qos_global.rsv_write),
      .i_read_limit       (read_limit),
      .i_free_read        (i_free_read),
      .i_free_write       (i_free_write),
      .i_busy_read        (busy_read),
      .i_busy_write       (busy_write),
      .i_grant_read       (grant_read_sc),
      .i_grant_write      (grant_write_sc),
      .o_read_ok_lat      (read_ok_lat),
      .o_read_ok_bw       (read_ok_bw),
      .o_write_ok_lat     (write_ok_lat),
      .o_write_ok_bw      (write_ok_bw),
      .o_read_ok_lat_nxt  (read_ok_lat_nxt),
      .o_read_ok_bw_nxt   (read_ok_bw_nxt),
      .o_write_ok_lat_nxt (write_ok_lat_nxt),
      .o_write_ok_bw_nxt  (write_ok_bw_nxt),
      .o_clear_idle_ok_nxt(clear_idle_ok_nxt),
      .i_retire           (retire),
      .i_read_grants      (read_grants),
      .o_below_one        (below_one),
      .o_below_one_nxt    (below_one_nxt),
      .o_below_two_nxt    (below_two_nxt)
  );

  // ---- Parked writes ----
  logic           [QUEUES-1:0]                               park_take;
  logic           [QUEUES-1:0]                               park_valid;
  logic           [QUEUES-1:0]                               park_ready;
  logic           [QUEUES-1:0][    SLOT_W-1:0]               park_slot;
  logic           [QUEUES-1:0][      SC_W-1:0]               park_sc;
  logic           [QUEUES-1:0]                               park_grant;
  logic           [QUEUES-1:0]                               park_keep_valid;
  logic           [QUEUES-1:0]                               park_keep_ready;
  logic           [QUEUES-1:0][    SLOT_W-1:0]               park_keep_slot;
  logic           [QUEUES-1:0][      SC_W-1:0]               park_keep_sc;
  epm_extent_id_t [NPOOLS-1:0][POOL_SLOTS-1:0]               slot_extent;
  logic           [NPOOLS-1:0][POOL_SLOTS-1:0][REGION_W-1:0] slot_region;
  logic           [NPOOLS-1:0][POOL_SLOTS-1:0]               slot_stale;

  for (genvar pool = 0; pool < NPOOLS; pool++) begin : g_slot_region
    for (genvar slot = 0; slot < POOL_SLOTS; slot++) begin : g_slot
      assign slot_extent[pool][slot] = pool_header[pool][slot].extent;
      assign slot_region[pool][slot] = pool_header[pool][slot].region;
      assign slot_stale[pool][slot]  = pool_header[pool][slot].stale;
    end
  end

  epm_qos_hold #(
      .QUEUES    (QUEUES),
      .NPOOLS    (NPOOLS),
      .POOL_SLOTS(POOL_SLOTS)
  ) u_hold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (head_valid),
      .i_head_hold   (head_hold),
      .i_head_slot   (head_slot),
      .i_head_sc     (head_sc),
      .i_queue_pool  (queue_pool),
      .i_pool_flush  (pool_flush),
      .i_slot_extent (slot_extent),
      .i_slot_region (slot_region),
      .i_slot_stale  (slot_stale),
      .i_clear_active(i_clear_active),
      .i_clear_extent(i_clear_extent),
      .i_clear_done  (i_clear_done),
      .o_demand      (o_demand),
      .o_park_take   (park_take),
      .o_park_valid  (park_valid),
      .o_park_ready  (park_ready),
      .o_park_slot   (park_slot),
      .o_park_sc     (park_sc),
      .i_park_grant  (park_grant),
      .o_keep_valid  (park_keep_valid),
      .o_keep_ready  (park_keep_ready),
      .o_keep_slot   (park_keep_slot),
      .o_keep_sc     (park_keep_sc)
  );

  // ---- Request vectors ----
  logic         [REQUESTERS-1:0]                  granted;
  logic         [REQUESTERS-1:0]                  req_valid;
  logic         [REQUESTERS-1:0][SUBCHANNELS-1:0] req_ask;
  logic         [REQUESTERS-1:0][     LEVELS-1:0] req_rank;
  logic         [REQUESTERS-1:0][       SC_W-1:0] req_sc;
  logic         [REQUESTERS-1:0]                  req_write;
  logic         [REQUESTERS-1:0]                  req_pool_write;
  logic         [REQUESTERS-1:0][     LANE_W-1:0] req_lane;
  logic         [    QUEUES-1:0][     SLOT_W-1:0] req_slot;
  logic                                           scrub_fetch;
  logic                                           scrub_pop;
  epm_dec_req_t                                   clear_req;
  logic                                           clear_empty;
  logic                                           clear_idle;
  epm_dec_req_t                                   scrub_req;
  epm_line_t                                      scrub_data;
  logic                                           scrub_empty;
  logic         [    NHOSTS-1:0]                  cap_mode_nxt;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_cap_mode
    assign cap_mode_nxt[host] = i_qos_host[host].cap_mode;
  end

  epm_qos_request #(
      .NHOSTS  (NHOSTS),
      .SWITCHED(SWITCHED),
      .SLOT_W  (SLOT_W),
      .LEVELS  (LEVELS),
      .LEVEL_W (LEVEL_W)
  ) u_request (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_granted        (granted),
      .i_bypass_pop     (bypass_pop),
      .i_keep_valid     (keep_valid),
      .i_keep_slot      (keep_slot),
      .i_keep_sc        (keep_sc),
      .i_keep_write     (keep_write),
      .i_keep_hold      (keep_hold),
      .i_keep_same      (keep_same),
      .i_next_valid     (next_valid),
      .i_next_slot      (next_slot),
      .i_next_sc        (next_sc),
      .i_next_write     (next_write),
      .i_next_hold      (next_hold),
      .i_next_same      (next_same),
      .i_park_ready     (park_ready),
      .i_park_take      (park_take),
      .i_park_keep_valid(park_keep_valid),
      .i_park_keep_ready(park_keep_ready),
      .i_park_keep_slot (park_keep_slot),
      .i_park_keep_sc   (park_keep_sc),
      .i_read_ok_lat    (read_ok_lat_nxt),
      .i_read_ok_bw     (read_ok_bw_nxt),
      .i_write_ok_lat   (write_ok_lat_nxt),
      .i_write_ok_bw    (write_ok_bw_nxt),
      .i_clear_idle_ok  (clear_idle_ok_nxt),
      .i_below_one      (below_one_nxt),
      .i_below_two      (below_two_nxt),
      .i_cap_mode       (cap_mode_nxt),
      .i_in_profile     (in_profile),
      .i_spend_late     (bypass_spend_host),
      .i_profile_one    (profile_one),
      .i_profile_two    (profile_two),
      .i_clr_valid      (i_clr_valid),
      .i_clr_req        (i_clr_req),
      .i_clr_demand     (i_clr_demand),
      .i_clr_demand_busy(i_clr_demand_busy),
      .o_clr_ready      (o_clr_ready),
      .i_scrub_valid    (i_scrub_valid),
      .i_scrub_req      (i_scrub_req),
      .i_scrub_data     (i_scrub_data),
      .o_scrub_ready    (o_scrub_ready),
      .i_scrub_fetch    (scrub_fetch),
      .i_scrub_pop      (scrub_pop),
      .i_bypass         (bypass_go),
      .i_clear_min_rate (clear_min_rate_r),
      .i_scrub_min_rate (scrub_min_rate_r),
      .o_clear_req      (clear_req),
      .o_clear_empty    (clear_empty),
      .o_clear_idle     (clear_idle),
      .o_scrub_req      (scrub_req),
      .o_scrub_data     (scrub_data),
      .o_scrub_empty    (scrub_empty),
      .o_valid          (req_valid),
      .o_ask            (req_ask),
      .o_rank           (req_rank),
      .o_sc             (req_sc),
      .o_write          (req_write),
      .o_pool_write     (req_pool_write),
      .o_lane           (req_lane),
      .o_slot           (req_slot)
  );

  // ---- Stage A arbitration ----
  logic [1:0][REQUESTERS-1:0] grant;
  logic [1:0]                 grant_valid;

  epm_qos_arb #(
      .REQUESTERS(REQUESTERS),
      .LEVELS    (LEVELS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (req_valid),
      .i_ask        (req_ask),
      .i_rank       (req_rank),
      .i_sc         (req_sc),
      .i_pool_write (req_pool_write),
      .i_lane       (req_lane),
      .o_grant      (grant),
      .o_grant_valid(grant_valid)
  );

  // ---- Grant effects ----
  logic [1:0][QUEUE_W-1:0] grant_queue;
  logic [1:0][ SLOT_W-1:0] grant_slot;
  logic [1:0][   SC_W-1:0] grant_sc;
  logic [1:0]              grant_write;
  logic [1:0]              grant_is_queue;
  logic [1:0]              grant_flushed;

  assign granted = grant[0] | grant[1];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      grant_queue[k]   = '0;
      grant_slot[k]    = '0;
      grant_sc[k]      = '0;
      grant_write[k]   = 1'b0;
      grant_flushed[k] = 1'b0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (grant[k][r]) begin
          grant_sc[k]    = req_sc[r];
          grant_write[k] = req_write[r];
        end
      end
      for (int q = 0; q < QUEUES; q++) begin
        if (grant[k][q]) begin
          grant_queue[k]   = QUEUE_W'(q);
          grant_slot[k]    = req_slot[q];
          grant_flushed[k] = queue_flush[q];
        end
      end
      grant_is_queue[k] = (grant[k][QUEUES-1:0] != '0);
    end
  end

  assign park_grant = granted[QUEUES-1:0] & park_ready;
  assign pop        = (granted[QUEUES-1:0] & ~park_ready) | park_take;

  logic                    unit_empty;
  logic [      NLANES-1:0] bypass_ok;
  logic [      NLANES-1:0] bypass_lat;
  logic [      NLANES-1:0] bypass_pick;
  logic [LANE_INDEX_W-1:0] unused_bypass_index;
  logic [      NLANES-1:0] bypass_spend;

  epm_qos_fetch #(
      .NLANES    (NLANES),
      .SWITCHED  (SWITCHED),
      .NPOOLS    (NPOOLS),
      .POOL_SLOTS(POOL_SLOTS),
      .BANK_SLOTS(BANK_SLOTS),
      .QUEUE_W   (QUEUE_W)
  ) u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lane_flush   (lane_flush),
      .i_grant_valid  (grant_valid),
      .i_grant_queue  (grant_is_queue),
      .i_grant_flushed(grant_flushed),
      .i_grant_clear  ({grant[1][CLEAR_REQ], grant[0][CLEAR_REQ]}),
      .i_grant_scrub  ({grant[1][SCRUB_REQ], grant[0][SCRUB_REQ]}),
      .i_grant_index  (grant_queue),
      .i_grant_slot   (grant_slot),
      .i_grant_sc     (grant_sc),
      .i_grant_write  (grant_write),
      .i_bypass_valid (bypass_stage),
      .i_bypass_req   (bypass_stage_req),
      .i_clear_req    (clear_req),
      .i_scrub_req    (scrub_req),
      .i_scrub_data   (scrub_data),
      .i_header       (pool_header),
      .o_rd_en        (ram_rd_en),
      .o_rd_index     (ram_rd_index),
      .i_rd_data      (ram_rd_data),
      .o_release_valid(release_valid),
      .o_release_slot (release_slot),
      .o_fetch_valid  (fetch_valid),
      .o_fetch_sc     (fetch_sc),
      .o_fetch_write  (fetch_write),
      .o_stage_valid  (stage_valid),
      .o_stage_sc     (stage_sc),
      .o_stage_write  (stage_write),
      .o_fetch_clear  (fetch_clear),
      .o_defer_valid  (defer_valid),
      .o_defer_sc     (defer_sc),
      .o_defer_busy   (defer_busy),
      .o_scrub_fetch  (scrub_fetch),
      .o_scrub_pop    (scrub_pop),
      .o_kill_retire  (kill_retire),
      .o_adm_valid    (o_adm_valid),
      .o_adm_req      (o_adm_req),
      .o_adm_data     (o_adm_data),
      .o_credit_evt   (o_credit_evt)
  );


  // ---- Bypass ----
  // A read that reaches an idle unit goes to stage B in the next cycle. Only
  // reads take this path, because writes have no latency target and would need
  // a line register. Zero writes on idle capacity do not stop it, since a
  // host read ranks above them anyway. One of them may be granted in the
  // bypass cycle, and one granted in the cycle before is deferred behind the
  // read at stage B. Every other requester has no request vector set in an
  // idle unit.
  //
  // The bypassed read also joins its queue, as every arrival does, so the
  // bypass decision stays off the pool and the look-ahead compares. It leaves
  // the queue in the next cycle. It is counted against its host's read limit
  // and tokens in that cycle too, and the request vectors of that cycle are
  // all cleared, because their room and limit registers do not yet show the
  // bypass. So no bypass follows a bypass directly, and a request arriving
  // with a bypassed read waits one cycle more. The line is spent a cycle after
  // the token test, so the bucket checks that spend against the profile of the
  // test's cycle, and a commit in between can cut the level before the spend.

  assign unit_empty = (&pool_empty) && (park_valid == '0) && (clear_empty || clear_idle) &&
      scrub_empty && ((fetch_valid & ~fetch_clear) == '0) && !defer_busy;

  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      int   host;
      logic lat;

      host = int'(arrive_req[lane].host);
      lat = (arrive_req[lane].cls == CLASS_LAT);
      bypass_ok[lane] = unit_empty && !bypass_stage && i_req_valid[lane] &&
          !arrive_req[lane].is_write && !lane_flush[lane] && (host < NHOSTS) &&
          (lat ? read_ok_lat[arrive_req[lane].sc] : read_ok_bw[arrive_req[lane].sc]) &&
          below_one[host] && (lat || in_profile[host] || !cap_mode_r[host]);
      bypass_lat[lane] = bypass_ok[lane] && lat;
    end

    // A later lane may not overtake an arrival of its own host and class
    for (int lane = 1; lane < NLANES; lane++) begin
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (i_req_valid[earlier] && (arrive_req[earlier].host == arrive_req[lane].host) &&
            (arrive_req[earlier].cls == arrive_req[lane].cls)) begin
          bypass_ok[lane]  = 1'b0;
          bypass_lat[lane] = 1'b0;
        end
      end
    end
  end

  epm_pick_first #(
      .N(NLANES)
  ) u_bypass_pick (
      .i_req  ((bypass_lat != '0) ? bypass_lat : bypass_ok),
      .o_grant(bypass_pick),
      .o_index(unused_bypass_index),
      .o_valid(bypass_go)
  );

  assign bypass = bypass_pick;

  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      bypass_spend[lane] = (arrive_req[lane].cls == CLASS_BW) &&
          in_profile[arrive_req[lane].host[HOST_INDEX_W-1:0]];
    end
  end

  // Every lane's request is registered as it comes, and the pick selects one
  // after the register, so the pick drives only a few flops.
  epm_dec_req_t [NLANES-1:0] lane_req_r;
  logic         [NLANES-1:0] bypass_pick_r;
  logic                      bypass_spend_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NLANES; lane++) begin
      if (i_req_valid[lane]) begin
        lane_req_r[lane] <= arrive_req[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_pick_r  <= '0;
      bypass_spend_r <= 1'b0;
    end else begin
      bypass_pick_r  <= bypass_pick;
      bypass_spend_r <= (bypass_pick & bypass_spend) != '0;
    end
  end

  always_comb begin
    bypass_stage_req = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      bypass_stage_req = bypass_stage_req | (bypass_pick_r[lane] ? lane_req_r[lane] : '0);
    end
  end

  assign bypass_stage      = (bypass_pick_r != '0);
  assign bypass_stage_host = bypass_stage_req.host[HOST_INDEX_W-1:0];

  // ---- Host and subchannel accounting ----
  always_comb begin
    read_grants       = '0;
    grant_spend       = '0;
    bypass_spend_host = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (granted[q] && !req_write[q]) begin
        read_grants[q>>1] = read_grants[q>>1] + 2'd1;
      end
      if (granted[q] && !q[0] && in_profile[q>>1]) begin
        grant_spend[q>>1] = 1'b1;
      end
    end
    if (bypass_stage) begin
      read_grants[bypass_stage_host] = read_grants[bypass_stage_host] + 2'd1;
      if (bypass_spend_r) begin
        bypass_spend_host[bypass_stage_host] = 1'b1;
      end
    end

    // A bypassed read is in stage B one cycle after it arrived, and counted
    // there with the busy entries
    grant_read_sc  = '0;
    grant_write_sc = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (granted[r]) begin
        grant_read_sc  = grant_read_sc | (req_write[r] ? '0 : req_ask[r]);
        grant_write_sc = grant_write_sc | (req_write[r] ? req_ask[r] : '0);
      end
    end
  end

  // ---- Load hints ----
  logic [NHOSTS-1:0][6:0] host_credits;
  logic [NHOSTS-1:0]      host_cap_mode;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_hint_settings
    assign host_credits[host]  = 7'(i_qos_host[host].credits_lat) + 7'(i_qos_host[host].credits_bw);
    assign host_cap_mode[host] = i_qos_host[host].cap_mode;
  end

  epm_qos_hint #(
      .NHOSTS (NHOSTS),
      .COUNT_W(COUNT_W)
  ) u_hint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_credits    (host_credits),
      .i_cap_mode   (host_cap_mode),
      .i_queue_count(queue_count),
      .i_parked     (park_valid),
      .i_in_profile (in_profile),
      .i_free_read  (i_free_read),
      .i_free_write (i_free_write),
      .o_hint       (o_hint)
  );

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic [1:0] adm_lat;

  for (genvar k = 0; k < 2; k++) begin : g_adm_checks
    assign adm_lat[k] = (o_adm_req[k].source == SRC_HOST) && (o_adm_req[k].cls == CLASS_LAT);

    a_adm_read_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid[k] && !o_adm_req[k].is_write && $stable(
        rsv_read_r
    ) && $past(
        $stable(rsv_read_r)
    ) |-> i_free_read[o_adm_req[k].sc] > (ENTRY_W + 1)'(adm_lat[k] ? 0 : rsv_read_r))
    else $error("epm_qos: read admitted without a free read entry");

    a_adm_write_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid[k] && o_adm_req[k].is_write && $stable(
        rsv_write_r
    ) && $past(
        $stable(rsv_write_r)
    ) |-> i_free_write[o_adm_req[k].sc] > (ENTRY_W + 1)'(adm_lat[k] ? 0 : rsv_write_r))
    else $error("epm_qos: write admitted without a free write entry");

    a_credit_host_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_credit_evt[k].valid |-> o_adm_valid[k] && o_adm_req[k].source == SRC_HOST &&
        o_adm_req[k].host == o_credit_evt[k].host && o_adm_req[k].cls == o_credit_evt[k].cls)
    else $error("epm_qos: credit event %0d without its host grant", k);

    a_grant_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid[k] && o_adm_req[k].source == SRC_HOST |-> o_credit_evt[k].valid)
    else $error("epm_qos: host grant %0d without a credit event", k);

    a_background_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid[k] && o_adm_req[k].source == SRC_CLEAR |-> o_adm_req[k].is_write &&
        o_adm_data[k] == '0)
    else $error("epm_qos: clear grant %0d is not a zero write", k);
  end

  // The registered vectors must show exactly the state of their own cycle
  for (genvar q = 0; q < QUEUES; q++) begin : g_vector_checks
    a_vector_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid[q] && !park_ready[q] |-> head_valid[q] && !head_hold[q] &&
        req_slot[q] == head_slot[q] && req_sc[q] == head_sc[q] && req_write[q] == head_write[q] &&
        !(park_valid[q] && (head_write[q] || head_same[q])))
    else $error("epm_qos: request vector of queue %0d differs from its head", q);

    a_vector_park :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid[q] && park_ready[q] |-> req_slot[q] == park_slot[q] && req_sc[q] == park_sc[q] &&
        req_write[q])
    else $error("epm_qos: request vector of queue %0d differs from its park", q);
  end

  // A granted request had room and read budget in its own cycle
  for (genvar k = 0; k < 2; k++) begin : g_grant_checks
    logic lat;
    logic room;

    always_comb begin
      lat = 1'b0;
      for (int q = 1; q < QUEUES; q += 2) begin
        lat = lat || grant[k][q];
      end
      if (grant_write[k]) begin
        room = lat ? write_ok_lat[grant_sc[k]] : write_ok_bw[grant_sc[k]];
      end else begin
        room = lat ? read_ok_lat[grant_sc[k]] : read_ok_bw[grant_sc[k]];
      end
    end

    a_grant_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid[k] && !grant[k][CLEAR_REQ] |-> room)
    else $error("epm_qos: grant %0d without room in its subchannel", k);

    a_grant_read_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid[k] && grant_is_queue[k] && !grant_write[k] |-> below_one[grant_queue[k][QUEUE_W-1:1]])
    else $error("epm_qos: read grant %0d beyond its host's read limit", k);
  end

  a_vector_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid[CLEAR_REQ] |-> !clear_empty && req_sc[CLEAR_REQ] == clear_req.sc)
  else $error("epm_qos: clear request vector differs from the clear queue head");

  a_vector_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid[SCRUB_REQ] |-> !scrub_empty && !scrub_fetch && !scrub_pop &&
      req_sc[SCRUB_REQ] == scrub_req.sc)
  else $error("epm_qos: scrub request vector differs from the scrub queue head");

  a_two_grants_two_subchannels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_adm_valid |-> o_adm_req[0].sc != o_adm_req[1].sc)
  else $error("epm_qos: two admissions to one subchannel");

  // Rank 6 of the specification, on idle capacity
  localparam int CLEAR_IDLE_LEVEL = 5;

  logic rank_idle_clear;

  assign rank_idle_clear = req_rank[CLEAR_REQ][CLEAR_IDLE_LEVEL];

  a_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass_go |-> unit_empty && granted[CLEAR_REQ-1:0] == '0 && !granted[SCRUB_REQ] &&
      (!granted[CLEAR_REQ] || rank_idle_clear))
  else $error("epm_qos: bypass while the unit holds requests");

  // The late count of a bypass relies on no grant in the next cycle
  a_bypass_counted_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_stage |-> grant_valid == '0)
  else $error("epm_qos: grant in the cycle after a bypass");

  a_bypass_pop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bypass_pop & (granted[QUEUES-1:0] | park_ready | park_take)) == '0)
  else $error("epm_qos: bypassed read leaves a queue that is also granted");
`endif


endmodule
