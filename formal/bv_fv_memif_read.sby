# Read IDs and AR order, and every R beat reaching the LSU once, in order, with its tag and
# within its bound (bv_mem_if), bounded at depth 10
[options]
mode bmc
depth 10
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D FV_MEMIF_READ bv_pkg.sv bv_mem_pkg.sv bv_fifo.sv bv_ram_1rw.sv bv_wbuf.sv bv_lrob.sv bv_mem_if.sv bv_fv_memif.sv --top bv_fv_memif
prep -top bv_fv_memif

[files]
bv_axi_typedef.svh ../rtl/pkg/bv_axi_typedef.svh
bv_pkg.sv ../rtl/pkg/bv_pkg.sv
bv_mem_pkg.sv ../rtl/lsu/bv_mem_pkg.sv
bv_fifo.sv ../rtl/common/bv_fifo.sv
bv_ram_1rw.sv ../rtl/common/bv_ram_1rw.sv
bv_wbuf.sv ../rtl/memif/bv_wbuf.sv
bv_lrob.sv ../rtl/memif/bv_lrob.sv
bv_mem_if.sv ../rtl/memif/bv_mem_if.sv
bv_fv_memif.sv
