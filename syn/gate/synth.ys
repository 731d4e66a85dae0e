# ============================================================================
# synth.ys  Generic-cell netlist of the direct build
# ============================================================================

# ---- Read ----
# The register-file macros stay black boxes, and their models join the
# netlist in simulation.
read_slang -D SYNTHESIS -D EPM_RAM_MACROS -f rtl/epm_direct.f syn/gate/macro_stubs.sv \
  --top epm_direct_top --empty-blackboxes
hierarchy -check -top epm_direct_top

# ---- Coarse and fine mapping ----
# ABC is left out, as in the layout flow's synthesis settings. Resource
# sharing is skipped to bound the run time, and it only merges operators to
# save area.
synth -top epm_direct_top -noabc -noshare

# ---- Netlist ----
opt_clean -purge
tee -o build/gate/stat.txt stat
write_verilog -noattr build/gate/epm_direct_top.v
