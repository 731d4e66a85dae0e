// ============================================================================
// epm_regs.sv  APB registers, shadow commit and histograms
// ============================================================================

module epm_regs
  import epm_pkg::*;
  import epm_reg_pkg::*;
#(
    parameter int NLANES   = 4,
    parameter bit SWITCHED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  epm_apb_addr_t                  i_paddr,
    input  logic          [APB_DATA_W-1:0] i_pwdata,
    output logic          [APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,

    // Live settings
    output logic                             o_enable,
    output logic             [  HOST_ID_W:0] o_host_count,
    output epm_timing_t                      o_timing,
    output epm_refresh_cfg_t                 o_refresh,
    output epm_sched_cfg_t                   o_sched,
    output epm_host_ranges_t [MAX_HOSTS-1:0] o_ranges,
    output epm_qos_host_t    [MAX_HOSTS-1:0] o_qos_host,
    output epm_qos_global_t                  o_qos_global,
    output epm_scrub_cfg_t                   o_scrub,
    input  logic             [          1:0] i_temp_hot,
    output logic             [          1:0] o_temp_hot,

    // Extent commands
    output logic                                 o_ext_cmd_valid,
    output epm_extcmd_t                          o_ext_cmd,
    input  epm_extcmd_status_t                   i_ext_status,
    input  logic                                 i_ext_done,
    input  epm_extent_t        [    EXTENTS-1:0] i_extents,
    input  logic               [CLEAR_SLOTS-1:0] i_clear_active,

    // Firmware command queues
    output logic        [SUBCHANNELS-1:0]      o_fw_push,
    output epm_fw_cmd_t                        o_fw_cmd,
    input  logic        [SUBCHANNELS-1:0][4:0] i_fw_count,
    input  logic        [SUBCHANNELS-1:0]      i_fw_idle,

    // Error log
    output logic            [ERR_CLEAR_W-1:0] o_count_clear,
    input  epm_err_counts_t                   i_counts,
    input  epm_err_report_t                   i_first,
    input  logic            [      IRQ_W-1:0] i_irq_events,

    // Telemetry
    input epm_lat_sample_t [NLANES-1:0] i_lat,
    input logic            [NLANES-1:0] i_lane_ready
);

  localparam int HOSTS_USED = SWITCHED ? MAX_HOSTS : DIRECT_PORTS;
  localparam int HIST_HOSTS = SWITCHED ? MAX_HOSTS : 1;
  localparam int HIST_DEPTH = HIST_HOSTS * BINS;
  localparam int HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int HIST_W = 32;
  localparam int IRQ_USED = IRQ_W;
  localparam int IRQ_FWQ_BIT = IRQ_FWQ;
  localparam int FWQ_DATA_W = MR_ADDR_W + MR_DATA_W + $bits(o_fw_cmd.wait_cycles);

  localparam logic [HOST_ID_W:0] HOSTS_RESET = SWITCHED ? 5'd16 : 5'd4;
  localparam logic [8:0] READ_LIMIT_RESET = SWITCHED ? RST_SW_READ_LIMIT : RST_READ_LIMIT;
  localparam logic [5:0] CREDITS_LAT_RESET = SWITCHED ? RST_SW_CREDITS_LAT : RST_CREDITS_LAT;
  localparam logic [5:0] CREDITS_BW_RESET = SWITCHED ? RST_SW_CREDITS_BW : RST_CREDITS_BW;

  // ---- Reset values ----
  localparam epm_timing_t TIMING_RESET = '{
      t_rcd: RST_T_RCD,
      t_rp: RST_T_RP,
      t_ras: RST_T_RAS,
      t_rc: RST_T_RC,
      t_rrd_s: RST_T_RRD_S,
      t_rrd_l: RST_T_RRD_L,
      t_faw: RST_T_FAW,
      t_rtp: RST_T_RTP,
      t_ccd_s: RST_T_CCD_S,
      t_ccd_l: RST_T_CCD_L,
      t_ccd_l_wr: RST_T_CCD_L_WR,
      t_wr: RST_T_WR,
      t_wtr_s: RST_T_WTR_S,
      t_wtr_l: RST_T_WTR_L,
      t_rtw: RST_T_RTW,
      t_rtrs: RST_T_RTRS,
      cl: RST_CL,
      cwl: RST_CWL,
      t_refsbrd: RST_T_REFSBRD,
      rd_lat: RST_RD_LAT,
      wr_lat: RST_WR_LAT,
      t_rfc: RST_T_RFC,
      t_rfcsb: RST_T_RFCSB
  };

  localparam epm_refresh_cfg_t REFRESH_RESET = '{
      enable: 1'b1,
      same_bank: 1'b1,
      t_refi: RST_T_REFI,
      postpone_max: RST_POSTPONE
  };

  localparam epm_sched_cfg_t SCHED_RESET = '{
      wr_high: RST_WR_HIGH,
      wr_low: RST_WR_LOW,
      rd_age_cap: RST_RD_AGE_CAP,
      wr_age_cap: RST_WR_AGE_CAP,
      page_min: RST_PAGE_MIN,
      page_max: RST_PAGE_MAX,
      page_adaptive: 1'b1
  };

  localparam epm_qos_host_t QOS_HOST_RESET = '{
      lat_enable: 1'b0,
      cap_mode: 1'b0,
      token_rate: RST_TOKEN_RATE,
      token_depth: RST_TOKEN_DEPTH,
      read_limit: READ_LIMIT_RESET,
      credits_lat: CREDITS_LAT_RESET,
      credits_bw: CREDITS_BW_RESET
  };

  localparam epm_qos_global_t QOS_GLOBAL_RESET = '{
      rsv_read: RST_RSV_READ,
      rsv_write: RST_RSV_WRITE,
      clear_min_rate: RST_CLEAR_RATE,
      scrub_min_rate: 16'd0
  };

  localparam epm_scrub_cfg_t SCRUB_RESET = '{enable: 1'b0, interval: RST_SCRUB_INTERVAL};

  // ---- APB phases ----
  // Reads take one wait state so that the read mux and the histogram RAM
  // are both registered before PRDATA.
  logic                  access;
  logic                  write_access;
  logic                  read_first;
  logic                  read_pending_r;
  logic [APB_DATA_W-1:0] read_data_r;
  logic [APB_DATA_W-1:0] read_data;
  logic                  read_error_r;
  logic                  read_hist_r;
  logic                  addr_ok;
  logic                  write_ok;

  assign access       = i_psel && i_penable;
  assign write_access = access && i_pwrite;
  assign read_first   = access && !i_pwrite && !read_pending_r;

  // ---- Storage ----
  logic                                               enable_r;
  logic             [    HOST_ID_W:0]                 host_count_r;
  epm_timing_t                                        timing_r;
  epm_refresh_cfg_t                                   refresh_r;
  epm_sched_cfg_t                                     sched_r;
  epm_qos_global_t                                    qos_global_r;
  epm_scrub_cfg_t                                     scrub_r;
  epm_range_t       [ HOSTS_USED-1:0][    RANGES-1:0] range_shadow_r;
  epm_range_t       [ HOSTS_USED-1:0][    RANGES-1:0] range_live_r;
  epm_qos_host_t    [ HOSTS_USED-1:0]                 qos_shadow_r;
  epm_qos_host_t    [ HOSTS_USED-1:0]                 qos_live_r;
  epm_extent_id_t                                     ext_sel_r;
  logic             [            3:0]                 hist_shift_r;
  logic             [   IRQ_USED-1:0]                 int_status_r;
  logic             [   IRQ_USED-1:0]                 int_mask_r;
  logic             [SUBCHANNELS-1:0][FWQ_DATA_W-1:0] fwq_data_r;
  logic             [SUBCHANNELS-1:0]                 fwq_overflow_r;
  logic             [SUBCHANNELS-1:0]                 fw_idle_r;

  // ---- Address fields ----
  logic                                               in_range_area;
  logic                                               in_qos_area;
  logic                                               in_hist_area;
  logic                                               in_fwq_area;
  logic             [  HOST_ID_W-1:0]                 area_range_host;
  logic             [            2:0]                 area_range_index;
  logic                                               area_range_map;
  logic             [  HOST_ID_W-1:0]                 area_qos_host;
  logic             [            1:0]                 area_qos_word;
  logic             [            1:0]                 area_fwq_sc;
  logic             [            3:0]                 area_fwq_offset;
  logic             [            1:0]                 area_hist_lane;
  logic             [  HOST_ID_W-1:0]                 area_hist_host;
  logic             [            3:0]                 area_hist_bin;

  assign in_range_area    = (i_paddr & ~16'h03FF) == REG_RANGE_BASE;
  assign in_qos_area      = (i_paddr & ~16'h01FF) == REG_QOS_BASE;
  assign in_hist_area     = (i_paddr & ~16'h0FFF) == REG_HIST_BASE;
  assign in_fwq_area      = (i_paddr & ~16'h003F) == REG_FWQ_BASE;
  assign area_range_host  = i_paddr[9:6];
  assign area_range_index = i_paddr[5:3];
  assign area_range_map   = i_paddr[2];
  assign area_qos_host    = i_paddr[8:5];
  assign area_qos_word    = i_paddr[3:2];
  assign area_fwq_sc      = i_paddr[5:4];
  assign area_fwq_offset  = i_paddr[3:0];
  assign area_hist_lane   = i_paddr[11:10];
  assign area_hist_host   = i_paddr[9:6];
  assign area_hist_bin    = i_paddr[5:2];

  // ---- Address decode ----
  always_comb begin
    addr_ok  = 1'b0;
    write_ok = 1'b0;
    if (i_paddr[1:0] == 2'b00) begin
      if (in_range_area) begin
        addr_ok  = int'(area_range_host) < HOSTS_USED;
        write_ok = addr_ok;
      end else if (in_qos_area) begin
        addr_ok  = (int'(area_qos_host) < HOSTS_USED) && (i_paddr[4] == 1'b0);
        write_ok = addr_ok;
      end else if (in_hist_area) begin
        addr_ok = int'(area_hist_lane) < NLANES;
      end else if (in_fwq_area) begin
        addr_ok  = area_fwq_offset inside {4'h0, 4'h4, 4'h8};
        write_ok = addr_ok;
      end else begin
        unique case (i_paddr)
          REG_ID, REG_STATUS, REG_TEMP, REG_EXT_STATUS, REG_EXT_INFO,
          REG_ERR_CE, REG_ERR_UE, REG_ERR_ACCESS, REG_ERR_MALFORM, REG_ERR_SCRUB,
          REG_FIRST_INFO, REG_FIRST_RC, REG_FIRST_HA_LO, REG_FIRST_HA_HI: begin
            addr_ok = 1'b1;
          end
          REG_CTRL, REG_COMMIT, REG_HOSTS, REG_TIM0, REG_TIM1, REG_TIM2, REG_TIM3, REG_TIM4,
          REG_TIM5, REG_PHYLAT, REG_REFCTL, REG_SCHED0, REG_SCHED1, REG_PAGE, REG_QOS_RSV,
          REG_CLEAR_RATE, REG_SCRUB_RATE, REG_EXT_CMD, REG_EXT_SEL, REG_SCRUB_CTRL,
          REG_ERR_CLEAR, REG_INT_STATUS, REG_INT_MASK, REG_HIST_CTRL, REG_HIST_CLEAR: begin
            addr_ok  = 1'b1;
            write_ok = 1'b1;
          end
          default: begin
            addr_ok = 1'b0;
          end
        endcase
      end
    end
  end

  // ---- Write side effects ----
  logic                   wr_hit;
  logic                   commit;
  logic [SUBCHANNELS-1:0] fw_push_nxt;
  logic                   ext_cmd_nxt;
  logic [ERR_CLEAR_W-1:0] count_clear_nxt;
  logic                   hist_clear_start;

  assign wr_hit = write_access && write_ok;
  assign commit = wr_hit && (i_paddr == REG_COMMIT) && i_pwdata[0];
  assign ext_cmd_nxt = wr_hit && (i_paddr == REG_EXT_CMD) && !i_ext_status.busy;
  assign hist_clear_start = wr_hit && (i_paddr == REG_HIST_CLEAR) && i_pwdata[0];
  assign count_clear_nxt = (wr_hit && (i_paddr == REG_ERR_CLEAR)) ? i_pwdata[ERR_CLEAR_W-1:0] : '0;

  always_comb begin
    fw_push_nxt = '0;
    if (wr_hit && in_fwq_area && (area_fwq_offset == 4'(FWQ_PUSH_OFS))) begin
      fw_push_nxt[area_fwq_sc] = i_fw_count[area_fwq_sc] < 5'(FWQ_DEPTH);
    end
  end

  // ---- Control and timing registers ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      host_count_r <= HOSTS_RESET;
      timing_r     <= TIMING_RESET;
      refresh_r    <= REFRESH_RESET;
      sched_r      <= SCHED_RESET;
      qos_global_r <= QOS_GLOBAL_RESET;
      scrub_r      <= SCRUB_RESET;
      ext_sel_r    <= '0;
      hist_shift_r <= RST_HIST_SHIFT;
      int_mask_r   <= '0;
    end else if (wr_hit) begin
      unique case (i_paddr)
        REG_CTRL:       enable_r <= i_pwdata[0];
        REG_HOSTS:      if (SWITCHED) host_count_r <= i_pwdata[HOST_ID_W:0];
        REG_TIM0: begin
          timing_r.t_rcd <= i_pwdata[7:0];
          timing_r.t_rp  <= i_pwdata[15:8];
          timing_r.t_ras <= i_pwdata[23:16];
          timing_r.t_rc  <= i_pwdata[31:24];
        end
        REG_TIM1: begin
          timing_r.t_rrd_s <= i_pwdata[7:0];
          timing_r.t_rrd_l <= i_pwdata[15:8];
          timing_r.t_faw   <= i_pwdata[23:16];
          timing_r.t_rtp   <= i_pwdata[31:24];
        end
        REG_TIM2: begin
          timing_r.t_ccd_s    <= i_pwdata[7:0];
          timing_r.t_ccd_l    <= i_pwdata[15:8];
          timing_r.t_ccd_l_wr <= i_pwdata[23:16];
          timing_r.t_wr       <= i_pwdata[31:24];
        end
        REG_TIM3: begin
          timing_r.t_wtr_s <= i_pwdata[7:0];
          timing_r.t_wtr_l <= i_pwdata[15:8];
          timing_r.t_rtw   <= i_pwdata[23:16];
          timing_r.t_rtrs  <= i_pwdata[31:24];
        end
        REG_TIM4: begin
          timing_r.cl        <= i_pwdata[7:0];
          timing_r.cwl       <= i_pwdata[15:8];
          timing_r.t_refsbrd <= i_pwdata[23:16];
        end
        REG_TIM5: begin
          timing_r.t_rfc   <= i_pwdata[11:0];
          timing_r.t_rfcsb <= i_pwdata[27:16];
        end
        REG_PHYLAT: begin
          timing_r.rd_lat <= i_pwdata[7:0];
          timing_r.wr_lat <= i_pwdata[15:8];
        end
        REG_REFCTL: begin
          refresh_r.t_refi       <= i_pwdata[15:0];
          refresh_r.postpone_max <= i_pwdata[19:16];
          refresh_r.same_bank    <= i_pwdata[24];
          refresh_r.enable       <= i_pwdata[25];
        end
        REG_SCHED0: begin
          sched_r.wr_high <= i_pwdata[5:0];
          sched_r.wr_low  <= i_pwdata[13:8];
        end
        REG_SCHED1: begin
          sched_r.rd_age_cap <= i_pwdata[11:0];
          sched_r.wr_age_cap <= i_pwdata[27:16];
        end
        REG_PAGE: begin
          sched_r.page_min      <= i_pwdata[7:0];
          sched_r.page_max      <= i_pwdata[15:8];
          sched_r.page_adaptive <= i_pwdata[16];
        end
        REG_QOS_RSV: begin
          qos_global_r.rsv_read  <= i_pwdata[4:0];
          qos_global_r.rsv_write <= i_pwdata[12:8];
        end
        REG_CLEAR_RATE: qos_global_r.clear_min_rate <= i_pwdata[15:0];
        REG_SCRUB_RATE: qos_global_r.scrub_min_rate <= i_pwdata[15:0];
        REG_SCRUB_CTRL: begin
          scrub_r.enable   <= i_pwdata[0];
          scrub_r.interval <= i_pwdata[31:8];
        end
        REG_EXT_SEL:    ext_sel_r <= i_pwdata[EXTENT_W-1:0];
        REG_INT_MASK:   int_mask_r <= i_pwdata[IRQ_USED-1:0];
        REG_HIST_CTRL:  hist_shift_r <= i_pwdata[3:0];
        default:        ;
      endcase
    end
  end

  // ---- Shadowed ranges and QoS ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_shadow_r <= '0;
      range_live_r   <= '0;
      qos_shadow_r   <= {HOSTS_USED{QOS_HOST_RESET}};
      qos_live_r     <= {HOSTS_USED{QOS_HOST_RESET}};
    end else begin
      if (wr_hit && in_range_area) begin
        if (area_range_map) begin
          range_shadow_r[area_range_host][area_range_index].count  <= i_pwdata[9:0];
          range_shadow_r[area_range_host][area_range_index].extent <= i_pwdata[24:16];
        end else begin
          range_shadow_r[area_range_host][area_range_index].base  <= i_pwdata[19:0];
          range_shadow_r[area_range_host][area_range_index].valid <= i_pwdata[31];
        end
      end

      if (wr_hit && in_qos_area) begin
        unique case (area_qos_word)
          2'd0: begin
            qos_shadow_r[area_qos_host].lat_enable <= i_pwdata[0];
            qos_shadow_r[area_qos_host].cap_mode   <= i_pwdata[1];
          end
          2'd1: begin
            qos_shadow_r[area_qos_host].token_rate  <= i_pwdata[15:0];
            qos_shadow_r[area_qos_host].token_depth <= i_pwdata[31:16];
          end
          2'd2: qos_shadow_r[area_qos_host].read_limit <= i_pwdata[8:0];
          default: begin
            qos_shadow_r[area_qos_host].credits_lat <= i_pwdata[5:0];
            qos_shadow_r[area_qos_host].credits_bw  <= i_pwdata[13:8];
          end
        endcase
      end

      // Every shadow moves in one cycle, so a request sees one set whole
      if (commit) begin
        range_live_r <= range_shadow_r;
        qos_live_r   <= qos_shadow_r;
      end
    end
  end

  // ---- Firmware queue staging ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwq_data_r     <= '0;
      fwq_overflow_r <= '0;
      fw_idle_r      <= '1;
    end else begin
      fw_idle_r <= i_fw_idle;
      if (wr_hit && in_fwq_area) begin
        if (area_fwq_offset == 4'(FWQ_DATA_OFS)) begin
          fwq_data_r[area_fwq_sc] <= i_pwdata[FWQ_DATA_W-1:0];
        end else if (area_fwq_offset == 4'(FWQ_PUSH_OFS)) begin
          if (i_fw_count[area_fwq_sc] >= 5'(FWQ_DEPTH)) begin
            fwq_overflow_r[area_fwq_sc] <= 1'b1;
          end
        end else if (i_pwdata[9]) begin
          fwq_overflow_r[area_fwq_sc] <= 1'b0;
        end
      end
    end
  end

  // ---- Command pulses ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ext_cmd_valid <= 1'b0;
      o_ext_cmd       <= '0;
      o_fw_push       <= '0;
      o_fw_cmd        <= '0;
      o_count_clear   <= '0;
    end else begin
      o_ext_cmd_valid <= ext_cmd_nxt;
      if (ext_cmd_nxt) begin
        o_ext_cmd.extent <= i_pwdata[EXTENT_W-1:0];
        o_ext_cmd.host   <= i_pwdata[19:16];
        o_ext_cmd.op     <= epm_extcmd_e'(i_pwdata[26:24]);
        o_ext_cmd.clear  <= i_pwdata[28];
      end
      o_fw_push <= fw_push_nxt;
      if (|fw_push_nxt) begin
        o_fw_cmd.op          <= epm_fw_op_e'(i_pwdata[2:0]);
        o_fw_cmd.rank        <= i_pwdata[4];
        o_fw_cmd.mr_addr     <= fwq_data_r[area_fwq_sc][7:0];
        o_fw_cmd.mr_data     <= fwq_data_r[area_fwq_sc][15:8];
        o_fw_cmd.wait_cycles <= fwq_data_r[area_fwq_sc][27:16];
      end
      o_count_clear <= count_clear_nxt;
    end
  end

  // ---- Interrupts ----
  logic [IRQ_USED-1:0] irq_set;
  logic [IRQ_USED-1:0] irq_clear;

  always_comb begin
    irq_set              = i_irq_events[IRQ_USED-1:0];
    irq_set[IRQ_EXTENT]  = i_ext_done;
    irq_set[IRQ_FWQ_BIT] = |(i_fw_idle & ~fw_idle_r);
    irq_clear            = (wr_hit && (i_paddr == REG_INT_STATUS)) ? i_pwdata[IRQ_USED-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      o_irq        <= 1'b0;
    end else begin
      int_status_r <= (int_status_r & ~irq_clear) | irq_set;
      o_irq        <= |(int_status_r & int_mask_r);
    end
  end

  // ---- Temperature flags ----
  epm_sync #(
      .WIDTH(2)
  ) u_temp_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_temp_hot),
      .o_data (o_temp_hot)
  );

  // ---- Capture fields not in the map ----
  // The tracker entry of an ECC detection cannot be predicted from the ports
  logic unused_first_entry;
  assign unused_first_entry = ^i_first.entry;

  // ---- Latency histograms ----
  logic [     NLANES-1:0][HIST_W-1:0] hist_rd_data;
  logic                               hist_apb_read;
  logic                               hist_zero;
  logic [HIST_ADDR_W-1:0]             hist_apb_addr;

  assign hist_zero     = !SWITCHED && (int'(area_hist_host) != int'(area_hist_lane));
  assign hist_apb_read = read_first && addr_ok && in_hist_area && !hist_zero;
  if (SWITCHED) begin : g_hist_addr_sw
    assign hist_apb_addr = {area_hist_host, area_hist_bin};
  end else begin : g_hist_addr_dir
    assign hist_apb_addr = area_hist_bin;
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_hist
    epm_hist #(
        .HOSTS(HIST_HOSTS),
        .WIDTH(HIST_W)
    ) u_hist (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_shift   (hist_shift_r),
        .i_clear   (hist_clear_start),
        .i_sample  (i_lat[lane]),
        .i_apb_read(hist_apb_read && (int'(area_hist_lane) == lane)),
        .i_apb_addr(hist_apb_addr),
        .o_apb_data(hist_rd_data[lane])
    );
  end

  // ---- Read mux ----
  epm_extent_t ext_selected;
  assign ext_selected = i_extents[ext_sel_r];

  always_comb begin
    read_data = '0;
    if (in_range_area) begin
      if (int'(area_range_host) < HOSTS_USED) begin
        if (area_range_map) begin
          read_data[9:0]   = range_shadow_r[area_range_host][area_range_index].count;
          read_data[24:16] = range_shadow_r[area_range_host][area_range_index].extent;
        end else begin
          read_data[19:0] = range_shadow_r[area_range_host][area_range_index].base;
          read_data[31]   = range_shadow_r[area_range_host][area_range_index].valid;
        end
      end
    end else if (in_qos_area) begin
      if (int'(area_qos_host) < HOSTS_USED) begin
        unique case (area_qos_word)
          2'd0: begin
            read_data[0] = qos_shadow_r[area_qos_host].lat_enable;
            read_data[1] = qos_shadow_r[area_qos_host].cap_mode;
          end
          2'd1: begin
            read_data[15:0]  = qos_shadow_r[area_qos_host].token_rate;
            read_data[31:16] = qos_shadow_r[area_qos_host].token_depth;
          end
          2'd2: read_data[8:0] = qos_shadow_r[area_qos_host].read_limit;
          default: begin
            read_data[5:0]  = qos_shadow_r[area_qos_host].credits_lat;
            read_data[13:8] = qos_shadow_r[area_qos_host].credits_bw;
          end
        endcase
      end
    end else if (in_fwq_area) begin
      if (area_fwq_offset == 4'(FWQ_DATA_OFS)) begin
        read_data[FWQ_DATA_W-1:0] = fwq_data_r[area_fwq_sc];
      end else if (area_fwq_offset == 4'(FWQ_STATUS_OFS)) begin
        read_data[4:0] = i_fw_count[area_fwq_sc];
        read_data[8]   = i_fw_idle[area_fwq_sc];
        read_data[9]   = fwq_overflow_r[area_fwq_sc];
      end
    end else begin
      unique case (i_paddr)
        REG_ID: read_data = EPM_ID_VALUE;
        REG_CTRL: read_data[0] = enable_r;
        REG_STATUS: begin
          read_data[0]     = enable_r;
          read_data[7:4]   = 4'(i_lane_ready);
          read_data[11:8]  = i_fw_idle;
          read_data[15:12] = i_clear_active;
        end
        REG_HOSTS: read_data[HOST_ID_W:0] = host_count_r;
        REG_TIM0: read_data = {timing_r.t_rc, timing_r.t_ras, timing_r.t_rp, timing_r.t_rcd};
        REG_TIM1: read_data = {timing_r.t_rtp, timing_r.t_faw, timing_r.t_rrd_l, timing_r.t_rrd_s};
        REG_TIM2:
        read_data = {timing_r.t_wr, timing_r.t_ccd_l_wr, timing_r.t_ccd_l, timing_r.t_ccd_s};
        REG_TIM3: read_data = {timing_r.t_rtrs, timing_r.t_rtw, timing_r.t_wtr_l, timing_r.t_wtr_s};
        REG_TIM4: read_data[23:0] = {timing_r.t_refsbrd, timing_r.cwl, timing_r.cl};
        REG_TIM5: begin
          read_data[11:0]  = timing_r.t_rfc;
          read_data[27:16] = timing_r.t_rfcsb;
        end
        REG_PHYLAT: read_data[15:0] = {timing_r.wr_lat, timing_r.rd_lat};
        REG_REFCTL: begin
          read_data[15:0]  = refresh_r.t_refi;
          read_data[19:16] = refresh_r.postpone_max;
          read_data[24]    = refresh_r.same_bank;
          read_data[25]    = refresh_r.enable;
        end
        REG_SCHED0: begin
          read_data[5:0]  = sched_r.wr_high;
          read_data[13:8] = sched_r.wr_low;
        end
        REG_SCHED1: begin
          read_data[11:0]  = sched_r.rd_age_cap;
          read_data[27:16] = sched_r.wr_age_cap;
        end
        REG_PAGE: begin
          read_data[7:0]  = sched_r.page_min;
          read_data[15:8] = sched_r.page_max;
          read_data[16]   = sched_r.page_adaptive;
        end
        REG_TEMP: read_data[1:0] = o_temp_hot;
        REG_QOS_RSV: begin
          read_data[4:0]  = qos_global_r.rsv_read;
          read_data[12:8] = qos_global_r.rsv_write;
        end
        REG_CLEAR_RATE: read_data[15:0] = qos_global_r.clear_min_rate;
        REG_SCRUB_RATE: read_data[15:0] = qos_global_r.scrub_min_rate;
        REG_EXT_STATUS: begin
          read_data[0]   = i_ext_status.busy;
          read_data[7:4] = i_ext_status.result;
        end
        REG_EXT_SEL: read_data[EXTENT_W-1:0] = ext_sel_r;
        REG_EXT_INFO: begin
          read_data[1:0] = ext_selected.state;
          read_data[7:4] = ext_selected.owner;
          read_data[8]   = ext_selected.dirty;
        end
        REG_SCRUB_CTRL: begin
          read_data[0]    = scrub_r.enable;
          read_data[31:8] = scrub_r.interval;
        end
        REG_ERR_CE: read_data[15:0] = i_counts.ce;
        REG_ERR_UE: read_data[15:0] = i_counts.ue;
        REG_ERR_ACCESS: read_data[15:0] = i_counts.access;
        REG_ERR_MALFORM: read_data[15:0] = i_counts.malformed;
        REG_ERR_SCRUB: begin
          read_data[15:0]  = i_counts.scrub_ce;
          read_data[31:16] = i_counts.scrub_ue;
        end
        REG_FIRST_INFO: begin
          read_data[0]     = i_first.valid;
          read_data[2:1]   = i_first.kind;
          read_data[3]     = i_first.scrub;
          read_data[5:4]   = i_first.sc;
          read_data[6]     = i_first.dram.rank;
          read_data[10:8]  = i_first.dram.bg;
          read_data[13:12] = i_first.dram.bank;
          read_data[19:16] = i_first.host;
          read_data[31:24] = i_first.syndrome;
        end
        REG_FIRST_RC: begin
          read_data[16:0]  = i_first.dram.row;
          read_data[29:24] = i_first.dram.col;
        end
        REG_FIRST_HA_LO: read_data = i_first.haddr[31:0];
        REG_FIRST_HA_HI: read_data[9:0] = i_first.haddr[41:32];
        REG_INT_STATUS: read_data[IRQ_USED-1:0] = int_status_r;
        REG_INT_MASK: read_data[IRQ_USED-1:0] = int_mask_r;
        REG_HIST_CTRL: read_data[3:0] = hist_shift_r;
        default: ;
      endcase
    end
  end

  // ---- APB response ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_data_r    <= '0;
      read_error_r   <= 1'b0;
      read_hist_r    <= 1'b0;
    end else begin
      read_pending_r <= read_first;
      if (read_first) begin
        read_data_r  <= addr_ok ? read_data : '0;
        read_error_r <= !addr_ok;
        read_hist_r  <= hist_apb_read;
      end
    end
  end

  always_comb begin
    o_pready  = 1'b0;
    o_pslverr = 1'b0;
    o_prdata  = '0;
    if (write_access) begin
      o_pready  = 1'b1;
      o_pslverr = !addr_ok;
    end else if (access && read_pending_r) begin
      o_pready  = 1'b1;
      o_pslverr = read_error_r;
      o_prdata  = read_hist_r ? hist_rd_data[area_hist_lane] : read_data_r;
    end
  end

  // ---- Live outputs ----
  assign o_enable     = enable_r;
  assign o_host_count = host_count_r;
  assign o_timing     = timing_r;
  assign o_refresh    = refresh_r;
  assign o_sched      = sched_r;
  assign o_qos_global = qos_global_r;
  assign o_scrub      = scrub_r;

  always_comb begin
    o_ranges   = '0;
    o_qos_host = {MAX_HOSTS{QOS_HOST_RESET}};
    for (int host = 0; host < HOSTS_USED; host++) begin
      o_ranges[host]   = range_live_r[host];
      o_qos_host[host] = qos_live_r[host];
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access)
  else $error("epm_regs: PREADY outside an access phase");

  a_read_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_first |=> (!i_psel || !i_penable || o_pready))
  else $error("epm_regs: read not completed in its second access cycle");

  a_one_fw_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fw_push))
  else $error("epm_regs: two firmware queue pushes in one cycle");

`endif

endmodule
