// ============================================================================
// epm_reg_pkg.sv  APB register map addresses and reset values
// ============================================================================

package epm_reg_pkg;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  typedef logic [APB_ADDR_W-1:0] epm_apb_addr_t;

  localparam logic [31:0] EPM_ID_VALUE = 32'h4550_4D01;

  // ---- Global ----
  localparam epm_apb_addr_t REG_ID = 16'h0000;
  localparam epm_apb_addr_t REG_CTRL = 16'h0004;
  localparam epm_apb_addr_t REG_STATUS = 16'h0008;
  localparam epm_apb_addr_t REG_COMMIT = 16'h000C;
  localparam epm_apb_addr_t REG_HOSTS = 16'h0010;

  // ---- DRAM timing ----
  localparam epm_apb_addr_t REG_TIM0 = 16'h0100;
  localparam epm_apb_addr_t REG_TIM1 = 16'h0104;
  localparam epm_apb_addr_t REG_TIM2 = 16'h0108;
  localparam epm_apb_addr_t REG_TIM3 = 16'h010C;
  localparam epm_apb_addr_t REG_TIM4 = 16'h0110;
  localparam epm_apb_addr_t REG_TIM5 = 16'h0114;
  localparam epm_apb_addr_t REG_PHYLAT = 16'h0118;
  localparam epm_apb_addr_t REG_REFCTL = 16'h011C;
  localparam epm_apb_addr_t REG_SCHED0 = 16'h0120;
  localparam epm_apb_addr_t REG_SCHED1 = 16'h0124;
  localparam epm_apb_addr_t REG_PAGE = 16'h0128;
  localparam epm_apb_addr_t REG_TEMP = 16'h012C;

  // ---- QoS global ----
  localparam epm_apb_addr_t REG_QOS_RSV = 16'h0300;
  localparam epm_apb_addr_t REG_CLEAR_RATE = 16'h0304;
  localparam epm_apb_addr_t REG_SCRUB_RATE = 16'h0308;

  // ---- Extent commands ----
  localparam epm_apb_addr_t REG_EXT_CMD = 16'h0400;
  localparam epm_apb_addr_t REG_EXT_STATUS = 16'h0404;
  localparam epm_apb_addr_t REG_EXT_SEL = 16'h0408;
  localparam epm_apb_addr_t REG_EXT_INFO = 16'h040C;

  // ---- Scrub and error log ----
  localparam epm_apb_addr_t REG_SCRUB_CTRL = 16'h0500;
  localparam epm_apb_addr_t REG_ERR_CE = 16'h0510;
  localparam epm_apb_addr_t REG_ERR_UE = 16'h0514;
  localparam epm_apb_addr_t REG_ERR_ACCESS = 16'h0518;
  localparam epm_apb_addr_t REG_ERR_MALFORM = 16'h051C;
  localparam epm_apb_addr_t REG_ERR_CLEAR = 16'h0520;
  localparam epm_apb_addr_t REG_ERR_SCRUB = 16'h0524;
  localparam epm_apb_addr_t REG_FIRST_INFO = 16'h0530;
  localparam epm_apb_addr_t REG_FIRST_RC = 16'h0534;
  localparam epm_apb_addr_t REG_FIRST_HA_LO = 16'h0538;
  localparam epm_apb_addr_t REG_FIRST_HA_HI = 16'h053C;
  localparam epm_apb_addr_t REG_INT_STATUS = 16'h0540;
  localparam epm_apb_addr_t REG_INT_MASK = 16'h0544;

  // ---- Firmware command queues, one block per subchannel ----
  localparam epm_apb_addr_t REG_FWQ_BASE = 16'h0600;
  localparam int FWQ_STRIDE = 'h10;
  localparam int FWQ_DATA_OFS = 'h0;
  localparam int FWQ_PUSH_OFS = 'h4;
  localparam int FWQ_STATUS_OFS = 'h8;
  localparam int FWQ_DEPTH = 16;

  // ---- Histogram control ----
  localparam epm_apb_addr_t REG_HIST_CTRL = 16'h0700;
  localparam epm_apb_addr_t REG_HIST_CLEAR = 16'h0704;

  // ---- Ranges, shadowed: host h, range r ----
  localparam epm_apb_addr_t REG_RANGE_BASE = 16'h1000;
  localparam int RANGE_HOST_STRIDE = 'h40;
  localparam int RANGE_STRIDE = 'h8;
  localparam int RANGE_MAP_OFS = 'h4;

  // ---- QoS per host, shadowed ----
  localparam epm_apb_addr_t REG_QOS_BASE = 16'h2000;
  localparam int QOS_HOST_STRIDE = 'h20;
  localparam int QOS_CTRL_OFS = 'h0;
  localparam int QOS_TOKEN_OFS = 'h4;
  localparam int QOS_LIMIT_OFS = 'h8;
  localparam int QOS_CREDIT_OFS = 'hC;

  // ---- Latency histograms: lane l, host h, bin b ----
  localparam epm_apb_addr_t REG_HIST_BASE = 16'h4000;
  localparam int HIST_LANE_STRIDE = 'h400;
  localparam int HIST_HOST_STRIDE = 'h40;

  // ---- Reset values: DDR5-4800B, 16 Gb x4, DRAM clocks ----
  localparam logic [7:0] RST_T_RCD = 8'd39;
  localparam logic [7:0] RST_T_RP = 8'd39;
  localparam logic [7:0] RST_T_RAS = 8'd77;
  localparam logic [7:0] RST_T_RC = 8'd116;
  localparam logic [7:0] RST_T_RRD_S = 8'd8;
  localparam logic [7:0] RST_T_RRD_L = 8'd12;
  localparam logic [7:0] RST_T_FAW = 8'd32;
  localparam logic [7:0] RST_T_RTP = 8'd18;
  localparam logic [7:0] RST_T_CCD_S = 8'd8;
  localparam logic [7:0] RST_T_CCD_L = 8'd12;
  localparam logic [7:0] RST_T_CCD_L_WR = 8'd48;
  localparam logic [7:0] RST_T_WR = 8'd72;
  localparam logic [7:0] RST_T_WTR_S = 8'd6;
  localparam logic [7:0] RST_T_WTR_L = 8'd24;
  localparam logic [7:0] RST_T_RTW = 8'd14;
  localparam logic [7:0] RST_T_RTRS = 8'd2;
  localparam logic [7:0] RST_CL = 8'd40;
  localparam logic [7:0] RST_CWL = 8'd38;
  localparam logic [7:0] RST_T_REFSBRD = 8'd72;
  localparam logic [7:0] RST_RD_LAT = 8'd40;
  localparam logic [7:0] RST_WR_LAT = 8'd38;
  localparam logic [11:0] RST_T_RFC = 12'd708;
  localparam logic [11:0] RST_T_RFCSB = 12'd312;
  localparam logic [15:0] RST_T_REFI = 16'd4680;
  localparam logic [3:0] RST_POSTPONE = 4'd4;
  localparam logic [5:0] RST_WR_HIGH = 6'd24;
  localparam logic [5:0] RST_WR_LOW = 6'd8;
  localparam logic [11:0] RST_RD_AGE_CAP = 12'd256;
  localparam logic [11:0] RST_WR_AGE_CAP = 12'd1024;
  localparam logic [7:0] RST_PAGE_MIN = 8'd8;
  localparam logic [7:0] RST_PAGE_MAX = 8'd64;
  localparam logic [4:0] RST_RSV_READ = 5'd4;
  localparam logic [4:0] RST_RSV_WRITE = 5'd2;
  localparam logic [8:0] RST_READ_LIMIT = 9'd128;
  localparam logic [8:0] RST_SW_READ_LIMIT = 9'd16;
  localparam logic [15:0] RST_TOKEN_RATE = 16'd256;
  localparam logic [15:0] RST_TOKEN_DEPTH = 16'd64;
  localparam logic [15:0] RST_CLEAR_RATE = 16'd16;
  localparam logic [3:0] RST_HIST_SHIFT = 4'd3;
  localparam logic [5:0] RST_CREDITS_LAT = 6'd8;
  localparam logic [5:0] RST_CREDITS_BW = 6'd24;
  localparam logic [5:0] RST_SW_CREDITS_LAT = 6'd1;
  localparam logic [5:0] RST_SW_CREDITS_BW = 6'd3;
  localparam logic [23:0] RST_SCRUB_INTERVAL = 24'd65536;

endpackage
