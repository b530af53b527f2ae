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

The interface, registers, code tables, decoding rules, test path and latency
are specified in `doc/interface.rst`. `doc/units.rst` gives the unit
boundaries, `doc/decoder.rst` the decoder design, `doc/noise_generator.rst`
the noise generator, `doc/synthesis.rst` the synthesis setup and figures, and
`doc/design_review.rst` the review findings with the tests that cover them.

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
| `formal` | SymbiYosys: no pre-store or post-store bank gets two accesses in a cycle, from the controller into processor 0 (abc pdr, unbounded) and for one processor under the controller's guarantee on its input word (k-induction, unbounded), which covers the chain by induction; the descriptor and completion queues lose, duplicate and reorder nothing (unbounded at depth 4 for the counts and at depth 2 for the tracked entries, and a bounded check of depth 8 for a completion that meets a soft reset) |
| `mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test; survivors must be proved equivalent (`dv/mutants/equivalent.tsv`, by eqy, or by a proof from reset with sby for a changed reset value) or waived with a reason (`dv/mutants/waivers.tsv`, at most two) |

Tests run on fixed seeds with assertions on and random initial state
(Verilator `--x-initial unique`, `+verilator+rand+reset+2`). Python needs
the pinned packages of `dv/model/requirements.txt`. `.ci/run` installs them
and ccache (which the mutant builds share), and runs the test command.
`COVERAGE=0` builds the simulations without coverage.

These targets run outside CI:

| Target | What it runs |
|---|---|
| `sweep` | three decoder scenarios (loopback, binding, rates) on each of eleven further builds |
| `regress SEEDS=N` | random traffic of every kind (soft resets, overruns, output FIFO overflows, lost descriptors) on N seeds over four small builds |
| `coverage` | `make test` followed by `make coverage-report` |
| `formal-deep` | bounded bank check of two processors, depth 40 |
| `synth`, `synth-layout` | ASAP7 synthesis and post-synthesis timing of the two builds |
| `pnr`, `pnr-report` | place and route of the layout build block by block (`BLOCK=` picks one, `PNR_STEP=synth` stops after synthesis), and the routed figures of every block |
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
what one routed run takes. `doc/synthesis.rst` has the setup and every run.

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
- LLR input in registered stages (halves queue with its beat control words
  in RAM, frame binding by tag one step ahead, step assembly with the bound
  descriptor's rate, slot issue), with a packing allowance in the slot rule
  and the extra delay reported in TUSER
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
| Decoder latency L at the defaults | at most 1,700 cycles, constant | 1,616 cycles, the same for every decoded beat and marker; LAT_DEC_PORT reads 1,625 (D_RX 6, D_OUT 3) | `make test` (sv_regs and every decoded beat of the decoder scenarios) |
| Encoder latency | at most 8 cycles, fixed | 5 cycles per full beat, 6 per partial beat | `make test` (every coded beat of the encoder scenarios) |
| Throughput | one step per cycle in both directions, only tails idle | one step per cycle in both directions, also across chain boundaries at full line rate and for back-to-back one-step frames; a lost descriptor can hold the next frame back by one slot, which its wait field carries | `make test` (throughput checks of the trace checker, scenarios `full_rate`, `small_full_rate`, `dec_one_step`, `small_dec_one_step`) |
| Fixed point against floating point, rate 1/2, BER 1e-4 | within 0.3 dB | 0.01 dB (3.00 against 2.99 dB Eb/N0, 2,048-step frames, 12 processors) | `python3 dv/model/accuracy.py` (full run); `make test` runs `--quick` |
| Noise generator variance | within 1% of the programmed value | +0.076%, +0.054%, +0.011% and +0.016% at K*sigma 0.75, 2, 8.5 and 40 (10^6 samples each) | `make test` (`dv/tests/test_gng.py` on RTL samples) |
| Inverse-CDF segments against SciPy `norm.ppf` | within 1 LSB | worst 0.754 LSB (2^-11) over 120 segments, 294,912 addresses | `make test` (`dv/tests/test_gng.py`) |
| Noise generator tail and distribution | tails to 6 sigma | largest output 6.338 sigma (smallest uniform); KS p-value 0.934 on 10^6 samples | `make test` (`dv/tests/test_gng.py`) |
| One access per pre-store bank per cycle | assertion and proof at small size | unbounded proof for one processor, bounded to depth 40 for two (lanes 1, m_max 16) | `make formal`, `make formal-deep` |
| Top-level tests | all pass | 67 of 67 pass at 6338d8b (8 register and table tests, 59 scenarios at four builds), none listed as known issues | `make test` |
| Mutants | every row killed, proved equivalent or waived (at most two waivers) | 63 rows: 56 killed, 5 proved equivalent, 2 waived | `make mutants` |
| Build sweep | all pass | 33 of 33 scenarios on 11 builds at 2c2a0fb, before the last LLR-input and time-line changes (see known issues) | `make sweep` |
| Random regression | all pass | 198 of 200 seeds pass on the RTL of 572dda7; regress_100 and regress_148 fail and are listed as known issues | `make regress SEEDS=200` |
| Line and branch coverage of `rtl/` | 90% of lines and branches | blocks 545 of 545 (100%) and branches 772 of 786 (98.2%) on the unit testbenches and the three small builds at 629a6f4; the top-level tests alone at bf6def2 give 99.6% and 97.3%; the default build is not measured, and the final RTL is not measured | `make coverage COVER_BUILDS="4,2,32,16 1,1,16,8 4,3,64,32"` (and `COVER_ARGS=--top-only`) |
| Cover points of the test plan | all hit | 33 of 35; a frame at the 2^24 - 1 step limit and a push refused for a full descriptor queue are not hit | `make coverage` |
| Gate-level reset of the layout build from X | every control output known after reset | every control output known in all 1,661 cycles after `rst_n` is released, through both soft resets, with the register reads as specified (LAT_DEC 84, LAT_DEC_PORT 93), on the netlist of `make synth-layout` at 2c2a0fb | `make gate-reset` |
| Decoder processor at 333 MHz, ASAP7 slow corner | no failing path | +1,596 ps after synthesis, one processor at the default configuration, worst path in the first check-node stage | `syn/synth.sh pfc_syn_dproc` |
| Full default build at 333 MHz, ASAP7 slow corner | no negative slack | -2,881 ps after synthesis at 9adbc25 (2,878,578 standard cells, 2,658 macros), on the descriptor-head path that the registered descriptor head has since removed; not run again (see known issues) | `make synth` |
| Layout build, cells | at most 60,000 standard cells | 162,668 standard cells and 144 macros at 2c2a0fb, 2.7 times the budget (see known issues) | `make synth-layout` |
| Layout build at 333 MHz, ASAP7 slow corner | no negative slack | -463 ps after synthesis at 2c2a0fb, all in the window shift of the LLR input (see known issues) | `make synth-layout` |

Synthesis figures are post-synthesis only, with an ideal clock and no wire
parasitics; `doc/synthesis.rst` has every run. The slack of the long paths
through the LLR input's decision stage moves by a few hundred ps between
runs of unchanged RTL. Place and route has not been run. It is meant for the
layout build (4 lanes, 2 processors, m_max 32) from the same configuration
and constraints, but that build is still about three times the size one
layout run takes.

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

- The layout build misses 333 MHz by 463 ps after `make synth-layout` at
  2c2a0fb. Every failing endpoint starts at the window count of
  `pfc_rmrx_buf` and passes the decision stage of `pfc_rmrx_step` into the
  window shift (2,099 endpoints), the DEC_LOST counter and the completion
  backlog. Binding and step assembly still decide in one cycle how many
  halves leave the window. Registering that count before it steers the
  shift is the planned cut. The descriptor-head path is gone.
- The full default build missed 333 MHz by 2,881 ps after `make synth` at
  9adbc25, on the descriptor-head path that is now registered, and has not
  been run since. Its time line (`pfc_time`) also failed by 271 ps, because
  the write pointer drove the addresses of 39 macro tiles and formed the read
  address through its increment. The read pointer is now its own register
  (`syn/synth.sh pfc_time` goes from -439 ps to +1,061 ps), but the full
  build has not been run with it. Its timing report needs about 12 GB, and
  the failing paths were grouped with `syn/paths.sh` on the same netlist.
- The layout build is 162,668 standard cells after `make synth-layout` at
  2c2a0fb, against a budget of 60,000. The noise generator alone is 36,845
  cells at 4 lanes, each processor about 24,600, `pfc_rmrx_buf` 25,375 and
  the scheduler 19,497. The build needs a smaller configuration or a unit
  split before place and route.
- The default build keeps the 17 reader copies of the code tables in flops
  (281,000 cells after synthesis), because each is below the 4,097-bit macro
  threshold of that build. `pfc_desc_q` keeps its eight entries in flops
  (over 512 bits, so by the house rule they belong behind `pfc_ram_1r1w`).
- `make regress SEEDS=200` fails on two seeds, listed in
  `dv/tests/known_issues.txt`: NO_DESC misses the last one or two beats
  dropped for want of a descriptor before a decoder soft reset. The
  regression ran on the RTL of 572dda7, and the build sweep on 2c2a0fb.
  Neither has been repeated since the time line's read pointer (and, for
  the sweep, the last LLR-input changes) landed.
- The slot of each lost-descriptor comparison has only a lower bound in
  "Step slots". With the rule that a pushed descriptor takes part from
  slot e + 4, a push close to a frame start can be lost at that frame start
  or at the next one. The model accepts either, so the tests do not pin
  this down.
- AWREADY, WREADY and ARREADY pass one gate (AND with `rst_n`) after their
  flops, so that they are low in reset and high in the first cycle after
  it. Every other output of the block comes straight from a flop, which
  `make elab` checks for the encoder-path streams and the AXI4-Lite
  responses.
- The OFIFO_OVF event leaves `pfc_dout` unregistered, so a short path runs
  from the FIFO's overflow decision into the counter and IRQ_STATUS of
  `pfc_regs`.
- The ASAP7 platform does not define what a fakeregfile read returns when
  the same word is written at that edge, nor the polarity of `wmask_in`.
  Its Liberty views are silent and the LEF is physical only. The wrappers
  and macro models assume the old word, and `pfc_dline` and the DM store of
  `pfc_dproc` depend on it.
- The layout build keeps only modules above 20,000 gates in synthesis,
  because ABC asserts on `pfc_len_mod` mapped alone at that configuration.
- Test-path settings can be written only while both paths are in soft
  reset, so the noise level cannot change during a run.
- The noise generator's taus88 streams are linear, so the XOR of two
  streams is the same sequence for every seed. No correlation is measured
  (at most 0.0265), but the streams are not independent in a stronger sense.
- After a broken chain, masked edges count as erasures for m_max steps, and
  at rates 3/4 and 4/5 this leaves those steps uncorrected.
- A dropped pre-store write leaves its word stale, so the decisions that
  depend on it are not defined. The step is counted and flagged.
- The unbounded formal proof covers processor 0 only. Later processors are
  covered by the bounded check and by the simulation assertion on every
  bank.
- Coverage is measured outside CI (about 50 minutes on the small builds)
  and not on the default build. Two cover points are not hit, and nine
  branches of the LLR input and three refusals of test-path register writes
  were not reached at the last full measurement.
- The gate-level reset check runs on the layout build only, with no stream
  traffic, in a zero-delay simulation. Reset with every processor full
  (DR-3) is checked in RTL simulation only. Place and route is not run.
- `pfc_top.sv` has 617 lines without blanks and comments, nearly all of
  them port connections of the unit instances.
- Verilator 5.052 fails when a struct type parameter is handed on to a child
  instance, so units declare their struct type parameters with defaults from
  `pfc_pkg::pfc_types#(CFG)` and instances pass only `CFG`.
