// ============================================================================
// epm_refresh.sv  Refresh engine and firmware command queue
// ============================================================================

module epm_refresh
  import epm_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_enable,
    input epm_refresh_cfg_t i_cfg,
    input epm_timing_t      i_timing,
    input logic             i_temp_hot,

    // Refresh requests to the scheduler
    output epm_ref_req_t  o_ref_req,
    output logic          o_ref_keep,
    input  logic          i_ref_done,
    input  epm_lat_wait_t i_lat_wait,

    // Firmware command queue
    input  logic                i_fw_push,
    input  epm_fw_cmd_t         i_fw_cmd,
    output logic          [4:0] o_fw_count,
    output epm_fw_issue_t       o_fw_issue,
    output logic                o_fw_pause,
    input  logic                i_fw_done,
    output logic                o_fw_idle
);

  localparam int COUNT_W = REFI_W + 1;
  localparam int OWED_W = $bits(i_cfg.postpone_max);

  // ---- Firmware queue ----
  epm_fw_queue u_fw_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_fw_push),
      .i_cmd  (i_fw_cmd),
      .o_count(o_fw_count),
      .o_issue(o_fw_issue),
      .i_done (i_fw_done),
      .o_pause(o_fw_pause),
      .o_idle (o_fw_idle)
  );

  // ---- Refresh windows ----
  // Each rank earns a credit at the end of every window. The window is
  // tREFI, or half of it while the temperature flag is set, sampled at each
  // window end. Rank 1 runs half a window behind rank 0, so the two ranks
  // do not fall due together. A mode change restarts every count.
  logic               run;
  logic               mode_r;
  logic               restart;
  logic [ REFI_W-1:0] period_sel;
  logic [COUNT_W-1:0] count_r    [RANKS];
  logic [ REFI_W-1:0] period_r   [RANKS];
  logic [  RANKS-1:0] earn;

  assign run        = i_enable && i_cfg.enable;
  assign restart    = !run || (mode_r != i_cfg.same_bank);
  assign period_sel = i_temp_hot ? (i_cfg.t_refi >> 1) : i_cfg.t_refi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= 1'b0;
    end else begin
      mode_r <= i_cfg.same_bank;
    end
  end

  for (genvar r = 0; r < RANKS; r++) begin : g_window
    logic [COUNT_W-1:0] sum;

    assign sum     = count_r[r] + COUNT_W'(SLOTS);
    assign earn[r] = !restart && (sum >= COUNT_W'(period_r[r]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[r]  <= '0;
        period_r[r] <= '0;
      end else if (restart) begin
        count_r[r]  <= (r == 0) ? '0 : COUNT_W'(period_sel >> 1);
        period_r[r] <= period_sel;
      end else if (earn[r]) begin
        count_r[r]  <= sum - COUNT_W'(period_r[r]);
        period_r[r] <= period_sel;
      end else begin
        count_r[r] <= sum;
      end
    end
  end

  // ---- Owed refreshes ----
  // In same-bank mode a credit is one round of four REFsb, one per bank
  // index in any order, and the round's done mask records the indices
  // already refreshed.
  logic         [      OWED_W-1:0] owed_r [RANKS];
  logic         [BANKS_PER_BG-1:0] done_r [RANKS];
  logic         [       RANKS-1:0] finish;
  logic         [       RANKS-1:0] urgent;
  epm_ref_req_t                    req_r;

  for (genvar r = 0; r < RANKS; r++) begin : g_owed
    logic [BANKS_PER_BG-1:0] done_set;
    logic                    round_end;
    logic [      OWED_W-1:0] owed_less;

    assign finish[r] = i_ref_done && (req_r.rank == 1'(r));
    assign done_set = done_r[r] | (BANKS_PER_BG'(1) << req_r.bank);
    assign round_end = !req_r.same_bank || (done_set == '1);
    assign owed_less = (finish[r] && round_end) ? owed_r[r] - 1'b1 : owed_r[r];

    // Urgent one credit before the limit
    assign urgent[r]  = (owed_r[r] != '0) &&
        ({1'b0, owed_r[r]} + 1'b1 >= {1'b0, i_cfg.postpone_max});

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || restart) begin
        owed_r[r] <= '0;
        done_r[r] <= '0;
      end else begin
        owed_r[r] <= (earn[r] && (owed_less != '1)) ? owed_less + 1'b1 : owed_less;
        if (finish[r] && req_r.same_bank) done_r[r] <= round_end ? '0 : done_set;
      end
    end
  end

  // ---- Refresh in progress ----
  // A latency-class read that arrives behind a REFsb waits out tRFCsb, and
  // another REFsb of the rank would then hold its ACT back by tREFSBRD as
  // well. A refresh that can still wait does not start while such a read
  // waits, up to the read's ACT and tRCD.
  localparam int BUSY_W = TIM_LONG_W + 1;

  logic [BUSY_W-1:0] busy_r      [RANKS];
  logic [BANK_W-1:0] busy_index_r[RANKS];
  logic [ RANKS-1:0] behind;

  for (genvar r = 0; r < RANKS; r++) begin : g_busy
    assign behind[r] = (busy_r[r] != '0) && i_lat_wait[{1'(r), busy_index_r[r]}];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[r]       <= '0;
        busy_index_r[r] <= '0;
      end else if (finish[r] && req_r.same_bank) begin
        busy_r[r]       <= BUSY_W'(i_timing.t_rfcsb) + BUSY_W'(i_timing.t_rcd);
        busy_index_r[r] <= req_r.bank;
      end else begin
        busy_r[r] <= (busy_r[r] > BUSY_W'(SLOTS)) ? busy_r[r] - BUSY_W'(SLOTS) : '0;
      end
    end
  end

  // ---- Target choice ----
  // A same-bank refresh takes the first index of the round with no
  // latency-class read waiting. Only an urgent one takes a waited-on index.
  logic [ RANKS-1:0] ready;
  logic [BANK_W-1:0] index [RANKS];

  for (genvar r = 0; r < RANKS; r++) begin : g_target
    logic [BANKS_PER_BG-1:0] left;
    logic [BANKS_PER_BG-1:0] calm;
    logic [BANKS_PER_BG-1:0] pool;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANKS_PER_BG-1:0] grant;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    found;

    assign left = ~done_r[r];
    assign calm = left & ~i_lat_wait[r*BANKS_PER_BG+:BANKS_PER_BG];
    assign pool = ((calm == '0) && urgent[r]) ? left : calm;

    epm_pick_first #(
        .N(BANKS_PER_BG)
    ) u_index_pick (
        .i_req  (pool),
        .o_grant(grant),
        .o_index(index[r]),
        .o_valid(found)
    );

    assign ready[r] = (owed_r[r] != '0) && (i_cfg.same_bank ? (found && (urgent[r] || !behind[r])) :
        (urgent[r] || (i_lat_wait[r*BANKS_PER_BG+:BANKS_PER_BG] == '0)));
  end

  // Urgent first, then the rank that owes more, then rank 0
  logic pick_rank;

  always_comb begin
    if (ready[0] && ready[1]) begin
      if (urgent[0] != urgent[1]) pick_rank = urgent[1];
      else pick_rank = (owed_r[1] > owed_r[0]);
    end else begin
      pick_rank = ready[1] && !ready[0];
    end
  end

  // ---- Request ----
  // A request stays put until it is issued. Before it is urgent it is
  // withdrawn when a latency-class read waits on its banks, or when the
  // other rank turns urgent. Every change passes through an idle cycle.
  logic         target_waited;
  logic         keep;
  epm_ref_req_t req_nxt;

  assign target_waited = req_r.same_bank ? i_lat_wait[{req_r.rank, req_r.bank}] :
      (i_lat_wait[req_r.rank*BANKS_PER_BG+:BANKS_PER_BG] != '0);
  assign keep = req_r.valid && (urgent[req_r.rank] || (!target_waited && !behind[req_r.rank] &&
                                                     !(ready[!req_r.rank] && urgent[!req_r.rank])));

  always_comb begin
    req_nxt = '0;
    if (restart || i_ref_done) begin
      req_nxt = '0;
    end else if (keep) begin
      req_nxt        = req_r;
      req_nxt.urgent = urgent[req_r.rank];
    end else if (!req_r.valid && ready[pick_rank]) begin
      req_nxt.valid     = 1'b1;
      req_nxt.same_bank = i_cfg.same_bank;
      req_nxt.rank      = pick_rank;
      req_nxt.bank      = i_cfg.same_bank ? index[pick_rank] : '0;
      req_nxt.urgent    = urgent[pick_rank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else begin
      req_r <= req_nxt;
    end
  end

  assign o_ref_req  = req_r;

  // The scheduler registers this, so that it can issue a request that the
  // engine will not withdraw without a path from the request to its command.
  assign o_ref_keep = keep && !restart;

  // ---- Unused ----
  // The refresh windows count DRAM clocks directly, and only two timings of
  // the set are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  epm_timing_t unused_timing;
  assign unused_timing = i_timing;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_done |-> req_r.valid)
  else $error("epm_refresh: refresh done without a request");

  a_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
    (owed_r[0] <= i_cfg.postpone_max) && (owed_r[1] <= i_cfg.postpone_max))
  else $error("epm_refresh: owed refreshes beyond the programmed postponement");

  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !run)
    i_cfg.t_refi >= REFI_W'(4 * SLOTS))
  else $error("epm_refresh: tREFI too short for the window counters");

  a_urgent_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || restart)
    req_r.valid && req_r.urgent && !i_ref_done |=> req_r.valid && req_r.urgent)
  else $error("epm_refresh: urgent refresh withdrawn before it issued");
`endif

endmodule
