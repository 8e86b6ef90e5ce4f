# Clock and port delays of every unit and of ist_top, read by make synth and make pnr
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Input delays. The latest input comes from a flop of the neighbouring unit: its slow-corner
# clock-to-output (about 60 ps) plus buffering and wire across the unit boundary, which we
# allow 250 ps. The earliest is a fast-corner clock-to-output with no wire (20 ps).
set_input_delay -max 250 -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs

# Output delays. The receiving unit gets the same 250 ps for wire and its flop's setup. The
# minimum of 0 ps holds each output until the clock edge, which covers the hold time of a
# receiving ASAP7 flop (below 10 ps at every corner) when the clock arrives at both units
# together.
set_output_delay -max 250 -clock clk $data_outputs
set_output_delay -min 0 -clock clk $data_outputs
