[tasks]
prove
bmc
cover

[options]
timeout 900
prove: mode prove
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 22

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --no-implicit-memories -Wno-undefined-param-override -G NUM_CORES=2 -G NUM_SLICES=2 -G QUEUE_DEPTH=2 --top ist_shoot_packed --top ist_regs ist_cfg_full_pkg.sv ist_pkg.sv ist_regs_pkg.sv ist_fifo.sv ist_rr_arb.sv ist_shoot_iommu.sv ist_shoot.sv ist_regs.sv ist_shoot_packed.sv
read_slang -D FORMAL --no-implicit-memories -Wno-undefined-param-override -G NUM_CORES=2 -G NUM_SLICES=2 -G QUEUE_DEPTH=2 -G IOMMU_QUEUE=2 -G VPN_MASK=38'h2000000100 -G ASID_MASK=16'h8000 -G VMID_MASK=14'h1 ist_cfg_full_pkg.sv ist_pkg.sv ist_regs_pkg.sv ist_shoot_props.sv --top ist_shoot_props
prep -top ist_shoot_props
prove: chformal -remove ist_shoot_props/a_head ist_shoot_props/a_irq ist_shoot_props/a_irq_tracked ist_shoot_props/a_turns
prove: chformal -remove ist_shoot_props/a_iommu_cpl_tracked ist_shoot_props/a_iommu_head ist_shoot_props/a_iommu_turns
bmc: chformal -remove ist_shoot_props/a_completed ist_shoot_props/a_count ist_shoot_props/a_irq_pin ist_shoot_props/a_issued
bmc: chformal -remove ist_shoot_props/a_no_stall ist_shoot_props/a_one_op ist_shoot_props/a_op_kept ist_shoot_props/a_phase_order ist_shoot_props/a_refuse
bmc: chformal -remove ist_shoot_props/a_iommu_held ist_shoot_props/a_iommu_ready ist_shoot_props/a_iommu_cpl_retires ist_shoot_props/a_iommu_no_stall

[files]
../rtl/ist_cfg_full_pkg.sv
../rtl/ist_pkg.sv
../rtl/ist_regs_pkg.sv
../rtl/ist_fifo.sv
../rtl/ist_rr_arb.sv
../rtl/ist_shoot_iommu.sv
../rtl/ist_shoot.sv
../rtl/ist_regs.sv
ist_shoot_packed.sv
ist_shoot_props.sv
