+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/issue/bv_ctrl_pkg.sv
rtl/common/bv_fifo.sv
rtl/common/bv_ram_1rw.sv
rtl/memif/bv_lrob.sv
rtl/memif/bv_mem_if.sv
rtl/memif/bv_wbuf.sv
rtl/sb/bv_scoreboard.sv
rtl/commit/bv_commit.sv
rtl/commit/bv_commit_abort.sv
rtl/commit/bv_commit_csr.sv
rtl/commit/bv_commit_ld_err.sv
rtl/commit/bv_commit_entry.sv
formal/bv_fv_sb.sv
formal/bv_fv_commit.sv
formal/bv_fv_memif_write.sv
formal/bv_fv_memif_read.sv
formal/bv_fv_memif_read_bound.sv
formal/bv_fv_tb.sv
