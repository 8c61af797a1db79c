Mixer and CIC front end
=======================

The front end (``mbt_frontend``) turns the four real IF channels into eight
decimated baseband lanes. One 48-bit NCO drives a quarter-wave sine unit whose
cosine and negated sine feed four mixers, so every channel is mixed with the
same carrier. Each of the eight lanes (lane 2c is channel c in-phase, lane 2c+1
its quadrature) has its own five-stage CIC integrator chain running at the
full 600 MHz rate. A single comb engine, shared by all lanes, finishes the CIC
and applies the host gain correction.

Everything runs on ``clk_i``. In this document clock ``n`` means the clock in
which a value is present on a port, and ``v[n]`` is ``adc_valid_i`` in clock
``n``. The ADC sample of clock ``n`` is the sample presented on ``adc_data_i``
in that clock.

Ports
-----

==================  ====  ==================  ==========================================
Port                Dir   Type                Use
==================  ====  ==================  ==========================================
``clk_i``           in    logic               600 MHz sample clock
``rst_ni``          in    logic               asynchronous reset, active low
``flush_i``         in    logic               restart the CIC (see Flush and reset)
``cfg_i``           in    frontend_cfg_t      ratio, shift, gain, phase word, limits
``adc_valid_i``     in    logic               one sample per channel in this clock
``adc_data_i``      in    adc_word_t [3:0]    14-bit samples, left justified
``nco_cmd_i``       in    nco_cmd_t           frequency and rate writes
``nco_status_o``    out   nco_status_t        frequency, rate, clamp and gap pulses
``nco_phase_o``     out   logic [47:0]        phase of the sample entering the mixers
``lane_o``          out   lane_sample_t       CIC output stream, one lane per clock
``sat_o``           out   sat_flags_t         ``mixer``, ``cic_comb``, ``cic_gain`` pulses
==================  ====  ==================  ==========================================

The other bits of ``sat_o`` are always zero.

NCO
---

Number formats
~~~~~~~~~~~~~~

=================  ======  ==============================================
Quantity           Bits    Meaning
=================  ======  ==============================================
phase ``phi``      48      cycles times 2^48, unsigned, modulo 2^48
frequency ``f``    64      48.16 two's complement, 600 MHz / 2^48 per
                           integer LSB, modulo 2^64
rate ``r``         32      two's complement, 2^-16 integer frequency LSB
                           per sample, modulo 2^32
phase word         24      added to ``phi[47:24]``, modulo 2^24
=================  ======  ==============================================

Update rule
~~~~~~~~~~~

Let ``f[n]``, ``r[n]`` and ``phi[n]`` be the frequency, rate and accumulator
phase that belong to the ADC sample of clock ``n``. With no write the NCO
follows

.. code-block:: text

   phi[n+1] = phi[n] + v[n] * floor(f[n] / 2^16)     (mod 2^48)
   f[n+1]   = f[n]   + v[n] * r[n]                    (mod 2^64)
   r[n+1]   = r[n]

so the NCO only steps on valid samples. The phase of a valid sample differs
from the phase of the previous valid sample by the integer part of the
previous sample's frequency. A clock with ``adc_valid_i`` low holds all three
and pulses ``nco_status_o.valid_gap`` two clocks later. Clocks in reset never
cause a pulse.

The phase that drives the sine unit is

.. code-block:: text

   theta[n] = phi[n] + (P << 24)     (mod 2^48)

where ``P`` is ``cfg_i.phase_word`` as sampled in clock ``n+2``. A phase-word
change is the only way to step the phase.

Writes
~~~~~~

A write is ``nco_cmd_i`` with ``valid`` high in clock ``k``. It decides
``f[k+1]`` and ``r[k+1]``, so the sample of clock ``k+1`` is the first one to
step with the new values. The rate used for the step into ``f[k+1]`` is always
the old ``r[k]``.

============  ==========  ===============================================
Field         Mode        Result
============  ==========  ===============================================
``freq_en``   NCO_LOAD    ``f[k+1] = freq``
``freq_en``   NCO_ADD     ``f[k+1] = f[k] + v[k]*r[k] + freq``
``rate_en``   NCO_LOAD    ``r[k+1] = rate``
``rate_en``   NCO_ADD     ``r[k+1] = r[k] + rate``
============  ==========  ===============================================

A field whose enable is low follows the update rule. Writes never touch
``phi``, which is why a retune is phase continuous. Writes in consecutive
clocks are all applied, each one to its own clock.

Inside the NCO the 64-bit frequency, the 32-bit rate and the 48-bit phase are
carry-skewed chains of chunks of at most 24 bits, one clock apart. A write is
skewed the same way, so every chunk takes it for the same sample. None of this
is visible at the ports.

Tracking-limit clamp
~~~~~~~~~~~~~~~~~~~~

The clamp keeps the frequency inside ``cfg_i.limit_lo`` and
``cfg_i.limit_hi`` in every state. It compares the frequency a few clocks
late against a trip point 2^36 frequency units (2^20 integer LSB, about
2.2 Hz) inside each limit. All values are signed 64-bit numbers.

===========  ==================================  ==========================
Side         Trips when                          Value loaded
===========  ==================================  ==========================
high         ``f[m] >= limit_hi - 2^36``         ``limit_hi - 2^37``
low          ``f[m] <= limit_lo + 2^36``         ``limit_lo + 2^37``
===========  ==================================  ==========================

When ``f[m]`` trips, the NCO acts as if a write had arrived in clock ``m+4``
that loads the value above and loads a zero rate. The high side wins if both
sides trip. The host must keep ``limit_lo + 2^39 <= limit_hi`` at all times
(the reset values meet it), and keep every limit it writes at least 2^38 away
from the ends of the 64-bit range. That margin keeps a frequency that has run
past a written limit, and that the late compare has not yet pulled back, from
wrapping round the end of the range, where it would be compared on the wrong
side and the clamp would load the other limit. The rule is for written limits
only. The reset values (``0x8000000000000000`` and ``0x7FFFFFFFFFFFFFFF``) are
the ends of the range themselves. A frequency that wraps there lands at the
other end, which is the same frequency because +fs/2 and -fs/2 are one
frequency, and a trip at either end only loads a value 2^37 units (about
4.4 Hz) inside it, so the reset limits are safe.

The trip point lies 2^36 units inside the limit, and 2^36 is more than the
largest rate (2^31 units per sample) times the five steps between ``f[m]``
and the load. A rate ramp therefore never carries the frequency past
a limit. An add write can still jump past a limit. The clamp then pulls the
frequency back five samples later, and the writers must clamp what they write
to avoid it.

The loaded value sits 2^36 units inside the trip point, so a clamped
NCO with zero rate does not trip again and the clamp can be released. A trip
is discarded when it comes from a frequency older than the latest frequency
write. Exactly, the trip from ``f[m]`` is dropped if a frequency write
(``freq_en`` from ``nco_cmd_i``, or an earlier clamp load) was applied in any
clock from ``m`` to ``m+4``. In the shared clock ``m+4`` the port write wins
and the clamp is dropped. This rule gives the following behaviour.

* After a clamp, a write of an in-range frequency is kept and never undone by
  a comparison made before it.
* A later rate that drives the frequency outward again trips the clamp again.
* A rate-only write in the clock where a clamp load is applied is discarded,
  because the clamp zeroes the rate.

``nco_status_o.clamp_hit`` pulses in the clock in which
``nco_status_o.freq`` first shows the loaded value. A change of the limits
takes effect within three clocks, and no trip is taken in the first four
clocks after reset.

Status
~~~~~~

``nco_status_o.freq`` and ``nco_status_o.rate`` in clock ``n`` are ``f[n-4]``
and ``r[n-4]``. A write in clock ``k`` therefore shows up in clock ``k+5``.

Sine and cosine
---------------

The sine unit turns the top 24 bits of ``theta`` into a cosine and a negated
sine of 22 bits, two's complement. A quarter-wave table of 512 entries,
sampled at the middle of each interval, gives the sine ``S`` and cosine ``C``
of the interval centre. The residual angle ``d`` from the centre corrects both
to first order, with sin(a+d) = S + dC and cos(a+d) = C - dS. The table
entries carry three guard bits below the output LSB, the correction product
is kept exact, and the sum is rounded once at the end. The quadrant is folded
in after the rounding.

The table holds unsigned 24-bit entries, generated by
``rtl/frontend/gen_sine_table.py``.

.. code-block:: text

   A    = 2^21 - 20
   T[k] = round(8 * A * sin(pi/2 * (k + 0.5) / 512)),   k = 0 .. 511

``round`` is to the nearest integer. No entry lies within 10^-3 of a tie (the
generator checks this), so any double-precision evaluation gives the same
table. ``T[0]`` is 25736 and ``T[511]`` is 16777036.

Each ``theta`` is split into a quadrant, a table address and a 13-bit
residual. The cosine of the interval centre is read from the mirrored address
of the same table. Every right shift below is a floor (arithmetic shift), and
every product and sum is exact.

.. code-block:: text

   q  = theta[47:46]
   a  = theta[45:37]
   ds = theta[36:24] - 4096               signed, -4096 .. 4095
   dr = (ds * 3217 + 256) >> 9            residual angle, units of 2^-24 rad
   S  = T[a]
   C  = T[511 - a]
   s1 = (S * 2^24 + dr * C + 2^26) >> 27
   c1 = (C * 2^24 - dr * S + 2^26) >> 27

The constant 3217 is pi times 2^10, rounded, so ``dr`` lies in -25736 to
25730. The products ``dr * C`` and ``dr * S`` carry 24 fraction bits below the
table LSB and are added to the table entry without any rounding. The only
rounding is the final one, which drops 27 bits (24 product fraction bits and
the three guard bits) and rounds half up. Because ``s1`` and ``c1`` are
never negative and the sign is applied afterwards, the rounding is symmetric
about zero at the output.

Over every address and residual ``s1`` and ``c1`` lie in 0 to 2^21 - 16, which
the generator checks exhaustively. No clipping is needed, and every negation
below fits in 22 bits.

=====  ===========  ============
``q``  cos          -sin
=====  ===========  ============
0      ``c1``       ``-s1``
1      ``-s1``      ``-c1``
2      ``-c1``      ``s1``
3      ``s1``       ``c1``
=====  ===========  ============

The mixers receive ``cos`` and ``-sin`` in the same clock.

Error budget
~~~~~~~~~~~~

The spur target is 110 dB below a full-scale tone for every frequency and
phase word. We bound the spurs from the peak error ``E`` of each output
against an ideal tone. Errors that only scale the amplitude or shift the
phase by a constant add to the carrier and create no spur, so the ideal tone
is taken with amplitude A(1 + h^2/4), where h = pi/2048 is the largest
residual angle, and with half of the truncated phase step added.

===============================  ======================  ============
Source                           Peak                    Output LSB
===============================  ======================  ============
final rounding                   1/2 LSB                 0.500
table entry ``S``                1/16 LSB                0.063
residual angle ``dr``            A * 2^-25 rad           0.063
constant 3217 for pi * 2^10      A * h * 2.8e-6          0.009
phase below ``theta[24]``        A * pi * 2^-24 rad      0.393
second-order term d^2/2 * S      A * h^2/4               1.234
third-order terms                A * 5h^3/12             0.003
total ``E``                                              2.264
===============================  ======================  ============

The error of ``C`` enters only through ``d * C`` and is below 10^-4 LSB. The
second-order term that the first-order correction leaves is -d^2/2 times
``S`` (or ``C``), which lies between 0 and -A * h^2/2. Against the ideal
amplitude A(1 + h^2/4) it is centred, so its peak is A * h^2/4, about 0.59
parts per million of full scale. The third-order terms are the d^3/6 of the
series and the amplitude change times the first-order correction.

A tone whose period is N samples repeats the same N errors, and its spectrum
has lines only at multiples of 1/N. A line is the average of the errors
times unit phasors, so its magnitude is at most ``E``. The carrier of a real
tone of amplitude A shows A/2 in the same line, so the worst spur is

.. code-block:: text

   spur <= 2 * E / A = 2 * 2.264 / (2^21 - 20) = 2.16e-6,   that is -113.3 dBc

on the cosine alone and also on the complex output. A tone with a long period
spreads the same error over many lines and stays far below this bound.

The bound fixes the widths, and it is why the sine is wider than the 18 bits
that the requirements name. The second-order term is set by the 512-entry
table and stays at 0.59 parts per million whatever the output width, while
the rounding term halves with each output bit. With a 19-bit output the bound
is -105.2 dBc, with 20 bits -108.9 dBc and with 21 bits -111.6 dBc. The
narrowest output that clears 110 dBc by 3 dB has 22 bits. Three guard bits keep
the table term at 1/16 LSB, and the sum of a 24-bit entry and the correction
then fits a 24-bit adder. The 13-bit residual keeps the phase truncation at
0.39 LSB. An 11-bit residual would leave 1.57 LSB there, and the bound would
miss the target.

The front-end testbench measures the spurs of the sine unit on
``nco_phase_o`` with a Kaiser-windowed FFT (``make test-frontend``). The
measured levels sit 10 dB or more below the bound, which assumes that every
error of a period lines up with one spectral line.

==================================  ================  ==============
Test                                Word              Worst spur
==================================  ================  ==============
``spur_typical``                    74.07 MHz         -132.4 dBc
``spur_worst``                      200 MHz, offset   -125.2 dBc
``spur_worst_cos``                  120 MHz, offset   -125.0 dBc
``spur_fs12``                       50 MHz            -130.9 dBc
``spur_search_fs3``                 162 phase words   -125.2 dBc
``spur_search_fs5``                 162 phase words   -124.8 dBc
``spur_search_fs8``                 162 phase words   -129.9 dBc
``spur_search_fs12``                162 phase words   -123.4 dBc
==================================  ================  ==============

Each figure is the larger of the complex output and the cosine alone.

Mixers
------

Each channel's sample is ``x = adc_data_i[c] >>> 2`` (14 bits, signed). The
mixer forms the exact products ``x * cos`` and ``x * (-sin)`` (36 bits) and
reduces them to 18 bits by convergent rounding (half to even) of 17 bits with
saturation. The sine is 22 bits wide only for the spur budget above, and the
mixers take the full word into their two-stage multiplies so that no second
rounding of the sine is added. The rule ``rs`` below is the one of the shared
rounding unit, and is used by every rounding point of the front end.

.. code-block:: text

   k          = floor(v / 2^b)
   up         = 1 if v - k * 2^b is above 2^(b-1), or equal to it with k odd, else 0
   rs(v, b, w) = -2^(w-1)        flag   if k < -2^(w-1)
                 2^(w-1) - 1     flag   if k > 2^(w-1) - 1, or k = 2^(w-1) - 1 and up = 1
                 k + up                 otherwise

   I = rs(x * cos, 17, 18)
   Q = rs(x * (-sin), 17, 18)

Because the cosine and sine never exceed 2^21 - 16 in magnitude, the largest
product, -2^13 times -(2^21 - 16), is exactly (2^17 - 1) * 2^17, and
``sat_o.mixer`` cannot be raised. The flag is kept for the set flags.

CIC decimator
-------------

Integrators
~~~~~~~~~~~

Each lane has five integrators, differential delay one, pruned by Hogenauer's
method for R = 1000, 18-bit input and 24-bit output. Every stage keeps bits
[67:LSB] of a 68-bit word and wraps modulo 2^width.

=======  ===========  =====  =====
Stage    Name         LSB    Width
=======  ===========  =====  =====
1        integrator   0      68
2        integrator   7      61
3        integrator   17     51
4        integrator   25     43
5        integrator   34     34
6        comb         38     30
7        comb         39     29
8        comb         40     28
9        comb         41     27
10       comb         41     27
out      rounding     44     24
=======  ===========  =====  =====

Let ``x[i]`` be the 18-bit mixer output of the lane for the i-th valid ADC
sample since reset or flush (i = 0, 1, ...), and ``s = cfg_i.cic_shift``.
Each stage takes the previous stage's value, shifted right to its own LSB.

.. code-block:: text

   u[i]  = x[i] * 2^s                               (mod 2^68)
   I1[i] = I1[i-1] + u[i]                           (mod 2^68)
   I2[i] = I2[i-1] + (I1[i] >> 7)                   (mod 2^61)
   I3[i] = I3[i-1] + (I2[i] >> 10)                  (mod 2^51)
   I4[i] = I4[i-1] + (I3[i] >> 8)                   (mod 2^43)
   I5[i] = I5[i-1] + (I4[i] >> 9)                   (mod 2^34)

Each register is read as a signed number of its own width before the shift,
and every ``I`` starts at zero.

Decimation and combs
~~~~~~~~~~~~~~~~~~~~

With ``R = cfg_i.cic_ratio``, output ``j`` (j = 0, 1, ...) takes
``y[j] = I5[(j+1)R - 1]``, that is every R-th valid sample counted from the
first valid sample after reset or flush. The combs then run on the taken
values, every delay starting at zero.

.. code-block:: text

   x6[j] = y[j] >> 4       c6[j]  = x6[j]  - x6[j-1]      (mod 2^30)
   x7[j] = c6[j] >> 1      c7[j]  = x7[j]  - x7[j-1]      (mod 2^29)
   x8[j] = c7[j] >> 1      c8[j]  = x8[j]  - x8[j-1]      (mod 2^28)
   x9[j] = c8[j] >> 1      c9[j]  = x9[j]  - x9[j-1]      (mod 2^27)
   x10[j] = c9[j]          c10[j] = x10[j] - x10[j-1]     (mod 2^27)

   o[j]    = rs(c10[j], 3, 24)                     flag cic_comb
   lane[j] = rs(o[j] * cfg_i.cic_gain, 17, 24)     flag cic_gain

``cfg_i.cic_gain`` is unsigned 1.17.

Host settings
~~~~~~~~~~~~~

The CIC gain is R^5 and the pre-shift brings it to just below 2^50 for every
ratio, so the signal always lands on the same output bits. The gain then trims
the rest.

.. code-block:: text

   cic_shift = largest s with 2^s * R^5 <= 2^50    (s = 30 at R = 16, 0 at R = 1000)
   cic_gain  = round(2^(67 - cic_shift) / R^5)     (2^17 <= cic_gain < 2^18)

With these settings the front end has a DC gain of 64 from the mixer output to
the lane output, so an 18-bit full-scale value lands on the top of the 24-bit
lane word. A full-scale ADC tone mixed to near zero gives about half of full
scale, because the real tone splits into two halves. For example, R = 100
gives ``cic_shift = 16`` and ``cic_gain = round(2^51 / 10^10) = 225180``.
A ratio outside 16 to 1000, or a shift larger than the formula, would wrap
the integrators without a flag, so COMMIT refuses both (checks ``RATIO`` and
``CIC_SHIFT`` in :doc:`interface`). A smaller shift is legal and only costs
resolution.

Output stream and timing
------------------------

For each output ``j`` the eight lanes come out on eight consecutive clocks in
the order 0 to 7, each with ``lane_o.valid`` high and ``lane_o.lane`` set.
If the last sample of the decimation window (sample ``(j+1)R - 1``) is the ADC
sample of clock ``n``, lane ``L`` appears on ``lane_o`` in clock ``n + 36 + L``.

==============================================  =========
Path                                            Clocks
==============================================  =========
ADC sample to ``nco_phase_o`` (its ``theta``)   10
ADC sample to mixer output                      14
last ADC sample of a window to lane 0           36
``nco_cmd_i`` to ``nco_status_o``               5
==============================================  =========

``nco_phase_o`` in clock ``n`` is ``theta[n-10]``, the phase of the sample
then entering the mixers.

The comb engine takes at most one lane per clock. Each lane sample costs five
comb subtractions and one 24 x 18 gain multiply, so the engine's peak is five
subtractions and one multiply per clock. The worst case is R = 16, where 8
lanes at 37.5 MS/s give 300 MS/s, half the clock rate, and the engine is busy
8 clocks out of every 16.

Flush and reset
---------------

``flush_i`` in clock ``t`` restarts the CIC as if from reset. The ADC sample of
clock ``t+1`` is the first one integrated from cleared integrators and a
cleared decimation counter, and the comb delays are zero for the first output
after the flush. No lane sample appears on ``lane_o`` from clock ``t+1`` until
the first output of the new run, so lane samples still inside the front end
are dropped. A burst cut short by a flush is never resumed. The NCO keeps
running and ``flush_i`` does not change any NCO value.

Reset clears every register, so after reset the NCO has zero phase, frequency
and rate and the CIC starts as after a flush.

A change of ``cic_ratio``, ``cic_shift`` or ``cic_gain`` must come with a
flush. A retune in the middle of a decimation touches only the NCO and never
the CIC state or the decimation counter.

Assertions
----------

The RTL carries concurrent assertions for these rules.

===================================  ==============================================
Module                               Property
===================================  ==============================================
``mbt_nco``                          each phase step equals the previous frequency
                                     word unless the phase word changed
``mbt_nco``                          a clamp never acts on a frequency older than
                                     the latest write, and it loads the value and
                                     a zero rate
``mbt_nco``                          with ordered limits the loaded value never
                                     trips again, so the clamp releases
``mbt_mixer``, ``mbt_cic_comb``      every saturation raises its flag
``mbt_cic_comb``                     lanes leave in order 0 to 7 on consecutive
                                     clocks, and a new burst never overlaps one in
                                     progress
``mbt_cic_comb``                     a comb delay read a clock ahead equals the
                                     delay when its job uses it
``mbt_sincos``                       ``s1`` and ``c1`` lie in 0 to 2^21 - 16, and
                                     the negated residual angle equals ``-dr``
``mbt_prefix_add``                   every sum equals ``a + b + carry`` (an
                                     immediate assertion, since the adder has no
                                     clock)
===================================  ==============================================
