-f rtl/ank_core.f
rtl/ank_mimo_s.sv
