// ============================================================================
// epm_bank_state.sv  One bank's timers, open row and page timer
// ============================================================================

module epm_bank_state
  import epm_pkg::*;
  import epm_sched_pkg::*;
#(
    parameter logic [BANK_ID_W-1:0] BANK_ID = '0
) (
    input logic           i_clk,
    input logic           i_rst_n,
    // Rank-level loads, queue settings and entry indices are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input epm_loads_t     i_loads,
    input epm_sched_cfg_t i_cfg,

    // Commands issued this cycle
    input epm_sched_cmd_t i_col_cmd,
    input epm_sched_cmd_t i_row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bank terms of the readiness, before the rank and group terms
    output logic                  o_open,
    output logic      [ROW_W-1:0] o_row,
    output epm_need_t             o_act_need,
    output epm_need_t             o_pre_need,
    output epm_need_t             o_col_need,
    output logic                  o_page_expired,
    output logic                  o_page_keep
);

  localparam logic RANK = BANK_ID[BANK_ID_W-1];
  localparam logic [BG_W-1:0] BG = BANK_ID[BANK_W+:BG_W];
  localparam logic [BANK_W-1:0] BANK = BANK_ID[BANK_W-1:0];
  localparam int PAGE_W = 8;

  // ---- Command decode ----
  logic row_rank;
  logic row_bank;
  logic col_bank;
  logic act;
  logic pre;
  logic pre_cover;
  logic refab;
  logic refsb;
  logic rd;
  logic wr;
  logic auto_pre;

  assign row_rank = i_row_cmd.valid && (i_row_cmd.cmd.rank == RANK);
  assign row_bank = row_rank && (i_row_cmd.cmd.bg == BG) && (i_row_cmd.cmd.bank == BANK);
  assign col_bank  = i_col_cmd.valid && (i_col_cmd.cmd.rank == RANK) && (i_col_cmd.cmd.bg == BG) &&
      (i_col_cmd.cmd.bank == BANK);

  assign act = row_bank && (i_row_cmd.cmd.cmd == CMD_ACT);
  assign pre = row_bank && (i_row_cmd.cmd.cmd == CMD_PRE);
  assign pre_cover = row_rank && ((i_row_cmd.cmd.cmd == CMD_PREAB) ||
                                  ((i_row_cmd.cmd.cmd == CMD_PRESB) &&
                                   (i_row_cmd.cmd.bank == BANK)));
  assign refab = row_rank && (i_row_cmd.cmd.cmd == CMD_REFAB);
  assign refsb = row_rank && (i_row_cmd.cmd.cmd == CMD_REFSB) && (i_row_cmd.cmd.bank == BANK);
  assign rd = col_bank && (i_col_cmd.cmd.cmd == CMD_RD);
  assign wr = col_bank && (i_col_cmd.cmd.cmd == CMD_WR);
  assign auto_pre = col_bank && i_col_cmd.cmd.ap;

  // ---- Remaining clocks ----
  logic             open_r;
  logic             open_nxt;
  logic [ROW_W-1:0] row_r;
  logic [REM_W-1:0] act_rem_r;
  logic [REM_W-1:0] act_rem_nxt;
  logic [REM_W-1:0] pre_rem_r;
  logic [REM_W-1:0] pre_rem_nxt;
  logic [REM_W-1:0] col_rem_r;
  logic [REM_W-1:0] col_rem_nxt;
  logic [      1:0] row_slot;
  logic [      1:0] col_slot;
  logic             closing;

  assign row_slot = i_row_cmd.slot;
  assign col_slot = i_col_cmd.slot;

  // A precharge of a closed bank is a no-op and keeps the tRP start.
  assign closing  = open_r && (pre || pre_cover);

  // The scheduler sends at most one command to a bank in a cycle, so each
  // counter takes at most one load, chosen ahead of the compare.
  logic             act_load;
  logic [REM_W-1:0] act_distance;
  logic [      1:0] act_slot;
  logic             pre_load;
  logic [REM_W-1:0] pre_distance;
  logic [      1:0] pre_slot;

  always_comb begin
    act_load     = act || closing || refab || refsb || auto_pre;
    act_slot     = row_slot;
    act_distance = i_loads.refsb_act;
    if (act) begin
      act_distance = i_loads.act_act;
    end else if (closing) begin
      act_distance = i_loads.pre_act;
    end else if (refab) begin
      act_distance = i_loads.refab_act;
    end else if (auto_pre) begin
      act_distance = rd ? i_loads.rd_ap_act : i_loads.wr_ap_act;
      act_slot     = col_slot;
    end

    pre_load     = act || rd || wr;
    pre_slot     = act ? row_slot : col_slot;
    pre_distance = act ? i_loads.act_pre : (rd ? i_loads.rd_pre : i_loads.wr_pre);

    act_rem_nxt  = epm_rem_decay(act_rem_r);
    pre_rem_nxt  = epm_rem_decay(pre_rem_r);
    col_rem_nxt  = epm_rem_decay(col_rem_r);
    if (act_load) act_rem_nxt = epm_max_rem(act_rem_nxt, epm_rem_load(act_distance, act_slot));
    if (pre_load) pre_rem_nxt = epm_max_rem(pre_rem_nxt, epm_rem_load(pre_distance, pre_slot));
    if (act) col_rem_nxt = epm_max_rem(col_rem_nxt, epm_rem_load(i_loads.act_col, row_slot));

    open_nxt = open_r;
    if (act) open_nxt = 1'b1;
    if (pre || pre_cover || auto_pre) open_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      act_rem_r <= '0;
      pre_rem_r <= '0;
      col_rem_r <= '0;
    end else begin
      open_r    <= open_nxt;
      act_rem_r <= act_rem_nxt;
      pre_rem_r <= pre_rem_nxt;
      col_rem_r <= col_rem_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act) row_r <= i_row_cmd.cmd.row;
  end

  // ---- Page timer ----
  // The timeout halves after a precharge that comes before it runs out, and
  // grows after a second column command to the same open row or an ACT that
  // reopens the row the last auto-precharge or timer precharge closed.
  logic [PAGE_W-1:0] idle_r;
  logic [PAGE_W-1:0] idle_nxt;
  logic [PAGE_W-1:0] timeout_r;
  logic [PAGE_W-1:0] timeout_nxt;
  logic [PAGE_W-1:0] timeout;
  logic [PAGE_W-1:0] grown;
  logic [PAGE_W-1:0] shrunk;
  logic              used_r;
  logic              used_nxt;
  logic              expired_r;
  logic              reopen_r;
  logic              reopen_nxt;
  logic [ ROW_W-1:0] reopen_row_r;
  logic [ ROW_W-1:0] reopen_row_nxt;
  logic              keep_r;

  function automatic logic [PAGE_W-1:0] page_limit(input logic [PAGE_W-1:0] value);
    if (!i_cfg.page_adaptive) return i_cfg.page_max;
    if (value < i_cfg.page_min) return i_cfg.page_min;
    if (value > i_cfg.page_max) return i_cfg.page_max;
    return value;
  endfunction

  always_comb begin
    timeout = page_limit(timeout_r);
    grown   = (timeout >= (i_cfg.page_max >> 1)) ? i_cfg.page_max : {timeout[PAGE_W-2:0], 1'b1};
    shrunk  = ((timeout >> 1) <= i_cfg.page_min) ? i_cfg.page_min : (timeout >> 1);

    idle_nxt       = (idle_r == '1) ? idle_r : idle_r + 1'b1;
    used_nxt       = used_r;
    timeout_nxt    = timeout_r;
    reopen_nxt     = reopen_r;
    reopen_row_nxt = reopen_row_r;
    if (act) begin
      idle_nxt   = '0;
      used_nxt   = 1'b0;
      reopen_nxt = 1'b0;
      if (reopen_r && (i_row_cmd.cmd.row == reopen_row_r)) timeout_nxt = grown;
    end
    if (rd || wr) begin
      idle_nxt = '0;
      used_nxt = 1'b1;
      if (used_r) timeout_nxt = grown;
    end
    if (auto_pre || (pre && open_r && expired_r)) begin
      reopen_nxt     = 1'b1;
      reopen_row_nxt = row_r;
    end
    if (pre && open_r && !expired_r) begin
      timeout_nxt = shrunk;
      reopen_nxt  = 1'b0;
    end
    if (closing && !pre) reopen_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r    <= '0;
      timeout_r <= '0;
      used_r    <= 1'b0;
      expired_r <= 1'b0;
      reopen_r  <= 1'b0;
      keep_r    <= 1'b0;
    end else begin
      idle_r    <= idle_nxt;
      timeout_r <= timeout_nxt;
      used_r    <= used_nxt;
      expired_r <= open_nxt && (idle_nxt >= timeout);
      reopen_r  <= reopen_nxt;
      keep_r    <= page_limit(timeout_nxt) > i_cfg.page_min;
    end
  end

  always_ff @(posedge i_clk) begin
    reopen_row_r <= reopen_row_nxt;
  end

  // ---- Readiness terms ----
  // A closed bank takes a multi-bank precharge once its tRP, tRC and refresh
  // have run out.
  assign o_open         = open_r;
  assign o_row          = row_r;
  assign o_act_need     = epm_rem_need(act_rem_r);
  assign o_pre_need     = epm_rem_need(open_r ? pre_rem_r : act_rem_r);
  assign o_col_need     = epm_rem_need(col_rem_r);
  assign o_page_expired = expired_r;
  assign o_page_keep    = keep_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_act_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> !open_r &&
                   act_rem_r <= REM_W'(row_slot))
  else $error("epm_bank_state: ACT to an open bank or before its tRP, tRC or refresh end");

  a_col_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd || wr) |-> open_r &&
                   i_col_cmd.cmd.row == row_r && col_rem_r <= REM_W'(col_slot) && !act && !pre)
  else $error("epm_bank_state: column command to a closed bank, another row or before tRCD");

  a_pre_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pre || closing) |-> !(rd || wr) &&
                   pre_rem_r <= REM_W'(row_slot))
  else $error("epm_bank_state: precharge before tRAS, tRTP or tWR, or with a column command");

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {act, closing, refab, refsb, auto_pre}
  ) && $onehot0(
      {act, rd, wr}
  ))
  else $error("epm_bank_state: two commands load one bank counter in a cycle");

  a_refresh_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (refab || refsb) |-> !open_r)
  else $error("epm_bank_state: refresh of an open bank");
`endif

endmodule
