# ============================================================================
# synth.ys  Generic-cell netlist of the direct build
# ============================================================================

# ---- Read ----
# The register-file macros stay black boxes, and their models join the
# netlist in simulation. The netlist is taken at the reduced size set, and
# every instance is kept as a module of its own, which holds less in memory
# while the design is read than one flat module does.
read_slang -D SYNTHESIS -D EPM_RAM_MACROS -D EPM_SIZE_REDUCED -f rtl/epm_direct.f \
  syn/gate/macro_stubs.sv --top epm_direct_top --empty-blackboxes --keep-hierarchy
hierarchy -check -top epm_direct_top

# ---- Coarse ----
# The stock synth script was stopped after 36 minutes on the flat top, still
# in the full optimization of its fine stage. Only the linear passes run
# here, and ABC is left out as in the layout flow. The netlist keeps
# redundant gates, which change no behaviour. Read ports are not merged with
# flops, a pass that took over ten minutes on the switched QoS pool. Widths
# are reduced before mapping because the elaborated design computes in 32-bit
# integers, and the source attributes are dropped because every gate would
# carry a copy of them.
proc
setattr -unset src
opt_expr
opt_merge
wreduce
opt_clean
memory -nomap -nordff
opt_clean

# ---- Gates ----
memory_map
opt_expr
opt_merge
opt_clean -purge
techmap
opt_expr
opt_merge
opt_clean -purge
tee -o build/gate/stat.txt stat -top epm_direct_top
write_verilog -noattr build/gate/epm_direct_top.v
