// ============================================================================
// epm_qos_request.sv  Registered request vectors of admission stage A
// ============================================================================

module epm_qos_request
  import epm_pkg::*;
#(
    parameter  int NHOSTS     = 4,
    parameter  bit SWITCHED   = 1'b0,
    parameter  int SLOT_W     = 5,
    parameter  int LEVELS     = 7,
    parameter  int LEVEL_W    = 3,
    localparam int QUEUES     = 2 * NHOSTS,
    localparam int REQUESTERS = QUEUES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // This cycle's grants, and the queue a bypassed read leaves
    input logic [REQUESTERS-1:0] i_granted,
    input logic [    QUEUES-1:0] i_bypass_pop,

    // Empty bypass in this cycle
    input logic i_bypass,

    // Queue heads of the next cycle, kept or popped
    input logic [QUEUES-1:0]             i_keep_valid,
    input logic [QUEUES-1:0][SLOT_W-1:0] i_keep_slot,
    input logic [QUEUES-1:0][  SC_W-1:0] i_keep_sc,
    input logic [QUEUES-1:0]             i_keep_write,
    input logic [QUEUES-1:0]             i_keep_hold,
    input logic [QUEUES-1:0]             i_keep_same,
    input logic [QUEUES-1:0]             i_next_valid,
    input logic [QUEUES-1:0][SLOT_W-1:0] i_next_slot,
    input logic [QUEUES-1:0][  SC_W-1:0] i_next_sc,
    input logic [QUEUES-1:0]             i_next_write,
    input logic [QUEUES-1:0]             i_next_hold,
    input logic [QUEUES-1:0]             i_next_same,

    // Parks, this cycle and the next when not granted
    input logic [QUEUES-1:0]             i_park_ready,
    input logic [QUEUES-1:0]             i_park_take,
    input logic [QUEUES-1:0]             i_park_keep_valid,
    input logic [QUEUES-1:0]             i_park_keep_ready,
    input logic [QUEUES-1:0][SLOT_W-1:0] i_park_keep_slot,
    input logic [QUEUES-1:0][  SC_W-1:0] i_park_keep_sc,

    // Eligibility of the next cycle
    input logic [SUBCHANNELS-1:0] i_read_ok_lat,
    input logic [SUBCHANNELS-1:0] i_read_ok_bw,
    input logic [SUBCHANNELS-1:0] i_write_ok_lat,
    input logic [SUBCHANNELS-1:0] i_write_ok_bw,
    input logic [SUBCHANNELS-1:0] i_clear_idle_ok,
    input logic [     NHOSTS-1:0] i_below_one,
    input logic [     NHOSTS-1:0] i_below_two,
    input logic [     NHOSTS-1:0] i_cap_mode,

    // Token profile, this cycle and the next for one spend or none
    input logic [NHOSTS-1:0] i_in_profile,
    input logic [NHOSTS-1:0] i_spend_late,
    input logic [NHOSTS-1:0] i_profile_one,
    input logic [NHOSTS-1:0] i_profile_two,

    // Background sources
    input  logic                i_clr_valid,
    input  epm_dec_req_t        i_clr_req,
    input  logic                i_clr_demand,
    input  logic                i_clr_demand_busy,
    output logic                o_clr_ready,
    input  logic                i_scrub_valid,
    input  epm_dec_req_t        i_scrub_req,
    input  epm_line_t           i_scrub_data,
    output logic                o_scrub_ready,
    input  logic                i_scrub_fetch,
    input  logic                i_scrub_pop,
    input  logic         [15:0] i_clear_min_rate,
    input  logic         [15:0] i_scrub_min_rate,

    // Background heads and their use
    output epm_dec_req_t o_clear_req,
    output logic         o_clear_empty,
    output logic         o_clear_idle,
    output epm_dec_req_t o_scrub_req,
    output epm_line_t    o_scrub_data,
    output logic         o_scrub_empty,

    // Request vectors
    output logic [REQUESTERS-1:0]                  o_valid,
    output logic [REQUESTERS-1:0][SUBCHANNELS-1:0] o_ask,
    output logic [REQUESTERS-1:0][     LEVELS-1:0] o_rank,
    output logic [REQUESTERS-1:0][       SC_W-1:0] o_sc,
    output logic [REQUESTERS-1:0]                  o_write,
    output logic [REQUESTERS-1:0]                  o_pool_write,
    output logic [REQUESTERS-1:0][     LANE_W-1:0] o_lane,
    output logic [    QUEUES-1:0][     SLOT_W-1:0] o_slot
);

  localparam int CLEAR_REQ = QUEUES;
  localparam int SCRUB_REQ = QUEUES + 1;

  // ---- Ranks ----
  localparam logic [LEVEL_W-1:0] LEVEL_LAT = LEVEL_W'(0);
  localparam logic [LEVEL_W-1:0] LEVEL_DEMAND = LEVEL_W'(1);
  localparam logic [LEVEL_W-1:0] LEVEL_RAISED = LEVEL_W'(2);
  localparam logic [LEVEL_W-1:0] LEVEL_IN = LEVEL_W'(3);
  localparam logic [LEVEL_W-1:0] LEVEL_OUT = LEVEL_W'(4);
  localparam logic [LEVEL_W-1:0] LEVEL_CLEAR = LEVEL_W'(5);
  localparam logic [LEVEL_W-1:0] LEVEL_SCRUB = LEVEL_W'(6);

  // ---- Background minimum rates ----
  // An accumulator gains the programmed rate every cycle a request is ready
  // and pays 1,024 per grant. The source is behind while it holds a whole grant.
  localparam int RATE_ACC_W = 18;
  localparam logic [RATE_ACC_W-1:0] RATE_GRANT = RATE_ACC_W'(1024);
  localparam logic [RATE_ACC_W-1:0] RATE_CAP = RATE_ACC_W'(2048);

  // ---- Queues taken this cycle ----
  // A bypassed read leaves its queue in a cycle in which the queue is not
  // granted, and the queue then presents as if granted.
  logic [REQUESTERS-1:0] taken;

  assign taken = {i_granted[REQUESTERS-1:QUEUES], i_granted[QUEUES-1:0] | i_bypass_pop};

  // ---- Token profile of the next cycle ----
  // A grant of the bandwidth queue spends while in profile, and a bypassed
  // read of the cycle before spends late. Both outcomes of the grant are
  // formed first, because the grant comes last.
  logic [NHOSTS-1:0] profile_idle;
  logic [NHOSTS-1:0] profile_spent;
  logic [NHOSTS-1:0] profile_nxt;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_profile
    assign profile_idle[host] = i_spend_late[host] ? i_profile_two[host] : i_profile_one[host];
    assign profile_spent[host] = (i_in_profile[host] || i_spend_late[host]) ?
        i_profile_two[host] : i_profile_one[host];
    assign profile_nxt[host] = i_granted[2*host] ? profile_spent[host] : profile_idle[host];
  end

  // ---- Presented requests of the next cycle ----
  // Each queue presents its park or its head. Both are formed for a grant and
  // for none, and the grant of this cycle selects one. A granted queue with a
  // released park gives up the park, and any other grant pops the head. A
  // write that goes to the park pops the head too.
  logic [QUEUES-1:0][1:0]             pres_valid;
  logic [QUEUES-1:0][1:0][SLOT_W-1:0] pres_slot;
  logic [QUEUES-1:0][1:0][  SC_W-1:0] pres_sc;
  logic [QUEUES-1:0][1:0]             pres_write;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int granted = 0; granted < 2; granted++) begin
        logic              popped;
        logic              park_valid;
        logic              park_ready;
        logic              head_valid;
        logic [SLOT_W-1:0] head_slot;
        logic [  SC_W-1:0] head_sc;
        logic              head_write;
        logic              head_hold;
        logic              head_same;

        popped = i_park_take[q] || ((granted == 1) && !i_park_ready[q]);
        park_valid = i_park_keep_valid[q];
        park_ready = i_park_keep_ready[q];
        if ((granted == 1) && i_park_ready[q]) begin
          park_valid = 1'b0;
          park_ready = 1'b0;
        end

        head_valid = popped ? i_next_valid[q] : i_keep_valid[q];
        head_slot  = popped ? i_next_slot[q] : i_keep_slot[q];
        head_sc    = popped ? i_next_sc[q] : i_keep_sc[q];
        head_write = popped ? i_next_write[q] : i_keep_write[q];
        head_hold  = popped ? i_next_hold[q] : i_keep_hold[q];
        head_same  = popped ? i_next_same[q] : i_keep_same[q];

        // While the park is full the head may go only as a read of another line
        if (park_ready) begin
          pres_valid[q][granted] = 1'b1;
          pres_slot[q][granted]  = i_park_keep_slot[q];
          pres_sc[q][granted]    = i_park_keep_sc[q];
          pres_write[q][granted] = 1'b1;
        end else begin
          pres_valid[q][granted] = head_valid && !head_hold &&
              !(park_valid && (head_write || head_same));
          pres_slot[q][granted] = head_slot;
          pres_sc[q][granted] = head_sc;
          pres_write[q][granted] = head_write;
        end
      end
    end
  end

  // ---- Queue requests ----
  logic [REQUESTERS-1:0]              valid_nxt;
  logic [REQUESTERS-1:0][   SC_W-1:0] sc_nxt;
  logic [REQUESTERS-1:0][LEVEL_W-1:0] level_nxt;
  logic [REQUESTERS-1:0]              write_nxt;
  logic [REQUESTERS-1:0]              pool_write_nxt;
  logic [REQUESTERS-1:0][ LANE_W-1:0] lane_nxt;
  logic [    QUEUES-1:0][ SLOT_W-1:0] slot_nxt;
  logic [    QUEUES-1:0]              sel_valid;
  logic [    QUEUES-1:0]              sel_write;

  for (genvar q = 0; q < QUEUES; q++) begin : g_select
    assign sel_valid[q]      = pres_valid[q][taken[q]];
    assign sel_write[q]      = pres_write[q][taken[q]];
    assign sc_nxt[q]         = pres_sc[q][taken[q]];
    assign slot_nxt[q]       = pres_slot[q][taken[q]];
    assign write_nxt[q]      = sel_write[q];
    assign pool_write_nxt[q] = sel_write[q];

    if (SWITCHED) begin : g_switched
      assign lane_nxt[q] = LANE_W'(slot_nxt[q][SLOT_W-1]);
    end else begin : g_direct
      assign lane_nxt[q] = LANE_W'(q >> 1);
    end
  end

  // Queue q belongs to host q/2, and odd queues hold the latency class
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int HOST = q / 2;
    localparam bit LAT = (q % 2) == 1;

    logic room;
    logic limit_ok;
    logic sibling_read;
    logic tokens_ok;

    assign sibling_read = sel_valid[q^1] && !sel_write[q^1];

    always_comb begin
      if (sel_write[q]) begin
        room     = LAT ? i_write_ok_lat[sc_nxt[q]] : i_write_ok_bw[sc_nxt[q]];
        limit_ok = 1'b1;
      end else begin
        room     = LAT ? i_read_ok_lat[sc_nxt[q]] : i_read_ok_bw[sc_nxt[q]];
        limit_ok = (LAT || !sibling_read) ? i_below_one[HOST] : i_below_two[HOST];
      end
    end

    assign tokens_ok    = LAT || profile_nxt[HOST] || !i_cap_mode[HOST];
    assign valid_nxt[q] = sel_valid[q] && room && limit_ok && tokens_ok;
    assign level_nxt[q] = LAT ? LEVEL_LAT : profile_nxt[HOST] ? LEVEL_IN : LEVEL_OUT;
  end

  // ---- Queue asks of the next cycle ----
  // The one-hot ask of a queue is formed for each outcome of its own grant
  // and its sibling's before the grants are known, and the grants select.
  // Room and read limit come from the grants too and are applied last, per
  // subchannel, so no late subchannel index remains. Option 1 is granted.
  logic [REQUESTERS-1:0][SUBCHANNELS-1:0] ask_nxt;

  for (genvar q = 0; q < QUEUES; q++) begin : g_ask
    localparam int HOST = q / 2;
    localparam bit LAT = (q % 2) == 1;

    logic [            1:0]                                   option_valid;
    logic [            1:0]                                   option_write;
    logic [            1:0][       SC_W-1:0]                  option_sc;
    logic [            1:0]                                   sibling_read;
    logic [            1:0][SUBCHANNELS-1:0]                  option_write_ask;
    logic [            1:0][            1:0][SUBCHANNELS-1:0] option_one_ask;
    logic [            1:0][            1:0][SUBCHANNELS-1:0] option_two_ask;
    logic [SUBCHANNELS-1:0]                                   write_ask;
    logic [SUBCHANNELS-1:0]                                   one_ask;
    logic [SUBCHANNELS-1:0]                                   two_ask;
    logic [SUBCHANNELS-1:0]                                   write_room;
    logic [SUBCHANNELS-1:0]                                   read_room;

    always_comb begin
      for (int option = 0; option < 2; option++) begin
        logic own_taken;
        logic sibling_taken;
        logic tokens;

        own_taken = (option == 1) || i_bypass_pop[q];
        sibling_taken = (option == 1) || i_bypass_pop[q^1];
        tokens = LAT || !i_cap_mode[HOST] ||
            ((option == 1) ? profile_spent[HOST] : profile_idle[HOST]);

        option_valid[option] = pres_valid[q][own_taken] && tokens && !i_bypass;
        option_write[option] = pres_write[q][own_taken];
        option_sc[option] = pres_sc[q][own_taken];
        sibling_read[option] = pres_valid[q^1][sibling_taken] && !pres_write[q^1][sibling_taken];
      end

      for (int option = 0; option < 2; option++) begin
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          logic here;

          here = option_valid[option] && (int'(option_sc[option]) == sc);
          option_write_ask[option][sc] = here && option_write[option];
          for (int sibling = 0; sibling < 2; sibling++) begin
            option_one_ask[option][sibling][sc] = here && !option_write[option] &&
                (LAT || !sibling_read[sibling]);
            option_two_ask[option][sibling][sc] = here && !option_write[option] &&
                !LAT && sibling_read[sibling];
          end
        end
      end
    end

    assign write_ask = option_write_ask[i_granted[q]];
    assign one_ask = option_one_ask[i_granted[q]][i_granted[q^1]];
    assign two_ask = option_two_ask[i_granted[q]][i_granted[q^1]];

    assign write_room = LAT ? i_write_ok_lat : i_write_ok_bw;
    assign read_room = LAT ? i_read_ok_lat : i_read_ok_bw;

    for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc
      assign ask_nxt[q][sc] = (write_ask[sc] && write_room[sc]) ||
          (read_room[sc] && ((one_ask[sc] && i_below_one[HOST]) ||
                             (two_ask[sc] && i_below_two[HOST])));
    end
  end

  // ---- Background queues ----
  localparam int CLEAR_W = $bits(epm_dec_req_t) + 1;
  localparam int SCRUB_W = $bits(epm_dec_req_t) + LINE_BITS;

  logic               clear_push;
  logic               clear_full;
  logic [CLEAR_W-1:0] clear_head;
  logic               clear_head_demand;
  logic               clear_keep_valid;
  logic [CLEAR_W-1:0] clear_keep;
  logic               clear_next_valid;
  logic [CLEAR_W-1:0] clear_next;
  logic [        2:0] clear_demands_r;
  logic               scrub_push;
  logic               scrub_full;
  logic [SCRUB_W-1:0] scrub_head;
  logic               scrub_keep_valid;
  logic [SCRUB_W-1:0] scrub_keep;
  logic               scrub_next_valid;
  logic [SCRUB_W-1:0] scrub_next;

  assign o_clr_ready   = !clear_full;
  assign clear_push    = i_clr_valid && !clear_full;
  assign o_scrub_ready = !scrub_full;
  assign scrub_push    = i_scrub_valid && !scrub_full;

  epm_qos_queue #(
      .WIDTH(CLEAR_W),
      .DEPTH(4)
  ) u_clear_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (clear_push),
      .i_data      ({i_clr_demand, i_clr_req}),
      .o_full      (clear_full),
      .i_pop       (taken[CLEAR_REQ]),
      .o_empty     (o_clear_empty),
      .o_data      (clear_head),
      .o_keep_valid(clear_keep_valid),
      .o_keep_data (clear_keep),
      .o_next_valid(clear_next_valid),
      .o_next_data (clear_next)
  );

  assign {clear_head_demand, o_clear_req} = clear_head;

  epm_qos_queue #(
      .WIDTH(SCRUB_W),
      .DEPTH(2)
  ) u_scrub_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (scrub_push),
      .i_data      ({i_scrub_req, i_scrub_data}),
      .o_full      (scrub_full),
      .i_pop       (i_scrub_pop),
      .o_empty     (o_scrub_empty),
      .o_data      (scrub_head),
      .o_keep_valid(scrub_keep_valid),
      .o_keep_data (scrub_keep),
      .o_next_valid(scrub_next_valid),
      .o_next_data (scrub_next)
  );

  assign {o_scrub_req, o_scrub_data} = scrub_head;

  // ---- Demand count ----
  // Demand entries behind the head lift the whole queue
  logic [2:0] demands_keep;
  logic [2:0] demands_nxt;

  assign demands_keep = clear_demands_r + 3'(clear_push && i_clr_demand);
  assign demands_nxt  = demands_keep - 3'(taken[CLEAR_REQ] && clear_head_demand);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_demands_r <= '0;
    end else begin
      clear_demands_r <= demands_nxt;
    end
  end

  // ---- Minimum rates ----
  logic [1:0][RATE_ACC_W-1:0] rate_acc_r;
  logic [1:0][RATE_ACC_W-1:0] rate_acc_nxt;
  logic [1:0]                 behind_nxt;
  logic [1:0]                 rate_granted;
  logic [1:0]                 rate_waiting;
  logic [1:0][          15:0] min_rate;

  assign min_rate     = {i_scrub_min_rate, i_clear_min_rate};
  assign rate_waiting = {!o_scrub_empty, !o_clear_empty};
  assign rate_granted = {taken[SCRUB_REQ], taken[CLEAR_REQ]};

  for (genvar source = 0; source < 2; source++) begin : g_rate
    logic [  RATE_ACC_W:0] gained;
    logic [  RATE_ACC_W:0] paid;
    logic [RATE_ACC_W-1:0] acc_kept;
    logic [RATE_ACC_W-1:0] acc_paid;

    assign gained = {1'b0, rate_acc_r[source]} +
        (rate_waiting[source] ? (RATE_ACC_W + 1)'(min_rate[source]) : '0);
    assign paid = gained - (RATE_ACC_W + 1)'(RATE_GRANT);
    assign acc_kept = (gained >= (RATE_ACC_W + 1)'(RATE_CAP)) ? RATE_CAP : gained[RATE_ACC_W-1:0];
    assign acc_paid = paid[RATE_ACC_W] ? '0 :
        (paid >= (RATE_ACC_W + 1)'(RATE_CAP)) ? RATE_CAP : paid[RATE_ACC_W-1:0];

    assign rate_acc_nxt[source] = rate_granted[source] ? acc_paid : acc_kept;
    assign behind_nxt[source] = (rate_acc_nxt[source] >= RATE_GRANT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rate_acc_r[source] <= '0;
      end else begin
        rate_acc_r[source] <= rate_acc_nxt[source];
      end
    end
  end

  // ---- Background requests ----
  // A scrub entry leaves its queue at stage B, so only one is in flight
  // Only the subchannel and direction of the next heads are needed
  /* verilator lint_off UNUSEDSIGNAL */
  epm_dec_req_t clear_nxt_req;
  epm_dec_req_t scrub_nxt_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         clear_nxt_valid;
  logic         scrub_nxt_valid;
  logic         scrub_busy_nxt;
  logic         clear_lifted;
  logic         unused_clear_demand;
  epm_line_t    unused_scrub_data;

  assign {unused_clear_demand, clear_nxt_req} = taken[CLEAR_REQ] ? clear_next : clear_keep;
  assign clear_nxt_valid = taken[CLEAR_REQ] ? clear_next_valid : clear_keep_valid;
  assign {scrub_nxt_req, unused_scrub_data} = i_scrub_pop ? scrub_next : scrub_keep;
  assign scrub_nxt_valid = i_scrub_pop ? scrub_next_valid : scrub_keep_valid;
  assign scrub_busy_nxt = taken[SCRUB_REQ] || i_scrub_fetch;
  assign clear_lifted = (demands_nxt != '0) || i_clr_demand_busy;

  always_comb begin
    sc_nxt[CLEAR_REQ]         = clear_nxt_req.sc;
    write_nxt[CLEAR_REQ]      = 1'b1;
    pool_write_nxt[CLEAR_REQ] = 1'b0;
    lane_nxt[CLEAR_REQ]       = '0;
    if (clear_lifted) begin
      valid_nxt[CLEAR_REQ] = clear_nxt_valid && i_write_ok_bw[clear_nxt_req.sc];
      level_nxt[CLEAR_REQ] = LEVEL_DEMAND;
    end else if (behind_nxt[0]) begin
      valid_nxt[CLEAR_REQ] = clear_nxt_valid && i_write_ok_bw[clear_nxt_req.sc];
      level_nxt[CLEAR_REQ] = LEVEL_RAISED;
    end else begin
      valid_nxt[CLEAR_REQ] = clear_nxt_valid && i_clear_idle_ok[clear_nxt_req.sc];
      level_nxt[CLEAR_REQ] = LEVEL_CLEAR;
    end

    sc_nxt[SCRUB_REQ] = scrub_nxt_req.sc;
    write_nxt[SCRUB_REQ] = scrub_nxt_req.is_write;
    pool_write_nxt[SCRUB_REQ] = 1'b0;
    lane_nxt[SCRUB_REQ] = '0;
    valid_nxt[SCRUB_REQ] = scrub_nxt_valid && !scrub_busy_nxt &&
        (scrub_nxt_req.is_write ? i_write_ok_bw[scrub_nxt_req.sc] :
                                  i_read_ok_bw[scrub_nxt_req.sc]);
    level_nxt[SCRUB_REQ] = behind_nxt[1] ? LEVEL_RAISED : LEVEL_SCRUB;
  end

  // ---- Vector registers ----
  // A bypass is not yet in the room and limit registers of the next cycle,
  // so every request sits that cycle out.
  logic [REQUESTERS-1:0] valid_kept;

  assign valid_kept = i_bypass ? '0 : valid_nxt;

  for (genvar r = QUEUES; r < REQUESTERS; r++) begin : g_background_ask
    for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc
      assign ask_nxt[r][sc] = valid_kept[r] && (int'(sc_nxt[r]) == sc);
    end
  end

  // The subchannel and rank are also kept one-hot, with the valid bit folded
  // into the subchannel, so the arbiter starts from plain AND terms.
  logic [REQUESTERS-1:0][SUBCHANNELS-1:0] ask_r;
  logic [REQUESTERS-1:0][     LEVELS-1:0] rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ask_r <= '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        rank_r[r] <= LEVELS'(1);
      end
    end else begin
      ask_r <= ask_nxt;
      for (int r = 0; r < REQUESTERS; r++) begin
        for (int level = 0; level < LEVELS; level++) begin
          rank_r[r][level] <= (int'(level_nxt[r]) == level);
        end
      end
    end
  end

  assign o_ask  = ask_r;
  assign o_rank = rank_r;

  logic [REQUESTERS-1:0]              valid_r;
  logic [REQUESTERS-1:0][   SC_W-1:0] sc_r;
  logic [REQUESTERS-1:0][LEVEL_W-1:0] level_r;
  logic [REQUESTERS-1:0]              write_r;
  logic [REQUESTERS-1:0]              pool_write_r;
  logic [REQUESTERS-1:0][ LANE_W-1:0] lane_r;
  logic [    QUEUES-1:0][ SLOT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      sc_r         <= '0;
      level_r      <= '0;
      write_r      <= '0;
      pool_write_r <= '0;
      lane_r       <= '0;
      slot_r       <= '0;
    end else begin
      valid_r      <= valid_kept;
      sc_r         <= sc_nxt;
      level_r      <= level_nxt;
      write_r      <= write_nxt;
      pool_write_r <= pool_write_nxt;
      lane_r       <= lane_nxt;
      slot_r       <= slot_nxt;
    end
  end

  // ---- Clear head on idle capacity ----
  // Kept apart from the rank flops, which feed the arbiter
  logic clear_idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_idle_r <= 1'b0;
    end else begin
      clear_idle_r <= !clear_lifted && !behind_nxt[0];
    end
  end

  assign o_clear_idle = clear_idle_r;

  assign o_valid      = valid_r;
  assign o_sc         = sc_r;
  assign o_write      = write_r;
  assign o_pool_write = pool_write_r;
  assign o_lane       = lane_r;
  assign o_slot       = slot_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  // The selected outcomes must equal the vectors formed after the grants
  for (genvar host = 0; host < NHOSTS; host++) begin : g_profile_checks
    a_profile_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      profile_nxt[host] == (((i_granted[2*host] && i_in_profile[host]) || i_spend_late[host]) ?
        i_profile_two[host] : i_profile_one[host]))
    else $error("epm_qos_request: selected profile of host %0d differs", host);
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_ask_checks
    a_ask_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ask_nxt[r] == (valid_kept[r] ? (SUBCHANNELS)'(1) << sc_nxt[r] : '0))
    else $error("epm_qos_request: selected ask of requester %0d differs", r);
  end

  a_clear_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_granted[CLEAR_REQ] |-> valid_r[CLEAR_REQ])
  else $error("epm_qos_request: clear granted without a request");

  a_scrub_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_granted[SCRUB_REQ] |-> !i_scrub_fetch && !i_scrub_pop)
  else $error("epm_qos_request: second scrub entry granted while one is in flight");

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_vector_checks
    a_ask_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ask_r[r] == (valid_r[r] ? (SUBCHANNELS)'(1) << sc_r[r] : '0) &&
        rank_r[r] == (LEVELS)'(1) << level_r[r])
    else $error("epm_qos_request: one-hot vector of requester %0d differs", r);
  end

  a_clear_idle_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_idle_r == rank_r[CLEAR_REQ][LEVEL_CLEAR])
  else $error("epm_qos_request: idle-capacity flag differs from the clear rank");

  a_demands_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_demands_r <= 3'd4)
  else $error("epm_qos_request: more demand entries than the clear queue holds");
`endif

endmodule
