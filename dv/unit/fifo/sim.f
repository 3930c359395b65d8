rtl/common/nzc_ram_2p.sv
rtl/common/nzc_fifo.sv
rtl/sva/nzc_ram_2p_sva.sv
rtl/sva/nzc_fifo_sva.sv
dv/unit/fifo/tb_fifo_lane.sv
dv/unit/fifo/tb_fifo.sv
--top-module tb_fifo
