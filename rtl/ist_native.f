ist_cfg_native_pkg.sv
ist_pkg.sv
ist_regs_pkg.sv
ist_slice_pkg.sv
ist_walker_pkg.sv
ist_ecc_syn.sv
ist_ecc_enc.sv
ist_ecc_dec.sv
ist_ram_sp.sv
ist_fifo.sv
ist_rr_arb.sv
ist_plru.sv
ist_core_port_l1.sv
ist_core_port_missq.sv
ist_core_port.sv
ist_router_alloc.sv
ist_router_giant.sv
ist_router_xbar.sv
ist_router.sv
ist_slice_lookup.sv
ist_slice_fence.sv
ist_slice_sweep.sv
ist_slice_repair.sv
ist_slice.sv
ist_walker_pte.sv
ist_walker_next.sv
ist_walker_req.sv
ist_walker_step.sv
ist_walker.sv
ist_walk_cache_g.sv
ist_walk_cache_gpa.sv
ist_walk_cache.sv
ist_mem.sv
ist_pmp.sv
ist_shoot_iommu.sv
ist_shoot.sv
ist_ras.sv
ist_regs.sv
ist_top.sv
