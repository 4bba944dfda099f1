rtl/ank_pkg.sv
rtl/ank_llr_min.sv
rtl/ank_llr_scale.sv
rtl/ank_llr.sv
dv/unit/llr/tb_llr.sv
dv/unit/llr_eight/tb_llr_eight.sv
