Synthesis and timing
====================

Prehnite-FEC is synthesized in ASAP7 with the stock OpenROAD flow and timed
after synthesis at the slow corner against one 333 MHz clock. The same
configuration file and constraints serve the default build (``pfc_top``),
the layout build (``pfc_top_layout``, with 4 lanes, 2 processors and m_max
32) and the units that carry the critical paths.

Setup
-----

The files in ``syn/`` are:

- ``config.mk``, the flow configuration. The top is chosen with
  ``DESIGN_NAME`` and defaults to ``pfc_top``.
- ``constraint.sdc``, the clock and port constraints.
- ``synth.sh``, which runs the flow up to ``1_synth`` and then the timing
  report.
- ``timing.tcl``, the post-synthesis timing report.
- ``units/``, synthesis tops for ``pfc_dproc`` and ``pfc_dctl``. They only
  fix the control word and link types the way ``pfc_dec_core`` does, because
  these two units leave their type parameters at ``logic``. Verilator cannot
  parse these two wrappers, so they are read by the synthesis frontend only.

The RTL is read from ``rtl/pfc.f`` with the slang frontend and the define
``PFC_ASAP7_MACROS``. Every RAM wrapper above 4,096 bits then maps to
fakeram7 or fakeregfile macros, whose LEF and Liberty files are listed in
the configuration. Setup is checked with the WC (SS, 0.63 V, 100 C)
libraries, and hold with BC.

``make synth`` and ``make synth-layout`` build the two tops, and a unit is
built by naming it:

.. code-block:: sh

   syn/synth.sh pfc_syn_dproc

Results go to ``build/syn``. The cell count is in
``reports/asap7/<top>/base/synth_stat.txt`` and the timing report in
``logs/asap7/<top>/base/1_3_timing.log``. Extra flow variables can follow
the top on the command line.

Constraints
-----------

=====================  =========  =========================================
Constraint             Value      Applies to
=====================  =========  =========================================
Clock period           3003 ps    ``clk``
Input delay, max       600.6 ps   every input except ``clk`` (20% of the
                                  period)
Input delay, min       60 ps      every input except ``clk``
Output delay, max      600.6 ps   every output
Output delay, min      0 ps       every output
Driving cell           BUFx2      every input except ``clk``
Output load            4 fF       every output
False path             from       ``rst_n``
=====================  =========  =========================================

``rst_n`` is asserted asynchronously and released by a synchronizer outside
the block. Its net stays unbuffered until the reset tree is built, so it is
excluded from timing. This is the only timing exception.

Results
-------

The figures below are post-synthesis. The clock is ideal and no wire
parasitics are applied, so placed slack will be lower. Cells are the
standard cells and macros counted by Yosys, and area is the OpenROAD design
area including macros. Worst slack covers every path, and the
register-to-register column excludes the port paths of a unit top.

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 10 10 10 22

   * - Top
     - Configuration
     - Cells
     - Area (µm²)
     - WC worst slack (ps)
     - Register to register (ps)
     - Command
   * - ``pfc_syn_dproc``
     - default (32 lanes, m_max 128)
     - 156,734
     - 67,492
     - 1625.1
     - 1625.1
     - ``syn/synth.sh pfc_syn_dproc``
   * - ``pfc_cnu``
     - default
     - 38,898
     - 4,573
     - 1095.8
     - 2144.6
     - ``syn/synth.sh pfc_cnu``
   * - ``pfc_syn_dctl``
     - default
     - 1,890
     - 352
     - 1760.3
     - 2453.9
     - ``syn/synth.sh pfc_syn_dctl``
   * - ``pfc_enc``
     - default
     - 48,263
     - 6,413
     - 1359.9
     - 2240.5
     - ``syn/synth.sh pfc_enc``
   * - ``pfc_rmtx``
     - default
     - 1,778
     - 217
     - 1532.5
     - 2526.1
     - ``syn/synth.sh pfc_rmtx``
   * - ``pfc_tbl``
     - default
     - 688,061
     - 75,683
     - 1007.5
     - 2525.9
     - ``syn/synth.sh pfc_tbl SYNTH_MEMORY_MAX_BITS=32768``
   * - ``pfc_top_layout``
     - layout (4 lanes, 2 processors, m_max 32)
     - 387,383
     - 55,939
     - -139.0
     - -139.0
     - ``syn/synth.sh pfc_top_layout SYNTH_MEMORY_MAX_BITS=32768``

A processor at the default size holds 22,849 flops and 81 macros (48
fakeram7_128x64 in the pre store, 15 fakeram7_64x256 in the post store and
18 fakeregfile_128x64 in the delay lines). Its worst path is the first CNU
stage (``cnu_in_q`` to ``u_cnu.stage1_q``), at about 1.36 ns.

The layout build is dominated by flop storage. At m_max 32 every processor
RAM falls below 4,096 bits and is built from flops, so the two processors
hold 47,667 of the 71,167 flops. A run that kept the unit hierarchy
(``FLOW_VARIANT=hier SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=20000``)
put about 122,000 cells in ``pfc_tbl`` and 67,000 in each pre store. At
387,000 cells the layout build is well past the 40,000 cells up to which a
block is placed whole, so place and route needs a smaller configuration or
a unit-by-unit split.

At the default size ``pfc_tbl`` is larger than a processor. It holds 49,157
flops, and each of its five read ports selects a whole table row from 128
slot and phase pairs.

Known issues
------------

- The flow guard on inferred memories fails on ``pfc_top`` and
  ``pfc_top_layout``. The code-table arrays ``bankmap_q`` and ``tmask_q`` in
  ``pfc_tbl`` (2 x 11,264 and 2 x 8,192 bits at the default size) and the
  output FIFO of ``pfc_dout`` (64 x 96 bits) are flop arrays above 4,096
  bits. The ``synth`` and ``synth-layout`` make targets raise the guard with
  ``SYNTH_MEMORY_MAX_BITS=32768`` until these arrays move behind the RAM
  wrappers, and the configuration keeps the flow default.
- ``pfc_top_layout`` fails setup by 139 ps on one path family. It starts at
  ``head_index`` of the decoder descriptor queue, passes the head
  descriptor mux and the tag comparisons that raise ``dec_head_lost`` in
  ``pfc_rmrx``, and ends in the DEC_LOST counter of ``pfc_regs`` (-139 ps)
  and the completion backlog of ``pfc_cmpl_q`` (-70 ps). The path crosses
  four units without a register. The LLR window registers of ``pfc_rmrx``
  on the same path pass with only 60 ps.
- Hold slack before clock tree synthesis is -2.3 ps on a few register
  pairs. The flow repairs hold after the clock tree is built.

Not run
-------

- Placement, routing and timing with parasitics, for any top.
- Synthesis and timing of the full ``pfc_top``. A flat run had not finished
  technology mapping after 75 minutes, with about 12 GB in use. From the
  units above it will hold about 2.7 million cells, most of them in the
  twelve processors and ``pfc_tbl``.
