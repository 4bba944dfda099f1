# LIMIT of per-tone K, unbounded. The QRD's count-and-cut unit runs with
# 2-bit codes and four tones a packet, two banks, free codes, claims and
# LIMITs, and the harness applies the rotator's selection rule (K=16 when a
# code is below the cut) to every symbol of each packet once its cut is out.
# The cover task shows a symbol that reaches LIMIT and a cut computed while
# the other bank takes its codes.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_klimit ank_pkg.sv ank_qrd_kcut.sv fv_klimit.sv
prep -top fv_klimit

[files]
rtl/ank_pkg.sv
rtl/ank_qrd_kcut.sv
dv/formal/klimit/fv_klimit.sv
