# MCU branch order against an exact argsort. The logic holds no state, which
# the script checks, so the clocked assertion's first check, at depth 2,
# covers every input and the proof is complete.
[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G U_BITS=10 -G R_BITS=6 ank_pkg.sv ank_order_table.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv mcu_order_prop.sv --top mcu_order_prop
prep -top mcu_order_prop
select -assert-none t:$*ff* t:$*dlatch* t:$mem*

[files]
rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
dv/formal/mcu_order/mcu_order_prop.sv
