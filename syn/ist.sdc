# Clock and port delays of every unit and of ist_top, read by make synth and make pnr
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Input delays. The latest input is taken to come straight from a flop of the neighbouring
# unit: its slow-corner clock-to-output (about 65 ps) plus buffering and wire across the
# boundary, which we allow 250 ps. An output that has logic behind its flop arrives later
# than this, so a path through logic on both sides of a boundary is checked only when the
# whole top is timed. The earliest input is a fast-corner clock-to-output with no wire
# (about 30 ps), taken as 20 ps.
set_input_delay -max 250 -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs

# Output delays. The receiving unit gets the same 250 ps for wire and its flop's setup. An
# output must not change before 20 ps after the edge, because every unit takes that as
# its earliest input, so the minimum is -20 ps. The receiving flop's own hold time (14 ps
# at the slow corner, 9 ps at the fast one) is checked inside the receiving unit.
set_output_delay -max 250 -clock clk $data_outputs
set_output_delay -min -20 -clock clk $data_outputs
