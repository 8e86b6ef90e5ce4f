[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --no-implicit-memories -G NUM_WALKERS=4 -G AMO_SLOTS=2 --top ist_mem ist_cfg_full_pkg.sv ist_pkg.sv ist_fifo.sv ist_mem.sv
read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G NUM_WALKERS=4 -G AMO_SLOTS=2 -G MAX_OPEN=3 -G DATA_MASK=64'h8000000000000001 -G ADDR_MASK=56'h80000000000008 ist_cfg_full_pkg.sv ist_pkg.sv ist_mem_props.sv --top ist_mem_props
prep -top ist_mem_props

[files]
../rtl/ist_cfg_full_pkg.sv
../rtl/ist_pkg.sv
../rtl/ist_fifo.sv
../rtl/ist_mem.sv
ist_mem_props.sv
