rtl/ank_pkg.sv
-f rtl/macros.f
rtl/ank_ram_sp_macro.sv
rtl/ank_ram_sp.sv
rtl/ank_rstore.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
dv/formal/rotate_credit/rotate_credit_sva.sv
dv/formal/rotate_credit/rotate_credit_bind.sv
dv/formal/pilot_own/pilot_admit_sva.sv
dv/formal/pilot_own/pilot_admit_bind.sv
dv/unit/rotate/tb_rotate.sv
dv/unit/rotate_small/tb_rotate_small.sv
