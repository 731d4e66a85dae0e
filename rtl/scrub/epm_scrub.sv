// ============================================================================
// epm_scrub.sv  Patrol scrub, error counters and interrupts
// ============================================================================

module epm_scrub
  import epm_pkg::*;
  import epm_decode_pkg::*;
#(
    parameter int NREPORTS = 10
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input epm_scrub_cfg_t i_cfg,

    // Ownership of the walker's line, answered one cycle later
    output epm_extent_id_t                o_query_extent,
    output logic           [REGION_W-1:0] o_query_region,
    input  epm_ext_state_e                i_query_state,
    input  logic                          i_query_cleared,

    // Patrol requests into admission
    output logic            o_scrub_valid,
    output epm_dec_req_t    o_scrub_req,
    output epm_line_t       o_scrub_data,
    input  logic            i_scrub_ready,
    input  epm_scrub_line_t i_scrub_line,

    // Error reports: ECC by subchannel, then every other source
    input epm_err_report_t [SUBCHANNELS-1:0] i_ecc_report,
    input epm_err_report_t [   NREPORTS-1:0] i_report,
    input logic                              i_protocol_err,

    // Register side
    input  logic            [ERR_CLEAR_W-1:0] i_count_clear,
    output epm_err_counts_t                   o_counts,
    output epm_err_report_t                   o_first,
    output logic            [      IRQ_W-1:0] o_irq_events
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int SOURCES = SUBCHANNELS + NREPORTS;
  localparam int SOURCE_IDX_W = $clog2(SOURCES);
  localparam int HITS_W = $clog2(SOURCES + 1);
  localparam int INTERVAL_W = $bits(i_cfg.interval);

  // Counters, in the order of their clear bits
  localparam int COUNTERS = 6;
  localparam int CNT_CE = 0;
  localparam int CNT_UE = 1;
  localparam int CNT_ACCESS = 2;
  localparam int CNT_MALFORMED = 3;
  localparam int CNT_SCRUB_CE = 4;
  localparam int CNT_SCRUB_UE = 5;
  localparam int CLEAR_REARM = 4;
  localparam int CLEAR_SCRUB = 5;

  localparam int REGION_LSB = REGION_LINE_W;
  localparam int EXTENT_LSB = REGION_LINE_W + REGION_W;

  typedef enum logic [2:0] {
    WALK_IDLE   = 3'd0,
    WALK_LOOK   = 3'd1,
    WALK_DECIDE = 3'd2,
    WALK_READ   = 3'd3,
    WALK_WAIT   = 3'd4,
    WALK_WRITE  = 3'd5
  } walk_state_e;

  // ==========================================================================
  // Patrol walker
  // ==========================================================================

  walk_state_e                     state_r;
  walk_state_e                     state_nxt;
  logic           [   DLINE_W-1:0] walk_r;
  logic           [   DLINE_W-1:0] walk_nxt;
  epm_extent_id_t                  walk_extent;
  logic           [INTERVAL_W-1:0] elapsed_r;
  logic           [INTERVAL_W-1:0] interval_last;
  logic           [  INTERVAL_W:0] elapsed_next;
  logic                            handoff;
  logic                            due_next;
  logic                            owned;
  logic           [   DLINE_W-1:0] next_region;
  logic           [   DLINE_W-1:0] next_extent;
  logic           [      SC_W-1:0] walk_sc;
  epm_dram_addr_t                  walk_dram;
  logic           [  REGION_W-1:0] walk_region;
  epm_dec_req_t                    req_r;
  epm_dec_req_t                    req_nxt;
  epm_line_t                       data_r;
  logic                            write_back;

  epm_dram_map u_walk_map (
      .i_line  (walk_r),
      .o_sc    (walk_sc),
      .o_dram  (walk_dram),
      .o_region(walk_region)
  );

  // Cycles since the last scrub read was handed over, held at the top and
  // starting there after reset. It is compared with the live interval, so a
  // new SCRUB_CTRL applies to the interval under way. The walker finds its
  // next line during the interval and presents the read in the cycle the
  // interval ends, which is decided one cycle ahead.
  assign handoff       = (state_r == WALK_READ) && i_scrub_ready;
  assign interval_last = (i_cfg.interval == '0) ? '0 : i_cfg.interval - 1'b1;
  assign elapsed_next  = {1'b0, elapsed_r} + 1'b1;
  assign due_next      = (elapsed_r == '1) || (elapsed_next >= {1'b0, interval_last});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '1;
    end else if (handoff) begin
      elapsed_r <= '0;
    end else if (elapsed_r != '1) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // Ownership of walk_r, registered by the extent manager
  assign walk_extent = walk_r[EXTENT_LSB+:EXTENT_W];
  assign o_query_extent = walk_extent;
  assign o_query_region = walk_region;
  assign owned = (i_query_state == EXT_ACTIVE) || ((i_query_state == EXT_CLEARING) &&
                                                    i_query_cleared);

  assign next_region = {walk_r[DLINE_W-1:REGION_LSB] + 1'b1, REGION_LINE_W'(0)};
  assign next_extent = {walk_extent + 1'b1, EXTENT_LSB'(0)};

  assign write_back = i_scrub_line.valid && i_scrub_line.corrected && !i_scrub_line.poison &&
      !i_scrub_line.cancelled;

  // Look up the line, skip it if unowned, hold it until the interval ends,
  // read it, then write back a corrected line. An unowned Clearing extent is
  // skipped by region, any other by extent.
  always_comb begin
    state_nxt = state_r;
    walk_nxt  = walk_r;
    req_nxt   = req_r;
    case (state_r)
      WALK_IDLE: begin
        if (i_cfg.enable) begin
          state_nxt = WALK_LOOK;
        end
      end
      WALK_LOOK: begin
        state_nxt = WALK_DECIDE;
      end
      WALK_DECIDE: begin
        if (!i_cfg.enable) begin
          state_nxt = WALK_IDLE;
        end else if (owned && due_next) begin
          state_nxt      = WALK_READ;
          req_nxt        = '0;
          req_nxt.source = SRC_SCRUB;
          req_nxt.cls    = CLASS_BW;
          req_nxt.sc     = walk_sc;
          req_nxt.dram   = walk_dram;
          req_nxt.extent = walk_extent;
          req_nxt.region = walk_region;
        end else if (!owned) begin
          state_nxt = WALK_LOOK;
          walk_nxt  = (i_query_state == EXT_CLEARING) ? next_region : next_extent;
        end
      end
      WALK_READ: begin
        if (i_scrub_ready) begin
          state_nxt = WALK_WAIT;
          walk_nxt  = walk_r + 1'b1;
        end
      end
      WALK_WAIT: begin
        if (write_back) begin
          state_nxt        = WALK_WRITE;
          req_nxt.is_write = 1'b1;
        end else if (i_scrub_line.valid) begin
          state_nxt = i_cfg.enable ? WALK_LOOK : WALK_IDLE;
        end
      end
      WALK_WRITE: begin
        if (i_scrub_ready) begin
          state_nxt = i_cfg.enable ? WALK_LOOK : WALK_IDLE;
        end
      end
      default: state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
      walk_r  <= '0;
      req_r   <= '0;
    end else begin
      state_r <= state_nxt;
      walk_r  <= walk_nxt;
      req_r   <= req_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WALK_WAIT && write_back) begin
      data_r <= i_scrub_line.data;
    end
  end

  assign o_scrub_valid = (state_r == WALK_READ) || (state_r == WALK_WRITE);
  assign o_scrub_req   = req_r;
  assign o_scrub_data  = data_r;

  // ==========================================================================
  // Detection source
  // ==========================================================================

  // A data path reports a line one cycle after the tracker took it, and the
  // tracker hands a scrub line to the walker in the cycle it takes it, so a
  // report belongs to a scrub read exactly when its subchannel's line went to
  // the walker in the cycle before.
  logic            [SUBCHANNELS-1:0] scrub_taken_r;
  epm_err_report_t [    SOURCES-1:0] marked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_taken_r <= '0;
    end else begin
      scrub_taken_r <= '0;
      if (i_scrub_line.valid) begin
        scrub_taken_r[i_scrub_line.sc] <= 1'b1;
      end
    end
  end

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_mark
    always_comb begin
      marked[sc]       = i_ecc_report[sc];
      marked[sc].scrub = scrub_taken_r[sc];
    end
  end

  assign marked[SOURCES-1:SUBCHANNELS] = i_report;

  // ==========================================================================
  // Error counters
  // ==========================================================================

  // Reports are registered as one bit per source and counter, counted in the
  // next cycle and added in the same one. A clear drops everything before its
  // cycle and keeps the reports of that cycle.
  logic [COUNTERS-1:0][    SOURCES-1:0] hit_bits;
  logic [COUNTERS-1:0][    SOURCES-1:0] hit_bits_r;
  logic [COUNTERS-1:0][     HITS_W-1:0] hits;
  logic [COUNTERS-1:0]                  clear;
  logic [COUNTERS-1:0]                  clear_r;
  logic [COUNTERS-1:0][ERR_COUNT_W-1:0] count_r;
  logic [COUNTERS-1:0][ERR_COUNT_W-1:0] count_nxt;
  logic [COUNTERS-1:0][  ERR_COUNT_W:0] count_sum;

  for (genvar i = 0; i < SOURCES; i++) begin : g_hit
    logic ecc;

    assign ecc = marked[i].valid && (marked[i].kind inside {ERR_CE, ERR_UE});
    assign hit_bits[CNT_CE][i] = marked[i].valid && (marked[i].kind == ERR_CE);
    assign hit_bits[CNT_UE][i] = marked[i].valid && (marked[i].kind == ERR_UE);
    assign hit_bits[CNT_ACCESS][i] = marked[i].valid && (marked[i].kind == ERR_ACCESS);
    assign hit_bits[CNT_MALFORMED][i] = marked[i].valid && (marked[i].kind == ERR_MALFORMED);
    assign hit_bits[CNT_SCRUB_CE][i] = ecc && marked[i].scrub && (marked[i].kind == ERR_CE);
    assign hit_bits[CNT_SCRUB_UE][i] = ecc && marked[i].scrub && (marked[i].kind == ERR_UE);
  end

  assign clear = {{2{i_count_clear[CLEAR_SCRUB]}}, i_count_clear[CNT_MALFORMED:CNT_CE]};

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      hits[k]      = HITS_W'($countones(hit_bits_r[k]));
      count_sum[k] = {1'b0, count_r[k]} + (ERR_COUNT_W + 1)'(hits[k]);
      if (clear_r[k]) begin
        count_nxt[k] = ERR_COUNT_W'(hits[k]);
      end else if (count_sum[k][ERR_COUNT_W]) begin
        count_nxt[k] = '1;
      end else begin
        count_nxt[k] = count_sum[k][ERR_COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_bits_r <= '0;
      clear_r    <= '0;
      count_r    <= '0;
    end else begin
      hit_bits_r <= hit_bits;
      clear_r    <= clear;
      count_r    <= count_nxt;
    end
  end

  assign o_counts.ce        = count_r[CNT_CE];
  assign o_counts.ue        = count_r[CNT_UE];
  assign o_counts.access    = count_r[CNT_ACCESS];
  assign o_counts.malformed = count_r[CNT_MALFORMED];
  assign o_counts.scrub_ce  = count_r[CNT_SCRUB_CE];
  assign o_counts.scrub_ue  = count_r[CNT_SCRUB_UE];

  // ==========================================================================
  // First-error capture
  // ==========================================================================

  logic            [     SOURCES-1:0] capture_req;
  logic            [     SOURCES-1:0] capture_grant;
  logic            [SOURCE_IDX_W-1:0] capture_index;
  logic                               capture_found;
  logic                               armed_r;
  logic                               rearm;
  epm_err_report_t                    first_r;

  assign capture_req = hit_bits[CNT_CE] | hit_bits[CNT_UE] | hit_bits[CNT_ACCESS];

  epm_pick_first #(
      .N(SOURCES)
  ) u_capture_pick (
      .i_req  (capture_req),
      .o_grant(capture_grant),
      .o_index(capture_index),
      .o_valid(capture_found)
  );

  assign rearm = i_count_clear[CLEAR_REARM];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b1;
      first_r <= '0;
    end else if ((armed_r || rearm) && capture_found) begin
      armed_r <= 1'b0;
      first_r <= marked[capture_index];
    end else if (rearm) begin
      armed_r <= 1'b1;
      first_r <= '0;
    end
  end

  assign o_first = first_r;

  // ==========================================================================
  // Interrupt events
  // ==========================================================================

  logic [IRQ_W-1:0] irq_nxt;
  logic [IRQ_W-1:0] irq_r;

  always_comb begin
    irq_nxt               = '0;
    irq_nxt[IRQ_CE]       = (hit_bits[CNT_CE] != '0);
    irq_nxt[IRQ_UE]       = (hit_bits[CNT_UE] != '0);
    irq_nxt[IRQ_ACCESS]   = (hit_bits[CNT_ACCESS] != '0);
    irq_nxt[IRQ_MALFORM]  = (hit_bits[CNT_MALFORMED] != '0);
    irq_nxt[IRQ_PROTOCOL] = i_protocol_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= '0;
    end else begin
      irq_r <= irq_nxt;
    end
  end

  assign o_irq_events = irq_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_valid && !i_scrub_ready |=> o_scrub_valid && $stable(
      o_scrub_req
  ) && (!o_scrub_req.is_write || $stable(
      o_scrub_data
  )))
  else $error("epm_scrub: scrub request changed before it was accepted");

  a_line_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_line.valid |-> state_r == WALK_WAIT && i_scrub_line.sc == req_r.sc &&
      i_scrub_line.dram == req_r.dram)
  else $error("epm_scrub: scrub line without a matching scrub read");

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == WALK_DECIDE && state_nxt == WALK_READ |-> owned)
  else $error("epm_scrub: scrub read of a line without an owner");

  a_ecc_only_from_data_paths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit_bits[CNT_CE][SOURCES-1:SUBCHANNELS] | hit_bits[CNT_UE][SOURCES-1:SUBCHANNELS]) == '0)
  else $error("epm_scrub: ECC report from a source other than a data path");

  a_capture_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_found |-> capture_grant[capture_index])
  else $error("epm_scrub: capture grant and index disagree");

  a_capture_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !armed_r && !rearm |=> $stable(first_r))
  else $error("epm_scrub: first-error capture changed while not armed");

  for (genvar k = 0; k < COUNTERS; k++) begin : g_count_checks
    a_count_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !clear_r[k] |-> count_nxt[k] >= count_r[k])
    else $error("epm_scrub: error counter %0d went down without a clear", k);
  end
`endif

endmodule
