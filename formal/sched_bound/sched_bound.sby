[options]
mode bmc
depth 60
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL epm_pkg.sv epm_sched_pkg.sv epm_pick_first.sv epm_age_matrix.sv epm_sched_queue.sv epm_sched_special.sv epm_sched_dir.sv epm_sched_issue.sv epm_sched.sv epm_bank_state.sv epm_bank_timing.sv epm_sched_bound_props.sv fv_epm_sched_bound.sv --top fv_epm_sched_bound
prep -top fv_epm_sched_bound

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
