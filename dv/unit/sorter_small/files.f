rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/sorter_check.sv
dv/formal/sorter/merge_check.sv
dv/unit/sorter/tb_sorter.sv
dv/unit/sorter_small/tb_sorter_small.sv
