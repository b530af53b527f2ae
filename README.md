# Prehnite-FEC

Prehnite-FEC is a streaming LDPC convolutional encoder and decoder for a 10G
E-band radio link. It runs 32 lockstep lanes of one run-time-loaded
time-varying (M,3,6) code with memory up to 128, takes one 32-bit information
step per cycle through both encoder and decoder, punctures to rates 1/2, 2/3,
3/4 and 4/5, and decodes with a chain of pipelined processors whose latency
is a build constant, so that IEEE 1588 time transfer sees a constant modem
delay. It builds on "A 600-Mb/s Encoder and Decoder for Low-Density
Parity-Check Convolutional Codes" (Brandon et al.), sections III and IV.

```
              +----------+
 info in ---->| pfc_bist |--> pfc_sched --> pfc_enc --> pfc_rmtx --+--> coded out
              |  PRBS    |    (queues,                             |
              |  source  |     context)      pfc_tbl (two slots,   | loopback:
              |          |                   RAM copy per reader)  | BPSK + pfc_gng
 LLR in ----->| loopback |<----------------------------------------+
              |  mux     |--> pfc_rmrx (split, bind, assemble, issue)
              |          |      --> pfc_dec_core: head, pfc_dctl, pfc_dproc x num_proc
              |  CRC-32  |      --> pfc_dout (FIFO in RAM, counts, records) --> decoded out
              |  checker |<----------------------------------------------------+
              +----------+           pfc_time (markers, tags, flags) beside the core
 AXI4-Lite <-> pfc_regs (registers, counters, table window, latency readout)
```

This is release 1.0 of the block. The VERSION register reads 0x00010000
(major 1, minor 0), as `PFC_VERSION_VALUE` in `sw/pfc_regs.h` gives it.

The documents in `doc/` are the interface specification (interface,
registers, code tables, decoding rules, test path and latency), Unit
boundaries, Decoder core, Noise generator, Synthesis and timing (the
synthesis setup and every run), Test plan, and Design review (the review
findings with the tests that cover them).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test coverage-report elab formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`pfc_top`) and the layout build (`pfc_top_layout`: 4 lanes, 2 processors, m_max 32) |
| `test` | unit testbenches (`tb_pfc_rmrx` on seeds 1 to 64), the Python checks of the tables, the reference model, the test-path model and the noise generator (SciPy on samples captured from RTL simulation), and the top-level tests (register, table and length-limit tests in SystemVerilog, scenarios checked bit for bit by the reference model on the simulation trace, and a concurrent check of every decoded beat's latency). Every simulation is built once, with line and branch coverage |
| `coverage-report` | line and branch coverage of `rtl/` from the runs of `make test`, with the exclusions of `dv/coverage/exclusions.txt`, and the cover points of the test plan; fails below 90%, on a missed cover point, a missing or unparsed coverage file or an exclusion that matches nothing |
| `elab` | Yosys `read_slang` of both builds, with no latch, combinational loop, undriven or multiply driven net; cone checks that the encoder-path stream outputs and the AXI4-Lite responses come straight from flops and that no tag or length bit of the descriptor head reaches `dec_head_bind` or `dec_head_lost` in the same cycle |
| `formal` | SymbiYosys: no pre-store or post-store bank gets two accesses in a cycle, from the controller into processor 0 (abc pdr, unbounded) and for one processor under the controller's guarantee on its input word (k-induction, unbounded), which covers the chain by induction; the descriptor and completion queues lose, duplicate and reorder nothing (unbounded at depth 4 for the counts and at depth 2 for the tracked entries, a bounded check of depth 16 for the length remainders that the descriptor queue shows, and a bounded check of depth 8 for a completion that meets a soft reset) |
| `mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test; survivors must be proved equivalent (`dv/mutants/equivalent.tsv`, by eqy, by a footprint tie check and eqy for the tile choice of a RAM wrapper, or by a proof from reset with sby or abc dprove for a changed reset value, some of them in the module that instantiates the mutated one) or waived with a reason (`dv/mutants/waivers.tsv`, at most two) |

Tests run on fixed seeds with assertions on and random initial state
(Verilator `--x-initial unique`, `+verilator+rand+reset+2`). Python needs
the pinned packages of `dv/model/requirements.txt`. `.ci/run` installs them
and ccache (which the mutant builds share), and runs the targets of the test
command. On eight or more cores it runs them in four groups at once (the
top-level tests, the unit tests with the Python checks, `lint elab formal`,
and the mutants), each into its own log under `build/ci/` that is printed
when its group ends, and then the coverage report. With fewer cores the
groups run one after another. `COVERAGE=0` builds the simulations without
coverage. Verilator splits model functions at 3,000 statements, and every
unit testbench but `tb_pfc_gng`, whose runs also serve the SciPy checks, is
compiled at `-O0`.

These targets run outside CI:

| Target | What it runs |
|---|---|
| `sweep` | three decoder scenarios (loopback, binding, rates) on each of eleven further builds |
| `regress SEEDS=N` | random traffic of every kind (soft resets between frames and at any beat, hard resets, overruns, output FIFO overflows, lost descriptors, short and long frames on both paths, table reloads under traffic, refused pushes and table writes, decoder settings, every stored code of the build) on N seeds over four small builds |
| `coverage` | `make test` followed by `make coverage-report` |
| `formal-deep` | bounded bank check of two processors, depth 40 |
| `mutant-proofs` | every equivalence proof that `dv/mutants/equivalent.tsv` names, one after another (26 minutes on a loaded machine before M136 and M138, which add about 3 minutes each); a proof that fails or does not decide fails the target |
| `synth`, `synth-layout` | ASAP7 synthesis and post-synthesis timing of the two builds |
| `pnr`, `pnr-report`, `pnr-link` | place and route of the layout build block by block (`BLOCK=` picks one, `PNR_STEP=synth` stops after synthesis), the routed figures of every block, and the processor links timed across the routed `pfc_dec_head` and `pfc_dproc` (a run of every block ends with it) |
| `gate-reset` | the `make synth-layout` netlist in Icarus with the ASAP7 cell models and the macro models of `dv/macros`, started from X: every control output known in every cycle after `rst_n` is released, register reads and both soft resets |
| `gate-scenario` | the same netlist running one layout-build scenario (`GATE_SCENARIO`, default `small_dec_active`), checked by the reference model |
| `python3 dv/model/tail_study.py` | error rate against Eb/N0 for tail extensions of 0, M/2 and M (about 40 minutes) |
| `python3 dv/model/accuracy.py` | the full fixed-point against floating-point study (`make test` runs `--quick`) |

Top-level builds (lanes, processors, m_max, t_max):

| Run by | Builds |
|---|---|
| `make test` (CI) | 32,12,128,64; 4,2,32,16; 1,1,16,8; 4,3,64,32 |
| `make sweep` only | 1,3,16,8; 4,4,64,32; 1,5,32,16; 4,6,16,8; 1,7,64,32; 4,8,32,16; 1,9,128,64; 4,10,16,8; 1,11,32,16; 4,12,128,64; 32,2,16,8 |

Together they cover lanes 1, 4 and 32, every processor count from 1 to 12
and m_max 16, 32, 64 and 128. The decoder unit tests add 1 to 3 processors.

The full-size design is synthesized and timed (`make synth`). Place and
route runs on the layout build (4 lanes, 2 processors, m_max 32, t_max 16)
from the same configuration and constraints, unit by unit, each unit as its
own top (`make pnr`), because the whole layout build is about three times
what one routed run takes. The decoder core goes through as two blocks, its
head (`pfc_dec_head`, with `pfc_dctl`) and one processor (`pfc_dproc`, which
stands for both), and the processor links between them are timed across the
two routed blocks together (`make pnr-link`). Synthesis and timing, section
Layout, has the setup and every run.

## Features

- 32 lockstep lanes of one time-varying (M,3,6) code with M up to 128 and
  period up to 64, loaded at run time into two double-buffered slots and
  switched step-exactly by the frame descriptors; each table reader has its
  own RAM copy with only its fields, and a full copy serves host read-back
- transposed encoder with a one-hot phase ring and all-phase termination,
  checking that the state is zero at the end of every tail; the table
  generator can extend every tail by E all-zero steps
- puncturing to rates 1/2, 2/3, 3/4 and 4/5, packed onto 64-bit beats with
  no padding between frames
- decoder of twelve identical processors with a shared controller, a
  two-stage offset min-sum check node, graph-colored single-port pre-store
  banks, a steered post store and a CN-to-VN bypass; inactive processors are
  pure delays of the same length
- LLR input that decides on short control records and reads the LLRs by
  half index from a two-bank half store one stage later (frame binding by
  tag one step ahead, need-v bits and end predicates registered a cycle
  ahead, step assembly with the bound descriptor's rate, slot issue), with a
  packing allowance in the slot rule and the extra delay reported in TUSER
- output FIFO in RAM behind a registered port stage, whose overflow drops and
  closes only the frame concerned, with closing beats marked in the wait
  field; every stream port is registered toward the internal state
- test path: PRBS-7/15/23/31 source restarted per frame from seed and tag,
  PRBS checker with 48-bit bit, error and frame counters, CRC-32 signatures
  of all four streams, Gaussian noise generator of 2L samples per cycle
  (piecewise-quadratic inverse CDF, tails to 6.3 sigma, free-running
  pipeline) and a loopback from coded out to LLR in
- AXI4-Lite registers with interrupts, event counters, descriptor and
  completion queues, table windows, test-path registers and the latency
  readout; C header in `sw/pfc_regs.h`

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decoder latency L at the defaults | at most 1,700 cycles, constant | 1,616 cycles, the same for every decoded beat and marker; LAT_DEC_PORT reads 1,626 (D_RX 7, D_OUT 3) | `make test` (sv_regs, the latency checker on every decoded beat and the trace checker) |
| Encoder latency | at most 8 cycles, fixed | 5 cycles per full beat, 6 per partial beat | `make test` (every coded beat of the encoder scenarios) |
| Throughput | one step per cycle in both directions, only tails idle | one step per cycle in both directions, also across chain boundaries at full line rate and for back-to-back one-step frames; a lost descriptor can hold the next frame back by one slot, which its wait field carries | `make test` (throughput checks of the trace checker, scenarios `full_rate`, `small_full_rate`, `dec_one_step`, `small_dec_one_step`) |
| Fixed point against floating point, rate 1/2, BER 1e-4 | within 0.3 dB | 0.01 dB (3.00 against 2.99 dB Eb/N0, 2,048-step frames, 12 processors), measured on the reference model, which the RTL matches bit for bit | `python3 dv/model/accuracy.py` (full run, not repeated this round); `make test` runs `--quick` |
| Noise generator variance | within 1% of the programmed value | +0.125%, +0.178%, +0.028% and +0.174% at K*sigma 0.75, 2, 8.5 and 40 (10^6 samples each) | `make test` (`dv/tests/test_gng.py` on RTL samples) |
| Inverse-CDF segments against SciPy `norm.ppf` | within 1 LSB | worst 0.965 LSB | `make test` (`dv/tests/test_gng.py`) |
| Noise generator tail and distribution | tails to 6 sigma | largest output 6.338 sigma (smallest uniform); KS p-value 0.41 on 10^6 samples | `make test` (`dv/tests/test_gng.py`) |
| One access per bank per cycle | assertion and proof at small size | proved unbounded at lanes 1 and m_max 16, from the controller into processor 0 and for one processor under the controller's guarantee, so for every processor by induction; assertion on every bank in simulation | `make formal` |
| Descriptor and completion queues | nothing lost, duplicated or reordered | proved unbounded at depth 4 (counts, views, record order) and depth 2 (tracked entries and records); the remainders shown with a descriptor bounded to depth 16 at depth 2; a completion meeting a soft reset bounded to depth 8 | `make formal` |
| Top-level tests | all pass | 129 of 129 pass on the four CI builds on the final RTL, with no known issue listed; 17 of 17 unit testbenches pass, `tb_pfc_rmrx` also on seeds 2 to 64 in CI, and, before the bench drove random head fields behind a low valid and gained its `ready_at_take` cases, on seeds 2 to 160 once outside CI on the release RTL, whose LLR input is unchanged (a loop over the seeds of the unit bench's build) | `make test` |
| Mutants | every row killed, proved equivalent or waived (at most two waivers) | 127 rows on the final RTL: 110 killed, 17 proved equivalent (M08, M15, M24, M30, M41, M51, M57, M79, M88, M98, M110, M114, M120, M127, M131, M136, M138) and none waived; 0 open. M105 is killed by the macro count of the RAM testbench, M119 (`pfc_pkg`) by `tb_pfc_regs`, M135 (`pfc_dec_core`) by `make lint` M137 by the top-level scenario `small_dec_push_edge` and M140 by `small_dec_open_at_take` (`lanes1_dec_open_at_take` and the `ready_at_take` case of `tb_pfc_rmrx` on seed 1 also fail with it, each run once by hand on a mutated copy). Every proof passed in `make mutant-proofs` on the release RTL except that of M41, which was run on its own after its row lost its waiver (`python3 dv/mutants/prove_equivalent.py M41` as `dv/mutants/equivalent.tsv` gives it, 5 min). Of the proved rows, only M57 lies in a file changed since, and its proof passed again on the final RTL | `make mutants` (in the CI run), `make mutant-proofs` |
| Line and branch coverage of `rtl/` | 90% of lines and branches | blocks 660 of 660 and branches 972 of 972 (100%) on the final RTL, over 214 runs of the unit testbenches and the four CI builds, with 75 points excluded for a reason each (two of them branches of `pfc_rmrx_step` that no build can reach) | `make test coverage-report` |
| Cover points of the test plan | all hit | 53 of 53 on the final RTL, over 118 replayed scenario runs, including the frame at the 2^24 - 1 step limit, the refused push to a full descriptor queue and each of the six test-path writes refused with no soft reset, with only ENC_SRST and with only DEC_SRST | `make test coverage-report` |
| CI run time | about half an hour | 26 min 55 s for one whole `bash .ci/run` on a clean clone of ed948e6 with an empty HOME and 8 cores, with no other job on the machine (26 min 37 s on 2b2a36a); the last commit changes only this README | `bash .ci/run` |
| Random regression | all pass | seeds 1 to 200 pass on the final RTL with the final model and checker, in 9 min 39 s with `JOBS=3` beside a layout run, builds included; seeds 1 to 600 passed on the release RTL with its checker. The generator also draws host reads and writes of every register in both soft resets, a write and a read of one register in one cycle, pushes at a full descriptor or completion queue, commits and table writes to a locked slot, pops and clears at an encoder completion, DEC_CFG changes inside a chain, two one-half frames in one LLR beat, and decoded TREADY pulses and long stalls with decoder soft resets | `make regress SEEDS=200 JOBS=3 BUILD_PARALLEL=1` |
| Build sweep | all pass | 33 of 33 scenarios on 11 builds on the final RTL with the final model and checker, in 8 min 16 s with `JOBS=3 BUILD_PARALLEL=1` beside a layout run | `make sweep JOBS=3 BUILD_PARALLEL=1` |
| Decoder processor at 333 MHz, ASAP7 slow corner | no failing path | +1,652.8 ps after synthesis at the default configuration on the final RTL (121,156 cells and 216 macros, 5 min 47 s); +1,773 ps at the layout configuration without the read holds at 629a6f4 | `syn/synth.sh pfc_syn_dproc` |
| Noise generator cells | at most 2,500 per sample | 3,232 per sample (25,857 for 8 samples), +1,328 ps | `syn/synth.sh pfc_syn_gng SYNTH_HIERARCHICAL=1` |
| LLR input at 333 MHz, default configuration (32 lanes) | no negative slack | +280.3 ps WC setup and +18.2 ps BC hold, 39,029 cells and 10 macros on the final RTL; the worst path runs from the window count to the finished-beat count of `pfc_rmrx_buf`, and the decision reads the descriptor head only through compares registered a cycle ahead (-5.9 ps before that change) | `syn/synth.sh pfc_syn_rmrx SYNTH_HIERARCHICAL=1` |
| LLR input at 333 MHz, layout configuration | no negative slack, under 10,000 cells | +162.8 ps and 29,821 cells on the final RTL, so the cell aim is missed (`pfc_rmrx_buf` 23,953, `pfc_rmrx_bind` 2,482, `pfc_rmrx_step` 1,645); 32,974 cells with the soft-reset walk, 30,780 before the rebuild | `syn/synth.sh pfc_syn_rmrx SYNTH_HIERARCHICAL=1 "VERILOG_DEFINES=-D PFC_ASAP7_MACROS -D PFC_ASAP7_LAYOUT"` |
| Full default build at 333 MHz, ASAP7 slow corner | no negative slack | +142.9 ps after synthesis on the release RTL (bb5d863), 2,109,725 standard cells and 2,680 macros, `pfc_rmrx` 37,860 cells; worst path from the window count of `pfc_rmrx_buf` to its window; synthesis 41 min 46 s with a 5.6 GB peak at low priority beside the CI run (18 min 27 s at 0cff33a, one term of `pfc_rmrx_buf` earlier, on a quieter machine); the worst path into each unit, from the run at 0cff33a, is in `doc/synthesis.rst`. Not run again on the final RTL, whose descriptor queue and noise seed load differ from the release (the layout build below is of the final RTL) | `make synth`, `syn/paths.sh pfc_top SYNTH_HIERARCHICAL=1` with `SLACK_MAX=1500` |
| Layout build at 333 MHz, ASAP7 slow corner | no negative slack | +622.4 ps after synthesis on the final RTL, 142,208 standard cells and 146 macros, `pfc_rmrx` 28,648 of them; the worst path runs from the window count to the finished-beat count of `pfc_rmrx_buf`; synthesis 4 min 43 s beside layout runs | `make synth-layout` |
| Layout blocks, cells | at most 55,000 standard cells per block | largest `pfc_bist` 31,451 and `pfc_rmrx` 27,293 on the final RTL; the decoder core as `pfc_dproc` 19,443 and `pfc_dec_head` 1,945; the whole `pfc_dec_core` was 36,304 at e077faa | `make pnr PNR_STEP=synth` |
| Layout blocks, routed at 333 MHz | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | all eleven blocks of `make pnr` routed on the final RTL with every net routed, no DRC violation, and positive slack at WC and BC for setup and hold of the data paths and for recovery and removal of `rst_n`, judged on the worst path of all path groups. Worst data-path figures: WC setup +276.4 ps (`pfc_rmrx`), then `pfc_bist` +614.1 ps and `pfc_sched` +812.3 ps; hold +4.3 ps (`pfc_rmtx` at WC) and +5.4 ps (`pfc_time` at BC). `pfc_rmrx` passes with hold repaired to a 20 ps margin (-4.1 ps BC hold without it), resumed from CTS; the others were routed without the margin. Largest runs: `pfc_bist` 47 min and `pfc_dproc` 13.7 GB. The processor links across the two routed decoder-core blocks pass at both corners (worst +616.2 ps setup with a 462 um wire, +157.1 ps hold). The whole `pfc_dec_core` failed three times (see known issues); Synthesis and timing, section Layout results, has every figure with its commit | `make pnr BLOCK=...`, `make pnr-report`, `make pnr-link` |
| Gate-level reset of the layout build from X | every control output known after reset | every control output known in all 1,661 cycles after `rst_n` is released, on the `make synth-layout` netlist of the final RTL (125 s); LAT_DEC_PORT reads 94 at that build | `make gate-reset` |
| Gate-level scenario of the layout build | passes, checked by the model | on the netlist of the final RTL, `small_dec_active` passes (2,664 cycles, 266 coded and 266 LLR beats, 218 decoded beats with their latencies checked by the model, 217 s). `small_dec_nodesc_open`, a decoder soft reset right behind LLR beats with no descriptor, passed on the netlist of the release RTL (20,375 cycles, 21 LLR beats and 22 reads of the NO_DESC count checked by the model, 67 min) and was not run on the final netlist | `make gate-scenario`, `make gate-scenario GATE_SCENARIO=small_dec_nodesc_open` |

Synthesis figures are post-synthesis only, with an ideal clock and no wire
parasitics; `doc/synthesis.rst` has every run. The slack of the long paths
through the LLR input's decision stage moves by up to about 200 ps between
small changes of the RTL (from -88.4 ps to +141.7 ps at the layout
configuration between two of them).

### Tail extension

Checks past the end of a terminated frame are not run, so residual errors
gather in the last steps of the frame. With 2,048-step frames of the default
code (`m128_default_s1`, M = 128, tail 129 steps) at rate 1/2 with 12
processors, 68% of the information-bit errors at 3.5 dB lie in the last 64
information steps and 85% in the last 256. A tail extended by E all-zero
steps (`dv/model/gen_tables.py --tail-extension E`) runs those checks. Eb/N0
is counted at rate 1/2 without the tail, as in the accuracy figure, and the
last column charges the rate cost of the whole tail.

| Tail | Information steps per step sent | Rate cost | BER at 3.0 dB | BER at 3.5 dB | BER at 4.0 dB | Eb/N0 at BER 1e-5, tail charged |
|---|---|---|---|---|---|---|
| tau | 0.941 | 0.27 dB | 1.05e-4 | 3.31e-5 | 1.46e-5 | above 4.27 dB |
| tau + M/2 | 0.914 | 0.39 dB | 3.97e-5 | 1.00e-5 | 3.47e-6 | 3.89 dB |
| tau + M | 0.889 | 0.51 dB | 2.44e-5 | 6.64e-6 | 2.58e-6 | 3.84 dB |

With E = M, 70% of the errors left at 3.5 dB lie more than 256 steps from
the frame end, at the same rate per frame as without the extension, so they
are not frame-end errors. Each point runs to 200 errors or 31 million bits
(81 to 151 errors for the extended tails at 3.75 and 4.0 dB). Measured by
`python3 dv/model/tail_study.py`.

## Known issues

These are open today. Each stays listed until it is fixed.

- The LLR input is 29,821 cells alone at the layout configuration
  against an aim of 10,000 (`syn/synth.sh pfc_syn_rmrx` on the final RTL),
  after three attempts and the removal of the soft-reset walk (30,780 cells
  before the rebuild, 22,138 after it, 32,974 with the walk and the
  stale-frame skip). Tags and their compares still ride in the window, and
  the window and buffer state of `pfc_rmrx_buf` take most of the cells. We
  do no more work on this aim.
- The noise generator is 3,232 cells per sample against an aim of 2,500,
  after two reworks (narrower widths, a shared scale stage, a free-running
  pipeline). The inverse-CDF core is about 2,000 cells of it, and reaching
  the aim needs a cheaper shared uniform source or the scale folded into
  the loopback quantizer.
- Below 8 cores the CI targets run one after another and take longer than
  the 19 to 28 minutes measured on 8 cores.
- `make pnr` runs the eleven blocks of the layout build one at a time.
  The decoder core goes through as two blocks, `pfc_dec_head` and one
  `pfc_dproc`, because the whole core failed three times in the
  legalizations after placement, CTS and global route (the last at
  e077faa, 36,304 cells). `syn/pnr/repair.tcl` now passes the wider
  window of placement on to CTS and global route, and no run of the whole
  core has used it. Processor 1 is not placed on its own, because it
  differs from processor 0 only in the constant of its activity compare.
  Apart from the processor links, which `make pnr-link` times across the
  routed blocks, a path that runs through two blocks is timed only in the
  whole layout build after synthesis. Only `pfc_rmrx` was routed with the
  20 ps hold margin of `syn/config.mk`; the other blocks pass without it
  and were not run again. `pfc_rmrx` was resumed from its CTS result.
- `make synth` and `syn/paths.sh` were not run on the final RTL, whose
  descriptor queue and noise seed load differ from the release. The
  full-build figures are of the release RTL.
- AWREADY, WREADY and ARREADY pass one gate (AND with `rst_n`) after their
  flops, so that they are low in reset and high in the first cycle after
  it, which a flop alone cannot give with an asynchronous reset. Every
  other output of the block comes straight from a flop.
- The ASAP7 platform does not define the `wmask_in` polarity of the
  fakeregfile macros. The wrappers drive it high, and the macro models
  take a high bit as written. No unit depends on what a read of the word
  written at the same edge returns (simulation returns X for it).
- The layout build keeps only modules above 20,000 gates in synthesis,
  because ABC asserts on `pfc_len_mod` mapped alone at that configuration.
- Test-path settings can be written only while both paths are in soft
  reset, so the noise level cannot change during a run.
- The noise generator's taus88 streams are linear, so the XOR of two
  streams is the same sequence for every seed. No correlation is measured
  (at most 0.032), but the streams are not independent in a stronger sense.
- After a broken chain, masked edges count as erasures for m_max steps, and
  at rates 3/4 and 4/5 this leaves those steps uncorrected.
- A dropped pre-store write leaves its word stale, so the decisions that
  depend on it are not defined. The step is counted and flagged.
- The bank proofs run at lanes 1 and m_max 16 only, and the guarantee does
  not cover pre-store bank indices at or above the bank count. The queue
  proofs compare a few bits of each length, tag and count, and leave the
  period count to the random run. The length remainder is checked only in a
  bounded run of depth 16, because the unbounded run did not finish in 15
  minutes.
- tb_pfc_bist raises the noise generator's seed load between two clock
  edges and drops it before the next, so that bench never loads a seed
  into a running generator. The top-level loopback scenarios do, through
  BIST_CTRL writes.
- An overrun can cut a frame's tail without any mark at decoded out. The
  latency checker of the testbench therefore places a frame start that
  follows a terminated, short, overflowed or lost frame behind the frame
  before at its full length and tail, taken from the table words that the
  host writes, whenever that bound decides the slot. Otherwise it takes the
  steps that the frame before received from its record, and the frame start
  is checked only when the host reads the records in between (DEC_CMPL_W0
  and DEC_CMPL_W1) before it pops them. A frame in between with steps but
  no decoded beat is placed from its own frame start and record. The
  binding of a frame start that a push only just meets stays open until a
  decoded beat with no wait gives the slot of the take before it. The run
  reports how many frame starts were left unchecked or unsure, and in the
  top-level tests of the two small builds none were. A beat with a
  saturated wait is checked against its lower bound only, and a closing
  beat for its fields. The checker also takes a step after `IDLE_MIN` idle
  cycles as anchored at its own LLRs, which the specification does not
  state as a rule. The trace checker checks every decoded beat exactly.
- `make mutants` does not run the equivalence proofs, because together
  they take about 33 minutes of CPU, most of it in M08 and M24 at the
  default configuration and in M131 at 1 lane and 2 processors. In CI a
  surviving row passes when `dv/mutants/equivalent.tsv` lists it, and
  `make mutant-proofs` runs every proof outside CI.
- The one mutant row of `rtl/pfc_pkg.sv` (M119, in `dec_latency`) runs
  `tb_pfc_regs`, because with a wrong latency no top-level build
  elaborates.
- Twenty mutant rows of the LLR input run `tb_pfc_rmrx` on all its seeds,
  and each builds that bench again. Mutant builds are compiled at `-O0`.
  The first row of each bench builds it before the other rows of that bench
  start, so they take the objects of the unchanged files from the compiler
  cache. A mutant's seed loop ends at its first failing seed.
- `tb_pfc_rmrx` buffers at most 8 beats, which its 16-half window holds,
  so no unit run writes or reads the LLR buffer RAM. The mutant rows in
  that path (M136 and M137) run the top-level scenario
  `small_dec_push_edge` instead. M137 passes all 64 seeds of
  `tb_pfc_rmrx`.
- The proofs of M41, M136 and M138 start the flops that have no reset at
  zero on both sides, because with independent start values the outputs of
  `pfc_rmrx` differ in the first cycle. They use abc dprove, because sby
  with abc pdr did not finish either proof in 50 minutes.
- M41 was drawn on the soft-reset assignment of `took_q` in
  `pfc_rmrx_bind.sv` and was moved to the hard-reset assignment when the
  LLR-input rows followed their moved lines. Its waiver no longer fitted,
  so it is now proved equivalent on the line it holds, and the soft-reset
  assignment is M138.
- The trace checker is exact to the cycle on every register read,
  record, pop, slot lock and the irq pin, with these exceptions, where the
  specification gives no cycle. TERM_FAIL, ENC_SHORT and ENC_LONG may count
  anywhere from the information beat that reveals them to the frame's last
  coded beat. A code step may still pass the encoder probe up to four
  cycles after an encoder soft reset. The encoder's queued-descriptor count
  is checked only when no frame is pending, and a push near a full encoder
  queue may be accepted or refused, because the cycle in which a frame's
  first encoder step is issued is not specified. NO_DESC and OVERRUN at a
  decoder soft reset keep the count window W of the specification.
- The scenarios read counters and IRQ_STATUS mostly at the end of a run,
  so the cycle in which an event counts is checked mainly through the irq
  pin. Moving every counter event by one cycle failed only one of the first
  40 seeds of the earlier regression generator. The current generator also
  pops, clears counters and clears IRQ_STATUS within two cycles of encoder
  completions.
- `rst_n` leaves every table word undefined, so after `rst_n` the host
  writes a slot's words again before it commits the slot. A table write cut
  by `rst_n` can store its word at a mixed or zero index, because the table
  stores have no reset while the write strobe, slot and index are cleared
  asynchronously.
- In `pfc_rmrx_step` the implicit `else` of the drop decision for a frame
  start that matches no descriptor can never be taken, because the
  condition is always true there. The coverage exclusion gives the reason,
  and the RTL was left as it was routed.
- `tb_pfc_gng` finds its vector file by looking upward from its run folder,
  so with `BUILD` outside the repository that bench fails.
- The worst path into each unit of the full build (Synthesis and timing) is
  from the run at 0cff33a, and `syn/paths.sh` was not run on the netlists
  of the release RTL.
- The committed cases of `small_dec_nodesc_lost` and `lanes1_dec_nodesc_lost`
  are not what `dv/model/gen_scenario.py` writes today, whose soft resets
  fall one cycle earlier in some trials. The committed cases pass and were
  left as they are, and the regenerated ones have not been run.
- `pfc_top.sv` has over 600 lines without blanks and comments, nearly all
  of them port connections of the unit instances.
- Verilator 5.052 fails when a struct type parameter is handed on to a child
  instance, so units declare their struct type parameters with defaults from
  `pfc_pkg::pfc_types#(CFG)` and instances pass only `CFG`.
