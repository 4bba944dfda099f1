# The rotator's code look-ahead against the bank states, unbounded, at two
# antennas. The harness keeps the store's bank states, with free claims, done
# pulses and contexts of any K mode and at most two tones and two symbols,
# the rotator's take, and releases only after a packet's last vector. y comes
# in packet order. A code read must find a READY bank or the ACTIVE bank whose
# packet the rotator admits, and every AUTO vector is admitted with the code
# read for its own bank, tone and symbol, so reads follow the vector order.
# The rotator's arithmetic is unused and left out.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -G N_ANT=2 -G QAM_MAX=1 -G KMAX=16 --top fv_look ank_pkg.sv ank_rotate_phase.sv ank_rotate.sv fv_look.sv
hierarchy -top fv_look
cutpoint w:u_rotate.z_nxt w:u_rotate.zsat_nxt
prep -top fv_look

[files]
rtl/ank_pkg.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
dv/formal/ownership/fv_look.sv
