rtl/ank_pkg.sv
rtl/ank_regs.sv
dv/unit/regs_eight/tb_regs_eight.sv
