# ============================================================================
# synth.tcl : Yosys synthesis onto ASAP7 standard cells
# ============================================================================

yosys -import

set top       $::env(TOP)
set file_list $::env(FILE_LIST)
set out       $::env(SYN_OUT)
set period    $::env(CLOCK_PERIOD)
set std_libs  $::env(STD_LIBS)
set dff_lib   $::env(DFF_LIB)
set macro_lib $::env(MACRO_LIBS)

# Cells kept out of mapping
# Fractional drive strengths crowd the rows, and scan and clock-gate cells are
# left to later steps.
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------

# Cell views, so that the mapped netlist can be checked for undriven nets
foreach lib [concat $std_libs $macro_lib] {
  read_liberty -lib $lib
}

read_slang -D SYNTHESIS -D BNG_RAM_MACRO --keep-hierarchy --ignore-assertions \
  --blackboxed-module fakeram7_2048x39 -f $file_list syn/bng_ram_macro_2048x48.sv --top $top
setattr -unset init
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------

# Hierarchy is kept so that cells can be counted per unit
synth -top $top -noabc
chformal -remove
delete t:\$print
opt -purge

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------

dfflibmap -liberty $dff_lib {*}$dont_use
opt

setundef -zero

# Delay-driven mapping with buffering and sizing
# Module ports are seen as driven by a two-times buffer and as loaded by four
# buffer inputs, so high fanout inside every unit is buffered here. One
# restructuring round only, and sizing stops at the clock period or after a
# few minutes per module, so the two cores map in about half an hour.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

set abc_script "+&get -n;&st;&dch;&nf;&put;buffer -c;topo;stime -c;upsize -D $period -T 120 -c;dnsize -D $period -T 60 -c"

set abc_libs {}
foreach lib $std_libs {
  lappend abc_libs -liberty $lib
}
abc -D $period -constr $out/abc.constr -script $abc_script {*}$abc_libs {*}$dont_use

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------

set stat_libs {}
foreach lib [concat $std_libs $macro_lib] {
  lappend stat_libs -liberty $lib
}
tee -q -o $out/check.rpt check -assert -mapped
tee -q -o $out/cells.rpt stat -top $top {*}$stat_libs

# Cells of every instance, excluding its submodules. slang names each
# elaborated module after the instance path.
set rows {}
set total_cells 0
set total_area 0.0
foreach module [tee -q -s result.string select -list-mod =* =A:blackbox %d] {
  set text [tee -q -s result.string stat -json {*}$stat_libs =$module]
  if {![regexp {"num_cells":\s+(\d+)} $text -> cells]} {
    error "no cell count for $module"
  }

  # A module of submodules only has no area of its own
  if {![regexp {"area":\s+([\d.]+)} $text -> area]} {
    set area 0.0
  }
  set instance [regsub -all {gen_[a-z_]+\.} [regsub {^[^$]*\$} $module {}] {}]
  lappend rows [list $instance $cells $area]
  incr total_cells $cells
  set total_area [expr {$total_area + $area}]
}

set units [open $out/units.rpt w]
puts $units [format "%-56s %9s %11s" instance cells "area (um2)"]
foreach row [lsort -index 0 $rows] {
  puts $units [format "%-56s %9d %11.1f" {*}$row]
}
puts $units [format "%-56s %9d %11.1f" total $total_cells $total_area]
close $units

write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
