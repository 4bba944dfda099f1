Ankogel-MIMO interface, build S
===============================

Build S (``ank_mimo_s``) takes channel matrices and received vectors on two
AXI4-Stream inputs, returns LLRs on one AXI4-Stream output and is configured
over APB. Everything runs on ``i_clk``. This document gives what is seen at
these ports and registers. The number formats are in the specification
(spec.rst).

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
``i_h_tdata``      in    256    H beat
``i_h_tuser``      in    10     tone index
``i_h_tlast``      in    1      last beat of the packet
``i_y_tvalid``     in    1      y stream valid
``o_y_tready``     out   1      y stream ready
``i_y_tdata``      in    128    y beat
``i_y_tuser``      in    22     symbol index [21:10], tone index [9:0]
``i_y_tlast``      in    1      last beat of the packet
``o_llr_tvalid``   out   1      LLR stream valid
``i_llr_tready``   in    1      LLR stream ready
``o_llr_tdata``    out   256    LLR beat, one vector
``o_llr_tkeep``    out   32     bytes that hold LLRs
``o_llr_tuser``    out   32     flags [26:22], symbol [21:10], tone [9:0]
``o_llr_tlast``    out   1      last vector of the packet
``o_irq``          out   1      interrupt, level, active high
================== ===== ====== ===================================================

Stream beats
------------

Every complex value on the streams is 32 bits with the real part in the low
16 bits and the imaginary part in the high 16 bits, both two's complement.

An H packet has two beats per tone. Beat 0 holds columns 0 and 1 and beat 1
columns 2 and 3. Entry (row ``r``, column ``c``) is at bits
``32 * ((c mod 2) * 4 + r)`` upwards. ``i_h_tuser`` carries the tone index on
both beats of a tone.

A y packet has one beat per tone and symbol, all tones of symbol 0 first.
Antenna ``r`` is at bits ``32 r`` upwards. ``i_y_tuser`` carries the tone and
symbol index.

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
26      perr      the y beat was padded or had a wrong index
31:27   -         zero
======= ========= ===============================================

Transfers follow AXI4-Stream: a beat moves when valid and ready are both high.
``o_llr_tvalid`` and the data hold until accepted. After a stall, a high
``i_llr_tready`` releases the waiting beat in the same clock and the next
beat is presented on the next clock.

The two inputs are independent. A source may send the next packet's H while
the current packet's y is still streaming, which lets the next packet's QRD
overlap the current packet's detection. H may run at most one packet ahead of
the y stream's packet. A packet's y beats are held off until its H has been
decomposed, so a source with one thread must send all of a packet's H before
its y.

Framing
-------

Each packet takes its tone and symbol counts from its context, and framing is
by count. The rules are in the specification's framing section. An index
error, an early tlast and a missing tlast each raise a protocol error. The
packet still yields exactly tones x symbols LLR beats.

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
0x004     BUILD              RO     build        [3:0] antennas, [5:4] largest QAM code,
                                                 [12:8] largest K, [16] build J
0x008     CTRL               RW     0            [0] SOFT_RESET, self-clearing
0x00C     STATUS             RO     see below    state
0x010     INT_STATUS         W1C    0            interrupt events
0x014     INT_ENABLE         RW     0            interrupt mask
0x020     CFG_MODE           RW     0x007F0014   [2:0] stream count N, [5:4] K code,
                                                 [8] LLR standard, [22:16] clip level
0x024     CFG_QAM            RW     0x00002222   [1:0], [5:4], [9:8], [13:12]: QAM code
                                                 of streams 0 to 3
0x028     CFG_N0             RW     0            N0, unsigned, 4 fractional bits
0x02C     CFG_SIZE           RW     0x000703FF   [9:0] tones - 1, [27:16] symbols - 1
0x030     CFG_RANK_THRESH    RW     0            [15:0] RANK_THRESH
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
========= ================== ====== ============ ============================================

An access is decoded and read in its setup clock, and a write takes effect
in its access clock. An address that is not a multiple of 4 completes with
``o_pslverr``. RO registers ignore writes. COMMIT reads as zero. K codes are 0 for K=4, 1
for K=8 and 2 for K=16. QAM codes are 0 for QPSK to 3 for 256-QAM. The LLR
standard is 0 for IEEE 802.11 and 1 for 3GPP TS 38.211.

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
3       PROTO_ERR         a protocol error on either input stream
======= ================= ===========================================================

Writing 1 to an INT_STATUS bit clears it. An event in the access clock of the
clearing write leaves the bit set, and an event in its setup clock is cleared
by it. INT_ENABLE has bits 3:0. ``o_irq`` is high while any bit of
``INT_STATUS & INT_ENABLE`` is set.

Counters
~~~~~~~~

Counters are 32 bits and stop at their largest value. Reading a counter
returns its value and clears it (RC). An event in either clock of the read is
kept, so the counter reads 1 afterwards. Writes to a counter are ignored.
Protocol errors count one per faulty beat of each stream, and beats discarded
after a missing tlast count none.

Commit
------

A write to COMMIT copies CFG_MODE, CFG_QAM, CFG_N0, CFG_SIZE and
CFG_RANK_THRESH into one context and pushes it into the context queue of two
entries. The commit is refused, and STATUS.COMMIT_RESULT, INT_STATUS bit 2 and
CNT_REFUSED record it, when

* a field is illegal: N of 0 or above the build's antennas, a K code of 3 or
  above the build's largest K, a QAM code of an active stream above the
  build's largest constellation, or a clip level of 0;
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
bank and pipeline. All ready outputs and ``o_llr_tvalid`` are low while it is
low. APB transfers are not accepted while it is low. The first access after
it rises is served normally.

Writing 1 to CTRL.SOFT_RESET resets the data path for the 4 clocks after the
write's access clock, and then the bit clears itself. Writing it again during
a soft reset starts the 4 clocks again. STATUS.SOFT_RESET is high for those clocks. It empties the
context queue, frees both banks, flushes the pipeline and the output FIFO and
drops ``o_llr_tvalid``. Registers, counters, interrupt state and the settings
shadow are kept. The stream inputs hold their ready low and the output its
valid low while the soft reset is in progress. APB stays live, and a commit
during a soft reset is refused with result 3. Beats of a packet that a soft
reset cuts off are not resumed: the source starts again with a new packet
after a new commit.

Idle
----

STATUS.IDLE is high when both banks are FREE, the context queue is empty, no
vector is in the pipeline or the output FIFO and neither input is inside a
packet.
