# ============================================================================
# perf.mk  Measured targets and background clear rate
# ============================================================================

# ---- Idle closed-bank latency ----
TOP_TESTS += direct_latency
direct_latency_BUILD := direct
direct_latency_ARGS  := +test=latency +verilator+seed+7707 $(TOP_RUN)

TOP_TESTS += switched_latency
switched_latency_BUILD := switched
switched_latency_ARGS  := +test=latency +verilator+seed+7708 $(TOP_RUN)

# ---- Read that meets a background zero write to its bank ----
TOP_TESTS += direct_latency_zero_write
direct_latency_zero_write_BUILD := direct
direct_latency_zero_write_ARGS  := +test=latency_zero_write +verilator+seed+7709 $(TOP_RUN)

TOP_TESTS += switched_latency_zero_write
switched_latency_zero_write_BUILD := switched
switched_latency_zero_write_ARGS  := +test=latency_zero_write +verilator+seed+7710 $(TOP_RUN)

# ---- Bandwidth ----
TOP_TESTS += direct_bandwidth
direct_bandwidth_BUILD := direct
direct_bandwidth_ARGS  := +test=bandwidth +bw_window=24000 +verilator+seed+8808 $(TOP_RUN)
# Known failure: reads reach 76.2% of peak over 24,000 cycles, under the specification's 80%
direct_bandwidth_XFAIL := 1

TOP_TESTS += direct_bandwidth_mixed
direct_bandwidth_mixed_BUILD := direct
direct_bandwidth_mixed_ARGS  := +test=bandwidth_mixed +bw_window=24000 +verilator+seed+8809 $(TOP_RUN)

# ---- Latency class under load ----
TOP_TESTS += direct_lat_load_same_bank
direct_lat_load_same_bank_BUILD := direct
direct_lat_load_same_bank_ARGS  := +test=lat_load +verilator+seed+6101 $(TOP_RUN)

TOP_TESTS += direct_lat_load_all_bank
direct_lat_load_all_bank_BUILD := direct
direct_lat_load_all_bank_ARGS  := +test=lat_load +lat_refresh=all +verilator+seed+6102 $(TOP_RUN)
# Known failure: 99.9th percentile 174.0 cycles over idle, over the specification's 80, because tRFC alone is 177 cycles
direct_lat_load_all_bank_XFAIL := 1

TOP_TESTS += direct_lat_load_hot
direct_lat_load_hot_BUILD := direct
direct_lat_load_hot_ARGS  := +test=lat_load +lat_hot=1 +verilator+seed+6103 $(TOP_RUN)

TOP_TESTS += switched_lat_load_same_bank
switched_lat_load_same_bank_BUILD := switched
switched_lat_load_same_bank_ARGS  := +test=lat_load +verilator+seed+6201 $(TOP_RUN)

TOP_TESTS += switched_lat_load_all_bank
switched_lat_load_all_bank_BUILD := switched
switched_lat_load_all_bank_ARGS  := +test=lat_load +lat_refresh=all +verilator+seed+6202 $(TOP_RUN)
# Known failure: 99.9th percentile 172.8 cycles over idle, over the specification's 80, because tRFC alone is 177 cycles
switched_lat_load_all_bank_XFAIL := 1

# ---- Latency class under load with the temperature flag, 1,000 reads or more ----
# Every host on regions 0 and 8, bank index 0 of both ranks, and four
# latency-class reads in flight for 18,000 cycles
LAT_HOT_ARGS := +test=lat_load +lat_hot=1 +lat_regions=pair +lat_window=18000 +lat_min=1000 +lat_depth=4

TOP_TESTS += direct_lat_hot_garnet
direct_lat_hot_garnet_BUILD := direct
direct_lat_hot_garnet_ARGS  := $(LAT_HOT_ARGS) +verilator+seed+7003 $(TOP_RUN)
# Known failure: its 99.9th percentile over 1,141 reads is the second-longest read, 93.6 cycles over an idle 40.8 (limit 80), a RD that waited out a REFsb of its bank and then a write batch
direct_lat_hot_garnet_XFAIL := 1

TOP_TESTS += switched_lat_hot_quartz
switched_lat_hot_quartz_BUILD := switched
switched_lat_hot_quartz_ARGS  := $(LAT_HOT_ARGS) +verilator+seed+7101 $(TOP_RUN)

# ---- Background clear ----
TOP_TESTS += direct_clear_idle
direct_clear_idle_BUILD := direct
direct_clear_idle_ARGS  := +test=clear_rate +clear_idle=1 +clear_window=4096 +verilator+seed+5300 $(TOP_RUN)
# Known failure: the clear makes 0.880 zero writes per cycle on an idle block, under 90% of the full rate
direct_clear_idle_XFAIL := 1

TOP_TESTS += direct_clear_starved
direct_clear_starved_BUILD := direct
direct_clear_starved_ARGS  := +test=clear_rate +clear_rate=0 +clear_window=4096 +verilator+seed+5301 $(TOP_RUN)

TOP_TESTS += direct_clear_rate
direct_clear_rate_BUILD := direct
direct_clear_rate_ARGS  := +test=clear_rate +clear_rate=128 +clear_window=4096 +verilator+seed+5302 $(TOP_RUN)

# ---- Second review, case R2-6 ----
TOP_TESTS += direct_held_write_bw
direct_held_write_bw_BUILD := direct
direct_held_write_bw_ARGS  := +test=held_write +verilator+seed+5401 $(TOP_RUN)

TOP_TESTS += direct_held_write_lat
direct_held_write_lat_BUILD := direct
direct_held_write_lat_ARGS  := +test=held_write +held_lat=1 +verilator+seed+5402 $(TOP_RUN)
