# Delay of the prior lines. A free input marks one clock, whose priors the
# harness holds and compares with each output at that output's offset, so the
# proof covers every clock and every value. The small task is the small build
# at one bit per dimension (N_ANT=2, QAM_MAX=0, KMAX=4): the pair-1 priors,
# one pair line, both Q delays and the LLR unit's line. The k16 task takes the
# stage latency of KMAX=16, with lines of other depths, and the three task a
# second pair line (N_ANT=3), whose LLR unit's line of 6,144 bits is one
# register-file tile behind the RAM wrapper. All are unbounded, by k-induction
# of depth 4, because the harness states where the watched priors are at each
# age.
[tasks]
small
k16
three

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -D SYNTHESIS -G N_ANT=2 -G QAM_MAX=0 -G KMAX=4 --top fv_prior_line ank_pkg.sv ank_ram_1r1w.sv ank_prior_line.sv fv_prior_line.sv
k16: read_slang -D SYNTHESIS -G N_ANT=2 -G QAM_MAX=0 -G KMAX=16 --top fv_prior_line ank_pkg.sv ank_ram_1r1w.sv ank_prior_line.sv fv_prior_line.sv
three: read_slang -D SYNTHESIS -G N_ANT=3 -G QAM_MAX=0 -G KMAX=4 --top fv_prior_line ank_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv ank_ram_1r1w_macro.sv ank_ram_1r1w.sv ank_prior_line.sv fv_prior_line.sv
prep -top fv_prior_line

[files]
rtl/ank_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_prior_line.sv
dv/formal/prior_line/fv_prior_line.sv
