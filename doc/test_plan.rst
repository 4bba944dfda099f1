Test plan
=========

Build S is checked by unit testbenches for the units that need their own, by
one top-level testbench whose every LLR beat is compared with the bit-true
model, by proofs at reduced sizes and by planted faults. This page lists what
each check covers and the cases that wait for a part not built yet.

Top-level tests
---------------

The tests and their knobs are listed in ``dv/tb/tests.txt`` and explained in
``dv/tb/README.rst``. Each runs with random input gaps and random output
ready, and several also run from a random register state.

================ ===============================================================
test             corner
================ ===============================================================
top_basic        4x4 64-QAM K=8 packets back to back, next QRD during current y
top_stall        output stalls in mid-packet while the next packet's QRD runs
top_dr1          commit while H waits, two commits back to back, one-tone packet
top_dr2          H of packet n+2 waits on packet n's bank during an output stall
top_dr6          pivot order 2, 3, 0, 1
top_dr7          both LLR standards, every constellation, mixed constellations
top_dr8          a short packet between two long ones
top_dr9          orthogonal full-scale channel, z and PED saturation
top_singular     singular channel and all-zero tone, rank flag
top_kmix         K=8, K=16, K=8 back to back
top_reset        block reset and soft reset in mid-traffic, access right after
top_proto        surplus beat, missing and early tlast, wrong index
top_regs         register map, interrupts, counters, refused commits
top_rate         throughput of four 256-tone packets at full rate
top_rate_full    throughput target load, outside CI (make long)
================ ===============================================================

Unit testbenches
----------------

========== =====================================================================
unit       corner
========== =====================================================================
regs       reset values, access types, W1C and counter races, commit refusals
ingest     noise derivation, scaling and exponent, framing faults, rate
qrd        bit-exact store writes, pivot order 2, 3, 0, 1, singular and zero
           tones, bank refusal, 1,024-tone speed
rstore     bank state sequences, every tone of both banks, read timing
rotate     admission, credits, K=16 pacing, z saturation, every e_t
mcu        every constellation, |u| = k|R| on both signs, negative R, u = 0,
           PED saturation, root and pass-through stages
sorter     every K mode, PED ties, invalid candidates, the DR3 case, K changes
llr        labels of both standards, missing counter-hypotheses, MMSE term
out        stalls, release bound, byte order and tkeep, full FIFO
========== =====================================================================

Proofs
------

========================= =========================================== ==============
proof                     property                                    kind
========================= =========================================== ==============
mcu_order                 branch order equals an exact argsort        unbounded
sorter/merge_nodes        each merge node keeps its k smallest        bounded, 6
sorter/sorter01           whole sorter keeps the K smallest in order  bounded, 18
                          (0-1 principle, K=4, 8, 16, small build)
out_fifo, out_order       no beat lost, duplicated or reordered,      unbounded
                          release bound, credits
ownership                 the store writes only a FILLING bank        unbounded
rotate_credit             no admission without a credit               unbounded
========================= =========================================== ==============

Build J cases
-------------

Build J is not built. Its tests must include a soft reset during write bursts
and during reads at the memory model's longest latency, followed by a job in
the first clock after (DR4), an illegal descriptor behind a long job (DR5),
the throughput run against a 200-clock memory (DR11), and a soft reset while
RING_TAIL is 2 and RING_HEAD is 5 with job 2 half done, after which no job runs
again and no LLR is written until software enables the ring (R3).
