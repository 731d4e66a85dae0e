// ============================================================================
// fv_epm_cdc_fifo.sv  Formal harness of the clock-crossing FIFO
// ============================================================================

module fv_epm_cdc_fifo #(
    parameter int WIDTH      = 2,
    parameter int DEPTH_LOG2 = 2,
    parameter int WR_PER_RD  = 1,
    parameter int RD_PER_WR  = 2
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_push,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_pop
);

  logic             wr_full;
  logic             wr_ready;
  logic [WIDTH-1:0] rd_data;
  logic             rd_empty;
  logic             rd_ready;

  // ---- Inputs held across each rising edge ----
  // The solver may change a free input at any step, so each side's inputs
  // are taken at the falling edge of its clock, as a synchronous source would.
  logic             wr_rst_q = 1'b0;
  logic             wr_push_q = 1'b0;
  logic [WIDTH-1:0] wr_data_q;
  logic             rd_rst_q = 1'b0;
  logic             rd_pop_q = 1'b0;

  always_ff @(negedge wr_clk) begin
    wr_rst_q  <= wr_rst_n;
    wr_push_q <= wr_push;
    wr_data_q <= wr_data;
  end

  always_ff @(negedge rd_clk) begin
    rd_rst_q <= rd_rst_n;
    rd_pop_q <= rd_pop;
  end

  epm_cdc_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_q),
      .i_wr_push (wr_push_q),
      .i_wr_data (wr_data_q),
      .o_wr_full (wr_full),
      .o_wr_ready(wr_ready),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_q),
      .i_rd_pop  (rd_pop_q),
      .o_rd_data (rd_data),
      .o_rd_empty(rd_empty),
      .o_rd_ready(rd_ready)
  );

  // ---- Both sides start in reset ----
  logic [1:0] wr_edges_r = '0;
  logic [1:0] rd_edges_r = '0;

  always_ff @(negedge wr_clk) if (wr_edges_r != 2'd3) wr_edges_r <= wr_edges_r + 1'b1;
  always_ff @(negedge rd_clk) if (rd_edges_r != 2'd3) rd_edges_r <= rd_edges_r + 1'b1;

  m_wr_reset_first :
  assume property (@(negedge wr_clk) (wr_edges_r >= 2'd2) || !wr_rst_n);

  m_rd_reset_first :
  assume property (@(negedge rd_clk) (rd_edges_r >= 2'd2) || !rd_rst_n);

  // ---- Clock ratio ----
  // The host clock runs at 500 MHz and the core clock at 600 MHz. Between two
  // rising edges of the slower clock the faster one rises once or twice, and
  // between two rising edges of the faster clock the slower one rises at most
  // once. The solver is held to that, with either side as the slower one.
  logic [2:0] wr_rises_r = '0;
  logic [2:0] rd_rises_r = '0;
  logic [2:0] wr_rises_at_rd_r = '0;
  logic [2:0] rd_rises_at_wr_r = '0;

  always_ff @(posedge wr_clk) begin
    wr_rises_r       <= wr_rises_r + 1'b1;
    rd_rises_at_wr_r <= rd_rises_r;
  end

  always_ff @(posedge rd_clk) begin
    rd_rises_r       <= rd_rises_r + 1'b1;
    wr_rises_at_rd_r <= wr_rises_r;
  end

  always_comb begin
    m_wr_ratio : assume (3'(wr_rises_r - wr_rises_at_rd_r) <= 3'(WR_PER_RD));
    m_rd_ratio : assume (3'(rd_rises_r - rd_rises_at_wr_r) <= 3'(RD_PER_WR));
  end

  // ---- One clock for the cover task ----
  // A cover needs only one trace that the proof harness allows, so the cover
  // task runs both sides on one clock, which keeps its search short.
`ifdef FV_ONE_CLOCK
  always_comb begin
    m_one_clock : assume (wr_clk == rd_clk);
  end
`endif

  // ---- Interface rules ----
  // Full and empty change only at rising edges, so the values seen at the
  // falling edge still hold at the next rising one. A side in reset shows
  // full or empty, so that rule is taken with the reset about to apply.
  m_push_not_full :
  assume property (@(negedge wr_clk) !wr_push || (!wr_full && wr_rst_n && wr_rst_q));

  m_pop_not_empty :
  assume property (@(negedge rd_clk) !rd_pop || (!rd_empty && rd_rst_n && rd_rst_q));

endmodule
