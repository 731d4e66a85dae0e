# ============================================================================
# qos.mk  Switched QoS, release and load-hint tracker tests
# ============================================================================

# ---- Token buckets, hosts on both lanes ----
TOP_TESTS += switched_qos_tokens
switched_qos_tokens_BUILD := switched
switched_qos_tokens_ARGS  := +test=qos_tokens_lanes +verilator+seed+4101 $(TOP_RUN)

# ---- QoS settings by shadow commit, hosts on both lanes ----
TOP_TESTS += switched_qos_commit
switched_qos_commit_BUILD := switched
switched_qos_commit_ARGS  := +test=qos_commit_lanes +verilator+seed+4102 $(TOP_RUN)

# ---- Release beside a host that takes no responses (R2-1) ----
# The other host sends on the lane that the stalled host leaves free
TOP_TESTS += switched_release_stalled
switched_release_stalled_BUILD := switched
switched_release_stalled_ARGS  := +test=release_stalled +verilator+seed+4103 $(TOP_RUN)

# ---- Tracker level of the load hint ----
TOP_TESTS += direct_load_hint_tracker
direct_load_hint_tracker_BUILD := direct
direct_load_hint_tracker_ARGS  := +test=load_hint_tracker +verilator+seed+4104 $(TOP_RUN)

TOP_TESTS += switched_load_hint_tracker
switched_load_hint_tracker_BUILD := switched
switched_load_hint_tracker_ARGS  := +test=load_hint_tracker +verilator+seed+4105 $(TOP_RUN)

# ---- Extents under traffic in the switched build ----
TOP_TESTS += switched_corner_release_reads
switched_corner_release_reads_BUILD := switched
switched_corner_release_reads_ARGS  := +test=corner_release_reads +verilator+seed+4106 $(TOP_RUN)

TOP_TESTS += switched_corner_clear_slots
switched_corner_clear_slots_BUILD := switched
switched_corner_clear_slots_ARGS  := +test=clear_slots +verilator+seed+4107 $(TOP_RUN)

TOP_TESTS += switched_extent_clear
switched_extent_clear_BUILD := switched
switched_extent_clear_ARGS  := +test=extent_clear +verilator+seed+4108 $(TOP_RUN)

# ---- Token level across requests dropped after their grant ----
TOP_TESTS += direct_qos_token_drop
direct_qos_token_drop_BUILD := direct
direct_qos_token_drop_ARGS  := +test=token_drop +verilator+seed+4109 $(TOP_RUN)

# ---- COMMIT that lowers DEPTH beside a crossing read ----
TOP_TESTS += direct_qos_commit_depth_cut
direct_qos_commit_depth_cut_BUILD := direct
direct_qos_commit_depth_cut_ARGS  := +test=commit_depth_cut +verilator+seed+4110 $(TOP_RUN)

TOP_TESTS += switched_qos_commit_depth_cut
switched_qos_commit_depth_cut_BUILD := switched
switched_qos_commit_depth_cut_ARGS  := +test=commit_depth_cut +verilator+seed+4111 $(TOP_RUN)

# ---- Bucket settings released by one COMMIT, each phase of the host clock ----
TOP_TESTS += direct_qos_commit_same_cycle
direct_qos_commit_same_cycle_BUILD := direct
direct_qos_commit_same_cycle_ARGS  := +test=commit_same_cycle +verilator+seed+4112 $(TOP_RUN)

TOP_TESTS += switched_qos_commit_same_cycle
switched_qos_commit_same_cycle_BUILD := switched
switched_qos_commit_same_cycle_ARGS  := +test=commit_same_cycle +verilator+seed+4113 $(TOP_RUN)
