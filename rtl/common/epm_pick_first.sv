// ============================================================================
// epm_pick_first.sv  Lowest-index-first one-hot pick
// ============================================================================

module epm_pick_first #(
    parameter  int N       = 32,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] i_req,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_index,
    output logic               o_valid
);

  // ---- Parameter checks ----
  if (N < 1) begin : g_bad_n
    $error("epm_pick_first: N must be at least 1");
  end

  localparam int LEVELS = $clog2(N);

  // ---- Prefix OR ----
  // Kogge-Stone levels, so the depth is log2(N) without relying on the
  // synthesis tool to rebalance a chain. Each level is a signal of its own
  // because simulators see an array written from itself as a loop.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [N-1:0] prefix;

    if (l == 0) begin : g_first
      assign prefix = i_req;
    end else begin : g_next
      assign prefix = g_level[l-1].prefix | (g_level[l-1].prefix << (1 << (l - 1)));
    end
  end

  // ---- Grant ----
  assign o_grant = i_req & ~(g_level[LEVELS].prefix << 1);
  assign o_valid = g_level[LEVELS].prefix[N-1];

  // ---- Index encode ----
  for (genvar b = 0; b < INDEX_W; b++) begin : g_index
    logic [N-1:0] member;

    for (genvar i = 0; i < N; i++) begin : g_member
      localparam logic [INDEX_W-1:0] POSITION = INDEX_W'(unsigned'(i));
      assign member[i] = o_grant[i] && POSITION[b];
    end

    assign o_index[b] = |member;
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  // Combinational block, so the checks are deferred immediate assertions
  a_grant_onehot :
  assert final ($isunknown(i_req) || $onehot0(o_grant))
  else $error("epm_pick_first: grant not one-hot");

  a_grant_subset :
  assert final ($isunknown(i_req) || (o_grant & ~i_req) == '0)
  else $error("epm_pick_first: grant without a request");

  a_valid :
  assert final ($isunknown(i_req) || o_valid == (i_req != '0))
  else $error("epm_pick_first: valid does not match the requests");
`endif

endmodule
