# Whole-sorter K-best proof on two-valued keys (0-1 principle), bounded at a
# depth that lets the first two vectors reach the output after reset
[tasks]
k4 prove bmc3
k8 prove bmc3
k16 prove cadical
k4_small prove bmc3
reach

[options]
prove: mode bmc
prove: depth 18
reach: mode cover
reach: depth 18

[engines]
# CaDiCaL (-c) needs far less CPU time than the default solver of bmc3 at K=16,
# and more on the smaller tasks
bmc3: abc bmc3
cadical: abc bmc3 -c
reach: smtbmc yices

[script]
k4: read_slang -D SYNTHESIS -G KMAX=16 -G KMODE=0 --top fv_sorter01 ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter01.sv
k8: read_slang -D SYNTHESIS -G KMAX=16 -G KMODE=1 --top fv_sorter01 ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter01.sv
k16: read_slang -D SYNTHESIS -G KMAX=16 -G KMODE=2 --top fv_sorter01 ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter01.sv
reach: read_slang -D SYNTHESIS -G KMAX=16 -G KMODE=2 --top fv_sorter01 ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter01.sv
k4_small: read_slang -D SYNTHESIS -G KMAX=4 -G KMODE=0 --top fv_sorter01 ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter01.sv
prep -top fv_sorter01

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/fv_sorter01.sv
