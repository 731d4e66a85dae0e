// ============================================================================
// epm_sched_dir.sv  Read or write mode of one subchannel bus
// ============================================================================

module epm_sched_dir
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter int COUNT_W = ENTRY_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Watermarks
    input logic [5:0] i_wr_high,
    input logic [5:0] i_wr_low,

    // Queue summaries of the last cycle
    input logic [COUNT_W-1:0] i_wr_free_count,
    input logic               i_wr_aged,
    input logic               i_release_drain,
    input logic               i_rd_any,
    input logic               i_rd_lat,
    input logic               i_rd_aged,

    // Column commands of this cycle
    input logic i_rd_issue,
    input logic i_wr_issue,

    output logic o_write_mode
);

  localparam int CYCLES_W = $clog2(BATCH_CYCLES + 1);

  // ---- Requests that cannot wait ----
  logic wr_urgent;
  logic rd_urgent;

  assign wr_urgent = i_wr_aged || (i_release_drain && (i_wr_free_count != '0));
  assign rd_urgent = i_rd_lat || i_rd_aged;

  // ---- Batch ----
  // A batch is BATCH_COLS column commands of the mode or BATCH_CYCLES cycles
  // in it, whichever comes first.
  logic [ COUNT_W-1:0] batch_cols_r;
  logic [CYCLES_W-1:0] batch_cycles_r;
  logic                batch_done;

  assign batch_done = (batch_cols_r >= COUNT_W'(BATCH_COLS)) ||
      (batch_cycles_r >= CYCLES_W'(BATCH_CYCLES));

  // ---- Mode changes ----
  // Writes held by a hazard are not in the free count, so they neither reach
  // the high watermark nor keep the bus in write mode.
  logic       write_mode_r;
  logic       full_r;
  logic       full_now;
  logic [5:0] wr_count;
  logic       enter_write;
  logic       leave_write;
  logic       change;

  // The watermarks are compared at their register width, so that a mark above
  // a reduced queue is never reached instead of being cut to the count width.
  assign wr_count = 6'(i_wr_free_count);

  // Write mode entered only because no read was queued gives way to the next
  // read at once, so an idle read never waits behind background zero writes.
  // Write mode that reached the high watermark or serves an urgent write runs
  // down to the low watermark as before.
  assign full_now = (wr_count >= i_wr_high) || wr_urgent;

  assign enter_write = (i_wr_free_count != '0) &&
      ((!rd_urgent && ((wr_count >= i_wr_high) || !i_rd_any)) ||
       (wr_urgent && (!rd_urgent || batch_done)));

  assign leave_write = (i_wr_free_count == '0) ||
      (!wr_urgent && i_rd_any && ((wr_count <= i_wr_low) || !full_r)) ||
      (!wr_urgent && i_rd_lat) || (rd_urgent && batch_done);

  assign change = write_mode_r ? leave_write : enter_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_mode_r   <= 1'b0;
      full_r         <= 1'b0;
      batch_cols_r   <= '0;
      batch_cycles_r <= '0;
    end else if (change) begin
      write_mode_r   <= !write_mode_r;
      full_r         <= !write_mode_r && full_now;
      batch_cols_r   <= '0;
      batch_cycles_r <= '0;
    end else begin
      if (write_mode_r && full_now) full_r <= 1'b1;
      if ((write_mode_r ? i_wr_issue : i_rd_issue) && !batch_done) begin
        batch_cols_r <= batch_cols_r + 1'b1;
      end
      if (batch_cycles_r < CYCLES_W'(BATCH_CYCLES)) batch_cycles_r <= batch_cycles_r + 1'b1;
    end
  end

  assign o_write_mode = write_mode_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_no_free_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_mode_r && (i_wr_free_count == '0) |=> !write_mode_r)
  else $error("epm_sched_dir: write mode kept without a write that can issue");

  a_batch_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (batch_cols_r <= COUNT_W'(BATCH_COLS)) && (batch_cycles_r <= CYCLES_W'(BATCH_CYCLES)))
  else $error("epm_sched_dir: batch counters past their limits");
`endif

endmodule
