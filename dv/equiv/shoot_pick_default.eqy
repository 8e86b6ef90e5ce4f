# ist_shoot of the full build against the copy with the mutant applied. Every arm of the
# turn case assigns both picks, so the defaults before the case are never read.
[gold]
read_slang --ignore-assertions --no-implicit-memories --top ist_shoot gold/ist_cfg_full_pkg.sv gold/ist_pkg.sv gold/ist_regs_pkg.sv gold/ist_fifo.sv gold/ist_rr_arb.sv gold/ist_shoot_iommu.sv gold/ist_shoot.sv
prep -top ist_shoot

[gate]
read_slang --ignore-assertions --no-implicit-memories --top ist_shoot gate/ist_cfg_full_pkg.sv gate/ist_pkg.sv gate/ist_regs_pkg.sv gate/ist_fifo.sv gate/ist_rr_arb.sv gate/ist_shoot_iommu.sv gate/ist_shoot.sv
prep -top ist_shoot

# eqy's sat strategy has passed a non-equivalent register pair, so each partition goes to
# SymbiYosys
[strategy sby]
use sby
engine smtbmc
depth 5
