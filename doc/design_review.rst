Design review
=============

The architecture plan was reviewed against the requirements before design
work started, and a second review read the plan again later. Reviewers
worked concrete cases through the plan and reported only faults they could
show. Each fault below was fixed in the plan or in the specification, and
the last column names the test or run that covers it. A row whose cover is
marked open has no landed test yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A one-cycle gap inside a chain makes the next M checks read the DM
       message of the wrong bit, and late DM results arrive after their
       bit has left.
     - critical
     - Stores are addressed by step, not by cycle, and a check result
       reaches its bit only when the check's slot is at most m_max after
       the bit's. Gaps are counted as underruns (see R2-1).
     - open: decoder gap and jitter scenarios
   * - DR-2
     - A reset or an overrun drops a few beats, and every later frame binds
       to shifted data.
     - critical
     - Info frames bind to the data after TLAST, with fill and excess drop.
       LLR frames bind by the tag at a frame start.
     - open: encoder TLAST early and late scenario, decoder overrun
       scenario
   * - DR-3
     - After a reset with every processor full, RAM delay lines return the
       aborted frames' control bits, which complete twice or leave as X.
     - major
     - Control bits ride in reset flops or are gated by fill counters that
       every reset clears.
     - open: decoder reset-under-traffic scenario, gate-level reset check
   * - DR-4
     - The host reads completions late and a decoded frame's record is
       lost.
     - major
     - A descriptor is accepted only when its completion entry can be
       reserved.
     - open: scheduler unit test, completion back-pressure scenario
   * - DR-5
     - Encoder markers on a fixed-delay line land on the wrong beat when
       the modem stalls.
     - major
     - Markers and tags ride in the step struct, and the packed streams
       carry per-half flags.
     - open: encoder marker scenario at every position and rate
   * - DR-6
     - The active count changes between continuous frames, and the new
       processors read stale memory.
     - major
     - The count is sampled at a fresh start only.
     - open: decoder active-count scenario
   * - DR-7
     - Masks counted from the frame start let short continuous frames
       reach the previous chain.
     - major
     - Masks count steps since the chain's fresh start.
     - open: decoder short-chain scenario
   * - DR-8
     - A residual error leaves the syndrome former nonzero, and the next
       frame reports phantom unsatisfied checks.
     - minor
     - The syndrome former and the encoder state clear at every fresh
       start.
     - open: output unit test with a residual error
   * - DR-9
     - A one-stage offset min-sum misses 333 MHz, and without a bypass the
       processor needs P_PROC = 13, which breaks the 1,700-cycle budget.
     - critical
     - Two-stage check node, mandatory CN-to-VN bypass, P_PROC at most 9.
     - open: make synth of the full design, latency test
   * - DR-10
     - Forming the posterior first and then subtracting each message is
       too slow.
     - minor
     - Each outgoing message is formed directly from lambda and the other
       two messages.
     - open: make synth timing report
   * - DR-11
     - The head and tail budget was 48 cycles, the arithmetic gives 56.
     - minor
     - Corrected.
     - open: latency test against the formula
   * - DR-12
     - The host rewrites a slot between two continuous frames, and the
       chain continues under new tables.
     - major
     - A slot used by an open chain is locked.
     - open: top-level table test

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A 20-cycle pause in a rate-1/2 chain makes every later step late
       for its fixed slot, so the rest of the chain is decoded from zero
       LLRs.
     - critical
     - A step's slot follows the arrival of its LLRs, s(k) = max(a(k),
       s(k-1)+1). Late check results are dropped by the slot rule, so only
       bits near the pause lose messages. The wait field reports the
       extra delay.
     - open: decoder pause scenario
   * - R2-2
     - An LLR frame dropped for want of a descriptor leaves that
       descriptor to bind to the next frame, and every later frame is
       shifted.
     - critical
     - The encoder sends the descriptor tag at each frame start, and the
       decoder binds only on a matching tag, completing skipped
       descriptors as lost.
     - open: decoder lost and no-descriptor scenario
   * - R2-3
     - At rate 2/3 the first step of a back-to-back fresh frame claims the
       cycle of the previous frame's last step.
     - major
     - The slot rule serializes every step after its predecessor, across
       frames and chains.
     - open: decoder back-to-back rate 2/3 scenario
   * - R2-4
     - Filling a short LLR frame with erasures takes the next frame's
       cycles, and the radio cannot stall.
     - major
     - A short LLR frame ends at its last complete step and is closed with
       TLAST and err. Phase continuity of the chain uses the descriptor
       length.
     - open: decoder short-frame scenario
   * - R2-5
     - After one sink stall the output FIFO delays every later marker of a
       continuous chain, unseen by the latency register.
     - major
     - Every decoded beat reports its extra delay in the wait field of
       TUSER, so the port delay is LAT_DEC_PORT plus wait.
     - open: decoder sink-stall scenario
   * - R2-6
     - With T = 3 every pair of pre-store edges shares a phase, so ten
       banks cannot hold the code.
     - major
     - Twelve pre-store banks. The bank map is an edge coloring of a
       multigraph of degree 8, which twelve colors always cover.
     - open: table generator test with T = 3
