rtl/pkg/knp_pkg.sv
rtl/pkg/knp_uop_pkg.sv
rtl/bpu/knp_btb_pkg.sv
rtl/bpu/knp_perc_pkg.sv
rtl/bpu/knp_ind_pkg.sv
rtl/bpu/knp_bpu_pkg.sv
rtl/align/knp_align_pkg.sv
rtl/lib/knp_ram_sp.sv
rtl/lib/knp_rf_1r1w.sv
rtl/lib/knp_fifo.sv
rtl/lib/knp_train_force.sv
rtl/bpu/knp_btb_l0.sv
rtl/bpu/knp_btb_l1.sv
rtl/bpu/knp_btb_train.sv
rtl/bpu/knp_btb.sv
rtl/bpu/knp_perc.sv
rtl/bpu/knp_ind_table.sv
rtl/bpu/knp_ras.sv
rtl/bpu/knp_ind.sv
rtl/bpu/knp_bpu_s2.sv
rtl/bpu/knp_bpu_repair.sv
rtl/bpu/knp_bpu.sv
rtl/bpu/knp_ftq_meta.sv
rtl/bpu/knp_ftq_hist.sv
rtl/bpu/knp_ftq_ckpt.sv
rtl/bpu/knp_ftq_start.sv
rtl/bpu/knp_ftq_redirect.sv
rtl/bpu/knp_ftq_override.sv
rtl/bpu/knp_ftq_commit.sv
rtl/bpu/knp_ftq_state.sv
rtl/bpu/knp_ftq_ptr.sv
rtl/bpu/knp_ftq.sv
rtl/icache/knp_icache_pkg.sv
rtl/icache/knp_pmp.sv
rtl/icache/knp_itlb.sv
rtl/icache/knp_icache_data.sv
rtl/icache/knp_icache_mshr.sv
rtl/icache/knp_icache_pf.sv
rtl/icache/knp_icache_queue.sv
rtl/icache/knp_icache_assembly.sv
rtl/icache/knp_icache.sv
rtl/align/knp_align_scan.sv
rtl/align/knp_align.sv
rtl/dec/knp_dec_rvc.sv
rtl/dec/knp_dec_inst.sv
rtl/dec/knp_dec.sv
rtl/pkg/knp_uc_pkg.sv
rtl/uc/knp_uc_array.sv
rtl/uc/knp_uc_state.sv
rtl/uc/knp_uc_lookup.sv
rtl/uc/knp_uc_compact.sv
rtl/uc/knp_uc_build.sv
rtl/uc/knp_uc.sv
rtl/uq/knp_uq.sv
rtl/regs/knp_regs.sv
rtl/top/knp_ifu.sv
