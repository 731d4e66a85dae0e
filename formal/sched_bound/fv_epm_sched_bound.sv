// ============================================================================
// fv_epm_sched_bound.sv  Formal harness of the aged-request issue bound
// ============================================================================

module fv_epm_sched_bound
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter  int ENTRIES = 1,
    parameter  int BGS     = 1,
    parameter  int ROWS    = 2,
    localparam int INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int PICK_W  = (BGS > 1) ? $clog2(BGS) : 1,
    localparam int LINE_W  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic               clk,
    input logic               alloc_valid,
    input logic               alloc_write,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [ PICK_W-1:0] alloc_bg,
    input logic [ LINE_W-1:0] alloc_row
);

  // ---- Settings ----
  // Watermarks and page timer settings are any constants
  (* anyconst *) logic [5:0] wr_high;
  (* anyconst *) logic [5:0] wr_low;
  (* anyconst *) logic [7:0] page_min;
  (* anyconst *) logic [7:0] page_max;
  (* anyconst *) logic       page_adaptive;

  // Small timings in DRAM clocks. One term T_AGE + T_DIR is 58 core cycles.
  // Both age caps are 0, so every request is aged from the cycle it enters.
  epm_timing_t    timing;
  epm_sched_cfg_t cfg;

  always_comb begin
    timing            = '0;
    timing.t_rcd      = 8'd4;
    timing.t_rp       = 8'd4;
    timing.t_ras      = 8'd8;
    timing.t_rc       = 8'd12;
    timing.t_rrd_s    = 8'd2;
    timing.t_rrd_l    = 8'd4;
    timing.t_faw      = 8'd8;
    timing.t_rtp      = 8'd4;
    timing.t_ccd_s    = 8'd8;
    timing.t_ccd_l    = 8'd8;
    timing.t_ccd_l_wr = 8'd8;
    timing.t_wr       = 8'd4;
    timing.t_wtr_s    = 8'd2;
    timing.t_wtr_l    = 8'd4;
    timing.t_rtw      = 8'd12;
    timing.t_rtrs     = 8'd2;
    timing.cl         = 8'd8;
    timing.cwl        = 8'd6;
    timing.t_refsbrd  = 8'd8;
    timing.rd_lat     = 8'd8;
    timing.wr_lat     = 8'd6;
    timing.t_rfc      = 12'd16;
    timing.t_rfcsb    = 12'd16;

    cfg               = '0;
    cfg.wr_high       = wr_high;
    cfg.wr_low        = wr_low;
    cfg.page_min      = page_min;
    cfg.page_max      = page_max;
    cfg.page_adaptive = page_adaptive;
  end

  // ---- Reset in the first cycle only ----
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_r <= 1'b1;

  assign rst_n = started_r;

  // ---- Requests ----
  // Bandwidth-class requests to rank 0, bank 0 of the first bank groups and
  // the first rows, into the first entries of each queue. The fields are
  // narrowed here rather than assumed, so that the unused entries and banks
  // keep their reset state and drop out of the model.
  epm_sched_alloc_t alloc;

  always_comb begin
    alloc          = '0;
    alloc.valid    = alloc_valid;
    alloc.is_write = alloc_write;
    alloc.index    = (ENTRIES > 1) ? ENTRY_W'(alloc_index) : '0;
    alloc.dram.bg  = (BGS > 1) ? BG_W'(alloc_bg) : '0;
    alloc.dram.row = (ROWS > 1) ? ROW_W'(alloc_row) : '0;
    alloc.cls      = CLASS_BW;
  end

  // ---- Design ----
  epm_col_issue_t col_issue;
  epm_bank_vec_t  bank_ready;
  epm_bank_vec_t  bank_timed;
  epm_rank_vec_t  rank_ready;
  epm_sched_cmd_t col_cmd;
  epm_sched_cmd_t row_cmd;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           ref_done;
  epm_lat_wait_t  lat_wait;
  logic           fw_done;
  /* verilator lint_on UNUSEDSIGNAL */

  epm_sched u_sched (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_timing      (timing),
      .i_cfg         (cfg),
      .i_drain_writes(1'b0),
      .i_alloc       (alloc),
      .i_wr_blocked  ('0),
      .o_col_issue   (col_issue),
      .i_bank        (bank_ready),
      .i_rank        (rank_ready),
      .i_ref_req     ('0),
      .i_ref_keep    (1'b0),
      .o_ref_done    (ref_done),
      .o_lat_wait    (lat_wait),
      .i_fw_issue    ('0),
      .i_fw_pause    (1'b0),
      .o_fw_done     (fw_done),
      .o_col_cmd     (col_cmd),
      .o_row_cmd     (row_cmd)
  );

  epm_bank_timing u_bank_timing (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_timing (timing),
      .i_cfg    (cfg),
      .i_col_cmd(col_cmd),
      .i_row_cmd(row_cmd),
      .o_bank   (bank_timed),
      .o_rank   (rank_ready)
  );

  // ---- Banks in use ----
  // Requests reach only the banks below. The others are shown to the
  // scheduler as closed banks that take no command, which is their state
  // while no command reaches them, and the check below makes sure none does.
  // Their timing state then drops out of the model.
  function automatic logic bank_used(input logic [BANK_ID_W-1:0] bank_id);
    return !bank_id[BANK_ID_W-1] && (bank_id[BANK_W+:BG_W] < BG_W'(BGS)) &&
        (bank_id[BANK_W-1:0] == '0);
  endfunction

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_ready[b] = bank_used(BANK_ID_W'(b)) ? bank_timed[b] : '0;
  end

  p_col_bank_used :
  assert property (@(posedge clk) !rst_n || !col_cmd.valid ||
                   bank_used({col_cmd.cmd.rank, col_cmd.cmd.bg, col_cmd.cmd.bank}));
  p_row_bank_used :
  assert property (@(posedge clk) !rst_n || !row_cmd.valid ||
                   bank_used({row_cmd.cmd.rank, row_cmd.cmd.bg, row_cmd.cmd.bank}));

  epm_sched_bound_props #(
      .ENTRIES(ENTRIES)
  ) u_props (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_timing      (timing),
      .i_cfg         (cfg),
      .i_drain_writes(1'b0),
      .i_alloc       (alloc),
      .i_wr_blocked  ('0),
      .i_col_issue   (col_issue),
      .i_ref_req     ('0),
      .i_fw_issue    ('0),
      .i_fw_pause    (1'b0)
  );

  m_watermarks :
  assume property (@(posedge clk) wr_low < wr_high);

  // ---- Free entries ----
  // The tracker allocates only free entries
  logic [ENTRIES-1:0] rd_busy_r;
  logic [ENTRIES-1:0] wr_busy_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_r <= '0;
      wr_busy_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (col_issue.valid && !col_issue.is_write && (col_issue.index == ENTRY_W'(e))) begin
          rd_busy_r[e] <= 1'b0;
        end
        if (col_issue.valid && col_issue.is_write && (col_issue.index == ENTRY_W'(e))) begin
          wr_busy_r[e] <= 1'b0;
        end
        if (alloc.valid && !alloc.is_write && (alloc.index == ENTRY_W'(e))) rd_busy_r[e] <= 1'b1;
        if (alloc.valid && alloc.is_write && (alloc.index == ENTRY_W'(e))) wr_busy_r[e] <= 1'b1;
      end
    end
  end

  m_alloc_free :
  assume property (@(posedge clk) !alloc_valid ||
                   !(alloc_write ? wr_busy_r[alloc.index] : rd_busy_r[alloc.index]));

endmodule
