-F ../../../rtl/common/files.f
../../../rtl/core/lhs_dma_pkg.sv
../../../rtl/core/lhs_dma_stream.sv
../../../rtl/core/lhs_dma_rd.sv
../../../rtl/core/lhs_dma_buf.sv
../../../rtl/core/lhs_dma_wr.sv
../../../rtl/core/lhs_dma.sv
../../common/axi_mem/axi_mem_pkg.sv
../../common/axi_mem/axi_mem.sv
+incdir+.
tb_lhs_dma.sv
