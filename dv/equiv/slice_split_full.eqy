# ist_slice at the full build's default sizes against the slice before its split
# (gold/ is rtl/ of an older commit, gate/ is rtl/). The way RAMs are black boxes, and
# arrays are read as flops so that every register is matched by name.
[gold]
read_slang --ignore-assertions --no-implicit-memories --blackboxed-module ist_ram_sp --top ist_slice gold/ist_cfg_full_pkg.sv gold/ist_pkg.sv gold/ist_slice_pkg.sv gold/ist_ecc_syn.sv gold/ist_ecc_enc.sv gold/ist_ecc_dec.sv gold/ist_ram_sp.sv gold/ist_fifo.sv gold/ist_slice_lookup.sv gold/ist_slice.sv
prep -top ist_slice

[gate]
read_slang --ignore-assertions --no-implicit-memories --blackboxed-module ist_ram_sp --top ist_slice gate/ist_cfg_full_pkg.sv gate/ist_pkg.sv gate/ist_slice_pkg.sv gate/ist_ecc_syn.sv gate/ist_ecc_enc.sv gate/ist_ecc_dec.sv gate/ist_ram_sp.sv gate/ist_fifo.sv gate/ist_slice_lookup.sv gate/ist_slice_fence.sv gate/ist_slice_sweep.sv gate/ist_slice_repair.sv gate/ist_slice.sv
prep -top ist_slice

# Registers that moved into the fence, sweep and repair units keep their names. Unit
# ports are left out because each one is another name for a net of the slice.
[match ist_slice]
gold-nomatch /.*\.[io]_.*/
gate-nomatch /.*\.[io]_.*/
gate-match /u_(fence|sweep|repair)\.(.*_r)/ \2

[strategy sat]
use sat
depth 5
