# Pilot table and slot ownership from the rotator's admission to ank_pilot,
# unbounded, at two antennas and KMAX=4, up to four tones and four symbols a
# packet. The real rotator and ank_pilot run with the real tap of each pair's
# first stage. Between them the chain of layer stages is the fixed-latency
# delay it is, layer_lat(4) clocks a stage, carrying the rotator's sideband.
# y follows the framer's order, contexts are free within the sizes and held
# for their packet, and resets and credit returns are free. An AUTO packet's
# vectors also wait for their codes, whose read data is free (at KMAX=4
# every one of them runs at K=4).
# The arithmetic is cut: z and its saturation flag are free, and the tap's
# data fields are zero, so the accumulators, the CORDIC and the phasor data
# are unused and dropped. The properties read only write, hit, sum and clear
# events, whose timing does not depend on these values. The proof is by
# k-induction of depth 12, unbounded. The lemmas tie the harness's count of
# tracked symbols to the last vectors in flight and to the updates waiting or
# running, give each vector in flight its symbol from the last vectors admitted
# after it, and bound the steps of an update in ank_pilot, so that 12 clocks
# cover the taps' own delay lines.
[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
prove: smtbmc yices

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS --top fv_pilot_own ank_pkg.sv ank_pilot_cos.sv ank_rotate_phase.sv ank_rotate.sv ank_pilot_tap_pq.sv ank_pilot_tap.sv ank_pilot_acc.sv ank_pilot_cordic.sv ank_pilot_table.sv ank_pilot.sv fv_pilot_own.sv
hierarchy -top fv_pilot_own
cutpoint w:u_rotate.z_nxt w:u_rotate.zsat_nxt
memory_map
opt_clean -purge
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
opt_clean -purge
prep -top fv_pilot_own

[files]
rtl/ank_pkg.sv
rtl/ank_pilot_cos.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
rtl/ank_pilot_tap_pq.sv
rtl/ank_pilot_tap.sv
rtl/ank_pilot_acc.sv
rtl/ank_pilot_cordic.sv
rtl/ank_pilot_table.sv
rtl/ank_pilot.sv
dv/formal/pilot_own/fv_pilot_own.sv
