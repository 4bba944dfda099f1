rtl/ank_pkg.sv
rtl/ank_layer_rrot.sv
rtl/ank_pilot_tap.sv
dv/unit/layer_tap/tb_layer_tap.sv
