// ============================================================================
// epm_cover_extent_bind.sv  Attach the extent cover points to the table
// ============================================================================

bind epm_extent_mgr epm_cover_extent u_cover_extent (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_extents(o_extents)
);
