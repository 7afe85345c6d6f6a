# Read path of bv_mem_if with 8 LROB slots, 4 read IDs, 4 tags and bursts of 1 to 4 beats: AR
# order and IDs, every R beat delivered once and in order with its tag and response, and the
# read progress bound, unbounded
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -G LrobDepth=8 -G MaxReads=4 -G Window=4 -G MaxLen=3 bv_pkg.sv bv_mem_pkg.sv bv_fifo.sv bv_ram_1rw.sv bv_wbuf.sv bv_lrob.sv bv_mem_if.sv bv_fv_memif_read.sv --top bv_fv_memif_read
prep -top bv_fv_memif_read
memory_map
splitcells
splitnets
opt -fast
opt_clean

[files]
bv_axi_typedef.svh ../rtl/pkg/bv_axi_typedef.svh
bv_pkg.sv ../rtl/pkg/bv_pkg.sv
bv_mem_pkg.sv ../rtl/lsu/bv_mem_pkg.sv
bv_fifo.sv ../rtl/common/bv_fifo.sv
bv_ram_1rw.sv ../rtl/common/bv_ram_1rw.sv
bv_wbuf.sv ../rtl/memif/bv_wbuf.sv
bv_lrob.sv ../rtl/memif/bv_lrob.sv
bv_mem_if.sv ../rtl/memif/bv_mem_if.sv
bv_fv_memif_read.sv
