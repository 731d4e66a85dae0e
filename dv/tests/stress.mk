# ============================================================================
# stress.mk  Randomized stress of extents, resets and traffic
# ============================================================================

TOP_TESTS += direct_stress_flint
direct_stress_flint_BUILD := direct
direct_stress_flint_ARGS  := +test=stress +verilator+seed+7101 $(TOP_RUN)

# The test gives the four memory hosts of the switched port 13 credits each
# and the twelve others one, so that the 64 messages of the pool are in use
TOP_TESTS += switched_stress_slate
switched_stress_slate_BUILD := switched
switched_stress_slate_ARGS  := +test=stress +verilator+seed+7201 $(TOP_RUN)

# ---- Random QoS commits under sparse traffic ----
TOP_TESTS += direct_commit_sparse_opal
direct_commit_sparse_opal_BUILD := direct
direct_commit_sparse_opal_ARGS  := +test=commit_sparse +verilator+seed+7301 $(TOP_RUN)

TOP_TESTS += switched_commit_sparse_jasper
switched_commit_sparse_jasper_BUILD := switched
switched_commit_sparse_jasper_ARGS  := +test=commit_sparse +verilator+seed+7401 $(TOP_RUN)
