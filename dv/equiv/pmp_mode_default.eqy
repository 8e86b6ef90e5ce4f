# ist_pmp at the native build's default sizes, against the copy with the mutant applied
[gold]
read_slang --ignore-assertions --top ist_pmp gold/ist_cfg_native_pkg.sv gold/ist_pkg.sv gold/ist_pmp.sv
prep -top ist_pmp

[gate]
read_slang --ignore-assertions --top ist_pmp gate/ist_cfg_native_pkg.sv gate/ist_pkg.sv gate/ist_pmp.sv
prep -top ist_pmp

# eqy's sat strategy passed a non-equivalent register fault in another unit, so each
# partition goes to SymbiYosys
[strategy sby]
use sby
engine smtbmc
depth 5
