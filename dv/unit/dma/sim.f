rtl/nzc_pkg.sv
rtl/common/nzc_fifo.sv
rtl/common/nzc_ram_2p.sv
rtl/sva/nzc_fifo_sva.sv
rtl/sva/nzc_ram_2p_sva.sv
-f rtl/dma/nzc_dma.f
rtl/sva/nzc_dma_ring_sva.sv
rtl/sva/nzc_dma_order_sva.sv
rtl/sva/nzc_dma_sva.sv
dv/unit/dma/tb_dma.sv
--top-module tb_dma
