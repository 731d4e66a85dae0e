// ============================================================================
// epm_qos_bucket.sv  Token bucket of one host
// ============================================================================

module epm_qos_bucket (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [15:0] i_rate,
    input  logic [15:0] i_depth,
    input  logic        i_consume,
    output logic        o_in_profile,
    output logic        o_next_one,
    output logic        o_next_two
);

  // Tokens are kept in 1/256 line, one spare bit above the depth for the add
  localparam int FRACTION_W = 8;
  localparam int TOKEN_W = 16 + FRACTION_W + 1;

  localparam logic [TOKEN_W-1:0] ONE_LINE = TOKEN_W'(1) << FRACTION_W;

  // ---- Settings ----
  // The refill limit and the full-bucket threshold are registered so that the
  // update below is a single add and a select.
  logic [TOKEN_W-1:0] capacity;
  logic [TOKEN_W-1:0] capacity_r;
  logic [TOKEN_W-1:0] capacity_spent_r;
  logic [TOKEN_W-1:0] room_r;
  logic [TOKEN_W-1:0] rate_r;

  assign capacity = {1'b0, i_depth, {FRACTION_W{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capacity_r       <= '0;
      capacity_spent_r <= '0;
      room_r           <= '0;
      rate_r           <= '0;
    end else begin
      capacity_r       <= capacity;
      capacity_spent_r <= (capacity >= ONE_LINE) ? capacity - ONE_LINE : '0;
      room_r           <= (capacity >= TOKEN_W'(i_rate)) ? capacity - TOKEN_W'(i_rate) : '0;
      rate_r           <= TOKEN_W'(i_rate);
    end
  end

  // ---- Refill and spend ----
  // A grant spends one line in the cycle after it, and only in-profile grants
  // spend, so the bucket never goes below zero.
  // A depth lowered by a commit can leave too few tokens for a grant already
  // made, so the spend is clamped at zero.
  logic               consume_r;
  logic [TOKEN_W-1:0] tokens_r;
  logic [TOKEN_W-1:0] tokens_nxt;
  logic [  TOKEN_W:0] refilled;
  logic               full;

  assign full     = (tokens_r >= room_r);
  assign refilled = {1'b0, tokens_r} + {1'b0, rate_r} - {1'b0, (consume_r ? ONE_LINE : '0)};

  always_comb begin
    if (full) begin
      tokens_nxt = consume_r ? capacity_spent_r : capacity_r;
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
      consume_r   <= i_consume;
      tokens_r    <= tokens_nxt;
      one_line_r  <= o_next_one;
      two_lines_r <= o_next_two;
    end
  end

  // The grant of the previous cycle is not yet in tokens_r
  assign o_in_profile = consume_r ? two_lines_r : one_line_r;

  // Profile of the next cycle, before this cycle's grant is known
  assign o_next_one   = (tokens_nxt[TOKEN_W-1:FRACTION_W] != '0);
  assign o_next_two   = (tokens_nxt[TOKEN_W-1:FRACTION_W+1] != '0);

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_spend_in_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> o_in_profile)
  else $error("epm_qos_bucket: token spent while out of profile");

  a_tokens_within_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      capacity_r
  ) && $past(
      $stable(capacity_r)
  ) |-> tokens_r <= capacity_r)
  else $error("epm_qos_bucket: tokens above the bucket depth");
`endif

endmodule
