rtl/ank_pkg.sv
-f rtl/macros.f
rtl/ank_ram_sp_macro.sv
rtl/ank_ram_sp.sv
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_rstore.sv
dv/formal/ownership/ownership_sva.sv
dv/formal/ownership/ownership_bind.sv
dv/unit/rstore/tb_rstore.sv
dv/unit/rstore_eight/tb_rstore_eight.sv
