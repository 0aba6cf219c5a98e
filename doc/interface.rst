Clematis-dToF interface specification
=====================================

Clematis-dToF turns the sampled SPAD hits of ``NUM_CH`` receiver channels into
up to ``ZONES`` range echoes per channel and line. In flash mode the same
channels read a receiver array of ``ROWS`` rows in turn, and a line gives the
echoes of every pixel of the array. This document gives everything that can
be seen at the ports and registers of ``clm_top``: port timing, the line
schedule, the arithmetic behind every record field, the register map, the
error cases and reset. A reference model written from this
document alone must produce every record bit for bit.

Build parameters
----------------

The build parameters are set by the macros ``CLM_NUM_CH``, ``CLM_SPADS``,
``CLM_WIN_MAX``, ``CLM_ZONES`` and ``CLM_ROWS`` and can be read back from the
``BUILD`` register. The design is meant to meet every target of this specification in
any build inside the ranges below, and ``clm_top`` refuses any other build at
elaboration with an error that names the parameter. Only the shipped builds
are tested.

========= ======= ============== ======= =======================================
Parameter Default Shipped builds Range   Meaning
========= ======= ============== ======= =======================================
NUM_CH    16      1, 4, 21, 32   1 to 32 Receiver channels
SPADS     16      4, 12          1 to 16 SPADs per channel
WIN_MAX   32      8              2 to 32 Largest coincidence window in fine bins
ZONES     2       1, 3           1 to 3  Echoes per channel and line
ROWS      4       1              1 to 4  Receiver rows read in flash mode
========= ======= ============== ======= =======================================

Each shipped build changes one parameter from the default, except the build
of 21 channels, which also has three zones. It is the largest legal build
with three zones (below) and measures the record bound there. The
other shipped builds keep four rows. A build with
``ROWS = 1`` has no flash mode and none of its storage. Its ``MODE`` field
reads 0 and ignores writes, and ``o_row``, ``PIX_ROW`` and the record's ``ROW``
field are always 0. Two derived numbers are used below: the array has
``PIXELS = ROWS * NUM_CH`` pixels, and ``ROW_BITS`` is ``log2(ROWS)`` rounded
up (2 in the default build, 0 with one row).

``NUM_CH * ZONES`` must also be 64 or less, so a build with three zones has
at most 21 channels. The reason is the record bound of 640 cycles (see
Records). Each of the two ranging lanes serves half of the channels and
ranges one zone every 16 cycles, so the last record of a line leaves about
``16 * ceil(NUM_CH / 2) * ZONES + 36`` cycles after the last fine gate.
Spatial coincidence adds 9 cycles, and blooming suppression holds the last
``BL_RADIUS + 2`` pixels until the last echo is ranged, which adds about
``(BL_RADIUS + 1) * ZONES + 6`` cycles. For 21 channels and three zones that
is about 588 cycles, and for 32 channels and two zones about 569. At 24
channels and three zones it would be about 633, too close to the bound. The
same bound holds in flash mode, because the rows end their fine shots at
least one shot period apart, so only the last row is still being ranged
after the line's last fine gate.

The other limits come from the formats and the timing. A record and the
register map have room for 32 channels, and the ambient reciprocal of the
zone decision is defined for one to three zones. The coincidence detector
keeps window positions in six bits, which holds a window of 32 fine bins. It
also counts the SPADs of each position within one clock cycle, and that has
met 384 MHz with 16 SPADs (``make synth-full``).

Time base
---------

The block runs on one clock, nominally 384 MHz. Cycle *n* is the clock
period that starts at rising edge *n*. A registered output that changes at
edge *n* belongs to cycle *n*, and an input sampled at edge *n+1* belongs to
cycle *n* as well. Each cycle is split into eight sub-phases, the fine bins,
so absolute fine time ``8n + k`` is sub-phase *k* of cycle *n*.

================= ====================================================
Quantity          Value
================= ====================================================
Fine bin          one sub-phase, 1/8 cycle (325.5 ps at 384 MHz)
Coarse bin        one cycle, 8 fine bins
Range gate        768 cycles, gate fine bins 0 to 6143
Shot period P     960 to 65535 cycles
Laser dither      0 to 255 fine bins per shot
Time zero T0      0 to 1023 fine bins per channel (per pixel in flash mode)
Holdoff           8 to 32 fine bins, dead time H = holdoff - 1
Fine zone         96 bins: 32 guard bins, then 64 data bins
Row settle        0 to 255 cycles, ``ROW_SETTLE``
================= ====================================================

Ports
-----

======================= ===== =========================== ==================================
Port                    Dir   Width                       Function
======================= ===== =========================== ==================================
i_clk                   in    1                           Clock
i_rst_n                 in    1                           Synchronous reset, active low
i_spad_hit              in    [NUM_CH][SPADS][8]          SPAD hits, sub-phase 0 earliest
o_laser_fire            out   1                           One-cycle laser fire pulse
o_laser_phase           out   3                           Fire sub-phase, valid with the pulse
o_row                   out   2                           Receiver row (Row select)
i_psel .. i_pprot       in    APB4                        Register slave, 12-bit address
o_prdata                out   32                          Read data
o_pready                out   1                           Ready, low only around reset
o_pslverr               out   1                           Error on an unmapped address
o_tvalid, i_tready      out   1                           Record stream handshake
o_tdata                 out   64                          One record beat
o_tlast                 out   1                           Last beat of a line
o_tuser                 out   1                           BLOOM mark of the beat (Blooming suppression)
o_aw*, o_w*, i_b* ...   mixed AXI4, 128-bit data          Histogram readout master
o_irq                   out   1                           Interrupt, active high
======================= ===== =========================== ==================================

``i_spad_hit[c][s][k]`` high in cycle *n* means that SPAD *s* of channel *c*
fired in absolute fine bin ``8n + k``. A SPAD may be marked in any number of
sub-phases of one cycle.

The histogram readout master is a write-only AXI4 master with 32-bit
addresses and 128-bit data. It has no ID, lock, QoS, region or user signals
(all IDs are zero to the interconnect), and it never reads. ``i_pprot`` is
ignored.

Laser timing and the shot schedule
----------------------------------

A shot timer counts the active shot period P without pause and produces a
shot slot every P cycles. After reset, the first slot falls in cycle
``R + 961``, where cycle *R* is the first cycle with ``i_rst_n`` high, so the
timer always runs a full period of the reset value 960 before the first shot.
Each slot reloads the timer with the period that is active at that slot.

A shot uses a slot. Each shot draws an 8-bit dither *d*. The laser fires in
cycle ``F = S + (d >> 3)``, where *S* is the slot cycle, with
``o_laser_fire`` high in cycle *F* and ``o_laser_phase = d & 7``. The laser
pulse leaves at absolute fine time ``E = 8F + (d & 7) = 8S + d``.

The dither generator is a 16-bit Galois LFSR with the tap mask ``0xB400``.
Each shot uses ``d = state[7:0]`` when ``DITHER_EN`` is set and ``d = 0``
otherwise, and the state then advances once:
``state = (state >> 1) ^ (state[0] ? 0xB400 : 0)``. The state advances on
every shot, whether dither is enabled or not. It is loaded with the active
seed at reset (``0xACE1``) and at every apply of staged settings.

Range gate
~~~~~~~~~~

For channel *c*, the gate of a shot opens at absolute fine time
``G = E + T0[c]`` and lasts 6144 fine bins, so a hit in absolute fine bin *t*
lies in gate fine bin ``g = t - G`` when ``0 <= g <= 6143``. The coarse bin
of *g* is ``g >> 3``. Hits outside the gate are ignored. The gate of channel
*c* ends at the end of absolute fine bin ``G + 6143``, which is the end of
cycle ``(G + 6143) >> 3``.

Because the dither cancels between the laser pulse and the gate, a target at
*x* fine bins of round trip appears in gate bin ``x - T0[c]``.

Line schedule
~~~~~~~~~~~~~

Ranging runs in lines. In line mode a line is ``KC`` coarse shots followed
by ``KF`` fine shots in consecutive slots, and a flash line is given below
(Flash lines). A line starts at a slot only when all of the
following hold, and otherwise the slot passes without a shot:

* ``CTRL.EN`` is set, and the programmed line count has not been reached.
* No staged update is pending.
* The output FIFO has room for the whole line. The FIFO holds two lines of
  records of the active mode, and a line reserves one record per pixel at its
  start (``NUM_CH`` records in line mode and ``PIXELS`` in flash mode). A
  record's room is returned when its last beat is accepted on the stream.

The conditions are taken in the cycle before the slot, so an EN or UPDATE
written in that cycle acts from the next slot, and such an UPDATE is applied
after the line that starts.

The next line can start at the slot after the previous line's last shot, so
with a ready sink the laser fires at every slot. A slot that falls within two
cycles after an apply of staged settings passes without a shot, because the
dither generator reloads then. A stalled sink never loses a
record. The sequencer holds the next line before its first shot instead, and
the laser stops firing until room is returned.

``CTRL.EN`` cleared in mid-line lets the current line finish all its shots
and records. With ``LINE_COUNT = L > 0``, exactly *L* lines run after
``CTRL.EN`` is written from 0 to 1, and ``CTRL.EN`` clears itself and reads 0
from the second cycle after the last shot of line *L* fires. ``LINE_COUNT = 0`` runs without
end.

Lines alternate between two coarse banks, and in line mode between two fine
buffers as well. The first line after reset uses parity 0.

Flash lines
~~~~~~~~~~~

In flash mode (``FLASH.MODE = 1``) the block reads a receiver array of
``ROWS`` rows of ``NUM_CH`` pixels through the same channel inputs, one row
per shot. The block drives the row on ``o_row``. Outside the block the laser
fires that row's emitters and the receiver connects that row's pixels to the
channel inputs. Pixel *p* is the pixel of row *r* on channel *c*, with
``p = r * NUM_CH + c``.

A flash line is ``ROWS * KC`` coarse shots followed by ``ROWS * KF`` fine
shots. Shot *k* of either phase serves row ``k mod ROWS``, so the rows take
turns (0, 1, 2, 3, 0, ...) and each pixel sees ``KC`` coarse and ``KF`` fine
shots, as a channel of a line-mode line does. The dither generator advances
at every shot as in line mode, so each pixel's shots carry the dithers of
those shots. For example, with four rows, ``KC = 2`` and ``KF = 3``, the line
has 20 shots, row 1 takes coarse shots 1 and 5 and fine shots 9, 13 and 17
of the line, and its pixels are ranged from those five shots alone.

Each pixel is processed exactly as a channel of a line-mode line, from its
own row's shots and with its own ``CH_MASK``, ``CH_T0`` and ``CH_CAL``
(Per-pixel settings). Every rule of Channel processing and Ranging
arithmetic therefore applies to the pixel in place of the channel. The
records of one row are those of a line-mode line made of that row's shots
and settings, with ``ROW`` set to the row. The coincidence, blanking, zone
decision, walk and statistics settings are shared by all pixels. Line mode
uses row 0's settings and reports row 0.

Row select
~~~~~~~~~~

``o_row`` is 0 in reset and after it. Its target is the row of the next shot
while a line has shots left to fire, and 0 otherwise. ``o_row`` moves to its
target only in a cycle in which no channel holds a shot, that is no front end
has a shot waiting for its gate or a gate still being taken in. It moves
there no later than the fourth cycle after the end of the last gate of the
shot before. So ``o_row`` never changes while a gate is open, and it shows
the row of a shot from before the shot's slot until every gate of the shot
has ended.

A shot is held until ``o_row`` has shown its row for ``ROW_SETTLE`` cycles.
With *X* the first cycle in which ``o_row`` shows the new row, the shot's
slot is no earlier than cycle ``X + ROW_SETTLE``, and the laser pulse and
every gate of the shot follow the slot as usual. When the hold ends after
the shot timer has expired, the slot is the first cycle after the hold and
the timer reloads there, so slots are never less than P cycles apart.

In flash mode the row changes at every shot, so every shot waits for the
previous shot's gates to end and for the settle time. At the shortest shot
period the last gate of a shot can end only about 32 cycles before the next
slot (dither 255 and ``T0`` 1023 on one row), so a long ``ROW_SETTLE`` can
stretch the spacing of the shots beyond P. After the last shot of a flash line
with no line to follow, ``o_row`` returns to 0 once the last gate has ended,
and the first shot of a later line-mode run waits for row 0 to settle. In a
run that stays in line mode the row never changes, no shot is ever held and
the schedule is exactly as described above.

Channel processing
------------------

All channels work the same way in their own gate time, from the active
settings of the line. In flash mode this section applies to each pixel, with
its row's shots and its own settings (Flash lines). The ``SINGLES`` and
``ACCEPTS`` counters stay per channel and count the pixels of every row.

Front end
~~~~~~~~~

A hit reaches the coincidence detector only if it is in the gate, its SPAD is
enabled in ``CH_MASK``, and its gate bin is at or above ``BLANK``. These
passed hits are counted in the channel's ``SINGLES`` counter, in every shot of
both phases.

Coincidence
~~~~~~~~~~~

Let ``N``, ``W`` and ``holdoff`` be the active coincidence settings. Each gate
fine bin *g* is a candidate position, in increasing order. The detector keeps
a spent boundary *B*, which starts at -1 at every gate start.

* Position *g* is blocked while ``g < A + holdoff`` for the last accept *A*.
* At an unblocked position, SPAD *s* counts if it has a passed hit at some
  bin *t* with ``max(g - W + 1, B + 1) <= t <= g``.
* The position is accepted if at least ``N`` SPADs count, the channel has a
  passed hit at *g* itself, and *g* is confirmed (Spatial coincidence). Its
  timestamp is *g*, and the spent boundary becomes ``B = g + holdoff - 1``.
* A position that fails any of the three terms is not an accept. It moves
  neither *A* nor *B*.

So every hit at or before the last blocked position is spent and never counts
again, and every accept is timestamped at the arrival of the Nth fresh SPAD.
Accepts are at least ``holdoff`` bins apart, so holdoff 8 allows one accept in
every cycle. Each accept is counted in the channel's ``ACCEPTS`` counter.

With ``SP_MODE`` 0 every position is confirmed, and the hit term changes
nothing: the first unblocked position at which ``N`` SPADs count always
holds the hit of the SPAD that made the count reach ``N``. The rule is then
exactly the N-of-M rule alone.

Spatial coincidence
~~~~~~~~~~~~~~~~~~~

A return from a real target lights neighbouring pixels at nearly the same
range, while ambient photons arrive independently in each pixel. With
``SP_MODE`` above 0 a channel accepts a position only when its neighbours
saw a coincidence near the same gate fine bin, which removes most ambient
accepts before they reach either histogram. The settings ``SP_MODE``,
``SP_N`` and ``SP_WIN`` are staged in the ``SPATIAL`` register.

The neighbours of channel *c* are channels *c - 1* and *c + 1*, measured on
the same shot. In flash mode they are the pixels of the same row on those
channels. Rows are measured on different shots and never confirm each other.
All positions below are gate fine bins, each channel counted from its own
gate start, so the comparison is made after each pixel's own ``T0``.

Raw flag. For neighbour *n* and each bin *q* of its gate, the raw flag
``F[n][q]`` is set when at least ``SP_N`` SPADs of *n* have a passed hit
(Front end) at some bin *t* with ``max(0, q - W + 1) <= t <= q``, where
``W`` is the active ``WINDOW``. The raw flag ignores the neighbour's holdoff,
spent boundary and accepts, so it depends only on the neighbour's passed
hits in the same shot.

Usable neighbours. Neighbour *n* is usable for pixel (*r*, *c*) when it
exists (``0 <= n < NUM_CH``), when ``|T0[r][n] - T0[r][c]| <= SKEW_MAX``
with ``SKEW_MAX = 32`` fine bins, and when ``CH_MASK[r][n]`` has at least
``SP_N`` of its ``SPADS`` bits set, all taken from the active settings. A
pixel with *u* usable neighbours needs ``m = min(SP_MODE, u)``
confirmations. So the edge channels 0 and ``NUM_CH - 1`` need their one
neighbour in either mode when it is usable, and a pixel with no usable
neighbour (every pixel of a one-channel build) has ``m = 0``.

Confirmation. Position *g* of channel *c* is confirmed when at least *m* of
its usable neighbours each have ``F[n][q]`` set for some *q* with
``g - SP_WIN <= q <= g + SP_WIN``. A bin *q* outside 0 to 6143 has no flag.
With ``m = 0`` every position is confirmed.

For example, with ``N = 2``, ``W = 32``, ``holdoff`` 8, ``SP_MODE = 1`` and
``SP_WIN = 0``, let two SPADs of channel *c* fire at bins 1000 and 1002 and
the only neighbour flag be set from bin 1020 on. Bin 1002 has two fresh SPADs
but is not confirmed, so it spends nothing. Bin 1020 is confirmed and still
has two SPADs in its window, but channel *c* has no hit at 1020, so there is
no accept there either. Channel *c* accepts only at a bin where it saw a
photon itself.

``ACCEPTS``, the histograms and the statistics count the accepts after these
terms. ``SINGLES`` counts passed hits as before. The pileup correction of
Ranging arithmetic is applied unchanged, although with spatial coincidence on
it is no longer exact (the design description gives the bias).

Latency with spatial coincidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A neighbour's gate can run up to four cycles after a channel's own. With the
active ``SP_MODE`` above 0, every channel therefore evaluates its gate
``SP_DELAY = 9`` cycles later than with ``SP_MODE`` 0, and everything that
follows from an accept moves by those 9 cycles. The delay follows the active
``SP_MODE`` and changes only at an apply, when every started line has been
written to the output FIFO. It is the same in every build and for a pixel
without usable neighbours.

=========================================== ======================= =========================
Item                                        SP_MODE 0               SP_MODE 1 or 2
=========================================== ======================= =========================
Accept counted in ``ACCEPTS``, coarse and    as before               9 cycles later
fine histograms, taps, zone loads and
``fine_ready`` (Verification access)
Passed hit counted in ``SINGLES``           as before               9 cycles later
Readout sees a bank reclaim                 8 cycles after ``G>>3`` 17 cycles after ``G>>3``
Zone decision after the last coarse gate    within 160 cycles       within 160 cycles
Last record after the last fine gate        within 640 cycles       within 640 cycles
Laser, slots, gates and ``o_row``           unchanged               unchanged
=========================================== ======================= =========================

Records and their credits come back 9 cycles later as well, so a line that
waits for room in the output FIFO may start one slot later than it would
with ``SP_MODE`` 0.

Coarse histogram
~~~~~~~~~~~~~~~~

Over the ``KC`` coarse shots of a line, each accept at gate bin *g* adds one
to coarse bin ``c[g >> 3]``, 768 bins of 8 bits. A coarse bin receives at
most one accept per shot, so it cannot overflow.

Zone decision
~~~~~~~~~~~~~

After the last coarse shot each channel picks up to ``ZONES`` returns from
its coarse histogram. All quantities below are integers, and ``>>`` is a
floor shift. ``L`` is ``BOXCAR``, ``k`` is ``CFAR_K`` (unsigned, 4 fraction
bits) and ``S`` is ``MIN_SEP``.

1. Word sums ``ws[w] = c[8w] + ... + c[8w+7]`` for ``w = 0 .. 95``.
2. ``rem`` is the sum of all word sums less the ``2 * ZONES`` largest.
3. Ambient per bin with 8 fraction bits: ``a8 = (rem * R) >> 16``, where
   ``R`` is 22310, 22795 and 23302 for ``ZONES`` 1, 2 and 3, that is
   ``round(2^24 / (768 - 16 * ZONES))``.
4. Boxcar ambient ``A8 = L * a8`` and its root ``q4 = isqrt(A8)``, the floor
   of the square root, which is ``sqrt(A)`` with 4 fraction bits.
5. Threshold ``T8 = A8 + k * q4``, with 8 fraction bits.
6. Boxcar sums ``y[j] = c[j] + ... + c[j+L-1]`` for ``j = 0 .. 767``, with
   bins past 767 reading zero.
7. Position *j* is a peak if ``y[j] > y[j-1]`` and ``y[j] >= y[j+1]``, with
   ``y[-1] = y[768] = 0``.
8. Greedy selection, repeated ``ZONES`` times: take the peak with the largest
   *y* (the lower *j* on a tie) among the peaks at least ``S`` bins from
   every peak already taken. Stop early when none is left.
9. A taken peak becomes a zone only if ``256 * y[j] > T8``.
10. The zones are numbered in increasing *j*. Zone slots without a zone are
    invalid and come last.

A zone's base is ``8j + 4L - 64``, a signed gate fine bin that is never
clamped. The base and guard sum of an invalid slot carry no meaning. Zone bin *i* (0 to 95) is gate fine bin ``base + i``. Bins 0 to 31
are the guard and bins 32 to 95 are data bins 0 to 63, centred on the middle
of the boxcar window. Zone bins outside the gate read zero.

The decision of every channel is complete within 160 cycles of the end of
its last coarse gate, for any histogram content, and always before its next
gate opens. In flash mode the decision of each pixel is complete within 160
cycles of the end of its row's last coarse gate on that channel, and before
the first tap word of the channel's next row (Verification access). Note
that with per-pixel ``T0`` the next row's gate can open about 32 cycles
after the previous row's gate has ended.

Fine histogram
~~~~~~~~~~~~~~

The fine histogram of a line is cleared at its first fine gate. Over the
``KF`` fine shots, each accept at gate bin *g* adds one to bin ``g - base``
of every valid zone whose 96 bins contain *g*. Zones may overlap, and then an
event counts once in each. Each zone also sums the accepts in its guard bins
``32 - H`` to 31, where ``H = holdoff - 1``.

Ranging arithmetic
------------------

Every valid zone of every channel is ranged from its fine histogram
``h[0..95]``. ``LN[n]`` is ``round(4096 * ln(n))`` for ``n = 1 .. 255`` and
``LN[0] = 0``, and ``LN2 = 2839``. ``Kf`` is ``KF``, ``H = holdoff - 1``,
and data bin *d* is zone bin ``i = 32 + d``.

Pileup correction, for ``d = 0 .. 63``:

* ``D[d] = Kf - (h[i-H] + ... + h[i-1])``, the shots still live at bin *i*.
  ``D[d] >= h[i]`` always holds.
* ``r[d] = 0`` when ``D[d] = 0``.
* ``r[d] = LN[D] + LN2`` when ``D[d] > 0`` and ``h[i] = D[d]``. The bin is
  saturated. This is ``ln(2D)``, the estimate for one live shot short of
  full detection, which keeps a bin with few live shots from swamping the
  peak.
* ``r[d] = LN[D] - LN[D - h[i]]`` otherwise.

Values of *r* carry 12 fraction bits.

Ambient: the first group is data bins 0 to 7 and the last group is data bins
56 to 63. A group is usable only if every one of its bins lies inside the
gate (``0 <= base + i <= 6143``), at or above ``BLANK``, and has
``D[d] > 0``. The ambient ``amb`` is the sum of both groups' *r* shifted
right by 4 when both are usable, one group's sum shifted right by 3 when only
that one is, and 0 when neither is.

Peak: the peak bin *p* is the data bin in 2 to 61 with the largest ``r[d]``
among those with ``16 * D[d] >= Kf``, the lowest *d* on a tie. Without such a
bin the echo is not valid.

Then, with ``s[d] = max(r[d] - amb, 0)``:

* ``den = s[p-2] + ... + s[p+2]`` and ``num = -2 s[p-2] - s[p-1] + s[p+1] + 2 s[p+2]``.
* The echo is valid only if the zone is valid, *p* exists and ``den > 0``.
* Centroid ``off = sign(num) * ((|num| * 256) div den)``, truncated toward
  zero, between -512 and 512.
* Intensity ``I = den``, 17 bits with 12 fraction bits.
* Width: the number of data bins 0 to 63 with ``2 * s[d] >= s[p]``.
* Confidence ``min(127, s[p] >> 8)``. The limit is never reached, because
  ``s[p]`` is at most ``LN[255] + LN2 = 25536``, so ``s[p] >> 8`` is at most 99.
* Walk correction, with the table ``WALK[0..31]`` (signed, 8 fraction bits):
  with ``t = I >> 12``, ``walk = WALK[31]`` when ``t >= 31``, and otherwise
  ``walk = WALK[t] + (((WALK[t+1] - WALK[t]) * ((I >> 4) & 255)) >>> 8)``,
  an arithmetic shift.
* Range ``((base + 32 + p) << 8) + off + walk + CH_CAL``, a signed gate fine
  bin with 8 fraction bits, kept in 22 bits two's complement.
* The echo is saturated if any data bin 0 to 63 is saturated, whether the
  echo is valid or not.

An echo that is not valid reports zero range, intensity, width and
confidence. An invalid zone also reports no saturation.

Records
-------

A record is the ``ZONES`` beats of one pixel, echo 0 to ``ZONES - 1``,
which are the zone slots in range order. Records leave in pixel order. A
line-mode line produces exactly ``NUM_CH * ZONES`` beats, channel 0 first,
all with row 0. A flash line produces exactly ``PIXELS * ZONES`` beats,
with row 0's channels in order first, then row 1's, and so on. ``o_tlast`` marks the
last beat of each line, which in flash mode is echo ``ZONES - 1`` of channel
``NUM_CH - 1`` of row ``ROWS - 1``.

========= ======= ===================================================
Bits      Field   Meaning
========= ======= ===================================================
63:62     ROW     Row of the pixel, 0 in line mode
61:57     CHAN    Channel
56:55     ECHO    Echo index, the zone slot
54        VALID   Valid echo
53        SAT     A data bin of the zone was saturated
52:31     RANGE   Signed range, gate fine bins with 8 fraction bits
30:14     INTEN   Intensity, 12 fraction bits
13:7      WIDTH   Width in fine bins, 0 to 64
6:0       CONF    Confidence, 4 fraction bits
========= ======= ===================================================

Each beat also carries one bit on ``o_tuser``, ``BLOOM``, which is set when
blooming suppression marked the echo. It is 0 in every beat of a line ranged
with ``BL_MODE`` 0.

The stream follows AXI4-Stream. ``o_tvalid``, ``o_tdata``, ``o_tlast`` and
``o_tuser`` hold stable from the cycle ``o_tvalid`` rises until the beat is
accepted. ``i_tready`` may be low for any number of cycles.

The last record of a line leaves within 640 cycles of the end of the line's
last fine gate (the latest over the channels) while the sink is ready, in
both modes, with or without spatial coincidence and blooming suppression.

Blooming suppression
--------------------

A retroreflector, such as a road sign, returns so much light that stray
light inside the receiver optics reaches the pixels around it. They then
report faint echoes at the retroreflector's range, a halo of false points.
With ``BL_MODE`` above 0 the block marks such echoes in the records of each
line. The settings ``BL_MODE``, ``BL_RADIUS``, ``BL_SHIFT`` and ``BL_TOL``
are staged in the ``BLOOM`` register, and ``BL_SRC_MIN`` in ``BLOOM_SRC``.
Histograms, ranging, the readout and the statistics do not change.

The rule reads the echoes of a line as ranged (Ranging arithmetic), before
any mark, with the active settings of the line. An echo is a source when it
is valid and either has SAT set or an intensity ``INTEN`` of at least
``BL_SRC_MIN``. Echo *v* of pixel (*r*, *c*) is marked when it is valid and
some source *s* of a pixel (*r*, *c'*) of the same line with
``1 <= |c' - c| <= BL_RADIUS`` has both

* ``|RANGE_v - RANGE_s| <= 256 * BL_TOL``, the ranges taken as signed
  values with their 8 fraction bits, and
* ``INTEN_v * 2^BL_SHIFT < INTEN_s``.

Every echo slot of the neighbour counts, not only its first. The echoes of
one pixel never mark each other, and two equal sources never mark each
other. Only pixels of the same row take part, in flash mode as well, because
the stray light of a shot reaches only the row that was lit. Channels
outside 0 to ``NUM_CH - 1`` do not exist, so the edge channels have
neighbours on one side only, and a one-channel build marks nothing. Because
valid, SAT and intensity are always those before any mark, a marked echo
that is a source still marks its own neighbours, and every mark depends only
on the echoes of the line, whatever the order in which they are ranged.

For example, let ``BL_RADIUS = 1``, ``BL_SHIFT = 1`` and ``BL_SRC_MIN =
200``, with one valid echo on each of channels 8 to 11 at the same range:
channel 8 saturated with ``INTEN`` 4000, then 600, 250 and 100. Channels 8,
9 and 10 are sources. Channel 9 is marked by 8 (1200 < 4000), 10 by 9 (500 <
600) and 11 by 10 (200 < 250), so the marks reach three channels past the
saturated pixel with a radius of one. Channel 8 is not marked, because no
neighbour is more than twice as bright. With ``BL_MODE`` 2 the records of 9
to 11 have ``VALID`` clear, and 11 is still marked.

========= ===============================================================
BL_MODE   Beats of a marked echo
========= ===============================================================
0         Off. ``o_tuser`` is 0, and every beat is as ranged
1         ``o_tuser`` is 1, and every field is as ranged
2         ``o_tuser`` is 1 and ``VALID`` is 0. Every other field keeps its
          ranged value, so software still sees the range and intensity
========= ===============================================================

A pixel is final once every pixel of its row from ``c - BL_RADIUS`` to
``c + BL_RADIUS`` that exists, itself included, has been ranged. A beat can
leave only once its pixel is final, and records still leave in pixel order.
The mark and the ``VALID`` of every beat are settled when its pixel becomes
final and are stored with the beat in the output FIFO, so a later apply
never changes a beat that is already queued. Every line therefore leaves
whole under the settings it was ranged with.

With ``BL_MODE`` above 0 the beats, and what follows from them, come later
than with ``BL_MODE`` 0. The last record of a line leaves about
``(BL_RADIUS + 1) * ZONES + 6`` cycles later, still within the bound of
Records.

============================================= ==============================================
Item                                          With ``BL_MODE`` above 0
============================================= ==============================================
Beats, ``o_tlast`` and the record credits     Later, each beat once its pixel is final
``LINES`` and the ``LINE`` interrupt          Later, with the last beat of the line
``BUSY``, ``DONE`` and the apply              Wait until every pixel of every started line
                                              is final (Staged settings)
Statistics                                    Unchanged, the echoes counted as ranged
Histograms, readout, laser, gates, ``o_row``  Unchanged
============================================= ==============================================

Because credits come back later, a line that waits for room in the output
FIFO may start one slot later than it would with ``BL_MODE`` 0. With
``BL_MODE`` 0 every timing is exactly as the rest of this document gives it.

Histogram readout
-----------------

The readout copies the coarse histograms of one line to memory through the
AXI4 write master. Software writes a base address to ``DMA_BASE`` and a
channel mask to ``DMA_MASK``, and then writes ``DMA_CTRL.ARM``. Base and mask
are taken at the arm, so later writes to them only affect the next capture.

The captured line is the first line whose last coarse shot fires (its
``o_laser_fire`` cycle) after the access phase of the ARM write. In flash
mode that shot is row ``ROWS - 1``'s last coarse shot, shot
``ROWS * KC - 1`` of the line. The capture takes its layout and its bank
from the captured line's last coarse shot, so it copies the line in the mode
the line was measured in, whatever the mode at the arm.

In line mode, for every channel *c* set in the mask, the coarse histogram of
that line (768 bins of 8 bits) is written to the 768 bytes starting at
``DMA_BASE + 768 * c``, bin *j* at byte offset *j*. In flash mode every
masked channel *c* has ``ROWS`` regions, one per pixel, and the coarse
histogram of pixel ``p = r * NUM_CH + c`` is written to the 768 bytes starting at
``DMA_BASE + 768 * p``. With 16 channels, for example, pixel 35 (row 2,
channel 3) lands at ``DMA_BASE + 26880``. Bytes outside the regions of
masked channels are never written.

The copy of a channel starts once its histogram is complete, that is after
its last coarse gate of the line has been accumulated (in flash mode, after
the zone decision of its last row), and reads the idle bank only in cycles
that ranging leaves free, so ranging never waits on the readout. The capture
ends when every burst has received its response.

Transfers
~~~~~~~~~

Every transfer is an INCR burst of 128-bit beats with ``AWSIZE = 4``,
``AWBURST = 1``, ``AWCACHE = 0``, ``AWPROT = 0`` and all 16 ``WSTRB`` bits
set. Each region is cut into bursts in increasing address order:
a burst starts where the previous one ended and has
``min(16, beats left in the region, beats to the next 4 KB boundary)``
beats, so no burst crosses a 4 KB boundary. Addresses wrap at 2^32, which is
also a 4 KB boundary. Channels are taken in increasing channel order, and
two are copied at a time, each from its own bank port. The bursts of the two
channels being copied may interleave, and the copy of a channel may start
before that of a lower one that waits for buffer room. In flash mode a
channel's copy covers its ``ROWS`` regions, and the order of the regions
within a channel is not specified.

* ``AWADDR`` and ``AWLEN`` of a burst are issued only when all of its data
  is held inside the block, so a burst is never left without data.
* W beats follow AW order. The first beat of a burst is never offered before
  its AW, and ``o_wlast`` marks exactly the last beat of each burst.
* At most 8 bursts are outstanding (AW accepted, response not yet taken).
* ``o_bready`` is high whenever the master is out of reset.
* ``o_awvalid`` with its payload, and ``o_wvalid`` with its payload, hold
  stable until accepted.

With a memory that accepts every beat at once, the copy moves 128 bits a
cycle while two channels are being copied. A channel copied alone (the last
of an odd count, or the only one) moves 64 bits a cycle, because its bank
gives one word a cycle. A capture of 32 channels at one coarse and one fine shot a line and
a shot period of 960 cycles completes before any bank is reclaimed. In
flash mode with four rows, a bank stays readable for at least 12 shot
periods between flash lines, so a capture of every pixel at 32 channels,
about 6,200 cycles with a memory that accepts every beat at once, also
completes before its bank is reclaimed at that shot period.

Status and errors
~~~~~~~~~~~~~~~~~

``DMA_STATUS.BUSY`` reads 1 from the cycle after the ARM access phase until
the capture ends. At the end ``BUSY`` falls, ``DONE`` is set and
``ERR`` shows how the capture ended, all in the same cycle, and the ``DMA``
interrupt status bit reads 1 from the next cycle. A capture ends in the
cycle after the handshake of its last write response. A capture that stops
on an overrun ends within a few cycles of the later of its last write
response and the cycle in which the readout sees the reclaim (below). An ARM clears ``DONE``,
``ERR`` and ``DMA_ADDR``.

========= ======== ===============================================================
ERR       Name     Cause
========= ======== ===============================================================
0         OK       Every masked channel written
1         SLVERR   A write response was SLVERR
2         DECERR   A write response was DECERR
3         OVERRUN  A masked channel's bank was reclaimed before its copy ended
========= ======== ===============================================================

On an error response no new burst is issued. Every burst already issued
still sends all its beats and its response is taken, and only then does the
capture end. ``DMA_ADDR`` holds the ``AWADDR`` of the burst that received
the first error response.

A channel's bank is reclaimed when the first coarse gate of the line two
lines after the captured one opens on that channel. If that happens before
every word of a masked channel has been read from the bank, the capture
stops the same way with ``OVERRUN``, and ``DMA_ADDR`` holds the base of that
channel's region, ``DMA_BASE + 768 * c`` (the lowest such channel when
several are lost in one cycle). In flash mode the channel's row regions are
reclaimed together, and ``DMA_ADDR`` holds the base of its row 0 region,
which is the same address. The bank's words are overwritten only once
the accumulator takes the gate's first beat, so the readout sees the
reclaim 8 cycles after cycle ``G >> 3``, the cycle in which that gate opens
(Range gate), or 17 cycles after it with ``SP_MODE`` above 0 (Latency with
spatial coincidence). The first fault that the readout sees decides ``ERR`` and
``DMA_ADDR``, and an error response wins over an overrun seen in the same
cycle. For example, with the gate opening in cycle 1000, an error response
handshaken in cycle 1008 or earlier decides the status, and one in cycle
1009 or later leaves it to the overrun. With ``SP_MODE`` above 0 those
cycles are 1017 and 1018. Data not yet issued when a capture stops is dropped, and
regions that were not completely written hold whatever was there before
or a part of the new data.

A memory that never answers holds the capture, with ``BUSY`` set, until
reset. Ranging is never affected.

Statistics
----------

Each channel input keeps statistics over periods of lines, and in flash
mode its counts take in every row. They count the echoes as ranged, before
blooming suppression, so ``BL_MODE`` never changes them. A period is
``STAT_PERIOD`` lines long, and ``STAT_PERIOD = 0`` stops the statistics,
with every period counter held at zero. A line counts in the period in which
its last record is written into the output FIFO, and every count of that
line counts there too, although its singles and accepts were measured
earlier. So each period holds exactly the whole lines that it counts.

========= ===================================================================
Count     Events of a line, per channel
========= ===================================================================
SINGLES   Passed hits in every gate of the line, as the SINGLES register counts them
ACCEPTS   Coincidence accepts in every gate of the line
NORET     The number of the channel's pixels in the line with none of their ``ZONES`` echoes valid (0 or 1 in line mode, 0 to ``ROWS`` in flash mode)
SAT       The number of the channel's echoes of the line that have SAT set, over every row
========= ===================================================================

The counters are wide enough for a period of 65535 flash lines of 510 shots
per pixel with every SPAD firing in every sub-phase, so they cannot
overflow. SINGLES has ``42 + ROW_BITS`` bits, ACCEPTS ``35 + ROW_BITS``,
NORET ``16 + ROW_BITS`` and SAT ``18 + ROW_BITS`` (44, 37, 18 and 20 bits in
the default build). The per-line counts behind them are widened by
``ROW_BITS`` as well. The counters wrap.

When the line that completes a period is written, every channel's period
counts, with that line included, are copied to its snapshot registers
(``ST_*``) together, the period counters restart from zero and ``PERIODS``
in ``STAT_STATUS`` counts up by one. The snapshots and ``PERIODS`` read the
new values from the third cycle after the line is written, and the ``STAT``
interrupt status bit reads 1 from the fourth. A snapshot stays until the
next period end.
A 64-bit count is read as two words, and software can read ``PERIODS``
before and after to check that no period ended in between.

``ST_AMBIENT`` holds the ambient per coarse bin of the channel's latest
zone decision (``a8`` of the zone decision, 8 fraction bits), updated at
every decision whatever the period. In flash mode that is the decision of
the latest row.

Alarms
~~~~~~

``CH_ALARM[c]`` holds two thresholds for channel *c*, one for NORET and one
for SAT. A threshold of 0 turns its alarm off. At the end of every line
that is counted, a channel whose period count of NORET (or SAT) moves from
below its threshold to at or above it sets its bit in ``ALARM_NORET`` (or
``ALARM_SAT``) from the third cycle after the line is written, and the
``STAT`` interrupt status bit reads 1 from the fourth. An alarm bit stays
set until software writes 1 to it, across period ends. The ``STAT``
interrupt bit covers both the period end and the alarms, and
``STAT_STATUS.PERIODS`` and the alarm registers tell them apart.

Registers
---------

Registers are 32 bits wide at byte offsets in a 4 KB window. Undefined bits
read zero and ignore writes. Writes to read-only registers are ignored
without error. An access to any offset not listed, including an offset whose two low bits
are not zero, the channel and statistics blocks of channels at or above ``NUM_CH`` and the unused
words of those blocks, completes with ``o_pslverr`` high, reads zero and changes nothing.

The APB slave has no wait states: ``o_pready`` is high in every access phase
except around reset. All byte strobes are honoured. A read returns the value
stored at the time of its access phase.

========= ================ ====== ==========================================================
Offset    Register         Access Fields
========= ================ ====== ==========================================================
0x000     ID               RO     0x434C4D01
0x004     BUILD            RO     [7:0] NUM_CH, [15:8] SPADS, [23:16] WIN_MAX, [27:24] ZONES, [30:28] ROWS
0x008     CTRL             RW     [0] EN, [1] UPDATE, [2] CNT_CLR
0x00C     STATUS           RO     [0] BUSY, [1] UPD_PENDING, [31:16] LINES
0x010     IRQ_STATUS       W1C    [0] LINE, [1] DONE, [2] DMA, [3] STAT
0x014     IRQ_ENABLE       RW     [3:0], one bit per IRQ_STATUS bit
0x018     PIX_ROW          RW     [1:0] row of the pixels that CH_MASK, CH_T0 and CH_CAL access
0x01C     SPATIAL          staged [1:0] SP_MODE, [12:8] SP_N, [19:16] SP_WIN
0x020     LINE             staged [7:0] KC, [15:8] KF
0x024     PERIOD           staged [15:0] P
0x028     LINE_COUNT       staged [15:0]
0x02C     DITHER           staged [15:0] SEED, [16] DITHER_EN
0x030     COINC            staged [4:0] N, [13:8] WINDOW, [21:16] HOLDOFF
0x034     BLANK            staged [12:0] blanking limit in gate fine bins
0x038     PEAK             staged [2:0] BOXCAR, [15:8] CFAR_K, [21:16] MIN_SEP
0x03C     FLASH            staged [0] MODE, [15:8] ROW_SETTLE
0x040     STAT_PERIOD      RW     [15:0] lines per statistics period
0x044     STAT_STATUS      RO     [15:0] PERIODS, completed periods, wrapping
0x048     ALARM_NORET      W1C    [NUM_CH-1:0] NORET alarm of each channel
0x04C     ALARM_SAT        W1C    [NUM_CH-1:0] SAT alarm of each channel
0x050     BLOOM            staged [1:0] BL_MODE, [5:4] BL_RADIUS, [11:8] BL_SHIFT, [23:16] BL_TOL
0x054     BLOOM_SRC        staged [16:0] BL_SRC_MIN
0x060     DMA_BASE         RW     [31:4] capture base address, [3:0] read zero
0x064     DMA_MASK         RW     [NUM_CH-1:0] channels to capture
0x068     DMA_CTRL         WO     [0] ARM, reads 0
0x06C     DMA_STATUS       RO     [0] BUSY, [1] DONE, [5:4] ERR
0x070     DMA_ADDR         RO     Failing address of the last capture
0x080+4i  WALK[i]          staged [15:0] signed walk correction, i = 0 .. 31
0x400+32c CH_MASK[c]       staged [SPADS-1:0] SPAD enable of pixel (PIX_ROW, c)
0x404+32c CH_T0[c]         staged [9:0] time zero of pixel (PIX_ROW, c) in fine bins
0x408+32c CH_CAL[c]        staged [15:0] signed calibration offset of pixel (PIX_ROW, c)
0x40C+32c CH_ALARM[c]      RW     [15:0] NORET threshold, [31:16] SAT threshold
0x410+32c SINGLES[c]       RO     Passed hits, 32-bit wrapping
0x414+32c ACCEPTS[c]       RO     Coincidence accepts, 32-bit wrapping
0x800+32c ST_SINGLES_LO[c] RO     Snapshot of SINGLES, bits 31:0
0x804+32c ST_SINGLES_HI[c] RO     Snapshot of SINGLES, bits 41+ROW_BITS:32 in [9+ROW_BITS:0]
0x808+32c ST_ACCEPTS_LO[c] RO     Snapshot of ACCEPTS, bits 31:0
0x80C+32c ST_ACCEPTS_HI[c] RO     Snapshot of ACCEPTS, bits 34+ROW_BITS:32 in [2+ROW_BITS:0]
0x810+32c ST_NORET[c]      RO     [15+ROW_BITS:0] snapshot of NORET
0x814+32c ST_SAT[c]        RO     [17+ROW_BITS:0] snapshot of SAT
0x818+32c ST_AMBIENT[c]    RO     [23:0] latest ambient per coarse bin, 8 fraction bits
========= ================ ====== ==========================================================

Field details, with reset values and legal ranges:

============ ======= ============ ===============================================
Field        Reset   Legal        Notes
============ ======= ============ ===============================================
EN           0       0, 1         Ranging enable, cleared at the end of a counted run
UPDATE       0       \-           Write 1 to request an apply, reads 1 while pending
CNT_CLR      0       \-           Write 1 to clear SINGLES and ACCEPTS, reads 0
BUSY         0       \-           A line is running or a started line has records left, final or not
LINES        0       \-           Lines whose last beat was accepted, wrapping
KC           8       1 to 255     Coarse shots of each pixel per line
KF           32      1 to 255     Fine shots of each pixel per line
P            960     960 to 65535 Shot period in cycles
LINE_COUNT   0       any          Lines per run, 0 runs without end
SEED         0xACE1  1 to 65535   LFSR seed
DITHER_EN    0       0, 1         Per-shot dither enable
N            2       1 to SPADS   Coincidence count
WINDOW       8       2 to WIN_MAX Coincidence window in fine bins
HOLDOFF      8       8 to 32      Accept spacing in fine bins
BLANK        0       0 to 6143    Gate bins below this are blanked
BOXCAR       2       1 to 4       Boxcar length L in coarse bins
CFAR_K       0x30    any          Threshold factor k, 4 fraction bits
MIN_SEP      16      8 to 63      Minimum peak separation S in coarse bins
MODE         0       0, 1         0 line mode, 1 flash mode. Reads 0 and ignores writes when ROWS = 1
ROW_SETTLE   16      0 to 255     Cycles o_row must show a shot's row before its slot
PIX_ROW      0       0 to ROWS-1  Acts at once. A write at or above ROWS stores ROWS - 1
SP_MODE      0       0 to 2       0 off, 1 one neighbour, 2 both neighbours (Spatial coincidence)
SP_N         2       1 to SPADS   SPADs a neighbour's raw flag needs
SP_WIN       4       0 to 8       Confirmation reach in fine bins on each side
BL_MODE      0       0 to 2       0 off, 1 mark, 2 mark and clear VALID (Blooming suppression)
BL_RADIUS    1       1 to 2       Neighbour reach in channels
BL_SHIFT     2       1 to 8       A marked echo is fainter than its source by more than 2^BL_SHIFT
BL_TOL       4       any          Range tolerance in fine bins, 0 to 255
BL_SRC_MIN   0x8000  any          Source intensity, in units of INTEN (12 fraction bits)
WALK[i]      0       any          Signed, 8 fraction bits, fine bins
CH_MASK      all 1   any          Bit s enables SPAD s
CH_T0        0       0 to 1023    Time zero in fine bins
CH_CAL       0       any          Signed, 8 fraction bits, fine bins
STAT_PERIOD  0       any          Lines per statistics period, 0 stops the statistics
CH_ALARM     0       any          A threshold of 0 turns its alarm off
DMA_BASE     0       any          Bits 3:0 are zero, so the base is 16-byte aligned
DMA_MASK     0       any          Bits at or above NUM_CH read zero
ARM          \-       \-           Write 1 to arm a capture, reads 0
DMA_STATUS   0       \-           BUSY, DONE and ERR of the last capture
DMA_ADDR     0       \-           Failing address, valid when ERR is not 0
============ ======= ============ ===============================================

Staged settings
~~~~~~~~~~~~~~~

Every ranging setting (the registers marked staged) has a staging copy,
which APB writes and reads, and an active copy, which the units use. A write
to ``CTRL.UPDATE`` requests an apply. The apply happens at once, in the
cycle after the write, when the block is not busy. Otherwise the current
line finishes, no new line starts, and the apply waits until every record
of the started lines has been written to the output FIFO and, with
``BL_MODE`` above 0, every pixel of those lines is final (Blooming
suppression). It happens in the cycle after the last of these. A line is
written into the output FIFO at least two cycles before its last beat is
first shown. So a line is always ranged and marked with the settings it was
measured with. This holds for every apply, also one requested after the last
line of a run or after ``CTRL.EN`` was cleared, while records of the last
line are still being ranged.

At the apply, every staged field is clamped to its legal range (below the
minimum to the minimum, above the maximum to the maximum, SEED 0 to 1), the
clamped value becomes active and is written back to the staging copy. A
field can therefore be written byte by byte with any intermediate value, and
reads show the written value until the apply and the clamped value after it.
The apply also reloads the LFSR with the seed.

An apply that changes ``MODE`` also waits until every output credit has
come back, that is until every record of every started line has been
accepted on the stream and the output FIFO is empty. A pending apply that
changes the mode therefore waits for the sink. An apply that leaves ``MODE``
unchanged follows the rule above exactly.

Per-pixel settings
~~~~~~~~~~~~~~~~~~

``CH_MASK``, ``CH_T0`` and ``CH_CAL`` are kept per pixel, with a staging and
an active copy for each of the ``PIXELS`` pixels. The channel block at
``0x400 + 32c`` reaches pixel (``PIX_ROW``, *c*) for these three registers,
so software selects a row in ``PIX_ROW`` and then writes that row's
channels. ``PIX_ROW`` is not staged and acts from the access after its
write. One apply makes every pixel's staging copy active. Every pixel resets
to the values given above (every SPAD enabled, ``T0`` 0 and ``CAL`` 0).
``CH_ALARM``, ``SINGLES`` and ``ACCEPTS`` stay per channel and ignore
``PIX_ROW``.

Interrupts
~~~~~~~~~~

``LINE`` reads 1 from the second cycle after the cycle in which the last
beat of a line is accepted. ``BUSY`` reads 0 from the third cycle after the
last beat of the last started line is accepted, and ``DONE`` reads 1 from
the cycle after the first cycle in which ``BUSY`` reads 0. ``DMA`` and
``STAT`` are set as the histogram readout and statistics sections say.
``o_irq`` is the registered OR of the status bits that are enabled, so it
rises in the cycle after a bit and its enable are both set.

Requests that meet
~~~~~~~~~~~~~~~~~~

================================================= ================================================
Case                                              Outcome
================================================= ================================================
APB write to a staged register in the apply cycle The active copy gets the clamped value from before the write. In staging, the written byte lanes take the written bytes and the others the clamped value.
UPDATE written in the apply cycle                 The apply happens and UPDATE stays pending for the next one.
IRQ_STATUS bit cleared as its event recurs        The event wins and the bit stays set.
CNT_CLR while a counter counts                    The clear wins. The counters read zero from the second cycle after the access phase, and the count that would have first shown in that cycle is lost.
Register written in mid-gate                      Only staging changes, so the gate is not affected.
Apply that changes SP_MODE                        Every started line has been written to the output FIFO, so no gate is evaluated partly with each latency.
EN written 0 in mid-line                          The line completes with all its records.
EN written 0 and then 1 within one line           The line completes, and a new run of LINE_COUNT lines starts at the next slot, also when the line was the last of the old run. A 1 written in the access phase of the cycle in which the old run's last shot fires, or of the cycle after it, is lost to the self-clear.
ARM written while DMA_STATUS.BUSY reads 1         Ignored, and the running capture goes on. This includes an ARM in the last cycle of a capture.
ARM with DMA_MASK of zero                         No transfer. DONE with ERR 0 reads from the second cycle after the access phase, and the DMA interrupt status bit from the third.
ARM in the cycle a channel's bank completes       The captured line is chosen by its last coarse shot, so the bank completing changes nothing.
DMA_BASE or DMA_MASK written during a capture     The capture keeps the values taken at its arm.
DMA_STATUS read in the cycle it changes           The read returns the value before the change.
Error response and overrun in the same cycle      The error response decides ERR and DMA_ADDR. The readout sees the overrun 8 cycles after the reclaiming gate opens, or 17 with SP_MODE above 0.
Accumulator and readout on one coarse bank        The accumulator wins, and the readout waits for a free cycle.
STAT_PERIOD written                               The period restarts. From the cycle after the access phase the line count and the period counts are zero, and a line written in that cycle counts in the new period. A line written in the access phase itself belongs to the old period, so it is dropped with it unless it completes it.
Period end in the cycle of a snapshot read        The read returns the old snapshot.
Period end in the cycle of CNT_CLR                Independent. CNT_CLR clears only SINGLES and ACCEPTS.
Period end in the cycle STAT_PERIOD is written    The period ends with its snapshot and interrupt, and the restart follows.
Alarm raised in the cycle its bit is cleared      The alarm wins and the bit stays set.
Event in the cycle its period count restarts      Counts wait in per-line counts until their line is written, so a restart or period end never loses or splits a line.
Mode change applied with records queued           The apply waits until every credit is back and the FIFO is empty, so every record of the old mode leaves first, in order.
ARM across a mode change                          The capture copies the captured line in the mode it was measured in, taken with the bank from the line's last coarse shot.
UPDATE during a flash line                        Only staging changes. The line completes with its own settings, and the apply follows the drain rule, and the empty-FIFO rule as well if MODE changes.
Reset during a flash line                         As in line mode, everything returns to reset values. ``o_row`` is 0 from the cycle after the first rising edge that samples ``i_rst_n`` low, like the laser pin (Reset).
PIX_ROW written between two channel accesses      Each access uses the PIX_ROW value stored at its access phase.
Apply with BL_MODE above 0 and lines unfinished   The apply waits until every pixel of every started line is final, so every record leaves once and in order, marked under the settings of its own line.
BL_MODE changed with beats queued                 Queued beats keep the mark and VALID stored with them. A line ranged with BL_MODE 0 leaves with o_tuser 0, and one ranged with BL_MODE 2 leaves with its marked beats' VALID clear, whatever the mode at the time the beat leaves.
Both lanes deliver neighbouring pixels' echoes    The pair is compared like any other, and the outcome is the rule's.
Register write to BLOOM or BLOOM_SRC in mid-line  Only staging changes. The line is marked with its own settings.
================================================= ================================================

Error and limit cases
---------------------

========================================= ========================================================
Case                                      Outcome
========================================= ========================================================
Sink not ready                            The FIFO absorbs up to two lines of the active mode, then lines are held before their first shot
Row not yet settled                       The shot is held until o_row has shown its row for ROW_SETTLE cycles
PIX_ROW written at or above ROWS          ROWS - 1 is stored
No taken peak above the threshold         Zone slot invalid, echo reported with VALID clear
Zone with no peak candidate or den = 0    Echo reported with VALID clear
Bin with every live shot detected         r = ln(2D), SAT set on the echo
Bin with no live shot (D = 0)             r = 0, no saturation
Zone past a gate edge or below BLANK      Those bins read zero, the ambient group is dropped, range still reported
Out-of-range setting                      Clamped at the apply
Neighbour T0 more than 32 bins away       The neighbour is not usable, and confirmation needs only the other
Neighbour with fewer than SP_N SPADs      The neighbour is not usable, and confirmation needs only the other
Pixel with no usable neighbour            Every position is confirmed, with the latency of the active SP_MODE
Unmapped address                          PSLVERR, read data zero, no effect
Reset in mid-gate or mid-stream           Everything returns to reset values, records in flight are lost
========================================= ========================================================

Reset
-----

``i_rst_n`` is sampled at the rising edge. While it is low every register
returns to its reset value, every line, histogram and record in flight is
dropped, and the ports are closed: ``o_pready``, ``o_tvalid``,
``o_laser_fire``, ``o_awvalid``, ``o_wvalid`` and ``o_bready`` are low, and
``o_row`` is 0, from the cycle after the first rising edge that samples
``i_rst_n`` low. While
the reset leaves the pipeline they stay low up to and including cycle
``R + 2``, where cycle *R* is the first with ``i_rst_n`` high, and
``o_pready`` rises in cycle ``R + 3``. An APB access started in the first
cycle after reset is therefore held with wait states until ``o_pready``
rises. A sink on the record stream shares the block's reset, so
a line cut by reset is discarded on both sides. The memory interconnect
shares it as well, so a capture in flight is dropped. A burst cut by reset is
discarded by the interconnect, no response is expected for it, and the memory
may hold part of its data. The readout status, the statistics counters,
snapshots, ``PERIODS`` and alarms clear with every other register, so a read
in the first cycle after reset returns reset values. The shot timer restarts, and
the first slot falls 961 cycles after ``i_rst_n`` rises.

Verification access
-------------------

The testbench may observe these internal signals by hierarchical reference.
They are part of this specification and keep their names and timing.

======================================= ===============================================
Signal in clm_top                       Meaning
======================================= ===============================================
``zone_load[c]``                        One-cycle pulse when channel c's zone decision is loaded
``g_chan[c].u_chan.zones``              The zone set, valid with ``zone_load[c]`` (valid bits, bases)
``g_chan[c].u_chan.tap_valid``          Final coarse word written in the last coarse shot
``g_chan[c].u_chan.tap_addr``           Its word index 0 to 95
``g_chan[c].u_chan.tap_data``           Its eight bins, bin ``8w + k`` in bits ``8k+7:8k``
``g_chan[c].u_chan.tap_row``            The row of the tap word, 0 in line mode
``g_chan[c].u_chan.zone_row``           The row of the zone set loaded with ``zone_load[c]``
``fine_ready[c]``                       Channel c's fine histogram is complete and waits for ranging
``fine_info[c]``                        Its flash flag, row, parity, zone set and guard sums
``rd_zone[c]``, ``rd_idx_a[c]``         Lane read of four zone bins starting at the index
``rd_bins_a[c]``                        The four bins, one cycle after the read
``fine_done[c]``                        Pulse when the lane has finished with channel c
``res_valid[l]``, ``res[l]``            Echo delivered by lane *l*, as ranged (``lane_res_t``, one zone slot)
``bl_final_valid``, ``bl_final``        Pixel handed to the record packer as final, with its marks (``bl_final_t``)
======================================= ===============================================

Every final word of the last coarse shot passes the tap exactly once, so the
taps give the whole coarse histogram. In flash mode this holds for each
row's last coarse shot, and each row's zone set is loaded within 160 cycles
of the end of that row's gate and before the channel's first tap word of the
next row. A channel keeps each row's fine histogram until the next line's
first fine shot of that row, and when several rows wait for ranging,
``fine_ready[c]`` presents the oldest first. A lane reads every data bin of every
valid zone through port A while the channel is ready. While ``fine_ready[c]``
is high, port A of channel c returns the bins addressed in one cycle in the
next, whichever channel the lane is serving.
