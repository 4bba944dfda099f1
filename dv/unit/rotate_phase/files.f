rtl/ank_pkg.sv
rtl/ank_rotate_phase.sv
dv/unit/rotate_phase/tb_rotate_phase_bench.sv
dv/unit/rotate_phase/tb_rotate_phase.sv
