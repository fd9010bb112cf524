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
path, section `Acquisition change`_, rows 25 to 31 from the review of the
change to the loop gains, the fit, the restarts and the interpolator, section
`Gain, fit and restart change`_, rows 32 to 36 from the review of the
load refinement, section `Load refinement change`_, and rows 37 to 39 from
the review of the integrator hold at a start, section `Restart hold
change`_.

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

Gain, fit and restart change
============================

The change made the loop-gain exponents signed, left a first search window
of low magnitude out of the fit, defined the outcomes of restarts and zone
writes, bounded the attempts in flight at eight and replaced the
interpolator table and sample widths. It was reviewed against the
requirements, the specification and the design notes. For a start on the
word on which the read gate rises, the load with the gate 8 bits into the
preamble lies at preamble bit 101 in zone 15 and at bit 118.5 in zone 1,
the tightest zone. The nine-slot loop delay and the 64-word latency of the
reset zone table are unchanged by the change, and starts at least 19 words
apart are never held by the count of attempts in flight. With KI 255 and EI
-16 a word sum of 129 saturates the integral term, and the step clamp then
holds the NCO at 1 or 2.25 samples per bit, which is a defined outcome. A
fall and rise within the last window of a search, a second restart within
eight words and a load in the slot of a gate event also give the outcomes
that the specification states. The faults found are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - A held start does not follow 12 words with the read gate low, so
       ``D_u`` keeps the old delay. After a zone-0 sector (DELAY 5),
       CTRL.ZONE = 15 written at the capture edge of the rise word holds the
       start for three words, and the zone-15 sector runs with a delay of 5.
       Its load word lies 19 words after the start word in place of 12,
       which is 22 words after the rise word and at preamble bit 162 to 179.
       The mark then starts before the found index and the sector ends
       SYNC_MISS. A hold of one word has the same effect. From zone 15 to
       zone 0 the delay stays 12, and the zone-0 latency of 64 words becomes
       71.
     - High
     - The delay test counts the 12 words before the read-gate rise that
       leads to the start, and the words skipped or repeated by a change are
       stated to be words before the start word.
     - Open, not fixed in this release (a known issue). ``held_start_delay``
       is needed, which writes CTRL.ZONE at the
       rise edge after a 12-word gap from zone 0 to 15 and back and checks
       STATUS.DELAY, the sector and the latency of every bit.
   * - 26
     - The three-word hold after a zone write delays the load by up to three
       words. With the gate 8 bits into the preamble the load word of zone 1
       lies at preamble bit 118.5 (26 words of 4.25 bits after the start
       word), and a write of a field of the zone at the rise edge moves it to
       bit 131. The mark then starts before the found index and the sector
       ends SYNC_MISS. Zones 0 to 4 and 6 to 9 reach or pass bit 128 in the
       same way.
     - High
     - Fixed in the specification (section Attempts): the fields must be
       written at least three words before the read gate rises, and a start
       held by a later write has no load deadline.
     - Open, no test yet. ``held_start_budget`` is needed, which writes a zone field 0 to
       4 words before the rise with the gate 8 bits into the preamble in
       zones 1 and 15 and checks the load against the mark.
   * - 27
     - A zone change clears FREQ_VALID, but the good packet of the previous
       sector completes later and sets it again. With CTRL.ZONE = 15 written
       during the last zone-0 sector or just after its gate fall, the next
       zone-15 start keeps ``B`` = 0x800000 in place of 0x421084. The 13
       words up to the load give 52 bits in place of 101, so with the gate 8
       bits into the preamble the mark lies at ``B + 71``, below SYNC_WIN.LO
       of 96, and the sector ends SYNC_MISS, as in row 20.
     - High
     - Fixed in the specification (section Starts and the held frequency)
       and the design. A packet sets the flag only when no change of
       CTRL.ZONE has been applied since its attempt started.
     - ``zone_write_next_sector`` writes CTRL.ZONE during a good zone-0
       sector, and after its packet, and reads a zone-15 sector 100 words
       after the gate fall
   * - 28
     - The per-zone reset values still hold gains of the unsigned exponents
       (ZONE_ACQ0 0x00FF00FF, KI 255), so the signed exponents change
       nothing at reset. Zone 0 then pulls in 0.100 %, and a load that
       leaves 0.12 %, as in the failed sectors of ``make accept-uc1``,
       slips. The replayed loads of the design notes give 20 slips in 256
       with these gains against 3 with ``KI = 166·2^4``.
     - High
     - Fixed. The reset table and the design-notes table give every zone
       the signed-exponent gains derived by ``loop_gains.py`` (ZONE_ACQ0
       0x1E8C1FE3, ZONE_TRK0 0x008C00E3), and the closed-loop tests use the
       reset values.
     - ``regs_basic`` (reset values), ``acq_stats`` and ``uc1_random``
       pass; ``track_jitter`` at 20 dB is a known issue
   * - 29
     - The interpolator output now ends at the ADC range after the DC term
       is removed. With a DC estimate of +4 LSB an ADC sample of -32 gives
       ``acc`` = -9216 and ``y = sat_8(-144)`` = -128, so the lowest 4 LSB
       of the ADC range are lost whenever the AFE has an offset. The
       previous S7.4 output kept them.
     - Low
     - ``y = sat_9(round_6(acc))`` (S6.2), one integer bit above the ADC
       range, with the equalizer formula unchanged.
     - Open, not fixed in this release (a known issue). ``ber_dc_offset``
       is needed, a ``ber_point`` run at 20 dB with
       an AFE offset of 4 LSB and the signal at the ADC range, against the
       floating-point receiver.
   * - 30
     - The start hold and the clear of FREQ_VALID follow a change of
       CTRL.ZONE or of a zone field, but a write of the value already held is
       not defined as one. A CTRL write at the rise edge that sets ADAPT_EN
       and rewrites the same ZONE can start the attempt on the rise word or
       three words later and can keep or clear the flag, so the model and
       the RTL can differ in ``B`` and in the start's frequency.
     - Low
     - Fixed in the specification (section Attempts): a change is a write
       that alters the value of the field, so a write of the value already
       held neither holds a start nor clears the flag.
     - Open, no test yet. ``zone_rewrite_at_rise`` is needed, which rewrites CTRL with
       the same ZONE at the rise edge and checks the start index and
       FREQ_VALID against the model.
   * - 31
     - With AGC disabled the VGA code follows the zone that CTRL.ZONE
       selects at once, although every other zone field is latched for the
       whole attempt and a zone write during a sector is allowed. With VGA
       presets of 128 in zone 0 and 160 in zone 15, CTRL.ZONE = 15 written in
       the data of a zone-0 sector doubles the read signal four words later.
       Samples above 16 LSB then clip at the ADC, and the phase-detector gain
       and with it the loop gain of the sector double.
     - Medium
     - Fixed in the specification (sections VGA code and AFE, Gain loop) and
       the design. The code is always the upper byte of the gain integrator,
       and while AGC is disabled every start loads it from its zone's VGA
       field and it holds between starts.
     - ``vga_agc_off_zone_write`` writes CTRL.ZONE in the data of a sector
       with AGC off and different VGA presets, and checks ``vga_code_o``
       edge by edge against the model and every bit of the sector

Load refinement change
======================

The change refines a preamble load that sets the measured frequency from
the REFINE windows after the finding window, with a refit applied in slot
``w_r + 13`` as ``F = dF'`` and a one-slot kick of the step, and keeps the
words up to the refinement in Load. It was reviewed against the
requirements, the specification and the design notes by a reviewer who had
no part in it. The kick's sign and size, the dF formula, the kick
multiplier's width, the fit distances (``n_R - n_c'`` from 24 to 400
samples, within the 11-bit operand), the separation of the load and
refinement cycles in the shared fit stages, gate events on every word from
``w_L`` to ``w_R + 1`` in zone 0, held loads, resumes, PRE_TIMEOUT, zone
writes during the attempt, the gain loop, the latency bound and the sync
window were checked and gave the outcomes the specification states. The
faults found are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - The reset REFINE values were said to end the refinement windows a
       word before the end of the preamble with the gate 8 bits into it.
       The margin is 120·s - 8 - 16·(W + K) samples, with s the samples per
       bit, and it is 1.1 samples in zone 12, 1.6 in zone 9 and 2.1 in zone
       3. With a gate later than the specification allows (16 bits in zone
       12) the last window lies half on the mark, still hits, and tilts the
       refinement with the largest weight of the fit
     - Medium
     - The specification now gives the true margins. The gate placement of
       the specification (within 8 bits) keeps every window in the
       preamble, so the reset values are kept; a gate beyond it is outside
       the specified operation
     - ``uc1_random`` and ``acq_stats`` draw gates within 8 bits of the
       preamble in every zone
   * - 33
     - The design notes dropped the kick only for a gate event on the word
       of slot ``s_R - 1``. For a gate event on the word of slot ``s_R`` the
       kicked step could be read as used, which would move P and the bit
       count after the attempt
     - Medium
     - None needed in the design: a word with the read gate low or the
       servo gate high takes the flywheel step, which carries no kick. The
       specification and the design notes now say so
     - ``refine_corner`` (a one-word gate low on each word from ``s_R - 3``
       to ``s_R + 1``), ``refine_edges``
   * - 34
     - The Load hold "up to slot ``w_e + K·N/8 + 14``" did not say whether it
       outlives the attempt. A gate low of one word after a load at DELAY
       12, a restart and a held load of the next attempt leave a slot that
       is Load under one reading and Acquire under the other. A wedge right
       after the load raised the same question
     - Medium
     - Fixed in the specification (section Load): the hold belongs to the
       attempt, a gate event or wedge ends it, and the next attempt or the
       resume starts its own states. The block already behaves so
     - ``refine_edges`` (gate falls with restarts, wedges),
       ``refine_corner``
   * - 35
     - The kick moves later bits by ``n·kick`` with ``n`` the bits of slot
       ``s_R``, not exactly by ``4·dpsi/2^16`` bit (0.90 to 1.18 of it), and
       the step clamp cuts a kick above about ``dpsi`` 3460 in zone 15 at
       +0.4 %. Up to about 0.044 bit of a quarter-bit correction is left
       to Acquire
     - Low
     - Stated in the specification. The loop takes the rest in Acquire
     - ``acq_stats`` (phase error at the refinement slot)
   * - 36
     - REFINE 5 to 7 act as 4 in the refinement but the Load hold formula
       named ``K`` without saying which, and ACQ_BITS shorter than the hold
       left it open whether a word of Acquire follows Load
     - Low
     - Fixed in the specification: ``K`` is the count in use, and the
       machine moves to Track at once when ACQ_BITS have passed in Load
     - ``refine_edges`` (REFINE 0 to 7)

Restart hold change
===================

The change takes the integrator terms of the words in slots *s* - 7 to
*s* - 1 out of the loop at a start or resume in slot *s*, keeps their
proportional terms and their updates of ``A``, and gives every load the
required phase of its own attempt's start. It was reviewed against the
requirements and the specification by a reviewer who had no part in it.
Restarts 8, 9, 12 and 20 words after a start in zone 15 at DELAY 12 with
WIN_COUNT 2 were worked slot by slot. In each of them ``F`` holds from
slot *s* + 1 to the load, so the load step ``S`` and the FREQ_TOL decision
take no term of the cut attempt. The term of slot *s* - 8 reaches ``F`` at
the start slot, so it belongs to the ``F`` that a held start keeps and is
overwritten by a start that loads the zone step. The loop delay stays nine
slots. A wedge of eight words or more leaves only wedge words in the
dropped slots. After a one-word wedge, or a gap of under seven words
between sectors, up to six active words lose their terms. At ``|M_w|`` of 100 a
word this moves the held ``F`` by about 320 step LSB with the zone-15
tracking gains and 720 with its acquisition gains, well inside FREQ_TOL
(4096). Two starts one slot apart (DELAY shrinking from 12 to 0 after a
one-word attempt) and a start within seven words of a resume after a late
wedge leave only inactive words in the dropped slots. A reset clears every
pending term. A restart eight words after a start at DELAY 12 applies the
first load after the capture edge of the second start word, and that load
keeps the required phase of its own start. The decision-directed updates
of ``A`` from the dropped slots land at edges *s* + 2 to *s* + 8, after
the start's load of ``A`` at its capture edge *w* + 1. The faults found
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - A load that lands by slot *s* + 8 still gets proportional terms of
       the cut attempt after it, which needs ``W·N/8 + 4 <= D_u`` (WIN_COUNT
       or RES_COUNT of 4 or less with 16-sample windows at DELAY 12, never
       the reset table). In
       zone 15 at DELAY 12 with WIN_COUNT 2 and an 11-word gate, a restart
       12 words after the start loads in slot *s* + 4, and the steps of
       slots *s* + 5 to *s* + 7 carry the terms of the old Acquire words in
       slots *s* - 4 to *s* - 2 (+975, -1560 and -780 step LSB at seed 1).
       Words of the old sample grid then move the loaded phase, as in row
       18. Each word moves it by about 0.14 of the old attempt's phase
       error (PR4 at U 16 on the 2T preamble), 0.003 bit in that run. With
       REFINE 1 the refinement lands in slot *s* + 7, where the NCO no
       longer follows the load's line as section Load assumes
     - Low
     - Proposed: the start or resume also drops the proportional terms of
       slots *s* - 7 to *s* - 1, so the steps of slots *s* + 2 to *s* + 8
       are ``clamp(B + (F >>> 8))``. Open, not changed in this review
     - Shown by the model with the bench of ``restart_active`` widened to
       11-word gates. The listed ``restart_active`` runs (7-word gates,
       spacings 8 and 12) place no old term after a load, so a case with
       11-word gates that checks the steps after each load is needed
   * - 38
     - The change says that the proportional terms of slots *s* - 7 to
       *s* - 1 enter the steps of slots *s* + 2 to *s* + 8. A load slot in
       that range uses ``S = clamp(B + (F >>> 8))``, a refinement slot puts
       the kick in place of the term, and a slot with the read gate low or
       the servo gate high flywheels. In the run of row 37 the step of the
       load slot *s* + 4 leaves out the term of slot *s* - 5 (+3510 LSB),
       as section Load states, against the new sentence
     - Low
     - The sentence now says that those terms enter the step formula of
       section Loop filter and NCO step as those of any other words do
     - ``restart_active`` compares NCO_STEP and LOAD_PHASE with the model
   * - 39
     - A resume takes the required phase of its attempt's start, so with
       ADAPT_EN the resync load uses taps from before the first part's
       adaptation. Taps that move from reset (``g3`` = 32, ``He = 32i``)
       to ``g1`` = ``g5`` = 3 and ``g2`` = -3 give ``He = 3 + 26i``, which
       turns ``angle(He)`` by 0.018 cycle (1198 in UQ0.16). The resume
       then loads its phase 0.073 bit away from the point that the loop
       tracked in the first part
     - Low
     - Proposed: a resume fills a required-phase bank from the live taps
       at the capture edge of its resume word. Open, not changed in this
       review
     - Open, no test yet. A split sector with an EQ_TAPi write between
       the parts, which stands in for adaptation, and LOAD_PHASE checked
       against the model is needed
