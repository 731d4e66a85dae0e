[options]
mode bmc
depth 13
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL epm_pkg.sv epm_pick_first.sv epm_rr_arb.sv epm_fifo.sv epm_decode_pkg.sv epm_dram_map.sv epm_clear_engine.sv epm_extent_mgr.sv epm_extent_mgr_props.sv epm_extent_mgr_bind.sv fv_epm_extent_mgr.sv --top fv_epm_extent_mgr
prep -top fv_epm_extent_mgr

[files]
rtl/pkg/epm_pkg.sv
rtl/common/epm_pick_first.sv
rtl/common/epm_rr_arb.sv
rtl/common/epm_fifo.sv
rtl/decode/epm_decode_pkg.sv
rtl/decode/epm_dram_map.sv
rtl/decode/epm_clear_engine.sv
rtl/decode/epm_extent_mgr.sv
formal/extent_mgr/epm_extent_mgr_props.sv
formal/extent_mgr/epm_extent_mgr_bind.sv
formal/extent_mgr/fv_epm_extent_mgr.sv
