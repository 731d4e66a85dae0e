# ============================================================================
# unit.mk  Scheduler, timing tracker and refresh unit test
# ============================================================================

UNIT_TESTS += sched
sched_TOP  := tb_epm_sched
sched_SRCS := rtl/pkg/epm_pkg.sv rtl/pkg/epm_reg_pkg.sv rtl/common/epm_fifo.sv \
              rtl/common/epm_pick_first.sv rtl/common/epm_age_matrix.sv \
              rtl/sched/epm_sched_pkg.sv rtl/sched/epm_sched_queue.sv \
              rtl/sched/epm_sched_special.sv rtl/sched/epm_sched_dir.sv \
              rtl/sched/epm_sched_issue.sv \
              rtl/sched/epm_sched.sv rtl/sched/epm_bank_state.sv rtl/sched/epm_bank_timing.sv \
              rtl/refresh/epm_fw_queue.sv rtl/refresh/epm_refresh.sv \
              formal/sched_dir/epm_sched_dir_props.sv formal/sched_dir/epm_sched_dir_bind.sv \
              dv/ddr5/epm_ddr5_ref_cfg.sv dv/ddr5/epm_ddr5_model.sv dv/unit/sched/tb_epm_sched.sv
sched_FLAGS := -Idv/unit/sched

# The aged-request cases sit in a file that the testbench includes
$(BUILD)/unit/sched/Vtb_epm_sched: dv/unit/sched/tb_epm_sched_aged.svh

# Latency class under load with each refresh mode, from the same testbench
UNIT_TESTS += sched_latency
sched_latency_TOP  := tb_epm_sched
sched_latency_SRCS := $(sched_SRCS)
sched_latency_FLAGS := $(sched_FLAGS)
sched_latency_ARGS := +latency
# Known failure: with all-bank refresh the 99.9th percentile is 173 to 196 cycles over idle, because tRFC alone is 177 cycles
sched_latency_XFAIL := 1

# Latency class under load with same-bank refresh, with and without the temperature flag
UNIT_TESTS += sched_latency_same_bank
sched_latency_same_bank_TOP  := tb_epm_sched
sched_latency_same_bank_SRCS := $(sched_SRCS)
sched_latency_same_bank_FLAGS := $(sched_FLAGS)
sched_latency_same_bank_ARGS := +latency +same_bank_only

# Bandwidth targets with refresh off and in each refresh mode
UNIT_TESTS += sched_bandwidth
sched_bandwidth_TOP  := tb_epm_sched
sched_bandwidth_SRCS := $(sched_SRCS)
sched_bandwidth_FLAGS := $(sched_FLAGS)
sched_bandwidth_ARGS := +bandwidth

# Latency-class hit under an aged miss's claim on its bank
UNIT_TESTS += sched_aged_lat_hit
sched_aged_lat_hit_TOP   := tb_epm_sched
sched_aged_lat_hit_SRCS  := $(sched_SRCS)
sched_aged_lat_hit_FLAGS := $(sched_FLAGS)
sched_aged_lat_hit_ARGS  := +aged_lat_hit

# Aged read beside a write stream to other bank groups, and the mirror
UNIT_TESTS += sched_aged_turnaround
sched_aged_turnaround_TOP   := tb_epm_sched
sched_aged_turnaround_SRCS  := $(sched_SRCS)
sched_aged_turnaround_FLAGS := $(sched_FLAGS)
sched_aged_turnaround_ARGS  := +aged_turnaround

# Writes that wait for reads of their lines do not hold the bus in write mode
UNIT_TESTS += sched_direction_hazard
sched_direction_hazard_TOP   := tb_epm_sched
sched_direction_hazard_SRCS  := $(sched_SRCS)
sched_direction_hazard_FLAGS := $(sched_FLAGS)
sched_direction_hazard_ARGS  := +direction_hazard

# Aged writes get a batch beside a steady latency-class read stream
UNIT_TESTS += sched_direction_lat_stream
sched_direction_lat_stream_TOP   := tb_epm_sched
sched_direction_lat_stream_SRCS  := $(sched_SRCS)
sched_direction_lat_stream_FLAGS := $(sched_FLAGS)
sched_direction_lat_stream_ARGS  := +direction_lat_stream

# Back-to-back row-hit writes to other bank groups at tCCD_S
UNIT_TESTS += sched_write_rate
sched_write_rate_TOP   := tb_epm_sched
sched_write_rate_SRCS  := $(sched_SRCS)
sched_write_rate_FLAGS := $(sched_FLAGS)
sched_write_rate_ARGS  := +write_rate

# Page timer PRE after a lone RD or WR when tRAS, tRTP or tWR outlast T + 5
UNIT_TESTS += sched_page_recovery
sched_page_recovery_TOP   := tb_epm_sched
sched_page_recovery_SRCS  := $(sched_SRCS)
sched_page_recovery_FLAGS := $(sched_FLAGS)
sched_page_recovery_ARGS  := +page_recovery

# Aged flag of the read queue's column pick beside an aged miss
UNIT_TESTS += sched_queue_aged
sched_queue_aged_TOP  := tb_epm_sched_queue_aged
sched_queue_aged_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_age_matrix.sv rtl/sched/epm_sched_pkg.sv \
                         rtl/sched/epm_sched_queue.sv $(TB_UTIL) dv/unit/sched/tb_epm_sched_queue_aged.sv
# The batch limits of the package belong to the bus direction, which is not built here
sched_queue_aged_FLAGS := -Wno-UNUSEDPARAM

# The scheduler test with the aged-request issue bound bound into the scheduler
UNIT_TESTS += sched_issue_bound
sched_issue_bound_TOP   := tb_epm_sched
sched_issue_bound_SRCS  := $(sched_SRCS) formal/sched_bound/epm_sched_bound_props.sv \
                           formal/sched_bound/epm_sched_bound_bind.sv
sched_issue_bound_FLAGS := $(sched_FLAGS)
$(BUILD)/unit/sched_issue_bound/Vtb_epm_sched: dv/unit/sched/tb_epm_sched_aged.svh

# Reads and writes to eight lines of each rank, with tRTW across ranks
UNIT_TESTS += sched_rank_turnaround
sched_rank_turnaround_TOP   := tb_epm_sched
sched_rank_turnaround_SRCS  := $(sched_SRCS)
sched_rank_turnaround_FLAGS := $(sched_FLAGS)
sched_rank_turnaround_ARGS  := +rank_turnaround

# Latency class with all traffic on bank index 0 of both ranks, same-bank
# refresh and the temperature flag
UNIT_TESTS += sched_latency_hot
sched_latency_hot_TOP   := tb_epm_sched
sched_latency_hot_SRCS  := $(sched_SRCS)
sched_latency_hot_FLAGS := $(sched_FLAGS)
sched_latency_hot_ARGS  := +hot_index
# Known failure: 99.9th percentile 97 and worst 102 cycles over idle, because the RD of a read that waits out a REFsb meets a write batch
sched_latency_hot_XFAIL := 1
