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
     - products with the gain mantissas, exponent shifts and saturation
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
``c_w + 1``. The VGA code register takes the upper byte of a 16-bit UQ8.8
integrator. ``vga_load_i`` loads the zone preset into the integrator at
every start while AGC is disabled, and only at a start that loads the zone
step while AGC is enabled. With AGC enabled the integrator takes
``gain_err_i`` (S7.8, already scaled) as ``acc = sat_u16(acc - gain_err)``
and ``tone_err_i`` as ``acc = sat_u16(acc + tone_err)``, and the tone update
wins when both are valid. With AGC disabled it holds between loads.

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

The search part also applies the start holds of the specification. A
counter of words since the last start or resume enforces the eight-word
spacing, and a three-stage record of zone-field changes holds a start for
the word of a change and the two words after it. A change is taken from
``cfg.zone_change``, which the register file registers from a compare of
its next and current zone fields, CTRL.ZONE, PHASE_PRESET, SECTOR_BITS and
SPLIT_BITS. The flag is high in exactly the cycles in which these fields
differ from their values of the previous cycle, and the search part also
counts the first cycle after reset as a change. The register file forms
the selected zone's fields from the written values, so a write of
CTRL.ZONE changes the index and the fields on the same edge and counts as
one change.
The attempts in flight are counted by a FIFO of eight 8-bit expiry words,
written at the first read-gate low after each start and popped when a
free-running word counter reaches the entry. A start needs fewer than eight
entries, so the framer's eight records always have room. A 20-bit counter
of words since the start cuts an attempt that is still open after 2^19
words, and the cut travels in the word tag so that the slot part ends the
attempt on the same word.

The start enables several hundred flops in the search part, the correlator
and the fit, and the buffer tree of that net must stay off the path that
runs through the tag, the delay line and the slot part to the NCO. The tag,
``start_o`` and the VGA load therefore use a copy of the start. Every term
that is known a word ahead (the armed flag, the spacing, the older part of
the zone-change record and the attempts in flight) is formed from the
values after the coming edge and held in one flop. The copy is that flop
ANDed with the read and servo gates of the current word, a room flag and
the zone-change flag. The slot part forms both room flags a word ahead
from the queue count and its reservations after the edge, and the split
test that selects between them is registered from the sector fields in the
same way. Assertions check that the copy equals the start in every cycle,
and that the zone-change flag equals a compare of the zone fields with a
registered copy in every cycle after the first.

The frequency-valid flag relies on packets completing one per attempt in
start order. The search part counts the attempts whose packets have not
yet completed, and a change of CTRL.ZONE marks all of them as stale. The
packet of a stale attempt never sets the flag, so the flag is set only by
a good packet of an attempt started after the last change.

The slot part takes a start's settings from the search part when the start
reaches its slot. Starts are at least eight words apart and the delay line
holds at most 12 words, so at most two starts wait in the line. The search
part keeps the newer one in its attempt register and the older one in a
second register, and the slot part takes the older first. A resume is
passed in the word tag, because the spacing can hold it after the servo
gate has fallen.

The search part has a window's result in cycle ``c_{w_e} + 9``, and the
slot part applies it in slot ``w_e + 12``, which holds word ``w_e + 12 - D_u``.
A servo-gate rise can therefore reach the slots before a timeout although
the search part sees it after the result, or the reverse. The search part
counts the words from the last window of a search to its load slot, and a
wedge that starts within that count suspends the attempt on both sides and
drops the timeout. The slot part matches a find or a timeout against the
search epoch in the word tag, which changes at the resume word, so a result
of the first search never acts on the resumed one.

A wedge that rises after the load word of the last window but before that
window's result is a late wedge. It suspends the attempt only if the search
finds, and otherwise the timeout has already ended the attempt in the slot
part. The search part takes it as a wedge and resumes on the specified word,
but that resume holds no start until a find of the suspended search
confirms it. A timeout of that search voids the windows of the resumed
search, which then give no tone update and no find, and restores the start
spacing, so the wedge leaves no resume, no spacing restart and no event. A
start that comes after such a resume and before the result also voids the
resumed search. The suspended search is then two searches old, so its
windows give no find and its last window ends the attempt by its timeout in
both parts. Windows older than the previous search use the hit threshold
and tone target of the previous search, which belong to the same attempt.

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

A start or resume raises ``entry_o`` of the slot part in the cycle of its
slot. The loop filter then registers a zero integrator term in that cycle
and the six after it, which are the e8 cycles of the seven words before the
entry slot, so ``F`` holds from the entry until the attempt's own words are
active. The gate sits at the e8 flops and adds nothing to the step path to
the NCO.

The required phase uses the live taps, the equalizer's ``tap_o`` that
STATUS/EQ_TAPi reads back, because with adaptation on they differ from the
written EQ_TAPi values. The target angle and the tap angle go through the
correlator's CORDIC as two extra vectors, once per attempt, in cycles that
carry no window vector. Their angles can return after the next start of a
restart, so the fit keeps the required phase of each attempt in one of two
banks, taken in turn at the starts and filled in turn by the returning
pairs of angles.

The vector of a window that ends in word *E* enters the CORDIC in cycle
``c_E + 3`` and its result is ready in ``c_E + 9``. The fit drives the load
three cycles later, in the cycle of slot *E* + 12. It takes the base step
``B`` of the previous slot for the load step and the held test, which keeps
the start decision of the current slot off that path. ``B`` changes only at
a start or a load, and a load comes at least four slots after the start of
its search, so the value is the same. The load step is registered from
``B`` and ``F`` as they stand for the step of slot ``s_L - 2``, a cycle
before the phase product needs it. ``F`` holds from the start or resume of
the search to its load because of the entry hold of the loop filter, so
that value is also the one of slot ``s_L``.

The next search can be entered while windows of the previous one are still
in the CORDIC, because a read gate that falls and rises again within a few
words leaves the last window's result up to seven cycles after the entry.
Such a result is judged against the run, window count, threshold and tone
target of its own search, and the fit keeps the previous search's window
count, zone step and required-phase bank for eight cycles after the entry.
The search part gives the fit the previous search's window size for the same
eight cycles. The correlator takes the reference phase of a window's load
word in cycle ``c_E + 2`` and carries it with the vector, because an entry
on word *E* + 2 restarts the reference from the next cycle on. Because
entries are eight words apart, only windows of the previous search can
still be in flight at an entry. The first window of the new search
reaches the fit later than that. A find of the previous attempt therefore
still reaches its load slot, where the slot part applies it when the
attempt's end lies in a later slot, as it does with a long delay in use.

The CORDIC has six stages, which end after iterations 2, 5, 8, 11, 14 and
16, and no stage holds more than three dependent adders. The half-turn
negation is one of the three in the first stage, so the vector must reach
the CORDIC without an adder or comparator in front of it. The correlator
saturates the window vector by testing the bits above the 24-bit result,
the fit presents the target and tap vectors from registers, and the servo
unit only shifts its sums.

Preamble fit
------------

The fit keeps the sums of the older windows of a run ready before its last
window arrives, so that the last window adds only its own products. A read
gate that rises up to 8 bits before the preamble starts the first window of
the search 8 samples after the gate, so that window can hold the start of
the preamble, in zone 0 with up to 8 samples of silence and in zone 15 at
its first sample. Its angle then lies 0.01 to 0.05 cycle above the line
through the later windows, while its magnitude stays within about 15 % of
theirs unless four or more of its samples precede the preamble. With ten
windows in zone 0 such a window moves the measured frequency by up to
0.07 %. The fit therefore leaves it out by the magnitude and angle tests of
the specification.

The three sums of the tests are accumulated from window 0 of the search,
with their limits subtracted at the start, and their signs are read in the
cycle after window ``W - 2``. The weights and centre distance of ``W - 1``
windows are then registered before the last window arrives two cycles
later. The sums of the older windows are the same for both fits, because
``d_0 = 0`` and ``psi_0`` stays the origin, so the load keeps slot ``E +
12``, its position in the preamble and the 64-word latency. A unit run
(``make synth SYNTH_TOP=nrc_acq_front SYNTH_F="rtl/common/common.f
rtl/seq/seq.f"``) leaves at least +621 ps of register-to-register setup
slack at the slow corner on every path into the registers of the tests and
the weight selection. The worst register-to-register path of that unit,
+211 ps, lies in the correlator's CORDIC.

The angle test also drops some clean windows that noise lifts above the
line, which costs a little accuracy at low SNR. The results of ``acq_stats
+seed=1 +acq_count=1000 +acq_zone=z`` before and after the two tests, with
the loop gains and zone settings of the starting point, are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 16 24 24

   * - Zone
     - SNR (dB)
     - Failed, before
     - Failed, after
     - Frequency error before (% rms, worst)
     - Frequency error after (% rms, worst)
   * - 0
     - 26
     - 5
     - 3
     - 0.040, 0.160
     - 0.037, 0.130
   * - 7
     - 26
     - 0
     - 0
     - 0.041, 0.171
     - 0.037, 0.132
   * - 15
     - 26
     - 0
     - 0
     - 0.031, 0.119
     - 0.032, 0.119
   * - 0
     - 20
     - 326
     - 337
     - 0.073, 0.254
     - 0.075, 0.254
   * - 7
     - 20
     - 138
     - 146
     - 0.069, 0.224
     - 0.071, 0.241
   * - 15
     - 20
     - 69
     - 71
     - 0.056, 0.187
     - 0.057, 0.219

Every failure left at 26 dB is a load with 0.115 to 0.131 % of frequency
error, beyond the 0.10 % that the largest gain codes pull in. One of them
keeps a tilted window that is stronger than the mean, one keeps a window
just below the angle limit, and one drops a clean window whose later
windows carried the noise. The worst frequency error of a load at 20 dB is
0.254 % (zone 0), and the timing loop must pull in that much for every load
to hold lock there. With ``make accept-uc1`` the failed sectors fall from 8
to 3 (seed 1) and from 6 to 1 (seed 2).

Load refinement
---------------

The refinement runs on the fit's own pipeline. A find whose search has a
REFINE count ``K`` other than zero arms it in the search part and in the
fit. The search part keeps feeding the correlator in FrontRun up to window
``K`` after the finding window, and never past window PRE_TIMEOUT, using the
window number that the window tag carries. Each later window result of the
same search that hits is passed to the fit as a refinement window, and any
other window result disarms the refinement. A resumed search has ``K`` set
to zero, because its load keeps ``B`` and ``F``.

While the refinement is armed, the fit gives the CORDIC the origin
``psi_0`` of the load's fit, so ``delta_i`` is ``d_m`` of the refined fit.
The registers of the older-window sums then hold ``S1`` and ``U = sum(m·d_m)``
with ``m`` counted from window 0 of the run. In the cycle after the find they
are formed from the load's sums as ``U = (W - 2)·S1p - T + (W - 1)·d``, and
each later window adds ``d`` and ``m·d`` in the cycle after its result. The
weight and centre-distance registers take the values for ``V'`` windows and
``n_R - n_c'``, so the last window needs only the load's stage-1 products,
with ``S2' = 2·U - (V' + 2k - 1)·S1'`` folded into the weights. The cycles
of the refinement, relative to ``c_r``, the cycle of the word ``w_r`` that
holds the last sample of window ``W + K - 1``, and to ``c_E``, that of the
word that holds the last sample of the finding window, are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Cycle
     - Operation
     - Multipliers
   * - ``c_E + 10``
     - ``sigma`` and ``mean`` of the load held, ``n_R - n_c`` formed
     - None
   * - ``c_E + 11``
     - Load line ``psi_R - psi_0`` registered
     - Own, 18 by 11 bits
   * - ``c_r + 9``
     - Slope and mean sums of the refined fit
     - The load's five stage-1 products
   * - ``c_r + 10``
     - ``-dpsi`` from ``mean'``, the drift and the load line, clamped.
       ``sigma'`` times the squared zone step in two parts
     - The load's drift and squared-step products
   * - ``c_r + 11``
     - Kick, and ``dF'`` and the test of ``|H - dF'|`` on the load's route
       to its frequency register and held flag
     - Own, 27 by 14 bits, for the kick
   * - ``c_r + 12``
     - Kick in place of the proportional term, for the step of slot ``s_R``.
       ``dF'``, the held flag and ``sat_32(H)`` registered for the slot part
     - None
   * - ``c_r + 13``
     - ``F = dF'`` or ``F = sat_32(H)`` through the integrator load,
       LOAD_REFINED set, LOAD_HELD set when ``H`` is taken back
     - None

The load and its refinement never use the shared stages in the same cycle,
because the first refinement window's result comes at least two cycles
after the find. The load line needs its own multiplier, because the drift
product serves the load's phase in ``c_E + 10``. The kick's multiplier sits
in stage 3, where the shared squared-step products are already registered.

The slot part keeps every word up to slot ``w_e + K·N/8 + 14`` in Load after
a load that sets ``F = dF`` with ``K`` not zero, by a counter loaded at the
load slot with ``K·N/8 + 2`` and a registered exit flag, so the loop state
still comes from a flop. The kick is taken in the cycle of slot ``s_R - 1``
from flops only (the refinement flag and epoch of the outcome, the epoch and
pending flag of the load and the Load state), and the loop filter selects it
for the proportional term. A gate event or a start on the word of slot
``s_R - 1`` drops the kick late, as the integrator load is dropped, by
selecting a step sum formed beside the kicked one with the proportional
term in its place. A gate event on the word of slot ``s_R`` makes the NCO
take the flywheel step, which carries no kick. In slot ``s_R`` the
refinement is dropped by a gate event or start on its own word, and
otherwise loads the new ``F``, which the slot part selects from registers of
the fit one cycle after the kick.

A start that kept the held frequency makes its held decision at the load
only when its search has no refinement windows. With ``K`` not zero the
slot part treats the load as one that rejected the held frequency, so it
sets ``B = S_z`` and ``F = dF`` and the load is refinable. The fit registers
``H`` from ``B`` and ``F`` of the load's stage 1 and keeps it until the next
find, because the load replaces ``B`` and ``F`` before the refinement needs
``H``. The refinement's ``dF'`` then passes the load's tolerance test
against the kept ``H``. After a held start the slot part loads
``sat_32(H)`` when the test passes and ``dF'`` otherwise, and a refinement
that loads ``sat_32(H)`` sets LOAD_HELD. A find of the next search cannot
replace ``H`` before the test, because the refinement windows end before
the attempt's gate event and a find comes at least two words after the
start of its search.

Unit runs at the WC corner give the setup slack of the refinement's paths
listed in the following table. The worst register-to-register path of the
``nrc_acq`` run, +86.9 ps, lies in the correlator's image removal, which the
refinement does not change.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - SYNTH_TOP
     - Endpoints
     - Setup slack (ps)
   * - ``nrc_acq``
     - Weights and centre distance, from registers
     - +294.9, +241.4
   * - ``nrc_acq``
     - Slope sums, older-window sums (moment), ``-dpsi``
     - +390.1, +483.4, +506.2
   * - ``nrc_acq``
     - Kick, CORDIC ``delta_o`` with the held origin
     - +403.4, +911.1
   * - ``nrc_timing_loop``
     - Step register from ``kick_valid_i``, 1.45 ns after the input
     - +10.8
   * - ``nrc_timing_loop``
     - Step register from ``kick_i`` and ``kick_drop_i``
     - +123.9, +485.9
   * - ``nrc_acq_fit``
     - Held flag, kept ``H``, ``sat_32(H)`` of the refinement
     - +773.9, +1,157.3, +2,109.1
   * - ``nrc_acq_slot``
     - ``freq_add_o`` and LOAD_HELD, from registers
     - +1,172.3, +1,988.7

The select ``kick_valid_i`` is decoded from flops of the slot part, so in the
whole design it reaches the loop filter well before the 1.0 ns that the unit
run assumes. The choice between ``dF'`` and ``sat_32(H)`` on ``freq_add_o``
is made from flops as well, and its path from the fit's registers through
the slot part takes 209.9 ps of the 500 ps that the two port budgets leave
in the slot unit run.

Acquisition failures
--------------------

The failed attempts of ``acq_stats +seed=1 +acq_count=256`` at 20 dB in
zone 0 are classified in the following table, before and after the two
tests. An attempt is put down to the first cause that applies, and the last
column counts those whose first window held the start of the preamble.

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Cause
     - Before
     - After
     - First window tilted, before
   * - No load. One window of the first 15 missed PRE_THRESH (0.8 of the
       preamble magnitude) by noise, and no run of ten windows fitted in
       the rest of the preamble, so the search ended after PRE_TIMEOUT
     - 7
     - 7
     - 0
   * - Late load. A missed window restarted the run, and the load landed
       after preamble bit 128, past the start of the mark
     - 4
     - 4
     - 0
   * - Slip after a load that left 0.10 % or more of frequency error, the
       pull-in of the largest gain codes in zone 0
     - 37
     - 36
     - 9
   * - Slip after a load within 0.10 %, with phase noise in Acquire
     - 14
     - 15
     - 1
   * - Bit errors without a slip, from a phase error above 0.08 bit
     - 14
     - 11
     - 3
   * - Mark missed or taken late by bit errors at a phase error below 0.08
       bit
     - 14
     - 12
     - 2
   * - Total
     - 90
     - 85
     - 15

No failure came from the image, from a wrap of the CORDIC angle (the angles
of every fit lay within 0.3 cycle of the first) or from the fit arithmetic,
because a floating-point fit of the same window angles gives every load's
frequency within 0.0024 %. The frequency error of the load is set by the
angle noise of ten 16-sample windows at 20 dB (0.074 % rms), and the missed
windows by PRE_THRESH at 0.8 of the preamble magnitude. With PRE_THRESH at
0.7 of that magnitude (``+thresh_fraction=0.7``) every attempt of the same
run loads before the mark, and 79 of 256 fail, all after their load. A
lower threshold lets more partial first windows into a run, and the
first-window tests leave most of them out of the fit.

At 26 dB a load fails when its frequency error lies in the tail of the
spread. A zone-1 sector written 0.382 % slow, with the gate 2.5 bits ahead of
the preamble and eight windows in the fit, shows the mechanism. Its first
window began 1.8 bits into the preamble, lay 0.002 cycle above the line
through windows 1 to 6 and was 7 % stronger than their mean, so both tests
kept it, as they should. Angle noise alone tilted the fitted slope to -370
against the -533 of the written rate (units of 2^-16 cycle a window), 2.6
times the rms spread of zone-1 loads, and the load left -0.117 % and
-0.098 bit. In Acquire the proportional term held the phase between -0.15
and -0.24 bit, where the mean phase term of a word is only a fifth of its
linear value, so the integrator removed only a third of the error in 256
bits. The tracking set halves the proportional gain, and the remaining
0.075 % pushed the phase past the S-curve at data bit 932.

A gate 4 bits ahead of the preamble in zone 1 starts the first window 0.5
sample after the first preamble bit. That window then holds the build-up of
the tone but no sample from before the preamble. Over 2,000 such sectors
written 0.205 % slow its angle lay on average 0.005 cycle below the line
through the later windows (0.008 cycle rms), and its magnitude 1.6 % above
their mean. Neither test leaves out a window below the line, and they left
out 6 of the 2,000. The kept window biases the load by -0.019 % at a spread
of 0.044 % rms. Leaving it out removes the bias but widens the spread to
0.053 %, and doubles the loads beyond 0.12 % (42 against 19), so the tests
are not the lever. Eight of the 2,000 sectors failed. Seven of them
followed loads of -0.090 to -0.150 % and lost the phase within the first
650 data bits, and one made a single noise error at a phase error of 0.016
bit. The loop therefore pulls in about 0.09 to 0.12 % at 26 dB in
this direction, well short of the 0.165 % of the noise-free design. With
``+acq_bits=768`` the 600 sectors of the same case with the gate 6 bits
ahead fail as before (the same 6 of 600), so a longer Acquire does not help
either. What is left is the spread of the load,
which is largest in the zones whose fit spans the fewest bits (section
`Window counts`_).

Framer
------

The framer reads detector words in bit-index order, the d-th word since
reset carrying bits 8d to 8d + 7. It takes events from the queue head and
compares indices with wrap-around arithmetic. It learns that an end index
lies beyond bit *X* when ``nco_count_i`` has passed ``X + 16`` and no end
event with an index at or below *X* is queued. It hands at most one beat per
cycle to the skid buffer and never waits. It keeps eight attempt records,
one for each attempt that the search part lets be in flight, and an
assertion checks that a start event never finds all of them in use. Its
indices, its stream position and its copy of the NCO count are 24 bits
wide. Every comparison takes the difference of two indices as a signed
24-bit value, which is exact because an attempt spans fewer than 2^23 bits.

The sync search counts a mark only from ``MarkGuard`` (11) bits after the
found index, which the search stage forms as one constant add on the found
index before the compare with the stream position. The load sets the phase
on the first bit of the load word, so that bit can be produced twice, and
for the next ten bits the equalizer taps still hold samples from before the
jump. On the 2T preamble the detected bits of that stretch read 0101 or 1010
and then ones, which a pattern such as 0x5FDB or 0xC6FD matches with two
errors. Without the guard such a match at the found index was accepted and
every data bit came 16 to 37 bits early (``mark_floor``). With the reset
table the mark starts at least 12 bits after the found index with the read
gate 8 bits late (least in zone 1, ``mark_room``). A find that comes later
than the window counts allow, for example when the first windows miss
because a new zone's VGA preset has not yet reached the samples, can leave
the mark inside the guard, and the sector then ends SYNC_MISS
(``vga_agc_off_zone_write 1``, a known issue).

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

The flag flop is cleared by the first ``pclk_i`` edge that samples the
synchronized word-clock reset released while the synchronized flag is set,
so it also serves as the first stage of its synchronizer. The access
sequence drops a waiting request on the edge where it sees the flag, which
is the same edge, and the clear therefore does not wait for the request to
fall. The word-clock side arms only after it has sampled both the request
and the flag low, so a request raised before the reset is never taken. The
resulting ``pclk_i`` edge counts are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Synchronized flag
   * - ``rst_ni`` falls
     - Set after the second or third edge
   * - Word-clock logic leaves reset, flag already seen
     - Clear after the third or fourth edge
   * - ``rst_ni`` pulse shorter than a ``pclk_i`` cycle
     - Clear after the fifth or sixth edge from the fall

While the synchronized APB reset is asserted the flag flop clears as soon as
the word-clock reset is released, because the synchronizer is held at zero
and no access can be waiting.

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
first dropped beat. PACKETS, BAD_PACKETS and the BAD flag follow the beat
as the framer hands it over, so a packet that the skid buffer makes bad
counts in CAUSE_COUNT6 and sets OVERFLOW, but does not count in
BAD_PACKETS or set BAD unless the framer already marked it bad. A packet
bad with cause 1 to 5 that is then cut by an overflow counts in both its
own counter and CAUSE_COUNT6. A flop marks the packet from a drop of a non-last beat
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

Servo estimator
---------------

``nrc_servo`` counts the words of a wedge from the servo-gate rise and keeps
a window plan sorted by START. Windows alternate between two lane sets in
START order, so two windows that share a word always use different
accumulators, and each lane of a word is given to the set whose window holds
its sample. A low gate closes every window, so a window that runs past its
wedge ends without a result.

``nrc_servo_mac`` works in four stages: coefficient selection (mark weights
modulo 16, burst templates modulo P), two products a lane, a three-level
adder tree per lane set, and the window accumulators. A finished window's
sums are copied to registers of their own, so the result path starts from a
flop. ``nrc_servo_out`` passes every result through the CORDIC, marks
included, so that a mark never overtakes a burst that ended before it. An
eight-place pending queue holds the window tags while the CORDIC runs. The
scale by K_PHASE or K_BURST is split in two byte products. The result FIFO
has four places, the output register being the last, and a result that
finds it full is counted in SV_DROPS and flags the next result delivered.

Interpolator table and widths
=============================

The coefficient table is fitted for the channel at the top rate, where the
8-tap interpolator works at 1.03 samples per bit and the signal reaches
about 0.35 of the sample rate. For each phase ``rtl/interp/gen_coef.py``
solves the normal equations of the weighted error over the sample-rate band,
with the unit sum as a constraint. The signal term is weighted by the
di-pulse spectrum at PW50/T 2.0 and the noise term by white noise at 20 dB
plus the ADC quantization, both seen through the infinite MMSE equalizer
toward EPR4, which is periodic in the bit rate. The noise term lets a phase
trade a small in-band error for less noise between the bit-rate and the
sample-rate Nyquist frequencies, which the bit-rate sampling folds into the
band. Each row is then rounded by trying the floor and the ceiling of every
tap and keeping the row that sums to 256 with the least weighted error.
Phases 17 to 31 are phases 15 to 1 reversed, and phase 16 is rounded
symmetrically.

The response of every phase at the preamble tone (a quarter of the bit
rate) is listed in the following table, as the delay error against the
position ``m + phi/32`` and the gain. The delay error averages to zero over
the phases, so the required phase of section Load and a PHASE_ADJ of zero
still hold. In Track at 26 dB (``track_jitter 1``) the mean sampling error
is +0.0032, -0.0027 and -0.0017 bit in zones 0, 7 and 15, against +0.0034,
-0.0029 and -0.0018 bit with the windowed sinc.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Table, largest delay error and gain range
     - Zone 0
     - Zone 7
     - Zone 15
   * - Least-squares fit
     - 0.0028 bit, 0.966 to 0.977
     - 0.0023 bit, 0.957 to 0.962
     - 0.0023 bit, 0.950 to 0.960
   * - Windowed sinc (previous table)
     - 0.0026 bit, 0.994 to 1.013
     - 0.0020 bit, 0.993 to 1.011
     - 0.0046 bit, 0.995 to 1.011

The interpolator output width was chosen with ``dv/scripts/ber_float.py
--widths``, which runs the integer chain of the specification on a recorded
preset-phase run of 2 million bits a zone at 20 dB (``make accept-ber
BER_ARGS=+preset`` of the previous design, seed 1) with the new table and
the taps of ``eq_epr4_d20.txt`` at several widths of ``y``. The error counts
are given in the following table. Every width shares the noise of the
record, so differences of a few errors are real, while the spread of a count
against another noise record is about its square root.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Width of ``y``
     - Zone 0
     - Zone 7
     - Zone 15
   * - S7.4 (12 bits, the previous width)
     - 30,697
     - 2,428
     - 1,216
   * - S7.3 (11 bits)
     - 30,686
     - 2,392
     - 1,210
   * - S7.2 (10 bits)
     - 30,648
     - 2,421
     - 1,200
   * - S7.1 (9 bits)
     - 31,110
     - 2,448
     - 1,189
   * - S7.0 (8 bits)
     - 32,574
     - 2,518
     - 1,415
   * - S5.2 (8 bits, chosen)
     - 30,648
     - 2,421
     - 1,200
   * - S4.2 (7 bits)
     - 30,861
     - 2,427
     - 1,176
   * - S5.1 (7 bits)
     - 31,110
     - 2,448
     - 1,189

With the preset phase at 20 dB (``make accept-ber BER_ARGS=+preset
BER_ZONES="0 7 15"``, 2 million bits a zone, seed 1, designed taps, with
adaptation inactive because a preset-mode attempt never reaches Track) the
block's errors against those of the floating-point receiver are given in the
following table, for the previous and the present table and widths.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Design
     - Zone 0
     - Zone 7
     - Zone 15
   * - Windowed sinc, S7.4
     - 49,389 / 46,041 (1.073)
     - 6,423 / 5,269 (1.219)
     - 1,387 / 1,003 (1.383)
   * - Least-squares fit, S5.2
     - 35,681 / 47,346 (0.754)
     - 4,503 / 5,291 (0.851)
     - 1,201 / 1,003 (1.197)

The reference counts of the two runs differ in zones 0 and 7 because the
taps written back before each sector depend on the adaptation, which moves
the sector timing and with it the noise. The ratios below one in those zones
come from the reference. It interpolates with a 64-tap sinc, which passes the
noise between the bit-rate and the sample-rate Nyquist frequencies into the
bit-rate samples, while the fitted table attenuates that band. In zone 15 the
two frequencies nearly coincide, so the ratio there measures the
interpolator alone. These runs wrote the pad as coded zeros and counted a
false mark only within 40 bits of the true one, so a sector framed further
off stayed in the ratio. The README gives the figures of the present format
and script.

Two fraction bits are the fewest at which zone 0 stops changing (one
fraction bit adds 1.5 % there), and the range of the ADC is the smallest at
which nothing is clipped (S4.2 adds 0.7 % in zone 0). The equalizer
therefore takes 8-bit samples, and each of its 80 products is 8 by 10 bits
instead of 12 by 10. Its rounding shift falls from 9 to 7, so a tap of 32
still has unit gain from ADC LSB to output LSB and the 7-bit output is
unchanged. The LMS unit uses only the signs of ``y`` and keeps its widths.
The unit run of ``nrc_equalizer`` falls from 91,493 to 68,221 cells.

Loop gains
==========

Each zone has its own acquisition and tracking gains, because the
phase-detector gain per word and the loop delay in bits both grow with the
number of bits per word. The tracking sets and the acquisition integral
gains that the reset acquisition sets are scaled from were produced by one
command, which takes about two minutes on three cores, with the detector
gains of the table below:

.. code-block:: text

   python3 dv/scripts/loop_gains.py --rst

The script models the loop of the specification per word, with its nine slots
of delay. It measures the Mueller-Muller detector gain, the noise of the word
sums and the S-curve through the bit-exact interpolator and equalizer, with
the EPR4 and the PR4 taps of ``dv/tests/cases`` at PW50/T 2.0, at 20, 26 and
30 dB. Its other input is the worst frequency error that the load, or its
refinement where one was made, left in 256 ``acq_stats`` attempts at 20 dB,
0.160, 0.143, 0.137 and 0.160 % in zones 0, 7, 11 and 15, interpolated
between them. The sets were designed for the errors before the refinement
(0.204, 0.254, 0.279 and 0.146 %), and no zone's pull-in at 20 dB reaches
either figure, so the design takes the widest pull-in and gives the same
sets with both. ``--loads`` takes these figures from new ``acq_stats
+acq_detail`` logs instead, and ``--gains-out`` writes the gains in the
format of ``+loop_gains``. Since the table below was measured, the script
has taken the interpolator and equalizer rounding from ``eq_taps.py``, and
it now measures other detector gains (zone 0, EPR4, 20 dB: 35.7 against
22.3), so it gives other sets today.

The acquisition set of the reset values is scaled from two gains of the
script. Its proportional gain is 1.5 times the tracking proportional gain in
zones 0 to 4 and 1.25 times in zones 5 to 15, and its integral gain is 2
and 1.5 times the designed acquisition integral gain, each rounded to the
nearest mantissa and exponent. The script applies the same rule
(``acquisition_codes``). The earlier reset sets, kept as
``gains_acq_trk_kp.txt``, used the tracking proportional gain and the
designed integral gain unscaled. The full proportional gain of the designed
acquisition set is not used, because it passes the detector noise of every
word into the step. In ``uc1_random`` seed 10, sector 166 (zone 0) the refined load
left +0.002 % and -0.015 bit, and the phase then wandered to +0.09 and
-0.12 bit in Acquire with the step moving by up to 0.5 % from one word to
the next, which gave four bit errors. The integral gain carries most of the
pull-in at 20 dB and is kept. The sets compared over ``uc1_random`` seeds 1
to 32 (1,000 sectors each, 26 dB) and ``acq_stats`` seed 1 (1,000 attempts
at 20 dB in zones 0, 7 and 15) are listed in the following table. Every
failure of the noise column is a two-bit error at a phase error below
0.03 bit, and in seeds 23 and 32 the floating-point receiver makes the same
errors (``+float_check``). The files named in the table are in
``dv/tests/cases`` for ``+loop_gains``. These runs were made before negative
exponents of a ``+loop_gains`` file were kept inside their fields, so the
EP of -1 in zones 0 to 3 of ``gains_wide_acq.txt`` also set KI to 255 and EI
to -1 (510 in place of 560 to 804), and its row does not describe that
file's sets in those zones.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 24

   * - Acquisition and tracking sets
     - Phase excursions
     - Slips
     - Noise errors
     - Failed at 20 dB (zones 0, 7, 15)
   * - Designed acquisition set, reset tracking set
       (``gains_wide_acq.txt``)
     - 2
     - 0
     - 2
     - 112, 39, 23
   * - Tracking set in both (``gains_acq_trk.txt``)
     - 0
     - 0
     - 2
     - 121, 50, 41
   * - Tracking proportional and acquisition integral gain, the reset
       values (``gains_acq_trk_kp.txt``)
     - 0
     - 0
     - 2
     - 119, 40, 30
   * - Sets the script gives today (``gains_script_acq_kp.txt``)
     - 0
     - 1
     - 3
     - 108, 37, 26
   * - Sets the script gives today, with the rule (``--gains-out``)
     - 0
     - 0
     - 3
     - 117, 38, 32

Pull-in after a held load
-------------------------

The pull-in of the acquisition set is measured by ``pull_in``. Each
counted sector starts held in a zone with REFINE 0 and FREQ_TOL 0xFFFF, so
its load keeps the held frequency, and the sector is written so that this
frequency is a set error above or below its own (alternately, at 26 dB,
2,048 data bits, the gate within 8 bits of the preamble start). A sector is
read when every data bit equals the written bit, and the beats equal the
model's. The pull-in limit of a zone is the largest error below the
smallest error at which a sector was lost, on a grid of 0.04 to 0.30 % in
steps of 0.02 %, with 32 sectors at each error. The figures below were
measured with seed 1 by the following commands after ``make tb_top``, one
for each gains file:

.. code-block:: text

   build/sim/tb_top/Vtb_top +test=pull_in +seed=1 +loop_gains=gains_acq_raised.txt \
       +pull_zones=0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15 \
       +pull_errors=0.04,0.06,0.08,0.10,0.12,0.14,0.16,0.18,0.20,0.22,0.24,0.26,0.28,0.30 \
       +pull_count=32 +max_cycles=200000000

The acquisition phase margin is the smallest over the four detector gains
of the table in section `Design rules`_ (both targets at 20 and 30 dB), as
given by ``loop_gains.py --check FILE --kd-table doc/design.rst``. It stays
above the 20 degrees of the rule in every zone, least in zone 15. With the
detector gains that the script measures today (``--check`` without
``--kd-table``) the smallest acquisition margins are 22.3 degrees (zone 15)
to 32.5 degrees (zone 0) for the reset sets and 31.9 to 48.1 degrees for the
earlier ones, and the script's own pull-in at 26 dB, 0.145 to 0.170 % for
the reset sets and 0.120 to 0.145 % for the earlier ones, lies at or above
what the testbench measures in every zone. The tracking margins are those
of the table in section `Design rules`_. The pull-in limits and the sectors read of 32 at 0.18 % of the earlier sets
(``gains_acq_trk_kp.txt``) and of the reset sets (``gains_acq_raised.txt``)
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 12 12 12 14 14

   * - Zone
     - ZONE_ACQz (reset)
     - Margin, earlier (deg)
     - Margin, reset (deg)
     - Pull-in, earlier (%)
     - Pull-in, reset (%)
     - Read at 0.18 %, earlier
     - Read at 0.18 %, reset
   * - 0
     - ``0x1D8C1FAA``
     - 45.8
     - 32.9
     - 0.08
     - 0.08
     - 4
     - 21
   * - 1
     - ``0x1DC61F93``
     - 41.7
     - 30.1
     - 0.10
     - 0.10
     - 2
     - 24
   * - 2
     - ``0x1DC91F84``
     - 40.3
     - 26.1
     - 0.10
     - 0.12
     - 4
     - 31
   * - 3
     - ``0x1DC000E0``
     - 38.8
     - 24.5
     - 0.10
     - 0.14
     - 6
     - 25
   * - 4
     - ``0x1DBA00BF``
     - 37.1
     - 22.7
     - 0.12
     - 0.14
     - 4
     - 25
   * - 5
     - ``0x1EF600BC``
     - 35.7
     - 25.5
     - 0.10
     - 0.12
     - 15
     - 25
   * - 6
     - ``0x1EEA009E``
     - 35.3
     - 25.5
     - 0.12
     - 0.16
     - 7
     - 25
   * - 7
     - ``0x1ED2008E``
     - 34.4
     - 24.4
     - 0.12
     - 0.14
     - 11
     - 28
   * - 8
     - ``0x1ED201FD``
     - 33.7
     - 24.1
     - 0.10
     - 0.14
     - 10
     - 28
   * - 9
     - ``0x1E9801F6``
     - 33.0
     - 21.7
     - 0.12
     - 0.12
     - 4
     - 22
   * - 10
     - ``0x1EA701C8``
     - 32.9
     - 22.9
     - 0.12
     - 0.12
     - 9
     - 26
   * - 11
     - ``0x1E9701B3``
     - 32.7
     - 22.7
     - 0.12
     - 0.12
     - 3
     - 23
   * - 12
     - ``0x1FF501AF``
     - 33.3
     - 22.4
     - 0.12
     - 0.12
     - 3
     - 24
   * - 13
     - ``0x1FF30191``
     - 33.2
     - 23.5
     - 0.12
     - 0.14
     - 0
     - 13
   * - 14
     - ``0x1FCF0195``
     - 32.8
     - 21.9
     - 0.12
     - 0.12
     - 3
     - 17
   * - 15
     - ``0x1FE602F4``
     - 30.6
     - 20.5
     - 0.10
     - 0.14
     - 0
     - 8

The raised sets widen the limit by up to 0.04 % (zones 3, 6, 8 and 15) and
leave it unchanged in zones 0, 1, 9 to 12 and 14. The limits of the reset
sets are 0.08 to 0.16 %, and only zones 5 and 6 read every sector at
0.16 %, so a start 0.10 to 0.16 % off the sector's own frequency can still
be lost in every other zone. In zone 0 the one loss below 0.16 % is a
two-bit error at 0.10 % at a phase excursion of 0.13 bit with no slip, and
0.12 and 0.14 % read all 32 sectors. Of the 2,876 sectors lost with the
reset sets over the whole grid, 2,815 slip, between data bits 110 and 1,619
(median 246), because the phase passes the peak of the S-curve before the
loop has removed the error, and 61 have bit errors at a phase excursion.

Design rules
------------

The detector gain depends more on the SNR than on the target. Slicer errors
at 20 dB lower it to between a sixth (EPR4 in zone 0) and a half of its 30 dB
value, while the two targets differ by less than a fifth at 30 dB. Both gain
sets are therefore designed for a damping of 1.0 at the weaker of the two
detectors at 20 dB, and their phase margins are checked at all four detector
gains (both targets at 20 and 30 dB). The damping rises with the square root
of the detector gain at higher SNR. The measured detector gains are listed in
the following table, in phase-term units per bit per bit of phase. They were
measured before the interpolator and equalizer rounding that ``loop_gains.py``
now takes from ``eq_taps.py``. The script as it stands measures other values
(zone 0, EPR4, 20 dB: 35.7 against the 22.3 below), and the table and the
reset gains derived from it have not been regenerated.

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - Zone
     - EPR4 20 dB
     - PR4 20 dB
     - EPR4 26 dB
     - PR4 26 dB
     - EPR4 30 dB
     - PR4 30 dB
   * - 0
     - 22.3
     - 46.4
     - 134.1
     - 116.1
     - 143.6
     - 124.6
   * - 1
     - 35.2
     - 45.6
     - 120.5
     - 105.1
     - 128.6
     - 109.6
   * - 2
     - 37.3
     - 39.3
     - 122.0
     - 103.6
     - 128.6
     - 109.2
   * - 3
     - 42.2
     - 56.1
     - 123.8
     - 106.3
     - 127.6
     - 109.3
   * - 4
     - 47.9
     - 49.0
     - 119.2
     - 101.5
     - 126.6
     - 104.6
   * - 5
     - 46.9
     - 53.0
     - 123.0
     - 102.3
     - 122.7
     - 105.2
   * - 6
     - 54.9
     - 57.8
     - 118.8
     - 98.4
     - 121.4
     - 102.8
   * - 7
     - 60.2
     - 53.5
     - 121.4
     - 98.9
     - 122.0
     - 103.1
   * - 8
     - 59.8
     - 61.4
     - 114.2
     - 98.2
     - 116.0
     - 99.4
   * - 9
     - 57.6
     - 61.0
     - 115.3
     - 100.4
     - 123.1
     - 96.9
   * - 10
     - 60.0
     - 59.5
     - 117.5
     - 96.8
     - 119.0
     - 97.1
   * - 11
     - 59.2
     - 65.5
     - 116.4
     - 94.7
     - 118.9
     - 97.8
   * - 12
     - 67.1
     - 65.2
     - 114.1
     - 93.0
     - 117.4
     - 91.9
   * - 13
     - 66.9
     - 59.0
     - 113.8
     - 92.0
     - 116.3
     - 93.7
   * - 14
     - 62.0
     - 63.1
     - 113.4
     - 91.9
     - 113.8
     - 91.6
   * - 15
     - 65.2
     - 64.9
     - 111.1
     - 87.0
     - 116.2
     - 94.3

The acquisition set is the narrowest loop with a phase margin of at least
20 degrees at every detector gain that pulls in the worst load error at
20 dB. The pull-in is the largest frequency error left by the load, with the
phase error that its extrapolation over 60 bits adds, from which the loop
returns without a slip, simulated with the measured S-curves of both targets.
No zone reaches the worst load error, so in every zone the set with the
widest pull-in within the margin is taken (section `Limits at 20 dB`_).

The tracking set takes over after ``ACQ_BITS`` = 256 bits. It is the widest
loop below the acquisition set, with the same damping, whose margin reaches
35 degrees at every detector gain and whose linear jitter at 26 dB is at
most 0.015 bit rms with either target. The jitter bound is that of the
previous zone-0 tracking gains (KP 255, KI 255, both exponents 0), which made
no bit error in use case one. The widest zone-0 set within the margin alone
(0.021 bit) made a four-bit error at 26 dB in ``uc1_random 3``, so the bound
narrows the tracking sets of zones 0 to 4, 6 and 8. Tracking sets two to
eight times narrower than the acquisition sets, with ``ACQ_BITS`` written as
1024 by the testbench, lowered the 26 dB jitter of ``track_jitter`` but raised
its 20 dB jitter in zones 7 and 15 from 2.9 and 5.2 % to 4.6 and 9.8 % of a
bit, because the slower loop lets the phase wander, so ``ACQ_BITS`` keeps its
reset value of 256.

Register words, noise bandwidth (one-sided, as a fraction of the bit rate)
and damping at the weaker detector at 20 dB, the smallest phase margin over
the four detector gains and the pull-in at 20 and 26 dB are listed in the
following table. Exponent fields are in two's complement, so EP 0x1F is -1.

.. list-table::
   :header-rows: 1
   :widths: 6 12 12 9 8 8 9 8 8 8 8

   * - Zone
     - ZONE_ACQ
     - ZONE_TRK
     - Acq. bandwidth
     - Acq. damping
     - Acq. margin (deg)
     - Trk. bandwidth
     - Trk. damping
     - Trk. margin (deg)
     - Pull-in 20 dB (%)
     - Pull-in 26 dB (%)
   * - 0
     - ``0x1E8C1FE3``
     - ``0x008C00E3``
     - 0.00182
     - 1.00
     - 22.6
     - 0.00083
     - 1.00
     - 55.2
     - 0.035
     - 0.155
   * - 1
     - ``0x1EC61FC4``
     - ``0x00C600C4``
     - 0.00317
     - 1.00
     - 25.6
     - 0.00135
     - 1.00
     - 55.8
     - 0.050
     - 0.165
   * - 2
     - ``0x1EC91FB0``
     - ``0x00C900B0``
     - 0.00354
     - 1.00
     - 21.3
     - 0.00147
     - 1.00
     - 53.6
     - 0.055
     - 0.165
   * - 3
     - ``0x1EC01F95``
     - ``0x00C00095``
     - 0.00398
     - 1.00
     - 21.5
     - 0.00161
     - 1.00
     - 53.4
     - 0.060
     - 0.160
   * - 4
     - ``0x1EBA00FF``
     - ``0x00BA01FF``
     - 0.00455
     - 1.00
     - 21.4
     - 0.00177
     - 1.00
     - 53.0
     - 0.060
     - 0.160
   * - 5
     - ``0x1EA400E1``
     - ``0x1F920096``
     - 0.00433
     - 1.00
     - 22.0
     - 0.00244
     - 1.00
     - 42.8
     - 0.085
     - 0.155
   * - 6
     - ``0x1E9C00BD``
     - ``0x1F8A01FC``
     - 0.00503
     - 1.00
     - 23.7
     - 0.00274
     - 1.00
     - 43.7
     - 0.085
     - 0.155
   * - 7
     - ``0x1E8C00AA``
     - ``0x00FA01E3``
     - 0.00481
     - 1.00
     - 22.0
     - 0.00263
     - 1.00
     - 42.5
     - 0.085
     - 0.155
   * - 8
     - ``0x1E8C0097``
     - ``0x00FB01CA``
     - 0.00565
     - 1.00
     - 23.3
     - 0.00299
     - 1.00
     - 43.1
     - 0.090
     - 0.155
   * - 9
     - ``0x1FCB01F6``
     - ``0x1F8201C5``
     - 0.00443
     - 1.00
     - 25.4
     - 0.00314
     - 1.00
     - 37.0
     - 0.085
     - 0.140
   * - 10
     - ``0x1FDE01EF``
     - ``0x00C701A0``
     - 0.00523
     - 1.00
     - 21.6
     - 0.00277
     - 1.00
     - 41.9
     - 0.085
     - 0.145
   * - 11
     - ``0x1FC901D7``
     - ``0x00B2018F``
     - 0.00507
     - 1.00
     - 21.3
     - 0.00266
     - 1.00
     - 42.0
     - 0.090
     - 0.140
   * - 12
     - ``0x1FA301AF``
     - ``0x00D1018C``
     - 0.00487
     - 1.00
     - 26.8
     - 0.00337
     - 1.00
     - 37.9
     - 0.080
     - 0.140
   * - 13
     - ``0x1FA201AE``
     - ``0x009002E8``
     - 0.00470
     - 1.00
     - 22.4
     - 0.00247
     - 1.00
     - 42.6
     - 0.080
     - 0.135
   * - 14
     - ``0x1F8A0195``
     - ``0x00B202EF``
     - 0.00451
     - 1.00
     - 26.2
     - 0.00314
     - 1.00
     - 37.4
     - 0.080
     - 0.135
   * - 15
     - ``0x1F990192``
     - ``0x008902C3``
     - 0.00548
     - 1.00
     - 20.1
     - 0.00277
     - 1.00
     - 40.8
     - 0.080
     - 0.135

Limits at 20 dB
---------------

The Mueller-Muller S-curve of either target peaks about 0.1 bit from the
sampling point and falls to zero near 0.3 bit, because beyond that the
slicer decisions are wrong. A frequency error ``e`` left by the load moves
the phase by ``9·n·e`` bits before the loop answers, with ``n`` bits per
word, and the extrapolation of the fit adds about ``60·e``. For the worst
20 dB loads (0.15 to 0.28 %) this alone reaches 0.15 to 0.3 bit, so no gain
pulls them in. At 20 dB the weak detector of zone 0 (EPR4 gain 22 against
134 at 26 dB) and its noise limit the pull-in further, to 0.035 % with both
gain sets, while the rms frequency error of the zone-0 loads at 20 dB is
0.076 %.

The failing cases of the closed-loop tests at 20 dB have these causes:

* ``track_jitter 1``, zone 0: the sector at -0.365 % loads -0.029 % and
  -0.031 bit and finds its mark, but slips at data bit 1253 in Track, where
  the weak and noisy zone-0 detector lets the phase wander to half a bit, and
  ends READ_EARLY. The sector at -0.068 % (load -0.118 %, -0.086 bit) is
  delivered with 68 bit errors at a small phase error. The rms jitter is
  0.441 bit. In zones 7 and 15 no bit slips, and the rms jitter is 2.5 and
  2.7 % of a bit.
* ``ber_point 2`` (zone 0, no frequency offset, adaptation on): no sector is
  lost, but three of the eight carry 1,549 to 1,829 bit errors each against
  50 to 110 in the others, and the Track jitter is 0.171 bit rms, so the
  phase walks through the bit cells in those three. The ratio to the
  floating-point receiver is 6.4.
* ``regs_irq 2``: its first sector runs in zone 0 at 30 dB with the PR4 taps
  and the testbench's own zone table (WIN_COUNT 6, DELAY 1, KP and KI 255
  with exponent 0), not the reset values. The gate rose 5.6 bits ahead of
  the preamble, and the six-window fit left +0.216 % and 0.106 bit, twice
  the 0.10 % pull-in of those gains with the PR4 detector, so the phase
  slips at data bit 279. With the reset gains and windows of zone 0 the same
  seed loads +0.111 % and 0.059 bit, stays within 0.115 bit and delivers the
  sector without error. The PR4 detector is 13 % weaker than the EPR4 one at
  30 dB, which the margins cover.

Limits at 26 dB
---------------

The use-case-one acceptance was run in its three modes with the reset table
and the 2T pad at 26 dB: ``make accept-uc1 UC1_MODES="run8 preset8"
UC1_SEEDS="1 2 ... 48"`` (96,000 sectors, each zone read eight sectors in a
row with an offset of its own each, with CTRL.PRESET_ON_READ clear and set)
and ``UC1_MODES=spindle`` with seeds 1 to 32 (32,000 sectors). No sector
slips and no mark is accepted at a wrong index. Nine sectors carry two to
four wrong data bits with the mark found, and they are listed in the
following table. The floating-point receiver of use case two, run on the
same samples (``uc1_random +keep_going +float_check``), makes the same
errors at the same bits in five of them. These are the channel's errors at
26 dB (over 30 million zone-0 bits of ``ber_point +zone=0 +snr=26`` the
block made 24 bit errors and the floating-point receiver 60 to 78). The
other four are timing errors in Acquire, at 0.06 to 0.14 bit of phase
error after loads of 0.004 to 0.040 % and 0.013 to 0.030 bit, where the
detector noise passed by the acquisition set's proportional term moves the
phase. With the earlier acquisition sets (``+loop_gains=gains_acq_trk_kp.txt``)
seeds 3 to 50 of the run8 mode failed three sectors, one of them a timing
error (seed 23, sector 58, the same error), and the reset sets failed four
over seeds 3 to 48, three of them timing errors. The difference is within
the spread of such small counts, and the reset sets keep the wider pull-in
of section `Pull-in after a held load`_.

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 12 30 24

   * - Mode, seed, sector
     - Zone
     - Offset
     - Gate (bits)
     - Errors
     - Floating-point receiver
   * - run8 13, 37
     - 4
     - +0.014 %
     - +7.19
     - 4, from data bit 164, phase 0.064 bit
     - same 4 bits
   * - run8 23, 58
     - 15
     - -0.371 %
     - -4.41
     - 2, from data bit 48, phase -0.143 bit
     - none
   * - run8 31, 902
     - 1
     - -0.338 %
     - +7.03
     - 4, from data bit 169, phase 0.068 bit
     - none
   * - run8 33 and preset8 33, 253
     - 2
     - +0.377 %
     - -2.70
     - 2, from data bit 153, phase 0.058 bit
     - none
   * - preset8 15, 708
     - 1
     - -0.056 %
     - +4.53
     - 4, from data bit 1100, phase 0.035 bit
     - same 4 bits
   * - preset8 22, 449
     - 1
     - +0.196 %
     - -5.44
     - 4, from data bit 3505, phase 0.004 bit
     - same 4 bits
   * - spindle 23, 579
     - 0
     - -0.128 %
     - +1.84
     - 2, from data bit 158, phase 0.002 bit
     - same 2 bits
   * - spindle 32, 194
     - 0
     - +0.025 %
     - -7.67
     - 2, from data bit 2255, phase 0.022 bit
     - same 2 bits

A held start in a zone with refinement windows takes the held frequency
back only when the refined measurement of its own sector agrees with it
within FREQ_TOL (512 at reset, 0.006 % of the step in zone 0 and 0.011 %
in zone 15). The frequency that Acquire starts from is then the refined
measurement or a held value within that distance of it, so a held start is
never worse than a measured one by more than FREQ_TOL. The refined
measurement alone has 0.024 % rms error over all zones at 26 dB, with 3 of
12,000 preset-mode loads beyond 0.10 % and the worst at 0.125 % (zone 10).
About half of that tail comes from a first window that opens one to four
samples before the first transition of the preamble, whose angle lies
1/128 to 1/32 cycle above the line while its magnitude stays near the mean,
so neither fit test leaves it out. The rest is noise on the
window angles. A half weight for a kept first window in the refinement was
tried and lowered the refined errors beyond 0.08 % only from 37 to 28 of
12,000 in zones 2, 12 and 13, so it was not adopted.

Without the load refinement, 7 of the 16,000 sectors of seeds 1 to 16
failed. Their loads lay in the tail of the frequency spread (0.12 to 0.19 %
with 0.08 to 0.11 bit), the phase passed the peak of the Mueller-Muller
S-curve during the nine-slot loop delay, and at 26 dB the S-curve has little
slope beyond about 0.2 bit, so neither gain set returned it. The refinement
lowers the rms frequency error of 1,000 zone-0 loads at 26 dB from 0.035 to
0.022 % and the worst from 0.136 to 0.075 %, and the phase error at the
refinement slot from 0.037 to 0.024 bit rms (``acq_stats``, ``ACQ_REFINED``
line). The phase excursions in Acquire that remained after it came from the
proportional term of the acquisition set (section `Loop gains`_).

A pad of coded zeros after the 1⊕D² precoder is silence to the EPR4 target,
so an error that flips both interleaves from the last data bits onward
changes the target output only over the boundary. It is a short error event
of reduced distance at the end of the data, which the 2T pad of the
specification removes. With the noise raised to 18 dB over the last 64 data
bits (``uc1_random +seed=3 +sectors=1000 +keep_going +tail_snr=18``), a pad
of coded zeros (``+zero_pad``) gave 115 errors in the last two data bits of
2,000 against 1,293 of 62,000 in the 62 bits before, and the 2T pad 37 of
2,000 against 1,158 of 62,000 (both measured before the load refinement).

Measured results
----------------

The tests below were run before the load refinement, with
``+loop_gains`` naming a file that ``loop_gains.py --gains-out`` wrote,
which held the reset gains, windows and delays of every zone of that time,
and with the testbench's ACQ_BITS of 256. Their
results are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Result
   * - ``track_jitter 1``
     - 26 dB: 1.61, 1.81 and 1.58 % of a bit rms (zones 0, 7, 15). 20 dB:
       zone 0 slips, 2.88 % (zone 7), 5.17 % (zone 15, no slip)
   * - ``ber_point 2 +ber_bits=32768``
     - 10.7 times the floating-point receiver's BER (zone 0), against 1.3
   * - ``uc1_random 1`` to ``4``
     - pass, 32 sectors each
   * - ``acq_stats 1``
     - pass
   * - ``loop_response 1``, ``loop_saturation 1``
     - pass
   * - ``two_sectors_offset 1``, ``zone_extremes 1``, ``split_sector 1``
     - pass
   * - ``regs_irq 2 +verilator+rand+reset+2``
     - every event passes. The register check after the final reset fails,
       because the reference model still holds the previous reset gains
   * - ``uc1_random +sectors=1000 +keep_going``, seeds 1 and 2
     - 4 and 2 of 1,000 sectors fail, against 8 and 6 with the previous
       gains
   * - ``ber_point +ber_bits=2000000`` (seed 1), zones 0, 7, 15
     - 10.8, 36.4 and 112 times the floating-point receiver's BER, with 54,
       16 and 2 of 489 sectors lost and a Track jitter of 0.231, 0.132 and
       0.104 bit rms. The previous gains gave 11.0, 61.6 and 211 with 53, 15
       and 2 sectors lost and 0.227, 0.183 and 0.152 bit

Over 256 attempts with ``acq_stats +acq_count=256``, zone 0 failed 1 attempt
at 26 dB and 72 at 20 dB, against 1 and 78 with the previous gains, and zone
15 failed 0 and 13, against 0 and 15. The zone-0 failure at 26 dB follows a
gate 4.1 bits ahead of the preamble, whose load left +0.160 % and 0.100 bit,
just beyond the 0.155 % pull-in. Every failed sector of the two long
``uc1_random`` runs follows a load of 0.117 to 0.164 %, and five of the six
had a gate that rose ahead of the preamble.

Window counts
-------------

The preamble load leaves a frequency error that is largest in zone 0, where
six windows of 16 samples span only 48 bits. The reset values therefore fit
over more windows in the low zones (WIN_COUNT 10 in zone 0, 8 in zones 1
to 4 and 7 in zones 5 to 9), as many as keep the load ahead of preamble bit
120 with the gate 8 bits into the preamble at the reset delays. The load
errors and acquisition failures measured with the previous gains at 256
attempts a point are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 16 16 16

   * - Zone
     - SNR (dB)
     - WIN_COUNT
     - Phase error (bit rms)
     - Frequency error (% rms)
     - Failed attempts
   * - 0
     - 26
     - 6
     - 0.057
     - 0.090
     - 26 of 256
   * - 0
     - 26
     - 8
     - 0.041
     - 0.056
     - 10 of 256
   * - 15
     - 26
     - 6
     - 0.023
     - 0.033
     - 0 of 256
   * - 0
     - 20
     - 8
     - 0.078
     - 0.109
     - 140 of 256
   * - 15
     - 20
     - 6
     - 0.031
     - 0.059
     - 14 of 256

With the previous gains every zone-0 attempt at 26 dB whose load left more
than 0.15 % failed, and none below 0.10 % did. A gate that rises 2 to 6 bits
ahead of the preamble widens the frequency error of a zone-0 load to 0.072 to
0.077 % rms with a bias of about +0.03 %, against 0.034 to 0.050 % for other
placements, and most failed sectors of long ``uc1_random`` runs have such a
gate. A PRE_THRESH of 0.9 of the full-window magnitude in place of 0.8 does
not remove it.

With eight windows, zones 1 and 2 fit over 68 and 72 bits, the shortest
spans of the table. Over 5,000 random sectors of ``uc1_random`` at 26 dB the
zone-1 loads have the widest spread (0.045 % rms), and zones 2, 6 and 10
follow at 0.041 to 0.042 %, against 0.028 to 0.038 % in the other zones.
Ten and nine windows (85 and 81 bits) narrow the zone-1 and zone-2 spread,
but they keep the load at the same preamble bit only with DELAY 6, which
lengthens the delay from the capture edge to the NCO update (9 + DELAY) from
11 and 13 words to 15 words and the worst-bit latency of zone 1 to 64 words.
The reset table therefore keeps eight windows with DELAY 2 and 4. Single
sectors written 0.205 % slow at 26 dB (``uc1_random +sectors=1 +uc1_zone=z
+uc1_offset=-0.205 +uc1_gate=g``, one seed a sector) give the results in the
following table with both counts. Each zone-1 count with the gate ahead of
the preamble includes one noise error at a small phase error that its seed
makes with either count.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 22 22 11 11

   * - Zone
     - Gate (bits)
     - Sectors
     - Frequency error, 8 windows (% mean, rms)
     - Frequency error, 10 or 9 windows (% mean, rms)
     - Failed, 8 windows
     - Failed, 10 or 9 windows
   * - 1
     - -4
     - 2,000
     - -0.020, 0.044
     - -0.014, 0.032
     - 8
     - 2
   * - 1
     - -6
     - 600
     - 0.003, 0.060
     - 0.000, 0.040
     - 6
     - 1
   * - 1
     - 4
     - 600
     - -0.002, 0.045
     - -0.002, 0.032
     - 1
     - 0
   * - 2
     - -6
     - 600
     - 0.030, 0.067
     - 0.021, 0.054
     - 4
     - 0

Zone 0 is at the latency bound. Zones 6 and 10 could each take one more
window within it (with DELAY 9 and 12), which has not been measured.

Synthesis
=========

The design is synthesized for the ASAP7 library with the OpenROAD flow and
timed at its slow corner (WC) for setup and its fast corner (BC) for hold,
with ``clk_i`` at 2.5 ns. A unit can be synthesized on its own by naming its
top module and file lists, and the reports are written under
``build/synth/reports``:

.. code-block:: text

   make synth
   make synth SYNTH_TOP=nrc_framer SYNTH_F="rtl/common/common.f rtl/seq/seq.f"

A unit run applies the budgets of the top-level ports to the unit's own
ports, so every input arrives 1.0 ns after the clock edge and every output
is required 1.0 ns before the next one. Most unit inputs are flop outputs of
the neighbouring unit, and a path from such an input that fails only in the
unit run is judged in the whole-design run.

Whole design
------------

The whole design synthesizes to 445,863 cells with 37,125 flops and
57,211 um2 of cell area, with both clocks at 2.5 ns. At the WC corner 23
setup endpoints fail, by at most 21.3 ps, and no hold endpoint fails at
either corner. Timing after synthesis uses ideal clocks and no wire load,
and the recovery and removal checks of the reset pins are left to the layout
runs, because the reset nets have no buffer tree yet. The clock-crossing
paths are bounded to one period of the receiving clock by
``set_max_delay -ignore_clock_latency`` and reported apart. The worst path
of each group is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Group
     - Setup slack (ps)
     - Worst path
   * - ``u_acq``
     - -21.3
     - Within the correlator's CORDIC, from the register after iteration 4
       to the one after iteration 7 (2 failing endpoints)
   * - ``u_nco``
     - -19.4
     - Front-end word through the slot part to the NCO's bit count, 54 cells
       deep (21 failing endpoints)
   * - ``clk_i (other units)``
     - +115.7
     - Servo output queue pointer to the result product
   * - ``u_det``
     - +406.2
     - Within an engine's result register
   * - ``u_framer``
     - +472.0
     - Attempt-record read pointer to the loss-of-lock slot
   * - ``u_frontend``
     - +579.3
     - DC estimate update
   * - ``u_interp``
     - +588.2
     - Delay line's estimate delay to the interpolator output
   * - ``u_equalizer``
     - +639.1
     - Pair sums to the equalizer output
   * - ``u_regfile``
     - +1,000.8
     - Bridge address through the next-configuration compare to the
       zone-change flag
   * - ``u_skid``
     - +1,079.2
     - TREADY to the beat queue
   * - pclk_i to clk_i
     - +1,000.8
     - The same path, against the 2,500 ps bound
   * - clk_i to pclk_i
     - +2,211.1
     - Bridge response to PRDATA, against the 2,500 ps bound
   * - Hold, BC corner
     - +30.8
     - Acquisition front outcome register to its output register

The correlator is unchanged since the previous synthesis, in which its
group met by +71.9 ps. On the start path to the NCO, which met by +101.1 ps
there, the held decision at the refinement only adds a term from registers
to the held-load select, which arrives early in the cycle. Both misses come from the technology
mapping of the flattened design (see below), and they are not yet fixed in
the RTL.

The start of an attempt reaches the NCO in its own word, through the delay
line at DELAY 0 and the slot part, and the NCO's load select, lane count and
bit count follow it in the same cycle. Three changes keep that path inside
the cycle. The acquisition front takes every term of the start that is
known a word ahead from one flop, and the zone-field change from a flag
that the register file registers (section `Acquisition`_). The delay line
picks its slot word a cycle ahead (section `Changed paths`_). The NCO keeps
the upper part of its bit count plus one in a register, which the carry
selects and which steps in the word after a carry from a registered copy of
the carry. The slack of a group moves by up to about 300 ps between
synthesis runs of nearly equal RTL, because the technology mapping
restructures the flattened design. Before the last two changes this path
met by +154.2 ps in one run and missed by -146.4 ps in the next, whose RTL
differed only in the loop filter's step sums and the reset gains, each time
at the copy of the upper count, and with the delay line's change alone it
missed by -23.5 ps. The register-file read and write paths meet inside the whole
design with the crossing bounds.

The paths that fail in the unit runs of the acquisition unit, the timing
loop and the register file start or end at unit ports whose budgets do not
apply inside the whole design, where they have the slack above. Of these
only the start path through the slot part to the NCO misses there.

Area
----

The area of each unit, synthesized alone, is given in the following table
with an estimate formed from its datapath (section `Estimate`_). The units
changed by the interpolator widths, the loop gains, the fit, the restart
rules, the start hold, the delay line and the refinement were run on the
landed RTL. The others have not changed since their
runs. The slack is the worst setup slack of the unit run at the WC corner,
including its port budgets.

.. list-table::
   :header-rows: 1
   :widths: 16 8 7 8 8 6 9 38

   * - SYNTH_TOP
     - Cells
     - Flops
     - Area (um2)
     - Estimate
     - Ratio
     - Slack (ps)
     - Main contributors and reason for any excess
   * - ``nrc_frontend``
     - 1,291
     - 160
     - 183
     - 1,490
     - 0.87
     - +614.1
     - DC-free word, word sum tree, capture word
   * - ``nrc_delay_line``
     - 5,633
     - 952
     - 770
     - 972
     - 5.80
     - +189.7
     - 12 words of 53 bits, 12 DC estimates and two registered slot words
       with their selects, which the estimate leaves out. Every history flop
       is reset, so each maps to a flop and an inverter
   * - ``nrc_interp``
     - 24,473
     - 690
     - 2,882
     - 13,596
     - 1.80
     - +265.2
     - 64 products from the 32-phase table and 64 eight-way tap selects.
       Products map to 5 to 7 cells per product bit, not the 1.5 of the rule
   * - ``nrc_compactor``
     - 885
     - 110
     - 115
     - 940
     - 0.94
     - +1,102.5
     - Merge select by the residue count
   * - ``nrc_equalizer``
     - 68,221
     - 2,050
     - 8,224
     - 47,451
     - 1.44
     - +338.5
     - 80 products of 8-bit samples and 10-bit taps, a second slicer in the
       LMS unit (section `Excess`_). The samples were 12 bits (91,493 cells)
       until the BER measurement of section `Interpolator table and widths`_
       showed that 8 are enough
   * - ``nrc_timing_loop``
     - 33,635
     - 1,219
     - 4,009
     - 27,644
     - 1.22
     - −113.5
     - Slicer with its level table, lane terms, loop filter. The failing
       paths start at the unit's ``eq_i`` input (section `Paths left open`_)
   * - ``nrc_nco``
     - 5,787
     - 176
     - 674
     - 3,646
     - 1.59
     - +292.7
     - Positions formed twice, for a running word and a load word, to take
       the load off the phase path
   * - ``nrc_acq``
     - 102,136
     - 7,209
     - 12,888
     - 47,370
     - 2.16
     - −437.4
     - Correlator, cosine-table lookups, fit with its refinement, 16-entry
       event queue that carries 116 bits of attempt settings in every entry
       (section `Excess`_). The estimate is that of the unit before the
       first-window tests, the restart rules and the refinement. The failing
       paths start at the unit's inputs (section `Paths left open`_)
   * - ``nrc_det_engine``
     - 23,178
     - 1,599
     - 2,976
     - 20,355
     - 1.14
     - +460.7
     - Branch and joint sums, add-compare-select of eight states, survivors
   * - ``nrc_det_dispatch``
     - 151
     - 13
     - 16
     - 67
     - 2.25
     - +1,326.6
     - Control decode and reset flops only
   * - ``nrc_det_merge``
     - 24,253
     - 4,125
     - 3,385
     - 23,623
     - 1.03
     - +673.4
     - Six parked results of 664 bits, metric comparators
   * - ``nrc_det_postcoder``
     - 328
     - 67
     - 46
     - 133
     - 2.47
     - +1,277.7
     - Output register with enable and reset
   * - ``nrc_framer``
     - 28,620
     - 3,290
     - 3,732
     - 32,520
     - 0.88
     - +86.9
     - Eight attempt records with 24-bit indices, sync search, packing. The
       framer held 16 records with 32-bit indices (58,649 cells) until the
       specification bounded the attempts in flight to eight and an
       attempt's span to 2^19 words
   * - ``nrc_skid``
     - 3,446
     - 647
     - 487
     - 1,433
     - 2.40
     - +1,103.2
     - Seven beats of 78 bits with write enables and a seven-way read select
   * - ``nrc_servo``
     - 42,183
     - 2,298
     - 5,078
     - 30,822
     - 1.37
     - +363.6
     - Shared MAC (16 products), CORDIC, window plan and result FIFOs
   * - ``nrc_regfile``
     - 32,348
     - 4,955
     - 4,394
     - 11,296
     - 2.86
     - −316.5
     - Zone table of 16 by 169 bits, two servo weight banks, configuration
       and status registers, and the read select, which the estimate leaves
       out. Every flop is reset. The failing paths run from the unit's
       ``reg_addr_i`` input through the read select to its ``reg_rdata_o``
       output, which meet only the two port budgets in series; in the whole
       design both ends are flops of the bridge
   * - ``nrc_apb_bridge``
     - 437
     - 131
     - 75
     - 216
     - 2.02
     - +1,412.2
     - Crossing registers and synchronizers

Estimate
~~~~~~~~

The estimate counts the operators of the elaborated RTL, read with
``read_slang`` and reduced with ``proc``, ``flatten``, ``opt -full``,
``wreduce`` and ``memory``, so the widths are those left after constant and
sign bits are removed. An adder, subtracter or magnitude comparator costs 6
cells per bit, an N by M multiplier N·M·1.5 cells and a flop 1 cell, or 2
with an enable. Selects, table lookups, equality tests and shifts are not
counted. Checked against the detector engine (127 adders with 1,957 bits, 48
comparators of 20 bits, 1,618 flops), the rules give 20,355 cells against
23,178 measured.

The multiplier and flop rules are low for this flow. Mapped alone, a signed
12 by 10 multiplier takes 879 cells, a 9 by 8 multiplier 484 and a 7 by 3
multiplier 102, which is 5 to 7.3 cells per product bit. ASAP7 has no enable
flop, and its reset flop has only an inverted output, so a flop with reset
and enable maps to four cells. The control and storage units therefore come
out at about twice their estimate.

Excess
~~~~~~

The following savings were found and not taken, because they change units
whose figures are otherwise final:

* The LMS unit has its own slicer (``nrc_eq_adapt.sv``) beside that of the
  timing loop, on the same target and the same equalizer word in the same
  cycle. One slicer can feed both, which saves about 15,000 cells.
* Each of the 16 entries of the event queue (``nrc_acq_queue.sv``) holds
  SECTOR_BITS, SPLIT_BITS and the sync settings, 116 bits that only start
  and resume events use. A table of a few entries, one for each attempt in
  the queue, would hold them once and save about 1,800 flops.
* The detector merge parks each finished window in the slot of its engine.
  A window finishes at most every four cycles, so at most three of the six
  slots hold one at a time, and a ring of three slots would save about 2,000
  flops. This follows from the dispatch and merge timing and has not been
  checked in simulation.
* The framer records still keep their own copy of the 78 bits of sync
  settings.

Layout
------

Each unit is laid out alone with the stock OpenROAD flow on ASAP7 at a
2.5 ns clock, with ``syn/config.mk`` and ``syn/constraints.sdc``, the same
port budgets as the unit synthesis runs, minimum and maximum delays on every
port, and recovery and removal timed on the built reset tree. The whole
design is several times the size that this flow routes on one machine, so
the detector is laid out as one engine. ``make pnr`` lays out the units of
``PNR_UNITS`` and ``make pnr-report`` reads them. The figures of each unit
are given in the layout table of the README. The acquisition slot unit has more
ports than a 40 % core has pin places, so it is laid out at 12 %.

The routed units took 20 minutes to two hours each on a shared machine, and
the detailed router needed up to 11 GB for 30,000 to 45,000 cells. The
acquisition front (99,067 cells after global route) needed 18 GB in the
first stage of detailed route, and the acquisition unit and the equalizer
are larger still, so the fit and the loop filter, which the refinement
changed, are also laid out as units of their own (``PNR_UNITS``). The synthesized netlist has not been simulated, and no
run from X in Icarus has been made.

Changed paths
-------------

The clear, the load and the base step of the loop filter are decoded from
the state of the acquisition unit in the same cycle, so they reach the e9
stage late. They used to enter the 32-bit integrator add, whose saturation
then chose the step, and the path from ``freq_add_valid_i`` to the flywheel
step took 1.50 ns after the input. The integrator add and its saturation now
use registers only. The terms added to the base step (the proportional term
and the high part of the new integrator, each also offset by the two clamp
limits) are summed ahead for the running, cleared and loaded cases. After
the late selects only the add with the base step and the sign tests of the
clamp remain, and the path from ``freq_add_valid_i`` takes 1.14 ns and the
one from ``base_step_i`` 0.93 ns. The step, the flywheel step and the
integrator keep their values bit for bit, and the nine-slot loop delay is
unchanged. A load sets the integrator to the load value without adding the
old one, which gives the same result because a load always comes with a
clear (``LoadWithClear_M``).

The NCO load and its phase come from the same decode. The positions of a
load word, from the load phase and the multiples of the registered load
step, are now formed beside those of a running word, so the load only picks
one set of positions and comparisons. The path from ``load_i`` takes
0.63 ns instead of 1.24 ns, and the NCO grows from 3,969 to 5,787 cells.

The zone-field compare of the start hold is made in the register file on
the next configuration and registered as ``cfg.zone_change``, so the start
takes the flag from one flop instead of a compare of about 250 bits. In the
``nrc_acq`` unit run the path from ``cfg_i`` to ``start_o`` takes 0.16 ns
instead of 0.63 ns and the one to ``tag_o`` 0.32 ns instead of 0.72 ns, and
the failing endpoints fall from 484 to 39. The copy of the zone fields is
kept for an assertion alone, so the unit loses 209 flops. In the
``nrc_regfile`` unit run the flag is the worst register endpoint, reached
1.01 ns after the address input (+479.6 ps).

The delay line picks its slot word a cycle ahead. The word at delay d of
the next cycle is the one at d - 1 now, so the words at the delay in use and
at the zone's delay are selected from the line and registered, and only a
delay of zero passes the captured word through. The slot word then reaches
the slot part through two 2-way selects from flops instead of a 13-way
select by the delay register, which took about 0.5 ns of the path from the
delay through the slot part to the NCO's upper-count copy. Assertions check
both registered candidates against the direct select in every cycle, so the
slot word is the same bit for bit, and the line grows by two entries of
registers.

Paths left open
---------------

The 11 failing endpoints of the ``nrc_timing_loop`` unit run go from
``eq_i`` through the slicer decisions to the phase terms of e6 (−46.6 ps).
``eq_i`` is the output register of the equalizer, so the paths fail only
against the input budget of the unit run. In the same way the failing paths
of the ``nrc_acq`` run start at its inputs (24 of the 39 endpoints on the
way from ``slot_tag_i`` to ``base_step_o``, the others from ``xd_word_i``,
``cfg_i``, ``bit_count_i``, ``freq_i`` and ``sb_i``) and those of the
``nrc_regfile`` run go from its address input to its read data output. In
the whole design all three end on flops with positive slack (section
`Whole design`_), and no path needed a change to a timing of the
specification.
