[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -G BOUND=7 -D SYNTHESIS -D FORMAL epm_age_matrix.sv epm_age_matrix_props.sv epm_age_matrix_bind.sv fv_epm_age_matrix.sv --top fv_epm_age_matrix
prep -top fv_epm_age_matrix

[files]
rtl/common/epm_age_matrix.sv
formal/age_matrix/epm_age_matrix_props.sv
formal/age_matrix/epm_age_matrix_bind.sv
formal/age_matrix/fv_epm_age_matrix.sv
