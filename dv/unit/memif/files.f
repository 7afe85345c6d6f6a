dv/unit/memif/waiver.vlt
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/common/bv_fifo.sv
rtl/common/bv_ram_1rw.sv
rtl/memif/bv_wbuf.sv
rtl/memif/bv_lrob.sv
rtl/memif/bv_mem_if.sv
dv/unit/memif/tb_memif.sv
