// ============================================================================
// fv_epm_age_matrix.sv  Formal harness of the age matrix with issue
// ============================================================================

module fv_epm_age_matrix #(
    parameter int N       = 4,
    parameter int INDEX_W = 2,
    parameter int READY   = 2,
    parameter int BOUND   = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_valid,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [      N-1:0] req
);

  logic [      N-1:0] oldest;
  logic               found;
  logic [INDEX_W-1:0] oldest_index;

  // The pick issues in its own cycle
  always_comb begin
    oldest_index = '0;
    for (int i = 0; i < N; i++) begin
      if (oldest[i]) oldest_index = INDEX_W'(i);
    end
  end

  epm_age_matrix #(
      .N(N)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_alloc_valid(alloc_valid),
      .i_alloc_index(alloc_index),
      .i_free_valid (found),
      .i_free_index (oldest_index),
      .i_req        (req),
      .o_oldest     (oldest),
      .o_valid      (found)
  );

  // ---- Reset in the first cycle ----
  // The start flag has no reset of its own, because it is what tells the
  // first cycle apart.
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Allocate onto a free entry ----
  logic [N-1:0] live_r;
  logic [N-1:0] alloc_onehot;

  for (genvar i = 0; i < N; i++) begin : g_alloc
    assign alloc_onehot[i] = alloc_valid && (int'(alloc_index) == i);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) live_r <= '0;
    else live_r <= (live_r & ~(found ? oldest : '0)) | alloc_onehot;
  end

  m_alloc_free :
  assume property (@(posedge clk) (alloc_onehot & live_r) == '0);
  m_alloc_range :
  assume property (@(posedge clk) int'(alloc_index) < N);

  // ---- Ready vector ----
  // Bank timing lets every live entry request at least once in every READY
  // cycles, and the other requests are free.
  logic [N-1:0][3:0] idle_r;

  for (genvar i = 0; i < N; i++) begin : g_ready
    always_ff @(posedge clk) begin
      if (!rst_n || alloc_onehot[i] || req[i] || !live_r[i]) idle_r[i] <= '0;
      else if (idle_r[i] != '1) idle_r[i] <= idle_r[i] + 1'b1;
    end

    m_ready :
    assume property (@(posedge clk) !live_r[i] || req[i] || (idle_r[i] < 4'(READY - 1)));
  end

  // ---- Bound ----
  // Cycles an entry waits from its allocate to its issue
  logic [N-1:0][4:0] wait_r;

  for (genvar i = 0; i < N; i++) begin : g_bound
    always_ff @(posedge clk) begin
      if (!rst_n || !live_r[i] || alloc_onehot[i]) wait_r[i] <= '0;
      else if (wait_r[i] != '1) wait_r[i] <= wait_r[i] + 1'b1;
    end

    p_issue_bound :
    assert property (@(posedge clk) !rst_n || (wait_r[i] <= 5'(BOUND)));
  end

endmodule
