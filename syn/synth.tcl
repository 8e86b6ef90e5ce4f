# Yosys synthesis of one unit, or of the top around its units, onto ASAP7 cells
yosys -import
set top $::env(UNIT)
set out $::env(OUT_DIR)
set lib_dir $::env(LIB_DIR)
set clock_ps $::env(CLOCK_PS)

# ABC crashes in its timing commands when the merged library does not begin with the
# simple cells, so we fix the order rather than take the directory's
set cell_libs [lsort -decreasing [glob $lib_dir/asap7sc7p5t_*.lib]]
set macro_libs [glob $lib_dir/fakeram*.lib]
set cell_args {}
foreach lib $cell_libs {
  lappend cell_args -liberty $lib
}
set stat_args $cell_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# Cells and macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib -overwrite $lib
}
set sources [split [string trim $::env(SOURCES)]]
set params [expr {[info exists ::env(SYN_PARAMS)] ? $::env(SYN_PARAMS) : ""}]
set units [expr {[info exists ::env(KEEP_UNITS)] ? $::env(KEEP_UNITS) : ""}]
# A black box module (the RAM wrapper of the reduced-size top, whose depth no macro has)
# loses its parameters, which OpenSTA cannot read on an instance
set blackbox [expr {[info exists ::env(BLACKBOX)] ? $::env(BLACKBOX) : ""}]
if {$units eq "" && $blackbox ne ""} {
  read_slang --ignore-assertions --top $top --blackboxed-module $blackbox {*}$params {*}$sources
  hierarchy -check -top $top
  setparam -unset WIDTH -unset DEPTH -unset ADDR_W t:$blackbox
} elseif {$units eq ""} {
  read_slang --ignore-assertions --top $top {*}$params {*}$sources
  hierarchy -check -top $top
} else {
  # Only the top's own logic is mapped here. read_slang makes a module for every instance
  # of a kept unit, and all of them map to one black box named after the unit, whose own
  # netlist the timing links.
  read_slang --ignore-assertions --keep-hierarchy --top $top {*}$params {*}$sources
  hierarchy -check -top $top
  foreach unit $units {
    tee -q -o $out/modules.txt select -list-mod "$unit\$*"
    set list [open $out/modules.txt]
    set modules [split [string trim [read $list]] "\n"]
    close $list
    yosys rename [lindex $modules 0] $unit
    foreach module $modules {
      chtype -map $module $unit
    }
    blackbox $unit
  }
  hierarchy -check -top $top
}

synth -top $top -flatten -run :fine
synth -top $top -noabc -run fine:
chformal -remove
delete t:\$print
yosys rename -wire
opt -purge

dfflibmap {*}$cell_args {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# Yosys's own delay script, because the flow's speed script had not finished the port
# after twenty minutes. Note that yosys-abc can segfault on the largest units: it did
# on the port with its earlier L1 check, and on the present port when mapped for area.
#
# The delay target is the clock less the latest input delay and the slack that we keep
# before placement, because ABC times from the port as if the input arrived at the edge,
# and with the whole clock as its target it trades a prefix tree of a priority pick back
# for a chain as long as the vector, which meets the clock but not the margin.
set abc_target [expr {$clock_ps - $::env(INPUT_DELAY_PS) - $::env(SLACK_MARGIN_PS)}]
abc {*}$cell_args {*}$dont_use_args -constr $out/abc.constr -D $abc_target

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/check.txt check
tee -o $out/stat.txt stat -top $top {*}$stat_args
tee -q -o $out/stat.json stat -json -top $top {*}$stat_args
check -assert -mapped
if {$::env(MODULE) ne $top} {
  yosys rename $top $::env(MODULE)
}
write_verilog -noattr -noexpr -nohex -nodec $out/$::env(MODULE).v
