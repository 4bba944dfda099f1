# K-best property of the whole sorter on distinct keys, bounded at depth 16,
# outside CI. k8, k16 and mixed run the full build's eight lanes at 2 PED bits,
# mixed with K changing from vector to vector, and wide takes the full 20-bit
# PED in every K mode.
[tasks]
k8
k16
mixed
wide

[options]
mode bmc
depth 16

[engines]
# Bitwuzla proved k8 in about half an hour, where Yices gave no verdict in an hour
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_sorter ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv sorter_check.sv fv_sorter.sv \
k8: -G KMODES=2
k16: -G KMODES=4
mixed: -G KMODES=7
wide: -G KMODES=7 -G PED_BITS=20
prep -top fv_sorter

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/sorter_check.sv
dv/formal/sorter/fv_sorter.sv
