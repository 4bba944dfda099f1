# Counts and cut of per-tone K at 2-bit codes and 5 tones a packet, with two
# banks whose claims, codes and settings are free within the QRD's order: at
# done, at most LIMIT of the packet's codes lie below CUT, CUT is at most T16
# and no larger code would fit, and the done comes 3 clocks after the last
# code. The harness counts the codes on its own.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top kcut_formal ank_pkg.sv ank_qrd_kcut.sv kcut_formal.sv
prep -top kcut_formal

[files]
rtl/ank_pkg.sv
rtl/ank_qrd_kcut.sv
dv/formal/kcut/kcut_formal.sv
