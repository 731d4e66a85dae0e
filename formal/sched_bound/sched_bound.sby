[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL epm_pkg.sv epm_sched_pkg.sv epm_pick_first.sv epm_age_matrix.sv epm_sched_queue.sv epm_sched_special.sv epm_sched_dir.sv epm_sched_issue.sv epm_sched.sv epm_bank_state.sv epm_bank_timing.sv epm_sched_bound_props.sv fv_epm_sched_bound.sv --top fv_epm_sched_bound
prep -top fv_epm_sched_bound
flatten
memory_map
opt -fast
async2sync
chformal -lower
# Start from the state after the reset cycle, so that the queue entries and
# banks that no request reaches become constants and drop out of the proof
sim -clock clk -n 1 -w
opt -fast
opt_dff -sat
opt -fast
opt_dff -sat
opt -fast

[files]
rtl/pkg/epm_pkg.sv
rtl/sched/epm_sched_pkg.sv
rtl/common/epm_pick_first.sv
rtl/common/epm_age_matrix.sv
rtl/sched/epm_sched_queue.sv
rtl/sched/epm_sched_special.sv
rtl/sched/epm_sched_dir.sv
rtl/sched/epm_sched_issue.sv
rtl/sched/epm_sched.sv
rtl/sched/epm_bank_state.sv
rtl/sched/epm_bank_timing.sv
formal/sched_bound/epm_sched_bound_props.sv
formal/sched_bound/fv_epm_sched_bound.sv
