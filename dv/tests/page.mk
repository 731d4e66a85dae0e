# ============================================================================
# page.mk  Page policy tests at the PHY interface
# ============================================================================

# Fixed timeout: hits keep the row, the timer closes it after PAGE_MAX
TOP_TESTS += direct_page_fixed
direct_page_fixed_BUILD := direct
direct_page_fixed_ARGS  := +test=page_policy +page_adaptive=0 +page_min=8 +page_max=100 +refresh=0 +verilator+seed+5601 $(TOP_RUN)

# Without the step down, on the seed whose timer PRE of a pair's second row
# issued one cycle after T + 5 on the scheduler change of section 12.4
TOP_TESTS += direct_page_fixed_late
direct_page_fixed_late_BUILD := direct
direct_page_fixed_late_ARGS  := +test=page_policy +page_adaptive=0 +page_min=8 +page_max=100 +page_step=0 +refresh=0 +verilator+seed+5601 $(TOP_RUN)

# PAGE_MAX at PAGE_MIN: every lone RD carries auto-precharge
TOP_TESTS += direct_page_closed
direct_page_closed_BUILD := direct
direct_page_closed_ARGS  := +test=page_policy +page_adaptive=0 +page_min=8 +page_max=8 +refresh=0 +verilator+seed+5602 $(TOP_RUN)

# Adaptive timeout at the reset values. Lone reads come about 40 cycles
# apart, so their row changes halve T only while it is above that.
TOP_TESTS += direct_page_adaptive
direct_page_adaptive_BUILD := direct
direct_page_adaptive_ARGS  := +test=page_policy +page_adaptive=1 +page_min=8 +page_max=64 +refresh=0 +verilator+seed+5603 $(TOP_RUN)

# Adaptive timeout with PAGE_MIN above the lone-read round trip, so that row
# changes bring T down to PAGE_MIN and hits take it up to PAGE_MAX
TOP_TESTS += direct_page_adaptive_floor
direct_page_adaptive_floor_BUILD := direct
direct_page_adaptive_floor_ARGS  := +test=page_policy +page_adaptive=1 +page_min=48 +page_max=200 +page_floor=1 +refresh=0 +verilator+seed+5604 $(TOP_RUN)
