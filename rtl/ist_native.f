ist_cfg_native_pkg.sv
ist_pkg.sv
ist_regs_pkg.sv
ist_ecc_syn.sv
ist_ecc_enc.sv
ist_ecc_dec.sv
ist_ram_sp.sv
ist_fifo.sv
ist_rr_arb.sv
ist_plru.sv
ist_core_port.sv
ist_router.sv
ist_slice.sv
ist_walker.sv
ist_walk_cache.sv
ist_mem.sv
ist_pmp.sv
ist_shoot.sv
ist_ras.sv
ist_regs.sv
ist_top.sv
