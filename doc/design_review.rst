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
covers it. A later reading of the plan added rows R1 to R6. Tests marked
*not yet built* belong to units that are not in the RTL yet, and their rules
are already in the specification.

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
     - ``two_sectors_offset`` (failing, listed as a known issue)
   * - 7
     - Two short windows give 0.31 % rms frequency error and 8.5 % of loads
       off by over half a bit at 20 dB.
     - High
     - Least-squares fit over several windows, correlation on front-end
       samples, phase-only load with a held frequency.
     - ``acq_stats`` (failure rate above target, known issue)
   * - 8
     - The load edges were undercounted, so at the top rate the load landed
       inside the sync mark.
     - High
     - Correlator on DC-free front-end samples, edges counted in the
       specification, load before preamble bit 120.
     - ``gate_sweep``, ``load_survey`` (failing, known issues)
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
     - Synthesis timing of the loop path (*not yet built*)
   * - 11
     - A mark up to four samples from a fixed window centre gave a
       non-monotonic phase estimate that also scaled with amplitude.
     - Medium
     - Sample-resolution window offsets and K for the nominal amplitude.
     - Phase linearity sweep (*not yet built*)
   * - 12
     - The design is several times what the layout flow routes whole.
     - Low
     - Whole-design synthesis and timing, place and route unit by unit.
     - ``make synth``, ``make pnr`` (*not yet built*)
   * - 13
     - Adjacent servo windows sharing a word could not both be summed by one
       MAC.
     - Low
     - Each lane owns its sample's window, with two accumulator sets.
     - Adjacent windows sharing a word (*not yet built*)
   * - 14
     - A servo result dropped at a full FIFO left no trace.
     - Medium
     - Results carry kind, window and wedge number. A drop sets sticky status
       and flags the next result.
     - Servo FIFO held full (*not yet built*)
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
     - ``gate_sweep``, ``load_survey`` (failing, known issues)
   * - R3
     - The 64-bit resync preamble of a split sector is shorter than the phase
       load pipeline at rates above about 2 Gb/s.
     - High
     - The resync field is 128 bits by default and its load deadline is
       budgeted per zone.
     - ``split_sector`` (zones up to 10), ``split_top`` (zones 11 to 15,
       failing, known issue)
   * - R4
     - A restart after an attempt aborted in Search trusts a frequency that
       was never measured, and retries after a loss of lock start from a
       runaway integrator.
     - High
     - A frequency-valid flag, set only when a sector completes in lock.
       Without it a start loads the preset and measures the slope.
     - ``gate_drop_acquire``, ``gate_drop_line`` (failing, known issues)
   * - R5
     - With only the main tap fixed, the equalizer and the timing loop can
       drift together, because LMS can absorb a phase shift that the
       Mueller-Muller detector then no longer sees.
     - Medium
     - LMS also holds the tap after the main tap, so only the timing loop
       sets phase.
     - Long adaptation run (*not yet built*)
   * - R6
     - An asynchronously set core-in-reset flag drove PREADY and PSLVERR
       directly, so they could change in mid-cycle and a lost write could
       look successful.
     - Medium
     - The flag is synchronized into ``pclk_i`` before it drives any output
       or bridge state.
     - ``rst_apb_race`` and the testbench check that PREADY and PSLVERR
       change only at rising edges of ``pclk_i``
