// ============================================================================
// epm_qos_bucket.sv  Token bucket of one host
// ============================================================================

module epm_qos_bucket (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [15:0] i_rate,
    input  logic [15:0] i_depth,
    input  logic        i_spend,
    input  logic        i_spend_late,
    output logic        o_in_profile,
    output logic        o_next_one,
    output logic        o_next_two
);

  // Tokens are kept in 1/256 line, one spare bit above the depth for the add
  localparam int FRACTION_W = 8;
  localparam int DEPTH_W = 16;
  localparam int TOKEN_W = DEPTH_W + FRACTION_W + 1;

  localparam logic [TOKEN_W-1:0] ONE_LINE = TOKEN_W'(1) << FRACTION_W;
  localparam logic [TOKEN_W-1:0] TWO_LINES = TOKEN_W'(2) << FRACTION_W;

  // ---- Settings ----
  // The level of the next cycle is formed from the ports, so a commit cuts
  // it and changes the rate in the cycle in which the other settings are
  // registered in the unit.
  logic               consume_r;
  logic [TOKEN_W-1:0] capacity;
  logic [TOKEN_W-1:0] rate;
  logic [DEPTH_W-1:0] depth_spent;
  logic               depth_one;
  logic               depth_two;

  assign capacity = {1'b0, i_depth, {FRACTION_W{1'b0}}};
  assign rate = TOKEN_W'(i_rate);
  assign depth_spent = (consume_r && (i_depth != '0)) ? i_depth - DEPTH_W'(1) : i_depth;

  // Depth of at least one and two lines beyond the pending spend
  assign depth_one = consume_r ? (i_depth[DEPTH_W-1:1] != '0) : (i_depth != '0);
  assign depth_two   = consume_r ? ((i_depth[DEPTH_W-1:2] != '0) || (&i_depth[1:0])) :
      (i_depth[DEPTH_W-1:1] != '0);

  // ---- Refill and spend ----
  // A grant spends one line in the cycle after it, after the refill is capped
  // at the depth. Only in-profile grants spend, but a depth lowered by a
  // commit can leave too few tokens for a grant already made, so the spend
  // is clamped at zero.
  logic [TOKEN_W-1:0] tokens_r;
  logic [TOKEN_W-1:0] tokens_nxt;
  logic [  TOKEN_W:0] gained;
  logic [  TOKEN_W:0] refilled;
  logic               full;

  assign gained   = {1'b0, tokens_r} + {1'b0, rate};
  assign full     = (gained >= {1'b0, capacity});
  assign refilled = gained - {1'b0, (consume_r ? ONE_LINE : '0)};

  always_comb begin
    if (full) begin
      tokens_nxt = {1'b0, depth_spent, {FRACTION_W{1'b0}}};
    end else if (refilled[TOKEN_W]) begin
      tokens_nxt = '0;
    end else begin
      tokens_nxt = refilled[TOKEN_W-1:0];
    end
  end

  // ---- Profile ----
  logic one_line_r;
  logic two_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consume_r   <= 1'b0;
      tokens_r    <= '0;
      one_line_r  <= 1'b0;
      two_lines_r <= 1'b0;
    end else begin
      consume_r   <= i_spend || i_spend_late;
      tokens_r    <= tokens_nxt;
      one_line_r  <= o_next_one;
      two_lines_r <= o_next_two;
    end
  end

  // The grant of the previous cycle is not yet in tokens_r
  assign o_in_profile = consume_r ? two_lines_r : one_line_r;

  // Profile of the next cycle, before this cycle's grant is known. The capped
  // level holds a line while both the refilled level and the depth do, so the
  // flags skip the select of the level.
  assign o_next_one   = !refilled[TOKEN_W] && (refilled[TOKEN_W-1:FRACTION_W] != '0) && depth_one;
  assign o_next_two   = !refilled[TOKEN_W] && (refilled[TOKEN_W-1:FRACTION_W+1] != '0) && depth_two;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_spend_in_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend |-> o_in_profile)
  else $error("epm_qos_bucket: token spent while out of profile");

  // A late spend belongs to a grant made in the cycle before
  a_late_spend_in_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend_late |-> $past(o_in_profile))
  else $error("epm_qos_bucket: late token spent while out of profile");

  a_one_spend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_spend && i_spend_late))
  else $error("epm_qos_bucket: two spends in one cycle");

  a_tokens_within_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tokens_nxt <= capacity)
  else $error("epm_qos_bucket: tokens above the bucket depth");

  a_flags_match_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_one == (tokens_nxt >= ONE_LINE) && o_next_two == (tokens_nxt >= TWO_LINES))
  else $error("epm_qos_bucket: profile flags differ from the next level");
`endif

endmodule
