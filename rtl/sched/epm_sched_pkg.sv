// ============================================================================
// epm_sched_pkg.sv  Scheduler and timing tracker internal types
// ============================================================================

package epm_sched_pkg;

  import epm_pkg::*;

  // ---- Widths ----
  localparam int REM_W = TIM_LONG_W + 1;
  localparam int GAP_W = TIM_W + 3;
  localparam int NEED_W = 3;

  // ---- DRAM clocks ----
  // A counter value of cycle c counts from slot 0 of that cycle. The tracker
  // takes a command into its counters one cycle after it issued, and works
  // out readiness in cycle k-1 for a command issued in cycle k+2, whose slot
  // 0 lies LOOKAHEAD clocks on. The scheduler checks the commands of the
  // HISTORY cycles that the counters have not yet seen.
  localparam int CYCLE_CLOCKS = SLOTS;
  localparam int HISTORY = 4;
  localparam int LOOKAHEAD = HISTORY * SLOTS;
  localparam int BURST_CLOCKS = BURST_BEATS / 2;

  // Batch of one bus direction, in column commands and in core cycles
  localparam int BATCH_COLS = 4;
  localparam int BATCH_CYCLES = 16;

  // Earliest slot in the issue cycle, NOT_THIS_CYCLE when none fits
  typedef logic [NEED_W-1:0] epm_need_t;
  localparam epm_need_t NOT_THIS_CYCLE = 3'd4;

  // ---- Column relations ----
  localparam int REL_SAME_BG = 0;
  localparam int REL_OTHER_BG = 1;
  localparam int REL_OTHER_RANK = 2;
  localparam int RELATIONS = 3;

  typedef logic [GAP_W-1:0] epm_gap_t;

  // Least distance between two column commands: [first is WR][second is WR][relation]
  typedef epm_gap_t [1:0][1:0][RELATIONS-1:0] epm_col_gaps_t;

  // ---- Timing loads ----
  // Distances in DRAM clocks loaded into the remaining-time counters
  typedef struct packed {
    logic [REM_W-1:0] act_act;
    logic [REM_W-1:0] act_pre;
    logic [REM_W-1:0] act_col;
    logic [REM_W-1:0] pre_act;
    logic [REM_W-1:0] rd_pre;
    logic [REM_W-1:0] wr_pre;
    logic [REM_W-1:0] rd_ap_act;
    logic [REM_W-1:0] wr_ap_act;
    logic [REM_W-1:0] refab_act;
    logic [REM_W-1:0] refsb_act;
    logic [REM_W-1:0] refsb_rank;
    logic [REM_W-1:0] rrd_s;
    logic [REM_W-1:0] rrd_l;
    logic [REM_W-1:0] faw;
  } epm_loads_t;

  // ---- Selection candidates ----
  typedef struct packed {
    logic         valid;
    epm_need_t    slot;
    epm_phy_cmd_t cmd;
    logic         is_write;
    epm_entry_t   index;
    logic         lat;
    logic         aged;
    logic         keep;
  } epm_cand_t;

  // Readiness bits of one bank as the queue entries see them. Every bit
  // already excludes held banks. A claim marks a bank whose open row must
  // close for a waiting miss, a latency-class read or an aged or draining
  // entry. The free bits say that no queued hit of at least that rank
  // keeps the row.
  typedef struct packed {
    logic rd_ok;
    logic wr_ok;
    logic act_ok;
    logic pre_ok;
    logic pre_free;
    logic pre_aged;
    logic pre_lat;
    logic lat_claim;
    logic aged_claim;
  } epm_bank_view_t;

  typedef epm_bank_view_t [BANKS-1:0] epm_view_vec_t;

  // Earliest slots of one bank, looked up for the picked entries only
  typedef struct packed {
    logic [1:0] rd_slot;
    logic [1:0] wr_slot;
    logic [1:0] act_slot;
    logic [1:0] pre_slot;
  } epm_bank_slots_t;

  typedef epm_bank_slots_t [BANKS-1:0] epm_slots_vec_t;

  // Bank of a recent or pending command that holds other picks off
  typedef struct packed {
    logic                 valid;
    logic [BANK_ID_W-1:0] bank;
  } epm_bank_ref_t;

  localparam int NEAR_ROW = 5;
  localparam int NEAR_COL = 2;

  // Refresh or firmware command ready for the row slot
  typedef struct packed {
    logic         valid;
    epm_need_t    slot;
    epm_phy_cmd_t cmd;
    logic         from_fw;
    logic         urgent;
    logic         finishes;
  } epm_special_t;

  // ---- Helpers ----
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic epm_bank_ref_t epm_bank_ref(input logic valid, input epm_phy_cmd_t cmd);
    epm_bank_ref_t ref_bank;
    ref_bank.valid = valid;
    ref_bank.bank  = {cmd.rank, cmd.bg, cmd.bank};
    return ref_bank;
  endfunction

  // One bit per bank, set by compares so that no shifter is built
  function automatic logic [BANKS-1:0] epm_bank_decode(input logic [BANK_ID_W-1:0] id);
    logic [BANKS-1:0] banks;
    for (int b = 0; b < BANKS; b++) banks[b] = (id == BANK_ID_W'(b));
    return banks;
  endfunction

  // Banks that a command changes, or holds off for the pick history
  function automatic logic [BANKS-1:0] epm_bank_touch(input logic valid, input epm_phy_cmd_t cmd);
    logic [BANKS-1:0] banks;
    banks = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_ID_W-1:0] id;
      logic                 same_rank;
      logic                 same_index;
      id         = BANK_ID_W'(b);
      same_rank  = (id[BANK_ID_W-1] == cmd.rank);
      same_index = (id[BANK_W-1:0] == cmd.bank);
      case (cmd.cmd)
        CMD_ACT, CMD_PRE, CMD_RD, CMD_WR: banks[b] = (id == {cmd.rank, cmd.bg, cmd.bank});
        CMD_PREAB, CMD_REFAB, CMD_MRW, CMD_MPC: banks[b] = same_rank;
        CMD_PRESB, CMD_REFSB: banks[b] = same_rank && same_index;
        default: banks[b] = 1'b0;
      endcase
    end
    return valid ? banks : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [REM_W-1:0] epm_max_rem(input logic [REM_W-1:0] first,
                                                   input logic [REM_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  function automatic logic [REM_W-1:0] epm_rem_decay(input logic [REM_W-1:0] rem);
    return (rem > REM_W'(CYCLE_CLOCKS)) ? rem - REM_W'(CYCLE_CLOCKS) : '0;
  endfunction

  // Remaining clocks for the next cycle after a command in this cycle's slot
  function automatic logic [REM_W-1:0] epm_rem_load(input logic [REM_W-1:0] distance,
                                                    input logic [1:0] slot);
    logic [REM_W:0] total;
    total = {1'b0, distance} + (REM_W + 1)'(slot);
    return (total > (REM_W + 1)'(CYCLE_CLOCKS)) ? REM_W'(total - (REM_W + 1)'(CYCLE_CLOCKS)) : '0;
  endfunction

  // Earliest slot in the issue cycle for a counter value of this cycle
  function automatic epm_need_t epm_rem_need(input logic [REM_W-1:0] rem);
    if (rem <= REM_W'(LOOKAHEAD)) return '0;
    if (rem >= REM_W'(LOOKAHEAD + SLOTS)) return NOT_THIS_CYCLE;
    return NEED_W'(rem - REM_W'(LOOKAHEAD));
  endfunction

  function automatic epm_need_t epm_need_max(input epm_need_t first, input epm_need_t second);
    return (first > second) ? first : second;
  endfunction

  // Thermometer form of a need, bit i set when slot i is too early. The
  // latest of many needs is the OR of their masks, a flat tree where a
  // chain of compares would be deep.
  typedef logic [SLOTS-1:0] epm_need_mask_t;

  function automatic epm_need_mask_t epm_need_mask(input epm_need_t need);
    epm_need_mask_t mask;
    for (int slot = 0; slot < SLOTS; slot++) mask[slot] = (need > NEED_W'(slot));
    return mask;
  endfunction

  function automatic epm_need_t epm_mask_need(input epm_need_mask_t mask);
    if (mask[3]) return NOT_THIS_CYCLE;
    if (mask[2]) return 3'd3;
    if (mask[1]) return 3'd2;
    if (mask[0]) return 3'd1;
    return '0;
  endfunction

  // Two-slot commands start in slot 0 to 2
  function automatic logic epm_need_fits(input epm_need_t need, input logic two_slot);
    return two_slot ? (need < 3'd3) : (need < NOT_THIS_CYCLE);
  endfunction

  function automatic logic epm_is_col(input epm_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  // Commands that cover more than one bank
  function automatic logic epm_is_wide(input epm_cmd_e cmd);
    return (cmd == CMD_PREAB) || (cmd == CMD_PRESB) || (cmd == CMD_REFAB) || (cmd == CMD_REFSB) ||
        (cmd == CMD_MRW) || (cmd == CMD_MPC);
  endfunction

  typedef logic [GAP_W:0] epm_sum_t;

  function automatic epm_sum_t epm_sum_max(input epm_sum_t first, input epm_sum_t second);
    return (first > second) ? first : second;
  endfunction

  // Difference clipped at zero
  function automatic epm_gap_t epm_gap_less(input epm_sum_t total, input epm_sum_t part);
    return (total > part) ? GAP_W'(total - part) : '0;
  endfunction

  // The helpers below take whole bundles and read a few fields of each.
  /* verilator lint_off UNUSEDSIGNAL */

  // Column-to-column distances: command rules and the shared data bus
  function automatic epm_col_gaps_t epm_col_gaps(input epm_timing_t timing);
    epm_col_gaps_t gaps;
    epm_sum_t      cl;
    epm_sum_t      cwl;
    epm_sum_t      burst;
    epm_sum_t      rank_gap;
    epm_sum_t      ccd_s;
    epm_sum_t      ccd_l;
    epm_sum_t      rtw;
    cl = epm_sum_t'(timing.cl);
    cwl = epm_sum_t'(timing.cwl);
    burst = epm_sum_t'(BURST_CLOCKS);
    rank_gap = burst + epm_sum_t'(timing.t_rtrs);
    ccd_s = epm_sum_max(epm_sum_t'(timing.t_ccd_s), burst);
    ccd_l = epm_sum_max(epm_sum_t'(timing.t_ccd_l), burst);
    rtw = epm_sum_max(epm_sum_t'(timing.t_rtw), epm_sum_t'(epm_gap_less(cl + burst, cwl)));

    gaps[0][0][REL_SAME_BG] = GAP_W'(ccd_l);
    gaps[0][0][REL_OTHER_BG] = GAP_W'(ccd_s);
    gaps[0][0][REL_OTHER_RANK] = GAP_W'(rank_gap);

    gaps[1][1][REL_SAME_BG] = GAP_W'(epm_sum_max(epm_sum_t'(timing.t_ccd_l_wr), burst));
    gaps[1][1][REL_OTHER_BG] = GAP_W'(ccd_s);
    gaps[1][1][REL_OTHER_RANK] = GAP_W'(rank_gap);

    gaps[0][1][REL_SAME_BG] = GAP_W'(epm_sum_max(rtw, ccd_l));
    gaps[0][1][REL_OTHER_BG] = GAP_W'(epm_sum_max(rtw, ccd_s));
    gaps[0][1][REL_OTHER_RANK] =
        GAP_W'(epm_sum_max(rtw, epm_sum_t'(epm_gap_less(cl + rank_gap, cwl))));

    gaps[1][0][REL_SAME_BG] = GAP_W'(epm_sum_max(cwl + burst + epm_sum_t'(timing.t_wtr_l), ccd_l));
    gaps[1][0][REL_OTHER_BG] = GAP_W'(epm_sum_max(cwl + burst + epm_sum_t'(timing.t_wtr_s), ccd_s));
    gaps[1][0][REL_OTHER_RANK] = epm_gap_less(cwl + rank_gap, cl);
    return gaps;
  endfunction

  // ---- History tables ----
  // Earliest slot a command may take after one issued some cycles earlier in
  // a given slot: [first is WR][second is WR][relation][slot][cycles back - 1]
  typedef epm_need_t [1:0][1:0][RELATIONS-1:0][SLOTS-1:0][HISTORY-1:0] epm_col_needs_t;

  // ACT after ACT in the rank: [same bank group][slot][cycles back - 1]
  typedef epm_need_t [1:0][SLOTS-1:0][HISTORY-1:0] epm_act_needs_t;

  function automatic epm_need_t epm_gap_need(input epm_gap_t gap, input int slot,
                                             input int distance);
    epm_sum_t reach;
    epm_sum_t behind;
    reach  = epm_sum_t'(gap) + epm_sum_t'(slot);
    behind = epm_sum_t'(CYCLE_CLOCKS * distance);
    if (reach <= behind) return '0;
    if (reach >= behind + epm_sum_t'(SLOTS)) return NOT_THIS_CYCLE;
    return NEED_W'(reach - behind);
  endfunction

  function automatic epm_col_needs_t epm_col_needs(input epm_col_gaps_t gaps);
    epm_col_needs_t needs;
    for (int first = 0; first < 2; first++) begin
      for (int second = 0; second < 2; second++) begin
        for (int relation = 0; relation < RELATIONS; relation++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            for (int back = 0; back < HISTORY; back++) begin
              needs[first][second][relation][slot][back] =
                  epm_gap_need(gaps[first][second][relation], slot, back + 1);
            end
          end
        end
      end
    end
    return needs;
  endfunction

  function automatic epm_act_needs_t epm_act_needs(input epm_timing_t timing);
    epm_act_needs_t needs;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int back = 0; back < HISTORY; back++) begin
        needs[1][slot][back] = epm_gap_need(GAP_W'(timing.t_rrd_l), slot, back + 1);
        needs[0][slot][back] = epm_gap_need(GAP_W'(timing.t_rrd_s), slot, back + 1);
      end
    end
    return needs;
  endfunction

  // Distances up to tRFC, and sums of a few 8-bit timings, fit REM_W bits.
  function automatic epm_loads_t epm_timing_loads(input epm_timing_t timing);
    epm_loads_t             loads;
    logic       [REM_W-1:0] write_end;
    logic       [REM_W-1:0] cycle_time;
    write_end        = REM_W'(timing.cwl) + REM_W'(BURST_CLOCKS) + REM_W'(timing.t_wr);
    cycle_time       = REM_W'(timing.t_ras) + REM_W'(timing.t_rp);
    loads.act_act    = epm_max_rem(REM_W'(timing.t_rc), cycle_time);
    loads.act_pre    = REM_W'(timing.t_ras);
    loads.act_col    = REM_W'(timing.t_rcd);
    loads.pre_act    = REM_W'(timing.t_rp);
    loads.rd_pre     = REM_W'(timing.t_rtp);
    loads.wr_pre     = write_end;
    loads.rd_ap_act  = REM_W'(timing.t_rtp) + REM_W'(timing.t_rp);
    loads.wr_ap_act  = write_end + REM_W'(timing.t_rp);
    loads.refab_act  = REM_W'(timing.t_rfc);
    loads.refsb_act  = REM_W'(timing.t_rfcsb);
    loads.refsb_rank = REM_W'(timing.t_refsbrd);
    loads.rrd_s      = REM_W'(timing.t_rrd_s);
    loads.rrd_l      = REM_W'(timing.t_rrd_l);
    loads.faw        = REM_W'(timing.t_faw);
    return loads;
  endfunction


  // ---- Pick history ----
  // Earliest slot for command x, given command y issued distance cycles
  // earlier. Two commands on one bank, or on one bank index when either is a
  // same-bank precharge or refresh, wait until the timing tracker has seen
  // the earlier one, as does anything on a rank next to a command that
  // covers the whole rank.
  function automatic logic epm_is_index(input epm_cmd_e cmd);
    return (cmd == CMD_PRESB) || (cmd == CMD_REFSB);
  endfunction

  function automatic epm_need_t epm_history_need(
      input epm_phy_cmd_t x, input epm_sched_cmd_t y, input int distance,
      input epm_col_needs_t col_needs, input epm_act_needs_t act_needs);
    logic       same_rank;
    logic       same_bg;
    logic       same_bank;
    logic       same_index;
    logic [1:0] relation;
    if (!y.valid) return '0;
    same_rank  = (x.rank == y.cmd.rank);
    same_index = same_rank && (x.bank == y.cmd.bank);
    same_bg    = same_rank && (x.bg == y.cmd.bg);
    same_bank  = same_bg && same_index;

    if (epm_is_col(x.cmd) && epm_is_col(y.cmd.cmd)) begin
      if (same_bank && y.cmd.ap) return NOT_THIS_CYCLE;
      relation = !same_rank ? 2'(REL_OTHER_RANK) : (same_bg ? 2'(REL_SAME_BG) : 2'(REL_OTHER_BG));
      return col_needs[y.cmd.cmd==CMD_WR][x.cmd==CMD_WR][relation][y.slot][distance-1];
    end
    if (!same_rank) return '0;
    if ((epm_is_wide(
            x.cmd
        ) && !epm_is_index(
            x.cmd
        )) || (epm_is_wide(
            y.cmd.cmd
        ) && !epm_is_index(
            y.cmd.cmd
        ))) begin
      return NOT_THIS_CYCLE;
    end
    if (epm_is_index(x.cmd) && epm_is_index(y.cmd.cmd)) return NOT_THIS_CYCLE;
    if (epm_is_index(x.cmd) || epm_is_index(y.cmd.cmd)) begin
      // tREFSBRD also holds ACTs to the other indices
      if (same_index || (x.cmd == CMD_ACT)) return NOT_THIS_CYCLE;
      return '0;
    end
    if (same_bank) return NOT_THIS_CYCLE;
    if ((x.cmd == CMD_ACT) && (y.cmd.cmd == CMD_ACT)) return act_needs[same_bg][y.slot][distance-1];
    return '0;
  endfunction


  // ---- History table ----
  // The picks of the cycles two to HISTORY back, folded by bank, bank group,
  // bank index and rank, so that the final stage reads one entry per
  // candidate and compares with the last cycle's picks only.
  typedef struct packed {
    epm_need_mask_t [1:0][RANKS-1:0][BANK_GROUPS-1:0] col;
    epm_need_mask_t [RANKS-1:0][BANK_GROUPS-1:0]      act;
    logic [BANKS-1:0]                                 bank_close;
    logic [BANKS-1:0]                                 bank_any;
    logic [RANKS-1:0]                                 rank_wide;
    logic [RANKS-1:0]                                 rank_any;
    logic [RANKS-1:0]                                 rank_index;
    logic [RANKS-1:0][BANKS_PER_BG-1:0]               index_cmd;
    logic [RANKS-1:0][BANKS_PER_BG-1:0]               index_any;
  } epm_hist_tab_t;

  // Adds command y, issued distance cycles before the table is read
  function automatic epm_hist_tab_t epm_hist_add(
      input epm_hist_tab_t tab, input epm_sched_cmd_t y, input int distance,
      input epm_col_needs_t col_needs, input epm_act_needs_t act_needs);
    epm_hist_tab_t                 result;
    logic          [BANK_ID_W-1:0] bank_id;
    logic          [          1:0] relation;
    result  = tab;
    bank_id = {y.cmd.rank, y.cmd.bg, y.cmd.bank};
    if (!y.valid) return result;
    result.rank_any[y.cmd.rank] = 1'b1;

    if (epm_is_col(y.cmd.cmd)) begin
      for (int second = 0; second < 2; second++) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int g = 0; g < BANK_GROUPS; g++) begin
            if (y.cmd.rank != 1'(r)) relation = 2'(REL_OTHER_RANK);
            else if (y.cmd.bg == BG_W'(g)) relation = 2'(REL_SAME_BG);
            else relation = 2'(REL_OTHER_BG);
            result.col[second][r][g] = result.col[second][r][g] |
                epm_need_mask(col_needs[y.cmd.cmd==CMD_WR][second][relation][y.slot][distance-1]);
          end
        end
      end
      if (y.cmd.ap) result.bank_close[bank_id] = 1'b1;
      result.bank_any[bank_id] = 1'b1;
      result.index_any[y.cmd.rank][y.cmd.bank] = 1'b1;
    end else if (epm_is_index(y.cmd.cmd)) begin
      result.rank_index[y.cmd.rank] = 1'b1;
      result.index_cmd[y.cmd.rank][y.cmd.bank] = 1'b1;
      result.index_any[y.cmd.rank][y.cmd.bank] = 1'b1;
    end else if (epm_is_wide(y.cmd.cmd)) begin
      result.rank_wide[y.cmd.rank] = 1'b1;
    end else begin
      result.bank_close[bank_id] = 1'b1;
      result.bank_any[bank_id] = 1'b1;
      result.index_any[y.cmd.rank][y.cmd.bank] = 1'b1;
      if (y.cmd.cmd == CMD_ACT) begin
        for (int g = 0; g < BANK_GROUPS; g++) begin
          result.act[y.cmd.rank][g] = result.act[y.cmd.rank][g] |
              epm_need_mask(act_needs[y.cmd.bg==BG_W'(g)][y.slot][distance-1]);
        end
      end
    end
    return result;
  endfunction

  // Slots that the table rules out for command x
  function automatic epm_need_mask_t epm_hist_lookup(input epm_hist_tab_t tab,
                                                     input epm_phy_cmd_t x);
    logic           [BANK_ID_W-1:0] bank_id;
    logic                           blocked;
    epm_need_mask_t                 mask;
    bank_id = {x.rank, x.bg, x.bank};
    mask    = '0;
    if (epm_is_col(x.cmd)) begin
      blocked = tab.bank_close[bank_id] || tab.rank_wide[x.rank] || tab.index_cmd[x.rank][x.bank];
      mask    = tab.col[x.cmd==CMD_WR][x.rank][x.bg];
    end else if (epm_is_index(x.cmd)) begin
      blocked = tab.rank_wide[x.rank] || tab.rank_index[x.rank] || tab.index_any[x.rank][x.bank];
    end else if (epm_is_wide(x.cmd)) begin
      blocked = tab.rank_any[x.rank];
    end else if (x.cmd == CMD_ACT) begin
      blocked = tab.bank_any[bank_id] || tab.rank_wide[x.rank] || tab.rank_index[x.rank];
      mask    = tab.act[x.rank][x.bg];
    end else begin
      blocked = tab.bank_any[bank_id] || tab.rank_wide[x.rank] || tab.index_cmd[x.rank][x.bank];
    end
    return blocked ? '1 : mask;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Row slot that leaves the column command of the same cycle whole
  function automatic epm_need_t epm_row_slot(input epm_need_t need, input logic two_slot,
                                             input logic col_valid, input logic [1:0] col_slot);
    logic [SLOTS-1:0] busy;
    logic [SLOTS-1:0] take;
    busy = '0;
    if (col_valid) busy = (SLOTS'(2'b11) << col_slot);
    for (int slot = 0; slot < SLOTS; slot++) begin
      take = two_slot ? (SLOTS'(2'b11) << slot) : (SLOTS'(1) << slot);
      if ((NEED_W'(slot) >= need) && !(two_slot && slot == SLOTS - 1) && ((take & busy) == '0)) begin
        return NEED_W'(slot);
      end
    end
    return NOT_THIS_CYCLE;
  endfunction

endpackage
