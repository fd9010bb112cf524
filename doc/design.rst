..
   =============================================================================
   design.rst : Nuoro-RDC microarchitecture and unit contracts
   =============================================================================

##########################
Nuoro-RDC Microarchitecture
##########################

.. sectnum::

Pipeline
========

The datapath runs on ``clk_i`` and never stalls. Every stage takes a word
every cycle, and after the NCO a word carries zero to eight bit-rate samples
in its lanes 0 to ``count - 1``. The stages and their timing relative to the
capture edge of word *w* (edge e0, after which the word is in cycle
``c_w``) are given in the following table. Values are registered at the edge
named.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Stage
     - Edge
     - Contents
   * - Capture (front end)
     - e0
     - ``word_o`` = word *w* with its sideband
   * - NCO
     - e1
     - ``nco_o`` = lane positions and count of word *w*
   * - DC estimate
     - e2
     - ``dc_o`` includes word *w* (sum at e1, accumulate at e2)
   * - Interpolator stage 1
     - e2
     - tap selection and products, words *w - 1*, *w*, *w + 1*
   * - Interpolator stage 2
     - e3
     - ``ip_o`` = word *w*, adder tree with the DC term
   * - Equalizer
     - e4, e5
     - ``eq_o`` = word *w*, products then sum, round and saturate
   * - Slicer and lane terms (timing loop)
     - e6
     - decisions, phase and gain terms per lane
   * - Word sums
     - e7
     - ``M_w``, ``G_w`` and the slicer error sum
   * - Gain scaling
     - e8
     - products with the gain mantissas and exponent shifts
   * - Loop filter and step
     - e9
     - ``F`` and the step the NCO uses from word *w* + 9
   * - Compactor
     - e6 onward
     - dense words, variable wait
   * - Detector, framer, skid buffer
     - variable
     - bounded by the 64-word latency budget

Unit contracts
==============

The contracts between units are listed below. A signal named "in cycle
``c_w``" holds the value for word *w* in the cycle after edge e0 of that
word.

Front end
---------

``word_o`` carries word *w* in cycle ``c_w``. In that cycle ``dc_o`` holds
the estimate after the updates through word *w - 2*, so the interpolator
sees the estimate through word *w* two cycles later, as the specification
requires. ``xd_word_o`` carries the DC-free copy of word *w* in cycle
``c_w + 1``. With AGC disabled the VGA code register loads the zone preset
every cycle. With AGC enabled a 16-bit UQ8.8 integrator takes
``gain_err_i`` (S7.8, already scaled) on every cycle where
``gain_err_valid_i`` is high, as ``acc = sat_u16(acc - gain_err)``, and the
code is its upper byte.

NCO
---

In cycle ``c_w`` the NCO reads ``sb_i`` and ``load_i`` for word *w* and
drives ``bit_count_o``, the index of the first bit of word *w*. At edge e1
it registers ``nco_o`` for word *w* and advances. ``load_step_i`` must be
stable in the cycle before ``load_i`` as well, because the multiples of the
load step are registered ahead of use. The phase and step are asserted to
satisfy ``P < step``.

Acquisition
-----------

``nrc_acq`` has a search part and a slot part. The search part
(``nrc_acq_front``) sees the sideband of captured word *w* in cycle ``c_w``
and its DC-free samples in ``c_w + 1``. It takes the starts and runs the
correlator and the fit. The slot part (``nrc_acq_slot``) sees the sideband,
the tag and ``bit_count_i`` of the word in slot *t* in cycle ``c_t``. It
drives the loop state, the loads and the gain sets, and pushes events at
edge e1. A start is taken only when seven entries of the event queue are
free, room for every event an attempt can push (start, two found events,
suspend, resume, loss of lock, end).

The settings of the zone selected at a start hold for the whole attempt,
including its resume after a wedge. They are latched as given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Setting
     - Latched by
     - Used by
   * - STEP, PHASE_PRESET
     - Search part, then slot part at the start slot
     - Preset load, base step, fit
   * - WIN32, TONE_INC, PRE_THRESH, TONE_TARGET
     - Search part, in the start cycle
     - Correlator, hit test, tone gain update
   * - WIN_COUNT, RES_COUNT
     - Search part, in the start cycle
     - Run length of the search and of the resume
   * - ZONE_ACQ, ZONE_TRK
     - Search part, then slot part at the start slot
     - Loop filter
   * - DELAY
     - Delay line, at a start after 12 words with the read gate low
     - Delay line
   * - VGA preset
     - Gain integrator of the front end, at edge *w* + 1
     - Gain loop
   * - Target, live taps
     - Fit, in the start cycle
     - Required phase

The slot part switches the gain sets in the start word's slot. The loop
filter takes the gains of a word with its phase sum, seven cycles after the
slot (``GainLead``), so the sets pass through a seven-stage pipeline beside
the word. The last words of one attempt therefore keep its gains even when
the next attempt starts in another zone a few slots later, as it can when a
shorter delay skips the read-gate fall.

The required phase uses the live taps, the equalizer's ``tap_o`` that
STATUS/EQ_TAPi reads back, because with adaptation on they differ from the
written EQ_TAPi values. The target angle and the tap angle go through the
correlator's CORDIC as two extra vectors, once per attempt, in cycles that
carry no window vector.

The vector of a window that ends in word *E* enters the CORDIC in cycle
``c_E + 3`` and its result is ready in ``c_E + 9``. The fit drives the load
three cycles later, in the cycle of slot *E* + 12. It takes the base step
``B`` of the previous slot for the load step and the held test, which keeps
the start decision of the current slot off that path. ``B`` changes only at
a start or a load, and a load comes at least four slots after the start of
its search, so the value is the same.

The CORDIC has six stages, which end after iterations 2, 5, 8, 11, 14 and
16, and no stage holds more than three dependent adders. The half-turn
negation is one of the three in the first stage, so the vector must reach
the CORDIC without an adder or comparator in front of it. The correlator
saturates the window vector by testing the bits above the 24-bit result,
the fit presents the target and tap vectors from registers, and the servo
unit only shifts its sums.

Framer
------

The framer reads detector words in bit-index order, the d-th word since
reset carrying bits 8d to 8d + 7. It takes events from the queue head and
compares indices with wrap-around arithmetic. It learns that an end index
lies beyond bit *X* when ``nco_count_i`` has passed ``X + 16`` and no end
event with an index at or below *X* is queued. It hands at most one beat per
cycle to the skid buffer and never waits.

Skid buffer
-----------

The skid buffer applies the overflow and ordering rules of the
specification. ``hold_o`` is high while an overflow end beat waits.

Register bridge
---------------

The APB side captures an access and raises ``req`` only when the
synchronized acknowledge is low. The word-clock side ignores a request until
it has seen the request low after its own reset, performs the access on the
register file in one cycle (``reg_req_o`` pulse, ``reg_rdata_i`` and
``reg_err_i`` valid in the same cycle), and raises the acknowledge with the
response held stable. The core-in-reset flag is set asynchronously by
``rst_ni``, synchronized into ``pclk_i`` and acted on only after
synchronization.

Interrupts and cause counters
-----------------------------

The register file sets the IRQ_STATUS flags from the status pulses after
registering them once, the same registered pulses that advance PACKETS,
BAD_PACKETS and SV_DROPS. A flag is the OR of its old value without the
bits written as 1 and its set pulse, so a set on the edge of a clear wins.
The sources of the pulses are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Flag
     - Status field
     - Source
   * - PACKET
     - ``packet_done``
     - Last beat of a packet handed from the framer to the skid buffer
   * - BAD
     - ``packet_bad``
     - The same beat with BAD set
   * - OVERFLOW
     - ``overflow``
     - ``drop_o`` of the skid buffer, high for every incoming beat that is
       not stored, including the beats of later attempts swallowed while an
       end beat waits
   * - LOCK
     - ``lock_lost``
     - The framer popping an ``EvLock`` event from the event queue
   * - SV_RESULT
     - ``sv_result``
     - A servo result queued
   * - SV_DROP
     - ``sv_drop``
     - A servo result dropped

The lock monitor sits inside the acquisition unit and has no port of its
own, so LOCK follows the event queue. The framer pops the event a few
cycles after it is pushed, and later only while its lock store is full.
An attempt yields at most one ``EvLock`` event, so LOCK is set at most
once per attempt.

CAUSE_COUNT1 to CAUSE_COUNT5 take ``packet_cause``, the cause field of the
beat that carries ``packet_done``. CAUSE_COUNT6 counts a packet at its
first dropped beat. A flop marks the packet from a drop of a non-last beat
until its last beat, and further drops while it is set are not counted.
Note that an attempt swallowed after the 255-attempt wait counter has
saturated is still counted, although the skid buffer sends no packet for
it.

``irq_o`` is timed relative to an event pulse that is high in the cycle
after edge e0, as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Registered value
   * - e1
     - Status pulse in the register file
   * - e2
     - IRQ_STATUS flag
   * - e3
     - OR of the enabled flags, the input of the ``pclk_i`` synchronizer
   * - second ``pclk_i`` edge after e3
     - ``irq_o``

The synchronizer is an ``nrc_sync`` instance reset by the synchronized
``preset_ni``. While ``rst_ni`` is asserted the flags, the enables and the
OR flop are zero, and ``irq_o`` falls two ``pclk_i`` edges later. A write
of 1 that clears the last enabled flag takes effect at the edge of its
register access, and ``irq_o`` is low by the ``pclk_i`` edge at which
PREADY of that write rises. The acknowledge rises one ``clk_i`` cycle
before the OR falls, but it passes a third flop (``pready_q``) on the APB
side, and ``pclk_i`` is not faster than ``clk_i``.

Equalizer adaptation and register outcomes
==========================================

Adaptation pipeline
-------------------

``nrc_eq_adapt`` is placed inside the equalizer, behind its output register.
The equalizer carries the signs of each word's 17-sample window (nine
history samples and eight lanes) through its two stages, so the adaptation
receives them together with the equalized word and keeps no history of its
own. It decides the samples with its own ``nrc_slicer`` instance. The stages
for the word in slot *t* are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Edge
     - Registered value
   * - t + 6
     - Error signs ``sgn(z_j - U·c_j)`` and the window signs. The error sign
       is zero in lanes at or above ``count`` and in every lane of a word
       that is not in Track with the read gate high, the servo gate low and
       ADAPT_EN set.
   * - t + 7
     - ``s_i`` for each tap, a three-level tree over the eight lanes
   * - t + 8
     - ``s_i << STEP``, forced to zero for taps MAIN and MAIN + 1
   * - t + 9
     - ``t_i = sat_20(t_i - (s_i << STEP))`` in the equalizer

The filter multiplies with ``t_i >>> 10`` at edge e4 of each slot, so an
update registered at edge *t* + 9 first reaches the products of the word in
slot *t* + 6, at edge *t* + 10. ADAPT_EN and the sideband are sampled at
edge *t* + 6, and MAIN and STEP at edge *t* + 8.

Register outcomes
-----------------

A tap write is registered by the register file as the value and a one-cycle
pulse on ``cfg.eq_tap_write``, and the equalizer loads ``t_i = g << 10`` at
the next edge. The drop pulse is registered once in the register file before
it sets DROP and counts in SV_DROPS. When two changes meet on one edge, the
register file and the equalizer resolve them as given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Register
     - Changes on one edge
     - Outcome
   * - SV_CTRL.DROP
     - Drop pulse and a write of 1 to DROP
     - DROP stays set and SV_DROPS counts the drop
   * - Live tap ``t_i``
     - EQ_TAPi write and an adaptation update
     - ``t_i = g << 10``. The update of that tap is lost, and the other taps
       take theirs.
   * - Shadow bank
     - Bank write while SWAP is pending
     - The write completes with PSLVERR and changes nothing, even in the
       cycle of the servo rise that performs the swap.
   * - Active bank
     - Write of 1 to SWAP in the servo-rise cycle
     - The banks swap at that edge and SWAP reads 0 afterwards.

Servo registers
---------------

``nrc_servo_regs`` holds SV_CTRL, SV_DROPS, the eight windows and both
weight banks. The banks are two register sets and an active index, and a
swap flips the index, so after a swap the shadow bank holds the values that
were active before it. ``cfg.sv_bank`` is a multiplexer on flop outputs and
changes only at the edge where a swap lands.

The servo unit drives ``status.servo_rise`` high for one cycle, in cycle
``c_w`` of the first word whose sideband has the servo gate high. The
register file takes it unregistered, so that the swap lands at edge
``w_r + 1``. ``status.sv_result`` and ``status.sv_drop`` are one-cycle
pulses for each queued and each dropped result.

Loop gains
==========

Each zone has its own acquisition and tracking gains, because the
phase-detector gain per word and the loop delay in bits both grow with the
number of bits per word. The gains were derived with
``dv/scripts/loop_gains.py`` from a per-word model of the second-order loop of
the specification, with its nine words of delay and the Mueller-Muller
detector gain and S-curve measured through the bit-exact interpolator and the
PR4 equalizer at 26 dB.

The acquisition set gives the widest pull-in with a phase margin of at least
20 degrees. The pull-in is the largest frequency error left by the load, with
the phase error that its extrapolation over 60 bits adds, from which the loop
returns without a slip. The tracking set is the narrowest loop with a margin
of at least 45 degrees that keeps that pull-in when it takes over after
``ACQ_BITS`` = 256 bits. Register words, noise bandwidth (one-sided, as a
fraction of the bit rate), damping and phase margin are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 7 13 13 9 8 8 9 8 8 9

   * - Zone
     - ZONE_ACQ
     - ZONE_TRK
     - Acq. bandwidth
     - Acq. damping
     - Acq. margin (deg)
     - Trk. bandwidth
     - Trk. damping
     - Trk. margin (deg)
     - Pull-in (%)
   * - 0
     - ``0x00FF00FD``
     - ``0x00E001FD``
     - 0.00627
     - 1.87
     - 57.0
     - 0.00283
     - 1.00
     - 61.5
     - 0.106
   * - 1
     - ``0x00FF00FF``
     - ``0x00D900AA``
     - 0.00648
     - 1.94
     - 55.4
     - 0.00376
     - 1.40
     - 62.2
     - 0.125
   * - 2
     - ``0x00FF00FF``
     - ``0x00FF01FF``
     - 0.00835
     - 2.13
     - 49.7
     - 0.00341
     - 1.06
     - 58.9
     - 0.137
   * - 3
     - ``0x00FF00F4``
     - ``0x00FF00A3``
     - 0.01059
     - 2.25
     - 43.9
     - 0.00552
     - 1.50
     - 54.7
     - 0.150
   * - 4
     - ``0x00FF00FF``
     - ``0x00FE01CC``
     - 0.01430
     - 2.49
     - 36.9
     - 0.00360
     - 1.00
     - 55.5
     - 0.150
   * - 5
     - ``0x00FF00FF``
     - ``0x00EF01FF``
     - 0.02142
     - 2.71
     - 28.1
     - 0.00543
     - 1.40
     - 52.6
     - 0.169
   * - 6
     - ``0x00FF00F2``
     - ``0x00F301F2``
     - 0.02598
     - 2.73
     - 23.9
     - 0.00583
     - 1.40
     - 50.4
     - 0.169
   * - 7
     - ``0x00FF00DA``
     - ``0x00FF01AE``
     - 0.02502
     - 2.59
     - 23.8
     - 0.00436
     - 1.03
     - 51.0
     - 0.169
   * - 8
     - ``0x00FF00C4``
     - ``0x00FF0183``
     - 0.02425
     - 2.46
     - 23.5
     - 0.00369
     - 0.82
     - 48.2
     - 0.169
   * - 9
     - ``0x00FF00AD``
     - ``0x00D9018A``
     - 0.02399
     - 2.32
     - 22.9
     - 0.00411
     - 1.00
     - 50.0
     - 0.169
   * - 10
     - ``0x00FF009E``
     - ``0x00C702FD``
     - 0.02306
     - 2.21
     - 22.9
     - 0.00395
     - 1.00
     - 50.0
     - 0.169
   * - 11
     - ``0x00FF008C``
     - ``0x00B002E0``
     - 0.02235
     - 2.08
     - 22.6
     - 0.00379
     - 1.00
     - 50.1
     - 0.169
   * - 12
     - ``0x00FF0082``
     - ``0x00A402D0``
     - 0.02210
     - 2.00
     - 22.1
     - 0.00367
     - 1.00
     - 50.0
     - 0.169
   * - 13
     - ``0x00FF01EB``
     - ``0x009402BC``
     - 0.02175
     - 1.91
     - 21.8
     - 0.00354
     - 1.00
     - 50.0
     - 0.169
   * - 14
     - ``0x00FF01DF``
     - ``0x01E002DF``
     - 0.02117
     - 1.86
     - 21.6
     - 0.00426
     - 1.40
     - 50.5
     - 0.169
   * - 15
     - ``0x00FF01CB``
     - ``0x01FE02A2``
     - 0.02084
     - 1.77
     - 21.2
     - 0.00329
     - 1.00
     - 50.2
     - 0.169

The integral gain of the acquisition set is at its largest code (KI 255, EI 0)
in every zone, and the proportional gain is close to its largest code in zones
0 to 6. A load that leaves 0.1 % of frequency error still gives a peak phase
error between 0.10 and 0.14 bit, because the loop cannot act for nine words,
and no gains with a usable margin bring it much below 0.1 bit. A PR4 read at
26 dB makes bit errors from a static phase error of 0.05 bit, so the preamble
load must leave well under 0.1 % of frequency error.
