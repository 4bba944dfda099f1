# Per-path sorting network of every size the layer stages use: the output is
# the input of SORTNET_LAT clocks before, permuted and sorted by (valid first,
# PED, branch rank). Every field is free, with 3 PED bits. The network and the
# checker's delay are registers without feedback, so k-induction closes once
# its window spans the delay, and the proof is unbounded. A clocked assertion
# checks the values of the clock before, so we take depth 6 (SORTNET_LAT + 3),
# where the base case already reaches the first checked output and a fault
# ends as a counterexample rather than an undecided proof.
[tasks]
count6
count4
count3
count2
count1

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_sortnet ank_pkg.sv ank_sortnet.sv sortnet_check.sv fv_sortnet.sv \
count6: -G COUNT=6
count4: -G COUNT=4
count3: -G COUNT=3
count2: -G COUNT=2
count1: -G COUNT=1
prep -top fv_sortnet

[files]
rtl/ank_pkg.sv
rtl/ank_sortnet.sv
dv/formal/sortnet/sortnet_check.sv
dv/formal/sortnet/fv_sortnet.sv
