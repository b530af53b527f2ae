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

The test command is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`pfc_top`) and the layout build (`pfc_top_layout`: 4 lanes, 2 processors, m_max 32) |
| `test` | unit testbenches, the Python checks of the tables and the reference model, and the top-level tests (register and table tests in SystemVerilog, scenarios checked bit for bit by the reference model on the simulation trace) |
| `elab` | Yosys `read_slang` of both builds, with no latch, combinational loop, undriven or multiply driven net |
| `mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |

Tests run on fixed seeds with assertions on and random initial state
(Verilator `--x-initial unique`, `+verilator+rand+reset+2`). Python needs
the pinned packages of `dv/model/requirements.txt`. `.ci/run` installs them
and runs the test command.

## Measured results

Results are added here as they are measured, each with the target that
measured it.
