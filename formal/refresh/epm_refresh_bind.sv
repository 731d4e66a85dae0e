// ============================================================================
// epm_refresh_bind.sv  Attach the refresh bounds to the refresh engine
// ============================================================================

bind epm_refresh epm_refresh_props #(
    .OWED_W(OWED_W)
) u_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_restart     (restart),
    .i_same_bank   (i_cfg.same_bank),
    .i_postpone_max(i_cfg.postpone_max),
    .i_owed_0      (owed_r[0]),
    .i_owed_1      (owed_r[1]),
    .i_urgent      (urgent),
    .i_finish      (finish),
    .i_req_valid   (req_r.valid),
    .i_req_urgent  (req_r.urgent)
);
