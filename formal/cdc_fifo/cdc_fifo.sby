[tasks]
host_to_core prove h2c default
core_to_host prove c2h default
cover reach default
flush_cover reach

[options]
prove: mode bmc
prove: depth 80
reach: mode cover
cover: depth 80
flush_cover: depth 160
multiclock on
timeout 1800

# A cover reached at one step is reached at every later one, because both
# clocks may pause, so the cover tasks look only near their depth.
[engines]
prove: abc bmc3
cover: btor btormc -kmin 76
flush_cover: btor btormc -kmin 150

[script]
h2c: read_slang -G WR_PER_RD=1 -G RD_PER_WR=2 -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
c2h: read_slang -G WR_PER_RD=2 -G RD_PER_WR=1 -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
cover: read_slang -D FV_ONE_CLOCK -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
flush_cover: read_slang -D FV_ONE_CLOCK -D FV_FLUSH_COVER -D SYNTHESIS -D FORMAL epm_sync.sv epm_ram_dual_clock.sv epm_cdc_fifo.sv epm_cdc_fifo_props.sv epm_cdc_fifo_bind.sv fv_epm_cdc_fifo.sv --top fv_epm_cdc_fifo
prep -top fv_epm_cdc_fifo

[files]
rtl/common/epm_sync.sv
rtl/common/epm_ram_dual_clock.sv
rtl/common/epm_cdc_fifo.sv
formal/cdc_fifo/epm_cdc_fifo_props.sv
formal/cdc_fifo/epm_cdc_fifo_bind.sv
formal/cdc_fifo/fv_epm_cdc_fifo.sv
