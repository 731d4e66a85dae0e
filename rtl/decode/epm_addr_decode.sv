// ============================================================================
// epm_addr_decode.sv  Two-stage host address decoder
// ============================================================================

module epm_addr_decode
  import epm_pkg::*;
#(
    parameter int LANE     = 0,
    parameter bit SWITCHED = 1'b0
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input epm_host_ranges_t [  MAX_HOSTS-1:0] i_ranges,
    input epm_extent_t      [    EXTENTS-1:0] i_extents,
    input epm_ext_update_t                    i_update,
    input logic             [CLEAR_SLOTS-1:0] i_clear_active,
    input epm_extent_id_t   [CLEAR_SLOTS-1:0] i_clear_extent,
    input epm_clear_map_t   [CLEAR_SLOTS-1:0] i_clear_map,

    // Stage 1 input from the host port
    input logic         i_valid,
    input epm_req_msg_t i_msg,

    // Host port checks, aligned with stage 2
    input epm_status_e i_chk_status,

    // Stage 2 outputs
    output logic            o_req_valid,
    output epm_dec_req_t    o_req,
    output epm_line_t       o_req_data,
    output epm_short_rsp_t  o_err,
    output epm_err_report_t o_err_report
);

  import epm_decode_pkg::*;

  localparam int EXT_SUM_W = EXT_COUNT_W + 1;
  localparam int EXTENT_OFFSET_W = HADDR_W - HOST_EXT_W;

  // ---- Stage 1: range match ----
  epm_host_t                                            host;
  epm_host_ranges_t                                     host_ranges;
  logic             [    HOST_EXT_W-1:0]                unit_addr;
  logic             [        RANGES-1:0]                range_hit;
  logic             [        RANGES-1:0]                unused_range_grant;
  logic             [$clog2(RANGES)-1:0]                range_index;
  logic                                                 any_hit;
  logic             [        RANGES-1:0][EXT_SUM_W-1:0] range_extent;
  logic             [     EXT_SUM_W-1:0]                extent_sum;

  assign host        = SWITCHED ? i_msg.host : epm_host_t'(LANE);
  assign host_ranges = i_ranges[host];
  assign unit_addr   = i_msg.addr[HADDR_W-1:EXTENT_OFFSET_W];

  // The extent sum only needs the low bits of the offset, because a hit
  // keeps the offset below the 10-bit count.
  for (genvar r = 0; r < RANGES; r++) begin : g_range
    logic [  HOST_EXT_W:0] from_base;
    logic [HOST_EXT_W+1:0] from_end;

    assign from_base = {1'b0, unit_addr} - {1'b0, host_ranges[r].base};
    assign from_end  = {2'b0, unit_addr} - {2'b0, host_ranges[r].base} -
        (HOST_EXT_W + 2)'(host_ranges[r].count);

    assign range_hit[r] = host_ranges[r].valid && !from_base[HOST_EXT_W] && from_end[HOST_EXT_W+1];
    assign range_extent[r] = EXT_SUM_W'(host_ranges[r].extent) + from_base[EXT_SUM_W-1:0];
  end

  epm_pick_first #(
      .N(RANGES)
  ) u_pick_range (
      .i_req  (range_hit),
      .o_grant(unused_range_grant),
      .o_index(range_index),
      .o_valid(any_hit)
  );

  assign extent_sum = range_extent[range_index];

  // ---- Stage 1 register ----
  epm_extent_id_t             read_extent;
  logic                       s1_valid_r;
  logic           [OPC_W-1:0] s1_opcode_r;
  epm_host_t                  s1_host_r;
  epm_tag_t                   s1_tag_r;
  epm_class_e                 s1_cls_r;
  epm_haddr_t                 s1_addr_r;
  epm_line_t                  s1_data_r;
  logic                       s1_hit_r;
  logic                       s1_past_end_r;
  epm_extent_id_t             s1_extent_r;
  logic                       s1_flip_r;
  epm_extent_id_t             s1_flip_extent_r;

  assign read_extent = extent_sum[EXTENT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_opcode_r   <= i_msg.opcode;
      s1_host_r     <= host;
      s1_tag_r      <= i_msg.tag;
      s1_cls_r      <= i_msg.cls;
      s1_addr_r     <= i_msg.addr;
      s1_data_r     <= i_msg.data;
      s1_hit_r      <= any_hit;
      s1_past_end_r <= (extent_sum[EXT_SUM_W-1:EXTENT_W] != '0);
      s1_extent_r   <= read_extent;
    end
  end

  // Epoch flip of the stage 1 cycle
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_flip_r        <= i_update.flip;
      s1_flip_extent_r <= i_update.flip_extent;
    end
  end

  // ---- Table reads ----
  // The tables change only through the update port, so a read in stage 2 from
  // the registered index sees them as a write-first read launched in stage 1
  // would, and the range match and the table read fall in different cycles.
  logic            [   REGION_W-1:0] read_region;
  epm_extent_t                       read_entry;
  logic            [CLEAR_SLOTS-1:0] read_map;
  logic                              read_stale;
  epm_ext_update_t                   unused_update;

  assign read_region   = s1_addr_r[EXTENT_OFFSET_W-1-:REGION_W];
  assign read_entry    = i_extents[s1_extent_r];
  assign unused_update = i_update;

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_map_read
    assign read_map[slot] = i_clear_map[slot][read_region];
  end

  // A message in stage 1 during an epoch flip reaches the pool after the pool
  // has marked its requests, so it carries the mark itself.
  assign read_stale = s1_flip_r && (s1_flip_extent_r == s1_extent_r);

  // ---- Stage 2: extent check ----
  epm_extent_t                      entry;
  logic                             access_ok;
  logic           [    DLINE_W-1:0] dline;
  logic           [       SC_W-1:0] sc;
  epm_dram_addr_t                   dram;
  logic           [   REGION_W-1:0] region;
  logic           [CLEAR_SLOTS-1:0] slot_uncleared;
  logic                             uncleared;
  logic                             check_failed;
  logic                             unused_dirty;

  assign entry = read_entry;
  assign unused_dirty = entry.dirty;
  assign access_ok = s1_hit_r && !s1_past_end_r && (entry.owner == s1_host_r) &&
      ((entry.state == EXT_ACTIVE) || (entry.state == EXT_CLEARING));

  assign dline = {s1_extent_r, s1_addr_r[EXTENT_OFFSET_W-1:0]};

  epm_dram_map u_map (
      .i_line  (dline),
      .o_sc    (sc),
      .o_dram  (dram),
      .o_region(region)
  );

  for (genvar slot = 0; slot < CLEAR_SLOTS; slot++) begin : g_slot
    assign slot_uncleared[slot] = i_clear_active[slot] &&
        (i_clear_extent[slot] == s1_extent_r) && !read_map[slot];
  end

  assign uncleared    = |slot_uncleared;
  assign check_failed = (i_chk_status != STS_OK);

  // ---- Stage 2 register ----
  logic            req_valid_r;
  epm_dec_req_t    req_r;
  epm_line_t       req_data_r;
  epm_short_rsp_t  err_r;
  epm_err_report_t report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r       <= '0;
      err_r       <= '0;
      report_r    <= '0;
    end else begin
      req_valid_r    <= s1_valid_r && !check_failed && access_ok;
      err_r.valid    <= s1_valid_r && (check_failed || !access_ok);
      report_r.valid <= s1_valid_r && !check_failed && !access_ok;

      if (s1_valid_r) begin
        req_r.source      <= SRC_HOST;
        req_r.is_write    <= (s1_opcode_r == OPC_WRITE);
        req_r.cls         <= s1_cls_r;
        req_r.lane        <= epm_lane_t'(LANE);
        req_r.host        <= s1_host_r;
        req_r.tag         <= s1_tag_r;
        req_r.sc          <= sc;
        req_r.dram        <= dram;
        req_r.extent      <= s1_extent_r;
        req_r.region      <= region;
        req_r.uncleared   <= uncleared;
        req_r.same_line   <= 1'b0;
        req_r.stale       <= read_stale;
        req_r.haddr_high  <= s1_addr_r[HADDR_W-1-:HOST_EXT_W];

        err_r.lane        <= epm_lane_t'(LANE);
        err_r.opcode      <= s1_opcode_r;
        err_r.host        <= s1_host_r;
        err_r.tag         <= s1_tag_r;
        err_r.status      <= check_failed ? i_chk_status : STS_ACCESS;

        report_r.kind     <= ERR_ACCESS;
        report_r.scrub    <= 1'b0;
        report_r.sc       <= '0;
        report_r.dram     <= '0;
        report_r.syndrome <= '0;
        report_r.host     <= s1_host_r;
        report_r.haddr    <= s1_addr_r;
      end
    end
  end

  // Write data carries no reset
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      req_data_r <= s1_data_r;
    end
  end

  assign o_req_valid  = req_valid_r;
  assign o_req        = req_r;
  assign o_req_data   = req_data_r;
  assign o_err        = err_r;
  assign o_err_report = report_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  logic past_valid_r;
  logic past_failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r  <= 1'b0;
      past_failed_r <= 1'b0;
    end else begin
      past_valid_r  <= s1_valid_r;
      past_failed_r <= check_failed;
    end
  end

  // The stage 2 read must equal a stage 1 read with the writes of that cycle
  // forwarded, which holds only while the update port carries every write.
  epm_extent_t                   fwd_entry;
  logic        [CLEAR_SLOTS-1:0] fwd_map;
  logic        [   REGION_W-1:0] fwd_region;
  epm_extent_t                   fwd_entry_r;
  logic        [CLEAR_SLOTS-1:0] fwd_map_r;

  assign fwd_region = i_msg.addr[EXTENT_OFFSET_W-1-:REGION_W];

  always_comb begin
    fwd_entry = i_extents[read_extent];
    if (i_update.finish && (i_update.finish_extent == read_extent)) begin
      fwd_entry.state = EXT_ACTIVE;
      fwd_entry.dirty = 1'b0;
    end
    if (i_update.entry_write && (i_update.entry_extent == read_extent)) begin
      fwd_entry = i_update.entry;
    end
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      fwd_map[slot] = i_clear_map[slot][fwd_region];
      if (i_update.map_set && (i_update.map_set_slot == CLEAR_SLOT_W'(slot)) &&
          (i_update.map_set_region == fwd_region)) begin
        fwd_map[slot] = 1'b1;
      end
      if (i_update.map_start && (i_update.map_start_slot == CLEAR_SLOT_W'(slot))) begin
        fwd_map[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      fwd_entry_r <= fwd_entry;
      fwd_map_r   <= fwd_map;
    end
  end

  a_read_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (read_entry == fwd_entry_r) && (read_map == fwd_map_r))
  else $error("epm_addr_decode: table changed by a write missing from the update port");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid || o_err.valid) == past_valid_r && !(o_req_valid && o_err.valid))
  else $error("epm_addr_decode: message without exactly one outcome");

  a_report_is_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_report.valid |-> o_err.valid && (o_err.status == STS_ACCESS))
  else $error("epm_addr_decode: access report without an access error");

  a_access_has_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid && (o_err.status == STS_ACCESS) && !past_failed_r |-> o_err_report.valid)
  else $error("epm_addr_decode: access error without a report");

  a_err_not_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> o_err.status != STS_OK)
  else $error("epm_addr_decode: error response with an OK status");

  a_request_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> (o_req.dram.row[ROW_W-1-:EXTENT_W] == o_req.extent))
  else $error("epm_addr_decode: row does not hold the extent");

  if (!SWITCHED) begin : g_direct_checks
    a_direct_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req_valid || o_err.valid) |-> (o_req_valid ? o_req.host : o_err.host) == epm_host_t'(LANE))
    else $error("epm_addr_decode: direct build host is not the lane");
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_valid, o_req_valid, o_err.valid, o_err_report.valid}
  ))
  else $error("epm_addr_decode: valid unknown");
`endif

endmodule
