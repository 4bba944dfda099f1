rtl/ank_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_out_fifo.sv
rtl/ank_out.sv
dv/formal/out_order/out_order_sva.sv
dv/formal/out_order/out_order_bind.sv
dv/unit/out/tb_out.sv
dv/unit/out_eight/tb_out_eight.sv
