# Clematis-dToF

Clematis-dToF is a direct time-of-flight ranging processor for a SiPM line
receiver. Every channel turns its sampled SPAD hits into coarse and fine
histograms, corrects them for pileup and finds up to `ZONES` echoes per
line. The records leave on an AXI4-Stream port, and the block is set up
through APB4 registers. It is written in SystemVerilog for 384 MHz on ASAP7.

```
               +-------------------------- clm_chan (x NUM_CH) ---------------------------+
 i_spad_hit -->| clm_fe --> clm_coinc --> clm_chist --> clm_peak --> clm_fhist             |
               +---------------------------------------------------------------|---------+
                                                                               | zones, bins
   APB4 <---> clm_regs          clm_seq --> o_laser_fire                       v
                                                                         clm_rng (ranging lanes)
                                                                               |
                                                                               v
                                                     AXI4-Stream <------- clm_out
```

## Features

- `NUM_CH` receiver channels of `SPADS` SPADs each, sampled in eight fine bins per cycle
- N-of-M coincidence over a window of up to `WIN_MAX` fine bins
- Coarse and fine histograms, with Coates pileup correction
- Up to `ZONES` echoes per channel and line
- Records on AXI4-Stream, registers on APB4, interrupt output

The ports, registers and record fields are specified in the Clematis-dToF
interface specification (`doc/interface.rst`). The C register header is
`include/clm_regs.h`.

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

A new RTL file must be added to `rtl/clm_rtl.f` in dependency order, because
`make lint` fails on any `rtl/*.sv` or `rtl/macros/*.sv` file that the list
does not name.

## Building and testing

The flow needs GNU Make, Python 3 with NumPy, Verilator, slang, Verible and
SymbiYosys. The commands of the simulator and of synthesis are kept in
`tools/`, whose README gives their versions and which tool runs each step.

The test command, which CI runs as well, is:

```
make -j$(nproc) ci
```

| Target          | What it does                                                                       |
|-----------------|------------------------------------------------------------------------------------|
| `make lint`     | file list check, Verible format check, Verilator `-Wall` and slang on every build |
| `make elab`     | synthesis lint of every build, refusing latches, loops and undriven or multiply driven nets |
| `make test`     | every test of `dv/tests.txt` in the simulator and in Verilator                    |
| `make formal`   | every proof `dv/formal/*/*.sby`                                                    |
| `make coverage` | line and branch coverage of the top-level tests in the default build (Verilator)   |
| `make ci`       | lint, elab and formal, then test                                                  |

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
stays current.

## Measured results

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
|        |        |          |             |

## Known issues

- The RTL is being completed, and `make lint` reports Verible formatting
  differences and Verilator warnings in several units.
