# ============================================================================
# corner.mk  Corner, reset, refresh, scheduler and error-log tests
# ============================================================================

# ---- Review of the clear slots and the pick history ----
TOP_TESTS += direct_corner_release_held
direct_corner_release_held_BUILD := direct
direct_corner_release_held_ARGS  := +test=release_held +verilator+seed+3101 $(TOP_RUN)

TOP_TESTS += direct_corner_clear_slots
direct_corner_clear_slots_BUILD := direct
direct_corner_clear_slots_ARGS  := +test=clear_slots +verilator+seed+3102 $(TOP_RUN)

TOP_TESTS += direct_corner_history_row_hit
direct_corner_history_row_hit_BUILD := direct
direct_corner_history_row_hit_ARGS  := +test=history_row_hit +refresh=0 +verilator+seed+3103 $(TOP_RUN)

TOP_TESTS += direct_corner_history_faw
direct_corner_history_faw_BUILD := direct
direct_corner_history_faw_ARGS  := +test=history_faw +faw=48 +verilator+seed+3104 $(TOP_RUN)

TOP_TESTS += direct_corner_history_edge_15
direct_corner_history_edge_15_BUILD := direct
direct_corner_history_edge_15_ARGS  := +test=history_edge +edge=15 +verilator+seed+3105 $(TOP_RUN)

TOP_TESTS += direct_corner_history_edge_16
direct_corner_history_edge_16_BUILD := direct
direct_corner_history_edge_16_ARGS  := +test=history_edge +edge=16 +verilator+seed+3106 $(TOP_RUN)

TOP_TESTS += direct_corner_history_edge_17
direct_corner_history_edge_17_BUILD := direct
direct_corner_history_edge_17_ARGS  := +test=history_edge +edge=17 +verilator+seed+3107 $(TOP_RUN)

# ---- Corner cases of the requirements ----
TOP_TESTS += direct_corner_refresh_lat_wait
direct_corner_refresh_lat_wait_BUILD := direct
direct_corner_refresh_lat_wait_ARGS  := +test=refresh_lat_wait +verilator+seed+3201 $(TOP_RUN)

TOP_TESTS += direct_corner_drain_hit
direct_corner_drain_hit_BUILD := direct
direct_corner_drain_hit_ARGS  := +test=drain_hit +verilator+seed+3202 $(TOP_RUN)

TOP_TESTS += direct_corner_reset_extent_core
direct_corner_reset_extent_core_BUILD := direct
direct_corner_reset_extent_core_ARGS  := +test=reset_extent_core +requests=2000 +verilator+seed+3203 $(TOP_RUN)

TOP_TESTS += direct_corner_reset_extent_host
direct_corner_reset_extent_host_BUILD := direct
direct_corner_reset_extent_host_ARGS  := +test=reset_extent_host +requests=2000 +verilator+seed+3204 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_extent_core
switched_corner_reset_extent_core_BUILD := switched
switched_corner_reset_extent_core_ARGS  := +test=reset_extent_core +requests=2000 +verilator+seed+3205 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_extent_host
switched_corner_reset_extent_host_BUILD := switched
switched_corner_reset_extent_host_ARGS  := +test=reset_extent_host +requests=2000 +verilator+seed+3206 $(TOP_RUN)

# ---- Resets of one domain alone ----
TOP_TESTS += direct_corner_reset_each
direct_corner_reset_each_BUILD := direct
direct_corner_reset_each_ARGS  := +test=reset_each +requests=2000 +verilator+seed+3301 $(TOP_RUN)

TOP_TESTS += direct_corner_reset_twice
direct_corner_reset_twice_BUILD := direct
direct_corner_reset_twice_ARGS  := +test=reset_twice +requests=2000 +verilator+seed+3302 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_each
switched_corner_reset_each_BUILD := switched
switched_corner_reset_each_ARGS  := +test=reset_each +requests=2000 +verilator+seed+3305 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_core
switched_corner_reset_core_BUILD := switched
switched_corner_reset_core_ARGS  := +test=reset_core +requests=2000 +verilator+seed+3303 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_twice
switched_corner_reset_twice_BUILD := switched
switched_corner_reset_twice_ARGS  := +test=reset_twice +requests=2000 +verilator+seed+3304 $(TOP_RUN)

# ---- Core and host-port resets overlapping ----
TOP_TESTS += direct_corner_reset_overlap
direct_corner_reset_overlap_BUILD := direct
direct_corner_reset_overlap_ARGS  := +test=reset_overlap +requests=1500 +verilator+seed+3306 $(TOP_RUN)

TOP_TESTS += switched_corner_reset_overlap
switched_corner_reset_overlap_BUILD := switched
switched_corner_reset_overlap_ARGS  := +test=reset_overlap +requests=1500 +verilator+seed+3307 $(TOP_RUN)

# ---- Refresh ----
TOP_TESTS += direct_corner_refresh_same_bank
direct_corner_refresh_same_bank_BUILD := direct
direct_corner_refresh_same_bank_ARGS  := +test=refresh_same_bank +verilator+seed+3401 $(TOP_RUN)

TOP_TESTS += direct_corner_refresh_all_bank
direct_corner_refresh_all_bank_BUILD := direct
direct_corner_refresh_all_bank_ARGS  := +test=refresh_all_bank +verilator+seed+3402 $(TOP_RUN)

TOP_TESTS += direct_corner_fwq_traffic
direct_corner_fwq_traffic_BUILD := direct
direct_corner_fwq_traffic_ARGS  := +test=fwq_traffic +verilator+seed+3403 $(TOP_RUN)

# ---- Scheduler policy ----
TOP_TESTS += direct_corner_sched_age
direct_corner_sched_age_BUILD := direct
direct_corner_sched_age_ARGS  := +test=sched_age +refresh=0 +verilator+seed+3501 $(TOP_RUN)

# Section 12.4 gives no age bound with refresh on, so this run checks responses only
TOP_TESTS += direct_corner_sched_age_refresh
direct_corner_sched_age_refresh_BUILD := direct
direct_corner_sched_age_refresh_ARGS  := +test=sched_age +verilator+seed+3504 $(TOP_RUN)

TOP_TESTS += direct_corner_sched_drain
direct_corner_sched_drain_BUILD := direct
direct_corner_sched_drain_ARGS  := +test=sched_drain +refresh=0 +verilator+seed+3503 $(TOP_RUN)

TOP_TESTS += direct_corner_page_close
direct_corner_page_close_BUILD := direct
direct_corner_page_close_ARGS  := +test=page_close +refresh=0 +verilator+seed+3502 $(TOP_RUN)

# ---- Error log ----
TOP_TESTS += direct_corner_error_log
direct_corner_error_log_BUILD := direct
direct_corner_error_log_ARGS  := +test=error_log +verilator+seed+3601 $(TOP_RUN)

# ---- Counterexamples of the protocol models ----
TOP_TESTS += direct_model_t1
direct_model_t1_BUILD := direct
direct_model_t1_ARGS  := +test=model_t1 +verilator+seed+3701 $(TOP_RUN)

TOP_TESTS += direct_model_t2
direct_model_t2_BUILD := direct
direct_model_t2_ARGS  := +test=model_t2 +verilator+seed+3702 $(TOP_RUN)

TOP_TESTS += direct_model_t3
direct_model_t3_BUILD := direct
direct_model_t3_ARGS  := +test=model_t3 +verilator+seed+3703 $(TOP_RUN)

TOP_TESTS += direct_model_t4
direct_model_t4_BUILD := direct
direct_model_t4_ARGS  := +test=model_t4 +verilator+seed+3704 $(TOP_RUN)

TOP_TESTS += direct_model_t6
direct_model_t6_BUILD := direct
direct_model_t6_ARGS  := +test=model_t6 +verilator+seed+3706 $(TOP_RUN)

TOP_TESTS += direct_model_t7
direct_model_t7_BUILD := direct
direct_model_t7_ARGS  := +test=model_t7 +verilator+seed+3707 $(TOP_RUN)

TOP_TESTS += direct_model_e1
direct_model_e1_BUILD := direct
direct_model_e1_ARGS  := +test=model_e1 +verilator+seed+3711 $(TOP_RUN)

TOP_TESTS += direct_model_e3
direct_model_e3_BUILD := direct
direct_model_e3_ARGS  := +test=model_e3 +verilator+seed+3713 $(TOP_RUN)

TOP_TESTS += direct_model_e4
direct_model_e4_BUILD := direct
direct_model_e4_ARGS  := +test=model_e4 +verilator+seed+3714 $(TOP_RUN)

TOP_TESTS += direct_model_e5
direct_model_e5_BUILD := direct
direct_model_e5_ARGS  := +test=model_e5 +verilator+seed+3715 $(TOP_RUN)

TOP_TESTS += direct_model_e6
direct_model_e6_BUILD := direct
direct_model_e6_ARGS  := +test=model_e6 +verilator+seed+3716 $(TOP_RUN)

# ---- Patrol scrub, with counterexamples T5 and E2 ----
TOP_TESTS += direct_model_t5
direct_model_t5_BUILD := direct
direct_model_t5_ARGS  := +test=scrub +refresh=0 +verilator+seed+3705 $(TOP_RUN)

TOP_TESTS += direct_model_e2
direct_model_e2_BUILD := direct
direct_model_e2_ARGS  := +test=model_e2 +refresh=0 +verilator+seed+3712 $(TOP_RUN)

# ---- Refresh postponement above one window ----
TOP_TESTS += direct_corner_refresh_postpone
direct_corner_refresh_postpone_BUILD := direct
direct_corner_refresh_postpone_ARGS  := +test=refresh_postpone +verilator+seed+3404 $(TOP_RUN)

TOP_TESTS += direct_corner_refresh_postpone_hot
direct_corner_refresh_postpone_hot_BUILD := direct
direct_corner_refresh_postpone_hot_ARGS  := +test=refresh_postpone_hot +verilator+seed+3405 $(TOP_RUN)

TOP_TESTS += direct_corner_refresh_steer
direct_corner_refresh_steer_BUILD := direct
direct_corner_refresh_steer_ARGS  := +test=refresh_steer +verilator+seed+3406 $(TOP_RUN)

# ---- Aged row hits against an aged row miss ----
TOP_TESTS += direct_corner_sched_age_hits
direct_corner_sched_age_hits_BUILD := direct
direct_corner_sched_age_hits_ARGS  := +test=sched_age_hits +refresh=0 +verilator+seed+3505 $(TOP_RUN)
