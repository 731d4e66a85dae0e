// ============================================================================
// epm_host_credit.sv  Request and response credit counters
// ============================================================================

module epm_host_credit
  import epm_pkg::*;
#(
    parameter  int LANES        = 1,
    parameter  int HOSTS        = 1,
    parameter  int LANE_BASE    = 0,
    parameter  bit SWITCHED     = 1'b0,
    parameter  int CREDIT_W     = 6,
    parameter  int RSP_CREDIT_W = 9,
    localparam int HOST_W       = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    localparam int KEYS         = 2 * HOSTS,
    localparam int KEY_W        = $clog2(KEYS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_open_start,

    // Allocation, read when the port opens
    input logic [  HOST_ID_W:0]               i_host_count,
    input logic [MAX_HOSTS-1:0][CREDIT_W-1:0] i_credits_lat,
    input logic [MAX_HOSTS-1:0][CREDIT_W-1:0] i_credits_bw,

    // Messages popped with a credit, for the conservation checks
    input logic [LANES-1:0]             i_use_valid,
    input logic [LANES-1:0][HOST_W-1:0] i_use_host,
    input logic [LANES-1:0]             i_use_lat,

    // Credits coming back
    input epm_credit_evt_t [      1:0]             i_credit_evt,
    input logic            [LANES-1:0]             i_error_valid,
    input logic            [LANES-1:0][HOST_W-1:0] i_error_host,
    input logic            [LANES-1:0]             i_error_lat,

    // Credit returns into the crossings
    input  logic        [LANES-1:0] i_return_full,
    output logic        [LANES-1:0] o_return_push,
    output epm_credit_t [LANES-1:0] o_return_data,

    // Response credits from the host and their use
    input  logic [LANES-1:0]             i_rsp_credit_valid,
    input  logic [LANES-1:0][HOST_W-1:0] i_rsp_credit_host,
    input  logic [LANES-1:0]             i_rsp_take_valid,
    input  logic [LANES-1:0][HOST_W-1:0] i_rsp_take_host,
    output logic [LANES-1:0][ HOSTS-1:0] o_rsp_credit_ok,

    // ---- Host clock domain ----
    input  logic                    i_host_clk,
    input  logic                    i_host_rst_n,
    input  logic                    i_host_ready,
    input  logic        [LANES-1:0] i_shown_valid,
    input  epm_credit_t [LANES-1:0] i_shown,
    input  logic        [LANES-1:0] i_msg_valid,
    input  epm_host_t   [LANES-1:0] i_msg_host,
    input  logic        [LANES-1:0] i_msg_lat,
    output logic        [LANES-1:0] o_msg_overrun
);

  localparam int COUNT_W = CREDIT_W + 1;

  // ---- Host index and ID ----
  function automatic logic [HOST_W-1:0] host_index(epm_host_t host);
    logic unused_bits;
    unused_bits = ^host;
    return SWITCHED ? host[HOST_W-1:0] : '0;
  endfunction

  function automatic epm_host_t host_id(logic [HOST_W-1:0] index);
    return SWITCHED ? epm_host_t'(index) : epm_host_t'(LANE_BASE);
  endfunction

  function automatic logic [KEY_W-1:0] key_of(logic [HOST_W-1:0] host, logic lat);
    return KEY_W'({host, lat});
  endfunction

  // ---- Events of this port ----
  logic [1:0]            evt_mine;
  logic [1:0][KEY_W-1:0] evt_key;

  for (genvar k = 0; k < 2; k++) begin : g_evt
    assign evt_mine[k] = i_credit_evt[k].valid && !i_flush &&
        (int'(i_credit_evt[k].lane) >= LANE_BASE) && (int'(i_credit_evt[k].lane) < LANE_BASE + LANES);
    assign evt_key[k] = key_of(host_index(i_credit_evt[k].host), i_credit_evt[k].cls == CLASS_LAT);
  end

  // ---- Lane priority ----
  // Two lanes may draw on one counter in a cycle. The primary lane needs one
  // unit and the other lane two, and the roles swap every cycle so that a
  // counter holding a single unit is still served on both lanes.
  // Each lane's view of the counters is registered with the role it has in the
  // next cycle, so that no multiplexer sits between primary_r and the response
  // pick.
  logic primary_r;
  logic primary_nxt;

  assign primary_nxt = (LANES > 1) ? !primary_r : 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primary_r <= 1'b0;
    end else begin
      primary_r <= primary_nxt;
    end
  end

  // ---- Error returns ----
  // A credit freed by an error response is counted one cycle after the
  // response is taken, to keep the response pick out of the counter updates.
  logic [LANES-1:0]            error_valid_r;
  logic [LANES-1:0][KEY_W-1:0] error_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= '0;
      error_key_r   <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        error_valid_r[l] <= i_error_valid[l] && !i_flush;
        error_key_r[l]   <= key_of(i_error_host[l], i_error_lat[l]);
      end
    end
  end

  // ---- Advertisement ----
  logic [KEYS-1:0][CREDIT_W-1:0] limit_nxt;
  logic [KEYS-1:0][ COUNT_W-1:0] advertise;

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      limit_nxt[key_of(HOST_W'(h), 1'b1)] = i_credits_lat[host_id(HOST_W'(h))];
      limit_nxt[key_of(HOST_W'(h), 1'b0)] = i_credits_bw[host_id(HOST_W'(h))];
    end
    for (int k = 0; k < KEYS; k++) begin
      advertise[k] = COUNT_W'(limit_nxt[k]);
      if (SWITCHED && ((k >> 1) >= int'(i_host_count))) begin
        advertise[k] = '0;
      end
    end
  end

  // ---- Credits to return ----
  localparam int FREED_W = 3;
  localparam int SENT_W = 2;

  logic [ KEYS-1:0][COUNT_W-1:0] pending_r;
  logic [ KEYS-1:0][COUNT_W-1:0] pending_now;
  logic [ KEYS-1:0][FREED_W-1:0] gained;
  logic [ KEYS-1:0][FREED_W-1:0] gained_r;
  logic [ KEYS-1:0][ SENT_W-1:0] sent;
  logic [ KEYS-1:0][ SENT_W-1:0] sent_r;
  logic [LANES-1:0][   KEYS-1:0] return_req_r;
  logic [LANES-1:0][   KEYS-1:0] return_grant;
  logic [LANES-1:0]              return_valid;
  logic [LANES-1:0][  KEY_W-1:0] return_key;

  for (genvar l = 0; l < LANES; l++) begin : g_return
    epm_rr_arb #(
        .N(KEYS)
    ) u_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (return_req_r[l]),
        .i_advance    (o_return_push[l]),
        .o_grant      (return_grant[l]),
        .o_grant_index(return_key[l]),
        .o_grant_valid(return_valid[l])
    );

    assign o_return_push[l]      = return_valid[l] && !i_return_full[l] && !i_flush;
    assign o_return_data[l].host = host_id(return_key[l][KEY_W-1-:HOST_W]);
    assign o_return_data[l].cls  = return_key[l][0] ? CLASS_LAT : CLASS_BW;
  end

  for (genvar k = 0; k < KEYS; k++) begin : g_pending_now
    assign pending_now[k] = pending_r[k] + COUNT_W'(gained_r[k]) - COUNT_W'(sent_r[k]);
  end

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      gained[k] = '0;
      sent[k]   = '0;
      for (int e = 0; e < 2; e++) begin
        if (evt_mine[e] && (evt_key[e] == KEY_W'(k))) begin
          gained[k] = gained[k] + 1'b1;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (error_valid_r[l] && (error_key_r[l] == KEY_W'(k))) begin
          gained[k] = gained[k] + 1'b1;
        end
        if (o_return_push[l] && return_grant[l][k]) begin
          sent[k] = sent[k] + 1'b1;
        end
      end
    end
  end

  // The primary lane asks for every counter that holds a credit, the other
  // lane only for those holding two. A flush that opens the port loads the
  // advertised allocation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      gained_r     <= '0;
      sent_r       <= '0;
      return_req_r <= '0;
    end else if (i_flush) begin
      pending_r <= i_open_start ? advertise : '0;
      gained_r  <= '0;
      sent_r    <= '0;
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < KEYS; k++) begin
          return_req_r[l][k] <= i_open_start &&
              (advertise[k] >= (((LANES == 1) || (primary_nxt == 1'(l))) ? COUNT_W'(1) : COUNT_W'(2)));
        end
      end
    end else begin
      pending_r <= pending_now;
      gained_r  <= gained;
      sent_r    <= sent;
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < KEYS; k++) begin
          logic [COUNT_W:0] need;

          need = ((LANES == 1) || (primary_nxt == 1'(l))) ? (COUNT_W + 1)'(1) : (COUNT_W + 1)'(2);
          unique case (sent[k])
            2'd0:    return_req_r[l][k] <= ({1'b0, pending_now[k]} >= need);
            2'd1:    return_req_r[l][k] <= ({1'b0, pending_now[k]} >= need + 1'b1);
            default: return_req_r[l][k] <= ({1'b0, pending_now[k]} >= need + (COUNT_W + 1)'(2));
          endcase
        end
      end
    end
  end

  // ---- Response credits ----
  // The grants from the host and the takes of the response pick are counted
  // the same way. Each view is registered as three compares, for zero, one
  // and two responses taken in the cycle, and the registered count of those
  // takes selects one in the next cycle, so the response pick ends at that
  // count and not at the compares.
  logic [HOSTS-1:0][RSP_CREDIT_W-1:0]      rsp_credit_r;
  logic [HOSTS-1:0][RSP_CREDIT_W-1:0]      rsp_now;
  logic [HOSTS-1:0][             1:0]      granted;
  logic [HOSTS-1:0][             1:0]      granted_r;
  logic [HOSTS-1:0][             1:0]      taken;
  logic [HOSTS-1:0][             1:0]      taken_r;
  logic [LANES-1:0][       HOSTS-1:0][2:0] rsp_ok_r;
  logic [LANES-1:0][       HOSTS-1:0]      rsp_view;

  for (genvar h = 0; h < HOSTS; h++) begin : g_rsp_now
    assign rsp_now[h] = rsp_credit_r[h] + RSP_CREDIT_W'(granted_r[h]) - RSP_CREDIT_W'(taken_r[h]);
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      granted[h] = '0;
      taken[h]   = '0;
      for (int l = 0; l < LANES; l++) begin
        if (i_rsp_credit_valid[l] && (i_rsp_credit_host[l] == HOST_W'(h))) begin
          granted[h] = granted[h] + 1'b1;
        end
        if (i_rsp_take_valid[l] && (i_rsp_take_host[l] == HOST_W'(h))) begin
          taken[h] = taken[h] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_credit_r <= '0;
      granted_r    <= '0;
      taken_r      <= '0;
      rsp_ok_r     <= '0;
    end else begin
      rsp_credit_r <= rsp_now;
      granted_r    <= granted;
      taken_r      <= taken;
      for (int l = 0; l < LANES; l++) begin
        for (int h = 0; h < HOSTS; h++) begin
          logic [RSP_CREDIT_W:0] need;

          need = ((LANES == 1) || (primary_nxt == 1'(l))) ?
              (RSP_CREDIT_W + 1)'(1) : (RSP_CREDIT_W + 1)'(2);
          rsp_ok_r[l][h][0] <= ({1'b0, rsp_now[h]} >= need);
          rsp_ok_r[l][h][1] <= ({1'b0, rsp_now[h]} >= need + 1'b1);
          rsp_ok_r[l][h][2] <= ({1'b0, rsp_now[h]} >= need + (RSP_CREDIT_W + 1)'(2));
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < HOSTS; h++) begin
        unique case (taken_r[h])
          2'd0:    rsp_view[l][h] = rsp_ok_r[l][h][0];
          2'd1:    rsp_view[l][h] = rsp_ok_r[l][h][1];
          default: rsp_view[l][h] = rsp_ok_r[l][h][2];
        endcase
      end
    end
  end

  assign o_rsp_credit_ok = rsp_view;

  // ---- Credits held by the host ----
  // Credits shown less messages taken with a credit, per host and class. A
  // message is checked in the cycle after it is taken. A credit shown in the
  // message's own cycle had not reached the host when it sent, so shown
  // credits are added a cycle late to match.
  logic [LANES-1:0][  KEY_W-1:0] msg_key;
  logic [LANES-1:0]              msg_spent;
  logic [ KEYS-1:0][COUNT_W-1:0] held_r;
  logic [ KEYS-1:0][COUNT_W-1:0] held_nxt;
  logic [LANES-1:0]              shown_r;
  logic [LANES-1:0][  KEY_W-1:0] shown_key_r;

  for (genvar l = 0; l < LANES; l++) begin : g_msg_key
    assign msg_key[l] = key_of(host_index(i_msg_host[l]), i_msg_lat[l]);
  end

  // Lane 1 sees the credit that lane 0 spends in the same cycle
  always_comb begin
    o_msg_overrun = '0;
    msg_spent     = '0;
    for (int l = 0; l < LANES; l++) begin
      logic [COUNT_W-1:0] ahead;

      ahead = '0;
      for (int j = 0; j < l; j++) begin
        if (msg_spent[j] && (msg_key[j] == msg_key[l])) begin
          ahead = ahead + 1'b1;
        end
      end
      o_msg_overrun[l] = i_msg_valid[l] && (held_r[msg_key[l]] <= ahead);
      msg_spent[l]     = i_msg_valid[l] && !o_msg_overrun[l];
    end
  end

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      logic [1:0] shown_count;
      logic [1:0] spent_count;

      shown_count = '0;
      spent_count = '0;
      for (int l = 0; l < LANES; l++) begin
        if (shown_r[l] && (shown_key_r[l] == KEY_W'(k))) begin
          shown_count = shown_count + 1'b1;
        end
        if (msg_spent[l] && (msg_key[l] == KEY_W'(k))) begin
          spent_count = spent_count + 1'b1;
        end
      end
      held_nxt[k] = held_r[k] + COUNT_W'(shown_count) - COUNT_W'(spent_count);
    end
  end

  always_ff @(posedge i_host_clk) begin
    if (!i_host_rst_n || !i_host_ready) begin
      held_r  <= '0;
      shown_r <= '0;
    end else begin
      held_r  <= held_nxt;
      shown_r <= i_shown_valid;
    end
  end

  always_ff @(posedge i_host_clk) begin
    for (int l = 0; l < LANES; l++) begin
      shown_key_r[l] <= key_of(host_index(i_shown[l].host), i_shown[l].cls == CLASS_LAT);
    end
  end

  // ---- Inputs not used by every build ----
  logic unused_inputs;

  assign unused_inputs = ^{i_host_count, i_credits_lat, i_credits_bw};

  // ---- Assertions ----
`ifndef SYNTHESIS
  // ---- Allocation and credits in use ----
  // The allocation read at the open and the credits of popped messages that
  // have not been freed are kept for the checks alone. Uses and frees are
  // registered for a cycle, as the credits to return are.
  localparam int USED_W = 2;

  logic [ KEYS-1:0][CREDIT_W-1:0] limit_r;
  logic [LANES-1:0][   KEY_W-1:0] use_key;
  logic [ KEYS-1:0][ COUNT_W-1:0] in_use_r;
  logic [ KEYS-1:0][ COUNT_W-1:0] in_use_now;
  logic [ KEYS-1:0][  USED_W-1:0] used;
  logic [ KEYS-1:0][  USED_W-1:0] used_r;
  logic [ KEYS-1:0][ FREED_W-1:0] freed;
  logic [ KEYS-1:0][ FREED_W-1:0] freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else if (i_open_start) begin
      limit_r <= limit_nxt;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_use_key
    assign use_key[l] = key_of(i_use_host[l], i_use_lat[l]);
  end

  for (genvar k = 0; k < KEYS; k++) begin : g_in_use_now
    assign in_use_now[k] = in_use_r[k] + COUNT_W'(used_r[k]) - COUNT_W'(freed_r[k]);
  end

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      used[k]  = '0;
      freed[k] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (i_use_valid[l] && (use_key[l] == KEY_W'(k))) begin
          used[k] = used[k] + 1'b1;
        end
        if (error_valid_r[l] && (error_key_r[l] == KEY_W'(k))) begin
          freed[k] = freed[k] + 1'b1;
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (evt_mine[e] && (evt_key[e] == KEY_W'(k))) begin
          freed[k] = freed[k] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_use_r <= '0;
      used_r   <= '0;
      freed_r  <= '0;
    end else begin
      in_use_r <= in_use_now;
      used_r   <= used;
      freed_r  <= freed;
    end
  end

  for (genvar k = 0; k < KEYS; k++) begin : g_key_checks
    a_in_use_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      in_use_now[k] <= COUNT_W'(limit_r[k]))
    else $error("epm_host_credit: credits in use beyond the allocation, or a return without a use");

    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      pending_now[k] <= COUNT_W'(limit_r[k]))
    else $error("epm_host_credit: more credits to return than allocated");
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_rsp_checks
    a_rsp_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(rsp_now[h]) <= (1 << RSP_CREDIT_W) - 1 - LANES)
    else $error("epm_host_credit: host holds more response credits than the counter allows");
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_take_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_rsp_take_valid[l] |-> o_rsp_credit_ok[l][i_rsp_take_host[l]])
    else $error("epm_host_credit: response sent to a host without a credit");

  end

  // ---- Credit conservation ----
  // A request credit is in use, waiting to be returned, held by the host or
  // in a crossing, so the three counts seen here never exceed the allocation.
  // A credit leaves each count before it enters the next, so the host count
  // can be read on the core clock. A wrap of any count also lands far above
  // the allocation. A message admitted without a credit sends back a credit
  // that the host did not spend, and the host count then exceeds the
  // allocation. Both checks wait out a flush, since the allocation is read
  // again at its end and the host count clears only once o_port_ready falls.
  logic [ KEYS-1:0][LANES-1:0] sva_returned;
  logic [HOSTS-1:0][LANES-1:0] sva_rsp_view;

  for (genvar k = 0; k < KEYS; k++) begin : g_conserve_checks
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign sva_returned[k][l] = o_return_push[l] && return_grant[l][k];
    end

    a_credit_conservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ({2'b0, in_use_now[k]} + {2'b0, pending_now[k]} + {2'b0, held_r[k]}) <=
        (COUNT_W + 2)'(limit_r[k]))
    else $error("epm_host_credit: credits in use, to return and held exceed the allocation");

    a_held_within_allocation :
    assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n || !i_host_ready || i_flush)
      held_r[k] <= COUNT_W'(limit_r[k]))
    else $error("epm_host_credit: host holds more credits than its allocation");

    a_return_within_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $countones(
        sva_returned[k]
    ) <= int'(pending_now[k]))
    else $error("epm_host_credit: more credits returned in a cycle than were pending");
  end

  // Both lanes draw on one response count per host. The views offered to the
  // lanes and the responses taken in a cycle never exceed that count.
  for (genvar h = 0; h < HOSTS; h++) begin : g_rsp_conserve_checks
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign sva_rsp_view[h][l] = rsp_view[l][h];
    end

    a_rsp_views_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        sva_rsp_view[h]
    ) <= int'(rsp_now[h]))
    else $error("epm_host_credit: lanes offered more responses than the host has credits");

    a_rsp_take_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      int'(taken[h]) <= int'(rsp_now[h]))
    else $error("epm_host_credit: response sent to a host at zero response credits");
  end

  for (genvar k = 0; k < 2; k++) begin : g_evt_checks
    a_direct_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || SWITCHED)
      evt_mine[k] |-> i_credit_evt[k].host == epm_host_t'(LANE_BASE))
    else $error("epm_host_credit: credit event names another host");
  end
`endif

endmodule
