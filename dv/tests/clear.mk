# ============================================================================
# clear.mk  Demand clear behind stalled background zero writes
# ============================================================================

TOP_TESTS += direct_clear_demand_starved
direct_clear_demand_starved_BUILD := direct
direct_clear_demand_starved_ARGS  := +test=clear_demand_starved +verilator+seed+5303 $(TOP_RUN)
