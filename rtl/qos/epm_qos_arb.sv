// ============================================================================
// epm_qos_arb.sv  Admission stage A two-grant arbiter
// ============================================================================

module epm_qos_arb
  import epm_pkg::*;
#(
    parameter  int REQUESTERS = 10,
    parameter  int LEVELS     = 7,
    localparam int LEVEL_W    = $clog2(LEVELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requester summaries
    input logic [REQUESTERS-1:0]                  i_valid,
    input logic [REQUESTERS-1:0][SUBCHANNELS-1:0] i_ask,
    input logic [REQUESTERS-1:0][     LEVELS-1:0] i_rank,
    input logic [REQUESTERS-1:0][       SC_W-1:0] i_sc,
    input logic [REQUESTERS-1:0]                  i_pool_write,
    input logic [REQUESTERS-1:0][     LANE_W-1:0] i_lane,

    // Grants, different subchannels
    output logic [1:0][REQUESTERS-1:0] o_grant,
    output logic [1:0]                 o_grant_valid
);

  localparam int SC_PICKS = LEVELS * 2 * SUBCHANNELS;

  // ---- Per-subchannel pick ----
  // Highest level first, round robin among the requesters of that level.
  logic [SUBCHANNELS-1:0][REQUESTERS-1:0] mask_r;
  logic [SUBCHANNELS-1:0][REQUESTERS-1:0] mask_nxt;
  logic [SUBCHANNELS-1:0][REQUESTERS-1:0] winner;
  logic [SUBCHANNELS-1:0]                 winner_valid;
  logic [SUBCHANNELS-1:0][    LEVELS-1:0] winner_level;
  logic [SUBCHANNELS-1:0]                 winner_pool_write;
  logic [SUBCHANNELS-1:0][    LANE_W-1:0] winner_lane;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc
    logic [              LEVELS-1:0][REQUESTERS-1:0] by_level;
    logic [              LEVELS-1:0]                 level_any;
    logic [              LEVELS-1:0]                 level_top;
    logic [          REQUESTERS-1:0]                 chosen;
    logic [        2*REQUESTERS-1:0]                 rotated;
    logic [        2*REQUESTERS-1:0]                 rotated_grant;
    logic [             LEVEL_W-1:0]                 unused_level_index;
    logic [$clog2(2*REQUESTERS)-1:0]                 unused_rr_index;
    logic                                            unused_rr_valid;

    always_comb begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int r = 0; r < REQUESTERS; r++) begin
          by_level[level][r] = i_ask[r][sc] && i_rank[r][level];
        end
        level_any[level] = (by_level[level] != '0);
      end
    end

    epm_pick_first #(
        .N(LEVELS)
    ) u_level_pick (
        .i_req  (level_any),
        .o_grant(level_top),
        .o_index(unused_level_index),
        .o_valid(winner_valid[sc])
    );

    always_comb begin
      chosen = '0;
      for (int level = 0; level < LEVELS; level++) begin
        chosen = chosen | (level_top[level] ? by_level[level] : '0);
      end
    end

    // Requesters above the pointer come first
    assign rotated = {chosen, chosen & mask_r[sc]};

    epm_pick_first #(
        .N(2 * REQUESTERS)
    ) u_rr_pick (
        .i_req  (rotated),
        .o_grant(rotated_grant),
        .o_index(unused_rr_index),
        .o_valid(unused_rr_valid)
    );

    assign winner[sc] = rotated_grant[REQUESTERS-1:0] | rotated_grant[2*REQUESTERS-1:REQUESTERS];
    assign winner_level[sc] = level_top;
    assign winner_pool_write[sc] = |(winner[sc] & i_pool_write);

    always_comb begin
      winner_lane[sc] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        winner_lane[sc] = winner_lane[sc] | (winner[sc][r] ? i_lane[r] : '0);
      end
    end
  end

  // ---- First grant ----
  // Best level over the subchannel winners, round robin among subchannels
  logic [LEVELS-1:0][SUBCHANNELS-1:0] level_winner;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        level_winner[level][sc] = winner_valid[sc] && winner_level[sc][level];
      end
    end
  end

  logic [SUBCHANNELS-1:0] sc_mask_r;
  logic [SUBCHANNELS-1:0] sc_mask_nxt;
  logic [   SC_PICKS-1:0] first_pick;
  logic [   SC_PICKS-1:0] first_pick_grant;
  logic [SUBCHANNELS-1:0] first_sc;
  logic [$clog2(SC_PICKS)-1:0] unused_first_index;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        first_pick[level*2*SUBCHANNELS+sc]             = level_winner[level][sc] && sc_mask_r[sc];
        first_pick[level*2*SUBCHANNELS+SUBCHANNELS+sc] = level_winner[level][sc];
      end
    end
  end

  epm_pick_first #(
      .N(SC_PICKS)
  ) u_first_pick (
      .i_req  (first_pick),
      .o_grant(first_pick_grant),
      .o_index(unused_first_index),
      .o_valid(o_grant_valid[0])
  );

  always_comb begin
    first_sc = '0;
    for (int level = 0; level < LEVELS; level++) begin
      first_sc = first_sc | first_pick_grant[level*2*SUBCHANNELS+:SUBCHANNELS] |
          first_pick_grant[level*2*SUBCHANNELS+SUBCHANNELS+:SUBCHANNELS];
    end
  end

  // ---- Second grant ----
  // Worked out for every possible first subchannel in parallel, then selected.
  // Two writes from one pool bank never go together.
  logic [SUBCHANNELS-1:0][SUBCHANNELS-1:0] second_sc_for;
  logic [SUBCHANNELS-1:0]                  second_valid_for;
  logic [SUBCHANNELS-1:0]                  second_sc;

  for (genvar first = 0; first < SUBCHANNELS; first++) begin : g_second
    logic [SUBCHANNELS-1:0] excluded;
    logic [   SC_PICKS-1:0] second_pick;
    logic [   SC_PICKS-1:0] second_pick_grant;
    logic [$clog2(SC_PICKS)-1:0] unused_second_index;

    always_comb begin
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        excluded[sc] = (sc == first) || (winner_pool_write[first] && winner_pool_write[sc] &&
                                         (winner_lane[first] == winner_lane[sc]));
      end
      for (int level = 0; level < LEVELS; level++) begin
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          second_pick[level*2*SUBCHANNELS+sc] = level_winner[level][sc] && !excluded[sc] &&
              sc_mask_r[sc];
          second_pick[level*2*SUBCHANNELS+SUBCHANNELS+sc] = level_winner[level][sc] &&
              !excluded[sc];
        end
      end
    end

    epm_pick_first #(
        .N(SC_PICKS)
    ) u_second_pick (
        .i_req  (second_pick),
        .o_grant(second_pick_grant),
        .o_index(unused_second_index),
        .o_valid(second_valid_for[first])
    );

    always_comb begin
      second_sc_for[first] = '0;
      for (int level = 0; level < LEVELS; level++) begin
        second_sc_for[first] = second_sc_for[first] |
            second_pick_grant[level*2*SUBCHANNELS+:SUBCHANNELS] |
            second_pick_grant[level*2*SUBCHANNELS+SUBCHANNELS+:SUBCHANNELS];
      end
    end
  end

  always_comb begin
    second_sc        = '0;
    o_grant_valid[1] = 1'b0;
    for (int first = 0; first < SUBCHANNELS; first++) begin
      if (first_sc[first]) begin
        second_sc        = second_sc | second_sc_for[first];
        o_grant_valid[1] = o_grant_valid[1] | second_valid_for[first];
      end
    end
  end

  // ---- Grants ----
  always_comb begin
    o_grant = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      o_grant[0] = o_grant[0] | (first_sc[sc] ? winner[sc] : '0);
      o_grant[1] = o_grant[1] | (second_sc[sc] ? winner[sc] : '0);
    end
  end

  // ---- Pointers ----
  // A granted subchannel moves its pointer past the winner. The subchannel
  // pointer moves past the first grant.
  always_comb begin
    mask_nxt = mask_r;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      if (first_sc[sc] || second_sc[sc]) begin
        mask_nxt[sc][0] = 1'b0;
        for (int r = 1; r < REQUESTERS; r++) begin
          mask_nxt[sc][r] = mask_nxt[sc][r-1] || winner[sc][r-1];
        end
      end
    end

    sc_mask_nxt = sc_mask_r;
    if (o_grant_valid[0]) begin
      sc_mask_nxt[0] = 1'b0;
      for (int sc = 1; sc < SUBCHANNELS; sc++) begin
        sc_mask_nxt[sc] = sc_mask_nxt[sc-1] || first_sc[sc-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r    <= '1;
      sc_mask_r <= '1;
    end else begin
      mask_r    <= mask_nxt;
      sc_mask_r <= sc_mask_nxt;
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic [1:0][  SC_W-1:0] grant_sc;
  logic [1:0]             grant_pool_write;
  logic [1:0][LANE_W-1:0] grant_lane;

  always_comb begin
    grant_sc         = '0;
    grant_pool_write = '0;
    grant_lane       = '0;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (o_grant[k][r]) begin
          grant_sc[k]         = i_sc[r];
          grant_pool_write[k] = i_pool_write[r];
          grant_lane[k]       = i_lane[r];
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_grant_checks
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_grant[k]
    ) && (o_grant_valid[k] == (o_grant[k] != '0)))
    else $error("epm_qos_arb: grant %0d not one-hot or valid mismatch", k);

    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant[k] & ~i_valid) == '0)
    else $error("epm_qos_arb: grant %0d without a request", k);
  end

  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid[1] |-> o_grant_valid[0])
  else $error("epm_qos_arb: second grant without a first");

  a_two_subchannels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_grant_valid |-> grant_sc[0] != grant_sc[1])
  else $error("epm_qos_arb: two grants to one subchannel");

  a_one_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_grant_valid && &grant_pool_write |-> grant_lane[0] != grant_lane[1])
  else $error("epm_qos_arb: two writes from one pool bank");

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid != '0) |-> o_grant_valid[0])
  else $error("epm_qos_arb: requests waiting and no grant");
`endif

endmodule
