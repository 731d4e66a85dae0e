// ============================================================================
// fv_epm_extent_mgr.sv  Formal harness of the extent manager
// ============================================================================

module fv_epm_extent_mgr
  import epm_pkg::*;
#(
    parameter int CLEAR_REGIONS = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cmd_valid,
    input epm_extcmd_t            cmd,
    input logic            [ 1:0] epoch_idle,
    input logic            [15:0] clear_min_rate,
    input logic                   clr_ready,
    input logic                   clr_admitted,
    input epm_region_evt_t        demand
);

  epm_extcmd_status_t                   cmd_status;
  logic                                 cmd_done;
  epm_extent_t        [    EXTENTS-1:0] extents;
  epm_ext_update_t                      update;
  logic                                 epoch;
  logic                                 release_pending;
  logic               [CLEAR_SLOTS-1:0] clear_active;
  epm_extent_id_t     [CLEAR_SLOTS-1:0] clear_extent;
  epm_clear_map_t     [CLEAR_SLOTS-1:0] clear_map;
  epm_region_evt_t                      clear_done;
  logic                                 clr_valid;
  epm_dec_req_t                         clr_req;
  logic                                 clr_demand;
  logic                                 clr_demand_busy;

  epm_extent_mgr #(
      .CLEAR_REGIONS(CLEAR_REGIONS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_cmd_status     (cmd_status),
      .o_cmd_done       (cmd_done),
      .o_extents        (extents),
      .o_update         (update),
      .o_epoch          (epoch),
      .i_epoch_idle     (epoch_idle),
      .o_release_pending(release_pending),
      .o_clear_active   (clear_active),
      .o_clear_extent   (clear_extent),
      .o_clear_map      (clear_map),
      .o_clear_done     (clear_done),
      .i_clear_min_rate (clear_min_rate),
      .o_clr_valid      (clr_valid),
      .o_clr_req        (clr_req),
      .o_clr_demand     (clr_demand),
      .o_clr_demand_busy(clr_demand_busy),
      .i_clr_ready      (clr_ready),
      .i_clr_admitted   (clr_admitted),
      .i_demand         (demand)
  );

  // ---- Reset in the first cycle ----
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Epoch idle flags ----
  // Requests are stamped with the current epoch, so the other epoch, once
  // drained, stays idle until the next flip. Both are idle out of reset.
  logic epoch_r = 1'b0;
  logic other_idle_r = 1'b0;
  logic in_reset_r = 1'b1;

  always_ff @(posedge clk) begin
    epoch_r      <= epoch;
    in_reset_r   <= !rst_n;
    other_idle_r <= !rst_n || epoch_idle[!epoch];
  end

  m_idle_in_reset :
  assume property (@(posedge clk) rst_n || (epoch_idle == 2'b11));

  m_other_stays_idle :
  assume property (@(posedge clk) !rst_n || ((epoch != epoch_r) && !in_reset_r) ||
                   !other_idle_r || epoch_idle[!epoch]);

  // ---- Command rules ----
  // Commands only while none runs, on four extents, so that the table of
  // the solver stays small. Demand clears are left out.
  m_cmd_idle :
  assume property (@(posedge clk) !cmd_valid || !cmd_status.busy);
  m_cmd_extent :
  assume property (@(posedge clk) cmd.extent < 4);
  m_no_demand :
  assume property (@(posedge clk) !demand.valid);

endmodule
