rtl/ank_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_prior_line.sv
dv/formal/prior_line/prior_line_sva.sv
dv/formal/prior_line/prior_line_bind.sv
dv/unit/prior_line/tb_prior_line.sv
