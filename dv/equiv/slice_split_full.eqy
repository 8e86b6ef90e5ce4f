# ist_slice at the full build's default sizes against the slice before its split
# (gold/ is rtl/ of an older commit, gate/ is rtl/). The way RAMs are black boxes, and
# arrays are read as flops so that every register is matched by name. Unit ports, the
# nets of the new units and the nets inside the decoders are hidden, so that only
# registers, FIFO storage and the nets of ist_slice and ist_slice_lookup are matched.
# With every decoder net named, eqy's partitioning had not ended after five minutes.
[gold]
read_slang --ignore-assertions --no-implicit-memories --blackboxed-module ist_ram_sp --top ist_slice gold/ist_cfg_full_pkg.sv gold/ist_pkg.sv gold/ist_slice_pkg.sv gold/ist_ecc_syn.sv gold/ist_ecc_enc.sv gold/ist_ecc_dec.sv gold/ist_ram_sp.sv gold/ist_fifo.sv gold/ist_slice_lookup.sv gold/ist_slice.sv
prep -top ist_slice
rename -hide w:*.*.* w:*.i_* w:*.o_* w:u_fence.* w:u_sweep.* w:u_repair.* %u %u %u %u %u w:*_r w:*.store %u %d

[gate]
read_slang --ignore-assertions --no-implicit-memories --blackboxed-module ist_ram_sp --top ist_slice gate/ist_cfg_full_pkg.sv gate/ist_pkg.sv gate/ist_slice_pkg.sv gate/ist_ecc_syn.sv gate/ist_ecc_enc.sv gate/ist_ecc_dec.sv gate/ist_ram_sp.sv gate/ist_fifo.sv gate/ist_slice_lookup.sv gate/ist_slice_fence.sv gate/ist_slice_sweep.sv gate/ist_slice_repair.sv gate/ist_slice.sv
prep -top ist_slice
delete -port ist_slice/i_slice_id
connect -set i_slice_id 4'b0000
rename -hide w:*.*.* w:*.i_* w:*.o_* w:u_fence.* w:u_sweep.* w:u_repair.* %u %u %u %u %u w:*_r w:*.store %u %d

# Registers that moved into the fence, sweep and repair units keep their names. The
# lookup's swept mask is another name of the slice's sweep_wr_mask, and matching both
# leaves the two as free inputs of one partition.
[match ist_slice]
gold-nomatch u_lookup.swept
gate-nomatch u_lookup.swept
gate-match /u_(fence|sweep|repair)\.(.*_r)/ \2

# The pseudo-LRU bits of every set share one write cone, so they are proved as one
# partition rather than one per bit
[collect ist_slice]
group u_lookup.plru_r

# eqy's sat strategy passes some register faults that are not equivalent, so each
# partition is proved by SymbiYosys
[strategy sby]
use sby
engine smtbmc
depth 5
