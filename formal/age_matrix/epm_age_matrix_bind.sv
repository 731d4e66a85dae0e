// ============================================================================
// epm_age_matrix_bind.sv  Attach the order properties to every age matrix
// ============================================================================

bind epm_age_matrix epm_age_matrix_props #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(i_alloc_valid),
    .i_alloc_index(i_alloc_index),
    .i_free_valid (i_free_valid),
    .i_free_index (i_free_index),
    .i_eligible   (eligible),
    .i_oldest     (o_oldest)
);
