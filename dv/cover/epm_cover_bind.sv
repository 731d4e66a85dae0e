// ============================================================================
// epm_cover_bind.sv  Attach the core cover points to the core
// ============================================================================

bind epm_core epm_cover_core #(
    .NREPORTS(NREPORTS)
) u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cmd_valid      (ext_cmd_valid),
    .i_cmd            (ext_cmd),
    .i_cmd_status     (ext_status),
    .i_cmd_done       (ext_done),
    .i_epoch          (epoch),
    .i_epoch_idle     (epoch_idle),
    .i_release_pending(release_pending),
    .i_ref_req        (ref_req),
    .i_ref_done       (ref_done),
    .i_lat_wait       (lat_wait),
    .i_drain          ({
        g_sc[3].u_sched.drain_r,
        g_sc[2].u_sched.drain_r,
        g_sc[1].u_sched.drain_r,
        g_sc[0].u_sched.drain_r
    }),
    .i_owed_max       ({
        (g_sc[3].u_refresh.owed_r[0] == refresh_cfg.postpone_max) ||
        (g_sc[3].u_refresh.owed_r[1] == refresh_cfg.postpone_max),
        (g_sc[2].u_refresh.owed_r[0] == refresh_cfg.postpone_max) ||
        (g_sc[2].u_refresh.owed_r[1] == refresh_cfg.postpone_max),
        (g_sc[1].u_refresh.owed_r[0] == refresh_cfg.postpone_max) ||
        (g_sc[1].u_refresh.owed_r[1] == refresh_cfg.postpone_max),
        (g_sc[0].u_refresh.owed_r[0] == refresh_cfg.postpone_max) ||
        (g_sc[0].u_refresh.owed_r[1] == refresh_cfg.postpone_max)
    }),
    .i_temp_hot       (temp_hot),
    .i_line_valid     (dp_line_valid),
    .i_line_ready     (dp_line_ready),
    .i_line           (dp_line),
    .i_local_rd       (local_rd),
    .i_reports        (u_scrub.marked),
    .i_hazard         ({
        {u_tracker.g_part[3].u_part.admit_write && (u_tracker.g_part[3].u_part.tail != '0),
         u_tracker.g_part[3].u_part.admit_write && (u_tracker.g_part[3].u_part.war_new != '0),
         u_tracker.g_part[3].u_part.read_to_dram && (u_tracker.g_part[3].u_part.tail != '0),
         u_tracker.g_part[3].u_part.read_forward},
        {u_tracker.g_part[2].u_part.admit_write && (u_tracker.g_part[2].u_part.tail != '0),
         u_tracker.g_part[2].u_part.admit_write && (u_tracker.g_part[2].u_part.war_new != '0),
         u_tracker.g_part[2].u_part.read_to_dram && (u_tracker.g_part[2].u_part.tail != '0),
         u_tracker.g_part[2].u_part.read_forward},
        {u_tracker.g_part[1].u_part.admit_write && (u_tracker.g_part[1].u_part.tail != '0),
         u_tracker.g_part[1].u_part.admit_write && (u_tracker.g_part[1].u_part.war_new != '0),
         u_tracker.g_part[1].u_part.read_to_dram && (u_tracker.g_part[1].u_part.tail != '0),
         u_tracker.g_part[1].u_part.read_forward},
        {u_tracker.g_part[0].u_part.admit_write && (u_tracker.g_part[0].u_part.tail != '0),
         u_tracker.g_part[0].u_part.admit_write && (u_tracker.g_part[0].u_part.war_new != '0),
         u_tracker.g_part[0].u_part.read_to_dram && (u_tracker.g_part[0].u_part.tail != '0),
         u_tracker.g_part[0].u_part.read_forward}
    })
);
