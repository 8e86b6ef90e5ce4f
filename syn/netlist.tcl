# Yosys synthesis of ist_top onto ASAP7 cells for the netlist tests
yosys -import
set out $::env(OUT_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cells, simple cells first because ABC crashes otherwise (see synth.tcl)
set cell_args {}
foreach kind {SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib OA_RVT_SS_nldm_211120.lib.gz
              INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_args -liberty $lib_dir/asap7sc7p5t_$kind
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}
foreach {flag lib} $cell_args {
  read_liberty -lib -overwrite $lib
}

# The RAM wrapper stays a black box and is simulated with its behavioral model, as a
# macro would be
read_slang --ignore-assertions --top ist_top --blackboxed-module ist_ram_sp \
  {*}[split [string trim $::env(SOURCES)]]
hierarchy -check -top ist_top

synth -top ist_top -flatten -run :fine
synth -top ist_top -noabc -run fine:
chformal -remove
delete t:\$print
opt_clean -purge

dfflibmap {*}$cell_args {*}$dont_use_args
opt
setundef -zero
abc {*}$cell_args {*}$dont_use_args -D 2500
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/stat.txt stat {*}$cell_args
check -assert -mapped
yosys rename ist_top ist_top_gate
write_verilog -noattr -noexpr -nohex -nodec $out/ist_top_gate.v
