[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
timeout 1800

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -D SYNTHESIS -D FORMAL epm_pkg.sv epm_pick_first.sv epm_tracker_part.sv epm_tracker_part_props.sv epm_tracker_part_bind.sv fv_epm_tracker_part.sv --top fv_epm_tracker_part -G ENTRIES=4 -G FREE_STATE=1
prep -top fv_epm_tracker_part

[files]
rtl/pkg/epm_pkg.sv
rtl/common/epm_pick_first.sv
rtl/tracker/epm_tracker_part.sv
formal/tracker/epm_tracker_part_props.sv
formal/tracker/epm_tracker_part_bind.sv
formal/tracker/fv_epm_tracker_part.sv
