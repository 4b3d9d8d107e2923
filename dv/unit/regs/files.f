rtl/flm_pkg.sv
rtl/flm_regs.sv
dv/unit/regs/regs_header.cpp
dv/unit/regs/tb_regs.sv
