# Simulation view of the ist_top netlist for Verilator
yosys -import
set out $::env(OUT_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Every cell becomes the Liberty function that synthesis mapped to. On the vendor's cell
# models Verilator takes 1.7 times the memory and over twice as long, and the
# top-level testbench stops on its own handshake assertion.
foreach kind {SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib OA_RVT_SS_nldm_211120.lib.gz
              INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz} {
  read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_$kind
}

# The RAM wrapper stays an instance of its behavioral model
read_verilog -sv -lib $::env(RAM_MODEL)
read_verilog $out/ist_top_gate.v
hierarchy -check -top ist_top_gate

flatten
opt_clean -purge
check -assert
write_verilog -noattr $out/ist_top_sim.v
