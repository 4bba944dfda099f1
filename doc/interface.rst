Ankogel-MIMO interface
======================

Build S (``ank_mimo_s``) takes channel matrices and received vectors on two
AXI4-Stream inputs, returns LLRs on one AXI4-Stream output and is configured
over APB. Everything runs on ``i_clk``. This document gives what is seen at
these ports and registers. The number formats are in the detector
specification.

Build S ships with two, four or eight antennas. Its stream ports carry
``W = max(N_ANT, 4)`` antennas, so the two-antenna build has the ports of the
four-antenna build, and the eight-antenna build has ports twice as wide. The
register map is the same in every build.

=========== ========= ===== =============== ============ =========== ============ ============
build       ``N_ANT`` ``W`` H tdata         H beats per  y tdata     LLR tdata    LLR tkeep
                                            tone
=========== ========= ===== =============== ============ =========== ============ ============
small       2         4     256             2            128         256          32
full        4         4     256             2            128         256          32
eight       8         8     512             4            256         512          64
=========== ========= ===== =============== ============ =========== ============ ============

Ports
-----

================== ===== ====== ===================================================
port               dir   width  function
================== ===== ====== ===================================================
``i_clk``          in    1      clock, 384 MHz
``i_rst_n``        in    1      synchronous reset, active low
``i_psel``         in    1      APB select
``i_penable``      in    1      APB enable
``i_pwrite``       in    1      APB write
``i_paddr``        in    12     APB byte address
``i_pwdata``       in    32     APB write data
``o_prdata``       out   32     APB read data
``o_pready``       out   1      APB ready
``o_pslverr``      out   1      APB error
``i_h_tvalid``     in    1      H stream valid
``o_h_tready``     out   1      H stream ready
``i_h_tdata``      in    64 W   H beat
``i_h_tuser``      in    10     tone index
``i_h_tlast``      in    1      last beat of the packet
``i_y_tvalid``     in    1      y stream valid
``o_y_tready``     out   1      y stream ready
``i_y_tdata``      in    32 W   y beat
``i_y_tuser``      in    32+4 W pilot codes [32+4W-1:32], pilot mark [22],
                                 symbol index [21:10], tone index [9:0]
``i_y_tlast``      in    1      last beat of the packet
``i_prior_tvalid`` in    1      prior stream valid
``o_prior_tready`` out   1      prior stream ready
``i_prior_tdata``  in    64 W   prior beat, one vector
``i_prior_tuser``  in    22     symbol index [21:10], tone index [9:0]
``i_prior_tlast``  in    1      last beat of the packet
``o_llr_tvalid``   out   1      LLR stream valid
``i_llr_tready``   in    1      LLR stream ready
``o_llr_tdata``    out   64 W   LLR beat, one vector
``o_llr_tkeep``    out   8 W    bytes that hold LLRs
``o_llr_tuser``    out   32     K code [30:29], pilot [28], flags [27:22],
                                 symbol [21:10], tone [9:0]
``o_llr_tlast``    out   1      last vector of the packet
``o_irq``          out   1      interrupt, level, active high
================== ===== ====== ===================================================

Stream beats
------------

Every complex value on the streams is 32 bits with the real part in the low
16 bits and the imaginary part in the high 16 bits, both two's complement.

An H packet has ``W / 2`` beats per tone, two columns in each. Beat ``b``
holds columns ``2b`` and ``2b + 1``, and entry (row ``r``, column ``c``) is at
bits ``32 * ((c mod 2) * W + r)`` upwards. ``i_h_tuser`` carries the tone
index on every beat of a tone. In the four-antenna build beat 0 holds columns
0 and 1 and beat 1 columns 2 and 3. In the eight-antenna build beat 2 holds
columns 4 and 5, and entry (6, 5) is at bits 448 to 479 of that beat.

A y packet has one beat per tone and symbol, all tones of symbol 0 first.
Antenna ``r`` is at bits ``32 r`` upwards. ``i_y_tuser`` carries the tone and
symbol index, and the pilot mark and codes of Pilot phase tracking.

A build reads the H rows and y antennas below its antenna count (the BUILD
register gives it) and the H columns of its active streams, and ignores the
rest of each beat. Its LLR beats have zero in the bytes of absent streams.

An LLR beat holds one detected vector. Stream ``j`` uses bytes ``8j`` to
``8j + 7``, one signed LLR per byte, in the bit order of the packet's
standard as the specification gives it. ``o_llr_tkeep`` marks the bytes that
hold LLRs and the other bytes are zero. Vectors leave in the order their y
beats entered.

======= ========= ===============================================
bits    field     meaning
======= ========= ===============================================
9:0     tone      tone index
21:10   symbol    symbol index
22      rank      the tone's R has a diagonal below RANK_THRESH
23      zsat      z saturated for this vector
24      pedsat    a final path's PED saturated
25      clip      an LLR of this vector is at the clip level
26      perr      the y beat, or the prior beat of an APRIORI packet, was
                  padded or had a wrong index
27      extr      the packet is APRIORI and the bytes hold extrinsic LLRs
28      pilot     the vector is a pilot (Pilot phase tracking)
30:29   kcode     K code of an AUTO packet's vector, zero in every
                  other packet (Per-tone K)
31      -         zero
======= ========= ===============================================

Transfers follow AXI4-Stream, so a beat moves when valid and ready are both
high. ``o_llr_tvalid`` and the data hold until accepted. After a stall, a high
``i_llr_tready`` releases the waiting beat in the same clock and the next
beat is presented on the next clock.

The prior stream carries a priori LLRs for packets whose settings have
APRIORI set, one beat per vector in the order of the y beats, and no beat for
any other packet. A prior beat has exactly the LLR beat's format (stream
``j``'s priors in bytes ``8j`` to ``8j + 7`` in the packet's bit order, one
signed prior per byte with 2 fractional bits, positive for bit 0), so a
decoder's output can be sent back as it is. ``i_prior_tuser`` carries the tone
and symbol index as y's does, and ``i_prior_tlast`` marks the packet's last
beat. Bytes that the LLR beat would not keep are ignored. The specification's
section on the a priori input gives how the priors enter the metrics and how
the extrinsic LLRs are formed. An APRIORI packet's LLR beats carry the
extrinsic LLRs and have tuser bit 27 set.

The prior stream and the y stream are not joined at the port. Each has its
own framer and FIFO, and neither ready depends on the other stream. A vector
of an APRIORI packet is detected once both its y beat and its prior beat have
entered, so a source with one thread can alternate y and prior beats. A
source must keep one rule: an APRIORI packet's prior beats are offered
alongside its y beats, and neither stream waits on the LLR output. A decoder's
output goes back to the prior port through the host, never on a wire from the
LLR port, because an LLR beat can depend on prior beats that have not entered
yet. The first prior beat of a packet can be accepted from the clock after the
packet's first H beat, as its first y beat can.

The two inputs H and y are independent. A source may send the next packet's H while
the current packet's y is still streaming, which lets the next packet's QRD
overlap the current packet's detection. H may run one packet ahead of the y
stream's packet. A packet's first matrix enters the QRD only when a bank is
FREE, so the H stream of a packet two ahead stops after at most five beats
(seven in the eight-antenna build), which fill the ingest pipeline. The QRD
also takes a matrix in only one clock of every ``QRD_II``, the H beats of a
tone (2 up to four antennas, 4 at eight), on a free-running count. A packet's
first matrix, or the first after a pause of the source, can therefore wait up
to ``QRD_II - 1`` clocks with a bank FREE, and ``o_h_tready`` is low for
those clocks, in a full-rate packet after its fifth beat (seventh at eight
antennas). The first y beat of a packet can be accepted
from the clock after the packet's first H beat, and the later y beats only
after its H has been decomposed. A source with one thread must therefore send
all of a packet's H before its y.

Framing
-------

Each packet takes its tone and symbol counts from its context, and framing is
by count, so a packet of ``T`` tones and ``S`` symbols has ``T W / 2`` H beats
and ``T S`` y beats, and an APRIORI packet also ``T S`` prior beats. The
prior stream is framed on its own by the same rules and counts, and skips the
packets without APRIORI. The rules are in the specification's framing section. An index
error, an early tlast and a missing tlast each raise a protocol error. The
packet still yields exactly tones x symbols LLR beats. A fault on the prior
stream pads (a missing prior is 0) or drops prior beats only, and a fault on
y pads or drops y beats only, so neither shifts the other.

Registers
---------

Registers are 32 bits at word addresses. A read or write of an address that
is not listed completes with ``o_pslverr`` high, reads return zero and writes
have no effect. ``o_pready`` is high in the access phase of every transfer,
so each access takes two clocks.

========= ================== ====== ============ ============================================
address   name               access reset        content
========= ================== ====== ============ ============================================
0x000     ID                 RO     0x414E4B01   identification
0x004     BUILD              RO     build        [3:0] antennas (2, 4 or 8), [5:4] largest QAM code,
                                                 [12:8] largest K, [16] build J,
                                                 [17] per-tone K
0x008     CTRL               RW     0            [0] SOFT_RESET, self-clearing
0x00C     STATUS             RO     see below    state
0x010     INT_STATUS         W1C    0            interrupt events
0x014     INT_ENABLE         RW     0            interrupt mask
0x020     CFG_MODE           RW     0x007F0014   [3:0] stream count N, [5:4] K code,
                                                 [8] LLR standard, [9] APRIORI,
                                                 [22:16] clip level
0x024     CFG_QAM            RW     see below    [4j+1:4j]: QAM code of stream ``j``,
                                                 streams 0 to 7
0x028     CFG_N0             RW     0            N0, unsigned, 4 fractional bits
0x02C     CFG_SIZE           RW     0x000703FF   [9:0] tones - 1, [27:16] symbols - 1
0x030     CFG_RANK_THRESH    RW     0            [15:0] RANK_THRESH, unsigned
0x034     COMMIT             WO     -            any write commits the settings
0x040     CNT_VECTORS        RC     0            vectors out
0x044     CNT_PACKETS        RC     0            packets done
0x048     CNT_RANK_DEF       RC     0            rank-deficient tones
0x04C     CNT_PED_SAT        RC     0            vectors with a saturated PED
0x050     CNT_LLR_CLIP       RC     0            vectors with a clipped LLR
0x054     CNT_ZSAT           RC     0            vectors with a saturated z
0x058     CNT_PROTO_ERR      RC     0            protocol errors
0x05C     CNT_REFUSED        RC     0            refused commits
0x060     CNT_STALL          RC     0            cycles with LLR valid and not ready
0x068     CNT_K4             RC     0            LLR beats of AUTO packets at K=4
0x06C     CNT_K16            RC     0            LLR beats of AUTO packets at K=16
0x070     CFG_KSEL           RW     0x00101240   [6:0] T16, [14:8] T4, [22:16] SHARE16
========= ================== ====== ============ ============================================

Bit 3 of CFG_MODE and the CFG_QAM fields of streams 4 to 7 exist in the
eight-antenna build only. In the two- and four-antenna builds they read as
zero and writes to them are ignored, so a stream count written as 12 reads
back and commits as 4, exactly as in release 1.0. CFG_QAM resets to
0x22222222 in the eight-antenna build and to 0x00002222 in the others.

============ =========================== ===================== =====================
build        CFG_MODE writable bits      CFG_QAM writable bits CFG_QAM reset
============ =========================== ===================== =====================
small, full  0x007F0337                  0x00003333            0x00002222
eight        0x007F033F                  0x33333333            0x22222222
============ =========================== ===================== =====================

An access is decoded and read in its setup clock, and a write takes effect
in its access clock. An address that is not a multiple of 4 completes with
``o_pslverr``. RO registers ignore writes. COMMIT reads as zero. K codes are 0 for K=4, 1
for K=8, 2 for K=16 and 3 for AUTO, a K per tone (Per-tone K). QAM codes are 0 for QPSK to 3 for 256-QAM. The LLR
standard is 0 for IEEE 802.11 and 1 for 3GPP TS 38.211. APRIORI set makes
the packet take one prior beat per vector and return extrinsic LLRs. It is
legal in every build.

STATUS
~~~~~~

====== ================ ===========================================================
bits   field            meaning
====== ================ ===========================================================
1:0    BANK0            state of bank 0: 0 FREE, 1 FILLING, 2 READY, 3 ACTIVE
3:2    BANK1            state of bank 1
5:4    QUEUE            contexts waiting in the context queue, 0 to 2
6      IDLE             no packet in the block and the queue empty
7      SOFT_RESET       a soft reset is in progress
9:8    COMMIT_RESULT    last commit: 0 taken, 1 illegal field, 2 queue full,
                        3 during soft reset
====== ================ ===========================================================

After reset STATUS reads 0x40.

Interrupts
~~~~~~~~~~

======= ================= ===========================================================
bit     event             raised when
======= ================= ===========================================================
0       PACKET_DONE       a packet's last LLR beat is accepted
1       CTX_TAKEN         an H packet takes a context from the queue
2       COMMIT_REFUSED    a commit is refused
3       PROTO_ERR         a protocol error on any input stream
======= ================= ===========================================================

An event sets its bit at the end of the clock in which it reaches the
register file. The events that follow a transfer at the ports reach it in the
clocks below, where ``c`` is the clock of the transfer.

=========================== ============================================ =========
event                       transfer in clock ``c``                      reaches
=========================== ============================================ =========
CTX_TAKEN                   first H beat of a packet                     ``c``
PROTO_ERR, CNT_PROTO_ERR    faulty beat on any input                     ``c + 1``
PACKET_DONE, CNT_PACKETS    last LLR beat of a packet                    ``c + 1``
CNT_VECTORS                 any LLR beat                                 ``c + 1``
CNT_STALL                   ``o_llr_tvalid`` high and ``i_llr_tready``   ``c + 1``
                            low
COMMIT_REFUSED, CNT_REFUSED access clock of the refused COMMIT write     ``c``
=========================== ============================================ =========

So a faulty beat transferred in clock ``c`` (valid and ready high) sets
PROTO_ERR at the end of clock ``c + 1``, and ``o_irq`` and a read of
INT_STATUS set up in clock ``c + 2`` see it. This holds for every beat,
however many errors come before it. CNT_RANK_DEF, CNT_PED_SAT, CNT_LLR_CLIP
and CNT_ZSAT count events inside the pipeline, whose clocks are not given
here. Every count of a packet is in place for a counter read that follows a
STATUS read with IDLE set.

Writing 1 to an INT_STATUS bit clears it. An event in the access clock of the
clearing write leaves the bit set, and an event in its setup clock is cleared
by it. INT_ENABLE has bits 3:0. ``o_irq`` is high while any bit of
``INT_STATUS & INT_ENABLE`` is set.

Counters
~~~~~~~~

Counters are 32 bits and stop at their largest value. A counter adds the
events that reach the register file in a clock at the end of that clock, the
same clock in which the event's interrupt bit is set. Reading a counter
returns its value at the start of the read's setup clock and clears it (RC).
The events of either clock of the read are kept, so a counter read while one
event arrives reads 1 afterwards. Writes to a counter are ignored.

Protocol errors count one per faulty beat of each stream, so a clock with a
faulty beat on all three input streams adds 3, and no count is lost at any
error rate.
Beats discarded after a missing tlast count none. Every other counter takes
at most one event per clock. A K=16 vector counts once in CNT_PED_SAT,
CNT_LLR_CLIP and CNT_ZSAT, although its list arrives over two clocks.

Commit
------

A write to COMMIT copies CFG_MODE, CFG_QAM, CFG_N0, CFG_SIZE,
CFG_RANK_THRESH and CFG_KSEL into one context and pushes it into the context queue of two
entries. The commit is refused, and STATUS.COMMIT_RESULT, INT_STATUS bit 2 and
CNT_REFUSED record it, when

* a field is illegal: N of 0 or above the build's antennas (so 9 to 15 in the
  eight-antenna build), a fixed K code above the build's largest K, in a packet with K code 3
  (AUTO) a CFG_KSEL field above 64 (Per-tone K), a QAM
  code of an active stream above the build's largest constellation, or a clip
  level of 0;
* the queue holds two contexts at the start of the clock;
* a soft reset is in progress.

When several causes apply, the result code is that of the first in the order
3, 1, 2.

A commit and an H packet taking a context in the same clock both happen, but a
commit into a queue that was full at the start of that clock is refused. The
settings registers can be rewritten as soon as the commit's write completes.

Each context derives its noise terms in order, which takes at most 40 clocks. An H
packet takes only a derived context, and its first beat waits until one is
ready. The context then stays with the packet until its last vector has left.

Resets
------

``i_rst_n`` low for one clock or more resets every register, counter, queue,
bank and pipeline, the prior stream's framer and FIFO included. All ready outputs and ``o_llr_tvalid`` are low while it is
low. APB transfers are not accepted while it is low. The first access after
it rises is served normally.

Writing 1 to CTRL.SOFT_RESET resets the data path for the
``SOFT_RESET_CYCLES`` (4) clocks after the write's access clock, and then the
bit clears itself. Writing it again during a soft reset starts the 4 clocks
again. CTRL.SOFT_RESET and STATUS.SOFT_RESET read 1 in a read set up in any of
those clocks. The soft reset empties the context queue, frees both banks,
flushes the pipeline and the output FIFO and drops ``o_llr_tvalid``. Registers, counters, interrupt state and the settings
shadow are kept. The stream inputs hold their ready low and the output its
valid low while the soft reset is in progress. APB stays live, and a commit
during a soft reset is refused with result 3. Beats of a packet that a soft
reset cuts off are not resumed. The source starts again with a new packet
after a new commit.

Idle
----

STATUS.IDLE is high when both banks are FREE, the context queue is empty, no
vector is in the pipeline or the output FIFO and no input stream is inside
a packet. A stream that discards beats after a missing tlast is not inside a
packet.

Build J
=======

Build J (``ank_mimo_j``) is the same detector core with the stream ports
replaced by one AXI4 master. Software places jobs in a ring of descriptors in
memory, and the block reads each job's channel matrices and received vectors,
detects them and writes the LLRs and a status word back. APB, ``o_irq``,
``i_clk`` and ``i_rst_n`` are as in build S, and every register of build S
keeps its address and meaning except where this section says otherwise.

Build J ships with two or four antennas and its memory formats are those of
the four-antenna stream ports. Elaboration stops with an error at
``N_ANT = 8``. Eight streams at one vector per clock and 8 symbols per packet
would read 64 bytes per clock on average (y 32, H 32) and write 64, the whole
512-bit bus in each direction before any latency or overlap peak, so the
eight-antenna detector is offered as build S only.

Ports
-----

APB, ``i_clk``, ``i_rst_n`` and ``o_irq`` are as in build S. The AXI4 master
has the ports below. Bursts are INCR with 64-byte beats (``AxSIZE`` 6).
Locking, cache, protection, QoS and region signals are not used and the
slave is expected to treat them as zero.

==================== ===== ====== ==============================================
port                 dir   width  function
==================== ===== ====== ==============================================
``o_axi_arvalid``    out   1      read address valid
``i_axi_arready``    in    1      read address ready
``o_axi_arid``       out   4      read ID
``o_axi_araddr``     out   40     read byte address, 64-byte aligned
``o_axi_arlen``      out   8      beats - 1, at most 15
``o_axi_arsize``     out   3      always 6
``o_axi_arburst``    out   2      always INCR (1)
``i_axi_rvalid``     in    1      read data valid
``o_axi_rready``     out   1      read data ready
``i_axi_rid``        in    4      read data ID
``i_axi_rdata``      in    512    read data
``i_axi_rresp``      in    2      read response
``i_axi_rlast``      in    1      last beat of a burst
``o_axi_awvalid``    out   1      write address valid
``i_axi_awready``    in    1      write address ready
``o_axi_awid``       out   4      write ID, always 0
``o_axi_awaddr``     out   40     write byte address, 64-byte aligned
``o_axi_awlen``      out   8      beats - 1, at most 15
``o_axi_awsize``     out   3      always 6
``o_axi_awburst``    out   2      always INCR (1)
``o_axi_wvalid``     out   1      write data valid
``i_axi_wready``     in    1      write data ready
``o_axi_wdata``      out   512    write data
``o_axi_wstrb``      out   64     write byte strobes
``o_axi_wlast``      out   1      last beat of a burst
``i_axi_bvalid``     in    1      write response valid
``o_axi_bready``     out   1      write response ready
``i_axi_bid``        in    4      write response ID
``i_axi_bresp``      in    2      write response
==================== ===== ====== ==============================================

Memory formats
--------------

All memory structures are little-endian. A 64-byte beat at address ``A``
holds byte ``A + i`` in ``rdata``/``wdata`` bits ``8i + 7`` to ``8i``.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes at ``RING_BASE + 64 * index``.

====== ====== ================= ================================================
offset bytes  field             content
====== ====== ================= ================================================
0      8      H_ADDR            H buffer address
8      8      Y_ADDR            y buffer address
16     8      LLR_ADDR          LLR buffer address
24     4      MODE              as CFG_MODE of build S, bit 3 ignored
28     4      QAM               as CFG_QAM, bits 31:16 ignored but for the
                                T16 and T4 of an AUTO job (Per-tone K)
32     4      N0                as CFG_N0
36     4      SIZE              as CFG_SIZE
40     4      RANK_THRESH       as CFG_RANK_THRESH, bits 31:16 ignored but
                                for the SHARE16 of an AUTO job
44     4      -                 ignored
48     8      STATUS            written by the block when the job retires
56     8      PRIOR_ADDR        prior buffer address, used when MODE bit 9
                                (APRIORI) is set and ignored otherwise
====== ====== ================= ================================================

The settings are checked as a build S commit is (the Commit section). Any
other bit of MODE, QAM and SIZE that the CFG register does not hold is
ignored, so it never makes a job illegal. A job
is also illegal when an address is not a multiple of 64 or has a bit set above
bit 39. PRIOR_ADDR is checked only when APRIORI is set. An illegal job reads and writes no buffer. It retires in its turn with
STATUS.ILLEGAL set and a vector count of zero.

Buffers
~~~~~~~

With ``T`` tones and ``S`` symbols a job has ``V = T * S`` vectors, and
vector ``v = s * T + t`` is symbol ``s`` of tone ``t``.

* The H buffer holds one 64-byte beat per tone, tone 0 first. Entry (row
  ``r``, column ``c``) is at bits ``32 * (4c + r)`` upwards, in the complex
  format of the H stream, so the low half of the beat is the H stream's beat 0
  and the high half its beat 1.
* The y buffer holds four 16-byte vectors per beat. Vector ``v`` is at byte
  ``16 v``, antenna ``r`` at bits ``32 r`` of the vector, as on the y stream.
  The block reads ``ceil(V / 4)`` beats, and the vectors after ``V - 1`` in
  the last beat are ignored.
* The LLR buffer holds one 32-byte record per vector, two per beat. Record
  ``v`` is at byte ``32 v`` and holds the 32 bytes of build S's LLR beat for
  that vector, with zeros in the bytes that build S marks as not kept. The
  record's tone and symbol follow from its position. The tuser flags of the
  vectors are ORed into the job's status word. The block writes
  ``ceil(V / 2)`` beats, and when ``V`` is odd the last beat has strobes on its
  low 32 bytes only. Nothing outside ``[LLR_ADDR, LLR_ADDR + 32 V)`` is
  written. A job with APRIORI set writes extrinsic LLRs.
* The prior buffer of an APRIORI job holds one 32-byte record per vector, two
  per beat, in the LLR record's format: record ``v`` at byte ``32 v`` holds the
  32 bytes of build S's prior beat for vector ``v``, so an LLR buffer of a
  decoder's output can be read back as it is. The block reads
  ``ceil(V / 2)`` beats, and when ``V`` is odd the high half of the last beat
  is ignored. Nothing is read from it for a job without APRIORI.

Status word
~~~~~~~~~~~

The block writes the 8-byte status at descriptor offset 48 with a one-beat
burst whose strobes cover bytes 48 to 55 only.

====== ============ ===========================================================
bits   field        meaning
====== ============ ===========================================================
0      DONE         always 1
1      ILLEGAL      the settings or an address were illegal, and no data was
                    moved
2      DESC_ERR     the descriptor read had an error response
3      H_ERR        an H read had an error response
4      Y_ERR        a y read had an error response
5      LLR_ERR      an LLR write had an error response
6      PRIOR_ERR    a prior read had an error response
7      -            zero
8      RANK         OR of the vectors' rank flags
9      ZSAT         OR of the vectors' zsat flags
10     PEDSAT       OR of the vectors' pedsat flags
11     CLIP         OR of the vectors' clip flags
12     PERR         OR of the vectors' perr flags
13     EXTR         APRIORI was set on a job that is not illegal and had no
                    descriptor error, so its records hold extrinsic LLRs
31:14  -            zero
63:32  VECTORS      LLR records written, ``V`` for every job that is not
                    illegal and had no descriptor error
====== ============ ===========================================================

Transfers
---------

Reads use five IDs: 0 for descriptors, 1 for H, 2 for y, 3 for priors and 4
for pilot lists.
Each reader's bursts use one ID, so their data returns in order, and the
slave may return the IDs in any order and interleave their beats. Every write uses ID 0,
so write responses return in the order of the write addresses.

* Descriptor reads are one beat each.
* H, y, prior and pilot list buffers are read in bursts of 16 beats, shorter only at the
  end of the buffer or where a burst would cross a 4 KB boundary. A burst is
  issued only when its reader's landing buffer has room for all its beats. At
  most 8 bursts of one reader and 16 read bursts in all are outstanding. When
  several readers could issue in the same clock, the pilot list goes first,
  then y, priors, H and descriptors.
* While the core takes the y of a job with APRIORI (from its first vector)
  and H is read for a later job, H bursts are paced by a credit so that the
  job's priors keep up with its y. A y vector that the core takes while the
  credit is negative adds the H job's beat count, every H burst subtracts 12
  times the y job's vector count, and an H burst is issued only while the
  credit is not negative and no H burst was granted in the two clocks before
  (specification, Read sizing).
* LLR bursts follow the same length rule. A burst's address is issued only
  when all its beats are in the write buffer, and its W beats follow in
  address order with ``o_axi_wvalid`` high from the clock its address is first
  presented, or from the clock after the previous burst's last W beat if that
  is later, until its last beat is accepted. A W beat can thus be accepted
  before its address. ``o_axi_wlast`` marks the last beat of every
  burst. At most 16 write bursts, status writes included, wait for their
  responses. When a status write and an LLR burst could issue in the same
  clock, the status write goes first.
* Every valid, once high, stays high with stable payload until accepted.
* ``o_axi_rready`` and ``o_axi_bready`` are high whenever the block is out of
  reset.

An H burst's data is passed to the core tone by tone, and a y burst's data
vector by vector, in buffer order. The next job's H is read while the current
job's y is read, so the next job's QRD overlaps the current job's detection.

Jobs and the ring
-----------------

Software writes descriptors into slots ``RING_TAIL`` to ``RING_HEAD - 1``
(modulo the ring size) and then advances ``RING_HEAD``. While
``RING_CTRL.ENABLE`` is set the block fetches the descriptors from
``RING_FETCH`` up to ``RING_HEAD - 1``, at most 8 jobs ahead of
``RING_TAIL``, and runs them. A job counts as fetched from the clock its
descriptor's read address is first presented, and ``RING_FETCH`` advances at
the end of that clock. The ring is empty when ``RING_HEAD`` equals
``RING_TAIL``. Software must leave at least one slot free, so a full ring
holds ``RING_SIZE`` descriptors.

Jobs retire strictly in ring order. A job's status is written after every LLR
write of the job has its response and after the previous job's status write
has its own. When the status write's response arrives, ``RING_TAIL`` advances
past the job and the job-done event is raised in the same clock. Software
owns the descriptor and the job's buffers from then on.

Errors
------

An error response (SLVERR or DECERR) never stops the ring:

* on a descriptor read, the slot becomes a job with no data access and retires
  in its turn with DESC_ERR set and ILLEGAL clear;
* on an H, y or prior read, the failed beats are replaced by zeros, so the
  job still yields all its vectors, and H_ERR, Y_ERR or PRIOR_ERR is set;
* on an LLR write, LLR_ERR is set;
* on a status write, nothing more can be recorded in memory and the job
  retires as usual.

Every error response raises the bus-error event.

Build J registers
-----------------

The register file of build J is that of build S with the changes below, and
BUILD bit 16 reads 1.

* CFG_MODE, CFG_QAM, CFG_N0, CFG_SIZE, CFG_RANK_THRESH, CFG_KSEL and COMMIT
  are not mapped, because every job takes its settings from its descriptor. An access
  to them completes with ``o_pslverr``, reads return zero and writes have no
  effect. STATUS.COMMIT_RESULT and CNT_REFUSED stay zero.
* Addresses 0x080 to 0x0BF belong to the DMA. For an access there the read
  data and ``o_pslverr`` are the DMA's, taken in the setup clock like every
  other read. In build S these addresses are not mapped.
* INT_STATUS and INT_ENABLE have bits 6:0. The new bits below follow the
  rules of bits 3:0, and each is set at the end of the clock in which the DMA
  signals its event. The events are defined in the Interrupt events section.

======= ================= ===========================================================
bit     event             raised when
======= ================= ===========================================================
4       JOB_DONE          a job retires
5       RING_EMPTY        the ring runs empty
6       BUS_ERR           an AXI error response arrives
======= ================= ===========================================================

A soft reset waits for the DMA. Take a CTRL write of SOFT_RESET whose access
clock is ``A``. From clock ``A + 1`` the soft reset is pending and the DMA is
asked to drain. Let ``D`` be the first clock from ``A + 1`` on in which the
DMA reports that it is drained. The data path is reset in clocks ``D + 1`` to
``D + SOFT_RESET_CYCLES``, and CTRL.SOFT_RESET and STATUS.SOFT_RESET read 1
in every read set up in clocks ``A + 1`` to ``D + SOFT_RESET_CYCLES``. For
example, with the DMA idle a write with its access clock at 100 resets the
data path in clocks 102 to 105, one clock later than build S would.

A second SOFT_RESET write whose access clock ``A2`` falls in the pending
clocks (``A + 1`` to ``D``) has no further effect. One that falls in the
reset clocks restarts them, without a new drain, so the data path is reset
up to clock ``A2 + SOFT_RESET_CYCLES``.

Inside the block the register file and the DMA meet at these signals.

=================== ===== ====== =======================================================
signal              dir   width  function
=================== ===== ====== =======================================================
``i_ext_rdata``     in    32     DMA read data for 0x080 to 0x0BF, valid in the setup
                                 clock
``i_ext_err``       in    1      DMA error for 0x080 to 0x0BF, valid in the setup clock
``i_job_events``    in    3      one pulse per event: bit 0 JOB_DONE, 1 RING_EMPTY,
                                 2 BUS_ERR
``i_dma_drained``   in    1      nothing outstanding and nothing issued, sampled while
                                 a soft reset is pending
``o_soft_req``      out   1      high from clock ``A + 1`` until the soft reset ends
=================== ===== ====== =======================================================

In build S, ``ank_mimo_s`` ties ``i_dma_drained`` and ``i_ext_err`` high and
the other two inputs low. The soft reset then keeps the timing of the Resets
section.

Ring registers
--------------

The ring registers take addresses 0x080 to 0x09C. A ring address not listed
completes with ``o_pslverr``. Reads and writes follow the APB timing of build S.

========= ================== ====== ====== ====================================================
address   name               access reset  content
========= ================== ====== ====== ====================================================
0x080     RING_BASE_LO       RW     0      [31:6] ring base address bits 31:6, [5:0] read zero
0x084     RING_BASE_HI       RW     0      [7:0] ring base address bits 39:32
0x088     RING_SIZE          RW     0      [11:0] descriptors in the ring - 1
0x08C     RING_HEAD          RW     0      [11:0] slot after the last posted descriptor
0x090     RING_TAIL          RO     0      [11:0] oldest job not yet retired
0x094     RING_CTRL          RW     0      [0] ENABLE
0x098     RING_FETCH         RO     0      [11:0] next descriptor to fetch
0x09C     JOB_STATUS         RO     0      [3:0] jobs fetched and not retired, [8] BUSY
========= ================== ====== ====== ====================================================

JOB_STATUS.BUSY is high while any job is fetched and not retired or any AXI
transaction is outstanding.

* A write of RING_BASE_LO, RING_BASE_HI or RING_SIZE while ENABLE is set, or
  while BUSY is high outside a soft reset, is refused with ``o_pslverr`` and has
  no effect. During a soft reset these writes take effect even while BUSY is
  high, because every job that has not retired is cancelled at its end.
* An accepted write of RING_SIZE sets RING_HEAD, RING_TAIL and RING_FETCH to
  0, so the ring starts again at its first slot. RING_BASE writes leave the
  pointers as they are.
* A write of RING_HEAD with a value above RING_SIZE is refused with
  ``o_pslverr`` and has no effect.
* Writing ENABLE to 0 stops fetching. Jobs already fetched run and retire.
* Writing ENABLE to 1 during a soft reset is refused with ``o_pslverr`` and
  ENABLE stays 0.

Same-clock outcomes
~~~~~~~~~~~~~~~~~~~

* A read returns the value that the register holds in the read's setup clock.
  A job that retires in that clock shows in the next read of RING_TAIL.
* Whether a write is refused is decided from ENABLE, BUSY, RING_SIZE and the
  soft reset state in the write's setup clock. A write that the state of that
  clock allows lands at the end of its access clock.
* A RING_HEAD write lands at the end of its access clock. The fetcher compares
  with the old value in that clock and with the new one from the next clock.
* A job-done, ring-empty or bus-error event and a W1C of the same bit follow
  the INT_STATUS rule of build S.

Interrupt events
~~~~~~~~~~~~~~~~

``RING_TAIL`` advances at the end of the clock in which the status write's
response is accepted, and JOB_DONE is raised in that clock. RING_EMPTY is
raised in the same clock when ``RING_TAIL`` advances to equal ``RING_HEAD``
and no fetched job is left. The cancel of a soft reset raises no RING_EMPTY.
BUS_ERR is raised in the clock after every R beat or B response with an
error (SLVERR or DECERR), so the bit is set at the end of clock ``c + 1`` for
a response transferred in clock ``c``.

The counters of build S count the same events in build J. The LLR stream is
then internal, so CNT_STALL counts the clocks in which the core offers an LLR
vector that the DMA's write buffer does not take. It depends on the memory's
timing and is not predicted by the model.

Soft reset in build J
---------------------

Writing CTRL.SOFT_RESET clears RING_CTRL.ENABLE at the end of the write's
access clock, so a ring register access set up in the next clock already sees
it clear, and starts a drain. During the
drain no AXI address is issued (an address already presented stays until
accepted), the W beats of every write burst whose address was issued are
sent, read data is accepted and dropped and every outstanding response is
awaited. Once nothing is outstanding the data path is reset for
``SOFT_RESET_CYCLES`` clocks as in build S. Every job that has not retired is
then cancelled, so a read of ``RING_TAIL`` or ``RING_FETCH`` set up in any
clock from the first clock of the data path reset to the end of the soft reset
returns the value of ``RING_HEAD``. Cancelled jobs leave JOB_STATUS one clock
later, in a read set up from ``D + 2``. They get no status write, so software
owns their descriptors and buffers as soon as the soft reset ends.
Fetching stays disabled until software sets ENABLE again.

Take ``L`` as the clock in which the last outstanding response or the last
beat of an issued write burst is accepted, or ``A`` (the access clock of the
SOFT_RESET write) when nothing is outstanding then. The DMA reports drained in
clock ``max(A, L) + 1``, the data path is reset in the ``SOFT_RESET_CYCLES``
clocks that follow, and clock ``max(A, L) + SOFT_RESET_CYCLES + 2`` is the
first clock after the soft reset, in which an access is served normally. APB stays live throughout. RING_HEAD,
RING_BASE and RING_SIZE writes during the soft reset take effect, and a new
RING_HEAD value is also taken by RING_TAIL at the end. A RING_SIZE write
during the drain starts the cancel at once. From then on RING_TAIL and
RING_FETCH read as RING_HEAD, and a status response that still arrives
raises JOB_DONE, leaves them there and raises no RING_EMPTY event.

Block reset
-----------

While ``i_rst_n`` is low every AXI valid and ready output is low, so no
transfer happens on any channel, and every register, job and buffer is reset.
The memory's interconnect is expected to be reset with the block, so no
transaction of the block survives a block reset. The first APB access after
reset is served normally.

Pilot phase tracking
====================

This section gives the ports, registers and memory formats of pilot phase
tracking, which the detector specification describes.

Settings
--------

Three CFG_MODE fields, and the same bits of a build J descriptor's MODE, set
tracking for the packet:

====== ============ ====== ===================================================
bits   field        reset  meaning
====== ============ ====== ===================================================
10     PILOT        0      track one phase per stream from the pilot vectors
11     PILOT_AMP    0      pilot amplitude, 0 for 1 and 1 for ``1/sqrt(2)``
13:12  PILOT_GAIN   0      loop shift ``g``, a loop gain of ``2^-g``
====== ============ ====== ===================================================

Every value of these fields is legal, so they never refuse a commit, and they
are in every build. The CFG_MODE reset value stays 0x007F0014. The writable
bits become 0x007F3F37 in the small and full builds and 0x007F3F3F in the
eight-antenna build. ``PILOT`` and ``APRIORI`` can be set together.

Pilot marks on the y stream
---------------------------

In build S a vector is marked as a pilot in ``i_y_tuser``, which grows to
``32 + 4 W`` bits (48 in the small and full builds, 64 in the eight-antenna
build):

============================= ========= ==================================================
bits                          field     meaning
============================= ========= ==================================================
9:0                           tone      tone index, as before
21:10                         symbol    symbol index, as before
22                            pilot     the vector is a pilot of a PILOT packet
31:23                         -         ignored
``32 + 4j + 3 : 32 + 4j``     value     stream ``j``'s 4-bit pilot code, ``j < W``
============================= ========= ==================================================

So stream 0's code is at bits 35:32, stream 3's at bits 47:44 and, in the
eight-antenna build, stream 7's at bits 63:60. A code holds ``a`` in bits 1:0
and ``b`` in bits 3:2, each two's complement with 01 for +1, 11 for -1 and 00
for 0. The code 10 is reserved and taken as 0. The transmitted pilot of the
stream is ``A (a + j b)``, with ``A`` from PILOT_AMP, and a stream that sends
nothing on the tone has the code 0.

Framing compares bits 21:0 only, and a first-beat index is bits 21:0 at zero.
The mark is ignored on packets without PILOT, and the codes of absent streams
are ignored. A padded place carries no mark. A beat used in its counted place
with a wrong index keeps its own mark and codes. Any number of a symbol's
vectors can be pilots, from none to every tone.

A pilot vector is detected like any other vector and yields its LLR beat in
its place, so a packet still yields tones x symbols beats. Its LLR tuser has
bit 28 (``pilot``) set, and the host drops its LLRs. Bit 31 stays zero.

Phase registers
---------------

============= ================== ====== ====== ===========================================
address       name               access reset  content
============= ================== ====== ====== ===========================================
0x0C0 + 4k    PILOT_PHASEk       RO     0      [15:0] latest phase estimate of stream ``k``,
                                               ``k`` = 0 to 7
============= ================== ====== ====== ===========================================

The estimate is the ``theta_k`` of the specification, a 16-bit binary angle
of ``2^16`` to a turn in two's complement, so 0x4000 is +90 degrees and
0xC000 is -90 degrees. Bits 31:16 read as zero. The register takes a new value
in each update of a tracked symbol in which stream ``k`` had pilot energy, and
keeps its value otherwise. The update writes its streams one at a time, in the
clocks that the specification gives (Update latency and admission stall), and
a read returns the value held in its setup clock. The
eight registers are mapped in every build, in build J as well, and streams
from the build's antenna count up read zero.
STATUS.IDLE stays low while an update runs, so once IDLE is set the
registers hold the estimates of every tracked symbol detected.

Soft reset keeps the registers and ``i_rst_n`` clears them. The data path
reset ends the update that is running. A write that falls in the first clock
of the data path reset or earlier takes effect. A write that would fall later
is dropped, together with the rest of its update and the updates behind it,
and the accumulated taps are discarded. The first clock of the data path
reset is ``A + 1`` in build S, with ``A`` the access clock of the CTRL write,
and ``D + 1`` in build J, after the drain. Updates therefore run on while the
DMA drains. For example, in the full build of build S a CTRL write with its
access clock at 100 keeps stream 1's write in clock 101. PILOT_PHASE1 then
holds the new estimate, and PILOT_PHASE2 and PILOT_PHASE3 keep their old
values, because their writes would have fallen in clocks 121 and 141.

Build J
-------

A job with MODE bit 10 (PILOT) set takes its pilot marks from a pilot list in
memory. Descriptor offset 44 holds the list's entry count:

====== ====== ================= ================================================
offset bytes  field             content
====== ====== ================= ================================================
44     4      PILOT_COUNT       pilot list entries, used when MODE bit 10 is set
                                and ignored otherwise
====== ====== ================= ================================================

A PILOT job with PILOT_COUNT above its vector count ``V`` is illegal. It
reads and writes no buffer and retires in its turn with STATUS.ILLEGAL set,
as any illegal job does.

The list follows the y buffer at its next 64-byte boundary,
``PILOT_ADDR = Y_ADDR + 64 ceil(V / 4)``. Entry ``e`` (0 to
``PILOT_COUNT - 1``) is 8 bytes at ``PILOT_ADDR + 8 e``:

====== ============ ===========================================================
bits   field        content
====== ============ ===========================================================
31:0   VECTOR       vector index ``v = s T + t`` of the pilot
47:32  VALUES       4-bit pilot codes of streams 0 to 3, stream ``j`` at bits
                    ``32 + 4j + 3 : 32 + 4j``, as on the y stream
63:48  -            ignored
====== ============ ===========================================================

Entries are expected in ascending order of VECTOR. The DMA walks the list in
order and marks y vector ``v`` with an entry's codes when it takes that entry.
An entry is taken when its VECTOR is below ``V`` and above the VECTOR of the
last entry taken (any VECTOR below ``V`` for the first). Any other entry is
skipped and sets PILOT_ERR in the job's status, and the entries after it are
still taken. For example, with ``V`` = 1,024 the list 64, 0x00FFFFFF, 128,
192 marks vectors 64, 128 and 192 and sets PILOT_ERR, and the list 64, 32,
128 marks 64 and 128. An error response on a list read sets LIST_ERR and ends
the list there. The entries of earlier beats that returned without error are
taken by the rules above, even in the same burst. No entry of the first failed
beat or of a later beat is taken or looked at, so none of them sets PILOT_ERR,
and the job still yields all its vectors. A y read error does not remove a vector's mark.

The list is read with ID 4 in bursts under the rules of Transfers (16 beats at
most, never across a 4 KB boundary, only with room in its landing buffer, and
within the 16 outstanding reads). Only the ``ceil(8 PILOT_COUNT / 64)`` beats
that hold entries are read, and the bytes after the last entry are ignored.
Nothing is read for a job without PILOT or with PILOT_COUNT of 0. The list
goes first in the read priority, ahead of y, because a y vector is passed to
the core only once the list has shown whether it is a pilot. Every error
response on a list read raises the bus-error event.

A pilot vector's LLR record is written in its place like any other. Records
carry no flags, so the host drops the pilots' records by its own list. The
status word gains three bits:

====== ============ ===========================================================
bits   field        meaning
====== ============ ===========================================================
7      LIST_ERR     a pilot list read had an error response
14     PILOT        OR of the vectors' pilot flags (LLR tuser bit 28)
15     PILOT_ERR    a pilot list entry was skipped
====== ============ ===========================================================

Per-tone K
==========

This section gives the settings, registers and output fields of per-tone K,
which the detector specification describes. With K code 3 (AUTO) in CFG_MODE,
or in a build J descriptor's MODE, each tone of the packet takes K=4, 8 or 16
from the code that the QRD gives its channel.

Settings
--------

CFG_KSEL holds the three settings of an AUTO packet and is committed with the
other settings registers:

====== ============ ====== ===================================================
bits   field        reset  meaning
====== ============ ====== ===================================================
6:0    T16          64     tones with a code below the cut get K=16, and the
                           cut is at most T16
14:8   T4           18     tones with a code of T4 or more get K=4, unless
                           they get K=16
22:16  SHARE16      16     at most ``floor(tones * SHARE16 / 64)`` tones of
                           the packet get K=16
====== ============ ====== ===================================================

Each field reads back as written, and bits 7, 15 and 23 to 31 read as zero.
The writable bits are 0x007F7F7F in every build. The fields are checked, and
used, only in a packet with K code 3: a commit with K code 3 is refused as
illegal (COMMIT_RESULT 1) when T16, T4 or SHARE16 is above 64. In a packet
with a fixed K they are ignored, so a fixed-K commit behaves exactly as
before whatever CFG_KSEL holds. K code 3 is legal in every build, and the
small build detects every tone of an AUTO packet at K=4, its largest K.

With a fixed K every output, counter and status of a packet is the same as
before per-tone K existed. T16 = 0 gives no K=16 and T4 = 64 no K=4, so an
AUTO packet with these values gives the LLRs of the same packet at K=8, with
only the LLR tuser's K code added.

Output and counters
-------------------

An LLR beat of an AUTO packet carries the K code of its vector (0 for K=4,
1 for K=8, 2 for K=16, after the build's limit) in ``o_llr_tuser`` bits
30:29. In every other packet the field is zero. A K=16 vector still leaves as
one beat.

CNT_K4 and CNT_K16 count the LLR beats of AUTO packets with K code 0 and 2.
They follow the counter rules of Counters, with the event reaching the
register file in clock ``c + 1`` for a beat accepted in clock ``c``, as for
CNT_VECTORS. In build J the beat is the core's vector toward the DMA's write
buffer, as for CNT_VECTORS there. They raise no interrupt. A fixed-K packet's
beats count in neither, so a K=4 packet leaves CNT_K4 at zero.

BUILD bit 17 reads 1 in every build.

Build J
-------

A descriptor holds the settings in bits that were ignored before per-tone K:

====== ====== ================= ================================================
offset bits   field             content
====== ====== ================= ================================================
28     22:16  T16               as CFG_KSEL T16, used when MODE's K code is 3
28     30:24  T4                as CFG_KSEL T4, used when MODE's K code is 3
40     22:16  SHARE16           as CFG_KSEL SHARE16, used when MODE's K code
                                is 3
====== ====== ================= ================================================

The other bits of these words stay ignored. A job with K code 3 and T16, T4
or SHARE16 above 64 is illegal: it reads and writes no buffer and retires in
its turn with STATUS.ILLEGAL set. In a job with a fixed K these bits are
ignored as before, whatever they hold. Records carry no tuser, so the K of
each vector is not written to memory. An AUTO job reads and writes the same
buffers as the same job at a fixed K. An H read error zero-fills the tone's H, which gives the
tone code 63, so a tone with a failed read never takes a K=16 place.
