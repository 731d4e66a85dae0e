// ============================================================================
// epm_datapath.sv  Write and read buffers with SEC-DED
// ============================================================================

module epm_datapath
  import epm_pkg::*;
  import epm_secded_pkg::*;
#(
    parameter int SC = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write buffer fill from admission
    input epm_wb_write_t i_wb_write,

    // Write data to the PHY interface
    input  epm_slot_evt_t i_wb_read,
    output epm_burst_t    o_wb_burst,

    // Reads served inside the block
    input  epm_local_rd_t i_local_rd,
    output epm_slot_evt_t o_fwd_done,

    // Read bursts from the PHY interface, each named a cycle ahead
    input epm_slot_evt_t i_rd_next,
    input epm_rd_burst_t i_rd_burst,

    // Checked lines to the tracker, each index offered ahead of its line
    output epm_slot_evt_t o_line_next,
    output logic          o_line_valid,
    output epm_dp_line_t  o_line,
    input  logic          i_line_ready,

    // ECC events
    output epm_err_report_t o_err_report
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int QUEUE_DEPTH = PART_ENTRIES;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int BEAT_IDX_W = $clog2(BURST_BEATS);

  // Output sources
  localparam int SOURCES = 3;
  localparam int OUT_DRAM = 0;
  localparam int OUT_COPY = 1;
  localparam int OUT_ZERO = 2;

  typedef struct packed {
    epm_entry_t read_index;
    epm_entry_t write_index;
  } copy_req_t;

  // What a faulty line reports when it leaves
  typedef struct packed {
    logic              error;
    epm_dram_addr_t    dram;
    logic [SYND_W-1:0] syndrome;
  } line_error_t;

  // Checked line without its data
  typedef struct packed {
    epm_entry_t  index;
    logic        poison;
    logic        corrected;
    line_error_t error;
  } line_tag_t;

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  // The PHY interface owns the read port in the cycles it asks for it, and a
  // forward copy may use it in any other cycle.
  logic       copy_issue;
  copy_req_t  copy_head;
  logic       wb_rd_en;
  epm_entry_t wb_rd_addr;
  epm_line_t  wb_rd_data;

  assign wb_rd_en   = i_wb_read.valid || copy_issue;
  assign wb_rd_addr = i_wb_read.valid ? i_wb_read.index : copy_head.write_index;

  epm_ram_1r1w #(
      .WIDTH(LINE_BITS),
      .DEPTH(PART_ENTRIES)
  ) u_write_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (i_wb_write.valid),
      .i_wr_addr(i_wb_write.index),
      .i_wr_data(i_wb_write.data),
      .i_rd_en  (wb_rd_en),
      .i_rd_addr(wb_rd_addr),
      .o_rd_data(wb_rd_data)
  );

  epm_secded_enc u_encode (
      .i_line (wb_rd_data),
      .o_burst(o_wb_burst)
  );

  // ==========================================================================
  // Local reads
  // ==========================================================================

  logic                     copy_push;
  copy_req_t                copy_new;
  logic                     copy_full;
  logic                     copy_empty;
  logic       [COUNT_W-1:0] copy_count;
  logic                     zero_push;
  logic                     zero_full;
  logic                     zero_empty;
  logic       [COUNT_W-1:0] zero_count;
  epm_entry_t               zero_head;
  logic                     zero_taken;

  assign copy_push            = i_local_rd.valid && !i_local_rd.zero;
  assign zero_push            = i_local_rd.valid && i_local_rd.zero;
  assign copy_new.read_index  = i_local_rd.read_index;
  assign copy_new.write_index = i_local_rd.write_index;

  epm_fifo #(
      .WIDTH($bits(copy_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_copy_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (copy_push),
      .i_data (copy_new),
      .o_full (copy_full),
      .i_pop  (copy_issue),
      .o_data (copy_head),
      .o_empty(copy_empty),
      .o_count(copy_count)
  );

  epm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_zero_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (zero_push),
      .i_data (i_local_rd.read_index),
      .o_full (zero_full),
      .i_pop  (zero_taken),
      .o_data (zero_head),
      .o_empty(zero_empty),
      .o_count(zero_count)
  );

  // ==========================================================================
  // Forward copy
  // ==========================================================================

  // One copy at a time: read the write slot, then hold the line until the
  // output takes it.
  logic          copy_read_r;
  epm_entry_t    copy_read_index_r;
  logic          copy_hold_r;
  epm_entry_t    copy_hold_index_r;
  epm_line_t     copy_line_r;
  logic          copy_taken;
  epm_slot_evt_t fwd_done_r;

  assign copy_issue = !copy_empty && !i_wb_read.valid && !copy_read_r && !copy_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_read_r      <= 1'b0;
      copy_hold_r      <= 1'b0;
      fwd_done_r.valid <= 1'b0;
    end else begin
      copy_read_r      <= copy_issue;
      fwd_done_r.valid <= copy_issue;
      if (copy_read_r) begin
        copy_hold_r <= 1'b1;
      end else if (copy_taken) begin
        copy_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_issue) begin
      copy_read_index_r <= copy_head.read_index;
      fwd_done_r.index  <= copy_head.write_index;
    end
    if (copy_read_r) begin
      copy_hold_index_r <= copy_read_index_r;
      copy_line_r       <= wb_rd_data;
    end
  end

  assign o_fwd_done = fwd_done_r;

  // ==========================================================================
  // Burst announcement
  // ==========================================================================

  // The output pick reads the burst of this cycle from this register, never
  // from the burst input, so the early index leaves from registers.
  epm_slot_evt_t burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_r.valid <= 1'b0;
    end else begin
      burst_r.valid <= i_rd_next.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_next.valid) begin
      burst_r.index <= i_rd_next.index;
    end
  end

  // ==========================================================================
  // Syndromes
  // ==========================================================================

  logic      [BURST_BEATS-1:0][CHECK_W-1:0] syndrome;
  logic                                     syndrome_bad;
  epm_line_t                                raw_line;

  for (genvar k = 0; k < BURST_BEATS; k++) begin : g_syndrome
    assign syndrome[k] = secded_syndrome(i_rd_burst.burst[k]);
    assign raw_line[k*DATA_BEAT_W+:DATA_BEAT_W] = i_rd_burst.burst[k][DATA_BEAT_W-1:0];
  end

  assign syndrome_bad = (syndrome != '0);

  // ==========================================================================
  // Correction stage
  // ==========================================================================

  // Only a faulty line takes this stage. A burst needs two cycles of beats,
  // so the cycle after a burst never brings another one and a corrected line
  // cannot meet a clean line at the output of the check.
  logic                                          direct;
  logic                                          corr_load;
  logic                                          corr_valid_r;
  epm_entry_t                                    corr_index_r;
  epm_dram_addr_t                                corr_dram_r;
  epm_burst_t                                    corr_burst_r;
  logic           [BURST_BEATS-1:0][CHECK_W-1:0] corr_syndrome_r;
  epm_line_t                                     corr_line;
  logic           [BURST_BEATS-1:0]              corr_beat_error;
  logic           [BURST_BEATS-1:0]              corr_beat_uncorrectable;
  logic                                          corr_error;
  logic                                          corr_poison;

  assign direct    = i_rd_burst.valid && !syndrome_bad;
  assign corr_load = i_rd_burst.valid && syndrome_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= corr_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (corr_load) begin
      corr_index_r    <= i_rd_burst.index;
      corr_dram_r     <= i_rd_burst.dram;
      corr_burst_r    <= i_rd_burst.burst;
      corr_syndrome_r <= syndrome;
    end
  end

  epm_secded_dec u_correct (
      .i_burst             (corr_burst_r),
      .i_syndrome          (corr_syndrome_r),
      .o_line              (corr_line),
      .o_beat_error        (corr_beat_error),
      .o_beat_uncorrectable(corr_beat_uncorrectable)
  );

  assign corr_error  = corr_valid_r && (corr_beat_error != '0);
  assign corr_poison = corr_valid_r && (corr_beat_uncorrectable != '0);

  // ==========================================================================
  // Checked line
  // ==========================================================================

  logic         ecc_valid;
  epm_dp_line_t ecc_line;

  assign ecc_valid          = direct || corr_valid_r;
  assign ecc_line.index     = corr_valid_r ? corr_index_r : i_rd_burst.index;
  assign ecc_line.poison    = corr_poison;
  assign ecc_line.corrected = corr_error && !corr_poison;
  assign ecc_line.data      = corr_valid_r ? corr_line : raw_line;

  // ==========================================================================
  // Line error
  // ==========================================================================

  // The error travels with its line and is reported when the line leaves, so
  // that the report can be tied to the read that takes it.
  logic        [BURST_BEATS-1:0] first_grant;
  logic        [ BEAT_IDX_W-1:0] first_beat;
  logic                          first_found;
  line_error_t                   ecc_error;

  epm_pick_first #(
      .N(BURST_BEATS)
  ) u_first_beat (
      .i_req  (corr_beat_error),
      .o_grant(first_grant),
      .o_index(first_beat),
      .o_valid(first_found)
  );

  assign ecc_error.error    = corr_error;
  assign ecc_error.dram     = corr_dram_r;
  assign ecc_error.syndrome = corr_syndrome_r[first_beat];

  // ==========================================================================
  // Read buffer
  // ==========================================================================

  // Every DRAM line is written here, also one that goes straight out, and
  // the queue lists the lines still waiting for the output.
  logic                    fresh_taken;
  logic                    rb_push;
  line_tag_t               rb_new;
  logic                    rb_full;
  logic                    rb_empty;
  logic      [COUNT_W-1:0] rb_count;
  line_tag_t               rb_head;
  logic                    rb_issue;
  logic                    rb_hold_r;
  line_tag_t               rb_hold_tag_r;
  logic                    rb_hold_taken;
  epm_line_t               rb_rd_data;

  // A faulty line whose index was offered goes out from the correction stage
  // and skips the queue.
  logic late_r;

  assign rb_push          = (direct && !fresh_taken) || (corr_valid_r && !late_r);
  assign rb_new.index     = ecc_line.index;
  assign rb_new.poison    = ecc_line.poison;
  assign rb_new.corrected = ecc_line.corrected;
  assign rb_new.error     = ecc_error;

  epm_ram_1r1w #(
      .WIDTH(LINE_BITS),
      .DEPTH(PART_ENTRIES)
  ) u_read_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (ecc_valid),
      .i_wr_addr(ecc_line.index),
      .i_wr_data(ecc_line.data),
      .i_rd_en  (rb_issue),
      .i_rd_addr(rb_head.index),
      .o_rd_data(rb_rd_data)
  );

  epm_fifo #(
      .WIDTH($bits(line_tag_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_rb_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rb_push),
      .i_data (rb_new),
      .o_full (rb_full),
      .i_pop  (rb_issue),
      .o_data (rb_head),
      .o_empty(rb_empty),
      .o_count(rb_count)
  );

  // The RAM output register holds the fetched line until the output takes it
  assign rb_issue = !rb_empty && (!rb_hold_r || rb_hold_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_hold_r <= 1'b0;
    end else if (rb_issue) begin
      rb_hold_r <= 1'b1;
    end else if (rb_hold_taken) begin
      rb_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_issue) begin
      rb_hold_tag_r <= rb_head;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  logic         [SOURCES-1:0] out_req;
  logic         [SOURCES-1:0] out_grant;
  logic                       out_grant_valid;
  logic         [        1:0] out_grant_index;
  logic                       out_free;
  logic                       out_take;
  logic                       fresh_ok;
  logic                       late_nxt;
  logic                       out_valid_r;
  epm_dp_line_t               out_line_r;
  epm_dp_line_t               out_line_nxt;
  line_error_t                out_error_r;
  line_error_t                out_error_nxt;
  epm_slot_evt_t              line_next;

  // A fresh line may pass only when no DRAM line waits before it. The request
  // does not wait for the syndrome, so that the index can be offered from
  // registers in the burst's cycle.
  assign fresh_ok = burst_r.valid && !rb_hold_r && rb_empty;
  assign out_free = !out_valid_r || i_line_ready;
  assign out_take = out_free && !late_r;

  assign out_req[OUT_DRAM] = rb_hold_r || fresh_ok;
  assign out_req[OUT_COPY] = copy_hold_r;
  assign out_req[OUT_ZERO] = !zero_empty;

  epm_rr_arb #(
      .N(SOURCES)
  ) u_out_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (out_req),
      .i_advance    (out_take),
      .o_grant      (out_grant),
      .o_grant_index(out_grant_index),
      .o_grant_valid(out_grant_valid)
  );

  assign rb_hold_taken = out_take && out_grant[OUT_DRAM] && rb_hold_r;
  assign fresh_taken   = out_take && out_grant[OUT_DRAM] && !rb_hold_r;
  assign copy_taken    = out_take && out_grant[OUT_COPY];
  assign zero_taken    = out_take && out_grant[OUT_ZERO];

  // A fresh line taken with a faulty beat leaves the output empty for one
  // cycle and follows from the correction stage. No index is offered in that
  // cycle, so the tracker keeps the entry it looked up.
  assign late_nxt = fresh_taken && syndrome_bad;

  // ---- Early index ----
  always_comb begin
    line_next.valid = out_grant_valid && !late_r;
    unique case (out_grant_index)
      2'(OUT_COPY): line_next.index = copy_hold_index_r;
      2'(OUT_ZERO): line_next.index = zero_head;
      default:      line_next.index = rb_hold_r ? rb_hold_tag_r.index : burst_r.index;
    endcase
  end

  assign o_line_next = line_next;

  // ---- Output register ----
  always_comb begin
    out_line_nxt  = out_line_r;
    out_error_nxt = out_error_r;
    if (late_r) begin
      out_line_nxt  = ecc_line;
      out_error_nxt = ecc_error;
    end else if (rb_hold_taken) begin
      out_line_nxt.index     = rb_hold_tag_r.index;
      out_line_nxt.poison    = rb_hold_tag_r.poison;
      out_line_nxt.corrected = rb_hold_tag_r.corrected;
      out_line_nxt.data      = rb_rd_data;
      out_error_nxt          = rb_hold_tag_r.error;
    end else if (fresh_taken) begin
      out_line_nxt  = ecc_line;
      out_error_nxt = ecc_error;
    end else if (copy_taken) begin
      out_line_nxt.index     = copy_hold_index_r;
      out_line_nxt.poison    = 1'b0;
      out_line_nxt.corrected = 1'b0;
      out_line_nxt.data      = copy_line_r;
      out_error_nxt.error    = 1'b0;
    end else if (zero_taken) begin
      out_line_nxt.index     = zero_head;
      out_line_nxt.poison    = 1'b0;
      out_line_nxt.corrected = 1'b0;
      out_line_nxt.data      = '0;
      out_error_nxt.error    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      late_r      <= 1'b0;
    end else begin
      late_r <= late_nxt;
      if (late_r) begin
        out_valid_r <= 1'b1;
      end else if (out_free) begin
        out_valid_r <= out_grant_valid && !late_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_line_r <= out_line_nxt;
  end

  // The error flag is control state because it gates the report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_error_r <= '0;
    end else begin
      out_error_r <= out_error_nxt;
    end
  end

  assign o_line_valid = out_valid_r;
  assign o_line       = out_line_r;

  // ==========================================================================
  // Error report
  // ==========================================================================

  // One report per faulty line, in the cycle after the tracker takes it
  epm_err_report_t report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= '0;
    end else begin
      report_r.valid    <= out_valid_r && i_line_ready && out_error_r.error;
      report_r.kind     <= out_line_r.poison ? ERR_UE : ERR_CE;
      report_r.sc       <= SC_W'(SC);
      report_r.dram     <= out_error_r.dram;
      report_r.syndrome <= out_error_r.syndrome;
      report_r.entry    <= out_line_r.index;
    end
  end

  assign o_err_report = report_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Read entries with a line on its way through this block
  logic [PART_ENTRIES-1:0] pending_r;
  logic [PART_ENTRIES-1:0] pending_set;
  logic [PART_ENTRIES-1:0] pending_clear;

  assign pending_set = (i_rd_burst.valid ? (PART_ENTRIES'(1) << i_rd_burst.index) : '0) |
      (i_local_rd.valid ? (PART_ENTRIES'(1) << i_local_rd.read_index) : '0);
  assign pending_clear = (o_line_valid && i_line_ready) ? (PART_ENTRIES'(1) << o_line.index) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~pending_clear) | pending_set;
    end
  end

  a_burst_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_burst.valid == burst_r.valid && (!burst_r.valid || i_rd_burst.index == burst_r.index))
  else $error("epm_datapath: read burst differs from the one named a cycle ahead");

  a_burst_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_burst.valid |=> !i_rd_burst.valid)
  else $error("epm_datapath: read bursts in two consecutive cycles");

  a_late_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_r |-> corr_valid_r && !out_valid_r && !i_rd_burst.valid && !line_next.valid)
  else $error("epm_datapath: late line without its correction or beside another line");

  a_next_index_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_next.valid && out_free && !late_nxt |=> o_line_valid && o_line.index == $past(
      line_next.index
  ))
  else $error("epm_datapath: line differs from the index offered for it");

  a_late_index_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_nxt |=> ##1 o_line_valid && o_line.index == $past(
      line_next.index, 2
  ))
  else $error("epm_datapath: corrected line differs from the index offered for it");

  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_ready |=> o_line_valid && $stable(
      o_line
  ))
  else $error("epm_datapath: output line changed before it was taken");

  a_entry_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r & ~pending_clear & pending_set) == '0 &&
      !(i_rd_burst.valid && i_local_rd.valid && i_rd_burst.index == i_local_rd.read_index))
  else $error("epm_datapath: second line for a read entry that already has one");

  a_line_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_valid |-> pending_r[o_line.index])
  else $error("epm_datapath: output line for a read entry without one");

  a_copy_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_push |-> !copy_full && int'(copy_count) < QUEUE_DEPTH)
  else $error("epm_datapath: forward copy queue overflow");

  a_zero_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_push |-> !zero_full && int'(zero_count) < QUEUE_DEPTH)
  else $error("epm_datapath: zero fill queue overflow");

  a_rb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_push |-> !rb_full && int'(rb_count) < QUEUE_DEPTH)
  else $error("epm_datapath: read buffer queue overflow");

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_grant_valid |-> out_grant == (SOURCES'(1) << out_grant_index))
  else $error("epm_datapath: output grant and index disagree");

  a_report_matches_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && i_line_ready |-> out_error_r.error == (o_line.poison || o_line.corrected))
  else $error("epm_datapath: error flag disagrees with the line it leaves with");

  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      corr_error |-> first_found && first_grant[first_beat])
  else $error("epm_datapath: error report without a faulty beat");
`endif

endmodule
