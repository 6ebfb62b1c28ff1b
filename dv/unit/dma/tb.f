-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/dma/dma.f
dv/unit/dma/tb_dma_pkg.sv
dv/unit/dma/tb_dma_axi_mem.sv
dv/unit/dma/tb_dma.sv
