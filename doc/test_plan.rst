Test plan
=========

The block is verified against one transaction-level reference model, written
in Python from the interface specification (``dv/model/clm_model.py``). It
computes the coarse and fine histograms, the zone decisions and every record
bit for bit in fixed point, and the ranges again in double precision. The
top-level testbench drives the block from a behavioural SPAD array, writes
each line's events to a file, runs the model on that file during the
simulation and compares every record, zone set and histogram as it appears.
The testbench keeps one model process for a whole test (``clm_model.py
--serve``), which answers one request a line and writes the same result files
byte for byte as ``clm_model.py EVENTS EXPECTED``. Each request carries a
serial number, which its answer must repeat, and the size of the event file
as the testbench wrote it, which the model checks before it reads the file.
A model that ends, answers out of turn, or uses no CPU for 300 s or
1,200 s of CPU on one request fails the test (``+model_timeout`` sets the
first limit, and the second is four times it). The limits are on CPU time,
because the model took over 300 s of wall time on the dense line of a loaded
machine. The event files are written by
a C function of the testbench, which also fails the test when a file could
not be written whole.
The serial number and the size check were added after the served model
once read an event file that was not complete, in two of 37 Verilator runs.
The cause was not found: 150 requests that rewrote the same event file under
load gave no wrong result.
The hardest units (coincidence, zone finder, ranging lane) have testbenches of
their own against the same model. The coincidence detector is also proved
against a one-position-per-step model by k-induction.

Every test runs from a random initial state with assertions on, in the
simulator and in Verilator, and stops on a cycle watchdog. Each figure below
is printed by the test as a ``MEASURE`` line. A line of ``dv/tests.txt``
names a test and its testbench, the builds in which ``make test`` and
``make regress`` run it, the builds in which ``make ci`` runs it, and its
seeds in ``make regress``. ``make test`` runs every test in each of its
builds in both simulators. ``make ci`` runs every test in the default build
once, in the simulator or in Verilator's coverage build, and a smaller set
in each other build in the simulator (see Run time). ``make regress`` runs what ``make test`` runs at
seed 0, and the random tests (top-level and unit, those named ``*_random``)
also at seeds 1 and 2.

Run time
--------

CI has to fit two cores as well as eight, so we profiled a whole
``.ci/run`` of commit e087fc9 before changing what it runs. The run was
made on eight cores shared with other work (a load of about 27), took
34.4 minutes and 7,314 CPU-s, and passed 431 of 431 test runs. Each stage
was timed by ``make ci``. Each build and run was taken from the last line
of its log, which the test runner writes with the CPU time of the command
and of every process it waited for, the reference model included. Each
proof was taken from the process time that SymbiYosys reports, and the
model's share of a Verilator run from the CPU time that Verilator prints of
its own, and a script outside the repository summed them over the build
tree. The release run at commit dff6223, with the same RTL and tests,
had taken 14,585 CPU-s. We did not find out why this machine took half of
that, so the figures below are best compared with each other.

=========== ======== ======== ====================================================
Stage       Wall s   CPU s    Work
=========== ======== ======== ====================================================
tests       2,064    5,590    431 runs (4,963 CPU-s) and 103 builds (621 CPU-s)
proofs      877      1,133    28 proofs
mutants     591      437      110 planted faults, 363 CPU-s of it in their runs
lint        110      143      file list, format, refusals, Verilator and slang
elab        5        6        synthesis lint of every build
model-test  3        5        the reference models' own checks
whole run   2,064    7,314
=========== ======== ======== ====================================================

============================================= ====== ========
Tests by simulator and build                  Runs   CPU s
============================================= ====== ========
Verilator, default, top-level tests           88     1,760
Verilator, default, unit tests                28     137
Simulator, default, top-level tests           88     1,641
Simulator, default, unit tests                28     31
Simulator, ch32                               23     418
Simulator, zones3                             24     274
Simulator, rows1                              28     148
Simulator, ch4 and zones1                     46     254
Simulator, ch1, spads4, spads12, win8, ch21z3 78     300
Verilator build of the top-level testbench    1      329
Verilator builds of the unit testbenches      14     284
Simulator build steps                         88     8
============================================= ====== ========

The flash tests cost the most. ``top_flash_backpressure`` took 272 CPU-s
in its eight runs and ``top_flash_latency`` 189 CPU-s in seven. The longest
single runs were ``top_flash_backpressure`` in ch32 in the simulator
(71 s) and in the default build in Verilator (58 s), then
``top_stat_periods``, ``top_flash_dma`` and ``top_flash_run_control`` in
Verilator (51 s to 56 s). A top-level run took 14.5 CPU-s at the median in
the simulator. The slowest proofs were ``clm_bloom_handover_r2`` (256 CPU-s),
``clm_bloom_handover_r1`` (156 CPU-s) and ``clm_fhist_flash`` (118 CPU-s),
and no other took more than 80 CPU-s. Of the planted faults, the rows of
top-level tests took longest (``m83`` 55 CPU-s, ``m113`` 37 CPU-s).

Each testbench is built once per build and simulator, and every run of it
in that build and simulator starts from that build. The fixed cost of a run
is therefore its share of a build, the start of the run and the reference
model's start and service.

========================================================= ==========================================
Work                                                      CPU time
========================================================= ==========================================
Verilator coverage build of the top-level testbench       329 s (``make ci``, profile above)
Verilator builds of the 14 unit testbenches, default      284 s in all, 2 s (``mutant_seq``) to
                                                          67 s (``clm_regs``) (profile above)
Simulator build step of a testbench (parse, elaborate)    under 0.7 s
Simulator start of a top-level run, 13 cycles after reset 1.4 s (three runs of an unknown test name,
                                                          ``make test`` with a list of its own)
Simulator run of a unit test, start included              0.1 s to 0.4 s for most, 0.4 s median
Reference model start and service, top-level run          1.7 s a run on average, 0.38 s a line
                                                          (88 Verilator runs, profile above)
========================================================= ==========================================

Earlier changes had already cut the cost of each run. Most of Verilator's
run time had gone into the zone-decision bound assertion.
Its ``##[1:151]`` sequence was unrolled into 151 states in every channel,
each asking the assertion control on every cycle, which took about 65 % of
a ``top_line`` run. The bound is now counted in a register instead.
Verilator also inlined the testbench's tasks at every call site and
unrolled its loops over every pixel in each copy, so the top-level
testbench's own code was 12 MB of the 57 MB. Without module inlining and
with loops of more than 32 passes kept as loops the total is 40 MB, and the
busiest tasks (``configure``, ``stage``, ``run_lines``, the statistics and
readout checks) now run in one process each that the callers hand their
arguments to, which leaves the testbench's own code at 5.8 MB. Keeping
more loops cut the build further but slowed the coincidence unit's loops.
The remaining cost of a run is mostly the design itself (in ``top_line``
about 62 %, a third of it in the coincidence units), the reference model
(16 %) and the assertions and cover points (11 %).

The event files of the reference model are written by a C function of the
testbench, because formatting each hit in the simulator took about half of
the dense test's time. One model process serves a whole test (see above),
which cut the statistics tests' CPU time by about two thirds. Thirteen
top-level tests were shortened where they ran more lines, or longer lines,
than what they check needs (``top_backpressure``, ``top_line_count``,
``top_disable_mid_line``, ``top_update_busy``, ``top_counters``,
``top_irq_status``, ``top_flash_row``, ``top_flash_dma``,
``top_flash_mid_gate`` and the four readout overrun and 4 KB tests). Each
still reaches what its row below says.

CI measures each target in the builds whose parameters move it, and runs
each unit testbench in the builds whose parameters change its unit. The
default build runs every test once, 41 top-level tests in Verilator's
coverage build and every other test in the simulator (see below). Each
other build runs these tests in the simulator:

* ``top_line`` and ``top_flash_line`` in every build but ``ch21z3``, as the
  smoke of line and flash mode. With one row the flash test also checks
  that the MODE write is ignored
* ``top_zone_latency`` in ``spads4``, ``spads12``, ``win8``, ``zones1``,
  ``zones3`` and ``rows1``, whose front end, detector, zone finder or
  histograms differ from the default build's
* ``top_record_latency``, ``top_record_latency_bl``, ``top_backpressure`` and
  ``top_flash_backpressure`` in ``ch1``, ``ch4``, ``ch32``, ``zones1``,
  ``zones3`` and ``rows1``, and ``top_flash_latency`` in the same builds but
  ``rows1``, because the records of a line, the output FIFO and the record
  packer change with NUM_CH, ZONES and ROWS. ``top_dma_bandwidth`` runs in
  ``ch32``
* ``top_dense`` in ``spads4``, ``spads12``, ``win8``, ``zones1``, ``zones3``
  and ``rows1``, whose front end, detector, zone finder or coarse histogram
  differ from the default build's
* ``top_flash_dense`` and ``top_random`` in ``ch32`` and ``zones3``, and
  ``top_flash_random`` in ``ch32`` and ``zones1``
* ``rng_lane_ranging`` in ``ch1``, ``ch4``, ``ch32``, ``zones1``, ``zones3``
  and ``rows1``, and ``regs_apb`` in every build but ``ch21z3``
* the spatial and blooming scene tests that their own sections name for
  ``ch1``, ``ch4`` and ``rows1``
* ``top_bloom_dense`` in the builds that change the blooming unit or the
  record packer (``ch1``, ``ch4``, ``ch32``, ``zones1``, ``zones3`` and
  ``rows1``), and not in ``spads4``, ``spads12`` and ``win8``, whose two
  units are those of the default build
* in ``ch21z3``, the build of 21 channels and three zones, only
  ``top_record_latency``, ``top_record_latency_sp1`` and
  ``top_record_latency_bl``, since that build is there to measure the record
  bound at the largest ``NUM_CH * ZONES`` with three zones, and
  ``top_line_count_restart``, so that a restarted run is also seen with a
  channel count that is not a power of two
* the tests of each unit testbench whose unit changes with the build's
  parameters, as in the next table

=========== ========================== ============================================================
Unit        Parameters that change it  Note
=========== ========================== ============================================================
clm_chist   ROWS                       ``clm_chist_full`` runs in the default build only
clm_peak    ZONES, ROWS
clm_fhist   ZONES, ROWS                ``fhist_release_collide`` has no rows1 build
clm_fe      SPADS, ROWS
clm_coinc   SPADS, WIN_MAX
clm_spatial SPADS, WIN_MAX
clm_rng     NUM_CH, ZONES, ROWS        ``rng_lane_ranging``
clm_out     NUM_CH, ZONES, ROWS
clm_bloom   NUM_CH, ZONES, ROWS
clm_dma     NUM_CH, ROWS
clm_seq     NUM_CH, ROWS               also ``mutant_seq_final``, in its own testbench
clm_stat    NUM_CH, SPADS, ZONES, ROWS
=========== ========================== ============================================================

The ``ci-builds`` column of ``dv/tests.txt`` gives the builds that follow
from this. The other top-level tests run outside the default build only in
``make test`` and ``make regress``. There, ``dma_unit`` and the top-level tests
that read histograms through the readout (``top_dma_*``, ``top_dense``,
``top_w1c_collide``, ``top_flash_dense``, ``top_flash_dma`` and
``top_spatial_skew``) also run in ``ch21z3``, the one build whose channel
count is not a power of two. The earlier selection ran every test in
every build, the top-level tests of the other builds mostly in Verilator, and
needed a Verilator build of the top-level testbench in each of the ten
builds. Now only the default build has one. The simulator runs one thread a
run. Verilator compiles the top-level testbench at ``-O1`` and the unit
testbenches at ``-O0``.

To bring CI within two cores, some runs were taken out of the CI builds
other than the default one. Each still runs there in ``make test`` and
``make regress``.

================= ============================== ==============================================
Test              Left out of CI in              Reason
================= ============================== ==============================================
rng_lane_ranging  spads4, spads12, win8          The ranging lane and its testbench take
                                                 NUM_CH, ZONES and ROWS only, so these builds
                                                 compile the lane of the default build
top_flash_dense   spads4, spads12, win8          These builds change the front end, detector
                                                 and spatial stage, which ``top_dense`` loads
                                                 with every SPAD firing in the same builds. The
                                                 flash layout and its readout are those of the
                                                 default build
top_random        spads4, spads12, win8          The same three units are drawn at random in
                                                 these builds by ``coinc_random`` and
                                                 ``spatial_random``
top_flash_latency rows1                          With one row the test runs line-mode lines,
                                                 whose latency ``top_zone_latency`` and
                                                 ``top_record_latency`` measure in rows1
top_flash_dense   rows1                          With one row it runs a dense line-mode line,
                                                 as ``top_dense`` does in rows1
top_flash_random  rows1                          With one row it runs line-mode lines. The
                                                 ignored MODE write is checked in rows1 by
                                                 ``top_flash_line`` and
                                                 ``top_flash_backpressure``
top_dense         ch1, ch4, ch32                 Every SPAD firing loads each channel's own
                                                 detector and histograms, which do not change
                                                 with NUM_CH
top_zone_latency  ch1, ch4, ch32                 The zone finder sits in each channel and
                                                 takes ZONES and ROWS only, so NUM_CH does not
                                                 move the zone decision
top_flash_dense   ch1, ch4, zones1               Kept in ch32 and zones3, which have the most
                                                 pixels and zones a flash line packs and reads
                                                 out
top_random        ch1, ch4, zones1, rows1        Random runs, kept in ch32 and zones3
top_flash_random  ch1, ch4, zones3               Random runs, kept in ch32 and in zones1, whose
                                                 single zone lets two pixels reach the blooming
                                                 hand-over in one cycle
================= ============================== ==============================================

The last three rows are not moves of a test whose point is the same in
every build. Their random and dense runs in those builds now come from
``make regress`` alone, so a fault that only they would show there is
found later than before.

The longest tests also have a short form, which CI runs. The runner passes
``+ci`` to every run of ``make ci``, and to those of ``make test`` and
``make coverage`` given ``CI_FORM=1``, which is how a CI failure is
replayed. The first line of the log then ends in "CI form". ``make test``
and ``make regress`` run the full form. The short form draws the same
settings as the full one and then runs fewer lines or shots, and every
check stays as it is.

============================= ======================================== =======================================
Test                          Full form                                CI form
============================= ======================================== =======================================
top_flash_line                KC 1 or 2 and KF 1 to 3 in each flash    KC 1 and KF 1
                              setting that ``flash_channels`` draws
top_flash_backpressure        the same, and two lines at 50 % ready    KC 1 and KF 1, one line at 50 % ready
top_bloom_flash_backpressure  the same, and two lines at 50 % ready    KC 1 and KF 1, one line at 50 % ready
top_flash_run_control         the same                                 KC 1 and KF 1
top_flash_random              three or four runs                       two runs
top_spatial_random            two or three runs                        two runs
top_stat_random               four to six runs                         four runs
top_flash_latency             a peak and a dense line in each pass     the peak line of the pass with dither
                                                                       and the dense line of the pass without
top_flash_latency_sp1, _sp2   the same                                 the same
top_backpressure              two lines at 50 % ready                  one line at 50 % ready
top_record_latency            three lines                              two lines
top_record_latency_sp1, _sp2  the same                                 the same
top_record_latency_bl         two lines with each ``BL_MODE``          one line with each ``BL_MODE``
top_stat_periods              a first run of seven lines               a first run of three lines
============================= ======================================== =======================================

In CI, flash lines with KC and KF above 1 still come from
``top_flash_latency`` and its spatial forms (KC 2 and KF 2) and from
``top_flash_random``, whose last run keeps KC 2 and KF 2 or 3 when no
earlier flash line had both above 1.

The CI form of ``top_flash_latency`` and its spatial forms keeps the line
with the FM-3 shot (dither 255 on row 0's last coarse shot, T0 1023 on row
0 and 0 on row 1), which is the first line of the pass with dither, and
the dense line of the pass without dither, so both figures are still
measured with and without dither. It leaves out the dense line of the first pass and
the peak line of the second. The test prints the zone and record latency
of every line. In the full forms of the three tests in the default build
and ch32 (``make test TESTS='top_flash_latency top_flash_latency_sp1
top_flash_latency_sp2' BUILDS=default,ch32 SIMS=sim``), the zone decision
took the same number of cycles in every line (29, or 38 with ``SP_MODE``
above 0), and the last record was latest in a dense line in all six runs,
tied with the peak line of the same pass in two of them. In one run
(``top_flash_latency_sp1``, default build) it was latest in the dense line
of the first pass, which the CI form leaves out, at 66 cycles against 54
in the lines that CI keeps. The record figure of CI can therefore be a few
cycles lower than that of ``make test``, against a bound of 640.

The CI form of ``top_stat_periods`` starts with a run of three lines
instead of seven. Its third line still leaves a period of two lines open
across the two runs, and the restart, the masked channel, the periods of
one line and ``STAT_PERIOD`` 0 follow as in the full form. The CI forms of
``top_backpressure``, ``top_flash_backpressure`` and
``top_bloom_flash_backpressure`` run one line at 50 % ready before the
sink is stalled. The CI forms of ``top_record_latency`` and its spatial
forms run two lines, so one line still follows another, and that of
``top_record_latency_bl`` one line with each ``BL_MODE``, the second
replaying the hits of the first. In line mode the last record's latency
hardly depends on the scene. In the CI builds of these four tests (seed 0,
simulator) the CI forms gave the figures of the full forms, or one cycle
less (``top_record_latency`` in zones3, ``top_record_latency_bl`` in ch32,
zones1 and zones3).

These CI forms were chosen from the per-run times of a CI run of the
release (``make ci`` on eight cores loaded with other work), in which the
top-level test runs took 4,662 CPU-s. There the eleven tests given a new
or shorter CI form here took 1,244 CPU-s in all their CI runs. On the same machine, also loaded, their
new CI forms took 909 CPU-s (``make test CI_FORM=1 SIMS=sim`` in each CI
build and ``make coverage CI_FORM=1`` for Verilator in the default build),
and their full forms 1,352 CPU-s. The cover points and the RTL lines and
branches that CI's coverage runs hit are the same with the new CI forms
as with the old ones. On a loaded machine the CPU time of one run can
differ widely between two runs of the same form (3.1 and 5.9 CPU-s for
``top_backpressure`` in ch1), so the cycle counts are the steadier
measure. The CI forms of the three ``top_flash_latency`` tests run 32,600
to 34,700 cycles against 63,300 to 65,300, those of the four record
latency tests 16,200 to 19,700 against 23,900 to 35,000, and that of
``top_stat_periods`` 72,100 against 95,100.

The seven CI forms that came before these took 331 CPU-s in the simulator in the default build,
against 550 CPU-s for their full forms (``make test CI_FORM=1 SIMS=sim``,
one run at a time on a loaded machine).

The profile shows that the default build's two simulators were more than
half of the test stage, and that the Verilator runs of most top-level tests
added nothing to the coverage. Each test of the default build now runs
once in CI. The 40 top-level tests whose ``ci-builds`` entry reads
``default:verilator`` run in Verilator's coverage build, and every other
test of the default build runs in the simulator. The 40 were chosen from
the coverage files of the profile, by a greedy cover weighted by CPU time,
so that together they hit every line, branch and cover point that the 88
top-level tests hit, and each cover point twice where two tests hit it.
Merged, their coverage files of the profile give the figures of all 88
runs: 99.4 % of lines (2,913 of 2,931), 99.1 % of branches (1,508 of
1,522) and 143 of 143 cover points, and so did a run of the 40 alone
(``make ci-test BUILDS=default SIMS=verilator``, 40 of 40 passed, 715 CPU-s
in runs and 322 CPU-s in the build). A missed cover point now fails the
coverage check, as a figure under 90 % does, so a change of the tests that
loses a point is seen at once and the list is extended.

The proofs start with the slowest of the profile, and the proof stage
starts beside the tests, so the longest proofs and the Verilator build of
the top-level testbench both begin at the start of a two-core run. The
planted faults of the top-level tests start before those of the unit tests,
and the proof of an equivalent survivor runs on its row's core right after
the row instead of after every other row.

These runs left CI. Each still runs in ``make test`` and ``make regress``.

============================================= ==============================================================
Runs left to ``make regress``                 Reason
============================================= ==============================================================
Verilator runs of 48 top-level tests,         Every line, branch and cover point that they hit is hit by the
default build                                 40 that run in Verilator, and the simulator runs their checks
Simulator runs of the 40 coverage tests,      Verilator runs the same checks and every concurrent assertion,
default build                                 because none uses a sequence operator that Verilator does not
                                              check. Seven of the 40 still run in the simulator in other CI
                                              builds, and the other 33 run in the simulator only outside CI
Verilator runs of the 28 unit tests and the   The simulator runs the same checks, and the coverage is taken
14 unit testbench builds, default build       from the top-level tests alone
============================================= ==============================================================

The estimate below takes each stage of the profile and removes the CPU
time that the removed runs and builds took in it. The test stage loses the
Verilator runs of 48 top-level tests (983 CPU-s), the Verilator runs and
builds of the unit tests (137 and 284 CPU-s) and the simulator runs of the
40 coverage tests (756 CPU-s). The other stages keep their work and only
change its order.

=========== =============== ===============
Stage       Profile, CPU s  Estimate, CPU s
=========== =============== ===============
tests       5,590           3,430
proofs      1,133           1,133
mutants     437             437
lint        143             143
elab        6               6
model-test  5               5
whole run   7,314           5,154
=========== =============== ===============

On two cores that is 43 minutes if both are kept busy, and the end of the
run should hold only short runs and the coverage report, because the
longest jobs start first. A list schedule of the profile's jobs on two
cores, in the order of the runner and of the proof list, also ended at
43 minutes. At the CPU rate of the release run, twice this machine's, it
would be 86 minutes.

Measured with this selection and the shorter CI forms, at commit d50826c
(the RTL of commit 715af06), ``.ci/run`` on a clean clone with an empty
HOME pinned to two cores (``taskset -c 0,1``, so ``make -j2 ci``) passed
in 38.1 minutes (2,283 s) and 4,449 CPU-s, with the machine's other six
cores idle but for a 35-second proof run at the start.

=========== ======= ======== ======= ========
Stage       Two cores        Eight cores
----------- ---------------- ----------------
\            Wall s  CPU s    Wall s  CPU s
=========== ======= ======== ======= ========
tests       2,282   3,142    654     3,519
proofs      785     786      255     981
mutants     474     387      355     443
lint        130     125      149     142
elab        8       5        6       6
model-test  4       3        4       5
whole run   2,283   4,449    656     5,099
=========== ======= ======== ======= ========

The eight-core run was made right after, at commit 6b3a032 with the same
code, on an idle machine. Both passed 315 of 315 test runs, 28 proofs and
86 model checks, killed 104 planted faults with 8 proved equivalent and 2
waived, and gave 99.6 % of lines, 99.3 % of branches and 143 of 143 cover
points. The whole run took 13 % less CPU on two cores than on eight. ``make ci`` prints the wall and CPU
seconds of each stage and of the whole run before the test summary, and
``.ci/run`` prints the CPU time of its install steps.

With the counted-run restart (its top-level test in Verilator's coverage
build and in ch21z3, its unit cases and five more planted faults), the same
two-core run at commit 84603f9 passed in 39.0 minutes (2,341 s) and 4,573
CPU-s, with the other six cores idle: tests 2,340 s and 3,153 CPU-s, proofs
886 s and 887, planted faults 505 s and 402, lint 126 s and 123. It passed
317 of 317 test runs, 28 proofs and 86 model checks, killed 109 planted
faults with 8 proved equivalent and 2 waived, and gave 99.6 % of lines,
99.3 % of branches and 146 of 146 cover points.

Verilator's own library is compiled by the first build alone, because the
compiler cache serves the later ones. The largest unit builds are
``clm_regs``, ``clm_bloom`` and ``clm_fe`` (67, 46 and 41 CPU-s in the
profile). The
stimulus process of ``clm_bloom`` becomes one C++ coroutine of about
240,000 lines, because the functions and tasks it calls are inlined into
it. Verilator refused a ``no_inline`` setting for tasks. With loops of more
than four passes kept as loops in the unit testbenches, their 14 builds
took 289 s instead of 413 s and ``clm_bloom`` gave 4.8 MB of C++ instead of
19 MB, but ``spatial_directed`` then failed in Verilator at each of eight
seeds and ``rng_lane_ranging`` at seed 0, while with the loops unrolled
``spatial_directed`` passed at the same eight seeds and
``rng_lane_ranging`` at seed 0. The logs of ``regs_apb`` and ``stat_limits`` showed other random
choices at the same seed.

The failures were Verilator's own (tool notes in ``tools/``, Known faults).
When Verilator keeps a loop as a loop, only the last of the nonblocking
writes that a timed process makes there to parts of one packed variable
takes effect. The spatial testbench's stimulus loop therefore gave its
beat to the last of its five channels alone, and the staggered start of
the lane testbench set the ready bit of the last channel alone, whose
line then never finished. At the setting of 32 such a loop is unrolled,
and it would be hit there too with 33 passes or more. Verilator also draws
``$urandom`` once for each 32-bit word of a packed field that straddles
words when the index is a constant, so the lane testbench took other
calibration values once its loop over channels was unrolled. Both
testbenches now build the word in a variable and write it once, and take
the draw into a variable first. With that, ``spatial_directed`` and
``rng_lane_ranging`` gave the same logs at both settings at SEED 0 to 3,
apart from run times and memory. A search of the generated C++
(``make test KEEP=1`` keeps it) for a kept loop that sets one pending-write
slot in every pass flagged both testbenches as they were. Over the C++ of
every unit testbench in every build at 4, of the top-level testbench in
the default build at 4 and of every testbench in every build at 32, it
found no other loop. The search is not part of the flow, and nothing
looks for the split draws.

The unit testbenches could then be built at ``--unroll-count 4``. Their
14 builds took 141 CPU-s there against 211 CPU-s at 32 on a loaded
machine (``make test SIMS=verilator BUILDS=default`` with every unit test
at SEED 0 and ``VLT_SIZE`` set to each). 25 of the 28 unit tests gave the
same logs at both settings. ``regs_apb``, ``stat_unit`` and
``stat_limits`` passed at both but still drew other random values, so a
seed would not repeat its run across the two settings. Their cause was
not traced.

The simulator compiles the testbench again at the start of every run, and
none of its ways to keep or share that compile works with the random start
state that every test uses (the simulator notes in ``tools/`` give the
details). The DPI source is now compiled once in the build step, and each
run loads that library. Running several tests in one start of the simulator
would need a testbench that resets fully between tests, and each test would
lose the seed of its own start, so every test still runs in a start of its
own.

Two-core CI was a miss by estimate from the time blooming suppression was
added, and two attempts were made to bring it within the aim of 100
minutes. The first found no growth per run against the commit before
blooming suppression on the present machine. Old and new runs of the same
tests at the same seed and load cost the same within the load's noise, and
a profile of a Verilator coverage run put the blooming assertions and cover
points at under 2 % of it. Run on the present machine, the tests of release
1.2 alone would cost about 10,000 CPU-s of CI, against the 5,107 of its
record. That record, like the release 1.2 figure of 5,971 CPU-s for the
whole eight-core run, was taken before the present machine's tools were
installed, so most of the growth is probably the machine's speed and not
the tests. The machine difference was not proved, and the old commit's
whole CI was not run on the present machine to settle it.

The second attempt cut the simulator's start by about 0.2 CPU-s a run (the
DPI library is now compiled once per build), moved 28 runs out of CI and
gave the longest tests a CI form, about 1,600 CPU-s by estimate. The CI run
after it, at commit dff6223, took 14,585 CPU-s on eight idle cores (tests
11,685, against 12,628 in the run before on a loaded machine). By its CPU
that is about 122 minutes on two cores, the best figure then, and
two-core CI itself was not run. The third attempt, with the profile and the
selection above, ran it: 38.1 minutes. Each simulator run still spends about
2.5 CPU-s starting, about 900 CPU-s of CI. Profiles of single Verilator
runs of the coverage build put about a quarter of each run in the spatial
stage, whose flag path works out a window OR of every SPAD at every
position in every cycle with ``SP_MODE`` 0 as well, and another quarter in
the coincidence units' per-bit window loops. Both are costs of the
simulators more than of the hardware.

The earlier two-core figures were measured while the regression ran on the
machine's other six cores, which shares memory and cache with the run and
makes its CPU times longer than on an idle machine. The speed-ups of the
statistics testbench, the coverage build, the model's event reader and two
proofs saved about 600 CPU seconds where each was measured alone, but the
two-core run after them took as much CPU as the run before, so their effect
on CI is within the load's noise.

In the full regression of release 1.1, the Verilator build of the
statistics unit testbench, as it was before it was restructured, needed
about 6 GB for one compiler process in ch32. Beside about twenty other jobs
the machine ran out of memory and that process was killed, so ``stat_unit``
and ``stat_limits`` in ch32 in Verilator failed to build. The restructured
testbench gives a quarter of the code, and both runs then passed.

Unit tests
----------

========================= ==================== =====================================================
Test                      Unit                 What it shows
========================= ==================== =====================================================
fe_align                  clm_fe               Gate alignment for T0 of 0, 7, 8 and 1023 at every sub-phase, SPAD mask, blanking
coinc_straddle            clm_coinc            Windows that straddle a cycle boundary
coinc_dr1                 clm_coinc            One hit with a window wider than the holdoff is accepted once
coinc_wide                clm_coinc            Returns wider than the holdoff, no ghost accept
coinc_extremes            clm_coinc            N of 1 and of SPADS, every window and holdoff at its limits
coinc_sunlight            clm_coinc            Every SPAD in every bin: an accept in every cycle at holdoff 8
coinc_random              clm_coinc            Random hits at several densities, counters and their clear
coinc_confirm             clm_coinc            Random confirmation patterns against the model with the own-hit and confirmation terms
coinc_own_hit             clm_coinc            The worked example of the specification, a refused position that spends nothing, confirmed bins without a hit
spatial_directed          clm_spatial          Lone neighbour flags at bin 7 and in the last bin of the previous gate beside refused first bins, neighbours 32 bins late and early at every sub-phase, flags at and one bin past the reach, both ends of a gate, flash rows 33 cycles apart, unusable neighbours, the edge channels, SP_MODE 0
spatial_random            clm_spatial          Random settings, T0, masks, rows and hits in line and flash mode
clm_chist_accum           clm_chist            Read-modify-write over several shots, lazy clear, both banks, tap, readout port
clm_chist_full            clm_chist            255 coarse shots with an accept in every cycle
clm_peak_directed         clm_peak             Both greedy-selection review cases, edge bins, close returns, empty and single-count histograms
clm_peak_random           clm_peak             Random histograms against the model in one to three zones, decision time
fhist_counting            clm_fhist            Overlapping and clipped zones, guard sums, clear, read and release
fhist_release_collide     clm_fhist            A buffer released in the cycle in which the next flash row completes, which must then take the queue head
rng_lane_ranging          clm_rng              2,000 synthetic line-mode pixels and four flash lines of new pixels with a calibration each, whose accuracy is printed apart and held to 99 % once 200 flash pixels count, saturation, clipped zones, empty and invalid zones, zone rate
seq_schedule              clm_seq              Slot timing after reset, dither sequence, line count, credit hold, apply timing, apply, BUSY and DONE held while blooming suppression is busy after the last write of a run, counted runs of one to three lines restarted at each point of their last line
out_stream                clm_out              Lane results in scrambled order, beat order, TLAST, stability, credits, TUSER 0 with BL_MODE 0
out_final                 clm_out              As out_stream with final pixels handed over in pixel order at random delays, random marks and clear bits and BL_MODE changed between lines with beats queued
bloom_directed            clm_bloom            The chain of the specification's example in BL_MODE 1, 2 and 0 with both lanes in step and a pixel apart, range and intensity boundaries, the source threshold, signed ranges, the edge channels at radius 1 and 2, echo slots, an invalid echo, flash rows, and nothing marked with one channel
bloom_random              clm_bloom            Random settings, rows, echoes and lane timing in line and flash mode against the rule, a reset in mid-row, hand-over latency
regs_apb                  clm_regs             Every register, reset values, strobes, clamping at apply, PSLVERR, W1C, first access after reset, the usable-neighbour bits in every cycle, every BL_MODE, BL_RADIUS and BL_SHIFT value through an apply, BLOOM written in the apply cycle
mutant_seq_final          clm_seq              End of a counted run, added for a surviving mutant
stat_unit                 clm_stat             Periods, snapshots, alarms and their clear against the statistics model, and a flash line at the worst rate whose singles and accepts pass the 26 and 19 bits of a line-mode line count in every channel
stat_limits               clm_stat             A period of 65535 lines with every pixel dark and every echo saturated, alarm thresholds up to 65535, PERIODS through its wrap
========================= ==================== =====================================================

The spatial stage testbench chains five stages as the top level does, so
it has an edge channel on each side and three channels with two neighbours.
Its generator places every gate by the shot timing of the specification, at
``F + ((sub + T0) >> 3)`` for the channel's ``T0`` in the shot's row, and
computes each channel's raw flags and each position's confirmation from the
hits, the usable bits and the settings. The testbench checks the flags two
cycles after each beat and an all-zero flag output between beats, the
delayed beat and its confirmations in every cycle with ``SP_MODE`` above 0,
and the undelayed beat with all positions confirmed with ``SP_MODE`` 0.
Settings and usable bits change only with every stage empty. The detector's
testbench drives the confirmation of each beat from its generator, all ones
in the tests that predate spatial coincidence.

The all-zero flag output between beats is the idle form of the spatial flag
stream in the design description. The first epochs of ``spatial_directed``
raise lone flags on channels 1 and 3 only, at bin 7 in the first shot, in
the last bin of the gate in the second and near neither end in the third.
The first bins of every channel are then refused, so a confirmation there
would have come from the wrong beat of the neighbour or from its previous
gate.

``out_final`` stands in for clm_bloom with a small model. Each line takes a
random ``BL_MODE``, which changes only once every started line is written
and handed over, as the sequencer's apply waits for. Every pixel of a line
with ``BL_MODE`` above 0 is handed over in pixel order at a random delay
after its last result, between zero (the same cycle) and 40 cycles, with
random marks and a random clear bit. The sink checks that no beat shows
before its pixel was handed over, that beats leave in order, that
``o_tuser`` is the pixel's mark of that echo and that ``VALID`` is cleared
exactly when mark and clear are both set. Beats of a line with ``BL_MODE``
0 must carry ``o_tuser`` 0 whatever the mode when they leave. The run fails
if no beat was marked, cleared or made to wait.

In ``seq_schedule`` the testbench holds ``i_bloom_idle`` at 1 except in one
counted run of two lines, after whose line writes it stays 0 for 700
cycles. The model then expects the apply of an update requested meanwhile
only once it is 1 again, ``BUSY`` high in every cycle after one with
``i_bloom_idle`` at 0, and ``DONE`` only after that.

``seq_schedule`` also runs counted runs of one, two and three lines in line
mode, and of two lines in flash mode where the build has rows, with EN
written 0 and then 1 at a chosen cycle. The rise falls in an earlier line,
in the cycle of a line start, in the middle of the last line, in the first
and in the last cycle of the last shot's dither wait, in the cycle that shot
fires, and in the cycle after it, and one run has no rise at all. Each run
takes a seed that gives its last shot a delay of at least four cycles. The
model drops the self-clear for a rise up to the fire and keeps it for a rise
after it, and each case checks where its rise fell, its lines and its
self-clears. The assertions ``a_run_clear`` and ``a_run_count`` of
``clm_seq_sva``, bound into the sequencer in the unit and top-level tests,
keep a count of the lines started since the last EN rise, a start in the
rise cycle being the new run's first. ``o_enable_clr`` must pulse exactly in
the cycle after the last fine shot of a line fires with that count at
``LINE_COUNT`` and no rise in the fire cycle, and no line may start once the
count has reached ``LINE_COUNT`` unless EN rises in that cycle.

The blooming suppression testbench drives the unit's two lane inputs as
the ranging lanes do, lane 0 with the even channels and lane 1 with the odd
ones, each result at least 16 cycles after the lane's previous one. It holds
its own model of the marking rule, written in the testbench from the
interface specification. A row starts once the previous row's last pixel
has been handed over, at the earliest in the next cycle. The lanes run in
step, so that channels 2j and 2j+1 arrive in the same cycle, or a pixel
apart, so that 2j+1 and 2j+2 do, or apart with random gaps, or at the full
rate. With ``BL_MODE`` 0 the lanes run through a whole line apart and
nothing may be handed over. The testbench checks every hand-over against the
model (channel order, each pixel once, marks, clear, row and parity) and that
the pixel was final. It checks that ``o_idle`` is low from the cycle after a
row's first echo until its last hand-over, that it is high again within 32
cycles of a line's last hand-over, and that it stays high with ``BL_MODE``
0. Settings change only between lines with ``o_idle`` high, and the fields
the unit does not read are random. ``bloom_random`` also cuts one row short
with a reset, after which nothing may be handed over until the next row, and
it requires a flash row that starts in the cycle after the previous row's
last hand-over.

Random rows mix background echoes with clusters of a bright pixel and a
fainter halo, with chains of sources each just over ``2^BL_SHIFT`` fainter
than the one before, and with pairs placed on the boundary of one term while
the other term holds. These are a range difference of exactly
``256 * BL_TOL`` and one more, a fainter echo whose shifted intensity is one
below the source's or equal to it, a source at ``BL_SRC_MIN`` and one below,
both echoes in one pixel, and an invalid echo beside a source near range
zero. A boundary pair counts only where it decides the mark. Each run prints
how many marks, chains, marked pairs of both lanes in one cycle and boundary
pairs of each kind it had, and fails when a kind is missing. In a build of
one channel nothing can be marked, and the test requires exactly that.
``bloom_directed`` prints its hand-worked cases with the marks worked by hand
and those of the model, and fails where they differ. Because an invalid echo
has intensity 0, it can never be brighter than another echo, so a source
term that ignored ``VALID`` would change no mark and cannot be told apart.

The hand-over latency is counted from the later of two cycles: the one in
which the last echo that a pixel needs reaches the unit, and the one in
which the pixel before it is handed over. Pixels leave one a cycle, and with
one zone the two lanes can deliver two pixels a cycle, so a pixel whose
window is in can wait behind the pixels before it. The unit aims at about 6
cycles, and the testbench fails above 12. That bound is the testbench's and
not the specification's, chosen because the record bound of the
specification leaves at most that much room. With two zones or more the
lanes deliver at most one pixel a cycle, and the testbench also fails a
hand-over more than 12 cycles after the window's last echo alone. Both tests
print the largest latency of the run as ``MEASURE bloom_latency``, and the
largest from the window's last echo alone on the line before it.

Besides rows with every result 16 cycles apart, with extra gaps or with the
lanes in step, a fifth of the rows come as fast as the lane contract
allows: an invalid echo in the cycle after any result, a valid one 16 cycles
after the lane's last valid echo. ``bloom_random`` fails if no such row was
driven. Before those rows were added, no row of the unit testbench brought
two pixels a cycle, and the per-pixel bound from the window alone, which does
not hold with one zone, was not found here but by the top-level random tests
in zones1 (13 cycles after the window's last echo in ``bloom_random`` at
SEED 0 in zones1, 6 after the pixel's turn).

The per-pixel bound from the window alone was first stated in the unit's
assertion of a hand-over within 9 cycles of the last echo of the pixel's
window. In zones1 it failed in eight of 274 regression runs and in one CI
run, always for pixels of channels 11 to 15, with every record equal to the
model. The bound was the assertion's, proved with two zones only. It is now
stated from the later of the window's last echo and the hand-over of the
pixel before (``a_final_turn``), and from the window alone only with two
zones or more.

``regs_apb`` compares the usable-neighbour bits in every cycle from the
first clock edge that samples reset low. They must show the reset values
while reset is sampled and in the first cycle after it, and from then on
the usable rule applied to the active settings of the cycle before, so they
follow an apply in its second cycle.

With four SPADs a flash line of 510 shots a pixel with every SPAD firing
holds 50,135,040 singles a channel, below 2^26. There ``stat_unit`` follows
the line's legal beats with about 531,000 beats of full singles and no
accept, so that the line passes 2^26 while its accepts stay those of a legal
line. The unit has no bound on a line's beats, and its line counts are
``26 + ROW_BITS`` bits wide in every build.

The flash pixels of ``rng_lane_ranging`` each have a histogram of their
own. A first version of the flash count copied the last line's histograms
into every row and gave 496 of 512 in the default build, all 16 misses one
pixel repeated in four lines and four rows, which misses in line mode as
well.

Top-level tests
---------------

======================= ===============================================================
Test                    What it shows
======================= ===============================================================
top_line                A normal line with two returns, every record against the model
top_window_straddle     Coincidence windows across cycle boundaries through the whole block
top_t0_prev             A time-zero offset that moves events into the previous cycle
top_edge_bins           Returns at the first and the last coarse bin, fine zone clipped by the gate
top_close_returns       Cover-glass and wall returns closer than the minimum separation
top_sunlight            Full sunlight firing every sub-phase
top_mid_gate            A register write and a reset in mid-gate
top_reset_stream        A reset in mid-stream, no handshake during reset, access in the first cycle after it
top_reset_shot          A reset shortly after a shot, then an immediate enable: pulse spacing, no false echo
top_wide_return         A wide return gives no ghost echo
top_dark                A dark channel with a single noise count gives no valid echo
top_period_bytes        The shot period changed by two byte writes
top_counters            SINGLES and ACCEPTS against the model, and their clear
top_irq_status          IRQ_STATUS, IRQ_ENABLE, o_irq and STATUS, cycle by cycle
top_line_count          A counted run stops after its lines and clears EN
top_disable_mid_line    EN cleared in mid-line finishes the line
top_line_count_restart  EN written 0 and then 1 in a counted run starts a new run after the line,
                        and a 1 in the cycle of the last fire or the one after is lost
top_update_busy         An update written during a run is applied at the drained line boundary
top_clamp_apply         Out-of-range settings, SPATIAL's among them, are clamped at the apply
top_random              A whole random configuration, scene and sink per seed, with updates in mid-run
                        and a blooming halo in most lines (Blooming suppression through the block)
top_w1c_collide         IRQ_STATUS cleared in the cycle in which LINE, DONE, DMA and STAT
                        each recur: the bit stays set and o_irq stays high
top_write_in_apply      A staged write in the cycle of an apply at a line boundary: the
                        active copy keeps the clamped old value, staging takes the written
                        byte and the clamped value in the others
top_cnt_clr_accept      CNT_CLR inside a gate with accepts in every cycle of every channel
======================= ===============================================================

``top_line_count_restart`` writes ``CTRL.EN`` 0 and then 1 in counted runs
of one, two and three lines, with the 1 in an earlier line, in the last line
or while the run's last shot waits out its dither delay. The line must
complete and a new run of ``LINE_COUNT`` lines start at the next slot. With
one line a run, the 1 is also written in the access phase of F - 1, F and
F + 1, where F is the cycle of the last fire, and only the first may restart
the run. The test works out each slot and fire from the specification's
dither generator, with a seed that delays the last shot by 32 fine bins or
more where the 1 goes into the delay. CTRL is read every second cycle, and
EN must read 1 until the second cycle after the last fire of the last run
and 0 from then on, with no shot in the next two periods. The test reads
the ports alone, and it passed with ``CLM_TB_PORTS_ONLY`` defined on the RTL
of the default build. In ``make test`` at seed 0 it took 27 CPU-s in the
simulator in the default build, 40 CPU-s in ch21z3 and 27 CPU-s in
Verilator's default build, which is not the coverage build that CI runs it
in.

The latency tests also run with spatial coincidence on, under the names
below, and ``top_spatial_skew`` checks the neighbour timing that the delay
of 9 cycles has to cover. A neighbour's T0 may differ from the channel's by
up to 32 fine bins, so its gate beats run up to four cycles from the
channel's own, and the dither decides from shot to shot how the two gates
fall against the cycle boundaries.

======================= ===============================================================
Test                    What it shows
======================= ===============================================================
top_zone_latency_sp1    ``top_zone_latency`` with ``SP_MODE`` 1, ``SP_N`` 1 and every T0
                        within 32 fine bins of the others, so every neighbour is usable.
                        Then one line with ``SP_MODE`` 0 and the same line with
                        ``SP_MODE`` 1, on one T0, without dither and with the same hits in
                        every channel: each zone load and fine buffer and the last record
                        must come exactly 9 cycles later
top_zone_latency_sp2    The same with ``SP_MODE`` 2
top_record_latency_sp1  ``top_record_latency`` with ``SP_MODE`` 1, every T0 within 32 fine
                        bins and the returns at the same gate bins in every channel. At
                        least three quarters of the echoes must be valid, so that the
                        figure is that of a fully ranged line
top_record_latency_sp2  The same with ``SP_MODE`` 2
top_spatial_skew        Four lines (``SP_MODE`` 1 and 2, ``WINDOW`` 8 and 32, ``SP_WIN`` 8,
                        0 and drawn) with neighbour T0 steps of 0, 31, 32 and 33 fine bins
                        each way in one chain, a channel whose neighbours are both 32 bins
                        later and one whose neighbours are both 32 bins earlier. The seed
                        is chosen from the dither sequence so that the coarse and the fine
                        shots of each line take all eight sub-phases, and the test fails if
                        one is missing. Each channel has two-SPAD probes on the first and
                        the last gate bin and in between, the odd channels shifted against
                        the even ones to each side of the confirmation reach, and a return
                        that every channel sees. Records, zone sets, fine bins, taps and a
                        capture of every coarse histogram are compared with the model, and
                        at least 90 % of the probes must come out of the model confirmed or
                        rejected as the testbench built them
top_spatial_count_delay One line each with ``SP_MODE`` 0, 1 and 2 (``KC`` = ``KF`` = 1, no
                        dither, N 1, ``SP_N`` 1). Every channel fires one SPAD at every
                        eighth gate bin for 192 cycles of both shots, so it counts one
                        single and one accept a cycle. T0 is within 32 fine bins across
                        the row except on one channel (with three channels or more), which
                        is more than 32 away from all. A CNT_CLR aimed into the first shot's burst leaves the counts
                        of the hits counted after it, which give each channel's cycles from
                        a hit to its SINGLES and its ACCEPTS count. Both must be exactly 9
                        cycles longer with ``SP_MODE`` 1 and 2 than with 0
======================= ===============================================================

The ports do not show when a hit is counted with ``SP_MODE`` 0, so
``top_spatial_count_delay`` measures that delay and checks only the
difference. It would fail if either counter kept its ``SP_MODE`` 0 timing
with spatial coincidence on. A statistics period end cannot show the
difference, because a line counts in the period of its last record.

Blooming suppression through the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run blooming suppression under the conditions that move its
timing: the last record of a line, an apply while pixels still wait to
become final, a stalled sink, dense input and reset. Most of them use a
halo scene. A retroreflector on every third channel of a row saturates in
every fine shot, and the channels beside it see 0.5 photons a shot at the
same gate bin. At three coarse and five fine shots a faint echo is marked
with ``BL_SHIFT`` 1 whenever one to three fine shots detect it, which is
about two faint pixels in three. ``N`` is 1 so that the faint returns pass
the coincidence, and ``CH_CAL`` stays within one fine bin so that a faint
echo lies within ``BL_TOL`` (8) of its bright neighbour. Every beat is
compared with the model, ``o_tuser`` and ``VALID`` included. In builds of
eight channels or more a test whose lines carry no mark fails, and in the
narrower builds the marks are only counted, because a row of a few
channels can miss every faint echo.

============================ ==========================================================
Test                         What it shows
============================ ==========================================================
top_record_latency_bl        Two lines of ``top_record_latency_sp1``, run with
                             ``BL_MODE`` 0 and again on the same hits with
                             ``BL_MODE`` 1 and ``BL_RADIUS`` 2. Each figure is printed
                             (``record_latency_bl0`` and ``record_latency_bl1``) and
                             must be 640 cycles or less
top_bloom_apply_idle         An apply to ``BL_MODE`` 0 that also changes ``KF``,
                             written right after the last shot of a counted run of
                             two ``BL_MODE`` 2 lines with the sink stalled.
                             ``UPD_PENDING`` and ``BUSY`` read 1 until the apply,
                             which comes after the last gate and before the sink
                             takes a beat. Both lines then leave under ``BL_MODE`` 2,
                             and a line with the new settings follows. The last
                             channel of the second line has a bright return in every
                             zone, so that in ``ch1`` the line's last echo is valid
                             and its pixel becomes final only after the line has
                             been written
top_bloom_apply_disable      The same apply written after ``EN`` was cleared in the
                             second line of an endless run, with the sink ready in
                             half the cycles
top_bloom_stall_apply        Two lines each with ``BL_MODE`` 2, 0 and 1 in one run,
                             the sink stalled across the applies from 2 to 0 and from
                             0 to 1, so that two lines wait in the output FIFO at
                             each. The applies come without the sink, the next line
                             is held, and every beat leaves with the mark and
                             ``VALID`` of its own line
top_bloom_dense              ``top_dense`` with ``BL_MODE`` 2 and ``BL_SRC_MIN`` 0
top_bloom_flash_dense        ``top_flash_dense`` with ``BL_MODE`` 2 and ``BL_RADIUS`` 2
top_bloom_backpressure       ``top_backpressure`` with ``BL_MODE`` 1 or 2,
                             ``BL_RADIUS`` 2 and the halo scene
top_bloom_flash_backpressure ``top_flash_backpressure`` with ``BL_MODE`` 1 and
                             ``BL_RADIUS`` 2
top_bloom_mid_line           ``BLOOM`` and ``BLOOM_SRC`` written in a fine shot of a
                             ``BL_MODE`` 1 line. Reads show the written values, and
                             the line is marked with the active settings. Then a
                             reset in a fine gate of the third line with the second
                             waiting on a stalled sink. ``BLOOM`` is read
                             in the first cycle after reset (wait states, then the
                             reset value) while ``o_tvalid`` must be low with the
                             sink ready, and a line with blooming on follows
============================ ==========================================================

The random tests draw the blooming settings with every other setting,
outside their legal ranges as well so that the apply clamps them:
``BL_MODE`` 0 in one draw of eight and 1 to 3 otherwise, ``BL_RADIUS`` 0 to
3, ``BL_TOL`` 16 to 255 (0 to 16 in one draw of three) and ``BL_SRC_MIN``
0, 0x1FFFF, 0x8000 or at random. ``BL_SHIFT`` is 0 to 15 in one draw of
eight, and otherwise 1 up to the largest shift that marks a ghost of one
fine accept at the drawn ``KF`` (below). The raw draws are printed, and
``top_random`` also prints the clamped settings.

With blooming on, seven rows in eight of the scenes of ``top_random``,
``top_flash_random`` and ``top_spatial_random`` get a halo, and the other
rows a retroreflector as with blooming off (in two rows of three, 20 to 60
photons a shot on one channel, with stray light of about 0.2 to 4 photons a
shot on the channels beside it and less on up to two more each side). A
halo is a source of 200 to 400 photons a shot on a random channel, which
saturates at any ``N``, and a ghost on every channel within ``BL_RADIUS`` at
the source's range after ``CH_CAL`` and the walk correction. The ghosts
beside the source have fixed hits on every SPAD in every coarse shot and in
the first fine shot, so their zone is certain and their intensity is that of
one accept in ``KF`` shots. The ghosts two channels away get drawn stray
light that passes the coincidence in about two shots in five, so their marks
vary. Every pixel of a halo keeps fewer returns of its own than ``ZONES``,
none of them within ``MIN_SEP`` of the halo. In seven halos of eight the
source and the fixed ghosts are also dark (ambient of at most 1e-4 per SPAD and
fine bin, no hot SPAD, no afterpulse), because an accept in the holdoff before a ghost or in
the source's ambient groups would change their intensities.

The intensity rule sets what a halo can show. A source saturated in every
fine shot has an intensity of ``LN[KF] + LN2``, and a ghost of one accept
``LN[KF] - LN[KF - 1]``. The largest shift that marks it is 2 at ``KF`` 3
and 4, 3 at 5 and 6 and 4 at 7 and 8. At ``KF`` 2 the ghost is exactly half
as bright as the source, so its halo also puts a count in data bin 63 of the
ghost's zone in the second fine shot. That bin lies outside the peak search,
and its ambient of 1/16 of the count takes the ghost below half, so
``BL_SHIFT`` 1 marks it. At ``KF`` 1 a ghost's one accept saturates like the
source, and nothing can be marked. With spatial coincidence on, a source
beside fixed ghosts is confirmed only in the shots in which they fire, so it
does not saturate and its ghosts are mostly not marked.

Each run's closing line gives its marked beats and those with ``VALID``
cleared. A run without marks does not fail, because the draws above leave
some runs unmarked on purpose. The runs with marks at seeds 0 to 9 of
``make test TESTS=<test> BUILDS=<build> SIMS=sim SEED=<n>`` were:

==================== ======= ================ ===========================
Test                 Build   Runs with marks  Runs with ``VALID`` cleared
==================== ======= ================ ===========================
top_random           ch4     6 of 10          6 of 10
top_random           default 6 of 10          5 of 10
top_flash_random     ch4     10 of 10         10 of 10
top_flash_random     default 9 of 10          6 of 10
top_spatial_random   ch4     10 of 10         9 of 10
top_spatial_random   default 4 of 10          4 of 10
==================== ======= ================ ===========================

``top_flash_random`` has three to eight settings a run and up to four rows
a line, so nearly every run marks. ``top_spatial_random`` marks mostly in
its lines at ``SP_MODE`` 0, of which it has two to four a run. Most runs of
``top_random`` have one setting and one row, and a draw of ``KF`` 1,
``BL_MODE`` 0, a wide ``BL_SHIFT``, a row without a halo or a halo of drawn
pixels, each about one draw in eight, leaves such a run unmarked.
Before the present halo draw, ``top_random`` marked in 3 runs of 10 in
``ch4`` and in none in the default build.

Histogram readout
-----------------

The readout tests run at the top level through the ports. The testbench
memory (``clm_tb_axi_mem``) is an AXI4 write slave with a sparse byte store
that shares the block's reset. Its AWREADY and WREADY are drawn at random
with a set probability, its write response comes after a random latency (the
last one of a capture can be held to a chosen cycle), it can stall
completely, and it answers SLVERR or DECERR to the burst that
covers a chosen address. It checks every transfer rule of the specification
as the beats arrive, and it cuts each masked channel's region by the
specification's rule and expects exactly those bursts. Any other burst, and
any write outside the masked regions, fails the test.

The arm helper writes ``DMA_BASE``, ``DMA_MASK`` and ``DMA_CTRL.ARM`` and keeps
the cycle of the ARM access phase. The testbench records the fire cycle of
every line's last coarse shot, and the captured line is the first whose last
coarse shot fires after that cycle. Its expected image is the model's coarse
histogram of that line, bin ``j`` of channel ``c`` at byte ``768 c + j`` from
the base. The end of a capture is found by polling ``DMA_STATUS``. When a
capture ends on a write response, the testbench knows its last response and
checks that ``BUSY`` falls in the next cycle and that the ``DMA`` interrupt
bit reads 1 one cycle later, cycle by cycle on ``o_irq``. After an overrun
the end is only bounded, so the interrupt model leaves the ``DMA`` bit out
until a read shows ``DONE``.

==================== ================================================================================
Test                 What it shows
==================== ================================================================================
top_dma_capture      Several captures over one run with random bases, masks and memory speeds,
                     each image against the model. An ARM placed in the fire cycle of a last coarse
                     shot or one cycle either side, an ARM ignored while busy with new base and mask
                     written, an ARM in the cycle of the last write response (ignored), an ARM with
                     no channel, and the register fields.
top_dma_bandwidth    Every channel at KC = KF = 1 and P = 960 into a memory that is always ready.
                     The capture ends without overrun before the first bank is reclaimed.
                     A second capture does the same for every pixel of every row in flash mode,
                     at a settle time of 0 (in line mode in ``rows1``).
top_dma_overrun      A memory stalled until the captured banks are reclaimed, then a memory ready
                     in 0.05 % of cycles a channel, each sped up once the captured
                     banks are reclaimed. ERR, DMA_ADDR, no burst after the reclaim, the end time
                     and the interrupt, with every record and shot of the run against the model.
top_dma_error        SLVERR and DECERR on one burst each. No burst after the error, every issued
                     burst completed, ERR, DMA_ADDR and the interrupt, then a capture without error.
top_dma_4k           Bases just below a 4 KB boundary and just below 2^32, so that bursts are cut
                     and addresses wrap.
top_dma_reset        A reset in mid-burst, an ARM started in the first cycle after reset (no channel
                     after reset, so DONE in the second cycle after its access phase), then a capture.
top_dense            Also reads the coarse histograms of the dense line out through the readout.
top_dma_outstanding  Write responses held back 180 to 280 cycles, so that eight bursts wait for
                     theirs and no ninth is issued, with the image against the model. A capture of
                     one channel has only three or four bursts, and in ``ch1`` all of them must be
                     outstanding together.
top_dma_random       Three or four captures, each over a run of three or four lines with a scene and
                     settings of its own. The seed draws the mask (every channel, one, sparse, the
                     top channel, random), the base (on, just below or across a 4 KB boundary,
                     wrapping at 2^32, regions that end at 2^32, random), the memory (ready
                     probabilities of 10 to 100 %, responses after up to 300 cycles, a stall of up
                     to 6,000 cycles), an error response on one burst in a third of the captures,
                     where the ARM falls (before the run, at a random point of it, at the fire of a
                     last coarse shot or one cycle either side, during the last coarse gate), and
                     new DMA_BASE and DMA_MASK written during a third of the captures. Every draw
                     is printed.
top_dma_err_overrun  Every channel on one T0, so that all banks are reclaimed in one cycle. The
                     memory takes the first burst only and gives its error response one cycle
                     before the readout sees the reclaim (8 cycles after the gate opens), in that
                     cycle and one cycle after. The error decides ERR
                     and DMA_ADDR in the first two cases and OVERRUN in the third (in builds of
                     three or more channels, as the block may hold one or two whole channels).
                     ``top_dma_err_overrun_sp1`` and ``_sp2`` run it with ``SP_MODE`` 1 and 2,
                     where the readout sees the reclaim 17 cycles after the gate opens, so the
                     error response falls 16, 17 and 18 cycles after it.
top_dma_lost_many    Every channel on one T0 and a memory stalled from the ARM until the banks are
                     reclaimed, with every channel and then three or more channels masked. OVERRUN,
                     DMA_ADDR the base of a masked channel lost in that cycle, no burst after the
                     reclaim and the end time.
top_dma_arm_complete ARM in the cycle a masked channel's bank takes its last tap word, and one
                     cycle either side. The next line is captured in all three cases. The taps
                     are the verification access points, so the ARM can be placed to the cycle.
top_dma_reset_burst  A reset while a burst is on the bus, at a drawn burst, under random memory
                     timing. The readout registers and IRQ_STATUS read their reset values, and a
                     random capture follows.
==================== ================================================================================

The random test judges a capture from what the ports show. A channel
counts as possibly lost when the readout sees its bank reclaimed (8 cycles
after the gate opens) before the memory has taken its last beat, because
the block may hold part of a channel inside.
An error response taken no later than the first possible loss must decide
``ERR`` and ``DMA_ADDR``. After a possible loss, ``OVERRUN`` is accepted with
the overrun checks below, and so is the outcome the capture would have had
without the loss. A clean capture is compared byte by byte, and a stopped one
on every byte it did write. ``o_irq`` must rise two cycles after the end,
exactly when the end follows a write response and within the polling bounds
after an overrun.

Two readings of the specification are built into these checks. The pair
rule is checked as "a channel starts only when every lower masked channel
has started, except possibly its partner, and at most two channels have
bursts left to issue". A capture stopped by an overrun with no burst
outstanding must end within 8 cycles of the reclaim. The reclaim is the
cycle in which the gate opens. The rule that the lowest of several channels
lost in one cycle gives ``DMA_ADDR`` is checked only as "a masked channel
lost in that cycle", because the testbench cannot see which channels were
completely read. In builds with one or two channels
the stalled pass of ``top_dma_overrun`` also accepts a capture without
overrun, because the block may hold a whole channel.

The specification first ordered an error response against an overrun by
the cycle in which the reclaiming gate opens, while the readout sees the
reclaim 8 cycles later, when the accumulator takes the gate's first beat.
``top_dma_err_overrun`` found the difference (an error response 1 to 8
cycles after the gate opened still decided ``ERR``). The specification now
orders the two faults by the cycle in which the readout sees them, which is
also when the bank's words start to be overwritten, and the test aims its
error response at that cycle and one cycle either side.

A channel pointer of ``clm_dma`` past the last channel, a value it never
holds, reads the last channel, so the synthesis lint finds no read past the
end of an array in ``ch21z3`` either.

Statistics
----------

The statistics are checked at the top level against a second model
(``dv/model/clm_stat_model.py``). It takes the line model's results of each
line that has left the block (singles, accepts, and the VALID and SAT bits of
every record) and the writes to ``STAT_PERIOD``, ``CH_ALARM`` and the alarm
registers, in the order they happened, and gives the period counts, the
snapshots, ``PERIODS``, the alarm bits and the ``STAT`` events after each.
It also gives the ambient of every zone decision from the coarse histogram.
Like the line model, it serves a whole test from one process
(``clm_stat_model.py --serve``).
Both models are checked against cases worked out by hand in
``make model-test``, which ``make ci`` runs beside the tests.

The ports do not show the cycle in which a line is written into the output
FIFO, so the testbench reads the statistics registers only between lines: from
four cycles after a line's last beat until the next line's last gate ends, when
no line can be written. The directed tests read every statistics register
after every line. The ``STAT`` bit of the interrupt model and ``o_irq`` are
compared at those times only, and ``ST_AMBIENT`` is left out of a read that
comes within four cycles of the channel's zone decision. A write that meets a
line in the same cycle cannot be placed from the ports, and is left to the
unit's own testbench.

A write that meets no line can still fall inside a running line, as long as
the line before has settled and the running line's last gate has not ended.
The random test writes ``STAT_PERIOD``, ``CH_ALARM``, the alarm registers and
``IRQ_STATUS`` at such times, and checks the statistics registers there too.
A check in mid-run reads the global registers and then as many channels as
fit before the next line can be written, in random order. A crossing of an
alarm whose bit is still set sets ``STAT`` as any crossing does, and the
interrupt model expects it.

``CNT_CLR`` in mid-run is written only between two shots. The ports do not
show when a hit is counted, so the write waits until every hit of the shots
fired so far has been driven, the last one at least 40 cycles before, and
until the next fire is at least four cycles after the write's access phase.
The next fire is taken from the laser monitor. It is the next slot, or the
dithered fire of a slot that has already passed, which can come up to 31
cycles after its slot. A slot held for the row select can open in any cycle,
so the write also waits while a slot is held. ``SINGLES`` and ``ACCEPTS``
then hold the shots still to come, whose passed hits and accepts the
statistics model gives per shot from the line's events. The statistics
themselves must not change.

The wait for the next fire came from the full regression of release 1.3,
in which ``top_stat_random`` failed once in ch1. Its ``CNT_CLR`` between
two shots was written while a shot fired, because the quiet-time test then
read only the laser monitor's next slot, while a slot that has opened can
still fire up to 31 cycles later (interface specification, Laser timing and
the shot schedule). With the wait the test passed at that seed and at SEED
0 to 4 in ch1, default and ch4 in the simulator and 0 and 1 in Verilator in
default and ch1. The design was not at fault.

The scenes mix three kinds of channel. A return channel has a fixed coarse
peak and a weak return that only some fine shots detect, so its echo is valid
and seldom saturated, and its coarse shots have a hit in the first and in the
last gate cycle. A dark channel has no hits, or has its SPADs masked off. A
saturating channel sees one or two returns in every shot.

A drawn return can still saturate, and with ``KF`` = 1 every valid echo does,
so ``top_stat_random`` places one of each kind on purpose. In its first run
the forced channel is dark and saturating in turn, and in the first line of
the second run it is a weak channel. That is a return channel with no ambient
whose return is one hit in the first fine shot, and the run keeps ``KF`` at 2
or more. The bin then counts one accept against at least two live shots, so
the echo is valid and never saturated. The forced channel is never masked in
these two runs.

================ ==========================================================================
Test             What it shows
================ ==========================================================================
top_stat_periods Periods of two lines over a run of seven, a period that spans two runs, a
                 restart in mid-run, periods of one line and ``STAT_PERIOD`` 0, with every
                 snapshot register, ``PERIODS``, ``ST_AMBIENT`` and ``STAT`` after every line
top_stat_alarms  NORET and SAT thresholds crossed and not crossed, alarms held across period
                 ends, W1C clears with byte strobes and in mid-period, ``STAT`` through
                 ``IRQ_STATUS`` and ``o_irq`` while masked and enabled
top_stat_reset   A reset in mid-period and one while idle, each with a statistics register
                 read in the first cycle after it, and the statistics stopped after reset
                 until ``STAT_PERIOD`` is written
top_stat_random  Four to six runs of one to three lines with random periods (0, 1, short,
                 longer than the run, up to 65535), thresholds (0, 1, reachable,
                 unreachable, 65535), byte strobes, ``IRQ_ENABLE`` masks, sink modes,
                 masked channels and scenes, and ``STAT_PERIOD``, ``CH_ALARM``, alarm and
                 ``IRQ_STATUS`` writes, ``CNT_CLR`` and register checks at random points,
                 most of them inside a running line, every draw printed
================ ==========================================================================

Flash mode
----------

In flash mode the SPAD array model holds a scene for every pixel, so each
row has its own returns, ambient, masks, T0 and hot SPADs (single SPADs
that fire far more often than the rest). A flash line is drawn shot by shot
with the hits of the row that the shot serves, and the model is run once per
row on a line-mode event file of that row's own ``KC + KF`` shots, with
``cfg row`` set. The scoreboard then expects every record in pixel order
(row, channel, echo) with ``TLAST`` at the line's end, a zone load and a
fine buffer per pixel, each carrying its row (``zone_row``, ``tap_row`` and
the flash flag and row of ``fine_info``), and the tap words of one row
before that row's zone load and before any tap of the next row. The beat's
``ROW``, ``CHAN`` and ``ECHO`` are also checked against its place in the
stream, apart from the model.

At every laser fire the testbench reads ``o_row`` and drives that row's
hits. A shot fired on another row than its own fails the test, and the
array then drives a fresh draw of the row that ``o_row`` selects, as a real
array would. The row select is checked on every test, in both modes:

* ``o_row`` is 0 from the cycle after the first rising edge that samples
  ``i_rst_n`` low, and after reset.
* It changes only to its target, the row of the line's next shot or 0 after
  a line's last shot, and never while a gate of the last shot is open.
* It shows its target no later than the fourth cycle after the cycle in
  which the shot's last gate ends, as the interface specification bounds it
  (Row select). That cycle is ``(G + 6143) >> 3`` of Range gate, the latest
  over the channels of the shot's row.
* The laser monitor holds a shot's slot until ``o_row`` has shown the
  shot's row for ``ROW_SETTLE`` cycles, and then expects the slot in the
  first cycle after the hold with the timer reloaded there. A fire that
  comes before that, or with another row, fails.

A held slot at the start of a line is the one case the monitor cannot tell
in advance, because no port shows whether a line will start. It opens the
slot when the row has settled and, if no fire comes, counts the slot as
passed with the timer running on from its original cycle.

The testbench memory takes a flash capture's layout from the captured
line, once its last coarse shot has fired, and then expects one region per
masked pixel. The order of the regions is not specified, so it checks each
region's bursts in address order, and at most two regions with bursts left
at a time, as the two bank ports allow. After an overrun in flash mode
``DMA_ADDR`` must be the base of a masked channel's row 0 region.

A line with every SPAD firing in every sub-phase is too large for event
files at the shot counts of ``top_flash_stat``. For such a line the
testbench holds every SPAD input high from the line's first fire to its last
gate's end and writes the expected results itself, from the specification:
at holdoff 8 and ``BLANK`` 0 every gate cycle has one accept, so each coarse
bin holds ``KC`` and the only peak is bin 0. The test keeps ``CFAR_K`` high
enough that this peak stays under the threshold, which the testbench checks,
so every record is invalid. These results go to the statistics model as the
line's result files.

======================= =========================================================================
Test                    What it shows
======================= =========================================================================
top_flash_line          Two flash lines end to end, each pixel with its own T0, mask, CAL and
                        scene, every record, zone load and fine buffer against the model. The
                        registers first: ``BUILD.ROWS``, ``FLASH`` and its reset value,
                        ``PIX_ROW`` with a row at or above ``ROWS``, every row's pixels through
                        the channel block, an access after a ``PIX_ROW`` write in between, and
                        ``CH_ALARM`` ignoring ``PIX_ROW``
top_flash_dense         Every SPAD of every pixel in every sub-phase at N 1 and holdoff 8, both
                        histograms against the model (the fine one through the zone that
                        ``CFAR_K`` 0 makes valid in one and two zones), and every pixel's coarse
                        histogram read out in flash layout
top_flash_latency       Zone and record latency in flash mode at P = 960 and ``ROW_SETTLE`` 0.
                        Row 0's last coarse shot has dither 255 and T0 1023, row 1's T0 0, so row
                        1's taps come soon after row 0's gate and row 0's zone load must come
                        first. A second pass runs without dither
top_flash_latency_sp1   The same with ``SP_MODE`` 1 and ``SP_N`` 1, so that the single-SPAD
                        peaks of each row, which has one T0, confirm each other
top_flash_latency_sp2   The same with ``SP_MODE`` 2
top_flash_backpressure  Ready at 50 %, then a sink stalled across a switch from line to flash
                        mode and back with records queued: exactly two lines of the active mode
                        start while it is stalled, the apply waits for the FIFO to empty, every
                        record arrives once and in order, and line mode alone again holds after
                        two lines
top_flash_row           ``ROW_SETTLE`` 255, which holds every flash shot past its timer, then a
                        switch from flash to line mode onto T0 0 without dither and one from
                        line to flash mode, with the row select checks above
top_flash_dma           A flash capture of several channels, every row of each. An ARM in a
                        line-mode line with the switch to flash pending, one after a flash
                        line's last coarse shot with the switch to line mode pending (the next,
                        line-mode line is captured) and one in a flash line's coarse shots with
                        that switch pending, each checked for its layout. An overrun and an
                        error response in a region above row 0
top_flash_stat          A flash line with every SPAD firing (FM-2) at KC 1 and KF 3, every
                        snapshot with the counts of all rows, NORET of every pixel, the counters
                        and ``ST_AMBIENT`` against the statistics model
top_flash_mid_gate      Staged writes of COINC, FLASH and a pixel of another row inside a flash
                        gate, which leave the line unchanged, then a reset inside a gate with
                        ``o_row`` away from 0, an access in the first cycle after it, and the
                        flash registers at their reset values
top_flash_random        Three or four runs, each in one mode or switching mode in mid-run, with
                        random settings, ``ROW_SETTLE`` (0, 1 to 40 or 255), scenes with hot
                        SPADs, and sink timing, every draw printed. Two flash settings in three
                        keep their KC and KF and dim their scenes to the hit budget, the others
                        cut KC and KF first, and the last run keeps KC 2 and KF 2 or 3 if no
                        earlier flash line had both above 1. Every line's modelled KC and KF
                        are checked against the settings written. Blooming is drawn after KC and
                        KF, and most rows get a halo (Blooming suppression through the block)
top_flash_run_control   An endless flash run stopped by clearing ``EN`` in its second line, ``EN``
                        cleared and set again inside a flash line, an apply of new flash settings
                        between two flash lines, and a counted flash run that clears ``EN``
                        itself, every record against the model
top_flash_credit_hold   A sink stalled in flash mode until the third line is held before its
                        first shot, with BUSY set and no update pending, then room returned for
                        NUM_CH records (half a line with one row), which must leave the line
                        held. Released up to 24 cycles before a slot, the held line must take
                        the first slot more than two cycles after the first line's last beat.
                        Every record against the model, once and in order
top_flash_settle_line   A flash line at ROW_SETTLE 0 without dither, then a switch to line mode
                        at ROW_SETTLE 255 and T0 0. A dark flash line at P = 960 must hold the
                        first line-mode slot until ``o_row`` has shown row 0 for 255 cycles. A
                        lit one, with T0 1023 on the last pixel only, runs alone first to time
                        its last beat, and the switch aims the slot 8 cycles before row 0
                        settles. The shot's cycle and the held slots are checked against
                        ``o_row``. With one row no slot may be held
======================= =========================================================================

A line count of the old width wraps once a channel sees 683 shots with
every SPAD firing (2^26 singles with 16 SPADs, 2^19 accepts in any build).
The shortest flash line that passes it has KC 1 and KF 170, 684 shots a
channel with four rows and about 660,000 cycles, and the form the review
names, ``KC = KF = 255``, has 2,040 shots and about 2 million cycles.
Neither fits the CI time, so ``top_flash_stat`` runs them only with the
plusargs ``+wide`` and ``+full``, which the list does not give. The period
counts (NORET past 16 bits needs 16,384 flash lines with every pixel dark)
are left to the statistics unit test. In the ``rows1`` build every flash test runs its lines
in line mode, since ``MODE`` reads 0 there.

The long form of ``top_flash_stat``, at ``KC = KF = 255`` with every SPAD
firing, is listed in ``dv/tests_long.txt`` and runs outside CI with ``make
test TEST_LIST=dv/tests_long.txt``. It passed once in Verilator in the
default build (channel 0: 137,871,360 singles and 1,566,720 accepts in one
line, past 2^26 and 2^19, counts equal to the model, 1,550 s of CPU).

In 15 runs of ``top_flash_random`` (default at SEED 0 to 5 in Verilator and
0 to 2 in the simulator, ch1, ch32 and rows1 at SEED 0 in both), 23 of 48
flash lines had KC and KF above 1, 14 of them in the last run, which keeps
them above 1 if no earlier flash line had both, against none of 20 before.

When flash mode was added, line mode was checked to be unchanged by a
side-by-side run of the old and new channel slice (every output, every
cycle, random stimulus, three builds) and by the line-mode tests.

The dither pattern of the review's FM-3 case, 255 on one row and 0 on the
next, cannot be drawn: after a dither of 255 the LFSR's next low byte is 127
or 255. ``top_flash_latency`` takes 127, the nearest one can get, and its
second pass has no dither at all.

Spatial coincidence
-------------------

The spatial tests drive targets that light several neighbouring channels
at one range (one gate bin after each pixel's own T0) next to targets that
light one channel alone, and compare every record, zone set and histogram
with the model. The testbench works out from the specification which
neighbours of each pixel are usable and how many confirmations the pixel
needs, and checks the outcome that follows from that exactly. A pixel
without the confirmations it needs has no accept at all where nothing else
fires. For a lit pixel with enough lit neighbours, the testbench looks in
the drawn hits of each shot for a witness near the target: a bin *g* with a
hit of the pixel's own, ``N`` SPADs hit from ``g - W + 1`` to *g* and the
confirmations it needs from the neighbours' raw flags. The detector must
then accept in that shot at a bin from ``g - W - holdoff + 2`` to *g*, at
*g* itself or earlier, where an accept blocks *g* or has spent the hits that
*g* lacks. So the coarse bins around the witnesses of the coarse shots must
hold one accept per such shot, and the pixel's accept count one per shot
with a witness, in the model and, in line mode, in ``ACCEPTS`` as read from
the block. This holds whatever else the shot holds and cannot fail by
chance.

Whether a witness is drawn at all is chance. Each test works out from the
target's photons and spread, the masks, ``N``, ``SP_N`` and the dead time a
bound on the chance that a shot has none, from the sufficient case that the
pixel has ``N`` SPADs hit from ``G - 4`` to ``G + 3``, one of them from
``G - 1`` on, and each lit usable neighbour ``SP_N`` SPADs from ``G - 4`` to
``G - 1`` (each span starting later by the dead time less one). The
scene's lit pixels must show a witness in some shot only where the chance
that none does is below 1e-6, and the bound is printed either way. At the
seeds run (0 to 3 in the default build), the bound was 3e-7 or less in the
dark scene of ``top_spatial_line``, 8e-9 or less in ``top_spatial_edge`` and
``top_spatial_mask`` at ``SP_N`` 1 and 2, and 4e-7 or less in
``top_spatial_flash``. It was about 6e-6 and 3e-6 in those two tests at
``SP_N`` 3, 5e-5 to 0.09 in the faint scene and 5e-3 in the moderate scenes
of ``top_spatial_line``, whose dead time of four bins leaves short spans,
so there the check is printed and not made. The valid echoes of these
pixels are printed and not checked, because the records are compared bit
for bit with the model. Earlier versions of these tests checked the lit
pixels for a valid echo. ACCEPTS counts are read
from the block. To run the same hits with spatial coincidence off and then
on, the SPAD model can record every hit of a line and replay it for the
next line.

======================= =========================================================================
Test                    What it shows
======================= =========================================================================
top_spatial_line        Line mode with the row tiled by targets of one channel and of two to
                        five channels at their own ranges, T0 of neighbours within 32 bins.
                        Dark at SP_MODE 2 and SP_WIN 0: every pixel without the confirmations
                        it needs has ACCEPTS 0, every lit pixel with them an accept near each
                        witness. Faint
                        ambient at SP_MODE 1 and SP_WIN 8 with random N and SP_N. Moderate and
                        strong ambient, each scene's hits run with SP_MODE 0 and again with
                        spatial coincidence on: the single-channel targets lose accepts, and a
                        pixel without a usable neighbour (every pixel of ``ch1``) keeps exactly
                        its ACCEPTS and records
top_spatial_mask        T0 all 0 and a target over the whole row. A channel masked to one SPAD,
                        one with SP_N - 1 SPADs and one with SP_N SPADs, at SP_MODE 1 and 2 in
                        line and flash mode (masks on the last row) and at SP_N 2 and 3. The
                        neighbours of the two unusable channels need only their other
                        neighbour, and keep an accept near each witness. Needs 14 channels
                        or more
top_spatial_own_hit     The specification's example with exact hits (N 2, WINDOW 32, HOLDOFF 8,
                        SP_MODE 1, SP_WIN 0, SPADs at 1000 and 1002, the neighbour's flag from
                        1020): no accept, ACCEPTS 0 and the model's coarse bins empty, against
                        one accept a shot with SP_MODE 0. Then the ends of the reach at SP_WIN 8:
                        a flag from bin 1010 or one ending at 994 confirms bin 1002, a flag from
                        1011 or one ending at 993 does not
top_spatial_edge        Targets on the edge channels alone and on each edge with its one
                        neighbour, in both modes and without ambient, then a neighbour just past
                        the skew limit on one edge and just within it on the other. An edge
                        channel with a usable neighbour has no accept while that neighbour is
                        dark, and an accept near each witness once it is lit or unusable. In
                        mode 2 the lit pair's inner channel, whose other neighbour is dark,
                        has no accept
top_spatial_flash       Flash mode at SP_MODE 1 and 2, each row with its own T0 walk (with jumps
                        past the skew limit) and masks (some below SP_N), a target over three to
                        five pixels of each row. The last row has no ambient, and a pixel of it
                        lit alone at the first row's target range on the same channels, with
                        usable neighbours, has no accept near that range
top_spatial_random      Two or three runs of random settings and scenes with single- and
                        multi-channel targets, each run changing SP_MODE at an apply in mid-run
                        (0 to on, on to 0, then at random), in line and flash mode, with random
                        SP_N, SP_WIN, T0 walks and sink timing. The halos of the flash tests'
                        scenes are marked mostly in the lines at SP_MODE 0
======================= =========================================================================

CI runs every spatial test in the default build, ``top_spatial_line``,
``top_spatial_edge`` and ``top_spatial_random`` in ``ch1``, where no pixel
has a neighbour, and ``top_spatial_flash`` and ``top_spatial_random`` in
``rows1``. ``top_spatial_mask`` needs 14 channels and ``top_spatial_own_hit``
a neighbour, so neither is listed for ``ch1``, and the first not for ``ch4``.

``top_clamp_apply`` also writes SPATIAL out of range: SP_N 0 with every
undefined bit set, then every bit set, then SP_MODE 3, SP_N ``SPADS + 1``
and SP_WIN 9. The undefined bits read zero before the apply and the fields
read clamped after it.

``SP_DELAY`` (9) is exactly enough for a usable neighbour whose gate runs
four cycles after ours. An assertion in ``clm_spatial`` fails when a usable
neighbour's flags miss the lookup, and it fired in a copy whose skew was
made five cycles.

Blooming suppression
--------------------

The model applies the rule of blooming suppression to the echoes of each
row as ranged, with the line's active ``BL_MODE``, ``BL_RADIUS``,
``BL_SHIFT``, ``BL_TOL`` and ``BL_SRC_MIN``, and writes every beat twice:
once as ranged, which the statistics model counts, and once as it leaves,
with VALID cleared where ``BL_MODE`` 2 marks it and the ``o_tuser`` bit. The
stream sink compares both with every beat it takes, checks that
``o_tuser`` holds with ``o_tdata`` while the beat waits, and fails any beat
of a line ranged with ``BL_MODE`` 0 whose ``o_tuser`` is not 0, so every
existing test checks that as well. The testbench stages ``BLOOM`` and
``BLOOM_SRC`` with the other settings and checks their read-back after each
apply.

The SPAD array model has a retroreflector: a return of 300 photons on one
pixel, which saturates it, and stray light at the same range on the pixels
one and two channels away in the same row, at 0.7 and 0.5 photons a shot.
With ``N`` 1, ``KC`` 8 and ``KF`` 16 such a ghost is valid and more than
twice as faint as its source in nearly every draw. Each test checks that
the model's marks are the ones the scene is meant to give, so a draw that
misses the case fails the test instead of passing it unseen. Where an
intensity must stand in an exact relation, the pixels have fixed hits on
chosen fine shots. ``dv/model/bloom_cases.py`` searches such patterns with
the model and writes them to ``dv/tests/cases/bloom_cases.txt``, and
``make model-test`` checks every pixel of that file against the model.

======================= =========================================================================
Test                    What it shows
======================= =========================================================================
top_bloom_retro         Retroreflectors on both edge channels and mid-row in line mode, at
                        BL_MODE 1 and 2 and BL_RADIUS 1 and 2. Every ghost within the radius is
                        marked, the retroreflector is not
top_bloom_flash         Flash mode at BL_MODE 1 with BL_RADIUS 1 and at BL_MODE 2 with
                        BL_RADIUS 2. A retroreflector on one row and faint real targets at the
                        same range on the same channels of the other rows, which stay unmarked
top_bloom_neighbours    Two retroreflectors side by side, neither marked, with their ghosts
                        marked. Then a retroreflector next to a real target of 60 % of its
                        photons at the same range, which is not marked
top_bloom_single        One retroreflector with nothing lit around it, at BL_MODE 2, BL_RADIUS 2,
                        BL_SHIFT 1, BL_TOL 255 and BL_SRC_MIN 0. Nothing is marked, and in
                        ``ch1`` every record leaves as ranged
top_bloom_tolerance     A saturated source between two ghosts whose CH_CAL puts one exactly
                        BL_TOL from the source's range (marked) and the other one range fraction
                        further (not marked), on either side, at BL_TOL 0, 4 and 100. A first
                        model run of the same hits with CH_CAL 0 gives the uncalibrated ranges
top_bloom_ratio         Generated cases at BL_SHIFT 1 and 2: a source at BL_SRC_MIN exactly, a
                        pixel exactly 2^BL_SHIFT times fainter (not marked) and one a count
                        fainter still (marked)
top_bloom_chain         The chain of the specification from a generated case: channels 8 to 11
                        (0 to 3 below 12 channels), 8 saturated, 9 and 10 sources and 11 not,
                        BL_RADIUS 1 and BL_SHIFT 1, in BL_MODE 1 and 2, with the sink ready in
                        40 % of cycles. The model must mark exactly 9, 10 and 11
top_bloom_lanes         Bright and faint pixels in turn along the row, so that every pair of
                        neighbours holds a source and its ghost. The test watches ``res_valid``
                        of both lanes and fails unless the lanes deliver neighbouring pixels,
                        one a source of the other, in the same cycle, and unless one lane
                        delivers alone in some cycle. Passes move the channels' readiness
                        with T0 until both are seen
======================= =========================================================================

Every record is compared with the model, so the tests check the marks and
VALID of every beat, not only the pixels named above.

``top_clamp_apply`` also writes BLOOM and BLOOM_SRC out of range: every
undefined bit set with BL_RADIUS and BL_SHIFT 0, then every bit set
(BL_MODE 3, BL_RADIUS 3, BL_SHIFT 15), then BL_SHIFT 9. The undefined bits
read zero before the apply, the fields read clamped after it, and the line
that follows is ranged and marked with the clamped values.

The scenes of ``top_bloom_retro_r1``, ``top_bloom_retro_r2`` and
``top_bloom_neighbours`` first drew the ghosts' stray photons at random,
and at some seeds a ghost got no echo in the source's zone. The model then
marked nothing there, and the test's own check that every ghost is marked
failed (``top_bloom_retro_r1`` in ch4, and in the regression
``top_bloom_retro_r2`` in ch32 in both simulators and in rows1 in
Verilator). No beat of the design differed from the model in those runs.
The ghosts now get fixed hits, one in every coarse shot and one in 8 or 6
of the 16 fine shots at the source's range, so every ghost gets a zone
there. ``top_bloom_retro_r1`` passed in ch4 at seeds 0 to 19,
``top_bloom_retro_r2`` and ``top_bloom_neighbours`` in ch4 at seeds 0 to 4,
the three tests in ch32 and ch21z3 and the two retroreflector tests in ch1
at seed 0, all in the simulator. Drawn stray light on ghosts is now left to
the random tests and the halo scene of the flow tests.

Targets
-------

================================================= ======================= ==========
Target                                            Test                    Builds
================================================= ======================= ==========
Zone decision within 160 cycles of the gate end   top_zone_latency        all
Last record within 640 cycles of the gate end     top_record_latency      all
No record lost at 50 % ready, laser held instead  top_backpressure        all
Both histograms exact with every channel          top_dense               all
accepting in every cycle
Capture of 32 channels at KC = KF = 1 and         top_dma_bandwidth       ch32
P = 960 ends before any bank is reclaimed
Capture of every pixel at 32 channels in flash    top_dma_bandwidth       ch32
mode at KC = KF = 1 and P = 960 ends before any
of its banks is reclaimed
99 % of ranges within 1/16 fine bin of the double rng_lane_ranging        all
model, every result bit-exact
Zone decision of each pixel within 160 cycles of  top_flash_latency       all
its row's gate end, in flash mode
Last record within 640 cycles of the last fine    top_flash_latency       all
gate end, in flash mode
No record lost at 50 % ready and across mode      top_flash_backpressure  all
changes, laser held after two lines of the mode
Zone decision within 160 cycles of the gate end   top_zone_latency_sp1,   default
with ``SP_MODE`` 1 and 2, and 9 cycles later than _sp2
with ``SP_MODE`` 0
Last record within 640 cycles of the gate end     top_record_latency_sp1  default,
with ``SP_MODE`` 1                                                        ch21z3
Last record within 640 cycles of the gate end     top_record_latency_sp2  default
with ``SP_MODE`` 2
Zone decision and last record in flash mode       top_flash_latency_sp1,  default
within their bounds with ``SP_MODE`` 1 and 2      _sp2
Readout sees a reclaim 8 cycles after the gate    top_dma_err_overrun,    default
opens, or 17 with ``SP_MODE`` above 0             _sp1, _sp2
================================================= ======================= ==========

In ``ch21z3`` the last record left 528 cycles after the last fine gate with
``SP_MODE`` 0 and 568 cycles with ``SP_MODE`` 1, against the bound of 640
(``make test TESTS='top_record_latency top_record_latency_sp1'
BUILDS=ch21z3 SIMS=sim``, seed 0). With ``SP_MODE`` 0 the four latency and
readout tests of the default build gave the same log, line for line, as
before the spatial stage was added. With ``BL_MODE`` 0 ``top_zone_latency``,
``top_record_latency``, ``top_flash_latency`` and ``top_dma_err_overrun``
gave the same logs in the default and ch1 builds, in both simulators, as
before blooming suppression was added, every figure and cycle count
included. Only the testbench line that Verilator names at ``$finish``
moved.

The build of the largest ``NUM_CH * ZONES`` with three zones was first
ch24z3, 24 channels and three zones. It gave 620 cycles with spatial
coincidence alone, and blooming suppression would have taken it to about
633, so the specification's limit is now 64 channel zones and the build is
ch21z3.

Proofs
------

Each proof is a SymbiYosys job in ``dv/formal``, and ``make formal`` fails
any job that does not end in PASS within 3,600 s. The proof tool takes only
immediate assertions and clocked assertions of one expression, so the units
are read with their own assertions ignored and the harness holds the
properties. The detector, packer, accumulator, fine-histogram and zone-finder
properties are written again as concurrent assertions in bind modules under
``dv/sva``. Their file lists are part of those units' testbenches and of the
top-level testbench, so every simulation of them checks every event, beat, bin
and decision, in the simulator and in Verilator. The lemmas that only an
induction needs, such as the detector's stage registers against the model, are
not repeated in the binds. The packer's bind compares the payload of every
slot, where the proof follows one tracked slot, and it also checks that no
beat leaves before its result has been written or before its pixel is
final, and that ``VALID`` and ``o_tuser`` follow the marks handed over. The readout properties are
bound into the readout's unit testbench only. There they check every channel
of every build and both read streams, with the same tracker of accepted bursts
as the proof (``dv/sva/clm_dma_track.sv``). In the same way the detector's
bind and proof take their model from ``dv/sva/clm_coinc_model.sv``, and the
packer's bind and proofs take the slot of the next beat from
``dv/sva/clm_out_order_model.sv``, so each model is written once.

The limit was 600 s at first. On a machine loaded to about 35 jobs on
eight cores the zone-bound proofs of ZONES 1 and 3 each ran past 600 s once
and passed when run again, in 89 s and 379 s, and ZONES 2 took 575 s, the
fine-histogram proof 491 s and the readout proof 554 s. ``make formal``
therefore stops a proof only after 3,600 s now, because in CI the proofs
share the cores with the tests. A proof that runs past that limit still
fails. On a machine loaded to about 40 jobs on eight cores the zone-bound
proof of ZONES 3, with passes 41 cycles apart, took 1,846 s (224 s of CPU)
and the flash-mode fine-histogram proof 1,656 s (289 s of CPU), so both
would have failed the earlier limit of 1,800 s there.

The detector, spatial-stage and confirmation proofs take their settings and
the shape of the gate stream from one module, ``dv/formal/common/clm_gate_env.sv``.
It holds reset in the first step, keeps every setting constant after it and
inside its legal range, and lets beats come only as whole gates, with gaps
between gates only.

The confirmation proof drives our gate from a count since the shot, beat *j*
in cycle 4 + *j*, and each usable neighbour's flags of its beat *k* in cycle
*s* + 2 + *k*, with *s* from 0 to 8 chosen at each shot. Its model keeps the
flags that each side sent in the last 12 cycles, the oldest that a lookup
reads, and builds bins ``8j - 8`` to ``8j + 15`` from the gate cycle that each
flag was sent with. Our beat 0 leaves in step 15, so the bounded check to depth
17 covers beats 0 and 1 of the first gate, at every skew, reach, mode, row and
usable pattern. Beat 767 and the gate end are not reached, nor is a second
shot whose history slots still hold flags of the first (known issues in the
README).

Step 15 checks the first beat, and each later step took several times as
long as the one before (step 16 took 66 s with the SMT solver, and ABC's
bounded check needed 88 s for it). A k-induction of the same harness to
depth 14 passed its base case in 5 s, and its step was still undecided
after 10 minutes. With lemmas on the stage's delay line and neighbour
histories, at depth 4, the delay-line and stream lemmas proved alone in 1 s
and 45 s, but the history lemma alone was still undecided after 75 s, and
the three together after 150 s with yices and 100 s with bitwuzla. With the
lemmas a bounded check from reset took over 2 minutes for step 6, so they
were dropped.

The accumulator, fine-histogram and zone-finder proofs also cover flash mode:
the row regions of a bank, the fine buffer of each row and its hand-over, and
the zone bound of each row. The pixel order of the records, the row select
and the flash readout are checked in simulation only. Each proof runs in a build with
the rows of the next table, and either assumes line mode at its inputs or
leaves a row input free where the property does not depend on it. A proof
that assumes line mode needs a lemma that the unit's own row registers hold
row 0, because the induction may start from any state of them.

================================ ===== ===============================================================
Proof                            ROWS  Mode and rows
================================ ===== ===============================================================
clm_coinc, clm_spatial            4     no row at the unit's ports, usable bits of every row free
clm_spatial_confirm              2     row of each shot free, usable bits of each row free
clm_out_stream, clm_out_order    4     line mode assumed, every result of row 0, final pixels in pixel
                                       order, BL_MODE changed only at a reset or after a cycle with no
                                       line open or starting and no pixel waiting to be handed over,
                                       other settings free
clm_fe_gate, clm_tap_timing      4     row of each shot free, T0 and mask from the pixel of that row
clm_chist_incr                   4     line mode assumed, every shot of row 0, tracked word in row 0's
                                       region
clm_chist_flash                  4     shots in the sequencer's row order, flash or line mode chosen at
                                       each line start, tracked word in any row's region
clm_fhist_incr                   4     line mode assumed, row of each event and zone load free, bins
                                       checked against row 0's zone set
clm_fhist_flash, _handover       4     flash mode assumed, row of each event and zone load free
clm_peak_bound_zones1 to 3       4     row of each pass free, passes at least 41 cycles apart
clm_dma_proof, _reach, _end      1     one channel of one row, so every capture is a line-mode one
clm_bloom_* (ten jobs)           2     rows as the lanes deliver them, parity and row of each row free
================================ ===== ===============================================================

========================== ================================================================== =================
Proof                      Property                                                           Kind, depth
========================== ================================================================== =================
clm_coinc                  Events equal a one-position-per-step model, 4 SPADs, window up to  k-induction, 4
                           8, any N and holdoff, across cycle boundaries
clm_spatial                Raw flags of each beat two cycles after it, beats passed through   k-induction, 9
                           with every position confirmed with SP_MODE 0 and SP_DELAY cycles
                           later above 0, 4 SPADs, window up to 8
clm_spatial_confirm        Confirmation of each position by the rule of Spatial coincidence,  bounded, 17
                           each usable neighbour's gate 0 to 4 cycles early or late at each
                           shot, any flags, a neighbour that is not usable sending anything,
                           2 SPADs. Depth 17 reaches the first two beats of a gate
clm_out_stream             Stream held stable while not ready, TUSER included, closed after a  unbounded (PDR)
                           port reset, 2 channels, final pixels handed over with free marks
                           no earlier than their last result, BL_MODE changed between lines
clm_out_order              Beats in channel and echo order with row 0, TLAST on the last      k-induction, 2
                           beat, payload of one tracked slot, which leaves only once final,
                           with VALID cleared for mark and clear and TUSER equal to its mark,
                           for any number of lines and buffer wraps, BL_MODE changed between
                           lines, 2 channels
clm_fe_gate                Beat j of a gate leaves the front end in cycle n0 + 3 + j, for j   k-induction, 4
                           from 0 to 767, with its index, flags and phase, and carries input
                           fine bins 8 n0 + 8j + shift onward of the SPADs that the mask of
                           the shot's pixel enables, at or above BLANK. Nothing else leaves
                           the front end, and the idle flag is low exactly while a shot
                           waits or its gate runs
clm_tap_timing             Front end, detector and accumulator of one channel together. Tap   k-induction, 4
                           word w of a last coarse shot comes in cycle n0 + 16 + 8w, for w
                           from 0 to 95, and no other tap comes, for any hits, settings and
                           shot phases
clm_chist_incr             Every bank write, tap word and readout of a readable bank carries  k-induction, 12
                           in each bin the accepts since the bank's lazy clear, across bank
                           swaps, and each tap word comes three cycles after the last beat
                           of its word
clm_chist_flash            As clm_chist_incr for every row region, in flash and line mode:    k-induction, 12
                           each bin holds the accepts of its own row since that row's lazy
                           clear, the tracked word is written three cycles after the last
                           beat of that word of its own row and at no other time, and each
                           tap word carries its row
clm_fhist_incr             Every bin read through either lane port holds the fine accepts     k-induction, 3
                           that the loaded zone set places in it since the clear, across
                           buffer swaps, with every input free
clm_fhist_flash            Every bin of each row's buffer, and every read of it through       k-induction, 3,
                           either lane port, holds the accepts of that row that the row's     each job
                           loaded zone set places in it since the row's clear. In its
                           second job (``clm_fhist_handover``), a row's buffer is handed
                           to the lanes only after the last beat of the row's last fine
                           gate, and once before its release, and every completed buffer
                           is waiting or presented until its release
clm_peak_bound             The zone set of a pass loads within 151 cycles of tap word 95,     unbounded (PDR),
                           before word 0 of the next pass and at no other time, with the      one job per ZONES
                           row of its own pass, for any tap data, rows and settings, ZONES
                           1, 2 and 3
clm_dma_proof              Readout, 1 channel, abstract bank ports (any grant, data a fixed    k-induction, 4
                           function of channel and word, lost when readable falls), an
                           abstract AXI slave (any ready, any response after the last
                           beat) and a beat buffer that keeps one tracked slot. Every W
                           beat lies in a masked region, the tracked beat holds its two
                           words, the tracked word is written at most once a capture,
                           WLAST ends each burst at AWLEN and no beat precedes its AW. At
                           every capture end every accepted burst has sent all its beats
                           and has its response, and a capture that ends OK has written
                           the tracked word. Reset only in the first cycle, the port
                           reset with it.
clm_dma_reach              The readout proof reaches a write of the tracked word and a W      cover, 24
                           burst of more than one beat
clm_dma_end                One capture with nothing stalled reaches its OK end with the        cover, 122
                           tracked word written
clm_bloom_handover         Every pixel of a row is handed over once, in channel order, with   unbounded (PDR),
                           its row, parity and clear bit, no earlier than the cycle after     one job per
                           the last echo of its window arrives and at most 9 cycles after     BL_RADIUS
                           it, in the cycle after its turn has come with its window final,
                           and nothing is handed over with BL_MODE 0, 4 channels, 2 zones
clm_bloom_handover_z1      As clm_bloom_handover with 1 zone, but with the bound counted      unbounded (PDR),
                           from the later of the last echo of the window and the hand-over    one job per
                           of the pixel before, and 6 cycles                                  BL_RADIUS
clm_bloom_marks            The mark of a tracked echo at its pixel's hand-over follows the    bounded, 13
                           rule of Blooming suppression over every echo of its window. The
                           compare stage holds the row's echoes, and its pair results
                           follow the rule on them, 4 channels, 2 zones, any radius. Depth
                           13 reaches a marked echo of the second row
clm_bloom_marks_ch2        As clm_bloom_marks with 2 channels                                 bounded, 15
clm_bloom_marks_induct     The checks of clm_bloom_marks with the lemmas that make them       k-induction, 3
                           inductive, 4 channels, 2 zones, any radius
clm_bloom_marks_induct_ch2 As clm_bloom_marks_induct with 2 channels                          k-induction, 3
clm_bloom_reach            The marks checks reach the last pixel of the first row, a marked   cover, 13
                           echo, the second row's compare and a marked echo of the second     and 15
                           row, 4 channels (``_ch2``: 2 channels)
========================== ================================================================== =================

The accumulator proof tracks one bank, one word and one bin, each free but
constant, so it covers every bin. Each row region of its banks is a RAM
model that keeps only the word at its own tracked address and returns a free
value for any other read (``dv/formal/common``). Gates follow the line order of the sequencer, with
any number of coarse and fine shots and any gap between gates. A gate starts
at word 0 and ends after word 95, but the words between may come in any order
as long as no word follows itself. The real order is one of these, and the
freedom keeps every state within a few cycles of reset, which the induction
needs, because the gate length is fixed at 768 cycles in the package and
cannot be shortened for a proof. A bin is checked from the first coarse shot
that passes it after reset, and a readout is checked when its bank reads as
readable. The probe picks one region of each bank, free but constant, and
gives the proof that region's port and tracked word with the row above the
word address ({row, word}), as a bank address. A read of another region's
tracked word returns what was last written there, as the RAM does. The proof
assumes the tracked word in row 0's region, the only one that a line-mode
shot uses. One lemma states that every valid stage of the accumulator's
pipeline (``event_r``, ``sum_*``, ``wr_*``) holds a row 0 line-mode word.

The flash-mode accumulator proof (``clm_chist_flash``) drives shots in the
sequencer's order. In a flash line rows 0 to 3 take one shot each per round,
first and last mark each row's first and last round, and every line picks
flash or line mode at its start. The tracked word may lie in any row's
region. Instead of the row 0 lemma, the harness keeps its own copies of the
accumulator's stage registers and asserts that they equal the unit's. The
tracked word must be written exactly three cycles after the last beat of
that word of its own row, so a write from another row's beat, or a second
write, fails the proof. A readout is checked whenever its bank reads as
readable, except in the one cycle after row 0's first coarse beat of the
bank's next line. In that cycle the bank still reads as readable and
returns the last line's count, while the shadow count has already started
the new line.

The accumulator's line-mode and flash-mode harnesses stay separate, because
the line-mode proof checks the line-end total and readouts without the
flash proof's exception, which a shared harness with flash off would drop.

The readout proof tracks one word of one channel, free but constant, so it
covers every word. Its beat buffer is a model that keeps only the slot of the
tracked beat and returns a free value for any other read. Only W data depends
on those reads, so the model allows every trace of the real buffer, and only
the tracked beat's data is compared, which covers every beat. From each arm
the harness counts the words granted by the bank, the beats assembled,
buffered, read back and sent, and the bursts cut, loaded into AW, accepted,
taken by the W reader, closed by WLAST and answered. The induction rests on
invariants that tie the readout's registers to these counts, stage by stage.
Every queue entry (burst descriptors, accepted bursts, the W queue and the
slave's own list of bursts) holds the burst or beat that the counts give, the
buffer credit equals the room left, the tracked slot holds the tracked beat
while it is buffered, and the readout is empty between captures. A probe
module brings out the registers that the invariants name, by hierarchical
names into the read, burst and response stages of the readout. With these
invariants the step holds at depth 4 (2 is the least that passes), so the
checks at the end of a capture hold for captures of any length. Only the one-
channel build of one row is proved, in which one of the two read streams
works, and the invariants state that the other stays idle and that the row
and mode registers hold row 0 of a line-mode capture. The interleaving of two streams
and the order of several channels are checked in simulation only.

The end of a capture lies more than 100 cycles from reset, beyond what a
cover search reaches with a free environment. To show that the checks at the
end are not vacuous, ``clm_dma_end`` drives one capture at fixed cycles, with
a base that puts a 4 KB boundary 8 beats into the region and with grants,
readies and responses that never wait or fail. The capture ends OK at step
121 with the tracked word written. This search leaves the invariants out and
starts one step before the end, because each step costs about a minute. The
cover now runs with the yices solver.

The fine-histogram proof abstracts nothing. It tracks one parity, zone and
bin, and also asserts that the unit's zone register of row 0 and tracked bin
equal the harness's, which the induction needs. In line mode buffer p counts
the lines of parity p, and a completed buffer waits in the unit's queue while
another is presented. A further lemma states that the presented buffer and
every queued one are those of their parities and hold line-mode results. Its shadow count stays valid through a
reset, because the unit's bins have no reset and a reset only drops the
increments in flight. The bind follows the same rule: it forgets its shadow
counts only up to the first reset of the simulation and keeps checking every
bin through later resets.

The flash-mode proofs of the fine histogram assume flash mode at every event
and track one row, zone and bin. The harness marks a row's buffer as held
from the last beat of its last fine gate until a lane releases it, and it
assumes that no fine beat of a row comes while that row's buffer is held.
In simulation the unit asserts only the weaker rule that a held buffer is
neither completed nor cleared (``a_ready_released``,
``a_clear_released``). Lemmas
state that every held buffer is completing, waiting in the queue or
presented, and that the presented and the queued buffers are those of their
rows. The hand-over (``clm_fhist_handover``) and the bins
(``clm_fhist_flash``) are two jobs of the line-mode proof's harness, with
the flash checks switched on per job. With both sets of
checks in one job the induction had not finished after 16 minutes on a
loaded machine, when it was stopped. Alone, the hand-over took 81 s and the
bins 1,656 s on the same machine. No proof covers a change of mode while
buffers are held.

The zone-finder proof feeds tap passes of 96 words, one every eight cycles,
with free data and settings, and resets at any time. No part of the data path
reaches the property, so the proof engine drops it and proves the control path
whole. A pass of any row may start after reset, after the previous decision,
or 41 cycles after the previous tap word 95, whether the decision has come or
not. That is the least spacing of two rows in a flash line. Word w of a
shot is tapped in cycle *n0* + 16 + 8w (tap-timing proof, below). Row r's
*n0* lies at most 159 cycles after its slot (dither 255 and ``T0`` 1023),
and the next row's *n0* can be its own slot, 960 cycles later (dither 0 and
``T0`` 0), so word 0 of the next row comes at least 960 - 159 + 16 - 776 =
41 cycles after word 95. The proof checks that the zone set loads before
word 0 of the next pass and carries the row of its own pass. The proof also
asserts one fact about the inside of the unit, that
the bin serialiser has emitted one bin a cycle since the second cycle after
word 0, and names the serialiser's step count (``step_r``) for it. Without
this lemma the engine had not finished after 40 minutes. The bound of 151
cycles takes word 95 to come at most 9 cycles after the end of the gate,
which makes 160 cycles from the gate end.

The tap-timing proof shows where those 9 cycles come from. It runs the front
end, the detector and the accumulator of one channel together, from the shot,
with the accumulator's one-word RAM model. In this proof and the front-end
proof, *n0* is the cycle ``F + ((sub + T0) >> 3)`` of the design description
(Streams between units) for a shot in cycle F, and *shift* is
``(sub + T0) % 8``. Word w is tapped in cycle ``n0 + 16 + 8w``, so word 95
comes in ``n0 + 776``. That is 9 cycles after the gate's last cycle *E* when
``E = n0 + 767``, and 8 cycles after it when ``E = n0 + 768``. The front-end
proof covers the front end alone, with the data of every beat. Both inductions
need lemmas that name the units' registers: the front end's wait and gate
counters and its gate-end signal (``stop``) in both, and in the tap-timing
proof also the detector's two beat registers and the accumulator's input, sum
and write registers. The lemmas must follow any change of those registers.
Both proofs take the settings at the unit ports. In a channel the settings pass
through one more register first (``clm_chan``), which does not move the gate,
because the settings change only between lines.
The settings of every pixel are free, and so is the row of each shot. The
shot tracker takes T0 and the mask of the pixel of the shot's row, as the
front end does, and the front-end proof expects the mask latched with the
shot, so a mask written during a gate does not reach its beats. A lemma ties
the front end's latched mask to the tracker's.

Both proofs count the cycles from the shot with the same shot tracker
(``dv/formal/common/clm_shot_track.sv``). It holds the count, the wait of the
shot (the cycle part of ``sub + T0``), its shift and its phase, and it also
carries the environment's rule that no shot comes while the tracked one runs.
Each proof gives the tracker the count at which it goes idle. The gate length
rests on two of the lemmas. While the gate is open, the gate counter equals the
count less the wait and 1, and the front end raises ``stop`` exactly when the
count reaches the wait plus 768. So the induction proves the length at depth 4,
with no trace of 775 cycles. A gate one beat short cannot fail a 4-step base
case, so the proofs themselves end UNKNOWN on it (f26 and f27 below). The fault
runs therefore also check each proof's induction step alone (``step 4``). With
``STEP_CHECK`` set, the harness starts from any state, assumes its own checks
and the tracker's for four steps and asserts them in the fifth. This passes on
the unchanged RTL and fails on the short gate (f21, f25), from a state that
meets every check but need not be reachable. The one-shot checks (f34, f35)
show the same fault from reset.

Some of the path from the gate end to the zone load still rests on argument
rather than proof:

* The tap-timing proof and the zone-finder proof are joined by hand. The
  pass that the first proves (word 0 first, then one word every eight cycles
  up to word 95) is the pass that the second feeds, but no single job runs
  from the shot to the zone load.
* The zone-finder proof starts a new pass no sooner than 41 cycles after
  the previous tap word 95, the least spacing that the design description's
  figures give for two rows of a flash line (above), but the sequencer's
  spacing is not proved.
* The front-end and tap-timing proofs take no shot until the previous gate
  has left the front end (front-end proof) or its last word has been tapped
  (tap-timing proof), which is at most 904 cycles after the shot. The design
  description (Front end) gives 929 cycles as the least spacing of two shots,
  and ``clm_fe`` asserts in simulation that no shot arrives inside an open
  gate, but no proof covers the sequencer's shot timing.

The packer proofs drive ``clm_out`` with lanes that deliver their own
channels of the oldest open line in echo order, line starts against the
sequencer's record credits, final pixels in pixel order and a sink that
stalls at will. The stream proof holds as it stands. The order proof
(``clm_out_order``) is a k-induction of two steps, so its checks hold for
any number of lines and across every wrap of the two-line buffer. The
harness counts the lines started whose last beat has not left, and numbers
the beats of those lines from the first beat of the line at the stream
head. A probe (``dv/formal/clm_out_stream/clm_out_probe.sv``) brings out
the packer's registers by hierarchical names, and the lemmas name them:
the write stage (``wr_en_r``, ``wr_parity_r``, ``wr_slot_r``,
``wr_addr_r``, ``wr_beat_r``), the hand-over stage (``final_valid_r``,
``final_slot_r``, ``final_mark_r``, ``final_clear_r``), the slot flags
(``written_r``, ``final_r``, ``mark_r``, ``clear_r``), the read position
(``rd_slot_r``, ``rd_parity_r``, ``rd_row_r``, ``rd_chan_r``,
``rd_echo_r``), the read in flight (``inflight_r``, ``inflight_last_r``,
``inflight_bank_r``, ``inflight_mark_r``, ``inflight_clear_r`` and
``bank_data``), the output queue (``queue_data_r``, ``queue_last_r``,
``queue_user_r``, ``queue_head_r``, ``queue_tail_r``, ``queue_cnt_r``),
the credit pulse (``credit_r``) and the buffer word of every row 0 slot
(``g_bank[b].u_ram.g_flops.mem_r``). A rename of any of them must follow
in the probe. Each lemma is asserted and proved with the checks, and none
is assumed:

* the credits left equal two lines' worth, less the held lines, plus the
  pixels of the head line that have left, and each lane works in a held
  line of the right parity;
* the read position lies the queue count and the read in flight beyond
  the stream head, and queue entry k and the read in flight carry the row,
  channel, echo and TLAST of the beat k places after the head, with the
  tracked payload, mark and clear where that beat is the tracked one;
* a slot is written, or in the write stage, exactly when its lane has
  delivered it and the read has not passed it, and only row 0 slots are
  used. Every written word holds its own row, channel and echo, and the
  tracked slot's word and its final, mark and clear bits equal the
  harness's copy;
* with BL_MODE above 0 in this cycle and the last, no slot from the
  hand-over pointer on is final or has been read, the pointer passes no
  lane and no waiting pixel, and a waiting pixel or a hand-over in the
  final stage names slots that are written, or in the write stage, and not
  final. A result in the write stage, a hand-over in the final stage or a
  waiting pixel keeps BL_MODE from changing in the next cycle. Once every
  pixel of two held lines is handed over, the pointer is back at the start
  of the head line's parity, and the lemma counts it as the end of the two
  lines.

The lemmas are not repeated in the packer's bind.

Before the lemmas, PDR was run on the checks alone. It had proved 6 of its
outputs after 431 s of solver time and was stopped at 900 s of wall time.
A first form of the lemmas, with 32-bit index arithmetic, passed with four
induction steps and Yices in 539 s of wall time. With the indices narrowed
to the width they need and with Bitwuzla, two steps suffice. On three cores
shared with other jobs, at a load average of about 35,
``make formal-clm_out_stream/clm_out_order`` took 196 s (19 CPU-s) and
``make formal-clm_out_stream/clm_out_stream``, which now reads the packer
through the probe, 145 s (11 CPU-s).

The blooming-suppression proofs drive ``clm_bloom`` alone, with free lane
results and settings, in a build of 4 channels, 2 zones and 2 rows, and
the two one-zone hand-over jobs in the same build with 1 zone. The harness
keeps to the contract that the ranging lanes give the unit. Each
item holds in the design for the reason in the table, and the concurrent
assertions named there check it in every top-level simulation.

=================================== ============================================ =============================
Contract                            Why it holds in the design                   Checked in simulation by
=================================== ============================================ =============================
Lane l delivers only channels of    Each lane serves the channels of its own     ``a_res_slot`` (clm_bloom),
parity l                            bank (Record output)                         ``a_res_lane`` (clm_out)
A lane delivers the zone slots of   A lane ranges its channels in order and the  ``a_lane_order``,
one pixel after another, channels   zones of a channel in order (Streams         ``a_lane_first``
in order, echo 0 first              between units)
At most one valid echo every 16     A lane takes one zone every 16 cycles, and   ``a_lane_gap``,
cycles per lane, an invalid one in  an invalid zone leaves in one cycle          ``a_lanes_one_row``
any cycle, both lanes in the same   (Ranging lanes)
cycle
A row's first result comes no       The fine shots of two rows end at least one  ``a_row_start``, ``a_res_row``
earlier than the cycle in which     shot period (960 cycles) apart, and a row    (clm_bloom),
the last pixel of the row before    is ranged and handed over well within that   ``a_row_after_hand``
is handed over                      (Build parameters)
Settings legal while BL_MODE is     Clamped at the apply                         ``a_cfg_legal`` (clm_bloom),
above 0                                                                          ``a_bloom_clamped``
Settings constant while the unit    The apply waits for the unit to be idle and  ``a_cfg_stable`` (clm_bloom),
is not idle or a row is still       for the records of every started line        ``a_cfg_row``
being delivered                     (Staged settings)
=================================== ============================================ =============================

The assertions without a unit named are in ``dv/sva/clm_bloom_sva.sv``,
which is bound into ``clm_bloom`` in the top-level testbench, together with
the proof's properties written again as concurrent assertions
(``a_final_*``, ``a_off_quiet``). The proofs shorten the gap between two
valid echoes of a lane to 2 cycles, which includes every trace with 16. The
unit needs the gap only for its input queue of two echoes, which takes both
lanes' valid echoes of one cycle and passes one on per cycle. Invalid echoes
bypass the queue. The new row may come in the very cycle of the last hand-
over (``hand_last``), which the harness reads from the unit, so the row
change within one cycle is covered.

The hand-over proofs count for every pixel the cycles since the last echo of
its window arrived, and also the cycles since then in which its turn has
come, that is, in which the pixel before it has been handed over. With two
zones a pixel is handed over at most 9 cycles after the last echo of its
window, which covers a wait in the input queue, the three compare steps and
pixels that the pointer hands over one per cycle. Whether 8 also holds was
not decided, so 9 is not shown to be the least bound. The bound from the turn
follows from this one, and these jobs assert it as well.

With one zone the lanes can deliver two invalid echoes a cycle, so pixels
become final faster than the pointer hands them over, and a pixel can wait
behind the pixels before it for longer than 9 cycles. With ``WINDOW_BOUND``
defined, the harness asserts the bound from the window with one zone too,
and a bounded check (ABC's bmc3) of ``clm_bloom_handover_z1_r1`` so changed
fails at step 13 with 8 channels. There channels 0 and 1 come with valid
echoes in the first cycle after reset, so the echo of channel 1 waits in the
input queue. Channels 2 to 7 follow two a cycle, all but channel 4 with an
invalid echo.
Pixel 0 leaves 6 cycles after the echo of channel 1 and the others follow
one a cycle, so pixel 7, whose window was in 3 cycles later, is still
waiting 9 cycles after its last echo. The same check passed to depth
25 with 4 channels and to depth 18 with 6 channels. With 4 channels and
``BL_RADIUS`` 1 the harness so changed even proves the bound from the window
by PDR (824 s, 94 CPU-s), since at most 3 pixels can wait behind a late
one there. A proof at that size therefore cannot show the overshoot, and 6
channels were only checked to depth 18.

The one-zone jobs (``clm_bloom_handover_z1_r1`` and ``_r2``) therefore check
only the bound from the turn, and they prove it with 6 cycles, the least
that holds. With 5 the check fails, at step 6 with ``BL_RADIUS`` 1 and step 7
with ``BL_RADIUS`` 2, on pixel 0. Its last echo waited in the input queue,
and the pixel leaves 6 cycles after that echo arrived. The simulation
assertion ``a_final_turn`` uses 9 cycles in every build, which the 6 of the
proof implies.

Every hand-over job also checks the rate of the hand-over, which the bounds
alone leave open. A pixel's window is final once every echo of it has
arrived and none of them is still in the input queue, the C1 step or the C2
step. The pixel's turn comes in the cycle in which the pixel before it is
handed over, and for pixel 0 once the row before has gone. A pixel whose
turn has come and whose window is final must be handed over in the next
cycle. The harness judges the window from its own copy of the row and from
the unit's queue and compare registers, read through the probe, and not
from the unit's delivered bits, so the check does not restate the unit's
own test. It registers the pixel in that cycle and checks the hand-over in
the next with an immediate assertion, and ``clm_bloom_sva`` states the same
rule for each pixel as the concurrent assertion ``a_final_rate``. Without
this check, a pointer that rests for a cycle after each hand-over passed
the one-zone proofs (f76 below), because each pixel is then late by one
cycle at most.

The marks proofs follow one tracked echo, free but constant, so they cover
every echo. A direct comparison of the unit's marks with the rule over the
harness's copy of the row took about a minute for each of steps 7 and 8 and
longer with every step, because the solver has to match two ways of routing
the same ranges through the queue and the table. The proof therefore
checks the compare where it happens. In the unit's C1 step, the entering
echo and every neighbour echo that the unit holds must equal the row's
echoes from the lanes (valid, source, range and intensity), a neighbour
outside the radius must read empty, and one cycle later the unit's pair
results must equal the rule applied to those two echoes. The harness keeps
the result of every pair so compared. At the hand-over of the tracked echo's
pixel, every pair of it with a valid echo of its window must have been
compared, and its mark must equal the OR of its pair results, which by the
checks before is the rule over the echoes of its window.

The bounded jobs ``clm_bloom_marks`` and ``clm_bloom_marks_ch2`` check this
from reset, and each further step roughly doubles their run time. Rows with
many invalid echoes pass in few cycles, because an invalid echo may follow
any result at once, so the depths still reach a second row. Two cover jobs
show it: in ``clm_bloom_reach`` (4 channels, depth 13) the last pixel of the
first row is handed over at step 8, the second row's first compare comes at
step 9 and a marked echo of the second row is handed over at step 10, and in
``clm_bloom_reach_ch2`` (2 channels, depth 15) a marked echo of the second
row is handed over at step 8.

The jobs ``clm_bloom_marks_induct`` (4 channels) and
``clm_bloom_marks_induct_ch2`` (2 channels) prove the same checks, with the
hand-over checks, for rows of any number and length by k-induction in three
steps, with ``BL_RADIUS`` 1 or 2 and the other settings free. They add
lemmas, each asserted and proved with the checks and none assumed, that tie
the harness's copy of the row in its arrival bank to the unit's state read
through the probe:

* the lanes' counters, and which slots of the row have arrived;
* the unit's row, settings and hand-over pointer against the harness's
  arrival and hand-over sides, and every pixel within the radius of a
  handed-over pixel done;
* each echo in the queue or the table equal to the harness's copy, every
  arrived valid echo in the queue or the table, every arrived invalid echo
  done, and a held echo that is not done in exactly one of the C1 and C2
  steps;
* a pair of held echoes compared exactly when both are in the table, within
  the radius, and neither is in C1, a pair result set only for a compared
  pair, and each mark of the unit, ORed with the C2 step's results not yet
  written, equal to the OR of that echo's pair results.

The lemmas on the unit alone (nothing left over with no row in progress,
queue entries valid and apart from the table, held echoes in the compare or
done, and the pixels of handed-over windows done) are also concurrent
assertions in ``clm_bloom_sva``, so the top-level tests check them. The unit
testbench does not bind ``clm_bloom_sva``.

On a machine loaded to about ten jobs on eight cores,
``make formal-clm_bloom/clm_bloom_handover_r1`` took 387 s (340 CPU-s),
``make formal-clm_bloom/clm_bloom_handover_r2`` 502 s (321 CPU-s),
``make formal-clm_bloom/clm_bloom_marks`` 294 s (154 CPU-s) and
``make formal-clm_bloom/clm_bloom_marks_ch2`` 52 s (53 CPU-s), and the
two cover jobs 9 s and 5 s. With the probe's lemma outputs added, on two
cores shared with about five times as many jobs,
``make formal-clm_bloom/clm_bloom_marks_induct`` took 294 s (76 CPU-s),
``make formal-clm_bloom/clm_bloom_marks_induct_ch2`` 48 s (14 CPU-s) and
``make formal-clm_bloom/clm_bloom_marks_ch2`` 236 s (71 CPU-s). With the
bound from the turn added, on three cores shared with about ten times as
many jobs, ``make formal-clm_bloom/clm_bloom_handover_r1`` took 1,386 s
(250 CPU-s), ``make formal-clm_bloom/clm_bloom_handover_z1_r1`` 640 s
(50 CPU-s) and ``make formal-clm_bloom/clm_bloom_handover_z1_r2`` 447 s
(45 CPU-s). ``make formal-clm_bloom/clm_bloom_handover_r2`` did not finish
there: the target's limit of 3,600 s stopped it after 608 CPU-s, with 18 of
its 19 properties proved, so this job is undecided with the bound from the
turn added (known issue). The two-zone hand-over proofs take close to or
more than the 5 minutes of one core that a proof is meant to stay well under
(known issues). With the rate check added, two proofs at a time on a machine
whose load average was between 20 and 28 on eight cores, all four jobs
passed by ABC's PDR (``abc pdr``):
``make formal-clm_bloom/clm_bloom_handover_r1`` took 349 s (115 CPU-s),
``make formal-clm_bloom/clm_bloom_handover_r2`` 349 s (111 CPU-s),
``make formal-clm_bloom/clm_bloom_handover_z1_r1`` 83 s (30 CPU-s) and
``make formal-clm_bloom/clm_bloom_handover_z1_r2`` 53 s (19 CPU-s). The
two-zone jobs still do not assert the bound from the turn.

Faults planted in the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To show that the proofs can fail, ``make formal-faults`` plants the one-line
faults of ``dv/formal/faults/faults.tsv`` one at a time, each in a copy of the
RTL under ``build/formal_faults``, and runs a check of the proof's own
assertions and assumptions on the copy. These are deliberate test faults,
applied to copies only. The proofs themselves are k-inductions or PDR runs, and
a k-induction whose base case is only a few cycles deep ends UNKNOWN rather
than FAIL on a fault that needs a longer trace, so most fault runs are bounded
checks at the depth in the table. ``bmc`` is the SMT solver of the proofs and
``bmc3`` is ABC's bounded check, which reaches deep traces sooner. A run named
``prove`` is the proof job itself. The target runs outside ``make ci``. The run
of the table took 53 minutes (3,187 s) with two checks at a time on a machine
shared with other jobs.

Before the faults, the runner makes every kind of check that the table uses
once on the unchanged RTL, and each of these baseline runs must pass, so the
failure of a fault run comes from its fault. A fault counts as found only if
its run ends in FAIL with a trace. A trace of a ``step`` run is counted as
found in the step, apart from one from reset, because its first state need not
be reachable. UNKNOWN finds nothing, and a bounded run that ends neither PASS
nor FAIL is undecided. Each row says
whether its fault is expected to be found or to escape. The target fails if a
baseline run does not pass, if a run is not decided within its time limit
(``FAULT_TIMEOUT``), if a fault expected to be found is not, or if a fault
listed as an escape is found, which keeps the list current. The table's run
had a limit of 1,200 s, which stopped f16 a few steps short of its depth, and
so that run of the target failed. The longest checks that ended took 1,054 s
(f14) and 623 s (the zone-bound baseline), so the limit is now 2,400 s. With
it, f16 and its baseline were run again on their own (``run.py --ids f16``),
and f16 passed to step 960 in 742 s. The whole target has not been run with
the new limit.

The first check to fail is often an invariant of the induction (a lemma)
rather than the end property, because the invariant sees the fault earlier.
Either one ends the proof in FAIL.

A gate one beat short (f21, f25) is first seen 769 steps after reset. A bounded
check of the whole harness does not get there in time, because the reset, the
shot time, T0 and the hits are free in every step. ABC's check of the front-end
harness reached step 24 in 41 s and took longer with every step. The
``one-shot`` checks therefore wrap the harness in
``dv/formal/faults/clm_one_shot.sv``, which drives reset in the first step, one
shot in the second, T0 = 0 and no hits. The check still searches the shot's
sub-bin and phase and all other settings, and every trace it finds is a trace
of the harness from reset that meets all of its assumptions. The same fault is
run in the induction step alone (f21, f25) and through the proofs themselves
(f26, f27), where it ends UNKNOWN.

===== ================ ============================================================ ================== ============================================
Fault Proof            Planted fault                                                Run                Outcome
===== ================ ============================================================ ================== ============================================
f01   clm_chist_incr   Word sum subtracts the accepts (``clm_chist``)               bmc, 30            FAIL at step 11, bank write count
f02   clm_chist_incr   Increment mask cleared in the wrong slots                    bmc, 30            FAIL at step 11, bank write count
f03   clm_chist_incr   No lazy clear at the first coarse shot                       bmc, 30            FAIL at step 11, bank write count
f04   clm_chist_incr   Old word read from the other bank                            bmc, 30            FAIL at step 27, bank write count
f05   clm_chist_incr   Word written after its fourth bin instead of its last        bmc, 30            FAIL at step 7, write time (lemma)
f06   clm_chist_incr   Readout granted while the accumulator uses the bank          bmc3, 40           escapes, PASS to step 40
f07   clm_chist_incr   Bank readable from the first tap word of the last shot       bmc3, 40           FAIL at step 12, readable bank (lemma)
f08   clm_fhist_incr   Bin incremented by two (``clm_fhist``)                       bmc, 12            FAIL at step 4, tracked bin (lemma)
f09   clm_fhist_incr   Buffer cleared at every fine shot                            bmc, 12            FAIL at step 5, tracked bin (lemma)
f10   clm_fhist_incr   Accepts counted into the other buffer                        bmc, 12            FAIL at step 3, tracked bin (lemma)
f11   clm_fhist_incr   Reads from the buffer being counted                          bmc, 12            FAIL at step 4, port B read
f12   clm_fhist_incr   Last bin of a zone never counted                             bmc, 12            FAIL at step 4, tracked bin (lemma)
f13   clm_fhist_incr   Zone offset one bin late                                     bmc, 12            FAIL at step 4, tracked bin (lemma)
f14   clm_peak_bound   Threshold never ready, so no decision (``clm_peak_amb``)     bmc3, 960          FAIL at step 912, decision bound
f15   clm_peak_bound   Zone set loaded in every sort pass (``clm_peak``)            bmc3, 960          FAIL at step 781, load at no other time
f16   clm_peak_bound   Decision taken when either path is ready                     bmc3, 960          escapes, PASS to step 960 (see below)
f17   clm_peak_bound   Serialiser restarted by every tap word                       bmc3, 960          FAIL at step 10, serialiser (lemma)
f18   clm_fe_gate      Gate starts a cycle early (``clm_fe``)                       bmc, 12            FAIL at step 2, wait counter (lemma)
f19   clm_fe_gate      Alignment drops the sub-bin part of T0                       bmc, 12            FAIL at step 2, shift (lemma)
f20   clm_fe_gate      Blanking limit bin itself blanked                            bmc, 12            FAIL at step 4, beat hits
f21   clm_fe_gate      Gate one beat short                                          step, 4            FAIL at step 4 of the step check, gate end
f22   clm_tap_timing   Gate starts a cycle late (``clm_fe``)                        bmc, 24            FAIL at step 2, wait counter (lemma)
f23   clm_tap_timing   Event gate cycle taken a stage early (``clm_coinc``)         bmc, 24            FAIL at step 7, event stage (lemma)
f24   clm_tap_timing   Words tapped in every coarse shot (``clm_chist``)            bmc, 24            FAIL at step 17, tap time
f25   clm_tap_timing   Gate one beat short (``clm_fe``)                             step, 4            FAIL at step 4 of the step check, gate end
f26   clm_fe_gate      Gate one beat short, run through the proof itself            prove, 4           UNKNOWN, base case passed, step failed
f27   clm_tap_timing   Gate one beat short, run through the proof itself            prove, 4           UNKNOWN, base case passed, step failed
f34   clm_fe_gate      Gate one beat short, one shot from reset                     bmc3, 800 one-shot FAIL at step 769, gate end (lemma)
f35   clm_tap_timing   Gate one beat short (``clm_fe``), one shot from reset        bmc3, 800 one-shot FAIL at step 769, gate end (lemma)
===== ================ ============================================================ ================== ============================================

Faults f06 and f16 escape every check. No depth would find f06 with this proof.
The proof checks a readout only from a readable bank, and the accumulator never
uses a readable bank, so a grant on a busy bank changes no value that the proof
checks. The unit's own assertion ``a_dma_free`` checks the grant in simulation
instead. Fault f16 passed the bounded check to step 960, past a whole pass and
its decision. With it the zone set still loads once and within the bound, and
only the data that the decision uses can change, which the zone-bound proof
does not check. The gate one beat short is found by the step checks (f21,
f25) and the one-shot checks (f34, f35) and escapes the proofs themselves (f26,
f27), which is what a k-induction
with a 4-step base case gives. All ten baseline runs passed on the unchanged
RTL.

The table above was run on the design before flash mode. On the design with
flash mode the rows were run again in parts, with the runner and, for the
fine-histogram and zone-bound rows, with its function for one row, because
the whole target takes about an hour. Five faults sit on lines that flash
mode rewrote, so each is now planted on the line that holds the same logic.
f07 changes the readable flag's set condition, which now also needs the last
row's word. f08 changes the bins' adders, one per buffer and zone. f10 changes the
one-hot buffer select of stage 1, so that accepts and clears go to every
buffer but the beat's own. f11
changes the select of the presented buffer, so that port reads come from the
buffer of the other parity, and f13 changes the offset against the beat's own
zone set. Every other row plants its old text wherever it now sits.

============================== ======================================================
Run on the flash-mode design   Outcome
============================== ======================================================
Baselines                      clm_chist_incr bmc 30 and bmc3 40, clm_fhist_incr bmc 12
                               (1,222 s), clm_peak_bound bmc3 960 (516 s), clm_fe_gate
                               bmc 12 and proof, clm_tap_timing bmc 24 and proof, all
                               passed
f01 to f05, f07                FAIL at steps 11, 11, 11, 27, 6 and 12
f06                            escapes, PASS to step 40
f08 to f13                     FAIL at steps 4, 5, 3, 4, 4 and 4
f17                            FAIL at step 10
f15                            FAIL at step 781
f14                            FAIL at step 912
f18 to f20                     FAIL at steps 2, 2 and 4
f22 to f24                     FAIL at steps 2, 7 and 17
f26                            UNKNOWN, base case passed, step failed
f27                            UNKNOWN, base case passed, step failed
f21, f25 (step 4)              FAIL at step 4 of the step check, gate end, in 27 s and
                               163 s
f34, f35 (one shot)            FAIL at step 769, in 219 s and 120 s
f16                            escapes, PASS to step 960 in 1,078 s
============================== ======================================================

Every fault that was run ended as before. The fine-histogram baseline took
1,222 s in a build of four row buffers, where the proof itself took 491 s.
Rows f14 to f17 were run with the zone-bound harness that started a pass
only after the previous decision. They were first run with the harness
that takes passes 41 cycles apart when the ambient steps were split (below).

Faults f28 to f33 sit on the row logic of flash mode, and each is checked
with the flash-mode proof of its property. They were run with the runner
(``run.py --ids``), each set with the baselines of its checks.

===== ================== ======================================================= ============ ==============================================
Fault Proof              Planted fault                                           Run          Outcome
===== ================== ======================================================= ============ ==============================================
f28   clm_chist_flash    Every row's word written into row 0's region            bmc, 40      FAIL at step 27, write time
f29   clm_chist_flash    Bank readable after the last word of any row            bmc, 40      FAIL at step 10, stage registers (lemma)
f30   clm_fhist_flash    Row counted into the buffer of the row before           bmc, 8       FAIL at step 3, tracked bin (lemma)
f31   clm_fhist_handover Buffer handed over after every fine gate of its row     bmc, 8       FAIL at step 3, held buffers (lemma)
f32   clm_peak_bound     Decision 32 cycles later, past the next row's word 0    bmc3, 960    FAIL at step 802, load before the next pass
f33   clm_peak_bound     Zone set row taken at the load, not with word 95        bmc3, 960    FAIL at step 781, row of the load
===== ================== ======================================================= ============ ==============================================

Every baseline passed on the unchanged RTL: ``clm_chist_flash`` bmc 40 in
1,408 s, ``clm_fhist_flash`` bmc 8 in 1,788 s, ``clm_fhist_handover`` bmc 8 in
33 s and ``clm_peak_bound_zones2`` bmc3 960 in 1,874 s, on a machine loaded
to about 40 jobs on eight cores. f29 is first seen by the lemma on the stage
registers, because the harness computes the flag that marks a row's last
region from the beat itself.

When the ambient and threshold steps of ``clm_peak_amb`` were split (design
description, Zone finder), the zone-bound proofs passed again for ZONES 1, 2
and 3 (``make formal-clm_peak_bound/clm_peak_bound_zones1`` and the others,
PDR, 46 s, 47 s and 130 s of wall time beside other jobs), and the six faults
on ``clm_peak`` and ``clm_peak_amb`` were run again with the harness that
takes passes 41 cycles apart (``run.py --jobs 2 --ids
f14,f15,f16,f17,f32,f33``, 909 s of wall time, 1,455 CPU-s). f14 is now
planted on ``mul_go_r``, the first of the two threshold steps, which took
over the test of the last root step from ``thr_go_r``, with the same fault
(the last step never seen, so no threshold and no decision). Every run ended
as listed. The baseline ``clm_peak_bound_zones2`` bmc3 960 passed in 383 s.

===== ==================================================================
Fault Outcome on the split ambient and threshold steps
===== ==================================================================
f14   FAIL at step 802 in 191 s, load before the next pass
f15   FAIL at step 780 in 182 s, load at no other time
f16   escapes, PASS to step 960 in 535 s
f17   FAIL at step 10 in 2 s, serialiser (lemma)
f32   FAIL at step 802 in 249 s, load before the next pass
f33   FAIL at step 781 in 172 s, row of the load
===== ==================================================================

When each row region of a coarse bank became a RAM of its own with its own
port (design description, Coarse histogram), the two accumulator proofs
passed again (``make formal-clm_chist_incr/clm_chist_incr`` and
``formal-clm_chist_incr/clm_chist_flash``), and three faults were planted on
the lines that now hold their logic. f04 reads the old word from the same row
of the other bank (``rdata[rd_region_r ^ REGION_W'(ROWS)]``), f06 grants
every readout request, and f28 takes row 0 as the region of every write.
They were run with the baselines of their checks (``run.py --jobs 2 --ids
"f04 f06 f28"``, about 17 minutes of wall time beside other jobs), and every
run ended as before.

===== ======================================================================
Fault Outcome on the region ports
===== ======================================================================
f04   FAIL at step 27 in 290 s
f06   escapes, PASS to step 40 in 124 s
f28   FAIL at step 27 in 186 s
===== ======================================================================

The baselines ``clm_chist_incr`` bmc 30 and bmc3 40 and ``clm_chist_flash``
bmc 40 passed in 328 s, 218 s and 814 s.

Faults f36 to f45 sit on spatial coincidence in the detector, the spatial
stage and the tap-timing chain, and f46 to f51 on the confirmation of the
spatial stage. They were run with the runner (``run.py --ids``) after the
detector and spatial-stage proofs moved to the shared gate environment, each
set with the baselines of its checks. All four baselines passed
(``clm_coinc`` bmc 10, ``clm_tap_timing`` bmc 24, ``clm_spatial`` bmc 12 and
``clm_spatial_confirm`` bmc 17, the last in 90 s). After the spatial stage
was rewritten in whole words, f46, f48 and f51 were planted again on the
lines that now hold the reach mask, the usable lower side and the case of
one needed confirmation, and f46 to f51 were run again: the baseline passed
in 73 s and all six failed from reset at the same steps.

===== =================== ============================================== ========= ===========================
Fault Proof               Planted fault                                  Run       Outcome
===== =================== ============================================== ========= ===========================
f36   clm_coinc           Spatial confirmation ignored                   bmc, 10   FAIL at step 4
f37   clm_coinc           Accept without a hit of its own                bmc, 10   FAIL at step 4
f38   clm_coinc           Confirmation one position late                 bmc, 10   FAIL at step 4
f39   clm_coinc           Confirmation of the next beat                  bmc, 10   FAIL at step 4
f40   clm_tap_timing      Spatial delay one cycle short                  bmc, 24   FAIL at step 13
f41   clm_tap_timing      SP_MODE 2 bypasses the spatial delay           bmc, 24   FAIL at step 5
f42   clm_spatial         Raw flag needs one SPAD more than SP_N         bmc, 12   FAIL at step 3
f43   clm_spatial         Flag carries a gate cycle between gates        bmc, 12   FAIL at step 3
f44   clm_spatial         Spatial delay one cycle short                  bmc, 12   FAIL at step 9
f45   clm_spatial         Confirmation not all ones with SP_MODE 0       bmc, 12   FAIL at step 1
f46   clm_spatial_confirm Confirmation reach one bin short on each side  bmc, 17   FAIL at step 15
f47   clm_spatial_confirm Confirmations needed not limited to the usable bmc, 17   FAIL at step 15
                          count
f48   clm_spatial_confirm Lower neighbour counted on the upper one's     bmc, 17   FAIL at step 15
                          usable bit
f49   clm_spatial_confirm Flags of beat j read in place of beat j - 1    bmc, 17   FAIL at step 16
f50   clm_spatial_confirm Usable bits of another row                     bmc, 17   FAIL at step 15
f51   clm_spatial_confirm Both neighbours needed where one is            bmc, 17   FAIL at step 15
===== =================== ============================================== ========= ===========================

With the in-gate half of the gate-shape assumption removed from a copy of
the shared environment, the detector proof ended UNKNOWN, and with the other
half removed it failed. The spatial-stage proof passed in both copies, so its
raw-flag and delay properties do not rest on the gate shape.

Faults f52 to f61 sit on blooming suppression and f62 on the stream proof's
``o_tuser``. They were run with the runner (``run.py --ids``) with two checks
at a time on a machine loaded to about ten jobs on eight cores. All four
baselines passed (``clm_bloom_marks`` abc 13 in 138 s, ``clm_bloom_handover_r1``
in 382 s, ``clm_bloom_handover_r2`` in 312 s and ``clm_out_stream`` in 13 s),
and all eleven faults failed from reset, in 499 s and 958 CPU-s for the whole
run. f60 needs the next row's first result in the very cycle of the last
hand-over, which the harness allows.

===== ===================== ============================================ ========= ===================================
Fault Proof                 Planted fault                                Run       Outcome
===== ===================== ============================================ ========= ===================================
f52   clm_bloom_marks       Pair compared in one direction only          bmc3, 13  FAIL at step 5, pair result of the
                                                                                   held echo
f53   clm_bloom_marks       Range tolerance 1/256 fine bin too wide      bmc3, 13  FAIL at step 5, pair result
f54   clm_bloom_marks       Intensity shift one short for the entering   bmc3, 13  FAIL at step 5, pair result
                            echo
f55   clm_bloom_marks       Echo at BL_SRC_MIN not a source              bmc3, 13  FAIL at step 3, echo in the compare
f56   clm_bloom_marks       Neighbours at the full radius not compared   bmc3, 13  FAIL at step 7, pair not compared
                                                                                   at the hand-over
f57   clm_bloom_handover_r1 Pixel handed over before its last neighbour  prove     FAIL at step 4, window not in
                            is done
f58   clm_bloom_handover_r2 As f57, radius 2                             prove     FAIL at step 4, window not in
f59   clm_bloom_handover_r1 Hand-over pointer skips a pixel              prove     FAIL at step 6, pixel order
f60   clm_bloom_handover_r1 Done flags kept when the next row starts in  prove     FAIL at step 13, hand-over with
                            the cycle of the last hand-over                        no row open
f61   clm_bloom_handover_r1 Clear bit set with BL_MODE 1                 prove     FAIL at step 4, clear bit
f62   clm_out_stream        o_tuser read from the queue tail             prove     FAIL at step 11, o_tuser held
===== ===================== ============================================ ========= ===================================

Faults f63 to f67 are f52 to f56 planted again against the assertions of
``clm_bloom_marks_induct``, checks and lemmas together, and f68 and f69 sit
on the row change that only the unbounded proof covers for every row: the
table's source flags and the marks must both start empty. The lemmas are
assertions, so they cannot hide a fault, and the first assertion to fail is
often a lemma. f52 to f56 and f63 to f69 were run with the runner
(``run.py --jobs 1 --ids f63,...,f69,f52,...,f56``) on cores shared with
about five times as many jobs. Both baselines passed (``clm_bloom_marks_induct``
abc 13 in 595 s, ``clm_bloom_marks`` abc 13 in 934 s), and all twelve faults
failed from reset. Whether the bounded jobs also find f68 and f69 was not
run.

===== ====================== =========================================== ========= ===================================
Fault Proof                  Planted fault                               Run       Outcome
===== ====================== =========================================== ========= ===================================
f63   clm_bloom_marks_induct As f52                                      bmc3, 13  FAIL at step 5
f64   clm_bloom_marks_induct As f53                                      bmc3, 13  FAIL at step 5
f65   clm_bloom_marks_induct As f54                                      bmc3, 13  FAIL at step 5
f66   clm_bloom_marks_induct As f55                                      bmc3, 13  FAIL at step 2, queue entry against
                                                                                   the row (lemma)
f67   clm_bloom_marks_induct As f56                                      bmc3, 13  FAIL at step 5
f68   clm_bloom_marks_induct Source flags of a row kept into the next    bmc3, 13  FAIL at step 9, source flag without
                             row                                                   a held echo (lemma)
f69   clm_bloom_marks_induct Marks of the row kept when the next row     bmc3, 13  FAIL at step 10, mark against the
                             starts in the cycle of the last hand-over             pair results (lemma)
f70   clm_out_stream         o_tuser gated by the current BL_MODE        prove     FAIL at step 10, o_tuser held
f71   clm_out_order          VALID of a marked beat cleared only while   bmc, 14   FAIL at step 9, tracked payload
                             BL_MODE is above 0
===== ====================== =========================================== ========= ===================================

Faults f70 and f71 read the active BL_MODE where the packer must use the
mark and clear bits stored at the hand-over, so only a mode change with beats
of a marked line still in the packer can show them. With the mode held for a
whole trace each is equivalent to the design, because a line ranged with
BL_MODE 0 stores no mark. f70 drops ``o_tuser`` of a stalled beat when the
mode changes to 0, and f71 lets a marked beat with the clear bit leave valid
once the mode is 0. They were run with f62 (``run.py --ids f62,f70,f71``,
then numbered f63 and f64, one check at a time on two cores shared with
other work), with ``clm_out_order`` at depth 14. Both baselines passed
(``clm_out_stream`` in 32 s, ``clm_out_order`` in 323 s) and all three
faults failed from reset, in 432 s and 182 CPU-s for the whole run. f62's
trace now ends at step 12. Against the harness that held BL_MODE, f70
passed the full proof (63 s) and f71 the bounded check to depth 12 (135 s)
and to depth 14 (268 s).

Since ``clm_out_order`` became a k-induction, its fault rows run a bounded
check of its assertions, checks and lemmas together, with ABC to depth 24
(``abc 24``), because a base case of two steps reaches no beat. Faults f80
and f81 sit where only a buffer wrap shows them at the stream. f80 keeps
the read parity at 1 after the second line, so the third line is read from
the words of the second. f81 keeps a slot's final flag when the slot is
read, so with BL_MODE above 0 a slot that is written again after a wrap
leaves at once, before its pixel is handed over and with the marks of the
line two before. f80 changes nothing before the read wraps, and a lemma
fails in the very cycle of the wrong wrap. Its check found no failure
before step 14, so the earlier bounded check to depth 14, which ends at
step 13, could not find it. The lemmas find f81 at the first read of a
slot, where a final flag stays on a slot that is no longer written. With
the checks alone (a copy of the job without ``ORDER_LEMMAS``), the same
check of f81 passed to step 14 (depth 15) and was stopped there after 26
minutes of wall time, so the step at which the checks alone first fail is
not known.

They were run with f71 (``run.py --jobs 2 --ids f71,f80,f81``) on three
cores shared with other jobs. The baseline (``abc 24`` on the unchanged
RTL) passed in 2,054 s, and the whole run took 2,059 s of wall time and 468
CPU-s. All three faults failed from reset. f62 and f70 were also planted
against ``clm_out_order`` to depth 24 with the runner's own functions, under
the ids x62 and x70, which are not rows of the table. Both failed from
reset at step 9 on TUSER of the tracked beat, in 69 s and 56 s.

===== ============= ============================================ ======== ========================================
Fault Proof         Planted fault                                Run      Outcome
===== ============= ============================================ ======== ========================================
f71   clm_out_order VALID of a marked beat cleared only while    bmc3, 24 FAIL at step 9, tracked payload
                    BL_MODE is above 0
f80   clm_out_order Read parity kept at 1 after the second line  bmc3, 24 FAIL at step 14, read slot against its
                                                                          position (lemma)
f81   clm_out_order Final flag kept at the read                  bmc3, 24 FAIL at step 7, final flag of a slot not
                                                                          written (lemma)
===== ============= ============================================ ======== ========================================

Faults f72 to f76 and f82 to f84 sit on the hand-over of ``clm_bloom``.
f72 to f76 and f83 are checked with the one-zone hand-over proofs, and f82
and f84 with the two-zone ones. f72 to f75 hold a hand-over back by a cycle,
and only in one situation. f72 and f74 hold it while another valid echo is
in the C2 step, and f73 and f75 in each cycle in which a lane delivers an
invalid echo. Both situations can meet a pixel whose last echo waited in the
input queue, which is the case that sets the bound of 6, so each of these
faults is found. In every trace two channels of the window of pixel 0 send
valid echoes in one cycle, and one of them waits in the queue. As pixel 0
becomes final, a further echo is in the C2 step (f72, f74) or a lane
delivers an invalid one (f73, f75), and pixel 0 leaves a cycle late. In the
trace of f73 both lanes deliver an invalid echo in turn, so pixel 0 is held
for two cycles.

f76 holds the pointer for the cycle after every hand-over, so of two pixels
that become final together the second leaves a cycle late, and the pixels
of a row leave every other cycle. The bounds do not see it in the one-zone
proofs, because there they count from the turn, which comes only when the
pixel before has left. From there each pixel is late by one cycle at most,
and the bound allows up to 4 cycles from the turn, which a pixel whose last
echo waited in the queue needs. Before the rate check, f76 passed the full
one-zone proof, and only a bounded check (bmc3, depth 16) of the two-zone
job ``clm_bloom_handover_r1`` found it, at step 13 on the bound from the
window. The rate check finds it in every hand-over job, and f82 to f84
plant the same fault against the three jobs other than
``clm_bloom_handover_z1_r1``. In the trace of f76 both lanes deliver the
invalid echoes of channels 0 and 1 in the first cycle after reset and
lane 0 that of channel 2 in the next. Pixel 0 leaves at step 3, the cycle in
which the window of pixel 1 is final and its turn comes, and pixel 1 does
not leave at step 4.

The five faults were first run with the runner (``run.py --jobs 1 --ids
f72,f73,f74,f75,f76``) on three cores shared with about ten times as many
jobs, in 1,185 s and 204 CPU-s for the whole run. Both baselines passed
(``clm_bloom_handover_z1_r1`` in 153 s, ``clm_bloom_handover_z1_r2`` in
202 s), f72 to f75 failed from reset and f76 passed the full proof in
344 s. With the rate check, f76 was run again (``run.py --jobs 2 --ids
f76``, 62 s of wall time and 27 CPU-s) and f82 to f84 after it
(``run.py --jobs 2 --ids f82,f83,f84``, 331 s and 244 CPU-s), on a machine
whose load average was about 27 on eight cores. All four baselines passed
(``clm_bloom_handover_z1_r1`` in 62 s, ``_z1_r2`` in 55 s, ``_r1`` in
178 s and ``_r2`` in 185 s) and all four faults failed from reset on the
rate check, each with a trace.
f72 to f75 were run again with the rate check as well (``run.py --jobs 2
--ids f72,f73,f74,f75``, 35 s of wall time and 69 CPU-s on four otherwise
idle cores). Both baselines passed, and all four faults failed from reset
on the rate check, earlier than on the bound from the turn: f72 at step 9,
f73 at step 3, f74 at step 6 and f75 at step 4.

===== ======================== ============================================== ========= ===================================
Fault Proof                    Planted fault                                  Run       Outcome
===== ======================== ============================================== ========= ===================================
f72   clm_bloom_handover_z1_r1 Hand-over held a cycle while another valid     prove     FAIL at step 7, bound from the turn
                               echo is in the C2 step
f73   clm_bloom_handover_z1_r1 Hand-over held a cycle while a lane delivers   prove     FAIL at step 7, bound from the turn
                               an invalid echo
f74   clm_bloom_handover_z1_r2 As f72, radius 2                               prove     FAIL at step 8, bound from the turn
f75   clm_bloom_handover_z1_r2 As f73, radius 2                               prove     FAIL at step 8, bound from the turn
f76   clm_bloom_handover_z1_r1 No hand-over in the cycle after a hand-over,   prove     FAIL at step 4, hand-over rate
                               so pixels final together leave every other
                               cycle
f82   clm_bloom_handover_r1    As f76, 2 zones                                prove     FAIL at step 7, hand-over rate
f83   clm_bloom_handover_z1_r2 As f76, radius 2                               prove     FAIL at step 8, hand-over rate
f84   clm_bloom_handover_r2    As f76, 2 zones and radius 2                   prove     FAIL at step 7, hand-over rate
===== ======================== ============================================== ========= ===================================


Cover points
------------

The corner cases of the specification and the hard cases of each unit are
written as cover points in ``dv/cover``. Each unit gets a small module of
covergroups and cover properties, bound into it from the top-level file list,
so no RTL file names them. Every instance of a unit adds to the same points,
so a point is hit when any channel or lane reaches it. ``make coverage``
builds the top-level tests in Verilator with user coverage on and lists every
point with its count next to the line and branch figures. A missed point does
not fail the target, and each one is listed with the known issues in the
README. A coverage file that the report cannot read fails the target.

A covergroup point has one bin per value or range named in the table, and a
cover property counts the cycles in which it holds. Counts start at time zero.
Every flop starts random, so a clocked block can run one cycle from that state
before the staged reset reaches it, and a line or branch taken only then
counts as reached. We keep that cycle, because Verilator counts many
combinational blocks only once, when they settle at time zero, and zeroing the
counts at reset marks those blocks as never run.

The points of requests that meet in one cycle are driven by
``top_w1c_collide``, ``top_write_in_apply`` and ``top_cnt_clr_accept``, and
the readout's limit of 8 outstanding bursts by ``top_dma_outstanding``. An APB
access is placed in a chosen cycle by starting its setup phase in the cycle
before. LINE follows the last beat of a line, which the sink holds and then
takes in a chosen cycle, and DMA follows the last write response, which the
memory holds to a chosen cycle, so these two clears are placed by the
specification's timing alone. DONE, STAT and an apply at a line boundary have
no port that shows them in advance. For DONE and STAT the test measures the
event's delay in a first run or line, from the rise of ``o_irq``, and aims the
clear at the same delay in a second one that takes the same cycles. For the
apply, STATUS polled every third cycle places it to within three cycles, and
the staged write then moves one cycle later in each following line until its
read-back shows that it came in or after the apply. The line before read back
as before the apply, so that write met the apply cycle. In one run the
apply's delay after the last gate differed by at least a cycle between two
lines whose last shots had different dither sub-phases, so
``top_write_in_apply`` gives the last shot of every line sub-phase 0.

A misplaced access fails the outcome checks. Each IRQ_STATUS bit is set
before its clear, so ``o_irq`` dips for a cycle if the clear comes a cycle
early, and falls if it comes late or if the clear wins. The CNT_CLR test
cannot tell a lost count from a count one cycle later, because no port shows
the cycle in which a hit is counted. It checks that each counter holds
exactly the counts of the gate cycles after one cycle, the same cycle for
every channel, and that this cycle lies inside every channel's gate. With
these four tests ``make coverage`` hits all 76 bins of the points below.
The sequencer's three restart points (``c_restart_last_line``,
``c_restart_waiting`` and ``c_restart_fire``) are left to
``top_line_count_restart``, which writes EN 0 and then 1 at those points of
a counted run.

The flash-mode points are counted in two places. The sequencer's own points
are bound into ``clm_seq``, like those of the other units: the last coarse and
fine shot of each row as the shot leaves the sequencer, a line held for
credits in each mode, a mode change waiting for the records of the old mode,
and a slot held while ``o_row`` settles on the shot's row. The testbench's
view is kept in ``clm_cover_flash``, which the top-level testbench
instantiates: the shot that fires and its row (from the scoreboard), a mode
change that the test has requested and not yet seen applied, a slot held by
the laser monitor, the stream's ``TVALID``, and the FM-3 pattern, which needs
the dither and ``T0`` of the shots. A line-mode slot is held for the row
select only at the first line after a flash run.

======================================== ======================================================== ===============
Point                                    What it shows                                            Sampled in
======================================== ======================================================== ===============
cg_fe.cp_shift                           A gate started at each of the eight sub-bin shifts of    clm_fe
                                         phase plus T0
clm_cover_fe.c_t0_prev_cycle             A hit moved into the previous gate cycle by the sub-bin  clm_fe
                                         shift of phase plus T0
clm_cover_fe.c_blank_return              A hit of an enabled SPAD removed by blanking             clm_fe
cg_coinc.cp_sub                          An accept at each of the eight sub-phases                clm_coinc
cg_coinc.cp_n                            Accepts at N of 1, of 2 to SPADS - 1 and of SPADS        clm_coinc
cg_coinc.cp_holdoff                      Accepts at holdoff 8, 9 to 31 and 32                     clm_coinc
cg_coinc.cp_window                       Accepts at a window of 2, of 3 to WIN_MAX - 1 and of     clm_coinc
                                         WIN_MAX
clm_cover_coinc.c_window_straddle        An accept that counts a hit of the previous cycle        clm_coinc
clm_cover_coinc.c_accept_back_to_back    Accepts in two consecutive cycles                        clm_coinc
clm_cover_coinc.c_cnt_clr_accept         A counter clear in the cycle of an accept                clm_coinc
cg_peak.cp_zones                         Zone decisions with 0 to ZONES valid zones               clm_peak
clm_cover_peak.c_zone_clip_first         A valid zone that starts before the first coarse bin     clm_peak
clm_cover_peak.c_zone_clip_last          A valid zone that ends past the last coarse bin          clm_peak
clm_cover_peak.c_close_suppressed        A peak less than MIN_SEP after the leading peak, passed  clm_peak_sel
                                         over
clm_cover_peak.c_zones_min_sep           Two valid zones exactly MIN_SEP apart                    clm_peak
cg_lane.cp_groups                        Ambient guard groups usable: none, the first, the        clm_rng_stage_b
                                         second, both
cg_lane.cp_offset                        Centroid numerator negative, zero and positive           clm_rng_stage_b
clm_cover_lane.c_saturated_echo          A valid echo flagged saturated                           clm_rng_stage_b
clm_cover_lane.c_invalid_echo_valid_zone An invalid echo of a valid zone, with no peak or no      clm_rng_stage_b
                                         signal
clm_cover_seq.c_credit_hold              A line start held in line mode because the output buffer clm_seq
                                         lacks room, so the laser is held
clm_cover_seq.c_credit_hold_flash        A flash line start held because the output buffer lacks  clm_seq
                                         room for ``PIXELS`` records
clm_cover_seq.c_apply_running            An apply at a line boundary while EN is set              clm_seq
clm_cover_seq.c_mode_change_queued       An update that changes the mode, pending with no line    clm_seq
                                         running and records of the old mode not yet accepted
clm_cover_seq.c_settle_hold_flash        A flash slot held until ``o_row`` has shown the shot's   clm_seq
                                         row for ``ROW_SETTLE`` cycles
clm_cover_seq.c_settle_hold_line         A line-mode slot held the same way, after a flash run    clm_seq
clm_cover_seq.c_restart_last_line        An EN rise while the last line of a counted run is in    clm_seq
                                         progress
clm_cover_seq.c_restart_waiting          An EN rise while that line's last shot waits out its     clm_seq
                                         dither delay
clm_cover_seq.c_restart_fire             An EN rise in the cycle that last shot fires             clm_seq
cg_seq.cp_last_coarse                    Each row's last coarse shot of a flash line, as it       clm_seq
                                         leaves the sequencer
cg_seq.cp_last_fine                      Each row's last fine shot of a flash line, as it leaves  clm_seq
                                         the sequencer
clm_cover_out.c_stall                    The stream held with TVALID high and TREADY low          clm_out
clm_cover_out.c_stall_last               The last beat of a line held                             clm_out
clm_cover_out.c_stall_long               Four stalled cycles followed by a transfer               clm_out
clm_cover_out.c_final_wait_ready         The next slot written but not final, with queue room and clm_out
                                         the sink ready
clm_cover_regs.c_pslverr                 An access answered with PSLVERR                          clm_regs
clm_cover_regs.c_write_in_apply          A register write in the apply cycle                      clm_regs
clm_cover_regs.c_w1c_clear_collide       An IRQ_STATUS clear in the cycle of the event it clears  clm_regs
cg_regs.cp_w1c_collide                   An IRQ_STATUS write in the cycle of a LINE, DONE, DMA or clm_regs
                                         STAT event
clm_cover_regs.c_arm_busy                An ARM written while the readout is busy, and ignored    clm_regs
cg_bloom.cp_bl_mode                      BL_MODE 0, 1 and 2 taken by an apply                     clm_regs
cg_bloom.cp_bl_radius                    BL_RADIUS 1 and 2 taken by an apply                      clm_regs
cg_dma.cp_end                            A capture ending done, with SLVERR, with DECERR and with clm_dma
                                         an overrun
cg_dma.cp_len                            Bursts of 1, of 2 to 15 and of 16 beats                  clm_dma
clm_cover_dma.c_split_4k                 A burst shortened to end at a 4 KB boundary              clm_dma
clm_cover_dma.c_outstanding_full         Eight bursts outstanding                                 clm_dma
clm_cover_dma.c_aw_stall                 AWVALID held while AWREADY is low                        clm_dma
clm_cover_dma.c_zero_mask                A capture armed with an empty channel mask               clm_dma
clm_cover_stat.c_period_end              A line that completes a statistics period                clm_stat
clm_cover_stat.c_noret_alarm             A NORET alarm raised                                     clm_stat
clm_cover_stat.c_sat_alarm               A SAT alarm raised                                       clm_stat
clm_cover_stat.c_alarm_clear             An alarm cleared by its W1C write                        clm_stat
clm_cover_stat.c_restart_mid_period      A restart with lines of the period already counted       clm_stat
clm_cover_stat.c_period_zero             A line written with STAT_PERIOD at 0                     clm_stat
cg_flash.cp_last_coarse                  Each row's last coarse shot of a flash line              testbench
cg_flash.cp_last_fine                    Each row's last fine shot of a flash line                testbench
clm_cover_flash.c_change_queued          A mode change requested while records wait on the        testbench
                                         stream
clm_cover_flash.c_settle_hold            A slot held until o_row has shown the row for            testbench
                                         ROW_SETTLE cycles
clm_cover_flash.c_fm3_pattern            A row's last coarse shot on T0 0 after the previous      testbench
                                         row's at dither 255 and T0 1023 on the same channel
======================================== ======================================================== ===============

The points of spatial coincidence are taken on the ports of ``clm_spatial``
(``clm_cover_spatial``) and of the detector's confirmation input
(``clm_cover_confirm``), so they hold for any implementation of the stage.
The stage cannot see its channel number, so an edge channel is recognized by
a neighbour input that has never carried a flag since reset. The usable
pairs are cover properties rather than covergroup bins. In a covergroup
bound into the five stages of the unit testbench, Verilator counted a sample
for every instance but took the sampled value from one instance only, so no
pair other than channel 0's was ever counted. The properties of all
instances add up correctly. The
points are counted from the top-level tests, and the table names the test
expected to reach each one.

========================================= ========================================================================================= ===================
Point                                     What it shows                                                                             Expected from
========================================= ========================================================================================= ===================
cg_spatial.cp_mode                        A delayed beat at SP_MODE 0, 1 and 2                                                      top_spatial_random
cg_spatial.cp_sp_win                      A beat with a usable neighbour at SP_WIN 0, 1 to 7 and 8                                  top_spatial_random
clm_cover_spatial.c_one_usable_none       A beat at SP_MODE 1 with neither neighbour usable                                         top_spatial_mask
clm_cover_spatial.c_one_usable_lo         The same with only channel c - 1 usable                                                   top_spatial_edge
clm_cover_spatial.c_one_usable_hi         The same with only channel c + 1 usable                                                   top_spatial_edge
clm_cover_spatial.c_one_usable_both       The same with both usable                                                                 top_spatial_line
clm_cover_spatial.c_both_usable_none      A beat at SP_MODE 2 with neither neighbour usable                                         top_spatial_mask
clm_cover_spatial.c_both_usable_lo        The same with only channel c - 1 usable                                                   top_spatial_skew
clm_cover_spatial.c_both_usable_hi        The same with only channel c + 1 usable                                                   top_spatial_skew
clm_cover_spatial.c_both_usable_both      The same with both usable                                                                 top_spatial_line
clm_cover_spatial.c_flash_row_usable      A flash beat whose row has other usable bits than row 0                                   top_spatial_flash
clm_cover_spatial.c_refused_hit           A position with a hit refused by the stage                                                top_spatial_line
clm_cover_spatial.c_edge_reach_confirm    A position confirmed by a usable neighbour whose nearest flag is exactly SP_WIN bins away top_spatial_random
clm_cover_spatial.c_edge_lo_confirm       Channel 0 confirming a position with a hit from its one neighbour                         top_spatial_edge
clm_cover_spatial.c_edge_hi_confirm       The last channel doing the same                                                           top_spatial_edge
clm_cover_spatial.c_nbr_late_4            A usable neighbour's flag of a beat four cycles after the stage's own                     top_spatial_skew
clm_cover_spatial.c_nbr_early_4           A usable neighbour's flag of a beat four cycles before the stage's own                    top_spatial_skew
cg_confirm.cp_sp_mode                     An accept at SP_MODE 0, 1 and 2                                                           top_spatial_random
clm_cover_confirm.c_refused_hit           A beat into the detector with a refused position that has a hit                           top_spatial_line
clm_cover_confirm.c_accept_beside_refused An accept of a beat in which another position with a hit was refused                      top_spatial_own_hit
clm_cover_confirm.c_beat_all_refused      A beat with hits and every position refused                                               top_spatial_line
========================================= ========================================================================================= ===================

The points of blooming suppression are taken on the ports of the record
packer (``clm_cover_bloom`` bound into ``clm_out``): the lane results, the
final pixels with their marks, the active settings and the stream. The
module keeps the echoes of each pixel as the lanes deliver them, and
judges each final pixel against its neighbours' echoes by the rule of the
specification. A slot that waits on its final pixel while the sink is
ready is counted in ``clm_cover_out.c_final_wait_ready``.

========================================= ========================================================================================= ====================
Point                                     What it shows                                                                             Expected from
========================================= ========================================================================================= ====================
cg_bloom_out.cp_mode                      An echo ranged at BL_MODE 0, 1 and 2                                                      top_bloom_retro_r1
cg_bloom_out.cp_radius                    An echo ranged with blooming suppression on at BL_RADIUS 1 and 2                          top_bloom_retro_r2
clm_cover_bloom.c_mark_edge               A final pixel on channel 0 or NUM_CH - 1 with a marked echo                               top_bloom_retro_r1
clm_cover_bloom.c_tol_pair                A mark by a source exactly 256 * BL_TOL away in range                                     top_bloom_tolerance
clm_cover_bloom.c_ratio_pair              A valid echo exactly 2^BL_SHIFT times fainter than a source within the tolerance          top_bloom_ratio
clm_cover_bloom.c_chain                   A marked echo that is a source and marks a neighbour's echo                               top_bloom_chain
clm_cover_bloom.c_lanes_together          Both lanes delivering in the same cycle with blooming suppression on                      top_bloom_lanes
clm_cover_bloom.c_tuser_stall             A marked beat held with TVALID high and TREADY low                                        top_bloom_chain
========================================= ========================================================================================= ====================

Planted faults
--------------

Thirty one-line faults, drawn once across the units, are run against their
own tests by ``make mutants``. A later draw only adds rows, for a unit that
had none or was built later (``clm_coinc``, ``clm_out``, ``clm_dma`` and
``clm_stat``), and a row leaves the table only when it does not build or its
line is gone. The flash-mode draw added 20 rows, ten in control and ten in
data logic, on the lines that flash mode added or rewrote. Ten more rows
(``m109`` to ``m118``) were placed by hand on the blooming registers, their
clamps, staging and apply, and on the top level's wiring of the blooming
unit, two of them in ``ch1``. Eight were killed by their tests at once.
``m112`` (the sequencer's blooming idle input tied to 1) and ``m113`` (the
unit's lane valid flags crossed) survived, and are now killed after
``top_bloom_apply_idle`` gave its last line a pixel whose last echo is valid
and ``top_bloom_lanes`` was made to see a lane deliver alone. ``m01`` and
``m45`` left the table when the coarse banks got one RAM per row region,
because their lines are gone. The table and the fate of every survivor are
kept with the mutation scripts.

When the merge, limit and staging functions of the register files moved into
one package, three rows moved there with their text and were killed again,
and two rows left the table because the blooming clamps were rewritten to
call the shared limit. A draw over the package and the rewritten lines added
seven rows (``m119`` to ``m125``). Five were killed by ``regs_apb``, and
the two that make a bound test of ``limit`` inclusive were proved
equivalent. With the draw over the blooming unit's registered idle flag
(``m129``, killed by ``bloom_directed``) and ``m01`` and ``m45`` gone with
the row-region RAMs, the table held 114 rows, 58 in control and 56 in data
logic. The CI runs of the whole table on the RTL of commit 715af06 (two
cores and eight) killed 104, proved 8 equivalent and left 2 waived and none
open.

The restart of a counted run moved the lines of the sequencer's eight rows,
which were run again and ended as before, and a draw over the lines that the
restart added gave five rows (``m130`` to ``m134``, four control and one
data), each killed by ``seq_schedule``. The table holds 119 rows, 62 in
control and 57 in data logic. The CI run of the whole table on the RTL of
commit c849cfe killed 109, proved 8 equivalent and left 2 waived and none
open. The table and the fate of every survivor are kept with the mutation
scripts.


Rows m14 and m30 of ``clm_regs`` left the table because the register block
was extended and their lines are gone, and m13 of ``clm_seq`` left it
because flash mode moved the timer's zero test to another line. Row m43 was
added by hand in its place, on that line, and was not drawn. Of the spatial
draw, ``m74`` and ``m75`` fail testbench checks in the first cycles of their
runs. None of the 20 rows of the blooming draw lay on the wiring of the new
blooming settings in the register block or in ``clm_top``, which is where
the ten rows ``m109`` to ``m118`` were placed by hand.

Known issues: history
---------------------

The README lists what is still open. This section keeps the history of
those items that has no other place in this plan, and of some that are
closed, so that a new colleague can see how we got here.

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

The fine histogram decodes its bin and buffer selects in stage 1 and has
one adder per buffer and zone, because its single adder behind a select
over all four buffers missed the clock by 99.1 ps in the default build.

The estimated setup margins move between runs of nearly the same RTL.
Removing two unused ports moved the ch4 estimate from +25 ps to +16 ps, and
its worst path from the APB read to a dead-time sum of a ranging lane,
which synthesis had built as a slow ripple adder.

The register block passed 600 lines of logic with the SPATIAL register and
the usable-neighbour bits, so its staged settings moved to
``clm_regs_settings`` and its usable-neighbour bits to ``clm_regs_usable``.
The split block was proved equivalent to the single module, both flattened,
with Yosys's equivalence passes in the default, ch1, ch32, rows1 and ch24z3
builds. The synthesis and layout figures of the README were taken on the
split block.

Layout
~~~~~~

The covered abstract of the register file is our own repair of the
platform's. With the platform's abstract an earlier netlist of the block
ended with 68 router DRC violations on M4, V4 and M5 (spacing, end-of-line
and shorts), all at the pin edges of the two register files, and the shorts
stopped the final report in extraction. Neither a macro halo of 4 um with a
placement density of 0.55 (378 violations) nor ports kept six tracks apart
on the die's edge (68 violations) cleared them, each counted by the router
in the flow of ``make pnr`` with only those settings changed. The current
netlist has its register files placed elsewhere and routes with no
violation with either abstract.

The layout of the spatial RTL before its word-wide form had 189 endpoints
between its hold slack of 14.8 ps and the repair margin of 20 ps, 53 of
them in the spatial stage's delay line. The endpoints of the present layout
were not counted. A margin of about 25 ps would probably leave 20 ps after
routing, but it was not run.

``make netlist-test`` and ``make netlist-reset`` synthesize the netlist
again before they run, into the folder whose synthesis stages ``make
equiv`` reads as hints. A first ``make equiv`` of the current layout ran
beside them, read stages that were being rewritten, and ended with no
answer after 2,140 s (3,895 registers without a partner). Run alone
afterwards it proved the netlist equivalent in 361 s.

Regressions
~~~~~~~~~~~

The full regression of release 1.2 was run build by build, five builds at
commit a84075f and six at commit ae1fa0e, with the same RTL and test list,
not in one run. The release RTL of 1.2 is that of commit ae1fa0e, and that
of 1.1 is commit 2fb8b73.
