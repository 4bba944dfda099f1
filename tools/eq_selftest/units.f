tools/eq_selftest/eq_unit_sum.sv
tools/eq_selftest/eq_unit_top.sv
