# Clematis-dToF

Clematis-dToF is a direct time-of-flight ranging processor for a SiPM line
receiver. Every channel applies N-of-M coincidence to its sampled SPAD hits,
builds a coarse histogram over the whole range gate, picks up to `ZONES`
returns, and builds a fine histogram around each of them. Two shared ranging
lanes correct the fine histograms for pileup and find each echo's range to
1/256 of a fine bin. The records leave in channel order on an AXI4-Stream
port. In flash mode the same channels read a receiver array of `ROWS` rows,
one row per shot, and a line gives the records of every pixel of the array.
With spatial coincidence on, a channel accepts a coincidence only where its
neighbouring channels saw one near the same gate time, which removes most
ambient accepts before they reach the histograms. With blooming suppression
on, the echoes that stray light from a retroreflector leaves in the pixels
around it are marked on the stream's `o_tuser`, and can have their valid
bit cleared. A readout unit copies the coarse histograms of a chosen line to memory
through an AXI4 write master, a statistics unit keeps per-channel counts over
periods of lines, and the block is set up through APB4 registers. It is
written in SystemVerilog for 384 MHz on ASAP7.

Release 1.0 was the line-mode block, with its layout at four channels
passing every criterion and proved equal to its RTL. Release 1.1 added flash
mode, with its proofs, planted faults, cover points, synthesis, layout and
the full regression. Release 1.2 added spatial coincidence, with its
proofs, planted faults, cover points, synthesis, layout at four channels
proved equal to its RTL, and the full regression, which passed build by
build on its RTL (commit a84075f; the RTL of commit ae1fa0e is the same).
Its two misses have since been mended: the third waived planted fault is
proved equivalent, and the four-channel synthesis meets setup with an ideal
clock now that the ambient and threshold steps of the zone finder take two
registered steps each. Blooming suppression is in the RTL, with its unit
and top-level tests, proofs, planted faults, cover points, synthesis and a
layout at four channels proved equal to its RTL. Release 1.3 is declared
on the RTL of commit f369d3c, with blooming suppression: its proofs,
planted faults, cover points, synthesis, layout, equivalence, netlist tests
and the full regression, run build by build on that RTL (Measured results),
are in. The hand-over bound that the regression found broken in the
one-zone build was the assertion's, stated too strongly for one zone, and
is now stated from each pixel's turn. Since then CI has been cut to fit
a machine of two cores (Measured results), and the coarse banks have one
RAM port per row region, the first step towards last-strong selection,
which is not yet built. A counted run that `CTRL.EN` restarts in its last
line now goes on with a new run, as the specification asks, where before
EN cleared itself after that line. Each figure
under Measured results names the make target that measured it and says
which RTL it was taken on.

```
                          flags to and from the neighbouring slices
                                    ^      |
                 +------------------|------v------ clm_chan (x NUM_CH) ---------------------------+
  i_spad_hit --->| clm_fe -> clm_spatial -> clm_coinc -+-> clm_chist -> clm_peak --(zone bases)--+  |
                 |                                     |       |                                 v  |
                 |                                     +-------|---------------------------> clm_fhist
                 +---------------------------------------------|--------------------------------|---+
                        ^ shots                                | idle banks                     | bins
  o_laser_fire <--- clm_seq <-- credits --+                    v                                v
                        ^                 |                 clm_dma ---> AXI4 master   clm_rng (two lanes)
                        |                 |                                                     |
  APB4 <--------> clm_regs <--- clm_stat <---(counts, ambient, echo results)--------------------+
                                          |                                                     v
                                          +-------------------------------------------------- clm_out <--(final pixels, marks)-- clm_bloom
                                                                                                |             (echo results) --^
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
- Histogram readout of a chosen line's coarse histograms to memory: 128-bit AXI4 INCR bursts of up to 16 beats that never cross 4 KB, up to 8 outstanding, two channels' banks read a cycle, error and overrun status, never stalling ranging
- Statistics per channel over periods of lines: singles, accepts, lines with no valid echo and saturated echoes, snapshots, the latest ambient, and alarms at per-channel thresholds
- Spatial coincidence (`SP_MODE` 1 or 2): an accept needs a raw coincidence flag of one or both usable neighbouring channels within `SP_WIN` fine bins and a hit of the channel's own, neighbours with a time zero more than 32 fine bins away or fewer than `SP_N` enabled SPADs are not counted, and every event moves 9 cycles later. With `SP_MODE` 0 the stage is bypassed and the block is what it was without it
- Blooming suppression (`BL_MODE` 1 or 2): an echo within `BL_RADIUS` (1 or 2) channels of a source of the same row and line, at a range within `BL_TOL` fine bins and more than 2^`BL_SHIFT` times fainter, is marked on `o_tuser`, and with `BL_MODE` 2 its VALID bit is cleared. A source is a valid echo that is saturated or at least `BL_SRC_MIN` in intensity, taken before any mark, so chains of ghosts are marked past the radius. A record leaves once its pixel is final, and its mark is stored with it. With `BL_MODE` 0 the block is what it was without it, and `o_tuser` is 0
- Flash mode: `ROWS` receiver rows (up to four, so 64 pixels in the default build) read through the same channels with shots interleaved row by row, a row select output `o_row` held still while any gate is open and settled before each shot, per-pixel SPAD mask, time zero and calibration, a coarse bank region and a fine buffer per row, records in pixel order with the row in each beat, one readout region per pixel, and statistics that count every row

The ports, registers, record format and every rule the block follows are in
the Clematis-dToF interface specification. The design itself is described in
the design description, and the test plan and the design review's findings
have documents of their own. All four are in `doc/`. The C register header
is `include/clm_regs.h`.

## Builds

Each build is a file list in `rtl/` that sets the build macros and names the
shared source list `rtl/clm_rtl.f`.

| Build   | NUM_CH | SPADS | WIN_MAX | ZONES | ROWS |
|---------|--------|-------|---------|-------|------|
| default | 16     | 16    | 32      | 2     | 4    |
| ch1     | 1      | 16    | 32      | 2     | 4    |
| ch4     | 4      | 16    | 32      | 2     | 4    |
| ch32    | 32     | 16    | 32      | 2     | 4    |
| spads4  | 16     | 4     | 32      | 2     | 4    |
| spads12 | 16     | 12    | 32      | 2     | 4    |
| win8    | 16     | 16    | 8       | 2     | 4    |
| zones1  | 16     | 16    | 32      | 1     | 4    |
| zones3  | 16     | 16    | 32      | 3     | 4    |
| rows1   | 16     | 16    | 32      | 2     | 1    |
| ch21z3  | 21     | 16    | 32      | 3     | 4    |

The `rows1` build has no flash mode and none of its storage. The `ch21z3`
build is the largest legal build with three zones (63 channel zones), where
the last record of a line comes closest to its bound. In `dv/tests.txt` the
builds value `all` names the first ten builds, and `ch21z3` is listed by
name.

Other builds are possible within the ranges of the interface specification
(Build parameters): 1 to 32 channels, 1 to 16 SPADs, a window of 2 to 32
fine bins, 1 to 3 zones, 1 to 4 rows, and at most 64 channels times zones,
which keeps the last record of a line inside its 640-cycle bound. `clm_top`
stops at elaboration with a plain error for any build outside them, and
`make lint` checks that 32 and 24 channels with three zones and five rows
are refused.

A new RTL file must be added to `rtl/clm_rtl.f` in dependency order, because
`make lint` fails on any `rtl/*.sv` or `rtl/macros/*.sv` file that the list
does not name.

## Building and testing

The flow needs GNU Make and time, Python 3 with NumPy and SciPy, Verilator,
slang, Verible, SymbiYosys and the team's simulator and synthesis tools. The
commands of the team's tools are kept in `tools/`, whose README gives their
versions and which tool runs each step. `.ci/run` installs the packages it
needs, prints the CPU time of those install steps and runs the test command:

```
make -j$(nproc) ci
```

| Target             | What it does                                                                          |
|--------------------|---------------------------------------------------------------------------------------|
| `make lint`        | file list check, Verible format check, refusal of an unsupported build, Verilator `-Wall` and slang on every build |
| `make elab`        | synthesis lint of every build, refusing latches, loops and undriven or multiply driven nets |
| `make test`        | every test of `dv/tests.txt` in every build of its builds column, in the simulator and in Verilator |
| `make regress`     | `make test` at the seeds of each test's `regress-seeds` column (0, and also 1 and 2 for the random tests), outside CI |
| `make model-test`  | the reference models' self-checks against cases worked out by hand (`dv/model/test_model.py`) |
| `make formal`      | every proof `dv/formal/*/*.sby`                                                       |
| `make formal-faults` | the proofs' planted faults of `dv/formal/faults/faults.tsv`, each in a copy of the RTL, after every check on the unchanged RTL (not part of `make ci`) |
| `make mutants`     | the planted faults of `dv/mutants/mutants.tsv`, each in a copy of the tree           |
| `make ci`          | lint, elab, formal, mutants, coverage, model-test and the tests, each in the builds of its `ci-builds` column, side by side, each stage timed |
| `make coverage`    | line and branch coverage of every top-level test in the default build, at least 90 %, and the test plan's cover points, every one hit |
| `make synth`       | synthesis and timing of `clm_top` at `SYNTH_BUILD` (default `ch4`)                    |
| `make synth-full`  | synthesis and timing of `clm_top` in the default build                                |
| `make synth-units` | synthesis and timing of each unit alone                                               |
| `make pnr`         | synthesis and layout of `clm_top` at `PNR_BUILD` (default `ch4`), then the pass criteria |
| `make netlist-test` | `top_line` on the synthesized netlist at `PNR_BUILD`                                 |
| `make netlist-reset` | the synthesized netlist from an unknown state through reset                         |
| `make equiv`       | the routed netlist of the last `make pnr` against its RTL                             |

A subset runs with `TESTS`, `BUILDS` and `SIMS`, for example
`make test TESTS=top_line BUILDS=ch1 SIMS=verilator`. The simulators are
named `sim` (the team's simulator) and `verilator`. Logs are written under
`build/test/`. Each testbench build is deleted once its runs are over, with
its compile log kept, because the builds of a whole run would need more than
10 GB. `KEEP=1` keeps them.

The runner `dv/run_tests.py` keeps `JOBS` cores busy (all of them by
default). Each run takes one core, and so does a build in the simulator. A
Verilator build of the top-level testbench takes `BUILD_CORES` (4) and one
of a unit testbench half as many, and each compiles its generated C++ in
four parallel units a core, at `-O1` for the top-level testbench and at
`-O0` for the unit testbenches, whose runs are short. The longest work
starts first, which is the Verilator build of the top-level testbench, and
the runs of a testbench start as soon as its build is done. Under `make -j`
the runner, and the runner of the planted faults, take a token of make's job
server for each core past their first, so that parallel targets never use
more cores than make was given. `make regress` builds each testbench once
for all of its seeds and keeps the logs of each seed apart
(`build/regress/.../top_random.seed1/`).

`make ci` runs all of its stages side by side under `make -j$(nproc)`. Each
stage is timed with GNU `time`, and when all are done a table gives the
wall and CPU seconds of each stage and of the whole run. The test results
are printed after the table, so the closing line is the test summary. Any
stage that fails fails `make ci`, and so does a stage whose time was not
recorded. The proofs start beside the tests, slowest first, and the planted
faults of the top-level tests start before those of the unit tests, so
that the longest jobs start first.

CI measures every target in every build, and runs each unit testbench in
the builds whose parameters change its unit. The default build runs every
test once. The 41 top-level tests whose `ci-builds` entry reads
`default:verilator` run there in Verilator's coverage build, and together
they hit every line, branch and cover point that all the top-level tests
hit. The coverage figures come from their runs, and a missed cover point
fails CI. Every other test of the default build runs in the simulator.
Each other build runs in the simulator the tests that measure
the targets in line and flash mode (`top_line`, `top_zone_latency`,
`top_record_latency`, `top_dense`, `top_backpressure`, `top_random`,
`top_flash_line`, `top_flash_latency`, `top_flash_dense`,
`top_flash_backpressure` and `top_flash_random`, and `top_dma_bandwidth` in
ch32), `rng_lane_ranging` and `regs_apb`, and the unit tests whose unit
changes with the build. spads4, spads12 and win8 change only the front end,
the coincidence detector and the spatial stage, so they leave out the record
and backpressure tests of both modes and `top_flash_random`, and keep the
line, zone, dense and random tests that drive those units. Of the spatial tests, ch1 (no neighbour at all)
runs `top_spatial_line`, `top_spatial_edge` and `top_spatial_random`, rows1
runs `top_spatial_flash` and `top_spatial_random`, and ch21z3 runs only
`top_record_latency`, `top_record_latency_sp1`, `top_record_latency_bl` and
`top_line_count_restart`.
Of the blooming tests, `top_bloom_dense` runs in default, ch1, ch4, ch32,
zones1, zones3 and rows1, and not in spads4, spads12 and win8, whose
blooming unit and record packer are those of the default build, and
`top_record_latency_bl` where `top_record_latency` does, some scene tests
in ch1, ch4 or rows1 as their column says, and the unit tests
`bloom_directed` and `bloom_random` in default, ch1, ch4, ch32, zones1,
zones3 and rows1. The `ci-builds` column of `dv/tests.txt` names the
builds of each test, and the test plan (Run time) gives the reasons. The
other top-level tests run outside the default build only in `make test` and
`make regress`, which run every test in every build of its `builds` column
and in both simulators. A run whose log grows past 16 MB is stopped and
fails, because a testbench that reports an error on every cycle can fill
the disk.

Each test runs with one seed per build, which the runner derives from the
test name and the build and prints on the test's result line (`seed=...`).
`SEED=N` adds N to every derived seed, so other seeds are run by repeating
the same selection with other values, for example
`make test TESTS=top_stat_random BUILDS='default ch4' SEED=7`. A failure is
replayed with the same test, build, simulator and `SEED`. The random tests
print their draws in their log. Each run replaces the logs of the one before
unless `OUT` names another folder (`OUT=build/seed7`).

`make regress` runs each test at the seeds of its `regress-seeds` column,
which are values of `SEED`. Every test runs at seed 0, and the random tests
(those named `*_random`, top-level and unit) also at seeds 1 and 2. A
regression failure at seed 2 is replayed by `make test` with the same test,
build and simulator and `SEED=2`. `make regress SEED=10` counts the
column's seeds from 10, so it runs seed 10, and 11 and 12 for the random
tests. The regression can be run in parts with
`BUILDS`, for example `make regress BUILDS='ch1 ch4 rows1'`, but each part
must run on one RTL commit.

Every test starts from a random initial state and runs with assertions on.
A test passes only if the simulator exits with 0 and its log holds
`TEST PASSED` and no error or assertion failure. The runner prints one line
per test, build and simulator, and closes with the line `N passed, N failed`.
Known failures are listed in `dv/known_failures.txt`. They still run and are
reported as XFAIL, and a listed test that passes fails the run, so the list
stays current. It is empty now.

## Layout

`make pnr` synthesizes `clm_top` at four channels and hands the netlist to
the stock OpenROAD flow on ASAP7, run by the router, with the settings of
`syn/config.mk` and the constraints of `syn/clm_top.sdc`. The coarse
histogram banks are `fakeram7_128x64` macros, one per row region, and the
burst buffer of the readout, the one FIFO over 4,096 bits at four channels,
is two `fakeregfile_128x64` macros side by side. Setup and hold are timed
at the slow (WC) and the fast (BC) corner. The figures below are those
of the current RTL, whose banks have one region per row (32 RAM macros at
four channels). Its layout took 8 minutes on four cores, under one of them
synthesis, on a machine shared with other work. The hold repair keeps a
margin of 20 ps (`HOLD_SLACK_MARGIN` in `syn/config.mk`), because an earlier
layout met hold at the fast corner by 3.7 ps only. The repair works on
estimated wires and the flow repairs no hold after detailed routing, so the
routed slack comes out below the margin (+14.7 ps) but above zero.

The script `syn/check_layout.py` then reads the flow's reports and passes
the layout only if every net is routed, the router reports no DRC
violation, no setup or hold slack is negative at either corner at 384 MHz,
and every port has a minimum and a maximum delay. A missing or unreadable
report, a crash or a time-out fails it.

The flow reads the register file through a copy of its abstract. The
platform's `fakeregfile_128x64` obstructs M4 only from 0.1 um inside each
long edge, while its supply rails on M4 start 0.048 um inside the pin edge,
level with some of the signal pins. Whether the router keeps its pin vias
out of that open lane depends on where the macros are placed. With an
earlier netlist of the block it did not, and the vias shorted to the rails
and broke the M4 and V4 spacing rules along the pin edges of both register
files. `syn/config.mk` therefore has `syn/cover_lef.py` write a copy into
the flow's work folder whose M4 obstruction covers the whole macro, as the
RAM's abstract does. The copy only takes routing room away. The routed
layout of `make pnr` was also read back once with the platform's own
abstract, outside the make targets, and the router's check found no
violation there either.

We lay out the block whole at four channels, the size the requirements ask
for. At 339k cells it is far past the 40,000 at which a block may be taken
unit by unit or at a reduced size, but `make pnr` takes it whole in 5 to 25
minutes on three cores, depending on the machine's other load, so there was
no need to split it. The 16-channel default build is synthesized and timed
only (`make synth-full`). `make pnr` runs outside the per-landing CI,
because of its run time and its 5.4 GB of memory. The port delays of the
SDC are our assumption of the integration, and the file gives the reasons.

## Measured results

Every figure was printed by a test or a tool run. The test and proof
figures were taken on the current RTL, spatial coincidence included, unless
the row says otherwise. The rows of synthesis, layout, equivalence and the
netlist tests of the default build and ch4 were taken on the RTL of commit
2e741eb, those of rows1 on earlier RTL, as their rows say. The synthesis
rows of the default build, of ch4 and of the statistics unit were taken
again on the current RTL (commit de16c65), with the ambient and threshold
steps of the zone finder split and the statistics clear decoded a cycle
early. The layout, equivalence and netlist rows of ch4 were not run again
on it. The latency figures are the largest over the
tests that measure them, at one seed per test.

Since release 1.3 the RTL has changed in three ways that keep every port
bit and cycle as it was: the register files share one package of write
merge, range limit and staging functions (proved equal to the old register
block in all eleven builds), the blooming unit's idle flag is a register,
and each row region of a coarse bank is a RAM with its own port. On the
RTL of commit 715af06 the logs of 14 latency, readout-error, statistics
and apply tests in default and ch1, both simulators, are line for line
those of release 1.3, and CI passed. Figures of other builds were not all
measured again on it. The ch4 layout, its equivalence and the netlist
tests were run again on it.

The sequencer has changed since (commit c849cfe, the current RTL). EN
written 0 and then 1 in the last line of a counted run, or while that
line's last shot waits out its dither delay, now starts a new run after the
line, where before EN cleared itself after it. In every other case the
block is what it was: the logs of 16 tests of counted runs, applies,
latency, readout errors and statistics (`top_line_count`, `top_update_busy`,
`top_record_latency`, `top_dma_err_overrun`, `top_stat_periods` and others)
in default and ch1, both simulators, equal those of the RTL of commit
ccefb8c line for line, times and paths apart (64 pairs). The synthesis of
ch4 and the default build, the ch4 layout, its equivalence and the netlist
tests and reset were run again on this RTL.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Zone decision after the last coarse gate's end | 160 cycles | 28 to 30 cycles in every build | `make test` (`top_zone_latency` and others) |
| Last record after the last fine gate's end, sink ready | 640 cycles | default 293, ch1 68, ch4 102, ch32 548, spads4 293, spads12 292, win8 294, zones1 164, zones3 422, ch24z3 607 | `make test` (`top_record_latency` and others) |
| Spatial coincidence on: zone decision after the last coarse gate's end | 160 cycles | default 38 with SP_MODE 1 and 2, ch24z3 39 | `make test` (`top_zone_latency_sp1`, `top_zone_latency_sp2`, `top_record_latency_sp1`) |
| Spatial coincidence on: last record after the last fine gate's end, sink ready | 640 cycles | default 299 (SP_MODE 1) and 300 (SP_MODE 2), ch24z3 620 with SP_MODE 1 against 607 with 0 | `make test` (`top_record_latency_sp1`, `top_record_latency_sp2`, ch24z3 and default) |
| Spatial coincidence on: every zone load, fine buffer and last record of the same line against SP_MODE 0 | exactly 9 cycles later | 9 cycles later, default and ch1 | `make test` (`top_zone_latency_sp1`, `top_zone_latency_sp2`) |
| Spatial coincidence on: SINGLES and ACCEPTS counts of the same hits against SP_MODE 0, on every channel | exactly 9 cycles later | 9 cycles later with SP_MODE 1 and 2 on every channel, default in both simulators, ch1, ch4 and rows1 in the simulator | `make test` (`top_spatial_count_delay`) |
| SP_MODE 0: the block as it was before spatial coincidence | every port bit for bit and cycle for cycle | the logs of `top_zone_latency`, `top_record_latency`, `top_flash_latency` and `top_dma_err_overrun` equal line for line to those of the RTL before the spatial stage, figures and cycle counts included, and every earlier test passes unchanged | `make test` |
| Blooming suppression on (BL_MODE 1, BL_RADIUS 2) with spatial coincidence on: last record after the last fine gate's end, sink ready | 640 cycles | default 310, ch32 567, ch21z3 583, ch1 82 (simulator), against 300, 557, 570 and 76 with BL_MODE 0 on the same hits | `make test` (`top_record_latency_bl`) |
| BL_MODE 0: the block as it was before blooming suppression | every port bit for bit and cycle for cycle | the logs of `top_zone_latency`, `top_record_latency`, `top_flash_latency` and `top_dma_err_overrun` equal line for line to those of the RTL before blooming suppression, figures and cycle counts included (default and ch1, both simulators), `o_tuser` 0 on every beat of every line ranged with BL_MODE 0, and every earlier test passes | `make test` |
| Blooming suppression: `o_tuser` and VALID of every beat against the model, with retroreflectors mid-row and at the edges, BL_RADIUS 1 and 2, flash rows, neighbours, the tolerance and ratio boundaries, the chain of the specification and both lanes in one cycle | every beat | every beat of the `top_bloom_*` tests, default in both simulators, ch1, ch32 and ch21z3 in the simulator | `make test` |
| Blooming suppression unit: cycles from the later of the last echo a pixel needs and the hand-over of the pixel before, to its hand-over | reported (the testbench's bound is 12) | at most 6 in default, ch1, ch4, ch32, zones1, zones3 and rows1 (simulator, SEED 0 and 1, and Verilator at SEED 1 but ch1 and zones3), with a fifth of the rows driven as fast as the lane contract allows. From the window's last echo alone at most 8 with two zones or more and 13 in zones1, where pixels wait for their turn. Before those rows, the regression's runs gave at most 8 from the window alone | `make test TESTS='bloom_directed bloom_random'` |
| Setup at the slow corner, 384 MHz, blooming suppression unit alone | no negative slack | met, default +595 ps ideal clock and +705 ps estimated (9.5k cells, 1,886 registers), ch32 +383 ps and +486 ps (16.6k cells) | `make synth-run-clm_bloom-default`, `make synth-run-clm_bloom-ch32` |
| Spatial coincidence on: accepts of a single-channel target under ambient, same hits replayed | fewer than with SP_MODE 0 | 818 with SP_MODE 0, 79 with 1 and 18 with 2 at moderate ambient, 10,702 against 183 under strong ambient, with the multi-channel targets still ranged | `make test` (`top_spatial_line`) |
| Spatial coincidence on: shift of the double-precision range against SP_MODE 0, synthetic scene | reported | up to -0.12 fine bin with SP_MODE 1 and -0.40 with 2, at ambient 1e-4 to 3e-3 per bin (design description, Spatial coincidence stage) | `make model-bias` |
| Sink ready at random 50 % | no record lost, laser held | no record lost, no shot fired without room, every build | `make test` (`top_backpressure`) |
| Every channel accepting in every cycle of every gate | both histograms exact | exact in every build | `make test` (`top_dense`) |
| Ranges within 1/16 fine bin of the double-precision model, 2,000 pixels | 99 % | 99.6 % to 99.9 % per build | `make test` (`rng_lane_ranging`) |
| Flash mode: ranges within 1/16 fine bin of the double-precision model, each pixel with its own histogram and calibration | 99 % | default 486 of 489, ch32 975 of 978, zones1 243 of 243, zones3 723 of 724 (simulator), default 486 of 489 (Verilator). ch1 has 31 flash pixels and rows1 none, too few for the figure | `make test` (`rng_lane_ranging`) |
| Records bit-exact to the fixed-point model | every record | every record of every test | `make test` |
| Readout at 32 channels, one coarse and one fine shot a line, period 960, ready memory | capture complete before any bank is reclaimed | complete 2,460 cycles after the last coarse shot, the first bank reclaimed at 3,859, no overrun | `make test` (`top_dma_bandwidth`, ch32) |
| Flash mode: readout of every pixel at 32 channels and four rows, one coarse and one fine shot a line, period 960, ready memory | capture complete before any bank is reclaimed | complete 7,024 cycles after the last coarse shot, the first bank reclaimed at 12,485 (simulator), 7,091 and 12,481 (Verilator), every byte of the 128 pixels' regions equal to the model | `make test` (`top_dma_bandwidth`, ch32) |
| Readout memory image against the model's coarse histograms, random masks, bases, memory timing, error responses and overruns | every masked byte, nothing outside | exact in every build, ch24z3 included, and in ch21z3 at seeds 0 and 1 in the simulator (the 14 `top_dma_*` tests and `top_flash_dma`) | `make test` (`top_dma_*`, `top_dense`) |
| Statistics snapshots against the model over several periods, with returns, dark channels and saturating returns | every snapshot register | equal in every build | `make test` (`top_stat_periods`, `top_stat_alarms`) |
| Flash mode: zone decision after each row's last coarse gate end | 160 cycles | 28 to 30 cycles in default, ch1, ch32, zones1 and zones3 (simulator) | `make test` (`top_flash_latency` and the other flash tests) |
| Flash mode: last record after the last fine gate end, sink ready | 640 cycles | ch1 68, ch32 518, zones1 160, zones3 344, default 294 (simulator) | `make test` (`top_flash_line`, `top_flash_dense`, `top_flash_latency`) |
| Flash mode: every pixel accepting in every cycle of every gate | both histograms exact | exact in default, rows1, ch1, ch32, zones1 and zones3 (simulator), default (Verilator not run) | `make test` (`top_flash_dense`) |
| Flash mode: sink ready at random 50 %, and mode changes with records queued | no record lost, laser held | no record lost, every record once and in order, in the same builds | `make test` (`top_flash_backpressure`) |
| Flash mode: `o_row` against every gate | never changes in a gate, settled ROW_SETTLE cycles before each gate of its shot, 0 after the last flash line | held in every test run, in the same builds | `make test` (every top-level test, `top_flash_row`) |
| Flash mode: records bit-exact to the fixed-point model, one model call per row | every record | every record of the flash tests run | `make test` |
| Coincidence detector against the one-position-per-step model, with a free confirmation of each position and the own-hit and confirmation terms when SP_MODE is above 0 and the plain N-of-M rule with SP_MODE 0, and no accept at a position without its confirmation or a hit of its own (four SPADs, window up to 8) | proof | proved by k-induction, depth 4 | `make formal` (`clm_coinc`) |
| Stream held stable under backpressure, `o_tuser` with it, closed after a port reset (record packer, 2 channels, line mode with room for four rows, final pixels handed over as free inputs, BL_MODE changed between lines where the sequencer could apply settings) | proof | proved (property-directed reachability), 14 CPU-s on two loaded cores | `make formal` |
| Beat order with row 0, TLAST, payload and `o_tuser` equal to the stored mark of the record packer, line mode, BL_MODE changed between lines | proof | proved by k-induction, depth 2, over lines of any number and buffer wraps, with lemmas on the packer's write, hand-over and read stages, slot flags, output queue and buffer words read through a probe, each asserted and proved, 19 CPU-s on three loaded cores | `make formal` (`clm_out_order`) |
| Front-end gate beats in time, in order and with the aligned, masked and blanked hits, after any shot of any row, with T0 and the mask of that row's pixel, the gate closed after its 768th beat, and the idle flag | proof | proved by k-induction, depth 4, with lemmas that tie the gate counter and the gate end to the count from the shot. Its induction step, run alone as a bounded check (`step 4`), passes, and fails on a gate one beat short (f21) | `make formal`, `make formal-faults` |
| Tap word w of the last coarse shot in cycle n0 + 16 + 8w with SP_MODE 0 and SP_DELAY (9) cycles later with SP_MODE 1 or 2, and no other tap (front end, spatial stage, detector and accumulator together), shots of any row, SP_MODE free between shots | proof | proved by k-induction, depth 4, with lemmas on each stage's control registers, the spatial delay line and the front end's gate end. Its induction step, run alone as a bounded check (`step 4`), passes, and fails on a gate one beat short (f25) | `make formal`, `make formal-faults` |
| Spatial stage: raw flags of each beat from its own hits two cycles after the beat, beats passed through with every position confirmed with SP_MODE 0 and exactly SP_DELAY cycles later above 0 (four SPADs, window up to 8) | proof | proved by k-induction, depth 9 | `make formal` (`clm_spatial`) |
| Spatial stage: confirmation of each position from the neighbours' flags by the rule of Spatial coincidence, with each usable neighbour's gate up to four cycles early or late at each shot, a neighbour that is not usable sending anything, and settings, usable bits, rows and flags free (two SPADs, two rows) | proof | bounded check to depth 17 only, which reaches the first two beats of a gate after reset, 86 CPU-s. Not proved for later beats or the gate end (known issues) | `make formal` (`clm_spatial_confirm`) |
| One increment per accept in the coarse accumulator, across bank swaps, line mode with four row regions a bank | proof | proved by k-induction, depth 12, one tracked bin of row 0's region, one-word RAM model | `make formal` |
| One increment per accept in every fine bin of each zone that holds it, across buffer swaps, line mode with four row buffers | proof | proved by k-induction, depth 3, one tracked bin, with a lemma on the queue of completed buffers | `make formal` |
| Flash mode: one increment per accept in the row's own region of the coarse bank, none in another row's, across bank swaps, flash and line-mode lines in the sequencer's order | proof | proved by k-induction, depth 12, one tracked bin of any row's region, one-word RAM model | `make formal` (`clm_chist_flash`) |
| Flash mode: one increment per accept in every fine bin of the row's own buffer, and each buffer handed to the lanes once, after its row's last fine gate | proof | proved by k-induction, depth 3, one tracked bin of any row, in two jobs | `make formal` (`clm_fhist_flash`, `clm_fhist_handover`) |
| Zone set of each row loaded within 151 cycles of the row's last tap word (160 of the gate end) and before the next row's first tap word, with the row of its own pass, any tap data, passes at least 41 cycles apart | proof | proved (property-directed reachability) for ZONES 1, 2 and 3, with one lemma on the bin serialiser. On a machine loaded to about 40 jobs on eight cores ZONES 1 took 261 s, ZONES 2 267 s and ZONES 3 1,846 s (known issues) | `make formal` |
| Readout writes of one channel: every beat inside a masked region, the tracked beat with its words, the tracked word at most once and, in a capture that ends OK, exactly once, WLAST at AWLEN, no beat before its AW, every burst complete and answered at the capture end (abstract banks and slave, one-slot beat buffer) | proof | proved by k-induction, depth 4, for captures of any length in the one-channel build of one row, with the OK end of a capture reached by a cover whose memory never stalls | `make formal` |
| Faults planted in copies of the RTL for the increment, zone-bound, front-end and tap-timing proofs | each proof fails with a trace | line-mode design: all 10 checks passed on the unchanged RTL, and 23 of 25 faults failed with a trace from reset, the gate one beat short in a deep check of one shot. f06 changes nothing that its proof checks, f16 was stopped undecided at step 956 by the time limit of that run, and the proofs themselves end UNKNOWN on the short gate. Flash-mode design, run in parts: all baselines passed, 21 faults failed with a trace from reset, f21 and f25 (gate one beat short) failed in the induction step run alone at step 4, f34 and f35 (the same fault, one shot) failed from reset at step 769, f06, f16 (PASS to step 960 in 1,078 s), f26 and f27 escaped as listed (known issues). Flash-mode faults f28 to f33 on the row logic: all 4 baselines passed and all 6 faults failed with a trace from reset. Spatial faults f36 to f45 on the coincidence, tap-timing and spatial-stage proofs: all 3 baselines passed and all 10 faults failed with a trace from reset, f45 only in the first cycle after reset. On the spatial RTL the tap-timing faults f22 to f25 and f35 and the front-end faults f18 to f21 and f34 were run again and ended as before, and f26 and f27 escaped as listed. With the detector and spatial-stage proofs on the shared gate environment, f36 to f45 were run again (`run.py --ids`): all 3 baselines passed and all 10 faults failed with a trace from reset, in 178 s and 328 CPU-s. Confirmation faults f46 to f51 on the confirmation proof (`clm_spatial_confirm`, bmc 17): the baseline passed in 90 s and all 6 faults failed with a trace from reset, five at step 15 (beat 0) and the beat j - 1 fault (f49) at step 16, in 91 s and 154 CPU-s | `make formal-faults` |
| Blooming suppression: every pixel of a row handed to the record packer once, in pixel order, with its row, parity and clear bit, not before the last echo of its window, and nothing with BL_MODE 0 (4 channels, 2 rows, lane results free within the lanes' contract). With 2 zones within 9 cycles of the window's last echo; with 1 zone within 6 cycles of the later of the window's last echo and the hand-over of the pixel before. In every job, a pixel whose window is complete and whose predecessor has been handed over is handed over in the next cycle | proof | proved (property-directed reachability), with the hand-over rate: 2 zones with BL_RADIUS 1 in 349 s (115 CPU-s) and 2 in 349 s (111 CPU-s), 1 zone with BL_RADIUS 1 in 83 s (30 CPU-s) and 2 in 53 s (19 CPU-s), on a machine loaded to 20 to 28 jobs on eight cores. 6 is the least bound from the turn that holds (a bound of 5 fails at steps 6 and 7). The bound from the window alone holds at one zone with 4 channels (proved) and fails with 8 (bounded check, step 13: pixel 7 waits behind pixels 0 to 6, 9 cycles after its window's last echo) | `make formal` (`clm_bloom_handover_r1`, `_r2`, `_z1_r1`, `_z1_r2`) |
| Blooming suppression: the mark of every echo equals the rule over every echo of its window, settings free | proof | proved by k-induction (depth 3) at 4 channels (76 CPU-s) and at 2 channels (14 CPU-s), 2 zones, 2 rows, with lemmas on the unit's queue, table, compare steps and hand-over pointer, each one asserted and proved. The bounded checks of depth 13 at 4 channels and 15 at 2 channels also still run | `make formal` (`clm_bloom_marks_induct`, `clm_bloom_marks_induct_ch2`, `clm_bloom_marks`, `clm_bloom_marks_ch2`) |
| Faults planted in copies of the RTL for the blooming and packer proofs (f52 to f84) | each proof fails with a trace | f52 to f62: all 4 baselines passed and all 11 faults failed with a trace from reset, between steps 3 and 13, in 499 s and 958 CPU-s. f52 to f56 and f63 to f69 against the assertions of the marks induction (run as a bounded check of depth 13): both baselines passed and all 12 faults failed from reset, f68 and f69 (row change) on a lemma. f62, f70 and f71 (the packer read the active BL_MODE) with the packer's proofs: both baselines passed and all 3 failed from reset, and f70 and f71 passed the earlier harness that held BL_MODE. Those runs were made under the numbers f63 and f64 for f70 and f71, before they were renumbered. f72 to f76 on the one-zone hand-over (`run.py --ids f72,...,f76`, 204 CPU-s): both baselines passed, f72 to f75 (a hand-over held a cycle while another valid echo is in the last compare step, or while a lane delivers an invalid echo) failed from reset at steps 7 and 8 on the bound from the turn, and f76 (no hand-over in the cycle after a hand-over, so pixels leave every other cycle) escaped the one-zone proof before the hand-over rate was asserted. With the rate, f76 fails at step 4 (`run.py --ids f76`, 27 CPU-s), and f82 to f84, the same fault against the other three hand-over jobs, fail at steps 7, 8 and 7 (`run.py --ids f82,f83,f84`, 244 CPU-s), all on the rate check. Run again with the rate check (`run.py --ids f72,f73,f74,f75`, 69 CPU-s), f72 to f75 fail from reset on it, at steps 9, 3, 6 and 4. The order proof's faults with its bounded check of depth 24 (`run.py --ids f71,f80,f81`): the baseline passed in 2,054 s, f71 failed at step 9, f80 (read parity stuck after the second line) at step 14 and f81 (a slot's final flag kept when read) at step 7 | `make formal-faults` (`run.py --ids ...`) |
| Array reads that can pass the end, synthesis lint | none | none in any of the eleven builds | `make elab` |
| Planted faults | 30, at most two waived | met: 119 rows (30 drawn, 5 left with their lines, 12 added by a later draw, 20 by the flash-mode draw, 15 by the spatial draw, 5 by the draw over its word-wide lines, 19 by the blooming draw, 1 added by hand for a row whose line is gone, 9 chosen on the blooming registers and the top's wiring of the blooming unit, 7 by the draw over the shared register functions, 1 by the draw over the blooming unit's registered idle flag, 5 by the draw over the sequencer's lines of the counted-run restart), 109 killed in the whole-table run of `make ci` on commit 9bbc2f4, 8 proved equivalent, 2 waived (`m11` and `m25`, known issues), 0 open. `m102` and `m114` left with their lines when the blooming clamps moved to the shared range limit, and `m01` and `m45` when the coarse banks got one RAM per row region. Of the equivalent rows, `m119` and `m121` (a bound test of the shared limit made inclusive) are proved with Yosys's equivalence passes on the whole register block, and `m85` (the hit word of an idle cycle set to ones) and `m108` (the line term of BUSY) by k-induction of their unit beside its mutant, `m85` under the front end's assertion that every gate opens with a first beat and `m108` under the rule that a line's last credits come back only after it ends, which `a_credit_rule` (`dv/sva/clm_seq_sva.sv`) asserts in the top-level and sequencer tests. `m112` (the blooming unit's idle tied high) and `m113` (the lanes' valid bits crossed) are killed by assertions only, the records still equal to the model. The five rows of the restart draw, `m130` to `m134`, are killed by `seq_schedule` | `make mutants` |
| Line and branch coverage of the RTL, top-level tests, default build | 90 % | 99.6 % of lines (2882 of 2894), 99.3 % of branches (1487 of 1498), no exclusion, at commit 84603f9 (the RTL of commit c849cfe). Earlier 99.4 % of lines (2913 of 2931) and 99.1 % of branches (1508 of 1522) at commit 7eef451, with blooming suppression | `make ci` (its Verilator runs of the default build) |
| Cover points of the test plan, top-level tests, default build | every point listed | 146 of 146 bins hit at commit 84603f9, the three of a counted run restarted in its last line among them (an EN rise while that line runs, while its last shot waits out its dither delay and in the cycle that shot fires, all three from `top_line_count_restart`). Earlier 143 of 143 bins, those of blooming suppression among them (each BL_MODE and BL_RADIUS, a marked edge channel, a pair at the tolerance and at the intensity ratio, a chain, both lanes in one cycle, a slot waiting on final with the sink ready), at commit 7eef451 | `make ci` (its Verilator runs of the default build) |
| Full regression with blooming suppression (release 1.3), build by build on the RTL of commit f369d3c | every run passes, known failures listed | met, 2,806 runs, each build on the same RTL. With the tests of commit 812fb0b, on five cores (`taskset -c 3-7`) beside other work: zones1 274 of 274 (20.2 minutes), win8 274 of 274 (25.5), spads12 274 of 274 (27.9), default 276 of 276 (31.8), rows1 272 of 272 (18.9), ch4 270 of 270 (11.0) and ch1 257 of 258 (6.0), whose failure was the testbench's quiet time for CNT_CLR in `top_stat_random` (test plan, Statistics), mended and then passed at that seed. With the tests of commit a6c3618 (earlier): zones3 274 of 274, ch32 272 of 274, spads4 272 of 274 and ch21z3 85 of 86, whose failures were the retroreflector scene check, since mended: the failing runs of ch32 passed with the mended scene before commit 812fb0b, and the retroreflector tests of spads4 and ch21z3 passed in both simulators with the tests of 812fb0b (8 of 8). The tests changed after 812fb0b (the random tests' halos, the CI forms, the statistics quiet time and three blooming scene tests) ran in CI and in the runs their rows give, not in the whole regression | `make regress BUILDS=zones1`, and the same for each build |
| Full regression with spatial coincidence, commit a84075f, the RTL and test list of commit ae1fa0e | every run passes, known failures listed | met: 2,278 of 2,278 passed, run build by build. On cores shared with other work: default 226 of 226 (28.4 minutes), ch1 218 of 218 (6.1 minutes), ch4 220 of 220 (10.7 minutes), rows1 222 of 222 (17.0 minutes), zones1 224 of 224 (16.8 minutes). On six cores (`taskset -c 2-7`) while the two-core CI ran on the other two, at commit ae1fa0e: spads4 224 of 224 (8.5 minutes), zones3 224 of 224 (10.7 minutes), ch32 224 of 224 (15.8 minutes), spads12 224 of 224 (8.4 minutes), win8 224 of 224 (8.0 minutes), ch24z3 48 of 48 (4.6 minutes) | `make regress BUILDS=default`, and the same for each build |
| Full regression of release 1.1: every test in every build of its list in both simulators at seed 0, the random tests also at seeds 1 and 2 | every run passes, known failures listed | passed on the release's RTL in two parts. Whole run at commit 79b80af: 1,718 of 1,720 passed in 184.6 minutes (11,074 s, 37,998 CPU-s) on six to eight cores shared with other work. Its two failures were builds, not runs: the compiler of the statistics unit testbench in ch32 in Verilator was killed when the machine ran out of memory (test plan, Run time). Those two runs again at commit 0860e8c, with the restructured testbench: 2 of 2 passed in 5.0 minutes | `make regress`, then `make regress BUILDS=ch32 TESTS='stat_unit stat_limits' SIMS=verilator` |
| CI on eight cores, clean clone, empty HOME | about 30 minutes | At commit 6b3a032 (the RTL of commit 715af06), on a machine with no other work: 10.9 minutes (656 s) and 5,099 CPU-s (tests 654 s and 3,519 CPU-s, proofs 255 s and 981, planted faults 355 s and 443, lint 149 s and 142, elab 6, model checks 5), 315 of 315 test runs passed, 28 proofs, 104 planted faults killed, 8 proved equivalent and 2 waived, 86 model checks, 99.6 % of lines, 99.3 % of branches, 143 of 143 cover points. With the selection before (every default-build test in both simulators, 431 runs), at commit e087fc9 beside other work on the same machine: 34.4 minutes and 7,314 CPU-s. Earlier, on the machine of the release 1.3 run, At commit dff6223, on a machine with no other work: 31.3 minutes (1,877 s) and 14,585 CPU-s (tests 11,685, planted faults 900, proofs 1,753, lint 228, elab 11, model checks 8), 431 of 431 test runs passed, 28 proofs, 102 planted faults killed, 6 proved equivalent and 2 waived, 86 model checks, 99.4 % of lines, 99.1 % of branches, 143 of 143 cover bins. Earlier, at commit 642fbe2, on a machine shared with the regression at a lower priority: 74.7 minutes and 15,951 CPU-s (tests 12,628, planted faults 749, proofs 2,308, lint 246), 458 of 459 test runs passed and `top_flash_random` in zones1 failed on `a_final_bound` (since listed as a known failure), 26 proofs, 92 planted faults killed, 6 proved equivalent and 2 waived, 86 model checks, 99.4 % of lines, 99.1 % of branches, 143 of 143 cover bins. Earlier, 31.6 minutes (1,897 s) and 14,653 CPU-s at commit 0822f23, with blooming suppression, on a machine with no other work. Wall and CPU seconds by stage: tests 1,897 and 12,317, planted faults 565 and 704, proofs 392 and 1,400, lint 162 and 215, elab 7 and 10, model checks 5 and 7. 461 of 462 test runs passed and `top_bloom_retro_r1` in ch4 ended as its listed known failure, 24 proofs, 92 planted faults killed, 6 proved equivalent and 2 waived, 86 model checks, 99.4 % of lines, 99.1 % of branches, 143 of 143 cover bins. Release 1.2 at commit ae1fa0e: 13.2 minutes and 5,971 CPU-s | `.ci/run` (`make -j8 ci`) |
| CI on two cores (`nproc` 2), clean clone, empty HOME | 90 minutes | met: 39.0 minutes (2,341 s) and 4,573 CPU-s at commit 84603f9 (the RTL of commit c849cfe), `HOME= CI=true taskset -c 0,1 bash .ci/run` with the machine's other six cores idle. Tests 2,340 s of wall time and 3,153 CPU-s, proofs 886 s and 887, planted faults 505 s and 402, lint 126 s and 123, elab 5 s and 4, model checks 4 s and 3. 317 of 317 test runs passed, 28 proofs, 109 killed, 8 equivalent and 2 waived planted faults, 86 model checks, 99.6 % of lines, 99.3 % of branches, 146 of 146 cover points. Before, 38.1 minutes (2,283 s) and 4,449 CPU-s at commit d50826c (the RTL of commit 715af06), `HOME= CI=true taskset -c 0,1 bash .ci/run` on a machine whose other six cores were idle but for a 35-second proof run at the start. Tests 2,282 s of wall time and 3,142 CPU-s, proofs 785 s and 786, planted faults 474 s and 387, lint 130 s and 125, elab 8 s and 5, model checks 4 s and 3. 315 of 315 test runs passed, 28 proofs, 104 killed, 8 equivalent and 2 waived planted faults, 86 model checks, 99.6 % of lines, 99.3 % of branches, 143 of 143 cover points. The same code took twice the CPU on the machine of the release 1.3 run (known issues). Release 1.2: 44.2 minutes (2,651 s) and 5,132 CPU-s at commit ae1fa0e on cores 0 and 1 (`taskset -c 0,1`) while the regression ran on the other six | `.ci/run` (`make -j2 ci`) |
| Setup at the slow corner, 384 MHz, default build | no negative slack | met, +17 ps estimated with wires (from the active settings into a threshold root of the zone finder), +184.3 ps ideal clock (TNS 0) on the APB read (12 cells), 1,140k cells, 232.8k registers, 128 `fakeram7_128x64` and 4 `fakeregfile_128x64` macros, 2 minutes and 3.8 GB, on the RTL of commit c849cfe. On that of commit 715af06: +39 ps estimated with wires, +236.2 ps ideal clock (TNS 0) from the statistics snapshot into a singles count (35 cells), 1,141k cells, 232.8k registers (shared register functions, registered blooming idle flag, one RAM per row region of the coarse banks). With the row-region RAMs alone (commit 6270ff0): +21 ps estimated, +286.2 ps ideal clock, the worst estimated path from the settings into the fine-histogram read. Before that, +39 ps estimated with wires, +276.3 ps ideal clock (TNS 0) on the APB read (19 cells), 1,140k cells, 232.8k registers, 128 `fakeram7_128x64` and 4 `fakeregfile_128x64` macros, 4.5 minutes and 3.1 GB, with blooming suppression, on the RTL of commit f369d3c. Without blooming suppression, after the ambient steps were split and the statistics clear decoded early (commit de16c65): +2 ps estimated, +213.8 ps ideal clock, 1,122k cells, 230.0k registers. Release 1.2: +42 ps estimated, +4.3 ps ideal clock in the statistics unit (50 cells), 1,124k cells, 229.6k registers | `make synth-full` |
| Hold at the fast corner after synthesis, default build | reported | -15.7 ps, TNS -2,660 ps on the RTL of commit c849cfe, -2,385 ps on that of 715af06 and -2,761 ps on that of f369d3c (ideal clock, no wires, before the layout's hold repair), every endpoint short of hold a data or enable pin of the register files of the output FIFO and the readout buffer. Before blooming suppression -15.7 ps, TNS -2,707 ps, and in release 1.2 -15.7 ps, TNS -2,354 ps | `make synth-full` |
| Setup at the slow corner, 384 MHz, rows1, RTL of commit 389a34e | no negative slack | met, +55 ps estimated, +38.7 ps ideal clock, 897k cells, 174k registers, 32 `fakeram7_128x64` and 2 `fakeregfile_128x64` macros (before spatial coincidence: +17 ps, 752k cells, 138k registers) | `make synth-full SYNTH_FULL_BUILD=rows1` |
| Hold at the fast corner after synthesis, rows1, RTL of commit 389a34e | reported | -14.0 ps, TNS -1,515 ps (ideal clock, no wires, before the layout's hold repair) | `make synth-full SYNTH_FULL_BUILD=rows1` |
| Setup at the slow corner, 384 MHz, ch4 | no negative slack | met, +117 ps estimated with wires, +313.8 ps ideal clock (TNS 0) on the APB read (12 cells), 340.9k cells, 71.2k registers, 32 `fakeram7_128x64` and 2 `fakeregfile_128x64` macros, on the RTL of commit c849cfe. On that of commit 715af06: +53 ps estimated with wires, +147.0 ps ideal clock (TNS 0) on the APB read (15 cells), 341.2k cells, 71.2k registers. With the row-region RAMs alone (commit 6270ff0): +57 ps estimated, +227.8 ps ideal clock, 342.7k cells. Before that, +53 ps estimated with wires, +206.0 ps ideal clock (TNS 0) on the APB read (15 cells), 341k cells, 71.2k registers, 32 `fakeram7_128x64` and 2 `fakeregfile_128x64` macros, with blooming suppression, on the RTL of commit f369d3c. Before blooming suppression (commit de16c65, `make synth`): +30 ps estimated, +176.3 ps ideal clock, 335k cells. Release 1.2: missed with an ideal clock, -170.3 ps (TNS -769 ps) on the ambient divider of a peak finder (39 cells), +48 ps estimated | `make pnr` (its synthesis step) |
| Hold at the fast corner after synthesis, ch4 | reported | -12.2 ps, TNS -1,570 ps on the RTL of commit c849cfe, as on that of 715af06 (ideal clock, no wires, before the layout's hold repair), every reported endpoint at the readout's burst buffer; release 1.2 -12.2 ps, TNS -1,563 ps | `make pnr` (its synthesis step) |
| Setup at the slow corner, 384 MHz, statistics unit alone, 32 channels | no negative slack | met, +28 ps estimated, +413.2 ps ideal clock, 58.3k cells (before the early clear: +59 ps, +261.7 ps, 57.7k cells) | `make synth-run-clm_stat-ch32` |
| Hold at the fast corner after synthesis, statistics unit alone, 32 channels | reported | met, +11.26 ps (ideal clock, no wires) | `make synth-run-clm_stat-ch32` |
| Layout of `clm_top` at ch4 with four rows, whole, 384 MHz | every net routed, no DRC violation, no negative slack at either corner | passed on the RTL of commit c849cfe: 401,363 nets routed, no router DRC violation, setup +349.1 ps (WC) and +946.4 ps (BC), hold +55.5 ps (WC) and +14.7 ps (BC) against zero, 881 ports with a minimum and a maximum delay, 43 % utilization, 8.2 minutes and 5.5 GB for synthesis and flow on four cores beside other work. On the RTL of commit 715af06 (one RAM per row region): 399,756 nets routed, no router DRC violation, setup +261.4 ps (WC) and +901.1 ps (BC), hold +45.3 ps (WC) and +15.4 ps (BC) against zero, 881 ports with a minimum and a maximum delay, 5.3 minutes for synthesis and flow on eight otherwise idle cores. Before, with blooming suppression, on the RTL of commit f369d3c: 398,915 nets routed, no router DRC violation, setup +360.7 ps (WC) and +944.3 ps (BC), hold +52.2 ps (WC) and +16.0 ps (BC) against zero, with the hold repair given a margin of 20 ps, each of the 881 ports (`o_tuser` among them) with a minimum and a maximum delay, 43 % utilization, 19.0 minutes for synthesis and flow on four cores of a machine loaded to about 15 jobs. Release 1.2: 389,025 nets, setup +325.1 ps (WC), hold +13.5 ps (BC) | `make pnr` |
| Routed netlist against the RTL, ch4 | proof | proved equivalent in 239 s (10.3 GB, 2,968 compare points) on the layout of the RTL of commit c849cfe, in 110 s on that of 715af06, and before in 694 s (9.8 GB) on that of f369d3c, with the 34 macros compared at their pins and an x of the RTL taken as any value | `make equiv` |
| Synthesized netlist, ch4 | `top_line` passes | passed `top_line`, `top_flash_line`, `top_spatial_line` (seven lines at SP_MODE 0, 1 and 2), `top_spatial_flash` (four-row flash lines at SP_MODE 1 and 2), `top_bloom_retro_r1` (retroreflectors with BL_MODE 2 and BL_RADIUS 1, with the fixed ghost hits: 16 beats, 4 marked, 4 with VALID cleared) and `top_bloom_flash` (four-row flash lines with BL_MODE 1 and 2, BL_RADIUS 2 with the source at the edge channel, marks kept to the source's row: 64 beats, 4 marked, 2 with VALID cleared), checked at the ports, `o_tuser` included, against the model from an unknown state, on the RTL of commit c849cfe (4.5 minutes and 349 CPU-s with the synthesis, beside other work), and before on those of 715af06 and f369d3c. `top_line_count_restart` (counted runs restarted by EN around their last shot, 24 lines and 192 beats in 61,480 cycles) passed there too, on the same RTL and netlist, in a run of its own (2.3 minutes with the synthesis) | `make netlist-test` |
| Synthesized netlist from an unknown state, ch4 | every control output known after reset | passed its checks of every cycle: every control output, `o_tuser` included, known from the first reset edge on, ports closed and `o_row` 0 until cycle R+2, `o_pready` high in R+3, on the RTL of commit c849cfe, and before on those of 715af06 and f369d3c | `make netlist-reset` |

`make ci` makes 317 test runs, every one of the 117 tests once in the
default build (76 in the simulator and 41 in Verilator's coverage build)
and 200 runs of the other ten builds in the simulator, each in its CI form: the flash tests whose KC and
KF are drawn run KC 1 and KF 1, and `top_flash_random`,
`top_spatial_random` and `top_stat_random` run fewer runs, with the same
checks (test plan, Run time). `make test CI_FORM=1` replays a CI run. It
also runs the reference models' own checks, 28 proofs and 119 planted
faults. Its coverage figures come from its Verilator
runs of the 41 coverage tests in the default build. `make test` makes 2,380
test runs (117 tests, most of them in every build, in both simulators), and
`make regress` makes 2,828, because the eleven random tests also run at
seeds 1 and 2. `make test` and `make regress` run the full forms. The
full regressions of releases 1.2 and 1.3 passed build by build (their rows
above).
`top_stat_random` once failed in ch1 in the simulator, because no echo
of its scenes was valid and unsaturated. Its scenes now place such an echo
on purpose (test plan, Statistics).

The flash-mode latency rows above come from runs of the flash tests in the
simulator in the builds they name. Every test also passed in every build
and both simulators in the full regression, which ran before the flash
passes of `rng_lane_ranging` and `top_dma_bandwidth` were added.

The CI rows above were measured with the present selection. With the
earlier one, in which every build ran every test (888 test runs), CI took
45.8 minutes on eight idle cores and did not finish on two. Most of
Verilator's run time then went into one assertion, whose 151-cycle sequence
Verilator unrolled in every channel, and most of its build time into the
testbench's tasks and loops, which it copied into every call site. The
bound is now counted, the testbench builds at a third less code, the
reference model serves a whole test from one process, and thirteen tests
that ran more lines than they check were shortened. The present selection
also drops the Verilator runs outside the default build, and with them nine
of the ten Verilator builds of the top-level testbench (test plan, Run
time).

## Known issues

Every item below is open. How each one was found, what was tried, and the
issues since mended are described in the test plan, in the section each
belongs to or under Known issues: history.

### CI and regressions

- CI's two-core figure (39.0 minutes, `.ci/run` on `taskset -c 0,1`) comes
  from one machine. The release 1.3 run of the same tests took twice the
  CPU on another (14,585 against 7,314 CPU-s), for a reason not found, and
  at that rate two cores would take about 76 minutes.
- The 40 coverage tests were chosen on the tests of commit e087fc9, and
  `top_line_count_restart` joined them for its own cover points, so a
  changed test can lose a cover point in CI, which then fails until the
  list is extended.
- The whole regression (`make regress`) was not run on the current RTL
  (commit c849cfe). Its last full run was that of release 1.3.
- The CI form of `top_flash_latency_sp1` leaves out the line that gave its
  largest record latency in one full run (66 against 54 cycles, bound 640),
  so CI's flash record figure can be a few cycles low.
- CI leaves to `make regress` the Verilator runs of 48 top-level tests and
  of the 28 unit tests, and the simulator runs of the 40 coverage tests, all
  in the default build (test plan, Run time). 33 of the 40 run in no other
  CI build, so a fault that only the simulator would show in them is found
  by `make regress` only.
- Verilator 5.052 keeps only the last nonblocking write to parts of one
  packed variable that a timed process makes in a loop it does not unroll
  (over 32 passes at the project's setting), and draws `$urandom` once per
  32-bit word of a packed field that straddles words (tools notes, Known
  faults). The testbenches avoid both, but nothing guards a new loop.
- At an unroll count of 4, `regs_apb`, `stat_unit` and `stat_limits` pass
  but draw other random values than at 32, for a cause not traced.
- Outside the default build CI runs only the `ci-builds` tests, in the
  simulator alone, so the other top-level tests there, and the runs of
  `top_random`, `top_flash_random` and `top_flash_dense` that left builds
  which change what they drive, come from `make regress` only (test plan,
  Run time).
- A whole coverage run of the CI forms was made only by CI itself. By hand
  they were run in the default build in both simulators and in the simulator
  in some builds.
- Every test runs at one seed per build and simulator in `make test`. The
  list of known failures names runs at seed 0, so a listed random test that
  passes at another seed is reported as XPASS and fails `make regress`.
- In ch21z3 the readout tests run only in `make test` and `make regress`.
  The 14 `top_dma_*` tests, `top_flash_dma` and `dma_unit` passed there in
  the simulator at seeds 0 and 1 and were not run there in Verilator.
- Three of the blooming flow tests take more than a minute of CPU in the
  simulator (`top_bloom_mid_line` 52 s, `top_bloom_stall_apply` 65 s,
  `top_bloom_flash_backpressure` 91 s).

### Proofs

- The confirmation of each position from the neighbours' flags is proved
  only to depth 17 (`make formal`, `clm_spatial_confirm`), the first two
  beats of a gate. Later beats and the gate end are checked in simulation
  only, by `dv/sva/clm_spatial_sva.sv` while `SP_MODE` is above 0.
- The coincidence and spatial-stage proofs run at four SPADs and a window of
  at most 8, and the tap-timing proof ties the neighbour inputs to 0.
- Flash mode is proved only in the accumulator, the fine histogram and the
  zone finder (test plan, Proofs). The row select and its settle hold, the
  pixel order of the records and the flash readout are checked in simulation
  only, and the packer and readout proofs cover line mode only.
- No fine-histogram proof covers a change of mode with buffers held, and
  they assume that no fine beat of a row comes while its buffer is held,
  which the unit asserts in simulation only in the weaker form that a held
  buffer is neither completed nor cleared.
- The flash accumulator proof does not check a readout in the one cycle
  after row 0's first coarse beat of the bank's next line.
- The accumulator proof lets the words of a gate come in any order, because
  the gate length is fixed at 768 cycles in the package and a proof cannot
  shorten it.
- The tap-timing proof is joined to the zone-finder proof by hand, and both
  take the sequencer's spacing (929 cycles between shots, passes at least 41
  cycles apart) as given, which is argued and not proved.
- The readout proof covers the one-channel build of one row only, with a
  one-slot model of the beat buffer. The interleaving of two streams and the
  order of several channels are checked only by the assertions of the
  readout's unit testbench, in simulation and not in the top-level tests.
- The readout's capture-end cover (`clm_dma_end`) fixes every grant, ready
  and response, so it shows one reachable end and not every kind, and no
  planted fault checks that it fails when the end cannot be reached.
- The packer's beat-order proof is a k-induction of two steps in the
  two-channel, two-zone build in line mode with one tracked slot, and the
  packer's own concurrent assertions are not part of its proofs, because the
  proof tool reads the packer with assertions ignored.
- The packer's harness is wider than the block (BL_MODE may change up to two
  cycles before the sequencer could apply settings, BL_MODE 3, a clear bit
  free of the mode). The slots' mark and clear bits are not reset, because
  they are read only from final slots.
- The marks proof is unbounded only at four and two channels, with two
  zones, two rows and lane results at least two cycles apart. Its base case
  is three steps, so its faults are shown by a bounded check of depth 13.
- The unit testbench of the blooming unit does not bind the four lemmas of
  the marks proof on the unit alone, which the top-level tests check.
- The lemmas of several proofs name internal registers and must follow any
  change of them: about 30 of the packer and 88 signals of the readout
  through probes, the blooming unit's queue, table, compare steps and
  pointer, the zone finder's `step_r`, and the control registers of the
  front end, detector and accumulator.
- Some proofs run long on a loaded machine. The zone-bound proof of ZONES 3
  took 1,846 s at about 40 jobs on eight cores (`make formal`, whose limit
  is 3,600 s), and the hand-over proof of BL_RADIUS 1 took 706 CPU-s on two
  loaded cores, the longest proof of `make formal`.

### Planted faults

- Of the 27 fault runs of the proofs, 23 end in FAIL with a trace from
  reset, 3 escape and 1 was not decided, so the last whole run of
  `make formal-faults` failed. On the design with flash mode the faults
  were run in parts, and never whole with the limit of 2,400 s.
- Fault f06 (a readout grant on a busy accumulator bank) escapes, because
  the accumulator proof checks readouts of readable banks only. The unit's
  assertion `a_dma_free` checks the grant in simulation instead.
- Fault f16 (a zone decision taken when either of its two paths is ready)
  escapes, because the zone-bound proof does not check the data that the
  decision uses.
- A gate one beat short shows in no trace from reset shorter than 769 steps,
  so it ends UNKNOWN through the proofs themselves (f26, f27) and is found
  only by their induction steps run alone (f21, f25) and by the one-shot
  checks (f34, f35).
- The order proof's fault baseline, a bounded check of depth 24, took
  2,054 s on a loaded machine, close to the fault runner's time limit of
  2,400 s (`make formal-faults`).
- `a_final_turn` allows 9 cycles from the turn against the one-zone
  proofs' 6. The two-zone hand-over jobs do not assert the bound from the
  turn, with which the BL_RADIUS 2 job was still undecided after 3,600 s.
- The hand-over rate check judges a window complete through a probe of the
  blooming unit's queue and compare registers, and its concurrent form
  `a_final_rate` runs in the top-level tests only, because the unit
  testbench does not bind `clm_bloom_sva`.
- The write merge, range limit and staging of the three register files are
  one package, so a fault planted there (`m101`, `m110`, `m115`, `m119` to
  `m122`) changes every staged register at once, and a kill there says less
  about the tests of any one register.
- Mutant rows m11 and m25 are waived (`make mutants`). m11 rests on an
  argument about the tap protocol that the equivalence checker could not
  prove, and m25 loads the zone set two cycles later, inside the bound.
- No line of `clm_rng` was drawn, and `clm_coinc` and `clm_out` have two
  rows each. The mutants run in the simulator only, each in its own build,
  and the readout and statistics rows against their unit tests only.
- A mutant run whose log passes 16 MB is stopped, and counts as killed only
  if a check failed before the stop.
- Row m31 was proved equivalent in the default build only, and the padded
  entries of m61 are only argued to be unread in ch1 and rows1. Row m48 is
  killed in ch4 only, and m53 by a test written for it.
- The spatial and blooming draws ran in the default build only (`m80` in
  ch1). `m68` is seen by a testbench check only in the first epochs of
  `spatial_directed`, before the spatial stage's lookup assertion fires.
- `make mutants` takes `m83` from its list of proved rows instead of proving
  it again, because its proof takes about 25 minutes of one core.
- The proof of `m108` rests on the rule that a line's last credits come back
  only after the line has ended. `a_credit_rule` checks it in simulation,
  and no proof shows that the packer keeps it.

### Synthesis and layout

- Setup after synthesis is met in every build synthesized on the current
  RTL, but the estimate with wires of the default build leaves a small
  margin (+17 ps, `make synth-full`, against +117 ps in ch4, `make pnr`).
  The estimates move between runs of nearly the same RTL (+39 and +53 ps on
  that of commit 715af06, whose sequencer alone differs), because synthesis
  spends spare time on area.
- The worst path of ch4 and of the default build with an ideal clock is
  the APB read from `i_paddr` to `o_prdata` (in ch4 +313.8 ps on the
  current RTL, +147.0 ps on that of commit 715af06 and +206.0 ps before
  the register files shared their functions, for a reason not traced),
  which has no register, so its margin rests on the
  port delays in `syn/clm_top.sdc` (a fifth of the period on each side,
  50 ps minimum at the inputs, -20 ps at the outputs), our own assumption
  of the integration.
- rows1 was not synthesized again after the ambient steps were split and
  blooming suppression was added.
- Hold at the fast corner after the ch4 layout is met by 14.7 ps
  (`make pnr`), below the 20 ps margin of the hold repair, because the
  repair works on estimated wires and the flow repairs no hold after
  detailed routing.
- The fast-corner library has no A to Y timing of the XOR2 and XNOR2 cells
  of size 1 and 2, so the timer skips that arc of their instances there.
- The layout is made at four channels only. The default build's hold after
  synthesis is short by 15.7 ps (TNS -2,660 ps, ideal clocks,
  `make synth-full`) at the register files of the output FIFO and the
  readout buffer, which the layout's hold repair would have to pad.
- The covered abstract of the register file is our own repair of the
  platform's, so a real register file that replaces the fake one must be
  checked for the same pin access.
- `make equiv` must not run beside `make netlist-test` or
  `make netlist-reset`, which synthesize again into the folder whose stages
  it reads as hints, and the targets do not guard against this.
- The netlist tests check the ports alone (records, register reads and the
  laser), because the netlist keeps none of the verification access points,
  so no bound assertion or cover point runs there. Seven tests run there, at
  one seed, and `top_bloom_lanes` cannot, because it reads the lane results.
- The equivalence check treats an x of the RTL as a free value
  (`tools/README.rst` gives the setting).

### Design

- `SP_DELAY` (9) is exactly enough for a usable neighbour whose gate runs
  four cycles after ours, with no spare cycle, and the lookup assertion in
  `clm_spatial` only watches a side that has sent a flag in the last 16
  cycles.
- With spatial coincidence and blooming suppression on (BL_RADIUS 2), the
  last record at 21 channels and three zones leaves 583 cycles after the
  last fine gate, 57 cycles inside its bound (`make test`,
  `top_record_latency_bl`).
- The usable-neighbour bits follow an apply in its second cycle, so the
  first cycle after an apply still shows the old ones. No gate can open that
  early, and `regs_apb` holds the bits to this timing in every cycle.
- The delay line of the spatial stage carries whole gate beats with their
  128 hit bits, more than half of the stage's 2,500 flops a slice. A line
  that delayed only what the detector reads after its first stage could be
  smaller, but it would change the detector.
- While a channel waits for its lane, its fine-histogram read port shows the
  reads of the channel being ranged, which lets a read-coverage check pass
  on reads meant for another channel.
- The blooming unit hands over one pixel a cycle, so with two zones or more
  the row's last pixel leaves up to 7 + BL_RADIUS cycles after the row's
  last echo.
- With one zone the last pixel of a row can leave up to about `NUM_CH + 5`
  cycles after the row's last echo (`a_row_handed`), because pixels wait for
  their turn, and the record packer holds those beats as long.
- An invalid echo reports intensity 0, so a source test that ignored VALID
  would change no mark, and no test can tell.

### Tests and testbench

- The lane unit testbench writes `done_count` and `seen` both from a clocked
  block with blocking writes and from its stimulus process, an ordering
  hazard that Verilator warns of (BLKSEQ). No effect on results was seen.
- The long form of `top_flash_stat` (KC = KF = 255, every SPAD firing) runs
  outside CI (`make test TEST_LIST=dv/tests_long.txt`). It passed once in
  Verilator in the default build and was not run in the simulator.
- FM-3's extreme case (dither 255 on one row, then 0 on the next) cannot be
  drawn, because after a dither of 255 the generator always gives 127 or
  255, so `top_flash_latency` runs 255 then 127, and a pass with no dither.
- That flash mode left line mode unchanged was checked on the channel slice
  and by the line-mode tests, with no side-by-side run of the whole block,
  and the top-level line-mode tests now draw different stimulus.
- The laser monitor fails a test whose laser fires in the first cycle with
  `i_rst_n` low, which the specification allows (the pin closes from the
  cycle after the edge that samples reset low). No test resets in a fire
  cycle, so none is affected.
- The deferred apply with `BL_MODE` above 0 follows its last pixel to be
  final, which no port shows, so its cycle was measured only as between 2
  and 8 cycles after the line write, inside the rule.
- The laser monitor cannot tell at a line start whether a slot held for the
  row select will fire. If no shot comes, it counts the slot as passed with
  the timer running on from its original cycle.
- The testbench reads the new registers through the package's offsets, so
  the C header's new offsets are not checked by a test.
- The served reference model once read an event file that was not complete,
  for a cause not found. Each request now carries a serial number and the
  event file's size, which the model checks (test plan).
- The testbench tasks that run in one process each (`configure`, `stage`,
  `run_lines`, the statistics and readout checks) are not re-entrant, and
  nothing guards against a call from two processes at once.
- A flash line of `top_flash_random` with large KC and KF never has a bright
  scene, because the hit budget dims it. `top_flash_line` and
  `top_flash_latency` draw KC 1 to 2 and KF 1 to 3.
- With four SPADs no legal flash line passes 2^26 singles, so `stat_unit`
  drives a line longer than any legal one in spads4 to show that the line
  count holds bit 26.
- The specification gives no latency from a record's last beat to the start
  of a held line, so `top_flash_credit_hold` allows any slot more than two
  cycles after the beat, as measured.
- `top_flash_settle_line` reaches the line-mode settle hold only after a
  switch from flash mode, with a large ROW_SETTLE and a last row that ranges
  fast, and in ch32 only its dark pass holds a slot.
- `stat_limits` does not bring SINGLES and ACCEPTS to their widths, which
  would take about 10^11 gate cycles, and drives only one channel of each
  lane to the limits. NORET and SAT cannot reach all ones with legal input,
  except NORET in rows1.
- With four rows no period of `stat_unit` passes the low parts (28 and 21
  bits) of the singles and accepts counts, so their carry is exercised in
  rows1 only.
- Unit testbenches stop after ten errors of their own, the simulator at its
  tenth error and Verilator at the first failed assertion. A testbench whose
  error count is watched by a separate process can print more than ten
  errors in a loop that takes no time.
- The order of a channel's row regions in a flash capture is not specified,
  so the memory model checks only that each region's bursts come in address
  order and that at most two regions are in progress at once.
- The cover points of requests that meet rely on lines with the same
  settings and hits being ranged in the same cycles, because DONE, STAT and
  an apply show at no port in advance. The STAT clear is checked by `o_irq`
  and IRQ_STATUS reads, with the testbench's interrupt model off.
- `top_cnt_clr_accept` cannot tell a count lost in the cycle of CNT_CLR from
  one counted a cycle later, so the rule that the clear wins is not checked
  at the top level.
- In ch1 a capture has only three or four bursts, so `top_dma_outstanding`
  cannot reach the limit of 8 there.
- Verilator's line coverage counts many combinational blocks once, when they
  settle at time zero, and counts from before the staged reset, so the line
  and branch figures are higher than what the tests drive.
- Verilator counts a covergroup of a module bound into several instances
  from its first instance only, so `cg_coinc`, `cg_fe`, `cg_peak` and
  `cg_lane` may count only channel 0 there, and the test plan's note that
  every instance adds to the same points holds only for cover properties.
- The rule that the lowest of several channels lost in one cycle gives
  `DMA_ADDR` is checked only as "a masked channel lost in that cycle"
  (`top_dma_lost_many`), because the ports do not show which channels the
  block had read in full. For the same reason `top_dma_random` accepts
  either outcome once a bank is reclaimed before the memory has taken all
  of its channel.
- That a burst is issued only once its data is held inside the block is
  asserted in the design but cannot be seen at the ports.
- In builds of one or two channels the stalled pass of `top_dma_overrun`
  also accepts a capture that ends without an overrun, because the block
  may hold a whole channel.
- `top_dma_reset_burst` holds reset for at least four cycles, because with a
  shorter reset the testbench reads a channel's access points before the
  staged reset has reached them.
- The statistics interrupt bit is compared at the top level only at settled
  times, and the collisions of a period end with a read, a restart or an
  alarm clear are driven at their exact cycle in the unit testbench only.
- The top-level testbench compares counters only when the block is idle, and
  no top-level test but `top_write_in_apply` writes UPDATE in the apply
  cycle, which the register testbench drives at unit level.
- The flash pixels of `rng_lane_ranging` take the settings of the last
  line-mode line (KF, holdoff, walk table, no blanking), and its saturation,
  clipped-zone and review cases run in line mode only.
- The flash figure of `rng_lane_ranging` in the default build is 486 of
  489, one miss inside the limit, at one seed (`make test`).
- The flash pass of `top_dma_bandwidth` runs at one seed with `ROW_SETTLE`
  0, and its figure includes the last row's gate and the zone decision,
  about 7,000 cycles against the specification's 6,200 for the copy alone.
- The exact 9-cycle move of the zone loads, fine buffers and last record was
  measured in one case (one T0, no dither, the same hits).
  `top_spatial_count_delay` checks the move of the counts, also without
  dither, and runs in CI in the default build only.
- Where a spatial scene's bound on missing a witness is above 1e-6 (3e-6 to
  0.09 in the faint and moderate scenes of `top_spatial_line` and at SP_N 3
  in `top_spatial_mask` and `top_spatial_edge`), it is printed and not
  required.
- Three statistical checks without a derived bound remain: single-channel
  targets must lose accepts in `top_spatial_line`, at least three quarters
  of the echoes must be valid in `top_record_latency_sp1` and `_sp2`, and
  90 % of the probes of `top_spatial_skew` must come out as built.
- Of 10 runs at SEED 0 to 9 in the simulator, `top_random` marks beats in 6
  in ch4 and 6 in default and `top_spatial_random` in 4 in default, against
  the aim of 8, and a run without a mark does not fail (test plan, Blooming
  suppression through the block).
- The halo pixels of the random tests are clean in seven halos of eight,
  which narrows their randomness.
- The blooming draw of the random tests was not run in Verilator outside the
  default build, nor in the simulator in spads4, spads12 and win8.
- `top_bloom_lanes` tries T0 patterns until both lanes deliver neighbouring
  pixels in one cycle, so a change of the lanes' schedule could make it
  fail. The flow tests check the apply's wait only at the ports, because no
  port shows when a pixel becomes final.
- The formatter cannot parse `dv/top/tb_top_dma.svh` as a file of its own,
  and its check still exits 0 there, so `make lint-format` does not check
  that file's formatting.
