// ============================================================================
// fv_epm_cdc_fifo.sv  Formal harness of the clock-crossing FIFO
// ============================================================================

module fv_epm_cdc_fifo #(
    parameter int WIDTH      = 2,
    parameter int DEPTH_LOG2 = 2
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

  epm_cdc_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_push (wr_push),
      .i_wr_data (wr_data),
      .o_wr_full (wr_full),
      .o_wr_ready(wr_ready),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .i_rd_pop  (rd_pop),
      .o_rd_data (rd_data),
      .o_rd_empty(rd_empty),
      .o_rd_ready(rd_ready)
  );

  // ---- Both sides start in reset ----
  logic [1:0] wr_edges_r = '0;
  logic [1:0] rd_edges_r = '0;

  always_ff @(posedge wr_clk) if (wr_edges_r != 2'd3) wr_edges_r <= wr_edges_r + 1'b1;
  always_ff @(posedge rd_clk) if (rd_edges_r != 2'd3) rd_edges_r <= rd_edges_r + 1'b1;

  m_wr_reset_first :
  assume property (@(posedge wr_clk) (wr_edges_r >= 2'd2) || !wr_rst_n);

  m_rd_reset_first :
  assume property (@(posedge rd_clk) (rd_edges_r >= 2'd2) || !rd_rst_n);

  // ---- Interface rules ----
  m_push_not_full :
  assume property (@(posedge wr_clk) !wr_push || !wr_full);

  m_pop_not_empty :
  assume property (@(posedge rd_clk) !rd_pop || !rd_empty);

endmodule
