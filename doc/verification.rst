..
   =============================================================================
   verification.rst : testbenches, test plan and mutants
   =============================================================================

############
Verification
############

.. sectnum::

Testbenches
===========

Every expected value comes from the transaction-level reference model in
``dv/model`` or from an independent implementation. The model was written
from the interface specification alone, and its authors did not read the RTL.
The testbenches are class-based SystemVerilog run in Verilator with
assertions on. Each takes ``+test=NAME`` and ``+seed=N`` and ends with one
line, ``TEST PASSED NAME`` or ``TEST FAILED NAME: reason``. A cycle watchdog
fails a test that hangs. The benches are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Bench
     - Device under test
     - Checks
   * - ``tb_top``
     - ``nrc_top``
     - Every beat against the model, every data bit against the written
       sector, every bit's latency, AXI4-Stream and APB protocol
   * - ``tb_det``
     - ``nrc_det``
     - Every output bit and sample against the model's detector, error
       rate against an independent full-length Viterbi
   * - ``tb_interp``
     - ``nrc_interp`` and ``nrc_compactor``
     - Every interpolated sample against the model, dense words in order
       with none lost or repeated
   * - ``tb_servo``
     - ``nrc_servo``
     - Every servo result against the model's servo estimator, order,
       drops and DROPPED, latency, wedge numbers
   * - ``tb_channel``
     - Channel and AFE classes
     - Pulse peak, noise level, VGA delay, low-pass, sector format and 2T
       pad, transition shift
   * - ``tb_model``
     - Reference model alone
     - Coefficient table, noiseless detection, preset-phase sectors, held
       decisions at the load and at the refinement, the mark guard

The channel classes write sectors in the format of the specification's
section Recorded sector, with the preamble and the pad as the 2T pattern and
the mark and data through the precoder of the postcoder mode in use. The
plusarg ``+zero_pad`` writes the pad as coded zeros instead, for the study of
the sector end with ``uc1_random +tail_snr``. The classes form the read
signal from Lorentzian transitions with white noise, jitter and the
nonlinear transition shift of the timing-synchronization thesis, section
5.3.7. The AFE model applies the VGA code four words late, an optional
first-order low-pass, and 6-bit quantization. Equalizer taps for the tests
are designed by ``dv/scripts/eq_taps.py`` and kept in ``dv/tests/cases``.

Servo wedges are written in the sample domain with a Lorentzian pulse of PW50
two samples. A clock mark is one positive pulse, placed up to half a sample
from its window centre, and a burst alternates pulses of both signs every
four samples (a period of eight). The mark weights are the slope of the unit
pulse at the 16 taps, scaled by s = 798.4 so that the largest is 511, which
gives vᵀv = 639678. The tests program K_PHASE by the formula of the
specification, ``s·2^25/(a·vᵀv)`` = 2094 for the nominal amplitude a of
20 LSB, and one step of VALUE is then 1/2047.5 sample, within 0.03 % of the
S4.11 step. The latency of a servo
result is counted from the capture edge of the word that holds the window's
last sample to the edge that accepts the beat. The unit bench drives the
DC-free samples of a word one edge after its sideband and counts from the
sideband. A bank swap written while the servo gate rises may go to either
wedge only when the write was in flight at edge ``w_r + 1``, and the wedge
must then use one bank for all its windows.

The phase spread of ``servo_spread`` at 20 dB and the linear range of
``servo_linearity`` at the specified K_PHASE are given in the following
table. The spread is taken over 400 marks within a quarter sample of their
window centre. The bound includes the ADC quantization noise of 1/12 LSB².

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Test
     - Seed
     - Result
   * - ``servo_spread``
     - 1 to 8
     - 0.936, 0.983, 0.973, 1.017, 1.048, 1.024, 0.988 and 1.032 times the
       bound of 0.1009 sample
   * - ``servo_linearity``
     - 1
     - Within 0.1 sample of the delay from -0.50 to +0.50 sample, monotonic
       from -0.88 to +0.88 sample

With K_PHASE at 65535 the estimate saturates at 0.51 sample, so the linear
range ends there.

In the split sector of ``servo_wedge`` the wedge is 200 words longer than its
windows need. STATUS, NCO_STEP, FREQ_INT, VGA_DC and LOAD_PHASE are read
once the delay line has passed the servo-gate rise and again shortly before
the fall, and both reads must equal the model's frozen value. The sector
must then resume and be read exactly. The test runs with the AGC off, so the
VGA code read is the zone preset, while the DC estimate is held away from
zero by an offset on the medium.

The model keeps each equalizer tap as the 20-bit live value of the
specification and lands every adaptation update and tap write on its edge,
so the equalized samples and the EQ_TAPi readback are compared with
adaptation on. The edge at which an APB write reaches the word clock is not
fixed by the specification. ``tb_top lms_write_race`` therefore runs one
model for each candidate edge of a racing write, fed with the same words, and
requires the delivered stream, the final taps and every read made during the
race to match one of them. In 20 trials (seed 5) the matching edge lay 8 to
15 words after the write was announced to the models, and in 16 matches the
write won over an update of the same tap on its edge. ``gate_restart_sweep``
judges a CTRL.ZONE write that races a restart in the same way, with one
model for each of 32 words from the start of the access.

Register writes in the other top-level tests are made while the input is quiet and
the pipeline has drained, and the model applies them when the APB access
completes. The exception is a field that the block latches at the next start
(``CTRL.ZONE`` and the DELAY field of a zone), which ``delay_change``,
``zone_write_next_sector`` and ``vga_agc_off_zone_write`` write during a
sector. ``zone_write_next_sector`` also rewrites the equalizer taps, with
their values unchanged, in the gap after a sector. ``zone_write_hold`` runs ``pclk_i`` on the edges of ``clk_i`` and judges the
start word against the three-word hold of the specification, because the
edge at which a write lands is not fixed there.

The acquisition tests in ``dv/tb/nrc_tests_acq.svh`` check function and run
at 36 dB. At 30 dB the phase error that a load leaves in zone 15 reaches 0.2
bit and gives bit errors at a rate, which ``uc1_random`` and ``acq_stats``
measure. Random initial state of non-reset flops is exercised by running
tests with ``+verilator+rand+reset+2``.

Test plan
=========

The tests that exist are listed in ``dv/tests/tests.txt`` and run by
``make test``. The following table maps the requirements to them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement
     - Test
   * - Sectors in every zone, bits exact, latency on every bit
     - ``tb_top preset_zones`` (preset phase), ``tb_top uc1_random``
       (acquisition over zones, offsets and phases), ``tb_top uc1_random`` 5
       and 6 (zones read in runs of eight sectors with an offset each, with
       PRESET_ON_READ clear and set), ``make accept-uc1`` (1,000 sectors a
       seed in each of its modes, failures listed in the README), ``tb_top uc1_random
       233`` (one zone-1 sector 0.205 % slow with the gate 4 bits ahead of
       the preamble, pinned by ``+uc1_zone``, ``+uc1_offset`` and
       ``+uc1_gate``), ``tb_top uc1_random`` 23 and 48 (32 sectors in zone
       0, 0.2135 % slow, gate 5.5 bits ahead) and 15 and 61 (zone 5, 0.3865
       % slow, gate 6.5 bits ahead), whose loads slipped before the load
       refinement
   * - Use case one with the PR4 target and taps at 30 dB, with the zone
       table at its reset values
     - ``tb_top uc1_pr4`` (32 sectors over every zone)
   * - Eight outputs in one word and seven in the next
     - ``tb_top preset_top_rate_8_7``, ``tb_interp eight_seven``
   * - Noiseless target-shaped input detected exactly
     - ``tb_det noiseless_pr4``, ``tb_det noiseless_epr4``,
       ``tb_det zero_runs``
   * - Detector against a full-length Viterbi
     - ``tb_det noisy_vs_viterbi``
   * - Eight bits a word sustained
     - ``tb_det full_rate``
   * - Bit conservation through the compactor
     - ``make formal`` at two lanes, ``tb_interp long_runs``
   * - Backpressure, overflow, TREADY low across packets
     - ``tb_top backpressure``, ``tb_top overflow``,
       ``tb_top tready_low_two_packets``
   * - Sync mark at the window edges and one error past tolerance
     - ``tb_top sync_window``
   * - Read gate dropped early, at every position around the data end
     - ``tb_top read_gate_early``, ``tb_top read_gate_sweep``
   * - Back-to-back sectors at the minimum gap, short sectors, every end
       alignment
     - ``tb_top back_to_back``, ``tb_top short_sectors``,
       ``tb_top end_alignment_train``
   * - DC estimate loop and its freeze
     - ``tb_top dc_loop``
   * - Postcoder modes with PR4 and EPR4
     - ``tb_top postcoder_modes``
   * - Overflow of the first packet after a reset
     - ``tb_top overflow_first_packet``
   * - Core reset in mid-traffic with both streams idle and the VGA code
       at 128 until the core leaves reset, pulses of 1, 2 and 8 words
       mid-sector, access in the first cycle after the core-in-reset flag
       clears, resets racing a waiting access, APB outputs changing only at
       clock edges
     - ``tb_top rst_mid_traffic``, ``tb_top rst_apb_race``
   * - Each reset alone while servo results wait in the FIFO, gates on the
       first words after a core reset, TREADY toggling from its first cycle
     - ``tb_top rst_servo_traffic``
   * - APB reset alone while sectors are read and registers accessed,
       sectors delivered as the model says, register file kept, access in
       the first cycle after it
     - ``tb_top preset_mid_traffic``
   * - Register reset values, access types, errors, the model's register
       map against the C header
     - ``tb_top regs_basic``
   * - Interrupt flags set by every event and cause, enables, clears, a
       clear on the edge of a set (PACKET, BAD, SV_RESULT, SV_DROP),
       counters read while they count (PACKETS, BAD_PACKETS, CAUSE_COUNT1
       to 3)
     - ``tb_top regs_irq``
   * - Preamble phase at exactly half a bit
     - ``tb_top half_bit_phase``
   * - Read gate dropped and raised in acquisition
     - ``tb_top gate_drop_acquire``
   * - Split sectors with the wedge at random data positions
     - ``tb_top split_sector`` (zones up to 10), ``tb_top split_top``
       (zones 11 to 15, 128-bit resync preamble, latency on every bit)
   * - Split sector ended in the wedge by a read-gate fall, or by a servo
       gate high until the read gate falls
     - ``tb_top split_edges``
   * - Gate events long after the pad, with TREADY high and the reset
       delays: the read gate held 100 to 500 words past the pad of whole
       sectors (zones 0 and 15 and one low and one high zone), and split
       sectors whose servo gate rises 100 to 500 words past the pad of the
       first part, in zone 0 with every count of live lanes in the beat
       before the wedge, in preset mode and with closed loops. Every bit is
       held to the 64-word latency bound, every beat to the model, and the
       packet's beats and last TKEEP to the stream rules
     - ``tb_top gate_held_past_pad``
   * - Wedge between the last window of a start search and its timeout
       slot, 20 words long over PRE_TIMEOUT 8 to 17 and 1 to 3 words long,
       with the resume load, Acquire and Track read through STATUS
     - ``tb_top split_search_timeout`` (zones 1 and 10)
   * - Wedge slotted after the timeout slot of a start search that timed
       out, then a read-gate rise: in zone 15 (DELAY 12, PRE_TIMEOUT 10,
       ZONE_THRESH 15000, EPR4 with the unit of its taps, 30 dB) a one-word
       wedge on w_e + 2 and a rise on w_e + 5 into a split sector, 32 cases,
       and in
       every zone of DELAY 6 to 12 every wedge of 1 to 7 words from the
       first slot after the timeout slot to word w_e + 8 with a rise 1 to 6
       words after the servo fall. The start on the rise word is seen on
       ``vga_code_o`` (the VGA preset changes between the two starts), the
       model's start against the rule, packets and codes against the model.
       In about one case in 640 the random data ahead of the preamble passes
       the threshold in a run of windows, so that case's first search finds
       and the case tests no timeout (seed 15, case 21). The listed seeds
       have no such case, and the test does not yet redraw it
     - ``tb_top timeout_wedge``, ``tb_top timeout_wedge_sweep``
       (``+keep_going`` judges every case and prints the count)
   * - Wedges slotted one before, on and one after the slot of a timeout
       and of a load, wedges across the timeout slot, and a resume search
       that times out with a second wedge near its slot, in zones 4, 10
       and 15, with rises 2 and 9 words after the wedge, against the model
     - ``tb_top timeout_wedge_probe`` (``+pclk_on_clk``)
   * - Late wedge after a find, with the read gate held after the resume
       until the resumed search has formed windows, then a rise near
       w_f + 9, with ZONE_THRESH 15000, ZONE_TARGET 39000 and AGC_GAIN KT 1,
       ET 5, KG 2, EG 6: in zone 12 (PRE_TIMEOUT 7, one-word wedge on
       w_e + 2) the start on w_f + 9 and one held by the resume word, starts
       on w_f + 8 in zones 13 and 15, and 200 random cases a seed over the
       zones of DELAY 7 to 12. ``vga_code_o`` on every edge and the packets
       are held against the model, the model's start against the rule and
       its A at the landing edge of each resumed window against the tone
       rule of the resumed search
     - ``tb_top late_resume_tone`` (``+pclk_on_clk``, ``+resume_cases=N``
       with ``+keep_going`` for the random cases)
   * - Load refinement in zones 0, 1, 2, 7 and 15 at offsets within 0.4 %
       and gates within 8 bits of the preamble: every beat, ``vga_code_o``
       on every edge, STATUS.LOAD_REFINED, NCO_STEP and FREQ_INT against the
       model, with the load and refinement errors printed
     - ``tb_top refine_load``
   * - Refinement dropped or made around its windows and slot: gate falls
       with restarts, wedges, PRE_TIMEOUT values, REFINE 0 to 7, held starts
       refined at the reset FREQ_TOL and at FREQ_TOL 0, a resume
     - ``tb_top refine_edges``
   * - Step of the refinement slot with the proportional term of the slot
       nine earlier not zero (WIN_COUNT 2, REFINE 1, DELAY 12, a start one
       word after a sector read in Track), and a one-word gate low on each
       word from ``s_R - 3`` to ``s_R + 1`` with a restart after it, at
       DELAY 0, 5, 10, 11 and 12 and REFINE 1 to 4; NCO_STEP read on slot
       ``s_R`` against the model
     - ``tb_top refine_corner``
   * - Refined frequency and phase error beside those of the load, per zone
     - ``tb_top acq_stats`` (``ACQ_REFINED`` lines)
   * - Preset-mode split sector suspended inside its first part, resumed,
       and ended by a second wedge, with the assertions on
     - ``tb_top split_resume_twice``
   * - Sync miss ended by a read-gate fall just after the whole window
     - ``tb_top sync_miss_late_fall``
   * - Held frequency after a wedge in zones 0 and 15, decided at the
       refinement: sectors at +0.4 % and -0.4 % (both orders) replace it,
       and for sectors at +0.1 % and +0.12 % and at +0.1 % twice the
       decision follows from H and the model's dF', with LOAD_HELD against
       it
     - ``tb_top two_sectors_offset``
   * - Delay line: back-to-back sectors across zones of different DELAY at
       the 12-word gap in both directions and one word short, DELAY written
       during a sector
     - ``tb_top delay_change``
   * - Zone changes between zones 0 and 15 in both directions, then a sector
     - ``tb_top zone_extremes``
   * - Read gate dropped and raised while the delay line still holds the
       attempt, in Search (the retry held by the eight-word start spacing)
       and between the find and the load
     - ``tb_top gate_drop_line``
   * - Restarts: a fall on every word of the last window of a search with
       a rise one or two words later, a second restart held by the
       eight-word rule, CTRL.ZONE written from the first rise and from the
       fall, and written across a fall and a rise one or two words later
       (in zone 15 from the three-word hold of the first start on), in
       zones 0 and 15
     - ``tb_top gate_restart_sweep`` (``+restart_part=pairs``, ``second``,
       ``zone`` or ``race`` runs one part)
   * - Two attempts on one zone-15 preamble at DELAY 12 and WIN_COUNT 2,
       each loading in its fifth word, with seven-word gates 8 or 12 words
       apart so that the last word of the first is still active at the
       second start, PRESET_ON_READ and AGC on: every packet,
       ``vga_code_o`` on every edge, FREQ_INT, NCO_STEP and LOAD_PHASE
       against the model
     - ``tb_top restart_active`` (``+restart_spacing=N``)
   * - Start hold after one write of CTRL.ZONE, of a field of the selected
       zone, of PHASE_PRESET, of SECTOR_BITS or of SPLIT_BITS, its access
       started from 14 words before to 2 words after the read-gate rise with
       ``pclk_i`` on the edges of ``clk_i``, the start word seen on
       ``vga_code_o``: three steps in a row held, to the rise plus 1, 2 and
       3, with the new value used up to the last held step and the old one
       after it
     - ``tb_top zone_write_hold`` (``+pclk_on_clk``)
   * - CTRL.ZONE written from 0 to 15 in the middle of a sector's data or
       after its packet, STATUS.FREQ_VALID clear once that packet has left,
       the taps written after its gate fall, and a zone-15 sector 100 words
       later at 26 dB read whole after a start that loads the zone step
     - ``tb_top zone_write_next_sector`` (three rounds of each)
   * - CTRL.ZONE written during a sector with the AGC off, between zones of
       VGA preset 128 and 144 in both directions: ``vga_code_o`` against the
       model on every edge, the attempt's preset through the sector and the
       new one from the next start, both sectors read whole
     - ``tb_top vga_agc_off_zone_write``
   * - Tone updates of the gain integrator at the limits of sat_16, upward
       from a preset below 128 and from 0xFF00, downward from 0xFFFF after a
       start that kept A: ``vga_code_o`` against the formula for the first
       three updates and against the model on every edge, VGA_DC after each
       sector
     - ``tb_top tone_update_saturation``
   * - Missing preamble, loss of lock
     - ``tb_top no_preamble``, ``tb_top loss_of_lock``
   * - Loss-of-lock sums with the target (3, 3, -3, -3) and U = 4 and the
       EPR4 taps, a group over LOCK_THRESH, LOSS_OF_LOCK, IRQ_STATUS.LOCK,
       CAUSE_COUNT5
     - ``tb_top lock_sum_target`` (largest word sum 124 in seeds 1 to 3,
       against a bound of 8 times 64 for any legal target, so
       ``LockSumSaturates_C`` is not hit)
   * - Phase and gain terms of the target (1, 1, -1, 0) with U = 12,
       whose levels hold no zero, through Acquire and Track in zones 0 and
       15 and one drawn from 1 to 14, with the AGC on and TOLERANCE at
       LENGTH: every data bit and equalized sample, ``vga_code_o`` on every
       edge and the loop registers against the model
     - ``tb_top odd_target_loop`` (taps in ``eq_odd_d20.txt``)
   * - Flywheel step at both clamps with ZONE_STEP at 0x400000: B + (F >>>
       8) a little below the clamp after sectors written 0.4 % fast, and F
       at either limit after an integral gain of 255·2^16 on a preamble
       loaded an eighth of a bit late or early, with NCO_STEP and FREQ_INT
       against the model through idle stretches and, read back to back,
       while the last saturating updates land after a gate fall
     - ``tb_top flywheel_clamp``
   * - A held start with B at 0x400000 and F at its negative limit, whose
       load-word step B + (F >>> 8) is negative and clamps to StepMin, with
       LOAD_PHASE and the beats against the model
     - ``tb_top flywheel_clamp +held_start``
   * - Preset-mode sectors between closed-loop sectors: a preset start
       after a zone change or with PRESET_ON_READ loads the zone step and
       clears F, one with a valid frequency keeps both, and the held
       decision of the next loop sector follows from them
     - ``tb_top preset_fresh_start``
   * - Held starts in zone 0 whose distance from the refined measurement
       equals FREQ_TOL << 8, of each sign, read three times from reset on
       the same words (FREQ_TOL at zero, at the distance and one step
       below), with LOAD_HELD, the beats and the loop registers against the
       model
     - ``tb_top freq_tol_edge``
   * - Pull-in from a held frequency a set error above or below the
       sector's own (REFINE 0 and FREQ_TOL 0xFFFF in the zone, so the held
       load keeps it), 32 sectors at each zone and error, every data bit
       against the written data and the beats against the model, the
       fraction read printed per zone and error
     - ``tb_top pull_in`` 1 (0.10, 0.14 and 0.18 % in zones 0, 1, 2, 7, 12,
       13 and 15, a known issue) and 2 (0.06 and 0.08 % in the same zones),
       both with ``gains_acq_raised.txt``
   * - Held starts in zones 12 to 15 and others with PRESET_ON_READ clear
       and the reset FREQ_TOL: after a sector that leaves a held frequency,
       a sector of the same zone whose own rate lies 1.1 to 1.7 times 2^20
       F units from it, every bit against the written data and the model
     - ``tb_top held_far`` (``+held_zone=Z`` for one zone, ``+held_pairs=N``;
       seeds 26, 39 and 547 are sectors in zones 15, 13 and 12 that slipped
       while their load kept a held frequency 0.13 to 0.14 % away)
   * - Mark search clear of the bits after the load: a zone-9 sector 0.051 %
       slow with the gate 6.8 bits late, the mark 0xC6FD and 1961 bits, then
       sectors and split sectors with the mark 0x5FDB, which the bits after
       a load in this bench resemble, each packet's data in place part by
       part
     - ``tb_top mark_floor`` (``+floor_zone``, ``+floor_exact``,
       ``+floor_drawn``, ``+floor_splits``; seeds 7 and 8 in zone 13 are
       false marks after a resume)
   * - Room from the found index to the written mark of at least G = 11 bits
       in every zone with the gate 8 bits late at +0.4 % and -0.4 %, the
       least room of each zone printed, data in place with the mark 0x5FDB
     - ``tb_top mark_room`` (prints ``mark_room`` lines)
   * - SPLIT_BITS at SECTOR_BITS - 1, SECTOR_BITS and SECTOR_BITS + 1 in
       zones 3 and 15, with a wedge after the pad while the read gate stays
       high, packets, VGA code and loop registers against the model; the
       same with LOCK_THRESH at 0, so that each attempt loses lock in Track
       before the wedge, with IRQ_STATUS and the cause counters
     - ``tb_top split_limit``, ``tb_top split_limit_lock``
   * - Read-gate rise swept from 0 to 8 bits after the preamble start in
       zones 15 and 8, load before preamble bit 120 at the top rate
     - ``tb_top gate_sweep``
   * - Load position at the earliest and latest gate, and worst latency, in
       every zone
     - ``tb_top load_survey`` (prints ``load_survey`` lines)
   * - Loop response in the top and bottom zones against the model
     - ``tb_top loop_response``
   * - Capture-to-loop delay of every zone with the reset zone table, from
       a one-sample disturbance and a reference run on the same words after
       a core reset, seen as the first edge at which ``vga_code_o`` differs
       (a single equalizer tap and a held AFE gain keep the two runs equal
       until then), against 9 + DELAY of the reset table, and the worst-bit
       latency of a sector in every zone against 64 words
     - ``tb_top loop_delay_zones`` (prints ``loop_delay_zones`` lines)
   * - Acquisition statistics at the top and bottom rates
     - ``tb_top acq_stats`` (prints ``ACQ_STATS`` lines; ``+acq_count=256``
       for 256 attempts a point), ``make accept-acq`` (1,000 attempts at
       26 dB in zones 0, 7 and 15)
   * - Detection floor with the preset phase at 26 dB
     - ``tb_top floor_preset`` (PR4 taps, which leave a floor of about
       6e-5 in zone 0; EPR4 taps with ``+case=eq_epr4_d20.txt``, none)
   * - Timing jitter in Track of 5 % of a bit rms or less, at 26 and 20 dB
     - ``tb_top track_jitter`` (prints ``JITTER`` lines; failing at 20 dB,
       known issue)
   * - Servo windows in random order and length, neighbours sharing a word,
       windows cut by the gate fall, wedges one word apart, EN low, random
       initial state
     - ``tb_servo random_windows``, ``tb_servo shared_word``,
       ``tb_servo gate_cut``, ``tb_servo back_to_back``,
       ``tb_servo enable_off``
   * - Servo results within 16 words of their window end
     - ``tb_servo latency``, ``tb_top servo_wedge``
   * - Servo FIFO held full: drops, DROPPED, SV_DROPS and SV_CTRL.DROP
     - ``tb_servo fifo_full``, ``tb_servo random_ready``,
       ``tb_top servo_fifo_full``
   * - Servo wedges of Lorentzian marks and bursts between sectors and in a
       split sector, loop registers unchanged over the wedge and read in it,
       sector after the wedge read exactly
     - ``tb_top servo_wedge``
   * - Servo phase spread within 1.2 times ``sqrt((N0/2)/vᵀv)`` at the
       specified K_PHASE, linear range
     - ``tb_top servo_spread``, ``tb_top servo_linearity``
   * - Bank swap requested around the servo-gate rise, bank writes while a
       swap is pending
     - ``tb_top bank_swap_race``
   * - Sign-sign LMS from the held pair alone to within 1.25 times the
       error of the designed taps, held taps never moving
     - ``tb_top lms_converge``
   * - Required phase of a start from adapted taps
     - ``tb_top lms_start_phase``
   * - Tap writes and reads while the taps adapt, a write winning over an
       update on its edge
     - ``tb_top lms_write_race``
   * - Detection quality at PW50/T 2.0 and 20 dB against a floating-point
       receiver, rms timing error in Track
     - ``tb_top ber_point`` (preset phase passing, closed loops failing,
       known issue), ``make accept-ber`` at 2 million bits a point in
       closed loops, ``make accept-ber BER_ARGS=+preset`` (zone 15 failing
       at 1.38)

Each reset is tested alone, while traffic runs on every port, and with an
access in the first cycle after the reset ends. The following table gives
the tests that cover each reset and port.

.. list-table::
   :header-rows: 1
   :widths: 12 18 38 32

   * - Reset
     - Port
     - In mid-traffic
     - First cycle after the reset
   * - ``rst_ni``
     - Data stream
     - ``rst_mid_traffic`` (sector cut by the reset, TVALID low while
       TREADY toggles until the core leaves reset)
     - ``rst_servo_traffic`` (TREADY random from the first cycle, packet
       of an attempt that starts on word 1), ``overflow_first_packet``
   * - ``rst_ni``
     - Servo stream
     - ``rst_servo_traffic`` (four results waiting in the FIFO with the
       wedge still open, all lost with the FIFO)
     - ``rst_servo_traffic`` (servo gate high on word 0, wedge numbers
       counted from it)
   * - ``rst_ni``
     - APB
     - ``rst_mid_traffic`` (accesses refused with PSLVERR and PRDATA
       zero), ``rst_apb_race`` (an access waiting at the fall)
     - ``rst_mid_traffic``, ``rst_apb_race`` (polls from the first
       ``pclk_i`` cycle)
   * - ``rst_ni``
     - ADC input and gates
     - ``rst_mid_traffic`` (read gate high across the reset)
     - ``rst_servo_traffic`` (servo gate rising on word 0, read gate
       rising on word 1, and on word 2 with ``+first_rise=2``)
   * - ``rst_ni``
     - ``vga_code_o``, ``irq_o``
     - ``rst_mid_traffic`` (code 128 until the core leaves reset),
       ``regs_irq`` (flags, enables and ``irq_o`` cleared)
     - ``rst_mid_traffic`` (every register read after the reset)
   * - ``preset_ni``
     - Data stream
     - ``preset_mid_traffic`` (sectors read across five pulses, every beat
       against the model)
     - ``preset_mid_traffic``
   * - ``preset_ni``
     - Servo stream
     - ``rst_servo_traffic`` (four waiting results delivered while
       ``preset_ni`` is low)
     - ``rst_servo_traffic``
   * - ``preset_ni``
     - APB
     - ``preset_mid_traffic`` (access abandoned, PREADY low),
       ``rst_apb_race``
     - ``preset_mid_traffic``, ``rst_servo_traffic`` (SV_DROPS read in
       the first ``pclk_i`` cycle)
   * - ``preset_ni``
     - ADC input and gates
     - ``preset_mid_traffic`` (read gates of four sectors across the
       pulses)
     - ``preset_mid_traffic``
   * - ``preset_ni``
     - ``vga_code_o``, ``irq_o``
     - ``preset_mid_traffic`` (code kept), ``regs_irq`` (flags, enables
       and ``irq_o`` kept)
     - ``regs_irq``

Detection quality
=================

``tb_top ber_point`` reads sectors of 4096 random bits at PW50/T 2.0 and
S0-p/Nrms 20 dB with the EPR4 taps of ``eq_epr4_d20.txt`` and ADAPT_EN set,
which adapts in Track and so not with ``+preset``.
Every beat is still compared with the model. The test writes a record under
the build folder that holds, for every sector, the written NRZ bits, the data
bits, the bits delivered and the AFE input ahead of the quantizer.
``dv/scripts/ber_float.py`` interpolates that input to the true bit instants
with a long windowed sinc, equalizes it with floating-point MMSE taps of the
same length and target, runs a full-length Viterbi and postcodes the
decisions. The taps are designed once at the design SNR of the fixed-point
taps and once at the SNR of the record, and the design with fewer errors is
the reference. The script prints ``BER fixed E1/N float E2/N ratio R``.

The test fails when R exceeds 1.3. When the reference makes no error, the
bound of a one-error reference applies and the test fails above one
fixed-point error. A sector delivered short (a missed mark, a late false
mark or a cut attempt) or framed on an early false mark failed acquisition
or framing. Its bits are left out of R and reported beside it, with the
count of such sectors, their written and delivered bits and the errors in
the delivered bits. Every delivered data bit of every sector is also counted
for both receivers, and the testbench requires these totals to equal its
own. In closed loops
the rms distance of every Track sampling instant from the written bit centre
must not exceed 0.05 bit. The options of the test are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Effect
   * - ``+ber_bits=N``
     - Data bits to read, in whole sectors (65536 unless given)
   * - ``+zone=Z``
     - Zone of the point (0 unless given)
   * - ``+preset``
     - Preset phase at the exact frequency instead of closed loops
   * - ``+snr=S``
     - SNR in dB (20 unless given)
   * - ``+adapt_off``
     - Adaptation off
   * - ``+ber_dir=D``
     - Folder of the record (``build/ber`` unless given)
   * - ``+ber_trace``
     - Loads, taps and the timing error every 128 Track bits of each sector

CI runs 65536 bits with the preset phase and 32768 bits in closed loops, in
zone 0. ``make accept-ber`` runs 2 million bits in zones 0, 7 and 15, and
``make accept-ber BER_ARGS=+preset`` does the same with the preset phase.
Every start loads the zone step, and the mark takes a tolerance of 3,
because the nearest false start over the preamble is six bits away.

``tb_top uc1_random +keep_going +float_check`` applies the same receiver to
use case one. Every sector that fails by bit errors alone, with no slip, no
framing fault and no bad packet, is recorded under ``+ber_dir``, and at the
end of the test ``ber_float.py --sectors`` gives a ``FLOAT`` line for each
with the data-bit positions of the errors of both receivers. The failed
sectors still fail the test.

In seeds 23 and 32 of ``make accept-uc1`` in its ``spindle`` mode one
zone-0 sector each fails this way, with two data errors two bits apart (bits 158 and 160 of sector 579,
and 2255 and 2257 of sector 194). The floating-point receiver makes the same
errors with either tap design, so they are noise errors of the channel at
26 dB. ``ber_point +zone=0 +snr=26 +adapt_off +offset=0.004`` over 30.0
million bits (seeds 11 to 16) gives 24 errors in 7 of 7329 sectors for the
block, and 60 errors in 23 sectors (taps at 30 dB) or 78 in 28 (taps at
26 dB) for the floating-point receiver. Note that the reference is no bound
in zone 0 at 26 dB, because it makes more errors than the block there. At
the rate of the block, one use-case-one run of 1,000 sectors (about 62 zone-0
sectors of 2304 bits on average) is expected to hold 0.03 such sectors
(0.01 to 0.07 at 95 % confidence from the 7 sectors).

The figures of the last 2-million-bit run with the preset phase (seed 1,
``make accept-ber BER_ARGS=+preset``) are given in the following table. Note
that the channel noise is white up to half the sample rate and the AFE has no
low-pass, so the detector in zone 0 sees twice the noise of the band up to
half the bit rate.

.. list-table::
   :header-rows: 1
   :widths: 8 12 22 22 10 14 12

   * - Zone
     - Samples per bit
     - Fixed-point BER
     - Floating-point BER
     - Ratio
     - Sectors lost to framing
     - Verdict
   * - 0
     - 2.00
     - 2.63e-2 (49449)
     - 2.45e-2 (46041)
     - 1.07
     - 30 of 489
     - Pass
   * - 7
     - 1.39
     - 3.23e-3 (6423)
     - 2.65e-3 (5269)
     - 1.22
     - 3 of 489
     - Pass
   * - 15
     - 1.03
     - 6.92e-4 (1387)
     - 5.01e-4 (1003)
     - 1.38
     - 0 of 489
     - Fail

In zone 15 the 1387 wrong bits form 583 error events, spread evenly over the
sector (70 to 80 events in each eighth). Of these, 379 are pairs of data
errors two bits apart, which are one wrong NRZ bit seen through the 1⊕D²
postcoder, and 79 span five bits, the pattern of the tribit error event
of EPR4. The floating-point receiver with taps designed at 20 dB (1041
errors) makes 449 events, 305 of them single and 57 tribit, which are nearly
the same proportions. The errors therefore come from a lower margin at every
bit and not from a start-up, a drift of the taps or the seams of the block
detector.

The loss was split by ``dv/scripts/ber_float.py --breakdown``, which runs
the floating-point receiver on the same record with one part of the
fixed-point chain at a time, as listed in the following table. Each row adds
one part to the row above it, except the rows of windowed sincs, which
replace the 64-tap sinc. The taps are the MMSE design at 30 dB that the
reference chose, and the table phase is centred as the testbench presets it
(half a table step late).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Receiver
     - Errors
     - Ratio
   * - Sinc of 64 taps at the exact bit instants, full-length Viterbi
     - 1003
     - 1.00
   * - The same with 6-bit samples, or with phases truncated to 1/32 sample
     - 995, 1003
     - 0.99, 1.00
   * - Windowed sinc of 8, 12 and 16 taps at the exact instants
     - 1170, 1046, 1014
     - 1.17, 1.04, 1.01
   * - Coefficient table of the specification (8 taps, 1/32 sample)
     - 1313
     - 1.31
   * - The same on 6-bit samples
     - 1326
     - 1.32
   * - Taps of ``eq_epr4_d20.txt`` (10 bits) and 7-bit equalized samples
     - 1371
     - 1.37
   * - Block detector of the specification (block grids at bits 0 and 11)
     - 1397, 1383
     - 1.39, 1.38
   * - The block, preset phase, adaptation inactive
     - 1387
     - 1.38

The emulated chain reproduces the count of the block, and with a full-length
Viterbi 1294 of its 1371 errors are errors of the block. The 8-tap
interpolator at about one sample per bit therefore accounts for the loss. A
windowed sinc of 8 taps loses 17 % where 12 taps lose 4 %, and the table
with its 1/32-sample phases loses a further 12 %. Near half the sample rate
the response of a short interpolator depends on the phase, which sweeps
through every value over a sector, and a fixed equalizer cannot follow it.
The count is also sensitive to where the samples fall. With the phase
truncated but not centred (on average 1/64 sample early) the table gives
1164 errors, and the 64-tap receiver gives 1060 when it samples 1/64 sample
late.

The set-up of the test is not the cause. Adaptation leaves the taps where
they were written (all 197 sectors traced with ``+ber_trace`` started from
the written taps), and adaptation off gives 1410 errors against 1017 (ratio
1.39, with different noise because the tap write-back moves the sector
timing). Taps designed by least squares for the coefficient table, at 26 to
40 dB, give 1330 to 1406 errors. The unit of 12 leaves the rounding of the
equalized samples at 1/12 LSB² against an error power of about 30. Meeting
1.3 in zone 15 would need a longer interpolator or finer phases than the
specification gives, so the miss is a limit of the specification.

In closed loops the timing loop does not hold lock at 20 dB in zone 0. The
loads land within 0.12 bit and 0.16 % of the written sector, but the
residual frequency error is never pulled in, and the rms timing error in
Track is 0.25 to 0.29 bit for every loop gain tried. It holds at 24 dB and
above (rms 0.027 bit at 24 dB, 0.020 bit at 26 dB). At 20 dB in zones 7
and 15 the loop loses 66 of 158 and 168 of 314 sectors in the same way. The
figures of ``make accept-ber`` in closed loops (seed 1, 489 sectors a zone,
every beat equal to the model's) are given in the following table. The ratio
counts the sectors framed correctly, and the failed sectors are those
delivered short or framed on a false mark.

.. list-table::
   :header-rows: 1
   :widths: 8 22 22 10 24 14

   * - Zone
     - Fixed-point errors
     - Floating-point errors
     - Ratio
     - Failed sectors (bits delivered of written)
     - Jitter, rms
   * - 0
     - 482274 of 1785856
     - 43691 of 1785856
     - 11.0
     - 53 (93995 of 217088)
     - 0.227 bit
   * - 7
     - 313896 of 1941504
     - 5092 of 1941504
     - 61.6
     - 15 (40887 of 61440)
     - 0.183 bit
   * - 15
     - 202420 of 1994752
     - 961 of 1994752
     - 211
     - 2 (4083 of 8192)
     - 0.152 bit

Coverage
========

``make coverage`` is the test stage of ``make ci``. It builds the six benches
once with Verilator line and user coverage, runs every line of
``dv/tests/tests.txt`` once on that build with one coverage file a test,
merges the files with ``verilator_coverage`` and prints the figures of every
RTL folder. A test passes or fails exactly as in ``make test``. A failure
of a test listed in ``dv/tests/known_issues.txt`` is reported but does not
fail the run when the test's output contains the failure text given in its
line, and a listed test that passes is named in the summary. ``make test``
builds the benches without coverage and is kept for local use. Testbench
and model code carry no coverage points (``dv/tb/coverage.vlt``), and the
report counts only files under ``rtl/``.
Branches are the ``if`` arms that Verilator's line coverage marks. A line is
hit when every block that holds it was reached in at least one instance.
Verilator places points on statements in procedural blocks and functions,
so continuous assignments carry none, and the arms of a ``case`` count as
lines and not as branches. A failing test stops before it writes its
coverage file and adds nothing to the figures, and a passing test that
writes no coverage file fails.

The target fails when line or branch coverage of the RTL is below 90 %, when
a cover point in the RTL is neither hit nor waived, when a test fails that is
not a known issue, or when no coverage file is written or one cannot be
read. ``make ci`` goes on to the formal and mutant stages after a failed
coverage stage and fails at the end. Waivers are kept in ``dv/tests/coverage_waivers.txt``
as a file, a function, cover point or marker comment pair in that file, an
optional arm and a reason. The report resolves each waiver to lines of the
RTL and fails when one cannot be found or covers no point. They cover
functions that are evaluated only at elaboration, the failure return of an
elaboration check, an illegal state code and one cover point.

The figures of the ``.ci/run`` of the landed tree, on a fresh clone with an
empty ``HOME``, are given in the following table with the waivers applied.
All 180 listed tests ran, 178 passed and the two known issues failed with
their listed failure text. The whole run took 17 minutes on eight cores
shared with a synthesis run.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Folder
     - Lines
     - Branches
     - Cover points
   * - ``common``
     - 15 of 15 (100 %)
     - 26 of 26 (100 %)
     - none
   * - ``det``
     - 159 of 159 (100 %)
     - 93 of 96 (96.9 %)
     - none
   * - ``eq``
     - 85 of 85 (100 %)
     - 24 of 24 (100 %)
     - none
   * - ``frontend``
     - 46 of 50 (92.0 %)
     - 39 of 42 (92.9 %)
     - 2 of 2
   * - ``interp``
     - 58 of 58 (100 %)
     - 19 of 19 (100 %)
     - none
   * - ``regs``
     - 309 of 311 (99.4 %)
     - 72 of 72 (100 %)
     - none
   * - ``seq``
     - 719 of 757 (95.0 %)
     - 536 of 556 (96.4 %)
     - 1 of 1
   * - ``servo``
     - 149 of 151 (98.7 %)
     - 58 of 60 (96.7 %)
     - none
   * - ``timing``
     - 182 of 192 (94.8 %)
     - 89 of 96 (92.7 %)
     - 7 of 7, one waived
   * - ``nrc_top.sv``
     - 25 of 25 (100 %)
     - none
     - none
   * - Total
     - 1747 of 1803 (96.9 %)
     - 956 of 991 (96.5 %)
     - 10 of 10, one waived

Most of the lines missed are saturation arms that no test drives (the
frequency and step limits of the loop filter, the DC and gain accumulators of
the front end, the equalizer's live taps and the interpolator output). The
report writes every uncovered range, largest first, to ``uncovered.txt`` in
the build folder.

Note that Verilator 5.052 never counts the arm of an ``if`` that ends in
``return``. Eleven such arms in functions are reported as missed even where
they are taken, for example the zero-delay arm of ``entry_at`` in the delay
line, which is taken whenever the delay is zero, as it is after a reset. The
figures count them as missed.

No row of the test plan names a cover point. The RTL holds the nine
``NRC_COVER`` points listed in the following table, with their hits in the
same run, and the testbench has no covergroups or cover properties of its
own.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Cover point
     - Module
     - Hits in the last run
   * - ``DelayGrows_C``
     - ``nrc_delay_line``
     - 378
   * - ``DelayShrinks_C``
     - ``nrc_delay_line``
     - 108
   * - ``LoadTaken_C``
     - ``nrc_nco``
     - 1480
   * - ``FullWord_C``
     - ``nrc_nco``
     - 139498
   * - ``GainErrSaturates_C``
     - ``nrc_timing_loop``
     - 4363
   * - ``LockSumSaturates_C``
     - ``nrc_timing_loop``
     - 0 (waived)
   * - ``PropSaturates_C``
     - ``nrc_loop_filter``
     - 1968
   * - ``IntegTermSaturates_C``
     - ``nrc_loop_filter``
     - 78
   * - ``IntegratorSaturates_C``
     - ``nrc_loop_filter``
     - 492

``LockSumSaturates_C`` marks a word sum of slicer error magnitudes above
2047. For any legal target a word sum is at most 512, so the point cannot
be reached, and it is waived with that reason.

Formal proofs
=============

The proofs run in SymbiYosys with the ``read_slang`` front end of Yosys,
which takes immediate assertions only. Each harness therefore states its
properties as immediate assertions under ``FORMAL``, and the same properties
run in simulation as concurrent assertions, either in the unit or in a
checker that ``dv/formal/binds.sv`` binds into ``tb_top`` for the coverage
build of ``make ci``. Every proof starts from a reset in the first cycle,
with reset free afterwards, and every input not named below is free. A
proof that fails or is left undecided fails ``make formal``.

The proofs of the design are listed in the following table. The times were
measured on the shared development machine.

.. list-table::
   :header-rows: 1
   :widths: 22 18 40 20

   * - Target
     - Unit
     - Property
     - Method
   * - ``formal-compactor``
     - ``nrc_compactor``, two lanes of 3 bits
     - Every sample leaves once, in order, and a full word leaves as soon
       as one is held
     - ``abc pdr``
   * - ``formal-nco``
     - ``nrc_nco``
     - Phase below the step, held and load steps within the clamp range,
       3 to 8 bits in every running word
     - k-induction, depth 2, 16 s
   * - ``formal-skid-order``
     - ``nrc_skid``
     - Written beats leave in order, unchanged, none lost or repeated, and
       beats are dropped and overflow ends written exactly as the output
       buffer rule allows
     - k-induction, depth 2, 23 s
   * - ``formal-step-clamp``
     - ``nrc_loop_filter``, ``nrc_acq_fit``
     - The loop, kick, flywheel and load-word steps equal the clamp of their
       sums formed at 32 bits, for every base step and integrator value
     - k-induction, depth 1, 35 s

The NCO proof assumes that the loop and flywheel steps lie in the clamp
range of the loop filter, 0x400000 to 0x900000, and that a load phase is
below the registered load step. The load step and the hold input are free,
and the NCO clamps the load step itself. The acquisition machine loads
``(rho·S) >> 16`` and a preset loads ``(PHASE_PRESET·S) >> 16``, both below
``S``, so the assumption covers every load and preset it can apply. The
checker ``nrc_nco_checker`` asserts ``phase_q < step_q``, which is the phase
``P/step`` in [0, 1) of the word that left it, both steps in range, and
3 to 8 bits in every word once the NCO runs. In simulation its assumptions
are checked as assertions in every ``tb_top`` test.

The skid buffer proof follows one written beat, chosen freely by the solver,
by the count of beats ahead of it. The beat must stay held until it leaves
and must leave unchanged at its place, and the count of held beats must
equal the fill of the buffer and never exceed eight. On the input side, a
beat is either accepted unchanged or dropped. It may be dropped only when
eight beats are held, when its packet has already lost a beat or when an
overflow end is still owed, and it is always dropped in the last two cases.
Each packet that loses a beat owes one end beat. Every end beat written is
owed and carries TKEEP 0x00, TLAST, BAD and cause OVERFLOW, with SOP when no
beat of its packet was accepted. The proof assumes well-formed input
packets and fewer than 255 owed ends, the range of the counter of waiting
attempts. For the induction the checker's bookkeeping is tied to the
buffer's registers, and the followed beat to its queue entry. In ``tb_top``
the checker follows every written beat in turn.

The step-clamp proof found that the load-word step compared a negative
sum of the base step and the integrator as unsigned and clamped it to
StepMax. ``tb_top flywheel_clamp`` with ``+held_start`` shows the same
fault at the ports, and both pass on the fixed design. The step-clamp
property has no simulation twin yet.

The proofs that settle mutant rows are run by ``make mutants`` from the rows
that name them, and section `Mutants`_ lists them. ``make formal`` runs the
four proofs of the design above.

Each proof was run once against a broken design or environment and did not
pass. The NCO proof was run with the loop step allowed below 0x400000 and
with the load phase left free. The skid buffer proof was run with the wrong
SOP on the overflow end, with a ninth beat accepted and with a pop skipped
by the queue.

Mutants
=======

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each row is
one RTL line with a one-line fault, drawn with ``shuf`` by
``dv/scripts/mutants.py``, half on control lines and half on datapath lines,
with its fault taken from a fixed operator list. A row holds the file, line,
old and new text, and the bench, test and seed that should catch it.
``make mutants`` applies each row to a copy of the tree, builds the row's
bench and runs its test, and keeps the test output in ``m<id>.log`` in the
build folder. Rows run side by side, one make job each, and their builds
share a ``ccache`` compiler cache in the build folder, which ``.ci/run``
installs. A mutant is killed when the test fails, its assertions fire or
its cycle watchdog expires. A build error or a wall-clock time-out is not a
kill. The units whose own tests pass are listed in ``dv/mutants/enabled.txt``,
and only their rows run.

The table is committed before a run. When a file is split and a line moves
unchanged, its row is pointed at the new file and line with the same old and
new text. A row leaves the table only when it does not build or its line is
gone, and later draws only add rows. ``mutants.py draw --only`` limits a draw
to named folders or files when a unit joins. ``mutants.py draw --limits``
takes only lines with an ordering comparison and moves its limit by one
(``<`` and ``<=``, ``>`` and ``>=`` exchanged), which places off-by-one faults
at the window, delay, tolerance and pointer limits. ``mutants.py check``
lists the rows whose line is gone. Rows 37 to 40 were drawn in the
servo estimator, and rows 41 and 42 in the equalizer adaptation, which run
``tb_top lms_converge``. Rows 43 to 46 were drawn in the delay line, which
runs ``tb_top delay_change``, rows 47 and 48 in the APB bridge and rows 49
to 51 in the servo output stage. Rows 52 to 70 were drawn after the loop,
acquisition and sequencer changes were merged, three or more in each of the
slicer, the detectors of the timing loop, the loop filter, the NCO, the
correlator, the acquisition fit and the slot logic. The timing rows and the
correlator and fit rows run ``tb_top loop_response``, and the slot rows
``tb_top loss_of_lock``. Rows 43, 44, 49, 52, 53, 55, 56, 58, 59, 61, 62,
64, 66, 67, 69 and 70 were drawn with ``--limits``.

A surviving row gets a new test or is proved equivalent by a tool, and at
most two rows may be waived, each with its reason in the table. No row is
waived at present.

A row whose bench column is ``formal`` names a make target in its test
column. The target applies the row to a copy with ``mutants.py apply`` and
runs a proof or a check on it. When the row's note says ``equivalent:``,
the target proves the mutant equal to the original and the row counts as
proved only when the target exits 0, so a proof that fails, is undecided or
runs out of time fails ``make mutants``. Any other formal row is killed when
its target, which passes only when the check fails on the mutant, exits 0.
``make mutants`` runs every row this way, test rows and proof rows side by
side, and prints one line a row and the counts. ``make formal-mutants`` runs
the proofs alone.

The table kept its rows as drawn, with three kinds of change. When a file
was split and a line moved unchanged, its row was pointed at the new file
and line with the same old and new text (rows 2, 9, 13, 28 and 34, and the
line numbers of later moves). Three rows were pointed at lines that had
been rewritten, with the same operator at the same place in the
expression: row 7 (the head select of the beat queue, which now forms the
head index in the framer emitter), row 32 (the miss cause of the framer,
which is now formed by a function in the packing stage) and row 44 (the
delay clamp, which became a continuous assignment ahead of its register).
Seven rows left the table when their lines were rewritten. Rows 5, 12, 16,
17, 24 and 27 left in the framer and acquisition rewrite, and rows 31 to 36
were then drawn as new rows, and row 2 left when the acquisition machine was
split. Rows 5, 12, 24 and 27 had been killed and did not come back. Rows 2
and 17 had been waived and row 16 proved, so each came back as an extra row
with its original fault on the line that now does its job:

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Row
     - Came back as
     - Line that now does the job
   * - 2
     - 71
     - Reset value of ``zone_change_q``, the registered zone-change history
       that holds a start in ``nrc_acq_front``, in place of the reset value
       of ``load_changed_q`` (zero to one)
   * - 16
     - 72
     - The zone-step write in the zone-table write function of
       ``nrc_regfile`` (``StepWidth-1`` to ``StepWidth+1``)
   * - 17
     - 73
     - ``nco_clear`` in ``nrc_framer_pack``, the margin by which the NCO
       count must lead the last bit of a packet (plus to minus)

The outcome of the whole table is given in the following table. It was
taken from ``make mutants`` in the CI run of section `Coverage`_.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - Killed by a test or a firing assertion
     - 46
   * - Killed by a formal check
     - 1 (row 38)
   * - Proved equivalent by a tool
     - 19 (rows 22, 35, 40, 41, 43, 44, 49, 52, 53, 56, 58, 59, 60, 61, 64,
       66, 69, 71 and 72)
   * - Waived
     - 0
   * - Known survivors
     - 0
   * - Not built, not proved or timed out
     - 0

The proofs are listed in the following table. The times were measured on
the shared development machine, each on one core.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Target
     - Rows
     - Method
   * - ``formal-skid``
     - 22
     - Miter of the skid buffers, k-induction at depth 4
   * - ``formal-adapt``
     - 41
     - Miter of the LMS update stages, k-induction at depth 1
   * - ``formal-servo-gate``
     - 40
     - Miter of the servo estimators behind the front end, k-induction at
       depth 1
   * - ``formal-servo-scale``
     - 38 (kill)
     - Induction on the design, a failing bounded check on the mutant, and
       ``equiv_induct`` with undefined bits read as zero
   * - ``formal-delay-quiet``
     - 43
     - Miter of the delay lines, k-induction at depth 1
   * - ``formal-zone-hold``
     - 71
     - Miter of the acquisition fronts on the readers of the zone-change
       history, k-induction at depth 4, 2 s
   * - ``formal-slicer-table-52``, ``-53``
     - 52, 53
     - Miter of the slicers with identical cells merged, k-induction at
       depth 1, under a minute each
   * - ``formal-prop-clip``
     - 59
     - Miter of the loop filters, k-induction at depth 1, 14 s
   * - ``formal-equiv-35``
     - 35
     - ``equiv_simple`` on a wrapper holding the CORDIC at the width of each
       of its instances, 5 s
   * - ``formal-equiv-44``, ``-49``, ``-58``, ``-61``, ``-69``, ``-72``
     - 44, 49, 58, 61, 69, 72
     - ``equiv_simple`` and ``equiv_induct`` against the original (rows 69
       and 72 with flip-flop enables unmapped first), up to 90 s
   * - ``formal-equiv-56``, ``-64``, ``-66``
     - 56, 64, 66
     - Identical cells merged by structure, except those of the mutated
       line, then ``equiv_simple`` and ``equiv_induct``, up to 11 s. Row
       64 adds an sby check of the assertion reference function
   * - ``formal-flywheel-min``
     - 60
     - Miter of the loop filters under a base step of at most StepMax,
       k-induction at depth 1, and an induction on the acquisition machine
       that its base step never exceeds StepMax, 28 s

Every proof recipe was also run once against a fault that is not
equivalent, and did not pass: rows 57, 65 and 68 and edited copies for the
merged recipe, row 51 for the plain one, a shift change in the negative
branch for row 35, a shorter step field for row 72, a lock want without its
close term for row 69, a set ``fields_seen_q`` reset for row 71, and a
changed decision compare, threshold or clamp for the slicer and loop-filter
miters. The row 60 miter fails with its base-step bound removed and with
the carry moved to the upper flywheel line.

Row 7 widens the select that forms the head index of the beat queue in the
framer emitter. The queue still reads the right entry, because only the two
low index bits address it, so the row is killed by the assertion that the
head index stays below the queue depth. Rows 4 and 42 lie in the bookkeeping
of assertions and are killed by the assertion they feed. Row 32 is killed by
``tb_top sync_miss_late_fall`` and row 57, which subtracts the gain terms
of the gain-error sum, by ``tb_top loop_saturation``.

Row 55 lets the timing-loop detectors take the lane after the last bit-rate
sample of a word. With PR4 and EPR4 that lane holds a zero sample, which has
a zero level and adds nothing. ``tb_top odd_target_loop`` reads sectors
with the target (1, 1, -1, 0), whose levels are all odd, so the extra lane
adds phase and gain terms that the delivered samples show against the
model. Row 67 rejects a held frequency whose distance from the measurement
equals FREQ_TOL << 8. ``tb_top freq_tol_edge`` reads one sector pair three
times from reset on the same words, with FREQ_TOL at zero, at exactly the
distance the model measured and one step below, for a distance of each
sign. Row 70 lets an attempt whose SPLIT_BITS equals SECTOR_BITS take a
servo-gate rise as a suspend. Its packet is bounded the same way, but the
attempt then passes its end at the read-gate fall as one more event. With a
loss of lock in Track that is a fifth event, above the four that the
specification reserves for an attempt that cannot split, and
``AttemptWithinBudget_A`` fires in ``tb_top split_limit_lock``. Row 73 makes
the packing stage wait for the gate event before the beat at a split point
leaves. ``tb_top gate_held_past_pad`` raises the servo gate of split sectors
100 to 500 words after the first part's pad, and in zone 0 the beat of data
bit SPLIT_BITS - 1 then misses the 64-word latency bound (66 words).

Row 60 adds a carry to the flywheel step while the frequency integrator
sits at its negative limit. ``tb_top flywheel_clamp`` runs that line, and
the mutant still agrees with the model, because the base step B is at most
StepMax, so B + HighMin + 1 is at most 0x100001 and the clamp gives StepMin
with or without the carry. ``make formal-flywheel-min`` proves this in two
parts: a miter of the two loop filters with the base step assumed at most
StepMax, and an induction on the acquisition machine that its base step,
which the top and the timing loop pass unchanged to the filter, never
exceeds StepMax. Without the bound the two filters differ at a base step of
0xC00000.

Row 22 sets the reset value of ``delivered_q`` in the skid buffer, which no
test can see at the ports. The flag is read only by a beat that finds the
buffer dropping or full, and the first beat after a reset always finds it
empty and writes the flag. ``make formal-skid`` proves that the original and
mutated buffers give the same outputs from reset. The miter closes by
k-induction at depth 4, with every register other than ``delivered_q`` equal
in the two copies, and ``delivered_q`` equal once a beat has been offered.

Row 41 lets the sign-valid flag of the LMS update stage rise on every word
with samples, in adaptation or not. Outside adaptation the error signs are
zero, so the extra updates carry zero deltas, and the live taps span the
whole 20-bit range, so subtracting zero never saturates a tap.
``make formal-adapt`` proves on a miter of the two update stages, by
k-induction at depth 1 from reset, that the deltas always agree and that an
update present in the mutant alone has every delta zero. The identical
slicers of the two copies are merged before the proof.

Row 38 widens the select of the upper scale half in the servo output stage
by two bits. After truncation the bit above the scale field lands in the
sign position of ``scale_high``. The language defines that bit as unknown,
Verilator reads it as zero, and slang rejects the select as out of range.
``make formal-servo-scale`` checks the row under both readings. With every
undefined bit a free value in every cycle, the assertion that both scale
halves are non-negative when the multiplier takes them is proved on the
design by induction and fails on the mutant at step 7, the first result out
of the CORDIC. The row is therefore a real fault, and this check kills it.
With every undefined bit read as zero, ``equiv_induct`` proves the mutant
equal to the original, which is why no Verilator test can kill it. The same
assertion (``ScaleHalvesNonNegative_A``) runs in every simulation.

Row 40 sets the reset value of ``gate_q`` in the servo estimator, the
previous servo gate from which a wedge start is found. In ``nrc_top`` the
gate reaches the estimator from the front-end word register, which resets
to zero on the same reset and still holds zero in the first cycle after it,
so ``gate_q`` is written low before any start is judged.
``make formal-servo-gate`` proves this on a miter of the original and
mutated estimators fed by the real front-end word register. From a reset in
the first cycle, with reset free afterwards, the wedge start and the samples
and word control that feed the MAC agree in every cycle. The miter closes by
k-induction at depth 1, with every window register equal in the two copies
and the two ``gate_q`` allowed to differ only while the front-end gate is
low. The MAC and the output stage are cut from this proof to keep their
multipliers out of the induction. They are the same modules in both copies,
share the reset and drive nothing back into the window logic, and the output
stage reads only queue entries that were written, so equal inputs from reset
give equal ports. Fed with a free sideband gate instead of the front-end
register, the same miter fails at step 0.

Row 43 widens the loop that forms ``line_quiet`` in the delay line to one
entry past the delay in use. The signal feeds only the assertion that a
delay change finds the line quiet, and a change needs 12 words with the read
gate low, which are all the entries either loop reads.
``make formal-delay-quiet`` proves on a miter of the two delay lines, by
k-induction at depth 1 from reset, that the outputs agree and that the
mutant's check never fails. Rows 44, 49, 56, 58, 61 and 64 move a clamp
limit onto the clamp value itself (a DELAY of 12, a burst value of 0, a lock
sum of LockMax, a proportional term of PropMax, a load step of StepMin and
a clean value of CleanMax each clamp to themselves). Row 64 lies in
``sat_compare``, the reference that only the correlator's two saturation
assertions call, so its target also proves that the function of both copies
gives the same value for every input. Row 66 changes the constant weight
table of the fit at a window count of two, which maps to two either way, and
row 72 writes two more data bits into the 24-bit zone step, which the
assignment drops.

Row 35 replaces an arithmetic shift by a logical one in the CORDIC branch
taken when y is not negative, where both shifts agree. Row 69 lets the event
packer of the slot logic fill a fourth port. A word wants a loss of lock
only when it does not close the attempt, and every end closes it, so at most
three of the four candidates are wanted and the guard never stops one.

Rows 52 and 53 change only ``table_sorted`` in the slicer, which feeds
nothing but ``TableSorted_A``, and the miter proves both that the outputs
agree and that the mutant's check never fails. Row 53 weakens the check and
is proved for every target and unit. Row 52 asks for strictly rising
thresholds, which hold for a unit U of 1 to 31 because each threshold is U
times the sum of two strictly rising levels. The proof assumes that range
of the specification. A unit of 0 gives equal thresholds, which only the
mutant's check rejects. Row 59 widens ``prop_clipped`` in the loop filter,
which feeds only ``PropHeldAtLimit_A`` and the cover point
``PropSaturates_C``. No gain scales a word sum to exactly PropMax, so the
two flags agree in every cycle and the cover point is unchanged too.

Row 71 sets the reset value of the zone-change history of the acquisition
front to all ones. ``fields_seen_q`` is cleared by the same reset, so the
first cycle out of reset counts as a change, and both readers of the
history (the start hold and the zone-change term of the start-ready flag)
are high until the original's history has shifted to the mutant's. The
miter instantiates both whole fronts and proves that the two readers agree
in every cycle. No other logic reads the register, and the recipe stops
when the uses of ``zone_change_q`` in the front change in number.
