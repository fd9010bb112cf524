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

``nrc_acq`` sees the sideband and ``bit_count_i`` of word *w* in cycle
``c_w`` and pushes its events at edge e1. A start is taken only when five
entries of the event queue are free, room for every event an attempt can
push (start, suspend, resume, loss of lock, end). The correlator gives each
window's result six cycles after the cycle of the window's last word, and
the fit drives the load three cycles later, on the ninth word.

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
