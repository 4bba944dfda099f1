rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
rtl/ank_mcu_u.sv
rtl/ank_mcu_prior.sv
rtl/ank_mcu_branch.sv
rtl/ank_mcu.sv
dv/formal/mcu_order/mcu_order_prop.sv
+incdir+dv/unit/mcu
dv/unit/mcu/tb_mcu.sv
dv/unit/mcu_small/tb_mcu_small.sv
