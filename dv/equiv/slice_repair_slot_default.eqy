# ist_slice_repair at the full build's default sizes, against the copy with the mutant
# applied. The slot arrays are read as flops so that every register is matched by name.
[gold]
read_slang --ignore-assertions --no-implicit-memories --top ist_slice_repair gold/ist_cfg_full_pkg.sv gold/ist_pkg.sv gold/ist_slice_pkg.sv gold/ist_slice_repair.sv
prep -top ist_slice_repair

[gate]
read_slang --ignore-assertions --no-implicit-memories --top ist_slice_repair gate/ist_cfg_full_pkg.sv gate/ist_pkg.sv gate/ist_slice_pkg.sv gate/ist_slice_repair.sv
prep -top ist_slice_repair

# The free slot differs when no slot is free, which only a push could tell. The push and
# its free term are left unmatched too, so that each partition that the slot feeds also
# holds the logic that keeps a push from a full table.
[match ist_slice_repair]
gold-nomatch repair_slot
gate-nomatch repair_slot
gold-nomatch repair_free
gate-nomatch repair_free
gold-nomatch repair_push
gate-nomatch repair_push

# eqy's sat strategy also passed a copy whose valid bits drop every queued repair, so each
# partition goes to SymbiYosys, which fails that copy
[strategy sby]
use sby
engine smtbmc
depth 5
