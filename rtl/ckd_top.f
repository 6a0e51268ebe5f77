ckd_pkg.sv
-F ckd_lib.f
ckd_cmd_positions.sv
ckd_cmd_ptrs_rules.sv
ckd_cmd_ptrs_symbols.sv
ckd_cmd_decode.sv
ckd_cmd_regs.sv
ckd_cmd_ring.sv
ckd_cmd_seq.sv
ckd_cmd.sv
ckd_dma_read.sv
ckd_dma_lanes.sv
ckd_dma_gather.sv
ckd_dma_seq.sv
ckd_dma_ptrs.sv
ckd_dma_pack.sv
ckd_dma_write.sv
ckd_dma.sv
ckd_dmrs_jump_pkg.sv
ckd_dmrs_cinit.sv
ckd_dmrs_gold.sv
ckd_dmrs_jump.sv
ckd_dmrs_seq.sv
ckd_dmrs_ptrs.sv
ckd_dmrs.sv
ckd_ls_despread.sv
ckd_ls_rotate.sv
ckd_ls.sv
ckd_fint_slope.sv
ckd_fint_resid.sv
ckd_fint_rotate.sv
ckd_fint_ramp.sv
ckd_fint_filter.sv
ckd_fint.sv
ckd_tint_cfo.sv
ckd_tint.sv
ckd_cov_resid.sv
ckd_cov_norm.sv
ckd_cov.sv
ckd_wgt_pkg.sv
ckd_wgt_mul.sv
ckd_wgt_cmul_wide.sv
ckd_wgt_shift.sv
ckd_wgt_ctrl.sv
ckd_wgt_seq.sv
ckd_wgt_build.sv
ckd_wgt_ldl_pkg.sv
ckd_wgt_ldl.sv
ckd_wgt_subst.sv
ckd_wgt_mean.sv
ckd_wgt_out.sv
ckd_wgt.sv
ckd_eq_layer.sv
ckd_eq_cpe.sv
ckd_eq_meta.sv
ckd_eq.sv
ckd_tdec_twiddle_pkg.sv
ckd_tdec_pkg.sv
ckd_tdec_bfly.sv
ckd_tdec_twiddle.sv
ckd_tdec_stage.sv
ckd_tdec_point.sv
ckd_tdec_plan.sv
ckd_tdec_reorder.sv
ckd_tdec.sv
ckd_llr_demap.sv
ckd_llr_report.sv
ckd_llr.sv
ckd_top.sv
