..
   =============================================================================
   interface.rst : Nuoro-RDC interface specification
   =============================================================================

##################################
Nuoro-RDC Interface Specification
##################################

.. sectnum::

Design
======

Nuoro-RDC is the timing-recovery and detection engine of a hard-disk read
channel. It takes one word of eight 6-bit ADC samples per cycle of the 400 MHz
word clock, interpolates the bit-rate samples of the current zone at a phase
set by a numerically controlled oscillator (NCO), equalizes them to a
four-coefficient partial-response target and detects them with six
sliding-block Viterbi engines. A framer finds the sync mark and delivers the
data bits of each sector, with their equalized samples, on an AXI4-Stream
port. Servo wedges are demodulated by a maximum-likelihood estimator onto a
second stream. Software controls the block through APB4.

This document states what is seen at the ports and registers, fully enough
that a bit-exact reference model can be written from it. Every arithmetic
step that affects a delivered value is given with its number format and
rounding. The internal pipeline is free except where a latency is stated.

Sections marked *Planned* describe behaviour whose logic is not yet in the
RTL.

Conventions
-----------

The following conventions hold throughout.

* A word is one cycle of ``clk_i``. Word index *w* counts ADC words at the
  port, and word *w* is the word presented on ``adc_data_i`` in the cycle that
  ends with edge *w* of ``clk_i``. That edge is the capture edge of word *w*.
* The datapath behind the delay line (section `Delay line`_) works on the
  word in *slot* *t*, the word that the delay line hands on in the cycle after
  edge *t*. With a delay of zero, slot *t* holds word *t*. Timing statements
  about the interpolator, equalizer and loops count edges from the slot, and
  statements about the front end, the correlator and the servo estimator count
  them from the capture edge.
* The bit index counts bit-rate samples produced by the NCO since the end of
  ``rst_ni``, starting at zero. Every unit downstream of the NCO keeps the same
  count, because no bit is ever dropped or repeated inside the block.
* ``>>>`` is an arithmetic right shift that rounds toward minus infinity.
  ``sat_N(v)`` clamps *v* to the range of an *N*-bit two's-complement number.
  ``round_S(v)`` is ``(v + 2^(S-1)) >>> S``, which rounds halves upward.
* UQm.f is an unsigned fixed-point number with *m* integer and *f* fraction
  bits. Sm.f is the signed two's-complement equivalent.
* A quantity at a negative index (a sample or bit before the first one) is
  zero.

Ports
=====

Port list
---------

The top-level module is ``nrc_top``. Its ports are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Word clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Word-clock domain reset, active low, asynchronous assertion
   * - ``pclk_i``
     - in
     - 1
     - APB clock, asynchronous to ``clk_i``
   * - ``preset_ni``
     - in
     - 1
     - APB domain reset, active low, asynchronous assertion
   * - ``adc_data_i``
     - in
     - 48
     - Eight 6-bit two's-complement samples. Bits [6k+5:6k] hold lane *k*,
       lane 0 is the earliest sample. Valid every cycle
   * - ``read_gate_i``
     - in
     - 1
     - Read gate from the formatter, synchronous to ``clk_i``
   * - ``servo_gate_i``
     - in
     - 1
     - Servo gate from the formatter, synchronous to ``clk_i``
   * - ``vga_code_o``
     - out
     - 8
     - VGA gain code to the AFE, registered
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Data stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Data stream ready
   * - ``m_axis_tdata_o``
     - out
     - 64
     - Eight lanes of one byte. Bit 7 of a byte is the detected data bit,
       bits 6:0 the equalized sample (S6.0). Lane 0 is bits [7:0] and
       carries the earliest bit
   * - ``m_axis_tkeep_o``
     - out
     - 8
     - Live lanes of the beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a packet
   * - ``m_axis_tuser_o``
     - out
     - 5
     - Bit 0 start of packet, bit 1 sector bad, bits 4:2 error cause
   * - ``servo_tvalid_o``
     - out
     - 1
     - Servo result valid
   * - ``servo_tready_i``
     - in
     - 1
     - Servo result ready
   * - ``servo_tdata_o``
     - out
     - 32
     - Servo result (section `Servo stream`_)
   * - ``apb_psel_i`` ... ``apb_pslverr_o``
     - 
     - 
     - APB4 completer: ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``,
       ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``, ``prdata[31:0]``,
       ``pready``, ``pslverr``, on ``pclk_i``
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, on ``pclk_i`` (section `Interrupts`_)

Every output is driven from a flop, except ``apb_pready_o``,
``apb_prdata_o`` and ``apb_pslverr_o``, which are driven from flops of the APB
domain through a multiplexer.

Clocks and resets
-----------------

``clk_i`` runs the whole datapath, the register file and both output streams.
``pclk_i`` runs only the APB side of the register bridge. Each reset is
asserted asynchronously and released through a two-flop synchronizer in its
own domain, so the logic leaves reset on the second rising edge of its clock
after the reset input rises.

When ``rst_ni`` rises before edge *r* of ``clk_i``, the word-clock logic
leaves reset after edge *r* + 1, and word 0 of the word and bit counts is the
word captured at edge *r* + 2. While ``rst_ni`` is asserted, and until its
release has passed the synchronizer, the datapath, the register file and both output streams are in
reset. Both TVALID outputs are low, TREADY inputs are ignored,
``vga_code_o`` holds its reset value (128) and every register holds its reset
value.

The APB side keeps a core-in-reset flag. The flag is captured by a flop that
``rst_ni`` sets asynchronously and that ``pclk_i`` clears, and it is passed
through a two-flop ``pclk_i`` synchronizer that ``rst_ni`` does not reset. The
APB side acts only on the synchronized flag, so PREADY and PSLVERR change only
on ``pclk_i`` edges. The synchronized flag is seen two to three ``pclk_i``
edges after ``rst_ni`` falls and clears within six ``pclk_i`` edges after
the word-clock logic has left reset. The flag stays set until the APB side
has seen it, so a ``rst_ni`` pulse shorter than a ``pclk_i`` cycle still
aborts a waiting access. ``pclk_i`` must not be faster than ``clk_i``.

While the synchronized flag is set, every APB access completes in its access
phase with PSLVERR high, PRDATA zero and no effect. An access that is waiting
for the word-clock side when the flag sets also completes with PSLVERR and no
effect. A write that had already reached the register file is undone by the
reset of the register file itself.

While ``preset_ni`` alone is asserted the datapath keeps running on its
programmed configuration and the register file keeps its contents. An access
in flight when ``preset_ni`` asserts is abandoned. The APB side holds
PREADY low while ``preset_ni`` is asserted. The captured core-in-reset flag
is not changed by it, but ``preset_ni`` clears the synchronized flag, so
with ``rst_ni`` still low it is seen again by the second ``pclk_i`` edge
after the APB side leaves reset, and an access waiting then completes with
PSLVERR and no effect. Whether a write in flight at
that moment took effect is free, and a write is applied wholly or not at all.

An access in the first ``pclk_i`` cycle after either reset ends completes
normally once the core-in-reset flag is clear.

ADC input and gates
-------------------

``adc_data_i``, ``read_gate_i`` and ``servo_gate_i`` are sampled together on
every rising edge of ``clk_i``. The gate values sampled with word *w* form
the word's sideband, and every unit acts on the sideband of the samples it
processes, not on the live port. A bit takes the sideband of the word in
which the NCO produced it.

The read gate rises within 8 bits of the start of the preamble and stays high
until the pad that follows the data has been read (section `Recorded
sector`_). The servo gate is high for the whole servo wedge.

Recorded sector
---------------

A sector is recorded as a preamble, the sync mark of SYNC_CTRL.LENGTH bits,
SECTOR_BITS data bits and 16 pad bits, in that order. Each field is written
as the following table states, where ``b_j`` is the NRZ bit of bit cell *j*
and the write precoder is the inverse of the postcoder that
``CTRL.POSTCODER`` selects (section `Detector`_).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Written as
   * - Preamble
     - The 2T pattern (NRZ 1100 repeated), ``b_j = NOT b_{j-2}``
   * - Sync mark
     - SYNC_PATTERN through the precoder, first bit ``SYNC_PATTERN[L-1]``
       (section `Sync mark`_)
   * - Data
     - Through the precoder, continuing from the mark
   * - Pad
     - The 2T pattern, ``b_j = NOT b_{j-2}``, continuing from the last two
       data bits

The pad must not be written as a pattern that the target maps to silence
(for example coded zeros after a 1⊕D² precoder), because such a pad leaves a
short error event of reduced distance at the end of the data. A split sector
has the same pad after the last data bit of its first part, ahead of the
wedge, for the same reason, and its resync preamble is written as the 2T
pattern (section `Split sectors`_).

VGA code and AFE
----------------

``vga_code_o`` selects the AFE gain. The gain applied to the read signal is
``2^((code - 128) / 32)``. A value that appears on ``vga_code_o`` after edge
*t* applies to the ADC words presented from cycle *t* + 4 onward.

The code is the upper byte of the gain integrator ``A`` of section `Gain
loop`_, registered. With AGC disabled (``CTRL.AGC_EN`` = 0) ``A`` changes only
at a start, so a new zone's VGA field reaches the code at the first start in
that zone.

Data stream
-----------

The data stream follows AXI4-Stream. TVALID, TDATA, TKEEP, TLAST and TUSER
hold their values while TVALID is high and TREADY is low.

A beat has eight lanes of one byte. Lane *i* occupies ``tdata[8i+7:8i]``. Bit
7 is the postcoded data bit and bits 6:0 are the equalized sample of that bit
(section `Equalizer`_). Data bit 0 of a sector (the bit after the sync mark)
is in lane 0 of the packet's first beat, and bit *j* is in lane *j* mod 8 of
beat *j* div 8. Every beat but the last has TKEEP = 0xFF. The last beat has
TLAST high and TKEEP set for its live lanes, which form a prefix (0x00, 0x01,
0x03, ... 0xFF). Lanes outside TKEEP carry zero.

TUSER is defined in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 0
     - SOP
     - First beat of a packet
   * - 1
     - BAD
     - Sector bad. Set on the last beat only
   * - 4:2
     - CAUSE
     - Error cause (table below). Zero unless BAD is set. Last beat only

The error causes are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Meaning
   * - 0
     - NONE
     - Sector complete
   * - 1
     - NO_PREAMBLE
     - Preamble not found in time
   * - 2
     - SYNC_MISS
     - No mark within tolerance inside the sync window
   * - 3
     - READ_EARLY
     - Read gate fell before the data and 16 pad bits
   * - 4
     - SERVO_EARLY
     - Servo gate rose inside the sector where no split was programmed
   * - 5
     - LOSS_OF_LOCK
     - Slicer error over threshold; the sector still completes
   * - 6
     - OVERFLOW
     - A beat was dropped at the full skid buffer
   * - 7
     - (reserved)
     - Never sent

Every acquisition attempt produces exactly one packet, in attempt order.
A packet is one or more beats, the first with SOP and the last with TLAST.
A packet of one beat carries both.

Servo stream
------------

The servo stream follows AXI4-Stream without TLAST, one result a beat.
TVALID and TDATA hold their values while TVALID is high and TREADY is low.
The fields of ``servo_tdata_o`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 15:0
     - VALUE
     - Phase (S4.11 samples at the nominal scale) or burst amplitude
       (unsigned), section `Servo estimator`_
   * - 17:16
     - WINDOW
     - Window index, 0 to 3 (bursts A to D are 0 to 3)
   * - 18
     - KIND
     - 0 clock-mark phase, 1 burst amplitude
   * - 19
     - DROPPED
     - Set on the first result queued after one or more drops
   * - 23:20
     -
     - Zero
   * - 31:24
     - WEDGE
     - Wedge number, counting servo-gate rises since reset modulo 256, the
       first wedge after reset being 0

Results are delivered in the order of the last sample of their windows. A
4-entry result FIFO sits in front of the port. Its four entries include the
result presented on the port. A result that finds the FIFO
full is dropped, the next delivered result carries DROPPED, and the drop is
counted (section `Registers`_). While ``rst_ni`` is asserted the FIFO is
empty and TVALID is low.

APB
---

The APB4 completer has 32-bit data and a 12-bit byte address. Accesses to
addresses that are not a multiple of 4 are decoded with ``paddr[1:0]``
ignored. ``pprot`` is ignored. An access holds PREADY low for a few
``pclk_i`` cycles while it crosses to the word-clock domain and back.

An access completes with PSLVERR high and no effect when any of the
following holds:

* the core-in-reset flag is set,
* the address is not mapped,
* a write has ``pstrb`` other than 0xF,
* a write goes to a register whose access type is RO,
* a write goes to a servo bank register while a bank swap is pending.

``pstrb`` is ignored on reads. A read of a write-only field returns zero.
Reserved bits read as zero and ignore writes.

Datapath
========

Sample front end
----------------

The front end captures every ADC word with its sideband at the capture edge.
Lane *k* of word *w* is sample ``x[8w + k]``, a signed 6-bit value.

The DC estimate ``dc`` is S5.10 in a 16-bit register, reset to zero. For every
word *w* whose sideband has the read gate high and the servo gate low, with
``CTRL.DC_EN`` = 1, it is updated once.

.. code-block:: text

   sum = x[8w] + ... + x[8w+7]                     (S8.0)
   err = (sum << 7) - dc                            (S6.10)
   dc  = sat_16(dc + (err >>> DC_CTRL.SHIFT))

The interpolator outputs of word *w* use the estimate after the update for
word *w* (``dc_w``). The front end also provides a separately registered
DC-free copy of each sample for the servo estimator and the preamble
correlator, ``xd[n] = 4·x[n] - (dc_{w-2} >>> 8)`` in S7.2 (9 bits), where
*w* is the word that holds sample *n*. The preamble correlator uses it, and
the servo estimator will.

Delay line
----------

The delay line sits between the front end and the interpolator. It delays
each captured word, with its sideband and its DC estimate ``dc_w``, by
``D_u`` words, the delay in use (0 to 12). The preamble correlator, the
acquisition machine and the servo estimator take the undelayed words, so the
correlator sees the preamble ``D_u`` words before the interpolator does.
The word in slot *t* is word ``t - D_u``.

``D_u`` is zero after reset. At an attempt start on word *w*
(section `Attempts`_), ``D_u`` takes the DELAY field of the selected zone
(a value above 12 acts as 12) when the read gate was low in each of the 12
words before word *w*, and keeps its value otherwise. A new delay takes
effect from slot *w*, so the start word is in slot ``w + D_new``. When the
delay grows, the slots in between repeat the words ``w - D_new`` to
``w - D_old - 1``, which the datapath has already seen once. When it
shrinks, the words ``w - D_old`` to ``w - D_new - 1`` are skipped. Both
happen only to words with the read gate low, so no bit of a sector is
dropped or repeated. The formatter must therefore keep the read gate low for
at least 12 words before a sector whose zone has a different DELAY, or the
sector is read with the old delay.

Every unit behind the delay line acts on the sequence of words in slot
order, and the bit index counts the bits of that sequence. The interpolator
taps of a word reach into the words of the previous and the next slot.

NCO
---

The NCO works in sample units. Its frequency word ``step`` (UQ2.22) is the
number of samples per bit, and its phase word ``P`` (UQ2.22) is the position
of the first bit of the next word relative to that word's lane 0. Bit *k* of
word *w* lies at position

.. code-block:: text

   p_k = P_w + k·step        (k = 0, 1, ...)

and word *w* produces ``n_w`` bits, the number of these positions that are
below 8. Then ``P_{w+1} = P_w + n_w·step - 8``. Because ``P`` is below
``step`` and ``step`` lies in [1, 2.25], ``n_w`` is between 3 and 8 and the
phase ``P/step`` stays in [0, 1). The NCO clamps ``step`` to [0x400000,
0x900000].

In preset mode (``CTRL.PRESET_MODE`` = 1) the NCO is loaded when an attempt
starts (section `Attempts`_). For the start word *w* it takes ``step`` from
the STEP field of the selected zone, clamped to the range above, and ``P_w =
(PHASE_PRESET · step) >> 16`` with that clamped step, where PHASE_PRESET is
the phase in UQ0.16 fractions of a bit. It keeps that step until the next
load. A switch to preset mode keeps the step the NCO last used until the
next load. After reset ``P_0`` is zero and
``step`` is the STEP field of zone 0. The NCO never stops: with the read gate
low it flywheels at its held step.

With ``CTRL.PRESET_MODE`` = 0 the timing loop and the acquisition machine
set the NCO (section `Timing recovery`_).

Interpolator
------------

Each position ``p_k`` splits into a sample index ``m = floor(p_k)`` (0 to
7) and a phase ``phi = floor(32·frac(p_k))`` (0 to 31). The bit-rate sample
is

.. code-block:: text

   acc = sum_{t=-3..4} c[phi][t] · x[8w + m + t]  -  (dc_w >>> 2)
   y   = sat_8(round_6(acc))                               (S5.2)

so that ``y`` is in units of 1/4 ADC LSB. The taps reach three samples into
word *w - 1* and four into word *w + 1*. The width of ``y``, the range of
the ADC with two fraction bits, is the one that the BER at 20 dB needs in
zones 0, 7 and 15.

The coefficient table ``c[phi][t]`` holds 10-bit signed values scaled by
256, and every phase sums to exactly 256, which makes the DC subtraction
exact. Phase ``phi`` interpolates at ``m + phi/32``. Each row is the
least-squares fit over the sample-rate band, under that sum, that minimizes
the mean-square error after an MMSE equalizer toward EPR4 for the Lorentzian
di-pulse channel at PW50/T 2.0, 20 dB and the top rate (32/31 samples per
bit), rounded to the integer row with the least weighted error. Row
``32 - phi`` is row ``phi`` reversed. The table is generated by
``rtl/interp/gen_coef.py``, which also writes the copy below, and it is
given in the following table.

.. coefficient table begin

=====  =====  =====  =====  =====  =====  =====  =====  =====
  phi   t=-3   t=-2   t=-1    t=0    t=1    t=2    t=3    t=4
=====  =====  =====  =====  =====  =====  =====  =====  =====
    0      3     -5     12    235     12     -4      2      1
    1      2     -3      6    234     19     -6      3      1
    2      1      0     -1    234     26     -8      3      1
    3      1      1     -5    231     35    -12      5      0
    4      1      2    -10    228     43    -14      6      0
    5      0      4    -15    225     52    -17      7      0
    6      0      6    -19    221     61    -20      8     -1
    7     -1      7    -22    216     70    -22      9     -1
    8     -1      8    -25    211     79    -24      9     -1
    9     -1      9    -28    205     89    -27     11     -2
   10     -2     11    -31    200     97    -28     11     -2
   11     -2     11    -32    192    107    -30     12     -2
   12     -2     12    -34    186    116    -32     12     -2
   13     -2     13    -35    178    126    -34     13     -3
   14     -3     13    -36    170    135    -34     13     -2
   15     -3     14    -36    161    145    -36     14     -3
   16     -3     14    -36    153    153    -36     14     -3
   17     -3     14    -36    145    161    -36     14     -3
   18     -2     13    -34    135    170    -36     13     -3
   19     -3     13    -34    126    178    -35     13     -2
   20     -2     12    -32    116    186    -34     12     -2
   21     -2     12    -30    107    192    -32     11     -2
   22     -2     11    -28     97    200    -31     11     -2
   23     -2     11    -27     89    205    -28      9     -1
   24     -1      9    -24     79    211    -25      8     -1
   25     -1      9    -22     70    216    -22      7     -1
   26     -1      8    -20     61    221    -19      6      0
   27      0      7    -17     52    225    -15      4      0
   28      0      6    -14     43    228    -10      2      1
   29      0      5    -12     35    231     -5      1      1
   30      1      3     -8     26    234     -1      0      1
   31      1      3     -6     19    234      6     -3      2
=====  =====  =====  =====  =====  =====  =====  =====  =====

.. coefficient table end

Equalizer
---------

The equalizer is a 10-tap FIR over the bit-rate stream, in bit-index order
across word boundaries.

.. code-block:: text

   acc_j = sum_{i=0..9} g_i · y_{j-i}
   z_j   = sat_7(round_7(acc_j))

The taps ``g_i`` are 10-bit signed (S3.6 with 32 as unit gain from ADC LSB
to output LSB). ``z_j`` is the equalized sample of bit *j* and is the value
delivered in bits 6:0 of the bit's byte.

Each tap is held as a 20-bit value ``t_i`` (S3.16), and the filter uses
``g_i = t_i >>> 10``. A write of EQ_TAPi sets ``t_i = g << 10``, and a read
returns ``g_i``. Reset gives ``t_3 = 32 << 10`` and zero for the other taps.

With ``CTRL.ADAPT_EN`` = 1 the taps adapt by sign-sign LMS toward the
target. For every bit *j* of an active word in Track (section `Slicer and
detectors`_) the error is ``e_j = z_j - U·c_j``, and for the word in slot
*t*

.. code-block:: text

   s_i = sum over the word's bits j of  sgn(e_j)·sgn(y_{j-i})
   t_i = sat_20(t_i - (s_i << EQ_CTRL.STEP))

where ``y`` is the interpolator output in bit-index order (the same history
as the filter) and ``sgn(0) = 0``. Taps ``EQ_CTRL.MAIN`` and ``MAIN + 1``
are held (of these, only indices 0 to 9 name taps), so that the equalizer keeps its gain and its delay and only the
timing loop sets the sampling phase. The update of slot *t* is applied at
edge *t* + 9 and used by the filter from the word in slot *t* + 6 onward.
When a write of EQ_TAPi is applied at the same edge as an update, the write
wins and the update of that tap is lost.

Target
------

The target has four signed 3-bit coefficients ``f0..f3`` and a unit ``U``
(1 to 31). For NRZ bits ``b_j`` in {0, 1} with ``a_j = 2b_j - 1``, the
target output is

.. code-block:: text

   q_j = f0·a_j + f1·a_{j-1} + f2·a_{j-2} + f3·a_{j-3}

and the ideal equalized sample is ``U·q_j``. PR4 is (1, 0, -1, 0) and EPR4 is
(1, 1, -1, -1). A target with every ``|U·q|`` at most 63 is supported.

Compactor
---------

The compactor packs the bits of successive words into dense words of eight
bits in bit-index order. Dense word *d* carries bits 8d to 8d + 7. It holds
at most 15 samples and emits at most one dense word per cycle.

Detector
--------

The detector cuts the equalized stream into blocks of 32 bits. Block *k*
covers bits 32k to 32k + 31. Its window is bits 32k - 16 to 32k + 31 and is
indexed *i* = 0 to 47 (bit ``32k - 16 + i``). Windows go round-robin to six
engines. The detector is defined by the following steps, which the reference
model reproduces exactly.

**Trellis.** The state after bit *j* is ``s = 4·b_{j-2} + 2·b_{j-1} +
b_j``. Each engine processes its window in 24 radix-4 steps. A step from
state ``s`` (bits ``b_{j-2}, b_{j-1}, b_j``) takes bits ``b_{j+1}`` and
``b_{j+2}`` to state ``s' = 4·b_j + 2·b_{j+1} + b_{j+2}``, and its metric is

.. code-block:: text

   PM'(s') = min over the four predecessors s of
             PM(s) + BM(j+1) + BM(j+2)
   BM(j)   = U·q_j^2 - 2·z_j·q_j

where ``q_j`` is the target output of the bits on the path. Every state
metric starts at zero before window bit 0. Metrics are compared exactly. A
tie between predecessors is won by the lowest predecessor state index.

**Survivors.** For each final state the engine keeps the survivor bits of
window bits 13 to 47 and the final metric ``PM_k(s)``.

**End state.** Block *k* is decided when engine *k + 1* has finished. Let
``M`` be the minimum of ``PM_{k+1}`` and ``C`` the set of states with that
metric. Each state in ``C`` names an end state ``E`` for block *k*: window
bits 13, 14 and 15 of its survivor, as ``4·b13 + 2·b14 + b15``. Among these
end states the chosen ``E_k`` is

1. the one with the lowest ``PM_k(E)``, then
2. among ties, one whose block-*k* survivor bits 13, 14 and 15 equal
   ``E_{k-1}``, then
3. among remaining ties, the lowest ``E``.

``E_{-1}`` is zero. The 32 decided NRZ bits of block *k* are window bits 16
to 47 of engine *k*'s survivor for ``E_k``. The tie rules keep a long run of
samples with no transition (for example PR4 data of zeros after a 1⊕D²
precoder) exact, because such a run leaves every constant-per-interleave path
equal.

**Postcoder.** The data bit is ``d_j = b_j`` (mode 0), ``b_j ⊕ b_{j-1}``
(mode 1, 1⊕D) or ``b_j ⊕ b_{j-2}`` (mode 2, 1⊕D²), selected by
``CTRL.POSTCODER``. Mode 3 is treated as mode 0.

The detector emits ``(d_j, z_j)`` in bit-index order. It sustains eight bits
per word indefinitely and never drops or repeats a bit.

Timing recovery
===============

Slicer and detectors
--------------------

The slicer decides each equalized sample ``z_j`` to the nearest level of the
target. The levels ``L_0 < L_1 < ... < L_{K-1}`` are the distinct values of
``q`` over the 16 patterns of four NRZ bits. The decision ``c_j`` is the level
``L_i`` with the largest *i* for which *i* = 0 or ``2·z_j >= U·(L_{i-1} +
L_i)``, so a sample exactly between two levels takes the upper one.

For consecutive bits, in bit-index order across words, the phase and gain
terms of the timing-synchronization thesis, section 2.9.2, are

.. code-block:: text

   m_j = z_j·c_{j-1} - z_{j-1}·c_j
   g_j = c_j·(z_j - U·c_j)

``M_w`` and ``G_w`` are the sums of ``m_j`` and ``g_j`` over the bits of word
*w*. A word is active when its sideband has the read gate high and the servo
gate low and the acquisition state of that word is Acquire or Track. The
terms of an inactive word are zero. Note that ``m_j`` is negative on average
when the sampling instants are late.

Loop filter and NCO step
------------------------

The selected gain set is the zone's acquisition set in Acquire and its
tracking set in Track. The gains are those of the zone selected at the
attempt's start and apply from the start word's slot on, so the last words
of one attempt still use its own gains when the next attempt starts in
another zone. Each gain is an unsigned mantissa ``k`` (8 bits) and a signed
exponent ``e`` (5 bits, two's complement, -16 to 15), and its value is
``k·2^-e``. A negative exponent shifts left, so the gains of the lowest zones,
which need more than the largest mantissa, can be written. For example KI
0xC0 with EI 0x1D (-3) gives 192·2^3 = 1536. Indices below
count slots. With ``scale(x, e)`` equal to ``x >>> e`` for ``e >= 0`` and to
``x << -e`` for ``e < 0``, for an active word in slot *w*

.. code-block:: text

   prop_w  = sat_26(scale(M_w · kp, ep))                      step LSB (2^-22)
   F_{w+1} = sat_32(F_w + sat_32(scale(M_w · ki, ei)))        F LSB (2^-30)

and for an inactive word ``prop_w = 0`` and ``F_{w+1} = F_w``. The integrator
``F`` is the frequency offset in units of 2^-30 samples per bit. The loop
delay is nine slots: the step of slot *v* is

.. code-block:: text

   step_v = clamp(B + (F_{v-8} >>> 8) + prop_{v-9})

where ``B`` is the base step and ``F_{v-8}`` already includes ``M_{v-9}``.
The NCO state therefore first reflects the phase error of a word at the ninth
edge after the edge of its slot, and at edge ``w + 9 + D_u`` counted from the
capture edge of word *w*. While the read gate is low or the servo gate is
high the NCO flywheels at ``clamp(B + (F >>> 8))``.

A start or resume in slot *s* takes the integrator terms of the words in
slots *s* - 7 to *s* - 1 out of the loop, so ``F_{w+1} = F_w`` for those
words even when they are active, and no word before the start or resume
changes the ``F`` that it sets or keeps or the ``S`` of the load that
follows. The proportional terms of those words still enter the step
formula of this section as those of any other words do, and their
decision-directed updates of ``A`` still land after a start's load of ``A``
(section `Gain loop`_).

Gain loop
---------

With ``CTRL.AGC_EN`` = 1 the gain integrator ``A`` (UQ8.8, 16 bits) takes
``A = sat_u16(A - sat_16((G_w · kg) >>> eg))`` for every active word, with ``kg`` and
``eg`` from AGC_GAIN. The exponents of AGC_GAIN are unsigned (0 to 31), unlike
those of the timing loop. The update for the word in slot *t* lands at edge
*t* + 9 and ``vga_code_o`` carries the upper byte of ``A`` from edge *t* +
10. In Search each window whose magnitude passes the threshold updates ``A =
sat_u16(A + sat_16(((TONE_TARGET - mag) · kt) >>> et))`` at the twelfth edge
after the capture edge of the word that holds the window's last sample.
Windows after the find make no tone update, unless a start drops the find
(section `Restarts`_). A start on word *w* that loads the zone step (section `Starts and the held
frequency`_) loads ``A = 256·VGA`` from the zone's VGA field at edge *w* + 1. When two
updates of ``A`` land on one edge, the start's load wins over both others
and the tone update wins over the decision-directed one, and the losing
updates are lost. While AGC is disabled every start on word *w* loads
``A = 256·VGA`` from its zone's VGA field at edge *w* + 1, and ``A`` holds
between starts. An update of ``A`` that lands while ``CTRL.AGC_EN`` is clear
is dropped, and which updates in flight count within a few words of a write
of AGC_EN is free.

Preamble correlator
-------------------

Search correlates the DC-free samples ``xd[n]`` against a reference tone at a
quarter of the zone's bit rate, in consecutive windows of ``N`` samples
(``N`` = 16 or 32 from the zone's WIN32 field). The first window starts at
lane 0 of the word after the start word (sample ``n_s``), because the start
word may hold samples from before the preamble. The reference phase is
``theta_n = (n - n_s) · TONE_INC mod 2^24`` in UQ0.24 cycles, and its table
value is

.. code-block:: text

   k_n  = theta_n[23:16]
   R(k) = floor(127·cos(2·pi·k/256) + 0.5)
   E(k) = R(k) - i·R((k - 64) mod 256)
   Z_m  = sum over window m of  xd[n]·E(k_n)
   J_m  = sum over window m of  E((2·k_n) mod 256)
   Y_m  = (127·N·Z_m - J_m·conj(Z_m)) >>> 12

Near the top rate the reference is close to a quarter of the sample rate, so
the mirror image of the preamble tone falls almost onto the tone itself.
``Y_m`` removes that image exactly, because ``J_m`` is the image's known
weight over the window. A pipelined CORDIC gives the magnitude ``mag_m`` and
the angle ``psi_m`` (UQ0.16 cycles) of ``Y_m`` (section `CORDIC`_), with the
real and imaginary parts of ``Y_m`` each taken as a 24-bit signed value
(``sat_24``). A window hits when ``mag_m >=
PRE_THRESH`` of the zone. The preamble is found at the end of the first
window that completes ``W`` consecutive hits, with ``W`` the zone's
WIN_COUNT at a start and its RES_COUNT at a resume (2 to 15, a value below 2
acts as 2). Let ``w_e`` be the word that holds the last sample of that
window. The preamble result is then applied in slot ``w_e + 12``, which
holds word ``w_L = w_e + 12 - D_u``, the load word. The *found index* is the
bit index of the first bit of the load word.

If ``PRE_TIMEOUT`` windows pass without a find, the attempt ends at the
first bit of the word in slot ``w_e + 12``, with ``w_e`` the word that holds
the last sample of the last window, and the machine waits for the read gate
to fall. The packet of such an attempt is one beat with TKEEP 0x00, SOP,
TLAST, BAD and cause NO_PREAMBLE, or, after a wedge, the packet is closed
with that cause (section `Split sectors`_). A PRE_TIMEOUT of 0 acts as 1.

Load
----

The fit takes the last ``W`` windows of the run, ``m = 0`` to ``W - 1`` in
order, with

.. code-block:: text

   d_m   = sext_16(psi_m - psi_0)

A read gate that rises before the preamble can place the start of the
preamble in the first window of the search. The angle of such a window lies
above the line through the later windows and tilts the fit, often with
little loss of magnitude. Window 0 is therefore left out of the fit (``k =
1``) when it is the first window of its search and either of these tests
holds:

.. code-block:: text

   magnitude   W >= 3  and  8·(W - 2)·mag_0 < 7·R
   angle       W >= 4  and  Q > 512·(W - 2)·(W - 3)  and  (W - 2)·mag_0 < R

   R = sum over m = 1 to W - 2 of mag_m
   Q = sum over m = 1 to W - 2 of (3·m - 2·W + 3)·d_m

Otherwise ``k = 0``. ``2·Q/((W - 2)·(W - 3))`` is the height of ``psi_0``
above the least-squares line through windows 1 to ``W - 2``, so the angle
test leaves window 0 out when it lies more than 1/64 cycle above that line
and its magnitude is below the mean of windows 1 to ``W - 2``. The second
condition keeps most windows that noise alone lifts above the line. The
last window of the run enters neither test. The fit uses the ``V = W - k``
windows ``m = k`` to ``W - 1``, and the angle of window 0 remains the
origin ``psi_0`` when that window is left out.

.. code-block:: text

   S1    = sum over m = k to W - 1 of d_m
   S2    = sum over m = k to W - 1 of (2·(m - k) - V + 1)·d_m
   sigma = (S2 · RW) >>> 16         slope, 2^-16 cycles per window
   mean  = (S1 · VW) >>> 16
   psi_L = psi_0 + mean + ((sigma · (n_L - n_c)) >>> log2(N))    mod 2^16

with ``RW = floor(2^16·6/(V·(V²-1)) + 0.5)`` and ``VW = floor(2^16/V +
0.5)``. ``n_c`` is the sample at the centre of the fit, the first sample of
window ``m = k`` plus ``N·V/2``, and ``n_L = 8·w_L`` is lane 0 of the load
word ``w_L`` (section `Preamble correlator`_).

A start on word *w* in slot *s* sets ``B`` and ``F`` as section `Starts and
the held frequency`_ states, and the step of slot *s* + 1 onward uses them.
A load on the word in slot ``s_L`` uses ``P`` and ``S = clamp(B + (F >>>
8))`` for that slot, with ``B`` and ``F`` before the load, and the load's
``B`` and ``F`` apply from slot ``s_L + 1`` onward.

With ``S_z`` the clamped zone step the measured frequency offset is

.. code-block:: text

   dF = -((((S_z · S_z) >> 20) · sigma) >>> (8 + log2(N)))

in ``F`` units relative to ``S_z``. A load after a start that loaded the zone
step sets ``F = dF``. A load after a start that kept the held frequency
compares the held offset ``H = ((B - S_z) << 8) + F``, formed from ``B`` and
``F`` before the load, with a measurement of its own sector. When the zone's
REFINE field ``K`` is zero the load makes the comparison with ``dF``. When
``|H - dF| <= FREQ_TOL << 8`` it keeps ``B`` and ``F`` (a *held* load), and
otherwise it sets ``B = S_z`` and ``F = dF`` and leaves ``A`` alone. When
``K`` is not zero the load sets ``B = S_z`` and ``F = dF``, leaves ``A``
alone, and the refinement makes the comparison with its more precise
``dF'`` (below). A held frequency is therefore never kept on a coarser
measurement than the zone provides. A load after a resume always keeps
``B`` and ``F``. STATUS.LOAD_HELD tells whether the last load kept them or
its refinement took the held frequency back.

The phase is always loaded. The required tone phase at a sampling instant is

.. code-block:: text

   phi_req = angle(Ht) - angle(He) - 0x2000 + PHASE_ADJ      mod 2^16
   Ht = (f0 - f2) - i·(f1 - f3)
   He = (g0 - g2 + g4 - g6 + g8) - i·(g1 - g3 + g5 - g7 + g9)

with both angles from the CORDIC, computed from the target and from the
taps in use at the start of the load's own attempt, also when the next
attempt has already started. These are the live taps as they stand after
the capture edge of the start word. The CORDIC takes ``4096·Ht`` and
``256·He``, because the vectors are small integers and the iteration would
otherwise lose their angle to rounding. With ``D = (phi_req - psi_L - theta_L[23:8]) mod 2^16``, where
``theta_L`` is the reference phase at ``n_L`` of the search that found, also
when the next search has already begun, and ``rho = (4·D) mod 2^16``
(UQ0.16 of a bit), the load word uses

.. code-block:: text

   P_{w_L} = (rho · S) >> 16

so a preamble at exactly half a bit loads ``P = S/2``, one defined outcome.

A load that sets ``F = dF`` is refined from the windows that follow the
finding window, when the zone's REFINE field ``K`` is not zero (values above
4 act as 4). The refinement takes the ``K`` windows ``m = W``
to ``W + K - 1`` of the same search. It is made only when each of them hits,
each lies within the search's PRE_TIMEOUT windows and ends before the
attempt's gate event, and the find has not been dropped (section
`Restarts`_). With ``w_r`` the word that holds the last sample of window
``W + K - 1``, it is applied in slot ``s_R = w_r + 13``, which holds word
``w_R = w_r + 13 - D_u``. The refined fit keeps the origin ``psi_0`` and the
``k`` of the load's fit, and uses the ``V' = W - k + K`` windows ``m = k``
to ``W + K - 1``:

.. code-block:: text

   S1'    = sum over m = k to W + K - 1 of d_m
   S2'    = sum over m = k to W + K - 1 of (2·(m - k) - V' + 1)·d_m
   sigma' = (S2' · RW') >>> 16
   mean'  = (S1' · VW') >>> 16
   psi_R' = psi_0 + mean' + ((sigma' · (n_R - n_c')) >>> log2(N))   mod 2^16
   psi_R  = psi_0 + mean  + ((sigma  · (n_R - n_c))  >>> log2(N))   mod 2^16
   dpsi   = clamp(sext_16(psi_R' - psi_R), -4096, 4095)
   kick   = -((((S_z · S_z) >> 20) · dpsi) >>> 19)
   dF'    = -((((S_z · S_z) >> 20) · sigma') >>> (8 + log2(N)))

``RW'`` and ``VW'`` are ``RW`` and ``VW`` for ``V'`` windows, ``n_c'`` is the
first sample of window ``k`` plus ``N·V'/2``, and ``n_R = 8·w_R``. ``psi_R``
is the load's own line at ``n_R``, which the NCO has followed since the load
because no word between them is active. The step of slot ``s_R`` is
``clamp(B + (F >>> 8) + kick)``, with ``F`` before the refinement. The kick
takes the place of the proportional term ``prop_{s_R - 9}``, which is not
added even when the word nine slots earlier was active. After a start that
loaded the zone step the refinement sets ``F = dF'``. After a start that
kept the held frequency it sets ``F = sat_32(H)``, the held frequency again
over ``B = S_z``, when ``|H - dF'| <= FREQ_TOL << 8``, and ``F = dF'``
otherwise. The new ``F`` applies from slot ``s_R + 1`` onward, and a load
whose refinement is not made keeps ``F = dF``. The kick moves every later bit by
``n·kick/2^22`` samples, with ``n`` the bits of slot ``s_R``, which is
``4·dpsi/2^16`` of a bit within the ratio of ``n`` to ``8·2^22/S_z``. It is
spread over the bits of slot ``s_R``, so no bit is dropped or repeated, and
the step clamp can cut it (in zone 15 at +0.4 % a ``dpsi`` above about 3460).
A gate event on the word of slot ``s_R`` makes the NCO flywheel there, so
that slot carries no kick. STATUS.LOAD_REFINED tells whether the last load
was refined.

The load word and the word after it stay in Load, because their phase terms
straddle the jump in phase. After a load that can be refined (``K`` not
zero and ``F = dF`` set), every word of the attempt up to the one in slot
``w_e + K·N/8 + 14``, with ``K`` the count in use (at most 4), stays in
Load, whether the refinement is made or not, so the loop takes no phase
term from the words that the refinement corrects. A gate event or wedge
ends the attempt's Load as it ends any state, and the next attempt or the
resume starts its own states. The machine is then in Acquire until
ACQ_BITS bits have passed, counted from the first bit of the load word, and
moves to Track, at once if they have passed in Load.

CORDIC
------

The vectoring CORDIC starts from ``(x, y)``, rotates by half a turn when
``x < 0`` (``x, y = -x, -y``, angle ``0x8000``), and then for *i* = 0 to 15

.. code-block:: text

   if y >= 0:  x, y, a = x + (y >>> i), y - (x >>> i), a + T(i)
   else:       x, y, a = x - (y >>> i), y + (x >>> i), a - T(i)
   T(i) = floor(2^16·atan(2^-i)/(2·pi) + 0.5)

with ``x`` and ``y`` two bits wider than the input, and the angle modulo
2^16. The magnitude is the final ``x`` (with the CORDIC gain of about
1.647).

Starts and the held frequency
-----------------------------

A frequency-valid flag is set when a packet completes without BAD, unless
``CTRL.ZONE`` has changed since the capture edge of that packet's start word.
It is cleared by reset, by a change of ``CTRL.ZONE`` and by any bad packet. A
packet completes when the framer hands on its last beat, which can be up to
64 words after the attempt's end, so a start within 64 words of the previous
attempt's end may see the flag before or after that packet's update. A start
without the flag, or with ``CTRL.PRESET_ON_READ``, loads the zone step
(``B = S_z``, ``F = 0``) and the zone's VGA preset. A start with the flag
keeps ``B``, ``F`` and, with AGC enabled, ``A``, and its load decides between the held and the
measured frequency (section `Load`_). Every resume after a wedge keeps
``B``, ``F`` and ``A`` and loads the phase only.

A start takes the flag as it stands after the capture edge of its start
word. A restart (section `Restarts`_) follows the same rule. The packet of
the attempt that the read gate cut short is bad, so it clears the flag when
it completes, and a restart that comes before then sees the flag that the
packets before the cut attempt left. A change of ``CTRL.ZONE`` always
reaches the start that follows it, because the start is held for three
words after the change.

Loss of lock
------------

In Track the sum of ``|z_j - U·c_j|`` over consecutive groups of LOCK_WORDS
active words is compared with LOCK_THRESH. A LOCK_WORDS of 0 turns the
monitor off. Groups start afresh at each entry to Track, also after a
resume. The first group above it declares loss of lock at the first
bit of the word in slot ``t + 9``, where *t* is the slot of the group's last
word, which is where the sums of that word are complete. A packet whose
data bits are not all before that index ends BAD with cause LOSS_OF_LOCK,
after all its data bits, unless the packet is already bad for another
cause.

Operating point
---------------

Acquisition and reading in every zone (use case one) are specified at a
signal-to-noise ratio S0-p/Nrms of 26 dB, with Nrms measured in the band up
to half the bit rate, at PW50/T of 2.0, frequency offsets up to 0.4 % and any
phase. Acquisition statistics are also reported at 20 dB, the working point
of the timing-synchronization thesis, section 2.6.3.

Split sectors
-------------

With ``SPLIT_BITS`` > 0 the framer holds the packet open after that many data
bits. The first part is followed by 16 pad bits, written as at the end of a
sector (section `Recorded sector`_). The servo gate must rise after those
bits and the pad, or the packet ends with SERVO_EARLY. When the servo gate
falls with the read gate still high, the machine resumes with Search and a
phase-only load on the resume word, the first word with the servo gate low
that is at least eight words after the attempt's start word. The second mark is searched in
``[B' + SYNC_WIN.LO, B' + SYNC_WIN.HI]`` where ``B'`` is the index of the
first bit of the resume word. The resume uses the
zone's RES_COUNT windows, and the second mark is considered only from
``G`` bits after the found index of the resume on (section `Packet
outcome`_). The remaining ``SECTOR_BITS - SPLIT_BITS``
data bits follow the second mark and continue the same packet. The resync
preamble must be at least 128 bits long, so that its load lands before the
second mark in every zone. A SPLIT_BITS of SECTOR_BITS or more means no
split. An attempt that ends without a wedge after the first part gives a bad
packet with the cause of that end. Its TLAST, BAD and CAUSE come on the beat
of data bit ``SPLIT_BITS - 1`` or on one more beat with TKEEP 0x00, and
which of the two is free. A first part that reaches the wedge with its whole
sync window passed and no mark accepted ends SYNC_MISS. An attempt whose
packet has already ended SERVO_EARLY still resumes after its wedge. A sector
has one wedge. A servo-gate rise after the resume ends the attempt. In
preset mode a resume loads nothing, and the NCO
keeps its step and phase through the wedge.

The bits of each part are delivered within the latency bound, so the
packet's beats do not wait for the wedge. The beat that holds data bit
``SPLIT_BITS - 1`` leaves with TKEEP set for its live lanes (a prefix) and
TLAST low. Data bit ``SPLIT_BITS`` starts a new beat in lane 0, so data bit
*j* of the second part is in lane ``(j - SPLIT_BITS) mod 8`` of beat
``ceil(SPLIT_BITS/8) + (j - SPLIT_BITS) div 8``. When ``SPLIT_BITS`` is a
multiple of 8 the pre-wedge beat is full. The last beat of the packet
carries TLAST, BAD and CAUSE as in section `Packet outcome`_. A packet that
ends in or after the wedge without data of its second part (a read-gate fall
in the wedge, a servo gate that stays high until the read gate falls, a
resync timeout, or a second mark that is missed or cut short) is closed by
one beat with TKEEP 0x00, TLAST, BAD and the cause of that end
(READ_EARLY, NO_PREAMBLE or SYNC_MISS by the rules of section `Packet
outcome`_ applied to the second part).

Servo estimator
===============

Wedge samples
-------------

A wedge starts at word ``w_r``, the first word whose sideband has the servo
gate high after a word with it low, and lasts while the sideband keeps the
servo gate high. A servo gate high on word 0 starts a wedge. The estimator takes the DC-free samples ``xd`` of the front
end (section `Sample front end`_) at the full sample rate, without
interpolation and without the delay line. Sample *s* of the wedge is lane
``s mod 8`` of word ``w_r + s div 8``. With ``SV_CTRL.EN`` = 0 no window runs
and no result is queued.

The window registers are latched at edge ``w_r + 1``, so a write during a
wedge applies to the next wedge. EN is latched with the windows, and a
window that ends while EN is clear gives no result. Each window has a START sample and a
length, and a window of length zero is off. Four clock-mark windows
(SV_MARK0 to SV_MARK3) take 1 to 16 samples, and a larger length acts as 16.
Four burst windows A to D (SV_BURST0 to SV_BURST3) take 1 to 1024 samples.
Windows must not overlap, at most one window may end in any word, and at
most two windows may have samples in any word. Adjacent windows may share a
word. Results of windows that break these rules are not specified, but no
window gives more than one result. A window whose last sample lies in a word
with the servo gate low gives no result.

Clock-mark phase
----------------

For clock-mark window *k* with START ``a`` and length *n*, with the weights
``v_i`` (S9.0) and the scale ``K_PHASE`` (16-bit unsigned) of the active
bank,

.. code-block:: text

   f_k   = sum_{i=0..n-1} xd[a + i]·v_i
   VALUE = sat_16((-(f_k·K_PHASE)) >>> 16)

The weights are the sampled derivative of the reference pulse and the
estimate is the discrete maximum-likelihood phase of the
timing-synchronization thesis, sections 6.3.3 and 6.3.6, with error
``sqrt((N0/2)/vᵀv)``. With weights ``v_i = s·h'(i)``, the derivative of
the unit-peak reference pulse per sample scaled by *s*, and a mark of peak
amplitude *a* ADC LSB, ``K_PHASE = s·2^25/(a·vᵀv)`` gives VALUE in S4.11
samples, positive when the mark is late in its window. The estimate is linear within about a sample of the window
centre, so the servo processor moves each window by the previous results.

Burst amplitude
---------------

For burst window *k* with START ``a`` and length *n*, with the period ``P``
(SV_PERIOD, 4 to 16, a value outside that range acts as the nearer limit),
the templates ``TI`` and ``TQ`` (S7.0) and the scale ``K_BURST`` of the
active bank,

.. code-block:: text

   I_k   = sum_{i=0..n-1} xd[a + i]·TI[i mod P]
   Q_k   = sum_{i=0..n-1} xd[a + i]·TQ[i mod P]
   mag   = CORDIC magnitude of (sat_24(I_k >>> 4), sat_24(Q_k >>> 4))
   VALUE = sat_u16((mag·K_BURST) >> 16)

with the CORDIC of section `CORDIC`_. This is the maximum-likelihood
amplitude of a burst of unknown phase, as in the timing-synchronization
thesis, sections 7.3 and 7.4.

Results and timing
------------------

Each result is queued as one beat of the servo stream (section `Servo
stream`_) and, with the FIFO empty and TREADY high, appears on the port by
edge ``w_x + 16``, where ``w_x`` is the word that holds the window's last
sample. The wedge number counts wedges, enabled or not.

Weight banks
------------

Two weight banks exist, each holding the weights, templates, period and both
scales. APB reads and writes of these registers reach the shadow bank. A
write of 1 to ``SV_CTRL.SWAP`` requests a swap, and the request stays
pending until the next wedge. A request pending at edge ``w_r + 1``, or
applied at that edge, exchanges the banks at that edge, and the wedge uses
the new active bank for every window. The request then clears. While a
swap is pending, a write to a bank register completes with PSLVERR and no
effect. A wedge never sees a mixture of banks.

Sequencer
=========

Attempts
--------

An attempt starts on word *w* when all of the following hold:

* the sideband of word *w* has the read gate high and the servo gate low,
* the read gate has been seen low since the previous attempt started (or
  since reset, which counts as a low read gate),
* *w* is at least eight words after the previous start or resume word
  (section `Restarts`_ gives the one exception, after a late wedge),
* neither CTRL.ZONE, PHASE_PRESET, SECTOR_BITS, SPLIT_BITS nor any field
  of the selected zone changed at the capture edge of word *w*, *w* - 1 or
  *w* - 2,
* fewer than eight attempts are counted as recently ended (section
  `Attempts in flight`_),
* the event queue has room.

A read-gate rise that does not meet these conditions is held, and the
attempt starts on the first later word that meets them, with the read gate
still high. Its start index ``B`` is the bit index of the first bit
produced by the start word. ``SECTOR_BITS``, ``SPLIT_BITS`` and the sync
settings are latched at the start. Every field of the zone selected at the
start (ZONE_STEPz, ZONE_CFGz, ZONE_TONEz, ZONE_ACQz, ZONE_TRKz, ZONE_THRESHz
and ZONE_TARGETz) is latched in the same way and used for the whole
attempt, including its resume after a wedge. All of them are taken as they
stand after the capture edge of the start word, so a write applied at that
edge is used by the attempt. The three-word hold after a change of the zone,
its fields or PHASE_PRESET gives the preset phase and the correlator
settings time to be formed from the new values. The end of ``rst_ni``
counts as such a change, so no attempt starts on word 0 or word 1. A change
is a write that alters a field's value. Accesses to any of these fields
that start on the same ``pclk_i`` edge are applied at the same ``clk_i``
edge. The formatter must write these
fields at least three words before the read gate rises, because a start
held by a later write moves the load later in the preamble, and such a
start has no load deadline.

The attempt ends at its gate event, the first later word whose sideband has
the read gate low or the servo gate high, except for the wedge of a split
sector (section `Split sectors`_). When both happen on one word the end
counts as a read-gate fall. Its end index ``F`` is the bit index of the first
bit produced by that word. Attempts never overlap, because the next start
comes after the gate event. The events of an attempt (start, preamble
found, suspend, resume, a second preamble found, loss of lock and end) are
passed to the framer through an in-order queue of 16 events, and the framer
judges them by bit index when those bits reach it. The queue has room when
seven entries are free, room for every event one attempt can push, or four
entries for an attempt that cannot split (``SPLIT_BITS`` zero or at least
``SECTOR_BITS``). With starts eight words apart and the framer taking
events as they come, attempts that cannot split always find room after
each other. An attempt that can split is never held for room when its start
word comes at least 128 words after the end word of the attempt before the
previous one. In preset mode the found index of an attempt is its start
index ``B``, and that of a resume is ``B'``. A preset-mode start sets ``B``,
``F`` and ``A`` as section `Starts and the held frequency`_ states, and the
NCO keeps its loaded step whatever ``B`` and ``F`` are. A preset-mode
attempt stays in Preset, also after a resume, so none of its words is
active.

An attempt lasts at most 2^19 words. If it has not ended by then, it ends
on word *w* + 2^19, *w* being its start word, as if the read gate had fallen
on that word (cause READ_EARLY, or the rules of section `Split sectors`_ for
a fall in the wedge). The next start still needs the read gate to be seen
low. The bits of one attempt, from its start index to the last bit that its
packet depends on, therefore span fewer than 2^23 bit indices, and the
framer holds bit indices modulo 2^24.

Events that meet are resolved as follows. A gate event in the slot of a
load or a timeout ends the attempt, and the load or timeout is dropped. A
load or a timeout whose slot comes after its attempt was suspended by a
wedge or ended is dropped. When the gate event in that slot is the wedge of
a split sector, the attempt is suspended and the load or timeout is
dropped. A refinement whose slot comes at or after its attempt's gate event
or wedge is dropped. LOAD_HELD is written at every preamble load and set by
a refinement that takes the held frequency back, and LOAD_REFINED is
cleared at every preamble load and set by a refinement.

Restarts
~~~~~~~~

A read gate that falls and rises again while the previous attempt's search
is still in the pipeline gives two separate attempts. Every search
(of a start or of a resume) forms its windows only from the words of its
own attempt, from the word after its start or resume word up to the word
before the gate event. The hits, the run of ``W`` windows, the find and the
timeout of a window count only toward the search that formed it, however
many attempts start before its result, and they are judged with that
attempt's own PRE_THRESH and WIN_COUNT or RES_COUNT. A find
or timeout of the previous attempt is applied in its load slot ``w_e + 12``
when that attempt's gate event lies in a later slot, that is when the gate
event comes after the load word ``w_L``, and is dropped otherwise. It never
reaches the new attempt, whose search begins with its own first window. A
load that is applied sets ``P``, ``B`` and ``F`` before the new attempt's
start slot, so a start that keeps the held frequency keeps the values of
that load. A tone update of ``A`` from a window of the previous search uses
that search's TONE_TARGET.

A late wedge is the wedge of a split sector that rises on a word whose slot
comes after slot ``w_e + 12`` of the open search, where ``w_e`` is the word
that holds the last sample of the search's window number PRE_TIMEOUT. If the
search times out, the timeout has ended the attempt in slot ``w_e + 12`` and
the wedge leaves no resume, so the spacing of the next start counts from
the previous start. If the search finds in a window whose last sample is in
word ``w_f``, the wedge suspends the attempt, but the block learns of the
find only at the capture edge of word ``w_f + 9``. When the read gate falls
after the resume and the next start comes on word ``w_f + 9`` or earlier,
that start is spaced from the previous start alone and not from the resume
word. A start on word ``w_f + 8`` or earlier also drops the find. The
windows after the find then make their tone updates, the attempt ends by
the timeout of its window number PRE_TIMEOUT in slot ``w_e + 12``, and its
packet is NO_PREAMBLE (rule 0 of section `Packet outcome`_). Its resumed
search makes no tone update. A start on word ``w_f + 9`` keeps the find, the
suspend and the resume of the attempt, and from word ``w_f + 10`` on the
resume word holds starts as usual.

The outcome of a zone or register write depends on where it is applied, as
given in the following table. The loop gains follow the slot rule of
section `Loop filter and NCO step`_ throughout.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write applied
     - Effect
   * - At or before the capture edge of the start word
     - Used by the attempt. A change of CTRL.ZONE, PHASE_PRESET,
       SECTOR_BITS, SPLIT_BITS or a field of the selected zone holds the
       start for three words
   * - After the start word, during the attempt, its wedge or its resume
     - Used from the next start on. A change of CTRL.ZONE clears the
       frequency-valid flag at once, and the attempt's packet then leaves
       the flag clear
   * - After the gate event, while windows, a load or bits of the ended
       attempt are still in the pipeline
     - Not used by the ended attempt. Used by the next start when applied
       at or before its start word's capture edge
   * - DELAY of a zone
     - As section `Delay line`_ states

Attempts in flight
~~~~~~~~~~~~~~~~~~

An attempt is in flight from its start word until its packet has been handed
to the output buffer, which happens within 128 words of its end. Let *f* be
the first word after the start word whose sideband has the read gate low,
which is the end word or comes after it. The attempt is counted as recently
ended on words *f* + 1 to *f* + 128. At most seven attempts are counted at
a start, so no more than eight attempts are ever in flight, and the framer
keeps a record for each of them.

A start that finds eight attempts counted is held until the oldest of them
leaves the count, and then starts as section `Attempts`_ states. No start
is held when consecutive starts are at least 19 words apart, because at
most seven earlier attempts can then be counted at a start. A read
gate that falls again while its start is held gives no attempt and no
packet.

Sync mark
---------

The sync mark is ``L = SYNC_CTRL.LENGTH`` bits long (8 to 32, and a larger value acts as 32). Its first bit
is ``SYNC_PATTERN[L-1]`` and its last ``SYNC_PATTERN[0]``. A mark starts at
index ``m`` when the Hamming distance between the pattern and data bits ``m``
to ``m + L - 1`` is at most ``SYNC_CTRL.TOLERANCE``. The framer accepts the
first such ``m`` with

.. code-block:: text

   B + SYNC_WIN.LO <= m <= B + SYNC_WIN.HI

Data bit 0 is then bit ``D = m + L``.

Packet outcome
--------------

A mark is considered only when it starts at least ``G = 11`` bits after the
found index and all its bits lie before the end index, that is ``m >=
found + G`` and ``m + L <= F``. The load sets the phase at the found index,
so one bit there can be produced twice, and the equalizer's ten taps reach
back across the jump for the ten bits after it. The detected bits of that
stretch are not data and can resemble a mark. The load must therefore land
at least ``G`` bits ahead of the mark (the reset table leaves at least 12
bits with the read gate 8 bits late, least in zone 1). The packet of
an attempt follows the first of these rules that applies. READ_EARLY becomes
SERVO_EARLY when the end was a servo-gate rise.

0. The attempt ended by a preamble timeout. The packet is one beat with
   TKEEP 0x00, SOP, TLAST, BAD and cause NO_PREAMBLE, whatever marks its
   bits hold.
1. No mark is accepted and the window was cut short (``F < B + SYNC_WIN.HI +
   L``). The packet is one beat with TKEEP 0x00, SOP, TLAST, BAD and cause
   READ_EARLY.
2. No mark is accepted. The packet is one beat with TKEEP 0x00, SOP, TLAST,
   BAD and cause SYNC_MISS.
3. A mark is accepted. The packet carries data bits ``D`` to ``min(D +
   SECTOR_BITS, F) - 1`` in order, and it is bad with cause READ_EARLY when
   ``F < D + SECTOR_BITS + 16``. Its last beat carries the final data lanes.
   A packet with no data bit is one beat with TKEEP 0x00.

The attempts of a restart give one packet each, in start order, and the
packet of the attempt that was cut short follows these rules with its own
``F``. The framer may hold the last beat until the gate events have told it whether
the packet is bad, which takes far less than the latency budget because the
front of the pipeline runs about 40 words ahead of the framer.

Output buffer
-------------

An 8-beat skid buffer sits in front of the data stream. The eight places
include the beat presented on the port. A beat that arrives while eight are
held is dropped, even when one leaves in the same cycle, and its packet becomes bad with cause OVERFLOW.
No further data beat of that packet is delivered. The packet is ended by one
beat with TKEEP 0x00, TLAST, BAD and cause OVERFLOW, with SOP when no beat
of the packet was delivered. That end beat waits in a holding register until
the buffer has room. While it waits, no beat of a later packet is accepted.
Each later attempt that reaches the buffer meanwhile is counted in a
saturating 8-bit counter, and when room appears the held end goes first,
followed by one beat for each counted attempt (TKEEP 0x00, SOP, TLAST, BAD,
cause OVERFLOW). An attempt that reaches the buffer before the last counted
beat has entered it is counted too. Packet order is therefore kept, and
every attempt yields one packet, up to 255 waiting attempts.

Latency
-------

With TREADY high, every data bit appears on the data stream within 64 words
of the word that holds its sampling instant, counted from the capture edge
of that word to the edge at which its beat is transferred, in every zone and in both parts
of a split sector, when the zone table holds its reset values. The sampling
instant of bit *j* produced by word *w* is ``p_k`` of that word. A larger
DELAY adds its words to the latency, and so does a sector read with the
delay of the previous zone because the read gate was low for fewer than 12
words before it (section `Delay line`_), which adds the difference of the
two delays.

Registers
=========

Interrupts
----------

Each flag of IRQ_STATUS is set by one event, listed in the following table,
and cleared by writing 1 to it. When a set and a clear of one flag fall on
the same edge, the set wins. ``irq_o`` is high while any flag is set with its
IRQ_ENABLE bit. The OR is registered on ``clk_i`` and passed through a
two-flop ``pclk_i`` synchronizer, so ``irq_o`` follows a change within one
``clk_i`` and three ``pclk_i`` edges. While ``rst_ni`` is asserted the flags
and enables are zero and ``irq_o`` falls through the synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Flag
     - Set when
   * - PACKET
     - a packet is handed to the output buffer (PACKETS counts it)
   * - BAD
     - a packet with BAD is handed to the output buffer
   * - OVERFLOW
     - a beat is dropped at the full output buffer
   * - LOCK
     - loss of lock is declared (section `Loss of lock`_)
   * - SV_RESULT
     - a servo result is queued
   * - SV_DROP
     - a servo result is dropped

CAUSE_COUNTc for c = 1 to 5 counts the packets whose last beat, as the
framer hands it to the output buffer, carries cause *c*. CAUSE_COUNT6 counts
the packets that the output buffer makes bad with cause OVERFLOW, once per
packet. A packet handed over bad with cause *c* and then cut by the output
buffer counts in CAUSE_COUNTc and in CAUSE_COUNT6. BAD and BAD_PACKETS follow
the BAD bit as the framer hands the last beat to the output buffer, so a
packet that only the output buffer makes bad sets OVERFLOW and counts only
in CAUSE_COUNT6. Every beat turned away at the output buffer sets OVERFLOW,
including the counted beats of later attempts while an end beat waits. A
loss of lock declared at or after the end index of its attempt has no effect
and sets no flag. While ``preset_ni`` is asserted ``irq_o`` is low, and it
shows the flags again by the third ``pclk_i`` edge after the APB side leaves
reset.

A read of PACKETS, BAD_PACKETS, SV_DROPS or CAUSE_COUNTc on the edge of an
increment returns the value before it, and the increment is kept.

Register map
------------

Registers are 32 bits wide at byte offsets in the word-clock domain. The map
is given in the following table. Access types are RW (read and write) and RO
(read only). The flags of IRQ_STATUS and SV_CTRL.DROP are cleared by writing
1, and SV_CTRL.SWAP is set by writing 1. Every address not listed is
unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:0] 0x4E524443
   * - 0x004
     - CTRL
     - RW
     - [3:0] ZONE, [4] PRESET_MODE, [5] PRESET_ON_READ, [6] DC_EN,
       [7] AGC_EN, [8] ADAPT_EN, [10:9] POSTCODER
   * - 0x008
     - PHASE_PRESET
     - RW
     - [15:0] NCO phase at an attempt start in preset mode, UQ0.16 of a bit
   * - 0x00C
     - DC_CTRL
     - RW
     - [3:0] SHIFT, loop shift of the DC estimate
   * - 0x010
     - TARGET
     - RW
     - [2:0] F0, [6:4] F1, [10:8] F2, [14:12] F3 (each S2.0), [20:16] U
   * - 0x014
     - SYNC_PATTERN
     - RW
     - [31:0] mark pattern, first bit at [LENGTH-1]
   * - 0x018
     - SYNC_CTRL
     - RW
     - [5:0] LENGTH (8 to 32), [13:8] TOLERANCE
   * - 0x01C
     - SYNC_WIN
     - RW
     - [15:0] LO, [31:16] HI, mark start index relative to ``B``
   * - 0x020
     - SECTOR_BITS
     - RW
     - [19:0] data bits per sector (8 or more)
   * - 0x024
     - SPLIT_BITS
     - RW
     - [19:0] data bits before a wedge, zero for none
   * - 0x028
     - ACQ_BITS
     - RW
     - [15:0] bits in Acquire after the load
   * - 0x02C
     - PRE_TIMEOUT
     - RW
     - [7:0] correlation windows before NO_PREAMBLE
   * - 0x030
     - AGC_GAIN
     - RW
     - [7:0] KG, [12:8] EG, decision-directed gain; [23:16] KT, [28:24] ET,
       tone gain in Search (EG and ET unsigned)
   * - 0x034
     - LOCK_WORDS
     - RW
     - [7:0] words per loss-of-lock group
   * - 0x038
     - LOCK_THRESH
     - RW
     - [23:0] loss-of-lock threshold
   * - 0x03C
     - PHASE_ADJ
     - RW
     - [15:0] added to the required tone phase, UQ0.16 cycles
   * - 0x040 + 4i
     - EQ_TAPi
     - RW
     - [9:0] tap ``g_i`` (i = 0 to 9), S3.6, reads the live tap
   * - 0x068
     - FREQ_TOL
     - RW
     - [15:0] held-frequency tolerance at a load, step LSB (2^-22)
   * - 0x06C
     - EQ_CTRL
     - RW
     - [3:0] MAIN, the held tap (with the one after it), [11:8] STEP,
       adaptation step shift
   * - 0x080
     - STATUS
     - RO
     - [0] ATTEMPT, an attempt is open at the NCO, also while it is
       suspended in a wedge. [1] PACKET, the framer is
       inside a packet. [2] HOLD, an overflow end beat is waiting.
       [6:4] ACQ_STATE (0 Idle, 1 Preset, 2 Search, 3 Load, 4 Acquire,
       5 Track, 6 Wedge) of the word the NCO is processing. [7] FREQ_VALID.
       [8] LOAD_HELD. [9] LOAD_REFINED. [15:12] DELAY, the delay in use
       ``D_u``
   * - 0x084
     - NCO_STEP
     - RO
     - [23:0] step in use, UQ2.22
   * - 0x088
     - VGA_DC
     - RO
     - [7:0] VGA code, [31:16] DC estimate (S5.10)
   * - 0x08C
     - FREQ_INT
     - RO
     - [31:0] frequency integrator ``F``, S1.30
   * - 0x090
     - PACKETS
     - RO
     - [31:0] packets delivered to the skid buffer, wrapping
   * - 0x094
     - BAD_PACKETS
     - RO
     - [31:0] packets that the framer ends with BAD, wrapping (a packet that
       the output buffer makes bad is counted in CAUSE_COUNT6 only)
   * - 0x098
     - LOAD_PHASE
     - RO
     - [23:0] phase ``P`` of the last load, preset or preamble, UQ2.22
   * - 0x09C
     - LOAD_MAG
     - RO
     - [23:0] magnitude of the last window of the last preamble load
   * - 0x0A0
     - IRQ_STATUS
     - RW
     - Event flags, each set by its event and cleared by writing 1: [0]
       PACKET, [1] BAD, [2] OVERFLOW, [3] LOCK, [4] SV_RESULT, [5] SV_DROP
       (section `Interrupts`_)
   * - 0x0A4
     - IRQ_ENABLE
     - RW
     - [5:0] enable of each IRQ_STATUS flag
   * - 0x0A8 + 4(c - 1)
     - CAUSE_COUNTc
     - RO
     - [31:0] bad packets with cause *c* (c = 1 to 6), wrapping
   * - 0x0C0
     - SV_CTRL
     - RW
     - [0] EN. [1] SWAP, write 1 to request a bank swap, reads 1 while
       pending, a write of 0 has no effect. [2] ACTIVE, the active bank
       (read only). [3] DROP, set when a servo result is dropped, cleared
       by writing 1 (a drop on the edge of the clear leaves it set)
   * - 0x0C4
     - SV_DROPS
     - RO
     - [31:0] servo results dropped, wrapping
   * - 0x0D0 + 4k
     - SV_MARKk
     - RW
     - [12:0] START, [20:16] LENGTH of clock-mark window *k* (k = 0 to 3)
   * - 0x0E0 + 4k
     - SV_BURSTk
     - RW
     - [12:0] START, [26:16] LENGTH of burst window *k* (A to D)
   * - 0x0F0
     - SV_PERIOD
     - RW
     - [4:0] burst template period ``P`` (shadow bank)
   * - 0x0F4
     - SV_PHASE_K
     - RW
     - [15:0] ``K_PHASE`` (shadow bank)
   * - 0x0F8
     - SV_BURST_K
     - RW
     - [15:0] ``K_BURST`` (shadow bank)
   * - 0x100 + 32z
     - ZONE_STEPz
     - RW
     - [23:0] step of zone z (z = 0 to 15), UQ2.22
   * - 0x104 + 32z
     - ZONE_CFGz
     - RW
     - [7:0] VGA preset, [8] WIN32 (windows of 32 samples, else 16),
       [15:12] WIN_COUNT, windows at a start, [19:16] RES_COUNT, windows at
       a resume (2 to 15 each), [27:24] DELAY, delay line words (0 to 12),
       [30:28] REFINE, windows of the load refinement (0 to 4)
   * - 0x108 + 32z
     - ZONE_TONEz
     - RW
     - [23:0] TONE_INC, UQ0.24 cycles per sample
   * - 0x10C + 32z
     - ZONE_ACQz
     - RW
     - [7:0] KP, [12:8] EP, [23:16] KI, [28:24] EI, acquisition gains
       (EP and EI signed)
   * - 0x110 + 32z
     - ZONE_TRKz
     - RW
     - [7:0] KP, [12:8] EP, [23:16] KI, [28:24] EI, tracking gains
       (EP and EI signed)
   * - 0x114 + 32z
     - ZONE_THRESHz
     - RW
     - [23:0] PRE_THRESH, window magnitude for a hit
   * - 0x118 + 32z
     - ZONE_TARGETz
     - RW
     - [23:0] TONE_TARGET, window magnitude at the right gain
   * - 0x300 + 4n
     - SV_WEIGHTn
     - RW
     - [9:0] phase weight ``v_n`` (n = 0 to 15), S9.0 (shadow bank)
   * - 0x340 + 4n
     - SV_TEMPLATEn
     - RW
     - [7:0] ``TI[n]``, [23:16] ``TQ[n]`` (n = 0 to 15), S7.0 (shadow bank)

The fields of one read of STATUS or VGA_DC need not come from the same edge.

The reset values are listed in the following table. Fields not listed reset
to zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Reset value
   * - CTRL.POSTCODER
     - 2 (1⊕D²)
   * - DC_CTRL.SHIFT
     - 8
   * - TARGET
     - PR4: F0 = 1, F2 = -1, U = 16
   * - SYNC_CTRL.LENGTH
     - 16
   * - SYNC_WIN
     - LO = 96, HI = 256
   * - SECTOR_BITS
     - 32768
   * - EQ_TAP3
     - 32
   * - ZONE_STEPz
     - ``floor(2^27 / (16 + z) + 0.5)``, the step of a 1.6 + 0.1z Gb/s zone
   * - ZONE_CFGz
     - VGA 128, WIN32 0, RES_COUNT 6, WIN_COUNT and DELAY per zone (table
       below)
   * - ZONE_ACQz, ZONE_TRKz
     - per zone (table below)
   * - FREQ_TOL
     - 512
   * - EQ_CTRL
     - MAIN 3, STEP 4
   * - ZONE_TONEz
     - ``floor(2^22·(16 + z)/32 + 0.5)``, a quarter of the zone's bit rate
   * - ACQ_BITS
     - 256
   * - PRE_TIMEOUT
     - 32
   * - LOCK_WORDS
     - 32
   * - LOCK_THRESH
     - 0xFFFFFF

The per-zone reset values are given in the following table. The loop gains
are those derived for the nine-slot loop, with their phase margins held for
the detector gains of both the PR4 and the EPR4 target at PW50/T 2.0 from
20 to 30 dB. The acquisition set scales the tracking proportional gain by
1.5 in zones 0 to 4 and by 1.25 in zones 5 to 15, and the derived
acquisition integral gain by 2 and 1.5, which widens the frequency pull-in
after a load with the phase margin held. The window counts and delays keep the load ahead of the sync
mark within the 64-word latency bound, and the refinement windows end
inside the preamble when the read gate rises 8 bits into it (by 1.1 samples
in zone 12, 1.6 in zone 9, 2.1 in zone 3 and more in the other zones).

.. list-table::
   :header-rows: 1
   :widths: 10 14 12 12 26 26

   * - Zone
     - WIN_COUNT
     - DELAY
     - REFINE
     - ZONE_ACQz
     - ZONE_TRKz
   * - 0
     - 10
     - 5
     - 4
     - 0x1D8C1FAA
     - 0x008C00E3
   * - 1
     - 8
     - 2
     - 4
     - 0x1DC61F93
     - 0x00C600C4
   * - 2
     - 8
     - 4
     - 4
     - 0x1DC91F84
     - 0x00C900B0
   * - 3
     - 8
     - 5
     - 4
     - 0x1DC000E0
     - 0x00C00095
   * - 4
     - 8
     - 6
     - 3
     - 0x1DBA00BF
     - 0x00BA01FF
   * - 5
     - 7
     - 7
     - 3
     - 0x1EF600BC
     - 0x1F920096
   * - 6
     - 7
     - 7
     - 3
     - 0x1EEA009E
     - 0x1F8A01FC
   * - 7
     - 7
     - 8
     - 2
     - 0x1ED2008E
     - 0x00FA01E3
   * - 8
     - 7
     - 9
     - 2
     - 0x1ED201FD
     - 0x00FB01CA
   * - 9
     - 7
     - 9
     - 2
     - 0x1E9801F6
     - 0x1F8201C5
   * - 10
     - 6
     - 10
     - 2
     - 0x1EA701C8
     - 0x00C701A0
   * - 11
     - 6
     - 10
     - 2
     - 0x1E9701B3
     - 0x00B2018F
   * - 12
     - 6
     - 11
     - 2
     - 0x1FF501AF
     - 0x00D1018C
   * - 13
     - 6
     - 11
     - 1
     - 0x1FF30191
     - 0x009002E8
   * - 14
     - 6
     - 12
     - 1
     - 0x1FCF0195
     - 0x00B202EF
   * - 15
     - 6
     - 12
     - 1
     - 0x1FE602F4
     - 0x008902C3

With these delays the NCO first reflects the phase error of a word 9 +
DELAY words after its capture edge (section `Loop filter and NCO step`_),
which is 14, 11, 13, 14, 15, 16, 16, 17, 18, 18, 19, 19, 20, 20, 21 and 21
words in zones 0 to 15.

A write to a register whose field a unit has latched (SECTOR_BITS,
SPLIT_BITS, the sync settings, the zone at an attempt start, the servo
windows at a wedge) applies from the next attempt or wedge. Other fields
apply within a few words of the write. A write of a bank register while a
swap is pending completes with PSLVERR (section `Weight banks`_).
