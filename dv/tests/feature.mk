# ============================================================================
# feature.mk  Extent, credit, commit, QoS, histogram and register tests
# ============================================================================

# ---- Registers ----
TOP_TESTS += direct_regs
direct_regs_BUILD := direct
direct_regs_ARGS  := +test=regs +verilator+seed+31 $(TOP_RUN)

TOP_TESTS += switched_regs
switched_regs_BUILD := switched
switched_regs_ARGS  := +test=regs +verilator+seed+32 $(TOP_RUN)

# ---- Extents under traffic ----
TOP_TESTS += direct_corner_release_reads
direct_corner_release_reads_BUILD := direct
direct_corner_release_reads_ARGS  := +test=corner_release_reads +verilator+seed+33 $(TOP_RUN)

TOP_TESTS += direct_release_stalled
direct_release_stalled_BUILD := direct
direct_release_stalled_ARGS  := +test=release_stalled +verilator+seed+34 $(TOP_RUN)

TOP_TESTS += direct_extent_clear
direct_extent_clear_BUILD := direct
direct_extent_clear_ARGS  := +test=extent_clear +verilator+seed+35 $(TOP_RUN)

TOP_TESTS += direct_extent_restart
direct_extent_restart_BUILD := direct
direct_extent_restart_ARGS  := +test=extent_restart +verilator+seed+3603 $(TOP_RUN)

TOP_TESTS += direct_extent_traffic_garnet
direct_extent_traffic_garnet_BUILD := direct
direct_extent_traffic_garnet_ARGS  := +test=extent_traffic +verilator+seed+3601 $(TOP_RUN)

TOP_TESTS += switched_extent_traffic_jade
switched_extent_traffic_jade_BUILD := switched
switched_extent_traffic_jade_ARGS  := +test=extent_traffic +verilator+seed+3602 $(TOP_RUN)

# ---- Credits and tags ----
TOP_TESTS += direct_tags_all
direct_tags_all_BUILD := direct
direct_tags_all_ARGS  := +test=tags_all +verilator+seed+37 $(TOP_RUN)

TOP_TESTS += switched_tags_all
switched_tags_all_BUILD := switched
switched_tags_all_ARGS  := +test=tags_all +verilator+seed+38 $(TOP_RUN)

TOP_TESTS += direct_credits_all
direct_credits_all_BUILD := direct
direct_credits_all_ARGS  := +test=credits_all +verilator+seed+39 $(TOP_RUN)

TOP_TESTS += switched_credits_all
switched_credits_all_BUILD := switched
switched_credits_all_ARGS  := +test=credits_all +verilator+seed+40 $(TOP_RUN)

# ---- Shadow commit ----
TOP_TESTS += direct_shadow_commit
direct_shadow_commit_BUILD := direct
direct_shadow_commit_ARGS  := +test=shadow_commit +verilator+seed+41 $(TOP_RUN)

# ---- Token buckets ----
# The capped host answers about 190 lines in a window of 3,000 cycles, so one
# line is a tenth of the 5% rate tolerance
TOP_TESTS += direct_qos_tokens
direct_qos_tokens_BUILD := direct
direct_qos_tokens_ARGS  := +test=qos_tokens +qos_window=3000 +verilator+seed+42 $(TOP_RUN)

# ---- Latency histograms ----
TOP_TESTS += direct_histogram
direct_histogram_BUILD := direct
direct_histogram_ARGS  := +test=histogram +verilator+seed+43 $(TOP_RUN)

TOP_TESTS += switched_histogram
switched_histogram_BUILD := switched
switched_histogram_ARGS  := +test=histogram +verilator+seed+44 $(TOP_RUN)

# ---- QoS settings by shadow commit ----
TOP_TESTS += direct_qos_commit
direct_qos_commit_BUILD := direct
direct_qos_commit_ARGS  := +test=qos_commit +verilator+seed+45 $(TOP_RUN)

TOP_TESTS += switched_shadow_commit
switched_shadow_commit_BUILD := switched
switched_shadow_commit_ARGS  := +test=shadow_commit +verilator+seed+46 $(TOP_RUN)

# ---- Held write across a restart of its extent ----
TOP_TESTS += direct_held_write_reassign
direct_held_write_reassign_BUILD := direct
direct_held_write_reassign_ARGS  := +test=held_write_reassign +verilator+seed+47 $(TOP_RUN)

# ---- Load hint levels ----
TOP_TESTS += direct_load_hint
direct_load_hint_BUILD := direct
direct_load_hint_ARGS  := +test=load_hint +verilator+seed+49 $(TOP_RUN)

TOP_TESTS += switched_load_hint
switched_load_hint_BUILD := switched
switched_load_hint_ARGS  := +test=load_hint +verilator+seed+50 $(TOP_RUN)
