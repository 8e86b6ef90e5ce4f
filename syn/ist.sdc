# Clock and port delays of every unit and of ist_top, read by make synth and make pnr
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port delays are taken from the clock at one of our own flops. The neighbouring units sit
# on the same balanced clock tree, so their flops see about the same insertion delay, and a
# delay measured from the clock at the port would look like a hold violation once the tree
# is built. Before clock-tree synthesis that clock is ideal, and a unit without flops takes
# the clock at its port.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
set reference_args {}
if {$reference_pin ne ""} {
  set reference_args [list -reference_pin $reference_pin]
}

# Input delays. The latest input comes straight from a flop of the neighbouring unit: its
# slow-corner clock-to-output (about 65 ps) plus buffering and wire across the boundary,
# which we allow 250 ps. An output with logic behind its flop arrives later, so a path
# through logic on both sides of a boundary is checked only when the whole top is timed.
# The earliest input is a fast-corner clock-to-output with no wire (about 30 ps), taken
# as 20 ps.
set_input_delay -max 250 -clock clk {*}$reference_args $data_inputs
set_input_delay -min 20 -clock clk {*}$reference_args $data_inputs

# Output delays. The receiving unit gets the same 250 ps for wire and its flop's setup. An
# output must not change before 20 ps after the edge, because every unit takes that as
# its earliest input, so the minimum is -20 ps. The receiving flop's own hold time (14 ps
# at the slow corner, 9 ps at the fast one) is checked inside the receiving unit.
set_output_delay -max 250 -clock clk {*}$reference_args $data_outputs
set_output_delay -min -20 -clock clk {*}$reference_args $data_outputs
