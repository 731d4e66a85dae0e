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
  localparam int FREE_W = ENTRY_W + 1;
  localparam int LIMIT_W = 9;
  localparam int RETIRES = NLANES + 6 + 4;
  localparam int HOST_INDEX_W = $clog2(NHOSTS);
  localparam int LANE_INDEX_W = $clog2(NLANES);

  // ---- Stage A levels ----
  localparam int LEVELS = 7;
  localparam int LEVEL_W = $clog2(LEVELS);
  localparam int LEVEL_LAT = 0;
  localparam int LEVEL_DEMAND = 1;
  localparam int LEVEL_RAISED = 2;
  localparam int LEVEL_IN = 3;
  localparam int LEVEL_OUT = 4;
  localparam int LEVEL_CLEAR = 5;
  localparam int LEVEL_SCRUB = 6;

  // ---- Background minimum rates ----
  // An accumulator gains the programmed rate every cycle a request is ready
  // and pays 1,024 per grant. The source is behind while it holds a whole grant.
  localparam int RATE_ACC_W = 18;
  localparam logic [RATE_ACC_W-1:0] RATE_GRANT = RATE_ACC_W'(1024);
  localparam logic [RATE_ACC_W-1:0] RATE_CAP = RATE_ACC_W'(2048);

  // ---- Background clear on idle capacity ----
  // Writes a subchannel may hold before an idle-capacity zero write waits, kept
  // well under the drain watermark so the clear never starts a drain itself.
  localparam int CLEAR_IDLE_WRITES = 8;

  // ---- Data sources at stage B ----
  localparam logic [1:0] DATA_ZERO = 2'd0;
  localparam logic [1:0] DATA_POOL = 2'd1;
  localparam logic [1:0] DATA_SCRUB = 2'd2;

  // ---- Arrivals ----
  logic         [NLANES-1:0] lane_flush;
  epm_dec_req_t [NLANES-1:0] arrive_req;
  epm_dec_req_t [NLANES-1:0] pool_req;
  logic         [NLANES-1:0] bypass;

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
  logic         [QUEUES-1:0][    COUNT_W-1:0] queue_count;
  logic         [QUEUES-1:0]                  pop;
  logic         [NPOOLS-1:0]                  pool_empty;
  logic         [NPOOLS-1:0]                  pool_flush;
  epm_dec_req_t [NPOOLS-1:0][ POOL_SLOTS-1:0] pool_header;
  logic         [NPOOLS-1:0][            1:0] release_valid;
  logic         [       1:0][     SLOT_W-1:0] release_slot;
  logic         [NLANES-1:0]                  ram_rd_en;
  logic         [NLANES-1:0][BANK_SLOT_W-1:0] ram_rd_index;
  epm_line_t    [NLANES-1:0]                  ram_rd_data;

  for (genvar pool = 0; pool < NPOOLS; pool++) begin : g_pool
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
        .o_head_valid   (head_valid[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_head_slot    (head_slot[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_head_sc      (head_sc[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_head_write   (head_write[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_head_hold    (head_hold[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_count        (queue_count[pool*POOL_QUEUES+:POOL_QUEUES]),
        .o_empty        (pool_empty[pool]),
        .i_pop          (pop[pool*POOL_QUEUES+:POOL_QUEUES]),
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

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_map
    if (SWITCHED) begin : g_switched
      assign queue_pool[q] = '0;
    end else begin : g_direct
      assign queue_pool[q] = POOL_W'(q >> 1);
    end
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

  // ---- Background queues ----
  localparam int CLEAR_W = $bits(epm_dec_req_t) + 1;
  localparam int SCRUB_W = $bits(epm_dec_req_t) + LINE_BITS;

  logic         [        2:0] unused_clear_count;
  logic         [        1:0] unused_scrub_count;
  logic                       clear_push;
  logic                       clear_pop;
  logic                       clear_full;
  logic                       clear_empty;
  logic         [CLEAR_W-1:0] clear_head;
  epm_dec_req_t               clear_req;
  logic                       clear_head_demand;
  logic         [        2:0] clear_demands_r;
  logic                       scrub_push;
  logic                       scrub_pop;
  logic                       scrub_full;
  logic                       scrub_empty;
  logic         [SCRUB_W-1:0] scrub_head;
  epm_dec_req_t               scrub_req;
  epm_line_t                  scrub_data;

  assign o_clr_ready   = !clear_full;
  assign clear_push    = i_clr_valid && !clear_full;
  assign o_scrub_ready = !scrub_full;
  assign scrub_push    = i_scrub_valid && !scrub_full;

  epm_fifo #(
      .WIDTH(CLEAR_W),
      .DEPTH(4)
  ) u_clear_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (clear_push),
      .i_data ({i_clr_demand, i_clr_req}),
      .o_full (clear_full),
      .i_pop  (clear_pop),
      .o_data (clear_head),
      .o_empty(clear_empty),
      .o_count(unused_clear_count)
  );

  assign {clear_head_demand, clear_req} = clear_head;

  // Demand entries behind the head lift the whole queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_demands_r <= '0;
    end else begin
      clear_demands_r <= clear_demands_r + 3'(clear_push && i_clr_demand) -
          3'(clear_pop && clear_head_demand);
    end
  end

  epm_fifo #(
      .WIDTH(SCRUB_W),
      .DEPTH(2)
  ) u_scrub_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (scrub_push),
      .i_data ({i_scrub_req, i_scrub_data}),
      .o_full (scrub_full),
      .i_pop  (scrub_pop),
      .o_data (scrub_head),
      .o_empty(scrub_empty),
      .o_count(unused_scrub_count)
  );

  assign {scrub_req, scrub_data} = scrub_head;

  // ---- Minimum rates ----
  logic [1:0]                 grant_background;
  logic [1:0]                 background_waiting;
  logic [1:0][RATE_ACC_W-1:0] rate_acc_r;
  logic [1:0][          15:0] min_rate;
  logic [1:0]                 behind;

  assign min_rate           = {i_qos_global.scrub_min_rate, i_qos_global.clear_min_rate};
  assign background_waiting = {!scrub_empty, !clear_empty};

  for (genvar source = 0; source < 2; source++) begin : g_rate
    logic [RATE_ACC_W:0] gained;
    logic [RATE_ACC_W:0] paid;

    assign gained = {1'b0, rate_acc_r[source]} +
        (background_waiting[source] ? (RATE_ACC_W + 1)'(min_rate[source]) : '0);
    assign paid = gained - (RATE_ACC_W + 1)'(RATE_GRANT);
    assign behind[source] = (rate_acc_r[source] >= RATE_GRANT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rate_acc_r[source] <= '0;
      end else if (grant_background[source]) begin
        rate_acc_r[source] <= paid[RATE_ACC_W] ? '0 :
            (paid >= (RATE_ACC_W + 1)'(RATE_CAP)) ? RATE_CAP : paid[RATE_ACC_W-1:0];
      end else begin
        rate_acc_r[source] <= (gained >= (RATE_ACC_W + 1)'(RATE_CAP)) ? RATE_CAP :
            gained[RATE_ACC_W-1:0];
      end
    end
  end

  // ---- Token buckets ----
  logic [NHOSTS-1:0] in_profile;
  logic [NHOSTS-1:0] consume;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_bucket
    epm_qos_bucket u_bucket (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rate      (i_qos_host[host].token_rate),
        .i_depth     (i_qos_host[host].token_depth),
        .i_consume   (consume[host]),
        .o_in_profile(in_profile[host])
    );
  end

  // ---- Stage A, stage B and bypass registers ----
  logic            [            1:0]                   fetch_valid_r;
  logic            [            1:0]                   fetch_queue_grant_r;
  logic            [            1:0]                   fetch_clear_r;
  logic            [            1:0]                   fetch_scrub_r;
  logic            [            1:0][     QUEUE_W-1:0] fetch_queue_r;
  logic            [            1:0][      SLOT_W-1:0] fetch_slot_r;
  logic            [            1:0][        SC_W-1:0] fetch_sc_r;
  logic            [            1:0]                   fetch_write_r;
  epm_dec_req_t                                        fetch_clear_req_r;

  logic            [            1:0]                   adm_valid_r;
  epm_dec_req_t    [            1:0]                   adm_req_r;
  logic            [            1:0][             1:0] adm_source_r;
  logic            [            1:0][LANE_INDEX_W-1:0] adm_lane_r;
  epm_credit_evt_t [            1:0]                   credit_r;

  // ---- Resource checks ----
  // The free counts miss the grants now in the pool read cycle and in stage B,
  // at most one of each per subchannel.
  logic            [SUBCHANNELS-1:0]                   read_ok_lat;
  logic            [SUBCHANNELS-1:0]                   read_ok_bw;
  logic            [SUBCHANNELS-1:0]                   write_ok_lat;
  logic            [SUBCHANNELS-1:0]                   write_ok_bw;
  logic            [SUBCHANNELS-1:0]                   clear_idle_ok;

  always_comb begin
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      logic [FREE_W:0] read_busy;
      logic [FREE_W:0] write_busy;

      read_busy  = '0;
      write_busy = '0;
      for (int k = 0; k < 2; k++) begin
        if (fetch_valid_r[k] && (int'(fetch_sc_r[k]) == sc)) begin
          if (fetch_write_r[k]) begin
            write_busy = write_busy + 1'b1;
          end else begin
            read_busy = read_busy + 1'b1;
          end
        end
        if (adm_valid_r[k] && (int'(adm_req_r[k].sc) == sc)) begin
          if (adm_req_r[k].is_write) begin
            write_busy = write_busy + 1'b1;
          end else begin
            read_busy = read_busy + 1'b1;
          end
        end
      end

      read_ok_lat[sc] = ({1'b0, i_free_read[sc]} > read_busy);
      read_ok_bw[sc] = ({1'b0, i_free_read[sc]} > read_busy + (FREE_W + 1)'(i_qos_global.rsv_read));
      write_ok_lat[sc] = ({1'b0, i_free_write[sc]} > write_busy);
      write_ok_bw[sc]  = ({1'b0, i_free_write[sc]} >
                          write_busy + (FREE_W + 1)'(i_qos_global.rsv_write));

      // No read anywhere on the subchannel and few writes
      clear_idle_ok[sc] = (read_busy == '0) && (int'(i_free_read[sc]) == PART_ENTRIES) &&
          ({1'b0, i_free_write[sc]} > write_busy + (FREE_W + 1)'(PART_ENTRIES - CLEAR_IDLE_WRITES)) &&
          write_ok_bw[sc];
    end
  end

  // ---- Outstanding reads ----
  logic            [ NHOSTS-1:0][LIMIT_W-1:0] reads_r;
  logic            [ NHOSTS-1:0][        3:0] retire_count_r;
  logic            [ NHOSTS-1:0]              below_one_r;
  logic            [ NHOSTS-1:0]              below_two_r;
  logic            [ NHOSTS-1:0][        1:0] read_grants;
  epm_retire_evt_t [RETIRES-1:0]              retire;
  epm_retire_evt_t [        3:0]              kill_retire;

  assign retire = {kill_retire, i_trk_retire, i_port_retire};

  for (genvar host = 0; host < NHOSTS; host++) begin : g_reads
    logic [        3:0] retire_count;
    logic [LIMIT_W-1:0] settled;
    logic [LIMIT_W-1:0] limit;
    logic [LIMIT_W+1:0] option       [3];

    always_comb begin
      retire_count = '0;
      for (int e = 0; e < RETIRES; e++) begin
        retire_count = retire_count + 4'(retire[e].valid && (int'(retire[e].host) == host));
      end
    end

    assign settled = reads_r[host] - LIMIT_W'(retire_count_r[host]);
    assign limit   = i_qos_host[host].read_limit;

    // The three possible counts are compared before the grants are known
    logic [2:0] option_below_one;
    logic [2:0] option_below_two;

    for (genvar inc = 0; inc < 3; inc++) begin : g_option
      assign option[inc] = (LIMIT_W + 2)'(settled) + (LIMIT_W + 2)'(inc);
      assign option_below_one[inc] = option[inc] < (LIMIT_W + 2)'(limit);
      assign option_below_two[inc] = option[inc] + 1'b1 < (LIMIT_W + 2)'(limit);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reads_r[host]        <= '0;
        retire_count_r[host] <= '0;
        below_one_r[host]    <= 1'b0;
        below_two_r[host]    <= 1'b0;
      end else begin
        reads_r[host]        <= LIMIT_W'(option[read_grants[host]]);
        retire_count_r[host] <= retire_count;
        below_one_r[host]    <= option_below_one[read_grants[host]];
        below_two_r[host]    <= option_below_two[read_grants[host]];
      end
    end
  end

  // ---- Parked writes ----
  logic           [QUEUES-1:0]                               park_take;
  logic           [QUEUES-1:0]                               park_valid;
  logic           [QUEUES-1:0]                               park_ready;
  logic           [QUEUES-1:0][    SLOT_W-1:0]               park_slot;
  logic           [QUEUES-1:0][      SC_W-1:0]               park_sc;
  logic           [QUEUES-1:0]                               park_grant;
  logic           [QUEUES-1:0]                               head_same_line;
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

  for (genvar q = 0; q < QUEUES; q++) begin : g_head_line
    assign head_same_line[q] = pool_header[queue_pool[q]][head_slot[q]].same_line;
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
      .i_park_grant  (park_grant)
  );

  // ---- Presented requests ----
  // A released park goes ahead of its queue head. While the park is full, the
  // head may go only when it is a read of another line.
  logic [QUEUES-1:0]             pres_valid;
  logic [QUEUES-1:0][SLOT_W-1:0] pres_slot;
  logic [QUEUES-1:0][  SC_W-1:0] pres_sc;
  logic [QUEUES-1:0]             pres_write;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      if (park_ready[q]) begin
        pres_valid[q] = 1'b1;
        pres_slot[q]  = park_slot[q];
        pres_sc[q]    = park_sc[q];
        pres_write[q] = 1'b1;
      end else begin
        pres_valid[q] = head_valid[q] && !head_hold[q] &&
            !(park_valid[q] && (head_write[q] || head_same_line[q]));
        pres_slot[q] = head_slot[q];
        pres_sc[q] = head_sc[q];
        pres_write[q] = head_write[q];
      end
    end
  end

  // ---- Requester summaries ----
  logic [REQUESTERS-1:0]              req_valid;
  logic [REQUESTERS-1:0][   SC_W-1:0] req_sc;
  logic [REQUESTERS-1:0][LEVEL_W-1:0] req_level;
  logic [REQUESTERS-1:0]              req_pool_write;
  logic [REQUESTERS-1:0][ LANE_W-1:0] req_lane;
  logic                               scrub_busy;

  // A scrub entry leaves its queue at stage B, so only one is in flight
  assign scrub_busy = ((fetch_valid_r & fetch_scrub_r) != '0) || scrub_pop;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      int   host;
      logic lat;
      logic resources;
      logic limit_ok;
      logic sibling_read;

      host         = q >> 1;
      lat          = q[0];
      sibling_read = pres_valid[q^1] && !pres_write[q^1];

      if (pres_write[q]) begin
        resources = lat ? write_ok_lat[pres_sc[q]] : write_ok_bw[pres_sc[q]];
        limit_ok  = 1'b1;
      end else begin
        resources = lat ? read_ok_lat[pres_sc[q]] : read_ok_bw[pres_sc[q]];
        limit_ok  = (lat || !sibling_read) ? below_one_r[host] : below_two_r[host];
      end

      req_valid[q] = pres_valid[q] && resources && limit_ok && !pool_flush[queue_pool[q]];
      if (lat) begin
        req_level[q] = LEVEL_W'(LEVEL_LAT);
      end else if (in_profile[host]) begin
        req_level[q] = LEVEL_W'(LEVEL_IN);
      end else begin
        req_level[q] = LEVEL_W'(LEVEL_OUT);
        if (i_qos_host[host].cap_mode) begin
          req_valid[q] = 1'b0;
        end
      end
      req_sc[q]         = pres_sc[q];
      req_pool_write[q] = pres_write[q];
      req_lane[q]       = SWITCHED ? epm_lane_t'(pres_slot[q][SLOT_W-1]) : epm_lane_t'(q >> 1);
    end

    req_sc[CLEAR_REQ]         = clear_req.sc;
    req_pool_write[CLEAR_REQ] = 1'b0;
    req_lane[CLEAR_REQ]       = '0;
    if ((clear_demands_r != '0) || i_clr_demand_busy) begin
      req_valid[CLEAR_REQ] = !clear_empty && write_ok_bw[clear_req.sc];
      req_level[CLEAR_REQ] = LEVEL_W'(LEVEL_DEMAND);
    end else if (behind[0]) begin
      req_valid[CLEAR_REQ] = !clear_empty && write_ok_bw[clear_req.sc];
      req_level[CLEAR_REQ] = LEVEL_W'(LEVEL_RAISED);
    end else begin
      req_valid[CLEAR_REQ] = !clear_empty && clear_idle_ok[clear_req.sc];
      req_level[CLEAR_REQ] = LEVEL_W'(LEVEL_CLEAR);
    end

    req_valid[SCRUB_REQ] = !scrub_empty && !scrub_busy &&
        (scrub_req.is_write ? write_ok_bw[scrub_req.sc] : read_ok_bw[scrub_req.sc]);
    req_sc[SCRUB_REQ] = scrub_req.sc;
    req_pool_write[SCRUB_REQ] = 1'b0;
    req_lane[SCRUB_REQ] = '0;
    req_level[SCRUB_REQ] = behind[1] ? LEVEL_W'(LEVEL_RAISED) : LEVEL_W'(LEVEL_SCRUB);
  end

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
      .i_sc         (req_sc),
      .i_level      (req_level),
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

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      grant_queue[k] = '0;
      grant_slot[k]  = '0;
      grant_sc[k]    = '0;
      grant_write[k] = 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        if (grant[k][q]) begin
          grant_queue[k] = QUEUE_W'(q);
          grant_slot[k]  = pres_slot[q];
          grant_sc[k]    = pres_sc[q];
          grant_write[k] = pres_write[q];
        end
      end
      if (grant[k][CLEAR_REQ]) begin
        grant_sc[k]    = clear_req.sc;
        grant_write[k] = 1'b1;
      end
      if (grant[k][SCRUB_REQ]) begin
        grant_sc[k]    = scrub_req.sc;
        grant_write[k] = scrub_req.is_write;
      end
      grant_is_queue[k] = (grant[k][QUEUES-1:0] != '0);
    end
  end

  assign park_grant = (grant[0][QUEUES-1:0] | grant[1][QUEUES-1:0]) & park_ready;
  assign pop = ((grant[0][QUEUES-1:0] | grant[1][QUEUES-1:0]) & ~park_ready) | park_take;
  assign clear_pop = grant[0][CLEAR_REQ] || grant[1][CLEAR_REQ];
  assign grant_background[0] = clear_pop;
  assign grant_background[1] = grant[0][SCRUB_REQ] || grant[1][SCRUB_REQ];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r       <= '0;
      fetch_queue_grant_r <= '0;
      fetch_clear_r       <= '0;
      fetch_scrub_r       <= '0;
      fetch_queue_r       <= '0;
      fetch_slot_r        <= '0;
      fetch_sc_r          <= '0;
      fetch_write_r       <= '0;
      fetch_clear_req_r   <= '0;
    end else begin
      fetch_valid_r       <= grant_valid;
      fetch_queue_grant_r <= grant_is_queue;
      fetch_clear_r       <= {grant[1][CLEAR_REQ], grant[0][CLEAR_REQ]};
      fetch_scrub_r       <= {grant[1][SCRUB_REQ], grant[0][SCRUB_REQ]};
      fetch_queue_r       <= grant_queue;
      fetch_slot_r        <= grant_slot;
      fetch_sc_r          <= grant_sc;
      fetch_write_r       <= grant_write;
      fetch_clear_req_r   <= clear_req;
    end
  end

  // ---- Pool read cycle ----
  // The granted slot's header and write data are read here, and the slot is
  // freed at the end of the cycle.
  epm_dec_req_t    [1:0]                   fetch_req;
  logic            [1:0]                   fetch_kill;
  epm_lane_t       [1:0]                   fetch_lane;
  logic            [1:0][LANE_INDEX_W-1:0] fetch_lane_index;
  logic            [1:0][      POOL_W-1:0] fetch_pool;
  epm_credit_evt_t [1:0]                   fetch_credit;

  for (genvar k = 0; k < 2; k++) begin : g_fetch_map
    if (SWITCHED) begin : g_switched
      assign fetch_lane[k] = epm_lane_t'(fetch_slot_r[k][SLOT_W-1]);
    end else begin : g_direct
      assign fetch_lane[k] = epm_lane_t'(fetch_queue_r[k][QUEUE_W-1:1]);
    end
    assign fetch_lane_index[k] = fetch_lane[k][LANE_INDEX_W-1:0];
    assign fetch_pool[k]       = queue_pool[fetch_queue_r[k]];
  end

  always_comb begin
    ram_rd_en     = '0;
    ram_rd_index  = '0;
    release_valid = '0;
    release_slot  = fetch_slot_r;
    for (int k = 0; k < 2; k++) begin
      epm_dec_req_t header;

      header = pool_header[fetch_pool[k]][fetch_slot_r[k]];
      fetch_kill[k] = fetch_valid_r[k] && fetch_queue_grant_r[k] && lane_flush[fetch_lane_index[k]];

      fetch_req[k] = header;
      fetch_req[k].source = SRC_HOST;
      fetch_req[k].is_write = fetch_write_r[k];
      fetch_req[k].cls = epm_class_e'(fetch_queue_r[k][0]);
      fetch_req[k].lane = fetch_lane[k];
      fetch_req[k].host = epm_host_t'(fetch_queue_r[k][QUEUE_W-1:1]);
      fetch_req[k].sc = fetch_sc_r[k];
      if (fetch_clear_r[k]) begin
        fetch_req[k]        = fetch_clear_req_r;
        fetch_req[k].source = SRC_CLEAR;
      end else if (fetch_scrub_r[k]) begin
        fetch_req[k]        = scrub_req;
        fetch_req[k].source = SRC_SCRUB;
      end

      fetch_credit[k].valid = fetch_valid_r[k] && fetch_queue_grant_r[k] && !fetch_kill[k];
      fetch_credit[k].lane  = fetch_lane[k];
      fetch_credit[k].host  = fetch_req[k].host;
      fetch_credit[k].cls   = fetch_req[k].cls;

      if (fetch_valid_r[k] && fetch_queue_grant_r[k]) begin
        release_valid[fetch_pool[k]][k] = 1'b1;
        if (fetch_write_r[k] && !fetch_kill[k]) begin
          ram_rd_en[fetch_lane_index[k]]    = 1'b1;
          ram_rd_index[fetch_lane_index[k]] = fetch_slot_r[k][BANK_SLOT_W-1:0];
        end
      end
    end
  end

  // ---- Bypass ----
  // A read that reaches an idle unit goes to stage B in the next cycle. Only
  // reads take this path, because writes have no latency target and would need
  // a line register.
  logic                            unit_empty;
  logic         [      NLANES-1:0] bypass_ok;
  logic         [      NLANES-1:0] bypass_lat;
  logic         [      NLANES-1:0] bypass_pick;
  logic                            bypass_go;
  logic         [LANE_INDEX_W-1:0] unused_bypass_index;
  epm_dec_req_t                    bypass_req;
  logic         [HOST_INDEX_W-1:0] bypass_host;

  assign unit_empty = (&pool_empty) && (park_valid == '0) && clear_empty && scrub_empty &&
      (fetch_valid_r == '0);

  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      int   host;
      logic lat;

      host = int'(arrive_req[lane].host);
      lat = (arrive_req[lane].cls == CLASS_LAT);
      bypass_ok[lane] = unit_empty && i_req_valid[lane] && !arrive_req[lane].is_write &&
          !lane_flush[lane] && (host < NHOSTS) &&
          (lat ? read_ok_lat[arrive_req[lane].sc] : read_ok_bw[arrive_req[lane].sc]) &&
          below_one_r[host] &&
          (lat || in_profile[host] || !i_qos_host[host].cap_mode);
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

  assign bypass      = bypass_pick;
  assign bypass_host = bypass_req.host[HOST_INDEX_W-1:0];

  always_comb begin
    bypass_req = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      if (bypass_pick[lane]) begin
        bypass_req = arrive_req[lane];
      end
    end
  end

  // ---- Host accounting ----
  always_comb begin
    read_grants = '0;
    consume     = '0;
    for (int k = 0; k < 2; k++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (grant[k][q] && !pres_write[q]) begin
          read_grants[q>>1] = read_grants[q>>1] + 2'd1;
        end
        if (grant[k][q] && !q[0] && in_profile[q>>1]) begin
          consume[q>>1] = 1'b1;
        end
      end
    end
    if (bypass_go) begin
      read_grants[bypass_host] = read_grants[bypass_host] + 2'd1;
      if ((bypass_req.cls == CLASS_BW) && in_profile[bypass_host]) begin
        consume[bypass_host] = 1'b1;
      end
    end
  end

  // ---- Stage B ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r  <= '0;
      adm_req_r    <= '0;
      adm_source_r <= '0;
      adm_lane_r   <= '0;
      credit_r     <= '0;
    end else if (bypass_go) begin
      adm_valid_r       <= 2'b01;
      adm_req_r         <= {epm_dec_req_t'('0), bypass_req};
      adm_source_r      <= {DATA_ZERO, DATA_ZERO};
      adm_lane_r        <= '0;
      credit_r[0].valid <= 1'b1;
      credit_r[0].lane  <= bypass_req.lane;
      credit_r[0].host  <= bypass_req.host;
      credit_r[0].cls   <= bypass_req.cls;
      credit_r[1]       <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        adm_valid_r[k] <= fetch_valid_r[k] && !fetch_kill[k];
        adm_req_r[k]   <= fetch_req[k];
        adm_lane_r[k]  <= fetch_lane_index[k];
        if (fetch_scrub_r[k]) begin
          adm_source_r[k] <= DATA_SCRUB;
        end else if (fetch_queue_grant_r[k] && fetch_write_r[k]) begin
          adm_source_r[k] <= DATA_POOL;
        end else begin
          adm_source_r[k] <= DATA_ZERO;
        end
        credit_r[k] <= fetch_credit[k];
      end
    end
  end

  logic [1:0] adm_kill;

  assign scrub_pop = (adm_valid_r[0] && (adm_source_r[0] == DATA_SCRUB)) ||
      (adm_valid_r[1] && (adm_source_r[1] == DATA_SCRUB));

  for (genvar k = 0; k < 2; k++) begin : g_stage_b
    assign adm_kill[k] = adm_valid_r[k] && (adm_req_r[k].source == SRC_HOST) &&
        lane_flush[adm_req_r[k].lane[LANE_INDEX_W-1:0]];
    assign o_adm_valid[k] = adm_valid_r[k] && !adm_kill[k];
    assign o_adm_req[k] = adm_req_r[k];

    always_comb begin
      case (adm_source_r[k])
        DATA_POOL:  o_adm_data[k] = ram_rd_data[adm_lane_r[k]];
        DATA_SCRUB: o_adm_data[k] = scrub_data;
        default:    o_adm_data[k] = '0;
      endcase
    end

    always_comb begin
      o_credit_evt[k]       = credit_r[k];
      o_credit_evt[k].valid = credit_r[k].valid && !lane_flush[credit_r[k].lane[LANE_INDEX_W-1:0]];
    end

    // A host read dropped by a lane flush after its grant retires here
    assign kill_retire[k].valid   = fetch_kill[k] && !fetch_write_r[k];
    assign kill_retire[k].host    = epm_host_t'(fetch_queue_r[k][QUEUE_W-1:1]);
    assign kill_retire[k+2].valid = adm_kill[k] && !adm_req_r[k].is_write;
    assign kill_retire[k+2].host  = adm_req_r[k].host;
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
      o_adm_valid[k] && !o_adm_req[k].is_write |->
        i_free_read[o_adm_req[k].sc] > (ENTRY_W + 1)'(adm_lat[k] ? 0 : i_qos_global.rsv_read) ||
        !$stable(
        i_qos_global.rsv_read
    ) || !$past(
        $stable(i_qos_global.rsv_read)
    ))
    else $error("epm_qos: read admitted without a free read entry");

    a_adm_write_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid[k] && o_adm_req[k].is_write |->
        i_free_write[o_adm_req[k].sc] > (ENTRY_W + 1)'(adm_lat[k] ? 0 : i_qos_global.rsv_write) ||
        !$stable(
        i_qos_global.rsv_write
    ) || !$past(
        $stable(i_qos_global.rsv_write)
    ))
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

  a_two_grants_two_subchannels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_adm_valid |-> o_adm_req[0].sc != o_adm_req[1].sc)
  else $error("epm_qos: two admissions to one subchannel");

  a_one_pool_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &(fetch_valid_r & fetch_queue_grant_r & fetch_write_r) |-> fetch_lane[0] != fetch_lane[1])
  else $error("epm_qos: two pool writes from one bank");

  a_one_clear_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(grant[0][CLEAR_REQ] && grant[1][CLEAR_REQ]))
  else $error("epm_qos: two clear grants in a cycle");

  a_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass_go |-> unit_empty && grant_valid == '0)
  else $error("epm_qos: bypass while the unit holds requests");


  for (genvar host = 0; host < NHOSTS; host++) begin : g_host_checks
    a_reads_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_r[host] >= LIMIT_W'(retire_count_r[host]))
    else $error("epm_qos: host %0d retired more reads than it was granted", host);
  end

`endif

endmodule
