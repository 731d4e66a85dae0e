[options]
mode prove
depth 40
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL epm_sync.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
prep -top fv_epm_cdc_fifo

[files]
rtl/common/epm_sync.sv
rtl/common/epm_cdc_fifo.sv
formal/cdc_fifo/epm_cdc_fifo_props.sv
formal/cdc_fifo/epm_cdc_fifo_bind.sv
formal/cdc_fifo/fv_epm_cdc_fifo.sv
