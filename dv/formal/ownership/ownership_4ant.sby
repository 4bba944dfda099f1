# Store bank ownership at four antennas, unbounded, with the same two-word RAM
# model and tones below 2 as ownership.sby. It runs under make formal-long.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G N_ANT=4 --top fv_rstore ank_pkg.sv ank_ram_sp.sv ank_rstore.sv fv_rstore.sv
prep -top fv_rstore

[files]
rtl/ank_pkg.sv
rtl/ank_rstore.sv
dv/formal/ownership/ank_ram_sp.sv
dv/formal/ownership/fv_rstore.sv
