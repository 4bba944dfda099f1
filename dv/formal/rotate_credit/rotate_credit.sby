# Rotator credits against the output FIFO depth of 256, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fv_rotate_credit ank_pkg.sv ank_rotate_phase.sv ank_rotate.sv fv_rotate_credit.sv
prep -top fv_rotate_credit

[files]
rtl/ank_pkg.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
dv/formal/rotate_credit/fv_rotate_credit.sv
