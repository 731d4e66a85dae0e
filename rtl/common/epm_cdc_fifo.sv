// ============================================================================
// epm_cdc_fifo.sv  Gray-coded dual-clock FIFO with flush handshake
// ============================================================================

module epm_cdc_fifo #(
    parameter int WIDTH      = 8,
    parameter int DEPTH_LOG2 = 3
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_push,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_full,
    output logic             o_wr_ready,
    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    input  logic             i_rd_pop,
    output logic [WIDTH-1:0] o_rd_data,
    output logic             o_rd_empty,
    output logic             o_rd_ready
);

  // ---- Parameter checks ----
  if (WIDTH < 1) begin : g_bad_width
    $error("epm_cdc_fifo: WIDTH must be at least 1");
  end
  if (DEPTH_LOG2 < 1) begin : g_bad_depth
    $error("epm_cdc_fifo: DEPTH_LOG2 must be at least 1");
  end

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;
  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);
  localparam int QUIET_CYCLES = 16;
  localparam int QUIET_W = $clog2(QUIET_CYCLES + 1);

  // ---- Flush handshake ----
  // A side in reset or flushing raises its stop bit, and the other side stops
  // while it sees it. After reset each side raises its flush request. The other
  // side clears its own pointer and acknowledges, the requester then clears its
  // pointer and drops its request and stop bit, and the acknowledge drops in
  // turn. A side runs only after it has seen both handshakes idle on two
  // consecutive cycles, which covers the one-cycle skew between separately
  // synchronized bits. Pointers are cleared by the flush and never by the reset,
  // because a pointer that jumps while the other side still runs would be read as
  // valid entries. Until a write-side reset reaches the read side, words pushed
  // before it can still be popped, and the rest are discarded by the flush.
  //
  // A short reset can cut a handshake off while the acknowledge of the old
  // request is still on its way back. A side therefore holds its request low
  // until the acknowledge has been low for QUIET_CYCLES of its own cycles, longer
  // than that round trip at any clock ratio up to 2:1, so that it never takes the
  // old acknowledge for the new one.
  logic [QUIET_W-1:0] wr_quiet_r;
  logic               wr_asked_r;
  logic               wr_quiet_done;
  logic [QUIET_W-1:0] rd_quiet_r;
  logic               rd_asked_r;
  logic               rd_quiet_done;

  logic               wr_stop_r;
  logic               wr_req_r;
  logic               wr_ack_r;
  logic               wr_cleared_r;
  logic               wr_idle_r;
  logic               wr_run_r;
  logic               wr_idle;
  logic               wr_clear;
  logic               rd_stop_sync;
  logic               rd_req_sync;
  logic               rd_ack_sync;

  logic               rd_stop_r;
  logic               rd_req_r;
  logic               rd_ack_r;
  logic               rd_cleared_r;
  logic               rd_idle_r;
  logic               rd_run_r;
  logic               rd_idle;
  logic               rd_clear;
  logic               wr_stop_sync;
  logic               wr_req_sync;
  logic               wr_ack_sync;

  // ---- Pointers ----
  logic [  PTR_W-1:0] wr_bin_r;
  logic [  PTR_W-1:0] wr_bin_nxt;
  logic [  PTR_W-1:0] wr_gray_r;
  logic [  PTR_W-1:0] rd_gray_wr_sync;
  logic               wr_full_ptr;
  logic               push_ok;

  logic [  PTR_W-1:0] rd_bin_r;
  logic [  PTR_W-1:0] rd_bin_nxt;
  logic [  PTR_W-1:0] rd_gray_r;
  logic [  PTR_W-1:0] wr_gray_rd_sync;
  logic               rd_empty_ptr;
  logic               pop_ok;

  // ---- Write side control ----
  assign wr_quiet_done = (wr_quiet_r == QUIET_W'(QUIET_CYCLES));
  assign wr_idle       = !wr_stop_r && !wr_ack_r && !rd_stop_sync && !rd_ack_sync;
  assign wr_clear      = i_wr_rst_n && !wr_run_r && (rd_req_sync || (wr_req_r && rd_ack_sync));

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_quiet_r <= '0;
    end else if (rd_ack_sync) begin
      wr_quiet_r <= '0;
    end else if (!wr_quiet_done) begin
      wr_quiet_r <= wr_quiet_r + 1'b1;
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_asked_r   <= 1'b0;
      wr_stop_r    <= 1'b1;
      wr_req_r     <= 1'b0;
      wr_ack_r     <= 1'b0;
      wr_cleared_r <= 1'b0;
      wr_idle_r    <= 1'b0;
      wr_run_r     <= 1'b0;
    end else begin
      if (!wr_asked_r && wr_quiet_done) begin
        wr_asked_r <= 1'b1;
        wr_req_r   <= 1'b1;
      end
      if (wr_req_r && wr_cleared_r && rd_ack_sync) begin
        wr_stop_r <= 1'b0;
        wr_req_r  <= 1'b0;
      end
      wr_ack_r     <= wr_cleared_r && rd_req_sync;
      wr_cleared_r <= !wr_run_r && (wr_cleared_r || wr_clear);
      wr_idle_r    <= wr_idle;
      wr_run_r     <= wr_idle && wr_idle_r;
    end
  end

  // Full is also shown while the side is not ready
  assign o_wr_ready  = wr_run_r && i_wr_rst_n;
  assign o_wr_full   = !o_wr_ready || wr_full_ptr;

  // ---- Write pointer ----
  assign wr_full_ptr = (wr_gray_r == (rd_gray_wr_sync ^ FULL_FLIP));
  assign push_ok     = i_wr_push && o_wr_ready && !wr_full_ptr;
  assign wr_bin_nxt  = wr_bin_r + 1'b1;

  // Cleared by the flush only, see above
  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else if (push_ok) begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_bin_nxt ^ (wr_bin_nxt >> 1);
    end
  end

  // ---- Storage ----
  // A store over 4,096 bits sits in the RAM wrapper. Its read register is
  // loaded on every read clock with the slot that the read pointer names after
  // that edge, so the head is ready in the cycle the pointer shows it. A slot
  // is written at least one read clock before the synchronized write pointer
  // shows it, and a read of a slot not yet shown is never used.
  localparam int RAM_MIN_BITS = 4096;
  localparam bit RAM = (WIDTH * DEPTH) > RAM_MIN_BITS;

  logic [DEPTH_LOG2-1:0] rd_addr_nxt;

  if (RAM) begin : g_ram
    epm_ram_dual_clock #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_slots (
        .i_wr_clk (i_wr_clk),
        .i_wr_en  (push_ok),
        .i_wr_addr(wr_bin_r[DEPTH_LOG2-1:0]),
        .i_wr_data(i_wr_data),
        .i_rd_clk (i_rd_clk),
        .i_rd_en  (1'b1),
        .i_rd_addr(rd_addr_nxt),
        .o_rd_data(o_rd_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] slot_r[DEPTH];

    always_ff @(posedge i_wr_clk) begin
      if (push_ok) begin
        slot_r[wr_bin_r[DEPTH_LOG2-1:0]] <= i_wr_data;
      end
    end

    assign o_rd_data = slot_r[rd_bin_r[DEPTH_LOG2-1:0]];

    logic unused_rd_addr;
    assign unused_rd_addr = ^rd_addr_nxt;
  end

  // ---- Read side control ----
  assign rd_quiet_done = (rd_quiet_r == QUIET_W'(QUIET_CYCLES));
  assign rd_idle       = !rd_stop_r && !rd_ack_r && !wr_stop_sync && !wr_ack_sync;
  assign rd_clear      = i_rd_rst_n && !rd_run_r && (wr_req_sync || (rd_req_r && wr_ack_sync));

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_quiet_r <= '0;
    end else if (wr_ack_sync) begin
      rd_quiet_r <= '0;
    end else if (!rd_quiet_done) begin
      rd_quiet_r <= rd_quiet_r + 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_asked_r   <= 1'b0;
      rd_stop_r    <= 1'b1;
      rd_req_r     <= 1'b0;
      rd_ack_r     <= 1'b0;
      rd_cleared_r <= 1'b0;
      rd_idle_r    <= 1'b0;
      rd_run_r     <= 1'b0;
    end else begin
      if (!rd_asked_r && rd_quiet_done) begin
        rd_asked_r <= 1'b1;
        rd_req_r   <= 1'b1;
      end
      if (rd_req_r && rd_cleared_r && wr_ack_sync) begin
        rd_stop_r <= 1'b0;
        rd_req_r  <= 1'b0;
      end
      rd_ack_r     <= rd_cleared_r && wr_req_sync;
      rd_cleared_r <= !rd_run_r && (rd_cleared_r || rd_clear);
      rd_idle_r    <= rd_idle;
      rd_run_r     <= rd_idle && rd_idle_r;
    end
  end

  assign o_rd_ready   = rd_run_r && i_rd_rst_n;
  assign o_rd_empty   = !o_rd_ready || rd_empty_ptr;

  // ---- Read pointer ----
  assign rd_empty_ptr = (rd_gray_r == wr_gray_rd_sync);
  assign pop_ok       = i_rd_pop && !o_rd_empty;
  assign rd_bin_nxt   = rd_bin_r + 1'b1;

  // Cleared by the flush only, see above
  always_ff @(posedge i_rd_clk) begin
    if (rd_clear) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else if (pop_ok) begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_bin_nxt ^ (rd_bin_nxt >> 1);
    end
  end

  assign rd_addr_nxt = rd_clear ? '0 :
      pop_ok ? rd_bin_nxt[DEPTH_LOG2-1:0] : rd_bin_r[DEPTH_LOG2-1:0];

  // ---- Crossings into the read side ----
  epm_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_sync_wr_gray (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_gray_r),
      .o_data (wr_gray_rd_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_wr_stop (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_stop_r),
      .o_data (wr_stop_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_wr_req (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_req_r),
      .o_data (wr_req_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_wr_ack (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_ack_r),
      .o_data (wr_ack_sync)
  );

  // ---- Crossings into the write side ----
  epm_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_sync_rd_gray (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_gray_r),
      .o_data (rd_gray_wr_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_rd_stop (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_stop_r),
      .o_data (rd_stop_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_rd_req (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_req_r),
      .o_data (rd_req_sync)
  );

  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_rd_ack (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_ack_r),
      .o_data (rd_ack_sync)
  );

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) i_wr_push |-> o_wr_ready)
  else $error("epm_cdc_fifo: push while the write side is not ready");

  a_push_full :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) i_wr_push |-> !o_wr_full)
  else $error("epm_cdc_fifo: push to a full FIFO");

  a_pop_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) i_rd_pop |-> !o_rd_empty)
  else $error("epm_cdc_fifo: pop of an empty FIFO");

  a_wr_ready_reset :
  assert property (@(posedge i_wr_clk) !i_wr_rst_n |-> !o_wr_ready && o_wr_full)
  else $error("epm_cdc_fifo: write side ready during its reset");

  a_rd_ready_reset :
  assert property (@(posedge i_rd_clk) !i_rd_rst_n |-> !o_rd_ready && o_rd_empty)
  else $error("epm_cdc_fifo: read side ready during its reset");

  a_rd_empty_not_ready :
  assert property (@(posedge i_rd_clk) !o_rd_ready |-> o_rd_empty)
  else $error("epm_cdc_fifo: read side not empty while not ready");

  a_wr_start_zero :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $rose(wr_run_r) |-> wr_bin_r == '0)
  else $error("epm_cdc_fifo: write side starts with a pointer other than zero");

  a_rd_start_zero :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) $rose(rd_run_r) |-> rd_bin_r == '0)
  else $error("epm_cdc_fifo: read side starts with a pointer other than zero");

  a_wr_clear_stopped :
  assert property (@(posedge i_wr_clk) wr_clear |-> !wr_run_r && !push_ok)
  else $error("epm_cdc_fifo: write pointer cleared while running");

  a_rd_clear_stopped :
  assert property (@(posedge i_rd_clk) rd_clear |-> !rd_run_r && !pop_ok)
  else $error("epm_cdc_fifo: read pointer cleared while running");

  a_wr_req_stopped :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_req_r |-> wr_stop_r && !wr_run_r)
  else $error("epm_cdc_fifo: write side requests a flush while not stopped");

  a_rd_req_stopped :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_req_r |-> rd_stop_r && !rd_run_r)
  else $error("epm_cdc_fifo: read side requests a flush while not stopped");

  a_wr_req_quiet :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $rose(
      wr_req_r
  ) |-> $past(
      wr_quiet_done
  ))
  else $error("epm_cdc_fifo: write side requests a flush before the acknowledge was quiet");

  a_rd_req_quiet :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) $rose(
      rd_req_r
  ) |-> $past(
      rd_quiet_done
  ))
  else $error("epm_cdc_fifo: read side requests a flush before the acknowledge was quiet");

  a_wr_controls_known :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !$isunknown(i_wr_push))
  else $error("epm_cdc_fifo: push unknown");

  a_rd_controls_known :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) !$isunknown(i_rd_pop))
  else $error("epm_cdc_fifo: pop unknown");
`endif

endmodule
