# ist_shoot at two cores, two slices and queues of two, against the copy with the mutant
# applied. The whole engine at its default sizes took eqy past half an hour. The pick
# logic is the same at every size, because no parameter reaches it.
[gold]
read_slang --ignore-assertions --no-implicit-memories -G NUM_CORES=2 -G NUM_SLICES=2 -G QUEUE_DEPTH=2 -G IOMMU_QUEUE=2 --top ist_shoot gold/ist_cfg_full_pkg.sv gold/ist_pkg.sv gold/ist_regs_pkg.sv gold/ist_fifo.sv gold/ist_rr_arb.sv gold/ist_shoot_iommu.sv gold/ist_shoot.sv
prep -top ist_shoot

[gate]
read_slang --ignore-assertions --no-implicit-memories -G NUM_CORES=2 -G NUM_SLICES=2 -G QUEUE_DEPTH=2 -G IOMMU_QUEUE=2 --top ist_shoot gate/ist_cfg_full_pkg.sv gate/ist_pkg.sv gate/ist_regs_pkg.sv gate/ist_fifo.sv gate/ist_rr_arb.sv gate/ist_shoot_iommu.sv gate/ist_shoot.sv
prep -top ist_shoot

# eqy's sat strategy passed a non-equivalent register fault in another unit, so each
# partition goes to SymbiYosys
[strategy sby]
use sby
engine smtbmc
depth 5

# One partition for the whole unit: proved one by one, its 2,268 partitions spent most of
# their 20 minutes starting SymbiYosys, and the single proof takes about 8
[partition *]
merge *
