// ============================================================================
// epm_ddr5_ref_cfg.sv  DDR5 reference timing and device model types
// ============================================================================

package epm_ddr5_ref_cfg;

  import epm_pkg::*;

  // ==========================================================================
  // Reference timing (DDR5-4800B, 16 Gb x4, DRAM clocks)
  // ==========================================================================

  // verilog_format: off
  localparam int REF_CL          = 40;
  localparam int REF_CWL         = 38;
  localparam int REF_RD_LAT      = 40;
  localparam int REF_WR_LAT      = 38;
  localparam int REF_T_RCD       = 39;
  localparam int REF_T_RP        = 39;
  localparam int REF_T_RAS       = 77;
  localparam int REF_T_RC        = 116;
  localparam int REF_T_RRD_S     = 8;
  localparam int REF_T_RRD_L     = 12;
  localparam int REF_T_FAW       = 32;
  localparam int REF_T_CCD_S     = 8;
  localparam int REF_T_CCD_L     = 12;
  localparam int REF_T_CCD_L_WR  = 48;
  localparam int REF_T_WTR_S     = 6;
  localparam int REF_T_WTR_L     = 24;
  localparam int REF_T_RTP       = 18;
  localparam int REF_T_WR        = 72;
  localparam int REF_T_RTW       = 14;
  localparam int REF_T_RTRS      = 2;
  localparam int REF_T_REFSBRD   = 72;
  localparam int REF_T_RFC       = 708;
  localparam int REF_T_RFCSB     = 312;
  localparam int REF_T_REFI      = 9360;
  localparam int REF_T_REFI2     = 4680;
  localparam int REF_POSTPONE_AB = 4;
  localparam int REF_POSTPONE_SB = 8;
  // verilog_format: on

  function automatic epm_timing_t ref_timing();
    epm_timing_t timing;
    timing.t_rcd      = TIM_W'(REF_T_RCD);
    timing.t_rp       = TIM_W'(REF_T_RP);
    timing.t_ras      = TIM_W'(REF_T_RAS);
    timing.t_rc       = TIM_W'(REF_T_RC);
    timing.t_rrd_s    = TIM_W'(REF_T_RRD_S);
    timing.t_rrd_l    = TIM_W'(REF_T_RRD_L);
    timing.t_faw      = TIM_W'(REF_T_FAW);
    timing.t_rtp      = TIM_W'(REF_T_RTP);
    timing.t_ccd_s    = TIM_W'(REF_T_CCD_S);
    timing.t_ccd_l    = TIM_W'(REF_T_CCD_L);
    timing.t_ccd_l_wr = TIM_W'(REF_T_CCD_L_WR);
    timing.t_wr       = TIM_W'(REF_T_WR);
    timing.t_wtr_s    = TIM_W'(REF_T_WTR_S);
    timing.t_wtr_l    = TIM_W'(REF_T_WTR_L);
    timing.t_rtw      = TIM_W'(REF_T_RTW);
    timing.t_rtrs     = TIM_W'(REF_T_RTRS);
    timing.cl         = TIM_W'(REF_CL);
    timing.cwl        = TIM_W'(REF_CWL);
    timing.t_refsbrd  = TIM_W'(REF_T_REFSBRD);
    timing.rd_lat     = TIM_W'(REF_RD_LAT);
    timing.wr_lat     = TIM_W'(REF_WR_LAT);
    timing.t_rfc      = TIM_LONG_W'(REF_T_RFC);
    timing.t_rfcsb    = TIM_LONG_W'(REF_T_RFCSB);
    return timing;
  endfunction

  // Same-bank mode runs the device in fine-granularity refresh, so the
  // interval is tREFI2 and the postponement limit doubles.
  function automatic epm_refresh_cfg_t ref_refresh(input logic same_bank);
    epm_refresh_cfg_t refresh;
    refresh.enable       = 1'b1;
    refresh.same_bank    = same_bank;
    refresh.t_refi       = REFI_W'(same_bank ? REF_T_REFI2 : REF_T_REFI);
    refresh.postpone_max = 4'(same_bank ? REF_POSTPONE_SB : REF_POSTPONE_AB);
    return refresh;
  endfunction

  // ==========================================================================
  // Device model rules
  // ==========================================================================

  typedef enum logic [4:0] {
    RULE_SLOT        = 5'd0,
    RULE_COMMAND     = 5'd1,
    RULE_ACT_OPEN    = 5'd2,
    RULE_BANK_CLOSED = 5'd3,
    RULE_ROW_MISS    = 5'd4,
    RULE_RCD         = 5'd5,
    RULE_RAS         = 5'd6,
    RULE_RP          = 5'd7,
    RULE_RC          = 5'd8,
    RULE_RRD_S       = 5'd9,
    RULE_RRD_L       = 5'd10,
    RULE_FAW         = 5'd11,
    RULE_CCD_S       = 5'd12,
    RULE_CCD_L       = 5'd13,
    RULE_CCD_L_WR    = 5'd14,
    RULE_WTR_S       = 5'd15,
    RULE_WTR_L       = 5'd16,
    RULE_RTW         = 5'd17,
    RULE_DATA_BUS    = 5'd18,
    RULE_RTP         = 5'd19,
    RULE_WR          = 5'd20,
    RULE_REF_OPEN    = 5'd21,
    RULE_RFC         = 5'd22,
    RULE_RFCSB       = 5'd23,
    RULE_REFSBRD     = 5'd24,
    RULE_REF_LATE    = 5'd25,
    RULE_WRDATA_EN   = 5'd26,
    RULE_RDEN        = 5'd27,
    RULE_CONFIG      = 5'd28
  } epm_ddr5_rule_e;

  localparam int RULES = 29;

  // ==========================================================================
  // Device model types
  // ==========================================================================

  typedef struct {
    longint unsigned act;
    longint unsigned rd;
    longint unsigned wr;
    longint unsigned rd_ap;
    longint unsigned wr_ap;
    longint unsigned pre;
    longint unsigned preab;
    longint unsigned presb;
    longint unsigned refab;
    longint unsigned refsb;
    longint unsigned mrw;
    longint unsigned mpc;
    longint unsigned row_hits;
    longint unsigned cycles;
  } epm_ddr5_counts_t;

  typedef struct {
    longint first;
    longint last;
    logic   rank;
  } epm_ddr5_bus_burst_t;

  typedef struct {
    logic                 valid;
    longint               beat;
    logic [LINE_ID_W-1:0] line;
    int                   index;
    epm_beat_t            data;
  } epm_ddr5_beat_slot_t;

  // ==========================================================================
  // ECC outcome of returned bursts
  // ==========================================================================

  // Data bit 8m+i has group pattern m rotated left by i, and check bit r has
  // the column 1 << r, as the interface specification lists the code.
  localparam logic [7:0] ECC_GROUP[4] = '{8'h07, 8'h0B, 8'h13, 8'h15};

  typedef enum int {
    ECC_CLEAN = 0,
    ECC_CE    = 1,
    ECC_UE    = 2
  } epm_ecc_kind_e;

  // RD bursts that would decode CE or UE, by model name
  longint unsigned ecc_ce_reads[string];
  longint unsigned ecc_ue_reads[string];

  function automatic logic [7:0] ecc_column(input int position);
    logic [7:0] pattern;
    int         turn;
    if (position >= DATA_BEAT_W) return 8'(1) << (position - DATA_BEAT_W);
    pattern = ECC_GROUP[position/8];
    turn    = position % 8;
    return 8'((pattern << turn) | (pattern >> (8 - turn)));
  endfunction

  function automatic logic [7:0] ecc_syndrome(input epm_beat_t beat);
    logic [7:0] syndrome;
    syndrome = beat[BEAT_W-1:DATA_BEAT_W];
    for (int position = 0; position < DATA_BEAT_W; position++) begin
      if (beat[position]) syndrome ^= ecc_column(position);
    end
    return syndrome;
  endfunction

  function automatic epm_ecc_kind_e ecc_beat_kind(input logic [7:0] syndrome);
    if (syndrome == '0) return ECC_CLEAN;
    if ($countones(syndrome) == 1) return ECC_CE;
    if ($countones(syndrome) == 3) begin
      for (int position = 0; position < DATA_BEAT_W; position++) begin
        if (ecc_column(position) == syndrome) return ECC_CE;
      end
    end
    return ECC_UE;
  endfunction

  // Outcome of a whole line, with the syndrome of its lowest faulty beat
  function automatic epm_ecc_kind_e ecc_burst_kind(input epm_burst_t burst,
                                                   output logic [7:0] first_syndrome);
    epm_ecc_kind_e kind;
    epm_ecc_kind_e beat_kind;
    logic    [7:0] syndrome;
    kind           = ECC_CLEAN;
    first_syndrome = '0;
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      syndrome  = ecc_syndrome(burst[beat]);
      beat_kind = ecc_beat_kind(syndrome);
      if (beat_kind != ECC_CLEAN && kind == ECC_CLEAN) first_syndrome = syndrome;
      if (beat_kind > kind) kind = beat_kind;
    end
    return kind;
  endfunction

  function automatic void ecc_count_read(input string name, input epm_burst_t burst);
    logic [7:0] syndrome;
    if (!ecc_ce_reads.exists(name)) ecc_ce_reads[name] = 0;
    if (!ecc_ue_reads.exists(name)) ecc_ue_reads[name] = 0;
    case (ecc_burst_kind(burst, syndrome))
      ECC_CE:  ecc_ce_reads[name]++;
      ECC_UE:  ecc_ue_reads[name]++;
      default: ;
    endcase
  endfunction

endpackage
