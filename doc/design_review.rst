Design review
=============

We reviewed the architecture plan against the requirements before any
design work started, and every later plan that changed the architecture got
a review of its own. Reviewers worked concrete cases through the plan and
reported only faults they could show. Each fault below was fixed in the
plan or in the specification, or its row says why not, and the last column
names the test or run that covers it.

Scenarios, top-level tests, unit testbenches and the Python checks named
below run in ``make test``, and the proofs in ``make formal``, which CI
runs. Every other run is named by its make target or script, and none of
those runs in CI.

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
     - Scenarios ``dec_jitter`` and ``dec_pause`` (every rate, gaps inside
       chains, exact slots). No assertion forbids a gap, because R2-1 made
       gaps legal.
   * - DR-2
     - A reset or an overrun drops a few beats, and every later frame binds
       to shifted data.
     - critical
     - Info frames bind to the data after TLAST, with fill and excess drop.
       LLR frames bind by the tag at a frame start.
     - Scenarios ``enc_mix`` (TLAST early and late), ``dec_overrun`` and
       ``dec_binding``.
   * - DR-3
     - After a reset with every processor full, RAM delay lines return the
       aborted frames' control bits, which complete twice or leave as X.
     - major
     - Control bits ride in reset flops or are gated by fill counters that
       every reset clears.
     - tb_pfc_dec_core and tb_pfc_time (resets with every processor
       full) and scenario ``dec_reset``. ``make gate-reset`` starts the
       layout netlist from X and checks every control output after
       ``rst_n`` is released, with no stream traffic.
   * - DR-4
     - The host reads completions late and a decoded frame's record is
       lost.
     - major
     - A descriptor is accepted only when its completion entry can be
       reserved.
     - tb_pfc_sched, scenario ``regs_tables``, and the completion-queue
       proofs of ``formal-queues``.
   * - DR-5
     - Encoder markers on a fixed-delay line land on the wrong beat when
       the modem stalls.
     - major
     - Markers and tags ride in the step struct, and the packed streams
       carry per-half flags.
     - tb_pfc_rmtx, and scenarios ``enc_markers`` and
       ``enc_backpressure`` with the latency of every beat.
   * - DR-6
     - The active count changes between continuous frames, and the new
       processors read stale memory.
     - major
     - The count is sampled at a fresh start only.
     - Scenario ``dec_active``.
   * - DR-7
     - Masks counted from the frame start let short continuous frames
       reach the previous chain.
     - major
     - Masks count steps since the chain's fresh start.
     - Scenarios ``dec_active`` and ``dec_binding``, tb_pfc_dec_core.
   * - DR-8
     - A residual error leaves the syndrome former nonzero, and the next
       frame reports phantom unsatisfied checks.
     - minor
     - The syndrome former and the encoder state clear at every fresh
       start.
     - tb_pfc_dout, scenario ``dec_residual``.
   * - DR-9
     - A one-stage offset min-sum misses 333 MHz, and without a bypass the
       processor needs P_PROC = 13, which breaks the 1,700-cycle budget.
     - critical
     - Two-stage check node, mandatory CN-to-VN bypass, P_PROC at most 9.
     - L is checked by the top-level test ``regs`` and on every decoded
       beat of the decoder scenarios. Timing is checked by
       ``syn/synth.sh pfc_syn_dproc`` and ``make synth`` (see Synthesis
       and timing, sections Decoder processor and Full build).
   * - DR-10
     - Forming the posterior first and then subtracting each message is
       too slow.
     - minor
     - Each outgoing message is formed directly from lambda and the other
       two messages.
     - ``syn/synth.sh pfc_syn_dproc``, whose worst path lies in the
       first check-node stage, not in the VNU.
   * - DR-11
     - The head and tail budget was 48 cycles, the arithmetic gives 56.
     - minor
     - Corrected.
     - Top-level test ``regs`` (LAT_DEC against the formula).
   * - DR-12
     - The host rewrites a slot between two continuous frames, and the
       chain continues under new tables.
     - major
     - A slot used by an open chain is locked.
     - Top-level test ``tables``, scenario ``regs_tables``.

Post-store depth
----------------

The first review disagreed on the number of post-store banks per edge
class. The processor pipeline settles it at K = 3 with A = m_max/2 words,
because a bit two windows back is read three cycles before the first
possible write of the newer bit. Decoder core, section "Post store
steering", gives the argument, and the post-store bank assertions of
``formal-banks`` check it.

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
     - A step's slot follows the arrival of its LLRs, as the
       specification's "Step slots" gives it. Late check results are
       dropped by the slot rule, so only bits near the pause lose
       messages. The wait field reports the extra delay.
     - Scenario ``dec_pause``.
   * - R2-2
     - An LLR frame dropped for want of a descriptor leaves that
       descriptor to bind to the next frame, and every later frame is
       shifted.
     - critical
     - The encoder sends the descriptor tag at each frame start, and the
       decoder binds only on a matching tag, completing skipped
       descriptors as lost.
     - Scenario ``dec_binding``.
   * - R2-3
     - At rate 2/3 the first step of a back-to-back fresh frame claims the
       cycle of the previous frame's last step.
     - major
     - The slot rule serializes every step after its predecessor, across
       frames and chains.
     - Scenario ``dec_rate23``.
   * - R2-4
     - Filling a short LLR frame with erasures takes the next frame's
       cycles, and the radio cannot stall.
     - major
     - A short LLR frame ends at its last complete step and is closed with
       TLAST and err. Phase continuity of the chain uses the descriptor
       length.
     - Scenario ``dec_binding``, tb_pfc_rmrx.
   * - R2-5
     - After one sink stall the output FIFO delays every later marker of a
       continuous chain, unseen by the latency register.
     - major
     - Every decoded beat reports its extra delay in the wait field of
       TUSER, so the port delay is LAT_DEC_PORT plus wait.
     - Scenarios ``dec_sink_stall`` and ``dec_sink_throttle``.
   * - R2-6
     - With T = 3 every pair of pre-store edges shares a phase, so ten
       banks cannot hold the code.
     - major
     - Twelve pre-store banks. The bank map is an edge coloring of a
       multigraph of degree 8, which twelve colors always cover.
     - ``test_tables.py`` (ten and eleven banks fail, twelve succeed).

Test path, storage and timing review
------------------------------------

A later review read the second-phase plan (test path, table storage, the
split of the LLR input and the port timing) against the requirements and
the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - The LLR input is split with depuncturing in its first stage. A
       rate-1/2 frame is lost on the link while its descriptor is at the
       head, and the next frame (rate 4/5) is grouped into steps with the
       lost frame's rate. Back-to-back short frames of mixed rates fail
       the same way with no loss at all.
     - critical
     - The first stage only splits beats into halves with their TUSER and
       arrival cycle. Steps are assembled and depunctured after binding,
       with the bound descriptor's rate.
     - Scenarios ``dec_rate_cycle`` and ``small_dec_rate_cycle`` (lost
       frames followed by frames of another rate, short frames back to
       back through every rate), and ``bist_faults``,
       ``small_bist_faults`` and ``lanes1_bist_faults`` (lost descriptors
       in a PRBS loopback), all bit-exact against the model with constant
       latency.
   * - DR-14
     - A register slice at decoded out fixes a beat's wait before the beat
       is first offered, so after a long sink stall the marker is placed
       early, and the slice entries are missing from the FIFO count. A
       slice at information in accepts beats with no descriptor open, and
       a soft reset then loses them.
     - critical
     - Register stages after the output FIFO count as FIFO entries, and
       the wait runs until the first offer. Information TREADY comes from
       a registered term for "the encoder can take a beat next cycle".
     - Scenarios ``dec_sink_stalls`` and ``small_dec_sink_stalls`` (sink
       stalls of 1, 10 and 100 cycles at many beat phases, some long
       enough to overflow), tb_pfc_dout (overflow at the specified
       occupancy), and ``enc_nodesc_reset`` and
       ``small_enc_nodesc_reset`` (information offered with no descriptor
       and through a soft reset in a tail).
   * - DR-15
     - A self-synchronizing PRBS checker stays locked over a dropped frame
       and charges its errors to the next good frame. At one lane it never
       loses lock, and the bit error rate reads 50%.
     - major
     - The source restarts the sequence at every frame from the seed and
       the tag. The checker loads the same state at every sof from the
       decoded tag, and a frame closed early counts as errored without bit
       errors for its missing steps.
     - Scenarios ``bist_faults``, ``small_bist_faults`` and
       ``lanes1_bist_faults`` (lanes 32, 4 and 1) with output FIFO
       overflow, lost descriptors and short frames in a PRBS loopback. The
       compared bits, bit errors and errored frames must equal the
       model's.
   * - DR-16
     - A noise generator fixed at 64 samples per cycle is several times
       the cell budget of the 4-lane layout build, and mapping arrays to
       macros does not shrink it.
     - major
     - The generator makes 2L samples per cycle, and its synthesis
       estimate is part of the layout budget.
     - ``make synth-layout``, cells by unit. DR-18 replaced the
       60,000-cell check of the whole build with a limit per layout block,
       and the noise generator's own cell aim is missed (see Noise
       generator, section Limitations).
   * - DR-17
     - Each reader's table copy holds only its own fields, so host
       read-back of a TMASK word from the scheduler's copy returns zero,
       and read-back from the controller's copy competes with the
       controller on every step.
     - major
     - A full copy for the host is written beside the reader copies and
       serves every read-back.
     - Scenarios ``tables_traffic`` and ``small_tables_traffic`` (every
       word of both slots read back while both paths run), tb_pfc_tbl.

Closure review
--------------

A review read the closure plan (area, timing, layout and proofs) against
the requirements, the specification and the RTL as built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - One 60,000-cell budget for the whole layout build. After every
       proposed cut, two 4-lane processors and the noise generator alone
       fill it, so no split of the total holds the required features.
     - critical
     - The layout build is placed and routed block by block at its own
       parameters, from one configuration and one SDC, as the requirements
       allow past 40,000 cells. No block may exceed 55,000 cells.
     - ``make pnr`` with the block tops of ``syn/pnr``, and the cells of
       every block after synthesis from ``make pnr PNR_STEP=synth``. Every
       block has been routed clean at both corners, but not every block on
       the final RTL (see Synthesis and timing, section Layout results).
   * - DR-19
     - The LLR-input loop is cut with candidates chosen by the registered
       consume count alone. Two halves can be a running rate-1/2 frame
       taking u and v, or a punctured last step and one dropped excess
       half, and the next frame's sof follows in both. The running frame
       must close short in the first case and the idle input must bind in
       the second, which a count cannot tell apart.
     - critical
     - The beat control words sit in the buffer RAM. The drop runs,
       lost-descriptor lookups and overrun outcomes are worked out on the
       registered window for every consume count and only selected, so no
       candidate is chosen by the count alone. A drop run is a lookup of
       one-hot frame starts rather than the per-half distance of the plan.
       The loop that remains still closes in one cycle.
     - Scenarios ``dec_close_bind`` and ``small_dec_close_bind``,
       tb_pfc_rmrx on 64 seeds (``consume_two``, ``consume_two_jitter``),
       and ``syn/synth.sh pfc_syn_rmrx`` at the layout configuration and
       at 32 lanes.
   * - DR-20
     - A forwarding register on the DM store returns v(t)'s message where
       check t needs v(t-M) when M equals m_max. A line ring that reads one
       word ahead with the same depth is one cycle short.
     - major
     - The DM store is read at the processor's input link, which meets its
       write only for M = 1 or m_max + 1. A line ring keeps its depth and
       adds one register stage. In simulation the wrappers return X on a
       read of the word written at the same edge.
     - Scenarios ``dec_mmax_chain``, ``small_dec_mmax_chain``,
       ``lanes1_dec_mmax_chain`` and ``m64_dec_mmax_chain`` (M = m_max at
       every CI build), tb_pfc_ram.
   * - DR-21
     - A bank proof of a later processor with a free control word assumes
       away the path it must cover, because that word comes from the
       previous processor's line, not from the controller.
     - major
     - On pfc_dproc alone, the controller's guarantee is assumed of a
       valid input word and asserted of the output word, which with the
       controller-to-processor-0 proof covers the chain by induction.
     - ``formal-dproc`` (k-induction, unbounded, at lanes 1 and m_max 16)
       with ``formal-banks`` from the controller into processor 0. The
       same guarantee is checked by the ``a_in_guarantee`` and
       ``a_out_guarantee`` assertions of pfc_dproc in every decoder
       simulation.
   * - DR-22
     - Smaller queue depths in the layout build push the output FIFO below
       the 512-bit macro threshold, so it costs about 850 cells more in
       flops.
     - minor
     - Only queues already in flops may be made smaller. No depth was
       changed.
     - ``make pnr PNR_STEP=synth``, cells by block.

LLR-input rebuild review
------------------------

A review read the plan to rebuild the LLR input around control records and
LLRs read by index, against the requirements, the specification and the
LLR input as built. The half store, the registered look-aheads and the
registered end predicates were built as planned. The frame-start queue of
the plan was not. Frame starts stay in the window with their tags, and
those of the beats in the buffer RAM are kept per RAM word
(``pfc_rmrx_fsq``), so the fixes of DR-23 to DR-25 are given as built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - Three descriptors whose frames never arrive are queued ahead of A
       (two steps, fresh) and B (continuous, same chain). The radio sends
       A, three one-step frames with stale tags, then B, back to back. A
       drop run that stops at every stale frame start issues B's first
       step one slot late, so UNDERRUN counts a gap that the slot rule
       does not give and every later wait grows.
     - major
     - Stale frames still in the buffer RAM are skipped on the read side.
       Flops beside the RAM keep each word's frame starts with their tags
       and a sticky flag for a tag older than the head, and behind a stale
       frame the leading words whose frame starts are all stale are passed
       in the cycle they would be read. Their beats are freed and counted
       in NO_DESC with the last half that went to the window. The first
       frame start in the RAM that is not stale is compared with the head
       for lost takes. In the window, a bind in the cycle after a take ends
       its run at the first frame start behind the entry now binding,
       because tags follow the queue order. A lost take that only the
       frame start behind a stale run reveals still waits for that frame
       start in the window and can cost the slot.
     - tb_pfc_rmrx (``stale_lost_*``, ``bind_stale_packed``,
       ``stale_bursts_packed`` and ``stale_bursts_jitter``), and scenarios
       ``small_dec_stale_lost``, ``small_dec_stale_burst`` and their
       ``lanes1_`` versions, checked on slot, wait and UNDERRUN.
   * - DR-24
     - A small frame-start queue. One-step frames at rate 2/3 can be a
       single half, two can arrive in a beat, and about 40 frame starts
       can wait behind lost descriptors. A push into a full queue loses a
       frame start, and its descriptor later completes as lost.
     - major
     - The frame starts are kept per word of the buffer RAM, two per word,
       so none can be lost. Frame starts in the window ride with their
       halves.
     - tb_pfc_rmrx (``half_frames_packed``, ``half_frames_paced``) and
       scenarios ``small_dec_half_frames`` and ``lanes1_dec_half_frames``,
       with binds and DEC_LOST checked against the model.
   * - DR-25
     - A 40-bit control record with tag, arrival and compare bits in a
       16-entry window takes well over 10,000 cells at 4 lanes once the
       decision, binding and issue logic are added.
     - major
     - Arrival and marker moved beside the LLRs into the half store and
       are read by index. The tag still rides in the window, because the
       frame-start queue was not built.
     - ``syn/synth.sh pfc_syn_rmrx`` at the layout configuration, with
       cells by submodule. The aim of 10,000 cells is missed.
   * - DR-26
     - An overrun decided on the occupancy registered before this cycle's
       release drops a beat that arrives while the step in the slot before
       frees the oldest of a full buffer, which the specification keeps.
     - minor
     - The rule is kept. A full buffer, known from registered counts,
       keeps the beat only when this cycle's consume reaches the end of
       its oldest beat (window entry 0 or 1), so the capacity is
       unchanged and the drop reaches no input of the window shift.
     - tb_pfc_rmrx with ``capacity_paced`` and ``capacity_packed``, which
       fail unless a beat is kept at the capacity edge, and
       ``capacity_limit``, where a frame behind one lost descriptor fewer
       than the buffer depth keeps every beat and one more drops exactly
       one.
   * - DR-27
     - Need-v registered only for the bound frame's next two steps and the
       head's first step. Whether the first step of a two-step rate-2/3
       frame ends the frame depends on the head's second step, and a bind
       after a lost take needs the entry behind the head.
     - minor
     - Need-v is registered for the first three steps of the head and of
       the entry behind it, a bind loads the bound frame's pair from them,
       and assertions check every copy against the table.
     - tb_pfc_rmrx (``two_steps_packed_*``, ``two_steps_paced_*``, and
       ``two_step_slots_packed_*`` and ``two_step_slots_paced_*`` with
       every rate bound in both code slots). The cone check of ``make
       elab`` shows that no bit of the code parameters reaches the consume
       count, the next window or the takes.

Release review of the LLR input
-------------------------------

A review read the plan for the last LLR-input changes before release (the
count window at a decoder soft reset, pinned comparison slots, stale runs,
tag order and the split of the decoder core for layout). It checked and
held these points:

- The lookahead on the arrival-stage beat is in time for a lost take in
  slot c.
- OVERRUN at a take lies inside the count window.
- A second soft reset shortly after the first opens no new case.
- The processor links are registered on the sending side.

Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-28
     - A waiting frame start's comparisons had only a lower bound on their
       slot. Frame A's last 8 steps are held in slots c+1 to c+8, frame F
       (tag 21) starts in the beat taken at c, the queue holds only the
       lost Y (tag 20) and F's descriptor D is pushed at edge c+1.
       Comparing at c drops F for want of a descriptor, and comparing in
       the slot before F's first step binds F to D.
     - major
     - Every comparison of a frame start has a slot of its own, and a
       pushed descriptor has a first comparison slot. The specification
       states both, in "Binding LLR frames" and "Step slots".
     - tb_pfc_rmrx (``pinned_push``, with the push at every edge from
       c - 6 to c + 10 against a held backlog) and scenarios
       ``small_dec_push_edge`` and ``lanes1_dec_push_edge`` (edges c - 4
       to c + 10), checked by the model.
   * - DR-29
     - A count window equal to the pipeline depth. Six lost descriptors
       are queued and frame F, which has none, reaches an idle input at
       c. The input learns that F has none only after six lost takes, so
       a reset at c+5 makes the model demand NO_DESC beats that the input
       has flushed.
     - major
     - The window W covers the input's whole lag from the discard that
       the rule gives, lost takes included. The specification states it
       once, in "Interrupts and counters".
     - Scenarios ``small_dec_nodesc_window`` and
       ``lanes1_dec_nodesc_window``, with a decoder soft reset at every
       offset from 0 to n + W + 4 cycles after a frame start with no
       descriptor behind n = 1, 4 and dec_desc_depth lost descriptors. Counts must
       lie between the model's bounds inside the window and be exact
       outside it. tb_pfc_rmrx checks every count against the window in
       every scenario (``soft_reset`` and ``count_lag`` aim at it).
   * - DR-30
     - An encoder soft reset worded as for the decoder. Coded beat b ends
       frame P in half 0 and holds all of a one-half frame Q in half 1, P
       completes at b+1 and Q at b+2, and ENC_SRST first reads 1 at b+1.
       The decoder wording never meets two records ending in one beat, so
       Q is both kept and aborted.
     - minor
     - The encoder rule is stated by completion cycle. A record that
       completes in the reset's first cycle or earlier is kept, so Q is
       aborted.
     - tb_pfc_rmtx (``two_ends_case``, resets first read at b, b + 1 and
       b + 2), and scenarios ``small_enc_srst_two_ends`` and
       ``lanes1_enc_srst_two_ends`` (b - 3 to b + 4), with the records
       checked by the model.
   * - DR-31
     - Tags that do not increase. The queue holds Y = 100 then Z = 50,
       and the buffer holds frames P (100), S (40) and G (50) during a
       backlog. G's stale flag was latched while Y was the head, so the
       stale-run skip drops G, which had a descriptor, and Z completes as
       lost.
     - minor
     - pfc_sched refuses a decoder push whose tag is not 1 to 32767 ahead
       of the previous accepted one, and counts it in DESC_REFUSED.
     - tb_pfc_sched, the top-level tests ``small_tag_order`` and
       ``lanes1_tag_order``, and scenarios ``small_dec_tag_order`` and
       ``lanes1_dec_tag_order`` with refused out-of-order pushes and the
       traffic behind them, checked by the model.
   * - DR-32
     - The processor link between split layout blocks. The DM-store read
       address runs from a processor's input link straight to a macro
       pin, driven by the previous block's output flops. Each block
       passes against its port budgets, and neither run sees the wire
       between them or the difference in clock insertion delay between a
       macro-heavy block and the head block.
     - minor
     - If the decoder core is split for layout, the link is timed across
       the two routed blocks.
     - ``make pnr BLOCK=pfc_dproc``, ``make pnr BLOCK=pfc_dec_head`` and
       ``make pnr-link``, which times both routed blocks together with
       their parasitics.
