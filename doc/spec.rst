Ankogel-MIMO detector specification
===================================

Ankogel-MIMO detects one received vector of up to four spatial streams per
clock, or up to eight in the eight-stream build, and returns max-log LLRs for
each stream's LDPC decoder. A packet is a run of tones that share one set of
settings. Each tone has one channel matrix H and one received vector y per data
symbol. We take an MMSE-extended sorted QR decomposition of every tone's H
once, keep R, Q^H and the column order in a ping-pong store, and detect every
y of the packet against it with a real-valued K-best search over two layers
per antenna. While one packet is detected, the QR
decomposition of the next packet fills the other bank of the store.

This document gives every number that the bit-true model and the RTL must
share. What is seen at the ports and registers is in the interface
specification. The algorithm follows the paper "VLSI
architecture of a K-best detector for MIMO-OFDM wireless communication
systems" (Jian and Shi, Journal of Semiconductors 30(7), 2009), sections 3.2
and 4.

.. code-block:: text

   APB ==> ank_regs -- context --+                                          o_irq
                                 v
   H ===> ank_ingest == H ==> ank_qrd ==> ank_rstore -- bank 0 | bank 1
   y ===>     ||                             | Q^H, meta      | R slices
              ++======== y ============> ank_rotate == z ==> layer 1 ==> ... ==> layer 8
                                             ^                                   |
                                             |                       ank_llr <===+
                                             +------ credits ------- ank_out ===> LLR

Build parameters
----------------

The core is parameterized by antenna count, largest constellation and largest
K. The shipped builds are below. Build J exists at two and four antennas only
and refuses ``N_ANT = 8`` at elaboration, because at eight streams its one
512-bit memory port would have to carry 64 bytes a clock in each direction
before any latency or overlap peak.

============== ============ ================ ======== ==============================
build          ``N_ANT``    ``QAM_MAX``      ``KMAX`` use
============== ============ ================ ======== ==============================
full           4            256-QAM (code 3) 16       make synth, full-size tests
small          2            16-QAM (code 1)  4        make pnr, small-size tests
eight          8            256-QAM (code 3) 16       build S only, make synth, tests
============== ============ ================ ======== ==============================

The receive antenna count equals ``N_ANT``. The stream ports carry
``ANT_W = max(N_ANT, 4)`` antennas, so the small build keeps the four-antenna
port format. A build reads H rows and y antennas 0 to ``N_ANT - 1`` only and
ignores the others on its ports.

A build has ``2 N_ANT`` layer stages, and its lists have ``min(KMAX, 8)``
lanes per clock. K modes above ``KMAX`` and constellations above ``QAM_MAX``
never reach the data path, because a commit with them is refused.

The types of ``ank_pkg`` are sized for eight antennas. A smaller build carries
them through its pipeline registers with the fields below driven with zero,
and synthesis removes those registers. Memories are a different matter,
because a RAM keeps bits that are only ever written with zero. Every RAM word
(the store's Q^H rows, R slices and meta word, and the output FIFO entry) is
therefore packed to the build's own antenna count before it reaches the RAM
wrapper, and the RAMs of the full and small builds hold exactly the bits they
held before the eight-stream build existed. With ``KMAX`` of 8 or less the half
flag of the detection chain is zero as well.

=================== ==========================================================
value               fields that are zero
=================== ==========================================================
vector sideband     ``z``, ``row_qam`` and ``perm`` of rows ``N_ANT`` and up,
                    and the bits of every ``perm`` entry above
                    ``perm_bits(N_ANT)`` (one bit at two antennas, two at four)
path list           lanes ``KMAX`` and up, history slots ``2 N_ANT`` and up,
                    and level index bits ``QAM_MAX + 1`` and up
LLR vector          streams ``N_ANT`` and up, and bits ``QAM_MAX + 1`` and up
                    of each dimension
LLR sideband        ``qam`` of streams ``N_ANT`` and up
output beat         bytes ``8j + 2 QAM_MAX + 2`` to ``8j + 7`` of every
                    stream, every byte of streams ``N_ANT`` and up, and their
                    tkeep bits
=================== ==========================================================

Notation
--------

All arithmetic below is on integers. ``rnd(v, n)`` for ``n > 0`` is
``floor((v + 2^(n-1)) / 2^n)``, that is, round half up, and for ``n <= 0`` it
is ``v * 2^(-n)``. ``sat(v, w)`` clamps ``v`` to the ``w``-bit two's
complement range. ``>>>`` is an arithmetic shift right, which is a floor
division by a power of two. Streams, rows and columns are numbered from 0.

Constellations
--------------

Each stream uses a square QAM whose real and imaginary parts are PAM levels
in the odd-integer lattice. ``L`` is the number of levels per dimension and
``q`` the bits per dimension.

======== ====== === === ====================== ================= =================
QAM      code   L   q   E_j = 2(M-1)/3         ``COL_SCALE``     ``COL_SCALE_SQ``
======== ====== === === ====================== ================= =================
QPSK     0      2   1   2                      46341             32768
16-QAM   1      4   2   10                     20724             6554
64-QAM   2      8   3   42                     10112             1560
256-QAM  3      16  4   170                    5026              386
======== ====== === === ====================== ================= =================

``COL_SCALE`` is ``round(2^16 / sqrt(E_j))`` and ``COL_SCALE_SQ`` is
``round(2^16 / E_j)``. A PAM level ``s`` is held as its index
``idx = (s + L - 1) / 2``, a 4-bit value from 0 to ``L-1``, so
``s = 2 idx - (L - 1)``.

Packet settings
---------------

A context holds the stream count ``N`` (1 to ``N_ANT``), each stream's
constellation, the K mode, the noise variance ``N0``, the tone count (1 to
1,024), the symbol count (1 to 4,096), the LLR standard, the LLR clip level
``CLIP`` (1 to 127) and ``RANK_THRESH``. Streams ``j >= N`` are absent.

``N0`` is an unsigned 32-bit value with 4 fractional bits (``N0reg``), in
units of the squared port LSB of one complex component pair, that is, the
variance of the complex noise on y.

Ingest derives three terms per context with a sequential unit, before any H
takes the context:

* ``SQRT_N0 = floor(sqrt(N0reg))``, 16 bits. It is ``sqrt(N0)`` with 2
  fractional bits.
* For ``N0reg > 0``: ``lz = floor(log2(N0reg))``, ``INV_EXP = lz - 15``
  (-15 to 16), ``nm = N0reg >> INV_EXP`` when ``INV_EXP >= 0`` and
  ``N0reg << -INV_EXP`` otherwise (so ``2^15 <= nm < 2^16``), and
  ``INV_MANT = floor((2^31 - 1) / nm)``. Then ``1/N0`` is close to
  ``INV_MANT * 2^(-27 - INV_EXP)``.
* For ``N0reg = 0`` (zero forcing): ``INV_MANT = 65535``, ``INV_EXP = -16``
  and the flag ``N0_ZERO`` is set. The LLR unit then clips every LLR whose
  difference is not zero, as given under LLR scaling.

The square root and the mantissa are found bit by bit, one bit per clock,
with no divide operator.

Ingest scaling and the tone exponent
-------------------------------------

Ingest multiplies column ``j`` of H by the stream's ``COL_SCALE`` and forms
the MMSE extension entry of the stream. Both are taken to the common scale
``2^18``::

   A_raw[r][j] = H[r][j] * COL_SCALE[q_j] * 4        (real and imaginary parts)
   X_raw[j]    = SQRT_N0 * COL_SCALE[q_j]            (real, non-negative)

Columns and extension entries of absent streams are zero. ``mx`` is the
largest of ``|Re A_raw|``, ``|Im A_raw|`` and ``X_raw`` over the tone. With
``b = floor(log2(mx))`` (and ``b = 0`` when ``mx = 0``) the shift is
``sh = NT - b`` and the tone exponent is ``e_t = NT + 18 - b``, held in a
6-bit signed field. ``NT`` is 12 in builds of up to four antennas and 11 at
eight antennas, where R_ii can reach about ``sqrt(17)`` times the largest
component over nine non-zero entries and must still fit 16 bits. Port values
bound ``b`` to 32, so ``e_t`` lies from -2 to 30, or from -3 to 29 at eight
antennas. Every value is then taken to 16 bits::

   A[r][j] = rnd(A_raw[r][j], -sh)      (a left shift when sh >= 0)
   X[j]    = rnd(X_raw[j], -sh)

The largest magnitude then lies in ``[2^NT, 2^(NT+1)]``, so ``A = H c 2^e_t``
and ``X = sqrt(N0) c 2^e_t`` to within rounding. Every later formula is
written in ``e_t``, so the rotator, the PED scale and the LLR scaling absorb
the lower octave of the eight-antenna build with no change. An all-zero tone
with ``N0 = 0`` gives a zero matrix and ``e_t = NT + 18``. y passes ingest
unscaled.

MMSE-extended sorted QR decomposition
-------------------------------------

The QRD decomposes the ``2 N_ANT x N_ANT`` extended matrix ``[A; diag(X)]``
with ``[I; 0]`` appended as ``N_ANT`` more columns, so that the same rotations
leave Q^H in the appended columns of the first ``N_ANT`` rows. The full build
works on an 8x4 matrix, the small build on a 4x2 one and the eight-stream
build on a 16x8 one. It is Wubben's sorted
QR with the pivot chosen by least downdated column norm, built from CORDIC
rotations. Everything below is written for any ``N_ANT``.

Working values
~~~~~~~~~~~~~~

The working matrix has ``2 N_ANT`` row slots of ``2 N_ANT`` complex entries
(columns 0 to ``N_ANT - 1`` are the matrix, the rest the appended identity).
Values are 22-bit signed with 4 guard bits, so a 16-bit value ``v`` enters as
``v << 4``.

* Slot ``r < N_ANT``: ``A[r][0 .. N_ANT-1]`` and the 16-bit value ``2^14`` in
  appended column ``N_ANT + r``, which enters as ``2^18``.
* Slot ``N_ANT + j``: ``X[j]`` in column ``j``, every other entry zero.

Initial column norms are 32-bit, from the 16-bit values::

   n[j] = sum over r < N_ANT of (Re A[r][j]^2 + Im A[r][j]^2) + X[j]^2

CORDIC pass
~~~~~~~~~~~

A pass vectors one pair ``(x, y)`` and applies the same micro-rotations to a
set of follower pairs ``(a, b)``:

1. If ``x < 0``, negate ``x``, ``y`` and every ``a`` and ``b``.
2. For ``k = 0`` to 11, all values updated together from their old values:

   * if ``y >= 0``: ``x += y >>> k``, ``y -= x >>> k``, and for each follower
     ``a += b >>> k``, ``b -= a >>> k``;
   * otherwise: ``x -= y >>> k``, ``y += x >>> k``, and for each follower
     ``a -= b >>> k``, ``b += a >>> k``.

3. Gain compensation of every value, ``v = rnd(v * 39797, 16)``, where
   39797 is ``round(2^16 / 1.6467602)``.
4. ``y`` is set to 0.

The result ``x`` is non-negative. No value leaves the 22-bit range for legal
inputs, because every column norm stays below ``3 * 2^13`` and the CORDIC gain
is below 1.65.

Stages
~~~~~~

Stage ``i`` (0 to ``N_ANT - 1``) picks as pivot ``p_i`` the unpicked column
of an active stream with the least ``n``, and the lowest index on a tie.
When every active column has been picked, the lowest unpicked index is taken,
so absent streams come last. The stage works on the active row list of
``N_ANT + 1`` slots::

   L = [slots i .. N_ANT-1 in ascending order]
       + [slot N_ANT+p_0, ..., slot N_ANT+p_(i-1)] + [slot N_ANT+p_i]

Pass 1 vectors each row of L on its own. The pair is (Re, Im) of the row's
entry in column ``p_i`` and the followers are (Re, Im) of every other entry of
the same row (``2 N_ANT - 1`` pairs).

The passes that follow fold L into ``L0`` as a binary tree, one level per
pass. At level ``l`` (pass ``l + 1``), every slot ``La`` with ``a`` a multiple
of ``2^l`` is paired with ``Lb``, ``b = a + 2^(l-1)``, when ``b <= N_ANT``.
The fold of a pair vectors ``(Re La[p_i], Re Lb[p_i])`` and takes as followers,
for every other column ``c``, ``(Re La[c], Re Lb[c])`` and
``(Im La[c], Im Lb[c])``. The pairs of a level are disjoint. A stage thus runs
``1 + ceil(log2(N_ANT + 1))`` passes:

====== ========================== ========================== ==================================
pass   ``N_ANT = 4``              ``N_ANT = 2``              ``N_ANT = 8``
====== ========================== ========================== ==================================
1      L0, L1, L2, L3, L4 alone   L0, L1, L2 alone           L0 to L8 alone
2      (L0, L1) and (L2, L3)      (L0, L1)                   (L0, L1), (L2, L3), (L4, L5),
                                                             (L6, L7)
3      (L0, L2)                   (L0, L2)                   (L0, L2) and (L4, L6)
4      (L0, L4)                   none                       (L0, L4)
5      none                       none                       (L0, L8)
====== ========================== ========================== ==================================

A slot that is not rotated in a pass keeps its values exactly, with no gain
compensation. After pass 1 each pivot entry is real (its imaginary part was
set to 0). After a fold the second row's pivot entry is set to zero and the
first row holds the folded value. ``L0`` is slot ``i``, which becomes row
``i`` of R and Q^H::

   R[i][c]  = sat(rnd(slot_i[c], 4), 16)           for c = 0 .. N_ANT-1
   QH[i][r] = sat(rnd(slot_i[N_ANT + r], 4), 16)   for r = 0 .. N_ANT-1

Then the norms of unpicked columns are downdated with the 16-bit values,
``n[c] = max(0, n[c] - Re R[i][c]^2 - Im R[i][c]^2)``.

After the last stage, row ``m`` of R is in the detection frame. Its diagonal
is ``R_mm = R[m][p_m]`` and its entries are ``R[m][p_j]`` for ``j > m``. The stream
detected on row ``m`` is ``perm[m] = p_m``. The rank flag of the tone is set
when any row ``m < N`` has ``R_mm < RANK_THRESH``. At eight antennas the
comparison is ``2 R_mm < RANK_THRESH``, because that build normalizes one octave
lower and RANK_THRESH keeps the scale of the four-antenna build. A channel
clear of the threshold then sets the same flags in both builds.

Latency
~~~~~~~

The QRD takes one matrix every ``QRD_II`` clocks, the H beats of a tone: two
up to four antennas and four at eight. Each CORDIC retires two micro-rotations
per clock and does the ``QRD_II`` operations of one matrix on consecutive
clocks. Up to four antennas a matrix travels as two words, its matrix columns
and then its Q^H columns. At eight antennas it travels as four words of four
columns (matrix columns 0 to 3 and 4 to 7, then Q^H columns 0 to 3 and 4 to
7), and a pick can move a column from one word to the other, so each stage
sees the next word and holds one column of the low word for a clock. From
stage 4 on the pivot lies in the high word, and the low word, which is all
zero in the active rows by then, passes with the direction bits it is given.
A downdate waits for both matrix words, and the last stage's Q^H row ends with
its last word. The latency from the last H beat of a packet into ingest to the
last store write of that packet is itemized below and asserted in the QRD
testbenches.

=============================== =============== =============== ===============
step                            ``N_ANT = 4``   ``N_ANT = 2``   ``N_ANT = 8``
=============================== =============== =============== ===============
ingest scaling and exponent     4               4               4
initial norms and first pick    3               3               3
passes of 8 clocks              16, 128         6, 48           40, 320
downdates and picks             3 of 3, 9       1 of 3, 3       7 of 4, 28
last stage's later Q^H words    0               0               3
store write                     1               1               1
total                           145             59              359
=============================== =============== =============== ===============

A pass is 6 clocks of micro-rotations, 1 clock for the registered direction
bits and 1 clock of gain compensation. There are ``N_ANT`` stages of
``1 + ceil(log2(N_ANT + 1))`` passes each, and a downdate and pick between two
stages, so the total is
``8 + 8 N_ANT (1 + ceil(log2(N_ANT + 1))) + d (N_ANT - 1) + t`` clocks, with
``d = 3`` and ``t = 0`` up to four antennas and ``d = 4`` and ``t = 3`` at
eight. The last store write of a matrix thus comes 141 clocks (55 at
``N_ANT = 2``, 355 at ``N_ANT = 8``) after the QRD takes it.

The QRD takes a matrix only in phase 0 of a free-running count of ``QRD_II``
clocks. A packet's first matrix can therefore wait up to ``QRD_II - 1``
clocks at the QRD's input, and ingest and the H port wait with it. The later
matrices of a full-rate packet then arrive in phase 0. With the first H beat
at clock 0 of a 1,024-tone packet at full rate, the last tone's second beat
enters at clock 2,047 or 2,048 and the packet's last store write comes by
clock 2,192 or 2,193 (2,106 or 2,107 at ``N_ANT = 2``). At eight antennas the
last tone's fourth beat enters at clock 4,095 to 4,098 and the last write
comes by clock 4,454 to 4,457. The codes and cut of per-tone K take 5 more
clocks before the bank turns READY (Per-tone K), within the 2,200 and 4,500
of the QRD speed targets.

The R rows ride beside the array until the last stage, because slice ``p`` is
written only when the pick that completes its order is made. At eight
antennas that costs 60,160 register bits, 9.8% of the QRD's registers, against
10,032 at four antennas (counted in the synthesized netlists, where rows not
yet written and columns already picked are removed). Writing each row in
column order and selecting its entries through the permutation in every stage
pair would save these registers but change the store and the layers of the
released builds, so we keep the delay.

Store contents
~~~~~~~~~~~~~~

Per bank and tone the store holds:

* Q^H rows 0 to ``N_ANT - 1``, ``N_ANT`` complex 16-bit entries each
  (``QONE = 2^14``), written as soon as the row is final;
* R slices 1 to ``N_ANT``. Slice ``p`` holds row ``m = N - p``:
  ``rmm = R_mm`` and ``off[k-1] = R[m][p_(m+k)]`` for ``k = 1`` to ``p - 1``,
  the row detected at stage pair ``p - k``. Entries beyond ``p - 1`` are zero.
  Slices ``p > N`` are written with zeros. A slice is written once the pick
  that completes its order is known;
* the meta word: ``perm[m]`` for ``m < N_ANT``, ``e_t`` and the rank flag.

The write ports carry the eight-antenna types of ``ank_pkg``, with the rows,
entries, slices and ``perm`` fields from index ``N_ANT`` up driven with zero
and their write enables never asserted. The RAM words are packed to the build:

================ ============================ =========================== =============
word             bits                         ``N_ANT`` = 2, 4, 8         RAMs per bank
================ ============================ =========================== =============
Q^H row          ``32 N_ANT``                 64, 128, 256                ``N_ANT``
R slice ``p``    ``16 + 32 (p-1)``            up to 48, 112, 240          ``N_ANT``
meta word        ``ANT_W log2(ANT_W) + 7``    15, 15, 31                  1
================ ============================ =========================== =============

The meta word holds ``ANT_W`` permutation entries of ``log2(ANT_W)`` bits
(two bits up to four antennas, three at eight), then ``e_t`` and the rank
flag, so the smaller builds keep the word they had. A bank of the
eight-stream build holds 3,103 bits per tone, 3.2 Mbit for 1,024 tones.

Rotation
--------

The rotator forms ``z = Q^H y`` exactly and takes it to the scale of R::

   acc_re[i] = sum over r of (Re QH[i][r] Re y[r] - Im QH[i][r] Im y[r])
   acc_im[i] = sum over r of (Re QH[i][r] Im y[r] + Im QH[i][r] Re y[r])
   z[i]      = sat(rnd(acc, 14 - e_t), 22)

A saturated component sets the vector's ``zsat`` flag. The shift ``14 - e_t``
reaches 16 in builds of up to four antennas and 17 at eight, and the
accumulator takes 35 bits, or 36 at eight antennas.

Detection
---------

Layers
~~~~~~

Stage pair ``p`` (1 to ``N_ANT``) works on complex row ``m = N - p``. Its first stage
(stage ``2p - 1``) detects the real part of the row's symbol and its second
(stage ``2p``) the imaginary part. Pairs ``p > N`` pass the list through with
the same latency. Stage 1 always expands the root. The layer constellation of
row ``m`` is that of stream ``perm[m]``.

On the first stage of a pair each path computes, from its decided symbols::

   uc = z[m] - sum for k = 1 .. p-1 of off[k-1] * s(pair p-k)

with ``s = sI + j sQ`` the symbol the path decided at stage pair ``p - k``
(stages ``2(p-k) - 1`` and ``2(p-k)``). The stage uses ``u = Re uc`` and
keeps ``Im uc`` as the path's pending u for the second stage, which uses it
unchanged. Both use ``R = rmm``. ``u`` is 24-bit signed and exact. At eight
antennas ``uc`` sums up to seven decided symbols. A row of R is bounded by the
Frobenius norm of the normalized extended matrix, below ``sqrt(136) 2^12``
(every real and imaginary part of the nine entries of a column is below
``2^12``), and
seven 256-QAM symbols have a sum of ``|s|^2`` of at most 3,150, so ``|uc|``
stays below ``2^21 + 2^21.4``, inside 24 bits.

Order tables
~~~~~~~~~~~~

The region of a path is ``min(floor(|u| / |R|), L - 2)``, computed as the
number of thresholds ``k |R|`` (``k = 1 .. L-2``) with ``|u| >= k |R|``. So
``|u| = k |R|`` belongs to the region above, and ``R = 0`` gives region
``L - 2``, whose row, signed by ``sign(u)``, is then the order although every
level has the same distance. Row ``r`` of the order table lists the levels in ascending order of
``|r + 0.5 - s|``. The branches are the table row multiplied by
``sign(u) * sign(R)`` with ``sign(0) = +1``. This is the paper's rule of
section 3.2: for 16-QAM with ``sign(u) = sign(R)`` and ``|u| >= 2|R|`` the
order is ``[3 1 -1 -3]``, and Table 1 for 64-QAM is reproduced row by row.

====== ================================== ====== ==========================
QAM    region 0 .. L-2, sign(u)=sign(R)    QAM    region
====== ================================== ====== ==========================
QPSK   0: 1 -1                             16     0: 1 -1 3 -3
                                                  1: 1 3 -1 -3
                                                  2: 3 1 -1 -3
====== ================================== ====== ==========================

The 64- and 256-QAM rows follow from the same rule and are generated into the
RTL from it.

Branches and PEDs
~~~~~~~~~~~~~~~~~

For branch ``n`` of a path with level ``s``::

   e   = u - R s                        (exact, 25-bit signed)
   PED = min(parent + (e^2 >> 14), 2^20 - 1)

The list has up to K paths in ascending (PED, candidate index) order. The
paths in ranks 0 to 7 are lanes 0 to 7. At K=16 the list is carried over two
consecutive clocks, ranks 0 to 7 (half 0) and then 8 to 15 (half 1). The
number of branches per path rank, each capped at ``L``, is:

===== ==================================== ============================
K     ranks 0..7                           ranks 8..15
===== ==================================== ============================
4     3 3 2 2 - - - -                      -
8     6 6 4 4 3 3 2 2                      -
16    6 6 4 4 3 3 2 2                      3 3 2 2 2 2 1 1
===== ==================================== ============================

A branch of rank ``n`` of the path of rank ``a`` has the candidate index
``(a, n)``, ordered by ``a`` and then ``n``. This is the order of
``a * 6 + n``, and the RTL holds it as the 7-bit value ``{a[3:0], n[2:0]}``.
The root stage has one parent of PED 0 and expands it to ``min(K, L)``
branches in table order. Root branch ``n`` has candidate index ``(n, 0)`` and
is placed in lane ``n mod 8`` of half ``n / 8``. A stage of a pair beyond
``N`` passes the list through as one branch per path with ``e = 0``, index
``(a, 0)`` and level index 0.

Sorter
~~~~~~

Each stage keeps exactly the K smallest valid candidates in ascending order of
``(PED, candidate index)``. When there are fewer than K valid candidates the
remaining ranks are invalid. A survivor's history is its parent's with the new
level index at position ``stage - 1``. On the first stage of a pair the
survivor's pending u is its parent's ``Im uc``, and on the second it is unused
(zero).

Every stage has the same latency in every mode, ``LAYER_LAT`` clocks
(``MCU_LAT + SORTNET_LAT + SORTER_LAT + PATHS_LAT`` in ``ank_pkg``, 23). At K=16 the sorter
works on ranks 0 to 7 and then 8 to 15, and a halves node merges the two
16-entry lists and emits ranks 0 to 7 and then 8 to 15. K=4 and K=8 vectors
pass the halves node through a matching delay. A build with ``KMAX`` of 8 or
less has no halves node and cuts the tree's list to K itself, so its sorter
takes 8 clocks, or 4 with ``KMAX = 4``, where the two lane groups go straight
into the final merge. A stage of the small build thus takes 15 clocks in every
mode.

LLR computation
---------------

The final list after the last stage (stage ``2 N_ANT``) holds up to K paths. Stream ``j`` was detected
on row ``m`` with ``perm[m] = j``, at stage pair ``p = N - m``. Its I level
is the path's history at stage ``2p - 1`` and its Q level at stage ``2p``.

MMSE term
~~~~~~~~~

The extension rows add ``N0 sum_j |s_j|^2 / E_j`` to every PED, which biases
the LLRs, so it is taken out before the minimum search. Per vector and active
stream::

   P_j  = N0reg * COL_SCALE_SQ[q_j]
   X2_j = min(rnd(P_j, 26 - 2 e_t), 2^28 - 1)         (8 fractional bits)

and per valid path::

   T     = sum over active j of (sI_j^2 + sQ_j^2) * X2_j
   PEDC  = sat(PED - rnd(T, 8), 24)

The eight-stream build forms 64 LLRs per vector and undoes a permutation of
eight 3-bit entries. The sum ``T`` takes up to eight terms below
``450 * 2^28`` and is held in 40 bits (39 up to four streams). The rounding
shift ``26 - 2 e_t`` of ``X2_j`` reaches 30 in builds of up to four antennas
and 32 at eight, where ``e_t`` goes down to -3.

Labels
~~~~~~

The 802.11 label of level index ``idx`` is the Gray code
``idx ^ (idx >> 1)`` on ``q`` bits, and the 38.211 label is its bitwise
complement. Label bit 0 is the most significant bit. For 16-QAM the I levels
-3, -1, +1, +3 are 00, 01, 11, 10 in 802.11 and 11, 10, 00, 01 in 38.211.

Max-log LLR and scaling
~~~~~~~~~~~~~~~~~~~~~~~

For each active stream, dimension (I, Q) and label bit ``b``, ``M0`` and
``M1`` are the least PEDC over valid paths whose label bit is 0 and 1.
With both present, ``D = M1 - M0`` and::

   sh  = 11 + INV_EXP + 2 e_t
   LLR = clamp(rnd(D * INV_MANT, sh), -CLIP, CLIP)

The shift ``sh`` goes down to -8 in builds of up to four antennas and to -10
at eight (``INV_EXP = -15`` and ``e_t = -3``), where it is a left shift.
LLRs have 2 fractional bits and are positive for bit 0. When ``N0_ZERO`` is
set, ``LLR = CLIP`` for ``D > 0``, ``-CLIP`` for ``D < 0`` and 0 for ``D = 0``.
A bit with no path at 1 gets ``+CLIP``, and a bit with no path at 0 gets
``-CLIP``. A vector with no valid path at all gets ``+CLIP`` on every bit.

The vector's flags are ``llr_clip`` (some LLR equals ``+-CLIP``), ``ped_sat``
(some valid final path has PED ``2^20 - 1``), ``zsat``, ``rank_def`` and
``perr`` (the y beat was padded or had a wrong index).

Output bit order
~~~~~~~~~~~~~~~~

Stream ``j``'s LLRs go in bytes ``8j`` to ``8j + 2q - 1``. In 802.11 order
byte ``8j + n`` is I bit ``n`` for ``n < q`` and Q bit ``n - q`` after. In
38.211 order byte ``8j + 2n`` is I bit ``n`` and byte ``8j + 2n + 1`` is Q bit
``n``. tkeep marks those bytes of active streams, and every other byte is
zero.

A priori input
--------------

Iterative detection and decoding runs a packet through the detector more than
once. After the LDPC decoder has worked on a pass, the host sends the same
packet again (the same H and y) with the decoder's LLRs as a priori LLRs
``L_A``, one per coded bit. The detector adds them to its metrics and returns
extrinsic LLRs ``L_E = L_D - L_A``, where ``L_D`` is the max-log posterior.
A packet with the context bit ``APRIORI`` set takes one prior beat per
vector. With the bit clear no prior is taken, every prior below is 0, and
every output is bit-exact with a detector without this feature. The feature
is in every build, with no build parameter.

Prior format
~~~~~~~~~~~~

A prior beat has exactly the format of an LLR beat: stream ``j``'s priors in
bytes ``8j`` to ``8j + 7``, in the packet's bit order (Output bit order
above), 8-bit two's complement with 2 fractional bits, positive for bit 0.
``a(j, d, b)`` is the prior of stream ``j``, dimension ``d`` (I or Q) and
label bit ``b``. Bytes that an LLR beat of the packet would not keep (streams
``j >= N`` and bits ``b >= q`` of stream ``j``) are ignored and taken as 0.
A prior that framing pads (see Framing) is 0 in every byte. The value -128 is
legal and has the magnitude 128.

Penalties
~~~~~~~~~

In max-log form a bit whose label disagrees with the sign of its prior costs
``|L_A|`` and one that agrees costs nothing. One LLR unit is
``N0 2^(2 e_t)`` PED units up to the fixed scale of the LLR scaling, so a
prior byte converts to PED units with the packet's noise mantissa
``nm`` (Packet settings, 16 bits, ``2^15 <= nm < 2^16``) and the tone's
exponent::

   PEN_SHIFT = 20 - INV_EXP - 2 e_t
   pen(a)    = min(rnd(|a| * nm, PEN_SHIFT), 2^20 - 1)

``PEN_SHIFT`` lies from -56 to 42, or from -56 to 41 with ``N0 > 0``, and
for ``PEN_SHIFT <= 0`` the rounding is a left shift. ``pen(0) = 0``, and
``pen(a) = 0`` for every ``a`` when
``N0_ZERO`` is set. This is the inverse of the LLR scaling below: a
difference of ``pen(a)`` in PEDC gives an LLR of about ``|a|``.

For stage ``2p - 1`` (dimension I) and stage ``2p`` (dimension Q) of pair
``p <= N``, row ``m = N - p`` holds stream ``j = perm[m]`` with ``q`` label
bits. The penalty of PAM level index ``idx`` of the stage is::

   penalty(idx) = sum over b < q of pen(a(j, d, b)) * dis(a(j, d, b), label bit b of idx)

with ``dis(a, 1) = 1`` for ``a > 0``, ``dis(a, 0) = 1`` for ``a < 0`` and 0
otherwise, and the labels of the packet's standard (Labels below). The sum is
below ``2^22``. Stages of pairs beyond ``N`` have no penalty.

Branch metrics and the sorting network
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every branch, the root's included, takes its level's penalty::

   PED = min(parent + (e^2 >> 14) + penalty(idx), 2^20 - 1)

The expansion is unchanged. Each path still expands its first ``b`` branches
in distance order from the order tables, so the candidates are the same set
as without priors, with prior-augmented metrics. The floating-point model
makes the same approximation. A path's branches are then no longer in
ascending metric order, so each path's branches pass a sorting network on
``(PED, n)``, with ``n`` the branch rank in distance order, before the merge
tree. Invalid branches sort last, in rank order whatever their PED. The
candidate index stays ``(a, n)``, so ties break as before. With every penalty
0 the network returns the branches in the order it got them. The networks
have 12 compare-exchanges for six branches, 5 for four, 3 for three and 1 for
two. The root stage's branches sit one to a lane and need no network, because
the merge tree sorts them.

The network takes ``SORTNET_LAT`` (3) clocks in every stage, the root and
pass-through stages included, with or without priors, so every stage has one
latency in every mode. It lengthens each layer stage by 3 clocks (see
Pipeline and flow control).

Transport
~~~~~~~~~

The pipeline never stalls, so every consumer sees a vector at a fixed offset
from its admission, as with the R slices. The rotator takes a vector's prior
beat with its y beat, takes the bytes of each stream apart into I and Q
priors by the packet's standard, sets the ignored bytes to 0 and permutes the
streams into detection order with the tone's permutation. Two kinds of delay
lines, indexed by the admission slot, carry the result:

* one per stage pair, holding the priors of the pair's row (8 bytes), read in
  time for the pair's first stage, whose Q priors are delayed by one stage
  for the second stage;
* one in stream order for the LLR unit, holding the build's
  ``2 (QAM_MAX + 1)`` bytes of every stream.

A K=16 vector's two slots carry the same priors. Each delay line is a 1R1W
RAM behind the RAM wrapper, as deep as the least power of two at or above its
offset, and holds only the build's ``QAM_MAX + 1`` bytes per dimension. The
lines are written every clock out of reset at a free-running slot counter and
read their offset earlier. Pair 1 needs no line for its I priors, because its
first stage takes them in the clock the rotator delivers them. With
``layer_lat(KMAX)`` clocks per stage the offsets are:

================================= ===================================
priors                            offset from the rotator's output
================================= ===================================
pair ``p``, I (stage ``2p - 1``)  ``(2p - 2) layer_lat(KMAX)``
pair ``p``, Q (stage ``2p``)      ``(2p - 1) layer_lat(KMAX)``
LLR unit, every stream            ``2 N_ANT layer_lat(KMAX)``
================================= ===================================

Extrinsic LLRs
~~~~~~~~~~~~~~

``M0`` and ``M1`` are found over the PEDC of the prior-augmented PEDs as in
Max-log LLR and scaling. For a bit with prior ``a`` (0 in a packet without
APRIORI) and both ``M0`` and ``M1`` present, ``D = M1 - M0`` and::

   L_D = rnd(D * INV_MANT, sh)            (unclamped)
   L_E = clamp(L_D - a, -CLIP, CLIP)

This is exact in max-log form, because the bit's own prior term is the same on
every path with the same bit value. An implementation may saturate ``L_D`` to
``-256 .. 256`` before the subtraction, which leaves ``L_E`` unchanged, because
``|a| <= 128`` and ``CLIP <= 127``. When ``N0_ZERO`` is set, ``L_D`` is
``+infinity`` for ``D > 0``, ``-infinity`` for ``D < 0`` and 0 for ``D = 0``.
A bit with no counter-hypothesis gets ``L_E = +CLIP`` when no path has the bit
at 1 and ``-CLIP`` when none has it at 0, and a vector with no valid path gets
``+CLIP`` on every bit, as without priors. Subtracting ``a`` from a clipped
posterior would be wrong there, because a strong correct prior removes the
counter-hypotheses, and ``CLIP - a`` would report nothing, or the wrong sign,
on the bits the detector is surest of. With ``a = 0`` both rules give the LLR
of Max-log LLR and scaling exactly.

An LLR beat of an APRIORI packet carries ``L_E`` and its tuser flag ``extr``
is set. ``llr_clip`` and the counters refer to ``L_E``. A vector's ``perr``
flag is also set when its prior beat was padded or had a wrong index.

Framing of the prior stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The prior stream has its own framer and a small FIFO in ingest beside y's. It
walks the same packet sequence as y's framer, with the tone and symbol counts
of the same contexts, and skips packets without APRIORI. It applies the rules
of Framing to its own beats: a beat with a wrong index is used and flagged, an
early tlast pads the rest of the packet's priors with 0, and a count that ends
without tlast discards beats as for y. Each faulty prior beat raises one
protocol error. Neither stream's ready depends on the other, and a fault on
one never shifts the other. The rotator admits a vector of an APRIORI packet
only when the heads of both FIFOs hold it.

The prior FIFO holds two beats and the prior stream's ready is its room, so
priors at full rate enter one a clock whatever y does. y keeps its one output
register, which takes a beat when it is empty or when its vector is admitted
in the same clock, as before. For an APRIORI packet that admission waits for
the prior at the FIFO head. A source with one thread that offers a y beat, waits
for it to be taken and then offers the same vector's prior beat never blocks,
because each side takes its beat while the other's is still missing. A
vector of a packet without APRIORI never waits for a prior, even when
priors of a later packet are already in the FIFO.

Pilot phase tracking
--------------------

The RTL implements pilot phase tracking as the bit-true model
(``ankmodel.pilot``) does. In build J the DMA marks the pilot vectors from
each job's pilot list (see Build J).

Between the channel estimate and the last data symbol of a packet each
stream's phase drifts. In the uplink every stream comes from its own
oscillator, so residual frequency offset and phase noise turn each stream on
its own. A packet with the context bit ``PILOT`` set measures one phase per
stream from the pilot tones of its symbols and applies it to R and z of later
symbols, with no new QR decomposition. A phase ``theta_k`` on stream ``k``
multiplies column ``k`` of H by ``e^(j theta_k)``, and the MMSE-extended
factor becomes ``D^H R D`` with ``D = diag(e^(j theta_k))``, because the
column scaling is real. In detection order, with ``pi = perm``::

   R'[m][j] = e^(j (theta_pi(j) - theta_pi(m))) R[m][j]     for j > m
   R'[m][m] = R[m][m]
   z'[m]    = e^(-j theta_pi(m)) z[m]

The order, the rank flag and ``e_t`` do not change. The feature is in every
build, with no build parameter, and ``PILOT`` can be combined with
``APRIORI``.

Settings
~~~~~~~~

The context carries three fields (the interface gives their bits):

* ``PILOT`` turns tracking on for the packet.
* ``PILOT_AMP`` selects the pilot amplitude ``A``, 1 for code 0 and
  ``1/sqrt(2)`` for code 1.
* ``PILOT_GAIN`` is the loop shift ``g``, 0 to 3, for a loop gain of
  ``2^-g``.

Pilot values
~~~~~~~~~~~~

A pilot vector is an ordinary vector of the packet that is marked as a pilot
and carries the transmitted value ``A (a + j b)`` of every stream, with ``a``
and ``b`` each -1, 0 or +1. A stream that sends nothing on the tone (a DMRS
CDM group of another port, for example) has ``a = b = 0``. Each stream's value
is a 4-bit code, ``a`` in bits 1:0 and ``b`` in bits 3:2, each 2-bit field in
two's complement:

====== =====
field  value
====== =====
00     0
01     +1
11     -1
10     0 (reserved)
====== =====

The values of absent streams (``j >= N``) are taken as 0. The mark is taken
only on a counted y beat of a ``PILOT`` packet. A padded place has no mark,
and a beat used in its counted place with a wrong index keeps the mark and
values it came with. A vector taken as a pilot is detected like any other,
and its LLR beat has the ``pilot`` flag.

In lattice units the pilot of stream ``j`` is ``q_j = A sqrt(E_j) (a + j b)``.
The detector holds ``A sqrt(E_j)`` as ``PQ[PILOT_AMP][qam]``, an unsigned
constant with ``PQ_FRAC`` (8) fractional bits, ``round(A sqrt(E_j) 2^8)``,
which the tap applies by shift-add:

=========== ======= ======= ======= =======
``A``       QPSK    16-QAM  64-QAM  256-QAM
=========== ======= ======= ======= =======
1           362     810     1659    3338
1/sqrt(2)   256     572     1173    2360
=========== ======= ======= ======= =======

A QPSK pilot at ``A = 1/sqrt(2)`` is thus a point of the constellation.

Binary angles
~~~~~~~~~~~~~

Phases are binary angles of ``ANG_W`` (16) bits, ``2^16`` to a full turn, so
one LSB is 0.0055 degrees. ``wrap(v)`` takes an integer to the 16-bit two's
complement range modulo ``2^16``. Every sum and difference of angles below is
wrapped, and a 16-bit angle read as signed lies from -180 degrees up to, but
not including, +180 degrees.

Phase of a symbol
~~~~~~~~~~~~~~~~~

Symbol ``s`` of a ``PILOT`` packet is detected with the phases
``Phi_k(s)`` of streams ``k = 0 .. N_ANT - 1``. Symbols 0 and 1 use
``Phi_k = 0``. The pilots of symbol ``s`` give, once its last vector has been
detected, a residual angle ``delta_k`` per stream and the estimate
``theta_k(s) = wrap(Psi_k(s) + delta_k)``, where ``Psi_k(s)`` is the angle of
the phasor that was in force (Phasors below). The phase for symbol ``s + 2``
is then::

   Phi_k(s+2) = wrap(Phi_k(s+1) + (wrap(theta_k(s) - Phi_k(s+1)) >>> g))

with the difference read as a signed 16-bit value. A stream whose correlation
``c_k`` is 0 (no pilot of the symbol carries it, or the stream is absent) has
no estimate and keeps ``Phi_k(s+2) = Phi_k(s+1)``. Phases never carry over to
the next packet. The measurement of symbol ``s`` is applied two symbols later
so that the update is hidden behind a whole symbol (Update latency below).

Rotation of z
~~~~~~~~~~~~~

The rotator forms z as in Rotation and then turns every row ``m`` by the
phasor ``P_k = e^(-j Psi_k)`` of its stream ``k = perm[m]``::

   zr'[m] = sat(rnd(Re z[m] Re P_k - Im z[m] Im P_k, PH_FRAC), 22)
   zi'[m] = sat(rnd(Re z[m] Im P_k + Im z[m] Re P_k, PH_FRAC), 22)

The phasor has 16-bit signed parts with ``PH_FRAC`` (14) fractional bits, so
each product is 22 by 16 bits and each sum fits 39 bits before the rounding.
A saturated component sets the vector's ``zsat`` flag as a saturation of z
does, and the vector counts once in CNT_ZSAT whichever step saturated. Rows of
absent streams keep phase 0. A phasor of angle 0 is ``(2^14, 0)``, and the
rotation then returns z exactly.

Rotation of R
~~~~~~~~~~~~~

The first stage of pair ``p`` (row ``m = N - p``) turns the off-diagonal
entries of its R slice on their way from the store to the metric unit. Entry
``off[k-1] = R[m][p_(m+k)]`` multiplies the symbol of stream ``b = perm[m+k]``
in a row of stream ``a = perm[m]`` and takes the pair phasor
``e^(j (Psi_b - Psi_a))``. The table holds ``Q_ab`` for ``a < b`` only, so
an entry with ``a > b`` takes the conjugate of ``Q_ba``::

   Q = Q_ab            for a < b
   Q = conj(Q_ba)      for a > b
   Re off'[k-1] = sat(rnd(Re off Re Q - Im off Im Q, PH_FRAC), 16)
   Im off'[k-1] = sat(rnd(Re off Im Q + Im off Re Q, PH_FRAC), 16)

``rmm`` is not changed. An entry of R is no larger than the norm of its
column of the normalized extended matrix, below ``3 2^13`` up to four antennas
and ``sqrt(17) 2^12`` at eight, so the saturation never acts on a slice that
the QRD wrote, and it raises no flag. Pair ``p`` makes ``p - 1`` complex multiplies of 16 by
16 bits, ``N_ANT (N_ANT - 1) / 2`` over the build. The second stage of the
pair and the metric units see ``off'`` in place of ``off``, and stages of
pairs beyond ``N`` are not changed.

Pilot tap
~~~~~~~~~

A pilot vector reaches the first stage of pair ``p <= N`` with ``z'`` and the
row's ``off'``. With ``(a_j, b_j)`` the values of stream ``perm[j]`` (the
rotator permutes the codes into detection order with the tone's
permutation), the tap forms, exactly::

   v_k  = off'[k-1] (a_(m+k) + j b_(m+k))                     (17-bit parts)
   w    = sum for k = 1 .. p-1 of v_k PQ[PILOT_AMP][row_qam[m+k]]  (32-bit parts)
   u    = z'[m] - rnd(w, PQ_FRAC)                              (24-bit parts)
   t    = u (a_m - j b_m)                                      (25-bit parts)

so ``u = z'_m - sum over j > m of R'_mj q_j``, rounded to the integer
resolution of z. The sum is below ``2^21.2`` in magnitude, because a row of R
is below the Frobenius norm of the normalized extended matrix (Detection) and
the other streams' pilots have ``sum |q_j|^2 <= 7 * 340``, so ``u`` fits 24
bits beside a 22-bit ``z'``. With ``delta_j`` the phase left on the stream of row ``j``
after the rotation in force::

   u_m = R_mm q_m e^(j delta_m) + sum over j > m of R'_mj (e^(j delta_j) - 1) q_j + noise

The first term makes the sum of ``t`` over a symbol's pilots a correlation
weighted by ``R_mm``, whose angle is ``delta_m``. The second couples in the
residual of the streams detected before row ``m``. It is second order once
tracking runs, but first order after a step (Settling and capture range
below).

``t`` is added into the accumulator of (pair ``p``, stream ``perm[m]``, slot
``G mod 2`` of the tracked-symbol count ``G``, see Table entries below)
with no rounding. A term's parts are below ``2^23.2``, so 1,024 pilots in a
symbol stay below ``2^34`` and the accumulators are 35-bit signed, which cannot
overflow. ``N_ANT x N_ANT x 2``
complex accumulators exist. A stream with ``a = b = 0`` adds nothing to its
own accumulator and contributes ``q = 0`` to the other rows' taps. A K=16
vector taps on its first slot only.

Each tone is summed in its own scale, ``2^e_t`` times the physical one, with
no normalization between tones. A common scale would take a barrel shift per
tap and accumulators wider by the range of ``e_t`` (33 bits). In its own
scale every tone's ``R_mm`` is about the same fraction of its largest
component, so the sum weights tones nearly equally rather than by channel
gain, which costs little against matched weighting on Rayleigh channels. The
floating-point tracker weights tones the same way.

Update
~~~~~~

When a tracked symbol's last vector has tapped at the last pair of the build,
``ank_pilot`` forms for each stream ``k`` of the build::

   c_k = sum over pairs p of acc[p][k][slot]                   (35-bit parts)

and clears the slot's accumulators. A tone taps each stream at one pair only,
so ``c_k`` obeys the accumulators' bound. For ``c_k != 0`` it finds
``delta_k = angle(c_k)`` with a vectoring CORDIC:

1. ``mx = max(|Re c_k|, |Im c_k|)`` and ``sh = bitlength(mx) - 16``.
   ``x = Re c_k >>> sh`` and ``y = Im c_k >>> sh`` (left shifts for
   ``sh < 0``), so ``mx`` comes to ``[2^15, 2^16)`` after the shift.
2. ``ang = 0``. If ``x < 0``, negate ``x`` and ``y`` and set ``ang = 2^17``.
3. For ``i = 0`` to 15, from the old values: if ``y >= 0``,
   ``x += y >>> i``, ``y -= x >>> i`` and ``ang += ATAN[i]``, otherwise
   ``x -= y >>> i``, ``y += x >>> i`` and ``ang -= ATAN[i]``.
4. ``delta_k = wrap(rnd(ang, 2))``.

``ATAN[i] = round(atan(2^-i) 2^18 / (2 pi))`` in angles with 2 guard bits:
32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1.
``x`` and ``y`` stay inside 20-bit signed values and ``ang`` needs 19 bits. The
result lies within 3 LSB (0.017 degrees) of ``atan2(Im c_k, Re c_k)`` for
every nonzero ``c_k``. ``ank_pilot`` then forms ``theta_k(s)`` and
``Phi_k(s+2)`` as in Phase of a symbol, and writes ``theta_k(s)`` into
PILOT_PHASE ``k``. A stream with ``c_k = 0`` keeps its PILOT_PHASE.

Phasors
~~~~~~~

Phasors are taken at ``PH_ANG_W`` (12) bits of angle. For a loop phase
``Phi_k`` the phasor angle is ``psi_k = ((Phi_k + 8) >> 4) mod 2^12`` and
``Psi_k = 16 psi_k`` in the 16-bit scale. ``ank_pilot`` forms for the entry
of symbol ``s + 2``:

* ``P_k = conj(T(psi_k))`` for each stream ``k < N_ANT``, for the rotator;
* ``Q_ab = T((psi_b - psi_a) mod 2^12)`` for each pair ``a < b < N_ANT``, for
  the layers,

``N_ANT + N_ANT (N_ANT - 1) / 2`` phasors in all: 3, 10 and 36 in the small,
full and eight-stream builds. The pair phasors come from the difference of
the streams' phasor angles, so ``Q_ab`` and ``P_a conj(P_b)`` agree to the
table's rounding. ``T`` is a quarter-wave table::

   COS[i] = round(2^14 cos(2 pi i / 4096))       for i = 0 .. 1024

and for ``psi`` in quadrant ``qd = psi >> 10`` with ``i = psi mod 1024``,
with ``c = COS[i]`` and ``s = COS[1024 - i]``:

==== ==================
qd   ``T(psi)``
==== ==================
0    ``(c, s)``
1    ``(-s, c)``
2    ``(-c, -s)``
3    ``(s, -c)``
==== ==================

So ``T(0) = (16384, 0)``, exactly 1 in the format with two integer bits, and
``T(-psi) = conj(T(psi))`` exactly. Each part is within 0.5 LSB of
``2^14`` times the cosine or sine of ``psi``, and a phasor lies within 13.3
LSB of ``2^14 e^(j Phi)`` for the 16-bit loop phase (the rounding of the
angle to 12 bits is at most 0.044 degrees). The table is a constant of 1,025
15-bit words, generated into the RTL with its generator. The estimate uses
``Psi``, the angle in force, so the rounding of the phasor angle does not enter
the loop.

Table entries and ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracked-symbol count ``G`` runs over the symbols of ``PILOT`` packets,
across packets, from 0 after reset or soft reset. Symbols of other packets do
not count. Tracked symbol ``G`` uses phasor table entry ``G mod 2`` and
accumulator slot ``G mod 2``. Its vectors carry that parity in the sideband,
with the tracked flag, the amplitude code and the pilot mark and codes.

The update of tracked symbol ``G`` writes entry ``G mod 2`` with the phasors
of tracked symbol ``G + 2``. When ``G + 2`` is symbol ``s + 2`` of the same
packet, these are the phasors of ``Phi(s+2)``. Otherwise ``G + 2`` is symbol 0
or 1 of a later ``PILOT`` packet, and the entry gets angle 0 for every
stream (every phasor ``(16384, 0)``). After reset and soft reset both entries
hold angle 0, both slots are zero and every loop phase is 0.

Two rules keep every entry and slot owned:

* The entry and slot of ``G`` are rewritten only by the update of ``G``, which
  starts after ``G``'s last vector has tapped at the last pair, so no vector
  of ``G`` needs them any more.
* The rotator admits the first vector of tracked symbol ``G + 2`` only once
  the update of ``G`` has written its entry and cleared its slot. A packet
  change does not lift the rule.

``ank_pilot`` takes updates one at a time in order of ``G``. The outputs
never depend on timing, because no vector is detected with an entry that its
symbol's rule has not settled.

Update latency and admission stall
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The update latency ``PILOT_UPD_LAT`` is the budget from the admission of
tracked symbol ``G``'s last vector to the first clock in which the first
vector of ``G + 2`` can be admitted. The design must admit it no later than
that:

================================================ ========= ========= =========
step                                             small     full      eight
================================================ ========= ========= =========
rotator with the phase multiply                  8         8         9
stages 1 to ``2 N_ANT - 2``                      30        138       322
tap at the last pair's first stage               6         6         6
sums over the pairs                              2         2         2
CORDIC, 20 clocks per stream of the build        40        80        160
last loop step                                   1         1         1
phasors, one a clock                             3         10        36
table read and entry write                       3         3         3
total ``PILOT_UPD_LAT``                          93        248       539
================================================ ========= ========= =========

The CORDIC of one stream takes 2 clocks of normalization, 1 of quadrant, 16
iterations and 1 of rounding, and the loop step of a stream overlaps the
next stream's CORDIC. The ``ank_pilot`` part (from the sums on) takes 49, 96
and 202 clocks in the budget. The RTL registers the tap records on entry and
lets the last loop step overlap the first phasor, so it admits the first
vector of ``G + 2`` one clock inside the budget, 92, 247 and 538 clocks after
``G``'s last, as the short-symbol test measures (top_pilot_short). An update of ``G + 1`` that is ready before the update of
``G`` ends waits for it, so updates queue when a symbol takes fewer clocks
than that.

The end of an update is the first clock in which the first vector of
``G + 2`` can be admitted. For ``a`` the admission clock of ``G``'s last
vector, it is ``a + PILOT_UPD_LAT - 1``, or the end of the update before plus
``3 + 20 N_ANT + P`` clocks if that is later, where ``P`` is the phasor count
(3, 10 and 36, so 46, 93 and 199 clocks). The PILOT_PHASE write of stream
``k`` falls ``P + 20 (N_ANT - 1 - k)`` clocks before the end, and a read set
up in the next clock returns it. In the full build an update that ends in
clock 500 writes streams 0 to 3 in clocks 430, 450, 470 and 490. A stream
with ``c_k = 0`` has no write. The interface gives which writes a soft reset
keeps.

When updates do not queue, a symbol of ``T`` vectors at ``c`` clocks a vector
(1, or 2 at K=16) stalls the admission of symbol ``G + 2`` by
``max(0, PILOT_UPD_LAT - c (T + 1))`` clocks, with the input always valid and
credits free. In an AUTO packet ``c (T + 1)`` becomes the slots of symbol
``G + 1`` (``T`` plus its tones at K=16) plus 1, or plus 2 when the last
vector of ``G`` is at K=16. A full-build packet at K=8 stalls at its symbol boundaries from
246 tones a symbol down, and a 1,024-tone symbol never stalls, even at eight
antennas. The stall test expects the first vector of ``G + 2`` admitted no
later than ``PILOT_UPD_LAT`` clocks after ``G``'s last, and the ownership
assertion that it is never admitted earlier than its entry is written.

Pipeline latency
~~~~~~~~~~~~~~~~

The phase multiply adds ``ROT_PILOT_LAT`` (2) clocks to the rotator in every
build and mode, with or without ``PILOT``, so that every vector keeps one
latency. Admission to the output FIFO then takes 201 clocks in the full
build, 77 in the small build and 386 at eight antennas, and the first LLR beat
of a packet leaves 203, 79 and 388 clocks after its first admission (one more
at K=16). This is a deliberate change of the released latency, and the
latency table and tests take it when the feature lands. Each pair's first
stage reads its R slice ``ROT_PILOT_LAT`` clocks earlier relative to its
vector, so the rotation of R fits before the metric unit and the stage
latency stays ``layer_lat(KMAX)``. The tap and the accumulators sit beside the
stage and add nothing to it.

Settling and capture range
~~~~~~~~~~~~~~~~~~~~~~~~~~

A large phase step settles over several updates, because a row's tap
carries the residual of the rows below it to first order. When every tone
detects its streams in one order, the first update reads the bottom row's
stream exactly, and each row above is read exactly one update later. At
``g = 0`` the stream on the ``r``-th row from the bottom (``r = 1`` to ``N``)
is then in force from symbol ``2r``, and every stream from symbol ``2N``. When
the order changes from tone to tone, as on Rayleigh channels, the coupled
error shrinks with every update rather than vanishing row by row, and
settling takes a few symbols more.

The constant-offset tests therefore expect every hard decision right from
symbol ``2N`` when one channel serves every tone, and from symbol ``2N + 4``
on Rayleigh channels. The figures below come from the model
(``dv/model/pilot_settling.py``) on noiseless Rayleigh channels of 24 tones,
every third tone a pilot with ``a`` and ``b`` drawn from +-1, ``A = 1``, K=8,
CFG_N0 of 16 and each stream's offset drawn uniformly on the circle, ten
packets per row. Each entry is the latest symbol from which every decision
of a packet was right.

============== ======== ======== ======== ========
build, ``g``   QPSK     16-QAM   64-QAM   256-QAM
============== ======== ======== ======== ========
4x4, 0         4        6        8        8
2x2, 0         4        5        7        7
============== ======== ======== ======== ========

Gains above 0 settle more slowly. At 4x4 over three packets of 48 symbols,
16-QAM was right from symbol 6, 12 and 23 at ``g`` of 1, 2 and 3, and
256-QAM from symbol 9, 17 and 36.

The model found no limit to the capture range of a constant offset. The pilots
are known, so the bottom row reads any angle, and the wrapped loop takes the
shorter way round. At 4x4 256-QAM, with offsets of 15, 45, 90, 135, 170 and
180 degrees in three patterns (every stream alike, alternating signs, and
``theta``, ``theta/3``, ``-theta/2``, ``-theta`` on streams 0 to 3), four
packets each, every packet settled, by symbol 10 at the latest. The capture
range of a constant offset is thus the whole circle, up to 180 degrees. A
steady drift is another matter: at ``g = 0`` the two-symbol lag leaves an
error of two symbols' drift, and the largest drift that still settles has not
been measured.

Without pilot information
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``PILOT`` clear no pilot mark or value is taken, no tap, accumulator or
entry is touched, the tracked-symbol count does not advance, and every output
is bit-exact with a detector without this feature. A ``PILOT`` packet whose
symbols carry no pilot mark keeps every phase at 0, and because the phasor of
angle 0 multiplies exactly, its outputs are bit-exact with the same packet
with ``PILOT`` clear. Only the admission of its symbols can wait on updates.

Unit interfaces
~~~~~~~~~~~~~~~

The rotator, the first stage of every pair and ``ank_pilot`` exchange the
following. Every signal is in the one clock of the block.

======================= ======================= ==========================================
signal                  from, to                content
======================= ======================= ==========================================
look-ahead              rotator, each stage     bank, tone, perm, stream count, tracked
                        to the next             flag and parity of the vector that enters
                                                the stage ``ROT_PILOT_LAT`` clocks later,
                                                so a pair's first stage can read and turn
                                                its R slice before the vector arrives
table entries           ``ank_pilot``, rotator  both phasor table entries, held in
                        and pair stages         registers; a vector reads the entry of
                                                its parity, and an untracked vector is
                                                not turned
tap record              first stage of each     ``t`` of one row with its stream and slot,
                        pair, ``ank_pilot``     ``PILOT_TAP_LAT`` (6) clocks after the
                                                vector entered the stage; the record of
                                                the build's last pair also marks the last
                                                vector of a tracked symbol, with ``g`` and
                                                whether symbol ``s + 2`` is in the packet
update count            ``ank_pilot``, rotator  updates finished since reset, modulo 8; it
                                                counts in the clock after the entry is
                                                written and the slot cleared
phase write             ``ank_pilot``, register ``theta_k`` of one stream a clock, as the
                        file                    update finds it
======================= ======================= ==========================================

The rotator admits the first vector of tracked symbol ``G`` only while
``G`` minus the update count, modulo 8, is at most 1, which is the admission
rule of Table entries and ownership. STATUS.IDLE also waits for a running
update, so PILOT_PHASE read once IDLE is set holds the estimates of every
tracked symbol detected so far.

Per-tone K
----------

With K code 3 (AUTO) every tone of a packet takes its own K from its channel.
The QRD gives each tone a 6-bit code for the post-detection SINR of its
weakest layer, counts the codes of the packet, and at the end of the packet
finds the cut below which a tone gets K=16. The rotator reads the code of
each vector ahead of its admission and decides K=4, 8 or 16 from the code,
the cut and T4. Every unit after the rotator takes K from the vector's
sideband, as it did before. A packet with a fixed K is detected exactly as
before, and its tones still get codes, which nothing reads.

Settings
~~~~~~~~

Three packet settings come with the context. Each is a 7-bit value from 0 to
64, and a value above 64 makes an AUTO packet's settings illegal:

============ ========================================================
setting      meaning
============ ========================================================
``T16``      codes below the cut, and the cut at most ``T16``, get K=16
``T4``       codes from ``T4`` up get K=4, unless they get K=16
``SHARE16``  largest share of the packet's tones at K=16, in 64ths
============ ========================================================

The derivation unit adds two terms per context, with the noise terms of
Packet settings:

* ``LIMIT = floor(tones * SHARE16 / 64)``, 11 bits (0 to 1,024), where
  ``tones`` is the packet's tone count. A SHARE16 above 64, which only a
  fixed-K packet can carry, counts as 64;
* ``L_N0 = lg4(SQRT_N0)``, 6 bits, with ``lg4`` as below. With ``N0reg = 0``
  it is ``lg4(1) = 0``, the value of the smallest nonzero ``N0reg``, so tones
  of a zero-forcing packet are still ranked by ``R_min 2^(-e_t)``.

The reset values of ``T16`` and ``T4`` in build S are 64 and 18, chosen by the
study of the bit-true model on seeds of its own (dv/model/kauto_study.py), and
``SHARE16`` resets to 16, a quarter of the tones. On 50 packets of 4x4 64-QAM
i.i.d. Rayleigh channels at 25.64 dB the study found the gain target met from
``T16 = 64`` (K=16 on the weakest 17.3% of the tones, where SHARE16 binds),
and ``T4 = 18`` the least value whose BER is at most 1.01 times that of
``T4 = 64``, a margin inside the target's 1.02, with at least a quarter of
the tones at K=4 (1.0024 times, with K=4 on 71.8% of the tones).

Tone code
~~~~~~~~~

``lg4(x)`` is ``floor(4 log2 x)`` of a 16-bit unsigned ``x`` taken from its
leading one and the next eight bits. With ``b = floor(log2 x)`` and the
9-bit mantissa ``M = floor(x * 2^(8 - b))`` (256 to 511, zeros shifted in
below bit 0)::

   lg4(x) = 4 b + [M >= 305] + [M >= 363] + [M >= 431]      for x >= 1
   lg4(0) = 0

The constants are ``ceil(256 * 2^(k/4))`` for ``k`` = 1, 2 and 3, so
``lg4(x) = floor(4 log2 x)`` wherever ``x`` has at most nine significant
bits. The value lies from 0 to 63.

``R_min`` is the least ``R_mm`` over the rows ``m < N`` of the tone's R
(the 16-bit diagonal of Stages, non-negative). The code of the tone is::

   c_t = clamp(lg4(R_min) - 4 e_t - L_N0 + KCODE_OFF, 0, 63)

with ``KCODE_OFF = 24``. In quarter octaves of amplitude this is
``4 log2(R_min / (2^e_t sqrt(N0)))`` plus 16, so a weakest layer at an SINR of
0 dB gets code 16 and one code step is about 1.5 dB. The intermediate value
lies from -159 to 103 and needs 9 signed bits. Two cases replace the formula,
the first ahead of the second:

* a tone whose matrix ``A`` after ingest scaling is zero in every entry (H all
  zero in the active columns, as after padding for an early H tlast or the
  zero fill of a build J read error, or rounded to zero beside a large
  ``N0``) gets code 63, so it never takes a K=16 place from a
  real tone. This holds with its rank flag set too, as it is in a
  zero-forcing packet, where such a tone's R is zero;
* any other tone with its rank flag set gets code 0.

No correction is made at eight antennas. That build's ``R_min`` is half the
four-antenna value and its ``e_t`` one less, so ``lg4(R_min) - 4 e_t`` is the
same for the same channel (DR31). The two QRDs round differently, so a tone
whose ``R_min`` lies within a few LSBs of a step of ``lg4`` can get a code one
apart on the two builds (about one tone in a hundred of Rayleigh channels at
25 dB). A test that compares the builds uses channels whose codes agree.

Cut
~~~

The QRD keeps, per bank, the cumulative counts ``P(c)`` for ``c`` = 1 to 64,
the number of the packet's tones so far whose code is below ``c``
(``P(0) = 0``). They are the prefix sums of the packet's histogram of codes,
kept as such so that the cut needs only a comparison after the last code.
The counts of a bank are cleared when the bank is claimed, and each tone's
code is added to the counts of the bank bit that travels with its matrix, so
two packets in the QRD at once never mix (DR29). After the packet's last code::

   CUT = min(T16, max { c in 0..64 : P(c) <= LIMIT })

Because ``P`` never falls, the set is ``0`` to some ``m``, and ``m`` is the
number of ``c`` from 1 to 64 with ``P(c) <= LIMIT``. CUT is 7 bits (0 to 64)
and is held in the bank's context. The bank turns READY only in the clock
after CUT is known. With CUT at most ``T16``, and with every code below CUT
counted in ``P(CUT)``, at most LIMIT tones of a packet get K=16, and where
tones tie at the cut the whole code is left out.

Selection
~~~~~~~~~

A vector of an AUTO packet takes the K of its tone::

   K = 16   when c_t < CUT
   K = 4    when c_t >= T4 (and not above)
   K = 8    otherwise

then limited to the build's largest K as a fixed K would be (``kmode_limit``),
so the small build detects every AUTO tone at K=4. ``T16 = 0`` gives no K=16
and ``T4 = 64`` no K=4 (DR30). A packet of ``T`` tones and ``S`` symbols with
``F`` tones at K=16 takes ``(T + F) S`` admission slots.

QRD latency
~~~~~~~~~~~

The code of a tone needs its last ``R_mm``, so the code, the counts and the
cut follow the last store write of the packet. The steps below are added to
the latency of Latency. The least ``R_mm`` is taken in the clock of the R
write, and the code is written to the store two clocks after it. The last
step ends in the clock of the QRD's done, which carries CUT and in which the
bank turns READY:

=============================== =============== =============== ===============
step                            ``N_ANT = 4``   ``N_ANT = 2``   ``N_ANT = 8``
=============================== =============== =============== ===============
least ``R_mm``                  1               1               1
``lg4`` and code                1               1               1
cumulative counts               1               1               1
comparison with LIMIT           1               1               1
count, minimum with ``T16``     1               1               1
and bank READY
total added                     5               5               5
QRD latency with the cut        150             64              364
=============================== =============== =============== ===============

Before per-tone K the done came one clock after the last store write, so the
bank turns READY 4 clocks later than it did. Counted from the first H beat,
1,024 tones are READY by clock 2,197 or 2,198 at four antennas (2,111 or 2,112
at two) and 4,459 to 4,462 at eight, the later clocks when the first matrix
waits for the QRD's phase (Latency). That is within the 2,200 and 4,500 of
the QRD speed targets, in AUTO packets and in every other packet, because
every packet gets its codes and cut. The QRD testbenches (make test,
unit_qrd, unit_qrd_small and unit_qrd_eight) count from the clock in which
the QRD takes the first matrix, so they assert these figures without the
wait. The rotator does not wait for the cut of a fixed-K packet.

Code array and admission
~~~~~~~~~~~~~~~~~~~~~~~~

The store holds per bank a code array of 1,024 6-bit codes, written by the
QRD and read by the rotator alone. Four codes of consecutive tones share a
24-bit word, so a bank's array is one RAM of 256 words (a 256x32 macro). The
QRD sends the codes in tone order, and the store gathers them and writes a
word when its fourth code arrives. A packet whose tone count is no multiple
of four ends in a part word, which is written in the done clock, while the
bank is still FILLING. The store's rule becomes: the QRD writes only a
FILLING bank, and the readers read only a READY or ACTIVE bank, the rotator's
code look-ahead only the bank that the next vector will take (DR34). A code
read of an ACTIVE bank is therefore always of the packet being admitted, never
of an earlier packet whose vectors are still in the layers.

The rotator must know a vector's K in the clock in which it admits it,
because a K=16 vector takes the next slot too, and no RAM read data may reach
y's ready or the pacing in that clock. y arrives in order within a packet, so
the rotator reads the codes ahead of admission in vector order: tone ``t + 1``
after tone ``t``, tone 0 after a symbol's last tone, and tone 0 of the other
bank after the packet's last vector, read once that bank is READY. The rules
of the look-ahead are:

* at most one code is read a clock, and at most three are read and not yet
  used, the one in flight included;
* a packet's first code is read at the earliest in the first clock in which
  its bank is READY;
* a fixed-K packet is passed over in the first clock in which its bank is
  READY, and none of its codes is read;
* a packet is started once: a bank that the look-ahead has started, by its
  first read or by passing it over, is not started again until the rotator
  takes it, so a short packet still READY behind the other bank's packet is
  never read twice (found by the look-ahead proof, ownership/look);
* a code read in clock ``c`` is registered in the rotator and can admit its
  vector from clock ``c + 2``.

A held code belongs to exactly one (bank, tone), and the rotator compares it
with the bank's CUT and ``T4`` at admission. Once a packet's first code is
read, admission at one vector a clock never waits for a code.

The first vector of a fixed-K packet can be admitted in the first clock in
which its bank is READY (the clock after the QRD's done), as before. The
first vector of an AUTO packet can be admitted 2 clocks later at the
earliest, in the third clock of READY, when the rotator waits for the bank.
When the bank is READY at least 2 clocks before the first vector could
otherwise be admitted, its codes are already held and no clock is lost. In an
APRIORI packet the vector also waits for its prior, and in a PILOT packet
the first vector of a symbol for its entry (Pilot phase tracking). These
waits are independent of the code, and the look-ahead goes on reading while
a vector waits for either. The pilot unit and the prior delay lines follow
each vector's own half flag, so K may change from vector to vector within a
packet.

The vector's K enters the sideband, with an AUTO flag. The LLR unit passes
both on, and the LLR tuser carries the K code (0, 1 or 2) at bits 30:29 in
AUTO packets and zero in the others (DR33). The output FIFO entry grows by
two bits (320 bits in the full build, 104 in the small build, 608 at eight
antennas, in the same register-file tiles of 128 x 64 bits, 2 x 5, 2 x 2 and
4 x 10). The two bits hold the tuser K code, and the spare code 3 marks an
AUTO beat at K=4, which the port shows as 0. CNT_K4 and CNT_K16 count the LLR
beats of AUTO packets at K=4 and at K=16 from that code, in the clock after
the beat leaves, as CNT_VECTORS counts every beat.

A context carries T16, T4 and SHARE16 from CFG_KSEL or the descriptor in
every packet, but only an AUTO commit or job checks them. A fixed-K context
can therefore hold values up to 127, which nothing of a fixed-K packet
reads. The derivation takes a SHARE16 above 64 as 64, so LIMIT stays from
0 to 1,024, and CUT stays from 0 to 64.

Pipeline and flow control
-------------------------

============================== ========== ========== ==========
section                        full       small      eight
============================== ========== ========== ==========
rotator, admission to layer 1  8          8          9
each layer stage               23         15         23
layer stages                   8          4          16
LLR unit                       8          8          8
output FIFO write              1          1          1
admission to FIFO              201        77         386
============================== ========== ========== ==========

A K=16 vector reaches the FIFO one clock later than the table says. Counted at
the port, with ready high and the FIFO empty, the first LLR beat of a packet
leaves 203 clocks after its first admission in the full build, 79 in the small
build and 388 in the eight-stream build, one more at K=16. Each layer stage
includes the 3 clocks of the per-path sorting network (A priori input), which
lengthened every stage of every build by the same amount with or without
priors, and the rotator includes the ``ROT_PILOT_LAT`` clocks of the phase
multiply (Pilot phase tracking).

The pipeline never stalls. The rotator admits a vector only against a credit
from the output FIFO, which has 256 entries (512 at eight antennas), more than
the vectors in flight between admission and the FIFO. The FIFO is a 1R1W RAM
of that depth with a two-entry head register in front of the port. Its entry
holds the bytes that the build can fill (``2 QAM_MAX + 2`` of every stream)
with their tkeep bits, the 29 used bits of tuser (tone, symbol, flags, extr
and pilot) and tlast: 318 bits in the full build, 102 in the small build and
606 at eight antennas, where the 512 entries are forty 128x64 register files. The
unused tdata, tkeep and tuser bits of the port are zero. The rotator of the
eight-stream build adds its 64 products in one more adder level, which takes
the extra clock of its row above. A beat written into an empty
FIFO is presented on tvalid 3 clocks later. Credit returns, bank releases and
events come one clock after their handshake or write. A K=16 vector takes two
consecutive admission slots. When ready returns after a stall, the waiting
beat leaves in that clock and the next beat is presented in the clock after,
so a full-rate stream resumes without a gap. The release bound is therefore
one clock.

Vector order
------------

No vector is lost, duplicated or reordered between the y input and the LLR
port. Framing places each counted vector (a y beat or a padded place) in
ingest's output register, which offers it to the rotator until it is admitted.
From admission to the output FIFO nothing stalls, so a vector reaches every
point of the chain at a fixed latency. The rotator output follows admission by
``rot_lat(N_ANT)`` clocks, each layer stage output follows its input by
``layer_lat(KMAX)`` clocks, and the LLR unit emits the vector ``LLR_LAT``
clocks after its last half. A K=16 vector travels as half 0 and half 1 on
consecutive clocks, because the rotator admits nothing in the clock after it,
and the LLR unit emits it once, with the second half. It is therefore written
into the FIFO one clock later than a K=4 or K=8 vector, 202 clocks after
admission in the full build.

Three proofs cover the path, and each property also runs as a concurrent
assertion in the top-level testbenches of both builds.

================== ================ ==========================================
section            proof            property
================== ================ ==========================================
y input to FIFO    pipeline_order   the framed vector is offered to the
                                    rotator exactly once, and every admitted
                                    vector appears once at the rotator
                                    output, at each layer stage output and at
                                    the LLR unit output, at the latency above,
                                    with its bank, tone, symbol, last mark and
                                    padding flag, a K=16 vector as half 0 and
                                    then half 1
FIFO to LLR port   out_order        every written beat leaves once, in write
                                    order, with its tuser and tlast
credits            rotate_credit,   a vector is admitted only against a free
                   out_order        FIFO entry, so the FIFO takes every vector
                                    that the LLR unit emits
================== ================ ==========================================

Chained, the beats at the LLR port are the framed vectors in framing order.
The output ready reaches the pipeline only through the credits, as withheld
admissions. The pipeline_order harness leaves admission free (y valid, bank
states and credit returns are free inputs, and the context may hold any legal
K mode), so the result holds under any input valid and output ready. The
proof starts at the framing decision, so which beats become vectors, and in
which counted place, is left to the rules of the Framing section.

pipeline_order runs at two antennas, 16-QAM and ``KMAX`` of 16, the smallest
size that has the halves mode, and is unbounded. It proves valid, half and K
mode at every point against the admission itself, by property-directed
reachability. It proves the tags link by link, by k-induction of depth 25: the
rotator output against the admission, each layer stage output against its own
input ``layer_lat(16)`` clocks before (23) and the LLR unit output against the
last half that entered it. Every register on a link is filled from the link's
input within 23 clocks, so that depth closes the induction. The padding flag
at the rotator output includes the fault flag of the prior taken with a vector
of an APRIORI packet. The harness also frames the prior stream, with the
APRIORI bit of each packet free, and proves by property-directed reachability
that the prior FIFO offers the framed priors once and in order with their
fault flags, that a vector of an APRIORI packet is admitted with the prior at
the FIFO head and that no prior is taken with any other vector. A fourth
task proves, by k-induction of depth 8, that this prior was framed for the
vector's own packet, tone and symbol. The harness numbers the packets as their
sizes are pushed, and lets the prior source write each used beat's packet
number, symbol and tone into its data. The check therefore reads the entry
that the FIFO really holds, and because ingest never looks at that data, no
behaviour of the framers or the FIFO is lost. The lemmas of the induction
state that both size queues hold the pushed packets in order, that each
framer counts within its own packet's sizes, and that, from the place of the
next APRIORI vector to be admitted, the FIFO holds the places that follow and
the prior framer stands at the next one. The same check runs as a concurrent
assertion in the top-level testbenches, which also compare the whole FIFO
entry at admission with the one framed.

We cut the arithmetic. The metric units (``ank_mcu_u``, ``ank_mcu_scale``,
``ank_mcu_region``, ``ank_mcu_order``, ``ank_mcu_branch``), the merge nodes of
the sorter (``ank_merge``), the LLR minimum and scaling units
(``ank_llr_min``, ``ank_llr_scale``) and the rotator's z and saturation flag
are replaced by values that are free in every clock, and every layer stage and
the LLR unit take a free path list. Valid, half and the sideband never depend
on these values, and a cut only adds behaviours, so the proof holds for the
design as built. out_order proves the FIFO at depths of 4 and 8 rather than
256. The testbenches check the port order of the 256-entry FIFO in simulation.

Store ownership
---------------

The two banks each have a state and the context of their packet.

=========== ================================== ================================
from        to                                  event
=========== ================================== ================================
FREE        FILLING                             QRD accepts a packet's first matrix
FILLING     READY                               QRD's cut of the packet, after its last write
READY       ACTIVE                              rotator admits the packet's first vector
ACTIVE      FREE                                the packet's last vector enters the FIFO
=========== ================================== ================================

Packets take banks alternately from bank 0 after reset and after a soft
reset. The bank bit travels
with every matrix and vector. The QRD writes only a FILLING bank and the
rotator and layers read only an ACTIVE one. A bank's context is constant from
its claim to its release. The one exception is the
rotator's read of Q^H and meta for a packet's first vector, which is issued in
the clock that takes the bank from READY to ACTIVE. The store drops any write
to a bank that is not FILLING, and an assertion flags it. ank_llr reads the
bank's context, which holds until the packet's last vector has entered the
output FIFO. ank_out takes the packet's settings from the vector sideband.

Framing
-------

Framing is by count. A packet has ``(ANT_W / 2) T`` H beats (two per tone up to
four antennas, four at eight) and ``T S`` y beats, with
``T`` tones and ``S`` symbols, y ordered by symbol and then tone. The tlast
bit and the indices are checked against the count.

* A beat with the wrong index is used in its counted place and flagged.
* An early tlast ends the packet's intake. The rest of the packet is padded
  with zeros and flagged.
* A count that ends without tlast is flagged. Beats are then discarded until
  either a beat with first-beat indices arrives, which starts the next
  packet, or a beat with tlast has been discarded.

A first-beat index is a tuser of zero on either stream. Each faulty beat
raises one protocol error, and discarded beats raise none. The ``perr`` flag
of an output vector is set when its y beat was padded or had a wrong index,
and a vector always reports the tone and symbol of its counted place. So every
packet yields exactly ``T S`` output vectors, and one surplus beat cannot
shift later packets against their H.

Counting for the paper's example
--------------------------------

For a hard-output 2x2 16-QAM search at K=4 the model counts branches and
comparisons in the paper's way. The root expands 4 branches, the two middle
layers 3 + 3 + 2 + 2 each, and the last layer each of the 4 survivors to its
first branch only, 28 in all. A comparison of a sequential merge emits one
candidate, so a layer takes at most 3 (group 1, 6 to 3), 2 (group 2, 4 to 2)
and 4 (5 to 4) comparisons, and the last layer 3 to find the least of four,
21 per vector, within the paper's bound of 29.

Build J
-------

In build J the DMA unit ``ank_jobdma`` stands in for the stream sources and
the stream sink of build S. It feeds the core's H and y stream inputs and
takes its LLR stream output, and pushes one context per job into the same
context queue that a build S commit fills. The core cannot tell the builds
apart, so every number of this specification holds unchanged. The formats in
memory, the registers and the transfer rules are in the interface
specification. This section gives the structure and the figures behind it.

Units
~~~~~

================= ==============================================================
unit              job
================= ==============================================================
ank_jobdma        top of the DMA, the job table and the soft-reset drain
ank_job_regs      ring registers on APB, enable, head, tail and fetch pointers
ank_job_fetch     descriptor reads, the legality check and the context push
ank_job_hread     H bursts, H landing buffer, two stream beats per tone
ank_job_yread     y bursts, y landing buffer, one stream beat per vector
ank_job_pread     prior bursts of APRIORI jobs, prior landing buffer, one
                  stream beat per vector
ank_job_lread     pilot list bursts of PILOT jobs, list landing buffer, the
                  pilot mark and codes of each y vector
ank_job_rdissue   burst cutting and landing room of one reader, used by all
                  four readers
ank_job_land      RAM FIFO with a two-beat head queue, for the five buffers
ank_job_llrwr     LLR records into beats, write buffer, LLR bursts
ank_job_retire    status writes in ring order, tail advance, events
ank_job_axi       read and write address arbitration, response routing, counts
================= ==============================================================

A job is a slot of the job table, which holds up to ``JOB_SLOTS`` (8) jobs
from fetch to retirement in ring order. The H reader, the y reader, the prior
reader and the LLR writer each walk the legal jobs of the table in order with
their own pointer, and the retire unit walks every job. The prior reader also
passes over the legal jobs without APRIORI, whose prior beat count is 0. The
core handles packets strictly in the order of their contexts, so a pointer per
unit is all the bookkeeping that the data needs: the k-th context pushed, the
k-th H packet, the k-th y packet and the k-th run of ``V`` LLR beats all belong
to the k-th legal job, and the k-th prior packet to the k-th legal job with
APRIORI. Every
pointer carries one bit more than the slot number, so a unit that has caught
up with the allocation pointer is told apart from one a whole table behind,
and a slot holds the unit's next job when the pointers differ and the
descriptor has returned.

A descriptor is checked with the same function as a build S commit
(``ctx_illegal`` in the package), plus the address rule of the interface, which
covers PRIOR_ADDR only when MODE bit 9 is set. A legal job's context is pushed
when the queue has room. An illegal job or a descriptor error only takes a
table slot.

Read sizing
~~~~~~~~~~~

At full rate a job of 4 streams reads y at 16 bytes a clock and H at 32 bytes
a clock while its QRD runs (one tone every two clocks), so the peak, when the
next job's H overlaps the current job's y, is 48 bytes a clock against the
64 of the bus. A 1 KB burst against the 200-clock memory takes about 216
clocks from address to last beat, so about 3.5 KB of y and 7 KB of H are in
flight at the peak.

An AUTO job reads exactly the beats of the same job at a fixed K, and its
K=16 vectors take two admission slots each, so its reads per clock never
exceed those of a fixed-K job and the sizing below holds for it.

A job with APRIORI also reads one 32-byte prior record per vector. Per vector
it then reads 48 + 64/S bytes with S symbols a packet (16 of y, 32 of priors
and a tone's 64 bytes of H shared by its S vectors), so at 8 symbols the reads
average 56 bytes a clock (y 16, priors 32, H 8), and by this arithmetic the
bus can carry such jobs at one vector a clock only from 5 symbols a packet up
(60.8 bytes a clock; at 4 symbols the reads alone would fill the 64), a bound
and not a measured rate. While the next job's H streams,
y and priors take 48 bytes a clock and H must do with the remaining 16. The
fixed read priority (y, then priors, then H, then descriptors) only orders the
address issue, though. A memory may return the due bursts of the IDs in turn,
one whole burst per ID, and then every H or y burst that is due puts 16 beats
ahead of the next prior burst. The prior reader issues a burst once 112 beats
are ahead of it, which last 224 clocks at half a beat a clock, so against the
200-clock memory a prior burst can wait for little more than one other burst.

H is therefore paced while the job whose y the core takes has APRIORI and H is
read for a later job. The H reader then earns its bursts from the y vectors
that the core takes. Each vector earns the H job's beat count ``B``, each H
burst costs ``H_PACE_COST`` (12) times the y job's vector count ``V``, and a
burst is issued only while the credit is not negative. The credit starts at
zero with the y job's first vector, and a vector adds to it only while it is
negative, so H saves no credit while it waits for landing room, and a burst counts as 16 beats
whatever its length. For jobs of one size, H thus runs at 16/12 of the rate at
which it would end together with the y job, one burst every 12 ``S`` vectors
of a four-antenna job at ``S`` symbols a packet. At 8 symbols that is about 10
bytes a clock, and at 5 symbols about the 16 that y and priors leave free.
With the bursts that land before the job starts, the next job's H then ends
about 2,600 clocks before the job change at 8 symbols and 1,500 at 5, so its
QRD ends in time and the prior reader can start that job's priors early. H of
the job whose y streams is never paced, because the core waits for it, and
neither is H while the core waits between jobs, before the y job's first
vector.

A fixed interval between H bursts would have to suit the shortest jobs that
run at full rate. At 5 symbols the next job's 65 bursts must go out in about
4,500 clocks, one every 70 clocks, and at 8 symbols H would then take 14 bytes
a clock where 8 are enough. Because the credit follows the core, each job
length gets the H rate it needs, jobs of different sizes share in proportion,
and the K=16 vectors of an AUTO job, which take two slots, slow H down with
the core. When a prior burst comes late and the core waits, H stops too, and
the priors catch up. Against whole bursts in turn at 5 symbols, costs of 10
and 11 starve the priors, and costs of 13 to 15 lose more clocks than 12. In
flight at the 200-clock memory there are about 3.4 bursts of y, 6.8 of priors
and 2 to 3.5 of H, 12 to 14 of the 16 allowed.

The prior reader starts a job only once the H reader has had every burst of
that job granted. ``ank_job_rdissue`` reports the oldest job that still has a
burst to cut or to grant, and ``ank_jobdma`` holds the prior reader while
that job is not ahead of the prior reader's next job (both counted from the
oldest job of the table). At start-up y, priors and H all want job 0 at
once. Without the hold, y and priors would take the 16 read slots before H
and the first QRD would wait a memory round trip for its H. With it, the
priors of job 0 go out behind its H reads and still arrive before the core
takes its first vector. In steady state H is read jobs ahead of the priors,
so the hold does not act. A job without APRIORI or an illegal job is passed
over as before.

The hold waits only on the H reads of the same job. Those need landing room,
so the H stream must move, and the QRD that takes it waits only for a bank
that earlier jobs free. Earlier jobs need only their own priors, which the
prior reader has issued already, so the hold never waits on itself. A soft
reset's drain waits only for bursts already granted, so a held prior reader
does not delay it.

Landing buffers of ``Y_LAND_BEATS``, ``H_LAND_BEATS`` and ``P_LAND_BEATS``
(128 beats, 8 KB each) cover this with room for the memory's extra latency,
and a burst is issued only when its beats fit beside the beats held and the
beats of the reader's outstanding bursts. Up to 8 bursts of each reader and
``READS_OUT_MAX`` (16) in all can be outstanding, which is above the 11 that
the peak needs without priors and the 14 with them.

The LLR writer packs two records a beat, 32 bytes a clock at full rate. A
beat leaves the write buffer when it is sent on W, not when its response
comes, so the buffer of ``LLR_BUF_BEATS`` (64 beats, 4 KB) holds only the
bursts being assembled and sent, and the 200-clock response time is covered by
up to ``WRITES_OUT_MAX`` (16) bursts waiting for their responses, against
about 7 needed.

The buffers are 1R1W register-file macros behind the RAM wrapper, because a
beat is written from R or from the core while another is read in the same
clock.

Pilot lists
~~~~~~~~~~~

A PILOT job with a nonzero PILOT_COUNT reads its pilot list with
``ank_job_lread``. The fetch unit checks the count against the job's vector
count (a longer list makes the job illegal) and places the list at the y
buffer's end, so the table holds the list's address, beats and entry count.
The issue side reads the list with ID 4 under the usual burst rules into a
landing buffer of ``L_LAND_BEATS`` (32 beats), with at most 2 bursts in
flight. It walks the legal jobs with a list and passes over the others, and
nothing is read for a job without PILOT or with a count of 0.

The stream side examines one entry a clock in list order. An entry is taken
when its VECTOR is below the job's vector count and above the last entry
taken, and any other entry sets the job's PILOT_ERR. A taken entry waits in a
head register until the y reader reaches its vector. Because taken entries
rise and y vectors come in order, the head is never behind the y reader, so
the y reader only compares its vector index with the head. For example, with
the list 64, 0x00FFFFFF, 128 the head holds 64 while vectors 0 to 63 go out
unmarked, vector 64 goes out with the mark and the codes of entry 0, entry 1
is skipped with PILOT_ERR, and the head then holds 128.

A y vector of a job with a list is passed to the core only once the list
reader is on the same job and either holds a head entry or has no more
entries to take (the count is used up, or a read error ended the list). A job
without a list never waits. The list reader leaves a job only once the y
reader has passed it, so it cannot hand a later job's entries to an earlier
job's vectors. A beat that lands with an error response marks the job's
LIST_ERR and ends its list. Its entries and those after it are still popped
from the landing buffer, but none is taken, and the job still yields all its
vectors.

The y reader waits on the list and never the other way round, and the list
reader waits for the y reader only with a taken entry in its head or at the
end of a job. The list's reads need only landing room, which the stream side
frees as it examines entries, so the list cannot hold y back for longer than
its own reads take. The list goes first in the read priority, because a y
vector that waits for its list holds up the core. At full rate with every
vector a pilot the list needs one entry, 8 bytes, a clock, and 2 bursts of 16
beats per 216 clocks carry 9.5 bytes a clock. PILOT is the OR of the LLR
tuser pilot flags of the job's records, gathered like the other vector flags.

Retirement
~~~~~~~~~~

The retire unit takes the oldest job of the table. For a legal job it waits
until the LLR writer has issued every burst of the job and every one of them
has its response, then issues the status write, which is the next write
address in order. For an illegal job or a descriptor error it issues the
status write at once. It issues the next job's status write only after the
previous status write's response. Write responses come back in address order
(every write uses ID 0), so a small queue of the kinds of the issued writes
routes each response to the LLR writer's job count or to the retire unit.
When a status write's response arrives, the job leaves the table, RING_TAIL
advances and JOB_DONE is raised.

Soft reset drain
~~~~~~~~~~~~~~~~

``ank_regs`` holds a soft reset pending until ``ank_jobdma`` reports that it
has drained, and only then resets the data path. The drain stops every
address issue, lets the W beats of issued bursts go, and counts outstanding
read bursts and write responses down to zero while accepting and dropping
read data. When both counts are zero, no W beat is owed and no address is
presented, the DMA reports drained, and in the next clock the data path reset
starts. The bound is then ``SOFT_RESET_CYCLES`` clocks for the data path plus
one clock each for the drained report and the end of the reset.

Rules the design keeps
~~~~~~~~~~~~~~~~~~~~~~

* Jobs retire strictly in ring order, and a job's status is written only after
  every LLR write of the job and the previous job's status write have their
  responses. RING_TAIL and the job interrupt move only after that.
* RING_TAIL never passes RING_HEAD or RING_FETCH.
* Outstanding reads never exceed 16 in all, nor 8 of one reader, and a
  reader's outstanding beats plus the beats it holds never exceed its landing
  buffer. While H is paced, an H burst is issued only with a credit that is
  not negative, and never in the two clocks after an H grant.
* Read addresses are granted in a fixed priority, pilot list, y, priors, H,
  descriptors.
* The list reader reads at most the ``ceil(PILOT_COUNT / 8)`` beats of a
  job's list and examines at most PILOT_COUNT entries, and a y vector carries
  the pilot mark exactly when the list walk has taken an entry of its index.
* The prior reader issues the first burst of a job only after every H burst
  of that job has been granted.
* Nothing is read from the prior buffer of a job without APRIORI, and an error
  response to a prior read replaces the failed records with zeros and sets the
  job's PRIOR_ERR.
* A write burst is issued only when all its beats are buffered, so a started
  burst always completes, with WLAST on its last beat.
* A soft reset stops issuing, completes the write bursts already started,
  accepts and drops read data and waits for every outstanding response. It
  then cancels every job that has not retired, sets RING_TAIL and the fetch
  pointer to RING_HEAD and keeps fetching disabled until software enables the
  ring again. Cancelled jobs get no status write, so software owns their
  buffers as soon as the soft reset ends.
* A status write response that arrives during the drain retires its job as
  usual (RING_TAIL advances and JOB_DONE is raised). Only jobs whose status
  response has not arrived are cancelled.
* The LLR writer takes a burst's address from its own job pointer, and only
  while that pointer rests on a legal job. A pointer on a job without data
  moves on first, and the retire unit issues that job's status write only
  once no unit pointer rests on it, so no pointer is left behind RING_TAIL.
* A read address that is presented but not yet accepted counts as
  outstanding, both for the limit of 16 and for the drain.

Protocol models
~~~~~~~~~~~~~~~

Two Murphi models check the ring and the AXI rules at the smallest sizes where
requests meet (``make model``, outside CI). ``dv/model_check/ring.m`` works on
messages. Software posts descriptors, moves RING_HEAD, sets and clears ENABLE
and starts soft resets at any time. It sets APRIORI on every other job that
it posts into a slot, so jobs with and without priors follow each other in all
four orders, and PILOT with a list on the other jobs. The prior reader reads a
job only after the H reader has. A job with a list sends its y packet only
once its list has landed, and the list leaves with it. The memory takes one
address at a time, returns each read ID in order and the five IDs in any
order, may take W beats before their address, returns B in
address order and may answer any read or write with an error. A response that no outstanding request of the block
expects is an error of the model. Data is modelled as a tag, the generation
of the buffer that software last wrote, or zeros after an error, so a beat
made from another job's H or y, or written into a buffer that software has
taken back, is caught where the memory takes it, and priors or pilot marks of
another job or of an old generation are caught where the core takes them.
``dv/model_check/retire.m`` runs the retire path clock by clock. Every
register takes its next value from the current ones and the clock's inputs
(AWREADY, BVALID, LLR beats ready, descriptor data, one APB write), and no
count, pointer or free table entry is seen before the clock after its change.

Both check that jobs retire in ring order, that RING_TAIL never passes
RING_HEAD or RING_FETCH, that a status write follows every LLR response of its
job and the previous status response, that the block owns exactly the slots
from RING_TAIL to RING_HEAD and writes nothing into a slot it does not own,
that every started burst completes, and that from every state the ring can
empty and a soft reset can end once the memory answers.

================== ======= ===== ===== ====== ========== =====================
model              slots   table reads writes LLR bursts other
================== ======= ===== ===== ====== ========== =====================
ring.m             3       2     2     2      2 of 2     one H and one y burst
                                                         per job, one prior
                                                         burst per job with
                                                         APRIORI, one list
                                                         burst per job with
                                                         PILOT, landing
                                                         buffers of one burst
retire.m           4       3     --    3      2          data path reset of 2
                                                         clocks
================== ======= ===== ===== ====== ========== =====================

The ring model checks error responses one channel at a time (descriptor, H,
y, priors, pilot list, B), and each model also runs without soft reset, so that the
progress check cannot lean on the reset's cancel. The models leave out
RING_BASE and RING_SIZE changes, the 4 KB split of bursts, beat interleaving
inside a read burst, the read priority, the list's entries and marks, the VECTORS field, EXTR and the
interrupts. Seven planted faults must each be reported: a job without data
retiring ahead of an older job (DR5), a status response dropped by the drain,
a drain that ends before its read data, a burst address issued before its
beats are buffered (DR4, found as a hang), a job retiring while the prior
reader's or the list reader's pointer rests on it and, in the retire model, a status write asked
for before the job's last LLR response.

The first ring model found that the LLR writer could give the beats of the
next legal job the LLR address of an illegal job that its pointer had not yet
passed. Writing the model also settled two outcomes that the transfer rules
had left open: a status response during the drain retires its job, and a
presented read address counts as outstanding.

Adding the prior reader to the ring model showed that the model's retire rule
leaned on the LLR responses to put every unit pointer past a legal job. That
no longer holds, because the prior reader's pointer passes over a legal job
without APRIORI on its own. ``ank_job_retire`` waits for every unit pointer
on every job, and the model now does the same. The DMA testbench's prior_skip
test places jobs without priors, an illegal job and a descriptor error between
jobs whose prior stream is held back.
