rtl/ank_pkg.sv
rtl/ank_sortnet.sv
dv/formal/sortnet/sortnet_check.sv
dv/unit/sortnet/tb_sortnet.sv
