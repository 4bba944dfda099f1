# Ankogel-MIMO

Release 1.0, with the eight-stream build added since.

Ankogel-MIMO is a soft-output K-best MIMO detector for OFDM receivers, written
in SystemVerilog for one 384 MHz clock on ASAP7. It takes a channel matrix per
tone and a received vector per tone and symbol, and returns max-log LLRs for
up to four spatial streams, or eight in the eight-stream build, with QPSK to
256-QAM per stream and a list size K of 4, 8 or 16. An MMSE-extended sorted QR decomposition on a CORDIC array
fills a ping-pong store while the previous packet is detected by a real-valued
K-best pipeline of two layers per antenna with ordered partial expansion and a
distributed sorter.

```
 APB ==> ank_regs -- context --+                                           o_irq
                               v
 H ===> ank_ingest == H ==> ank_qrd ==> ank_rstore -- bank 0 | bank 1
 y ===>     ||                            | Q^H, meta      | R slices
            ++======== y ============> ank_rotate == z ==> layer 1 ==> ... ==> layer 8
                                          ^               (ank_mcu, ank_sorter, ank_paths)
                                          |                                     |
                                          +---- credits ---- ank_out <== ank_llr <=+
                                                                ||
                                                                ++==> LLR

 build S: H, y and LLR are AXI4-Stream ports
 build J: ank_jobdma feeds H and y and takes the LLRs

            +------------------------------ ank_jobdma ---------------------------+
  AXI4 <==> | ank_job_axi <== ank_job_fetch (descriptors) -- context --> ank_ingest |
  512-bit   |      ^ ^ ^   <== ank_job_hread  (H landing buffer) == H ==>          |
  master    |      | | |   <== ank_job_yread  (y landing buffer) == y ==>          |
            |      | | +===> ank_job_llrwr  (write buffer)      <== LLR ==        |
            |      | +-----> ank_job_retire (status, RING_TAIL)                   |
            |      +-------- ank_job_regs   (ring registers on APB)               |
            +--------------------------------------------------------------------+
```

Build S (`ank_mimo_s`) has AXI4-Stream inputs for H and y, an AXI4-Stream LLR
output and an APB register port. Build J (`ank_mimo_j`) is the same core with
a 512-bit AXI4 master instead of the streams: software places jobs in a ring
of descriptors in memory, and the block reads each job's H and y, writes the
LLRs and a status word back and advances the ring. Both builds are
parameterized by antenna count, largest constellation and largest K, with
every unit sized by those parameters.

| build | antennas | constellations | K | tops | stream ports (H, y, LLR) |
|---|---|---|---|---|---|
| full | 4 | QPSK to 256-QAM | 4, 8, 16 | build S and build J | 256, 128, 256 bits |
| small | 2 | QPSK, 16-QAM | 4 | build S and build J | as the full build |
| eight-stream | 8 | QPSK to 256-QAM | 4, 8, 16 | build S only | 512, 256, 512 bits |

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
make mutants      # planted faults on copies of the RTL
make formal-long  # the longer proofs of dv/formal/long_proofs.txt (outside CI)
make model        # Murphi models of the descriptor ring (outside CI)
make long         # throughput runs and long random seeds (outside CI)
make accuracy     # BER and LLR agreement on 200,000 vectors through the RTL, 4x4 then 8x8 (outside CI)
make synth        # slow-corner synthesis of units and tops (outside CI)
make synth-eight  # slow-corner synthesis of the eight-stream build, unit by unit (outside CI)
make pnr          # layout, equivalence and the gate-level run (outside CI)
make gatesim      # the gate-level run on the synthesized small build alone (outside CI)
make gatesim-routed # the same on the routed small build, after make pnr (outside CI)
make eq-selftest  # both equivalence steps on a small design with known verdicts (outside CI)
```

`make test` is the test command. CI runs `bash .ci/run`, which installs what
is missing (lcov, g++, NumPy) and calls lint, test, elab, mutants, coverage
and formal. make model needs the Debian package rumur. make synth, make pnr
and make gatesim need `FLOW_HOME` to point at OpenROAD-flow-scripts and the
team's synthesis, layout and equivalence tools, which [tools/](tools/) names
with their versions. Job counts follow `nproc` and can be set with `JOBS`.

## Measured results

Every figure below was measured by the make target named with it.
Synthesis figures are the synthesis tool's own estimates, and layout figures
come from the routed database of make pnr.

| figure | target | measured | make target |
|---|---|---|---|
| unit benches, top-level tests and model tests | all pass | 65 of 65 pass: model tests, 17 unit benches and 47 top-level tests of both builds at both sizes; every build S LLR beat and every build J record and status word bit-exact with the model | make test |
| CI run | about half an hour on 8 cores, well inside 120 minutes on 2 | passed in 18 minutes on 8 cores (101 CPU-minutes user, 6 system) on a clean clone with an empty HOME: lint, test, elab, mutants, coverage and formal. Not run on a 2-core machine, where that CPU time gives about an hour | bash .ci/run |
| throughput, build S, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, no backpressure | at least 97% of clocks deliver a vector | 98.2% (131,072 vectors in 133,444 clocks from the first input beat); make long's 18 runs, 16 of them long random seeds, all pass | make long (top_rate_full) |
| throughput, build J, 16 jobs of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, 200-clock memory, ready always high | at least 97% of clocks deliver a vector | 97.90% (131,072 records in 133,883 clocks from the first read, 97.5% over the whole run of 134,422 clocks) | make long (topj_rate_full) |
| QRD of 1,024 tones, full build | at most 2,200 clocks | 2,187 clocks from the first matrix into the QRD, plus 4 of ingest | make test (unit_qrd) |
| QRD of 1,024 tones, small build | at most 2,200 clocks | 2,101 clocks from the first matrix into the QRD | make test (unit_qrd_small) |
| BER, 4x4 64-QAM i.i.d. Rayleigh, 200,000 vectors, full build S, K=8 | at most 1.1 times the float K=8 model | 1.0016 times: RTL BER 0.01067 against 0.01066 over 204,800 vectors (25 packets of 1,024 tones by 8 symbols) at 25.64 dB, from the LLRs at the RTL's output port | make accuracy |
| LLR sign agreement where the float LLR exceeds 2 | at least 99.5% | 99.9986% (4,792,935 of 4,793,001 bits), RTL LLRs at the output port against the float max-log reference | make accuracy |
| the same two targets on one packet of 1,024 tones by 8 symbols | as above | ratio 0.9913, agreement 99.997% | make test (top_accuracy) |
| line and branch coverage of rtl/ | 90% each | 99.9% of lines (2,446 of 2,448) and 93.7% of branches (24,328 of 25,970) as lcov counts Verilator's data, over the 64 simulation tests of make test at both sizes, 14 exclusions with reasons; ank_core, ank_mcu, ank_mcu_u, ank_pkg and ank_qrd_pass are below 90% of branches | make coverage |
| proofs in CI | all decided and passing | 42 of 42 tasks pass in 334 s wall and 27 CPU-minutes, 8 at a time: the vector order proof from the y input through the LLR unit (unbounded, 2 antennas, 16-QAM, K up to 16), the DMA ring-order proof (unbounded, k-induction of depth 4), the whole sorter on distinct keys of 2 PED bits at K=4 over eight lanes and at the small build (bounded at 16 and 8), every K mode on two-valued keys, every merge node, the MCU order, output order and release bound, ownership, credits and the other DMA proofs | make formal |
| longer proofs | all decided and passing | the four-antenna ownership proof passes, unbounded, in about 24 CPU-minutes; the distinct-key sorter proof at eight lanes for K=8 and K=16 stays undecided, see the known issues | make formal-long |
| planted faults, 30 drawn across the units and 6 more in the DMA | each caught or proved equivalent, at most two waived | 35 rows (row 3 left with its line): 32 caught by their tests, 2 proved equivalent, 1 waived with its reason | make mutants |
| descriptor-ring protocol models | no error, no deadlock | 13 of 13 runs pass: 8 configurations of the ring and retire models and 5 planted faults that each model must report | make model |
| layout, small build S whole (2x2, 16-QAM, K=4) | every net routed, no DRC, no negative setup or hold at WC and BC at 2,604 ps | 205,876 cells, 52% utilization, 0 DRC, 0 unrouted; setup WNS +202.9 ps and hold WNS +37.4 ps at WC, +652.9 ps and +14.4 ps at BC | make pnr |
| layout, ank_qrd at four antennas | as above | 672,788 cells, 52% utilization, 0 DRC, 0 unrouted; setup WNS +94.2 ps and hold WNS +36.8 ps at WC, +618.3 ps and +14.9 ps at BC | make pnr |
| layout, ank_jobdma | as above | missed: 2,123 router DRC violations left after the second layout, so no final timing; see the known issues | make pnr |
| routed netlists equal to the RTL | each proved, in two steps: RTL against the synthesized netlist, then that netlist against the routed one | missed: the second step is proved for the small build (20 to 75 s) and for ank_qrd at four antennas (101 s), but the first step stayed undecided on both after 90 minutes (exit 2, budget spent); ank_jobdma has no routed netlist; see the known issues | make pnr |
| gate-level run, small build's synthesized netlist | one top-level test bit-exact, control outputs known out of reset from X | top_small_random_2 passes: 3,617 checks bit-exact with the model, H and y ready, LLR valid, o_irq, PREADY and PSLVERR known in all 10,646 clocks after reset | make gatesim (part of make pnr) |
| gate-level run, small build's routed netlist | as above | the same test passes on the routed netlist: 3,617 checks bit-exact, control outputs known in all 10,646 clocks after reset | make gatesim-routed (part of make pnr) |
| clock, slow corner, full build S | 384 MHz (2,604 ps) | met by the synthesis estimate with 16 ps to spare, 1,309,620 cells | make synth |
| clock, slow corner, full build J | 384 MHz | met with 8 ps to spare, 1,349,191 cells | make synth |
| clock, slow corner, ank_jobdma | 384 MHz | met with 4 ps to spare | make synth |
| clock, slow corner, ank_qrd at four and at two antennas | 384 MHz | met with 23 ps (591,598 cells) and 5 ps (88,608 cells) to spare | make synth |

The synthesis rows of ank_qrd were measured before the current constraints
file, which only takes the reset out of timing until layout buffers it, and
were not re-run.

## Known issues

| issue | reason |
|---|---|
| ank_jobdma does not route clean: 2,123 router DRC violations after two layouts (make pnr) | 98% of them are on M4 within 1 um of the fakeregfile macros' pins, whose M4 supply stripes lie 0.024 um from the pins; a 2 um halo at 55% utilization left 2,136 and a 5 um halo at 40% left 2,123, and the router reported that the count no longer falls. The same macros in the small build routed clean. Without a routed database there is no final timing; at global route setup slack was +204 ps (WC) and +261 ps (BC) |
| the RTL of the small build and of ank_qrd is not proved equal to the synthesized netlist (make pnr) | the equivalence checker stayed undecided after 90 minutes on two threads (small build) and one thread (ank_qrd) of a loaded machine. On the small build 33 compare points of the first clock were left open and the stages of synthesis that guide it took most of the time; for ank_qrd at four antennas synthesis packs those stages, which this checker cannot read, so it searched without them. Taking the blocks unit by unit, each synthesized with its own stages, is the next step. The earlier report of a difference at a data pin of a metadata RAM came from the check's reset mode: synthesis drops register bits without a reset that can only load 0, and that mode let the RTL show their power-up value in the first clock after reset, while the RAM was not enabled. The routed netlists are proved equal to the synthesized ones |
| slack on an ideal clock before buffering is negative on the full-size tops (-345 ps in build S, -527 ps in build J, make synth) | the path runs from a q16 register of a QRD pass to the squarer register of its stage, where one inverter drives a fan-out of 24 to 30 with no buffer (643 to 691 ps). The synthesis estimate with buffering meets it, and the routed small build and ank_qrd meet their copies of the path; the full-size tops are not laid out |
| the whole-sorter proof on distinct keys at eight lanes for K=8 and K=16, with changing K and at the full PED width (dv/formal/sorter/sorter_long.sby), stays undecided and runs only under make formal-long | runs of 45 minutes (K=8) and 29 minutes (K=16) gave no verdict. make formal proves K=4 at eight lanes and the small build on distinct keys of 2 PED bits, every K mode on two-valued keys by the 0-1 principle, and every merge node on distinct keys |
| the four-antenna ownership proof runs only under make formal-long | it takes about 24 CPU-minutes; make formal proves it at two antennas |
| the DMA's ring-order proof takes RING_SIZE as written only while the ring is idle | RING_SIZE writes during a drain are covered by the DMA testbench |
| make coverage takes about 55 CPU-minutes, above the 45 aimed at | each top-level testbench's main sequence compiles as one C++ coroutine of about 44,000 lines, which no split option divides |
| five files are below 90% branch coverage: ank_core, ank_mcu, ank_mcu_u, ank_pkg and ank_qrd_pass | lcov counts each instance's branches apart, and most of the missed ones are fixed by a parameter of that instance (ROOT, FIRST, PAIR, LEVEL, BUILD_J); the others are the KMAX of 8 or less in kmode_limit and lane_slots, which no shipped build has, and an illegal constellation in ank_mcu that never arrives |
| build J's job records carry no per-vector tuser flags | a record is exactly the 32 LLR bytes of a vector, so the flags of a job's vectors are ORed into its status word |
| a PROTO_ERR interrupt and count appear one clock after the faulty beat | the per-clock count is registered in ingest before it reaches the register file; the interface states the timing |
| mutant 33 (the DMA's read-data valid reset value) is waived | its reset value is never sampled because the DMA's readers leave reset a clock later; the equivalence flow here cannot prove a difference across reset |
| the pipeline latency from admission to the output FIFO (175 clocks, 63 in the small build) is checked only link by link | the rotator and LLR unit latencies are checked in their unit benches and the layer chain by the vector order proof at the small build; no test measures the whole figure |
