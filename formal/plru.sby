[tasks]
prove_n3 prove n3
prove_n4 prove n4
prove_n6 prove n6
prove_n16 prove n16
bmc_n48 bmc n48
cover_n6 cover n6

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 20
bmc: mode bmc
bmc: depth 18

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
n3: read_slang --ignore-assertions --no-implicit-memories -G N=3 --top ist_plru ist_plru.sv
n3: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=3 ist_plru_props.sv --top ist_plru_props
n4: read_slang --ignore-assertions --no-implicit-memories -G N=4 --top ist_plru ist_plru.sv
n4: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=4 ist_plru_props.sv --top ist_plru_props
n6: read_slang --ignore-assertions --no-implicit-memories -G N=6 --top ist_plru ist_plru.sv
n6: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=6 ist_plru_props.sv --top ist_plru_props
n16: read_slang --ignore-assertions --no-implicit-memories -G N=16 --top ist_plru ist_plru.sv
n16: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=16 ist_plru_props.sv --top ist_plru_props
n48: read_slang --ignore-assertions --no-implicit-memories -G N=48 --top ist_plru ist_plru.sv
n48: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=48 ist_plru_props.sv --top ist_plru_props
prep -top ist_plru_props

[files]
../rtl/ist_plru.sv
ist_plru_props.sv
