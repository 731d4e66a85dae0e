// ============================================================================
// epm_ddr5_model.sv  DDR5 subchannel model with timing checks
// ============================================================================

module epm_ddr5_model
  import epm_pkg::*;
  import epm_ddr5_ref_cfg::*;
#(
    parameter string NAME              = "sc0",
    parameter int    POSTPONE_LIMIT_AB = 4,
    parameter int    POSTPONE_LIMIT_SB = 8,
    parameter bit    FILL_GARBAGE      = 1'b0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  epm_phy_slots_t         i_cmd,
    input  epm_phy_beats_t         i_wrdata,
    input  logic             [7:0] i_wrdata_en,
    input  logic             [7:0] i_rden,
    output epm_phy_beats_t         o_rddata,
    output logic             [7:0] o_rddata_valid,
    input  epm_timing_t            i_timing,
    input  epm_refresh_cfg_t       i_refresh,
    input  logic                   i_temp_hot
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam longint BURST_CLOCKS = longint'(BURST_BEATS) / 2;
  localparam longint BURST_SPAN = longint'(BURST_BEATS);
  localparam int RANK_BANKS = BANK_GROUPS * BANKS_PER_BG;
  localparam int RING_W = 10;
  localparam int RING_BEATS = 1 << RING_W;
  localparam longint LONG_AGO = -(64'sd1 <<< 40);

  // ==========================================================================
  // Device
  // ==========================================================================

  // The device class is private to this model, so it shares the file.
  /* verilator lint_off DECLFILENAME */
  class epm_ddr5_device;
    /* verilator lint_on DECLFILENAME */

    // ========================================================================
    // State
    // ========================================================================

    // Inputs of the current cycle
    logic rst_n_in;
    epm_phy_slots_t cmd_in;
    epm_phy_beats_t wrdata_in;
    logic [7:0] wrdata_en_in;
    logic [7:0] rden_in;
    // The device answers at CL and CWL. The read and write latencies in the
    // timing set belong to the controller's side of the PHY.
    /* verilator lint_off UNUSEDSIGNAL */
    epm_timing_t timing_in;
    /* verilator lint_on UNUSEDSIGNAL */
    epm_refresh_cfg_t refresh_in;
    logic hot_in;

    // Read data, driven this cycle and next. The module reads the next
    // cycle's beats, which lint does not see.
    /* verilator lint_off UNUSEDSIGNAL */
    epm_phy_beats_t rddata_nxt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [7:0] rddata_valid_nxt;
    logic [7:0] rddata_valid_now;

    // Time
    longint unsigned cycle_count;
    longint now;

    // Options
    logic fatal_mode;
    logic trace_on;
    logic fill_garbage;
    logic close_on_reset;
    logic in_reset;

    // Timing set in DRAM clocks
    longint t_rcd;
    longint t_rp;
    longint t_ras;
    longint t_rc;
    longint t_rrd_s;
    longint t_rrd_l;
    longint t_faw;
    longint t_rtp;
    longint t_ccd_s;
    longint t_ccd_l;
    longint t_ccd_l_wr;
    longint t_wr;
    longint t_wtr_s;
    longint t_wtr_l;
    longint t_rtw;
    longint t_rtrs;
    longint t_cl;
    longint t_cwl;
    longint t_refsbrd;
    longint t_rfc;
    longint t_rfcsb;

    // Bank state
    logic bank_open[BANKS];
    logic [ROW_W-1:0] bank_row[BANKS];
    logic bank_used[BANKS];
    longint bank_act[BANKS];
    longint bank_close[BANKS];
    longint bank_rd[BANKS];
    longint bank_wr[BANKS];

    // Rank and bank group history
    longint act_bg[RANKS][BANK_GROUPS];
    longint rd_bg[RANKS][BANK_GROUPS];
    longint wr_bg[RANKS][BANK_GROUPS];
    longint rd_rank[RANKS];
    longint faw_window[RANKS][4];
    int faw_oldest[RANKS];
    int open_rank[RANKS];
    int open_index[RANKS][BANKS_PER_BG];
    longint close_last_rank[RANKS];
    longint close_last_index[RANKS][BANKS_PER_BG];

    // Refresh state
    longint refab_end[RANKS];
    longint refsb_end[RANKS][BANKS_PER_BG];
    longint refsb_last[RANKS];
    logic [BANK_W-1:0] refsb_last_index[RANKS];
    logic refresh_active;
    logic refresh_same_bank;
    logic refresh_config_flagged;
    logic refresh_enabled;
    logic refresh_mode;
    logic [3:0] refresh_postpone;
    longint refresh_due;
    int owed_ab[RANKS];
    int owed_sb[RANKS][BANKS_PER_BG];
    longint unsigned refab_count[RANKS];
    longint unsigned refsb_count[RANKS][BANKS_PER_BG];

    // Data bus and beat schedules
    epm_ddr5_bus_burst_t bus_bursts[$];
    epm_ddr5_beat_slot_t write_ring[RING_BEATS];
    epm_ddr5_beat_slot_t read_ring[RING_BEATS];
    longint wrdata_miss_last;
    longint rden_miss_last;

    // Storage
    epm_burst_t memory[logic [LINE_ID_W-1:0]];
    epm_burst_t stuck_flips[logic [LINE_ID_W-1:0]];

    // Statistics
    epm_ddr5_counts_t counts;
    longint unsigned violation_total;
    longint unsigned rule_total[RULES];


    // ========================================================================
    // Initial state
    // ========================================================================

    function new();
      cycle_count            = 0;
      rddata_nxt             = '0;
      rddata_valid_nxt       = '0;
      rddata_valid_now       = '0;
      now                    = 0;
      fatal_mode             = 1'b1;
      trace_on               = $test$plusargs("ddr5_trace");
      fill_garbage           = FILL_GARBAGE || $test$plusargs("ddr5_fill_garbage");
      close_on_reset         = 1'b0;
      in_reset               = 1'b0;
      refresh_active         = 1'b0;
      refresh_same_bank      = 1'b0;
      refresh_config_flagged = 1'b0;
      refresh_enabled        = 1'b0;
      refresh_mode           = 1'b0;
      refresh_postpone       = '0;
      refresh_due            = 0;
      wrdata_miss_last       = LONG_AGO;
      rden_miss_last         = LONG_AGO;
      violation_total        = 0;
      counts                 = '{default: 0};
      for (int id = 0; id < BANKS; id++) begin
        bank_open[id]  = 1'b0;
        bank_row[id]   = '0;
        bank_used[id]  = 1'b0;
        bank_act[id]   = LONG_AGO;
        bank_close[id] = LONG_AGO;
        bank_rd[id]    = LONG_AGO;
        bank_wr[id]    = LONG_AGO;
      end
      for (int rank = 0; rank < RANKS; rank++) begin
        for (int group = 0; group < BANK_GROUPS; group++) begin
          act_bg[rank][group] = LONG_AGO;
          rd_bg[rank][group]  = LONG_AGO;
          wr_bg[rank][group]  = LONG_AGO;
        end
        for (int entry = 0; entry < 4; entry++) faw_window[rank][entry] = LONG_AGO;
        for (int index = 0; index < BANKS_PER_BG; index++) begin
          open_index[rank][index]       = 0;
          close_last_index[rank][index] = LONG_AGO;
          refsb_end[rank][index]        = LONG_AGO;
          owed_sb[rank][index]          = 0;
          refsb_count[rank][index]      = 0;
        end
        rd_rank[rank]          = LONG_AGO;
        faw_oldest[rank]       = 0;
        open_rank[rank]        = 0;
        close_last_rank[rank]  = LONG_AGO;
        refab_end[rank]        = LONG_AGO;
        refsb_last[rank]       = LONG_AGO;
        refsb_last_index[rank] = '0;
        owed_ab[rank]          = 0;
        refab_count[rank]      = 0;
      end
      for (int slot = 0; slot < RING_BEATS; slot++) begin
        write_ring[slot] = '{valid: 1'b0, beat: 0, line: '0, index: 0, data: '0};
        read_ring[slot]  = '{valid: 1'b0, beat: 0, line: '0, index: 0, data: '0};
      end
      for (int rule = 0; rule < RULES; rule++) rule_total[rule] = 0;
    endfunction

    // ========================================================================
    // Utilities
    // ========================================================================

    function logic [BANK_ID_W-1:0] bank_id(input logic rank, input logic [BG_W-1:0] bg,
                                           input logic [BANK_W-1:0] bank);
      return {rank, bg, bank};
    endfunction

    function string bank_name(input logic [BANK_ID_W-1:0] id);
      return $sformatf("r%0d bg%0d b%0d", id[BANK_ID_W-1], id[BANK_W+:BG_W], id[BANK_W-1:0]);
    endfunction

    function logic [RING_W-1:0] ring_slot(input longint beat);
      return RING_W'(beat & (longint'(RING_BEATS) - 1));
    endfunction

    function logic [LINE_ID_W-1:0] line_id(
        input logic rank, input logic [BG_W-1:0] bg, input logic [BANK_W-1:0] bank,
        input logic [ROW_W-1:0] row, input logic [COL_W-1:0] col);
      epm_dram_addr_t address;
      address.rank = rank;
      address.bg   = bg;
      address.bank = bank;
      address.row  = row;
      address.col  = col;
      return address;
    endfunction

    function string describe(input epm_phy_cmd_t cmd);
      string name;
      name = cmd.cmd.name();
      name = name.substr(4, name.len() - 1);
      if (cmd.ap) name = {name, "A"};
      case (cmd.cmd)
        CMD_ACT:
        return $sformatf("ACT r%0d bg%0d b%0d row 0x%05h", cmd.rank, cmd.bg, cmd.bank, cmd.row);
        CMD_RD, CMD_WR:
        return $sformatf(
            "%s r%0d bg%0d b%0d row 0x%05h col %0d",
            name,
            cmd.rank,
            cmd.bg,
            cmd.bank,
            cmd.row,
            cmd.col
        );
        CMD_PRE: return $sformatf("PRE r%0d bg%0d b%0d", cmd.rank, cmd.bg, cmd.bank);
        CMD_PRESB, CMD_REFSB: return $sformatf("%s r%0d b%0d", name, cmd.rank, cmd.bank);
        CMD_PREAB, CMD_REFAB: return $sformatf("%s r%0d", name, cmd.rank);
        CMD_MRW, CMD_MPC:
        return $sformatf(
            "%s r%0d addr 0x%02h data 0x%02h", name, cmd.rank, cmd.mr_addr, cmd.mr_data
        );
        default: return $sformatf("command code %0d r%0d", cmd.cmd, cmd.rank);
      endcase
    endfunction

    function longint latest(input longint first, input longint second);
      return (first > second) ? first : second;
    endfunction

    // Latest ACT (kind 0), RD (1) or WR (2) of the rank outside one bank group
    function longint latest_other_bg(input int kind, input logic rank, input int bg);
      longint result = LONG_AGO;
      for (int group = 0; group < BANK_GROUPS; group++) begin
        if (group != bg) begin
          case (kind)
            0:       result = latest(result, act_bg[rank][group]);
            1:       result = latest(result, rd_bg[rank][group]);
            default: result = latest(result, wr_bg[rank][group]);
          endcase
        end
      end
      return result;
    endfunction

    function void fault(input epm_ddr5_rule_e rule, input epm_phy_cmd_t cmd, input string text);
      flag(rule, {describe(cmd), " ", text});
    endfunction

    function void flag(input epm_ddr5_rule_e rule, input string text);
      violation_total++;
      rule_total[rule]++;
      if (fatal_mode) $error("%s clock %0d %s: %s", NAME, now, rule.name(), text);
      else $display("%s clock %0d violation %s: %s", NAME, now, rule.name(), text);
    endfunction

    // ========================================================================
    // Storage
    // ========================================================================

    // Address-hashed fill, so that a read of an unwritten line is visible as
    // bad ECC instead of passing as zeros
    function epm_beat_t fill_beat(input logic [LINE_ID_W-1:0] line, input int index);
      logic [63:0] mix;
      if (!fill_garbage) return '0;
      mix = 64'(line) * 64'd16 + 64'(index) + 64'h9E37_79B9_7F4A_7C15;
      mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
      mix = mix ^ (mix >> 31);
      return mix[BEAT_W-1:0];
    endfunction

    function epm_burst_t fill_burst(input logic [LINE_ID_W-1:0] line);
      epm_burst_t burst;
      if (!fill_garbage) return '0;
      for (int index = 0; index < BURST_BEATS; index++) burst[index] = fill_beat(line, index);
      return burst;
    endfunction

    function epm_burst_t stored_burst(input logic [LINE_ID_W-1:0] line);
      if (memory.exists(line)) return memory[line];
      return fill_burst(line);
    endfunction

    function void store_beat(input logic [LINE_ID_W-1:0] line, input int index,
                             input epm_beat_t data);
      if (!memory.exists(line)) memory[line] = fill_burst(line);
      memory[line][index] = data;
    endfunction

    function epm_burst_t read_burst(input logic [LINE_ID_W-1:0] line);
      epm_burst_t burst;
      burst = stored_burst(line);
      if (stuck_flips.exists(line)) burst = burst ^ stuck_flips[line];
      return burst;
    endfunction

    // ========================================================================
    // Bank operations
    // ========================================================================

    function void close_bank(input logic [BANK_ID_W-1:0] id, input longint when);
      logic              rank;
      logic [BANK_W-1:0] index;
      rank = id[BANK_ID_W-1];
      index = id[BANK_W-1:0];
      bank_open[id] = 1'b0;
      bank_close[id] = when;
      open_rank[rank]--;
      open_index[rank][index]--;
      close_last_rank[rank]         = latest(close_last_rank[rank], when);
      close_last_index[rank][index] = latest(close_last_index[rank][index], when);
    endfunction

    // A closed bank takes a precharge as a no-op and keeps its tRP start.
    function logic [2:0] precharge_bank(input logic [BANK_ID_W-1:0] id, input logic [2:0] reported,
                                        input epm_phy_cmd_t cmd);
      logic [2:0] result;
      result = reported;
      if (!bank_open[id]) return result;
      if (!result[0] && now - bank_act[id] < t_ras) begin
        fault(RULE_RAS, cmd, $sformatf(
              "closes %s %0d clocks after ACT, tRAS %0d", bank_name(id), now - bank_act[id], t_ras
              ));
        result[0] = 1'b1;
      end
      if (!result[1] && bank_rd[id] > bank_act[id] && now - bank_rd[id] < t_rtp) begin
        fault(RULE_RTP, cmd, $sformatf(
              "closes %s %0d clocks after RD, tRTP %0d", bank_name(id), now - bank_rd[id], t_rtp));
        result[1] = 1'b1;
      end
      if (!result[2] && bank_wr[id] > bank_act[id] &&
          now < bank_wr[id] + t_cwl + BURST_CLOCKS + t_wr) begin
        fault(RULE_WR, cmd, $sformatf(
              "closes %s %0d clocks after WR, tWR %0d", bank_name(id), now - bank_wr[id], t_wr));
        result[2] = 1'b1;
      end
      close_bank(id, now);
      return result;
    endfunction

    function void check_refresh_busy(input epm_phy_cmd_t cmd, input logic every_index);
      if (now < refab_end[cmd.rank]) begin
        fault(RULE_RFC, cmd, $sformatf("%0d clocks before REFAB ends", refab_end[cmd.rank] - now));
        return;
      end
      for (int index = 0; index < BANKS_PER_BG; index++) begin
        if ((every_index || index == int'(cmd.bank)) && now < refsb_end[cmd.rank][index]) begin
          fault(RULE_RFCSB, cmd, $sformatf(
                "%0d clocks before REFSB of b%0d ends", refsb_end[cmd.rank][index] - now, index));
          return;
        end
      end
    endfunction

    // ========================================================================
    // Row commands
    // ========================================================================

    function void do_act(input epm_phy_cmd_t cmd);
      logic   [BANK_ID_W-1:0] id;
      logic                   rank;
      int                     bg;
      longint                 other;
      longint                 oldest;
      id   = bank_id(cmd.rank, cmd.bg, cmd.bank);
      rank = cmd.rank;
      bg   = int'(cmd.bg);

      // Refresh
      check_refresh_busy(cmd, 1'b0);
      if (now - refsb_last[rank] < t_refsbrd && cmd.bank != refsb_last_index[rank]) begin
        fault(RULE_REFSBRD, cmd, $sformatf(
              "%0d clocks after REFSB of b%0d, tREFSBRD %0d",
              now - refsb_last[rank],
              refsb_last_index[rank],
              t_refsbrd
              ));
      end

      // Bank
      if (bank_open[id]) begin
        fault(RULE_ACT_OPEN, cmd, $sformatf("while row 0x%05h is open", bank_row[id]));
      end else if (now < bank_close[id] + t_rp) begin
        fault(RULE_RP, cmd, $sformatf(
              "%0d clocks after its precharge, tRP %0d", now - bank_close[id], t_rp));
      end
      if (now - bank_act[id] < t_rc) begin
        fault(RULE_RC, cmd, $sformatf(
              "%0d clocks after the previous ACT, tRC %0d", now - bank_act[id], t_rc));
      end

      // Rank
      if (now - act_bg[rank][bg] < t_rrd_l) begin
        fault(RULE_RRD_L, cmd, $sformatf(
              "%0d clocks after an ACT in its group, tRRD_L %0d", now - act_bg[rank][bg], t_rrd_l));
      end
      other = latest_other_bg(0, rank, bg);
      if (now - other < t_rrd_s) begin
        fault(RULE_RRD_S, cmd, $sformatf(
              "%0d clocks after an ACT in another group, tRRD_S %0d", now - other, t_rrd_s));
      end
      oldest = faw_window[rank][faw_oldest[rank]];
      if (now - oldest < t_faw) begin
        fault(RULE_FAW, cmd, $sformatf(
              "is the fifth ACT in %0d clocks, tFAW %0d", now - oldest, t_faw));
      end

      // Update
      if (!bank_open[id]) begin
        open_rank[rank]++;
        open_index[rank][cmd.bank]++;
      end
      bank_open[id]                      = 1'b1;
      bank_row[id]                       = cmd.row;
      bank_used[id]                      = 1'b0;
      bank_act[id]                       = now;
      act_bg[rank][bg]                   = now;
      faw_window[rank][faw_oldest[rank]] = now;
      faw_oldest[rank]                   = (faw_oldest[rank] + 1) % 4;
      counts.act++;
    endfunction

    function void do_precharge(input epm_phy_cmd_t cmd);
      logic [2:0] reported;
      int         base;
      reported = '0;
      base     = int'(cmd.rank) * RANK_BANKS;
      case (cmd.cmd)
        CMD_PRE: begin
          check_refresh_busy(cmd, 1'b0);
          void'(precharge_bank(bank_id(cmd.rank, cmd.bg, cmd.bank), reported, cmd));
          counts.pre++;
        end
        CMD_PREAB: begin
          check_refresh_busy(cmd, 1'b1);
          for (int bank = 0; bank < RANK_BANKS; bank++) begin
            reported = precharge_bank(BANK_ID_W'(base + bank), reported, cmd);
          end
          counts.preab++;
        end
        default: begin
          check_refresh_busy(cmd, 1'b0);
          for (int group = 0; group < BANK_GROUPS; group++) begin
            reported = precharge_bank(
                BANK_ID_W'(base + group * BANKS_PER_BG) | BANK_ID_W'(cmd.bank), reported, cmd);
          end
          counts.presb++;
        end
      endcase
    endfunction

    // ========================================================================
    // Column commands
    // ========================================================================

    function void check_data_bus(input longint first, input logic same_rank_flagged,
                                 input epm_phy_cmd_t cmd);
      logic   rank;
      longint last;
      longint horizon;
      longint gap;
      rank    = cmd.rank;
      last    = first + BURST_CLOCKS;
      horizon = now + ((t_cl < t_cwl) ? t_cl : t_cwl);
      while (bus_bursts.size() > 0 && bus_bursts[0].last + t_rtrs <= horizon) begin
        void'(bus_bursts.pop_front());
      end

      // A same-rank overlap always breaks a column rule as well, so it is not
      // counted a second time when that rule has already fired.
      foreach (bus_bursts[entry]) begin
        gap = (bus_bursts[entry].rank != rank) ? t_rtrs : 0;
        if (first < bus_bursts[entry].last + gap && bus_bursts[entry].first < last + gap) begin
          if (bus_bursts[entry].rank != rank || !same_rank_flagged) begin
            fault(RULE_DATA_BUS, cmd, $sformatf(
                  "data at clocks %0d..%0d meets the r%0d burst at %0d..%0d, rank gap %0d",
                  first,
                  last - 1,
                  bus_bursts[entry].rank,
                  bus_bursts[entry].first,
                  bus_bursts[entry].last - 1,
                  gap
                  ));
            break;
          end
        end
      end
      bus_bursts.push_back('{first: first, last: last, rank: rank});
      if (bus_bursts.size() > 32) void'(bus_bursts.pop_front());
    endfunction

    function void expect_write(input logic [LINE_ID_W-1:0] line, input longint first);
      longint beat;
      for (int index = 0; index < BURST_BEATS; index++) begin
        beat = 2 * first + longint'(index);
        write_ring[ring_slot(beat)] = '{valid: 1'b1, beat: beat, line: line, index: index,
                                        data: '0};
      end
    endfunction

    function void launch_read(input logic [LINE_ID_W-1:0] line, input longint first,
                              input epm_phy_cmd_t cmd);
      epm_burst_t burst;
      longint     beat;
      logic       late;
      burst = read_burst(line);
      ecc_count_read(NAME, burst);
      late  = 1'b0;
      for (int index = 0; index < BURST_BEATS; index++) begin
        beat = 2 * first + longint'(index);
        if (beat < 8 * longint'(cycle_count + 1)) begin
          late = 1'b1;
        end else begin
          read_ring[ring_slot(beat)] = '{valid: 1'b1, beat: beat, line: line, index: index,
                                         data: burst[index]};
        end
      end
      if (late) begin
        fault(RULE_CONFIG, cmd, $sformatf("gets data too early to drive, CL %0d", t_cl));
      end
    endfunction

    function void do_column(input epm_phy_cmd_t cmd);
      logic   [BANK_ID_W-1:0] id;
      logic                   rank;
      int                     bg;
      logic                   is_write;
      logic                   column_flagged;
      longint                 other;
      longint                 first;
      logic   [LINE_ID_W-1:0] line;
      id             = bank_id(cmd.rank, cmd.bg, cmd.bank);
      rank           = cmd.rank;
      bg             = int'(cmd.bg);
      is_write       = cmd.cmd == CMD_WR;
      column_flagged = 1'b0;
      line           = line_id(cmd.rank, cmd.bg, cmd.bank, cmd.row, cmd.col);

      // Bank
      check_refresh_busy(cmd, 1'b0);
      if (!bank_open[id]) begin
        fault(RULE_BANK_CLOSED, cmd, "to a closed bank");
      end else begin
        if (cmd.row != bank_row[id]) begin
          fault(RULE_ROW_MISS, cmd, $sformatf("but row 0x%05h is open", bank_row[id]));
        end
        if (now - bank_act[id] < t_rcd) begin
          fault(RULE_RCD, cmd, $sformatf("%0d clocks after ACT, tRCD %0d", now - bank_act[id], t_rcd
                ));
        end
      end

      // Same rank, read
      if (!is_write) begin
        if (now - rd_bg[rank][bg] < t_ccd_l) begin
          fault(RULE_CCD_L, cmd, $sformatf(
                "%0d clocks after a RD in its group, tCCD_L %0d", now - rd_bg[rank][bg], t_ccd_l));
          column_flagged = 1'b1;
        end
        other = latest_other_bg(1, rank, bg);
        if (now - other < t_ccd_s) begin
          fault(RULE_CCD_S, cmd, $sformatf(
                "%0d clocks after a RD in another group, tCCD_S %0d", now - other, t_ccd_s));
          column_flagged = 1'b1;
        end
        if (now < wr_bg[rank][bg] + t_cwl + BURST_CLOCKS + t_wtr_l) begin
          fault(RULE_WTR_L, cmd, $sformatf(
                "%0d clocks after write data in its group ended, tWTR_L %0d",
                now - (wr_bg[rank][bg] + t_cwl + BURST_CLOCKS),
                t_wtr_l
                ));
          column_flagged = 1'b1;
        end
        other = latest_other_bg(2, rank, bg);
        if (now < other + t_cwl + BURST_CLOCKS + t_wtr_s) begin
          fault(RULE_WTR_S, cmd, $sformatf(
                "%0d clocks after write data in another group ended, tWTR_S %0d",
                now - (other + t_cwl + BURST_CLOCKS),
                t_wtr_s
                ));
          column_flagged = 1'b1;
        end
      end

      // Write. tCCD_S is a rule between reads only, so a WR to another group
      // of the rank is held apart by the data bus alone.
      if (is_write) begin
        if (now - wr_bg[rank][bg] < t_ccd_l_wr) begin
          fault(
              RULE_CCD_L_WR, cmd, $sformatf(
              "%0d clocks after a WR in its group, tCCD_L_WR %0d", now - wr_bg[rank][bg], t_ccd_l_wr
              ));
          column_flagged = 1'b1;
        end
        other = latest(rd_rank[0], rd_rank[1]);
        if (now - other < t_rtw) begin
          fault(RULE_RTW, cmd, $sformatf(
                "%0d clocks after a RD of r%0d, tRTW %0d",
                now - other,
                (rd_rank[1] > rd_rank[0]) ? 1 : 0,
                t_rtw
                ));
          column_flagged = 1'b1;
        end
      end

      // Data bus and data
      first = now + (is_write ? t_cwl : t_cl);
      check_data_bus(first, column_flagged, cmd);
      if (is_write) expect_write(line, first);
      else launch_read(line, first, cmd);

      // Update
      if (bank_open[id]) begin
        if (bank_used[id]) counts.row_hits++;
        bank_used[id] = 1'b1;
      end
      if (is_write) begin
        bank_wr[id]     = now;
        wr_bg[rank][bg] = now;
        counts.wr++;
        if (cmd.ap) counts.wr_ap++;
      end else begin
        bank_rd[id]     = now;
        rd_bg[rank][bg] = now;
        rd_rank[rank]   = now;
        counts.rd++;
        if (cmd.ap) counts.rd_ap++;
      end
      if (cmd.ap && bank_open[id]) begin
        close_bank(id, is_write ? now + t_cwl + BURST_CLOCKS + t_wr : now + t_rtp);
      end
    endfunction

    // ========================================================================
    // Refresh
    // ========================================================================

    function void refresh_credit(input logic rank, input int index, input logic all_bank);
      if (!refresh_active) return;
      if (!refresh_same_bank) begin
        if (all_bank && owed_ab[rank] > -POSTPONE_LIMIT_AB) owed_ab[rank]--;
        return;
      end
      for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
        if ((all_bank || bank == index) && owed_sb[rank][bank] > -POSTPONE_LIMIT_SB) begin
          owed_sb[rank][bank]--;
        end
      end
    endfunction

    function void do_refab(input epm_phy_cmd_t cmd);
      logic rank;
      rank = cmd.rank;
      check_refresh_busy(cmd, 1'b1);
      if (open_rank[rank] > 0) begin
        fault(RULE_REF_OPEN, cmd, $sformatf("with %0d banks open", open_rank[rank]));
      end else if (now < close_last_rank[rank] + t_rp) begin
        fault(RULE_RP, cmd, $sformatf(
              "%0d clocks after the last precharge, tRP %0d", now - close_last_rank[rank], t_rp));
      end
      refab_end[rank] = now + t_rfc;
      refab_count[rank]++;
      counts.refab++;
      refresh_credit(rank, 0, 1'b1);
    endfunction

    function void do_refsb(input epm_phy_cmd_t cmd);
      logic rank;
      int   index;
      rank  = cmd.rank;
      index = int'(cmd.bank);
      if (now < refab_end[rank]) begin
        fault(RULE_RFC, cmd, $sformatf("%0d clocks before REFAB ends", refab_end[rank] - now));
      end else if (now < refsb_end[rank][index]) begin
        fault(RULE_RFCSB, cmd, $sformatf(
              "%0d clocks before the last one ends", refsb_end[rank][index] - now));
      end else if (now - refsb_last[rank] < t_refsbrd) begin
        fault(RULE_REFSBRD, cmd, $sformatf(
              "%0d clocks after REFSB of b%0d, tREFSBRD %0d",
              now - refsb_last[rank],
              refsb_last_index[rank],
              t_refsbrd
              ));
      end
      if (open_index[rank][index] > 0) begin
        fault(RULE_REF_OPEN, cmd, $sformatf("with %0d of its banks open", open_index[rank][index]));
      end else if (now < close_last_index[rank][index] + t_rp) begin
        fault(RULE_RP, cmd, $sformatf(
              "%0d clocks after the last precharge of its banks, tRP %0d",
              now - close_last_index[rank][index],
              t_rp
              ));
      end
      refsb_end[rank][index] = now + t_rfcsb;
      refsb_last[rank]       = now;
      refsb_last_index[rank] = cmd.bank;
      refsb_count[rank][index]++;
      counts.refsb++;
      refresh_credit(rank, index, 1'b0);
    endfunction

    // Checking restarts with nothing owed whenever the controller enables
    // refresh or changes mode, because the device cannot see when the
    // controller's own credit count began.
    function void refresh_track();
      if (!refresh_in.enable) begin
        refresh_active  = 1'b0;
        refresh_enabled = 1'b0;
      end else if (!refresh_enabled || refresh_in.postpone_max != refresh_postpone ||
                   refresh_in.same_bank != refresh_mode || !refresh_active) begin
        refresh_track_start();
      end
    endfunction

    function void refresh_track_start();
      int limit;

      // Programmed postponement
      if (!refresh_enabled || refresh_in.postpone_max != refresh_postpone ||
          refresh_in.same_bank != refresh_mode) begin
        limit = refresh_in.same_bank ? POSTPONE_LIMIT_SB : POSTPONE_LIMIT_AB;
        if (int'(refresh_in.postpone_max) > limit) begin
          flag(RULE_CONFIG, $sformatf(
               "programmed postponement %0d is above the device limit %0d",
               refresh_in.postpone_max,
               limit
               ));
        end
        refresh_enabled  = 1'b1;
        refresh_postpone = refresh_in.postpone_max;
        refresh_mode     = refresh_in.same_bank;
      end

      // Start or restart
      if (refresh_active && refresh_same_bank == refresh_in.same_bank) return;
      if (refresh_in.t_refi == '0) begin
        if (!refresh_config_flagged) flag(RULE_CONFIG, "tREFI is zero, refresh is not checked");
        refresh_config_flagged = 1'b1;
        refresh_active         = 1'b0;
        return;
      end
      refresh_active    = 1'b1;
      refresh_same_bank = refresh_in.same_bank;
      refresh_due       = now + refresh_window();
      for (int rank = 0; rank < RANKS; rank++) begin
        owed_ab[rank] = 0;
        for (int index = 0; index < BANKS_PER_BG; index++) owed_sb[rank][index] = 0;
      end
    endfunction

    // A hot device needs refresh at twice the rate. The flag is taken at
    // each boundary, since a change acts from the next window on.
    function longint refresh_window();
      if (refresh_in.t_refi == '0) return 1;
      return hot_in ? longint'(refresh_in.t_refi) / 2 : longint'(refresh_in.t_refi);
    endfunction

    // A refresh issued at the boundary clock still counts for the interval
    // that ends there.
    function void refresh_interval();
      if (refresh_active && now >= refresh_due) refresh_boundary();
    endfunction

    function void refresh_boundary();
      refresh_due = refresh_due + refresh_window();
      for (int rank = 0; rank < RANKS; rank++) begin
        if (!refresh_same_bank) begin
          owed_ab[rank]++;
          if (owed_ab[rank] > POSTPONE_LIMIT_AB) begin
            flag(RULE_REF_LATE, $sformatf(
                 "r%0d owes %0d all-bank refreshes, limit %0d",
                 rank,
                 owed_ab[rank],
                 POSTPONE_LIMIT_AB
                 ));
          end
        end else begin
          for (int index = 0; index < BANKS_PER_BG; index++) begin
            owed_sb[rank][index]++;
            if (owed_sb[rank][index] > POSTPONE_LIMIT_SB) begin
              flag(RULE_REF_LATE, $sformatf(
                   "r%0d b%0d owes %0d same-bank refreshes, limit %0d",
                   rank,
                   index,
                   owed_sb[rank][index],
                   POSTPONE_LIMIT_SB
                   ));
            end
          end
        end
      end
    endfunction

    // ========================================================================
    // Data beats
    // ========================================================================

    function void beat_fault(input epm_ddr5_rule_e rule, input longint beat, input logic expected);
      flag(rule, $sformatf(
           "%s enable %s at beat %0d",
           rule == RULE_RDEN ? "read" : "write",
           expected ? "missing" : "outside every burst",
           beat
           ));
    endfunction

    // Mismatching beats within one burst of the previous mismatch belong to
    // the same fault, so a shifted window is counted once.
    function void check_write_data();
      longint              beat;
      logic   [RING_W-1:0] slot;
      logic                expected;
      for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
        beat     = 8 * longint'(cycle_count) + longint'(lane);
        slot     = ring_slot(beat);
        expected = write_ring[slot].valid && write_ring[slot].beat == beat;
        if (expected) write_ring[slot].valid = 1'b0;
        if (wrdata_en_in[lane] != expected) begin
          if (beat - wrdata_miss_last > BURST_SPAN) beat_fault(RULE_WRDATA_EN, beat, expected);
          wrdata_miss_last = beat;
        end else if (expected) begin
          store_beat(write_ring[slot].line, write_ring[slot].index, wrdata_in[lane]);
        end
      end
    endfunction

    function void check_read_enables();
      longint beat;
      for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
        beat = 8 * longint'(cycle_count) + longint'(lane);
        if (rden_in[lane] != rddata_valid_now[lane]) begin
          if (beat - rden_miss_last > BURST_SPAN)
            beat_fault(RULE_RDEN, beat, rddata_valid_now[lane]);
          rden_miss_last = beat;
        end
      end
    endfunction

    function void drive_read_data();
      longint              beat;
      logic   [RING_W-1:0] slot;
      for (int lane = 0; lane < BEATS_PER_CYCLE; lane++) begin
        beat = 8 * longint'(cycle_count + 1) + longint'(lane);
        slot = ring_slot(beat);
        if (read_ring[slot].valid && read_ring[slot].beat == beat) begin
          rddata_nxt[lane]       = read_ring[slot].data;
          rddata_valid_nxt[lane] = 1'b1;
          read_ring[slot].valid  = 1'b0;
        end
      end
    endfunction

    // ========================================================================
    // Cycle
    // ========================================================================

    function void load_timing();
      t_rcd      = longint'(timing_in.t_rcd);
      t_rp       = longint'(timing_in.t_rp);
      t_ras      = longint'(timing_in.t_ras);
      t_rc       = longint'(timing_in.t_rc);
      t_rrd_s    = longint'(timing_in.t_rrd_s);
      t_rrd_l    = longint'(timing_in.t_rrd_l);
      t_faw      = longint'(timing_in.t_faw);
      t_rtp      = longint'(timing_in.t_rtp);
      t_ccd_s    = longint'(timing_in.t_ccd_s);
      t_ccd_l    = longint'(timing_in.t_ccd_l);
      t_ccd_l_wr = longint'(timing_in.t_ccd_l_wr);
      t_wr       = longint'(timing_in.t_wr);
      t_wtr_s    = longint'(timing_in.t_wtr_s);
      t_wtr_l    = longint'(timing_in.t_wtr_l);
      t_rtw      = longint'(timing_in.t_rtw);
      t_rtrs     = longint'(timing_in.t_rtrs);
      t_cl       = longint'(timing_in.cl);
      t_cwl      = longint'(timing_in.cwl);
      t_refsbrd  = longint'(timing_in.t_refsbrd);
      t_rfc      = longint'(timing_in.t_rfc);
      t_rfcsb    = longint'(timing_in.t_rfcsb);
    endfunction

    function void execute(input epm_phy_cmd_t cmd);
      if (trace_on) $display("%s clock %0d %s", NAME, now, describe(cmd));
      case (cmd.cmd)
        CMD_NOP: ;
        CMD_ACT: do_act(cmd);
        CMD_RD, CMD_WR: do_column(cmd);
        CMD_PRE, CMD_PREAB, CMD_PRESB: do_precharge(cmd);
        CMD_REFAB: do_refab(cmd);
        CMD_REFSB: do_refsb(cmd);
        CMD_MRW, CMD_MPC: begin
          if (now < refab_end[cmd.rank]) begin
            fault(RULE_RFC, cmd, $sformatf("%0d clocks before REFAB ends", refab_end[cmd.rank] - now
                  ));
          end
          if (cmd.cmd == CMD_MRW) counts.mrw++;
          else counts.mpc++;
        end
        default: flag(RULE_COMMAND, $sformatf("unknown %s", describe(cmd)));
      endcase
    endfunction

    function void enter_reset();
      in_reset        = 1'b1;
      refresh_active  = 1'b0;
      refresh_enabled = 1'b0;
      bus_bursts.delete();
      for (int slot = 0; slot < RING_BEATS; slot++) begin
        write_ring[slot].valid = 1'b0;
        read_ring[slot].valid  = 1'b0;
      end
    endfunction

    // Open rows survive a controller reset, as they would in the devices, and
    // firmware is expected to precharge them. A test can ask for every bank to
    // be closed instead.
    function void leave_reset();
      in_reset = 1'b0;
      if (!close_on_reset) return;
      for (int id = 0; id < BANKS; id++) bank_open[id] = 1'b0;
      for (int rank = 0; rank < RANKS; rank++) begin
        open_rank[rank] = 0;
        for (int index = 0; index < BANKS_PER_BG; index++) open_index[rank][index] = 0;
      end
    endfunction

    // Returns 1 when the command in the next slot must be ignored.
    function logic slot_fault(input int slot);
      if (slot == SLOTS - 1) begin
        fault(RULE_SLOT, cmd_in[slot], "in slot 3");
        return 1'b0;
      end
      fault(RULE_SLOT, cmd_in[slot], $sformatf(
            "in slot %0d is followed by %s, which is ignored", slot, describe(cmd_in[slot+1])));
      return 1'b1;
    endfunction

    function void step(input logic rst_n, input epm_phy_slots_t cmd, input epm_phy_beats_t wrdata,
                       input logic [7:0] wrdata_en, input logic [7:0] rden,
                       input epm_timing_t timing, input epm_refresh_cfg_t refresh,
                       input logic hot);
      logic skip;
      rst_n_in         = rst_n;
      cmd_in           = cmd;
      wrdata_in        = wrdata;
      wrdata_en_in     = wrdata_en;
      rden_in          = rden;
      timing_in        = timing;
      refresh_in       = refresh;
      hot_in           = hot;
      rddata_valid_now = rddata_valid_nxt;
      rddata_nxt       = '0;
      rddata_valid_nxt = '0;
      if (!rst_n_in) begin
        if (!in_reset) enter_reset();
        cycle_count++;
        return;
      end
      if (in_reset) leave_reset();
      load_timing();
      counts.cycles++;

      // Commands
      now = 4 * longint'(cycle_count);
      refresh_track();
      skip = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        now = 4 * longint'(cycle_count) + longint'(slot);
        if (skip) begin
          skip = 1'b0;
        end else if (cmd_in[slot].cmd != CMD_NOP) begin
          if (epm_cmd_two_slot(
                  cmd_in[slot].cmd
              ) && (slot == SLOTS - 1 || cmd_in[slot+1].cmd != CMD_NOP)) begin
            skip = slot_fault(slot);
          end
          execute(cmd_in[slot]);
        end
        refresh_interval();
      end

      // Data
      now = 4 * longint'(cycle_count);
      check_write_data();
      check_read_enables();
      drive_read_data();
      cycle_count++;
    endfunction

    // ========================================================================
    // Testbench access
    // ========================================================================

    function void set_violation_fatal(input logic fatal);
      fatal_mode = fatal;
    endfunction

    function void close_banks_after_reset(input logic enable);
      close_on_reset = enable;
    endfunction

    function void inject_flip(input logic rank, input logic [BG_W-1:0] bg,
                              input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                              input logic [COL_W-1:0] col, input int beat, input epm_beat_t mask,
                              input logic stuck);
      logic       [LINE_ID_W-1:0] line;
      epm_burst_t                 burst;
      line = line_id(rank, bg, bank, row, col);
      if (beat < 0 || beat >= BURST_BEATS) begin
        $error("%s inject_flip beat %0d is outside the burst", NAME, beat);
        return;
      end
      if (stuck) begin
        if (!stuck_flips.exists(line)) stuck_flips[line] = '0;
        stuck_flips[line][beat] = stuck_flips[line][beat] | mask;
      end else begin
        burst = stored_burst(line);
        store_beat(line, beat, burst[beat] ^ mask);
      end
    endfunction

    function void clear_stuck(input logic rank, input logic [BG_W-1:0] bg,
                              input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                              input logic [COL_W-1:0] col);
      stuck_flips.delete(line_id(rank, bg, bank, row, col));
    endfunction

    // Returns the stored burst, without stuck flips.
    function epm_burst_t peek(input logic rank, input logic [BG_W-1:0] bg,
                              input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                              input logic [COL_W-1:0] col);
      return stored_burst(line_id(rank, bg, bank, row, col));
    endfunction

    function void poke(input logic rank, input logic [BG_W-1:0] bg, input logic [BANK_W-1:0] bank,
                       input logic [ROW_W-1:0] row, input logic [COL_W-1:0] col,
                       input epm_burst_t burst);
      memory[line_id(rank, bg, bank, row, col)] = burst;
    endfunction

    function longint unsigned violations();
      return violation_total;
    endfunction

    function longint unsigned rule_violations(input epm_ddr5_rule_e rule);
      return rule_total[rule];
    endfunction

    function epm_ddr5_counts_t counters();
      return counts;
    endfunction

    // Refreshes received by each bank with this index, all-bank ones included
    function longint unsigned refresh_count(input logic rank, input logic [BANK_W-1:0] index);
      return refab_count[rank] + refsb_count[rank][index];
    endfunction

    // Refreshes owed and not yet issued. Normal mode ignores the index.
    function int refresh_owed(input logic rank, input logic [BANK_W-1:0] index);
      if (!refresh_active) return 0;
      return refresh_same_bank ? owed_sb[rank][index] : owed_ab[rank];
    endfunction

    function longint unsigned dram_clock();
      return 4 * cycle_count;
    endfunction

    function void report();
      epm_ddr5_rule_e kind;
      $display("%s: %0d ACT, %0d RD (%0d AP), %0d WR (%0d AP), %0d row hits", NAME, counts.act,
               counts.rd, counts.rd_ap, counts.wr, counts.wr_ap, counts.row_hits);
      $display("%s: %0d PRE, %0d PREAB, %0d PRESB, %0d REFAB, %0d REFSB, %0d MRW, %0d MPC", NAME,
               counts.pre, counts.preab, counts.presb, counts.refab, counts.refsb, counts.mrw,
               counts.mpc);
      $display("%s: refreshes per bank index", NAME);
      $display("%s:   rank   index 0   index 1   index 2   index 3", NAME);
      for (int rank = 0; rank < RANKS; rank++) begin
        $display(
            "%s:   %4d  %8d  %8d  %8d  %8d", NAME, rank, refab_count[rank] + refsb_count[rank][0],
            refab_count[rank] + refsb_count[rank][1], refab_count[rank] + refsb_count[rank][2],
            refab_count[rank] + refsb_count[rank][3]);
      end
      for (int rule = 0; rule < RULES; rule++) begin
        if (rule_total[rule] != 0) begin
          kind = epm_ddr5_rule_e'(rule);
          $display("%s: %0d %s violations", NAME, rule_total[rule], kind.name());
        end
      end
      $display("%s: %0d violations in %0d cycles", NAME, violation_total, counts.cycles);
    endfunction

  endclass
  // ==========================================================================
  // Device instance
  // ==========================================================================

  epm_ddr5_device       device;
  epm_phy_beats_t       rddata_r;
  logic           [7:0] rddata_valid_r;

  initial device = new();

  always @(posedge i_clk) begin
    device.step(i_rst_n, i_cmd, i_wrdata, i_wrdata_en, i_rden, i_timing, i_refresh, i_temp_hot);
    rddata_r       <= device.rddata_nxt;
    rddata_valid_r <= device.rddata_valid_nxt;
  end

  assign o_rddata       = rddata_r;
  assign o_rddata_valid = rddata_valid_r;

  final device.report();

  // ==========================================================================
  // Testbench interface
  // ==========================================================================

  function automatic void set_violation_fatal(input logic fatal);
    device.set_violation_fatal(fatal);
  endfunction

  function automatic void close_banks_after_reset(input logic enable);
    device.close_banks_after_reset(enable);
  endfunction

  function automatic void inject_flip(input logic rank, input logic [BG_W-1:0] bg,
                                      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                                      input logic [COL_W-1:0] col, input int beat,
                                      input epm_beat_t mask, input logic stuck);
    device.inject_flip(rank, bg, bank, row, col, beat, mask, stuck);
  endfunction

  function automatic void clear_stuck(input logic rank, input logic [BG_W-1:0] bg,
                                      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                                      input logic [COL_W-1:0] col);
    device.clear_stuck(rank, bg, bank, row, col);
  endfunction

  function automatic epm_burst_t peek(input logic rank, input logic [BG_W-1:0] bg,
                                      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                                      input logic [COL_W-1:0] col);
    return device.peek(rank, bg, bank, row, col);
  endfunction

  function automatic void poke(input logic rank, input logic [BG_W-1:0] bg,
                               input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                               input logic [COL_W-1:0] col, input epm_burst_t burst);
    device.poke(rank, bg, bank, row, col, burst);
  endfunction

  function automatic longint unsigned violations();
    return device.violations();
  endfunction

  function automatic longint unsigned rule_violations(input epm_ddr5_rule_e rule);
    return device.rule_violations(rule);
  endfunction

  function automatic epm_ddr5_counts_t counters();
    return device.counters();
  endfunction

  function automatic longint unsigned refresh_count(input logic rank,
                                                    input logic [BANK_W-1:0] index);
    return device.refresh_count(rank, index);
  endfunction

  function automatic int refresh_owed(input logic rank, input logic [BANK_W-1:0] index);
    return device.refresh_owed(rank, index);
  endfunction

  function automatic longint unsigned dram_clock();
    return device.dram_clock();
  endfunction

endmodule
