+define+GATE_LEVEL
rtl/ank_pkg.sv
-f rtl/macros.f
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_axis_rules.sv
dv/tb/tb_top.sv
