Synthesis and timing
====================

Prehnite-FEC is synthesized in ASAP7 with the stock OpenROAD flow and timed
after synthesis at the slow corner against one 333 MHz clock. The same
configuration file and constraints serve the default build (``pfc_top``),
the layout build (``pfc_top_layout``, with 4 lanes, 2 processors, m_max 32
and t_max 16) and the units that carry the critical paths.

Setup
-----

The files in ``syn/`` are:

- ``config.mk``, the flow configuration. The top is chosen with
  ``DESIGN_NAME`` and defaults to ``pfc_top``.
- ``constraint.sdc``, the clock and port constraints.
- ``synth.sh``, which runs the flow up to ``1_synth``, then the timing
  report, and prints the summary with the cell count by unit, the run time
  and the peak memory.
- ``timing.tcl``, the post-synthesis timing report.
- ``paths.sh`` and ``paths.tcl``, which time an earlier netlist again and
  group its failing endpoints by unit (see Failing paths).
- ``canonicalize.tcl`` and ``merge_modules.py``, which merge identical
  module copies after elaboration (see Hierarchy).
- ``unit_cells.py``, which sums the hierarchical cell report by unit.
- ``pnr/``, the layout block tops, the flow hooks (``cts.tcl``,
  ``repair.tcl``, ``corners.tcl``), ``run.sh``, ``report.py`` and the
  processor-link check ``link.py`` (see Layout).
- ``units/``, synthesis tops for ``pfc_dproc`` and ``pfc_dctl``. They only
  fix the control word and link types the way ``pfc_dec_core`` does, because
  these two units leave their type parameters at ``logic``. Verilator cannot
  parse these two wrappers, so they are read by the synthesis frontend only.

``make synth`` and ``make synth-layout`` build the two tops, and a unit is
built by naming it:

.. code-block:: sh

   syn/synth.sh pfc_syn_dproc

Results go to ``build/syn``. The cell report is
``reports/asap7/<top>/base/synth_stat.txt``, the timing report
``logs/asap7/<top>/base/1_3_timing.log`` and the ``/usr/bin/time -v``
record of the synthesis ``logs/asap7/<top>/base/synth_time.txt``. Extra
flow variables can follow the top on the command line.

RAM macros
----------

The RTL is read with the define ``PFC_ASAP7_MACROS``, and the layout top
and the layout blocks also get ``PFC_ASAP7_LAYOUT`` from ``config.mk``. The defines set the
default of the ``MACRO_MIN_BITS`` parameter of ``pfc_ram_sp`` and
``pfc_ram_1r1w``, so no other unit changes between builds:

=======================================  ======================  ============
Build                                    Defines                 Macros from
=======================================  ======================  ============
Simulation, lint, ``make elab``          none                    never
Default build and unit tops              ``PFC_ASAP7_MACROS``    4,097 bits
Layout build (``pfc_top_layout``) and    ``PFC_ASAP7_LAYOUT``    512 bits
layout blocks (``pfc_pnr_*``)
=======================================  ======================  ============

Two users lower the threshold of their own instances in the default
build, so that arrays that each sit below 4,097 bits still go to
fakeregfile tiles: the table reader copies of ``pfc_tbl_copy`` from 1,024
bits (one fakeregfile_128x64 tile each) and the descriptor entries of
``pfc_desc_q`` from 512 bits.

Arrays that are not written through the wrappers are inferred memories,
and the flow refuses them above ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits by
default).

A wrapper above its threshold tiles the array with one macro shape. The
shape is the one whose tiling has the smallest footprint, counting the LEF
outline plus the 2 um placement halo on every side of each tile. The
single-port wrapper chooses among fakeram7 64x21, 64x25, 64x28, 128x64,
256x32, 256x34, 256x256 and 2048x39, and the 1R1W wrapper among
fakeregfile 32x46, 64x64 and 128x64. The fakeram7 64x256 is never chosen
because ten 64x28 tiles are smaller, so it is left out. Tiles are stacked
in rows by the upper address bits and placed side by side for width, and
the last column can be wider than the data.

The macro output is unknown after a cycle without a read and changes on a
write. Both wrappers register the read and the row, and pass the macro
output in the cycle after a read. The parameter ``READ_HOLD`` decides the
other cycles:

- With ``READ_HOLD`` 1 (the default) the wrapper holds the last read word
  in flops, at a cost of WIDTH flops and a WIDTH-bit multiplexer.
- With ``READ_HOLD`` 0 it keeps no hold. Its read data is valid only in
  the cycle after a read, and simulation drives it to X in every other
  cycle, so a reader that relies on a held word fails its tests.

Every RAM of the decoder processor (pre store, post store, DM store and
both lines) is read only in the cycle after its read and is built without
the hold. One processor at the layout configuration (4 lanes, m_max 32,
t_max 16) measured before and after:

===========================  =========  ========  ================  ===========
Processor RAMs               Cells      Macros    Area (um2)        WC slack
===========================  =========  ========  ================  ===========
with the hold (6cf154b)      23,896     61        7,617             +1,764 ps
without the hold             21,237     61        7,208             +1,773 ps
===========================  =========  ========  ================  ===========

The pre store saves 1,272 cells, the post store 1,365 and the DM store and
lines 854. The registers that the DM read and the lines gained (see Read
during write) add 349 cells to the processor's own logic, and the CNU and
VNU, whose RTL did not change, map to 483 more cells. The runs are
``syn/synth.sh pfc_syn_dproc SYNTH_HIERARCHICAL=1 "VERILOG_DEFINES=-D
PFC_ASAP7_MACROS -D PFC_ASAP7_LAYOUT"``. ``config.mk`` sets
``PFC_ASAP7_LAYOUT`` only for ``pfc_top_layout``, so the define is passed
by hand, and with it ``pfc_syn_dproc`` takes the layout configuration.

Read during write
~~~~~~~~~~~~~~~~~

The platform does not define what a fakeregfile read returns when the same
word is written at the same edge. We read the Liberty views
(``lib/NLDM/fakeregfile_*.lib``), the LEF views and the Verilog models in
``verilog/`` of the ASAP7 platform:

- The Liberty memory groups name the address pin of each port and nothing
  else about their interaction. The LEF views are physical only.
- The model of fakeregfile_32x46 is the only one with the pins of its
  Liberty and LEF views. Both of its ports update at the same edge, so it
  returns the old word. It does not compile as shipped, it ORs the write
  data into the stored word and it ignores ``wmask_in``, so it is not taken
  as the definition of the macro.
- The models of fakeregfile_64x64 and fakeregfile_128x64 have the
  single-port pins of a fakeram7 and match neither of their views.

The polarity of ``wmask_in`` is not given either. The wrappers drive it
high, and the macro models take a high bit as written.

No unit may therefore depend on the word a same-word read returns. In
simulation the behavioral array of ``pfc_ram_1r1w`` (outside
``SYNTHESIS``) and the fakeregfile models return X for such a read, so a
remaining dependence fails a test. Synthesis and the proofs read the
behavioral array with the old word.

The decoder core never issues such a read:

- ``pfc_dline`` keeps its ring depth of DELAY - 1 words, writes the pointer
  word and reads the word after it, and registers the read data to make up
  the last cycle of the delay.
- The DM store of ``pfc_dproc`` is read from the processor's input link, a
  cycle before the step's own write. The write beside it belongs to the
  step before, which names the same word only for M = 1 or m_max + 1,
  neither of them legal (see ``doc/decoder.rst``).

``pfc_time`` reads one word ahead of its write as well.

We checked both directions on copies of the design. With the DM store read
in cycle 1 beside its own step's write, as before, ``tb_pfc_dproc`` fails
on a wrong message (run ``u_small_write_drop``, step 9). With fakeregfile
models that return the old word, ``tb_pfc_ram`` fails on the two macro
forms of every 1R1W shape.

Macro models
~~~~~~~~~~~~

``dv/macros/`` holds simulation models of every macro the wrappers use
(``fakeram7_*`` and ``fakeregfile_*``, on the shared models
``pfc_fakeram_model`` and ``pfc_fakeregfile_model``). The models follow
the pins of the Liberty views and drive their output to X after every
cycle without a read, which Verilator turns into random bits under
``--x-assign unique``.

The unit test ``tb_pfc_ram`` (``make unit UNIT=pfc_ram``) runs each wrapper
in four forms on the same random traffic: macro tiles on the models
(``MACRO_MIN_BITS`` 1) and the behavioral array (0), each with
``READ_HOLD`` 1 and 0. Every form is checked against a reference array in
the testbench:

- In the cycle after a read, every form returns the word read.
- In other cycles, the forms with the hold return the last word read, and
  the forms without it must differ from that word in at least 99% of
  those cycles.
- After a 1R1W read of the word written at the same edge, every form must
  return neither the old nor the new word.

It covers 12 single-port and 6 1R1W shapes, including multi-row and padded
tilings and non-power-of-two depths, and checks that each wrapper picks
the expected tile shape. Each macro model records its instance path when
it is built, so the testbench also counts the macros of every macro form
and compares the count with the rows times the columns that the expected
shape needs for that depth and width. Reads, cycles without a read and same-word reads
are each checked at least a thousand times per shape (a hundred for
same-word reads).

Hierarchy
---------

The slang frontend gives every instance its own module, so the twelve
processors arrive as twelve copies of every unit below them.
``canonicalize.tcl`` writes the elaborated design, and ``merge_modules.py``
merges copies that are identical apart from their name, source attributes
and generated serial numbers, bottom up. At the default size this leaves
one module for each unit below ``pfc_dproc``. The twelve ``pfc_dproc``
shells stay apart because their ``INDEX`` parameter differs, but they hold
only the activity compare and the links.

Both make targets synthesize with ``SYNTH_HIERARCHICAL=1``. Modules above a
size limit keep their hierarchy, so each is mapped once however many times
it is used, and smaller ones are merged into their parent. The limit is
the platform default (1,000 NAND2 equivalents) for ``make synth`` and
20,000 for ``make synth-layout`` (see Known issues). Constants and unused
outputs are not optimized across the kept boundaries.

``synth.sh`` prints the cells by unit from the stat report with
``unit_cells.py``. A unit is a kept module directly below the top (below
``u_top`` for the layout build), with its submodules included, and the
logic of merged units is counted with the top as glue.

Constraints
-----------

=====================  =========  =========================================
Constraint             Value      Applies to
=====================  =========  =========================================
Clock period           3003 ps    ``clk``
Input delay, max       600.6 ps   every input except ``clk`` (20% of the
                                  period)
Input delay, min       60.1 ps    every input except ``clk`` (2%)
Output delay, max      600.6 ps   every output (20%)
Output delay, min      0 ps       every output
Driving cell           BUFx2      every input except ``clk``
Output load            4 fF       every output
False path             from       ``rst_n``, up to placement only
=====================  =========  =========================================

Port delays are fractions of the period, so a layout block's ports are
budgeted as the top's are.

``rst_n`` is asserted asynchronously and released by a synchronizer outside
the block. Its net stays unbuffered through synthesis and placement, so its
recovery and removal are excluded from timing until then. At the start of
CTS, ``syn/pnr/cts.tcl`` removes the false path, after the placement
resizer has buffered the net like any other, and every later repair and
report times recovery and removal from ``rst_n`` with its port delays. This
is the only timing exception. The post-synthesis figures below are
therefore without reset timing.


Results
-------

The figures below are post-synthesis. The clock is ideal and no wire
parasitics are applied, so placed slack will be lower. Cells are standard
cells, with the RAM macros counted apart, and area is the OpenROAD design
area including macros. Worst slack is setup at WC over every path. Run time
and peak memory are from ``/usr/bin/time -v`` around the flow's ``synth``
target (elaboration, Yosys and the netlist read into OpenROAD), without the
timing report. Run time depends on the load of the machine. The
layout runs of 39d174b and 2c2a0fb shared it with the full build's
timing report and other jobs, and took 5 to 8 min longer than the others.

.. list-table::
   :header-rows: 1
   :widths: 14 18 12 8 10 10 10 18

   * - Top
     - RTL
     - Cells (macros)
     - Area (um2)
     - WC worst slack (ps)
     - Run time
     - Peak memory
     - Command
   * - ``pfc_top``
     - main at e9ab2ef (registered descriptor head, time line with its own
       read pointer, every RAM hold kept)
     - 2,920,195 (2,658)
     - 843,133
     - -2,402.6
     - 1 h 03 min 54 s
     - 7.2 GB
     - ``make synth``
   * - ``pfc_top``
     - main at e2455ac (LLR input rebuilt around the indexed half store)
     - 2,184,653 (2,680)
     - 740,781
     - +319.7
     - 1 h 47 min 14 s
     - 5.8 GB
     - ``make synth``
   * - ``pfc_top``
     - main at 19869a3 (NO_DESC walk over five cycles, OVERRUN at a soft
       reset)
     - 2,183,590 (2,680)
     - 740,570
     - +329.5
     - 1 h 04 min 40 s
     - 5.7 GB
     - ``make synth``
   * - ``pfc_top``
     - main at 9695550 (shorter LLR-input loop, hold-free RAM readers,
       table copies and descriptor entries in tiles, smaller noise
       generator)
     - 2,215,665 (2,680)
     - 743,875
     - +159.9
     - 41 min 34 s
     - 5.8 GB
     - ``make synth``
   * - ``pfc_syn_rmrx``
     - 6cf154b (LLR input before the shorter loop)
     - 31,959 (3)
     -
     - -2,298.4
     -
     -
     - ``syn/synth.sh pfc_syn_rmrx SYNTH_HIERARCHICAL=1 "VERILOG_DEFINES=-D PFC_ASAP7_MACROS -D PFC_ASAP7_LAYOUT"``
   * - ``pfc_syn_rmrx``
     - e772454 (beat control words in the buffer RAM, consume by lookup,
       logarithmic window shift)
     - 30,780 (3)
     -
     - -101.0
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - LLRs in the indexed half store, read after the decision
     - 25,444 (3)
     -
     - -163.7
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - need-v bits, period lengths and end predicates registered a cycle
       ahead
     - 22,138 (3)
     -
     - -70.2
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - overrun decision off the loop, full flag from registered counts
     - 22,275 (3)
     -
     - +80.1
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - beats in the arrival stages decided for OVERRUN at a decoder soft
       reset
     - 22,869 (3)
     -
     - +141.7
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - drop runs behind a binding frame on the comparisons with the entry
       behind the head, and lost-descriptor takes on the first frame start
       behind the window
     - 23,169 (3)
     - 2,963
     - +147.3
     - 8 min 55 s
     - 0.35 GB
     - as above
   * - ``pfc_syn_rmrx``
     - main at 21329f7 (NO_DESC count at a soft reset over the window and
       the arrival stages)
     - 22,784 (3)
     -
     - -88.4
     -
     -
     - as above
   * - ``pfc_syn_rmrx``
     - main at bd561b4 (OVERRUN at a soft reset and the frame start behind
       the window together)
     - 23,321 (3)
     -
     - +54.6
     - 4 min 5 s
     - 0.35 GB
     - as above
   * - ``pfc_syn_rmrx``
     - d0fb977 (NO_DESC reset count walking the steps ahead and the stored
       beats, in one cycle)
     - 26,742 (3)
     -
     - -1,698.9
     - 3 min 32 s
     - 0.36 GB
     - as above
   * - ``pfc_syn_rmrx``
     - main at 0369167 (the same walk over five cycles)
     - 26,520 (3)
     - 3,367
     - +236.3
     - 1 min 55 s
     - 0.36 GB
     - as above
   * - ``pfc_syn_rmrx``
     - d6bc011 (stale frames skipped in the buffer RAM, frame starts and
       tags of the RAM words in flops)
     - 32,726 (3)
     - 4,180
     - +60.1
     - 9 min 28 s
     - 0.38 GB
     - as above
   * - ``pfc_syn_rmrx``
     - main at 41bde95 (the same with the NO_DESC walk changes: a soft
       reset during the walk, three need-v bits, chain breaks and cuts)
     - 32,974 (3)
     - 4,220
     - +64.4
     - 6 min 32 s
     - 0.38 GB
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - half store, need-v bits registered
     - 35,916 (10)
     -
     - -172.8
     -
     -
     - ``syn/synth.sh pfc_syn_rmrx SYNTH_HIERARCHICAL=1``
   * - ``pfc_syn_rmrx`` at 32 lanes
     - overrun decision off the loop
     - 30,538 (10)
     -
     - +8.4
     -
     -
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - main at 21329f7
     - 31,153 (10)
     -
     - +45.8
     - 2 min 52 s
     - 0.37 GB
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - main at bd561b4
     - 32,180 (10)
     -
     - +112.2
     - 1 min 54 s
     - 0.38 GB
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - d0fb977 (reset walk in one cycle)
     - 35,221 (10)
     -
     - -1,698.9
     - 2 min 3 s
     - 0.38 GB
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - main at 0369167
     - 35,007 (10)
     - 5,353
     - +259.8
     - 1 min 42 s
     - 0.38 GB
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - 123fcac (stale-frame skip and the first NO_DESC walk changes)
     - 41,561 (10)
     -
     - +51.5
     - 2 min 1 s
     -
     - as above
   * - ``pfc_syn_rmrx`` at 32 lanes
     - main at 41bde95
     - 41,623 (10)
     - 6,220
     - -5.9
     - 6 min 9 s
     - 0.40 GB
     - as above
   * - ``pfc_top_layout``
     - main at 6cf154b (RAM wrappers with the ``READ_HOLD`` parameter,
       every hold kept)
     - 161,246 (144)
     - 33,312
     - -935.2
     - 34 min 46 s
     - 0.71 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``
     - main at 2c2a0fb (registered descriptor head, registered info TREADY
       and coded-out port, smaller completion queues)
     - 162,668 (144)
     - 33,405
     - -462.9
     - 22 min 27 s
     - 0.71 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``
     - 39d174b (LLR input that shows the descriptor head from registers,
       before it was merged)
     - 166,302 (142)
     - 33,876
     - -417.4
     - 19 min 35 s
     - 0.72 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``
     - main at 629a6f4 (as 1662876 with the open-frame change in
       ``pfc_sched_enc``)
     - 167,339 (142)
     - 33,947
     - -2,089.2
     - 14 min 28 s
     - 0.72 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``
     - main at 1662876 (table rework, test path, staged ``pfc_rmrx``,
       registered ports, output FIFO in RAM), flow memory guard
     - 166,067 (142)
     - 33,839
     - -1,774.1
     - 16 min 52 s
     - 0.72 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``
     - main at bb0d70a (table rework, test path)
     - 184,887 (141)
     - 36,108
     - -1,008.8
     - 13 min 23 s
     - 0.76 GB
     - ``make synth-layout``
   * - ``pfc_top_layout``, flat
     - as above
     - 168,555 (139)
     - 34,071
     - -365.3
     - 14 min 56 s
     - 0.78 GB
     - ``syn/synth.sh pfc_top_layout SYNTH_MEMORY_MAX_BITS=32768 FLOW_VARIANT=flat`` (at bb0d70a)
   * - ``pfc_syn_dproc``
     - main at 629a6f4
     - 155,027 (216)
     - 57,120
     - +1,595.8
     - 16 min 31 s
     - 1.03 GB
     - ``syn/synth.sh pfc_syn_dproc``
   * - ``pfc_time``
     - ddee9b0 (read pointer in its own register)
     - 3,363 (39)
     - 11,280
     - +1,061.0
     - 52 s
     - 0.31 GB
     - ``syn/synth.sh pfc_time``
   * - ``pfc_time``
     - 971d7ab (read address formed from the write pointer)
     - 3,631 (39)
     - 11,298
     - -439.2
     - 28 s
     - 0.31 GB
     - ``syn/synth.sh pfc_time``
   * - ``pfc_top``
     - main at 9adbc25 (RTL as at 629a6f4)
     - 2,878,578 (2,658)
     - 839,421
     - -2,880.7
     - 55 min 22 s
     - 7.3 GB
     - ``make synth``
   * - ``pfc_top``
     - main at d1eb5f0, earlier code table and tile rule
     - 2,976,730 (1,020)
     - 957,610
     - -928.1
     - 1 h 11 min
     - 7.6 GB
     - ``make synth``

Hold slack before clock tree synthesis is -2.3 ps at BC in every run. At
629a6f4 it is on the data pins of fakeregfile_32x46 tiles, whose 50 ps
hold exceeds the clock-to-output delay of the flop that drives them. The
flow repairs hold after the clock tree is built.

Layout build by unit
~~~~~~~~~~~~~~~~~~~~

On the final RTL (97048aa), ``make synth-layout`` gives 142,208 standard
cells and 146 macros and meets 333 MHz at WC with +622.4 ps and no failing
endpoint. The worst path runs from the window count of ``pfc_rmrx_buf`` to
its finished-beat count. The hold slack at BC before clock tree synthesis
is -2.3 ps, as in every earlier run. The flow's synthesis took 4 min 43 s
beside layout runs, with a 0.67 GB peak. On the release RTL (5312e72) the
same target gave 141,786 cells and +622.4 ps. By kept module below
``u_top`` on the final RTL:

=====================  ===========  =======
Unit                   Cells        Macros
=====================  ===========  =======
``pfc_dproc`` 0        19,983       61
``pfc_dproc`` 1        20,463       61
``pfc_gng``            23,867       0
``pfc_rmrx``           28,648       3
``pfc_sched``          20,648       2
``pfc_tbl``            4,137        16
glue in ``pfc_top``    24,462       3
total                  142,208      146
=====================  ===========  =======

Cells of ``make synth-layout`` at 2c2a0fb by kept module below ``u_top``.
The decoder core shell with its controller, the registers, encoder,
packer, output, time line, the rest of ``pfc_rmrx`` and the test path
outside the noise generator fall below the 20,000 limit and are counted in
the glue.

=====================  ===========  =======
Unit                   Cells        Macros
=====================  ===========  =======
``pfc_dproc`` 0        24,523       61
``pfc_dproc`` 1        24,692       61
``pfc_gng``            36,845       0
``pfc_rmrx_buf``       25,375       1
``pfc_sched``          19,497       2
``pfc_tbl``            4,183        16
glue in ``pfc_top``    27,553       3
total                  162,668      144
=====================  ===========  =======

The layout build is 2.7 times the 60,000-cell budget. The noise generator
alone is 36,845 cells (about 4,600 per sample), and each processor keeps
about 25,000 cells of logic and pipeline flops once its arrays are macros.
No array above 4,096 bits is left outside the wrappers, so both targets now
run with the flow's default memory guard.

Full build
~~~~~~~~~~

The default build on the release RTL (bb5d863) meets 333 MHz at WC after synthesis with
+142.9 ps and no failing endpoint, on the same worst path as the run at
0cff33a below (window count to window of ``pfc_rmrx_buf``). It has
2,109,725 standard cells and 2,680 macros, and the LLR input is 37,860 of
them. Synthesis took 41 min 46 s with a 5.6 GB peak, at low priority on a
machine that ran the CI targets at the same time. The final RTL differs
from it in the descriptor queue and the noise seed load and was not
synthesized at this size.

The default build at 0cff33a, the last run of ``make synth``, meets
333 MHz at WC after synthesis with +142.9 ps and no failing endpoint. Its
RTL is the release one except that the decoder head stages later became a
module of their own (``pfc_dec_head``) with the same logic, and one
condition of ``pfc_rmrx_buf`` (the hold of a stale frame start behind a
bound frame with no complete step) changed by one term. It has
2,106,634 standard cells and 2,680 macros, and the LLR input is 37,849 of
them. The hold slack at BC before clock tree synthesis is -2.3 ps.
Synthesis took 18 min 27 s with a 5.6 GB peak, the timing report about
3 min and ``syn/paths.sh`` about 5 min, on a machine shared with
simulation jobs. With ``SLACK_MAX=1500`` it finds 1,320
endpoints within 1,500 ps of the clock. The worst path into each unit is:

======================================  =========  =====================
End unit                                Endpoints  Worst slack (ps)
======================================  =========  =====================
``pfc_rmrx_buf``                        682        +142.9
``pfc_regs``                            33         +302.6
``pfc_sched`` completion queue          198        +454.5
``pfc_rmrx_buf`` frame-start store      6          +495.3
``pfc_rmrx_buf`` buffer RAM wrapper     43         +525.4
``pfc_rmrx_step``                       6          +759.6
``pfc_sched`` descriptor queue          169        +830.5
``pfc_rmrx_issue``                      1          +871.8
``pfc_tbl`` host copy                   1          +965.5
``pfc_rmrx_chain``                      23         +1,041.2
``pfc_time``                            9          +1,088.8
``pfc_rmrx_bind``                       12         +1,125.3
``pfc_bist`` noise generator            5          +1,488.9
======================================  =========  =====================

Every path into the LLR input, the queues of ``pfc_sched`` and the worst
ones into ``pfc_regs`` now start in the window and buffer state of
``pfc_rmrx_buf``, and none starts in the descriptor queue, because the
decision reads the head only through compares registered a cycle ahead.
The worst path runs from the window count to the window. The other
endpoints start in the AXI4-Lite write FIFOs of ``pfc_regs`` (into the
host table copy and ``pfc_regs``), in ``pfc_time``, in ``pfc_regs`` and in
the noise generator. Units not in the table have no endpoint within
1,500 ps.

The default build at 19869a3, the last run of ``make synth``, meets
333 MHz at WC after synthesis with +329.5 ps. It has 2,183,590 standard
cells and 2,680 macros, and the LLR input is 34,643 of them. Synthesis took
1 h 04 min 40 s with a 5.7 GB peak. The timing report peaks at 9.4 GB, and
its first run was killed for memory beside a place-and-route run, so it
was run again alone from the same netlist. ``syn/paths.sh`` with
``SLACK_MAX=1500`` finds 1,203 endpoints within 1,500 ps of the clock. The
worst path into each unit is:

======================================  =========  =====================
End unit                                Endpoints  Worst slack (ps)
======================================  =========  =====================
``pfc_regs``                            51         +329.5
``pfc_sched`` completion queue          198        +379.7
``pfc_rmrx_buf``                        589        +631.3
``pfc_rmrx_step``                       5          +717.4
``pfc_rmrx_bind``                       17         +729.1
``pfc_sched`` descriptor queue          169        +748.1
``pfc_rmrx_issue``                      1          +891.5
``pfc_rmrx_chain``                      14         +990.3
``pfc_tbl`` host copy                   66         +994.6
``pfc_time``                            12         +1,167.7
``pfc_bist`` noise generator            81         +1,455.9
======================================  =========  =====================

The paths into the LLR input, the queues of ``pfc_sched`` and the worst
ones into ``pfc_regs`` start in the descriptor queue of ``pfc_sched``.
Units not in the table (the decoder core, the encoder, ``pfc_dout`` and
the rest of ``pfc_bist``) have no endpoint within 1,500 ps. The LLR input changed after 19869a3 (the stale-frame skip and
the NO_DESC walk changes), and the full build was not synthesized again.

The default build at e2455ac meets 333 MHz at WC after
synthesis with +319.7 ps and no failing endpoint. It has 2,184,653
standard cells and 2,680 macros, and the LLR input is 30,361 of them
(84,361 before its rebuild). The worst path still runs from the window
count of ``pfc_rmrx_buf`` into an event counter of ``pfc_regs``. The hold
slack at BC before clock tree synthesis is -2.3 ps. Synthesis took
1 h 47 min with a 5.8 GB peak on a heavily shared machine. ``syn/paths.sh``
with ``SLACK_MAX=600`` finds 91 endpoints within 600 ps of the clock, down
from 3,803. They run from the LLR input into the event counters of
``pfc_regs`` (11, worst +319.7 ps) and the completion-queue backlog of
``pfc_sched`` (6, worst +424.9 ps), and from ``pfc_sched`` into the LLR
input (74, worst +431.6 ps).

The default build at 9695550 meets 333 MHz at WC after synthesis, with a
worst setup slack of +159.9 ps and no failing endpoint. It has 2,215,665
standard cells and 2,680 macros, and the hold slack at BC before clock
tree synthesis is -2.3 ps. Synthesis took 41 min 34 s with a 5.8 GB peak,
on a machine shared with other jobs. ``syn/paths.sh`` with
``SLACK_MAX=600`` finds 3,803 endpoints within 600 ps of the clock, and
every one of them starts in the LLR input. They end in the window and
buffer state of ``pfc_rmrx_buf`` (3,776, worst +241.5 ps), in the event
counters of ``pfc_regs`` (21, worst +159.9 ps) and in the completion-queue
backlog of ``pfc_sched`` (6, worst +262.8 ps). Every path that starts in
another unit passes by more than 600 ps. By unit:

=====================  ===========  =======
Unit                   Cells        Macros
=====================  ===========  =======
``pfc_dec_core``       1,768,593    2,592
``pfc_bist``           226,577      0
``pfc_rmrx``           84,361       10
``pfc_enc``            48,221       0
``pfc_dout``           41,913       2
``pfc_cmpl_q`` x 2     18,192       0
``pfc_desc_q`` x 2     8,386        4
``pfc_regs``           7,759        0
``pfc_sched_enc``      3,515        0
``pfc_rmtx``           1,809        0
RAM tiles              4,410        72
glue in ``pfc_top``    1,929        0
total                  2,215,665    2,680
=====================  ===========  =======

The table copies are in the RAM tiles. The run before, at e9ab2ef, had
2,920,195 standard cells and 2,658 macros, with a TNS of -10,296,002 ps and a hold slack of -2.3 ps at BC
before clock tree synthesis. Synthesis took 1 h 03 min 54 s with a 7.2 GB
peak, on a machine shared with eight other jobs. The 30 worst endpoints
are all in the LLR input. The worst path runs from the window count of
``pfc_rmrx_buf`` through the decision of ``pfc_rmrx_step`` into the
no-descriptor count of ``pfc_rmrx_bind`` (-2,402.6 ps), and the rest end
in the beat control words of ``pfc_rmrx_buf`` (-2,253.7 ps). The
descriptor-head family of 9adbc25 is gone. ``syn/paths.sh`` was not run
on this netlist, so failing endpoints outside the 30 reported are not
grouped. By unit:

=====================  ===========  =======
Unit                   Cells        Macros
=====================  ===========  =======
``pfc_dec_core``       2,095,623    2,592
``pfc_bist``           322,742      0
table copies           283,635      0
``pfc_rmrx``           74,847       9
``pfc_enc``            48,221       0
``pfc_dout``           41,851       2
``pfc_cmpl_q`` x 2     18,192       0
``pfc_desc_q`` x 2     15,488       0
``pfc_regs``           7,542        0
table host copy        1,169        16
``pfc_time`` RAM       3,606        39
other                  7,279        0
total                  2,920,195    2,658
=====================  ===========  =======

Since this run the table copies and the descriptor entries have moved into
fakeregfile tiles (``pfc_tbl`` synthesized alone at the default
configuration is 3,316 cells and 33 macros, +859.1 ps), every processor RAM
has lost its read hold, the noise generator is about 30% smaller and the
LLR-input loop is shorter (``pfc_syn_rmrx`` from -2,298.4 ps to -101.0 ps).
The run at 9695550 above has all of these changes.

The earlier run at 9adbc25 had 2,878,578 standard cells and 2,658
macros, a TNS of -12,334,886 ps and a hold slack of -2.3 ps at BC before
clock tree synthesis. By unit:

=====================  ===========  =======
Unit                   Cells        Macros
=====================  ===========  =======
``pfc_dec_core``       2,061,195    2,592
``pfc_bist``           324,643      0
table copies           280,998      0
``pfc_rmrx``           64,879       9
``pfc_enc``            48,320       0
``pfc_dout``           42,307       2
``pfc_cmpl_q`` x 2     27,368       0
``pfc_desc_q`` x 2     10,470       0
``pfc_regs``           7,566        0
table host copy        1,002        16
``pfc_time`` RAM       3,605        39
other                  6,225        0
total                  2,878,578    2,658
=====================  ===========  =======

The twelve processors hold 216 macros and about 170,000 cells each. The
17 reader copies of the code tables are 1,152 to 4,096 bits each, below
the 4,097-bit threshold of this build, so they are kept in flops and take
281,000 cells (one fakeregfile_128x64 tile each would replace them).

Synthesis took 55 min 22 s: 42 s for elaboration and the copy merge,
51 min 36 s in Yosys with a 1.8 GB peak (ABC took 78% of it), and
2 min 49 s for the netlist read into OpenROAD with a 7.3 GB peak. The
timing report gave area, worst slack, TNS and hold after 12 min, and was
then stopped by the kernel for lack of memory at 12.4 GB, in a
register-to-register search over every register that ``timing.tcl`` no
longer makes. The present ``timing.tcl`` was then run alone on the same
netlist and gave the same figures, with the descriptor-head family in all
30 worst endpoints, in 6 min 22 s at a 12.0 GB peak. The failing paths
were grouped with ``syn/paths.sh`` on the same netlist (see Failing
paths).

Decoder processor
~~~~~~~~~~~~~~~~~

One processor at the default configuration (``pfc_syn_dproc``, 32 lanes,
m_max 128) meets 333 MHz at WC with +1,595.8 ps of slack and no failing
endpoint. Both edges of the processor are registered, so the port delays
of the unit top do not limit it. The worst path in each part is:

===============================  ==========  ==============================
Part                             Slack (ps)  Worst path
===============================  ==========  ==============================
Check node, first stage          +1,595.8    ``cnu_in_q`` to ``stage1_q``
Post-store read enable           +1,724.7    ``e2_line_q`` to a macro
Variable node and bypass         +1,802.2    ``bypass_match_q`` to
                                             ``out_link``
Delay-line pointer               +1,961.7    ``ptr_q`` to ``ptr_q``
Pre-store addresses              +2,065.3    ``s1_go_q`` to a macro
===============================  ==========  ==============================

The first check-node stage arrives at 1,389 ps in 28 cells, so the
two-stage check node leaves room for wires.

Failing paths
~~~~~~~~~~~~~

``syn/paths.sh`` times the netlist of an earlier run again, without
synthesis, and groups every failing setup endpoint at WC by the units of
its start and end. With ``SLACK_MAX`` set (in ps) it also groups the
endpoints that pass by less than that, which shows the worst path of each
unit family in a design with no failing path. It takes the top and the flow variables of that run:

.. code-block:: sh

   syn/paths.sh pfc_top_layout SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=20000

The report is ``logs/asap7/<top>/base/1_4_paths.log``. It lists each family
with its endpoint count, worst slack and TNS, and the units that its worst
path passes. ``EXCLUDE_START`` leaves out startpoints (register clock pin
patterns), and ``MASK_THROUGH`` masks every path through the cells that
match its patterns, so that the families behind a known one can be seen.
Both act on this report only. Cells merged into a parent module carry no
unit name and are reported as ``top``.

In the layout build at 629a6f4, all 3,861 failing endpoints start in the
decoder descriptor queue:

=================================  =========  ===========  ============
End unit                           Endpoints  Worst (ps)   TNS (ps)
=================================  =========  ===========  ============
``pfc_regs`` (DEC_LOST counter)    33         -2,089.2     -51,945
``pfc_cmpl_q``                     1,718      -1,819.0     -2,218,424
``pfc_desc_q``                     11         -1,156.8     -12,069
``pfc_rmrx`` and its stages        20         -1,072.1     -16,721
``pfc_rmrx_buf``                   2,079      -854.2       -1,682,511
=================================  =========  ===========  ============

Every one of them passes the overrun and bind decision of
``pfc_rmrx_buf``. With the descriptor queue left out as a start, the same
endpoints fail from the buffer's own window count, and with the buffer
registers also left out, from the static puncture pattern of ``pfc_tbl``.
With the descriptor queue left out and every path through
``pfc_rmrx_buf`` masked, 12 endpoints still fail, all on the frame
decision of ``pfc_rmrx``: the no-descriptor count in ``pfc_rmrx_bind``
(-299.9 ps), the DEC_LOST counter through the descriptor take (-207.2 ps)
and an event flag of ``pfc_rmrx_issue`` (-155.7 ps). No other unit has a
failing endpoint in this build.

In the default build at 9adbc25, 6,683 endpoints fail. The report took
20 min 20 s and 12.0 GB on the same netlist:

=========================================  =========  ==========  ==========
Family                                     Endpoints  Worst (ps)  TNS (ps)
=========================================  =========  ==========  ==========
Descriptor head into ``pfc_regs``          33         -2,880.7    -81,022
Descriptor head into ``pfc_cmpl_q``        1,718      -2,684.1    -3,918,376
Descriptor head into ``pfc_rmrx``, queue   4,812      -2,108.8    -8,329,658
``pfc_time`` write pointer                 3          -270.9      -813
``pfc_time`` RAM read address              117        -42.9       -5,017
=========================================  =========  ==========  ==========

No endpoint in a processor or in the shared controller fails.

The time line of the default build is 13 rows of three fakeregfile_128x64
tiles. Its write pointer drives the write address of all 39 tiles and,
through the increment that forms the read address, their read address
too. Before placement these nets are unbuffered, so the pointer's own
increment and the read address fail. The read pointer is now a register
of its own, one word ahead of the write pointer, which takes the increment
off the read address and halves the load on each pointer bit. Synthesized
alone at the default configuration (``syn/synth.sh pfc_time``), the time
line went from -439.2 ps to +1,061.0 ps. The full build has not been run
with this change.

The LLR input at 39d174b shows the descriptor head from registers, and the
descriptor-head family is gone in its layout build. Its 2,069 failing endpoints are
all in ``pfc_rmrx_buf``, and 2,067 of them are window bits. The worst path
runs from the buffer's window count through the decision stage of
``pfc_rmrx`` (37 cells, to 2.04 ns) back into the window shift select
(31 cells), and arrives at 3,401 ps.

On main at 2c2a0fb, with that change merged, 2,111 endpoints fail and all
of them start at the window count of ``pfc_rmrx_buf``. 2,099 end in the
window itself (-462.9 ps), 9 in the DEC_LOST counter through the
descriptor take (-289.4 ps), and one each in the input RAM write enable,
an event flag of ``pfc_rmrx_issue`` and the completion backlog
(-39.8 ps).

Layout
------

The layout build (4 lanes, 2 processors, m_max 32, t_max 16) is placed and
routed unit by unit, because at 161,246 cells (``make synth-layout`` at
6cf154b) it is well past what one routed run takes on our machines. Each
block is its own top (``DESIGN_NAME``) with the layout configuration, and
every block is run from the same ``config.mk`` and ``constraint.sdc`` as synthesis. The
block tops in ``syn/pnr/`` hold one instance of their unit with
``PFC_CFG_PNR`` and the unit's own ports, and nothing else. Every block is
read with ``PFC_ASAP7_LAYOUT``, so arrays from 512 bits go to macros
exactly as in ``make synth-layout``.

===================  =====================  ================================
Block                Top                    Contents
===================  =====================  ================================
``pfc_dproc``        ``pfc_pnr_dproc``      one decoder processor with its
                                            RAM macros
``pfc_dec_head``     ``pfc_pnr_dec_head``   ``pfc_dctl`` and the head stages
                                            (``pfc_dec_head``)
``pfc_bist``         ``pfc_pnr_bist``       noise generator, PRBS, CRC-32,
                                            loopback
``pfc_rmrx``         ``pfc_pnr_rmrx``       LLR input
``pfc_tbl``          ``pfc_pnr_tbl``        code tables and reader copies
``pfc_sched``        ``pfc_pnr_sched``      descriptor and completion queues
``pfc_enc``          ``pfc_pnr_enc``        encoder
``pfc_rmtx``         ``pfc_pnr_rmtx``       puncturer and packer
``pfc_dout``         ``pfc_pnr_dout``       decoded output and its FIFO
``pfc_time``         ``pfc_pnr_time``       marker and tag time line
``pfc_regs``         ``pfc_pnr_regs``       AXI4-Lite registers
===================  =====================  ================================

The decoder core is split into two blocks, as the plan allows past 40,000
cells, because the whole core failed three times in the flow (see Layout
results). ``pfc_dec_head``
holds the controller, the LLR stages and the link register into
processor 0, and ``pfc_dec_core`` is left with the head and the chain of
processors. Only processor 0 is placed. Processor 1 differs from it in the
constant of its activity compare alone (``INDEX``), so the routed
``pfc_dproc`` stands for both.

The only logic of ``pfc_top`` outside its units, the OR of the five event
vectors into ``pfc_regs``, is in no block.

Block constraints
~~~~~~~~~~~~~~~~~

Each block takes the port delays of the Constraints table on all of its
ports, with separate minimum and maximum values. A port between two units
is therefore assumed to be driven by 20% of the period and to be needed
20% before the next edge. This holds where the sending unit drives the port
from a flop or a short cone. A combinational path that runs through two
units is longer than the two budgets and is timed only in the whole build
of ``make synth-layout``, without wires.

``rst_n`` follows the rule of the Constraints section. The SDC false path
holds through floorplan and placement, ``syn/pnr/cts.tcl`` removes it at
the start of CTS, and the CTS and global-route repairs and the final
report time recovery and removal on the buffered reset net.

Hold repair puts buffers on the macro data pins at BC, because the
fakeregfile and fakeram hold of 50 ps is longer than the clock-to-output
delay of the flops that drive them. In a block that is mostly macros this
exceeds the resizer's default limit of 20% added buffers, so
``syn/pnr/repair.tcl`` lifts the limit for the two timing repairs.

The resizer also adds buffers after placement, at CTS and after global
route, and each of these steps legalizes them with ``detailed_placement``
and no arguments, that is within 500 sites and 100 rows. Between macro
halos that window can hold no free site, so ``syn/pnr/repair.tcl`` gives
both legalizations the window of placement (``-max_displacement {2000
400}``, in micrometres). The flow clears ``DETAIL_PLACEMENT_ARGS`` after
the place stage, so ``config.mk`` keeps a copy in ``PFC_LEGALIZE_ARGS``,
and the hook fails when the copy is missing. The log of each of these
steps prints the window it uses.

Processor links
~~~~~~~~~~~~~~~

The links from the head into processor 0 and from processor 0 into
processor 1 cross block edges. Both are registered on the sending side,
but in the receiving processor the DM-store read address and read enable
run from ``in_link`` to a fakeregfile pin, and the per-block runs see
neither the wire between the blocks nor the difference between the clock
insertion of the macro-heavy processor and that of the small head. The
link is therefore timed once more, across both routed blocks together.

``make pnr-link`` runs ``syn/pnr/link.py``, which builds a top netlist of
the head and two copies of the processor from the routed netlists
(``6_final.v``), and times it in OpenSTA at WC and BC with the extracted
parasitics of both blocks (``6_final.spef``) and a propagated clock:

- The three blocks abut in a row, and the clock reaches their ``clk``
  pins at the same time. Each block's clock tree from its ``clk`` pin is
  the routed one.
- OpenSTA does not join the parasitics of a net that crosses a block
  edge, so the script joins them. Each link net is the sending block's
  port net, a wire, and the receiving block's port net, written as one net
  of the top. Setup is timed with a wire of the width of both blocks plus
  the height of the taller one, the longest that two abutting blocks can
  need, with the platform's signal RC (``set_wire_rc -signal``) and no
  repeater. Hold is timed with no wire.
- Only paths through the processors' ``in_link`` pins are reported. The
  other block ports are left without constraints.

Setup and hold are timed in two runs of OpenSTA, because a ``read_spef``
with ``-max`` or ``-min`` drops the block parasitics read before it. The
check fails on negative slack, a missing path, or a parasitics warning
other than a block port that the link nets replace or that no link path
uses. ``make pnr`` without ``BLOCK`` ends with this check. Its files are
in ``build/pnr/link``.

Running the layout
~~~~~~~~~~~~~~~~~~

``make pnr BLOCK=pfc_time`` runs one block through the whole flow, from a
clean work folder under ``build/pnr``. ``make pnr`` runs every block, one
at a time, starting with ``pfc_dproc``. ``PNR_STEP=synth`` stops after
synthesis and prints the cell count. A block above 55,000 standard cells
stops there and fails. ``JOBS`` sets the number of OpenROAD threads
(``NUM_CORES`` of the flow).

``syn/pnr/report.py`` (``make pnr-report``, and at the end of every run)
reads each block's reports and prints one line per block:

- standard cells and macros after synthesis
- worst setup and hold slack at WC and BC after route, over the paths of
  every path group sorted together, from ``reports/.../6_corners.rpt``,
  which ``syn/pnr/corners.tcl`` writes at the end of the flow with the
  extracted parasitics
- the same checks for the data paths alone (path group ``clk``), and the
  recovery and removal slack of ``rst_n`` (path group ``asynchronous``)
- design area and utilization from the final report
- the router's DRC count after the last iteration, and nets left without
  wires
- run time, the sum of every step, and the peak memory of any step

It fails when a report or a section of one is missing, on a line of
``6_corners.rpt`` that it does not parse, on a check with no path, on
negative slack in any of these checks at either corner, on a DRC violation
or an unrouted net, when placed and synthesized macro counts differ, and
above 55,000 cells. The data-path and ``rst_n`` slacks are printed below
the block's line.

Layout results
~~~~~~~~~~~~~~

Every block is routed on the final RTL. ``pfc_time``, ``pfc_dec_head``,
``pfc_rmtx``, ``pfc_enc``, ``pfc_dout``, ``pfc_regs`` and ``pfc_tbl`` were
run on d3580de, ``pfc_bist`` on e2a829e, ``pfc_sched`` on 2bb43c0,
``pfc_dproc`` on bbd1481, and ``pfc_rmrx`` on bbd1481 up to CTS and on
b9c6b0d from global route. The RTL of each block is the
same at its commit as in the final tree, apart from one comment of
``pfc_rmrx_bind``. Cells are standard cells after synthesis, with macros
apart, from the synthesis step of each block's routed run. The routed
figures are from ``make pnr BLOCK=<block>``, read by ``make pnr-report``.
Slack is the worst at each corner after route, with the parasitics
extracted by the flow. The first table gives the data paths (path group
``clk``) and the second the recovery and removal checks of ``rst_n``. The
block is judged on the worst path of all groups at each corner, which is
the lower of the two tables' figures. Area is the design area of the final
report, macros included. Run time is the sum of the flow steps, with two
layout runs and simulation jobs sharing 8 cores, and peak memory is that of
the largest step (detailed routing). The runs before 76ed2d5 print slack
rounded to the nearest 0.1 ps rather than down, and none of their figures
is within 1 ps of zero.

================  ======  ======  ========  =======  ========  =======  ===  =====  =====  ========  ========
Block             Cells   Macros  WC setup  WC hold  BC setup  BC hold  DRC  Area   Util.  Run time  Peak mem
================  ======  ======  ========  =======  ========  =======  ===  =====  =====  ========  ========
``pfc_dproc``     19,443  61      +1,384.6  +51.7    +1,959.2  +12.0    0    7,823  34%    46 min    13.7 GB
``pfc_dec_head``  1,945   0       +1,643.1  +11.6    +1,728.8  +26.4    0    470    37%    4 min     2.1 GB
``pfc_bist``      31,451  0       +614.1    +49.6    +1,410.7  +20.5    0    4,399  32%    47 min    11.0 GB
``pfc_rmrx``      27,293  3       +276.4    +63.5    +1,104.8  +12.9    0    3,915  33%    27 min    11.9 GB
``pfc_tbl``       4,111   16      +1,205.0  +58.2    +1,530.6  +33.9    0    2,977  32%    12 min    4.3 GB
``pfc_sched``     20,156  2       +812.3    +62.0    +1,348.9  +15.1    0    3,390  34%    28 min    8.4 GB
``pfc_enc``       2,628   0       +1,272.4  +9.6     +1,572.3  +30.9    0    368    33%    7 min     3.6 GB
``pfc_rmtx``      1,051   0       +1,525.3  +4.3     +1,679.3  +33.9    0    163    34%    4 min     1.8 GB
``pfc_dout``      5,446   1       +1,821.6  +34.9    +2,172.1  +10.2    0    1,122  33%    12 min    3.4 GB
``pfc_time``      188     2       +1,674.1  +25.4    +2,067.0  +5.4     0    636    33%    2 min     1.8 GB
``pfc_regs``      7,634   0       +1,075.4  +19.5    +1,451.0  +23.4    0    1,149  35%    15 min    4.0 GB
================  ======  ======  ========  =======  ========  =======  ===  =====  =====  ========  ========

================  ===========  ==========  ===========  ==========
Block             WC recovery  WC removal  BC recovery  BC removal
================  ===========  ==========  ===========  ==========
``pfc_dproc``     +1,409.1     +228.0      +1,995.1     +103.8
``pfc_dec_head``  +2,350.5     +25.2       +2,385.7     +40.6
``pfc_bist``      +1,375.6     +117.2      +1,912.1     +63.2
``pfc_rmrx``      +1,302.7     +141.4      +1,922.2     +69.8
``pfc_tbl``       +2,364.0     +52.7       +2,405.4     +35.3
``pfc_sched``     +1,693.8     +109.7      +2,074.0     +55.5
``pfc_enc``       +2,371.1     +10.5       +2,398.7     +29.4
``pfc_rmtx``      +2,304.1     +20.2       +2,360.6     +43.6
``pfc_dout``      +2,118.2     +31.9       +2,288.2     +26.6
``pfc_time``      +2,365.6     +10.7       +2,396.6     +22.3
``pfc_regs``      +1,929.0     +38.3       +2,195.6     +40.0
================  ===========  ==========  ===========  ==========

Slack is in picoseconds and area in square micrometres. Every routed block
has every net routed, and its placed macro count equals the synthesized
one. Every block is within the 55,000-cell limit.

``pfc_rmrx`` is the run of b9c6b0d, which repairs hold to a 20 ps margin
(``HOLD_SLACK_MARGIN`` in ``config.mk``). It was resumed from the CTS result
of the run on bbd1481, whose RTL and flow settings up to CTS are the same,
and its run time counts each step once. Without the margin, detailed
routing left the write-data pin of a fakeregfile tile in ``pfc_rmrx_store``
at -4.1 ps hold at BC. The other blocks were routed before the margin was
set. The detailed routing of ``pfc_dproc`` was held for 14 minutes to free
memory for that run, and its run time includes the wait.

``pfc_dec_core`` (the whole decoder core, 36,304 cells and 120 macros at
e077faa) failed three times in the legalizations after placement, CTS and
global route, which left resizer buffers without a site in the pockets
between macro halos. The core is therefore split as the plan allows past
40,000 cells. The legalization window now reaches CTS and global route
through ``PFC_LEGALIZE_ARGS`` (see Block constraints), and no run of the
whole core has used it.

The processor links of the two routed blocks pass ``make pnr-link`` on the
runs above:

======================  ========  ========  =======  ========  =======
Link                    Wire      WC setup  WC hold  BC setup  BC hold
======================  ========  ========  =======  ========  =======
head to processor 0     346.0 um  +1,171.7  +391.4   +1,979.5  +157.1
processor 0 to 1        462.2 um  +616.2    +569.4   +1,536.2  +263.9
======================  ========  ========  =======  ========  =======

The wire is the setup wire. The worst setup path of both links ends at the
read enable of the DM store's fakeregfile tile, through the hold buffers
that the receiving block put on its ``in_link`` inputs. Between the
processors the 462 um wire with no repeater leaves +616.2 ps at WC.

Gate level
~~~~~~~~~~

Both gate-level checks run the netlist of ``make synth-layout`` in Icarus
with the ASAP7 RVT cell models and the macro models of ``dv/macros``:

- ``make gate-reset`` starts from X and checks that every control output
  is known after reset.
- ``make gate-scenario`` runs one scenario of the layout build
  (``GATE_SCENARIO``, by default ``small_dec_active``, with encoder
  traffic looped back through the modem into the decoder) and checks its
  trace with ``dv/gate/check_gate_trace.py``, which is the checker of
  ``dv/model/check_trace.py`` without the encoder probe. Synthesis removes
  the tail, term and fresh flags of the encoder output, which nothing
  downstream reads, so the netlist has no probe. The coded stream is
  still checked bit for bit at its port.

The scenario testbench reads every command of the scenario files that the
top-level testbench reads, back-to-back register writes (``WB``)
included, and drives the LLR beats of the scenario's ``llr.txt`` when it
has one. The check fails a trace that lacks any information or LLR beat of
the scenario. A looped-back scenario must also show coded and decoded
beats, while one that drives its LLR beats from its file may decode
nothing, as the NO_DESC scenarios do. The simulation has a wall-time
limit of three hours (``GATE_TIMEOUT`` in seconds).

The testbench drives the netlist 0.5 ns after its own edge and clocks it
0.1 ns late, so that the cycle numbers of the trace are those of the RTL
testbench. Planned sink stalls (``sink.txt``) are not supported.

On the netlist of 104b797 (the RTL of 41bde95, 145,337 cells and 146
macros), ``make gate-reset`` passes with the same figures as below (256 s
on a loaded machine), ``make gate-scenario`` passes ``small_dec_active``
(2,670 cycles in 266 s, 266 coded and 218 decoded beats with their
latencies), and ``make gate-scenario GATE_SCENARIO=small_dec_nodesc_twice``
passes too (39,231 cycles in 56 min, about 12 cycles per second on a
loaded machine). The model checks its 1,005 LLR
beats, the 45 bursts of three back-to-back writes that set the decoder
soft reset, release it and set it again, and the NO_DESC count read after
each. The scenario expects no decoded beat.

On the netlist of the final RTL (``make synth-layout`` on 97048aa, see
Layout build by unit), ``make gate-reset`` finds every control output known
in all 1,661 cycles after ``rst_n`` is released (125 s), and LAT_DEC_PORT
reads 94, which is L = 84 at the layout build plus D_RX and D_OUT.
``s_axil_rdata`` has unknown bits in 402 cycles, which the check allows
because it is a data output read only with RVALID. ``make gate-scenario``
runs ``small_dec_active`` to its end (2,664 cycles, no X) in 217 s, and the
model checks its 266 coded beats, 218 decoded beats and their latencies.
On the netlist of the release RTL (5312e72),
``make gate-scenario GATE_SCENARIO=small_dec_nodesc_open`` ran 20,375
cycles in 4,013 s (about 5 cycles per second beside two routing runs) and
the model checked its 21 LLR beats with no descriptor, the decoder soft
resets right behind them and the 22 reads of the NO_DESC count. It was not
run on the final netlist.

On the netlist of 6cf154b (161,246 cells, 144 macros, built in 34 min 46 s
under load), ``make gate-scenario`` builds in 226 s and fails after 504 s
at cycle 1418 of about 2,700. Up to cycle 1417 its trace matches the RTL
trace of the same scenario line for line (492 host, information and coded
lines, 8 coded beats). At cycle 1410, the cycle after the first decoder
descriptor head is valid, ``dec_head_lost`` from ``pfc_rmrx`` to
``pfc_sched`` goes X. The LLR window of ``pfc_rmrx_buf`` is empty
(count 0) and its data flops, which are not reset, are still X. The
decoder queue level follows, and the next descriptor push gets an X
response. Whether this is X pessimism of the netlist or a decision that
reads window words beyond the count is not settled. ``make gate-reset``
was not run on this netlist.

Known issues
------------

- The LLR input alone is 29,821 cells at the layout configuration against
  an aim of 10,000 (``syn/synth.sh pfc_syn_rmrx`` with the layout defines,
  +162.8 ps on the release RTL). No more work is planned on this aim.
- Post-synthesis slack on the paths of 70 to 100 cells through
  ``pfc_rmrx`` is good to a few hundred picoseconds only. The RTL on the
  descriptor-head path is the same at 1662876 and 629a6f4, yet its slack
  moved by 315 ps.
- The timing report of the default build needs about 12 GB.
- Apart from the processor links (``make pnr-link``), a path that runs
  through two layout blocks is timed only after synthesis, in the whole
  layout build (see Layout).
- ABC fails on ``pfc_len_mod`` at the layout configuration when that
  module is mapped on its own (an assertion in ``Aig_ManDupDfs``, with and
  without ``SYNTH_OPT_HIER``). ``make synth-layout`` therefore keeps only
  modules above 20,000 NAND2 equivalents, which merges ``pfc_len_mod`` into
  its parent.
- The ``wmask_in`` polarity of the fakeregfile macros is assumed (see
  Read during write).

Not run
-------

- A run of the whole ``pfc_dec_core`` with the legalization window at CTS
  and global route (see Layout results).
- A separate layout of processor 1, which differs from the routed
  ``pfc_dproc`` only in its ``INDEX``.
- Runs of the blocks other than ``pfc_rmrx`` with the 20 ps hold margin.
  They pass without it.
- ``make synth`` on the final RTL. Its last run is of the release RTL
  (bb5d863), before the changes to the descriptor queue and the noise seed
  load.
- ``syn/paths.sh`` on the default-build netlist of the release or final
  RTL (the worst path into each unit is from the run at 0cff33a).
- ``syn/paths.sh`` on the layout netlist of the final RTL.
