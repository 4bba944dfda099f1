# Every merge node size of the three builds keeps its NO smallest inputs in
# order. A node is LAT registers without reset or feedback, so its output is a
# function of its inputs LAT clocks earlier. The clocked assertion first
# checks that output at depth LAT + 3, for every sorted input.
[tasks]
node_6_6_12 lat2
node_4_4_8 lat2
node_3_3_6 lat2
node_2_2_4 lat2
node_12_8_16 lat3
node_6_4_10 lat3
node_16_10_16 lat3
node_16_16_16 lat3
node_6_6_8 lat2
node_8_8_8 lat3
node_6_4_8 lat3
node_3_3_4 lat2
node_4_4_4 lat2

[options]
mode bmc
lat2: depth 5
lat3: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_merge ank_pkg.sv ank_merge.sv merge_check.sv fv_merge.sv \
node_6_6_12: -G NA=6 -G NB=6 -G NO=12 -G LAT=2
node_4_4_8: -G NA=4 -G NB=4 -G NO=8 -G LAT=2
node_3_3_6: -G NA=3 -G NB=3 -G NO=6 -G LAT=2
node_2_2_4: -G NA=2 -G NB=2 -G NO=4 -G LAT=2
node_12_8_16: -G NA=12 -G NB=8 -G NO=16 -G LAT=3
node_6_4_10: -G NA=6 -G NB=4 -G NO=10 -G LAT=3
node_16_10_16: -G NA=16 -G NB=10 -G NO=16 -G LAT=3
node_16_16_16: -G NA=16 -G NB=16 -G NO=16 -G LAT=3
node_6_6_8: -G NA=6 -G NB=6 -G NO=8 -G LAT=2
node_8_8_8: -G NA=8 -G NB=8 -G NO=8 -G LAT=3
node_6_4_8: -G NA=6 -G NB=4 -G NO=8 -G LAT=3
node_3_3_4: -G NA=3 -G NB=3 -G NO=4 -G LAT=2
node_4_4_4: -G NA=4 -G NB=4 -G NO=4 -G LAT=2
prep -top fv_merge

[files]
rtl/ank_pkg.sv
rtl/ank_merge.sv
dv/formal/sorter/merge_check.sv
dv/formal/sorter/fv_merge.sv
