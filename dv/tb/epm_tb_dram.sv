// ============================================================================
// epm_tb_dram.sv  Four DDR5 subchannel models and their back door
// ============================================================================

module epm_tb_dram
  import epm_pkg::*;
  import epm_tb_pkg::*;
  import epm_ddr5_ref_cfg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  epm_phy_slots_t [SUBCHANNELS-1:0]            i_cmd,
    input  epm_phy_beats_t [SUBCHANNELS-1:0]            i_wrdata,
    input  logic [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] i_wrdata_en,
    input  logic [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] i_rden,
    output epm_phy_beats_t [SUBCHANNELS-1:0]            o_rddata,
    output logic [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] o_rddata_valid,
    input  epm_timing_t                                 i_timing,
    input  epm_refresh_cfg_t                            i_refresh,
    input  logic [1:0]                                  i_temp_hot
);

  localparam string SC_NAME[SUBCHANNELS] = '{"sc0", "sc1", "sc2", "sc3"};

  // ==========================================================================
  // Models
  // ==========================================================================

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : gen_sc
    epm_ddr5_model #(
        .NAME             (SC_NAME[sc]),
        .POSTPONE_LIMIT_AB(REF_POSTPONE_AB),
        .POSTPONE_LIMIT_SB(REF_POSTPONE_SB)
    ) u_ddr5 (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cmd         (i_cmd[sc]),
        .i_wrdata      (i_wrdata[sc]),
        .i_wrdata_en   (i_wrdata_en[sc]),
        .i_rden        (i_rden[sc]),
        .o_rddata      (o_rddata[sc]),
        .o_rddata_valid(o_rddata_valid[sc]),
        .i_timing      (i_timing),
        .i_refresh     (i_refresh),
        .i_temp_hot    (i_temp_hot[sc/2])
    );
  end

  // ==========================================================================
  // Back door
  // ==========================================================================

  class tb_backdoor extends epm_backdoor;
    virtual function epm_burst_t peek(input int sc, input epm_dram_addr_t dram);
      case (sc)
        0:       return gen_sc[0].u_ddr5.peek(dram.rank, dram.bg, dram.bank, dram.row, dram.col);
        1:       return gen_sc[1].u_ddr5.peek(dram.rank, dram.bg, dram.bank, dram.row, dram.col);
        2:       return gen_sc[2].u_ddr5.peek(dram.rank, dram.bg, dram.bank, dram.row, dram.col);
        default: return gen_sc[3].u_ddr5.peek(dram.rank, dram.bg, dram.bank, dram.row, dram.col);
      endcase
    endfunction

    virtual function void poke(input int sc, input epm_dram_addr_t dram, input epm_burst_t burst);
      case (sc)
        0:       gen_sc[0].u_ddr5.poke(dram.rank, dram.bg, dram.bank, dram.row, dram.col, burst);
        1:       gen_sc[1].u_ddr5.poke(dram.rank, dram.bg, dram.bank, dram.row, dram.col, burst);
        2:       gen_sc[2].u_ddr5.poke(dram.rank, dram.bg, dram.bank, dram.row, dram.col, burst);
        default: gen_sc[3].u_ddr5.poke(dram.rank, dram.bg, dram.bank, dram.row, dram.col, burst);
      endcase
    endfunction

    virtual function void flip(input int sc, input epm_dram_addr_t dram, input int beat,
                               input epm_beat_t mask);
      case (sc)
        0: gen_sc[0].u_ddr5.inject_flip(dram.rank, dram.bg, dram.bank, dram.row, dram.col, beat,
                                        mask, 1'b0);
        1: gen_sc[1].u_ddr5.inject_flip(dram.rank, dram.bg, dram.bank, dram.row, dram.col, beat,
                                        mask, 1'b0);
        2: gen_sc[2].u_ddr5.inject_flip(dram.rank, dram.bg, dram.bank, dram.row, dram.col, beat,
                                        mask, 1'b0);
        default:
        gen_sc[3].u_ddr5.inject_flip(dram.rank, dram.bg, dram.bank, dram.row, dram.col, beat, mask,
                                     1'b0);
      endcase
    endfunction

    virtual function longint unsigned violations(input int sc);
      case (sc)
        0:       return gen_sc[0].u_ddr5.violations();
        1:       return gen_sc[1].u_ddr5.violations();
        2:       return gen_sc[2].u_ddr5.violations();
        default: return gen_sc[3].u_ddr5.violations();
      endcase
    endfunction

    virtual function longint unsigned dram_clock(input int sc);
      case (sc)
        0:       return gen_sc[0].u_ddr5.dram_clock();
        1:       return gen_sc[1].u_ddr5.dram_clock();
        2:       return gen_sc[2].u_ddr5.dram_clock();
        default: return gen_sc[3].u_ddr5.dram_clock();
      endcase
    endfunction
  endclass

  function automatic epm_backdoor backdoor();
    tb_backdoor door;
    door = new();
    return door;
  endfunction

endmodule
