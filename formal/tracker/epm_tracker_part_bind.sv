// ============================================================================
// epm_tracker_part_bind.sv  Attach the hazard properties to every partition
// ============================================================================

bind epm_tracker_part epm_tracker_part_props #(
    .ENTRIES(ENTRIES)
) u_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_adm_valid   (req_valid_r && !i_req_drop),
    .i_req_held    (req_valid_r),
    .i_adm_write   (req_write_r),
    .i_adm_zero    (i_req_zero),
    .i_adm_dram    (req_line_r),
    .i_adm_lane    (req_lane_r),
    .i_adm_host    (req_host_r),
    .i_adm_tag     (req_tag_r),
    .i_read_found  (read_alloc_found),
    .i_read_index  (read_alloc_index),
    .i_write_found (req_slot_found_r),
    .i_write_index (req_slot_r),
    .i_read_valid  (read_valid_r),
    .i_write_valid (write_valid_r),
    .i_write_freed (write_freed),
    .i_free_read   (o_free_read),
    .i_free_write  ((ENTRY_W + 1)'(o_free_write + write_back)),
    .i_read_forward(read_forward),
    .i_tail_index  (tail_index),
    .i_sched_read  (o_sched_alloc.valid && !o_sched_alloc.is_write),
    .i_wr_blocked  (o_wr_blocked),
    .i_col_issue   (i_col_issue),
    .i_copy_valid  (o_local_rd.valid && !o_local_rd.zero),
    .i_copy_index  (o_local_rd.write_index),
    .i_fwd_done    (i_fwd_done),
    .i_line_free   (i_line_free),
    .i_line_index  (line_index_r),
    .i_line_lane   (read_lane_r[line_index_r]),
    .i_line_host   (o_line_host),
    .i_line_tag    (o_line_tag)
);
