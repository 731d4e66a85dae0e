[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL epm_pkg.sv epm_sched_pkg.sv epm_sched_dir.sv epm_sched_dir_props.sv epm_sched_dir_bind.sv fv_epm_sched_dir.sv --top fv_epm_sched_dir
prep -top fv_epm_sched_dir

[files]
rtl/pkg/epm_pkg.sv
rtl/sched/epm_sched_pkg.sv
rtl/sched/epm_sched_dir.sv
formal/sched_dir/epm_sched_dir_props.sv
formal/sched_dir/epm_sched_dir_bind.sv
formal/sched_dir/fv_epm_sched_dir.sv
