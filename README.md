# Ankogel-MIMO

Release 1.0, with the eight-stream build, the a priori input, pilot phase
tracking and per-tone K added since.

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
to the last symbol of a long packet without a new QR decomposition. With
per-tone K each tone of a packet takes K=16, 8 or 4 from the SINR of its
weakest layer, so the weakest tones get the long list without every tone
paying for it.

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
  by priors, and while an APRIORI job's y streams the H reads of a later job
  are paced by the y vectors that the core takes, so the priors keep their
  share of the bus even against a memory that serves the IDs in turn. With
  priors, build J can run at one vector a clock only from 5 symbols a packet
  up, because a vector then needs 48 + 64/S bytes of reads on the 64-byte
  bus. That is a bound from the bus arithmetic, and make long measures the
  5-symbol load (see the results).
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
- Per-tone K in every build, with no build parameter. A packet with K code 3
  (AUTO) takes T16, T4 and SHARE16 from CFG_KSEL in build S or from spare
  descriptor bits in build J. The QRD gives every tone a 6-bit code, the
  post-detection SINR of its weakest layer in steps of about 1.5 dB (a tone
  with an all-zero H gets 63, a rank-flagged tone 0), keeps cumulative counts
  of the codes per bank and, after the packet's last tone, finds the cut
  below which at most SHARE16/64 of the tones take K=16. The store keeps the
  codes in a code array per bank, and the rotator reads them ahead of
  admission and gives each vector K=16 below the cut, K=4 from T4 up and K=8
  otherwise (K=4 in the small build). LLR tuser bits 30:29 carry the K code
  in AUTO packets, and CNT_K4 and CNT_K16 count AUTO vectors at K=4 and 16.
  Packets with a fixed K give exactly the outputs of the builds before it.
  Every packet gets its codes and cut, so the bank turns READY 5 clocks after
  the last store write instead of 1 (a deliberate change, see the
  specification's Per-tone K).
- Framing by count with protocol errors, soft reset, statistics counters that
  never drop an event, and interrupts.
- The top-level tests compare every LLR beat (build S) and every LLR record and
  status word in memory (build J) bit-exactly with the bit-true model, with
  random input gaps, random output backpressure, a memory model with random
  latency, reordering, interleaving and error responses, and resets in
  mid-traffic. The accuracy targets are measured on the LLRs that the RTL
  puts on its output port.

make pnr takes four blocks to routing, from one configuration
(syn/pnr/config.mk) and one SDC (syn/ank.sdc): the 2x2 16-QAM K=4 build S
whole, ank_qrd alone at four antennas, ank_jobdma alone (the DMA of the full
build J) and ank_sorter alone at the full size (37,000 cells, the only place
of its halves at K=16). The full-size builds are past 40,000 cells, so they
are laid out at these reduced sizes and unit by unit, and every unit that a
shipped build holds is laid out in one of the four blocks. Sizes that are not
laid out are the core's units at four and eight antennas, 64- and 256-QAM and
K=8 and 16 (other than the sorter and ank_qrd at four antennas), and the
parts of build J outside the DMA: its top ank_mimo_j, which only connects the
core to the DMA, and the selects, ring register window, interrupt bits and
job event counters that BUILD_J adds to ank_core and ank_regs (see the known
issues). The full-size builds S and J go through
make synth, and the eight-stream build through make synth-eight unit by unit
(see the results).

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
make accuracy     # BER and LLR agreement on 200,000 vectors through the RTL, 4x4, 8x8, 4x4 with priors, 4x4 with drifting phases and pilot tracking, 4x4 with per-tone K, then the float K-best against the exact soft-in soft-out detector (outside CI)
make synth        # slow-corner synthesis of units and tops, fails on a missed clock (outside CI)
make synth-eight  # slow-corner synthesis of the eight-stream build, unit by unit (outside CI)
make synth-split-E # the eight-stream units of split E, with the port shares of syn/split/E_*.sdc (outside CI)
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
| unit benches, top-level tests and model tests | all pass | 206 of 206 pass in the .ci/run of a clean clone of this commit's RTL with an empty HOME: the model tests (with the per-tone K model's at every step of lg4, the cut and the selection), the unit benches and the top-level tests of build S at the full, small and eight-antenna sizes and of build J at the full and small sizes, with priors, with pilot tracking, with per-tone K and with them together; every build S LLR beat (tuser K code included), PILOT_PHASE read and K counter and every build J record, status word, PILOT_PHASE read and K counter bit-exact with the model | make test |
| CI run | about half an hour on 8 cores, at most 90 minutes on 2 | passed in 2,628 s wall and 194 CPU-minutes on 8 processors, from a clean clone of this commit's code with an empty HOME (CI=true), beside a whole make pnr (load average 20 to 24): by stage, lint 3.0, elab 0.2, mutants 8.7, formal 41.1, test 58.8 and coverage 82.3 CPU-minutes. Alone on the machine, the RTL before this commit's flow changes passed in 957 s and 121 CPU-minutes. No 2-core run of this commit was measured; at the a priori landing 144 CPU-minutes took 74 minutes on 2 cores | bash .ci/run |
| throughput, build S, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, no backpressure | at least 97% of clocks deliver a vector | 98.20% (131,072 vectors in 133,474 clocks from the first input beat), 4 clocks more than at the pilot tracking landing because a bank turns READY 4 clocks later with per-tone K (specification, Per-tone K) | make long (top_rate_full) |
| throughput with APRIORI, build S, the same load with Gaussian priors | at least 97% | 98.20% (131,072 vectors in 133,474 clocks from the first input beat) | make long (top_prior_rate_full) |
| throughput with PILOT, build S, the same load with 16 BPSK pilot tones a symbol, PILOT_GAIN 0 and a drift of up to 0.5 degrees a symbol | at least 97% | 98.20% (131,072 vectors in 133,474 clocks from the first input beat, 100.00% from the first LLR beat), the clocks of the load without pilots | make long (top_pilot_rate_full) |
| throughput, build J, the same load against a 200-clock memory, ready always high | at least 97% of clocks deliver a record | 97.88% (131,072 records in 133,913 clocks from the first read), against 97.90% at release 1.0 | make long (topj_rate_full) |
| throughput with APRIORI, build J, the same load with priors | at least 97% | 97.86% (131,072 records in 133,943 clocks from the first read, 99.98% from the first record). Against a memory that returns whole bursts of the due IDs in turn 97.57% (134,340 clocks, 99.69%), and with whole bursts oldest first 97.72% (134,134 clocks, 99.85%). At 5 symbols a packet (16 jobs of 1,024 tones by 5 symbols), where no target is set and the first QRD alone takes 3.4% of the clocks, 96.61% from the first read and 99.98% from the first record (84,794 and 81,936 clocks), and 96.60% and 99.98% in turn; those two rows check at least 96.20% and 99.66% | make long (topj_prior_rate_full, topj_prior_rate_full@turns, topj_prior_rate_full@oldest, topj_prior_rate_5sym, topj_prior_rate_5sym@turns) |
| throughput with PILOT, build J, the same load with a pilot list of 16 BPSK tones a symbol | at least 97% | 97.81% (131,072 records in 134,000 clocks from the first read, 99.98% from the first record) | make long (topj_pilot_rate_full) |
| throughput with PILOT and APRIORI, build J | at least 97% | 97.80% (131,072 records in 134,018 clocks from the first read, 99.96% from the first record); against a memory that returns whole bursts of the due IDs in turn 97.47% (134,477 clocks, 99.62%) | make long (topj_pilot_prior_rate_full, topj_pilot_prior_rate_full@turns) |
| throughput, eight-stream build, 16 packets of 1,024 tones by 8 symbols, 8 streams of 256-QAM, K=8, no backpressure | at least 96% of clocks from the first input beat, at least 99.5% from the first LLR beat to the last | 96.43% (131,072 vectors in 135,923 clocks from the first input beat) and 100.00% from the first LLR beat, 4 clocks more than at the pilot tracking landing for the same reason as build S | make long (top_eight_rate_full) |
| throughput with APRIORI, eight-stream build | as above | 96.43% (131,072 vectors in 135,923 clocks) and 100.00% from the first LLR beat | make long (top_eight_prior_rate_full) |
| throughput with PILOT, eight-stream build | as above | 96.43% (131,072 vectors in 135,923 clocks) and 100.00% from the first LLR beat | make long (top_eight_pilot_rate_full) |
| throughput with per-tone K, build S, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM in AUTO, SHARE16 = 16 and T16 = 64, channels such that LIMIT binds the cut, no backpressure | at least 97% of clocks carry a vector slot (a K=16 vector counts two) | 98.52%: 159,704 slots (131,072 vectors, 21.8% of the tones at K=16, the cut at code 12 in every packet) in 162,108 clocks from the first input beat, 100.00% from the first LLR beat, every beat bit-exact with the model. The load sets T16 = 64, T4 = 40 and SHARE16 = 16 itself, and it ran on the RTL of this commit but for the reset value of T4 in the package | make long (top_kauto_rate_full) |
| throughput with per-tone K, build J, the same load against a 200-clock memory | at least 97% in slots | 98.26%: 160,288 slots (22.3% of the tones at K=16) in 163,130 clocks from the first read, every record bit-exact, on the same RTL as the row above | make long (topj_kauto_rate_full) |
| throughput with per-tone K, eight-stream build, the same load with 8 streams | at least 96% in slots from the first input beat, 99.5% from the first LLR beat | 97.03% (158,432 slots, 20.9% of the tones at K=16, in 163,285 clocks) and 100.00%, on the same RTL as the rows above | make long (top_eight_kauto_rate_full) |
| whole make long | every row passes | every row passed on the RTL of this commit, in parts rather than as one run: the 37 rows of build S without per-tone K in two runs at 3 jobs (813 s and 447 s wall, 87 CPU-minutes), the 10 rows of build J on the DMA of this commit, and the 8 per-tone K rows of build S at the per-tone K landing, whose build S RTL differs from this commit's only in an assertion of ank_mcu and a comment of ank_rotate | make long |
| QRD of 1,024 tones with its cut, full and small build | at most 2,200 clocks | bank READY with the packet's cut 2,192 clocks (full) and 2,106 (small) after the first matrix into the QRD, 5 clocks after the last store write. Counted from the first H beat, that is 2,197 to 2,198 (full) and 2,111 to 2,112 (small), the later figure when the first matrix waits a clock for the QRD's phase, a wait that the bench does not see because it counts from the QRD's first take | make test (unit_qrd, unit_qrd_small) |
| QRD of 1,024 tones with its cut, eight-stream build | at most 4,500 clocks | bank READY with the packet's cut 4,452 clocks after the first matrix into the QRD, 5 clocks after the last store write. Counted from the first H beat, that is 4,459 to 4,462, the later figures when the first matrix waits up to 3 clocks for the QRD's phase, a wait that the bench does not see because it counts from the QRD's first take | make test (unit_qrd_eight) |
| BER, 4x4 64-QAM i.i.d. Rayleigh, 200,000 vectors, full build S, K=8 | at most 1.1 times the float K=8 model | 1.0025 times: RTL BER 0.01027 against 0.01024 over 204,800 vectors (25 packets of 1,024 tones by 8 symbols) at 25.71 dB, from the LLRs at the RTL's output port, equal to the bit-true model's BER, on the RTL of the pilot tracking closure, in one make accuracy of a fresh clone beside other jobs (its steps after the 4x4 one run side by side at the 4x4 step's SNR, as make accuracy runs them in turn); packets with a fixed K give the same LLRs bit for bit on the per-tone K RTL (make test). At the a priori landing 1.0019 at 25.58 dB | make accuracy |
| LLR sign agreement where the float LLR exceeds 2, 4x4 | at least 99.5% | 99.999% of 4,798,050 bits, same run | make accuracy |
| BER, 8x8 64-QAM i.i.d. Rayleigh, 200,000 vectors, eight-stream build, K=8 | at most 1.1 times the float K=8 model | 1.0062 times: RTL BER 0.009919 against 0.009857 over 204,800 vectors at 24.79 dB (the step's own search), equal to the bit-true model's BER, on the RTL of the pilot tracking closure in the make accuracy run of the 4x4 row. At the a priori landing 1.0073 at 24.76 dB | make accuracy |
| LLR sign agreement where the float LLR exceeds 2, 8x8 | at least 99.5% | 99.989% of 9,676,892 bits, same run | make accuracy |
| the 4x4 targets on one packet of 1,024 tones by 8 symbols | as above | ratio 0.9913, agreement 99.997% | make test (top_accuracy) |
| posterior BER with APRIORI (sign of L_E + L_A), 4x4 64-QAM i.i.d. Rayleigh at 25.71 dB, Gaussian priors of sigma 2 quantized to the prior format, clip level at reset, 204,800 vectors through the RTL | at most 1.1 times the float K=8 model with priors | 1.0023 times: RTL BER 0.001398 against 0.001394, equal to the bit-true model's, every LLR beat bit-exact with the model, on the RTL of the pilot tracking closure, in one make accuracy of a fresh clone beside other jobs (its steps after the 4x4 one run side by side at the 4x4 step's SNR, as make accuracy runs them in turn); packets with a fixed K give the same LLRs bit for bit on the per-tone K RTL (make test) | make accuracy |
| extrinsic sign agreement with the float K=8 model with priors where its extrinsic exceeds 2, same run | at least 99.5% | 100.000% of 4,886,664 bits | make accuracy |
| float K-best with priors against the exact soft-in soft-out detector, 2x2 16-QAM at 20.85 dB, sigma 2, 20,000 vectors (reported, no target) | reported | extrinsic sign agreement where the exact extrinsic exceeds 2: 99.984% at K=4 and 100.000% at K=16 of 157,837 bits; extrinsic BER 0.004962 at K=4 and 0.004894 at K=16 and exact; posterior BER 0.00285, 0.00265 and 0.00265, in the same make accuracy run | make accuracy |
| BER with PILOT, 4x4 64-QAM i.i.d. Rayleigh, 13 packets of 1,024 tones by 16 symbols with 16 BPSK pilot tones a symbol (A = 1), each stream turning by its own step drawn in ±0.5 degrees a symbol, PILOT_GAIN 0, 25.71 dB, 209,664 data vectors (5,031,936 bits) through the RTL | at most 1.1 times the float K=8 model with the same tracker | 1.0003 times: RTL BER 1.206e-2 (60,700 errors) against 1.206e-2 (60,680), equal to the bit-true model's, every LLR beat of both runs bit-exact with the model, on the RTL of the pilot tracking closure, in one make accuracy of a fresh clone beside other jobs (its steps after the 4x4 one run side by side at the 4x4 step's SNR, as make accuracy runs them in turn); packets with a fixed K give the same LLRs bit for bit on the per-tone K RTL (make test) | make accuracy |
| LLR sign agreement with the float tracker where its LLR exceeds 2, same run | at least 99.5% | 99.998% of 4,900,973 bits | make accuracy |
| the RTL's BER with PILOT against the same vectors with PILOT clear | at most half | 0.4259 (1.206e-2 against 2.832e-2) | make accuracy |
| float tracker against the float model without drift, same packets (reported) | reported | 1.1954 (1.206e-2 against 1.009e-2); at the pilot tracking landing, at 25.64 dB, the tracker at g = 1, 2 and 3 gave 1.222e-2, 1.375e-2 and 1.711e-2 (accuracy.py --pilot --float-only) | make accuracy |
| BER with per-tone K, 4x4 64-QAM i.i.d. Rayleigh, AUTO at the reset settings (T16 64, T4 18, SHARE16 16), 204,800 vectors (25 packets of 1,024 tones by 8 symbols) through the RTL at 25.71 dB, the 4x4 step's operating point | at most 1.1 times the float K-best model run with each tone's K as the bit-true model chose it | 0.9976 times: RTL BER 0.009446 against 0.009469, equal to the bit-true model's BER, every LLR beat bit-exact with the model (the per-tone K step of make accuracy, run alone with the SNR of the 4x4 step's search) | make accuracy |
| LLR sign agreement with that float model where its LLR exceeds 2, same run | at least 99.5% | 100.000% of 4,795,782 bits | make accuracy |
| gain of per-tone K, same vectors, AUTO with the reset SHARE16 and T4 = 64 | BER at most BER_8 - (BER_8 - BER_16)/2 of the bit-true model | 0.009415 against the bound 0.009672 (BER_8 0.009934, BER_16 0.009410), K=16 on 17.42% of the tones | make accuracy |
| cost of K=4, same vectors, the reset T4 against T4 = 64 | at least 25% of the tones at K=4 and a BER at most 1.02 times | 71.93% of the tones at K=4 (10.65% at K=8, 17.42% at K=16) and 1.0033 times; BER_4 of the bit-true model 0.01181 | make accuracy |
| line and branch coverage of rtl/ | 90% each | 99.6% of lines (3,987 of 4,003) and 93.1% of branches (73,203 of 78,652) as lcov counts Verilator's data, over the simulation tests of make test in the CI run above, with reasoned exclusions, every required cover point reached (the per-tone K ones among them); ank_core, ank_layer_rrot, ank_mcu, ank_mcu_u, ank_qrd_pass and ank_ram_sp are below 90% of branches (see the known issues) | make coverage |
| proofs in CI | all decided and passing | 67 of 67 tasks pass in 1,561 s wall and 41.1 CPU-minutes in the CI run above: among them the store's ownership proof with the code arrays and the cut (unbounded), ownership/look on the rotator's code look-ahead (every code read of a READY bank or of the ACTIVE bank being admitted, every AUTO vector admitted with its own code; unbounded), klimit (the cut unit at 2-bit codes and 4 tones with the rotator's selection: no symbol carries more K=16 vectors than LIMIT; unbounded), kcut (the cut unit's CUT at 5 tones), the vector order proof from the y input through the LLR unit with K free per vector (unbounded, 2 antennas, 16-QAM, K up to 16, the tags with the K mode and the AUTO flag by k-induction of depth 25), pilot_own (unbounded by k-induction of depth 12), the DMA ring-order proof on the retire unit's own gate, the pilot list proof (bounded, depth 17), the per-path sorting network, the prior delay lines and reader, the whole sorter on distinct keys of 2 PED bits at K=4 over eight lanes and at the small build, every K mode on two-valued keys, the K mode free per vector, every merge node, the MCU order, output order and release bound, credits (also at 512 entries) and the other DMA proofs | make formal |
| longer proofs | all decided and passing | a whole make formal-long on the RTL of the pilot tracking closure (fresh clone, empty HOME, beside other jobs) ran to its end in 4,828 s wall and 205 CPU-minutes: the four-antenna ownership proof passes, unbounded, in 741 CPU-seconds, the K=8 distinct-key sorter task at eight lanes passes at depth 16 in 763 CPU-seconds, and the K=16, mixed and wide tasks stay undecided after their hour of CPU time each (3,602 CPU-seconds), as listed in the known issues | make formal-long |
| planted faults, 30 drawn across the units, 6 more in the DMA, 6 at eight antennas, 8 over the a priori input, 1 on the retire gate, 8 over pilot tracking and 8 over per-tone K | each caught or proved equivalent, at most two waived | 66 rows: 58 caught by their tests, 6 proved equivalent (rows 7, 13, 44, 49, 50 and 64) and 2 waived (rows 33 and 65), in the CI run above. Rows 60 to 67 over per-tone K (4 in control: the rotator's selection and three in the cut unit) are caught by unit_rotate, unit_qrd and unit_out, row 64 (the code unit's sign extension, whose extra bits are cut off again) is proved equivalent, and row 65 (the store's part-word flag after a flush, which every fill sets afresh before it is read) is waived with its reason in dv/mutants/waived.txt | make mutants |
| descriptor-ring protocol models | no error, no deadlock | 17 of 17 runs pass with the prior and pilot list readers in the ring model: the configurations of the ring and retire models and 7 planted faults that each model must report, the longest (ring_y_errors) in 206 s | make model |
| layout, small build S whole (2x2, 16-QAM, K=4) | every net routed, no DRC, no negative setup or hold at WC and BC at 2,604 ps | met on the RTL of this commit in a plain make pnr from a clean clone: 339,173 cells, 53% utilization, 0 DRC, 0 unrouted, setup WNS +22.8 ps and hold +13.4 ps at WC, +565.9 ps and +6.4 ps at BC, the one clock at 2,604 ps, no timing exception in force, every port with its own minimum and maximum delay and no warning from the timer's constraint check, with the RAM macros placed by syn/pnr/macro_columns.tcl; layout in 1,587 s and 4.8 GB | make pnr |
| layout, ank_qrd at four antennas | as above | met on the RTL of this commit in the same make pnr: 797,830 cells, 52% utilization, 0 DRC, 0 unrouted, setup WNS +105.3 ps and hold +39.6 ps at WC, +633.3 ps and +15.1 ps at BC, constraints as above; layout in 2,722 s and 7.7 GB | make pnr |
| layout, ank_jobdma | as above | met on the RTL of this commit in the same make pnr: 81,928 cells, 59% utilization, 0 DRC, 0 unrouted, setup WNS +75.9 ps and hold +23.2 ps at WC, +594.1 ps and +23.0 ps at BC, constraints as above, with a second hold repair after the clock tree (syn/pnr/hold_repair.tcl), because the flow's own repair stops at its cap on hold buffers (hold -9.4 ps at WC without it) | make pnr |
| layout, ank_sorter at the full size | as above | met on the RTL of this commit in the whole make pnr of this commit's code (four blocks, 1 hour 19 minutes beside the CI run, which also met every figure above): 37,442 cells, 55% utilization, 0 DRC, 0 unrouted, setup WNS +270.9 ps and hold +41.8 ps at WC, +1,078.8 ps and +20.9 ps at BC, constraints as above; layout in 232 s and 0.7 GB | make pnr |
| routed netlists equal to the RTL | each proved | on the RTL of this commit, in the plain make pnr above: the small build 90 of 90 kept units equal to their RTL in 831 s with its 18 leaves on every input value, flat against hierarchical in 15 s and routed against flat in 13 s; ank_qrd 74 of 74 units in 1,237 s (its top unit, which holds the tone code and the cut, in 50 s with the stages of its own synthesis as hints), 41 s and 45 s; ank_jobdma 62, 3 and 6 s; ank_sorter 38, 5 and 8 s in the four-block run, which proved every block again (qrd's units in 2,685 s beside the CI run) | make pnr |
| gate-level run, small build's synthesized and routed netlists | one top-level test bit-exact, control outputs known out of reset from X | top_small_random_2 passed on both netlists of the RTL of this commit in the make pnr above, 3,662 checks bit-exact each, control outputs known in all 10,857 clocks after reset; these runs count every failure, even of a test that the known issues list | make gatesim, make gatesim-routed |
| clock, slow corner, full build S | 384 MHz (2,604 ps) | met with 23 ps to spare on the RTL of this commit, with the reset timed like any data input: 1,606,814 cells and 375,319 registers; the reset's latest paths in the estimate leave +118 ps (to o_llr_tvalid) and +270 ps (into the enables of the store's RAMs) | make synth |
| clock, slow corner, small build S | 384 MHz | met with 60 ps to spare on the RTL of this commit, with the reset timed: 245,046 cells and 57,290 registers, the reset's latest path +158 ps (to o_h_tready) | make synth |
| clock, slow corner, full build J and ank_jobdma | 384 MHz | build J met with 37 ps to spare on the RTL of this commit, with the reset timed and the paced H reads: 1,654,332 cells and 387,493 registers, the reset's latest path +162 ps (to o_axi_bready). ank_jobdma alone met with 13 ps to spare: 49,750 cells and 12,386 registers, 96 more than with the cap of 3 H bursts, the reset's latest path +373 ps (to o_axi_arvalid) | make synth |
| clock, slow corner, the other units of make synth | 384 MHz | every unit met on the RTL of this commit, with the reset timed: ank_qrd at four and two antennas +10 ps (604,985 cells) and +13 ps (100,701), ank_rotate +4 (64,728), ank_rstore +597 (10,779 cells and 42 256x32 RAM macros), ank_regs +245 (2,677), ank_ingest +9 (33,969), ank_prior_line +390 (18,566), ank_mcu stages 1, 2 and 7 +2, +22 and +7, ank_sorter +12, ank_paths stage 7 +916, ank_layer stage 7 +1 (135,132), ank_llr +2 (92,516), ank_pilot +4 (20,365), ank_out +458 (2,884) | make synth |
| clock, slow corner, eight-stream build S | 384 MHz | met unit by unit on the RTL of this commit, with the reset timed: ank_qrd 2,503,358 cells and 614,552 registers +51 ps, ank_rotate 204,982 +6, ank_ingest 83,706 +50, ank_rstore 17,285 +533, ank_regs 2,959 +193, ank_out 6,021 +307, ank_llr 183,373 +58, ank_pilot 54,247 +1, ank_prior_line 22,453 +456, layer stages 1, 2, 3, 15 and 16 at 40,851 +1, 110,881 +1, 129,852 +1, 193,472 +52 and 110,776 +9. The paths between units are checked in syn/eight_boundaries.rst, whose split E (ank_pilot's connections and the rotator's ports that pilot tracking moved) met in all seven runs with the reset timed; the code look-ahead's store read, which per-tone K adds, lands in a register of the rotator and was not run in a split | make synth-eight, make synth-split-E |

## Known issues

| issue | reason |
|---|---|
| six eight-antenna tests with priors and six with pilot tracking run only under make long (top_eight_prior_mixed, top_eight_prior_stall, top_eight_prior_alternate, top_eight_prior_late, top_eight_prior_proto_both, top_eight_prior_reset_mid top_eight_pilot_short, top_eight_pilot_mixed, top_eight_pilot_step, top_eight_pilot_proto, top_eight_pilot_reset and top_eight_pilot_regs) | each eight-antenna top-level run is a large simulation, which would take CI further past its budget; their corners run in CI at the full and small sizes, and top_eight_pilot_zero and top_eight_pilot_offsets run in CI |
| four eight-antenna tests and two random seeds of per-tone K run only under make long (top_eight_kauto_stall, top_eight_kregs, top_eight_kauto_reset, top_eight_kauto_random_1, top_kauto_random_2 and top_kauto_random_3) | for CI time, as for the eight-antenna tests above; top_eight_kauto and top_eight_kauto_dr31 run in CI, and the corners of the others run in CI at the full and small sizes. The six passed in make long on the RTL of this commit |
| six files are below 90% branch coverage: ank_core, ank_layer_rrot, ank_mcu, ank_mcu_u, ank_qrd_pass and ank_ram_sp | lcov counts each instance's branches apart, and most of the missed ones are fixed by a parameter of that instance (ROOT, FIRST, PAIR, LEVEL, BUILD_J); in ank_layer_rrot the saturation of the R rotation is reached only in the instances of the unit_layer_tap benches, never in a top-level bench, because entries that the QRD writes cannot saturate; the others are the KMAX of 8 or less in kmode_limit, which no shipped build has, and an illegal constellation in ank_mcu that never arrives |
| slack on an ideal clock before buffering is negative on the full-size tops and most units (make synth) | on the full tops it is -472 ps (build S) and -467 ps (build J), from registers that drive a large fan-out with no buffer before buffering is added; the worst unit is ank_prior_line at eight antennas (-6,720 ps), on the path from a row register of its LLR line's RAM to the output o_llr. The reset's own paths on an ideal clock are down to -160 ps (build S) and -369 ps (build J), at the address pins of the store's RAMs, whose write select the reset gates. The synthesis estimate with buffering meets every one of them, reset paths included, and the routed small build and ank_qrd meet their copies of these paths; the full-size tops are not laid out |
| build J's job records carry no per-vector tuser flags | a record is exactly the 32 LLR bytes of a vector, so the flags of a job's vectors are ORed into its status word (EXTR, PILOT and the error flags); the host tells pilot records from its own pilot list. The K of each vector of an AUTO job is not written to memory either, and only CNT_K4 and CNT_K16 count them |
| the ring model gives APRIORI to every other job and pilot lists only to jobs without priors | software in the Murphi ring model may not choose APRIORI and PILOT freely, to keep each run under five minutes (the longest, ring_y_errors, takes 206 s). The model has the list reader's pointers, its reads and read errors, but neither the entries of a list nor the read priority; the list's marks are covered by the jobdma_list proof and the read priority by the proof of the AXI port |
| the pilot list proof (dv/formal/jobdma_list) is bounded at depth 17 | each step costs about 2.5 times the one before (step 18 took 6 minutes); its covers are reached at steps 10 and 11 and a planted off-by-one fault is caught, and the DMA bench's list tests run the same properties as assertions |
| the pilot ownership proof (dv/formal/pilot_own) runs at KMAX = 4 and takes the layers' phasor read one clock late | K=16 vectors, whose two halves share one table entry, are checked only by the same properties as assertions in simulation (top_pilot_mixed and the random cases), and the proof counts an entry in use until its vector enters the last pair's first stage, one clock after the real read |
| the LLR unit's timing margin moves with small changes | ank_llr met with 2 ps to spare (92,516 cells) in make synth on the RTL of this commit, with its stage 5 difference as a carry-select subtraction and its stage 3 product as two short products. Close variants of this retiming ranged from -111 to +76 ps, because the stage 3 product and the stage 6 scaling are near-critical too, and the same RTL met with 12 ps before synthesis timed the reset |
| build J is laid out only in its DMA | ank_jobdma is laid out whole, and every unit of the core is laid out in the small build S, but build J's top ank_mimo_j (connections only) and what BUILD_J adds to ank_core and ank_regs (the context source select, the ring register window, three interrupt bits and the job event counters) are laid out at no size. A small build J block (ank_mimo_j at two antennas) would cover them; it was not added, because it takes a layout as long as the small build S's |
| make pnr needs about 32 GB of free disk | a whole run leaves 31 GB in build/pnr, most of it the databases of each stage of ank_qrd's layout (15 GB); the flow keeps them, and a full disk stops a layout |
| the netlist-to-routed proof by the open tools proves less | EQ_GATE_ENGINE=dsec, which make pnr does not use unless asked, proves the netlists equal from the all-zero state only and leaves out the inputs of any cell whose Liberty file gives no function, and make eq-selftest has no case that it must find equal; the report does not mark a block whose routed proof was made this way |
| a unit step of a module without i_clk takes no earlier proof over | eq_step.py falls back to the clock i_clk for a module given none, which the match of earlier proofs in eq_units.py does not expect, so such a module is proved again on each run; no unit of the four blocks is such a module |
| several units meet the clock by a few picoseconds | in make synth on the RTL of this commit ank_layer stage 7 met with 1 ps to spare, ank_mcu stage 1 with 2 ps, ank_llr with 2, ank_rotate and ank_pilot with 4, ank_ingest with 9 and ank_qrd with 10, and at eight antennas the layer stages 1 to 3 and ank_pilot with 1 ps; synthesis trades spare time for area, so such margins move with small changes (ank_qrd went from +51 to +10 ps when make synth began to time the reset), and a small change can turn one negative |
| the tone codes of one channel can differ by one between the four- and eight-antenna builds | the two QRDs round R differently, so about 1% of the tones of a channel get codes one apart (specification, Per-tone K), and DR31 holds up to that step; top_kauto_dr31 and top_eight_kauto_dr31 use a channel whose codes, cut and K agree on both builds |
| the H pacing's cost of 12 was chosen by measurement, and its margin against whole bursts in turn is thin | topj_prior_rate_full@turns meets 97% by 786 clocks (97.57%, 134,340 clocks against 135,125), and the figure moves by a few tenths of a percent with where the buffers lie against 4 KB pages, because a memory that serves the IDs in turn counts bursts, not beats. Costs of 10 to 15 all met 97% at 8 symbols, but at 5 symbols against whole bursts in turn the result was not monotonic in the cost (from the first record 96.93% at 10, 98.21% at 11, 99.98% at 12 and 99.65% to 98.83% at 13 to 15), so 12 rests on these runs and not on a bound |
| the QRD benches do not measure the first matrix's wait | unit_qrd, unit_qrd_small and unit_qrd_eight count the QRD's time from the clock it takes the first matrix, so the wait of up to QRD_II - 1 clocks for the QRD's phase is not in their figures or their check. The figures from the first H beat in the results table add that wait by arithmetic and were seen once in a top-level run at each antenna count; at four antennas they leave 2 clocks to the 2,200 of the QRD speed target |
| the eight-stream split runs do not cover the code look-ahead | the rotator's read of the code array and its return from ank_rstore are new paths between units at eight antennas; the read data lands in a register of the rotator and both units meet the clock alone (make synth-eight), but no split run of syn/eight_boundaries.rst covers this path |
| the eight-stream top is synthesized unit by unit, not in one piece | ank_qrd alone at eight antennas needs 10 GB and took 27 minutes, and runs of it were killed by the out-of-memory killer at 10 GB beside other jobs; the whole top would need about 20 GB free. The paths between units are checked from the units' estimates and, where those do not show a fit, by splitting the period between the two units (syn/eight_boundaries.rst); layer stages 3 to 14 take the figures of the synthesized stages of their parity, and stage 3 was synthesized in the splits |
| the eight-stream build is not laid out | it is far past 40,000 cells, and the small build and ank_qrd at four antennas route the same RTL |
| the whole-sorter proof on distinct keys at eight lanes for K=16, with changing K and at the full PED width (dv/formal/sorter/sorter_long.sby), stays undecided and runs only under make formal-long | in the whole make formal-long run of the pilot tracking closure, with Bitwuzla, the K=8 task passed at depth 16 in 763 CPU-seconds, and the K=16, mixed and wide tasks gave no verdict after an hour of CPU time each (3,602 CPU-seconds), as in earlier runs with Yices and Bitwuzla. It is not needed for the K-best property: the test plan's section on that property carries K=8 and K=16 from decided proofs (every merge node on distinct keys, the 0-1 principle, the union lemma over the tree, and the whole sorter on two-valued keys in each K mode and with the K mode free per vector) |
| the four-antenna ownership proof runs only under make formal-long | make formal proves it at two antennas. At four antennas it took 741 CPU-seconds in the whole make formal-long run of the pilot tracking closure and 1,092 CPU-seconds with the code arrays and cut of per-tone K (run alone, ONLY=ownership/ownership_4ant.sby), against 2,105 to 2,471 in earlier landings, so it stays outside the 10 CPU-minutes a task gets in make formal. make formal-long gives each task an hour of CPU time and at most three hours of wall time |
| the proofs carry a prior from its framer to admission and through the delay lines, not through the rotator | the place task of the vector order proof follows each prior's packet, tone and symbol to admission, and prior_line proves the delay lines from the rotator's writes to every reader. The rotator's permutation of the prior bytes into detection order and its split by the packet's standard are checked only in simulation (the rotate unit bench and every top-level test bit-exact with the model) |
| a counterexample of sorter/sorter_mix.sby ends as an error of the trace conversion, not as a failure with a trace | the solver finds the planted fault, but the witness conversion that follows stops with an error, with the old solver as with the new one; make formal counts the task as failed, so the fault is still reported, without a trace to read |
| the DMA's ring-order proof takes RING_SIZE as written only while the ring is idle | RING_SIZE writes during a drain are covered by the DMA testbench |
| the equivalence proof of mutant 13 has ended near its 600 s limit on a loaded machine | it passed in 596 s wall (101 s CPU) once beside other jobs; since the derivation gained the lg4 unit of per-tone K, which the proof now reads, it took 63 and 72 s alone and passed in the CI run above |
| a PROTO_ERR interrupt and count appear one clock after the faulty beat | the per-clock count is registered in ingest before it reaches the register file; the interface states the timing |
| mutant 33 (the DMA's read-data valid reset value) is waived | its reset value is never sampled because the DMA's readers leave reset a clock later; the equivalence flow here cannot prove a difference across reset |
| mutant 65 (the store's part-word flag after a flush) is waived | the flag left set after a flush is never read, because every fill of a bank writes a code between its claim and its done and so sets the flag afresh; an equivalence proof would need the QRD's order of codes and done across packets, with the code RAM's contents in the state, which the equivalence flow here does not take; the ownership proof also passes on the faulty copy. It is the table's second and last waiver |
| the accuracy search's operating point depends on the job count | the float model's search splits its vectors over the jobs with a seed for each, so JOBS=3 put the 4x4 point at 25.71 dB, the default of 8 jobs at 25.58 dB and release 1.0's run at 25.64 dB; every run meets the targets, and the RTL's BER equals the bit-true model's in each |
