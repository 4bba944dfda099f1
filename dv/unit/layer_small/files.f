rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
rtl/ank_mcu_u.sv
rtl/ank_mcu_prior.sv
rtl/ank_mcu_branch.sv
rtl/ank_mcu.sv
rtl/ank_sortnet.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
rtl/ank_paths.sv
rtl/ank_layer_rrot_low.sv
rtl/ank_layer_rrot_high.sv
rtl/ank_layer_rrot.sv
rtl/ank_pilot_tap_pq.sv
rtl/ank_pilot_tap.sv
rtl/ank_layer.sv
dv/formal/sortnet/sortnet_check.sv
+incdir+dv/unit/mcu
dv/unit/layer/tb_layer.sv
dv/unit/layer_small/tb_layer_small.sv
