// ============================================================================
// tb_epm_release_race.sv  Decoder reads against extent commands
// ============================================================================

module tb_epm_release_race
  import epm_pkg::*;
  import epm_tb_util_pkg::*;
#(
    parameter int CLEAR_REGIONS = 2
);

  localparam int TRIALS = 24;
  localparam int COMMAND_LIMIT = 8 * CLEAR_REGIONS * 1024 + 200;
  localparam int EXTENT = 5;
  localparam int OWNER = 0;
  localparam int NEXT_OWNER = 3;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---- Extent manager ----
  logic                                 cmd_valid;
  epm_extcmd_t                          cmd;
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
  logic                                 clr_ready;
  logic                                 clr_admitted;
  epm_ext_state_e                       query_state;
  logic                                 query_cleared;

  epm_extent_mgr #(
      .CLEAR_REGIONS(CLEAR_REGIONS)
  ) u_extent_mgr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_cmd_status     (cmd_status),
      .o_cmd_done       (cmd_done),
      .o_extents        (extents),
      .o_update         (update),
      .o_epoch          (epoch),
      .i_epoch_idle     (2'b11),
      .o_release_pending(release_pending),
      .o_clear_active   (clear_active),
      .o_clear_extent   (clear_extent),
      .o_clear_map      (clear_map),
      .o_clear_done     (clear_done),
      .i_clear_min_rate (16'd0),
      .o_clr_valid      (clr_valid),
      .o_clr_req        (clr_req),
      .o_clr_demand     (clr_demand),
      .o_clr_demand_busy(clr_demand_busy),
      .i_clr_ready      (clr_ready),
      .i_clr_admitted   (clr_admitted),
      .i_demand         ('0),
      .i_query_extent   ('0),
      .i_query_region   ('0),
      .o_query_state    (query_state),
      .o_query_cleared  (query_cleared)
  );

  // ---- Decoder of lane 0 ----
  epm_host_ranges_t [MAX_HOSTS-1:0] ranges;
  logic                             msg_valid;
  epm_req_msg_t                     msg;
  logic                             req_valid;
  epm_dec_req_t                     req;
  epm_line_t                        req_data;
  epm_short_rsp_t                   err;
  epm_err_report_t                  report;

  epm_addr_decode #(
      .LANE    (OWNER),
      .SWITCHED(1'b0)
  ) u_decode (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ranges      (ranges),
      .i_extents     (extents),
      .i_update      (update),
      .i_clear_active(clear_active),
      .i_clear_extent(clear_extent),
      .i_clear_map   (clear_map),
      .i_valid       (msg_valid),
      .i_msg         (msg),
      .i_chk_status  (STS_OK),
      .o_req_valid   (req_valid),
      .o_req         (req),
      .o_req_data    (req_data),
      .o_err         (err),
      .o_err_report  (report)
  );

  // ---- Message stream ----
  // A write of host 0 to the extent in every cycle. The read launched in
  // cycle t must see the table as it stands at the end of t, which is the
  // table seen in cycle t + 1, so its request passes only if the extent is
  // owned by host 0 in cycle t + 1.
  typedef struct {
    bit       sent;
    epm_tag_t tag;
    bit       command_write;
    bit       flip;
    bit       owned_after;
  } launch_t;

  launch_t     launch_r;
  launch_t     judge_r;
  int          cycle = 0;
  int unsigned admits_owed = 0;
  int unsigned checked = 0;
  int unsigned seen_command_pass = 0;
  int unsigned seen_command_fail = 0;
  int unsigned seen_flip = 0;
  int unsigned seen_commands         [epm_extcmd_e];

  function automatic bit owned_now();
    return ((extents[EXTENT].state == EXT_ACTIVE) || (extents[EXTENT].state == EXT_CLEARING)) &&
        (extents[EXTENT].owner == epm_host_t'(OWNER));
  endfunction

  task automatic check_outcome(launch_t l);
    if (!l.sent) begin
      if (req_valid || err.valid) fail($sformatf("cycle %0d: outcome without a message", cycle));
      return;
    end
    checked++;
    if (l.owned_after) begin
      if (!req_valid || (req.tag != l.tag))
        fail($sformatf(
             "cycle %0d: write tag %0d refused although its read saw host %0d owning",
             cycle,
             l.tag,
             OWNER
             ));
      else if (req.stale != l.flip)
        fail($sformatf(
             "cycle %0d: write tag %0d stale %0b, expected %0b", cycle, l.tag, req.stale, l.flip));
    end else begin
      if (!err.valid || (err.status != STS_ACCESS) || (err.tag != l.tag))
        fail($sformatf(
             "cycle %0d: write tag %0d passed although its read saw the extent %s",
             cycle,
             l.tag,
             extents[EXTENT].state.name()
             ));
    end
    if (l.command_write && l.owned_after) seen_command_pass++;
    if (l.command_write && !l.owned_after) seen_command_fail++;
    if (l.flip) seen_flip++;
  endtask

  // Zero writes of the clear are admitted one cycle after they are taken
  task automatic drive_clear();
    clr_ready    = 1'b1;
    clr_admitted = (admits_owed != 0);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (clr_admitted) admits_owed--;
      if (clr_valid && clr_ready) admits_owed++;
      launch_r.sent          = msg_valid;
      launch_r.tag           = msg.tag;
      launch_r.command_write = update.entry_write && (update.entry_extent == EXTENT);
      launch_r.flip          = update.flip && (update.flip_extent == EXTENT);
    end else begin
      launch_r = '{default: 0};
    end
  end

  // The outcome of the read launched two cycles back is out now, and the
  // table writes of the last launch cycle have landed.
  always @(negedge clk) begin
    cycle++;
    if (rst_n) check_outcome(judge_r);
    judge_r = launch_r;
    judge_r.owned_after = owned_now();
    msg_valid  = rst_n;
    msg.opcode = OPC_WRITE;
    msg.host   = '0;
    msg.tag    = epm_tag_t'(cycle);
    msg.cls    = epm_class_e'(0);
    msg.addr   = {20'd0, 22'($urandom)};
    msg.data   = '0;
    drive_clear();
  end

  // ---- Commands ----
  task automatic run_command(epm_extcmd_e op, int host, epm_extres_e want);
    int limit;
    @(negedge clk);
    #2;
    cmd_valid  = 1'b1;
    cmd.op     = op;
    cmd.clear  = 1'b0;
    cmd.host   = epm_host_t'(host);
    cmd.extent = epm_extent_id_t'(EXTENT);
    @(negedge clk);
    #2;
    cmd_valid = 1'b0;
    limit     = COMMAND_LIMIT;
    while (cmd_status.busy && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) $fatal(1, "%s of extent %0d never ended", op.name(), EXTENT);
    if (cmd_status.result != want)
      fail($sformatf(
           "%s ended with %s, expected %s", op.name(), cmd_status.result.name(), want.name()));
    seen_commands[op]++;
  endtask

  task automatic wait_clear();
    int limit;
    limit = COMMAND_LIMIT;
    while ((extents[EXTENT].state == EXT_CLEARING) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) $fatal(1, "clear of extent %0d never finished", EXTENT);
  endtask

  initial watchdog("tb_epm_release_race", 64'd200_000_000);

  // Every trial hands the extent to host 0 and takes it away, by Release or
  // by Reassign, from Active or from Clearing, with a gap of a few cycles so
  // that the command cycle falls on every phase of the stream.
  initial begin
    cmd_valid               = 1'b0;
    cmd                     = '0;
    msg_valid               = 1'b0;
    msg                     = '0;
    clr_ready               = 1'b0;
    clr_admitted            = 1'b0;
    ranges                  = '0;
    launch_r                = '{default: 0};
    judge_r                 = '{default: 0};
    ranges[OWNER][0].valid  = 1'b1;
    ranges[OWNER][0].base   = '0;
    ranges[OWNER][0].count  = 10'd1;
    ranges[OWNER][0].extent = epm_extent_id_t'(EXTENT);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int trial = 0; trial < TRIALS; trial++) begin
      repeat (trial % 5) @(negedge clk);
      run_command(EXTCMD_ADD, OWNER, EXTRES_OK);
      if (trial % 2 == 0) wait_clear();
      repeat (trial % 3) @(negedge clk);
      if (trial % 4 < 2) begin
        run_command(EXTCMD_RELEASE, OWNER, EXTRES_OK);
      end else begin
        run_command(EXTCMD_REASSIGN, NEXT_OWNER, EXTRES_OK);
        wait_clear();
        run_command(EXTCMD_RELEASE, NEXT_OWNER, EXTRES_OK);
      end
    end
    repeat (4) @(negedge clk);

    $display(
        "checked %0d writes, %0d launched in a command's table write (%0d passed, %0d refused), %0d in an epoch flip",
        checked, seen_command_pass + seen_command_fail, seen_command_pass, seen_command_fail,
        seen_flip);
    check_stimulus("writes launched in the cycle an Add hands the extent over", seen_command_pass,
                   TRIALS);
    check_stimulus("writes launched in the cycle a Release or Reassign takes it", seen_command_fail,
                   TRIALS);
    check_stimulus("writes launched in an epoch flip", seen_flip, TRIALS);
    finish_test();
  end

endmodule
