// ============================================================================
// epm_sched_dir_bind.sv  Attach the direction bounds to every bus
// ============================================================================

bind epm_sched_dir epm_sched_dir_props #(
    .COUNT_W(COUNT_W)
) u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wr_free_count(i_wr_free_count),
    .i_wr_aged      (i_wr_aged),
    .i_release_drain(i_release_drain),
    .i_rd_lat       (i_rd_lat),
    .i_rd_aged      (i_rd_aged),
    .i_write_mode   (o_write_mode)
);
