// ============================================================================
// epm_age_matrix_props.sv  Oldest-first order of the age matrix
// ============================================================================

module epm_age_matrix_props #(
    parameter int N       = 32,
    parameter int INDEX_W = 5
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_alloc_valid,
    input logic [INDEX_W-1:0] i_alloc_index,
    input logic               i_free_valid,
    input logic [INDEX_W-1:0] i_free_index,
    input logic [      N-1:0] i_eligible,
    input logic [      N-1:0] i_oldest
);

  // ---- Watch choice ----
  // The solver picks the entry to watch. Simulation watches the next
  // allocate as soon as the previous watch ended.
  logic pick;

`ifdef FORMAL
  (* anyseq *) logic any_pick;
  assign pick = any_pick;
`else
  assign pick = 1'b1;
`endif

  // ---- Live entries and the watched one ----
  // The entries live when the watched entry was allocated are older than
  // it, and every later allocate is younger.
  logic [N-1:0] alloc_onehot;
  logic [N-1:0] free_onehot;
  logic [N-1:0] live_r;
  logic         watch_r;
  logic [N-1:0] watch_onehot_r;
  logic [N-1:0] older_r;

  for (genvar i = 0; i < N; i++) begin : g_decode
    assign alloc_onehot[i] = i_alloc_valid && (int'(i_alloc_index) == i);
    assign free_onehot[i]  = i_free_valid && (int'(i_free_index) == i);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= '0;
      watch_r        <= 1'b0;
      watch_onehot_r <= '0;
      older_r        <= '0;
    end else begin
      live_r <= (live_r & ~free_onehot) | alloc_onehot;
      if (i_alloc_valid && pick && !watch_r) begin
        watch_r        <= 1'b1;
        watch_onehot_r <= alloc_onehot;
        older_r        <= live_r & ~free_onehot;
      end else begin
        if ((free_onehot & watch_onehot_r) != '0) watch_r <= 1'b0;
        older_r <= older_r & ~free_onehot;
      end
    end
  end

  // ---- Properties ----
  p_one_oldest :
  assert property (@(posedge i_clk) !i_rst_n || ((i_oldest & (i_oldest - 1'b1)) == '0));

  p_oldest_eligible :
  assert property (@(posedge i_clk) !i_rst_n || ((i_oldest & ~i_eligible) == '0));

  p_pick_when_eligible :
  assert property (@(posedge i_clk) !i_rst_n || (i_eligible == '0) || (i_oldest != '0));

  // While the watched entry is eligible, nothing younger is picked
  p_no_younger :
  assert property (@(posedge i_clk)
    !i_rst_n || !watch_r || ((i_eligible & watch_onehot_r) == '0) ||
    ((i_oldest & ~(older_r | watch_onehot_r)) == '0));

  // The watched entry is not picked while an older entry is eligible
  p_no_overtake :
  assert property (@(posedge i_clk)
    !i_rst_n || !watch_r || ((i_oldest & watch_onehot_r) == '0) ||
    ((i_eligible & older_r) == '0));

endmodule
