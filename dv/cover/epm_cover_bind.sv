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
        g_sc[3].u_sched.write_mode,
        g_sc[2].u_sched.write_mode,
        g_sc[1].u_sched.write_mode,
        g_sc[0].u_sched.write_mode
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
    .i_same_bank      (refresh_cfg.same_bank),
    .i_owes           ({
        {g_sc[3].u_refresh.owed_r[1] != '0, g_sc[3].u_refresh.owed_r[0] != '0},
        {g_sc[2].u_refresh.owed_r[1] != '0, g_sc[2].u_refresh.owed_r[0] != '0},
        {g_sc[1].u_refresh.owed_r[1] != '0, g_sc[1].u_refresh.owed_r[0] != '0},
        {g_sc[0].u_refresh.owed_r[1] != '0, g_sc[0].u_refresh.owed_r[0] != '0}
    }),
    .i_round_done     ({
        {g_sc[3].u_refresh.done_r[1], g_sc[3].u_refresh.done_r[0]},
        {g_sc[2].u_refresh.done_r[1], g_sc[2].u_refresh.done_r[0]},
        {g_sc[1].u_refresh.done_r[1], g_sc[1].u_refresh.done_r[0]},
        {g_sc[0].u_refresh.done_r[1], g_sc[0].u_refresh.done_r[0]}
    }),
    .i_wr_count       ({
        g_sc[3].u_sched.wr_free_count_r,
        g_sc[2].u_sched.wr_free_count_r,
        g_sc[1].u_sched.wr_free_count_r,
        g_sc[0].u_sched.wr_free_count_r
    }),
    .i_wr_high        (sched_cfg.wr_high),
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
    }),
    .i_read_valid     ({
        u_tracker.g_part[3].u_part.read_valid_r,
        u_tracker.g_part[2].u_part.read_valid_r,
        u_tracker.g_part[1].u_part.read_valid_r,
        u_tracker.g_part[0].u_part.read_valid_r
    }),
    .i_read_scrub     ({
        u_tracker.g_part[3].u_part.read_scrub_r,
        u_tracker.g_part[2].u_part.read_scrub_r,
        u_tracker.g_part[1].u_part.read_scrub_r,
        u_tracker.g_part[0].u_part.read_scrub_r
    }),
    .i_read_epoch     ({
        u_tracker.g_part[3].u_part.read_epoch_r,
        u_tracker.g_part[2].u_part.read_epoch_r,
        u_tracker.g_part[1].u_part.read_epoch_r,
        u_tracker.g_part[0].u_part.read_epoch_r
    }),
    .i_write_valid    ({
        u_tracker.g_part[3].u_part.write_valid_r,
        u_tracker.g_part[2].u_part.write_valid_r,
        u_tracker.g_part[1].u_part.write_valid_r,
        u_tracker.g_part[0].u_part.write_valid_r
    })
);
