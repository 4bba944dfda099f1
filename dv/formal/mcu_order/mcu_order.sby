# MCU branch order against an exact argsort, a full proof because the logic holds no state
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G U_BITS=10 -G R_BITS=6 ank_pkg.sv ank_order_table.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv mcu_order_prop.sv --top mcu_order_prop
prep -top mcu_order_prop

[files]
rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
dv/formal/mcu_order/mcu_order_prop.sv
