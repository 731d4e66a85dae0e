# ============================================================================
# edge.mk  Edge cases of extents, admission and resets
# ============================================================================

# ---- Stale mark of an epoch flip ----
TOP_TESTS += direct_edge_stale_flip
direct_edge_stale_flip_BUILD := direct
direct_edge_stale_flip_ARGS  := +test=stale_flip +verilator+seed+8101 $(TOP_RUN)

TOP_TESTS += switched_edge_stale_flip
switched_edge_stale_flip_BUILD := switched
switched_edge_stale_flip_ARGS  := +test=stale_flip +verilator+seed+8102 $(TOP_RUN)

# ---- Protocol counterexamples E7 and E8 ----
TOP_TESTS += direct_model_e7
direct_model_e7_BUILD := direct
direct_model_e7_ARGS  := +test=model_e7 +verilator+seed+8111 $(TOP_RUN)

TOP_TESTS += direct_model_e8
direct_model_e8_BUILD := direct
direct_model_e8_ARGS  := +test=model_e8 +verilator+seed+8112 $(TOP_RUN)

# ---- Queue entry beside a bypassed read ----
TOP_TESTS += direct_edge_bypass_entry
direct_edge_bypass_entry_BUILD := direct
direct_edge_bypass_entry_ARGS  := +test=bypass_entry +refresh=0 +verilator+seed+8121 $(TOP_RUN)

TOP_TESTS += switched_edge_bypass_entry
switched_edge_bypass_entry_BUILD := switched
switched_edge_bypass_entry_ARGS  := +test=bypass_entry +refresh=0 +verilator+seed+8122 $(TOP_RUN)

# ---- Read of a buffered write at the drain watermark, extremes ----
TOP_TESTS += direct_edge_drain_low
direct_edge_drain_low_BUILD := direct
direct_edge_drain_low_ARGS  := +test=drain_edge +wr_high=1 +wr_low=0 +verilator+seed+8131 $(TOP_RUN)

TOP_TESTS += direct_edge_drain_high
direct_edge_drain_high_BUILD := direct
direct_edge_drain_high_ARGS  := +test=drain_edge +wr_high=32 +wr_low=31 +verilator+seed+8132 $(TOP_RUN)

TOP_TESTS += switched_edge_drain_low
switched_edge_drain_low_BUILD := switched
switched_edge_drain_low_ARGS  := +test=drain_edge +wr_high=1 +wr_low=0 +verilator+seed+8133 $(TOP_RUN)

TOP_TESTS += switched_edge_drain_high
switched_edge_drain_high_BUILD := switched
switched_edge_drain_high_ARGS  := +test=drain_edge +wr_high=32 +wr_low=31 +verilator+seed+8134 $(TOP_RUN)

# ---- Core reset in the cycles of an extent table write ----
TOP_TESTS += direct_edge_reset_table
direct_edge_reset_table_BUILD := direct
direct_edge_reset_table_ARGS  := +test=reset_table +verilator+seed+8141 $(TOP_RUN)
