[tasks]
host_to_core
core_to_host

[options]
mode bmc
depth 80
multiclock on
timeout 1800

[engines]
abc bmc3

[script]
host_to_core: read_slang -G WR_PER_RD=1 -G RD_PER_WR=2 -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
core_to_host: read_slang -G WR_PER_RD=2 -G RD_PER_WR=1 -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
prep -top fv_epm_cdc_fifo

[files]
rtl/common/epm_sync.sv
rtl/common/epm_ram_dual_clock.sv
rtl/common/epm_cdc_fifo.sv
formal/cdc_fifo/epm_cdc_fifo_props.sv
formal/cdc_fifo/epm_cdc_fifo_bind.sv
formal/cdc_fifo/fv_epm_cdc_fifo.sv
