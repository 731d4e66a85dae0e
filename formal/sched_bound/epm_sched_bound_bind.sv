// ============================================================================
// epm_sched_bound_bind.sv  Attach the issue bound to every scheduler
// ============================================================================

bind epm_sched epm_sched_bound_props u_bound_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_timing      (i_timing),
    .i_cfg         (i_cfg),
    .i_drain_writes(i_drain_writes),
    .i_alloc       (i_alloc),
    .i_wr_blocked  (i_wr_blocked),
    .i_col_issue   (o_col_issue),
    .i_ref_req     (i_ref_req),
    .i_fw_issue    (i_fw_issue),
    .i_fw_pause    (i_fw_pause)
);
