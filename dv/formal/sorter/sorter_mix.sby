# Whole-sorter K-best proof on two-valued keys with the K mode free per vector,
# bounded at a depth that lets the first vectors after reset reach the output
[tasks]
mix prove cadical
mix_small prove bmc3
reach

[options]
prove: mode bmc
prove: depth 18
reach: mode cover
reach: depth 18

[engines]
# CaDiCaL (-c) needs far less CPU time than the default solver of bmc3 at
# KMAX=16, and more at the small build
bmc3: abc bmc3
cadical: abc bmc3 -c
reach: smtbmc yices

[script]
mix: read_slang -D SYNTHESIS -G KMAX=16 --top fv_sorter_mix ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter_mix.sv
reach: read_slang -D SYNTHESIS -G KMAX=16 --top fv_sorter_mix ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter_mix.sv
mix_small: read_slang -D SYNTHESIS -G KMAX=4 --top fv_sorter_mix ank_pkg.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv fv_sorter_mix.sv
prep -top fv_sorter_mix

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
dv/formal/sorter/fv_sorter_mix.sv
