# ============================================================================
# keep_modules.tcl : laypnr hook that keeps module borders
# ============================================================================

# Runs after the netlist is linked with its hierarchy, before the first step
# that changes it. The setting is stored in the design, so every later stage
# keeps to it. Copies of a module get the same cells, buffers and clock tree,
# and write_verilog writes each module once, so a kept module of the routed
# netlist can be proved once for all its instances.
set_opt_config -share_modules 1
