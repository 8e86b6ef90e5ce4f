[tasks]
prove_depth2 prove depth2
prove_depth3 prove depth3
prove_depth4 prove depth4
cover_depth3 cover depth3

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang --ignore-assertions --no-implicit-memories -G WIDTH=4 -G DEPTH=2 --top ist_fifo ist_fifo.sv
depth2: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G WIDTH=4 -G DEPTH=2 ist_fifo_props.sv --top ist_fifo_props
depth3: read_slang --ignore-assertions --no-implicit-memories -G WIDTH=4 -G DEPTH=3 --top ist_fifo ist_fifo.sv
depth3: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G WIDTH=4 -G DEPTH=3 ist_fifo_props.sv --top ist_fifo_props
depth4: read_slang --ignore-assertions --no-implicit-memories -G WIDTH=4 -G DEPTH=4 --top ist_fifo ist_fifo.sv
depth4: read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G WIDTH=4 -G DEPTH=4 ist_fifo_props.sv --top ist_fifo_props
prep -top ist_fifo_props

[files]
../rtl/ist_fifo.sv
ist_fifo_props.sv
