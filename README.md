# Ankogel-MIMO

Release 1.0, with the eight-stream build, the a priori input and pilot phase
tracking added since.

Ankogel-MIMO is a soft-output K-best MIMO detector for OFDM receivers, written
in SystemVerilog for one 384 MHz clock on ASAP7. It takes a channel matrix per
tone and a received vector per tone and symbol, and returns max-log LLRs for
up to four spatial streams, or eight in the eight-stream build, with QPSK to
256-QAM per stream and a list size K of 4, 8 or 16. An MMSE-extended sorted QR decomposition on a CORDIC array
fills a ping-pong store while the previous packet is detected by a real-valued
K-best pipeline of two layers per antenna with ordered partial expansion and a
distributed sorter. For iterative detection and decoding a packet can also
bring a priori LLRs from the decoder, one per coded bit, and then returns
extrinsic LLRs. With pilot phase tracking the detector measures one phase per
stream from the pilot tones of each symbol and turns R and z of later symbols
by it, so that streams from users with their own oscillators stay detectable
to the last symbol of a long packet without a new QR decomposition.

```
 APB ==> ank_regs -- context --+                                           o_irq
                               v
 H ===> ank_ingest == H ==> ank_qrd ==> ank_rstore -- bank 0 | bank 1
 y ===>     ||                            | Q^H, meta      | R slices
 prior =>   ||                            |                |
            ++======== y ============> ank_rotate == z ==> layer 1 ==> ... ==> layer 8
                                        ^    ^            (ank_mcu, ank_sorter, ank_paths)
                                        |    |  phasors       |  pilot taps         |
                                        |    +----------- ank_pilot <--------+      |
                                        |                                           |
                                        +---- credits ---- ank_out <== ank_llr <====+
                                                              ||
                                                              ++==> LLR

 build S: H, y, prior and LLR are AXI4-Stream ports
 build J: ank_jobdma feeds H, y with its pilot marks and priors, and takes the LLRs

            +------------------------------ ank_jobdma ---------------------------+
  AXI4 <==> | ank_job_axi <== ank_job_fetch (descriptors) -- context --> ank_ingest |
  512-bit   |      ^ ^ ^   <== ank_job_hread  (H landing buffer) == H ==>          |
  master    |      | | |   <== ank_job_yread  (y landing buffer) == y ==>          |
            |      | | |   <== ank_job_pread  (prior landing buffer) == prior ==>  |
            |      | | |   <== ank_job_lread  (pilot list) == marks on y ==>       |
            |      | | +===> ank_job_llrwr  (write buffer)      <== LLR ==        |
            |      | +-----> ank_job_retire (status, RING_TAIL)                   |
            |      +-------- ank_job_regs   (ring registers on APB)               |
            +--------------------------------------------------------------------+
```

Build S (`ank_mimo_s`) has AXI4-Stream inputs for H, y and priors, an
AXI4-Stream LLR output and an APB register port. Build J (`ank_mimo_j`) is the same core with
a 512-bit AXI4 master instead of the streams: software places jobs in a ring
of descriptors in memory, and the block reads each job's H and y, writes the
LLRs and a status word back and advances the ring. Both builds are
parameterized by antenna count, largest constellation and largest K, with
every unit sized by those parameters.

| build | antennas | constellations | K | tops | stream ports (H, y, prior, LLR) |
|---|---|---|---|---|---|
| full | 4 | QPSK to 256-QAM | 4, 8, 16 | build S and build J | 256, 128, 256, 256 bits |
| small | 2 | QPSK, 16-QAM | 4 | build S and build J | as the full build |
| eight-stream | 8 | QPSK to 256-QAM | 4, 8, 16 | build S only | 512, 256, 512, 512 bits |

The eight-stream build (`ank_mimo_s` with `N_ANT=8`) detects up to eight
streams over 16 real layers at one vector per clock at K=8, with four H beats
per tone. Build J refuses eight antennas at elaboration, because its one
512-bit memory port cannot carry eight-stream traffic at one vector per
clock.

## Documents

| document | content |
|---|---|
| [doc/spec.rst](doc/spec.rst) | the design and every number format, bit-true, for every antenna count, and the structure of the DMA |
| [doc/interface.rst](doc/interface.rst) | ports, stream beats, registers, memory formats and ring rules of every build |
| [doc/design_review.rst](doc/design_review.rst) | review findings, fixes and the tests that cover them |
| [doc/test_plan.rst](doc/test_plan.rst) | tests, cover points and what each covers |
| [dv/model/README.rst](dv/model/README.rst) | reference models and the test case format |
| [dv/tb/README.rst](dv/tb/README.rst) | the top-level testbenches, the AXI memory model and their tests |
| [tools/README.rst](tools/README.rst) | which tool runs each step, with versions |
| [sw/ank_regs.h](sw/ank_regs.h) | register header for software |

## What works now

- Build S end to end through every unit: ingest with block-floating-point
  normalization and noise-term derivation, the sorted MMSE QRD, the ping-pong
  store, the rotator, eight K-best layer stages, max-log LLRs and the credited
  output FIFO.
- Build J end to end: descriptor prefetch and legality checks, H and y readers
  with 1 KB bursts (up to 16 outstanding, never across 4 KB, y first, issued
  only into landing-buffer room), the LLR writer with bursts issued only when
  buffered, retirement in ring order after every response, error responses
  replaced by zeros and reported in the status word, ring interrupts, and the
  soft-reset drain that cancels unretired jobs.
- Every constellation from QPSK to 256-QAM per stream, mixed across streams,
  K of 4, 8 and 16 (K=16 at one vector per two clocks), both LLR bit
  mappings (IEEE 802.11 and 3GPP TS 38.211).
- The small build (2x2, 16-QAM, K=4) is a real 2x2 detector: a 4x2 extended
  QRD, four layer stages, four-lane lists and LLR trees for the bits that
  exist.
- The eight-stream build: a 16x8 extended QRD that takes a matrix every four
  clocks with each CORDIC doing four operations of it, the store of eight Q^H
  rows and eight R slices, 64 products a clock in the rotator, 16 layer
  stages, 64 LLRs a vector, a 512-entry output FIFO and the register fields of
  streams 4 to 7. The RAMs of the full and small builds keep exactly their
  bits, because every RAM word is packed to the build's own antenna count.
- The a priori input in every build, with no build parameter. A packet with
  CFG_MODE bit 9 (APRIORI) takes one prior beat per vector in the LLR beat's
  format, on the prior stream in build S (its own framer and FIFO, neither
  stream's ready waiting on the other) or from PRIOR_ADDR in build J. Priors
  become PED penalties per stage, a per-path sorting network orders each
  path's branches before the merge tree, and the LLR unit returns extrinsic
  LLRs (tuser bit 27 in build S, EXTR in build J's status word), with the
  clip rule of DR19 for bits that have no counter-hypothesis. Packets without
  APRIORI give exactly the LLRs of release 1.0. The sorting network adds 3
  clocks to every layer stage of every build, with or without priors, so the
  pipeline latency is 24 clocks longer at 4x4, 12 at 2x2 and 48 at eight
  antennas (DR23).
- Build J reads priors with a prior reader beside the y reader (1 KB bursts,
  at most 8 outstanding per reader and 16 in all, read priority y, then
  priors, then H). The prior reader starts a job only once every H burst of
  that job has been granted, so at start-up the first QRD is not held back
  by priors, and while an APRIORI job's y streams the H reader keeps at most
  3 bursts of a later job in flight, so the priors keep their share of the
  bus. With priors, build J runs at one vector a clock only from 5 symbols a
  packet up, because a vector then needs 48 + 64/S bytes of reads on the
  64-byte bus.
- Pilot phase tracking in every build, with no build parameter. A packet with
  CFG_MODE bit 10 (PILOT) takes pilot marks and per-stream pilot codes on the
  y stream's tuser in build S, or from a pilot list after the y buffer in
  build J (descriptor offset 44 holds the entry count). The first stage of
  each pair taps every pilot vector, ank_pilot sums the taps per stream after
  each tracked symbol, finds the residual angle with a vectoring CORDIC and
  runs a first-order loop of gain 2^-g (PILOT_GAIN), and the rotator and the
  pairs turn z and R of the symbol two later by phasors from a quarter-wave
  table. PILOT_PHASE0 to 7 give each stream's latest estimate, and pilot
  vectors leave with LLR tuser bit 28 (build J: the PILOT status bit). Packets
  without PILOT give exactly the LLRs of the builds before it. The phase
  multiply adds 2 clocks to the rotator in every build and mode, so the
  pipeline latency is 2 clocks longer (a deliberate change, see the
  specification's Pipeline latency).
- Framing by count with protocol errors, soft reset, statistics counters that
  never drop an event, and interrupts.
- The top-level tests compare every LLR beat (build S) and every LLR record and
  status word in memory (build J) bit-exactly with the bit-true model, with
  random input gaps, random output backpressure, a memory model with random
  latency, reordering, interleaving and error responses, and resets in
  mid-traffic. The accuracy targets are measured on the LLRs that the RTL
  puts on its output port.

The 2x2 16-QAM K=4 build (whole), ank_qrd alone at four antennas and
ank_jobdma alone are taken to routing by make pnr. The full-size builds S and
J go through make synth. The eight-stream build is not laid out: it is far
past 40,000 cells, and the small build and ank_qrd at four antennas route the
same RTL. make synth-eight synthesizes it unit by unit (see the results).

## Running

```
make lint         # Verilator -Wall and slang on both builds, full and small, and the eight-stream build
make test         # model tests, unit benches and top-level tests of every build
make elab         # synthesis reads every build: no latch, loop, undriven or multiply driven net
make coverage     # line and branch coverage of rtl/ in Verilator over the tests of make test
make formal       # proofs of ordering, ownership, the sorter, the MCU order and the descriptor ring
make mutants      # planted faults on copies of the RTL (ONLY=ids for some rows)
make formal-long  # the longer proofs of dv/formal/long_proofs.txt, an hour of CPU time a task (ONLY=files for some; outside CI)
make model        # Murphi models of the descriptor ring (outside CI)
make long         # throughput runs and long random seeds (outside CI)
make accuracy     # BER and LLR agreement on 200,000 vectors through the RTL, 4x4, 8x8, 4x4 with priors, 4x4 with drifting phases and pilot tracking, then the float K-best against the exact soft-in soft-out detector (outside CI)
make synth        # slow-corner synthesis of units and tops (outside CI)
make synth-eight  # slow-corner synthesis of the eight-stream build, unit by unit (outside CI)
make pnr          # layout, equivalence and the gate-level run (outside CI)
make gatesim      # the gate-level run on the synthesized small build alone (outside CI)
make gatesim-routed # the same on the routed small build, after make pnr (outside CI)
make eq-selftest  # both equivalence steps on a small design with known verdicts (outside CI)
make eq-only      # the RTL-to-netlist proof of chosen units of one block alone, EQ_BLOCK= and EQ_ONLY= (outside CI)
make ci           # the CI stages side by side: lint, test, elab, mutants, coverage and formal
```

`make test` is the test command. CI runs `bash .ci/run`, which installs what
is missing (lcov, g++, NumPy) and runs `make -k -j$(nproc) --output-sync=recurse ci`:
lint, test, elab, mutants, coverage and formal side by side under one make
jobserver, the longest jobs first. Each stage prints its output whole when it
ends, with its wall and CPU time, and a failed stage fails the run. Under
`make -j` the runners share make's job slots; otherwise `JOBS` sets their
count. Generated vectors are kept in `build/vectors` for every stage that
runs the same case. make model needs the Debian package rumur. make synth, make pnr
and make gatesim need `FLOW_HOME` to point at OpenROAD-flow-scripts and the
team's synthesis, layout and equivalence tools, which [tools/](tools/) names
with their versions. Job counts follow `nproc` and can be set with `JOBS`.

## Measured results

Every figure below was measured by the make target named with it, on the
RTL of this commit unless the row says otherwise. Synthesis figures are the
synthesis tool's own estimates, and layout figures come from the routed
database of make pnr.

| figure | target | measured | make target |
|---|---|---|---|
| unit benches, top-level tests and model tests | all pass | 134 of 134 pass in the .ci/run of a clean clone with an empty HOME: the model tests (158 cases, the exact soft-in soft-out detector's among them), the unit benches and the top-level tests of build S at the full, small and eight-antenna sizes and of build J, 39 of them with priors; every build S LLR beat and every build J record and status word bit-exact with the model | make test |
| CI run | about half an hour on 8 cores, at most 90 minutes on 2 | On 2 cores it passed in 4,417 s wall (74 minutes) and 144 CPU-minutes, from a clean clone with an empty HOME held to two of the machine's eight cores (taskset, nproc 2): by stage, lint 2.9, elab 0.2, mutants 7.1, formal 35.7, test 24.2 and coverage 73.8 CPU-minutes. On six of the machine's eight cores (taskset, nproc 6), from another clean clone of the same commit and beside the two-core run and one proof, it passed in 3,165 s wall and 160 CPU-minutes: by stage, lint 3.5, elab 0.2, mutants 8.9, formal 35.2, test 35.4 and coverage 76.5 CPU-minutes. Before the simulator's work cache, the faster solvers of three sorter proofs and -O1 on the top-level coverage benches, a clean run on 8 cores took 2,623 s and 212 CPU-minutes (test 45.3, formal 44.1, coverage 111.0). No quiet 8-core run of this commit was measured; its 144 to 160 CPU-minutes give about 20 to 25 minutes there | bash .ci/run |
| throughput, build S, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, no backpressure | at least 97% of clocks deliver a vector | 98.20% (131,072 vectors in 133,468 clocks from the first input beat), 24 clocks more than release 1.0's 133,444 because the sorting network lengthens the pipeline (DR23) | make long (top_rate_full) |
| throughput with APRIORI, build S, the same load with Gaussian priors | at least 97% | 98.20% (131,072 vectors in 133,468 clocks from the first input beat) | make long (top_prior_rate_full) |
| throughput, build J, the same load against a 200-clock memory, ready always high | at least 97% of clocks deliver a vector | 97.88% (131,072 records in 133,907 clocks from the first read), against 97.90% at release 1.0, the difference being the longer pipeline of DR23 | make long (topj_rate_full) |
| throughput with APRIORI, build J, the same load with priors against the 200-clock memory | at least 97% | missed after two attempts: 96.80% (131,072 records in 135,406 clocks from the first read, 99.10% from the first record), from 94.01% before the H burst cap, see the known issues | make long (topj_prior_rate_full) |
| throughput, eight-stream build, 16 packets of 1,024 tones by 8 symbols, 8 streams of 256-QAM, K=8, no backpressure | at least 96% of clocks from the first input beat, at least 99.5% from the first LLR beat to the last | 96.47% (131,072 vectors in 135,869 clocks from the first input beat) and 100.00% from the first LLR beat before the a priori input; not run again without priors on this commit | make long (top_eight_rate_full) |
| throughput with APRIORI, eight-stream build, the same load with priors | at least 96% from the first input beat, at least 99.5% from the first LLR beat | 96.44% (131,072 vectors in 135,917 clocks from the first input beat) and 100.00% from the first LLR beat | make long (top_eight_prior_rate_full) |
| QRD of 1,024 tones, full and small build | at most 2,200 clocks | 2,187 clocks (full) and 2,101 (small) from the first matrix into the QRD, plus 4 of ingest | make test (unit_qrd, unit_qrd_small) |
| QRD of 1,024 tones, eight-stream build | at most 4,500 clocks | 4,447 clocks from the first matrix into the QRD, 4,454 from the first H beat | make test (unit_qrd_eight) |
| BER, 4x4 64-QAM i.i.d. Rayleigh, 200,000 vectors, full build S, K=8 | at most 1.1 times the float K=8 model | 1.0019 times: RTL BER 0.01111 against 0.01109 over 204,800 vectors (25 packets of 1,024 tones by 8 symbols) at 25.58 dB, from the LLRs at the RTL's output port, equal to the bit-true model's BER; make accuracy from a fresh clone with an empty HOME, 8 jobs beside other jobs, 2,420 s wall and 2,940 CPU-seconds | make accuracy |
| LLR sign agreement where the float LLR exceeds 2, 4x4 | at least 99.5% | 99.999% of 4,788,118 bits, same run | make accuracy |
| BER, 8x8 64-QAM i.i.d. Rayleigh, 200,000 vectors, eight-stream build, K=8 | at most 1.1 times the float K=8 model | 1.0073 times: RTL BER 0.01019 against 0.01011 over 204,800 vectors at 24.76 dB, equal to the bit-true model's BER, on the RTL of this landing; the eight-stream step of make accuracy run alone in a clone with an empty HOME, at the operating point that the search of the earlier fresh-clone run had found (SNR_EIGHT=24.76), 52 minutes and 69 CPU-minutes beside other jobs. Before the a priori input: 1.0062 at 24.79 dB | make accuracy |
| LLR sign agreement where the float LLR exceeds 2, 8x8 | at least 99.5% | 99.988% of 9,672,401 bits, same run (99.989% before the a priori input) | make accuracy |
| the 4x4 targets on one packet of 1,024 tones by 8 symbols | as above | ratio 0.9913, agreement 99.997% | make test (top_accuracy) |
| posterior BER with APRIORI (sign of L_E + L_A), 4x4 64-QAM i.i.d. Rayleigh at 25.58 dB, Gaussian priors of sigma 2 quantized to the prior format, clip level at reset, 204,800 vectors through the RTL | at most 1.1 times the float K=8 model with priors | 1.0021 times: RTL BER 0.001473 against 0.00147, equal to the bit-true model's, every LLR beat of the 8 simulations bit-exact with the model; from a fresh clone with an empty HOME, the step of make accuracy run with the Makefile's own command after the 4x4 step (1,389 s wall, 2,739 CPU-seconds) | make accuracy |
| extrinsic sign agreement with the float K=8 model with priors where its extrinsic exceeds 2, same run | at least 99.5% | 100.000% of 4,884,409 bits | make accuracy |
| float K-best with priors against the exact soft-in soft-out detector, 2x2 16-QAM at 20.81 dB, sigma 2, 20,000 vectors (reported, no target) | reported | extrinsic sign agreement where the exact extrinsic exceeds 2: 99.984% at K=4 and 100.000% at K=16 of 157,883 bits; extrinsic BER 0.004675 at K=4, at K=16 and exact; posterior BER 0.002606, 0.002437 and 0.002437; fresh clone, empty HOME | make accuracy |
| line and branch coverage of rtl/ | 90% each | 99.9% of lines (2,888 of 2,892) and 92.9% of branches (51,437 of 55,365) as lcov counts Verilator's data, over 133 simulation tests of make test, the eight-antenna top-level tests among them, in the six-core CI run above, 19 exclusions with reasons, every required cover point reached; ank_core, ank_mcu, ank_mcu_u, ank_pkg, ank_qrd_pass and ank_ram_sp are below 90% of branches (see the known issues) | make coverage |
| proofs in CI | all decided and passing | 59 of 59 tasks pass in 1,695 s wall and 34.6 CPU-minutes in the six-core CI run above (6 at a time in make's job slots beside the other stages), the longest (merge_nodes node_16_16_16) in about 315 to 350 CPU-seconds of its 600: the vector order proof from the y input through the LLR unit (unbounded, 2 antennas, 16-QAM, K up to 16) with its prior tasks, among them the place task (unbounded, k-induction of depth 8) that carries each prior's packet, tone and symbol from its framer to admission, the DMA ring-order proof (unbounded, k-induction of depth 4), the per-path sorting network, the prior delay lines, the prior reader, the whole sorter on distinct keys of 2 PED bits at K=4 over eight lanes and at the small build, every K mode on two-valued keys, the K mode free per vector, every merge node, the MCU order, output order and release bound, ownership, credits (also at 512 entries) and the other DMA proofs | make formal |
| longer proofs | all decided and passing | the whole make formal-long from a fresh clone with an empty HOME, beside other jobs, ran to its end in 4,811 s wall and 281 CPU-minutes: the four-antenna ownership proof passes, unbounded, in 2,435 CPU-seconds (3,566 s wall), and the four distinct-key sorter tasks at eight lanes stay undecided after their hour of CPU time each with the solver of that run, as listed in the known issues (the run reports them as known issues and exits 0). The K=8 task has since passed with Bitwuzla (see the known issues); no whole make formal-long has run with that solver | make formal-long |
| planted faults, 30 drawn across the units, 6 more in the DMA, 6 at eight antennas and 8 over the a priori input | each caught or proved equivalent, at most two waived | 49 rows: 43 caught by their tests, 5 proved equivalent (rows 7, 13, 44, 49 and 50) and 1 waived (row 33), in the CI run above | make mutants |
| descriptor-ring protocol models | no error, no deadlock | 15 of 15 runs pass with the prior reader in the ring model: 9 configurations of the ring and retire models and 6 planted faults that each model must report | make model |
| layout, small build S whole (2x2, 16-QAM, K=4) | every net routed, no DRC, no negative setup or hold at WC and BC at 2,604 ps | met on the RTL of this landing: 282,556 cells (+21.6% against 232,408 before the a priori input), 52% utilization, 0 DRC, 0 unrouted, setup WNS +69.3 ps and hold +41.4 ps at WC, +641.5 ps and +17.4 ps at BC, with the RAM macros placed by syn/pnr/macro_columns.tcl; make pnr from a fresh clone with an empty HOME, beside other jobs | make pnr |
| layout, ank_qrd at four antennas | as above | met on the RTL of this landing: 796,289 cells (+2.2% against 778,823 before the a priori input, which adds the context's APRIORI bit), 53% utilization, 0 DRC, 0 unrouted, setup WNS +103.6 ps and hold +27.2 ps at WC, +628.6 ps and +15.4 ps at BC, from the netlist synthesized with the QRD's stages, chains, passes and CORDICs kept as units (858,887 cells before layout); the block's layout and gate steps of make pnr, run on their own from the same fresh clone with an empty HOME in 29 minutes, 7.9 GB | make pnr |
| layout, ank_jobdma | as above | met on the RTL of this landing: 62,218 cells (+21.6% against 51,166 before the prior reader), 58% utilization, 0 DRC, 0 unrouted, setup WNS +77.8 ps and hold +18.4 ps at WC, +580.8 ps and +11.6 ps at BC; make pnr from a fresh clone with an empty HOME | make pnr |
| routed netlists equal to the RTL | each proved | ank_jobdma proved in all three steps (its RTL against its netlist, flat against hierarchical, routed against flat). The small build: flat against hierarchical and routed against flat proved, and 62 of its 63 kept units proved equal to their RTL, with ank_ingest undecided (see the known issues). ank_qrd: flat against hierarchical and routed against flat proved, and 61 of its 62 kept units (stages, chains, passes and CORDICs) proved equal to their RTL, with stage 0 undecided after two attempts (see the known issues). From a fresh clone with an empty HOME, beside other jobs; the second attempt at stage 0 by make eq-only | make pnr |
| gate-level run, small build's synthesized and routed netlists | one top-level test bit-exact, control outputs known out of reset from X | top_small_random_2 passed on both netlists of the RTL of this landing: 3,628 checks bit-exact each, control outputs known in all 10,772 clocks after reset | make gatesim, make gatesim-routed |
| clock, slow corner, full build S | 384 MHz (2,604 ps) | met with 12 ps to spare: 1,501,903 cells and 348,756 registers, +14.8% cells and +17.0% registers against the eight-stream landing's 1,307,737 and 298,014, with 11 more fakeregfile_128x64 for the prior delay lines (176 fakeram7_128x64, 40 fakeram7_256x32, 21 fakeregfile_128x64); the same figures again from a fresh clone with an empty HOME on eight threads beside other jobs (18 minutes, 6.6 GB) | make synth |
| clock, slow corner, small build S | 384 MHz | met with 21 ps to spare: 218,968 cells and 51,772 registers, +23.9% cells and +35.8% registers against 176,728 and 38,113 before the a priori input (the prior delay lines are flops at this size, the sorting networks and the longer stage delays add the rest), with the same RAM macros (48, 16 and 4); the same figures again from a fresh clone with an empty HOME | make synth |
| clock, slow corner, ank_qrd at four and at two antennas | 384 MHz | met with 22 ps (595,069 cells, 128,490 registers) and 28 ps (91,847 cells, 16,917 registers) to spare, from a fresh clone with an empty HOME; the earlier runs on the same RTL gave 17 ps (593,759 cells) and 48 ps (92,543 cells), and under the release's constraints and RTL 20 ps (591,016 cells) and 7 ps (88,405 cells) | make synth |
| clock, slow corner, full build J and ank_jobdma | 384 MHz | met with 7 ps to spare: 1,543,820 cells and 358,956 registers, +14.4% cells against release 1.0's 1,349,191 (+8 ps then), with 176 fakeram7_128x64, 40 fakeram7_256x32, 45 fakeregfile_128x64 and 8 fakeregfile_64x64 (29 minutes, 6.2 GB). ank_jobdma alone met with 7 ps to spare (40,659 cells, 10,292 registers, 24 fakeregfile_128x64 and 8 fakeregfile_64x64; +4 ps at release 1.0). Every other unit of the list meets 2,604 ps, ank_prior_line with 847 ps to spare (18,570 cells, 11 fakeregfile_128x64). From a fresh clone with an empty HOME on eight threads beside other jobs | make synth |
| clock, slow corner, eight-stream build S | 384 MHz | met unit by unit, and every path between units fits by [syn/eight_boundaries.rst](syn/eight_boundaries.rst), which splits the period between the two units for the connections that the unit figures alone do not show to fit (every split run met, 0 to +50 ps). Units, with the figures before the a priori input in parentheses: ank_qrd 2,483,636 cells and 612,813 registers +8 ps (2,490,500, +12), ank_ingest 82,675 +9 (+17), ank_rotate 174,213 +5 (+5), ank_rstore 16,743 +529 (+547), ank_prior_line 22,439 +596 (new), ank_layer stages 1, 2, 15 and 16 at 39,136 +22, 109,759 +1, 155,612 +23 and 109,594 +8 cells (+1, +10, 0 and +3; stage 15 had 129,347 cells), ank_llr 182,614 +42 (+10), ank_out 5,980 +64 (+512), ank_regs 2,004 +111 (+101). From a fresh clone with an empty HOME; ank_qrd took 27 minutes and 9.9 GB | make synth-eight |

## Known issues

| issue | reason |
|---|---|
| build J with priors misses its throughput target (make long, topj_prior_rate_full: 96.80% against 97%, best of two attempts) | first, address priority alone left H about a third of the read data while the next job's H streamed, because the memory returns the due bursts of every ID in turn, and records fell to 83 to 90% of clocks at each job change (94.01%). The H reader is now capped at 4 bursts in flight while an APRIORI job's y streams and H works on a later job, which removed the loss at job changes (99.10% from the first record). What remains is start-up: the y and prior readers take all 16 read slots before job 0's H, which delays the first QRD by about one memory round trip (3,140 clocks from the first read to the first record against 2,842 without priors), about 280 clocks more than 97% allows. Holding the prior reader until H has reached its job is the likely fix, not built. The test stays in make long and in dv/known_issues.txt |
| the DMA's ring proof takes the retire gate from its own harness | removing the prior reader's pointer from the retire unit's gate was not caught by the ring proof, which models that gate in its harness; the DMA bench's prior_skip test covers the case, but a fault that opens the gate for one clock is not found by any check |
| the ring model sets APRIORI on every other job | software in the Murphi ring model may not choose APRIORI freely, to keep each run under five minutes |
| six eight-antenna tests with priors run only under make long (top_eight_prior_mixed, top_eight_prior_stall, top_eight_prior_alternate, top_eight_prior_late, top_eight_prior_proto_both and top_eight_prior_reset_mid) | each eight-antenna top-level run is a large simulation, which would take CI further past its budget; their corners run in CI at the full and small sizes |
| the small build's and ank_qrd's routed netlists are not proved equal to their RTL as a whole (make pnr fails) | the unit-by-unit step leaves ank_ingest of the small build undecided after two attempts: 130 compare points of the first clock open, every bit of the H normalization's product register (s2_prod_r), first after an hour of wall time (479 CPU-seconds), then at its 1.5 GB memory share after 1,179 CPU-seconds. In ank_qrd, stage 0 (ank_qrd_stage with STAGE=0, 14,860 cells) stayed undecided in two attempts: first after 1,214 CPU-seconds with 78 compare points open, every bit of its squarer register (square_r), then with the synthesis stages of the module alone as hints after 7,193 s wall and 8,553 CPU-seconds (2.3 GB) with 39 points open, of which the report names eight, square_r[1] bits 15 to 17 and 19 to 23 (make eq-only EQ_BLOCK=qrd EQ_ONLY=ank_qrd_stage@STAGE=0 EQ_WALL_S=7200 repeats it). Both open sets are the squarer's product bits, where the netlist's adder tree and the RTL's multiplication do not match structurally. The other 61 units of ank_qrd and the flat and routed steps of both blocks are proved |
| the eight-stream top is synthesized unit by unit, not in one piece | ank_qrd alone at eight antennas needs 10 GB and took 27 minutes, and runs of it were killed by the out-of-memory killer at 10 GB beside other jobs; the whole top would need about 20 GB free. The paths between units are checked from the units' estimates and, where those do not show a fit, by splitting the period between the two units (syn/eight_boundaries.rst); layer stages 3 to 14 take the figures of the synthesized stages of their parity, and stage 3 was synthesized in the splits |
| the eight-stream build is not laid out | it is far past 40,000 cells, and the small build and ank_qrd at four antennas route the same RTL |
| six files are below 90% branch coverage: ank_core, ank_mcu, ank_mcu_u, ank_pkg, ank_qrd_pass and ank_ram_sp | lcov counts each instance's branches apart, and most of the missed ones are fixed by a parameter of that instance (ROOT, FIRST, PAIR, LEVEL, BUILD_J); the others are the KMAX of 8 or less in kmode_limit, which no shipped build has, and an illegal constellation in ank_mcu that never arrives |
| the whole-sorter proof on distinct keys at eight lanes for K=16, with changing K and at the full PED width (dv/formal/sorter/sorter_long.sby), stays undecided and runs only under make formal-long | with Yices its four tasks gave no verdict after an hour of CPU time each in a whole make formal-long run. With Bitwuzla, which the file now names, the K=8 task passed at depth 16 in 1,822 CPU-seconds, run alone with sby; the K=16 task had no verdict at its last step after an hour and a half of CPU time, and the mixed and wide tasks none at step 14 after an hour and a half of wall time beside other jobs, when they were stopped. It is not needed for the K-best property: the test plan's section on that property carries K=8 and K=16 from decided proofs (every merge node on distinct keys, the 0-1 principle, the union lemma over the tree, and the whole sorter on two-valued keys in each K mode and with the K mode free per vector) |
| the four-antenna ownership proof runs only under make formal-long | it takes 35 to 41 CPU-minutes (2,105, 2,471 and 2,435 CPU-seconds in three runs), and make formal proves it at two antennas. With an hour of wall time a task it was once stopped undecided on a loaded machine, so make formal-long now gives each task an hour of CPU time and at most three hours of wall time |
| the proofs carry a prior from its framer to admission and through the delay lines, not through the rotator | the place task of the vector order proof follows each prior's packet, tone and symbol to admission, and prior_line proves the delay lines from the rotator's writes to every reader. The rotator's permutation of the prior bytes into detection order and its split by the packet's standard are checked only in simulation (the rotate unit bench and every top-level test bit-exact with the model) |
| the per-path sorting network's concurrent check (sortnet/sortnet_check.sv) runs only in the sorting-network and layer benches at two and four antennas | at eight antennas and in the top-level benches only the layer's own assertion on the network (a_net_order) runs, which checks the order of its outputs but not that they are a permutation of its inputs; a lost or repeated branch there would show only as LLRs unlike the model's |
| build J's soft-reset test with priors retries its first access after the reset | topj_prior_reset checks the access in the first clock after a block reset, but after a soft reset it writes ENABLE until the block takes it, so a soft reset that ends a few clocks late would not be found there; the DMA bench and the jobdma_soft proof bound the soft reset's end |
| a counterexample of sorter/sorter_mix.sby ends as an error of the trace conversion, not as a failure with a trace | the solver finds the planted fault, but the witness conversion that follows stops with an error, with the old solver as with the new one; make formal counts the task as failed, so the fault is still reported, without a trace to read |
| the DMA's ring-order proof takes RING_SIZE as written only while the ring is idle | RING_SIZE writes during a drain are covered by the DMA testbench |
| the equivalence proof of mutant 13 ends near its 600 s limit on a loaded machine | it passed in 596 s wall (101 s CPU) when rerun alone beside other jobs; on a quiet machine it takes under two minutes |
| slack on an ideal clock before buffering is negative on the full-size tops and most units (make synth) | on the full tops (build S -587 ps, build J -554 ps) the path runs from a q16 register of a QRD pass to the squarer register of its stage, where one inverter drives a large fan-out with no buffer; the worst unit is ank_prior_line at eight antennas (-1,679 ps), where one inverter drives 55 pins of its slot registers. The synthesis estimate with buffering meets every one of them, and the routed small build and ank_qrd meet their copies of the path; the full-size tops are not laid out |
| build J's job records carry no per-vector tuser flags | a record is exactly the 32 LLR bytes of a vector, so the flags of a job's vectors are ORed into its status word |
| a PROTO_ERR interrupt and count appear one clock after the faulty beat | the per-clock count is registered in ingest before it reaches the register file; the interface states the timing |
| mutant 33 (the DMA's read-data valid reset value) is waived | its reset value is never sampled because the DMA's readers leave reset a clock later; the equivalence flow here cannot prove a difference across reset |
| the accuracy search's operating point depends on the job count | the float model's search splits its vectors over the jobs with a seed for each, so JOBS=3 put the 4x4 point at 25.71 dB, the default of 8 jobs at 25.58 dB and release 1.0's run at 25.64 dB; every run meets the targets, and the RTL's BER equals the bit-true model's in each |
