rtl/ank_pkg.sv
rtl/ank_layer_rrot_low.sv
rtl/ank_layer_rrot_high.sv
rtl/ank_layer_rrot.sv
rtl/ank_pilot_tap_pq.sv
rtl/ank_pilot_tap.sv
dv/unit/layer_tap/tb_layer_tap.sv
dv/unit/layer_tap_eight/tb_layer_tap_eight.sv
