Clematis-dToF design description
================================

Clematis-dToF is built from one slice per receiver channel and a shared back
end. A channel slice aligns its SPAD hits to the range gate, detects
coincidences, accumulates the coarse histogram over the coarse shots of a
line, decides the zones from the last coarse shot and counts the fine
histogram of those zones over the fine shots. Two ranging lanes then take the
finished fine histograms one channel at a time, and the record output puts
their results back into stream order. A sequencer times the shots and lines,
and a register block holds the settings. Beside the ranging path, the
readout copies the idle coarse banks of a chosen line to memory, and the
statistics unit counts each channel's events over periods of lines.

In flash mode the same slices read a receiver array of ``ROWS`` rows, one
row per shot, and the sequencer drives the row on ``o_row``. Every shot
carries its row, and each slice keeps per row only what a row needs of its
own, which is a region of each coarse bank, a zone set and a fine buffer.
The front ends and the lanes take the settings of the pixel they serve. The
datapath is shared, so a pixel passes through the same steps as a channel
of a line-mode line. Only the sequencer, the coarse and fine histograms, the
record output and the readout look at the mode itself.

Everything that can be seen at the ports, including the arithmetic behind
each record field, is defined in the interface specification and is not
repeated here.

::

                  +------------------------- clm_chan, one per channel -------------------------+
                  |                                                                             |
    i_spad_hit -->| clm_fe --> clm_spatial --> clm_coinc --+--> clm_chist --tap--> clm_peak     |
                  |   ^  |         ^ v                     |                           |        |
                  |   |  |    flags of c - 1, c + 1        +--> clm_fhist <-- zones ---+        |
                  |   |  |                                        |    ^                        |
                  +---|--|----------------------------------------|----|------------------------+
                 shot |  | idle                         ready,  |    | reads,
    o_laser_fire,     |  v                              bins    v    | done
    o_row        <-- clm_seq                                   clm_rng, two lanes
                      ^     ^                                        |
            enable,   |     | credit,                                | results
            apply     |     | line_written                           v
    APB4 <-------> clm_regs +----------------------------------- clm_out -------> AXI4-Stream
                   ^  ^   ^                                          |
                   |  |   +------- line_sent ------------------------+
                   |  |
                   |  +-- clm_dma <-- idle coarse banks, shot ---> AXI4 master
                   +----- clm_stat <-- counts, ambient, results, line_written

The register block also sends the active settings to all units.

Hierarchy
---------

=============================== ================= =========== ==============================================
Instance                        Module            Count       Contents
=============================== ================= =========== ==============================================
u_regs                          clm_regs          1           APB slave, decode, control, interrupts,
                                                              readout and statistics registers, read data
u_regs.u_settings               clm_regs_settings 1           Staging and active settings, clamps, walk
                                                              table, PIX_ROW, per-pixel settings
u_settings.u_bloom              clm_regs_bloom    1           Staging words and clamps of BLOOM and
                                                              BLOOM_SRC
u_regs.u_usable                 clm_regs_usable   1           Usable-neighbour bits of every pixel
u_seq                           clm_seq           1           Shot timer, line and row state, dither, fire
                                                              delay, row select, credits
g_chan[c].u_chan                clm_chan          NUM_CH      u_fe, u_spatial, u_coinc, u_chist, u_peak,
                                                              u_fhist
u_chist.g_region[r].u_ram       clm_ram_1rw       2 x ROWS    Row regions of the coarse banks, one SRAM
                                                  per slice   macro each
u_peak.u_sel                    clm_peak_sel      1 per slice Greedy selection machines
u_peak.u_amb                    clm_peak_amb      1 per slice Ambient and threshold path
u_rng.g_lane[l].g_used.u_lane   clm_rng_lane      1 or 2      Ranging lane, u_stage_a and u_stage_b
u_lane.u_stage_a                clm_rng_stage_a   1 per lane  Issue, rates with eight clm_ln_table instances,
                                                              zone summary
u_lane.u_stage_b                clm_rng_stage_b   1 per lane  Summary queue, zone buffer, ranging steps
u_bloom                         clm_bloom         1           Blooming suppression of the row being ranged
u_out.g_bank[b].u_ram           clm_ram_1r1w      1 or 2      Record buffer, one bank per lane
u_dma                           clm_dma           1           Histogram readout, AXI4 write master,
                                                              u_read, u_burst and u_resp
u_dma.u_read                    clm_dma_read      1           Capture control, pixel allocation, read
                                                              streams, beats and burst cutting
u_dma.u_burst                   clm_dma_burst     1           Burst queues, AW, accepted bursts, W
u_dma.u_burst.u_buf             clm_ram_1r1w      1           Burst buffer, 64 x 128 bits, two macros
u_dma.u_resp                    clm_dma_resp      1           B, faults, status and interrupt event
u_stat                          clm_stat          1           Line and period counts, snapshots, alarms
=============================== ================= =========== ==============================================

The peak candidate type and the lane's zone summary are defined in the
packages clm_peak_pkg and clm_rng_pkg, next to clm_pkg. The sizes and pixel
helpers that the readout's stages share are in clm_dma_pkg, and the write
merge, range limit and staging functions of the register files are in
clm_regs_pkg.

The one-channel build has a single lane and a single record bank, because
lane 1 has no channel to serve. The one-row build (``ROWS = 1``) has no
flash mode. Its ``MODE`` bit is masked out of the staging register, the row
fields keep their two bits and stay 0, and the coarse banks, the fine
buffers and the record buffer keep their line-mode sizes.

Clock and reset
---------------

The block runs on the single clock ``i_clk`` at 384 MHz. There is no clock
gating, no second clock domain and no timing exception in the constraints.

Reset is synchronous and active low. The pin drives only a chain of
``RST_STAGES`` (two) flops, and the last stage is the internal reset
``rst_n`` that all units receive. We do this so that the large reset
fan-out starts from a flop and not from the pin. The price is that the
internal state enters and leaves reset two cycles after the pin does.

The ports cannot wait that long, because the interface specification closes
them in the cycle after the pin is first sampled low. A second reset,
``port_rst_n = i_rst_n & rst_n``, therefore goes to the few flops that drive
a handshake, the laser or the row. It follows the pin on the way in and the
last stage on the way out, so these flops close one cycle ahead of the rest
of the block and open in the same cycle as it.

============== ========================= ==========================================================
Reset          Source                    Flops
============== ========================= ==========================================================
rst_n          last stage of rst_stage_r All internal state
port_rst_n     i_rst_n and rst_n         ``pready_r`` (clm_regs), ``laser_r``, ``laser_phase_r``
                                         and ``row_r`` (clm_seq), ``tvalid_r`` and the queue
                                         pointers (clm_out)
============== ========================= ==========================================================

With *k* the first edge that samples the pin low, the ports are closed from
cycle *k* and the internal flops take their reset values in cycle *k + 1*.
With *R* the first cycle with the pin high, both resets are high from cycle
*R + 2*, so all flops leave reset at the edge that starts cycle *R + 3*,
which is where ``o_pready`` rises. In the one cycle between the port reset
and the internal reset the pipeline still runs, which does no harm because
everything it moves is dropped.

Streams between units
---------------------

The units talk through the packed structs of clm_pkg and a few single-bit
pulses. The channel streams have no back-pressure. Each unit keeps a fixed
latency, so the timing of a whole gate follows from the fire cycle.

============== ================ ======================= =====================================================
Stream         Type             Source, sink            Content and timing
============== ================ ======================= =====================================================
Shot           shot_t           clm_seq, every clm_fe   One beat in the fire cycle F, together with the laser
                                                        pulse. ``sub`` is the fire sub-phase, and ``phase``
                                                        gives coarse or fine, the first and last shot of that
                                                        phase, the line parity, the line's mode and the
                                                        shot's row.
Idle           level            every clm_fe, clm_seq   High while the front end has no shot waiting and cuts
                                                        no gate cycle. clm_top passes the AND over the
                                                        channels.
Gate           gate_t           clm_fe, clm_spatial     768 contiguous beats, one per gate cycle, with the
                                                        gate cycle index, first and last flags, the masked
                                                        and blanked hits and the shot's phase.
Spatial flag   sp_flag_t        clm_spatial, the        One beat per gate beat, two cycles after it, with the
                                clm_spatial of both     gate cycle index and the raw flags of its eight bins.
                                neighbour slices        Idle beats are all zero. The edge slices get zero
                                                        from beyond the edge.
Usable         two bits per     clm_regs, clm_spatial   Whether channels c - 1 and c + 1 are usable
               row                                      neighbours of pixel (r, c), registered from the
                                                        active settings.
Delayed gate   gate_t and one   clm_spatial, clm_coinc  The gate beats, passed through with ``SP_MODE`` 0 and
               bit per bin                              ``SP_DELAY`` cycles later otherwise, with the
                                                        confirmation of each of the eight bins. The
                                                        confirmation is all ones with ``SP_MODE`` 0.
Event          event_t          clm_coinc, clm_chist    One beat per gate beat, three cycles later, carrying
                                and clm_fhist           at most one accept as ``hit`` and ``sub``.
Tap            valid, addr,     clm_chist, clm_peak     Each coarse word as it is written in a last coarse
               row, data                                shot, one every eight cycles from word 0 to word 95,
                                                        with the shot's row.
Bank done      pulse            clm_chist, clm_peak     The cycle after the tap of word 95.
Zone set       zone_set_t with  clm_peak, clm_fhist     One-cycle load after the decision, with the row of
               a load pulse                             the tap. Valid zones come first in range order, each
               and row                                  with its signed base.
Fine ready     fine_info_t      clm_fhist, lane         Level from the end of the last fine gate until the
               with a level                             lane's done pulse, with the mode, row, parity, zone
                                                        set and guard sums of the finished buffer.
Fine read      zone, two        lane, clm_fhist         Address in one cycle, four bins from each index in
               indices                                  the next. Port A reads data bins, port B the bins
                                                        leaving the dead-time window.
Done           pulse            lane, clm_fhist         In the cycle the lane's last read of the channel
                                                        returns, which releases the buffer.
Lane result    lane_res_t       lane, clm_out and       One valid cycle per zone slot, zones of a channel in
                                clm_bloom               order and channels in lane order, with the row.
Final pixel    bl_final_t with  clm_bloom, clm_out      At most one pixel a cycle, in pixel order, with
               a valid                                  ``{parity, row, channel}``, a mark bit per echo and
                                                        the clear bit. Never with ``BL_MODE`` 0.
Bloom idle     level            clm_bloom, clm_seq      Registered. High while no row is in progress and no
                                                        pixel is handed over, so it falls in the cycle after
                                                        a row's first result. Always high with ``BL_MODE`` 0.
Credit         pulse            clm_out, clm_seq        The cycle after the last beat of a record is accepted.
Line written   pulse            clm_out, clm_seq        The cycle after the last result of a line is written
                                                        to the record buffer.
Line sent      pulse            clm_out, clm_regs       The cycle after a beat with ``o_tlast`` is accepted.
Settings       cfg_t, walk_t,   clm_regs, all           Constant except in the cycle after an apply.
               ch_cfg_t per
               pixel
============== ================ ======================= =====================================================

The zone set goes from clm_peak to clm_fhist inside the channel and
reaches the lanes only as part of ``fine_info``. Its load pulse and the
ambient leave the slice for the statistics unit. The testbench reads the
zone set itself at ``g_chan[c].u_chan.zones``, with its row at ``zone_row``
and the tap's row at ``tap_row`` beside it, as the verification access of
the interface specification lists them.

For one channel and one gate, let *n0* be the input cycle that holds gate
fine bin 0 (``G >> 3`` in the interface specification, which is
``F + ((sub + T0) >> 3)``) and *E* the last cycle of the gate, which is
*n0 + 767*, or *n0 + 768* when *G* is not a multiple of 8. The fixed
latencies then place each item of the gate. In flash mode the same table
holds for every shot, with the ``T0`` of the shot's pixel and the last
coarse and fine shots of the shot's row. With the active ``SP_MODE`` above
0 everything from the delayed gate on moves by ``SP_DELAY`` (9) cycles.

=============================================== ================= =================
Item                                            SP_MODE 0         SP_MODE 1 or 2
=============================================== ================= =================
Shot descriptor and laser pulse                 F                 F
Gate beat *j* leaves clm_fe                     n0 + j + 3        n0 + j + 3
Spatial flags of beat *j* leave clm_spatial     n0 + j + 5        n0 + j + 5
Gate beat *j* leaves clm_spatial                n0 + j + 3        n0 + j + 12
Event beat *j* leaves clm_coinc                 n0 + j + 6        n0 + j + 15
Coarse word *w* written, and tapped in the      n0 + 8w + 16      n0 + 8w + 25
last coarse shot
Bank done                                       n0 + 777          n0 + 786
Zone load after the last coarse shot            n0 + 794 + ZONES  n0 + 803 + ZONES
Fine ready rises after the last fine shot,      n0 + 775          n0 + 784
when no other buffer of the channel is
presented
=============================================== ================= =================

Sequencer
---------

clm_seq runs a free shot timer and decides at each slot whether the slot
carries a shot. The timer counts down to zero and reloads with the active
period minus one, and ``slot_next`` is high in the cycle where it reads
zero, one cycle ahead of the slot. All decisions are taken in that cycle and
registered, so the shot descriptor and ``o_laser_fire`` appear together in
the slot cycle when the dither delay is zero. The timer's reset value is 958
rather than 960, which makes up for the two reset stages and puts the first
slot 961 cycles after the pin rises. While a shot is held for its row
(below), the timer waits at zero, and the slot and the reload follow in the
cycle after the hold.

A slot carries the next shot when a line is running. Otherwise it starts a
line when the enable and the line count allow it, no update is pending, no
apply took place in the cycle before, and the credits for a whole line of
the active mode are left. The apply condition exists because the LFSR is
reloaded with the new seed one cycle after the apply, so a slot whose
look-ahead cycle falls right after an apply passes empty.

The line state holds the next shot as a phase (coarse or fine), a repeat
count and a row. In line mode the row stays 0 and the repeat count runs over
``KC`` coarse and then ``KF`` fine shots. In flash mode the row steps from 0
to ``ROWS - 1`` at every shot and the repeat count steps when the row wraps,
so a phase has ``ROWS * KC`` or ``ROWS * KF`` shots. ``first`` and ``last``
are decoded from the repeat count alone, which makes them mark each row's
own first and last shot of the phase. With four rows and ``KC = 2``, for
example, coarse shots 0 to 3 carry ``first`` and shots 4 to 7 carry
``last``. The parity flips after the last fine shot of the line, and between
lines the state rests at row 0 of the first coarse shot.

The dither LFSR advances with each shot. Its low byte, or zero with dither
off, is split into a cycle delay (``d >> 3``, up to 31) and the fire
sub-phase. A zero delay fires straight from the slot. Otherwise the shot's
phase and sub-phase wait in one set of registers while a counter runs down.
One set is enough, because the minimum period of 960 cycles is far longer
than the delay.

The row on ``o_row`` follows a target, which is the row of the next shot
while a line runs and row 0 between lines. The row moves to the target only
in a cycle in which every front end is idle and the sequencer holds no shot
that the front ends have not yet taken, that is no shot waiting out its
dither delay and none fired in this or the previous cycle. A gate therefore
never sees the row change. A counter of the cycles since the last move
saturates at 255, which is also its reset value. A slot carries a shot only
if in the slot cycle ``o_row`` shows the shot's row and the counter has
reached ``ROW_SETTLE``. Otherwise the shot is held and the slot waits, while
a slot that carries no shot is never held. The row flop takes the port
reset, like the laser, so ``o_row`` is 0 from the cycle after the first
rising edge that samples ``i_rst_n`` low.

In a run that stays in line mode the row never leaves 0, the counter stays
saturated and no shot is held. In flash mode every shot moves the row, so each shot waits for
the gates of the shot before it. At the minimum period of 960 cycles, for
example, a shot with the dither value 255 (a delay of 31 cycles and
sub-phase 7) on a pixel with ``T0 = 1023`` leaves its front end idle from
929 cycles after its slot, ``o_row`` moves in the next cycle, and the next
slot stays 960 cycles after the last one for a ``ROW_SETTLE`` of up to 30.
A longer settle pushes that slot out to ``930 + ROW_SETTLE`` cycles.
Assertions check that the row never moves in the cycle after a busy one,
and that every shot fires on its own row after the settle.

The sequencer holds two lines of record credits of the active mode,
``2 * NUM_CH`` in line mode and ``2 * PIXELS`` in flash mode. A line takes
``NUM_CH`` or ``PIXELS`` at its start, and clm_out gives one back whenever
the last beat of a record leaves. A separate count of open lines (started,
but not yet completely written into the record buffer) gates the apply,
which therefore waits for all records of the started lines to be written
but not for them to be sent. An apply that changes the mode, which clm_regs
flags with ``o_mode_change``, also waits until every credit is back, that
is until the record buffer is empty, and loads the pool of the new mode in
its cycle. The empty buffer is what lets clm_out take the line length from
the active mode. For a counted run, the line that reaches the count is
marked at its start. The sequencer pulses ``o_enable_clr`` in the cycle
after that line's last fine shot fires, and clm_regs clears ``CTRL.EN`` at
the end of that cycle. An EN rise starts a new count and clears the mark
wherever it is held, in the line state, with the last shot while it waits
out its dither delay, or in the cycle that shot fires, so the next slot
starts a new run. A rise in the same cycle as a line start makes that line
the first of the new run. ``BUSY`` is high while a line runs or any credit is
out, and ``DONE`` marks its falling edge.

Blooming suppression adds one more term to the drain. clm_bloom holds the
echoes of a row until every pixel of it is final, and its ``o_idle`` is low
while a row is in progress or a pixel is handed over. Every apply, including the
immediate one of an idle block, waits for ``i_bloom_idle`` as well as for
the open-line count, and ``BUSY`` is also high while ``i_bloom_idle`` is
low. So the apply and ``BUSY`` agree, and a line is never marked with
settings other than its own. With ``BL_MODE`` 0 clm_bloom is always idle and
neither changes.

Front end
---------

clm_fe registers the raw hits and keeps one more cycle of them. The gate
starts at fine time ``8F + sub + T0``, so each aligned gate cycle is cut from
two consecutive input cycles by a right shift of the sub-bin part of
``sub + T0``. At the shot, the unit stores that shift and loads a wait
counter with the cycle part. When the counter expires the gate runs for 768
beats and counts the gate cycle.

The SPAD mask and the blanking limit are applied to the aligned hits before
they are registered, so the coincidence detector and the singles counter
only see passed hits. The blanking mask compares the gate cycle with the
cycle part of ``BLANK`` and, in the cycle that contains the limit, the
sub-phase with its low bits. Beats outside the gate are all zero.

The front end receives the settings of every pixel of its channel and
picks those of the shot's row when the shot arrives. The pixel's ``T0``
gives the wait and the shift, and its mask is latched with the shot, so a
gate keeps the mask of its own row. Line mode always picks row 0. ``o_idle``
is high when no shot is waiting and no gate cycle is being cut. Beats still
in the output registers do not count, because they no longer read the
inputs, so the sequencer may change the row as soon as the last gate cycle
has been cut.

A gate closes at the latest 898 cycles after its shot (with a wait of 128
cycles for ``T0 = 1023``), while two shots are at least 929 cycles apart (the
minimum period less the largest dither delay). A new shot therefore cannot
arrive while a gate is pending or open, and an assertion checks it.

Spatial coincidence stage
-------------------------

clm_spatial sits between the front end and the coincidence detector of
every slice. It works out the raw flags of its own channel for the two
neighbouring slices, and it holds its own gate beats back until the
neighbours' flags for them have arrived, so that it can hand the detector a
confirmation bit for each position along with the beat. With the active
``SP_MODE`` at 0 the beat and an all-ones confirmation pass straight
through, and the slice behaves exactly as it did without the stage.

Flag path
~~~~~~~~~

The stage keeps its own history of the passed hits of the last
``(WIN_MAX + 6) / 8`` beats, four at the default ``WIN_MAX`` of 32, as the
detector does. The history is cleared as the first beat of a gate goes in
and is masked while that beat is evaluated, so hits of an earlier gate never
count. In the cycle a beat arrives we OR each SPAD's hits over the
``WINDOW`` bins that end at each of its eight positions and register the
result. In the next cycle the SPADs are counted per position and compared
with ``SP_N``, and the eight flags are registered with the gate cycle index
as ``o_flag``, two cycles after the beat. The raw flag ignores holdoff and
accepts, so this path has no feedback. It runs in every mode, because the
neighbours cannot know our mode.

Neighbour histories
~~~~~~~~~~~~~~~~~~~

For each side the stage keeps the flags of the last ``SP_HIST`` (16)
neighbour beats, beat *j* in slot ``j mod 16``. A slot holds the eight
flags, the upper six bits of the gate cycle index as a tag and a valid bit,
which reset clears. Together with the slot number the tag names the full
index, so a lookup hits only the beat it asks for. A slot left from an
earlier gate, and beats -1 and 768 at the gate edges, read as no flag. The
slots are never cleared between gates. The timing below makes sure that a
usable neighbour has written every slot we read, for the current gate,
before we read it.

Delay and bypass
~~~~~~~~~~~~~~~~

The delay line is ``SP_DELAY`` (9) ``gate_t`` registers that shift in every
cycle, whatever the mode. A mux on the active ``SP_MODE`` takes the
undelayed beat at 0 and the last register otherwise, and a second mux gives
an all-ones confirmation at 0. An apply that changes ``SP_MODE`` waits until
every started line has been written to the output FIFO, so the delay line
holds only idle beats whenever the mux can switch.

Lookup
~~~~~~

In the cycle before beat *j* leaves, it sits in register 8 of the delay
line, with beat *j + 1* in register 7 and beat *j - 1* in register 9. Their
gate cycle indices address the histories directly, so no adder sits in
front of the slot select. For each side the three slots are read and their
tags checked, which gives a line of 24 flags for the neighbour's bins
``8j - 8`` to ``8j + 15``. Position *g* of our beat ORs the flags of bins
``g - SP_WIN`` to ``g + SP_WIN`` out of that line under a registered reach
mask. The usable bits of the beat's row decide which sides count, and a
position is confirmed when the count of confirming usable sides reaches
``m = min(SP_MODE, usable count)``. The eight confirmations are registered
and leave with the beat on the delayed gate.

The detector takes the confirmation with its beat. In stage 1 it registers
the confirmation, and in stage 2 it ANDs it with the OR of all SPADs' hits
at each position (the own-hit term) and registers the result. The accept
loop of stage 3 gets that bit as one more input of the AND in front of its
priority pick, so the loop is no longer than before. A position that fails
either term is no accept and moves neither the last accept nor the spent
boundary. With an all-ones confirmation the own-hit term never decides,
because the first unblocked position where ``N`` SPADs count always holds
the hit that made the count reach ``N``.

Why the delay is 9 cycles
~~~~~~~~~~~~~~~~~~~~~~~~~

A usable neighbour's ``T0`` is at most ``SKEW_MAX`` (32) fine bins from
ours, so its gate beats leave its front end at most four cycles before or
after ours. The late case sets the delay. With beat *j* leaving our front
end in cycle *u*, the worst case runs as follows.

======= ============================================= =============================================
Cycle   Our slice                                     Neighbour four cycles late
======= ============================================= =============================================
u       Beat *j* leaves clm_fe, window OR             \-
u + 1   SPAD count of beat *j*                        \-
u + 2   Flags of beat *j* sent                        \-
u + 4   \-                                            Beat *j* leaves clm_fe
u + 5   \-                                            Beat *j + 1* leaves clm_fe
u + 7   \-                                            Flags of beat *j + 1* sent, written into
                                                      our history at the end of the cycle
u + 8   Beat *j* in register 8, lookup reads slot     \-
        *j + 1*
u + 9   Beat *j* and its confirmation leave           \-
======= ============================================= =============================================

A delay of 8 would read slot *j + 1* in the cycle it is written, one cycle
too early, so 9 is the least delay that works and there is no spare cycle.
The early case sets the history depth. A neighbour four cycles early sends
beat *j - 1* in cycle *u - 3* and beat *j + 9* in cycle *u + 7*, so the
lookup in *u + 8* needs 11 slots, *j - 1* to *j + 9*. Slot *j - 1* would be
overwritten by beat *j + 15*, which leaves five slots of margin in the 16.

A neighbour that is not usable can be up to 128 cycles away and may leave
stale slots behind, but its sides are ignored. A pixel without usable
neighbours has ``m = 0`` and is confirmed everywhere, still with the delay
of the active mode.

Pileup correction with the stage on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lanes apply the same Coates correction whatever the mode. The dead
time it assumes is still right, because a refused position starts no
holdoff and spends no hits. What changes is that one neighbour coincidence
keeps its raw flag for up to ``WINDOW`` bins and so confirms a span of our
later positions, which makes a bin's chance of an accept depend on what
came earlier in the shot. The correction is then no longer exact. We
measured the effect with the double-precision model alone (``make
model-bias``) on a synthetic scene of 16 channels that all see one return
of three photons with a spread of 1.5 bins at bin 600.0, at ``KC`` 8,
``KF`` 32, ``N`` 2, ``WINDOW`` 8, holdoff 8, ``SP_N`` 2 and ``SP_WIN`` 4,
128 pixels at each ambient level. The shift is the mean change of the range
against ``SP_MODE`` 0 on the same hits, in fine bins, with its standard
error.

================ ============================ ================= =================
Ambient per bin  SP_MODE 0 mean, spread       SP_MODE 1 shift   SP_MODE 2 shift
================ ============================ ================= =================
1e-4             +0.47, 0.44                  -0.12 (0.03)      -0.40 (0.04)
1e-3             +0.37, 0.45                  -0.04 (0.02)      -0.27 (0.04)
3e-3             +0.53, 0.57                  -0.08 (0.04)      -0.39 (0.05)
================ ============================ ================= =================

So the stage pulls the range earlier by up to about 0.4 fine bin in
``SP_MODE`` 2 and about 0.1 in ``SP_MODE`` 1. Note that the error with
``SP_MODE`` 0 is not zero either, because an accept is stamped at the
arrival of the Nth SPAD, which lies late in a spread return. At 1e-2 per
bin the zone decision misses about half of the targets with ``SP_MODE`` 0
and 13 of 128 with ``SP_MODE`` 2, and the ranged pixels scatter too widely
for a bias figure. The script draws only the first 1024 gate bins, which
gives the accepts of a full gate but less ambient to the zone decision.

Cost
~~~~

The added flops per slice in the default build, counted from the RTL, are
listed below. Assertion-only counters are not included. More than half is
the delay line, which carries the whole beat with its 128 hit bits.

=========================================================== =====
Part                                                        Flops
=========================================================== =====
Own hit history, 4 beats of 16 SPADs x 8 bins               512
Window mask                                                 32
Window ORs, valid and gate cycle index of flag stage 1      139
Outgoing flags                                              19
Neighbour histories, 2 sides x 16 slots x (8 + 6 + 1)       480
Delay line, 9 x 148-bit ``gate_t``                          1332
Reach mask and registered confirmation                      25
Confirmation and own-hit registers in the detector          16
Total                                                       2555
=========================================================== =====

Synthesis of the slice alone (``make synth-units``, clm_chan at the default
build) keeps 2496 of them, 2480 in clm_spatial and 16 in the detector, out
of 13127 registers in the slice. It drops the oldest hit bit of each SPAD,
which no window reaches, and merges the window mask with the detector's and
the symmetric halves of the reach mask. No endpoint of the spatial stage is
among the 200 worst endpoints of that run, so each has at least 1071 ps of
slack at 384 MHz with an ideal clock.

Checks
~~~~~~

Assertions in clm_spatial check that, while a usable neighbour has sent a
flag within the last 16 cycles, the lookup finds every slot of beats *j - 1*
to *j + 1* that lies in the gate. They also check that the delayed beat is
the front end's beat of ``SP_DELAY`` cycles earlier, that beat and
confirmation pass through with ``SP_MODE`` 0, that the flags follow their
beat by two cycles and are zero between beats, and that the delay line's
neighbouring registers hold beats *j - 1* and *j + 1*. The bound model of
the detector applies the own-hit and confirmation terms from the
detector's confirmation input, so it stays a full check with spatial
coincidence on. The tap-timing proof runs the channel chain with the
spatial stage in it and ``SP_MODE`` held at 0. A bounded proof
(``clm_spatial_confirm``) compares the confirmations with the rule for
neighbours up to four cycles early or late, but only for the first two beats
of a gate, so the lookup timing above is otherwise shown by simulation.

Coincidence detector
--------------------

clm_coinc evaluates the eight positions of a gate cycle in one clock. The
interface specification defines the rule one fine bin at a time, and the
unit splits it into a part that needs no feedback and a small loop.

In stage 1 the beat is registered and the hits of the previous
``(WIN_MAX + 6) / 8`` beats are kept as history. The history is cleared at
each gate start, so hits from before the gate do not count. In stage 2 we
find, for each SPAD and each of the eight positions, the latest hit inside
the window that ends at that position, as a signed position relative to bin
0 of the cycle. This is the wide logic, and it depends on the hits and the
window setting only.

Stage 3 holds the spent boundary B, also relative to the current cycle. Since
the holdoff is at least 8, an accept at position *p* blocks the rest of its
cycle, so there is at most one accept per cycle and it moves B only for
later cycles. The loop is then a compare of each latest hit with B, a count
per position, the compare with ``N``, the pick of the first accepted
position and the new B, which is ``p + holdoff - 9`` after an accept and
``B - 8`` otherwise. B saturates at -32, below any position a window can
reach, which keeps it in six bits without changing any decision. This is the
only feedback path of the detector, and it has to close in one cycle.

Events leave three cycles after their gate beat. The singles and accepts
counters are 32-bit and wrap, and ``CNT_CLR`` wins over a count in the same
cycle. The detector has a k-induction proof against a bin-by-bin model of
the rule (``make formal``), at four SPADs and ``WIN_MAX`` 8, with the
spatial confirmation held at all ones for ``SP_MODE`` 0 and free above it.

Coarse histogram
----------------

clm_chist keeps one bank of 64-bit words per line parity, each word holding
eight 8-bit bins, and a histogram takes 96 words. A bank holds one region per
row, and each region is a single-port RAM of its own (``g_region``) on a 128
by 64 macro, with its own port. The readout addresses a bank as ``{row,
word}``, so the row picks the region and words 96 to 127 of each macro stay
unused. A line-mode line uses region 0. The one-row build has a single
96-word region per bank, which also sits on one macro. A channel at four rows
therefore has eight macros, and the regions are numbered ``bank * ROWS +
row``.

Every coarse shot streams through its row's region of the bank of its
parity as a read-modify-write of one word per eight gate cycles. The old
word is read in the cycle of the word's fourth bin, the eight increments are
collected as a mask while the bins pass, and the sum is written two cycles
after the last bin, in the second cycle of the next word. A coarse shot with
``first`` set skips the read and adds to zero, which clears its region
without an extra pass. In flash mode that is each row's first coarse shot,
so every region is cleared by its own row.

The accumulator therefore needs two of each eight cycles of its region's
port and leaves six free. Each region port has an arbiter of its own, which
takes the requests in a fixed order, the accumulator first and then the
histogram readout, and selects the address and write enable of the granted
one. The read data of the accumulator and of the readout each come back from
the region that they read, one cycle after the access.

The readout is refused in any cycle in which the accumulator uses any region
of the same bank, not only the region it addresses, so its grants are exactly
those of a bank with one port. In normal operation the two never meet on a
bank, because a bank is readable only from its line's last tap word until the
next coarse line of its parity. They meet when a readout runs on into that
next line (an overrun, see ``o_bank_lost``). In flash mode the readout can then
address another row than the accumulator, and a grant per region would let
it through in cycles in which a bank with one port refuses it. For example, a
readout still copying row 2 of bank 0 while row 0 of the next line writes
its word 5 is refused in that write cycle.

The words written in a last coarse shot leave on the tap in the cycle of
their write, with the shot's row, so the tap carries the complete final
histogram of each row, one word per eight cycles. A bank becomes readable
for the readout in the cycle after the tap of its last word of the last row
(of row 0 in line mode), because the zone finder never reads it back. It
stays readable until the first coarse gate of the next line with the same
parity takes it back, which is always a row 0 gate. The regions of a bank
therefore open and close together. A bank taken back while still readable
raises ``o_bank_lost`` for the readout to report.

Zone finder
-----------

clm_peak works only from the tap and never reads the bank back. The tap
delivers eight bins per eight cycles, a serialiser turns that into one bin
per cycle, and one bin per cycle is all that the selection needs. The whole
decision therefore runs in a single pass while the last coarse shot streams
in, finishes about 30 cycles after the gate, and leaves the bank ports to the
readout.

clm_peak itself holds the serialiser, the boxcar sums, the peak test, the
ring of peak sums described below, and the final threshold test and sort.
The selection machines are in clm_peak_sel and the ambient path is in
clm_peak_amb.

The bin stream is padded with four zero bins, so a shift register of the
last four bins gives the boxcar sum ``y[j]`` of each position including
the end of the gate. Three consecutive sums give the peak test at position
*j*, and a non-peak enters the selection with ``y = 0``, which cannot be
picked. Each peak's ``y`` is also written into a ring of 64 entries (128 for
three zones), from which the same stream is read back delayed by ``S`` and by
``2S`` bins.

The greedy rule looks as if it needs the full list of peaks, but each pick
only depends on where the earlier picks are, and we split each question at
the running leader.

* The leader is the running maximum of the peak stream. It is pick 1.
* A prefix machine runs on the stream delayed by ``S``. It keeps the maximum
  so far and, for ``ZONES = 3``, the best peak at least ``S`` to its left
  (from the stream delayed by ``2S``) and the best at least ``S`` to its
  right. When the leader moves, we take a snapshot of these. The snapshot
  holds the best peak at least ``S`` left of the new leader and the best
  third pick that is compatible with it.
* A suffix machine restarts whenever the leader moves and follows only peaks
  at least ``S`` right of the leader. It keeps its own maximum and the best
  peaks at least ``S`` to the left and right of that maximum.

Pick 2 is the better of the left snapshot and the suffix maximum. Pick 3 is
the best of the remaining compatible candidates on both sides. At the end of
the pass each stored value is the maximum over the set of peaks
that the greedy rule allows at that step, so the result equals the
sequential rule. Every compare keeps the earlier candidate on a tie, which
gives the lower position as the rule requires.

The ambient path runs beside the selection. Word sums come straight from the
tap into an insertion list of the ``2 * ZONES`` largest and a running
remainder, the sum of the word sums that the list does not hold. When a new
sum enters the list, the smallest sum of the list leaves it for the
remainder, and otherwise the new sum goes to the remainder itself. Both
additions are made beside the test that chooses between them. After word
95 the remainder is therefore the trimmed total, which an earlier design
got in two more steps by adding up the list and subtracting it from a
running total of every word. The path then multiplies the remainder by the
reciprocal ``AMB_RECIP`` in two steps, first the products of its low and
high nine bits (each at most 9 by 15 bits) and then their sum, which gives
``a8``. It scales ``a8`` by the boxcar length and takes the square root in
ten bit-serial steps. The threshold takes two more steps, the product of
``CFAR_K`` and the root and then its sum with the scaled ambient, and is
ready 17 cycles after the tap of word 95, as it was before the steps were
split. No step of the path is longer than a 16 x 16 multiply or a 32-bit
add, and ``a8`` and the threshold are the same bit for bit as those of the
one-step multiply and threshold.

=========== ============ ================================================
Step        Cycle        Work
=========== ============ ================================================
Word        t + 1        Insertion list and remainder take word 95
Product     t + 2        Low and high products by ``AMB_RECIP``
Ambient     t + 3        Sum of the products, shifted, into ``a8``
Scale       t + 4        ``a8`` times the boxcar length, square root set up
Root        t + 5 to 14  Ten bit-serial steps of the square root
K product   t + 15       ``CFAR_K`` times the root
Threshold   t + 16       Scaled ambient plus the product, threshold loaded
=========== ============ ================================================

Here *t* is the cycle of tap word 95. The threshold path is the later of the
two paths by one cycle: the selection is ready in *t* + 16 and the
threshold in *t* + 17, when the decision is taken. A step more on the
threshold path would move every zone load and record by a cycle, which is
why the two steps saved on the remainder pay for the two steps added to
the multiplies. The picks are compared with the threshold, and an
odd-even transposition sort over ``ZONES`` passes puts the valid zones first
in range order. The zone set is loaded ``18 + ZONES`` cycles after that tap.

In flash mode each row's last coarse shot gives a tap of its own, and the
rows take the one decision path in turn. clm_peak takes the tap's row with
word 95 and sends it out as ``o_zone_row`` with the load, so clm_fhist
stores the set as that row's. The ambient goes out with every load as well.
Tap word 0 restarts the path and would throw away a decision still in
progress, so an assertion checks that each row's zone set is loaded no later
than the next row's first tap word. The next row's tap comes a shot period
later, far beyond the 30 cycles that a decision takes.

Fine histogram
--------------

clm_fhist keeps ``max(ROWS, 2)`` buffers of ``ZONES`` times 96 8-bit bins,
and these are flops and not RAM. A cycle can bring one increment for each
zone, and the lane reads two groups of four bins per cycle, which would need
too many RAM ports. In line mode buffers 0 and 1 take the lines by parity.
In flash mode buffer *r* takes row *r* and counts with row *r*'s zone set,
so the zone sets are kept per row as they arrive from clm_peak, and line
mode uses row 0's.

Counting takes two stages. The first computes each zone's offset from the
accept's gate bin, checks the zone and guard ranges, and registers the bin
and the buffer as one-hot selects (96 bits per zone and one bit per
buffer). The second reads the selected bin of every buffer, adds one with
an adder per buffer and zone, and writes the sum only into the beat's own
buffer. Only one shot counts at a time, so a single adder per zone behind a
select over all buffers would do, but that path missed the clock in the
default build of four rows. With the selects decoded a cycle early the
second stage starts from flops, and each sum drives the 96 bins of one
buffer instead of all of them. A bin holds its new count two cycles after
the beat. The first beat of a fine shot with
``first`` set writes its own increments instead of adding them, which
clears its buffer in one cycle. Each zone of each buffer also keeps a
running sum of its guard bins ``32 - H`` to 31.

At the last beat of a fine shot with ``last`` set the buffer is complete.
If no buffer of the channel is presented, ``o_ready`` rises with the mode,
row, parity, zone set and guard sums captured in ``o_info``, and it stays up
until the lane's done pulse. Otherwise the buffer joins a queue of completed
buffers behind the presented one. After a done pulse ``o_ready`` stays low
for one cycle and then presents the head of the queue, so buffers are
always presented oldest first. Meanwhile the next row or line counts into
another buffer. The read ports register four bins from each index of the
presented buffer, and indices past bin 95 read zero. Assertions check that
no buffer is cleared or completed again while it is presented or queued.

Ranging lanes
-------------

clm_rng splits the channels by parity, so lane 0 serves the even channels
and lane 1 the odd ones. The read addresses of a lane go to all of its
channels at once, and the lane picks the returned bins of the channel it is
serving. Each lane serves its channels strictly in order. It waits for the
next channel in turn to be ready rather than taking whichever is ready first,
which keeps its results in channel order for clm_out.

In flash mode the lanes range pixels. Every channel presents its rows
oldest first and a lane's pointer goes round its channels, so a lane serves
row 0 of its channels in order, then row 1, and so on. The row travels with
the zone through both stages, and stage B adds the ``CH_CAL`` of that pixel.
Stage A marks a channel as served when it starts it, and the mark blocks
the channel only while it still shows the row and parity of the buffer that
was started, so the channel's next buffer is never taken for the one just
served.

The lanes have no busy output. ``STATUS.BUSY`` already stays high until
the last record of every started line has left the stream, so a second flag
would tell software nothing. The lane testbench tells when a lane has gone
idle from the issue state and the count of zones in flight in stage A.

A lane works in two stages, connected by a six-entry summary queue and a
double zone buffer of 64 rates. Stage A is clm_rng_stage_a. Stage B is
clm_rng_stage_b, which also holds the queue and the zone buffer, and
clm_rng_lane only connects the two. Stage A issues one token per cycle, four
data bins each, so a valid zone takes 16 cycles. An invalid zone takes a
single token, and stage B turns its empty summary into a result with
``valid`` clear in one cycle. The lane does not read the guard bins. The
dead-time sum of data bin 0 is the guard sum from ``fine_info``, and each
later bin adds the bin it passes and subtracts the bin read through port B,
``H`` bins back.

===== ==================================================================
Stage Work per token
===== ==================================================================
A0    Zone and the two indices go to the fine histogram
A1    Four bins return from each port, which ends the channel's reads
A2    Dead-time sums of the four bins and the live shots ``D``
A3    ``D`` clamped to 0 to 255, the two logarithm lookups per bin,
      the dead, saturated and peak-eligible flags
A4    Rate ``r`` of each bin
A5    Rates into the zone buffer half, ambient group sums and usable
      flags, saturation, best of the four bins
A6    Running peak, and the zone summary pushed after the last token
===== ==================================================================

Stage B takes a summary every 16 cycles and ranges the zone from its half of
the zone buffer.

====== ===================================================================
Step   Work
====== ===================================================================
0      Ambient from the group sums, and the five rates around the peak
1      Ambient subtracted
2      Intensity, centroid numerator, ``s[p]`` and the width threshold
3..10  Width, eight bins a step
3..13  Centroid division, one quotient bit a step from step 4
3..7   Walk lookup and interpolation, then the range sum with ``CH_CAL``
14     Result registered, valid in the next cycle
====== ===================================================================

Stage B reads its half up to step 10. Stage A may issue a new zone into the
half that B is reading once B has reached step 7, because the zone's first
rates are written six cycles after its issue, at step 13 at the earliest.
This keeps both stages at one zone every 16 cycles. At most six zones are in
flight between issue and result, which matches the queue depth.

Record output
-------------

clm_out writes each lane result into a buffer of two flash lines at the
slot of ``{parity, row, channel, echo}``, which is slot
``(parity * PIXELS + row * NUM_CH + channel) * ZONES + echo``, and reads the
slots back in stream order. A per-slot written flag tells the read pointer
when its next slot is ready. The pointer waits there, so records leave in
pixel order however the two lanes interleave. A line-mode line uses only the
row 0 slots of its parity's half. The pointer walks a line's rows up to the
last row of the active mode and then jumps to the base of the other parity.

One might expect a single buffer. Both lanes can deliver in the same cycle,
though, so the buffer is split into one bank per lane, and since a lane's
channels all share a parity, the bank of a record is the lowest bit of its
channel. Each bank has one writer and no arbitration is needed. Only one
bank is read in any cycle.

The read is registered, so a three-entry queue behind it keeps the stream at
one beat per cycle, and its head drives ``o_tdata`` and ``o_tlast`` straight
from flops. Beats per parity are counted as they are written, which gives the
line-written pulse, and accepted beats give the credit and line-sent pulses.

The line length and the last row, which place the line-written pulse and
``o_tlast``, come from the active mode. The mode cannot change while the
buffer holds a record, because the sequencer applies a mode change only
with every credit back, and an assertion checks it.

Each slot also has three flag bits beside its written flag: final, mark and
clear. The read pointer issues a slot only once it is both written and
final. A slot written while the active ``BL_MODE`` is 0 becomes final in the
same cycle, with mark and clear 0, so its timing is exactly that of a
packer without blooming suppression. Otherwise the slot waits for clm_bloom
to hand over its pixel as final (``bl_final_valid`` and ``bl_final`` in
clm_top). The hand-over names ``{parity, row, channel}`` and is registered
once, like the lane results, and then sets final on the pixel's ``ZONES``
slots, with one mark bit per echo and the pixel's clear bit. A pixel may be
handed over in the cycle its last result arrives, because both paths take
one register stage.

Mark and clear are read with the slot at the issue and travel beside the
beat through the registered read and the output queue. On the way into the
queue ``VALID`` (bit 54) is cleared when both are set, and the mark becomes
the entry's ``o_tuser`` bit, which is reset so that ``o_tuser`` is known from
the first reset cycle. Nothing on the read side looks at the active
``BL_MODE``, so a beat queued before an apply leaves with the mark and
``VALID`` of its own line. For example, a line ranged with ``BL_MODE`` 2
whose beats are still queued when an apply sets ``BL_MODE`` 0 still leaves
with its marked beats' ``VALID`` clear. Assertions check that a hand-over
names written slots that are not yet final, that no hand-over comes with
``BL_MODE`` 0 and that no slot is issued before it is final.

Blooming suppression
--------------------

clm_bloom holds the echoes of the row being ranged in flops, one entry per
channel and zone slot with the echo's valid and source flags, its range and
intensity, a sticky mark and a delivered bit. Each valid lane result passes a
two-entry queue and then a three-step compare, one echo a cycle. In the
first step the echo is written into the table and the entries of the
channels up to two away are read through channel muxes. An entry of a
channel outside the row or beyond the active ``BL_RADIUS`` reads as invalid.
The second step tests every pair both ways (the entering echo against a held
source, and a held echo against the entering one if it is a source) and
registers the results, and the third ORs them into the marks. The table
already holds every echo that entered earlier, so each pair is compared
once, by the later of its two echoes. With three zones that is 12 range tests
and 24 intensity tests. Marks never feed back into the rule, so the order in
which the lanes deliver does not matter. An invalid echo can neither mark nor
be marked, so it skips the queue and only sets its delivered bit. We need
this because stage B hands out invalid zones one a cycle, while a lane's
valid echoes are at least 16 cycles apart, and two queue entries cover both
lanes in one cycle.

A pointer walks the channels of the row. The pointer's pixel is final when
every pixel from ``c - BL_RADIUS`` to ``c + BL_RADIUS`` that exists has all
its delivered bits set, and it is then handed to the record packer with its
marks and the clear flag of ``BL_MODE`` 2, one pixel a cycle. Handing over
channel ``NUM_CH - 1`` clears the flags, marks and delivered bits for the
next row, whose first echo may arrive in that same cycle. With ``BL_MODE`` 0
nothing is taken in and ``o_idle`` stays high.

====== ========================================================= =========
Step   Work                                                      Cycle
====== ========================================================= =========
Input  Lane result on ``i_res``, source flag, queue write        *n*
C0     Queue head written into the table, neighbour entries read *n* + 1
C1     Range and intensity tests of every pair, both ways        *n* + 2
C2     Pair results ORed into the marks, delivered bit set       *n* + 3
H0     Final test of the pointer's pixel, its marks read         *n* + 4
H1     ``o_final_valid`` with the pixel                          *n* + 5
====== ========================================================= =========

A pixel whose last needed echo is valid is therefore handed over 5 cycles
after that echo is on ``i_res``, or 6 if the echo waited in the queue behind
the other lane's echo of the same cycle. If the last needed echo is invalid
it takes 2 cycles. Pixels that become final together leave one a cycle, so
a pixel is handed over within those cycles of its window's last echo or in
the cycle after the pixel before it, whichever is later. With two zones or
more the lanes deliver at most one pixel a cycle and the pointer keeps up.
With one zone the lanes can deliver two pixels a cycle when their echoes are
invalid, and pixels then wait for their turn, as they would in the record
packer, which then sends one beat a pixel. With
the lanes' channel order the last echo of a row frees at most
``BL_RADIUS + 2`` pixels, and since the record packer sends ``ZONES`` beats
per pixel, only the first of them adds to the stream's latency.

``o_idle`` is a register, loaded from the next-state values of the row flag
and the hand-over. It is high exactly while no row is in progress and no
pixel is on ``o_final_valid``, and a row's first lane result lowers it one
cycle later. We register it because it feeds the sequencer's apply, which
loads the settings of every unit, and the lane results would otherwise reach
that load through it in the same cycle. The cycle of a first result changes
nothing for the sequencer. Every lane result belongs to a line that the
sequencer still counts as open, because clm_out reports a line written only
two cycles after its last result, and whose credits are still out. So in
that cycle the apply waits for the open line and ``BUSY`` is high for the
credits. ``a_res_line_open``, bound into clm_top, checks this in every
top-level simulation, and ``a_idle`` in clm_bloom checks the flag against
the row and the hand-over.

Histogram readout
-----------------

clm_dma copies the coarse histograms of one line to memory. An arm takes
the base and mask and waits for the next last coarse shot of a line, which
is the coarse shot with ``last`` set in line mode and the last coarse shot
of row ``ROWS - 1`` in flash mode. That shot's parity names the bank to copy
and its mode the layout, so a line is copied in the mode it was measured in
whatever the mode at the arm. From then on each masked channel waits for a
rising edge of its ``readable`` flag for that bank. We look for the edge
rather than the level, because with one coarse shot a line the bank can
still be readable from two lines back when the line is chosen. In flash
mode the flag rises after the last row's tap, so all rows of a channel
become ready together.

The unit copies pixels. In line mode a pixel is a channel, with its region
at ``DMA_BASE + 768 * c``. In flash mode each masked channel has ``ROWS``
pixels, and pixel ``p = row * NUM_CH + c`` is read from its row's region of
the bank (bank address ``{row, word}``) into the region at
``DMA_BASE + 768 * p``. Every row of the mask is pending from the arm, and
the rows above 0 are dropped when the captured line turns out to be a
line-mode line.

Two read streams do the copying, so two pixels are read at once, one 64-bit
word a cycle from each channel's own bank port. A stream that finishes its
pixel takes the lowest pending pixel, which is the lowest row first and the
lowest channel within it, in the same cycle as its last grant, so it runs on
without a gap. A bank has a single port, so a stream never takes a pixel on
the channel that the other stream is still reading. With one masked channel
in flash mode, for example, one stream reads the rows in turn and the other
stays idle. The region base and the beat where the region meets a 4 KB
boundary are worked out for the next pixel over four cycles after every
take, and a stream only takes a pixel once they have settled. The read data
returns two cycles after the grant and is registered after the ``NUM_CH``:1
select.

Each stream pairs its even and odd words into a 128-bit beat and cuts the
beats into bursts as they pass. A burst ends after 16 beats, at the end of
the region or at the 4 KB boundary, whichever comes first. Beats go into the
stream's own half of a 64 by 128-bit buffer (two register-file macros side
by side), which holds two full bursts per stream. A stream gets one word of
credit for each free word of its half and requests only with credit left,
so it can never overwrite a beat that has not yet been sent. Both streams
share the buffer's single write port. A stream makes at most one beat every
other cycle, so a beat that loses the port is written in the next cycle.

When a burst's last beat is written, the burst joins its stream's queue of
complete bursts, and only from there can it reach AW. The AW register takes
the queue heads in turn, while fewer than 8 bursts are issued and not yet
answered. An accepted burst enters an 8-entry list that W reads in order,
so W beats always follow AW order and never start before their AW. B retires
the list's entries in order, which also gives the address of a failing
burst. The W data leaves from a three-entry queue behind the buffer's
registered read port, as in clm_out, which keeps W at one beat a cycle.

=========== ============= =====================================================
Block       Module        Work
=========== ============= =====================================================
Capture     clm_dma_read  Arm, choice of the line, its parity and mode, readable
                          edges, lost banks
Allocator   clm_dma_read  Lowest pending pixel, its region base and 4 KB split
                          point
Streams     clm_dma_read  Two pixels at a time on different channels, one word
                          a cycle each, credit per stream
Cutter      clm_dma_read  Beats from word pairs, burst ends at 16 beats, region
                          end and 4 KB
Buffer      clm_dma_burst 64 x 128 bits, one half per stream, one write and one
                          read a cycle
AW          clm_dma_burst Complete bursts in turn, at most 8 outstanding
W           clm_dma_burst Accepted bursts in AW order, three-entry output queue
B           clm_dma_resp  Response per accepted burst, first error and its
                          address
=========== ============= =====================================================

clm_dma only connects its three stages. clm_dma_read holds the capture
control, the allocator and the streams, and it packs the words into beats
and cuts the bursts. Each stream offers its current beat to the burst stage
with the burst it belongs to (region, first beat, length and last flag), and
it gets back a write flag when the buffer takes the beat and a credit return
when a beat of the stream is read out. It also tells the other stages of an
arm taken, of a capture being copied and of the masked channels lost in the
cycle.

clm_dma_burst writes the beats into the buffer, keeps each stream's queue of
complete bursts and drives AW and W. It gives the response stage the address
of the oldest burst that waits for its response, a registered flag that
everything taken has been handed to AW, and a flag that nothing will be
outstanding once this cycle's response is taken.

clm_dma_resp takes B, decides the first fault and keeps the status and the
interrupt event. Its stop and its capture end are combinational, so the
streams and AW stop in the cycle of the fault. The stages are therefore not
separated by registers, and a path can run from one stage into the next,
for example from a B response through the stop to the AW load.

With free banks and a ready memory, the two streams fill the buffer at 128
bits a cycle and W drains it as fast. The memory side adds only the drain
of the last bursts after the last read. With an odd number of pixels the
last pixel is read by one stream alone, at half the rate.

A fault stops the capture, and the first one decides ``ERR`` and
``DMA_ADDR``. An error response, or a lost flag on a masked channel that
has had its edge but not all its reads (of every row in flash mode), stops
the streams and any new AW in the same cycle. An AW already offered stays
until it is accepted, every accepted burst still sends its W beats, and the
capture ends once the last response is taken. Complete bursts not yet
offered are dropped. The overrun address is added up in the cycle after the
fault, so an overrun with nothing outstanding ends two cycles after the lost
flag. It is the base of the lowest lost channel's region, which in flash
mode is that channel's row 0 region, whichever rows are still unread. Reads
of the bank can still be granted in the cycle of the lost flag, but their
data never reaches AW.

The AW, W and B valid and ready flops take the port reset, like the stream
flops of clm_out. Everything else, including the status, takes the internal
reset. A memory that never answers holds the capture with ``BUSY`` set, and
ranging never waits for the readout, because the accumulator always wins
its region's port.

The three stages were proved equivalent to the single module that they
replaced (``rtl/clm_dma.sv`` of commit e62dd92), both flattened, with
Yosys's equivalence passes in the default, ch1, ch4, ch32, rows1 and ch24z3
builds. The script pairs the registers of both sides by name and turns the
buffer's macros into ports of both sides. For ch32, for example:

::

   git show e62dd92:rtl/clm_dma.sv > build/clm_dma_single.sv
   python3 dv/formal/equiv_split.py --top clm_dma --single build/clm_dma_single.sv \
       --split rtl/clm_dma_pkg.sv,rtl/clm_dma_read.sv,rtl/clm_dma_burst.sv,rtl/clm_dma_resp.sv,rtl/clm_dma.sv \
       --blackbox fakeregfile_128x64 --build ch32 --work build/equiv_split/ch32

Statistics
----------

clm_stat serves all channels. It works in line counts, one set per channel
and line parity, and the period counts only ever take whole lines. The gate
beats of each channel add their singles and accepts to the line count of the
beat's parity, whatever their row. Each lane result marks its row as ranged
in the line counts of its channel and parity, sets that row's valid-echo
flag when its echo is valid and counts its echo when it is saturated. Both inputs
are registered once on the way in, because they come from all over the
block.

A line ends with clm_out's line-written pulse. Lines end in order and
alternate parity, so the unit keeps the parity of the next line to end in a
flop that starts at 0 after reset. In the cycle of the pulse it decides
against ``STAT_PERIOD`` and its count of lines in the period whether the
line is counted, whether it completes the period, or whether it is dropped.
A line is dropped when ``STAT_PERIOD`` is 0, and when it is written in the
cycle of a ``STAT_PERIOD`` write without completing the old period.

The counted line is folded into the period counts in the next cycle, and
its line counts are cleared in the same cycle. The clear and the fold select
of each parity reach every line count of every channel, about a thousand
inputs in the default build, so both are decoded in the decide step, from
the line pulse, the decision and the parity of the line, into a register per
parity (``clear_r`` and ``fold_sel_r``). In the fold step only these
registers and their buffer trees come before the adds, and an assertion
checks that they equal the decode of the fold step's own flags in every
cycle, so the fold and clear happen in the same cycle as before. Decoded in
the fold step itself, from ``fold_parity_r`` through the select into the
line singles add, the path was the worst of the default build (+4.3 ps with
an ideal clock). A 44-bit add of the singles
would take most of the clock period at the slow corner, so singles and
accepts are each kept as a low part as wide as the line count and a 16-bit
high part. The fold adds the line count to the low part and registers the carry,
and the carry goes into the high part in the following cycle. NORET and SAT
are narrow enough to take their line in one add. The line's NORET is the
number of its rows that were ranged without a valid echo, which is 0 or 1
in line mode and up to ``ROWS`` in flash mode. In the cycle after the
fold, a line that completed the period copies every channel's counts, high
part plus pending carry, to the snapshots, ``PERIODS`` counts up and the
period counts start again from zero.

=================== ============ ===========================================
Step                Cycle        Work
=================== ============ ===========================================
Decide              t            Line written, counted or dropped, period end
Fold                t + 1        Line counts into the low parts and NORET,
                                 SAT, line counts cleared, alarm tests
Snapshot            t + 2        Carries into the high parts, snapshot copy,
                                 alarm bits set
Visible             t + 3        Snapshots, ``PERIODS``, alarms and the
                                 interrupt event
=================== ============ ===========================================

A ``STAT_PERIOD`` write could simply clear the period counts at once, but a
line written in the cycle of the write that completes the old period is
still being folded then. The restart pulse is therefore delayed by two
cycles and clears the counts in the snapshot step, as a period end does.
In that cycle a line written in the cycle after the write is in its fold
step and adds to zero, while a line written with the write has already
folded and gives its snapshot. The count of lines in the period is cleared
at once, because the decision of the next line uses it.

An alarm is tested in the fold step. Its bit is set when the channel's
count was below a nonzero threshold before the line and is at or above it
after, and a set wins over a clear from an ``ALARM_NORET`` or ``ALARM_SAT``
write in the same cycle. Every such crossing gives an interrupt event, also
when the bit is still set from an earlier one, so software that only
cleared ``IRQ_STATUS`` hears of it. ``ST_AMBIENT`` is a plain register
loaded with ``a8`` at each zone load, which in flash mode makes it the
latest row's.

The counts wrap, but none can reach its width within a legal line or
period. A flash line of four rows with 510 shots per pixel holds at most
200,540,160 singles and 1,566,720 accepts, which fit the 28-bit and 21-bit
line counts (``26 + ROW_BITS`` and ``19 + ROW_BITS`` bits). The line's SAT
count holds ``ROWS * ZONES`` echoes, and the period widths are those of
the interface specification, ``ROW_BITS`` wider than a line-mode line would
need. In the default build each channel holds about 400 flops: 122 in the
line counts, 121 in the period counts, 119 in the snapshot, 24 for the
ambient and the rest in input and alarm registers, and two more flops
hold the early clear and fold select of each parity. Synthesis of the unit
alone gives 12,897 registers at 32 channels and meets 384 MHz with 28 ps of
estimated slack and 413 ps with an ideal clock there, and 168 ps estimated
and 351 ps ideal at 16 channels (``make synth-run-clm_stat-ch32`` and
``make synth-run-clm_stat-default``). The tightest path of the unit runs
into the low add of the period counts, at 32 channels from the snapshot
flag that restarts them and at 16 from the fold select. No path of the unit
is among the 200 worst of the default build (``make synth-full``).

The unit relies on two properties of its inputs, and assertions check
both. No gate beat or lane result of a line's parity arrives in the cycle
its line count is folded, which holds because the next line of that
parity starts its gates long after. The parity of a written line is that
of the latest lane result.

Register block
--------------

clm_regs answers each APB access in its access phase without wait states,
so reads are decoded combinationally. It holds the address decode, ``CTRL``,
the status and interrupt registers, the readout and statistics registers
and the read data. The staged settings are kept in clm_regs_settings, which
takes the write strobe and the decoded walk and channel selects from
clm_regs and returns its staging copies for reads. The staging words of
``BLOOM`` and ``BLOOM_SRC`` and their clamps sit in clm_regs_bloom below it,
which hands the clamped fields to the active settings at the apply.
clm_regs_usable registers the usable-neighbour bits from the active pixel
settings.

Each staged register has a staging word that APB writes and reads, masked to
its defined bits, and an active copy that the units see. The clamp of each
field is combinational on the staging word. At an apply, the clamped value
loads the active copy and is written back to staging, merged with any write
in the same cycle. ``LINE_COUNT``, ``FLASH``, the walk table and the pixel
settings have no illegal values and are copied unclamped.

The three register files share their write merge, range limit and staging
step through the package clm_regs_pkg. ``merge`` takes each byte lane
from the bus where ``PSTRB`` is set and from the old word elsewhere,
``limit`` clamps a field of up to 16 bits between two bounds, and
``staged`` gives the next staging word from the clamped and current words,
the apply and the write. The address compare ``hit`` sits there too.
Every clamp, the blooming ones included, calls the same 16-bit ``limit``. When the package replaced the three copies, the
register block was proved equivalent to its version of commit e087fc9,
both flattened, with Yosys's equivalence passes in all eleven builds. For
the default build:

::

   (git show e087fc9:rtl/clm_regs_bloom.sv; git show e087fc9:rtl/clm_regs_settings.sv;
    git show e087fc9:rtl/clm_regs.sv) > build/clm_regs_single.sv
   python3 dv/formal/equiv_split.py --top clm_regs --single build/clm_regs_single.sv \
       --split rtl/clm_regs_pkg.sv,rtl/clm_regs_bloom.sv,rtl/clm_regs_settings.sv,rtl/clm_regs.sv \
       --build default --work build/equiv_split/regs_default

``CH_MASK``, ``CH_T0`` and ``CH_CAL`` have a staging and an active copy for
every pixel. The channel block at ``0x400 + 32c`` is a window onto row
``PIX_ROW``, so a write goes to the staging copy of pixel (``PIX_ROW``,
*c*) and a read returns it. ``PIX_ROW`` is a plain register that acts from
the next access. Its field has two bits, and a value at or above ``ROWS``
stores ``ROWS - 1``. One apply copies every pixel's staging to its active
copy. ``CH_ALARM``, ``SINGLES`` and ``ACCEPTS`` stay per channel and ignore
``PIX_ROW``.

``FLASH`` holds ``MODE`` and ``ROW_SETTLE``. In the one-row build its
defined bits leave out ``MODE``, so the bit reads 0 and the mode never
changes. ``o_mode_change`` is high while the staged ``MODE`` differs from
the active one, and the sequencer then holds the apply until the record
buffer is empty.

``UPDATE`` sets a pending flag, which the sequencer turns into an apply when
it is safe. ``CNT_CLR`` becomes a one-cycle pulse to the counters. Interrupt
events set their status bits, and an event wins over a clear in the same
cycle. ``o_irq`` is registered.

Storage
-------

The two RAM wrappers keep flops up to 4096 bits and use 128 by 64 macros
above that, and elaboration stops with an error for a size that no macro
arrangement fits. The single-port wrapper takes at most one macro, because
clm_chist gives every row region its own wrapper. The two-port wrapper builds
a deeper memory from one macro per 128 words, only the addressed macro is
enabled, and the read data follows the macro of the last read. Both flop versions behave like the macros, including a read
output that holds its value through a write. The macro models in
``rtl/macros`` serve simulation only, and the layout uses the macro views of
the PDK.

================ =============== ============================== ===============================
Storage          Unit            Size                           Implementation
================ =============== ============================== ===============================
Coarse banks     clm_chist       2 per channel, ``ROWS``        SRAM macro per region in all
                                 regions of 96 x 64, each on    builds
                                 128 words
Record buffer    clm_out         1 bank per lane, 2 flash lines Flops in the 1-channel,
                                 of ``ROWS * ceil(NUM_CH / 2)   4-channel, one-zone and one-row
                                 * ZONES`` beats, rounded up to builds, register-file macros in
                                 a power of two                 the others, two stacked at 32
                                                                channels and with three zones
Fine histograms  clm_fhist       ``max(ROWS, 2)`` x ZONES x 96  Flops
                                 x 8 bits
Zone buffer      clm_rng_stage_b 2 x 64 x 16 bits               Flops
Peak ring        clm_peak        64 or 128 x 10 bits            Flops
================ =============== ============================== ===============================

The record banks hold 128 words in the default build and 256 at 32
channels and with three zones. The logarithm table ``clm_ln_table`` is a
constant case table written by ``rtl/gen_ln_table.py``.

No array read can pass the end of its array in any build (``make elab``), so
synthesis never has to pick a value for a missing entry. The record banks get
a power of two words for this, which costs 64 unused words per bank in the
three-zone build. Where a pointer wraps before the end of its array (the
record queue, the slot flags of clm_out and the lane's summary queue), where
an index has codes beyond its array (the lane's channel, row and zone
selects in some builds) or where it may run past bin 95 (the fine-histogram
read ports), the read goes through a copy of the array padded with constant
zeros to the full range of the index, which holds no state.

Latency budgets
---------------

The figures below are design estimates counted from the pipelines above,
not measurements. The measured figures are in the README. *E* is the last
cycle of a gate, as in the stream timing, and ``n = ceil(NUM_CH / 2)`` is
the number of channels of lane 0.

================================ ================================ ========= =============
Figure                           Estimate, latest cycle           Budget    Default build
================================ ================================ ========= =============
Zone load, from the end of the   ``E + 27 + ZONES``               160       29 cycles
last coarse gate
Last record, from the end of     ``E + 16 * n * ZONES + 36``      640       292 cycles
the latest last fine gate
================================ ================================ ========= =============

The record estimate takes all zones as valid and assumes a ready sink. It
breaks down as 8 cycles to fine ready, 16 cycles of lane issue per zone, 24
cycles from the last issue to its result through stages A and B, and 4
cycles through clm_out. It comes to 68, 100, 548, 164 and 420 cycles for the
1-channel, 4-channel, 32-channel, one-zone and three-zone builds.

In flash mode both estimates hold for each row, counted from that row's
gates. The rows' last fine shots are at least a shot period apart, which is longer
than a row's ranging takes in any shipped build, so the last row never
waits for the one before and the last record of a flash line follows the
last row's fine gates by the same estimate.

Limits
------

* A build with more than 64 channel zones (``NUM_CH * ZONES``) is refused,
  because the record estimate and the wait of blooming suppression for the
  ``BL_RADIUS`` pixels after the last one would come too close to the
  640-cycle budget (804 cycles at 32 channels and three zones), since each
  lane needs 16 cycles per zone. With three zones that allows up to 21
  channels. clm_top refuses such builds at elaboration, together with every
  build outside the ranges of the interface specification (Build
  parameters).
* The decision budget assertion in clm_peak counts from the tap of word 95
  and allows 3 cycles from the end of the gate to that tap. The tap comes 8
  or 9 cycles after the gate, so the assertion accepts a decision up to about
  6 cycles later than the 160-cycle budget. The estimate above is far inside
  either bound.
* A slot whose look-ahead cycle falls right after an apply passes without a
  shot, as described under the sequencer.
* In flash mode every shot waits for the gates of the shot before it and for
  ``ROW_SETTLE``, so a short period with a large ``T0``, dither and settle
  spaces the shots more than one period apart, as in the example under the
  sequencer.
