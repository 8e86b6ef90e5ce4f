# Slow-corner timing of one synthesized unit
set top $::env(UNIT)
set out $::env(OUT_DIR)
set clock_ps $::env(CLOCK_PS)

# Cell libraries first, so reports are in their picoseconds
foreach lib [lsort [glob $::env(LIB_DIR)/*.lib]] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
set_cmd_units -time ps

create_clock -name clk -period $clock_ps [get_ports i_clk]

# Ports are given the whole cycle, so a path that crosses into the next unit at the
# top level is only half checked here
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]

# Reset is unbuffered before placement, so its fanout would swamp the report
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -format full_clock_expanded -digits 1 > $out/timing.txt
report_worst_slack -max -digits 1 > $out/worst_slack.txt
report_tns -digits 1 > $out/tns.txt
