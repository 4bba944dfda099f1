rtl/ank_pkg.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
dv/unit/rotate_pilot/tb_rotate_pilot.sv
