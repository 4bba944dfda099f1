# Ankogel-MIMO

Ankogel-MIMO is a soft-output K-best MIMO detector for OFDM receivers, written
in SystemVerilog for one 384 MHz clock on ASAP7. It takes a channel matrix per
tone and a received vector per tone and symbol, and returns max-log LLRs for
up to four spatial streams with QPSK to 256-QAM per stream and a list size K
of 4, 8 or 16. An MMSE-extended sorted QR decomposition on a CORDIC array
fills a ping-pong store while the previous packet is detected by an 8-layer
real-valued K-best pipeline with ordered partial expansion and a distributed
sorter.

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
                                                                 ++==> LLR (AXI4-Stream)
```

Build S (`ank_mimo_s`) has AXI4-Stream inputs for H and y, an AXI4-Stream LLR
output and an APB register port. Build J, which reads H and y from memory
through a descriptor ring, is not built yet.

## Documents

| document | content |
|---|---|
| [doc/spec.rst](doc/spec.rst) | the design and every number format, bit-true |
| [doc/interface.rst](doc/interface.rst) | ports, stream beats and registers of build S |
| [doc/design_review.rst](doc/design_review.rst) | review findings, fixes and the tests that cover them |
| [dv/model/README.rst](dv/model/README.rst) | reference models and the test case format |
| [dv/tb/README.rst](dv/tb/README.rst) | the top-level testbench and its tests |
| [tools/README.rst](tools/README.rst) | which tool runs each step, with versions |
| [sw/ank_regs.h](sw/ank_regs.h) | register header for software |

## What works now

- Build S end to end through every unit: ingest with block-floating-point
  normalization and noise-term derivation, the sorted MMSE QRD, the ping-pong
  store, the rotator, eight K-best layer stages, max-log LLRs and the credited
  output FIFO.
- Every constellation from QPSK to 256-QAM per stream, mixed across streams,
  K of 4, 8 and 16 (K=16 at one vector per two clocks), both LLR bit
  mappings (IEEE 802.11 and 3GPP TS 38.211).
- Framing by count with protocol errors, soft reset, statistics counters and
  interrupts.
- The top-level tests compare every LLR beat bit-exactly with the bit-true
  model, with random input gaps and random output backpressure.

## Running

```
make lint      # Verilator -Wall and slang on ank_mimo_s
make test      # model tests, unit benches and top-level tests
make elab      # synthesis reads the design: no latch, loop, undriven or multiply driven net
make formal    # sorter, order, ownership and FIFO proofs
make mutants   # planted faults on copies of the RTL
```

`make test` is the test command, and CI runs `bash .ci/run`, which calls lint,
test and elab. The simulator, synthesis and the other team tools are named
only in [tools/](tools/).

## Measured results

Every figure below was measured on this tree by the make target named with
it. Synthesis figures are the synthesis tool's own estimates before layout.

| figure | target | measured | make target |
|---|---|---|---|
| unit benches, top-level tests and model tests | all pass | 28 of 28 pass, every top-level LLR beat bit-exact with the model | make test |
| throughput, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, no backpressure | at least 97% of clocks deliver a vector | 98.2% (131,072 vectors in 133,444 clocks from the first input beat) | make long |
| QRD of 1,024 tones | at most 2,200 clocks | 2,187 clocks from the first matrix into the QRD, plus 4 of ingest | make test (unit_qrd) |
| BER, 4x4 64-QAM Rayleigh, 200,000 vectors | at most 1.1 times the float K=8 model | 0.998 times, bit-true model against the float model at 25.8 dB | make accuracy |
| LLR sign agreement where the float LLR exceeds 2 | at least 99.5% | 99.999%, bit-true model against the float max-log reference | make accuracy |
| clock, full build, slow corner | 384 MHz (2,604 ps) | met by the synthesis estimate with 7 ps to spare, 1.32 M cells | make synth |
| planted faults, 30 drawn across the units | each caught or proved equivalent, at most two waived | 28 caught by their tests, 2 proved equivalent, none waived | make mutants |
| line and branch coverage of rtl/ | 90% each | 96.5% of lines and 94.1% of branches over the 18 top-level tests and part of the unit benches, 32 exclusions with reasons; 5 files are below 90% | make coverage |
| proofs | all decided and passing | 7 of 8 proof files pass; the distinct-key sorter proof stays undecided, see the known issues | make formal |

The BER and LLR figures come from the bit-true model, not from an RTL
simulation of 200,000 vectors. The RTL matches the bit-true model bit for bit
in every top-level test, which is what ties the two together.

## Known issues

| issue | reason |
|---|---|
| Build J (`ank_jobdma`, `ank_mimo_j`) is not built | the DMA and its ring proofs are later work; the ring rules, including what a soft reset does to queued jobs, are in the specification |
| make pnr is not wired, and layout has not been run | the small build is about 506,000 cells after synthesis, far past the 40,000 cells that a whole-block layout run takes, so layout needs unit-by-unit runs that are later work |
| the small 2x2 16-QAM K=4 build carries the full 4x4 QRD array | the specification defines the QRD arithmetic on the 8x4 extended matrix only, and a true 2x2 array would not match it bit for bit; the small build's QRD needs its own bit-true definition |
| the whole-sorter proof on distinct keys (dv/formal/sorter/sorter.sby) stays undecided | the solver does not finish the counting argument; the same K-best property is proved on two-valued keys by the 0-1 principle (dv/formal/sorter/sorter01.sby), and every merge node is proved on its own |
| the ownership proof runs at two antennas and two tones per bank | a four-antenna run did not finish within 11 minutes |
| the accuracy figures are from the bit-true model, not an RTL run | an RTL simulation of 200,000 vectors has not been run |
| coverage is not in CI, and its last run did not include every unit bench | one Verilator build of the top-level testbench took 29 minutes on a loaded machine; ank_ingest_h, ank_mcu, ank_qrd_pass, ank_ingest and ank_noise_derive are below 90%, partly in functions whose returns only parameters pick, and the saturation of a stored QRD value is never reached |
| timing margins after synthesis are a few picoseconds on several units | the synthesis tool trades spare time for area, and reports about 780 ps to spare for a speed build of the top; no layout timing exists yet |
| two protocol errors on both streams in every clock for a long time can lose counts | the counter event takes one error a clock, with a backlog of 15 |
