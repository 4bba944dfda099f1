# K-best property of the whole sorter at a 2-bit PED, merge nodes taken from merge_nodes.sby
[tasks]
k4
k8
k16
mixed

[options]
mode bmc
depth 16
timeout 280

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_sorter ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv sorter_check.sv merge_check.sv fv_sorter.sv \
k4: -G KMODES=1
k8: -G KMODES=2
k16: -G KMODES=4
mixed: -G KMODES=7
prep -top fv_sorter

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/merge_check.sv
dv/formal/sorter/sorter_check.sv
dv/formal/sorter/fv_sorter.sv
