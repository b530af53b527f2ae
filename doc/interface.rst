Prehnite-FEC interface specification
====================================

Prehnite-FEC encodes and decodes a time-varying (M,3,6) LDPC convolutional
code on LANES lockstep lanes. Every lane carries the same code, so one step
is one information bit and one code bit per lane. The encoder takes one
information step per cycle and the decoder returns one decoded step per
cycle, with a decode latency that is a build constant.

This document is the reference for the RTL, the reference model and the
tests. Where the RTL and this document disagree, this document decides.

Build parameters
----------------

One configuration struct (``pfc_cfg_t`` in ``pfc_pkg``) sets the build.

==================  =======  ======  ==========================================
Field               Default  Layout  Meaning
==================  =======  ======  ==========================================
``lanes``           32       4       lockstep lanes (1 to 32)
``num_proc``        12       2       decoder processors (1 to 12)
``m_max``           128      32      largest code memory, a power of two
``t_max``           64       16      largest period, min(64, m_max/2)
``n_pre_banks``     12       12      pre-store banks per processor
``enc_desc_depth``  8        8       encoder descriptor queue entries
``dec_desc_depth``  8        8       decoder descriptor queue entries
``cmpl_depth``      16       16      completion entries per path
``llr_buf_depth``   16       16      LLR input buffer, in beats
``out_fifo_depth``  64       64      decoded output FIFO, in steps
==================  =======  ======  ==========================================

We write L for ``lanes``, and a half is L bits (or L LLRs) of a packed beat.

The code
--------

Parity check
~~~~~~~~~~~~

At step t with phase phi, every lane has an information bit u(t) and a code
bit v(t), and one parity check closes over GF(2)::

    v(t) + v(t-M) + v(t-a(phi)) + u(t-b1(phi)) + u(t-b2(phi)) + u(t-b3(phi)) = 0

M is the code memory (4 <= M <= m_max) and T the period (2 <= T <= t_max).
The backward delays a, b1, b2 and b3 lie in 1..M-1 and the three b delays
of a phase are distinct. The phase is chain-relative: it is 0 at the first
step of a chain and advances by one per step modulo T, tail steps included.
The period count n is the number of completed periods since the chain's
first step, so t = nT + phi counted from the chain start. Bits before the
chain start are known zeros.

Edges and forward offsets
~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the four delayed terms must be a permutation of the phases: for each
term d, the map phi -> (phi - d(phi)) mod T is one-to-one. Every bit then
takes part in exactly three checks, one per edge:

=====  ============  ======================================================
Edge   Bit           Check that reaches it
=====  ============  ======================================================
D0     v(t)          check t (its own)
DM     v(t)          check t+M
DA     v(t)          check t+fa, where a(phase of t+fa) = fa
U1     u(t)          check t+fb1, where b1(phase of t+fb1) = fb1
U2     u(t)          check t+fb2, where b2(phase of t+fb2) = fb2
U3     u(t)          check t+fb3, where b3(phase of t+fb3) = fb3
=====  ============  ======================================================

The forward offsets fa, fb1, fb2 and fb3 are tabulated per phase of the bit.
A code must have no forward offset that is a multiple of T, because the
pre store cannot place such an edge. Tables that break this rule or the
permutation rule are invalid and are never written by conforming software.

Encoder
~~~~~~~

The encoder keeps, per lane, m_max partial-parity bits f[0..m_max-1]. Before
step t, f[k] is the parity that bits before t contribute to check t+k.
Every step::

    v(t)  = f[0]
    f'[k] = f[k+1]                  for k < m_max-1, f'[m_max-1] = 0
    f'[fb_i(phi)-1] ^= u(t)          for i = 1, 2, 3
    f'[fa(phi)-1]   ^= v(t)
    f'[M-1]         ^= v(t)

f is cleared at the first step of every chain.

Termination
~~~~~~~~~~~

A terminated frame is followed by tau(phi_e) tail steps, where phi_e is the
phase of the first tail step. A tail is never shorter than M, and the
generated codes need M to M+13 steps. In a tail step at phase phi the information
bit is u(t) = parity(f AND TMASK(phi)) over the f present before the step,
and the code bit is v(t) = f[0] as usual. After the last tail step f must be
zero in every lane. A nonzero state sets ``term_fail`` in the frame's
completion record and counts; the next chain clears f in any case.

A TAIL entry may be longer than the steps that zero the state, as long as
it fits the 9-bit field. Once f is zero, every further tail step has u = 0
and v = 0, so the extra steps are all-zero steps that the encoder sends
like any tail step. They belong to the frame, so the decoder runs their
checks. These include the checks that would otherwise fall past the frame
end, such as the DM checks of the last M steps, so the bits near the end of
the frame get all three of their checks. Without them residual errors
gather in the last steps of a frame and the error rate of long terminated
frames flattens. The decoder's schedule and latency are the same for every
tail length. The cost is rate, because a frame of n information steps
occupies n + tau + E steps when E steps are added.

A host picks the tail length per slot when it loads the tables:

- The shortest tail, as the table generator makes it, gives the highest
  rate. Residual errors then gather in the last M steps of every
  terminated frame, and they set the error floor of long frames.
- An extension of E = M steps runs every check of the frame's bits and
  removes most of the frame-end errors. It is the setting for terminated
  frames many times longer than M, where its rate cost, M/(n + tau + M),
  is small against the gain.
- E = M/2 removes a large part of the frame-end errors at half the cost.
  With frames of 16 M steps it reaches the same error rate as E = M once
  the rate cost is charged to Eb/N0. The cost weighs more in shorter
  frames, so E = M/2 is the better choice there.

The table generator adds E steps to every entry with ``--tail-extension
E``. Continuous frames have no tail and are not affected.

Puncturing
~~~~~~~~~~

Each slot has one 4-bit pattern per rate. The pattern period p is 1, 2, 3
and 4 for rates 1/2, 2/3, 3/4 and 4/5. The pattern index of a step is its
step number within its frame (tail steps included, 0 at the frame's first
step) modulo p. Bit k of the pattern set means that v is sent at pattern
index k. The information half is always sent, so a step is one half (v
punctured) or two halves (u then v).

Code slots
----------

There are two slots. Each holds one complete code, written word by word
through the table window and made usable by a commit. Word addresses are
32-bit word indices inside the slot, and phi runs over 0..t_max-1.

=======================  ==========  =======================================
Word index               Name        Fields
=======================  ==========  =======================================
0x000                    PARAM       [7:0] M, [14:8] T
0x001                    PUNCT       [3:0] rate 1/2, [7:4] rate 2/3,
                                     [11:8] rate 3/4, [15:12] rate 4/5
0x100 + 4 phi            DELAY       [7:0] a, [15:8] b1, [23:16] b2,
                                     [31:24] b3
0x101 + 4 phi            FWD         [7:0] fa, [15:8] fb1, [23:16] fb2,
                                     [31:24] fb3 (of a bit at phase phi)
0x102 + 4 phi            TAIL        [8:0] tau(phi)
0x400 + 4 phi + w        TMASK       bit j is mask bit 32w+j, w < m_max/32
                                     (one word when m_max is 16)
0x800 + 8 phi + k        BANKMAP     access k of a step at phase phi:
                                     [3:0] bank, [11:4] base,
                                     [14:12] log2 W, [22:16] q
=======================  ==========  =======================================

A word reads back as it was written, with the bits above the stored width
of each field at zero. M keeps log2(m_max) + 1 bits, T log2(t_max) + 1, each
DELAY and FWD term log2(m_max), TAIL 9 and each TMASK word min(m_max, 32).
PUNCT and BANKMAP keep every listed bit. Word 0x103 + 4 phi and every index
not listed is reserved, and a write to it is refused with SLVERR.

``rst_n`` leaves every table word undefined, so after ``rst_n`` the host
writes a slot's words again before it commits the slot.

Pre-store bank map
~~~~~~~~~~~~~~~~~~

The decoder's pre store holds variable-to-check messages of edges DA, U1,
U2 and U3 from the bit's entry until its check runs. A step at phase phi
makes eight pre-store accesses, listed in BANKMAP order: k = 0 to 3 write
the entering bit's DA, U1, U2 and U3 messages, and k = 4 to 7 read the DA,
U1, U2 and U3 messages that check t needs. An access at period count n goes
to word ``base + ((n - q) mod W)`` of bank ``bank``. Each bank holds m_max
words, and a word index is taken modulo m_max. A write uses q = 0 and a read
uses q = floor((phi_bit + f) / T), where f is the edge's forward offset and
phi_bit the bit's phase, so both reach the same word.

Bank numbers are below n_pre_banks (BUILD1), and a table with a higher one
is invalid. The table generator colors the edges so that the eight banks of
every phase are distinct, and places the words so that no two live messages
share a word.

Ports
-----

One clock and one active-low asynchronous reset. All streams are AXI4-Stream
and transfer on TVALID and TREADY high at a rising edge. Cycle c ends at
rising edge c. A transfer at edge c is taken in cycle c, and a value changed
at edge c is seen from cycle c + 1.

=========================  ======  ===========  ================================
Port                       Dir     Width        Notes
=========================  ======  ===========  ================================
``clk``                    in      1            333 MHz in the reference flow
``rst_n``                  in      1            asynchronous assert, synchronous release outside
``s_axil_*``               in/out  32-bit data  AXI4-Lite slave, 16-bit address
``irq``                    out     1            OR of IRQ_STATUS AND IRQ_ENABLE
``s_info_tdata``           in      L            one information step
``s_info_tuser``           in      1            marker
``s_info_tlast``           in      1            last information step of a frame
``s_info_tvalid/tready``   in/out  1            backpressured
``m_coded_tdata``          out     2L           two halves, half 0 in the low bits
``m_coded_tuser``          out     39           packed-stream TUSER
``m_coded_tlast``          out     1            beat holds a frame's last bit
``m_coded_tvalid/tready``  out/in  1            backpressure from the modem
``s_llr_tdata``            in      2L x 6       LLR j in bits [6j+5:6j]
``s_llr_tuser``            in      39           packed-stream TUSER
``s_llr_tlast``            in      1            beat holds a frame's last LLR
``s_llr_tvalid``           in      1            no TREADY; the radio cannot stall
``m_dec_tdata``            out     L            one decoded step
``m_dec_tuser``            out     31           decoded-stream TUSER
``m_dec_tlast``            out     1            last beat of a frame
``m_dec_tvalid/tready``    out/in  1            from the output FIFO
=========================  ======  ===========  ================================

AXI4-Lite signals are ``awaddr[15:0]``, ``awprot``, ``awvalid``,
``awready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``wvalid``, ``wready``,
``bresp``, ``bvalid``, ``bready``, ``araddr[15:0]``, ``arprot``,
``arvalid``, ``arready``, ``rdata[31:0]``, ``rresp``, ``rvalid`` and
``rready``, each with the ``s_axil_`` prefix.

Streams
-------

Information in
~~~~~~~~~~~~~~

One beat is one step: bit l of TDATA is u of lane l. TUSER bit 0 marks the
step as carrying a timing marker. TLAST marks the frame's last information
step.

A beat is taken only for a data step of an open encoder descriptor, and it
is bound to that step in the cycle after its handshake. TREADY is raised in
a cycle only when the step the encoder issues in the next cycle is such a
data step and the path is out of reset. It does not depend on TVALID. TREADY
is therefore low with no open descriptor, during tail steps and the zero
steps of a short frame, and in soft reset. With TVALID and coded TREADY held
high, beats are taken one per cycle, and the only idle cycles are the tail
steps.

TREADY is driven straight from a register, so it is decided one cycle ahead
and sees a stall on coded out one cycle late. A beat can still be taken in
the first cycle in which a stall holds the encoder. Its step is bound in
the next cycle as usual and waits in the step buffer ahead of the encoder.
TREADY is low while that buffer holds steps that the stall kept back, and it
rises again once a beat taken now would leave with the encoder latency.

The data of a frame starts with the first beat after the previous frame's
TLAST (or after a hard reset). If TLAST comes before the descriptor length,
the remaining information steps are filled with zeros without taking beats
and the frame is flagged ``short_frame``. If the descriptor length is reached
without TLAST, the excess beats are taken and dropped up to and including
TLAST, and the frame is flagged ``long_frame``. After an encoder soft reset
that hit a frame in mid-data, the input drops beats up to and including the
next TLAST before the next frame binds.

Packed streams (coded out and LLR in)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A beat is two halves of L bits (coded) or L LLRs (LLR in). Steps are laid
out half by half in order: the information half, then the code half unless
punctured. Frames follow each other with no padding, so a frame can start
in half 1. Only the last beat before the encoder runs out of steps may be
partial, and then only half 0 is valid. A beat is sent as soon as both
halves are filled, and a half-filled beat is flushed in a cycle in which no
next step is ready. This holds during a stall on coded out as well. A half
beat flushed in a stall waits behind the stalled beat, and a step that
arrives later in the stall starts the next beat.

On LLR in, an LLR is 6-bit two's complement, positive meaning that the bit
is more likely 0. The value -32 is saturated to -31.

======  =========  ==========================================================
Bits    Field      Meaning
======  =========  ==========================================================
0       partial    only half 0 is valid
2:1     sof[h]     a frame's first step starts in half h
4:3     eof[h]     a frame's last bit (or LLR) is in half h
6:5     mrk[h]     the step that starts in half h carries a marker
22:7    tag0       tag of the frame that starts in half 0 (zero otherwise)
38:23   tag1       tag of the frame that starts in half 1 (zero otherwise)
======  =========  ==========================================================

TLAST is the OR of eof. The encoder puts the descriptor tag in the TUSER of
the frame's first beat. The link carries it, and on LLR in the tag at a
frame start binds the frame to a decoder descriptor.

Decoded out
~~~~~~~~~~~

One beat is one decoded information step: bit l of TDATA is the decision on
u of lane l. Tail steps are not sent.

======  =========  ==========================================================
Bits    Field      Meaning
======  =========  ==========================================================
0       marker     the step carries a marker
1       sof        first step of a frame
2       err        the frame was closed early (with TLAST)
14:3    wait       extra delay of this beat, in cycles (4095 on a closing beat)
30:15   tag        the frame's tag
======  =========  ==========================================================

The wait field is the sum of the cycles the step's slot lay behind its LLR
arrival and the cycles the beat waited in the output FIFO, beyond its
fall-through time, before it was first offered. TUSER must stay stable while
TVALID waits for TREADY, so the wait field is fixed when the beat is first
offered. On a data beat it saturates at 4094. For every data beat with a
wait below 4094, the delay from the LLR beat to the first offer of the
decoded beat is LAT_DEC_PORT plus wait, exactly, so the time stack can
subtract it. A wait of 4094 gives only a lower bound. Any further delay is
the sink's own stall.

A closing beat (after an output FIFO overflow or a late short-frame end)
has TLAST and err set, TDATA zero, marker and sof clear and a wait of 4095,
which no data beat carries. It carries no decoded step. The last data beat
of a frame closed early also has TLAST and err set, and its wait field is
the data beat's own. A frame cut short by an overrun follows the
short-frame rules of "Binding LLR frames".

The output FIFO counts every beat written and not yet taken at decoded out,
wherever it waits inside the block (FIFO storage or the D_OUT stages). In
cycle c it holds the beats written before c that were not taken before c. A
beat taken in cycle c therefore still counts in c, and the wait of a beat
keeps counting until it is first offered, whichever stage it waits in. A
data step is written only while fewer than
out_fifo_depth - 1 entries are held, because one entry is kept for a
closing beat. When a data step finds no room, it and the rest of its frame
are dropped, and the closing beat is written in the first cycle in which
fewer than out_fifo_depth entries are held. Steps of the next frame are
written as usual once there is room, after the closing beat. A frame that
overflows before any of its beats is written gets no closing beat, only its
record.

Descriptors and completions
---------------------------

Each path has a descriptor queue and an in-order completion queue. A
descriptor gives the length in information steps (1 to 2^24-1), the slot,
the rate, terminated or continuous, and a 16-bit tag.

A push is refused with SLVERR, counted in DESC_REFUSED and flagged in
IRQ_STATUS when any of these holds:

- the descriptor queue is full
- no completion entry can be reserved
- the named slot is not committed
- the previous descriptor accepted on the path since its last reset
  (``rst_n`` or the path's soft reset) was continuous and names the other
  slot
- the length is zero
- the path is in soft reset
- the path is the decoder and the tag is not 1 to 32767 ahead, modulo
  2^16, of the tag of the previous accepted decoder descriptor (a push with
  no accepted decoder descriptor since the last ``rst_n`` or decoder soft
  reset takes any tag)

A frame is fresh when it is the first accepted on its path since reset or
when the previous accepted frame was terminated. A chain is a fresh frame
together with the continuous frames that follow it, and it ends with a
terminated frame. When a fresh decoder descriptor is accepted, DEC_CFG.ACTIVE
and DEC_CFG.OFFSET are sampled into it, and the whole chain uses those
values. Continuous descriptors carry the values of their chain's fresh
descriptor.

Completion records leave in descriptor order. The record holds the tag, the
status word, the step count (tail included) and, for the decoder, the
corrected-bit and unsatisfied-check counts. An aborted record keeps the tag
of its descriptor and has valid, frame_err, aborted and terminated (from its
descriptor) set. Every other field of it is zero. A lost record has valid,
frame_err, lost and terminated (from its descriptor) set and zero counts.

Corrected bits are the decisions that differ from the sign of their
received LLR (a zero LLR counts as bit 0), over every received LLR of the
frame's data and tail steps. Punctured bits are not counted. Unsatisfied
checks are the checks of the frame's own steps (data and tail) evaluated on
the decisions of the chain, with known zeros before the chain start. After
a broken chain (see ``erase``) the syndrome former restarts as at a fresh
start.

=====  ===============  =====================================================
Bit    Status field     Set when
=====  ===============  =====================================================
0      valid            a record is present at the head
1      terminated       the descriptor was terminated
2      frame_err        any of bits 3 to 11
3      short_frame      the input ended before the descriptor length
4      long_frame       the input ran past the descriptor length
5      term_fail        the encoder state was nonzero at tail end
6      aborted          a soft reset of the path ended the frame
7      ofifo_overflow   decoded output was dropped and the frame closed
8      lost             the decoder skipped the descriptor (see binding)
9      overrun          an LLR beat of the frame was dropped
10     underrun         the frame's steps had a gap inside their chain
11     bank_conflict    a pre-store access of the frame was dropped
=====  ===============  =====================================================

Registers
---------

All registers are 32 bits at word-aligned byte addresses. A write with WSTRB
other than 0xF, a write to a read-only register and any access to an
unlisted address return SLVERR and have no effect (reads return zero). A
read of a write-only register returns SLVERR and zero.

Read and write channels are independent, and each takes back-to-back
transfers and executes its accesses in order, at most one per edge. A
channel executes an access at the first rising edge after its address (and,
for a write, its data) has been taken at which fewer than two earlier
responses of the channel wait to be taken, a response taken at that edge
still counting. A write takes effect, and a read takes the value present, at
the edge at which it executes. Its BVALID or RVALID is first asserted at
that edge, or, while an earlier response of the channel waits, at the edge
at which that response is taken.

======  =================  ======  ===========  ================================
Offset  Name               Access  Reset        Fields
======  =================  ======  ===========  ================================
0x000   ID                 RO      0x50464543   ASCII "PFEC"
0x004   VERSION            RO      0x00010000   [31:16] major, [15:0] minor
0x008   BUILD0             RO      build        [7:0] lanes, [15:8] num_proc,
                                                [23:16] m_max, [31:24] t_max
0x00C   BUILD1             RO      build        [7:0] n_pre_banks,
                                                [15:8] enc_desc_depth,
                                                [23:16] dec_desc_depth,
                                                [31:24] cmpl_depth
0x010   CTRL               RW      0            [0] ENC_SRST, [1] DEC_SRST
0x014   DEC_CFG            RW      see fields   [7:0] ACTIVE (reset num_proc),
                                                [12:8] OFFSET (reset 1)
0x020   IRQ_STATUS         RW1C    0            one bit per event below
0x024   IRQ_ENABLE         RW      0            same layout
0x030   LAT_DEC            RO      build        L in cycles
0x034   LAT_DEC_PORT       RO      build        D_RX + L + D_OUT
0x038   LAT_ENC            RO      build        encoder latency in cycles
0x100   counters           RO/WC   0            17 counters, 4 bytes apart
0x200   ENC_DESC_LEN       RW      0            [23:0] length
0x204   ENC_DESC_PUSH      WO      n/a          [0] slot, [2:1] rate,
                                                [3] terminated, [31:16] tag
0x208   ENC_Q_STATUS       RO      0            [7:0] queued descriptors,
                                                [15:8] free completion entries,
                                                [16] head record ready
0x210   ENC_CMPL_W0        RO      0            head record: [11:0] status,
                                                [31:16] tag
0x214   ENC_CMPL_W1        RO      0            head record: steps
0x21C   ENC_CMPL_POP       WO      n/a          any value pops the head
0x220   DEC_DESC_LEN       RW      0            [23:0] length
0x224   DEC_DESC_PUSH      WO      n/a          as ENC_DESC_PUSH
0x228   DEC_Q_STATUS       RO      0            as ENC_Q_STATUS
0x230   DEC_CMPL_W0        RO      0            head record: [11:0] status,
                                                [31:16] tag
0x234   DEC_CMPL_W1        RO      0            head record: steps
0x238   DEC_CMPL_W2        RO      0            head record: corrected bits
0x23C   DEC_CMPL_W3        RO      0            head record: unsatisfied checks
0x240   DEC_CMPL_POP       WO      n/a          any value pops the head
0x300   TBL_ADDR           RW      0            [15:0] word index, [16] slot
0x304   TBL_DATA           RW      n/a          table word at TBL_ADDR
0x308   TBL_COMMIT         WO      n/a          [0] slot
0x30C   TBL_STATUS         RO      0            [1:0] valid, [3:2] locked,
                                                [15:8] generation 0,
                                                [23:16] generation 1
======  =================  ======  ===========  ================================

A write to DEC_CFG with ACTIVE of 0 or above num_proc, or OFFSET above 31,
returns SLVERR and has no effect (bits above 12 are ignored, so only ACTIVE
can be out of range).

The queued-descriptor count of ENC_Q_STATUS and DEC_Q_STATUS counts
accepted descriptors whose frame has not started. An encoder descriptor
leaves the count two cycles after the handshake of its frame's first
information beat, and a decoder descriptor in cycle s + 4 of its take in
slot s. Descriptors that a soft reset flushes still count in the first cycle
in which the reset bit reads 1, and not from the next. A frame in flight
holds its completion entry but no queue entry, and the queue is full when
the count equals its depth. The free-entries field reads cmpl_depth after
reset.

ENC_CMPL_W0, ENC_CMPL_W1 and the other record words read zero when no
record is ready, and a pop with no ready record returns SLVERR.

A write or a read of TBL_DATA increments the word index of TBL_ADDR
afterwards, including on SLVERR, except after a write with WSTRB other than
0xF, which has no effect at all. A TBL_DATA read and write that execute at
one edge both use the old index, which then advances by two, and a TBL_ADDR
write at that edge wins over any increment. A read of a reserved table
index returns zero with OKAY, and a write to one is refused and counted like
a write to a locked slot.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

=====  =================  ===============  ==================================
Bit    Event              Counter index    Counts
=====  =================  ===============  ==================================
0      ENC_DONE           0 ENC_FRAMES     encoder records completed
1      DEC_DONE           1 DEC_FRAMES     decoder records completed
2      DESC_REFUSED       2                refused pushes, both paths
3      SLOT_LOCKED        3                refused table writes and commits
4      OVERRUN            4                dropped LLR beats (buffer full)
5      NO_DESC            5                LLR beats dropped for want of a
                                           descriptor
6      UNDERRUN           6                gaps inside a chain
7      BANK_CONFLICT      7                steps with a dropped pre-store
                                           access
8      TERM_FAIL          8                frames with nonzero tail-end state
9      OFIFO_OVF          9                frames closed by output overflow
10     ENC_SHORT          10               short encoder frames
11     ENC_LONG           11               long encoder frames
12     DEC_SHORT          12               short decoder frames
13     DEC_LONG           13               long decoder frames
14     DEC_LOST           14               skipped decoder descriptors
n/a    n/a                15 CORRECTED     corrected bits, all frames
n/a    n/a                16 UNSAT         unsatisfied checks, all frames
=====  =================  ===============  ==================================

Counter i is at 0x100 + 4i. Counters wrap at 2^32. A write of any value
clears a counter.

An event counts in the cycle in which the block finds it, whatever happens
to its frame later. DEC_SHORT and DEC_LONG count when the step or close
notice that ends the frame enters the decoder head, and UNDERRUN when the
step after the gap enters it. OFIFO_OVF counts one cycle after the frame's
first dropped step reaches the output FIFO write, because the event leaves
the output unit from a register. It counts even when a soft reset starts
in the cycle of that write. A frame that a soft reset aborts afterwards
keeps these counts, although its record shows only ``aborted``. An event
whose step a soft reset flushes before that cycle is not counted. A step or
close notice that enters the decoder head in the first cycle in which
DEC_SRST reads 1 still counts its UNDERRUN, DEC_SHORT and DEC_LONG.
ENC_SHORT, ENC_LONG and TERM_FAIL count in a cycle that is free from the
information beat that reveals them (the frame's last information beat for
TERM_FAIL) to the frame's last coded beat, so an encoder soft reset in that
interval may leave them uncounted.

The ``irq`` pin is registered. In each cycle it shows the OR of
IRQ_STATUS AND IRQ_ENABLE of the cycle before.

An event of cycle c is in its counter and IRQ_STATUS bit from cycle c + 1,
so the first read that returns it is one that executes at edge c + 1.
DEC_LOST counts in the cycle in which the lost record completes. CORRECTED
and UNSAT add a decoder record's counts in the cycle in which it completes,
and aborted and lost records add nothing. ENC_FRAMES and DEC_FRAMES, with
ENC_DONE and DEC_DONE, count one record per cycle in completion order. Each
record counts in the first cycle after its completion that no earlier record
of its path has taken, so the records that a soft reset aborts together
count in consecutive cycles.

NO_DESC and OVERRUN count an LLR beat once, in the cycle in which the input
discards it. The slot rule places the discard of a dropped beat in the cycle
in which the beat is taken, when it is dropped on arrival, and otherwise in
the first cycle in which "Step slots" no longer has the buffer hold it (for
a frame with no descriptor, no earlier than the slot after its frame
start's last comparison). A beat that also holds LLRs of a kept frame is
placed, for NO_DESC, where the rule would discard its dropped half if that
half were a beat of its own. The input can reach a discard up to W cycles after the cycle that the rule
gives, and never before it. The window W is 24 cycles at every build.

A decoder soft reset flushes every beat that the input holds or has in
flight, and a flushed beat counts nowhere. When DEC_SRST first reads 1 in
cycle r, a beat whose discard the rule places in cycles r - W to r - 1
therefore counts once or not at all, and every beat whose discard it places
before r - W counts exactly once. Binding, slots, waits and UNDERRUN do not
depend on W.

Requests that meet
~~~~~~~~~~~~~~~~~~

A register access meets other requests at the edge at which it executes.

================================================  ===========================
Case                                              Outcome
================================================  ===========================
AXI read and write of one register at one edge    the read returns the value
                                                  before the write
counter read while it counts                      the value before the
                                                  increment of that cycle
counter clear and increment in one cycle          the counter becomes 1
IRQ_STATUS clear and a new event in one cycle     the bit stays set
completion pop and a record completing            the pop takes the head, the
                                                  new record waits behind it
table write or commit to a locked slot            SLVERR, no effect, counted
                                                  and flagged SLOT_LOCKED
descriptor push and slot write                    cannot meet: both are AXI
                                                  writes and are serialized
decoder descriptor push and an LLR frame start    the descriptor takes part
                                                  in the comparisons of slot
                                                  e + 3 and later, with e
                                                  the edge at which the push
                                                  executes
BIST_STATUS snapshot and BIST_CLEAR at one edge   the snapshot holds the
                                                  statistics before the clear
================================================  ===========================

Slot use and commit
~~~~~~~~~~~~~~~~~~~

A slot is locked while any queued or in-flight frame of either path names
it, or while an open chain on either path uses it. A chain stays open from
its fresh frame until its terminated frame completes. A write of a table
word to an unlocked slot clears its valid bit, so that descriptors naming it
are refused until the next commit. A commit of an unlocked slot sets valid
and increments its 8-bit generation. Tables in use never change, so a
switch between slots is step-exact and needs no host action.

Decoder
-------

Binding LLR frames
~~~~~~~~~~~~~~~~~~

The decoder input finds frames by ``sof`` and the tag in TUSER, not by
counting. At a frame start with tag X the input compares X with the tag of
the oldest open decoder descriptor, Y:

- X = Y: the frame binds to the descriptor.
- (X - Y) mod 2^16 in 1..32767: Y's frame was lost. The descriptor
  completes with ``lost`` and no output, DEC_LOST counts, and the next
  descriptor is compared with X. The LLR buffer holds the beats meanwhile,
  and "Step slots" gives the slots in which these actions take place.
- otherwise, or no open descriptor: the frame has no descriptor. Its beats
  are dropped up to the next frame start and NO_DESC counts them.

A descriptor whose push executes at edge e is open for the comparisons
of slot e + 3 and later. The comparison of slot j is the one that runs in
slot j and acts in slot j + 1 ("Step slots" pins these slots). A comparison
of an earlier slot does not see the descriptor.

A bound frame is expected to hold its information steps plus tau tail steps
when terminated. If ``eof`` or a new ``sof`` comes first, the frame ends at
its last complete step and is flagged ``short_frame``. When the beat that
reveals the end (or the dropped beat) is taken no later than the slot of
that last step, the frame's last decoded information step carries TLAST and
err. Otherwise the end reaches the decoder as a close notice after the step
has passed: it rides on the next frame's first step when the slot rule
gives that step the close's slot. The output then gives the frame's last data beat TLAST
and err if that beat has not yet been written, which holds exactly when its
slot is the one just before the carrying step's slot. In every other case a
closing beat is written, but only if the frame has beats without TLAST. A
closing beat for a riding close is written in the cycle before the carrying
step's write and does not delay it. No fill steps are issued.

A short end inside the tail (on a received tail step) sets no err on decoded
beats, only ``short_frame`` in the record. A terminated frame that ends at
its last information step is closed early like any other short frame. A
short frame with no information step produces no output beat.

A frame is ``long_frame`` when the half that completes its expected length
has no ``eof``, and the rest is dropped up to the next ``eof`` or frame
start. After a reset or a dropped beat the input drops data up to the next
frame start. LLR beats outside any frame, between an ``eof`` and the next
frame start, are discarded and count nowhere. A beat that carries at least
one LLR dropped for want of a descriptor counts once in NO_DESC.

Phase and period always advance by the descriptor's full length (tail
included), so a chain keeps the encoder's phase across a short or lost
frame. The steps that never arrived break the chain, though: the next
received step restarts the steps-since-start count as if the chain were
fresh, and its masked edges count as erasures (input 0) instead of known
zeros (+127). The context flag ``erase`` marks these steps until the count
saturates. A fresh chain never has ``erase`` set.

Step slots
~~~~~~~~~~

Every received step has a slot, and it enters the decoder head in cycle
s(k) + D_RX - P, where P = 1 is the packing allowance. Steps are counted in
order over all frames. Let a(k) be the cycle in which the beat holding the
last LLR of step k is taken. The place of the step in the stream is
p(k) = a(k) - 1 when that LLR is in half 0 of its beat, and p(k) = a(k)
when it is in half 1.

A run starts at every step whose steps-since-start count is 0, which is the
first step of a chain and the first received step after a break (see
``erase``). The nominal slot n(k) and the slot s(k) of step k are::

    n(k) = max(p(k) + P, n(k-1) + 1)    if step k starts a run
    n(k) = n(k-1) + 1                   otherwise
    s(k) = max(a(k), n(k), s(k-1) + 1)

Here n(k-1) is the nominal slot of the previous step, and s(k-1) is the
latest slot given before step k, which can also belong to a frame with no
complete step or to a close notice (see below). Before the first step after
a reset there is no previous slot and the terms with k-1 drop out.

Packing shifts the beat that completes a step by up to one cycle against
the step's place in the stream. A beat is sent when its half 1 is filled,
or one cycle after its half 0 when it is flushed as a partial beat, so a
step that ends in half 0 was placed one cycle before its beat. A stream
packed at line rate, with or without idle cycles between chains, therefore
gets s(k) = n(k) = p(k) + P for every step unless a lost-descriptor
comparison below holds a first step back. It has no gap and no wait,
and a continuously packed stream has no idle slot across chain boundaries.

Steps of one run whose slots are not consecutive leave a gap, which
UNDERRUN counts once per gap. Underrun counts a gap only between
consecutive received steps of one run, not across a lost, short or broken
part of a chain. A gap is counted when the step after it enters the head,
so a soft reset that flushes that step first leaves it uncounted.

The wait field of the step starts at s(k) - n(k). Decoded out measures the
delay of step k from cycle n(k) - P, which is its place p(k) in a stream
packed at line rate, so a step with no wait enters the head D_RX cycles
after that cycle.

In cycle c the LLR buffer holds every beat taken before c, starting from
the first beat that holds an LLR of an incomplete step or of a step whose
slot is c or later, or the frame start of a frame whose last comparison
acts in slot c or later. After a dropped beat, beats without a frame start are
discarded, never held and never counted as OVERRUN. Any other beat that
arrives while the buffer holds llr_buf_depth beats is dropped and counted as
OVERRUN.

The head interface shows the oldest open descriptor and the one behind it.
Frame starts are compared with them in the order in which they are taken,
and the comparisons of one frame start run in consecutive slots, one per
slot, whatever the buffer holds ahead of the frame start. A comparison that
runs in slot i acts in slot i + 1. Let frame start F be taken in cycle c,
and let t be the slot of the last take (a bind or a lost completion) made
for an earlier frame start, with no t after a reset. F's first comparison
runs in slot max(c - 1, t). A comparison that finds the head lost completes
that descriptor in the next slot, and F's next comparison runs in that slot
against the next descriptor. The comparison that finds a match or no
descriptor is F's last. A take in slot s reaches the descriptor queue in
cycle s + 3, and a lost record completes in cycle s + 3. A decoder soft
reset whose first cycle is s + 3 or earlier cancels the take, and the
descriptor is aborted with the others. DEC_LOST does not count a cancelled
take. This adds four rules to the slot
rule:

- A frame is bound in the slot of its first step, which comes after its
  last comparison. Lost descriptors can therefore hold the frame's first
  step back, and the wait field carries it.
- At most one descriptor is taken (bound or completed as lost) in a slot,
  and takes can follow each other in consecutive slots. A frame start that
  has no descriptor takes none, and its beats are dropped without waiting
  for a slot of their own.
- A frame with no complete step takes a slot of its own, as if it were a
  step completed by the beat that ends it, in slot max(c, s(k-1) + 1) with
  c the cycle of that beat, or later when a lost-descriptor comparison
  holds that slot, because the frame is bound in that slot. It is not a
  step, so it gets no allowance and leaves n unchanged.
- A close notice that no step carries takes a slot of its own, in slot
  max(c, s(k-1) + 1) with c the cycle of the beat that reveals the end.

Messages and schedule
~~~~~~~~~~~~~~~~~~~~~

Channel LLRs widen to 8-bit messages by sign extension, and a punctured v
gets LLR 0. Messages are 8-bit two's complement saturated to -127..127.
The head sets all three variable-to-check messages of a bit to its channel
LLR. Every active processor then runs one iteration:

- Each check s of the chain takes the six variable-to-check messages of its
  bits from the processor input. An edge to a bit before the chain start
  (backward delay greater than the steps-since-start count of s) is masked,
  and its input counts as +127, or as 0 when ``erase`` is set.
- With offset o, the check-to-variable message on edge i is the product of
  the signs of the other five inputs (0 counts as positive) times
  max(min of the other five magnitudes - o, 0).
- A check-to-variable message reaches bit t only when the check ran, the
  edge is not masked, the check is in the bit's chain, and
  s(check) - s(t) <= m_max. Otherwise it counts as 0.
- Bit t leaves with outgoing message sat(lambda + c_j + c_k) on each edge i,
  where c_j and c_k are the messages of its other two edges, and with the
  hard decision ``lambda + c1 + c2 + c3 < 0`` (full precision).

Checks beyond the last step of a terminated frame are not run. A processor
beyond the chain's active count forwards the decisions of the last active
processor with the same delay. Its outgoing messages are never used, because
every later processor is inactive for that step too. The decisions of the
last active processor are output.

A pre-store bank conflict is resolved in BANKMAP order: access k is dropped
when an access j < k of the same step names the same bank. A dropped write
leaves its word unwritten, and the check that later reads that word takes
whatever it holds (a message of an earlier bit in this or another code, or
the power-up contents, where -128 counts as -127). Its results are delivered
under the usual rules, so the decisions of the bits that depend on it are
not defined. A dropped read makes its input 0 and its result undelivered,
unless the edge is masked, in which case the mask rule applies. Every step
with a dropped access is counted and flagged.

Latency
~~~~~~~

The decoder latency runs from the cycle a step enters the head to the cycle
it is written into the output FIFO::

    L = L_HEAD + num_proc * (m_max + P_PROC) + L_TAIL

===========  ======  ====================================================
Constant     Value   Meaning
===========  ======  ====================================================
D_RX         7       LLR beat n(k) - P to head entry, for a step with no wait
L_HEAD       4       head entry to processor 0 input
P_PROC       6       processor delay beyond m_max
L_TAIL       4       last processor output to FIFO write
D_OUT        3       FIFO write to decoded-out beat with the sink ready
LAT_ENC      5       encoder latency
===========  ======  ====================================================

At the defaults L = 4 + 12 x 134 + 4 = 1616 cycles, and the port-to-port
figure LAT_DEC_PORT = D_RX + L + D_OUT is 1626 cycles. L and every marker's
delay are the same for every code, rate, SNR, active count and frame mix.

The encoder latency is measured per coded beat: a beat whose last half
comes from an information step leaves LAT_ENC cycles after that step's
handshake when coded TREADY has been high since the cycle before that
handshake. The cycle before counts because info TREADY is registered and
cannot yet refuse a beat in the cycle after a stall. A partial beat is
flushed one cycle later than a full one, because the packer must first see
that no next step is ready, so it leaves LAT_ENC + 1 cycles after the
handshake of the step whose half it holds. An encoder record completes in
the cycle after the beat holding its frame's last bit is taken (one cycle
later for the second of two frames ending in one beat). An encoder soft
reset keeps a record that completes in the cycle in which ENC_SRST first
reads 1 or earlier, and aborts every other reserved record, even if its
last beat was taken. When a beat taken at edge b ends two frames and
ENC_SRST first reads 1 in cycle b + 1, the first frame completes and the
second is aborted. A decoder record completes in the cycle after the output
FIFO write stage takes its frame's last step, whether the step is written
or dropped. The end of a frame that none of its own steps carries comes as
a close notice, either in a slot of its own or carried by the next frame's
first step. A notice in a slot of its own, which is also how a frame with
no complete step ends, completes the record in the cycle in which a step of
that slot would complete it. A notice carried by a step of slot e completes
it in the cycle in which a step of slot e - 1 would. The record never waits
for a closing beat, which the write stage writes no later than the step or
notice that ends the frame. Every aborted record of a path completes in the
cycle in which the path's soft-reset bit first reads 1. A record that
completes in cycle c is complete in every view from cycle c + 1. If every
earlier record of its path has been popped, its ready bit and record words
show it and a pop takes it from that cycle on, and a table slot that it
names is no longer held by it. A decoder soft reset aborts every record
whose last step has not been written when DEC_SRST first reads 1, because
no FIFO write takes place while DEC_SRST is 1. A record whose last step was
written in the cycle before completes as usual, in the first cycle of the
reset.

Errors
------

=====================  ==============  =======================================
Case                   Counter         Effect
=====================  ==============  =======================================
LLR buffer full        OVERRUN         beat dropped, frame ends short,
                                       input drops to the next frame start
LLRs with no           NO_DESC         beats dropped to the next frame start
descriptor
gap inside a chain     UNDERRUN        decoded with the slot rule
short input frame      ENC_SHORT,      encoder fills, decoder ends early
                       DEC_SHORT
long input frame       ENC_LONG,       excess dropped
                       DEC_LONG
refused descriptor     DESC_REFUSED    SLVERR
locked slot write      SLOT_LOCKED     SLVERR, tables unchanged
bank conflict          BANK_CONFLICT   the higher-numbered access is dropped
tail-end state         TERM_FAIL       flagged, next chain clears the state
output FIFO full       OFIFO_OVF       rest of frame dropped, closing beat
=====================  ==============  =======================================

None of these can hang the block or change a later frame.

Resets
------

=================  ==========================================================
Reset              Effect
=================  ==========================================================
``rst_n``          everything returns to its reset value, slots invalid,
                   table words undefined
CTRL.ENC_SRST      encoder queue flushed, frames in flight aborted, info
                   TREADY and coded TVALID low while set
CTRL.DEC_SRST      decoder queue, LLR buffer, pipeline control and output
                   FIFO flushed, frames in flight aborted, LLR beats ignored
                   while set, decoded TVALID low from the cycle after the bit
                   first reads 1 (the beat on offer in that cycle can still
                   transfer)
=================  ==========================================================

A soft reset is held while its bit is 1. Registers, counters, interrupt
state, slots and both completion queues survive soft resets. Every
completion entry of the reset path that was reserved but not complete
becomes complete with ``aborted``, in order. A decoded frame cut by a
reset gets no TLAST. After any reset the next frame on the path starts
fresh, and every port accepts a transfer in the first cycle after the
reset ends.

Test path
---------

The test path (pfc_bist) sits at the four stream ports. It contains a PRBS
source that replaces information in, a PRBS checker on decoded out, a CRC-32
signature on each of the four streams, a Gaussian noise generator and a
loopback from coded out to LLR in. Each part has its own enable in
BIST_CTRL, and with every enable clear the block is invisible at the ports.
The test path never changes L, LAT_ENC or the latency of a marker.

Observation points
~~~~~~~~~~~~~~~~~~

The testbench can probe these nets of ``pfc_top`` by name. Each of the
three streams has ``_tvalid``, ``_tdata``, ``_tuser`` and ``_tlast``, with
the widths of the matching port.

=====================  ========================================================
Net                    Stream
=====================  ========================================================
``tx_info_*``          information steps the encoder path takes, after the
                       PRBS source mux, with ``tx_info_tready``
``tx_coded_*``         pfc_rmtx output before the split between coded out and
                       the loopback, with ``tx_coded_tready``
``rx_llr_*``           LLR beats pfc_rmrx takes, after the loopback mux
                       (no ready)
``code_step*``         unpunctured encoder steps into pfc_rmtx:
                       ``code_step_valid``, ``code_step_ready`` and
                       ``code_step`` (``code_step_t`` with ``u``, ``v`` and
                       the step context, whose ``fresh``, ``first``, ``last``
                       and ``tail`` flags mark chains, frames and tails)
``u_bist.noise``       noise samples of the current cycle, 2L x 16 bits, with
                       ``u_bist.noise_valid``
=====================  ========================================================

Registers
~~~~~~~~~

======  ===================  ======  ===========  ================================
Offset  Name                 Access  Reset        Fields
======  ===================  ======  ===========  ================================
0x400   BIST_CTRL            RW      0x00000300   [0] PRBS_EN, [1] CHK_EN,
                                                  [2] CRC_EN, [3] LB_EN,
                                                  [4] NOISE_EN, [9:8] PRBS_SEL
0x404   BIST_PRBS_SEED       RW      0x00000001   [30:0] SEED
0x408   BIST_MARKER          RW      0x00000000   [15:0] PERIOD
0x40C   BIST_GNG_SEED        RW      0x00000001   [31:0] SEED
0x410   BIST_LB_K            RW      0x00000040   [7:0] K
0x414   BIST_LB_KSIGMA       RW      0x00000000   [15:0] KSIGMA
0x418   BIST_CLEAR           WO      n/a          any value clears the statistics
0x41C   BIST_STATUS          RO      0            [0] CHK_IN_FRAME,
                                                  [1] NOISE_VALID
0x420   BIST_CHK_BITS_LO     RO      0            [31:0] COUNT
0x424   BIST_CHK_BITS_HI     RO      0            [15:0] COUNT
0x428   BIST_CHK_ERRS_LO     RO      0            [31:0] COUNT
0x42C   BIST_CHK_ERRS_HI     RO      0            [15:0] COUNT
0x430   BIST_CHK_FRAMES_LO   RO      0            [31:0] COUNT
0x434   BIST_CHK_FRAMES_HI   RO      0            [15:0] COUNT
0x438   BIST_LB_IGNORED      RO      0            [31:0] COUNT
0x440   BIST_CRC_INFO        RO      0            [31:0] CRC
0x444   BIST_CRC_CODED       RO      0            [31:0] CRC
0x448   BIST_CRC_LLR         RO      0            [31:0] CRC
0x44C   BIST_CRC_DEC         RO      0            [31:0] CRC
======  ===================  ======  ===========  ================================

Field meanings:

- PRBS_EN: the PRBS source drives the encoder path instead of information in.
- CHK_EN: the checker compares decoded out against the PRBS.
- CRC_EN: the four signatures take beats.
- LB_EN: coded beats loop back into the decoder path instead of LLR in.
- NOISE_EN: the noise generator runs and its samples are added in the
  loopback. With NOISE_EN clear the loopback adds zero noise.
- PRBS_SEL: 0 PRBS-7, 1 PRBS-15, 2 PRBS-23, 3 PRBS-31, for the source and
  the checker alike.
- PERIOD: the source marks every PERIOD-th information step, 0 for none.
- K: unsigned, 4 integer and 4 fraction bits, in LLR units (0x40 is 4.0).
- KSIGMA: unsigned, 8 integer and 8 fraction bits, the noise standard
  deviation in LLR units (K times sigma), given to the noise generator as
  its scale.

Bits not listed read as zero and are ignored on write.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

The six configuration registers (BIST_CTRL to BIST_LB_KSIGMA) can be
written only while CTRL.ENC_SRST and CTRL.DEC_SRST are both 1. A write at
any other time returns SLVERR and has no effect. A mode therefore never
changes while a frame is open on either path, and every frame runs under
one configuration from its first step to its last. BIST_CLEAR and reads are
allowed at any time.

Every accepted write to BIST_CTRL or BIST_GNG_SEED restarts the noise
generator from BIST_GNG_SEED (the generator's own seed load). The seed is
loaded at the edge after the one at which the write takes effect.

What each mode does at the ports:

=========  ====================================================================
Mode       Ports
=========  ====================================================================
PRBS_EN    ``s_info_tready`` is held low and information in is ignored.
           ``tx_info_*`` comes from the PRBS source.
LB_EN      ``m_coded_tvalid``, ``m_coded_tdata``, ``m_coded_tuser`` and
           ``m_coded_tlast`` are held at zero and ``m_coded_tready`` is
           ignored. ``tx_coded_tready`` is 1. LLR in is ignored, and every
           cycle with ``s_llr_tvalid`` high counts in BIST_LB_IGNORED.
           ``rx_llr_*`` comes from the loopback.
CHK_EN     no effect at the ports
CRC_EN     no effect at the ports
NOISE_EN   no effect at the ports
=========  ====================================================================

PRBS sequences
~~~~~~~~~~~~~~

The source and the checker use one of four ITU-T O.150 sequences. For the
polynomial x^n + x^m + 1 the bit sequence b(0), b(1), ... is::

    b(k) = S[k]                      for 0 <= k < n
    b(k) = b(k-n) XOR b(k-m)         for k >= n

=========  ==  ==  ==============================
PRBS_SEL   n   m   Polynomial
=========  ==  ==  ==============================
0          7   6   x^7 + x^6 + 1 (PRBS-7)
1          15  14  x^15 + x^14 + 1 (PRBS-15)
2          23  18  x^23 + x^18 + 1 (PRBS-23)
3          31  28  x^31 + x^28 + 1 (PRBS-31)
=========  ==  ==  ==============================

Every frame restarts the sequence. Its start state S (n bits) comes from
SEED and the frame's 16-bit tag::

    x = SEED XOR (tag[14:0] << 16) XOR tag        (31 bits)
    S = x[n-1:0], or 1 when x[n-1:0] is zero

so S is never zero. Information step i of the frame (i = 0 at its first
step, tail steps not counted) carries b(i*L + l) on lane l. A step
therefore takes the next L bits of the sequence, lane 0 first.

PRBS source
~~~~~~~~~~~

With PRBS_EN set the source offers a beat on ``tx_info_*`` whenever the
encoder path has an open frame that needs an information step. The beat
carries the next step of the open frame's sequence, seeded from the tag of
the encoder descriptor. TLAST is set on the frame's last information step
(at the descriptor length), so a PRBS frame is never short or long. TUSER
(the marker) is set on step i when PERIOD is not zero and i mod PERIOD is 0.
The source advances only on a handshake, so coded-out backpressure and tail
steps do not skip bits.

After an encoder soft reset that cut a frame in mid-data, the input is
dropping beats up to the next TLAST (see "Information in"). The source then
offers one beat with TDATA zero, TUSER zero and TLAST set, which the input
takes and drops, before the next frame's first step.

PRBS checker
~~~~~~~~~~~~

The checker looks at decoded out at every handshake (TVALID and TREADY
high). At a beat with ``sof`` set it loads S from SEED and the tag in the
beat's TUSER, and the beat opens a frame. The checker then expects step i
of the frame (i = 0 at the ``sof`` beat) to carry b(i*L + l) on lane l.
A frame stays open up to and including its TLAST beat.

- A beat outside an open frame (no ``sof`` seen since the last TLAST, since
  reset, since a decoder soft reset or while CHK_EN was clear) is not
  compared and counts nowhere.
- A closing beat (``err`` set and a wait of 4095) is not compared. It
  still counts as step i of its frame and marks the frame errored.
- Every other beat of an open frame is compared. It adds L to BITS and the
  number of lanes that differ from the expected bits to ERRS. This includes
  the last data beat of a frame closed early, whose ``err`` also marks the
  frame errored.
- At a TLAST beat the frame closes. It adds 1 to FRAMES when any of its
  beats had ``err`` set or any compared beat had a differing lane.
- A ``sof`` beat inside an open frame starts the new frame, and the old one
  is dropped without counting in FRAMES. A decoder soft reset closes the
  open frame in the same way. A beat that decoded out still transfers in
  the first cycle in which DEC_SRST reads 1 (see "Resets") is counted under
  the rules above before the frame closes.

A lost frame produces no beats, and an overflowed or short frame ends with
an ``err`` beat, so none of them charges bit errors to the next frame.

CRC signatures
~~~~~~~~~~~~~~

Each stream has a CRC-32 as in IEEE 802.3 (polynomial 0x04C11DB7, reflected
input and output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), which is
the value ``zlib.crc32`` gives. The signature covers the TDATA of every
beat taken since the last clear (or reset) while CRC_EN was set, as one
byte string in the order the beats were taken. A beat gives ceil(B/8) bytes
where B is the TDATA width, with byte j = TDATA[8j+7:8j] and the bits above
B in the last byte zero. TUSER and TLAST are not covered. A signature with
no beats reads 0x00000000.

==============  =================================  ========  ====  ====  ====
Register        Beats taken                        B         L=1   L=4   L=32
==============  =================================  ========  ====  ====  ====
BIST_CRC_INFO   ``tx_info`` handshake              L         1     1     4
BIST_CRC_CODED  ``tx_coded`` handshake             2L        1     1     8
BIST_CRC_LLR    ``rx_llr_tvalid`` high             12L       2     6     48
BIST_CRC_DEC    ``m_dec`` handshake                L         1     1     4
==============  =================================  ========  ====  ====  ====

The last three columns give the bytes per beat. The info signature includes
beats the input takes and drops (long frames, the drop after a soft reset).
The coded signature includes the zero half 1 of a partial beat. The LLR
signature includes beats that pfc_rmrx drops or ignores (no descriptor,
overrun, outside a frame, LLR in during a decoder soft reset). In
loopback the coded signature sees every loopback beat, because
``tx_coded_tready`` is 1.

Loopback
~~~~~~~~

With LB_EN set, every beat transferred on ``tx_coded`` at rising edge e is
placed on ``rx_llr_*`` for the cycle after edge e + 1, so that pfc_rmrx
takes it at edge e + 2 (D_LB = 2). TUSER and TLAST go through unchanged,
so ``sof``, ``eof``, markers, tags and ``partial`` bind the frame as they do
on the port, at every rate. LLR j of the beat (``rx_llr_tdata[6j+5:6j]``)
comes from coded bit j (``tx_coded_tdata[j]``) and noise sample j, for all
2L positions, also in a partial beat. With s the sum in 1/16 LLR units::

    s   = (b ? -K : K) + n          (K and n as signed integers, 1/16 LLR units)
    LLR = min(31, max(-31, floor((s + 8) / 16)))

This is saturate6(round(K*y)) for y = (1 - 2b) + sigma*N(0,1), with ties
rounded up. The noise n is ``u_bist.noise[j]`` in the cycle before edge e
(the value sampled at edge e) when NOISE_EN is set and
``u_bist.noise_valid`` is high, and 0 otherwise. For example K = 0x40 and
n = 0 give LLR +4 for b = 0 and -4 for b = 1.

While NOISE_EN and LB_EN are both set the noise generator advances every
cycle, whether or not a beat is transferred, so the samples a beat meets
depend on its cycle. With KSIGMA = 0 the generator gives zero samples, and
the loopback is then fully determined by the coded beats.

A beat transferred on ``tx_coded`` at edge e is dropped when CTRL.ENC_SRST
or CTRL.DEC_SRST is 1 in the cycle before edge e or in the cycle before
edge e + 1. Beats in flight when a soft reset starts are therefore dropped,
and so is every beat taken while a soft reset is held.

Statistics and snapshots
~~~~~~~~~~~~~~~~~~~~~~~~

The statistics are the checker counts BITS, ERRS and FRAMES (48 bits each,
saturating at 2^48 - 1), BIST_LB_IGNORED (32 bits, wrapping) and the four
CRC registers. A beat transferred at rising edge e is taken into the
statistics at edge e + 3.

A read of BIST_STATUS takes a snapshot of all of them at the edge at which
the read executes. The snapshot holds every beat taken into the statistics
before that edge. Registers 0x420 to 0x44C return the snapshot, never the
live values, so software reads BIST_STATUS first and then any mix of the
others. A _HI register holds bits 47:32 of the count in [15:0], with [31:16]
zero, and a CRC register holds the final signature. The snapshot reads zero
after reset.

BIST_STATUS itself returns live status: CHK_IN_FRAME while the checker has
an open frame, and NOISE_VALID while the noise generator gives valid
samples. NOISE_VALID may read either value in the six cycles after the edge
at which a write restarts the noise generator, and from the seventh it is 1
while LB_EN and NOISE_EN are set. CHK_IN_FRAME changes in the second cycle
after the decoded beat that opens or closes the checker's frame is taken.

A write to BIST_CLEAR, at the edge at which it takes effect, sets every
live statistic to its empty value (zero counts, an empty CRC). A beat taken
into the statistics at that same edge counts after the clear. The checker's
open frame and the snapshot are not changed by a clear.
