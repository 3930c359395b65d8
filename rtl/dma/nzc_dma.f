rtl/dma/nzc_dma_pkg.sv
rtl/dma/nzc_dma_order.sv
rtl/dma/nzc_dma_alloc.sv
rtl/dma/nzc_dma_axi.sv
rtl/dma/nzc_dma_track.sv
rtl/dma/nzc_dma.sv
