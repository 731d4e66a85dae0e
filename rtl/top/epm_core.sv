// ============================================================================
// epm_core.sv  Shared core below the host ports
// ============================================================================

module epm_core
  import epm_pkg::*;
  import epm_reg_pkg::*;
#(
    parameter int NLANES   = 4,
    parameter bit SWITCHED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // ---- APB ----
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  epm_apb_addr_t                  i_paddr,
    input  logic          [APB_DATA_W-1:0] i_pwdata,
    output logic          [APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    input  logic          [           1:0] i_temp_hot,

    // ---- Host port lanes, core side ----
    output logic                                        o_enable,
    output logic            [  HOST_ID_W:0]             o_host_count,
    output epm_qos_host_t   [MAX_HOSTS-1:0]             o_qos_host,
    input  logic            [   NLANES-1:0]             i_hp_valid,
    input  epm_req_msg_t    [   NLANES-1:0]             i_hp_msg,
    input  epm_status_e     [   NLANES-1:0]             i_hp_chk_status,
    output epm_short_rsp_t  [   NLANES-1:0]             o_hp_dec_err,
    output epm_short_rsp_t  [          1:0]             o_hp_adm_rsp,
    output epm_credit_evt_t [          1:0]             o_hp_credit_evt,
    output logic            [   NLANES-1:0]             o_hp_line_valid,
    output epm_line_rsp_t   [   NLANES-1:0]             o_hp_line,
    input  logic            [   NLANES-1:0]             i_hp_line_ready,
    output logic            [MAX_HOSTS-1:0][HINT_W-1:0] o_hp_hint,
    input  epm_retire_evt_t [   NLANES-1:0]             i_hp_retire,
    input  epm_lat_sample_t [   NLANES-1:0]             i_hp_lat,
    input  epm_err_report_t [   NLANES-1:0]             i_hp_malformed,
    input  logic                                        i_hp_protocol_err,
    input  logic            [   NLANES-1:0]             i_hp_flush,
    input  logic            [   NLANES-1:0]             i_hp_gen,
    output logic            [   NLANES-1:0]             o_hp_old_busy,

    // ---- PHY, one interface per subchannel ----
    output epm_phy_slots_t [SUBCHANNELS-1:0]                      o_phy_cmd,
    output epm_phy_beats_t [SUBCHANNELS-1:0]                      o_phy_wrdata,
    output logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] o_phy_wrdata_en,
    output logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] o_phy_rden,
    input  epm_phy_beats_t [SUBCHANNELS-1:0]                      i_phy_rddata,
    input  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] i_phy_rddata_valid
);

  localparam int NREPORTS = 2 * NLANES + 2;

  // ---- Settings ----
  epm_timing_t                                            timing;
  epm_refresh_cfg_t                                       refresh_cfg;
  epm_sched_cfg_t                                         sched_cfg;
  epm_host_ranges_t   [  MAX_HOSTS-1:0]                   ranges;
  epm_qos_global_t                                        qos_global;
  epm_scrub_cfg_t                                         scrub_cfg;
  logic               [            1:0]                   temp_hot;

  // ---- Extents ----
  logic                                                   ext_cmd_valid;
  epm_extcmd_t                                            ext_cmd;
  epm_extcmd_status_t                                     ext_status;
  logic                                                   ext_done;
  epm_extent_t        [    EXTENTS-1:0]                   extents;
  epm_ext_update_t                                        ext_update;
  logic                                                   epoch;
  logic               [            1:0]                   epoch_idle;
  logic                                                   release_pending;
  logic               [CLEAR_SLOTS-1:0]                   clear_active;
  epm_extent_id_t     [CLEAR_SLOTS-1:0]                   clear_extent;
  epm_clear_map_t     [CLEAR_SLOTS-1:0]                   clear_map;
  epm_region_evt_t                                        clear_done;
  logic                                                   clr_valid;
  epm_dec_req_t                                           clr_req;
  logic                                                   clr_demand;
  logic                                                   clr_demand_busy;
  logic                                                   clr_ready;
  logic                                                   clr_admitted;
  epm_region_evt_t                                        demand;

  // ---- Decoders ----
  logic               [     NLANES-1:0]                   dec_valid;
  epm_dec_req_t       [     NLANES-1:0]                   dec_req;
  epm_line_t          [     NLANES-1:0]                   dec_data;
  epm_err_report_t    [     NLANES-1:0]                   dec_report;

  // ---- Admission ----
  logic               [            1:0]                   adm_valid;
  epm_dec_req_t       [            1:0]                   adm_req;
  epm_line_t          [            1:0]                   adm_data;
  logic               [SUBCHANNELS-1:0][       ENTRY_W:0] free_read;
  logic               [SUBCHANNELS-1:0][       ENTRY_W:0] free_write;
  epm_retire_evt_t    [            5:0]                   trk_retire;

  // ---- Scrub ----
  logic                                                   scrub_valid;
  epm_dec_req_t                                           scrub_req;
  epm_line_t                                              scrub_data;
  logic                                                   scrub_ready;
  epm_scrub_line_t                                        scrub_line;
  epm_err_report_t    [            1:0]                   trk_report;
  epm_err_report_t    [   NREPORTS-1:0]                   reports;
  logic               [ERR_CLEAR_W-1:0]                   count_clear;
  epm_extent_id_t                                         query_extent;
  logic               [   REGION_W-1:0]                   query_region;
  epm_ext_state_e                                         query_state;
  logic                                                   query_cleared;
  epm_err_counts_t                                        err_counts;
  epm_err_report_t                                        first_err;
  logic               [      IRQ_W-1:0]                   irq_events;

  // ---- Per subchannel ----
  epm_sched_alloc_t   [SUBCHANNELS-1:0]                   sched_alloc;
  logic               [SUBCHANNELS-1:0][PART_ENTRIES-1:0] wr_blocked;
  epm_col_issue_t     [SUBCHANNELS-1:0]                   col_issue;
  epm_wb_write_t      [SUBCHANNELS-1:0]                   wb_write;
  epm_local_rd_t      [SUBCHANNELS-1:0]                   local_rd;
  epm_slot_evt_t      [SUBCHANNELS-1:0]                   fwd_done;
  epm_slot_evt_t      [SUBCHANNELS-1:0]                   wr_data_done;
  epm_slot_evt_t      [SUBCHANNELS-1:0]                   dp_line_next;
  logic               [SUBCHANNELS-1:0]                   dp_line_valid;
  epm_dp_line_t       [SUBCHANNELS-1:0]                   dp_line;
  logic               [SUBCHANNELS-1:0]                   dp_line_ready;
  epm_err_report_t    [SUBCHANNELS-1:0]                   dp_report;
  epm_bank_vec_t      [SUBCHANNELS-1:0]                   bank_ready;
  epm_rank_vec_t      [SUBCHANNELS-1:0]                   rank_ready;
  epm_ref_req_t       [SUBCHANNELS-1:0]                   ref_req;
  logic               [SUBCHANNELS-1:0]                   ref_keep;
  logic               [SUBCHANNELS-1:0]                   ref_done;
  epm_lat_wait_t      [SUBCHANNELS-1:0]                   lat_wait;
  epm_fw_issue_t      [SUBCHANNELS-1:0]                   fw_issue;
  logic               [SUBCHANNELS-1:0]                   fw_pause;
  logic               [SUBCHANNELS-1:0]                   fw_done;
  logic               [SUBCHANNELS-1:0]                   fw_idle;
  logic               [SUBCHANNELS-1:0]                   fw_push;
  epm_fw_cmd_t                                            fw_cmd;
  logic               [SUBCHANNELS-1:0][             4:0] fw_count;
  epm_sched_cmd_t     [SUBCHANNELS-1:0]                   col_cmd;
  epm_sched_cmd_t     [SUBCHANNELS-1:0]                   row_cmd;
  epm_slot_evt_t      [SUBCHANNELS-1:0]                   wb_read;
  epm_burst_t         [SUBCHANNELS-1:0]                   wb_burst;
  epm_slot_evt_t      [SUBCHANNELS-1:0]                   rd_next;
  epm_rd_burst_t      [SUBCHANNELS-1:0]                   rd_burst;

  // ---- Registers ----
  epm_regs #(
      .NLANES  (NLANES),
      .SWITCHED(SWITCHED)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .o_enable       (o_enable),
      .o_host_count   (o_host_count),
      .o_timing       (timing),
      .o_refresh      (refresh_cfg),
      .o_sched        (sched_cfg),
      .o_ranges       (ranges),
      .o_qos_host     (o_qos_host),
      .o_qos_global   (qos_global),
      .o_scrub        (scrub_cfg),
      .i_temp_hot     (i_temp_hot),
      .o_temp_hot     (temp_hot),
      .o_ext_cmd_valid(ext_cmd_valid),
      .o_ext_cmd      (ext_cmd),
      .i_ext_status   (ext_status),
      .i_ext_done     (ext_done),
      .i_extents      (extents),
      .i_clear_active (clear_active),
      .o_fw_push      (fw_push),
      .o_fw_cmd       (fw_cmd),
      .i_fw_count     (fw_count),
      .i_fw_idle      (fw_idle),
      .o_count_clear  (count_clear),
      .i_counts       (err_counts),
      .i_first        (first_err),
      .i_irq_events   (irq_events),
      .i_lat          (i_hp_lat),
      .i_lane_ready   (~i_hp_flush)
  );

  // ---- Extent manager ----
  epm_extent_mgr u_extent_mgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (ext_cmd_valid),
      .i_cmd            (ext_cmd),
      .o_cmd_status     (ext_status),
      .o_cmd_done       (ext_done),
      .o_extents        (extents),
      .o_update         (ext_update),
      .o_epoch          (epoch),
      .i_epoch_idle     (epoch_idle),
      .o_release_pending(release_pending),
      .o_clear_active   (clear_active),
      .o_clear_extent   (clear_extent),
      .o_clear_map      (clear_map),
      .o_clear_done     (clear_done),
      .i_clear_min_rate (qos_global.clear_min_rate),
      .o_clr_valid      (clr_valid),
      .o_clr_req        (clr_req),
      .o_clr_demand     (clr_demand),
      .o_clr_demand_busy(clr_demand_busy),
      .i_clr_ready      (clr_ready),
      .i_clr_admitted   (clr_admitted),
      .i_demand         (demand),
      .i_query_extent   (query_extent),
      .i_query_region   (query_region),
      .o_query_state    (query_state),
      .o_query_cleared  (query_cleared)
  );

  // ---- Decoders, one per lane ----
  for (genvar lane = 0; lane < NLANES; lane++) begin : g_lane
    epm_addr_decode #(
        .LANE    (lane),
        .SWITCHED(SWITCHED)
    ) u_decode (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_ranges      (ranges),
        .i_extents     (extents),
        .i_update      (ext_update),
        .i_clear_active(clear_active),
        .i_clear_extent(clear_extent),
        .i_clear_map   (clear_map),
        .i_valid       (i_hp_valid[lane]),
        .i_msg         (i_hp_msg[lane]),
        .i_chk_status  (i_hp_chk_status[lane]),
        .o_req_valid   (dec_valid[lane]),
        .o_req         (dec_req[lane]),
        .o_req_data    (dec_data[lane]),
        .o_err         (o_hp_dec_err[lane]),
        .o_err_report  (dec_report[lane])
    );
  end

  // ---- Ingress QoS and admission stage A ----
  epm_qos #(
      .NLANES  (NLANES),
      .SWITCHED(SWITCHED)
  ) u_qos (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_qos_host       (o_qos_host),
      .i_qos_global     (qos_global),
      .i_req_valid      (dec_valid),
      .i_req            (dec_req),
      .i_req_data       (dec_data),
      .i_lane_flush     (i_hp_flush),
      .i_release_pending(release_pending),
      .i_release_extent (ext_cmd.extent),
      .i_clr_valid      (clr_valid),
      .i_clr_req        (clr_req),
      .i_clr_demand     (clr_demand),
      .i_clr_demand_busy(clr_demand_busy),
      .o_clr_ready      (clr_ready),
      .i_scrub_valid    (scrub_valid),
      .i_scrub_req      (scrub_req),
      .i_scrub_data     (scrub_data),
      .o_scrub_ready    (scrub_ready),
      .i_clear_active   (clear_active),
      .i_clear_extent   (clear_extent),
      .i_clear_done     (clear_done),
      .o_demand         (demand),
      .i_free_read      (free_read),
      .i_free_write     (free_write),
      .i_port_retire    (i_hp_retire),
      .i_trk_retire     (trk_retire),
      .o_adm_valid      (adm_valid),
      .o_adm_req        (adm_req),
      .o_adm_data       (adm_data),
      .o_credit_evt     (o_hp_credit_evt),
      .o_hint           (o_hp_hint)
  );

  // ---- Transaction tracker and admission stage B ----
  epm_tracker #(
      .NLANES(NLANES)
  ) u_tracker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_adm_valid    (adm_valid),
      .i_adm_req      (adm_req),
      .i_adm_data     (adm_data),
      .o_adm_rsp      (o_hp_adm_rsp),
      .o_clr_admitted (clr_admitted),
      .i_extents      (extents),
      .i_update       (ext_update),
      .i_clear_active (clear_active),
      .i_clear_extent (clear_extent),
      .i_clear_map    (clear_map),
      .i_epoch        (epoch),
      .o_epoch_idle   (epoch_idle),
      .i_lane_gen     (i_hp_gen),
      .o_lane_old_busy(o_hp_old_busy),
      .o_free_read    (free_read),
      .o_free_write   (free_write),
      .o_retire       (trk_retire),
      .o_sched_alloc  (sched_alloc),
      .o_wr_blocked   (wr_blocked),
      .i_col_issue    (col_issue),
      .o_wb_write     (wb_write),
      .o_local_rd     (local_rd),
      .i_fwd_done     (fwd_done),
      .i_wr_data_done (wr_data_done),
      .i_dp_line_next (dp_line_next),
      .i_dp_line_valid(dp_line_valid),
      .i_dp_line      (dp_line),
      .o_dp_line_ready(dp_line_ready),
      .o_line_valid   (o_hp_line_valid),
      .o_line         (o_hp_line),
      .i_line_ready   (i_hp_line_ready),
      .o_scrub_line   (scrub_line),
      .o_err_report   (trk_report)
  );

  // ---- Subchannels ----
  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc
    epm_sched u_sched (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_timing      (timing),
        .i_cfg         (sched_cfg),
        .i_drain_writes(release_pending),
        .i_alloc       (sched_alloc[sc]),
        .i_wr_blocked  (wr_blocked[sc]),
        .o_col_issue   (col_issue[sc]),
        .i_bank        (bank_ready[sc]),
        .i_rank        (rank_ready[sc]),
        .i_ref_req     (ref_req[sc]),
        .i_ref_keep    (ref_keep[sc]),
        .o_ref_done    (ref_done[sc]),
        .o_lat_wait    (lat_wait[sc]),
        .i_fw_issue    (fw_issue[sc]),
        .i_fw_pause    (fw_pause[sc]),
        .o_fw_done     (fw_done[sc]),
        .o_col_cmd     (col_cmd[sc]),
        .o_row_cmd     (row_cmd[sc])
    );

    epm_bank_timing u_bank_timing (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_timing (timing),
        .i_cfg    (sched_cfg),
        .i_col_cmd(col_cmd[sc]),
        .i_row_cmd(row_cmd[sc]),
        .o_bank   (bank_ready[sc]),
        .o_rank   (rank_ready[sc])
    );

    epm_refresh u_refresh (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_enable  (o_enable),
        .i_cfg     (refresh_cfg),
        .i_timing  (timing),
        .i_temp_hot(temp_hot[sc/2]),
        .o_ref_req (ref_req[sc]),
        .o_ref_keep(ref_keep[sc]),
        .i_ref_done(ref_done[sc]),
        .i_lat_wait(lat_wait[sc]),
        .i_fw_push (fw_push[sc]),
        .i_fw_cmd  (fw_cmd),
        .o_fw_count(fw_count[sc]),
        .o_fw_issue(fw_issue[sc]),
        .o_fw_pause(fw_pause[sc]),
        .i_fw_done (fw_done[sc]),
        .o_fw_idle (fw_idle[sc])
    );

    epm_phy_if u_phy_if (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_timing          (timing),
        .i_col_cmd         (col_cmd[sc]),
        .i_row_cmd         (row_cmd[sc]),
        .o_phy_cmd         (o_phy_cmd[sc]),
        .o_phy_wrdata      (o_phy_wrdata[sc]),
        .o_phy_wrdata_en   (o_phy_wrdata_en[sc]),
        .o_phy_rden        (o_phy_rden[sc]),
        .i_phy_rddata      (i_phy_rddata[sc]),
        .i_phy_rddata_valid(i_phy_rddata_valid[sc]),
        .o_wb_read         (wb_read[sc]),
        .i_wb_burst        (wb_burst[sc]),
        .o_wr_data_done    (wr_data_done[sc]),
        .o_rd_next         (rd_next[sc]),
        .o_rd_burst        (rd_burst[sc])
    );

    epm_datapath #(
        .SC(sc)
    ) u_datapath (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_wb_write  (wb_write[sc]),
        .i_wb_read   (wb_read[sc]),
        .o_wb_burst  (wb_burst[sc]),
        .i_local_rd  (local_rd[sc]),
        .o_fwd_done  (fwd_done[sc]),
        .i_rd_next   (rd_next[sc]),
        .i_rd_burst  (rd_burst[sc]),
        .o_line_next (dp_line_next[sc]),
        .o_line_valid(dp_line_valid[sc]),
        .o_line      (dp_line[sc]),
        .i_line_ready(dp_line_ready[sc]),
        .o_err_report(dp_report[sc])
    );
  end

  // ---- Error reports ----
  assign reports = {trk_report, i_hp_malformed, dec_report};

  // ---- Patrol scrub and error log ----
  epm_scrub #(
      .NREPORTS(NREPORTS)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (scrub_cfg),
      .o_query_extent (query_extent),
      .o_query_region (query_region),
      .i_query_state  (query_state),
      .i_query_cleared(query_cleared),
      .o_scrub_valid  (scrub_valid),
      .o_scrub_req    (scrub_req),
      .o_scrub_data   (scrub_data),
      .i_scrub_ready  (scrub_ready),
      .i_scrub_line   (scrub_line),
      .i_ecc_report   (dp_report),
      .i_report       (reports),
      .i_protocol_err (i_hp_protocol_err),
      .i_count_clear  (count_clear),
      .o_counts       (err_counts),
      .o_first        (first_err),
      .o_irq_events   (irq_events)
  );

endmodule
