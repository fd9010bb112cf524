..
   =============================================================================
   design_review.rst : faults found in the plan and their tests
   =============================================================================

#############
Design Review
#############

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, working concrete cases through it. Each fault they
could show is listed in the following table with its fix and the test that
covers it. A later reading of the plan added rows R1 to R6. Rows 15 to 24
come from the review of the change that moved acquisition ahead of the data
path, section `Acquisition change`_.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A single sequencer spanning the 35-word pipeline waited for the last
       beat while the next read gate rose, so the next sector got no packet
       and the formatter hung.
     - High
     - Acquisition machine and framer joined by an in-order event queue. The
       front returns to Idle at the gate fall and starts on a level-armed
       gate.
     - ``back_to_back`` and ``end_alignment_train`` in preset mode,
       ``delay_change`` with acquisition at the 12-word gap
   * - 2
     - The sync window was counted at the interpolator but judged 36 words
       later, so a good mark early in a short window was missed and a long
       window invited false matches.
     - High
     - Window bounds are bit indices judged at the framer.
     - ``sync_window`` (mark at the first and last index and one past)
   * - 3
     - With TREADY low across two sectors the second end beat was lost or
       overwrote the first, and a start beat could land inside the previous
       packet.
     - High
     - Strict packet order, later attempts counted and emitted as empty bad
       packets after the held end.
     - ``overflow``, ``tready_low_two_packets``, ``overflow_first_packet``
   * - 4
     - A servo wedge inside the data field aborted the sector, so a split
       sector gave two bad packets.
     - High
     - SPLIT_BITS latched per attempt, loops frozen through the wedge, same
       packet continued after a resync field.
     - ``split_sector``
   * - 5
     - The APB request level outlived a short ``rst_ni`` pulse, so a write
       answered with PSLVERR still landed and a later access read a stale
       acknowledge.
     - Medium
     - The word-clock side ignores a request until it has seen it low after
       reset. The APB side keeps a core-in-reset flag and raises a request
       only with the acknowledge low.
     - ``rst_mid_traffic``, ``rst_apb_race``
   * - 6
     - The load wrote the measured frequency residual over the integrator, so
       the held 0.4 % offset was lost on the next sector and the loop slipped.
     - High
     - The slope is added to the integrator. With a held frequency the load
       sets phase only.
     - ``two_sectors_offset``
   * - 7
     - Two short windows give 0.31 % rms frequency error and 8.5 % of loads
       off by over half a bit at 20 dB.
     - High
     - Least-squares fit over several windows, correlation on front-end
       samples, phase-only load with a held frequency.
     - ``acq_stats`` (1 in 256 attempts fails in zone 0 at 26 dB, above the
       target, listed in the README)
   * - 8
     - The load edges were undercounted, so at the top rate the load landed
       inside the sync mark.
     - High
     - Correlator on DC-free front-end samples, edges counted in the
       specification, load before preamble bit 120.
     - ``gate_sweep``, ``load_survey``
   * - 9
     - The loop gain per word changes by 7.45 across the zones, so fixed gains
       overshoot at the bottom or go unstable at the top.
     - Medium
     - Acquisition and tracking gains per zone.
     - ``loop_response``
   * - 10
     - The nine-edge sample-to-NCO chain did not close at 2.5 ns.
     - Medium
     - DC removed in the interpolator tree, slicer in its own stage,
       carry-save loop-filter sum.
     - ``make synth`` (no failing path at 2.5 ns), ``loop_response``
   * - 11
     - A mark up to four samples from a fixed window centre gave a
       non-monotonic phase estimate that also scaled with amplitude.
     - Medium
     - Sample-resolution window offsets and K for the nominal amplitude.
     - ``servo_linearity``, ``servo_spread``
   * - 12
     - The design is several times what the layout flow routes whole.
     - Low
     - Whole-design synthesis and timing, place and route unit by unit.
     - ``make synth`` (place and route not run)
   * - 13
     - Adjacent servo windows sharing a word could not both be summed by one
       MAC.
     - Low
     - Each lane owns its sample's window, with two accumulator sets.
     - ``tb_servo shared_word``
   * - 14
     - A servo result dropped at a full FIFO left no trace.
     - Medium
     - Results carry kind, window and wedge number. A drop sets sticky status
       and flags the next result.
     - ``tb_servo fifo_full``, ``servo_fifo_full``
   * - R1
     - PR4 data of zeros after a 1⊕D² precoder gives a window in which every
       constant-per-interleave path ties, so a fixed tie-break could pick the
       wrong end state and emit false transitions even without noise.
     - High
     - Ties among end states are broken by the previous engine's metric, then
       by agreement with the previous block's end state.
     - ``tb_det zero_runs``
   * - R2
     - Three 32-sample correlation windows take 12 words, so at the top rate
       the load lands near preamble bit 163, after the sync mark has begun.
     - High
     - Window length and count are zone fields, and the specification sets
       the load deadline per zone.
     - ``gate_sweep``, ``load_survey``
   * - R3
     - The 64-bit resync preamble of a split sector is shorter than the phase
       load pipeline at rates above about 2 Gb/s.
     - High
     - The resync field is 128 bits by default and its load deadline is
       budgeted per zone.
     - ``split_sector`` (zones up to 10), ``split_top`` (zones 11 to 15)
   * - R4
     - A restart after an attempt aborted in Search trusts a frequency that
       was never measured, and retries after a loss of lock start from a
       runaway integrator.
     - High
     - A frequency-valid flag, set only when a sector completes in lock.
       Without it a start loads the preset and measures the slope.
     - ``gate_drop_acquire``, ``gate_drop_line``
   * - R5
     - With only the main tap fixed, the equalizer and the timing loop can
       drift together, because LMS can absorb a phase shift that the
       Mueller-Muller detector then no longer sees.
     - Medium
     - LMS also holds the tap after the main tap, so only the timing loop
       sets phase.
     - ``lms_converge`` (adaptation from the held pair alone); no long
       adaptation run with the closed loops yet
   * - R6
     - An asynchronously set core-in-reset flag drove PREADY and PSLVERR
       directly, so they could change in mid-cycle and a lost write could
       look successful.
     - Medium
     - The flag is synchronized into ``pclk_i`` before it drives any output
       or bridge state.
     - ``rst_apb_race`` and the testbench check that PREADY and PSLVERR
       change only at rising edges of ``pclk_i``

Acquisition change
==================

The first build missed use case one at the top rates, so acquisition was
moved ahead of the data path. A variant with a second phase load and then the
delay-line design were each reviewed against the requirements, the plan and
the specification as built. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A second load added up to half a bit to the NCO position at 3.1 Gb/s,
       moving it outside ``[0, step)``, so a bit was dropped or the phase
       invariant broke.
     - High
     - Variant rejected. The single load lands before the sync mark on the
       delayed stream and sets the phase modulo one bit.
     - ``half_bit_phase``, the NCO phase assertion, bit counts in every
       acceptance sector
   * - 16
     - The second load landed after the sync mark at the top rate, and the
       first data bits still saw 0.12 bit rms of phase error.
     - High
     - Delay line ahead of the interpolator, so the correlation windows cover
       the whole preamble before the load.
     - ``uc1_random``, ``acq_stats``
   * - 17
     - The held-frequency check ran after the start had kept or cleared the
       state, so a sector at -0.4 % after one at +0.4 % kept 0.4 % of error.
     - High
     - A start clears state only after a zone change, with PRESET_ON_READ or
       without a valid frequency. The load keeps the held frequency only
       within FREQ_TOL of the measurement.
     - ``two_sectors_offset``
   * - 18
     - Words straddling a load mixed the old and new sample grids and pushed
       the loop back toward the old phase nine words later.
     - Medium
     - The load word and the next stay in Load and give no loop update.
     - ``loop_response``
   * - 19
     - A frequency written at a resume replaced the frozen loop state with a
       noisier measurement.
     - Medium
     - A resume keeps the frozen frequency and loads phase only.
     - ``split_sector``, ``split_top``
   * - 20
     - A start after a zone change kept the old step until the load, so at
       zone 15 the mark fell outside the sync window or a false mark matched.
     - High
     - A start after a zone change loads the zone step at once.
     - ``zone_extremes``
   * - 21
     - Loading the VGA preset at a rejected held frequency threw away the
       acquired gain inside the data.
     - Medium
     - The VGA preset applies only at a start that loads the zone step, and
       the specification ranks updates of the gain integrator that land
       together.
     - ``two_sectors_offset``
   * - 22
     - Changing the delay while words were in the line dropped or repeated
       the last data and pad bits of the previous sector.
     - High
     - The delay is latched at a start and changes only after 12 words of
       read gate low, and the minimum gap is stated.
     - ``delay_change``
   * - 23
     - The delay from the ADC capture edge to the NCO update is ``9 + D``
       words, above 10 wherever ``D`` exceeds one.
     - Requirement conflict
     - The specification and README state the loop's own delay (nine words
       from the interpolator's input) and the capture-to-NCO delay, and where
       the latter exceeds 10 words.
     - ``loop_response``
   * - 24
     - A 64-bit resync preamble held too few windows at the top rate, so a
       resume timed out.
     - High
     - Resync preamble of 128 bits, a resume window count of its own, window
       counts up to 15.
     - ``split_top``

