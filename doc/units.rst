Unit boundaries
===============

We split Prehnite-FEC into the units below. Inside a path, steps move on
valid/ready handshakes carrying structs from ``pfc_pkg::pfc_types``, and the
decoder core has no ready because it never stalls. Every unit takes the
configuration struct ``CFG`` and its struct types as parameters, the hard
reset ``rst_n`` (asynchronous, active low) and, where it belongs to a path,
that path's soft reset as a synchronous clear.

.. code-block:: text

   info in -> pfc_sched_enc -> pfc_enc -> pfc_rmtx -> coded out
   LLR in  -> pfc_rmrx -> pfc_dec_core (head, pfc_dctl, pfc_dproc x num_proc) -> pfc_dout -> decoded out
                  \------------------ pfc_time (side information) ------------------/
   pfc_regs <-> pfc_sched (queues, completions)    pfc_regs <-> pfc_tbl (slots)
   pfc_bist at the ports: PRBS source -> tx_info, tx_coded -> loopback -> rx_llr, checker on decoded out

Connections
-----------

pfc_regs to pfc_sched
  ``desc_push_valid``, ``desc_push_path`` (0 encoder, 1 decoder) and
  ``desc_push`` (``desc_t``) for one cycle, and ``desc_push_ok`` answers in the
  same cycle. The scheduler refuses a push when the path is in soft reset,
  either queue of the path is full, the slot is not valid, an open chain
  names the other slot, the length is zero, or a decoder tag breaks the tag
  order of "Descriptors and completions" in the interface specification. The
  reference for that order is the tag of the last accepted decoder push,
  held in a register that ``rst_n`` and DEC_SRST clear. pfc_regs answers a
  refused push with SLVERR and counts it in DESC_REFUSED.
  ``cmpl_pop_valid`` and ``cmpl_pop_path`` pop a record. The scheduler
  shows each path's head record (``cmpl_t``), its ready flag and the queue
  levels of ENC_Q_STATUS and DEC_Q_STATUS. Besides ``enc_srst``,
  pfc_regs gives ``enc_srst_next``, the value ENC_SRST will have in the next
  cycle. pfc_sched_enc and pfc_rmtx need it because info TREADY and coded
  TVALID are register outputs that must already be low in the first cycle
  of the soft reset.

pfc_regs to pfc_tbl
  ``tbl_wr_valid``, ``tbl_wr_slot``, ``tbl_wr_index``, ``tbl_wr_data`` and
  ``tbl_commit_valid``/``tbl_commit_slot``, answered in the same cycle by
  ``tbl_error`` (locked slot or reserved index). ``tbl_rd_slot`` and
  ``tbl_rd_index`` carry the TBL_ADDR value of the next cycle, and
  ``tbl_rd_data`` shows that word in the next cycle as it stands before any
  write of that cycle. pfc_tbl reports ``slot_valid``, ``slot_locked`` and
  the generations.

pfc_sched to pfc_tbl
  ``slot_busy[1:0]``: a queued or in-flight frame, or an open chain, names
  the slot. pfc_tbl locks the slot from it.

pfc_tbl to readers
  Each reader has a read port of ``rd_slot`` and ``rd_phase``, answered by a
  ``tbl_row_t`` one cycle later. The per-slot ``tbl_code_t`` (M, T and the
  puncture patterns) is a static output of both slots. Read ports are
  numbered: 0 pfc_sched_enc, 1 pfc_enc, 2 pfc_rmrx, 3 pfc_dec_core,
  4 pfc_dout. Each port returns only the fields of its reader, and the
  other fields of its ``tbl_row_t`` are zero.

  ====  ===============  ================
  Port  Reader           Fields
  ====  ===============  ================
  0     pfc_sched_enc    TAIL
  1     pfc_enc          FWD, TMASK
  2     pfc_rmrx         TAIL
  3     pfc_dec_core     DELAY, BANKMAP
  4     pfc_dout         FWD
  ====  ===============  ================

pfc_sched_enc to pfc_enc to pfc_rmtx
  ``enc_step_t`` from the scheduler (information, fill and tail steps with
  their context), ``code_step_t`` from the encoder. pfc_rmtx raises
  ``enc_frame_done`` with ``enc_frame_term_fail`` when a frame's last beat
  is taken on coded out, and the scheduler completes the record.

pfc_sched_dec to pfc_rmrx
  The oldest open decoder descriptor (``dec_head_valid``, ``desc_t``, its
  ``fresh`` flag and the ``active`` and ``offset`` values of its chain),
  and the entry behind it (``dec_next_valid``, ``desc_t``, ``fresh`` and
  its length modulo T), all driven from registers in pfc_desc_q.
  ``dec_head_bind`` takes the head for the frame now starting, and
  ``dec_head_lost`` completes it as lost. Either makes the entry behind it
  the head in the next cycle. pfc_rmrx builds each step's ``ctx_t`` in its
  step decision (pfc_rmrx_step), and only the encoder path uses
  ``pfc_step_ctx``.

pfc_rmrx to pfc_dec_core and pfc_time
  ``llr_step_t`` with ``valid`` and no ready, D_RX - P cycles after a step's
  slot, where P is the packing allowance of "Step slots". pfc_time delays the side
  information (context, marker, wait and the frame flags) by the core's
  latency, so that it meets the decisions at pfc_dout. Inside pfc_rmrx,
  every accepted half gets a running half index, and pfc_rmrx_store keeps
  its LLRs, marker and arrival cycle at that index in two pfc_ram_1r1w
  banks (even and odd indices, 32 halves each). A beat is one write to each
  bank and a step's u and v one read from each, so the LLRs are written
  once and never move. pfc_rmrx_buf keeps each beat's TUSER bits and half
  index in one pfc_ram_1r1w word (cut flags stay in flops, because a drop
  sets them after the write) and splits beats into a window of half
  records, each with registered comparisons of its tag with the descriptor
  head and the entry behind it. pfc_rmrx_fsq keeps the frame starts of the
  words in the buffer RAM and skips runs of stale frames there.
  pfc_rmrx_bind holds the comparison age, the drop runs and the NO_DESC
  count, and pfc_rmrx_chain the chain position and tail length of the
  head. The decision stage
  (pfc_rmrx_step) binds frames on those comparisons, at most one take per
  slot, and emits each step with the half index of its u half and the
  bound descriptor's rate and slot. pfc_rmrx_issue reads the store at that
  index in the next stage, works out the wait from the arrival cycle read
  with the LLRs, depunctures and saturates, and registers the step for its
  slot. The slot rule therefore runs two cycles after the decision, on the
  decision's steps and soft reset delayed alike.

  The decision and the window shift still close one loop per cycle, but
  the window carries only control bits and an index per half, and the
  decision reads no code table and no counter compare. The following are
  registered a cycle ahead:

  - the need-v bits of the bound frame's present and next step, and of the
    first three steps of the head and of the entry behind it (a bind loads
    the bound frame's pair from the head's bits, and after a take the
    entry's bits serve the new head)
  - the period lengths of the bound frame, the head and the entry behind it
  - flags beside the step and tail counters (data left is 0 or 1, tail
    length is 0 or 1, tail count is one short of the tail length or equal
    to it), and the head's length flags, from which the last data step
    and the last tail step are known

  The record of a close that no step carries still takes its last-step
  flag from the counters, because it is not on the loop. The tail length
  of a head that binds is read from the table row of pfc_rmrx_chain, so a
  zero test of that row remains on the loop.

  We keep the loop short by working out on the registered window
  everything that the consume count only selects: the frame starts that
  can end a drop run from each of the four possible start halves (one-hot,
  so a drop run is a lookup), the beats that each consume count would
  finish and whether the buffer would then still be full, and the NO_DESC
  count of every half as if it were dropped. The NO_DESC count itself is
  taken one cycle later from a registered copy of the window flags and the
  dropped ranges, because the ranges settle late in the cycle.

  A decoder soft reset flushes every beat in the window, the buffer RAM
  and the arrival stages, and no beat is decided while it lasts. NO_DESC
  and OVERRUN count a beat in the cycle in which the input discards it, so
  a flushed beat counts nowhere. The count window W of the specification
  covers the beats that the input had not yet discarded when the reset
  started.

  A half that came through the bypass in the last cycle carries a flag,
  which replaces the slot-age compare of a run start. The window is
  shifted by a five-stage logarithmic shifter, with the appended halves
  placed on the registered count.

  A drop run passes every frame start in the window that is known to have
  no descriptor, also behind a frame that binds in the same cycle, where
  the comparisons with the entry behind the head decide. When that frame
  binds in the cycle after a take, the entry was two behind the head when
  the window's comparisons were registered. Tags follow the order of the
  queue, so the run then passes every frame start that is not behind the
  entry now binding. A frame start with a tag between that entry and the
  one behind it ends the run early.

  Frames with no descriptor that are still in the buffer RAM when a run
  starts would reach the window at one beat per cycle. pfc_rmrx_fsq
  therefore keeps the frame starts of every RAM word in flops beside the
  RAM, with their tags and a stale flag. A frame start is stale when its
  tag is older than a valid head. The head only moves on to later tags and
  a frame start in the RAM cannot be bound, so the flag is sticky and is
  refreshed on the head of every cycle. The read side uses the flags in two
  ways:

  - Behind a stale frame, the leading words whose frame starts are all
    stale are skipped, and the next word is read in the same cycle. Every
    half of them would be dropped for want of a descriptor. The frame of
    the last half that went to the window is tracked for this, and its
    stale flag is taken when it leaves the RAM and not refreshed, because
    that frame may still bind. Words skipped in a cycle do not hold back a
    bypass.
  - The first frame start that is not stale, in the RAM or in the beat
    stored in this cycle, has its comparisons with the head and the entry
    behind it registered. A lost-descriptor take acts on them when no frame
    start in the window meets a descriptor. Without this, lost takes behind
    a packed stream would start two slots late, because every beat then
    goes through the buffer RAM and reaches the window two cycles after a
    bypassed beat would.

  The skipped beats follow the last half that went to the window, which
  carries their number in its record. They are freed for OVERRUN and
  counted in NO_DESC when that half is consumed, as the reference model frees a beat
  of a frame with no descriptor once the beats before it are freed. When
  no such half is left, or it is consumed in the same cycle, they are freed
  and counted at once. A drop whose last accepted beat was skipped sets its
  cut on the carrying half. With no carrying half the skip waits while a
  full buffer decides a beat, so that every cut has a half.

  The overrun decision is kept off the loop. The buffer never holds more
  than ``llr_buf_depth`` beats, so a beat that finds it full is kept only
  when this cycle's consume reaches the end of the oldest beat, which is
  window entry 0 or 1. The full flag comes from registered counts, and
  consume is only compared with 1 or 2. The drop reaches registers, the
  window count and the cut flag behind the shifter, but no input of the
  shifter. The halves of a beat that may bypass the buffer are placed
  before its decision and counted only if it is kept, and the cut of a
  drop is set after the shift on the entry marked as the last half of the
  last kept beat.

pfc_dec_core to pfc_dout
  ``out_valid``, ``out_hard_u``, ``out_hard_v`` and ``out_bank_conflict``,
  exactly L_HEAD + num_proc x (m_max + P_PROC) cycles after the step
  entered. pfc_dout writes the output FIFO L_TAIL cycles later and raises
  ``dec_frame_done`` with the completion record when a frame's last step
  is written. The output FIFO (pfc_dout_fifo) keeps its entries in a
  pfc_ram_1r1w and ends in a registered port stage with two skid entries,
  which count in the FIFO occupancy, so decoded TREADY reaches only that
  stage.

pfc_bist at the stream ports
  pfc_bist sits between the four ports and the paths. It drives
  ``tx_info_*`` into pfc_sched (the PRBS source or information in), splits
  ``tx_coded_*`` from pfc_rmtx between coded out and the loopback, and
  drives ``rx_llr_*`` into pfc_rmrx (the loopback or LLR in). It watches
  decoded out without touching it. pfc_sched_enc shows the open encoder
  frame (``open_valid``, ``open_first``, ``open_last``, ``open_tag`` and
  ``open_drop``) for the step that a beat taken in the current cycle binds
  to, which is the step issued in the next cycle. It counts the data steps
  left in the frame so that ``open_last`` is known a cycle ahead, and the
  source needs no counter of its own to place TLAST. Inside, pfc_prbs_gen and pfc_prbs_chk share the
  leap-ahead network pfc_prbs_step, pfc_crc32 is instantiated once per
  stream with the beat width as its parameter, pfc_bist_lb quantizes the
  loopback beats, and pfc_gng makes the noise. pfc_regs holds the
  configuration registers and gets the statistics from the snapshot
  registers in pfc_bist, which a read of BIST_STATUS loads.

  The CRC folds a beat in three stages. The beat is registered, partial
  sums over 64-bit groups of the beat are registered, and their XOR is
  folded into the register through the constant 32 x 32 matrix of a
  zero beat. Only that last matrix sits in the feedback loop, so the
  384-bit LLR beat costs no more in the loop than a 32-bit one. The
  checker and the ignored-beat counter are padded to the same three
  stages, which keeps every statistic on one edge.

Events
  Every unit drives a ``pfc_events_t`` with pulses in counter order. The top
  ORs them into pfc_regs, which counts them and sets IRQ_STATUS bit i for
  counter i below 15. A DEC_SHORT pulse with ``dec_short_two`` set adds two,
  because a close notice carried on a step that ends its own frame short
  ends two frames in one cycle. pfc_rmrx registers its pulses with the step
  that enters the head, so each of its events counts in the cycle the
  specification names. pfc_dout registers the OFIFO_OVF pulse of its FIFO
  write stage with its record pulses, so that event counts one cycle after
  the write.

  Inside pfc_regs, pfc_regs_axi holds the two-entry AXI4-Lite channel
  buffers and pfc_regs_bist the test-path registers at 0x400 to 0x44C.

Code-table storage
------------------

PARAM and PUNCT are kept in flops. The per-phase words sit in 1R1W RAMs
behind ``pfc_ram_1r1w``, with one copy per read port (``pfc_tbl_copy``)
and one full copy that serves only TBL_DATA (``pfc_tbl_host``). Every
accepted table write goes to all copies in the same cycle. The RAMs have
no write mask, so we keep one table word per RAM word. A reader copy has
one RAM of 2 x t_max rows per word it holds (one per TMASK word and one
per BANKMAP access), and the host copy is one RAM of 16 words per slot
and phase. The shapes, in words x bits, are:

=============  ==========================  ==========================
Copy           Default build               Layout build
=============  ==========================  ==========================
pfc_sched_enc  128 x 9                     32 x 9
pfc_enc        128 x 28, 4 of 128 x 32     32 x 20, 32 x 32
pfc_rmrx       128 x 9                     32 x 9
pfc_dec_core   128 x 28, 8 of 128 x 22     32 x 20, 8 of 32 x 22
pfc_dout       128 x 28                    32 x 20
host           2048 x 32                   512 x 32
=============  ==========================  ==========================

Every reader copy is read in every cycle, and its reader takes the row in
the cycle after the read, so the copies have no read hold. In the default
build each copy RAM is one fakeregfile_128x64 tile, because pfc_tbl_copy
gives the wrapper a threshold of 1,024 bits in place of the build's 4,097.
The layout build keeps its 512-bit threshold, so its 32 x 9 copies stay in
flops and the others are tiles.

A reader reads a slot only while the slot is locked, and a locked slot
is never written, so a row write never meets a read of the same row that
is used. The host copy forwards a word written at the edge at which it is
read. The table words have no reset. ``rst_n`` clears the valid bits and
the generations, and it also clears the flops and FIFO levels that give the
row write its strobe, slot and index. An ``rst_n`` asserted just before an
edge of a table write can therefore store a word at a mixed or zero index,
and each reader copy decodes its own enable, so every table word is
undefined after ``rst_n``.

Completion-queue storage
------------------------

Each completion queue keeps its tags, status words and entry flags in
flops, and the step count (with the corrected and unsatisfied counts on the
decoder path) in a ``pfc_ram_1r1w`` of cmpl_depth words. The counts are
stored at the widths a frame can reach. The step count has 25 bits (2^24 - 1
data and 511 tail steps). The corrected count has log2(2L) bits more and the
unsatisfied count log2(L) bits more, because a step carries two received
bits and one check per lane. A reserve, a drop or an abort writes
no word and clears the entry's flag instead, and a flagless entry reads as
zero counts. The RAM has one write port. The encoder writes its count with
the last-data note and the decoder with the completion, so the two never
meet in one queue. The read address is the head index of the next cycle,
and a word written to the head entry as it is read is forwarded from a
register. The RAM is read in every cycle and has no read hold.

Descriptor-queue storage
------------------------

Each descriptor queue (``pfc_desc_q``) keeps the fields known at the push
(descriptor, completion record, fresh flag, period length, active count and
offset) in a ``pfc_ram_1r1w`` of depth words, 65 bits wide in the default
build. The length remainder and period count arrive a few cycles after the
push from ``pfc_len_mod``, so they stay in flops with the ready flags. In
every macro build the wrapper gets a threshold of 512 bits, so the default
build places each queue in two fakeregfile_32x46 tiles and the layout build
(61 bits, 488 in all) keeps it in flops.

The head and the entry behind it are shown from registers, as the LLR input
needs:

- A push that lands on the head or the entry behind it of the next cycle
  loads that register directly.
- A pop moves the entry behind the head into the head and loads the entry
  behind it from the RAM.
- The RAM is read in every cycle at two entries behind the head of the next
  cycle, so its word is ready for a pop in the following cycle, also for
  pops in consecutive cycles.
- A push into the word being read is forwarded from a register, because the
  tiles do not define a read of a word written at the same edge.
