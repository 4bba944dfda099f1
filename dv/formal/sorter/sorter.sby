# K-best property of the whole sorter on distinct keys of 2 PED bits beside
# the candidate index, bounded. k4 runs the full build's eight lanes at K=4 and
# small the small build. The sorter is a pipeline without feedback, so the
# vectors checked at depth 16 (8 at the small build) cover every input.
[tasks]
k4 full
small

[options]
mode bmc
full: depth 16
small: depth 8

[engines]
# Bitwuzla needs far less CPU time than Yices on the eight lanes
k4: smtbmc bitwuzla
small: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_sorter ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv sorter_check.sv fv_sorter.sv \
k4: -G KMODES=1
small: -G KMAX=4 -G KMODES=1
prep -top fv_sorter

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/sorter_check.sv
dv/formal/sorter/fv_sorter.sv
