[tasks]
read
write

[options]
mode bmc
depth 12
timeout 1800

[engines]
abc bmc3

[script]
read: read_slang -G IS_WRITE=0 -D SYNTHESIS -D FORMAL epm_pkg.sv epm_sched_pkg.sv epm_age_matrix.sv epm_sched_queue.sv epm_sched_queue_props.sv epm_sched_queue_bind.sv fv_epm_sched_queue.sv --top fv_epm_sched_queue
write: read_slang -G IS_WRITE=1 -D SYNTHESIS -D FORMAL epm_pkg.sv epm_sched_pkg.sv epm_age_matrix.sv epm_sched_queue.sv epm_sched_queue_props.sv epm_sched_queue_bind.sv fv_epm_sched_queue.sv --top fv_epm_sched_queue
prep -top fv_epm_sched_queue

[files]
rtl/pkg/epm_pkg.sv
rtl/sched/epm_sched_pkg.sv
rtl/common/epm_age_matrix.sv
rtl/sched/epm_sched_queue.sv
formal/sched_queue/epm_sched_queue_props.sv
formal/sched_queue/epm_sched_queue_bind.sv
formal/sched_queue/fv_epm_sched_queue.sv
