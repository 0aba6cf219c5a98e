Test plan
=========

The block is verified against one transaction-level reference model, written
in Python from the interface specification (``dv/model/clm_model.py``). It
computes the coarse and fine histograms, the zone decisions and every record
bit for bit in fixed point, and the ranges again in double precision. The
top-level testbench drives the block from a behavioural SPAD array, writes
each line's events to a file, runs the model on that file during the
simulation and compares every record, zone set and histogram as it appears.
The hardest units (coincidence, zone finder, ranging lane) have testbenches of
their own against the same model. The coincidence detector is also proved
against a one-position-per-step model by k-induction.

Every test runs from a random initial state with assertions on, in the
simulator and in Verilator, and stops on a cycle watchdog. ``make test`` runs
the list in ``dv/tests.txt``, and each figure below is printed by the test as
a ``MEASURE`` line.

Unit tests
----------

==================== ==================== =====================================================
Test                 Unit                 What it shows
==================== ==================== =====================================================
fe_align             clm_fe               Gate alignment for T0 of 0, 7, 8 and 1023 at every sub-phase, SPAD mask, blanking
coinc_straddle       clm_coinc            Windows that straddle a cycle boundary
coinc_dr1            clm_coinc            One hit with a window wider than the holdoff is accepted once
coinc_wide           clm_coinc            Returns wider than the holdoff, no ghost accept
coinc_extremes       clm_coinc            N of 1 and of SPADS, every window and holdoff at its limits
coinc_sunlight       clm_coinc            Every SPAD in every bin: an accept in every cycle at holdoff 8
coinc_random         clm_coinc            Random hits at several densities, counters and their clear
clm_chist_accum      clm_chist            Read-modify-write over several shots, lazy clear, both banks, tap, readout port
clm_chist_full       clm_chist            255 coarse shots with an accept in every cycle
clm_peak_directed    clm_peak             Both greedy-selection review cases, edge bins, close returns, empty and single-count histograms
clm_peak_random      clm_peak             Random histograms against the model in one to three zones, decision time
fhist_counting       clm_fhist            Overlapping and clipped zones, guard sums, clear, read and release
rng_lane_ranging     clm_rng              2,000 synthetic pixels, saturation, clipped zones, empty and invalid zones, zone rate
seq_schedule         clm_seq              Slot timing after reset, dither sequence, line count, credit hold, apply timing
out_stream           clm_out              Lane results in scrambled order, beat order, TLAST, stability, credits
regs_apb             clm_regs             Every register, reset values, strobes, clamping at apply, PSLVERR, W1C, first access after reset
mutant_seq_final     clm_seq              End of a counted run, added for a surviving mutant
==================== ==================== =====================================================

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
top_update_busy         An update written during a run is applied at the drained line boundary
top_clamp_apply         Out-of-range settings are clamped at the apply
top_random              A whole random configuration, scene and sink per seed, with updates in mid-run
======================= ===============================================================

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
99 % of ranges within 1/16 fine bin of the double rng_lane_ranging        all
model, every result bit-exact
================================================= ======================= ==========

Proofs
------

Each proof is a SymbiYosys job in ``dv/formal``, and ``make formal`` fails
any job that does not end in PASS within 600 s. The proof tool takes only
immediate assertions and clocked assertions of one expression, so the units
are read with their own assertions ignored and the harness holds the
properties. The accumulator, fine-histogram and zone-finder properties are
written again as concurrent assertions in bind modules under ``dv/sva``.
Their file lists are part of those units' testbenches and of the top-level
testbench, so every simulation of them checks every bin and every decision,
in the simulator and in Verilator.

================ ================================================================== =================
Proof            Property                                                           Kind, depth
================ ================================================================== =================
clm_coinc        Events equal a one-position-per-step model, 4 SPADs, window up to  k-induction, 6
                 8, any N and holdoff, across cycle boundaries
clm_out_stream   Stream held stable while not ready, closed after a port reset, 2   unbounded (PDR)
                 channels
clm_out_order    Beats in channel and echo order, TLAST on the last beat, payload   bounded, 12
                 of one tracked slot
clm_chist_incr   Every bank write, tap word and readout of a readable bank carries  k-induction, 16
                 in each bin the accepts since the bank's lazy clear, across bank
                 swaps, and each tap word comes three cycles after the last beat
                 of its word
clm_fhist_incr   Every bin read through either lane port holds the fine accepts     k-induction, 3
                 that the loaded zone set places in it since the clear, across
                 buffer swaps, with every input free
clm_peak_bound   The zone set loads within 151 cycles of tap word 95 and at no      unbounded (PDR),
                 other time, for any tap data and settings, ZONES 1, 2 and 3        one job per ZONES
================ ================================================================== =================

The accumulator proof tracks one bank, one word and one bin, each free but
constant, so it covers every bin. Its banks are a RAM model that keeps only
the word at the tracked address and returns a free value for any other read
(``dv/formal/common``). Gates follow the line order of the sequencer, with
any number of coarse and fine shots and any gap between gates. A gate starts
at word 0 and ends after word 95, but the words between may come in any order
as long as no word follows itself. The real order is one of these, and the
freedom keeps every state within a few cycles of reset, which the induction
needs, because the gate length is fixed at 768 cycles in the package and
cannot be shortened for a proof. A bin is checked from the first coarse shot
that passes it after reset, and a readout is checked when its bank reads as
readable.

The fine-histogram proof abstracts nothing. It tracks one parity, zone and
bin, and also asserts that the unit's zone register and tracked bin equal the
harness's, which the induction needs.

The zone-finder proof feeds tap passes of 96 words, one every eight cycles,
with free data and settings, and resets at any time. No part of the data path
reaches the property, so the proof engine drops it and proves the control path
whole. A pass may start at any time after reset or after the previous
decision. A real line keeps passes at least two shot periods apart, so a trace
that broke the bound there would break it here as well. The proof also
asserts one fact about the inside of the unit, that the bin serialiser has
emitted one bin a cycle since the second cycle after word 0, and names the
serialiser's step count (``step_r``) for it. Without this lemma the engine had
not finished after 40 minutes. The bound of 151 cycles takes word 95 to come
at most 9 cycles after the end of the gate, as the stream timing in the
design description gives it, which makes 160 cycles from the gate end. Of that path, the
detector's 3 cycles and the accumulator's 3 cycles from the last beat of a
word to its tap are proved. The front end's 3 cycles are not.

Planted faults
--------------

Thirty one-line faults, drawn once across the units, are run against their
own tests by ``make mutants``. The table and the fate of every survivor are
kept with the mutation scripts.

Planned
-------

The histogram readout and the statistics unit are not built yet. Their tests
are planned as follows.

* Readout at 32 channels with one coarse and one fine shot a line into a
  ready memory: the capture completes before the bank is reclaimed, with no
  overrun (two channels' banks read every cycle).
* An error response in mid-capture: the outstanding writes drain, no new
  burst starts, and the status and address are reported with the interrupt.
* A bank reclaimed during a slow capture: overrun status on the same path.
* Statistics periods: counters copied and cleared at the period end, and the
  alarm interrupts at their thresholds.
