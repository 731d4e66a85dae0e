// ============================================================================
// epm_extent_mgr_bind.sv  Attach the ownership properties to the extent table
// ============================================================================

bind epm_extent_mgr epm_extent_mgr_props #(
`ifdef FORMAL
    .CHECKED(4)
`else
    .CHECKED(EXTENTS)
`endif
) u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cmd_valid (i_cmd_valid),
    .i_cmd_done  (o_cmd_done),
    .i_extents   (o_extents),
    .i_epoch     (o_epoch),
    .i_epoch_idle(i_epoch_idle)
);
