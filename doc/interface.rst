Clematis-dToF interface specification
=====================================

Clematis-dToF turns the sampled SPAD hits of ``NUM_CH`` receiver channels into
up to ``ZONES`` range echoes per channel and line. This document gives
everything that can be seen at the ports and registers of ``clm_top``: port
timing, the line schedule, the arithmetic behind every record field, the
register map, the error cases and reset. A reference model written from this
document alone must produce every record bit for bit.

Build parameters
----------------

The build parameters are set by the macros ``CLM_NUM_CH``, ``CLM_SPADS``,
``CLM_WIN_MAX`` and ``CLM_ZONES`` and can be read back from the ``BUILD``
register. The design is meant to meet every target of this specification in
any build inside the ranges below, and ``clm_top`` refuses any other build at
elaboration with an error that names the parameter. Only the shipped builds
are tested.

========= ======= ============== ======= =======================================
Parameter Default Shipped builds Range   Meaning
========= ======= ============== ======= =======================================
NUM_CH    16      1, 4, 32       1 to 32 Receiver channels
SPADS     16      4, 12          1 to 16 SPADs per channel
WIN_MAX   32      8              2 to 32 Largest coincidence window in fine bins
ZONES     2       1, 3           1 to 3  Echoes per channel and line
========= ======= ============== ======= =======================================

``NUM_CH * ZONES`` must also be 72 or less, so a build with three zones has
at most 24 channels. The reason is the record bound of 640 cycles (see
Records). Each of the two ranging lanes serves half of the channels and
ranges one zone every 16 cycles, so the last record of a line leaves about
``16 * ceil(NUM_CH / 2) * ZONES + 36`` cycles after the last fine gate. For
24 channels and three zones that is 612 cycles, and 25 or 26 channels would
take 660.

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
Time zero T0      0 to 1023 fine bins per channel
Holdoff           8 to 32 fine bins, dead time H = holdoff - 1
Fine zone         96 bins: 32 guard bins, then 64 data bins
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
i_psel .. i_pprot       in    APB4                        Register slave, 12-bit address
o_prdata                out   32                          Read data
o_pready                out   1                           Ready, low only around reset
o_pslverr               out   1                           Error on an unmapped address
o_tvalid, i_tready      out   1                           Record stream handshake
o_tdata                 out   64                          One record beat
o_tlast                 out   1                           Last beat of a line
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

Ranging runs in lines. A line is ``KC`` coarse shots followed by ``KF`` fine
shots in consecutive slots. A line starts at a slot only when all of the
following hold, and otherwise the slot passes without a shot:

* ``CTRL.EN`` is set, and the programmed line count has not been reached.
* No staged update is pending.
* The output FIFO has room for the whole line. The FIFO holds two lines of
  records, and a line reserves ``NUM_CH`` records at its start. A record's
  room is returned when its last beat is accepted on the stream.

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

Lines alternate between two coarse banks and two fine buffers. The first line
after reset uses parity 0.

Channel processing
------------------

All channels work the same way in their own gate time, from the active
settings of the line.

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
* The position is accepted if at least ``N`` SPADs count. Its timestamp is
  *g*, and the spent boundary becomes ``B = g + holdoff - 1``.

So every hit at or before the last blocked position is spent and never counts
again, and every accept is timestamped at the arrival of the Nth fresh SPAD.
Accepts are at least ``holdoff`` bins apart, so holdoff 8 allows one accept in
every cycle. Each accept is counted in the channel's ``ACCEPTS`` counter.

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
gate opens.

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
* Confidence ``min(255, s[p] >> 8)``.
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

Every line produces exactly ``NUM_CH * ZONES`` beats on the stream: channel 0
first, and within a channel echo 0 to ``ZONES - 1``, which are the zone slots
in range order. ``o_tlast`` marks the last beat of each line. A record is the
``ZONES`` beats of one channel.

========= ======= ===================================================
Bits      Field   Meaning
========= ======= ===================================================
63:59     CHAN    Channel
58:57     ECHO    Echo index, the zone slot
56        VALID   Valid echo
55        SAT     A data bin of the zone was saturated
54        \-      Reserved, zero
53:32     RANGE   Signed range, gate fine bins with 8 fraction bits
31:15     INTEN   Intensity, 12 fraction bits
14:8      WIDTH   Width in fine bins, 0 to 64
7:0       CONF    Confidence, 4 fraction bits
========= ======= ===================================================

The stream follows AXI4-Stream. ``o_tvalid``, ``o_tdata`` and ``o_tlast``
hold stable from the cycle ``o_tvalid`` rises until the beat is accepted.
``i_tready`` may be low for any number of cycles.

The last record of a line leaves within 640 cycles of the end of the line's
last fine gate (the latest over the channels) while the sink is ready.

Histogram readout
-----------------

The readout copies the coarse histograms of one line to memory through the
AXI4 write master. Software writes a base address to ``DMA_BASE`` and a
channel mask to ``DMA_MASK``, and then writes ``DMA_CTRL.ARM``. Base and mask
are taken at the arm, so later writes to them only affect the next capture.

The captured line is the first line whose last coarse shot fires (its
``o_laser_fire`` cycle) after the access phase of the ARM write. For every
channel *c* set in the mask, the coarse histogram of that line (768 bins of
8 bits) is written to the 768 bytes starting at ``DMA_BASE + 768 * c``, bin
*j* at byte offset *j*. Bytes outside the regions of masked channels are
never written. The copy of a channel starts once its histogram is complete,
that is after its last coarse gate of the line has been accumulated, and
reads the idle bank only in cycles that ranging leaves free, so ranging
never waits on the readout. The capture ends when every burst has received
its response.

Transfers
~~~~~~~~~

Every transfer is an INCR burst of 128-bit beats with ``AWSIZE = 4``,
``AWBURST = 1``, ``AWCACHE = 0``, ``AWPROT = 0`` and all 16 ``WSTRB`` bits
set. Each channel's region is cut into bursts in increasing address order:
a burst starts where the previous one ended and has
``min(16, beats left in the region, beats to the next 4 KB boundary)``
beats, so no burst crosses a 4 KB boundary. Addresses wrap at 2^32, which is
also a 4 KB boundary. Channels are taken in increasing channel order, and
two are copied at a time, each from its own bank port. The bursts of the two
channels being copied may interleave, and the copy of a channel may start
before that of a lower one that waits for buffer room.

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
a shot period of 960 cycles completes before any bank is reclaimed.

Status and errors
~~~~~~~~~~~~~~~~~

``DMA_STATUS.BUSY`` reads 1 from the cycle after the ARM access phase until
the capture ends. At the end ``BUSY`` falls, ``DONE`` is set and
``ERR`` shows how the capture ended, all in the same cycle, and the ``DMA``
interrupt status bit reads 1 from the next cycle. A capture ends in the
cycle after the handshake of its last write response. A capture that stops
on an overrun ends within a few cycles of the later of the reclaim and its
last write response. An ARM clears ``DONE``,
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
several are lost in one cycle). The first fault of a capture decides
``ERR`` and ``DMA_ADDR``, and an error response wins over an overrun seen in
the same cycle. Data not yet issued when a capture stops is dropped, and
regions that were not completely written hold whatever was there before
or a part of the new data.

A memory that never answers holds the capture, with ``BUSY`` set, until
reset. Ranging is never affected.

Statistics
----------

Each channel keeps statistics over periods of lines. A period is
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
NORET     1 when none of the channel's ``ZONES`` echoes of the line is valid
SAT       The number of the channel's echoes of the line that have SAT set
========= ===================================================================

The counters are wide enough for a period of 65535 lines of 510 shots with
every SPAD firing in every sub-phase (SINGLES 42 bits, ACCEPTS 35 bits,
NORET 16 bits and SAT 18 bits), so they cannot overflow. They wrap.

When the line that completes a period is written, every channel's period
counts, with that line included, are copied to its snapshot registers
(``ST_*``) in one cycle, the period counters restart from zero, ``PERIODS``
in ``STAT_STATUS`` counts up by one and the ``STAT`` interrupt status bit
reads 1 from the next cycle. A snapshot stays until the next period end.
A 64-bit count is read as two words, and software can read ``PERIODS``
before and after to check that no period ended in between.

``ST_AMBIENT`` holds the ambient per coarse bin of the channel's latest
zone decision (``a8`` of the zone decision, 8 fraction bits), updated at
every decision whatever the period.

Alarms
~~~~~~

``CH_ALARM[c]`` holds two thresholds for channel *c*, one for NORET and one
for SAT. A threshold of 0 turns its alarm off. At the end of every line
that is counted, a channel whose period count of NORET (or SAT) moves from
below its threshold to at or above it sets its bit in ``ALARM_NORET`` (or
``ALARM_SAT``), and the ``STAT`` interrupt status bit reads 1 from the next
cycle. An alarm bit stays set until software writes 1 to it, across period
ends. The ``STAT`` interrupt bit covers both the period end and the alarms,
and ``STAT_STATUS.PERIODS`` and the alarm registers tell them apart.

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
0x004     BUILD            RO     [7:0] NUM_CH, [15:8] SPADS, [23:16] WIN_MAX, [27:24] ZONES
0x008     CTRL             RW     [0] EN, [1] UPDATE, [2] CNT_CLR
0x00C     STATUS           RO     [0] BUSY, [1] UPD_PENDING, [31:16] LINES
0x010     IRQ_STATUS       W1C    [0] LINE, [1] DONE, [2] DMA, [3] STAT
0x014     IRQ_ENABLE       RW     [3:0], one bit per IRQ_STATUS bit
0x020     LINE             staged [7:0] KC, [15:8] KF
0x024     PERIOD           staged [15:0] P
0x028     LINE_COUNT       staged [15:0]
0x02C     DITHER           staged [15:0] SEED, [16] DITHER_EN
0x030     COINC            staged [4:0] N, [13:8] WINDOW, [21:16] HOLDOFF
0x034     BLANK            staged [12:0] blanking limit in gate fine bins
0x038     PEAK             staged [2:0] BOXCAR, [15:8] CFAR_K, [21:16] MIN_SEP
0x040     STAT_PERIOD      RW     [15:0] lines per statistics period
0x044     STAT_STATUS      RO     [15:0] PERIODS, completed periods, wrapping
0x048     ALARM_NORET      W1C    [NUM_CH-1:0] NORET alarm of each channel
0x04C     ALARM_SAT        W1C    [NUM_CH-1:0] SAT alarm of each channel
0x060     DMA_BASE         RW     [31:4] capture base address, [3:0] read zero
0x064     DMA_MASK         RW     [NUM_CH-1:0] channels to capture
0x068     DMA_CTRL         WO     [0] ARM, reads 0
0x06C     DMA_STATUS       RO     [0] BUSY, [1] DONE, [5:4] ERR
0x070     DMA_ADDR         RO     Failing address of the last capture
0x080+4i  WALK[i]          staged [15:0] signed walk correction, i = 0 .. 31
0x400+32c CH_MASK[c]       staged [SPADS-1:0] SPAD enable
0x404+32c CH_T0[c]         staged [9:0] time zero in fine bins
0x408+32c CH_CAL[c]        staged [15:0] signed calibration offset
0x40C+32c CH_ALARM[c]      RW     [15:0] NORET threshold, [31:16] SAT threshold
0x410+32c SINGLES[c]       RO     Passed hits, 32-bit wrapping
0x414+32c ACCEPTS[c]       RO     Coincidence accepts, 32-bit wrapping
0x800+32c ST_SINGLES_LO[c] RO     Snapshot of SINGLES, bits 31:0
0x804+32c ST_SINGLES_HI[c] RO     Snapshot of SINGLES, bits 41:32 in [9:0]
0x808+32c ST_ACCEPTS_LO[c] RO     Snapshot of ACCEPTS, bits 31:0
0x80C+32c ST_ACCEPTS_HI[c] RO     Snapshot of ACCEPTS, bits 34:32 in [2:0]
0x810+32c ST_NORET[c]      RO     [15:0] snapshot of NORET
0x814+32c ST_SAT[c]        RO     [17:0] snapshot of SAT
0x818+32c ST_AMBIENT[c]    RO     [23:0] latest ambient per coarse bin, 8 fraction bits
========= ================ ====== ==========================================================

Field details, with reset values and legal ranges:

============ ======= ============ ===============================================
Field        Reset   Legal        Notes
============ ======= ============ ===============================================
EN           0       0, 1         Ranging enable, cleared at the end of a counted run
UPDATE       0       \-           Write 1 to request an apply, reads 1 while pending
CNT_CLR      0       \-           Write 1 to clear SINGLES and ACCEPTS, reads 0
BUSY         0       \-           A line is running or a started line has records left
LINES        0       \-           Lines whose last beat was accepted, wrapping
KC           8       1 to 255     Coarse shots per line
KF           32      1 to 255     Fine shots per line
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
cycle after the write, when the block is not busy. While a run is going on,
the current line finishes, no new line starts, and the apply happens when
every record of the started lines has been written to the output FIFO, so a
line is always ranged with the settings it was measured with.

At the apply, every staged field is clamped to its legal range (below the
minimum to the minimum, above the maximum to the maximum, SEED 0 to 1), the
clamped value becomes active and is written back to the staging copy. A
field can therefore be written byte by byte with any intermediate value, and
reads show the written value until the apply and the clamped value after it.
The apply also reloads the LFSR with the seed.

Interrupts
~~~~~~~~~~

``LINE`` reads 1 from the second cycle after the cycle in which the last
beat of a line is accepted. ``DONE`` reads 1 from the cycle after the first
cycle in which ``BUSY`` reads 0. ``DMA`` and ``STAT`` are set as the
histogram readout and statistics sections say. ``o_irq`` is the registered OR of the status bits that are
enabled, so it rises in the cycle after a bit and its enable are both set.

Requests that meet
~~~~~~~~~~~~~~~~~~

================================================= ================================================
Case                                              Outcome
================================================= ================================================
APB write to a staged register in the apply cycle The active copy gets the clamped value from before the write. In staging, the written byte lanes take the written bytes and the others the clamped value.
UPDATE written in the apply cycle                 The apply happens and UPDATE stays pending for the next one.
IRQ_STATUS bit cleared as its event recurs        The event wins and the bit stays set.
CNT_CLR while a counter counts                    The clear wins and that cycle's count is lost.
Register written in mid-gate                      Only staging changes, so the gate is not affected.
EN written 0 in mid-line                          The line completes with all its records.
EN written 0 and then 1 within one line           The line completes, and the run continues at the next slot.
ARM written while DMA_STATUS.BUSY reads 1         Ignored, and the running capture goes on. This includes an ARM in the last cycle of a capture.
ARM with DMA_MASK of zero                         No transfer. DONE with ERR 0 reads from the second cycle after the access phase, with the DMA interrupt.
ARM in the cycle a channel's bank completes       The captured line is chosen by its last coarse shot, so the bank completing changes nothing.
DMA_BASE or DMA_MASK written during a capture     The capture keeps the values taken at its arm.
DMA_STATUS read in the cycle it changes           The read returns the value before the change.
Error response and overrun in the same cycle      The error response decides ERR and DMA_ADDR.
Accumulator and readout on one coarse bank        The accumulator wins, and the readout waits for a free cycle.
STAT_PERIOD written                               The period restarts. From the cycle after the access phase the line count and the period counts are zero, and a line written in that cycle counts in the new period. A line written in the access phase itself belongs to the old period, so it is dropped with it unless it completes it.
Period end in the cycle of a snapshot read        The read returns the old snapshot.
Period end in the cycle of CNT_CLR                Independent. CNT_CLR clears only SINGLES and ACCEPTS.
Period end in the cycle STAT_PERIOD is written    The period ends with its snapshot and interrupt, and the restart follows.
Alarm raised in the cycle its bit is cleared      The alarm wins and the bit stays set.
Event in the cycle its period count restarts      Counts wait in per-line counts until their line is written, so a restart or period end never loses or splits a line.
================================================= ================================================

Error and limit cases
---------------------

========================================= ========================================================
Case                                      Outcome
========================================= ========================================================
Sink not ready                            The FIFO absorbs up to two lines, then lines are held before their first shot
No taken peak above the threshold         Zone slot invalid, echo reported with VALID clear
Zone with no peak candidate or den = 0    Echo reported with VALID clear
Bin with every live shot detected         r = ln(2D), SAT set on the echo
Bin with no live shot (D = 0)             r = 0, no saturation
Zone past a gate edge or below BLANK      Those bins read zero, the ambient group is dropped, range still reported
Out-of-range setting                      Clamped at the apply
Unmapped address                          PSLVERR, read data zero, no effect
Reset in mid-gate or mid-stream           Everything returns to reset values, records in flight are lost
========================================= ========================================================

Reset
-----

``i_rst_n`` is sampled at the rising edge. While it is low every register
returns to its reset value, every line, histogram and record in flight is
dropped, and the ports are closed: ``o_pready``, ``o_tvalid``,
``o_laser_fire``, ``o_awvalid``, ``o_wvalid`` and ``o_bready`` are low from
the cycle after the first rising edge that samples ``i_rst_n`` low. While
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
``fine_ready[c]``                       Channel c's fine histogram is complete and waits for ranging
``fine_info[c]``                        Its parity, zone set and guard sums
``rd_zone[c]``, ``rd_idx_a[c]``         Lane read of four zone bins starting at the index
``rd_bins_a[c]``                        The four bins, one cycle after the read
``fine_done[c]``                        Pulse when the lane has finished with channel c
======================================= ===============================================

Every final word of the last coarse shot passes the tap exactly once, so the
taps give the whole coarse histogram. A lane reads every data bin of every
valid zone through port A while the channel is ready. While ``fine_ready[c]``
is high, port A of channel c returns the bins addressed in one cycle in the
next, whichever channel the lane is serving.
