[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --no-implicit-memories -G NUM_SLICES=2 -G MISSQ_ENTRIES=4 -G CTX_ENTRIES=2 -G SLOTS=0 --top ist_core_port_missq ist_cfg_full_pkg.sv ist_pkg.sv ist_core_port_missq.sv
read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G NUM_SLICES=2 -G MISSQ_ENTRIES=4 -G CTX_ENTRIES=2 ist_cfg_full_pkg.sv ist_pkg.sv ist_core_port_missq_props.sv --top ist_core_port_missq_props
prep -top ist_core_port_missq_props

[files]
../rtl/ist_cfg_full_pkg.sv
../rtl/ist_pkg.sv
../rtl/ist_core_port_missq.sv
ist_core_port_missq_props.sv
