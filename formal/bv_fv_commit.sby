# No architectural write happens at or past a faulting vstart (bv_commit), unbounded
[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL bv_pkg.sv bv_mem_pkg.sv bv_ctrl_pkg.sv bv_commit.sv bv_commit_abort.sv bv_commit_csr.sv bv_commit_ld_err.sv bv_commit_entry.sv bv_fv_commit.sv --top bv_fv_commit
prep -top bv_fv_commit

[files]
bv_axi_typedef.svh ../rtl/pkg/bv_axi_typedef.svh
bv_pkg.sv ../rtl/pkg/bv_pkg.sv
bv_mem_pkg.sv ../rtl/lsu/bv_mem_pkg.sv
bv_ctrl_pkg.sv ../rtl/issue/bv_ctrl_pkg.sv
bv_commit.sv ../rtl/commit/bv_commit.sv
bv_commit_abort.sv ../rtl/commit/bv_commit_abort.sv
bv_commit_csr.sv ../rtl/commit/bv_commit_csr.sv
bv_commit_ld_err.sv ../rtl/commit/bv_commit_ld_err.sv
bv_commit_entry.sv ../rtl/commit/bv_commit_entry.sv
bv_fv_commit.sv
