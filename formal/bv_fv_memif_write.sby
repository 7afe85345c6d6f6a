# W and AW order, W and AW progress, B taken and passed on once, and the empty flag (bv_mem_if), unbounded
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL bv_pkg.sv bv_mem_pkg.sv bv_fifo.sv bv_ram_1rw.sv bv_wbuf.sv bv_lrob.sv bv_mem_if.sv bv_fv_memif_write.sv --top bv_fv_memif_write
prep -top bv_fv_memif_write

[files]
bv_axi_typedef.svh ../rtl/pkg/bv_axi_typedef.svh
bv_pkg.sv ../rtl/pkg/bv_pkg.sv
bv_mem_pkg.sv ../rtl/lsu/bv_mem_pkg.sv
bv_fifo.sv ../rtl/common/bv_fifo.sv
bv_ram_1rw.sv ../rtl/common/bv_ram_1rw.sv
bv_wbuf.sv ../rtl/memif/bv_wbuf.sv
bv_lrob.sv ../rtl/memif/bv_lrob.sv
bv_mem_if.sv ../rtl/memif/bv_mem_if.sv
bv_fv_memif_write.sv
