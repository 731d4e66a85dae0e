// ============================================================================
// epm_sched_queue_bind.sv  Attach the age-cap properties to every queue
// ============================================================================

bind epm_sched_queue epm_sched_queue_props #(
    .N(N)
) u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc      (alloc),
    .i_alloc_index(i_alloc.index),
    .i_issue      (issue),
    .i_issue_index(i_issue.index),
    .i_age_cap    (i_age_cap),
    .i_valid      (o_valid),
    .i_aged       (o_aged)
);
