// ============================================================================
// epm_qos_pool.sv  Ingress pool of one port with host queues
// ============================================================================

module epm_qos_pool
  import epm_pkg::*;
#(
    parameter  int LANES       = 1,
    parameter  int HOSTS       = 1,
    parameter  int BANK_SLOTS  = 32,
    localparam int POOL_SLOTS  = LANES * BANK_SLOTS,
    localparam int SLOT_W      = $clog2(POOL_SLOTS),
    localparam int BANK_SLOT_W = $clog2(BANK_SLOTS),
    localparam int QUEUES      = 2 * HOSTS,
    localparam int COUNT_W     = $clog2(POOL_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Arrivals, one per lane
    input logic         [LANES-1:0] i_req_valid,
    input epm_dec_req_t [LANES-1:0] i_req,
    input epm_line_t    [LANES-1:0] i_req_data,
    input logic         [LANES-1:0] i_bypass,

    // Headers of a released extent marked stale
    input logic           i_stale_mark,
    input epm_extent_id_t i_stale_extent,

    // Queue heads
    output logic [QUEUES-1:0]              o_head_valid,
    output logic [QUEUES-1:0][ SLOT_W-1:0] o_head_slot,
    output logic [QUEUES-1:0][   SC_W-1:0] o_head_sc,
    output logic [QUEUES-1:0]              o_head_write,
    output logic [QUEUES-1:0]              o_head_hold,
    output logic [QUEUES-1:0]              o_head_same,
    output logic [QUEUES-1:0][COUNT_W-1:0] o_count,

    // Heads of the next cycle, kept or popped
    output logic [QUEUES-1:0]             o_keep_valid,
    output logic [QUEUES-1:0][SLOT_W-1:0] o_keep_slot,
    output logic [QUEUES-1:0][  SC_W-1:0] o_keep_sc,
    output logic [QUEUES-1:0]             o_keep_write,
    output logic [QUEUES-1:0]             o_keep_hold,
    output logic [QUEUES-1:0]             o_keep_same,
    output logic [QUEUES-1:0]             o_next_valid,
    output logic [QUEUES-1:0][SLOT_W-1:0] o_next_slot,
    output logic [QUEUES-1:0][  SC_W-1:0] o_next_sc,
    output logic [QUEUES-1:0]             o_next_write,
    output logic [QUEUES-1:0]             o_next_hold,
    output logic [QUEUES-1:0]             o_next_same,
    output logic                          o_empty,
    input  logic [QUEUES-1:0]             i_pop,
    output logic [QUEUES-1:0]             o_bypass_pop,

    // Slot headers and release
    output epm_dec_req_t [POOL_SLOTS-1:0]             o_header,
    input  logic         [           1:0]             i_release_valid,
    input  logic         [           1:0][SLOT_W-1:0] i_release_slot,

    // Write data reads, one per bank
    input  logic      [LANES-1:0]                  i_rd_en,
    input  logic      [LANES-1:0][BANK_SLOT_W-1:0] i_rd_index,
    output epm_line_t [LANES-1:0]                  o_rd_data
);

  localparam int QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SC_W-1:0]   sc;
    logic              write;
    logic              hold;
    logic              same;
  } epm_qos_head_t;

  // ---- Slot numbering ----
  // The pool holds BANK_SLOTS messages, whichever lanes they arrive on. Each
  // lane has its own data bank of BANK_SLOTS lines and writes only that bank,
  // so a slot number is {arrival lane, entry} and one entry is live in at most
  // one bank. Headers and links are kept per entry.

  // ---- Free entries ----
  // Lane 0 takes the lowest free entry and lane 1 the highest, so two arrivals
  // in one cycle never meet while the credits keep the pool from overflowing.
  logic [BANK_SLOTS-1:0]                  free_r;
  logic [BANK_SLOTS-1:0]                  free_nxt;
  logic [BANK_SLOTS-1:0]                  free_reversed;
  logic [     LANES-1:0][BANK_SLOT_W-1:0] arrive_index;
  logic [     LANES-1:0]                  arrive_found;

  for (genvar entry = 0; entry < BANK_SLOTS; entry++) begin : g_reverse
    assign free_reversed[entry] = free_r[BANK_SLOTS-1-entry];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pick
    logic [ BANK_SLOTS-1:0] unused_free_grant;
    logic [BANK_SLOT_W-1:0] pick_index;

    epm_pick_first #(
        .N(BANK_SLOTS)
    ) u_free_pick (
        .i_req  ((lane == 0) ? free_r : free_reversed),
        .o_grant(unused_free_grant),
        .o_index(pick_index),
        .o_valid(arrive_found[lane])
    );

    assign arrive_index[lane] = (lane == 0) ? pick_index :
        BANK_SLOT_W'(BANK_SLOTS - 1) - pick_index;
  end

  // ---- Arrivals ----
  // Every arrival takes its entry, header and data line and joins its queue in
  // its own cycle, whether or not it bypasses, so nothing here waits for the
  // bypass decision. A bypassed read leaves its queue and frees its entry in
  // the next cycle, from the registers below.
  logic          [LANES-1:0]              take;
  logic          [LANES-1:0][ SLOT_W-1:0] take_slot;
  logic          [LANES-1:0][QUEUE_W-1:0] take_queue;
  epm_qos_head_t [LANES-1:0]              take_head;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_take
    assign take[lane] = i_req_valid[lane] && !i_flush;
    assign take_slot[lane] = SLOT_W'(lane * BANK_SLOTS) | SLOT_W'(arrive_index[lane]);
    assign take_head[lane].valid = 1'b1;
    assign take_head[lane].slot = take_slot[lane];
    assign take_head[lane].sc = i_req[lane].sc;
    assign take_head[lane].write = i_req[lane].is_write;
    assign take_head[lane].hold = i_req[lane].is_write && i_req[lane].uncleared &&
        (i_req[lane].source == SRC_HOST);
    assign take_head[lane].same = i_req[lane].same_line;

    if (HOSTS > 1) begin : g_many_hosts
      assign take_queue[lane] = {i_req[lane].host, i_req[lane].cls};
    end else begin : g_one_host
      assign take_queue[lane] = i_req[lane].cls;
    end
  end

  // ---- Bypassed reads ----
  logic [ LANES-1:0]              bypassed_r;
  logic [ LANES-1:0][ SLOT_W-1:0] bypass_slot_r;
  logic [ LANES-1:0][QUEUE_W-1:0] bypass_queue_r;
  logic [QUEUES-1:0]              bypass_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypassed_r     <= '0;
      bypass_slot_r  <= '0;
      bypass_queue_r <= '0;
    end else begin
      bypassed_r     <= take & i_bypass;
      bypass_slot_r  <= take_slot;
      bypass_queue_r <= take_queue;
    end
  end

  // The unit was idle when the read bypassed, so it is the head of its queue
  always_comb begin
    bypass_pop = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bypassed_r[lane]) begin
        bypass_pop[bypass_queue_r[lane]] = 1'b1;
      end
    end
  end

  assign o_bypass_pop = bypass_pop;

  // ---- Free list update ----
  function automatic logic [BANK_SLOT_W-1:0] entry_of(logic [SLOT_W-1:0] slot);
    logic unused_bits;
    unused_bits = ^slot;
    return slot[BANK_SLOT_W-1:0];
  endfunction

  always_comb begin
    free_nxt = free_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (take[lane]) begin
        free_nxt[arrive_index[lane]] = 1'b0;
      end
      if (bypassed_r[lane]) begin
        free_nxt[entry_of(bypass_slot_r[lane])] = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (i_release_valid[k]) begin
        free_nxt[entry_of(i_release_slot[k])] = 1'b1;
      end
    end
    if (i_flush) begin
      free_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // ---- Slot headers ----
  epm_dec_req_t header_r[BANK_SLOTS];

  // An arrival brings its own stale bit, so only older headers are marked.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < BANK_SLOTS; entry++) begin
      if (i_stale_mark && (header_r[entry].extent == i_stale_extent)) begin
        header_r[entry].stale <= 1'b1;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (take[lane]) begin
        header_r[arrive_index[lane]] <= i_req[lane];
      end
    end
  end

  for (genvar slot = 0; slot < POOL_SLOTS; slot++) begin : g_header
    assign o_header[slot] = header_r[slot%BANK_SLOTS];
  end

  // ---- Links ----
  // Each entry holds the summary of the slot queued behind it, so a pop loads
  // the next head summary without a second lookup.
  epm_qos_head_t                           link_r     [BANK_SLOTS];
  logic          [ LANES-1:0]              link_we;
  logic          [ LANES-1:0][ SLOT_W-1:0] link_addr;
  epm_qos_head_t [QUEUES-1:0]              head_r;
  logic          [QUEUES-1:0][ SLOT_W-1:0] tail_r;
  logic          [QUEUES-1:0][COUNT_W-1:0] count_r;
  logic          [QUEUES-1:0]              occupied_r;
  logic          [QUEUES-1:0]              several_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      link_we[lane]   = take[lane] && occupied_r[take_queue[lane]];
      link_addr[lane] = tail_r[take_queue[lane]];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (take[earlier] && (take_queue[earlier] == take_queue[lane])) begin
          link_we[lane]   = 1'b1;
          link_addr[lane] = take_slot[earlier];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (link_we[lane]) begin
        link_r[entry_of(link_addr[lane])] <= take_head[lane];
      end
    end
  end

  // ---- Queues ----
  // Both possible heads of the next cycle are formed here, so that admission
  // only selects one with its grant. Whether a queue holds one entry or more
  // is kept in flags, so no count add lies on the way to the request vectors.
  epm_qos_head_t [QUEUES-1:0]              keep;
  epm_qos_head_t [QUEUES-1:0]              next;
  epm_qos_head_t [QUEUES-1:0]              head_nxt;
  logic          [QUEUES-1:0][ SLOT_W-1:0] tail_nxt;
  logic          [QUEUES-1:0][COUNT_W-1:0] count_keep;
  logic          [QUEUES-1:0][COUNT_W-1:0] count_next;
  logic          [QUEUES-1:0][COUNT_W-1:0] count_nxt;
  logic          [QUEUES-1:0]              occupied_nxt;
  logic          [QUEUES-1:0]              several_nxt;
  logic          [QUEUES-1:0]              pop;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic                first_found;
      epm_qos_head_t       first;
      logic          [1:0] pushes;

      first_found = 1'b0;
      first       = '0;
      pushes      = '0;
      tail_nxt[q] = tail_r[q];

      for (int lane = 0; lane < LANES; lane++) begin
        if (take[lane] && (int'(take_queue[lane]) == q)) begin
          if (!first_found) begin
            first_found = 1'b1;
            first       = take_head[lane];
          end
          tail_nxt[q] = take_slot[lane];
          pushes      = pushes + 2'd1;
        end
      end

      count_keep[q]   = count_r[q] + COUNT_W'(pushes);
      count_next[q]   = count_keep[q] - COUNT_W'(1);

      keep[q]         = occupied_r[q] ? head_r[q] : first;
      next[q]         = several_r[q] ? link_r[entry_of(head_r[q].slot)] : first;
      keep[q].valid   = !i_flush && (occupied_r[q] || first_found);
      next[q].valid   = !i_flush && occupied_r[q] && (several_r[q] || first_found);

      pop[q]          = (i_pop[q] || bypass_pop[q]) && occupied_r[q];
      head_nxt[q]     = pop[q] ? next[q] : keep[q];
      count_nxt[q]    = pop[q] ? count_next[q] : count_keep[q];
      occupied_nxt[q] = pop[q] ? (count_keep[q] > COUNT_W'(1)) : (count_keep[q] != '0);
      several_nxt[q]  = pop[q] ? (count_keep[q] > COUNT_W'(2)) : (count_keep[q] > COUNT_W'(1));
      if (i_flush) begin
        count_nxt[q]    = '0;
        occupied_nxt[q] = 1'b0;
        several_nxt[q]  = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      occupied_r <= '0;
      several_r  <= '0;
    end else begin
      head_r     <= head_nxt;
      tail_r     <= tail_nxt;
      count_r    <= count_nxt;
      occupied_r <= occupied_nxt;
      several_r  <= several_nxt;
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    assign o_head_valid[q] = occupied_r[q];
    assign o_head_slot[q]  = head_r[q].slot;
    assign o_head_sc[q]    = head_r[q].sc;
    assign o_head_write[q] = head_r[q].write;
    assign o_head_hold[q]  = head_r[q].hold;
    assign o_head_same[q]  = head_r[q].same;
    assign o_keep_valid[q] = keep[q].valid;
    assign o_keep_slot[q]  = keep[q].slot;
    assign o_keep_sc[q]    = keep[q].sc;
    assign o_keep_write[q] = keep[q].write;
    assign o_keep_hold[q]  = keep[q].hold;
    assign o_keep_same[q]  = keep[q].same;
    assign o_next_valid[q] = next[q].valid;
    assign o_next_slot[q]  = next[q].slot;
    assign o_next_sc[q]    = next[q].sc;
    assign o_next_write[q] = next[q].write;
    assign o_next_hold[q]  = next[q].hold;
    assign o_next_same[q]  = next[q].same;
  end

  // A bypassed read is never counted by the load hint
  for (genvar q = 0; q < QUEUES; q++) begin : g_count
    assign o_count[q] = count_r[q] - COUNT_W'(bypass_pop[q]);
  end

  assign o_empty = (occupied_r == '0);

  // ---- Write data ----
  for (genvar lane = 0; lane < LANES; lane++) begin : g_data
    epm_ram_1r1w #(
        .WIDTH(LINE_BITS),
        .DEPTH(BANK_SLOTS)
    ) u_data (
        .i_clk    (i_clk),
        .i_wr_en  (take[lane]),
        .i_wr_addr(arrive_index[lane]),
        .i_wr_data(i_req_data[lane]),
        .i_rd_en  (i_rd_en[lane]),
        .i_rd_addr(i_rd_index[lane]),
        .o_rd_data(o_rd_data[lane])
    );
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic [$clog2(POOL_SLOTS+1)+QUEUE_W:0] queued_total;
  logic [      $clog2(POOL_SLOTS+1)-1:0] used_slots;

  always_comb begin
    queued_total = '0;
    for (int q = 0; q < QUEUES; q++) begin
      queued_total = queued_total + $bits(queued_total)'(count_r[q]);
    end
    used_slots = $bits(used_slots)'(BANK_SLOTS - $countones(free_r));
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_slot_available :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[lane] |-> arrive_found[lane])
    else $error("epm_qos_pool: arrival on lane %0d with the pool full", lane);

    a_bypass_entry_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bypassed_r[lane] |-> !free_r[entry_of(
        bypass_slot_r[lane]
    )])
    else $error("epm_qos_pool: bypassed entry of lane %0d already free", lane);

    a_bypass_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypassed_r[lane] && !i_flush |-> occupied_r[bypass_queue_r[lane]] &&
        head_r[bypass_queue_r[lane]].slot == bypass_slot_r[lane] && !i_pop[bypass_queue_r[lane]])
    else $error("epm_qos_pool: bypassed read of lane %0d is not alone at its queue head", lane);
  end

  if (LANES > 1) begin : g_pair_checks
    a_arrivals_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &take |-> arrive_index[0] != arrive_index[1])
    else $error("epm_qos_pool: two arrivals for the last free entry, credits exceed the pool");
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_checks
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[q] |-> count_r[q] != '0)
    else $error("epm_qos_pool: pop of empty queue %0d", q);

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[q]) <= BANK_SLOTS)
    else $error("epm_qos_pool: queue %0d count beyond the pool", q);

    a_count_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occupied_r[q] == (count_r[q] != '0) && several_r[q] == (count_r[q] > COUNT_W'(1)))
    else $error("epm_qos_pool: queue %0d occupancy flags differ from its count", q);
  end

  for (genvar k = 0; k < 2; k++) begin : g_release_checks
    a_release_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid[k] |->
      !free_r[entry_of(
        i_release_slot[k]
    )])
    else $error("epm_qos_pool: release of a free slot");
  end

  a_release_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &i_release_valid |-> entry_of(
      i_release_slot[0]
  ) != entry_of(
      i_release_slot[1]
  ))
  else $error("epm_qos_pool: one slot released twice in a cycle");

  a_queued_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queued_total) <= int'(used_slots))
  else $error("epm_qos_pool: more queued entries than used slots");
`endif

endmodule
