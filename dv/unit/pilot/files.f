rtl/ank_pkg.sv
rtl/ank_pilot_cos.sv
rtl/ank_pilot_acc.sv
rtl/ank_pilot_cordic.sv
rtl/ank_pilot_table.sv
rtl/ank_pilot.sv
dv/unit/pilot/tb_pilot.sv
