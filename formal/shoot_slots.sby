[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 10

[engines]
smtbmc boolector

[script]
read_slang --ignore-assertions --no-implicit-memories -G NUM_PORTS=2 -G NUM_SLICES=2 --top ist_shoot_slots ist_cfg_full_pkg.sv ist_pkg.sv ist_rr_arb.sv ist_shoot_slots.sv
read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G NUM_PORTS=2 -G NUM_SLICES=2 ist_cfg_full_pkg.sv ist_pkg.sv ist_shoot_slots_props.sv --top ist_shoot_slots_props
prep -top ist_shoot_slots_props

[files]
../rtl/ist_cfg_full_pkg.sv
../rtl/ist_pkg.sv
../rtl/ist_rr_arb.sv
../rtl/ist_shoot_slots.sv
ist_shoot_slots_props.sv
