# ============================================================================
# sched.mk  Scheduler bounds, address map and bandwidth tests
# ============================================================================

# ---- Aged request against a stream to the other bank groups ----
TOP_TESTS += direct_sched_aged_read
direct_sched_aged_read_BUILD := direct
direct_sched_aged_read_ARGS  := +test=aged_read +refresh=0 +verilator+seed+4101 $(TOP_RUN)

TOP_TESTS += switched_sched_aged_read
switched_sched_aged_read_BUILD := switched
switched_sched_aged_read_ARGS  := +test=aged_read +refresh=0 +verilator+seed+4102 $(TOP_RUN)

TOP_TESTS += direct_sched_aged_write
direct_sched_aged_write_BUILD := direct
direct_sched_aged_write_ARGS  := +test=aged_write +refresh=0 +verilator+seed+4103 $(TOP_RUN)

TOP_TESTS += switched_sched_aged_write
switched_sched_aged_write_BUILD := switched
switched_sched_aged_write_ARGS  := +test=aged_write +refresh=0 +verilator+seed+4104 $(TOP_RUN)

# ---- Writes held by reads of their lines ----
TOP_TESTS += direct_sched_hazard_writes
direct_sched_hazard_writes_BUILD := direct
direct_sched_hazard_writes_ARGS  := +test=hazard_writes +refresh=0 +verilator+seed+4201 $(TOP_RUN)

TOP_TESTS += switched_sched_hazard_writes
switched_sched_hazard_writes_BUILD := switched
switched_sched_hazard_writes_ARGS  := +test=hazard_writes +refresh=0 +verilator+seed+4202 $(TOP_RUN)

# ---- Writes and a Release under latency-class reads ----
TOP_TESTS += direct_sched_lat_release
direct_sched_lat_release_BUILD := direct
direct_sched_lat_release_ARGS  := +test=lat_release +refresh=0 +verilator+seed+4203 $(TOP_RUN)

TOP_TESTS += switched_sched_lat_release
switched_sched_lat_release_BUILD := switched
switched_sched_lat_release_ARGS  := +test=lat_release +refresh=0 +verilator+seed+4204 $(TOP_RUN)

# ---- Release and Reassign in write mode by the count with hazard-held writes ----
TOP_TESTS += direct_sched_release_write_mode
direct_sched_release_write_mode_BUILD := direct
direct_sched_release_write_mode_ARGS  := +test=release_write_mode +clear_rate=0 +refresh=0 +verilator+seed+4205 $(TOP_RUN)

TOP_TESTS += direct_sched_reassign_write_mode
direct_sched_reassign_write_mode_BUILD := direct
direct_sched_reassign_write_mode_ARGS  := +test=reassign_write_mode +clear_rate=0 +refresh=0 +verilator+seed+4206 $(TOP_RUN)

TOP_TESTS += switched_sched_release_write_mode
switched_sched_release_write_mode_BUILD := switched
switched_sched_release_write_mode_ARGS  := +test=release_write_mode +refresh=0 +verilator+seed+4211 $(TOP_RUN)

TOP_TESTS += switched_sched_reassign_write_mode
switched_sched_reassign_write_mode_BUILD := switched
switched_sched_reassign_write_mode_ARGS  := +test=reassign_write_mode +refresh=0 +verilator+seed+4212 $(TOP_RUN)

# ---- One line from two hosts across an extent move ----
TOP_TESTS += direct_sched_move_same_line
direct_sched_move_same_line_BUILD := direct
direct_sched_move_same_line_ARGS  := +test=move_same_line +verilator+seed+4207 $(TOP_RUN)

TOP_TESTS += switched_sched_move_same_line
switched_sched_move_same_line_BUILD := switched
switched_sched_move_same_line_ARGS  := +test=move_same_line +verilator+seed+4208 $(TOP_RUN)

# ---- Refresh falling due while aged write batches run ----
TOP_TESTS += direct_sched_refresh_batch
direct_sched_refresh_batch_BUILD := direct
direct_sched_refresh_batch_ARGS  := +test=refresh_batch +verilator+seed+4209 $(TOP_RUN)

# ---- Longest wait of a parked write ----
TOP_TESTS += direct_sched_park_wait
direct_sched_park_wait_BUILD := direct
direct_sched_park_wait_ARGS  := +test=park_wait +verilator+seed+4301 $(TOP_RUN)

TOP_TESTS += direct_sched_park_wait_three
direct_sched_park_wait_three_BUILD := direct
direct_sched_park_wait_three_ARGS  := +test=park_wait +park_others=3 +verilator+seed+4302 $(TOP_RUN)

TOP_TESTS += switched_sched_park_wait
switched_sched_park_wait_BUILD := switched
switched_sched_park_wait_ARGS  := +test=park_wait +verilator+seed+4303 $(TOP_RUN)

# ---- Sequential-read bandwidth ----
TOP_TESTS += direct_seq_bandwidth_one
direct_seq_bandwidth_one_BUILD := direct
direct_seq_bandwidth_one_ARGS  := +test=seq_bandwidth +seq_hosts=1 +verilator+seed+4401 $(TOP_RUN)

TOP_TESTS += direct_seq_bandwidth_all
direct_seq_bandwidth_all_BUILD := direct
direct_seq_bandwidth_all_ARGS  := +test=seq_bandwidth +verilator+seed+4402 $(TOP_RUN)

TOP_TESTS += switched_seq_bandwidth_one
switched_seq_bandwidth_one_BUILD := switched
switched_seq_bandwidth_one_ARGS  := +test=seq_bandwidth +seq_hosts=1 +verilator+seed+4403 $(TOP_RUN)

TOP_TESTS += switched_seq_bandwidth_all
switched_seq_bandwidth_all_BUILD := switched
switched_seq_bandwidth_all_ARGS  := +test=seq_bandwidth +verilator+seed+4404 $(TOP_RUN)

# ---- Read to write turnaround across ranks ----
TOP_TESTS += direct_rank_turnaround
direct_rank_turnaround_BUILD := direct
direct_rank_turnaround_ARGS  := +test=rank_turnaround +verilator+seed+4501 $(TOP_RUN)

TOP_TESTS += switched_rank_turnaround
switched_rank_turnaround_BUILD := switched
switched_rank_turnaround_ARGS  := +test=rank_turnaround +verilator+seed+4502 $(TOP_RUN)
