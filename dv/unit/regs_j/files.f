+define+REGS_BUILD_J
rtl/ank_pkg.sv
rtl/ank_regs.sv
dv/unit/regs/tb_regs.sv
