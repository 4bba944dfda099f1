Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan against the
requirements added four cases (R1 to R4). The eight-stream build was reviewed
the same way before its design began, which gave DR14 to DR18, and so was
the a priori input, which gave DR19 to DR23, pilot phase tracking, which
gave DR24 to DR28, and per-tone K, which gave DR29 to DR35. Each fault below has its failing
case, its severity, the fix now in the design and the test or run that covers
it. Where that test has not landed or does not pass yet, the last column says
so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - H beat 0 waits on an empty queue. A commit at t is taken by H at t+1,
       before the noise terms are derived, so the first tones get a wrong
       extension and the packet a wrong LLR scale.
     - serious
     - A queue entry carries a derived bit and H takes only derived entries.
       Derivation runs on the entries in order.
     - top_dr1, ingest unit bench
   * - DR2
     - The rotator's meta reads and ank_llr's reads of an older tone meet on
       one one-port macro, and ank_out reads the bank context after the bank
       could be reclaimed.
     - serious
     - e_t, the permutation and the rank flag travel in the vector sideband.
       The first stage of a pair forwards R_mm. The bank is freed only when
       the packet's last vector enters the output FIFO.
     - top_dr2, rstore unit bench
   * - DR3
     - At K=16 no node merges paths 1 to 8 with paths 9 to 16, so the children
       of paths 9 to 16 are lost when parents have PEDs 0 to 15.
     - serious
     - Merges keep 16 entries and a halves node merges the two 16-lists. K=4
       and K=8 pass a matching delay.
     - sorter proof on two-valued keys (bounded, depth 18), merge-node
       proofs (bounded, depth 6), sorter unit bench, top_kmix. The sorter
       proof on distinct keys stays undecided.
   * - DR4
     - In build J a soft reset during a half-issued write burst waits forever
       for beats that never come.
     - serious
     - A write burst is issued only when all its beats are buffered. The
       soft reset drains issued bursts and outstanding responses before the
       data path reset.
     - topj_dr4, DMA unit bench (dr4_write, dr4_read), soft-reset proof
   * - DR5
     - In build J an illegal descriptor behind a long job retires first, so
       software reuses the running job's buffers.
     - serious
     - Jobs retire strictly in ring order, status writes after the previous
       one's response.
     - topj_dr5, DMA unit bench (dr5), ring-order proof (bounded, depth 14), ring model
   * - DR6
     - R rows written in detection order before the later picks are known put
       off-diagonal entries against the wrong symbols (order 2, 3, 0, 1).
     - serious
     - Each R slice is written when the pick that completes its order is
       known.
     - QRD unit bench, top_dr6
   * - DR7
     - 802.11 and 38.211 labels are complements, so a bit-order change alone
       gives every LLR of one standard the wrong sign.
     - serious
     - ank_llr uses the packet's label table, and ank_out only orders bits.
     - llr unit bench, model label tests, top_dr7
   * - DR8
     - A packet's first vector is admitted on the previous packet's ACTIVE
       bank when a short packet sits between two long ones.
     - serious
     - The first vector waits for READY and takes the bank to ACTIVE. Later
       vectors follow the rotator's own bank record.
     - rstore and rotate unit benches, top_dr8
   * - DR9
     - Normalizing into [2^14, 2^15) lets R_ii overflow 16 bits, and a 20-bit
       z saturates often at 256-QAM.
     - serious
     - Normalize into [2^12, 2^13] and carry z at 22 bits.
     - QRD unit bench, top_dr9
   * - DR10
     - Sixteen passes of 8 clocks leave no room for the pivot steps within
       2,200 clocks.
     - serious
     - 12 iterations a pass with registered direction bits, and an itemized
       budget of 145 clocks.
     - QRD speed check in the QRD unit bench
   * - DR11
     - Build J with six outstanding reads falls behind during every QRD.
     - serious
     - Up to 16 reads in flight with y first and landing buffers of 8 KB for
       each reader.
     - topj_rate, topj_rate_full (make long)
   * - DR12
     - APB refused during soft reset stalls software polling STATUS.
     - minor
     - APB stays live and STATUS shows the soft reset. In build J ring
       register writes during the soft reset follow the interface's rules.
     - regs unit benches (both builds), top_reset, topj_dr4, topj_regs
   * - DR13
     - An output FIFO on two alternating one-port banks reads and writes one
       bank in the same clock.
     - minor
     - The FIFO uses 1R1W register files.
     - out unit bench, top_stall
   * - DR14
     - Eight-stream build, 16 packets of 1,024 tones by 8 symbols. The first
       packet's last H beat enters at clock 4,095 and its first LLR beat
       leaves near clock 4,790, more than the 4,054 spare clocks that 97% of
       131,072 vectors allow, even if packet changes cost nothing.
     - serious
     - Two figures at eight antennas: at least 96% of clocks deliver a vector
       from the first input beat, and at least 99.5% from the first LLR beat
       to the last, which leaves about 44 clocks per packet change.
     - top_eight_rate_full under make long
   * - DR15
     - With the package types sized for eight antennas and zero-driven fields
       in smaller builds, the 4x4 build's Q^H words grow from 128 to 256 bits,
       its store from 1.6 to about 4 Mbit and its FIFO word to about 600 bits,
       because a RAM keeps bits that are only written with zero.
     - serious
     - Every RAM word (Q^H rows, R slices, meta word, FIFO entry) is packed to
       the build's own antenna count. Pipeline registers carry the package
       types, and synthesis removes their constant fields.
     - make synth of the full and small builds before and after, counting RAM
       macros and cells
   * - DR16
     - One four-stream channel with RANK_THRESH = 1,000 and a weakest R_mm of
       1,500 at 4x4 is normalized one octave lower at eight antennas, where
       R_mm is 750, so only the eight-antenna build sets the rank flag.
     - serious
     - The eight-antenna build compares 2 R_mm with RANK_THRESH, which keeps
       the four-antenna scale.
     - top_dr16 and top_eight_dr16 (the same channel on both builds, with the
       same flags and counts), model test of the case
   * - DR17
     - An LLR beat at eight antennas has 512 data bits, 64 tkeep bits, tuser
       and tlast, and a FIFO sized by the data alone drops tkeep.
     - serious
     - The FIFO entry keeps the tkeep bits of every byte the build can fill,
       604 bits at eight antennas.
     - every eight-antenna top-level test, which checks tkeep on every beat,
       and the output unit bench at eight antennas
   * - DR18
     - At eight antennas row m's R slice waits for every later pick, up to
       about 220 clocks at one tone every four clocks, so tens of kbit of
       flops ride beside the QRD array that no budget counts.
     - minor
     - The R rows keep riding beside the array to the last stage, and the
       specification states their cost at eight antennas. The alternative
       (rows in column order and a selection in every stage pair) would
       change the released builds' store and layers.
     - unit_qrd_eight (tones whose order is not the identity), make synth of
       ank_qrd at eight antennas
   * - DR19
     - 4x4 16-QAM K=8 with a strong correct prior of +24 on a bit whose value
       is 0. Every path with the bit at 1 pays 24, so no survivor has it, and
       subtracting the prior from the clipped posterior gives ``CLIP - 24``,
       the wrong sign at a clip level of 16 or no information at 31.75, on
       the bits the detector is surest of. The posterior error rate cannot
       see it.
     - serious
     - A bit with no counter-hypothesis gets ``+-CLIP`` with the sign of the
       hypothesis present. The accuracy run fixes the clip level at its reset
       value and compares the float K-best with an exact enumerating
       soft-in soft-out detector.
     - top_prior_strong, top_small_prior_strong, top_eight_prior_strong
       and topj_prior_strong (bits every path agrees on), LLR unit bench,
       model tests, make accuracy
   * - DR20
     - With all-zero priors a confident bit clamped to ``+-CLIP`` was thought
       to differ from the LLR without priors. No fault: that LLR is clamped to
       ``+-CLIP`` too, so ``clamp(L_D - 0)`` is the same value.
     - none
     - None needed.
     - top_prior_zero, top_small_prior_zero, top_eight_prior_zero and
       topj_prior_zero (zero priors bit-exact with the same packet without
       APRIORI, at a clip level below 127), model tests
   * - DR21
     - Build J at 4x4 256-QAM and 8 symbols with priors. While the next job's
       H streams, y and priors need 48 bytes a clock and H 32, against 64.
       Shared evenly after y, priors fall to 0.75 vectors a clock for about
       2,700 clocks per job change, and throughput to about 91%.
     - serious
     - Fixed read priority y, then priors, then H. H gets the 16 bytes left
       and its QRD still ends well inside the job. Full rate needs at least
       5 symbols a packet, which the README states.
     - topj_prior_rate_full with its @turns and @oldest memories and
       topj_prior_rate_5sym in make long, DMA unit bench (read_priority,
       no_starve, h_pace). Address priority alone left H a third of the read
       data when the memory returns every ID's due bursts in turn, so while
       an APRIORI job's y streams, H of a later job is paced by the y vectors
       that the core takes (specification, Read sizing). The prior reader
       also starts a job only once every H burst of that job is granted, so
       at start-up y and priors no longer take all 16 read slots before job
       0's H. The runs reach 97.86% from the first read, 97.57% against
       whole bursts in turn and 97.72% against whole bursts oldest first.
   * - DR22
     - A one-thread source presents y beat 0 and waits for its handshake
       before the prior beat, while y's ready waits for the prior's valid, so
       it hangs. A decoder looped from the LLR port to the prior port
       deadlocks when an ordinary packet sits between a packet and its second
       pass.
     - serious
     - No join at the port. Each stream has its own framer and FIFO, neither
       ready depends on the other, the rotator admits when both heads hold
       the vector, and the interface requires that neither stream waits on
       the LLR output.
     - top_prior_thread, top_small_prior_thread, top_eight_prior_thread
       (one thread alternating y and prior beats), top_prior_late,
       top_small_prior_late and top_eight_prior_late in make long (prior
       stream idle, then late), ingest unit bench
   * - DR23
     - The per-path sorting network lengthens every stage, so the 4x4
       admission-to-FIFO latency grows from 175 to 199 clocks, and the 2x2
       and 4x4 builds grow by the feature's logic and RAM.
     - minor
     - Accepted as a deliberate change of the released latency, with no build
       parameter. The latency table and tests take the new figures, the
       output FIFO stays deeper than the latency in every build, and every
       released target must still be met, with make synth and make pnr
       reporting the growth.
     - top_latency, top_small_latency, top_eight_latency, make long, make
       synth, make pnr
   * - DR24
     - Two of four streams, noiseless, one pilot tone a symbol,
       R = [[1, 1], [0, 1]] in detection order and offsets of 0 and 30
       degrees. The top row's tap is ``z_1 - R_12 q = e^(j30) q``, so stream 0
       is given 30 degrees as well and is decided wrongly in symbols 2 and 3.
       The tap had been taken as ``R_mm q_m e^(j delta_m)`` alone, while the
       residual of the streams below enters it to first order after a step.
     - serious
     - The specification gives the full tap, ``u_m = z'_m - sum R'_mj q_j``,
       and the settling and capture range that the model finds: at g = 0 and a
       fixed order one more update per row from the bottom, so every phase is
       in force from symbol 2N.
     - Model tests test_pilot (Tap, Settling), top_pilot_offsets and
       top_small_pilot_offsets (every hard decision right from the settling
       symbol), top_pilot_step, top_pilot_ramp, unit_layer_tap
   * - DR25
     - A 4x4 tone with order (2, 0, 3, 1) needs ``e^(j(Phi0 - Phi2))`` at
       pair 4 and the next tone another stream pair. Per-stream phasors alone
       cost a second multiply per entry, and 36 CORDIC runs at eight antennas
       put the update past the 1,024 clocks of the next symbol, so every
       second boundary stalls.
     - serious
     - ank_pilot forms N + N(N-1)/2 phasors from binary-angle differences at
       one a clock, and each pair selects its entries' phasors by the tone's
       streams, one multiply an entry. The update latency is itemized at 93,
       248 and 539 clocks in the small, full and eight-stream builds.
     - Model tests test_pilot (Phasors), unit_pilot, top_pilot_short (the
       admission stall against the budget), top_eight_pilot_rate_full and
       top_pilot_rate_full (make long), pilot_own proof
   * - DR26
     - A build J job of 8,192 vectors with 0xFFFFFFFF at descriptor offset 44
       reads 2^35 bytes past its y buffer. The list 64, 0x00FFFFFF, 128, 192
       lost its last two entries when each entry was compared with the
       previous entry rather than the last one taken.
     - serious
     - A count above the vector count makes an illegal job, the list is never
       read past the count, and an entry is compared with the last entry
       taken, so later entries are still taken. A read error ends the list
       and sets LIST_ERR.
     - topj_pilot_skip, topj_pilot_errors, topj_small_pilot, DMA unit bench
       (pilot_list, pilot_illegal, pilot_err, pilot_pages), jobdma_list proof
       (bounded, depth 17)
   * - DR27
     - With PILOT_GAIN 3 and a constant drift w per symbol the tracked error
       over 16 symbols averages 5w against 7.5w untracked, so half the BER of
       PILOT clear is not assured.
     - minor
     - The accuracy targets fix g = 0, the reset value of PILOT_GAIN.
     - Model tests of the loop at every g (test_pilot, Loop), the pilot step
       of make accuracy at g = 0
   * - DR28
     - PILOT set and no pilot marks. A CORDIC at angle 0 still turns by
       +-atan 2^-i at every step, and a Q1.15 phasor cannot hold 1, so z and R
       differ in their last bits from PILOT clear.
     - serious
     - Phasors come from a generated quarter-wave table with 2 integer bits,
       where angle 0 is exactly (16384, 0) and the rotation returns its
       operand.
     - Model tests test_pilot (Phasors, and PILOT set without marks bit-exact
       with PILOT clear at 2, 4 and 8 antennas), top_pilot_zero,
       top_small_pilot_zero and top_eight_pilot_zero
   * - DR29
     - A one-tone packet, then a 200-tone packet whose H is followed at once
       by a third packet's H. The first packet frees its bank while the
       second's last tones are still in the CORDIC array, the third claims
       it, and a single histogram mixes the two packets' codes, so more than
       LIMIT tones of the second get K=16.
     - serious
     - The QRD keeps the counts per bank, indexed by the bank bit of each
       matrix and cleared when the bank is claimed.
     - top_kauto_dr29, the QRD benches' sequence of three packets, the kcut
       and klimit proofs
   * - DR30
     - T4 = 64, or T16 = SHARE16 = 64 (a cut of 64), held in 6 bits as 0,
       sends every tone not at K=16 to K=4, or none to K=16.
     - serious
     - T16, T4 and the cut are 7-bit values wherever they are held or
       compared.
     - top_kauto_k8 (T16 = 0 and T4 = 64 against K=8), top_kauto_ends
       (T16, T4 and SHARE16 at 0 and 64), the QRD and rotator benches
   * - DR31
     - The same channel at four and at eight antennas. The eight-antenna
       R_min is half and its e_t one less, so a planned correction of +4
       would put every eight-antenna code about 6 dB high.
     - serious
     - No correction at eight antennas.
     - top_kauto_dr31 and top_eight_kauto_dr31 (one channel with the same
       codes, cut and K), the model test of the two builds
   * - DR32
     - An AUTO packet with N0 = 0 and a near-singular tone gives every tone
       code 63, so all tie, none gets K=16 and the weakest runs at K=4.
     - serious
     - With N0 = 0, L_N0 takes the value of the smallest nonzero N0, and a
       rank-flagged tone gets code 0.
     - top_kauto_dr32, N0 = 0 in top_kauto_k8 and top_kauto_mixed, the QRD
       benches
   * - DR33
     - The K code at LLR tuser bits 30:29 in every packet would change the
       beats of fixed-K packets.
     - serious
     - The field carries the K code in AUTO packets only and is zero in the
       others.
     - every earlier test passing unchanged, and the K code of every beat
       checked in every top-level test of build S
   * - DR34
     - At a packet change in AUTO the look-ahead reads tone 0's code from a
       READY bank, against the store's rule that readers read only an ACTIVE
       bank.
     - minor
     - The rule is that the QRD writes only a FILLING bank and the readers
       read only a READY or ACTIVE bank, the look-ahead only the bank that
       the next vector will take.
     - the ownership proof with the code arrays, ownership/look on the
       rotator, and their assertions in the benches
   * - DR35
     - An AUTO packet of 1,024 tones whose H tlast comes 300 tones early. The
       padded tones share the lowest code, CUT falls to it, and none of the
       real tones gets K=16. A build J H read error does the same.
     - serious
     - A tone whose H is all zero gets code 63, ahead of the rank-flag rule.
     - top_kauto_dr35, top_kauto_zero_rank, topj_kauto_errors, the QRD
       benches
   * - R1
     - The final PED holds ``N0 sum |s_j|^2 / E_j`` from the extension rows. Four
       16-QAM streams with nearly cancelling columns give an LLR of the wrong
       sign above magnitude 2, and a floating-point model of the same
       algorithm shares the error.
     - serious
     - ank_llr subtracts the term, in PED scale, from every final path before
       the minimum search. The floating-point reference LLRs use
       ``||y - Hs||^2`` alone.
     - llr unit bench, model test of the case
   * - R2
     - One surplus y beat pairs every later packet's y with the wrong H, and
       nothing is flagged after the first packet.
     - serious
     - After a count that ends without tlast, beats are discarded until a
       first-index beat, which starts the next packet, or a tlast beat.
     - ingest unit bench, model framing tests, top_proto
   * - R3
     - In build J a soft reset leaves jobs 2 to 4 in the ring, and the block
       runs them again into buffers that software has reused.
     - serious
     - Soft reset cancels every unretired job, sets RING_TAIL and the fetch
       pointer to RING_HEAD, and keeps fetching off until software enables
       the ring again.
     - topj_r3, DMA unit bench (r3)
   * - R4
     - A commit during soft reset is accepted into a queue held empty and
       lost, and the next packet hangs.
     - serious
     - A commit during soft reset is refused with result 3 and flagged.
     - regs unit bench, top_reset
