rtl/common/nzc_ram_1p.sv
rtl/common/nzc_ram_2p.sv
rtl/sva/nzc_ram_1p_sva.sv
rtl/sva/nzc_ram_2p_sva.sv
dv/unit/ram/tb_ram_1p_lane.sv
dv/unit/ram/tb_ram_2p_lane.sv
dv/unit/ram/tb_ram.sv
--top-module tb_ram
