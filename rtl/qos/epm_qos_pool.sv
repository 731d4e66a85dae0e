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
    output logic [QUEUES-1:0][COUNT_W-1:0] o_count,
    output logic                           o_empty,
    input  logic [QUEUES-1:0]              i_pop,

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
  logic [LANES-1:0]              arrive;
  logic [LANES-1:0][ SLOT_W-1:0] arrive_slot;
  logic [LANES-1:0][QUEUE_W-1:0] arrive_queue;
  logic [LANES-1:0]              arrive_hold;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_arrive
    assign arrive[lane] = i_req_valid[lane] && !i_bypass[lane] && !i_flush;
    assign arrive_slot[lane] = SLOT_W'(lane * BANK_SLOTS) | SLOT_W'(arrive_index[lane]);
    assign arrive_hold[lane] = i_req[lane].is_write && i_req[lane].uncleared &&
        (i_req[lane].source == SRC_HOST);

    if (HOSTS > 1) begin : g_many_hosts
      assign arrive_queue[lane] = {i_req[lane].host, i_req[lane].cls};
    end else begin : g_one_host
      assign arrive_queue[lane] = i_req[lane].cls;
    end
  end

  // ---- Free list update ----
  function automatic logic [BANK_SLOT_W-1:0] entry_of(logic [SLOT_W-1:0] slot);
    logic unused_bits;
    unused_bits = ^slot;
    return slot[BANK_SLOT_W-1:0];
  endfunction

  always_comb begin
    free_nxt = free_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (arrive[lane]) begin
        free_nxt[arrive_index[lane]] = 1'b0;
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
      if (arrive[lane]) begin
        header_r[arrive_index[lane]] <= i_req[lane];
      end
    end
  end

  for (genvar slot = 0; slot < POOL_SLOTS; slot++) begin : g_header
    assign o_header[slot] = header_r[slot%BANK_SLOTS];
  end

  // ---- Links ----
  // Each entry holds the slot and the head summary of the slot queued behind
  // it, so a pop loads the next head summary without a second lookup.
  logic [SLOT_W-1:0]              link_slot_r  [BANK_SLOTS];
  logic [  SC_W-1:0]              link_sc_r    [BANK_SLOTS];
  logic                           link_write_r [BANK_SLOTS];
  logic                           link_hold_r  [BANK_SLOTS];

  logic [ LANES-1:0]              link_we;
  logic [ LANES-1:0][ SLOT_W-1:0] link_addr;

  logic [QUEUES-1:0][ SLOT_W-1:0] head_slot_r;
  logic [QUEUES-1:0][   SC_W-1:0] head_sc_r;
  logic [QUEUES-1:0]              head_write_r;
  logic [QUEUES-1:0]              head_hold_r;
  logic [QUEUES-1:0][ SLOT_W-1:0] tail_r;
  logic [QUEUES-1:0][COUNT_W-1:0] count_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      link_we[lane]   = arrive[lane] && (count_r[arrive_queue[lane]] != '0);
      link_addr[lane] = tail_r[arrive_queue[lane]];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (arrive[earlier] && (arrive_queue[earlier] == arrive_queue[lane])) begin
          link_we[lane]   = 1'b1;
          link_addr[lane] = arrive_slot[earlier];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (link_we[lane]) begin
        link_slot_r[entry_of(link_addr[lane])]  <= arrive_slot[lane];
        link_sc_r[entry_of(link_addr[lane])]    <= i_req[lane].sc;
        link_write_r[entry_of(link_addr[lane])] <= i_req[lane].is_write;
        link_hold_r[entry_of(link_addr[lane])]  <= arrive_hold[lane];
      end
    end
  end

  // ---- Queues ----
  logic [QUEUES-1:0][ SLOT_W-1:0] head_slot_nxt;
  logic [QUEUES-1:0][   SC_W-1:0] head_sc_nxt;
  logic [QUEUES-1:0]              head_write_nxt;
  logic [QUEUES-1:0]              head_hold_nxt;
  logic [QUEUES-1:0][ SLOT_W-1:0] tail_nxt;
  logic [QUEUES-1:0][COUNT_W-1:0] count_nxt;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic              pop;
      logic              refill;
      logic              first_found;
      logic [SLOT_W-1:0] first_slot;
      logic [  SC_W-1:0] first_sc;
      logic              first_write;
      logic              first_hold;
      logic [       1:0] pushes;

      first_found = 1'b0;
      first_slot  = '0;
      first_sc    = '0;
      first_write = 1'b0;
      first_hold  = 1'b0;
      pushes      = '0;
      tail_nxt[q] = tail_r[q];

      for (int lane = 0; lane < LANES; lane++) begin
        if (arrive[lane] && (int'(arrive_queue[lane]) == q)) begin
          if (!first_found) begin
            first_found = 1'b1;
            first_slot  = arrive_slot[lane];
            first_sc    = i_req[lane].sc;
            first_write = i_req[lane].is_write;
            first_hold  = arrive_hold[lane];
          end
          tail_nxt[q] = arrive_slot[lane];
          pushes      = pushes + 2'd1;
        end
      end

      pop    = i_pop[q] && (count_r[q] != '0);
      refill = (count_r[q] == '0) || ((count_r[q] == COUNT_W'(1)) && pop);

      head_slot_nxt[q]  = head_slot_r[q];
      head_sc_nxt[q]    = head_sc_r[q];
      head_write_nxt[q] = head_write_r[q];
      head_hold_nxt[q]  = head_hold_r[q];

      if (pop && !refill) begin
        head_slot_nxt[q]  = link_slot_r[entry_of(head_slot_r[q])];
        head_sc_nxt[q]    = link_sc_r[entry_of(head_slot_r[q])];
        head_write_nxt[q] = link_write_r[entry_of(head_slot_r[q])];
        head_hold_nxt[q]  = link_hold_r[entry_of(head_slot_r[q])];
      end else if (refill && first_found) begin
        head_slot_nxt[q]  = first_slot;
        head_sc_nxt[q]    = first_sc;
        head_write_nxt[q] = first_write;
        head_hold_nxt[q]  = first_hold;
      end

      count_nxt[q] = count_r[q] - COUNT_W'(pop) + COUNT_W'(pushes);
      if (i_flush) begin
        count_nxt[q] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_slot_r  <= '0;
      head_sc_r    <= '0;
      head_write_r <= '0;
      head_hold_r  <= '0;
      tail_r       <= '0;
      count_r      <= '0;
    end else begin
      head_slot_r  <= head_slot_nxt;
      head_sc_r    <= head_sc_nxt;
      head_write_r <= head_write_nxt;
      head_hold_r  <= head_hold_nxt;
      tail_r       <= tail_nxt;
      count_r      <= count_nxt;
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    assign o_head_valid[q] = (count_r[q] != '0);
  end

  assign o_head_slot  = head_slot_r;
  assign o_head_sc    = head_sc_r;
  assign o_head_write = head_write_r;
  assign o_head_hold  = head_hold_r;
  assign o_count      = count_r;
  assign o_empty      = (o_head_valid == '0);

  // ---- Write data ----
  for (genvar lane = 0; lane < LANES; lane++) begin : g_data
    epm_ram_1r1w #(
        .WIDTH(LINE_BITS),
        .DEPTH(BANK_SLOTS)
    ) u_data (
        .i_clk    (i_clk),
        .i_wr_en  (arrive[lane]),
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive[lane] |-> arrive_found[lane])
    else $error("epm_qos_pool: arrival on lane %0d with the pool full", lane);
  end

  if (LANES > 1) begin : g_pair_checks
    a_arrivals_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &arrive |-> arrive_index[0] != arrive_index[1])
    else $error("epm_qos_pool: two arrivals for the last free entry, credits exceed the pool");
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_checks
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[q] |-> count_r[q] != '0)
    else $error("epm_qos_pool: pop of empty queue %0d", q);

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[q]) <= BANK_SLOTS)
    else $error("epm_qos_pool: queue %0d count beyond the pool", q);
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
