// ============================================================================
// epm_sched_special.sv  Refresh and firmware command picks
// ============================================================================

module epm_sched_special
  import epm_pkg::*;
  import epm_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Readiness for two cycles on
    input epm_bank_vec_t i_bank,
    input epm_rank_vec_t i_rank,

    // Requests
    input epm_ref_req_t  i_ref_req,
    input epm_lat_wait_t i_lat_wait,
    input epm_fw_issue_t i_fw_issue,
    input logic          i_fw_go,

    // First-stage pick, registered
    output epm_special_t o_cand
);

  localparam int RANK_BANKS = BANK_GROUPS * BANKS_PER_BG;

  typedef struct packed {
    logic      open;
    logic      pre_ok;
    epm_need_t pre_need;
  } cover_t;

  // ---- Readiness stage ----
  // Multi-bank precharges need every covered bank ready, open or not.
  cover_t        [RANKS-1:0]                   rank_cover_r;
  cover_t        [RANKS-1:0][BANKS_PER_BG-1:0] index_cover_r;
  epm_rank_vec_t                               rank_r;

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    logic           [BANKS_PER_BG-1:0][BANK_GROUPS-1:0]                  open;
    logic           [BANKS_PER_BG-1:0][BANK_GROUPS-1:0]                  pre_ok;
    logic           [BANKS_PER_BG-1:0][      SLOTS-1:0][BANK_GROUPS-1:0] late;
    epm_need_mask_t                                                      index_mask [BANKS_PER_BG];
    epm_need_mask_t                                                      rank_mask;
    cover_t                                                              index_cover[BANKS_PER_BG];
    cover_t                                                              rank_cover;

    for (genvar i = 0; i < BANKS_PER_BG; i++) begin : g_index
      for (genvar g = 0; g < BANK_GROUPS; g++) begin : g_group
        localparam int B = r * RANK_BANKS + g * BANKS_PER_BG + i;
        epm_need_mask_t bank_mask;

        assign open[i][g]   = i_bank[B].open;
        assign pre_ok[i][g] = i_bank[B].pre_ok;
        assign bank_mask    = epm_need_mask({1'b0, i_bank[B].pre_slot});

        for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
          assign late[i][slot][g] = bank_mask[slot];
        end
      end

      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
        assign index_mask[i][slot] = |late[i][slot];
      end

      assign index_cover[i].open     = |open[i];
      assign index_cover[i].pre_ok   = &pre_ok[i];
      assign index_cover[i].pre_need = epm_mask_need(index_mask[i]);
    end

    always_comb begin
      rank_mask = '0;
      for (int i = 0; i < BANKS_PER_BG; i++) rank_mask = rank_mask | index_mask[i];
    end

    assign rank_cover.open     = |open;
    assign rank_cover.pre_ok   = &pre_ok;
    assign rank_cover.pre_need = epm_mask_need(rank_mask);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rank_cover_r[r] <= '0;
        for (int i = 0; i < BANKS_PER_BG; i++) index_cover_r[r][i] <= '0;
      end else begin
        rank_cover_r[r] <= rank_cover;
        for (int i = 0; i < BANKS_PER_BG; i++) index_cover_r[r][i] <= index_cover[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_r <= '0;
    end else begin
      rank_r <= i_rank;
    end
  end

  // ---- Refresh step ----
  // Close the target banks first, then refresh. Before it is urgent a
  // refresh touches no bank where a latency-class read waits.
  epm_special_t refresh_step;
  logic         ref_allowed;
  cover_t       ref_cover;

  always_comb begin
    refresh_step = '0;
    if (i_ref_req.same_bank) begin
      ref_cover   = index_cover_r[i_ref_req.rank][i_ref_req.bank];
      ref_allowed = i_ref_req.urgent || !i_lat_wait[{i_ref_req.rank, i_ref_req.bank}];
    end else begin
      ref_cover = rank_cover_r[i_ref_req.rank];
      ref_allowed = i_ref_req.urgent ||
          (i_lat_wait[i_ref_req.rank*BANKS_PER_BG+:BANKS_PER_BG] == '0);
    end

    refresh_step.cmd.rank = i_ref_req.rank;
    refresh_step.cmd.bank = i_ref_req.bank;
    refresh_step.urgent   = i_ref_req.urgent;
    if (ref_cover.open) begin
      refresh_step.valid   = ref_cover.pre_ok;
      refresh_step.cmd.cmd = i_ref_req.same_bank ? CMD_PRESB : CMD_PREAB;
      refresh_step.slot    = ref_cover.pre_need;
    end else if (i_ref_req.same_bank) begin
      refresh_step.valid    = rank_r[i_ref_req.rank].refsb_ok[i_ref_req.bank];
      refresh_step.cmd.cmd  = CMD_REFSB;
      refresh_step.slot     = {1'b0, rank_r[i_ref_req.rank].refsb_slot};
      refresh_step.finishes = 1'b1;
    end else begin
      refresh_step.valid    = rank_r[i_ref_req.rank].refab_ok;
      refresh_step.cmd.cmd  = CMD_REFAB;
      refresh_step.slot     = {1'b0, rank_r[i_ref_req.rank].refab_slot};
      refresh_step.finishes = 1'b1;
    end
    refresh_step.valid = refresh_step.valid && i_ref_req.valid && ref_allowed;
  end

  // ---- Firmware step ----
  // MRW, MPC and REFab wait for an idle rank and close its open banks with
  // a PREab first.
  epm_special_t fw_step;
  cover_t       fw_cover;

  always_comb begin
    fw_step         = '0;
    fw_cover        = rank_cover_r[i_fw_issue.cmd.rank];
    fw_step.cmd     = i_fw_issue.cmd;
    fw_step.from_fw = 1'b1;
    if ((i_fw_issue.cmd.cmd == CMD_PREAB) || fw_cover.open) begin
      fw_step.valid    = fw_cover.pre_ok;
      fw_step.cmd.cmd  = CMD_PREAB;
      fw_step.slot     = fw_cover.pre_need;
      fw_step.finishes = (i_fw_issue.cmd.cmd == CMD_PREAB);
    end else begin
      fw_step.valid    = rank_r[i_fw_issue.cmd.rank].refab_ok;
      fw_step.slot     = {1'b0, rank_r[i_fw_issue.cmd.rank].refab_slot};
      fw_step.finishes = 1'b1;
    end
    fw_step.valid = fw_step.valid && i_fw_issue.valid && i_fw_go;
  end

  // ---- Pick ----
  // An urgent refresh goes first, then firmware, then a refresh that can
  // still wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand <= '0;
    end else if (refresh_step.valid && refresh_step.urgent) begin
      o_cand <= refresh_step;
    end else if (fw_step.valid) begin
      o_cand <= fw_step;
    end else begin
      o_cand <= refresh_step;
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_fw_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fw_issue.valid |->
    (i_fw_issue.cmd.cmd inside {CMD_MRW, CMD_MPC, CMD_PREAB, CMD_REFAB}))
  else $error("epm_sched_special: firmware command of an unexpected kind");

  a_cand_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cand.valid |-> epm_is_wide(
      o_cand.cmd.cmd
  ))
  else $error("epm_sched_special: refresh or firmware pick is a single-bank command");
`endif

endmodule
