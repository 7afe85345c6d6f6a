+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/issue/bv_ctrl_pkg.sv
rtl/fpu/bv_fred_pkg.sv
rtl/common/bv_fifo.sv
rtl/issue/bv_decode_opv.sv
rtl/issue/bv_decode_cfg.sv
rtl/issue/bv_decode_mem.sv
rtl/issue/bv_decode.sv
rtl/issue/bv_issue.sv
rtl/commit/bv_commit_abort.sv
rtl/commit/bv_commit_csr.sv
rtl/commit/bv_commit_ld_err.sv
rtl/commit/bv_commit_entry.sv
rtl/commit/bv_commit.sv
dv/unit/ctrl/bv_ctrl_ref_pkg.sv
dv/unit/ctrl/bv_ctrl_env.sv
dv/unit/ctrl/tb_ctrl.sv
