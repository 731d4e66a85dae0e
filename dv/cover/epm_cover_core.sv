// ============================================================================
// epm_cover_core.sv  Test-plan cover points inside the core
// ============================================================================

module epm_cover_core
  import epm_pkg::*;
#(
    parameter int NREPORTS = 1
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // Extent manager
    input logic                                      i_cmd_valid,
    input epm_extcmd_t                               i_cmd,
    input epm_extcmd_status_t                        i_cmd_status,
    input logic                                      i_cmd_done,
    input logic                                      i_epoch,
    input logic               [             1:0]     i_epoch_idle,
    input logic                                      i_release_pending,
    // Refresh and scheduler, per subchannel
    input epm_ref_req_t       [ SUBCHANNELS-1:0]     i_ref_req,
    input logic               [ SUBCHANNELS-1:0]     i_ref_done,
    input epm_lat_wait_t      [ SUBCHANNELS-1:0]     i_lat_wait,
    input logic               [ SUBCHANNELS-1:0]     i_drain,
    input logic               [ SUBCHANNELS-1:0]     i_owed_max,
    input logic                                      i_same_bank,
    input logic               [ SUBCHANNELS-1:0][RANKS-1:0] i_owes,
    input epm_lat_wait_t      [ SUBCHANNELS-1:0]     i_round_done,
    input logic               [ SUBCHANNELS-1:0][ENTRY_W:0] i_wr_count,
    input logic               [       ENTRY_W:0]     i_wr_high,
    input logic               [             1:0]     i_temp_hot,
    // Data path and tracker
    input logic               [ SUBCHANNELS-1:0]     i_line_valid,
    input logic               [ SUBCHANNELS-1:0]     i_line_ready,
    input epm_dp_line_t       [ SUBCHANNELS-1:0]     i_line,
    input epm_local_rd_t      [ SUBCHANNELS-1:0]     i_local_rd,
    input epm_err_report_t    [    NREPORTS-1:0]     i_reports,
    input logic               [ SUBCHANNELS-1:0][3:0] i_hazard,
    input logic               [ SUBCHANNELS-1:0][PART_ENTRIES-1:0] i_read_valid,
    input logic               [ SUBCHANNELS-1:0][PART_ENTRIES-1:0] i_read_scrub,
    input logic               [ SUBCHANNELS-1:0][PART_ENTRIES-1:0] i_read_epoch,
    input logic               [ SUBCHANNELS-1:0][PART_ENTRIES-1:0] i_write_valid
);

  // ---- Tracker occupancy ----
  logic [SUBCHANNELS-1:0] part_busy;
  logic [SUBCHANNELS-1:0] old_reads;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_part
    assign part_busy[sc] = (i_read_valid[sc] != '0) || (i_write_valid[sc] != '0);
    assign old_reads[sc] = (i_read_valid[sc] & ~i_read_scrub[sc] &
                            (i_read_epoch[sc] ^ {PART_ENTRIES{i_epoch}})) != '0;
  end


  // ---- Extent commands and results ----
  logic busy_r = 1'b0;

  always_ff @(posedge i_clk) busy_r <= i_rst_n && i_cmd_status.busy;

  c_cmd_add : cover property (@(posedge i_clk) i_cmd_valid && (i_cmd.op == EXTCMD_ADD));
  c_cmd_release : cover property (@(posedge i_clk) i_cmd_valid && (i_cmd.op == EXTCMD_RELEASE));
  c_cmd_reassign :
  cover property (@(posedge i_clk) i_cmd_valid && (i_cmd.op == EXTCMD_REASSIGN));
  c_res_ok : cover property (@(posedge i_clk) i_cmd_done && (i_cmd_status.result == EXTRES_OK));
  c_res_invalid :
  cover property (@(posedge i_clk) i_cmd_done && (i_cmd_status.result == EXTRES_INVALID));
  c_res_busy : cover property (@(posedge i_clk) i_cmd_done && (i_cmd_status.result == EXTRES_BUSY));

  // An extent released with requests of the old epoch still in flight
  c_release_inflight :
  cover property (@(posedge i_clk) i_release_pending && !i_epoch_idle[!i_epoch]);

  // The same, with host reads of the old epoch among them
  c_release_reads_inflight :
  cover property (@(posedge i_clk) i_release_pending && (old_reads != '0));

  // Reset while an extent command runs, and with every partition in use
  logic full_traffic_r = 1'b0;

  always_ff @(posedge i_clk) full_traffic_r <= i_rst_n && (part_busy == '1);

  c_reset_extent_update : cover property (@(posedge i_clk) !i_rst_n && busy_r);
  c_reset_traffic_extent :
  cover property (@(posedge i_clk) !i_rst_n && busy_r && full_traffic_r);

  // ---- Refresh ----
  logic [SUBCHANNELS-1:0] ref_all_bank;
  logic [SUBCHANNELS-1:0] ref_same_bank;
  logic [SUBCHANNELS-1:0] ref_urgent;
  logic [SUBCHANNELS-1:0] ref_waited;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc
    assign ref_all_bank[sc]  = i_ref_done[sc] && i_ref_req[sc].valid && !i_ref_req[sc].same_bank;
    assign ref_same_bank[sc] = i_ref_done[sc] && i_ref_req[sc].valid && i_ref_req[sc].same_bank;
    assign ref_urgent[sc]    = i_ref_req[sc].valid && i_ref_req[sc].urgent;
    assign ref_waited[sc]    = i_ref_req[sc].valid && i_ref_req[sc].same_bank &&
        (i_lat_wait[sc] != '0);
  end

  c_ref_all_bank : cover property (@(posedge i_clk) i_rst_n && (ref_all_bank != '0));
  c_ref_same_bank : cover property (@(posedge i_clk) i_rst_n && (ref_same_bank != '0));
  c_ref_urgent : cover property (@(posedge i_clk) i_rst_n && (ref_urgent != '0));
  c_ref_owed_max : cover property (@(posedge i_clk) i_rst_n && (i_owed_max != '0));
  c_ref_hot : cover property (@(posedge i_clk) i_rst_n && (i_temp_hot != '0) && (i_ref_done != '0));

  // A same-bank refresh due while a latency-class read waits
  c_ref_lat_wait : cover property (@(posedge i_clk) i_rst_n && (ref_waited != '0));

  // A rank owes a same-bank refresh, and a latency-class read waits on the
  // bank index that comes next in its round.
  logic [SUBCHANNELS-1:0][RANKS-1:0] due_on_wait;

  always_comb begin
    due_on_wait = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      for (int rank = 0; rank < RANKS; rank++) begin
        logic found;
        found = 1'b0;
        for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
          if (!found && !i_round_done[sc][rank*BANKS_PER_BG+bank]) begin
            found = 1'b1;
            due_on_wait[sc][rank] = i_same_bank && i_owes[sc][rank] &&
                i_lat_wait[sc][rank*BANKS_PER_BG+bank];
          end
        end
      end
    end
  end

  c_ref_due_on_wait : cover property (@(posedge i_clk) i_rst_n && (due_on_wait != '0));

  // ---- ECC outcomes ----
  logic [SUBCHANNELS-1:0] ecc_clean;
  logic [SUBCHANNELS-1:0] ecc_corrected;
  logic [SUBCHANNELS-1:0] ecc_poison;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_ecc
    logic take;
    assign take              = i_line_valid[sc] && i_line_ready[sc];
    assign ecc_clean[sc]     = take && !i_line[sc].corrected && !i_line[sc].poison;
    assign ecc_corrected[sc] = take && i_line[sc].corrected;
    assign ecc_poison[sc]    = take && i_line[sc].poison;
  end

  c_ecc_clean : cover property (@(posedge i_clk) i_rst_n && (ecc_clean != '0));
  c_ecc_corrected : cover property (@(posedge i_clk) i_rst_n && (ecc_corrected != '0));
  c_ecc_uncorrectable : cover property (@(posedge i_clk) i_rst_n && (ecc_poison != '0));

  // The scrubber and a host meet uncorrectable data in one cycle
  logic scrub_ue;
  logic host_ue;

  always_comb begin
    scrub_ue = 1'b0;
    host_ue  = 1'b0;
    for (int i = 0; i < NREPORTS; i++) begin
      if (i_reports[i].valid && (i_reports[i].kind == ERR_UE)) begin
        if (i_reports[i].scrub) scrub_ue = 1'b1;
        else host_ue = 1'b1;
      end
    end
  end

  c_scrub_host_ue : cover property (@(posedge i_clk) i_rst_n && scrub_ue && host_ue);

  // ---- Hazards ----
  // Bits of i_hazard: forwarded read, read after an issued write, write
  // after a pending read, write after a write.
  logic [3:0] hazard_any;
  logic [SUBCHANNELS-1:0] forward_drain;
  logic [SUBCHANNELS-1:0] forward_high;

  always_comb begin
    hazard_any = '0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) hazard_any |= i_hazard[sc];
  end

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_forward
    assign forward_drain[sc] = i_hazard[sc][0] && i_drain[sc];
    assign forward_high[sc]  = i_hazard[sc][0] && (i_wr_count[sc] >= i_wr_high);
  end

  c_haz_raw_forward : cover property (@(posedge i_clk) i_rst_n && hazard_any[0]);
  c_haz_raw_issued : cover property (@(posedge i_clk) i_rst_n && hazard_any[1]);
  c_haz_war : cover property (@(posedge i_clk) i_rst_n && hazard_any[2]);
  c_haz_waw : cover property (@(posedge i_clk) i_rst_n && hazard_any[3]);

  // A read served from a buffered write while its subchannel drains writes
  c_forward_at_drain : cover property (@(posedge i_clk) i_rst_n && (forward_drain != '0));

  // The same, while the write queue holds at least the high watermark
  c_forward_at_watermark : cover property (@(posedge i_clk) i_rst_n && (forward_high != '0));

  // Reads of a line not yet cleared
  logic [SUBCHANNELS-1:0] read_zero;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_zero
    assign read_zero[sc] = i_local_rd[sc].valid && i_local_rd[sc].zero;
  end

  c_read_uncleared : cover property (@(posedge i_clk) i_rst_n && (read_zero != '0));

  // ---- Core reset with traffic ----
  logic inflight_r = 1'b0;

  always_ff @(posedge i_clk) inflight_r <= i_rst_n && (part_busy != '0);

  c_core_reset_inflight : cover property (@(posedge i_clk) !i_rst_n && inflight_r);

endmodule
