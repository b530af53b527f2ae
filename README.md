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
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`pfc_top`) and the layout build (`pfc_top_layout`: 4 lanes, 2 processors, m_max 32) |
| `test` | unit testbenches (`tb_pfc_rmrx` on seeds 1 to 64), the Python checks of the tables, the reference model, the test-path model and the noise generator (SciPy on samples captured from RTL simulation), and the top-level tests (register and table tests in SystemVerilog, scenarios checked bit for bit by the reference model on the simulation trace) |
| `elab` | Yosys `read_slang` of both builds, with no latch, combinational loop, undriven or multiply driven net; cone checks that the encoder-path stream outputs (`tx_info_tready`, `tx_coded_*`) come straight from flops and that no tag or length bit of the descriptor head reaches `dec_head_bind` or `dec_head_lost` in the same cycle |
| `formal` | SymbiYosys proof that no pre-store or post-store bank gets two accesses in a cycle, for any table contents (`formal-deep` adds a longer bounded check outside CI) |
| `mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test; survivors must be proved equivalent (`dv/mutants/equivalent.tsv`, by eqy, or by a proof from reset with sby for a changed reset value) or waived with a reason (`dv/mutants/waivers.tsv`, at most two) |

Tests run on fixed seeds with assertions on and random initial state
(Verilator `--x-initial unique`, `+verilator+rand+reset+2`). Python needs
the pinned packages of `dv/model/requirements.txt`. `.ci/run` installs them
and runs the test command.

These targets run outside CI:

| Target | What it runs |
|---|---|
| `sweep` | three decoder scenarios (loopback, binding, rates) on each of eleven further builds |
| `regress SEEDS=N` | random traffic of every kind (soft resets, overruns, output FIFO overflows, lost descriptors) on N seeds over four small builds |
| `formal-deep` | bounded bank check of two processors, depth 40 |
| `synth`, `synth-layout` | ASAP7 synthesis and post-synthesis timing of the two builds |
| `gate-reset` | the `make synth-layout` netlist in Icarus with the ASAP7 cell models and the macro models of `dv/macros`, started from X: every control output known in every cycle after `rst_n` is released, register reads (ID, BUILD0, the latencies) and both soft resets; run `make synth-layout` first |
| `coverage` | line and branch coverage of `rtl/` over the unit testbenches and the top-level tests of `COVER_BUILDS`, with the exclusions of `dv/coverage/exclusions.txt`, and the cover points of the test plan (about 50 minutes on the three small builds) |
| `python3 dv/model/tail_study.py` | error rate against Eb/N0 for tail extensions of 0, M/2 and M (about 40 minutes) |
| `python3 dv/model/accuracy.py` | the full fixed-point against floating-point study (`make test` runs `--quick`) |

Top-level builds (lanes, processors, m_max, t_max):

| Run by | Builds |
|---|---|
| `make test` (CI) | 32,12,128,64; 4,2,32,16; 1,1,16,8; 4,3,64,32 |
| `make sweep` only | 1,3,16,8; 4,4,64,32; 1,5,32,16; 4,6,16,8; 1,7,64,32; 4,8,32,16; 1,9,128,64; 4,10,16,8; 1,11,32,16; 4,12,128,64; 32,2,16,8 |

Together they cover lanes 1, 4 and 32, every processor count from 1 to 12
and m_max 16, 32, 64 and 128. The decoder unit tests add 1 to 3 processors.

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
- LLR input in registered stages (halves queue, frame binding by tag one
  step ahead, step assembly with the bound descriptor's rate, slot issue),
  with a packing allowance in the slot rule and the extra delay reported in
  TUSER
- output FIFO in RAM behind a registered port stage, whose overflow drops and
  closes only the frame concerned; every stream port is registered toward
  the internal state
- test path: PRBS-7/15/23/31 source restarted per frame from seed and tag,
  PRBS checker with 48-bit bit, error and frame counters, CRC-32 signatures
  of all four streams, Gaussian noise generator of 2L samples per cycle
  (piecewise-quadratic inverse CDF, tails to 6.3 sigma) and a loopback from
  coded out to LLR in
- AXI4-Lite registers with interrupts, event counters, descriptor and
  completion queues, table windows, test-path registers and the latency
  readout; C header in `sw/pfc_regs.h`

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decoder latency L at the defaults | at most 1,700 cycles, constant | 1,616 cycles, the same for every decoded beat and marker; LAT_DEC_PORT reads 1,625 (D_RX 6, D_OUT 3) | `make test` (sv_regs and every decoded beat of the decoder scenarios) |
| Encoder latency | at most 8 cycles, fixed | 5 cycles per full beat, 6 per partial beat | `make test` (every coded beat of the encoder scenarios) |
| Throughput | one step per cycle in both directions, only tails idle | encoder: one step per cycle in every encoder scenario; decoder: missed at full line rate, see known issues | `make test` (throughput checks of the trace checker, scenario `full_rate`) |
| Fixed point against floating point, rate 1/2, BER 1e-4 | within 0.3 dB | 0.01 dB (3.00 against 2.99 dB Eb/N0, 2,048-step frames, 12 processors) | `python3 dv/model/accuracy.py` (full run); `make test` runs `--quick` |
| Noise generator variance | within 1% of the programmed value | +0.076%, +0.054%, +0.011% and +0.016% at K*sigma 0.75, 2, 8.5 and 40 (10^6 samples each) | `make test` (`dv/tests/test_gng.py` on RTL samples) |
| Inverse-CDF segments against SciPy `norm.ppf` | within 1 LSB | worst 0.754 LSB (2^-11) over 120 segments, 294,912 addresses | `make test` (`dv/tests/test_gng.py`) |
| Noise generator tail and distribution | tails to 6 sigma | largest output 6.338 sigma (smallest uniform); KS p-value 0.934 on 10^6 samples | `make test` (`dv/tests/test_gng.py`) |
| One access per pre-store bank per cycle | assertion and proof at small size | unbounded proof for one processor, bounded to depth 40 for two (lanes 1, m_max 16) | `make formal`, `make formal-deep` |
| Top-level tests | all pass | 63 of 65 pass (8 register and table tests, 57 scenarios at four builds); `full_rate` and `small_full_rate` fail and are listed as known issues | `make test` |
| Build sweep | all pass | 33 of 33 scenarios on 11 builds (run before the last merges, see known issues) | `make sweep` |
| Random regression | all pass | 158 of 200 seeds pass, 42 fail and are listed as known issues | `make regress SEEDS=200` |
| Full default build at 333 MHz, ASAP7 slow corner | no negative slack | -928 ps after synthesis (2,976,730 cells, 1,020 macros) on the RTL before this rework | `make synth` |
| Layout build, cells | at most 60,000 standard cells | 166,067 standard cells and 142 macros, 2.8 times the budget (see known issues) | `make synth-layout` |
| Layout build at 333 MHz, ASAP7 slow corner | no negative slack | -1,774 ps after synthesis on the merged design; the best figure is -365 ps, synthesized flat before the LLR-input and port rework | `make synth-layout`; the best figure by `syn/synth.sh pfc_top_layout SYNTH_MEMORY_MAX_BITS=32768 FLOW_VARIANT=flat` |

Synthesis figures are post-synthesis only, with an ideal clock and no wire
parasitics; `doc/synthesis.rst` has every run. Place and route has not been
run. It is meant for the layout build (4 lanes, 2 processors, m_max 32) from
the same configuration and constraints, but that build is still about three
times the size one layout run takes.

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

- The decoder misses one step per cycle at full line rate. With the
  packing allowance, a chain whose first step waits for packing starts one
  slot late, so an idle slot is left between chains, although "Step slots"
  in the specification says a continuously packed stream has no gap across
  chain boundaries. Scenarios `full_rate` and `small_full_rate` fail for
  this reason and are listed in `dv/tests/known_issues.txt`.
- Descriptor takes (bind or lost) are at least two slots apart, so
  back-to-back one-step frames at line rate fall behind, with gaps and then
  overruns. Showing the descriptor behind the head as well would restore
  one take per slot.
- `tb_pfc_rmrx` fails on seeds 3 and 60, two corners of frames with no
  descriptor (one after a one-step frame, and two in a row), listed in
  `dv/tests/known_issues.txt`.
- `make regress SEEDS=200` fails on 42 seeds, listed in
  `dv/tests/known_issues.txt`. In 35 of them DEC_SHORT, DEC_LONG or
  OFIFO_OVF counts a frame whose record a decoder soft reset later aborts,
  which the specification does not settle, and in three NO_DESC differs by a
  few beats around a decoder soft reset. Three show the queued-descriptor
  count one too high after lost descriptors, and one counts OVERRUN twice
  after a burst. The regression ran before the port and LLR-input rework
  was merged.
- `make sweep` passed on RTL from before the test path, port and LLR-input
  merges, and has not been repeated on the merged design.
- The full default build misses 333 MHz by 928 ps after synthesis, on the
  RTL before this rework. The failing path runs from the decoder descriptor
  queue head through the tag compares of the LLR input into the DEC_LOST
  counter and the completion queue. The staged LLR input now registers the
  compares that bind a frame, but `dec_head_lost` still reaches the
  descriptor head combinationally through the buffer's overrun decision for
  the arriving beat. Moving that decision a cycle needs a specification
  change. The full build has not been synthesized again since the rework.
- The layout build is 166,067 standard cells after `make synth-layout`,
  against a budget of 60,000, and misses 333 MHz by 1,774 ps on the
  descriptor-head path above (best layout figure -365 ps, flat synthesis
  before the rework). The noise generator alone is 35,980 cells at 4 lanes
  (about 4,500 per sample), each processor about 25,000 and the scheduler
  26,171. The build needs a smaller configuration or a unit split before
  place and route.
- The fakeregfile libraries do not say what a read returns when the same
  word is written in that cycle. The wrappers and macro models assume the
  old word, which must be confirmed before tapeout.
- The layout build keeps only modules above 20,000 gates in synthesis,
  because ABC asserts on `pfc_len_mod` mapped alone at that configuration.
- The PRBS checker skips every decoded beat with err set, including the
  last real step of a frame closed early, which is therefore never
  compared. Test-path settings can be written only while both paths are in
  soft reset, so the noise level cannot change during a run.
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
- `pfc_regs.sv` (661 lines without blanks and comments) and `pfc_rmrx.sv`
  (609) are above the 600-line split guide. Binding and step assembly in
  `pfc_rmrx` still decide in one cycle.
- Coverage, the gate-level reset check and place and route are not run.
- Verilator 5.052 fails when a struct type parameter is handed on to a child
  instance, so units declare their struct type parameters with defaults from
  `pfc_pkg::pfc_types#(CFG)` and instances pass only `CFG`.
