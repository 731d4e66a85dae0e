# ============================================================================
# synth.ys  Generic-cell netlist of the direct build
# ============================================================================

# ---- Read ----
# The register-file macros stay black boxes, and their models join the
# netlist in simulation.
read_slang -D SYNTHESIS -D EPM_RAM_MACROS -f rtl/epm_direct.f syn/gate/macro_stubs.sv \
  --top epm_direct_top --empty-blackboxes
hierarchy -check -top epm_direct_top

# ---- Coarse ----
# The stock synth script was stopped after 36 minutes on the flat top, still
# in the full optimization of its fine stage. Only the linear passes run
# here, and ABC is left out as in the layout flow. The netlist keeps
# redundant gates, which change no behaviour. Read ports are not merged with
# flops, a pass that took over ten minutes on the switched QoS pool.
proc
opt_expr
opt_clean
memory -nomap -nordff
opt_clean

# ---- Gates ----
memory_map
techmap
opt_expr
opt_clean -purge
tee -o build/gate/stat.txt stat
write_verilog -noattr build/gate/epm_direct_top.v
