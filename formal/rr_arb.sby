[tasks]
prove_n3 prove n3
prove_n8 prove n8
prove_n16 prove n16
cover_n8 cover n8

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n3: read_slang --ignore-assertions --no-implicit-memories -G N=3 --top ist_rr_arb ist_rr_arb.sv
n3: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=3 ist_rr_arb_props.sv --top ist_rr_arb_props
n8: read_slang --ignore-assertions --no-implicit-memories -G N=8 --top ist_rr_arb ist_rr_arb.sv
n8: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=8 ist_rr_arb_props.sv --top ist_rr_arb_props
n16: read_slang --ignore-assertions --no-implicit-memories -G N=16 --top ist_rr_arb ist_rr_arb.sv
n16: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G N=16 ist_rr_arb_props.sv --top ist_rr_arb_props
prep -top ist_rr_arb_props

[files]
../rtl/ist_rr_arb.sv
ist_rr_arb_props.sv
