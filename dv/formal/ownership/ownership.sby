# Store bank ownership, unbounded. The one-port RAM wrapper is replaced by
# ank_ram_sp.sv of this folder, a behavioural model of two words per RAM, and
# every tone is kept below 2 to match it. The store is built for two antennas,
# as in the small build. Codes go four to a word, so their tones run up to 7
# (two code words, the full word and the part word at done), and the QRD's
# codes of a fill come in tone order from tone 0. The harness also checks
# that a bank's cut changes only at its claim and at its done.
# The cover task shows that the checked cases are reached.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -G N_ANT=2 --top fv_rstore ank_pkg.sv ank_ram_sp.sv ank_rstore.sv fv_rstore.sv
prep -top fv_rstore

[files]
rtl/ank_pkg.sv
rtl/ank_rstore.sv
dv/formal/ownership/ank_ram_sp.sv
dv/formal/ownership/fv_rstore.sv
