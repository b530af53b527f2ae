Decoder core
============

The decoder core (``pfc_dec_core``) takes one depunctured step per cycle
from ``pfc_rmrx`` and returns its hard decisions exactly
``CORE_LATENCY = L_HEAD + num_proc x (m_max + P_PROC)`` cycles later. It
never stalls. The core holds a head (``pfc_dec_head``, with the shared
controller ``pfc_dctl``) and a chain of ``num_proc`` processors
``pfc_dproc``. The head is a unit of its own so that it can be placed and
routed apart from the processors (see Synthesis and timing, section
Layout). Each processor runs one flooding iteration of offset min-sum on
every step, with the messages and rules of the specification's "Messages
and schedule" section.

The controller reads the table row of each entering step and builds its
control word once. The word then travels with its step through every
processor, registered from one processor to the next, as in the shared
controller of "A 600-Mb/s Encoder and Decoder for Low-Density Parity-Check
Convolutional Codes", section III-B-2. A processor therefore always uses the
code of the step it is working on, and a switch between slots needs no
action inside the core.

Head and controller
-------------------

``pfc_dctl`` takes three cycles and the head registers the link of
processor 0 in the fourth, so L_HEAD is 4.

==========  ==========================================================
Cycle       Work
==========  ==========================================================
0           table read port 3 addressed by the step's slot and phase
1           row arrives, pre-store addresses, bank conflict check, edge
            targets, masks and window counts compared
2           access enables, store and bypass flags combined
3           control word leaves the controller, CNT_BANK_CONFLICT pulse
4           processor 0 input link, all three messages of a bit set to
            its channel LLR
==========  ==========================================================

The controller counts entered steps modulo m_max. This step index (``seq``)
addresses every store that the specification addresses by step, and a gap
between steps cannot shift a message onto the wrong bit. The index of the
bit that edge e of check s reaches is ``seq(s) - delay(e)``.

Whether a result can still reach its bit depends on the slot difference
d = slot(check) - slot(bit). We keep a one-bit history of the last m_max
cycles (bit k set when a step entered k+1 cycles ago) and two counters of
set bits, over the last m_max and the last m_max - 3 cycles. An edge with
delay e reaches its bit when e is at most the first count, and it can go
through the post store when e is at most the second. No slot comparison is
needed per edge.

================================  =========================================
Slot difference d                 Result of an unmasked, issued edge
================================  =========================================
d <= m_max - 3                    written into the post store
m_max - 3 < d <= m_max            taken by the VNU bypass
d > m_max                         not delivered, the bit counts 0
================================  =========================================

Processor pipeline
------------------

Cycles count from the processor's input link. A step's check runs on the
entry side in cycles 1 to 5. The bit of the same step reaches the VNU in
cycle m_max + 5 and the next processor one cycle later, so P_PROC is 6.

==============  ===========================================================
Cycle           Work
==============  ===========================================================
0               input link (control word, lambda, decisions, six messages),
                DM store read
1               eight pre-store accesses, DM store write, line write, DM
                word registered
2               bank data select, mask substitution, CNU input register
3               CNU stage 1: signs, two smallest magnitudes
4               CNU stage 2: offset and sign per edge
5               results to the D0 line, the post store or the bypass
m_max + 3       post-store directory lookup and read of the leaving bit
m_max + 4       post-store data, bypass match
m_max + 5       VNU, outgoing messages and decision
m_max + 6       output link
==============  ===========================================================

The VNU forms each outgoing message directly as sat(lambda + c_j + c_k),
and the posterior beside it gives the decision, so no message waits for the
posterior. A CNU input of -128 can only come from a word that was never
written (see bank conflicts below), and the CNU reads it as -127.

Memories
--------

All RAMs sit behind ``pfc_bank``, ``pfc_ram_sp`` or ``pfc_ram_1r1w``. The
word of every message store is LANES x 8 bits.

============  ==================  =============  ===========  ======================
Store         Wrapper             Banks          Depth        Address
============  ==================  =============  ===========  ======================
pre store     pfc_bank, 8 ports   n_pre_banks    m_max        base + ((n - q) mod W)
                                                              from the bank map
DM store      pfc_ram_1r1w        1              m_max        write at seq, read at
                                                              seq - M a cycle
                                                              earlier
post store    pfc_bank, 2 ports   3 per class    m_max / 2    seq mod (m_max / 2),
                                                              bank from directory
D0 line       pfc_dline           1              m_max - 1    ring, delay m_max
line          pfc_dline           1              m_max        ring, delay m_max + 1
============  ==================  =============  ===========  ======================

The lines are rings in ``pfc_ram_1r1w``. Each cycle a ring writes the
pointer word and reads the word after it, which was written depth - 1
cycles earlier, and a register behind the RAM adds the last cycle, so the
delay is one more than the depth. The line carries the control word, both
lambdas and the incoming decisions from cycle 1 to the exit side. The post
store has five classes (DM, DA, U1, U2 and U3), each with its own directory
of m_max entries in flops. An entry holds a valid bit and the bank of one
step index. D0 variable-to-check
messages need no store, because check t takes them from its own input link.

The platform does not define a read of the word written at the same edge
(see Synthesis and timing, section Read during write), so no store of the
processor issues one. When
M equals m_max the DM read of check t and the write of v(t) name the same
word. The read is therefore issued from the input link, a cycle before the
step's own write, and its word waits a cycle in a register. The write in
that cycle belongs to the step before, which meets the read only for M = 1
or m_max + 1, and neither is a legal code. A forwarding register would
not do, because check t needs v(t - M), the old word, and a store one
word deeper would break the step index, which counts modulo m_max.

Every reader in the processor takes its word in the cycle after the read,
so all of its wrappers are built with ``READ_HOLD`` 0 and keep no hold
flops.

Post store steering
-------------------

A write goes to the lowest bank that is neither read in that cycle nor
holding the live message of the other step index at the same address. Two
banks can be excluded at most, so three banks per class always leave one
free. The argument for K = 3 with A = m_max / 2 words, gaps allowed, is:

- Step indices w and w + A share a word address and a directory entry pair
  (the top index bit differs). Bit w receives results from slot(w) + 6
  until slot(w) + m_max + 2 and is read at slot(w) + m_max + 3.
- Bit w - 2A has the same index as w. Because slot(w) - slot(w - 2A) is at
  least m_max, it is read by slot(w) + 3, three cycles before the first
  possible write of w. The directory entry is therefore free when w needs
  it.
- Bit w - A is read by slot(w) + A + 3 and the first write of w + A comes
  at slot(w) + A + 6 or later. So at most one other bit at w's address is
  live during any write of w.
- Each class takes at most one write and one read per cycle.

A bit whose directory entry is invalid when it leaves (no check result was
stored) gets 0 on that edge, unless the bypass delivers a result.

Bank conflicts
--------------

The table generator colours the bank map so that the eight pre-store
accesses of a step use eight banks, but the hardware must stay correct for
any table. The controller compares the eight banks of each step and drops
access k when an access j < k of the same step names the same bank, whatever
the masks. It raises ``conflict`` in the control word, which reaches
``out_bank_conflict`` with the step, and pulses CNT_BANK_CONFLICT once per
step.

- A dropped read makes that CNU input 0 and the edge's result undelivered.
  A masked edge issues no read, and the mask rule applies to it instead.
- A dropped write leaves its word unwritten. The check that later reads the
  word takes whatever the word holds, which is the message of an earlier
  bit that used the word (in this code or another) or the power-up
  contents. The
  result is delivered under the usual rules. The decisions of the bits of
  that check, and through later processors those of their neighbours in
  the same chain, are therefore not defined. Steps whose checks never read
  such a word decode exactly as the specification says.

Inactive processors
-------------------

A processor whose index is not below the step's ``active`` count issues no
store access and runs no check for that step. At the exit it uses 0 for all
check-to-variable messages and forwards the decisions it received, so the
last active processor's decisions reach the output with the same delay.
Its outgoing messages are sat(lambda), which no later processor reads,
because ``active`` is constant over a chain.

Reset
-----

``rst_n`` and ``srst`` clear all control. Every valid bit of the pipeline is
a reset flop, the directories and the controller's history are cleared, and
both lines stay gated by a fill counter until one full delay has passed
after the reset. No RAM is cleared. The first step after a reset starts a
fresh chain, so its masks keep every check away from words written before
the reset.

Formal proof
------------

The requirement of no two accesses to one bank in a cycle is an assertion in
``pfc_bank``. It is concurrent SVA in simulation and a one-expression
immediate assertion under ``FORMAL``. ``dv/formal/pfc_formal_banks.sv``
wraps the whole core with the step, the table row and the code parameters
as free inputs in every cycle, so the proof covers any table contents. The
build is lanes 1, m_max 16, t_max 8 and n_pre_banks 12.

A processor after the first takes its control word from the line of the
one before, so its pre-store requests depend on RAM contents. The chain is
therefore proved by induction over the processors, on the controller's
guarantee (``guarantee`` in ``pfc_dec_types``). A valid control word meets
it when:

- no two enabled pre-store accesses name one bank,
- all four entry writes are enabled unless the word carries ``conflict``,
- the check read of edges DA to U3 is enabled exactly when the edge is not
  substituted,
- a substituted edge is neither stored nor bypassed, and ``sub_pos`` is
  set only on a substituted edge.

The base is the assertion in ``pfc_dec_core`` that the word into processor
0 meets the guarantee. For the step, ``dv/formal/pfc_formal_dproc.sv``
takes one processor alone with its input link free in every cycle. It
assumes the guarantee of every valid input word and asserts it of every
valid output word, beside the processor's own bank assertions. The index of
a processor enters its logic only through the comparison with the step's
``active`` count, and the free input gives both outcomes, so the proof at
index 1 of 2 stands for every index. In simulation both sides are the
concurrent assertions ``a_in_guarantee`` and ``a_out_guarantee`` of
``pfc_dproc``, which every decoder test runs.

Each run exits non-zero unless its check passes. ``make formal`` runs the
first two with the queue proofs, and CI runs it. ``formal-deep`` stays
outside CI.

==================  ========  =============  ==============================  ===========
Make target         num_proc  Engine         Properties                      Result
==================  ========  =============  ==============================  ===========
``formal-banks``    1         abc pdr        27 bank assertions (12 pre      proved,
                                             store, 15 post store), 6 CNU    unbounded
                                             range, 4 line pointer and
                                             fill, guarantee into
                                             processor 0
``formal-dproc``    2, one    smtbmc yices,  guarantee of the output word,   proved,
                    taken     k-induction    27 bank, 6 CNU range, 4 line    unbounded
                    alone     at depth 26    pointer and fill
``formal-deep``     2         smtbmc yices   the bank, CNU and line          no failure
                                             assertions of both processors   to depth 40
==================  ========  =============  ==============================  ===========

The induction depth of 26 covers the m_max + P_PROC = 22 cycles from the
input link to the output link, so every output word in the induction trace
entered within it. In a side run outside make, abc pdr did not finish
the processor proof in ten minutes (frame 25, with the output guarantee still open), because it must
learn the guarantee for every word of the line ring. ``make formal-dproc``
took 2 minutes 7 seconds on a loaded eight-core machine, ``make
formal-banks`` 1 minute 2 seconds and ``make formal-deep`` 50 minutes. A
whole ``make formal JOBS=2``, the queue proofs included, took 1 minute 10
seconds at 21329f7.

We checked that the proofs are not vacuous by running sby on edited copies
of the RTL, outside any make target. Without the drop rule in ``pfc_dctl``, and with post-store steering that
ignores the bank being read, the ``make formal-banks`` task fails with a
counterexample. With the input assumption cut to one access enable, the
processor proof fails on a pre-store bank at step 3. With the output link
taking its control word from one stage too early, it fails on the output
guarantee at step 24.
