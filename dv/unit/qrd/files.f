rtl/ank_pkg.sv
rtl/ank_qrd_delay.sv
rtl/ank_cordic_vec.sv
rtl/ank_cordic_rot.sv
rtl/ank_qrd_pass.sv
rtl/ank_qrd_chain.sv
rtl/ank_qrd_square.sv
rtl/ank_qrd_stage.sv
rtl/ank_qrd_last.sv
rtl/ank_lg4.sv
rtl/ank_qrd_kcode.sv
rtl/ank_qrd_kcut.sv
rtl/ank_qrd.sv
dv/unit/qrd/tb_qrd.sv
