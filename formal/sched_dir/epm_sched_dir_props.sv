// ============================================================================
// epm_sched_dir_props.sv  Direction bounds of the subchannel bus
// ============================================================================

module epm_sched_dir_props
  import epm_sched_pkg::*;
#(
    parameter int COUNT_W = 6
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [COUNT_W-1:0] i_wr_free_count,
    input logic               i_wr_aged,
    input logic               i_release_drain,
    input logic               i_rd_lat,
    input logic               i_rd_aged,
    input logic               i_write_mode
);

  // Longest stay in one mode while the other direction waits with a request
  // that cannot wait: one batch and the cycle of the decision
  localparam int STAY_MAX = BATCH_CYCLES + 1;
  localparam int STAY_W = $clog2(STAY_MAX + 2);

  // ---- Waiting requests ----
  logic wr_urgent;
  logic rd_urgent;

  assign wr_urgent = (i_wr_free_count != '0) && (i_wr_aged || i_release_drain);
  assign rd_urgent = i_rd_lat || i_rd_aged;

  // ---- History ----
  // Each count holds the cycles in which the other direction has waited in a
  // row, saturating past the bound.
  logic              no_free_r;
  logic              lat_only_r;
  logic [STAY_W-1:0] rd_waits_r;
  logic [STAY_W-1:0] wr_waits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_free_r  <= 1'b0;
      lat_only_r <= 1'b0;
      rd_waits_r <= '0;
      wr_waits_r <= '0;
    end else begin
      no_free_r  <= (i_wr_free_count == '0);
      lat_only_r <= i_rd_lat && !wr_urgent;
      if (!(i_write_mode && rd_urgent)) rd_waits_r <= '0;
      else if (rd_waits_r <= STAY_W'(STAY_MAX)) rd_waits_r <= rd_waits_r + 1'b1;
      if (!(!i_write_mode && wr_urgent)) wr_waits_r <= '0;
      else if (wr_waits_r <= STAY_W'(STAY_MAX)) wr_waits_r <= wr_waits_r + 1'b1;
    end
  end

  // ---- Properties ----
  // Writes held by a hazard never keep or bring the bus into write mode
  p_no_free_write :
  assert property (@(posedge i_clk) !i_rst_n || !no_free_r || !i_write_mode);

  // A latency-class read with no urgent write turns the bus at once
  p_lat_at_once :
  assert property (@(posedge i_clk) !i_rst_n || !lat_only_r || !i_write_mode);

  // An urgent read waits at most one write batch
  p_read_bound :
  assert property (@(posedge i_clk) !i_rst_n || (rd_waits_r <= STAY_W'(STAY_MAX)));

  // An urgent write waits at most one read batch
  p_write_bound :
  assert property (@(posedge i_clk) !i_rst_n || (wr_waits_r <= STAY_W'(STAY_MAX)));

endmodule
