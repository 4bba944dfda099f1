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
parameterized by antenna count, largest constellation and largest K. The full
build is 4x4 up to 256-QAM and K=16, and the small build 2x2 up to 16-QAM and
K=4, with every unit sized by those parameters.

## Documents

| document | content |
|---|---|
| [doc/spec.rst](doc/spec.rst) | the design and every number format, bit-true, for every antenna count, and the structure of the DMA |
| [doc/interface.rst](doc/interface.rst) | ports, stream beats, registers, memory formats and ring rules of both builds |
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
- Framing by count with protocol errors, soft reset, statistics counters that
  never drop an event, and interrupts.
- The top-level tests compare every LLR beat (build S) and every LLR record and
  status word in memory (build J) bit-exactly with the bit-true model, with
  random input gaps, random output backpressure, a memory model with random
  latency, reordering, interleaving and error responses, and resets in
  mid-traffic.

## Running

```
make lint      # Verilator -Wall and slang on both builds, full and small
make test      # model tests, unit benches and top-level tests of both builds
make elab      # synthesis reads both builds: no latch, loop, undriven or multiply driven net
make mutants   # planted faults on copies of the RTL
make formal    # sorter, order, ownership, FIFO and descriptor-ring proofs
make model     # Murphi models of the descriptor ring (outside CI)
make long      # throughput runs and long random seeds (outside CI)
make synth     # slow-corner synthesis of units and tops (outside CI)
make coverage  # line and branch coverage in Verilator (outside CI)
```

`make test` is the test command, and CI runs `bash .ci/run`, which calls lint,
test, elab and mutants. make model needs the Debian package rumur, which CI
does not install because the models run outside it. make synth needs
`FLOW_HOME` to point at OpenROAD-flow-scripts. The simulator, synthesis and the other team tools are
named only in [tools/](tools/).

## Measured results

Every figure below was measured on this tree by the make target named with
it. Synthesis figures are the synthesis tool's own estimates before layout.

| figure | target | measured | make target |
|---|---|---|---|
| unit benches, top-level tests and model tests | all pass | 64 of 64 pass: model tests, 17 unit benches and 46 top-level tests of both builds at both sizes; every build S LLR beat and every build J record and status word bit-exact with the model | make test |
| throughput, build S, 16 packets of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, no backpressure | at least 97% of clocks deliver a vector | 98.2% (131,072 vectors in 133,444 clocks from the first input beat) | make long (top_rate_full) |
| throughput, build J, 16 jobs of 1,024 tones by 8 symbols, 4x4 256-QAM, K=8, 200-clock memory, ready always high | at least 97% of clocks deliver a vector | 97.89% (131,072 records in 133,903 clocks from the first read, 97.5% over the whole run of 134,422 clocks) | make long (topj_rate_full) |
| QRD of 1,024 tones, full build | at most 2,200 clocks | 2,187 clocks from the first matrix into the QRD, plus 4 of ingest | make test (unit_qrd) |
| QRD of 1,024 tones, small build | at most 2,200 clocks | 2,101 clocks from the first matrix into the QRD | make test (unit_qrd_small) |
| BER, 4x4 64-QAM Rayleigh, 200,000 vectors | at most 1.1 times the float K=8 model | 0.998 times, bit-true model against the float model at 25.8 dB | make accuracy |
| LLR sign agreement where the float LLR exceeds 2 | at least 99.5% | 99.999%, bit-true model against the float max-log reference | make accuracy |
| clock, slow corner, full build S | 384 MHz (2,604 ps) | met by the synthesis estimate with 3 ps to spare, 1,306,342 cells | make synth |
| clock, slow corner, full build J | 384 MHz | met with 10 ps to spare, 1,340,687 cells | make synth |
| clock, slow corner, small build S whole | 384 MHz | met with 67 ps to spare, 176,476 cells | make synth |
| clock, slow corner, ank_qrd at four and at two antennas | 384 MHz | met with 23 ps (591,598 cells) and 5 ps (88,608 cells) to spare | make synth |
| clock, slow corner, ank_jobdma | 384 MHz | met with 50 ps to spare, 33,529 cells | make synth |
| planted faults, 30 drawn across the units and 6 more in the DMA | each caught or proved equivalent, at most two waived | 35 rows (row 3 left with its line): 32 caught by their tests, 2 proved equivalent, 1 waived with its reason | make mutants |
| proofs | all decided and passing | 12 of 13 proof files pass, among them the DMA proofs of outstanding limits, WLAST, response routing, landing room and the soft-reset bound (unbounded) and ring order (bounded, depth 14); the full-size distinct-key sorter proof stays undecided, see the known issues | make formal |
| descriptor-ring protocol models | no error, no deadlock | 13 of 13 runs pass: 8 configurations of the ring and retire models and 5 planted faults that each model must report | make model |
| line and branch coverage of rtl/ | 90% each | 97.9% of lines and 96.6% of branches over 63 unit and top-level tests of both builds at both sizes, 14 exclusions with reasons; ank_ingest_h, ank_mcu, ank_pkg and ank_qrd_pass are below 90% of branches, mostly branches that end in a return, which Verilator 5.052 never counts | make coverage |

The BER and LLR figures come from the bit-true model, not from an RTL
simulation of 200,000 vectors. The RTL matches the bit-true model bit for bit
in every top-level test, which is what ties the two together.

## Known issues

| issue | reason |
|---|---|
| make pnr is not wired, and layout has not been run | the small build is now 176,476 cells after synthesis and ank_qrd at two antennas 88,608, both past the 40,000 cells of a whole-block layout run, so layout needs unit-by-unit runs that are later work |
| the whole-sorter proof on distinct keys (dv/formal/sorter/sorter.sby) stays undecided | the solver does not finish the counting argument; the same K-best property is proved on two-valued keys by the 0-1 principle (dv/formal/sorter/sorter01.sby), and every merge node is proved on its own |
| the ownership proof runs at two antennas and two tones per bank | a four-antenna run did not finish within 11 minutes |
| the accuracy figures are from the bit-true model, not an RTL run | an RTL simulation of 200,000 vectors has not been run |
| coverage is not in CI | one Verilator build of the build S top-level testbench took 53 minutes of a 95-minute run on a loaded machine |
| four files are below 90% branch coverage | Verilator counts no branch that ends in a return, and the counts show most of those branches ran; the rest are a constellation above QAM_MAX in a small-build descriptor (drawn only at random in the DMA bench) and paths that only a KMAX of 8 or a QAM_MAX of 1 with K of 8 or more would take, which no shipped build has |
| timing margins after synthesis are a few picoseconds on several units, and no layout timing exists | the synthesis tool trades spare time for area; the slack on an ideal clock before buffering is negative on the full-size tops |
| build J's job records carry no per-vector tuser flags | a record is exactly the 32 LLR bytes of a vector, so the flags of a job's vectors are ORed into its status word |
| a PROTO_ERR interrupt and count appear one clock after the faulty beat | the per-clock count is registered in ingest before it reaches the register file; the interface states the timing |
| mutant 33 (the DMA's read-data valid reset value) is waived | its reset value is never sampled because the DMA's readers leave reset a clock later; the equivalence flow here cannot prove a difference across reset |
| the DMA's ring-order proof is bounded at depth 14 and takes RING_SIZE as written only while the ring is idle | unbounded runs of it stayed undecided after 15 minutes; the other DMA proofs are unbounded, and RING_SIZE writes during a drain are covered by the DMA testbench |
| the build S testbench keeps its own APB driver | the build J testbench uses the shared driver dv/tb/tb_apb_master.sv, the random helper of dv/tb/tb_pkg.sv and the same bit-true model; moving build S onto the shared driver is later work |
