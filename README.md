# Clematis-dToF

Clematis-dToF is a direct time-of-flight ranging processor for a SiPM line
receiver. Every channel applies N-of-M coincidence to its sampled SPAD hits,
builds a coarse histogram over the whole range gate, picks up to `ZONES`
returns, and builds a fine histogram around each of them. Two shared ranging
lanes correct the fine histograms for pileup and find each echo's range to
1/256 of a fine bin. The records leave in channel order on an AXI4-Stream
port, and the block is set up through APB4 registers. It is written in
SystemVerilog for 384 MHz on ASAP7.

```
                 +----------------------- clm_chan (x NUM_CH) -----------------------+
  i_spad_hit --->| clm_fe -> clm_coinc -+-> clm_chist -> clm_peak --(zone bases)--+   |
                 |                      |                                         v   |
                 |                      +-----------------------------------> clm_fhist|
                 +--------------------------------------------------------------|----+
                        ^ shots                                                 | bins
  o_laser_fire <--- clm_seq <--- credits ---+                                   v
                        ^                   |                          clm_rng (two lanes)
  APB4 <--------> clm_regs (settings)       |                                   |
                                            +------- clm_out <------------------+
                                                        |
                                                        v
                                                   AXI4-Stream
```

## Features

- `NUM_CH` channels of `SPADS` SPADs, each sampled in eight 325.5 ps fine bins per cycle
- Per-channel time-zero offset, SPAD enable mask, range gate and near-field blanking
- N-of-M coincidence at all eight positions of a cycle, window up to `WIN_MAX` fine bins, holdoff 8 to 32
- 768-bin coarse histogram in two SRAM banks, with lazy clear
- Zone decision by trimmed-mean ambient, CFAR threshold, boxcar and exact greedy selection of up to three returns
- Fine histogram of 96 bins per zone, with the dead-time sum of the guard bins
- Coates pileup correction, ambient subtraction, five-bin centroid, width, intensity, confidence, walk and calibration
- Laser schedule with per-shot pseudorandom dither, held while the output FIFO lacks room for a line
- Staged settings applied at drained line boundaries, clamped at the apply

The ports, registers, record format and every rule the block follows are in
the Clematis-dToF interface specification. The design itself is described in
the design description, and the test plan and the design review's findings
have documents of their own. All four are in `doc/`. The C register header
is `include/clm_regs.h`.

## Builds

Each build is a file list in `rtl/` that sets the build macros and names the
shared source list `rtl/clm_rtl.f`.

| Build   | NUM_CH | SPADS | WIN_MAX | ZONES |
|---------|--------|-------|---------|-------|
| default | 16     | 16    | 32      | 2     |
| ch1     | 1      | 16    | 32      | 2     |
| ch4     | 4      | 16    | 32      | 2     |
| ch32    | 32     | 16    | 32      | 2     |
| spads4  | 16     | 4     | 32      | 2     |
| spads12 | 16     | 12    | 32      | 2     |
| win8    | 16     | 16    | 8       | 2     |
| zones1  | 16     | 16    | 32      | 1     |
| zones3  | 16     | 16    | 32      | 3     |

Other builds are possible within the ranges of the interface specification
(Build parameters): 1 to 32 channels, 1 to 16 SPADs, a window of 2 to 32
fine bins, 1 to 3 zones, and at most 72 channels times zones, which keeps
the last record of a line inside its 640-cycle bound. `clm_top` stops at
elaboration with a plain error for any build outside them, and `make lint`
checks that 32 channels with three zones are refused.

A new RTL file must be added to `rtl/clm_rtl.f` in dependency order, because
`make lint` fails on any `rtl/*.sv` or `rtl/macros/*.sv` file that the list
does not name.

## Building and testing

The flow needs GNU Make, Python 3 with NumPy and SciPy, Verilator, slang,
Verible, SymbiYosys and the team's simulator and synthesis tools. The
commands of the team's tools are kept in `tools/`, whose README gives their
versions and which tool runs each step. `.ci/run` installs the packages it
needs and runs the test command:

```
make -j$(nproc) ci
```

| Target             | What it does                                                                          |
|--------------------|---------------------------------------------------------------------------------------|
| `make lint`        | file list check, Verible format check, refusal of an unsupported build, Verilator `-Wall` and slang on every build |
| `make elab`        | synthesis lint of every build, refusing latches, loops and undriven or multiply driven nets |
| `make test`        | every test of `dv/tests.txt`, in the simulator and in Verilator                      |
| `make formal`      | every proof `dv/formal/*/*.sby`                                                       |
| `make mutants`     | the planted faults of `dv/mutants/mutants.tsv`, each in a copy of the tree           |
| `make ci`          | lint, elab, formal, mutants and coverage, then test                                   |
| `make coverage`    | line and branch coverage of the top-level tests in the default build, at least 90 %  |
| `make synth`       | synthesis and timing of `clm_top` at `SYNTH_BUILD` (default `ch4`)                    |
| `make synth-full`  | synthesis and timing of `clm_top` in the default build                                |
| `make synth-units` | synthesis and timing of each unit alone                                               |

A subset runs with `TESTS`, `BUILDS` and `SIMS`, for example
`make test TESTS=top_line BUILDS=ch1 SIMS=verilator`. The simulators are
named `sim` (the team's simulator) and `verilator`. `SEED=N` shifts the seed
of every test, and logs are written under `build/test/`.

Every test starts from a random initial state and runs with assertions on.
A test passes only if the simulator exits with 0 and its log holds
`TEST PASSED` and no error or assertion failure. The runner prints one line
per test, build and simulator, and closes with the line `N passed, N failed`.
Known failures are listed in `dv/known_failures.txt`. They still run and are
reported as XFAIL, and a listed test that passes fails the run, so the list
stays current. The list is empty today.

## Measured results

Every figure was printed by a test or a tool run on the current RTL. The
latency figures are the largest over the tests that measure them, at one
seed per test.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Zone decision after the last coarse gate's end | 160 cycles | 28 to 30 cycles in every build | `make test` (`top_zone_latency` and others) |
| Last record after the last fine gate's end, sink ready | 640 cycles | default 294, ch1 68, ch4 102, ch32 544, spads4 275, spads12 271, win8 284, zones1 163, zones3 422 | `make test` (`top_line`, `top_dense`, `top_record_latency`, both simulators) |
| Sink ready at random 50 % | no record lost, laser held | no record lost, no shot fired without room, every build | `make test` (`top_backpressure`) |
| Every channel accepting in every cycle of every gate | both histograms exact | exact in every build | `make test` (`top_dense`) |
| Ranges within 1/16 fine bin of the double-precision model, 2,000 pixels | 99 % | 99.6 % to 99.9 % per build | `make test` (`rng_lane_ranging`) |
| Records bit-exact to the fixed-point model | every record | every record of every test | `make test` |
| Coincidence detector against the one-position-per-step model | proof | proved by k-induction, depth 6 | `make formal` |
| Stream held stable under backpressure, closed after a port reset (record packer, 2 channels) | proof | proved (property-directed reachability) | `make formal` |
| Beat order, TLAST and payload of the record packer | proof | bounded check to depth 12 only, about one line | `make formal` |
| Array reads that can pass the end, synthesis lint | none | none in any build | `make elab` |
| Planted faults | 30, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Line and branch coverage of the RTL, top-level tests, default build | 90 % | 99.5 % of lines (1671 of 1679), 98.8 % of branches (859 of 869), no exclusion | `make coverage` |
| Setup at the slow corner, 384 MHz, default build | no negative slack | met, +12 ps estimated with wires, +61 ps ideal clock, 769k cells | `make synth-full` |
| Setup at the slow corner, 384 MHz, ch4 | no negative slack | met, +89 ps estimated, +155 ps ideal clock, 230k cells | `make synth` |

A full `make ci` took 26 to 38 minutes on eight cores, most of it in
Verilator builds (704 test runs and the coverage run).

## Known issues

- The histogram readout (`clm_dma`) and the statistics unit (`clm_stat`) are
  not built. The AXI4 write master is held idle, the `DMA` and `STAT`
  interrupt bits stay zero, and the readout case of the design review (32
  channels, one shot a phase) has no test yet. The coarse accumulator's
  readout port is built and tested at unit level only. It grants free cycles
  whether or not the bank is readable, and with no release input its lost
  flag pulses about every other line, so the readout unit must follow
  `o_bank_readable` itself.
- Place and route (`make pnr`), the equivalence check of a routed netlist,
  and the gate-level test of the synthesized netlist have not been run.
  Synthesis times setup at the slow corner only, and hold and the fast
  corner are not checked. The port delays in `syn/clm_top.sdc` (a fifth of
  the period on each side) are our own assumption. At 230k cells even the
  4-channel build is far past the size that the router takes whole, so a
  layout will have to go unit by unit or at one channel.
- The test plan's cover points are not written as covergroups, so coverage
  is measured on lines and branches only.
- The proofs of a single increment per accept across bank swaps and of the
  zone-decision bound are not written, and the record packer's beat order
  is only checked to depth 12, which covers about one line and no buffer
  wrap. Related concurrent assertions (one write per coarse word per shot,
  the decision budget) run in every simulation, and the testbenches check
  the beat order against the model. The packer's own
  concurrent assertions are not part of its proof, because the proof tool
  reads it with assertions ignored.
- Mutants: no line of `clm_coinc`, `clm_out` or `clm_rng` was drawn, so the
  draw says nothing about their tests. Row m11 is waived on an argument about
  the tap protocol that the equivalence checker could not prove, and m25
  (the zone set loads two cycles later, inside the bound) is waived as well.
- The top-level testbench compares counters only when the block is idle,
  knows the moment of an apply to within a few cycles, and does not check a
  counter clear or an interrupt clear that collides with its event, nor an
  update written in the apply cycle. These are covered at unit level by the
  register testbench.
- While a channel waits for its lane, its fine-histogram read port shows the
  reads of the channel being ranged. The reads are harmless, but they let a
  read-coverage check pass on reads meant for another channel.
