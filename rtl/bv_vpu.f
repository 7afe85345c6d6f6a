+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/issue/bv_ctrl_pkg.sv
rtl/alu/bv_simd_pkg.sv
rtl/lsu/bv_lsu_pkg.sv
rtl/vrf/bv_seq_pkg.sv
rtl/perm/bv_perm_pkg.sv
rtl/fpu/bv_fma_pkg.sv
rtl/fpu/bv_fred_pkg.sv
rtl/alu/bv_alu.sv
rtl/alu/bv_alu_lane.sv
rtl/alu/bv_fxp_round.sv
rtl/alu/bv_simd_add.sv
rtl/commit/bv_commit.sv
rtl/commit/bv_commit_abort.sv
rtl/commit/bv_commit_csr.sv
rtl/commit/bv_commit_ld_err.sv
rtl/commit/bv_commit_entry.sv
rtl/common/bv_age_arb.sv
rtl/common/bv_fifo.sv
rtl/common/bv_late_sel.sv
rtl/common/bv_ram_1r1w.sv
rtl/common/bv_ram_1rw.sv
rtl/common/bv_rr_arb.sv
rtl/common/bv_rst_sync.sv
rtl/fpu/bv_fdiv_lane.sv
rtl/fpu/bv_fdiv_unit.sv
rtl/fpu/bv_fma_core.sv
rtl/fpu/bv_fma_front.sv
rtl/fpu/bv_fma_lane.sv
rtl/fpu/bv_fma_mul.sv
rtl/fpu/bv_fma_round.sv
rtl/fpu/bv_fma_sum.sv
rtl/fpu/bv_fp_add.sv
rtl/fpu/bv_fp_csa_tree.sv
rtl/fpu/bv_fp_cvt.sv
rtl/fpu/bv_fp_est.sv
rtl/fpu/bv_fp_lzc.sv
rtl/fpu/bv_fp_misc.sv
rtl/fpu/bv_fred_add.sv
rtl/fpu/bv_fred_core.sv
rtl/fpu/bv_fred_widen.sv
rtl/fpu/bv_fpu.sv
rtl/fpu/bv_frec7_table.sv
rtl/fpu/bv_frsqrt7_table.sv
rtl/issue/bv_decode.sv
rtl/issue/bv_decode_cfg.sv
rtl/issue/bv_decode_mem.sv
rtl/issue/bv_decode_opv.sv
rtl/issue/bv_issue.sv
rtl/lsu/bv_lsu_ptq.sv
rtl/lsu/bv_lsu_query.sv
rtl/lsu/bv_lsu.sv
rtl/lsu/bv_lsu_access.sv
rtl/lsu/bv_lsu_ar.sv
rtl/lsu/bv_lsu_bq.sv
rtl/lsu/bv_lsu_eagen.sv
rtl/lsu/bv_lsu_gen_pair.sv
rtl/lsu/bv_lsu_eld.sv
rtl/lsu/bv_lsu_elem.sv
rtl/lsu/bv_lsu_est.sv
rtl/lsu/bv_lsu_ldwb.sv
rtl/lsu/bv_lsu_mask.sv
rtl/lsu/bv_lsu_st_ctrl.sv
rtl/lsu/bv_lsu_store.sv
rtl/lsu/bv_lsu_wb_ctrl.sv
rtl/lsu/bv_lsu_wport.sv
rtl/lsu/bv_lsu_rd_err.sv
rtl/lsu/bv_lsu_xlat.sv
rtl/mask/bv_mask.sv
rtl/mask/bv_mask_dp.sv
rtl/mask/bv_xlane_port.sv
rtl/mask/bv_xlane_intake.sv
rtl/mdu/bv_csa_tree.sv
rtl/mdu/bv_div_lane.sv
rtl/mdu/bv_mdu.sv
rtl/mdu/bv_mul_lane.sv
rtl/memif/bv_lrob.sv
rtl/memif/bv_mem_if.sv
rtl/memif/bv_wbuf.sv
rtl/perm/bv_perm.sv
rtl/perm/bv_perm_step.sv
rtl/perm/bv_perm_fred.sv
rtl/perm/bv_perm_gather.sv
rtl/perm/bv_perm_red.sv
rtl/perm/bv_perm_setup.sv
rtl/perm/bv_perm_slide.sv
rtl/sb/bv_sb_check.sv
rtl/sb/bv_scoreboard.sv
rtl/vrf/bv_lane.sv
rtl/vrf/bv_opnd_buf.sv
rtl/vrf/bv_seq.sv
rtl/vrf/bv_seq_back.sv
rtl/vrf/bv_seq_front.sv
rtl/vrf/bv_uop_queue.sv
rtl/vrf/bv_vrf_rdq.sv
rtl/vrf/bv_vrf_rdarb.sv
rtl/vrf/bv_vrf_rdxbar.sv
rtl/vrf/bv_vrf_wslot.sv
rtl/vrf/bv_vrf.sv
rtl/vrf/bv_wr_full.sv
rtl/bv_vpu.sv
rtl/bv_vpu_reduced.sv
