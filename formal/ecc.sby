[tasks]
prove_w94 w94
prove_w111 w111
prove_w112 w112
prove_w145 w145
prove_w146 w146
prove_w147 w147

[options]
timeout 900
mode prove

[engines]
abc collapse; strash; pdr

[script]
w94: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=94 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w94: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=94 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
w111: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=111 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w111: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=111 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
w112: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=112 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w112: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=112 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
w145: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=145 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w145: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=145 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
w146: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=146 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w146: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=146 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
w147: read_slang --ignore-assertions --no-implicit-memories -G DATA_W=147 --top ist_ecc_enc --top ist_ecc_dec ist_pkg.sv ist_ecc_syn.sv ist_ecc_enc.sv ist_ecc_dec.sv
w147: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G DATA_W=147 ist_pkg.sv ist_ecc_props.sv --top ist_ecc_props
prep -top ist_ecc_props

[files]
../rtl/ist_pkg.sv
../rtl/ist_ecc_syn.sv
../rtl/ist_ecc_enc.sv
../rtl/ist_ecc_dec.sv
ist_ecc_props.sv
