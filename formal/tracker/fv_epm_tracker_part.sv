// ============================================================================
// fv_epm_tracker_part.sv  Formal harness of one tracker partition
// ============================================================================

module fv_epm_tracker_part
  import epm_pkg::*;
#(
    parameter int NLANES     = 4,
    parameter int ENTRIES    = PART_ENTRIES,
    parameter bit FREE_STATE = 0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           adm_valid,
    input logic           adm_write,
    input epm_source_e    adm_source,
    input epm_class_e     adm_cls,
    input epm_lane_t      adm_lane,
    input epm_host_t      adm_host,
    input epm_tag_t       adm_tag,
    input logic           adm_line,
    input logic           req_drop,
    input logic           req_zero,
    input epm_col_issue_t col_issue,
    input epm_slot_evt_t  fwd_done,
    input epm_slot_evt_t  wr_data_done,
    input logic           line_lookup,
    input epm_entry_t     lookup_index,
    input logic           line_free,
    input logic           epoch,
    input logic [NLANES-1:0] lane_gen
);

  localparam int COPY_W = ENTRY_W + 1;

  logic             [  ENTRY_W:0] free_read;
  logic             [  ENTRY_W:0] free_write;
  epm_sched_alloc_t               sched_alloc;
  logic        [PART_ENTRIES-1:0] wr_blocked;
  epm_wb_write_t                  wb_write;
  epm_local_rd_t                  local_rd;
  epm_entry_t                     line_index;
  logic                           line_entry_valid;
  logic                           line_scrub;
  logic                           line_old;
  logic             [ NLANES-1:0] line_route;
  epm_host_t                      line_host;
  epm_tag_t                       line_tag;
  epm_class_e                     line_cls;
  epm_dram_addr_t                 line_dram;
  logic             [        1:0] epoch_live;
  logic             [ NLANES-1:0] lane_old;
  epm_dram_addr_t                 adm_dram;

  // Two lines, so that every request meets another on its line or not
  always_comb begin
    adm_dram     = '0;
    adm_dram.col = COL_W'(adm_line);
  end

  // Epochs and lane generations are held at zero unless FREE_STATE is set
  logic              part_epoch;
  logic [NLANES-1:0] part_lane_gen;

  assign part_epoch    = FREE_STATE ? epoch : 1'b0;
  assign part_lane_gen = FREE_STATE ? lane_gen : '0;

  epm_tracker_part #(
      .NLANES (NLANES),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_adm_valid       (adm_valid),
      .i_adm_write       (adm_write),
      .i_adm_source      (adm_source),
      .i_adm_cls         (adm_cls),
      .i_adm_lane        (adm_lane),
      .i_adm_host        (adm_host),
      .i_adm_tag         (adm_tag),
      .i_adm_dram        (adm_dram),
      .i_adm_data        ('0),
      .i_req_drop        (req_drop),
      .i_req_zero        (req_zero),
      .i_epoch           (part_epoch),
      .i_lane_gen        (part_lane_gen),
      .o_free_read       (free_read),
      .o_free_write      (free_write),
      .o_sched_alloc     (sched_alloc),
      .o_wr_blocked      (wr_blocked),
      .i_col_issue       (col_issue),
      .o_wb_write        (wb_write),
      .o_local_rd        (local_rd),
      .i_fwd_done        (fwd_done),
      .i_wr_data_done    (wr_data_done),
      .i_line_lookup      (line_lookup),
      .i_line_lookup_index(lookup_index),
      .i_line_free       (line_free),
      .o_line_index      (line_index),
      .o_line_entry_valid(line_entry_valid),
      .o_line_scrub      (line_scrub),
      .o_line_old        (line_old),
      .o_line_route      (line_route),
      .o_line_host       (line_host),
      .o_line_tag        (line_tag),
      .o_line_cls        (line_cls),
      .o_line_dram       (line_dram),
      .o_epoch_live      (epoch_live),
      .o_lane_old        (lane_old)
  );

  // ---- Reset in the first cycle ----
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Admission ----
  // Stage A admits only against the free counts of the partition, and the
  // recheck may drop any request in the cycle after stage B
  m_read_room :
  assume property (@(posedge clk) !adm_valid || adm_write || (free_read != '0));
  m_write_room :
  assume property (@(posedge clk) !adm_valid || !adm_write || (free_write != '0));

  // ---- Scheduler and data path ----
  // Each event names an entry that is waiting for exactly that event
  logic [ENTRIES-1:0]             rd_queued_r;
  logic [ENTRIES-1:0]             wr_queued_r;
  logic [ENTRIES-1:0]             wr_data_owed_r;
  logic [ENTRIES-1:0]             line_owed_r;
  logic [ENTRIES-1:0][COPY_W-1:0] copies_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_queued_r    <= '0;
      wr_queued_r    <= '0;
      wr_data_owed_r <= '0;
      line_owed_r    <= '0;
      copies_r       <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (sched_alloc.valid && (int'(sched_alloc.index) == i)) begin
          if (sched_alloc.is_write) wr_queued_r[i] <= 1'b1;
          else rd_queued_r[i] <= 1'b1;
        end
        if (col_issue.valid && (int'(col_issue.index) == i)) begin
          if (col_issue.is_write) begin
            wr_queued_r[i]    <= 1'b0;
            wr_data_owed_r[i] <= 1'b1;
          end else begin
            rd_queued_r[i] <= 1'b0;
            line_owed_r[i] <= 1'b1;
          end
        end
        if (wr_data_done.valid && (int'(wr_data_done.index) == i)) wr_data_owed_r[i] <= 1'b0;
        if (local_rd.valid && (int'(local_rd.read_index) == i)) line_owed_r[i] <= 1'b1;
        if (line_free && (int'(line_index) == i)) line_owed_r[i] <= 1'b0;
        copies_r[i] <= copies_r[i] +
            COPY_W'(local_rd.valid && !local_rd.zero && (int'(local_rd.write_index) == i)) -
            COPY_W'(fwd_done.valid && (int'(fwd_done.index) == i));
      end
    end
  end

  m_rd_issue :
  assume property (@(posedge clk)
    !col_issue.valid || col_issue.is_write || rd_queued_r[col_issue.index]);

  m_wr_issue :
  assume property (@(posedge clk)
    !col_issue.valid || !col_issue.is_write ||
    (wr_queued_r[col_issue.index] && !wr_blocked[col_issue.index]));

  m_wr_data :
  assume property (@(posedge clk) !wr_data_done.valid || wr_data_owed_r[wr_data_done.index]);

  m_fwd_done :
  assume property (@(posedge clk) !fwd_done.valid || (copies_r[fwd_done.index] != '0));

  // The data path offers the index of an owed line once its output is free,
  // and frees only the line that was looked up
  logic line_held_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_held_r <= 1'b0;
    end else if (line_lookup) begin
      line_held_r <= 1'b1;
    end else if (line_free) begin
      line_held_r <= 1'b0;
    end
  end

  m_lookup :
  assume property (@(posedge clk)
    !line_lookup || ((!line_held_r || line_free) && line_owed_r[lookup_index] &&
                     !(line_held_r && (lookup_index == line_index))));

  m_line_free :
  assume property (@(posedge clk) !line_free || (line_held_r && line_owed_r[line_index]));

  // ---- Reduced tables ----
  if (ENTRIES < PART_ENTRIES) begin : g_reduced
    // Events name entries of the reduced tables only
    m_index_range :
    assume property (@(posedge clk)
      (!col_issue.valid || (col_issue.index < ENTRY_W'(ENTRIES))) &&
      (!wr_data_done.valid || (wr_data_done.index < ENTRY_W'(ENTRIES))) &&
      (!fwd_done.valid || (fwd_done.index < ENTRY_W'(ENTRIES))) &&
      (!line_lookup || (lookup_index < ENTRY_W'(ENTRIES))));

    // ---- Reach ----
    // A full read table and a full write table, each with every entry waiting
    // for its column command, a write entry freed after its WR and its data,
    // and a request dropped by the recheck. A drop gives its
    // entry back in the free count too, so the free cover waits out a drop.
    logic [ENTRY_W:0] free_write_r;
    logic             held_r;
    logic [      1:0] drop_r;
    logic             drop_seen;

    assign drop_seen = held_r && req_drop;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_write_r <= '0;
        held_r       <= 1'b0;
        drop_r       <= '0;
      end else begin
        free_write_r <= free_write;
        held_r       <= adm_valid;
        drop_r       <= {drop_r[0], drop_seen};
      end
    end

    c_read_full :
    cover property (@(posedge clk) rst_n && (free_read == '0) && (&rd_queued_r));
    c_write_full :
    cover property (@(posedge clk) rst_n && (free_write == '0) && (&wr_queued_r));
    c_write_freed :
    cover property (@(posedge clk) rst_n && (free_write > free_write_r) && (drop_r == '0) &&
                    !drop_seen);
    c_recheck_drop :
    cover property (@(posedge clk) rst_n && drop_seen);
  end

endmodule
