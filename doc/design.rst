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
