dv/unit/memif/waiver.vlt
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/lsu/bv_lsu_pkg.sv
rtl/common/bv_fifo.sv
rtl/common/bv_age_arb.sv
rtl/common/bv_late_sel.sv
rtl/common/bv_ram_1rw.sv
rtl/lsu/bv_lsu_mask.sv
rtl/lsu/bv_lsu_xlat.sv
rtl/lsu/bv_lsu_ar.sv
rtl/lsu/bv_lsu_ldwb.sv
rtl/lsu/bv_lsu_store.sv
rtl/lsu/bv_lsu_bq.sv
rtl/lsu/bv_lsu_eagen.sv
rtl/lsu/bv_lsu_gen_pair.sv
rtl/lsu/bv_lsu_eld.sv
rtl/lsu/bv_lsu_elem.sv
rtl/lsu/bv_lsu_est.sv
rtl/lsu/bv_lsu_ptq.sv
rtl/lsu/bv_lsu_access.sv
rtl/lsu/bv_lsu_wb_ctrl.sv
rtl/lsu/bv_lsu_wport.sv
rtl/lsu/bv_lsu_rd_err.sv
rtl/lsu/bv_lsu_st_ctrl.sv
rtl/lsu/bv_lsu_query.sv
rtl/lsu/bv_lsu.sv
rtl/memif/bv_wbuf.sv
rtl/memif/bv_lrob.sv
rtl/memif/bv_mem_if.sv
dv/unit/lsu/tb_lsu.sv
dv/unit/lsu_stream/tb_lsu_stream.sv
+define+BV_TB_STREAM_ONLY
