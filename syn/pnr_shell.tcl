# ============================================================================
# pnr_shell.tcl : parent logic with its sub-units as ports
# ============================================================================

# Sourced by the flow's canonicalize step after hierarchy -check
set design $::env(DESIGN_NAME)

# Sub-unit instances
# Each black box must be instantiated by the parent itself, because expose
# reaches only the cells of the module it is given.
set instances {}
foreach module $::env(SYNTH_BLACKBOXES) {
  select -assert-min 1 $design/t:$module
  lappend instances $design/t:$module
}

# Sub-unit pins to parent ports
expose -evert {*}$instances

foreach module $::env(SYNTH_BLACKBOXES) {
  select -assert-none */t:$module
}

# Ports of the parent's own cells
# A net that reaches no cell of the parent runs between sub-units, or between
# a sub-unit and a port, and belongs to the layouts of the sub-units. Its ports
# are dropped, and a net that fans out to several sub-units keeps one port, so
# the die is not sized for pins that carry no logic of its own.
yosys proc
opt_clean
select -assert-min 1 $design/c:*

set netlist $::env(RESULTS_DIR)/1_1_yosys_shell.json
set ports $::env(RESULTS_DIR)/1_1_yosys_shell_ports.ys
write_json $netlist
exec $::env(BNG_ROOT)/syn/pnr_shell_ports $netlist $design > $ports
script $ports
opt_clean

# The clock stays a port of the parent, to which the SDC refers even when no
# cell of the shell is clocked
select -assert-count 1 $design/i:clk_i
select -assert-none $design/x:*.clk_i
