[tasks]
all_bank
same_bank

[options]
all_bank: mode prove
same_bank: mode bmc
same_bank: depth 50
timeout 1800

[engines]
all_bank: abc pdr
same_bank: abc bmc3

[script]
all_bank: read_slang -G SAME_BANK=0 -G SERVICE_BOUND=9 -D SYNTHESIS -D FORMAL epm_pkg.sv epm_reg_pkg.sv epm_pick_first.sv epm_fifo.sv epm_fw_queue.sv epm_refresh.sv epm_refresh_props.sv epm_refresh_bind.sv fv_epm_refresh.sv --top fv_epm_refresh
same_bank: read_slang -G SAME_BANK=1 -G REFI_MIN=320 -G REFI_MAX=320 -D SYNTHESIS -D FORMAL epm_pkg.sv epm_reg_pkg.sv epm_pick_first.sv epm_fifo.sv epm_fw_queue.sv epm_refresh.sv epm_refresh_props.sv epm_refresh_bind.sv fv_epm_refresh.sv --top fv_epm_refresh
prep -top fv_epm_refresh

[files]
rtl/pkg/epm_pkg.sv
rtl/pkg/epm_reg_pkg.sv
rtl/common/epm_pick_first.sv
rtl/common/epm_fifo.sv
rtl/refresh/epm_fw_queue.sv
rtl/refresh/epm_refresh.sv
formal/refresh/epm_refresh_props.sv
formal/refresh/epm_refresh_bind.sv
formal/refresh/fv_epm_refresh.sv
