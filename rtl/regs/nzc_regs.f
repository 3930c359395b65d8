rtl/regs/nzc_regs_pkg.sv
rtl/regs/nzc_regs_carrier.sv
rtl/regs/nzc_regs.sv
