Design review
=============

The plan was reviewed before any RTL was written, and reviewed a second time
against the requirements while the units were built. Each finding below came
with a concrete failing case, and each changed the plan. The last column names
the test or run that shows the fixed behaviour. Tests are named as they appear
in ``dv/tests.txt`` and run under ``make test``.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - critical
     - With N = 1, a 32-bin window and holdoff 8, one hit at bin 100 was
       accepted again at 109, 118 and 127, because the window still held it
       after the holdoff. A wide return produced ghost copies of the echo.
     - A hit at or before the last blocked position is spent and never counts
       again, so each accept marks the arrival of the Nth fresh SPAD.
     - ``coinc_dr1``, ``coinc_wide`` and the coincidence proof, ``top_wide_return``
   * - DR-2
     - major
     - With a minimum separation of 8 and peaks of 60, 50 and 45 at bins 14,
       17 and 23, a pick of one candidate per word kept 17, which 14 then
       suppressed, and 23 was lost.
     - Greedy selection over local maxima, exact for one to three zones. The
       zone finder runs the whole selection in one pass over the final-shot
       tap, so it needs no scan of the bank.
     - ``clm_peak_directed`` (both cases, one to three zones), ``clm_peak_random``, ``top_close_returns``
   * - DR-3
     - major
     - Holdoff 8 blocked nine positions, so a channel could not accept in
       every cycle and the full-rate histogram target could not be run.
     - The holdoff is the spacing between accepts. The dead time after an
       accept is H = holdoff - 1 bins, which is what the pileup sum covers.
     - ``coinc_sunlight``, ``top_sunlight``, ``top_dense`` (every build)
   * - DR-4
     - minor
     - Behind a return detected on every shot no shot is live (D = 0).
       Treating that as saturation spread eight saturated bins and moved the
       centroid one bin late.
     - D = 0 gives r = 0 without a flag. Only D > 0 with every live shot
       detected saturates.
     - ``rng_lane_ranging`` (saturated pixels with nothing live behind them)
   * - DR-5
     - major
     - With the reset distributed through registers, the stream and write
       channel valids stayed high for two cycles after the reset pin fell.
     - Port handshake flops and the laser pin take the reset pin directly and
       stay closed until the last reset stage has ended.
     - ``top_reset_stream``, ``top_mid_gate``, ``regs_apb`` (access in the first cycle after reset)
   * - DR-6
     - minor
     - A reset 200 cycles after a shot, then an immediate enable, fired the
       next shot 208 cycles after the previous one, and the old shot's return
       showed as a false echo.
     - The shot timer runs a full period after reset before the first slot.
     - ``top_reset_shot``, ``seq_schedule``
   * - DR-7
     - major
     - The second ranging stage needed about 40 cycles a zone, which put the
       last record of the default build at about 680 cycles, over the
       640-cycle target.
     - The peak is tracked in the first stage, the zone buffer is double, the
       width is read eight bins a cycle, and every stage takes a zone every
       16 cycles.
     - ``top_record_latency``, ``top_line`` (default build)
   * - DR-8
     - major
     - 32 channels needed 768 cycles of lane time, and the plan had excused
       that build and three zones from the latency target.
     - The lanes stream only the 64 data bins. The fine histogram counts the
       guard's dead-time sum during the fine phase, and a second read port
       supplies the bins leaving the dead-time window.
     - ``top_record_latency`` and ``top_line`` in every build, ``rng_lane_ranging`` (lane latency)
   * - DR-9
     - major
     - With 32 channels and one shot per phase, reading one coarse word a
       cycle took 3,072 cycles, longer than the idle bank stays readable.
     - The readout takes two channels' banks a cycle, 128 bits a cycle.
     - ``top_dma_bandwidth`` in the ch32 build (the capture of every channel ends before the first bank is reclaimed), ``top_dma_capture``

Findings of the second review
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-10
     - major
     - A strong echo detected on nearly every shot leaves a bin where every
       live shot fired, often with one or two live shots. Its r was infinite,
       so the peak search locked onto the last stray photon, several bins
       late.
     - A saturated bin takes r = ln(2D), and bins with fewer than Kf/16 live
       shots are left out of the peak search. The saturation flag is kept.
     - ``rng_lane_ranging`` (the failing case itself), model self-checks
   * - DR-11
     - major
     - In the dark, a single noise count gives zero ambient and a threshold of
       zero, so a peak of one passed "at or above". The zone then ranged an
       empty fine histogram as 0/0 and reported a valid echo.
     - A zone needs a peak strictly above the threshold, and an echo whose
       ambient-subtracted five-bin sum is zero is not valid.
     - ``top_dark``, ``clm_peak_directed`` (single count), ``rng_lane_ranging`` (empty zone)
   * - DR-12
     - major
     - When one end of a zone lies outside the gate, below the blanking limit
       or behind a saturated return, its eight edge bins read zero and the
       16-bin ambient mean was halved, which biased weak echoes.
     - An edge group is used only when all its bins are inside the gate,
       unblanked and live. With one usable group its own mean is taken.
     - ``rng_lane_ranging`` (zones clipped at both gate edges and by the blanking limit), ``top_edge_bins``
   * - DR-13
     - major
     - A field that spans two bytes, such as the shot period was clamped at each byte
       write, so two byte writes from 960 to 1040 stored 1216 without error.
     - Staging keeps bytes as written. Clamping happens at the apply, and the
       clamped value is written back to staging.
     - ``regs_apb`` (the two byte writes), ``top_period_bytes``, ``top_clamp_apply``

Findings of the flash-mode review
---------------------------------

Flash mode was reviewed once before its RTL was written, against the
requirements and the whole plan. The reviewer worked concrete cases through
normal operation, limits, errors, mode changes and the budgets, and each
finding changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - FM-1
     - critical
     - The output FIFO was sized for two flash lines, but the credits were
       not stated. If line mode drew 16 credits from a pool of 128, a stalled
       sink let lines L to L+7 start, and records placed by parity, channel
       and echo overwrote records not yet sent. With a pool per mode, a
       switch to flash applied while lines L and L+1 were queued let flash
       line L+2 write row 0 over the slots of line L.
     - The credit pool is two lines of the active mode, and FIFO slots are
       addressed by parity, row, channel and echo. A mode change is applied
       only when every credit has come back and the FIFO is empty.
     - ``top_flash_backpressure`` (sink stalled across a switch in each
       direction, and the laser held as in line mode), ``top_flash_random``
   * - FM-2
     - major
     - A flash line at Kc = Kf = 255 in full sunlight brings one channel
       2.0 x 10^8 singles and 1.6 x 10^6 accepts. The 26-bit and 19-bit line
       counts wrapped after 683 shots, and the NORET and SAT period fields
       overflowed.
     - Every line count, period count and statistics register field grows
       by ROW_BITS bits.
     - ``top_flash_stat``, ``top_flash_dense``, ``stat_unit`` (counter
       limits), model self-checks
   * - FM-3
     - major
     - With a T0 per pixel, row r at dither 255 and T0 1023 followed by row
       r+1 at dither 0 and T0 0 puts two gates of one channel only about 32
       cycles apart, and the next row's tap starts about 49 cycles after the
       end of row r's gate. A zone finder that scanned the bank after the
       shot would still have been busy. The plan also left only one cycle
       for the row to settle.
     - The zone finder stays tap-only, and its load must come before the
       next row's first tap word, which a concurrent assertion checks in
       every test. The room between the gates is stated as about 32 cycles.
     - ``top_flash_latency`` (T0 1023 then 0 on adjacent rows, with dither
       255 then 127, because the dither generator never gives 0 after 255,
       and a second pass without dither), ``top_flash_line``
   * - FM-4
     - major
     - Flash mode at Kc = Kf = 1, with an ARM after the last coarse shot of
       line L, then MODE set to line mode and UPDATE. The captured line L+1
       ran in line mode, but a layout taken at the arm copied its row 0
       beside rows 1 to 3 of flash line L-1, and the status read OK.
     - The capture takes its layout and bank parity from the captured
       line's last coarse shot. The case is in the table of requests that
       meet in the interface specification.
     - ``top_flash_dma`` (an ARM across a mode change in each direction)
   * - FM-5
     - major
     - With four channels, a switch back to line mode: the apply followed
       the last record and the next slot fired at once, so ``o_row`` moved
       from 3 to 0 with two cycles to settle before a gate with T0 = 0
       opened.
     - A shot whose row differs from the settled row is held until the new
       row has been shown for ROW_SETTLE cycles, in both modes. After the
       last flash line ``o_row`` returns to 0 once the last gate has closed.
     - ``top_flash_row`` (in flash mode and at both switches), the
       ``o_row`` check of every top-level test, ``top_flash_mid_gate``
       (reset in a flash gate)

Findings of the spatial-coincidence review
------------------------------------------

Spatial coincidence was reviewed once before its RTL was written, against
the requirements and the whole plan, by working concrete cases through
ordinary operation, the limits, mode changes and the budgets.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SC-1
     - critical
     - Sixteen channels, T0 all 0, SP_MODE 2, SP_N 2, channel 5 masked to
       one SPAD. Channel 5 can never raise a flag, so channels 4 and 6,
       which needed both neighbours, never accepted. Their histograms stayed
       empty, every echo was invalid and two good pixels raised no-return
       alarms.
     - A neighbour is usable only when its T0 is within SKEW_MAX of ours and
       it has at least SP_N enabled SPADs, worked out per pixel from the
       active settings. A pixel needs min(SP_MODE, usable neighbours)
       confirmations.
     - ``top_spatial_mask`` (a masked and a partly masked neighbour, both
       modes, line and flash mode), ``regs_apb`` (the usable bits)
   * - SC-2
     - major
     - With the delay always in the event path, SP_MODE 0 moved the bank
       reclaim 8 cycles later. An error response 10 cycles after the gate
       opened then gave SLVERR where the block had given OVERRUN, and a
       credit returned later shifted a held line by a whole period.
     - The spatial stage is bypassed while the active SP_MODE is 0, so the
       latency changes only at an apply. The interface specification gives
       every timing that moves, for both settings.
     - Every existing test with SP_MODE 0, and ``top_dma_err_overrun_sp1``,
       ``top_zone_latency_sp1``, ``top_record_latency_sp1``,
       ``top_flash_latency_sp1`` and their ``_sp2`` forms with spatial
       coincidence on. The zone-latency forms also check that every load
       and the last record move by exactly 9 cycles.
   * - SC-3
     - major
     - N 2, W 32, holdoff 8, SP_MODE 1, SP_WIN 0. Channel c's SPADs fired
       at 1000 and 1002 and the neighbour's coincidence came at 1020.
       Position 1002 was refused and spent nothing, so c accepted at 1020,
       18 bins late, in a bin where it saw no photon.
     - An accept also needs a hit of the channel's own at its position. The
       claim that the pileup correction stays exact was dropped, and the
       design description gives the bias that the model measures.
     - ``coinc_own_hit``, ``coinc_confirm``, ``top_spatial_own_hit``
   * - SC-4
     - major
     - T0 0 on channel c and 32 on c + 1. The neighbour's beat j + 1 left its
       front end 5 cycles after ours, and its flag needed about three more
       stages, so a delay of 5 missed flags at the skew limit. An offset
       worked out at the apply was wrong when the dither's low bits changed
       it from shot to shot.
     - SP_DELAY follows from the stage count (9). Each neighbour's flags are
       kept for 16 beats with their beat index and looked up by the index of
       our delayed beat. The last record at 24 channels and three zones is
       then about 620 of 640 cycles.
     - ``top_spatial_skew`` (T0 differences 0, ±31, ±32, ±33 over every
       dither sub-phase), ``spatial_directed``, ``top_record_latency`` with
       spatial coincidence on in the build of 24 channels and three zones
       (``top_record_latency_sp1`` in ``ch24z3``)
   * - SC-5
     - minor
     - The rule "a channel with no neighbour accepts as if off" could be
       read as leaving the edge channels unfiltered, or as making channel 0
       wait for a second neighbour at SP_MODE 2.
     - Edge channels need their one neighbour in either mode. Only a pixel
       with no usable neighbour is unfiltered.
     - ``top_spatial_edge``

Findings of the blooming-suppression review
-------------------------------------------

Blooming suppression was reviewed once before its RTL was written, against
the requirements and the whole plan, by working concrete cases through
ordinary operation, the limits, mode changes and the budgets.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - BL-1
     - major
     - 24 channels, three zones, BL_RADIUS 2, spatial coincidence on. The
       lanes finish channels 22 and 23 together, so pixels 20 to 23 (12
       beats, against 4 before) leave after the last lane result, behind
       the queue, the compare and the hand-over. From the measured 620
       cycles that gives about 633, and from the plan's own estimate about
       643, against the bound of 640. Lowering the limit after a miss would
       have rewritten a figure from results.
     - The tail is (BL_RADIUS + 2) x ZONES beats plus about 6 cycles. The
       largest legal NUM_CH x ZONES becomes 64 by that calculation, before
       any RTL (32 channels with two zones, 21 with three). The build of 24
       channels and three zones is replaced by one of 21, and 72 channel
       zones are refused at elaboration.
     - ``top_record_latency_bl`` (BL_RADIUS 2 with spatial coincidence on, in
       default, ``ch32`` and ``ch21z3``), ``make lint`` (``lint-refused``:
       24 channels with three zones)
   * - BL-2
     - major
     - Default build, BL_MODE 1, LINE_COUNT 1. About 200 cycles after the
       last fine gate software writes BL_MODE 0 and UPDATE. Ranging is idle,
       so the update applied at once, pixels 6 to 15 were never handed
       over, the packer held them, TLAST never left and ten credits never
       came back.
     - Every apply, the immediate one while idle included, waits until
       every started line's records are in the output FIFO and final, and
       BUSY means the same.
     - ``top_bloom_apply_idle`` (after the last line of LINE_COUNT),
       ``top_bloom_apply_disable`` (after EN is cleared in mid-line),
       ``seq_schedule`` (apply and BUSY held while the unit is busy)
   * - BL-3
     - minor
     - The plan left open a two-entry queue or a direct compare between the
       lanes. The direct compare needs 50 comparators at BL_RADIUS 2 and
       three zones, not 24, and if a lane delivered a whole record, six
       echoes in one cycle would overflow a two-entry queue and a ghost
       would go unmarked.
     - Each lane delivers one echo at a time, and a two-entry queue feeds
       one echo a cycle into a compare stage of 4 x BL_RADIUS_MAX x ZONES
       comparators.
     - ``bloom_directed`` and ``bloom_random`` (both lanes in the same cycle,
       one echo a source of the other), ``top_bloom_lanes``
   * - BL-4
     - minor
     - BL_RADIUS 1, BL_SHIFT 1, BL_SRC_MIN 200, one range. Channel 8
       saturated at 4000, channel 9 at 600, 10 at 250 and 11 at 100. Read
       with the lane's VALID, 9, 10 and 11 are marked, a chain past the
       radius. Read with the VALID after clearing, 10 is not. The model and
       the RTL could take different readings.
     - Valid, saturated and intensity in the rule are the lane result's,
       before any mark, so a marked source still marks. The specification
       states the chain.
     - ``top_bloom_chain`` (BL_MODE 1 and 2), ``bloom_directed``, the
       model checks of ``make model-test``
   * - BL-5
     - minor
     - Sink stalled, a BL_MODE 2 line queued with a decided ghost on
       channel 5, then BL_MODE 0 applied. The plan allowed the beat to leave
       with VALID 0 and o_tuser 1, or with VALID 0 and o_tuser 0, which
       looks like a missing return. Two bits per slot also could not tell
       an undecided beat from an unmarked one.
     - VALID clearing and o_tuser come only from the slot's stored bits,
       stored as 0 for lines ranged with BL_MODE 0. Each slot has three
       bits (final, mark, clear).
     - ``top_bloom_stall_apply`` (BL_MODE 2 to 0 and 0 to 1 under a stalled
       sink), ``out_final``
