Test plan
=========

Build S is checked by unit testbenches for the units that need their own, by
one top-level testbench whose every LLR beat is compared with the bit-true
model, built at each of the three antenna counts, by proofs at reduced sizes and by planted faults. This page lists what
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
top_proto_both   wrong indices on both streams in the same clocks for hundreds
                 of clocks, CNT_PROTO_ERR read all along, PROTO_ERR and o_irq
                 clock by clock through W1C writes
top_random_N     constrained-random run of seed N, with commit races, soft
                 and block resets in mid-traffic and every cover point below
top_accuracy     error-rate and LLR agreement targets on the LLRs seen at the
                 output port, one packet of 1,024 tones by 8 symbols
top_rate_full    throughput target load, outside CI (make long)
top_latency      each packet alone with ready high at K=4, 8 and 16: the first
                 LLR beat leaves 203 clocks after the first admission, 204 at
                 K=16 (top_small_latency: 79 in the small build), the figures
                 that the sorting network of DR23 moved from 177 and 65 and
                 the phase multiply of pilot tracking from 201 and 77
top_dr16         the DR16 channel on the full build: tone 13 flagged and
                 CNT_RANK_DEF of 1, as top_eight_dr16 gives
================ ===============================================================

The eight-stream build runs its own cases on the same bench, with every LLR
beat, tkeep and tuser compared with the model.

=================== ============================================================
test                corner
=================== ============================================================
top_eight_basic     three packets back to back, next QRD during current y
top_eight_streams   stream counts 1 to 8 with the tkeep of each (DR17), every
                    constellation, both LLR standards
top_eight_mixed     mixed constellations over eight streams, K of 4, 8 and 16,
                    both standards, a clip level, zero forcing
top_eight_singular  singular 8x8 channel, all-zero tone, a full-rank channel
                    flagged by the threshold, and a tone with 2 R_mm exactly
                    at the threshold, which is not flagged
top_eight_dr9       PED ties, PED and z saturation, ``|u|`` on a table threshold
top_eight_dr16      the DR16 channel, with the flags and count of top_dr16
top_eight_stall     output stalls in mid-packet while the next QRD runs
top_eight_proto     protocol errors
top_eight_reset     block and soft reset in mid-traffic, access right after,
                    also from a random register state
top_eight_regs      register map, BUILD, nine streams refused
top_eight_latency   the pipeline latency, 388 clocks, 389 at K=16
top_eight_random_1  constrained-random run
top_eight_rate_full DR14 load outside CI (make long): at least 96% of clocks
                    from the first input beat and 99.5% from the first LLR beat
=================== ============================================================

``top_eight_random_2`` and ``top_eight_random_3`` (from a random register
state) run under make long.

make long also runs the per-tone K throughput loads: 16 packets or jobs of
1,024 tones by 8 symbols of 256-QAM in AUTO with SHARE16 = 16 and T16 = 64,
on channels where LIMIT (256 tones) decides the cut. A K=16 vector counts as
two slots.

========================== =====================================================
run                        target
========================== =====================================================
top_kauto_rate_full        4x4: at least 97% of clocks carry a slot, from the
                           first input beat
topj_kauto_rate_full       the same load in build J against the 200-clock
                           memory: at least 97% from the first read
top_eight_kauto_rate_full  8 streams at eight antennas: at least 96% from the
                           first input beat and 99.5% from the first LLR beat
========================== =====================================================

The error-rate and LLR agreement targets are measured on the RTL by make
accuracy, outside CI, over 25 packets of 1,024 tones by 8 symbols (204,800
vectors) of 4x4 64-QAM Rayleigh channels at the SNR where the floating-point
K=8 model reaches an uncoded BER of 1e-2. Each packet runs through the
top-level testbench, and the LLRs that it accepted at the output port are
scored against the floating-point K=8 model and its max-log LLRs. The BER
ratio must be at most 1.1 and the sign agreement on bits whose float LLR
magnitude exceeds 2 at least 99.5%. ``top_accuracy`` checks both on one packet
in make test.

The random runs draw their packets and schedule from the seed with
``dv/model/random_case.py``. Five seeds run in CI (one from a random register
state) and sixteen longer ones under make long.

A priori input
~~~~~~~~~~~~~~

The a priori tests drive the prior stream from its own thread with its own
random gaps, unless the test says otherwise, and compare every LLR beat,
tuser bit 27 included, with the bit-true model. The full-build tests below
also run at the small size (``top_small_prior_*``) except ``top_prior_sched``,
and those marked with an asterisk at eight antennas (``top_eight_prior_*``).
Every reset of these tests is followed by an APB access that the bench checks
to be set up in the first clock after the reset.

===================== ==========================================================
test                  corner
===================== ==========================================================
top_prior_zero*       zero priors against the same packet without APRIORI, at a
                      clip level below 127, the two packets' LLR bytes compared
                      in the bench as well (DR20)
top_prior_strong*     strong correct and strong wrong priors; the bits that every
                      path agrees on carry +-CLIP with the hypothesis' sign
                      (DR19), checked from the model's agree.txt
top_prior_ignored     random bytes in absent streams and past each stream's bits
top_prior_mixed       mixed constellations, both standards, K of 4, 8 and 16,
                      zero forcing
top_prior_alternate   APRIORI and ordinary packets alternating, so the prior
                      stream idles during every other packet
top_prior_late        the prior stream idle, then late relative to y
top_prior_thread*     a one-thread source alternating y and prior beats (DR22)
top_prior_proto*      protocol errors on the prior stream alone
top_prior_proto_both  protocol errors on the y and the prior stream in the same
                      clocks (also ``top_small_prior_proto_both``)
top_prior_stall       output stalls in mid-packet while the next packet's QRD
                      runs, with priors
top_prior_reset*      block reset and soft reset in mid-traffic with priors,
                      each followed by an access in the first clock after it
top_prior_reset_mid   block reset and soft reset once half of an APRIORI
                      packet's prior beats are in, each followed by an access
                      in the first clock after it (also
                      ``top_small_prior_reset_mid``); the bench checks every
                      beat after the reset, not what the reset cut
top_prior_sched       a scheduled run with APRIORI packets, resets cutting
                      packets, racing and illegal commits
top_n0zero_full*      N0 = 0 with tones near full scale beside ordinary ones,
                      APRIORI clear and set, so that PEN_SHIFT reaches 40 at
                      ``e_t = -2`` (42 at ``e_t = -3`` at eight antennas)
topj_prior            build J, APRIORI and ordinary jobs, odd vector counts,
                      every K and both standards (also from a random state)
topj_prior_errors     build J, prior reads with error responses and across 4 KB
                      boundaries, an illegal PRIOR_ADDR behind a long legal job,
                      and one that a job without APRIORI ignores
topj_prior_zero       build J, jobs with zero priors at clip levels 20 to 100
                      against the same jobs without APRIORI, every K, both
                      standards, ignored bytes filled, zero forcing and odd
                      vector counts; the LLR records in memory are equal byte
                      for byte and the status words equal but for EXTR (DR20)
topj_prior_strong     build J, strong correct and strong wrong priors; the
                      record bytes of bits that every path agrees on hold
                      +-CLIP of the job (DR19), checked from ``agree.txt``
topj_prior_reset      build J, soft reset with prior reads outstanding and
                      ENABLE taken in the first clock after it, then a block
                      reset while a job's priors stream and an access in its
                      first clock (also ``topj_small_prior_reset``)
topj_prior_random     build J, random jobs with priors on a share of them,
                      illegal descriptors and bus errors, with random latency,
                      random ready and bursts of different IDs returned out of
                      order and interleaved, which the bench counts and requires
                      (also ``topj_small_prior_random``)
===================== ==========================================================

At eight antennas ``top_eight_prior_zero`` runs K of 8 and 16, and
``top_eight_prior_zero_zf`` adds K=4, zero forcing, the 3GPP labels and
filled bytes past each stream's bits to the same comparison.
``top_eight_prior_strong`` includes the low clip level of the full build
(QPSK at K=16, CLIP 16, priors of 31.75).

make long adds the throughput runs with priors (``top_prior_rate_full``,
``top_eight_prior_rate_full`` and ``topj_prior_rate_full``), build J's run
against two more memory orders and at 5 symbols (table below) and the
eight-antenna ``top_eight_prior_mixed``, ``top_eight_prior_stall``,
``top_eight_prior_alternate``, ``top_eight_prior_late`` (priors held back
1,000 clocks, because the QRD takes 359), ``top_eight_prior_proto_both`` and
``top_eight_prior_reset_mid``, whose bench builds would take CI past its
budget.

make accuracy runs the APRIORI target: 4x4 64-QAM i.i.d. Rayleigh at the
no-prior operating point, consistent Gaussian priors of sigma 2 quantized to
the prior format, the clip level at its reset value, 25 packets of 1,024
tones by 8 symbols through the RTL. The posterior BER (sign of L_E + L_A)
must be at most 1.1 times the floating-point K=8 model with priors, and the
extrinsic sign agreement where the float extrinsic exceeds 2 at least 99.5%.
It also reports the float K-best at K=4 and K=16 against the exact soft-in
soft-out detector (``ankmodel/exact_siso.py``, written from the
specification apart from the K-best models) on 2x2 16-QAM with the same
priors.

The model tests check the penalty conversion (rounding, left shifts,
saturation, -128, N0_ZERO), the penalty tables of every constellation in both
standards, each stage against an exhaustive expansion with penalties, the
extrinsic rules of DR19 and DR20, the framing of the prior stream, the float
model against the bit-true model with priors and the generators' prior files.
The exact detector has tests of its own against a brute force written
differently.

Pilot phase tracking
~~~~~~~~~~~~~~~~~~~~

The pilot tests send pilot marks and codes on y and turn each stream's phase
on the channel that y sees, with constant offsets, ramps and steps per symbol,
while the H beats stay as drawn. Every LLR beat, tuser bit 28 included, is
compared with the bit-true model, and PILOT_PHASE0 to 7 are read back against
the model's estimates (see ``dv/tb/README.rst``). The full-build tests below
also run at the small size where marked with an asterisk
(``top_small_pilot_*``) and at eight antennas where marked with a plus
(``top_eight_pilot_*``). Of the eight-antenna tests, ``top_eight_pilot_zero``
and ``top_eight_pilot_offsets`` run in make test and the others in make long.

===================== ==========================================================
test                  corner
===================== ==========================================================
top_pilot_zero*+      PILOT set without marks gives exactly the beats of the
                      same packets with PILOT clear, compared in the bench as
                      well (DR28)
top_pilot_offsets*+   constant per-stream offsets on noiseless channels for
                      every constellation, every hard decision right from
                      symbol 2N on one channel for all tones and from 2N + 4
                      on Rayleigh channels (DR24)
top_pilot_ramp        phase ramps with noise, loop gains 0 to 3
top_pilot_step+       a phase step in mid-packet, decisions right again 2N
                      symbols after it
top_pilot_mixed*+     mixed constellations, both standards, K of 4, 8 and 16,
                      stream counts below the antennas, zero values, silent and
                      absent streams, reserved codes, a symbol of pilots alone
top_pilot_short*+     tracked packets shorter than the update at full rate,
                      and a long packet whose QRD ends after the update: every
                      tracked symbol G + 2 admitted in the first clock with
                      its slot free, G's update ended (``PILOT_UPD_LAT - 1``
                      clocks after G's last vector, or later behind a queued
                      update) and, at a packet change,
                      its bank READY as STATUS shows it, checked on the
                      admissions and at the y port (DR25)
top_pilot_alternate   tracked and untracked packets in turn, marks ignored
                      on the untracked ones
top_pilot_b2b         tracked packets of one to four tones back to back
top_pilot_proto+      protocol errors on y with pilot marks
top_pilot_stall       output stalls in mid-packet while the next tracked
                      packet's QRD runs
top_pilot_reset*+     block reset and soft reset in mid-tracking, each followed
                      by an access in the first clock after it, also from a
                      random register state, and PILOT_PHASE right after the
                      soft reset with exactly the writes up to the first clock
                      of the data path reset
top_pilot_prior       APRIORI and PILOT together
top_pilot_each        PILOT_PHASE after each packet, read in the clock its last
                      update ends or once STATUS.IDLE is set
top_pilot_regs*+      CFG_MODE pilot fields, PILOT_PHASE reset, read-only, kept
                      by soft reset, cleared by ``i_rst_n``
top_pilot_sched       random packets with tracking, marks, drift and resets
                      that cut tracked packets, PILOT_PHASE as for
                      top_pilot_reset
===================== ==========================================================

========================== =====================================================
run                        target
========================== =====================================================
top_pilot_rate_full        16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM
                           K=8, 16 pilot tones a symbol, PILOT_GAIN 0: at least
                           97% of clocks deliver a vector (make long)
top_eight_pilot_rate_full  the same load at eight antennas with 8 streams: at
                           least 96% from the first input beat and 99.5% from
                           the first LLR beat (make long)
pilot step, make accuracy  4x4 64-QAM packets of the drift scenario, 1,024
                           tones by 16 symbols, at least 200,000 data vectors:
                           RTL BER at most 1.1 times the float tracker's, sign
                           agreement with it of at least 99.5% where its LLR
                           exceeds 2, and at most half the RTL's BER on the same
                           vectors with PILOT clear. Every LLR beat of both
                           runs is compared with the bit-true model
========================== =====================================================

Build J takes its marks from the pilot list in memory. ``gen_topj.py`` draws
the pilots as above, writes them as a list after the y buffer and applies the
list's rules before the model runs, so the records, the status word with
PILOT, PILOT_ERR and LIST_ERR, and PILOT_PHASE all come from the model of the
entries the DMA must take.

===================== ==========================================================
test                  corner
===================== ==========================================================
topj_pilot            build J, PILOT jobs with lists and jobs without PILOT in
                      turn, a PILOT job with a count of 0, every amplitude and
                      loop gain, PILOT_PHASE read after every job
topj_pilot_skip       build J, entries out of order, repeated and out of range
                      followed by good ones, an early entry that hides later
                      ones, a first entry at ``V``, a count of ``V``, a count of
                      ``V + 1`` (illegal), a count of 0xFFFFFFFF ignored without
                      PILOT and a list across a 4 KB boundary (DR26), also from
                      a random state
topj_pilot_errors     build J, error responses on list beats (first, middle,
                      last, past a 4 KB boundary, after a skipped entry) and y
                      read errors on pilot vectors, which keep their marks
topj_pilot_prior      build J, APRIORI and PILOT together
topj_pilot_reset      build J, soft reset with list reads outstanding and
                      ENABLE taken in the first clock after it, then a block
                      reset with list reads outstanding and PILOT_PHASE read in
                      its first clock, then a soft reset in mid-packet of a
                      tracked job, with PILOT_PHASE holding exactly the writes
                      up to the first clock of the data path reset
topj_small_pilot      build J at the small size, skipped entries, a list read
                      error, a count above ``V`` and APRIORI with PILOT
===================== ==========================================================

make long runs the build J throughput loads with PILOT against the 200-clock
memory with every ready high, as ``topj_rate_full`` does:

========================== =====================================================
run                        target
========================== =====================================================
topj_pilot_rate_full       16 jobs of 1,024 tones by 8 symbols, 4x4 256-QAM K=8,
                           16 pilot tones a symbol in each job's list,
                           PILOT_GAIN 0: records on at least 97% of clocks from
                           the first read (make long)
topj_pilot_prior_rate_full the same load with APRIORI: at least 97% of clocks
                           from the first read (make long)
========================== =====================================================

Build J's loads with priors also run against memories that return whole
bursts, either the oldest due burst first or the due bursts of the IDs in
turn, one burst per ID (``+mem_turns=1``), which is the order that the H
pacing of the specification's Read sizing is sized for:

================================ ===============================================
run                              target
================================ ===============================================
topj_prior_rate_full@turns       at least 97% of clocks from the first read
topj_prior_rate_full@oldest      at least 97% of clocks from the first read
topj_pilot_prior_rate_full@turns at least 97% of clocks from the first read
topj_prior_rate_5sym             16 jobs of 1,024 tones by 5 symbols, APRIORI:
                                 at least 99.66% of clocks from the first
                                 record and 96.20% from the first read (no
                                 target is set at 5 symbols, and these are the
                                 load's figures with H capped at 3 bursts in
                                 flight instead of paced)
topj_prior_rate_5sym@turns       the same against whole bursts in turn
================================ ===============================================

Per-tone K
~~~~~~~~~~

The per-tone K tests run AUTO packets (K code 3) with T16, T4 and SHARE16
from CFG_KSEL in build S and from the descriptor in build J. Every LLR beat,
tuser bits 30:29 included, is compared with the bit-true model, which also
writes each tone's code and K and each packet's LIMIT and CUT for the
bench. The bench checks the K code of every beat against the model's
selection for its tone, zero in every packet that is not AUTO (DR33), no
more K=16 tones in a packet than LIMIT, no admission in the clock after a
K=16 vector, and CNT_K4 and CNT_K16 against the beats seen. A directed case
may pin its codes, cut, LIMIT or K in ``expect``, and the generator refuses
the case when the model gives other values, so a case keeps testing the
corner it was written for. The full-build tests also run at the small size
where marked with an asterisk and at eight antennas where marked with a
plus. ``top_eight_kauto``, ``top_eight_kauto_dr31`` and every full-build and
small test run in make test, the other eight-antenna tests and
``top_kauto_random_2`` and ``top_kauto_random_3`` in make long.

===================== ===================================================test                  corner
===================== ==========================================================
top_kauto_ends        T16, T4 and SHARE16 at 0 and at 64, CUT 64, codes equal to
                      T16, to T4 and to the cut, five tones tied at the cut and
                      left out, one-tone packets with LIMIT 1 and 0, K=4, 8 and
                      16 in one packet
top_kauto_k8          AUTO with T16 = 0 and T4 = 64 equal to the same packets
                      at K=8 but for the K code 1 (DR30), and fixed-K packets
                      with CFG_KSEL fields above 64 equal to the same packets
                      at the reset value
top_kauto_dr32        N0 = 0, rank-flagged tones of near-singular, singular and
                      Rayleigh channels (DR32)
top_kauto_zero_rank   a tone with H all zero and its rank flag set keeps code 63
                      (DR35)
top_kauto_dr35        an early H tlast that pads 24 of 64 tones, padded tones at
                      code 63 and no K=16 place (DR35)
top_kauto_dr31+       one channel on four rows and four columns with the same
                      codes, cut and K on both builds (DR31)
top_kauto_dr29        a one-tone packet, a 200-tone packet whose H is followed
                      at once by the next packet's H, every tone's K (DR29)
top_kauto_stall+      K mixed within packets, output stalls in mid-packet while
                      the next QRD runs
top_kauto_b2b         packets ending with a K=16 tone, each followed by the next
                      packet's first vector 2 clocks after its admission
top_kauto_alternate   AUTO and fixed-K packets in turn
top_kauto_prior       AUTO with APRIORI
top_kauto_pilot       AUTO with PILOT and with PILOT and APRIORI
top_kauto_mixed       mixed constellations, both standards, 1 to 4 streams,
                      zero forcing
top_kauto_reset*+     block reset and soft reset in mid-packet of AUTO packets,
                      each followed by an access in the first clock after it,
                      CFG_KSEL after each
top_kregs*+           CFG_KSEL reset value, writable bits and readback, CNT_K4 and
                      CNT_K16, BUILD bit 17, AUTO commits with a field from 65
                      to 127 refused, a fixed-K commit with fields above 64
                      taken, CFG_KSEL kept by a soft reset and restored by
                      ``i_rst_n``
top_small_kauto       every AUTO tone at K=4 whatever the settings, CNT_K4
                      counting every AUTO beat
top_eight_kauto       8x8 AUTO packets with K mixed, CUT 64 and zero forcing
top_kauto_random_N*+  random cases with about half the packets AUTO, T16, T4 and
                      SHARE16 drawn with their ends, illegal AUTO commits
topj_kauto            build J, AUTO jobs with settings at 0 and 64, illegal AUTO
                      descriptors (T16 of 100, T4 of 127) and fixed-K
                      descriptors with the settings bits set
topj_kauto_errors     build J, H read errors that zero-fill 4 and 10 tones of
                      AUTO jobs, a y read error (DR35)
topj_kauto_reset      build J, soft reset and then ``i_rst_n`` while an AUTO job
                      is half written, each followed by an access in the first
                      clock after it
topj_kauto_random     build J, random jobs with about half of them AUTO
topj_small_kauto      build J at the small size, every AUTO tone at K=4
===================== ==========================================================

The design review's per-tone K cases are covered as follows.

====== ===================================================================
case   covered by
====== ===================================================================
DR29   top_kauto_dr29 (every tone's K against the model, LIMIT checked per
       packet), the QRD unit bench and the assertion on LIMIT
DR30   top_kauto_k8 and top_kauto_ends (T16, T4 and SHARE16 at 0 and 64)
DR31   top_kauto_dr31 and top_eight_kauto_dr31
DR32   top_kauto_dr32, and N0 = 0 in top_kauto_k8, top_kauto_mixed and
       top_small_kauto
DR33   every existing test unchanged, and the K code of every beat in every
       per-tone K test
DR34   the store ownership proof and its assertion with the look-ahead read
DR35   top_kauto_dr35, top_kauto_zero_rank and topj_kauto_errors
====== ===================================================================

The QRD time of an AUTO packet, with its cut, is measured by the QRD unit
benches, not at the top level.

The cover points of per-tone K count in the top-level bench when an AUTO
packet's last beat has been checked, and each test requires the points of
its corner:

=================== ========================================================= ==============================
point               counted for                                               required by
=================== ========================================================= ==============================
auto_k4, auto_k8,   a checked beat of an AUTO packet at that K                top_kauto_ends, the random
auto_k16                                                                      tests and others
auto_mixed_k        an AUTO packet with beats at two K or more                top_kauto_ends, top_kauto_stall
auto_fixed_switch   a packet whose K mode (AUTO or fixed) differs from the    top_kauto_alternate (6),
                    one before                                                top_kauto_b2b, random tests
code_t16, code_t4   a tone whose code equals T16, or T4                       top_kauto_ends
code_cut            a tone whose code equals a cut above 0                    top_kauto_ends
tie_cut             two tones or more at a cut below T16, left out with room  top_kauto_ends
                    below LIMIT
cut_binds           a cut below T16                                           top_kauto_ends, top_kauto_dr29
auto_cut_64         CUT of 64                                                 top_kauto_ends, top_kregs
auto_t16_0,         T16 of 0, T4 of 64, SHARE16 of 0 or 64                    top_kauto_ends, top_kauto_k8
auto_t4_64,
auto_share_0,
auto_share_64
auto_one_tone       an AUTO packet of one tone                                top_kauto_ends, top_kauto_dr29
auto_zero_h         a tone with H all zero in an AUTO packet                  top_kauto_dr35,
                                                                              top_kauto_zero_rank
auto_rank           a rank-flagged tone in an AUTO packet                     top_kauto_dr32
auto_n0_zero        an AUTO packet with N0 = 0                                top_kauto_dr32
auto_apriori,       an AUTO packet with APRIORI, with PILOT                   top_kauto_prior,
auto_pilot                                                                    top_kauto_pilot
auto_proto          an AUTO packet with a faulty beat                         top_kauto_dr35
auto_reset          a reset that cuts an AUTO packet                          top_kauto_reset (2)
k16_last_next       a packet ending with a K=16 vector whose successor is     top_kauto_b2b (2)
                    admitted 2 clocks after it
commit_illegal_ksel an AUTO commit refused for a CFG_KSEL field above 64      top_kregs (5), random tests
=================== ========================================================= ==============================
=======
The model tests (``dv/model/tests/test_kauto.py``) check ``lg4`` against
``floor(4 log2 x)`` of the kept mantissa for every 16-bit value, at each power
of two and at each of 305, 363 and 431 and one below, the code's clamp at 0
and 63 from raw values -1, 0, 63 and 64, the zero-matrix and rank-flag
overrides in that order, N0 = 0, LIMIT for every tone count and SHARE16, ties
at the cut, T16 and SHARE16 at 0 and 64, one-tone packets, the selection at
codes equal to T4 and to the cut, the small build at K=4, and the same channel
at four and eight antennas. The AUTO files of both generators and the random
AUTO draws, which leave the draws of existing seeds as they were, are tested
there too.

make accuracy runs the per-tone K step on the 4x4 target's SNR: 25 packets of
1,024 tones by 8 symbols in AUTO at the reset settings through the RTL. The
RTL's BER must be at most 1.1 times that of the floating-point K-best run at
each tone's K as the bit-true model chose it, and its sign agreement with it
where the float LLR exceeds 2 at least 99.5%. On the same vectors the bit-true
model gives BER_4, BER_8 and BER_16 at a fixed K, the BER with T4 = 64, which
must be at most BER_8 - (BER_8 - BER_16)/2, and the share of tones at each K,
of which at least 25% must be at K=4 with a BER at most 1.02 times that with
T4 = 64.

The reset T16 and T4 come from ``dv/model/kauto_study.py``, which draws its
packets from the seeds ``[2033, p]``, ``p`` = 0 to 29. make accuracy's AUTO
packets come from the case seeds ``accuracy_kauto_2027_C`` (C the
simulation), and ``accuracy.py --kauto --model-only`` draws from
``[2027, 75, p]``. Neither overlaps the study's.

Cover points
------------

The top-level testbench counts the corners of the requirements as it checks
each beat, from the output flags, the settings it committed, what it drove and
the notes that the model writes per vector. Every count is printed as a
``COVER`` line at the end of the log. The ``+cover_require`` knob names the
points that a test must reach (with an optional least count, as in
``proto_both:128``), and the test fails when one of them stays below it.

================= =========================================================== ==============================
point             counted for                                                 required by
================= =========================================================== ==============================
ped_tie           a checked vector whose search kept two paths of equal PED   top_dr9, top_random_N,
                  at a stage of an active stream (model note)                 top_eight_dr9, top_eight_random_1
ped_sat           a checked vector with the pedsat flag                       the same
z_sat             a checked vector with the zsat flag                         the same
u_boundary        a checked vector whose search met ``|u| = k|R|`` with R     top_eight_dr9
                  not zero and k from 1 to L-2, at a stage of an active
                  stream (model note)
singular          a checked vector of a tone whose H was drawn singular       top_singular, top_random_N,
                                                                              top_eight_singular,
                                                                              top_eight_random_1
rank_flag         a checked vector with the rank flag                         as singular, and top_dr16,
                                                                              top_eight_dr16
mixed_qam         a checked vector of a packet with two or more               top_dr7, top_random_N,
                  constellations among its streams                            top_eight_mixed,
                                                                              top_eight_random_1
stall_qrd         an output hold of 16 clocks or more in mid-packet while a   top_stall, top_random_N,
                  later packet's H is taken or its QRD runs                   top_eight_stall,
                                                                              top_eight_random_1
proto_both        a clock with a faulty beat accepted on both streams         top_proto_both (128 clocks)
================= =========================================================== ==============================

The log also counts PED saturation at any stage, near-singular tones, clipped
LLRs, padded beats, zero forcing, K=16, faulty beats, commits refused for each
cause, a commit refused in the clock that H takes a context from a full queue,
a commit taken in the clock after, and the resets that cut traffic.

Two corners of the requirements are reached only below the top level. The
diagonal of R is never negative at the top, because every CORDIC pass turns
its vectored value non-negative, so negative R_ii is driven by the MCU unit
bench and covered for every value by the mcu_order proof. An exact
``|u| = k|R_ii|`` needs z and R chosen together, and both come out of the
rounded QRD and rotation, so a tone that lands on one threshold is a matter of
chance and every threshold of every constellation on both signs is out of
reach. At eight antennas top_eight_dr9 reaches one threshold at the top level
(the u_boundary point). The MCU unit bench drives u and R directly at each boundary, and the
proof covers them at reduced widths. Ties at the K-th place, where a kept
candidate ties with a dropped one, are not seen at the ports either, and the
sorter unit bench and proofs cover them.

Unit testbenches
----------------

========== =====================================================================
unit       corner
========== =====================================================================
regs       reset values, access types, W1C and counter races, commit refusals,
           APRIORI in a commit, three protocol errors in one clock, a commit
           set up in the first clock after a soft reset and a reset value read
           in the first clock after a block reset. Per-tone K: CFG_KSEL reset,
           read-back and writable bits, AUTO commits with T16, T4 and SHARE16
           at 0, 64, 65 and 127, fixed-K commits with CFG_KSEL at 127 taken,
           an illegal CFG_KSEL against a full queue and a soft reset, CNT_K4
           and CNT_K16 read against an event in either clock and saturated,
           BUILD bit 17, and CFG_KSEL unmapped in build J
ingest     noise derivation with L_N0 and LIMIT (SHARE16 of 0, 64 and above
           64, N0 of 0, 1,024 tones), scaling and exponent, framing faults on
           H, y and priors, priors only for APRIORI packets, a one-thread
           source alternating y and prior beats, priors idle then late, three
           faulty beats in one clock, rate with and without priors
qrd        bit-exact store writes, pivot order 2, 3, 0, 1, singular and zero
           tones, bank refusal, every tone code and packet cut against the
           reference of ``dv/unit/qrd/kref.py`` (zero tones with and without
           their rank flag, rank-flagged tones, codes clamped at 0 and 63,
           ties at the cut, SHARE16 and T16 at 0 and 64, N0 of 0, a packet
           claiming its bank while the one before is in the QRD), READY 5
           clocks after the last store write, 1,024-tone speed to READY
rstore     bank state sequences, every tone of both banks, read timing
rotate     admission, credits, K=16 pacing, z saturation, every e_t, the join
           of y and prior, priors taken apart by standard and permuted by
           pair, the penalty sideband, ordinary vectors passing a waiting
           prior. ``rotate_phase`` checks the phase multiply at two, four
           and eight antennas against ``ankmodel.pilot`` (table phasors,
           angle 0, half-way sums, the widest products, saturation and
           untracked vectors). ``rotate_pilot``, also at eight antennas,
           checks the pilot sideband with the codes in detection order, the
           phasor of each row's stream and parity, the tracked-symbol count
           across packets and after a reset, and that the first vector of a
           symbol waits for its entry and is admitted in the clock the entry
           comes into force, and the look-ahead of the R read against the
           vector that follows it
mcu        every constellation, ``|u| = k|R|`` on both signs, negative R, u = 0,
           PED saturation, root and pass-through stages, penalties of each
           label bit of each constellation and standard, pen() at every
           PEN_SHIFT of the build (-56 to 40, and -54 to 42 at eight
           antennas), nm at both ends, ignored bytes
sortnet    networks of 1, 2, 3, 4 and 6 branches against a reference sort,
           ties, saturated and invalid branches, ordered lists unchanged
layer      every stage of the full and small build against the
           specification's expansion, K-best and path update, with priors
           that reorder branches, a reset in mid-traffic, each vector
           ROT_PILOT_LAT clocks after its look-ahead and PILOT clear
layer_tap  the R rotation and the pilot tap of every pair at four antennas
           against ``ankmodel.pilot``: pair phasors of both entries and their
           conjugates, untracked vectors unturned, full-scale entries that
           saturate, zero and absent pilot values, every constellation and
           amplitude, the last-vector flag and the tap latency. Three more
           sections, each with its own table, turn entries at and near -2^15
           and 2^15 - 1 by phasors at and one step beside a quarter and an
           eighth turn and their conjugates. The generator prints the
           saturated parts of each section and fails unless both signs of
           both parts saturate.
prior_line every output against the rotator's priors its offset before, at
           the full, small and eight-antenna sizes, resets of 1 to 4 clocks
pilot      tap records of random tracked symbols at the full, small and
           eight-antenna sizes against the model: every table entry,
           PILOT_PHASE write, update count, busy flag and update time, lone
           and queued updates, sums near ``2^33`` and of a few LSB, streams
           without pilots, the angle-0 entries of symbols 0 and 1 of the next
           packet, and resets of 1 to 4 clocks at any point of an update
sorter     every K mode, PED ties, invalid candidates, the DR3 case, K changes
llr        labels of both standards, missing counter-hypotheses, MMSE term,
           extrinsic LLRs: zero priors equal to no priors, random and -128
           priors, strong priors where every path agrees (DR19), N0_ZERO with
           ties, the saturation of L_D swept at several clip levels, the
           K code and AUTO flag of AUTO and fixed-K packets
out        stalls, release bound, byte order and tkeep, full FIFO, tuser
           bit 27, the tuser K code of AUTO beats and zero for fixed-K beats,
           and the CNT_K4 and CNT_K16 events in the clock after each beat
jobdma     ring registers and refusals, every stream count, constellation and
           K, ring wrap and full ring, read, write and status errors, soft and
           block resets in mid-traffic, prior reads and the read priority
           (tests listed below)
========== =====================================================================

The eight-antenna build has its own unit benches (``dv/unit/*_eight``):
``qrd_eight`` (every Q^H row, R slice and meta word bit-exact on tones of
every stream count, with picks across the two matrix words, a singular and an
all-zero tone, ties and a refused first matrix, a rank threshold one above
and one exactly at ``2 R_mm`` of a tone's least row, the tone codes and cuts
as in ``qrd``, the itemized latency and the 4,500-clock figure to READY), ``ingest_eight`` (four H beats a tone, the lower octave),
``regs_eight`` (the fields of streams 4 to 7 and the commit checks at eight
and below), ``rotate_eight`` (64 products, the 36-bit accumulator, the
rounding points of the largest shift at ``e_t = -3``), ``rstore_eight``,
``mcu_eight`` (u over seven decided symbols), ``layer_tap_eight`` (the tap's
sum over seven rows and the saturation sections), ``llr_eight`` (64 LLRs, the
permutation of eight and the shift ranges at ``e_t = -3``) and ``out_eight``
(512-bit beats and the tkeep of every stream count and constellation).

No bench reads past the end of an array. A read out of range returns the
element type's default in one simulator and another element of the array in
Verilator, so a bench whose verdict depends on such a read is at fault
whichever simulator it passes in. The expected records of the QRD bench are
therefore as wide as the store ports (``ANT_MAX`` rows, entries and
permutation slots), and the entries beyond the antennas of the vector files
hold zero, so the rows and entries that the RTL drives with zero are compared
with zero. Every loop is bounded by the array it reads, and a queue of
expected records is indexed only after the index is checked against its size.
The same holds for indices that come from the design or from a file. The
rotator bench compares z with the model's at the tone it expected, never at
the tone the rotator drives. The QRD benches name a latency only for a matrix
that was taken. The top-level bench reads a cut packet's row of the model's
summary only when the row exists. The build J bench reads its agreement masks
and records only at indices checked against their queues.

Proofs
------

``make formal`` runs every proof file under ``dv/formal`` except those in
``dv/formal/long_proofs.txt``. Each task of a file is one job, and as many
jobs run at once as ``JOBS`` gives (by default the machine's processors), or
as make's job slots allow under ``make -j``, the tasks of
``dv/formal/first_tasks.txt`` first because they take longest. Where another
solver proved one of those tasks in far less CPU time, with the same
properties, assumptions and depth, the task runs that solver. A task fails
when it is refuted, when its solver returns no verdict, and when it has used
10 minutes of CPU time or run for half an hour, and the run prints each task's kind, depth, wall and
CPU time. ``make formal-long`` runs the listed files outside CI, with an hour of
CPU time per task and at most three hours of wall time, so that a task slowed
by other jobs on the machine still gets its hour. ``ONLY=`` names some of its
files, as ``ONLY=ownership/ownership_4ant.sby``. A task's CPU time counts
every solver process it started, and a task that is stopped has all of them
killed. ``dv/formal/known_issues.txt`` names the proofs that stay undecided
or fail on the present RTL, each with its reason.

Every property below also runs as a concurrent assertion under ``make test``,
in the benches and from the files of the last column (all under
``dv/formal``). The benches ``tb_top`` and ``tb_top_j`` are the top-level
testbenches of build S and build J.

=================== =========================================== ================ ==========================================
proof               property                                    kind             simulation
=================== =========================================== ================ ==========================================
mcu_order           branch order equals an exact argsort        complete, no     ``tb_mcu`` at both sizes, ``mcu_order/
                                                                state, depth 2   mcu_order_prop.sv`` beside the unit, fed
                                                                                 with the bench's order cases
sorter/merge_nodes  each merge node keeps its k smallest, 2     bounded, LAT + 3 ``tb_sorter`` at both sizes,
                    PED bits beside a free candidate index      (5 or 6)         ``sorter/merge_check.sv`` on every node
sorter/sorter       whole sorter keeps the K smallest in order  bounded, 16      ``tb_sorter`` at both sizes,
                    on distinct keys of 2 PED bits: K=4 at      (8 at the small  ``sorter/sorter_check.sv``
                    eight lanes, and the small build            build)
sorter/sorter01     the same on two-valued keys (0-1            bounded, 18      as sorter/sorter
                    principle), K=4, 8, 16 and the small build
sorter/sorter_mix   the same with the K mode free per vector,   bounded, 18      as sorter/sorter
                    at KMAX=16 and the small build
out_fifo, out_order no beat lost, duplicated or reordered,      unbounded        ``tb_out`` at both sizes, ``tb_top``,
                    release bound, credits                                       ``tb_top_j``: ``out_order/out_order_bind.sv``
                                                                                 into ``ank_out``, and ``ank_out_fifo``'s
                                                                                 own assertions
ownership           the store writes only a FILLING bank, code  unbounded        ``tb_rstore``, ``tb_top``, ``tb_top_j``:
                    words included, a read returns the last                      ``ownership/ownership_bind.sv``
                    write of the bank's fill (Q^H, R, meta and
                    the per-tone K codes), and a bank's cut is
                    the claimed one until done and the one
                    given with done after it, at two antennas
ownership/look      the rotator's code look-ahead reads a READY unbounded;       ``tb_rotate``, ``tb_top``, ``tb_top_j``:
                    bank or the ACTIVE bank whose packet it     fails on the     ``ownership/look_bind.sv`` into
                    admits, and every AUTO vector is admitted   present RTL, a   ``ank_rotate``
                    with the code read for its own bank, tone   known issue
                    and symbol, at two antennas
klimit              no symbol of a packet carries more K=16     unbounded        ``tb_rotate``, ``tb_top``, ``tb_top_j``:
                    vectors than LIMIT: the count-and-cut                        ``klimit/klimit_bind.sv`` into
                    unit at 2-bit codes and four tones with                      ``ank_rotate``, and in ``tb_qrd`` at
                    free codes, and the rotator's rule                           every size ``ank_qrd_kcut``'s own
                                                                                 ``a_limit_held``
rotate_credit       no admission without a credit, also with    unbounded        ``tb_rotate``, ``tb_top``, ``tb_top_j``:
                    the 512 credits of the eight-stream build                    ``rotate_credit/rotate_credit_bind.sv``
pipeline_order      y input to LLR unit: each vector once, at   unbounded, the   ``tb_top``, ``tb_top_j``:
                    its latency, with its place, bank, pilot    tags by          ``pipeline_order/pipeline_order_bind.sv``
                    mark and codes (in detection order after    k-induction of   into ``ank_core`` and ``ank_ingest_y``,
                    the rotator), K=16 halves paired (2         depth 25, the    with the order at the LLR port and, at
                    antennas, 16-QAM, K up to 16), its K mode   prior's place by admission, the prior's packet, place and
                    and AUTO flag (in AUTO packets the K that   k-induction of   FIFO entry. The tags carry the K mode
                    the held code selects, free from vector to  depth 8          and AUTO flag, and the K at admission
                    vector) and the tuser K code, and the                        is the one the held code selects
                    prior FIFO and join: framed priors offered
                    once, in order, with their fault flags, a
                    prior taken with each vector of an APRIORI
                    packet and no other, and that
                    prior framed for the vector's own packet,
                    tone and symbol
jobdma_axi/limits   at most 16 reads and 16 writes outstanding, unbounded        ``tb_jobdma`` at both sizes, ``tb_top_j``:
                    no address in a soft reset, drained report                   ``jobdma_sva/jobdma_bind.sv`` into
                                                                                 ``ank_jobdma``
jobdma_axi/wlast    WLAST on exactly the last beat of a burst   unbounded        as jobdma_axi/limits
jobdma_axi/route    each write response reaches its unit        unbounded        as jobdma_axi/limits
jobdma_ring         RING_TAIL moves one slot per status         unbounded,       as jobdma_axi/limits
                    response in ring order, never passes        k-induction of
                    RING_FETCH or RING_HEAD and takes RING_HEAD depth 4
                    when a soft reset ends, and a status write
                    follows the job's LLR responses
jobdma_land         beats in flight and held fit the landing    unbounded        as jobdma_axi/limits, and
                    buffer (20 beats), bursts within a page                      ``ank_job_rdissue``'s own assertions
jobdma_soft         soft reset ends within SOFT_RESET_CYCLES    unbounded        ``tb_top_j``: ``jobdma_sva/
                    + 2 clocks of the memory's last answer                       regs_soft_bind.sv`` into ``ank_regs``
jobdma_pread        the prior reader at a 20-beat landing       unbounded        as jobdma_axi/limits, and
                    buffer, jobs with and without APRIORI:                       ``ank_job_pread``'s own assertions
                    beats in flight and held fit, at most 8
                    bursts, bursts within a page, records only
                    of legal APRIORI jobs
jobdma_list         the list reader at a 4-beat landing buffer, bounded,         ``tb_jobdma`` at both sizes, ``tb_top_j``:
                    jobs of 1 to 16 vectors: a y vector of a    depth 17         ``jobdma_sva/jobdma_list_sva.sv`` bound by
                    list job is marked exactly when a reference                  ``jobdma_bind.sv``, with a queue of taken
                    walk of the list beats takes an entry of                     entries in place of the walk, and
                    its index, with its codes, no taken entry                    ``ank_job_lread``'s own assertions
                    is left at a job's last vector, at most
                    PILOT_COUNT entries examined, reads only
                    inside the list
sortnet             each per-path network's output is its       unbounded,       ``tb_sortnet``, ``tb_layer`` at both
                    input of 3 clocks before, permuted and      k-induction of   sizes: ``sortnet/sortnet_check.sv`` on
                    sorted by (valid first, PED, branch rank),  depth 6          every network. The permutation also as
                    3 PED bits, 1, 2, 3, 4 and 6 branches                        ``ank_sortnet``'s own ``a_permutation``
                                                                                 in every bench with a network, the
                                                                                 top-level benches included
prior_line          one freely chosen clock's priors reach      unbounded,       ``tb_prior_line`` at three sizes,
                    every output exactly their offset later,    k-induction of   ``prior_line/prior_line_bind.sv``
                    at two antennas with KMAX 4 and 16 and at   depth 4
                    three antennas
pilot_own           at two antennas: no pilot table entry is    unbounded,       ``tb_top``, ``tb_top_j``:
                    written while a tracked vector of its       k-induction of   ``pilot_own/pilot_own_bind.sv`` into
                    parity is between admission and the last    depth 12         ``ank_core``. The admission rule and
                    pair's phasor read, every tap lands in the                   the parity of the entry read also in
                    slot of its own symbol, a slot is summed                     ``tb_rotate`` and ``tb_rotate_pilot``
                    and cleared only after the last tap of its                   at both sizes: ``pilot_own/
                    symbol and with its entry fully written,                     pilot_admit_bind.sv`` into
                    tracked symbol G + 2 is admitted only after                  ``ank_rotate``. In ``tb_pilot``, the
                    the update of G, and updates run in order                    unit's own assertions
                    of G                                                         (``a_updates_in_order``,
                                                                                 ``a_no_tap_into_owned``,
                                                                                 ``a_entry_owned``)
kcut                per-tone K counts and cut at 2-bit codes    unbounded        ``tb_qrd``, ``tb_qrd_small``,
                    and 5 tones, both banks free within the                      ``tb_qrd_eight``: ``ank_qrd_kcut``'s own
                    QRD's order: at most LIMIT codes below CUT,                  assertions (``a_limit_held``,
                    CUT at most T16 and the largest code that                    ``a_cut_t16``, ``a_cut_largest``) on its
                    fits, done 3 clocks after the last code                      own count of the codes by value
=================== =========================================== ================ ==========================================

Per-tone K proofs
~~~~~~~~~~~~~~~~~

The ownership harness keeps its two-word RAM model and tones below 2 for
Q^H, R and the meta word. Codes go four to a word, so their tones run up to
7, which reaches both code words, the word written with its fourth code and
the part word written at done. The QRD's codes of a fill come in tone order
from tone 0, and none of a bank comes in its done clock, as the interface
states. The code reads are free under the store's rule (a READY or ACTIVE
bank), and the rotator's side of that rule is ownership/look.

ownership/look runs the real rotator with the bank states kept by the
harness. Claims, done pulses and contexts are free, with any K mode and at
most two tones and two symbols a packet, the rotator takes the banks, a bank
is released only after its packet's last vector, and y follows the packet
order. Its first run found a fault in the rotator, after 13 CPU-seconds at
step 25. An AUTO packet of one vector sat READY on bank 0, not yet taken, and
a fixed-K packet READY on bank 1. The look-ahead read bank 0's code, passed
bank 1 and, finding bank 0 READY at its first tone, read the same code again
as the following packet's, so a later AUTO vector would have been admitted
with another vector's code. The rotator now keeps a flag per bank, set when
the look-ahead starts the bank and cleared when the rotator takes it, and
starts a bank only with its flag clear. The proof then passes unbounded (83
CPU-seconds in a run of this task alone on the loaded machine).

The klimit harness runs ``ank_qrd_kcut`` with two banks, 2-bit codes and
four tones a packet. Claims, LIMIT (at most the packet's tones), T16 (at most
the code count) and the codes are free. A bank is claimed only once its cut
is out, and its codes come between its claim and its last code. Once the cut
is out, the harness walks the packet's tones symbol by symbol, gives each
vector K=16 when its code is below the cut, as the rotator does, and asserts
that no symbol exceeds LIMIT. The kcut proof checks the unit's cut itself at
five tones. The vector order proof checks that the
rotator's K is the one its held code selects, and ownership/look that the
held code is the vector's own.

The tasks that per-tone K added or changed, as ``make formal JOBS=3
ONLY=ownership/ownership.sby,ownership/look.sby,pipeline_order/pipeline_order.sby,klimit/klimit.sby,kcut/kcut.sby``
ran them on a machine with a load average of about 55 on 8 processors (470 s
wall, 8.1 CPU-minutes in all):

============================= ================================ ======== ======== ==========
task                          kind                             CPU      wall     verdict
============================= ================================ ======== ======== ==========
ownership:prove               unbounded                        230 s    467 s    proved
ownership:cover               cover, depth 12                  2 s      4 s      covered
ownership/look:prove          unbounded                        83 s     103 s    proved
ownership/look:cover          cover, depth 20                  1 s      4 s      covered
pipeline_order:order          unbounded                        36 s     85 s     proved
pipeline_order:tags           unbounded, k-induction depth 25  128 s    288 s    proved
pipeline_order:prior          unbounded                        7 s      17 s     proved
pipeline_order:place          unbounded, k-induction depth 8   28 s     57 s     proved
pipeline_order:place_cover    cover, depth 16                  9 s      18 s     covered
klimit:prove                  unbounded                        11 s     25 s     proved
klimit:cover                  cover, depth 16                  1 s      2 s      covered
kcut                          unbounded                        19 s     42 s     proved
============================= ================================ ======== ======== ==========

Each proof was seen to fail on a fault planted in a scratch copy of the RTL
under ``build``, never in the tree:

========================= ====================================================== ===========================
proof                     planted fault                                          caught
========================= ====================================================== ===========================
ownership                 a code write reaches a bank in any state               step 1, the code word lands
                                                                                 outside FILLING
ownership                 the cut is taken at done in any state                  step 3, the cut check
ownership                 the code read takes a wrong slot of its word           step 10, the code read data
ownership                 the part word is written at every done                 step 2, the RAM address
ownership/look            none needed, the present RTL fails                     step 25, the code order
pipeline_order:order      a code equal to the cut selects K=16                   step 13, K=16 and the K at
                                                                                 the rotator's output
pipeline_order:tags       the tuser K code set outside AUTO packets              the induction step, at the
                                                                                 LLR unit's link
klimit                    a count one above LIMIT still passes                   step 9, LIMIT exceeded
========================= ====================================================== ===========================

The pilot ownership proof runs the real rotator, the real tap of each pair's
first stage and the real ``ank_pilot``. The layer stages between them are
the fixed-latency delay they are, ``layer_lat(4)`` clocks a stage, carrying
the rotator's sideband. The y vectors follow the framer's order with up to
four tones and four symbols a packet, each bank's context is free but held
for its packet, and resets and credit returns are free. z and the tap's data
are cut, so the accumulators, the CORDIC and the phasor values drop out. The
properties read only the table writes, accumulator hits, sum requests and
slot clears, whose timing does not depend on those values. The harness
counts the tracked symbols and the cleared updates itself and carries each
vector's G along the chain, so a wrong parity or count in the RTL shows up
against it. The phasors are taken as in use from admission until the vector
enters the last pair's first stage, one clock beyond the real read. The proof
runs at KMAX=4, so K=16 halves are left to the simulation assertion, which
holds a K=16 vector's entry one clock longer.

The distinct-key sorter proofs (sorter/sorter and sorter/sorter_long) fix
the parent and branch of every candidate by its lane and slot, as the
specification's candidate index does, so the keys are distinct. They tie
every PED bit above the second to zero, except in the wide task, and each
lane carries at most the branches of the specification's table for the
vector's K. A task of one K mode holds that mode in every clock.

The bounded sorter proofs reach every state that matters. The sorter and a
merge node are pipelines without feedback, so each check depends only on the
inputs of the last LAT + 1 clocks and on data registers that start from free
values, which the first vectors after the reset already cover. A clocked
assertion checks the values of the clock before. The first check of a merge
node therefore comes at depth LAT + 3, and the first vectors after the
sorter's reset are checked within depth 16 at KMAX=16 (LAT of 12) and within
depth 8 at the small build (LAT of 4).

The K-best property at K=8 and K=16
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements ask that every stage keep exactly the K smallest PEDs in
order. The distinct-key proof of the whole sorter decides only at K=4 over
eight lanes and at the small build, so K=8 and K=16 rest on the chain of
decided proofs below. Each link names the proof that carries it.

Keys are distinct. A candidate's key is ``{!valid, PED, parent, branch}``.
The MCU gives the candidates of lane ``l`` in half ``h`` the parent
``{h, l}`` and the branch ranks 0 to 5 in order, so no two valid candidates
of one stage share a parent and branch, and their keys differ even when their
PEDs tie. Invalid candidates all carry the largest key and are
interchangeable, which is why the specification puts them last and says
nothing of their order.

Each lane arrives sorted. A lane's branches leave the MCU in the order of its
table row, and the per-path network then sorts them by (valid first, PED,
branch rank) whatever the penalties of the a priori input. sortnet proves
every network size sorted and a permutation of its input. The wiring does not
depend on the width, and every 0-1 image of an input is an input the proof
covers, so the 0-1 principle carries the order to the 20-bit PED as for the
merge nodes below. ``ank_layer`` asserts the order at the network output
(``a_net_order``) and ``ank_sorter`` at its input (``a_lane_order``).
Without priors the branches already arrive in this order: mcu_order proves
the row an exact argsort of ``|u - R s|``, ``e^2 >> 14`` is monotone in
``|e|``, and ``ank_mcu`` asserts it when the penalty table is zero. The
network then returns them unchanged, which keeps packets without APRIORI
bit-exact.

``ank_sortnet`` asserts that its outputs are its inputs of 3 clocks before,
reordered (``a_permutation``). It counts each output entry among the outputs
and among the delayed inputs and wants the two counts equal, so a lost or
repeated branch fails it, an invalid one included. Because the assertion sits
in the RTL, it runs in every bench that builds a network, at two, four
and eight antennas and in build J, in the simulator of ``make test`` and in
Verilator under ``make coverage``. The network has no reset, so the check
starts 3 clocks after time zero and skips a clock whose delayed sort keys are
unknown.

Each merge node keeps its k smallest. A node is a half-cleaner followed by a
bitonic sorter, so it is a comparator network whose wiring depends on its
sizes alone. sorter/merge_nodes proves every node size of the three builds on
distinct keys with 2 PED bits and a free candidate index. That extends to the
20-bit PED by the 0-1 principle. Take two sorted inputs with any keys and a
threshold t. The images ``[key >= t]`` are two sorted 0-1 lists, and giving
their zeros PED 0 and their ones PED 1 with distinct indices in list order
gives an input that the proof covers, on which the node keeps the k smallest
in order. A comparator network commutes with the monotone image, so the node
puts the right 0-1 image at every output for every t, which means it keeps the
k smallest of the original keys in order.

The tree keeps the k smallest of the union. If A' holds the k smallest of a
set A and B' the k smallest of B, then the k smallest of A' and B' together
are the k smallest of A and B together: an element among the k smallest of
the union has fewer than k elements of A below it, so it is in A' when it
comes from A, and likewise for B. Every node keeps ``min(16, inputs)``, at
least K, so by induction over the levels (lane pairs, pairs of groups, the
final merge) the tree's list holds the ``min(16, candidates)`` smallest
candidates of its clock in order, and its first K are the K smallest. At K=16
the tree does this for paths 1 to 8 and then for paths 9 to 16, and the halves
node merges the two 16-lists with the node proved as ``node_16_16_16``, so the
lemma once more gives the 16 smallest of the stage.

The control around the nodes is proved on two-valued keys. The argument above
needs the right lists to meet: the valid, half and K mode pipelines beside the
tree, the cut to K, a K=16 first half held for one clock and merged with its
own second half only, and K=4 and K=8 lists merged with an empty list.
sorter/sorter01 proves the whole sorter in each K mode and sorter/sorter_mix
with the K mode free per vector, so K=4, K=8 and K=16 vectors follow each
other in any order, both on two-valued keys by the 0-1 principle and both
bounded at depth 18, which reaches every state as said above. The keys do not
steer the control, so two values are enough for it.

With these links the distinct-key proof at eight lanes (sorter/sorter_long) is
no longer needed for K=8 and K=16. It still runs under ``make formal-long``,
where its K=8 task passes at depth 16 and the others stay undecided.

The ring proof holds for rings of up to 8 slots at base 0. Its harness
walks all eight unit pointers over the job table and feeds them to
``ank_job_retire``, so the proof covers the retire unit's own gate. With the
prior reader's two pointers taken out of that gate in a copy of the unit, the
proof fails, and a bounded run of the same harness finds a status request
for a job that the prior reader still rests on at step 11. The harness
asserts, beside the properties, the lemmas that make them inductive. The job
table holds the jobs from RING_TAIL on in ring order, and the retire unit's
state is the status write in flight. In a soft reset RING_TAIL and
RING_FETCH sit at RING_HEAD, and the job table and retire unit are empty from
the second clock of the data path reset. In the clock after a block reset
every register holds its reset value.

The DMA proofs run on its units with the rest of the block modelled in the
harness, and each harness states its assumptions.

``make formal-long`` runs these proofs:

============================ ================================================= ===================================
proof                        property                                          status
============================ ================================================= ===================================
sorter/sorter_long           the whole sorter on distinct keys at eight lanes, k8 passes, k16, mixed and
                                                                               wide undecided, a known issue
                             bounded at 16: K=8, K=16 and K changing between
                             vectors at 2 PED bits, and every K mode at the
                             full 20-bit PED
ownership/ownership_4ant     store ownership at four antennas, unbounded       proved
============================ ================================================= ===================================

With the code arrays and the cut, ``make formal-long
ONLY=ownership/ownership_4ant.sby`` proved the four-antenna task in 1,092
CPU-seconds (1,729 s wall) on the loaded machine.

The four-antenna ownership property also runs in simulation, in ``tb_top`` and
``tb_top_j``, whose full builds have four antennas. Every property bound into
``tb_top`` runs in its eight-antenna build as well.

Protocol models
---------------

``make model`` builds the Murphi models of the build J ring and retire path
with Rumur (Debian package ``rumur``), compiles them with ``-O2 -mcx16`` and
runs each configuration within five minutes. It is not part of CI. A run
fails on any error, a missing tool or a time-out, and each of the five
planted faults must be reported by the checker. The specification's Protocol
models section gives the sizes and what the models leave out.

Line and branch coverage
------------------------

``make coverage`` builds each unit bench and both top-level benches in
Verilator with line coverage, the build S bench at the full, the small and the
eight-antenna size and the build J bench at the full size, and runs on them
the tests of ``make test``. Each bench and parameter set is built once and
shared by its tests, the modules of a bench stay classes of their own so that
the instances of a module share its code, and Verilator's runtime is compiled
once and linked into every bench. Verilator merges the data of all
runs, writes it as an lcov file and annotates the sources, and lcov sums it up
over ``rtl/``. The memory models in ``rtl/macros`` stand in for the platform's
macros and are not counted.

The target is 90% of the lines and 90% of the branches of ``rtl/`` as a whole.
Verilator's lcov file gives a branch for each coverage point on a line that
carries more than one, so the ``if``, ``else`` and ``case`` items of a line
count apart, and so does each instance of a module. The run fails when either
figure is below 90%, when a test fails or leaves no coverage data, when a
cover point that a test requires falls short of its count summed over the
runs of its bench, or when an exclusion no longer matches its line. A test listed in
``dv/coverage/known_issues.txt`` with its reason is reported but does not fail
the run; it must still pass under make test.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one line or range a
row, with the quoted text of its first and last line and the reason. They
become Verilator ``coverage_off`` directives. Verilator places the counter of
a branch after the jump that a ``return`` becomes, so a branch that ends in a
``return`` reads 0 even when it runs. Functions whose branches run in
simulation therefore return through a result variable, and only functions
that run at elaboration and the failure paths of checker functions are
excluded.

Verilator 5.052 takes the negation of an ``inside`` test whose range has a
negative lower bound as true even when the value lies in the range, and an
assertion such as ``x inside {[-16384 : 16384]}`` fails in every coverage run
although it holds in the simulator of make test. Range checks in assertions
must therefore compare against both bounds.

Planted faults
--------------

``make mutants`` checks that the tests notice faults in the RTL. The table
``dv/mutants/mutants.tsv`` holds one-line faults, each with its file and line,
the original and the faulty text, and the test that must catch it. They are
deliberate test bugs: ``run_mutants.py`` applies each row to its own copy of
``rtl/`` under ``build/mutants`` and runs the row's test on that copy, and no
fault is ever a switch in the design. ``make mutants ONLY=43,44`` runs the
listed rows only, and ``JOBS`` sets how many rows run at once (under
``make -j`` the rows take make's job slots instead).

The lines were drawn by ``dv/mutants/draw.py``, which shuffles the candidate
lines with ``shuf`` and the fixed random source ``seed.bin``, takes half of
the rows from lines of control logic, and gives each line the first fault of
its fixed operator list that applies. The table is committed before any of
its rows is run. A row leaves it only when its line is gone or its fault no
longer builds, a row whose line moves follows it, and a later draw only adds
rows.

========== ======================================================= ==========================
rows       drawn from                                              test
========== ======================================================= ==========================
1 to 30    every unit                                              the unit's bench, or
                                                                   ``top_basic`` for the paths
31 to 36   the DMA of build J                                      ``unit_jobdma``
37 to 42   lines that exist only or mainly for eight antennas      the unit's eight-antenna
           (``eight_lines.txt``)                                   bench
43 to 50   lines that exist only or mainly for the a priori input  the unit's full-size bench
           (``apriori_lines.txt``)
51         the retire gate's line on the prior reader's pointers   ``unit_jobdma``
           (``gate_lines.txt``)
52 to 59   lines that exist only or mainly for pilot phase         ``unit_pilot``,
           tracking (``pilot_lines.txt``)                          ``unit_layer_tap`` or
                                                                   ``unit_rotate_pilot``
60 to 67   lines that exist only or mainly for per-tone K          the unit's full-size bench
           (``ptk_lines.txt``)
========== ======================================================= ==========================

The pilot draw names ``unit_rotate_pilot`` for the rotator's rows and
``top_pilot_offsets`` for those of the layer stage (``draw.py --test``),
because ``unit_rotate`` and ``top_basic`` run with PILOT clear. The pilot
unit's rows run on ``unit_pilot`` and those of the R rotation and the pilot
tap on ``unit_layer_tap``.

A row is caught when its test fails a check or stops on an error, and a
bench's cycle watchdog counts as a failure. A copy that does not build and a
run still going after 600 s are not caught. A fault that no test catches
gets a stronger test in its bench, with expected values from the
specification or the model, or is proved equivalent with eqy. At most two
rows of the whole table may instead be waived with a reason in
``waived.txt``, and rows 33 and 65 are. ``equivalent.txt`` gives each proof's top
module, parameters and options. A proof can read more sources, keep a
submodule's ports only, meet the two designs at the top's ports alone (for a
fault that moves registers, or one that is harmless only for what the top's
inputs carry, which a harness under ``dv/mutants`` then supplies), and prove
each net whole rather than bit by bit. A proof fails when it finds a
difference, ends without a verdict or runs past 600 s. A unit's rows run in
CI once it is listed in ``ci_units.txt``, which happens when its own tests
pass.

The rows on the a priori lines:

=== =============================== ======= ========= ==========================================
row line                            kind    result    how
=== =============================== ======= ========= ==========================================
43  ``ank_ingest_p.sv:75``          control caught    ``unit_ingest``: the prior size queue
                                                      never pops, and H and y beats are left
                                                      unsent
44  ``ank_sortnet.sv:123``          control proved    the metric unit gives branch b of a path
                                                      rank b, so no two sort keys tie; proof on
                                                      the ``sortnet_ranked`` harness of every
                                                      network size
45  ``ank_rotate.sv:181``           control caught    ``unit_rotate``: a prior taken without its
                                                      vector
46  ``ank_ingest_p.sv:169``         control caught    ``unit_ingest``: not idle after reset
47  ``ank_job_fetch.sv:168``        data    caught    ``unit_jobdma``: every APRIORI job illegal
48  ``ank_mcu_branch.sv:80``        data    caught    ``unit_mcu``: PEDs differ from the
                                                      reference
49  ``ank_job_pread.sv:171``        data    proved    the record counter is one bit, so adding
                                                      and subtracting one agree
50  ``ank_sortnet.sv:97``           data    proved    the six-branch network's registers move
                                                      but its latency and sort stay
=== =============================== ======= ========= ==========================================

Row 51 (``ank_job_retire.sv:75``, data) turns the prior issue pointer's
inequality into an equality, so a job retires only while that pointer rests
on it. ``unit_jobdma`` catches it (``make mutants ONLY=51``): the first job
never retires and the bench's watchdog ends the regs test.

The rows on the pilot lines:

=== =============================== ======= ========= ==========================================
row line                            kind    result    how
=== =============================== ======= ========= ==========================================
52  ``ank_pilot_tap.sv:60``         control caught    ``unit_layer_tap``: tap records differ
                                                      from the model
53  ``ank_rotate.sv:664``           control caught    ``unit_rotate_pilot``: the look-ahead is
                                                      never valid
54  ``ank_pilot_cordic.sv:175``     control caught    ``unit_pilot``: the rounding step is
                                                      flagged on the wrong steps, entries and
                                                      PILOT_PHASE writes differ and the
                                                      table's assertion fails
55  ``ank_pilot_cordic.sv:123``     control caught    ``unit_pilot``: the CORDIC turns the
                                                      wrong way, PILOT_PHASE writes differ
56  ``ank_layer_rrot_high.sv:35``   data    caught    ``unit_layer_tap``: turned R slices
                                                      differ from the model
57  ``ank_rotate_phase.sv:110``     data    caught    ``unit_rotate_pilot``: z of tracked
                                                      vectors differs from the model
58  ``ank_pilot_acc.sv:131``        data    caught    ``unit_pilot``: PILOT_PHASE writes differ
59  ``ank_rotate.sv:652``           data    caught    ``unit_rotate_pilot``: a look-ahead
                                                      without its vector in the first clock
                                                      after each reset
=== =============================== ======= ========= ==========================================

Rows 53 and 59 were first caught by the rotator's own ``a_ahead_valid``
assertion alone, because ``unit_rotate_pilot`` did not check the look-ahead.
The bench now checks each look-ahead against the vector or half that leaves
``ROT_PILOT_LAT`` clocks later (valid, half, bank, tone, stream count,
permutation, tracked flag and parity), and its own checks catch both rows.

The rows on the per-tone K lines, drawn with ``draw.py --lines
dv/mutants/ptk_lines.txt --count 8`` and run with ``make mutants
ONLY=60,61,62,63,64,65,66,67``:

=== =============================== ======= ========= ==========================================
row line                            kind    result    how
=== =============================== ======= ========= ==========================================
60  ``ank_rotate.sv:300``           control caught    ``unit_rotate``: no AUTO vector at K=16,
                                                      so ready comes in the clock that the
                                                      bench keeps for a K=16 vector's half
61  ``ank_qrd_kcut.sv:138``         control caught    ``unit_qrd``: busy in the second clock
                                                      of the reset
62  ``ank_qrd_kcut.sv:57``          control caught    ``unit_qrd``: the counts stay zero, so
                                                      the cut differs from the reference and
                                                      ``a_limit_held`` fails
63  ``ank_qrd_kcut.sv:101``         control caught    ``unit_qrd``: busy in the second clock
                                                      of the reset
64  ``ank_qrd_kcode.sv:103``        data    proved    the sign bits of e_t run past the sum's
                                                      width and are cut off again, so the
                                                      value is the same
65  ``ank_rstore.sv:296``           data    waived    the part-word flag stays set after its
                                                      flush, but every fill writes a code
                                                      before its done, which sets the flag
                                                      afresh, so it is never read
66  ``ank_out.sv:189``              data    caught    ``unit_out``: a CNT_K16 event in the
                                                      clock after the reset, without a beat
67  ``ank_out.sv:188``              data    caught    ``unit_out``: a CNT_K4 event in the
                                                      clock after the reset, without a beat
=== =============================== ======= ========= ==========================================

Row 65 is not proved equivalent because the equivalence flow meets the two
stores at their ports from free states, where a done with no code since
the claim, which the QRD never sends, shows the difference. The ownership
proof holds on the faulty copy too, since it checks only codes written in
the bank's present fill (it passes on the faulty copy in 180 CPU-seconds).
Rows 2, 10, 17, 22, 27, 36 and 47 followed their lines after the per-tone K
changes, and row 62 followed the count increment into the cut unit's row of
raised counts with the same fault (``make mutants ONLY=61,62,63`` catches all
three again). ``make mutants JOBS=2 ONLY=60,61,62,63,64,65,66,67,2,10,17,22,27,36,47``
took 233 seconds wall and 1.8 CPU-minutes on the loaded machine: 12 rows
caught, row 64 proved equivalent and row 65 waived.

Row 41 of the eight-antenna draw survived its bench until ``qrd_eight`` got the
rank thresholds one above and exactly at ``2 R_mm``. With ``JOBS=3`` on a
loaded machine (load average about 35 on 8 processors), ``make mutants`` took
110 seconds wall for all 58 rows: 52 caught, 5 proved equivalent (rows 7, 13,
44, 49 and 50) and row 33 waived.

Netlists and layout
-------------------

``make pnr`` takes three blocks to routing: build S at the small size whole,
``ank_qrd`` at four antennas and ``ank_jobdma`` of the full build J. Each must
have every net routed, no router DRC violation, no negative setup or hold
slack at the WC and BC corners at 2,604 ps, and a routed netlist proved equal
to its RTL. The proof goes unit by unit. Some operators are modules of their
own for it: the H column scale (``ank_col_scale``), the squarer of the QRD
stages (``ank_qrd_square``), the pilot tap's product by PQ
(``ank_pilot_tap_pq``) and the low and high byte slices of the R rotation's
products (``ank_layer_rrot_low``, ``ank_layer_rrot_high``). Each netlist
module of these leaves is run against its RTL on every input value by the
testbenches in ``dv/leaf`` (2^18, 2^16, 2^20 and 2^24 values), and the units
around them are proved with the leaves as black boxes. The target then runs ``top_small_random_2`` twice at gate level,
on the small build's synthesized netlist (``make gatesim``) and on its routed
netlist (``make gatesim-routed``). Both runs start from X with ``+x_check=1``,
so beside the bit-exact comparison with the model, H and y ready, LLR valid,
``o_irq``, PREADY and PSLVERR must be known in every clock after reset. The
RTL's own assertions and the bound checkers are not part of a netlist, so they
are off in these runs (testbench README, Gate-level run).

Build J cases
-------------

The top-level tests of build J run ``tb_top_j`` (``dv/tbj``) with the AXI4
memory model behind the block, and ``dv/tbj/tests.txt`` lists them with their
knobs. ``gen_topj.py`` writes each job's descriptor, H and y buffers, expected
LLR records and status word from the bit-true model. The testbench posts the
jobs over APB as the ring has room, often while earlier jobs run. Every test
compares each LLR record as it is written and again in memory once its job has
retired, together with the status word and the rest of the descriptor, which
must be untouched. It also checks the bus rules (IDs, burst addresses and
lengths, strobes, W valid from the address to the last beat, status writes in
ring order after the job's LLR responses), that nothing outside the LLR buffers
and status fields is written, RING_TAIL against the status responses to the
clock, INT_STATUS and ``o_irq``, and the statistics counters against the
model's counts.

Every reset of these tests is followed by an access set up in the first clock
after it, with no retry. After a block reset that is the first clock with
``i_rst_n`` high. After a soft reset the bench takes the later of the CTRL
write's access clock and the clock of the last handshake of the drain (the last
R beat, B response or W beat of an issued burst). The drained report follows
in the next clock and the data path reset in the ``SOFT_RESET_CYCLES`` clocks
after that, so the first clock out of the soft reset is the taken clock plus
``SOFT_RESET_CYCLES + 2`` (6). A STATUS read set up two clocks earlier must
still see SOFT_RESET, and every read during the drain must see it too. Where
the test enables the ring in that first clock, the write must be taken and the
next job must run. ``topj_r3``, ``topj_regs`` and the cases that start the ring
at a later slot read STATUS in that clock instead, which must read 0x40.

=============== ================================================================ =========
test            corner                                                           covers
=============== ================================================================ =========
topj_basic      4x4 64-QAM jobs posted two at a time while others run, random
                ready and extra latency
topj_modes      every constellation, K and stream count, both LLR standards,     DR7
                mixed constellations, settings changing job to job, every
                status flag
topj_wrap       a ring of four slots from slot 2 used twelve times, full ring,
                ring-empty interrupt between groups, RING_HEAD above RING_SIZE
topj_errors     SLVERR and DECERR on a descriptor, H, y, LLR and status access,
                zeros for the failed beats, error bits, BUS_ERR
topj_dr5        five illegal descriptors behind a 512-vector job                 DR5
topj_dr4        soft reset inside an LLR burst and with reads at the longest     DR4, DR12
                latency, ENABLE refused in each and taken in the first clock
                after it, then a job
topj_r3         soft reset with RING_TAIL 2, RING_HEAD 5 and job 2 half done,    R3
                STATUS read in the first clock after it, no address issued
                until ENABLE, even with a job posted
topj_reset      block reset in mid-traffic, an access in its first clock, then
                jobs
topj_regs       ring register map and widths, base and size locked by ENABLE
                and BUSY, ENABLE refused in a soft reset and clear in a STATUS
                read set up in the first clock after it, no fetch while ENABLE
                is clear
topj_random     16 random jobs with illegal descriptors and bus errors from
                slot 3, also from a random register state
topj_rate       four jobs of 256 tones x 4 symbols, 4x4 256-QAM K=8, records on  DR11
                at least 97% of clocks from the first record
topj_rate_full  16 jobs of 1,024 tones x 8 symbols, records on at least 97% of   DR11
                clocks from the first read (make long)
=============== ================================================================ =========

The rate tests run against the 200-clock memory with every ready high. They
count the LLR records in the accepted W beats, two per beat and one in an odd
last beat. ``topj_rate`` divides them by the clocks from the first to the last
LLR beat, which leaves out the first job's fetch, H read and QRD, so it
measures what each job change costs. ``topj_rate_full`` divides them by the
clocks from the first descriptor read to the last LLR beat, so the first job's
latency counts against the target as well. Jobs of 1,024 tones with two
symbols are no CI load, because the next job's QRD (2,197 clocks) outlasts the
2,048 vectors of the current job that it overlaps.

The DMA's own testbench (``dv/unit/jobdma``) runs ``ank_jobdma`` against the
AXI4 memory model with a 200-clock latency and a model of the core. Every test
checks each context, H beat, y beat, LLR record and status word, the burst
rules, the write regions, RING_TAIL and the three events. One test runs with
``+test=NAME``, and all of them run by default. ``+seed=N`` seeds the
testbench's own choices and ``+random_rounds=N`` sets the number of random
rounds (12 in CI, a few seconds). Longer runs by hand use more rounds and other
seeds, for example ``+test=random +random_rounds=200 +seed=7``. ``+trace``
prints every APB access, AXI address and event.

=============== ================================================================ ========
test            corner                                                           covers
=============== ================================================================ ========
regs            reset values and field masks, read-only registers, unlisted
                and unaligned addresses, RING_HEAD above RING_SIZE, base and
                size refused while enabled or busy, ENABLE refused during a
                soft reset, RING_HEAD written during a soft reset
streams         stream counts 1 to 4, every constellation and K, sizes changing
                job to job, 1,024 tones and 4,096 symbols
wrap            a ring of four slots used eleven times, the largest ring
                wrapping at slot 4095
full            a full ring, at most eight jobs fetched, refilling while busy
dr5             six kinds of illegal descriptor behind a 2,048-vector job        DR5
desc_err        SLVERR and DECERR on descriptor reads
read_err        H and y read errors, zeros in their place, every vector out
llr_err         LLR write errors in a full burst and an odd last beat
status_err      status write errors, the job still retires
dr4_write       soft reset during an LLR write burst, a job in the first         DR4
                clock after
dr4_read        soft reset with reads waiting at the longest latency, ring       DR4
                registers written during the drain, a job in the first clock
                after
r3              soft reset with RING_TAIL 2, RING_HEAD 5 and job 2 half done     R3
block_reset     block reset in mid-traffic, an access in its first clock, then
                traffic
same_clock      RING_TAIL read back to back while jobs retire, RING_HEAD read
                in the clock after its write
illegal_between illegal descriptors between one-tone legal jobs posted together
                (one, three and two in a row, and one first), at full rate, with
                AW held until every record is buffered and at random timing, no
                write in their LLR buffers, status responses in ring order
status_in_drain soft reset once a status address is accepted, its response at
                the longest latency, also with its W beat held and for an
                illegal job: the job retires in the drain, the jobs behind it
                are cancelled without a status write
soft_repost     soft reset with descriptor, H and y reads at the longest
                latency, RING_HEAD moved back or RING_SIZE written in the drain,
                the same slots posted with new buffers and ENABLE in the first
                clock after, no access to the cancelled jobs' buffers
late_llr_b      a job's last LLR response held 2,500 clocks while the next
                job's bursts go, its status address only after that response
no_starve       twelve jobs with and without priors and an illegal one against
                read latencies of 20 to 620 clocks a burst, so that bursts of
                different IDs return in any order, and random stream rates:
                every job completes, and every job's first prior read comes
                after its last H read
pilot_list      jobs with and without pilot lists alternating, with rising
                lists, lists with entries out of order and out of range between
                good ones, a list of every vector, PILOT with a count of 0 and
                priors on some jobs: every y vector's mark and codes against
                the bench's own walk of the list, PILOT and PILOT_ERR in the
                status, a list read granted while y asks
pilot_illegal   a count one above the vector count and of 2^31 (illegal, no
                write in the LLR buffer), a count equal to it (every vector
                marked), PILOT_COUNT ignored without PILOT
pilot_err       SLVERR and DECERR on list beats: LIST_ERR, no entry of the
                failed beat or later taken, every vector out, the bus-error
                event
pilot_pages     lists that start below a 4 KB line and run across it
pilot_soft      soft reset with list reads at the longest latency, the same
                slots posted again with new lists, no access to the cancelled
                jobs' lists
random          12 rounds of random rings, sizes, latencies, ready rates and
                errors on fixed seeds
pilot_random    6 more rounds of the same kind with half the jobs taking pilot
                lists of every style
kauto           AUTO descriptors with T16, T4 and SHARE16 at 0, 64, 65 and 127,
                fixed-K descriptors with those bits above 64 legal, and AUTO
                jobs mixed with fixed-K jobs moving all their data
h_pace          six APRIORI jobs against a 20-clock memory and a core that takes
                every beat at once: the H bursts of later jobs keep to the pace
                that the y vectors taken allow, which the bench checks on every
                H burst of every test
=============== ================================================================ ========
