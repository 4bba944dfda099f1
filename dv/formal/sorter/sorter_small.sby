# K-best property of the small build's sorter (KMAX 4) on distinct keys at a
# 2-bit PED, merge nodes taken from merge_nodes.sby
[options]
mode bmc
depth 16
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G KMAX=4 -G KMODES=1 --top fv_sorter ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv sorter_check.sv merge_check.sv fv_sorter.sv
prep -top fv_sorter

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/merge_check.sv
dv/formal/sorter/sorter_check.sv
dv/formal/sorter/fv_sorter.sv
