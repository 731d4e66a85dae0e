// ============================================================================
// epm_host_rr_pick.sv  Round-robin pick advanced past a given index
// ============================================================================

module epm_host_rr_pick #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_advance,
    input  logic [INDEX_W-1:0] i_advance_index,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index,
    output logic               o_grant_valid
);

  // ---- Parameter checks ----
  if (N < 2) begin : g_bad_n
    $error("epm_host_rr_pick: N must be at least 2");
  end

  // ---- Priority mask ----
  // Set for the requesters above the index last taken. The pick is registered
  // by its user and taken a cycle later, so the pointer follows the index the
  // user hands back rather than the grant of the advancing cycle.
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;

  for (genvar i = 0; i < N; i++) begin : g_mask
    assign mask_nxt[i] = (int'(i_advance_index) < i);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance) begin
      mask_r <= mask_nxt;
    end
  end

  // ---- Two picks ----
  logic [      N-1:0] upper_grant;
  logic [INDEX_W-1:0] upper_index;
  logic               upper_valid;
  logic [      N-1:0] any_grant;
  logic [INDEX_W-1:0] any_index;
  logic               any_valid;

  epm_pick_first #(
      .N(N)
  ) u_pick_upper (
      .i_req  (i_req & mask_r),
      .o_grant(upper_grant),
      .o_index(upper_index),
      .o_valid(upper_valid)
  );

  epm_pick_first #(
      .N(N)
  ) u_pick_any (
      .i_req  (i_req),
      .o_grant(any_grant),
      .o_index(any_index),
      .o_valid(any_valid)
  );

  assign o_grant       = upper_valid ? upper_grant : any_grant;
  assign o_grant_index = upper_valid ? upper_index : any_index;
  assign o_grant_valid = any_valid;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("epm_host_rr_pick: grant not one-hot");

  a_grant_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("epm_host_rr_pick: grant without a request");

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> o_grant[o_grant_index])
  else $error("epm_host_rr_pick: grant index does not match the grant");

  a_advance_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_advance))
  else $error("epm_host_rr_pick: advance unknown");

  a_advance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> int'(i_advance_index) < N)
  else $error("epm_host_rr_pick: advance index beyond N");
`endif

endmodule
