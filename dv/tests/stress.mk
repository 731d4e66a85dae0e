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
