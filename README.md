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
            +-----------+   +---------+   +----------+
 info in -->| pfc_sched |-->| pfc_enc |-->| pfc_rmtx |--> coded out
            |  (queues, |   +---------+   +----------+
 AXI4-Lite  |  context) |
 <-> pfc_regs <-> pfc_tbl (two code slots)
            |           |
 LLR in --->| pfc_rmrx  |--> pfc_dec_core: head, pfc_dctl,   --> pfc_dout --> decoded out
            +-----------+    pfc_dproc x num_proc              (FIFO, counts,
                 \                                              records)
                  +------> pfc_time (markers, tags, flags) -----^
```

The interface, registers, code tables, decoding rules and latency are
specified in `doc/interface.rst`. `doc/units.rst` gives the unit
boundaries and `doc/design_review.rst` the review findings with the tests
that cover them.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`pfc_top`) and the layout build (`pfc_top_layout`: 4 lanes, 2 processors, m_max 32) |
| `test` | unit testbenches, the Python checks of the tables and the reference model, and the top-level tests (register and table tests in SystemVerilog, scenarios checked bit for bit by the reference model on the simulation trace) |
| `elab` | Yosys `read_slang` of both builds, with no latch, combinational loop, undriven or multiply driven net |
| `formal` | SymbiYosys proof that no pre-store or post-store bank gets two accesses in a cycle, for any table contents (`formal-deep` adds a longer bounded check outside CI) |
| `mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test; survivors must be proved equivalent (`dv/mutants/equivalent.tsv`, by eqy, or by a proof from reset with sby for a changed reset value) or waived with a reason (`dv/mutants/waivers.tsv`, at most two) |

Tests run on fixed seeds with assertions on and random initial state
(Verilator `--x-initial unique`, `+verilator+rand+reset+2`). Python needs
the pinned packages of `dv/model/requirements.txt`. `.ci/run` installs them
and runs the test command.

## Features

- 32 lockstep lanes of one time-varying (M,3,6) code with M up to 128 and
  period up to 64, loaded at run time into two double-buffered slots and
  switched step-exactly by the frame descriptors
- transposed encoder with a one-hot phase ring and all-phase termination,
  checking that the state is zero at the end of every tail
- puncturing to rates 1/2, 2/3, 3/4 and 4/5, packed onto 64-bit beats with
  no padding between frames
- decoder of twelve identical processors with a shared controller, a
  two-stage offset min-sum check node, graph-colored single-port pre-store
  banks, a steered post store and a CN-to-VN bypass; inactive processors are
  pure delays of the same length
- LLR input that binds frames by tag, places every step in a slot that
  follows its LLR arrival, and reports the extra delay in TUSER
- output FIFO whose overflow drops and closes only the frame concerned
- AXI4-Lite registers with interrupts, event counters, descriptor and
  completion queues, table windows and the latency readout; C header in
  `sw/pfc_regs.h`

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decoder latency L at the defaults | at most 1,700 cycles, constant | 1,616 cycles, the same for every decoded beat and marker | `make test` (sv_regs and every decoded beat of the decoder scenarios) |
| Encoder latency | at most 8 cycles, fixed | 4 cycles per full beat, 5 per partial beat | `make test` (every coded beat of the encoder scenarios) |
| Throughput | one step per cycle, only tails idle | one step per cycle in every encoder scenario | `make test` (throughput check of the trace checker) |
| Fixed point against floating point, rate 1/2, BER 1e-4 | within 0.3 dB | 0.01 dB (3.00 against 2.99 dB Eb/N0, 2,048-step frames, 12 processors) | `python3 dv/model/accuracy.py` (full run); `make test` runs `--quick` |
| One access per pre-store bank per cycle | assertion and proof at small size | unbounded proof for one processor, bounded to depth 40 for two (lanes 1, m_max 16) | `make formal`, `make formal-deep` |
| Top-level tests | all pass | 40 of 40 (8 register and table tests, 32 scenarios at four builds) | `make test` |
| Decoder processor at 333 MHz, ASAP7 slow corner | no negative slack | +1,625 ps worst slack after synthesis (156,734 cells, ideal clock, no parasitics) | `syn/synth.sh pfc_syn_dproc` |
| Layout build at 333 MHz, ASAP7 slow corner | no negative slack | -139 ps after synthesis (387,383 cells) | `make synth-layout` |

Synthesis figures are post-synthesis only, with an ideal clock and no wire
parasitics; `doc/synthesis.rst` has every unit. The full default build
(`make synth`) was stopped after about 75 minutes in technology mapping,
so it has no figure yet, and place and route has not been run. Place and route is meant for the layout build (4 lanes, 2 processors,
m_max 32) from the same configuration and constraints, but at 387,383 cells
that build is far past the size one layout run takes, so it needs a smaller
configuration or a unit-by-unit split.

Builds under test: lanes 32, 4 and 1; processors 12, 2 and 1 at the top
level and 1 to 3 in the decoder unit tests; m_max 128, 64, 32 and 16.

## Known issues

These are open today. Each stays listed until it is fixed.

- The LLR input issues the step after a frame with no descriptor one slot
  late in some cases. `tb_pfc_rmrx` fails on seeds 2 to 11 for this reason
  (listed in `dv/tests/known_issues.txt`, run by `make test` without
  failing it).
- The layout build misses 333 MHz by 139 ps after synthesis. The failing
  path runs unregistered from the decoder descriptor queue head through the
  tag comparisons of `pfc_rmrx` into the DEC_LOST counter and the
  completion queue. A generic-gate count also shows about 125 logic levels
  from the descriptor head to the unpack window in `pfc_rmrx`. A pre-decode
  stage is planned, which will make D_RX 6.
- The code-table arrays of `pfc_tbl` and the output FIFO of `pfc_dout` are
  flop arrays above 4,096 bits, so synthesis needs the memory guard raised
  (`SYNTH_MEMORY_MAX_BITS=32768` in the synth targets). `pfc_tbl` is also
  larger than a decoder processor (688,061 cells after synthesis), because
  each of its five read ports selects a whole row from every slot and
  phase. Per-reader RAM copies are the planned fix.
- The coded-out TREADY reaches the encoder's table address and state enable
  combinationally through `pfc_rmtx` and `pfc_enc`. This path has not been
  timed.
- The slot rule has no allowance for packing, so a chain that starts in
  half 1 of a beat at rates 2/3, 3/4 and 4/5 counts an underrun and a wait
  of one cycle in normal traffic.
- Checks beyond the end of a terminated frame are not run, so residual
  errors gather in the last steps of a frame and the error rate flattens
  (3.8e-5 at 3.5 dB with 2,048-step frames).
- After a broken chain, masked edges count as erasures for m_max steps, and
  at rates 3/4 and 4/5 this leaves those steps uncorrected.
- A dropped pre-store write leaves its word stale, so the decisions that
  depend on it are not defined. The step is counted and flagged.
- The unbounded formal proof covers processor 0 only. Later processors are
  covered by the bounded check and by the simulation assertion on every
  bank.
- The galois syndrome check of the traced coded stream covers only
  rate-1/2 chains, of which the scenarios hold a few.
- The test path (`pfc_bist`: PRBS source and checker, CRC-32 signatures, BER
  counters, Gaussian noise generator and loopback) is not built, so the
  noise-generator figures are not measured, and two of the thirty mutant
  rows are still to be drawn for it.
- Coverage, the gate-level reset check, synthesis of the full default
  build and place and route are not run yet.
- Verilator 5.052 fails when a struct type parameter is handed on to a child
  instance, so units declare their struct type parameters with defaults from
  `pfc_pkg::pfc_types#(CFG)` and instances pass only `CFG`.
