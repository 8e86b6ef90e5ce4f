# Slow-corner timing of one synthesized unit, or of the top linked with every unit
set out $::env(OUT_DIR)

# Cell libraries first, so reports are in their picoseconds
foreach lib [lsort [glob $::env(LIB_DIR)/*.lib]] {
  read_liberty $lib
}
set module $::env(MODULE)
if {[info exists ::env(KEEP_UNITS)]} {
  foreach unit $::env(KEEP_UNITS) {
    read_verilog [file dirname $out]/$unit/$unit.v
  }
}
read_verilog $out/$module.v
link_design $module
set_cmd_units -time ps
read_sdc $::env(SDC_FILE)

# Reset is unbuffered before placement, so its fanout would swamp the report. The flow
# buffers it and times it after placement.
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -format full_clock_expanded -digits 1 > $out/timing.txt
report_worst_slack -max -digits 1 > $out/worst_slack.txt
report_tns -digits 1 > $out/tns.txt

# Every endpoint under the slack that we keep before placement
report_checks -path_delay max -slack_max $::env(SLACK_MARGIN_PS) -group_path_count 100000 \
  -endpoint_path_count 1 -format summary -digits 1 > $out/margin.txt

