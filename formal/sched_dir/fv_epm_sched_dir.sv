// ============================================================================
// fv_epm_sched_dir.sv  Formal harness of the bus direction
// ============================================================================

module fv_epm_sched_dir
  import epm_pkg::*;
#(
    parameter int COUNT_W = ENTRY_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        5:0] wr_high,
    input logic [        5:0] wr_low,
    input logic [COUNT_W-1:0] wr_free_count,
    input logic               wr_aged,
    input logic               release_drain,
    input logic               rd_any,
    input logic               rd_lat,
    input logic               rd_aged,
    input logic               rd_issue,
    input logic               wr_issue
);

  logic write_mode;

  epm_sched_dir #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wr_high      (wr_high),
      .i_wr_low       (wr_low),
      .i_wr_free_count(wr_free_count),
      .i_wr_aged      (wr_aged),
      .i_release_drain(release_drain),
      .i_rd_any       (rd_any),
      .i_rd_lat       (rd_lat),
      .i_rd_aged      (rd_aged),
      .i_rd_issue     (rd_issue),
      .i_wr_issue     (wr_issue),
      .o_write_mode   (write_mode)
  );

  // ---- Reset in the first cycle ----
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Consistent summaries ----
  // Queued latency-class or aged reads are queued reads, a free aged write is
  // a free write, at most 32 writes are queued, and only the column command
  // of the mode issues. Everything else, the watermarks included, is free.
  m_reads :
  assume property (@(posedge clk) !(rd_lat || rd_aged) || rd_any);
  m_aged_write :
  assume property (@(posedge clk) !wr_aged || (wr_free_count != '0));
  m_count :
  assume property (@(posedge clk) wr_free_count <= COUNT_W'(PART_ENTRIES));
  m_issue :
  assume property (@(posedge clk) !(rd_issue && wr_issue) && (write_mode || !wr_issue) &&
                   (!write_mode || !rd_issue));

endmodule
