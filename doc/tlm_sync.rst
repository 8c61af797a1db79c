Symbol synchronization
======================

The symbol-synchronization units sit between the decimation chain and the
carrier loop of the telemetry demodulator. The AGC scales each 24-bit chain
sample to 16 bits with one log2 gain for I and Q. The matched filter and the
band-edge filters both take the AGC output. The matched-filter output feeds the
AGC detector and the timing loop, and the band-edge filters give the frequency
error of the FLL. The timing loop runs a modulo-1 NCO on the matched-filter
samples, interpolates with a cubic Farrow filter and closes a Gardner loop, so
that it delivers two interpolants per symbol, on-time and mid-symbol in turn.

.. code-block:: text

   tlm_chain_sample_t --> mbt_tlm_agc --+--> mbt_tlm_mf --+--> mbt_tlm_timing --> tlm_interp_t
                             ^          |                 |
                             |          |                 |  mf_i (detector)
                             +----------|-----------------+
                                        +--> mbt_tlm_band_edge --> tlm_be_error_t

Conventions used on this page: ``>>>`` is an arithmetic shift right, which
rounds towards minus infinity, and ``floor`` means the same. ``rhe(v / 2^s)``
is v divided by 2^s and rounded to the nearest integer, ties to even.
``sat16`` limits to [-32768, 32767] and ``sat24`` to [-2^23, 2^23 - 1]. Every
sample counter and history restarts at reset and at ``clear_i``, and a sample
older than the first one after a clear reads as zero. Every unit handles both
lanes (I in ``re``, Q in ``im``) with the same arithmetic. W is the nominal
timing step ``cfg_i.step / 2^32`` and sps = 2 / W is the number of
matched-filter samples per symbol.

AGC
---

Gain application
~~~~~~~~~~~~~~~~

The gain G is the log2 of the amplitude gain, signed Q8.8 (``gain_o``). We
split it into a mantissa and a shift, the same way the receiver's AGC does:
``gm = E[G[7:0]]`` with the receiver's antilog table
``E[j] = round(2^17 * 2^(j/256))`` (18-bit unsigned, half away from zero), and
``gs = G >>> 8``. Each component x of a chain sample (24-bit) becomes

``y = sat16(rhe(x * gm / 2^(25 - gs)))``

so G = 0 keeps the top 16 bits of the 24-bit word, rounded. ``sat_o`` pulses
for one clock with ``sample_o.valid`` when either component was limited. The
gain is latched when a sample enters, and I and Q pass one after the other
through one multiplier. ``sample_o`` keeps the order and spacing of
``sample_i``. The chain flags in ``sample_i.flags`` are not passed on.

G always lies in [GAIN_MIN, GAIN_HI] with GAIN_MIN = -8.0 (-2048) and
GAIN_HI = min(``gain_max``, 6143), which is 23.996. A ``gain_max`` below
GAIN_MIN is treated as GAIN_MIN.

Detector
~~~~~~~~

The detector measures the mean power of the matched-filter output, taken from
``mf_i``. For every ``mf_i.valid`` it adds ``q = re^2 + im^2`` into a block sum
Q. A block holds 2^b samples, b = ``block_log2`` (0 to 15), and blocks follow
each other without a gap. The power of a block in log2, signed Q8.8, is

``P = 256 n + ((f + 128) >> 8) - 256 b``

where n and f are the integer part and the 16-bit fraction of log2(Q) from the
receiver's log2 unit (``mbt_log2``, table interpolation, worst error about
5e-5). A zero Q gives ``P = -256 b``. For example a full-scale square wave on
both lanes (q = 2^31 every sample) gives P = 31.0 (0x1F00), and an output with
an rms of 2^13 per component gives P = 27.0.

Loop
~~~~

At the end of every block, if ``run_i`` is high and ``hold_i`` low, the gain
moves by

.. code-block:: text

   G' = G + ((target - P) >>> (loop_shift + 1))
   G  = G' limited to [GAIN_MIN, GAIN_HI]

and ``limit_o`` pulses for one clock if G' was limited. The extra shift turns a
power error into an amplitude step, so the loop gain per block is
2^-loop_shift. A block that ends while ``run_i`` is low or ``hold_i`` is high
is dropped and the gain stays. ``clear_i`` loads ``gain_init`` (limited the same
way) and restarts the block, and takes priority over an update in the same
clock. After reset G is 0.

The loop sees its own gain through the matched filter, whose 65 taps spread a
gain step over 65 samples. We recommend b of 6 or more, so that a block is
longer than the filter, and ``loop_shift`` of 1 or more. The time constant is
then about 2^(b + loop_shift) matched-filter samples.

The AGC levels signal plus noise. A target of 26.0 (``0x1A00``) puts the rms
of each component at 2^12.5 (5,793 LSB), 15 dB below full scale, which leaves
room for the peaks of a 65-tap matched-filter output at 0 dB Es/N0. The
on-time signal power that the Gardner and Costas detectors see falls with
Es/N0 as Es / (Es + N0 * sps) per sample before the matched filter and as
Es / (Es + N0) after it.

Matched filter
--------------

The matched filter has 65 taps with even symmetry, ``h[64 - k] = h[k]``, and
the host writes h[0] to h[32] as signed Q1.17 (``coef_i[k]``). For every input
sample x[n] it gives, per component,

``y[n] = sat16(rhe(sum(k = 0..64, h[k] x[n - k]) / 2^17))``

with one output per input (no decimation). The sum is exact (48-bit
accumulator). ``sat_o`` pulses with ``sample_o.valid`` when either component
was limited. ``clear_i`` empties the history, and an output already in
progress still leaves.

The history sits in a 128-word one-port RAM, one 32-bit word per complex
sample. An input sample is written in the clock it arrives, and then 66
reads fetch the pairs x[n - k] and x[n - 64 + k] for k = 0 to 32 (for k = 32
the second word is replaced by zero). The pair is added per component into a
17-bit value and multiplied by h[k]. One multiply-accumulate unit (the
decimation chain's ``mbt_decim_mac`` with two interleaved sums) takes the I
product and the Q product of each tap in turn, so a sample takes 66 product
clocks and 67 clocks of RAM access. Inputs must be at least ``MF_SPACING`` = 76
clocks apart, which R 2^H >= 38 always meets (600 MHz / 7.9 MSPS).

The recommended taps are a root-raised cosine of the link's roll-off at the
matched-filter rate, truncated to 65 taps and scaled to unit energy
(``sum(h^2) = 1``), so white noise keeps its power. At 8 samples per symbol and
roll-off 0.35 the largest tap is then about 0.38.

Band-edge frequency detector
----------------------------

Filters
~~~~~~~

Two complex 33-tap filters look at the two edges of the signal spectrum. The
upper filter has taps ``c[k] = (be_re[k] + j be_im[k]) / 2^17`` (signed Q1.17)
and the lower filter their conjugates. Both run on the AGC output, and an
output is computed on every fourth input sample (BE_DECIM = 4), the fourth,
eighth and so on after a clear. We compute four real sums per output, each
over k = 0 to 32 with x[n - k] from the last 33 inputs:

.. code-block:: text

   A_re = sat16(rhe(sum(be_re[k] x_re[n - k]) / 2^17))
   A_im = sat16(rhe(sum(be_re[k] x_im[n - k]) / 2^17))
   B_re = sat16(rhe(sum(be_im[k] x_re[n - k]) / 2^17))
   B_im = sat16(rhe(sum(be_im[k] x_im[n - k]) / 2^17))

The upper output is U = A + jB and the lower one L = A - jB, so

``|U|^2 - |L|^2 = 4 d`` with ``d = A_im B_re - A_re B_im``

and the unit never forms U or L. The four sums share their own one-port RAM of
64 words and their own multiply-accumulate unit with four interleaved sums,
one product per clock. An output takes 132 product clocks and fits within the
four input samples, also at the fastest rate.

Error
~~~~~

The error averages 2^c outputs (c = ``be_block_log2``, 0 to 15):

``error = sat24((D + 2^(c + 7)) >>> (c + 8))`` with D the exact sum of d over the block

which is the block mean of ``|U|^2 - |L|^2`` divided by 2^10, so that the
largest possible power difference (2^33) maps to full scale, and rounded to
the nearest integer (halves upwards). The FLL settles where the mean error is
zero, and a plain shift would read half an LSB low on average and leave the
FLL that much below the carrier. A clear restarts the block sum, also in the
middle of a block. The demodulator clears the unit on a load as well (see
:doc:`tlm_carrier`). ``error_o`` carries the error for one clock with
``valid``, once per block. A positive error means more power at the upper
edge, so the carrier lies above the NCO and the NCO frequency must rise.

Taps
~~~~

The host computes the taps from the roll-off alpha and sps. The prototype is
the sum of two sincs, whose spectrum is one half-cycle of a cosine over a band
alpha Rs wide, and it is shifted to the outer edge of the signal spectrum at
f_e = (1 + alpha) Rs / 2:

.. code-block:: text

   u[k]     = alpha (k - 16) / sps                          k = 0 .. 32
   b[k]     = sinc(u[k] - 1/2) + sinc(u[k] + 1/2)           sinc(x) = sin(pi x) / (pi x)
   g[k]     = b[k] / sum(b)
   phi[k]   = pi (1 + alpha) (k - 16) / sps
   be_re[k] = round(2^17 g[k] cos(phi[k]))
   be_im[k] = round(2^17 g[k] sin(phi[k]))

Rounding is half away from zero. The prototype has unit gain at its centre, so
U and L never exceed the input level by much. The taps satisfy
``be_re[32 - k] = be_re[k]`` and ``be_im[32 - k] = -be_im[k]``.

For alpha = 0.35 the taps k = 16 to 32 are:

====  ========  ========  ========  ========
k     4 sps re  4 sps im  8 sps re  8 sps im
====  ========  ========  ========  ========
16    7019      0         4651      0
17    3405      6080      4005      2348
18    -3563     5815      2256      4029
19    -6572     -258      -90       4576
20    -2836     -5567     -2361     3853
21    3246      -4858     -3921     2096
22    5356      422       -4355     -171
23    2032      4407      -3585     -2295
24    -2526     3477      -1880     -3689
25    -3697     -438      236       -4005
26    -1203     -2905     2151      -3219
27    1595      -2023     3348      -1624
28    2008      318       3549      279
29    528       1432      2782      1939
30    -693      811       1346      2920
31    -649      -129      -297      3019
32    -98       -302      -1674     2304
====  ========  ========  ========  ========

At 4 sps, for example, u[17] = 0.0875, b[17] = 1.2642, sum(b) = 23.78 and
phi[17] = 1.0603 rad, which gives 3405 and 6080.

S-curve
~~~~~~~

For a carrier offset df the mean power difference is
``E[|U|^2 - |L|^2] = S(df) P_in`` with P_in the mean power of the AGC output
per complex sample. The table gives S for the taps above and random QPSK
symbols, from a numerical evaluation of the filters on an ideal RRC signal.
S is odd in df, so the detector has no false-lock point, and it keeps its sign
over at least plus or minus Rs (the widest offset evaluated) at every listed
roll-off, which is the pull-in range. The expected error is
``S(df) P_in / 2^10``. At the AGC target of 26.0 and alpha = 0.35, 4 sps, a
carrier Rs/16 above the NCO gives an error near +1,200.

======  =====  ========================  ================  ==================
alpha   sps    slope dS/d(df/Rs) at 0    peak S at df/Rs   sign kept over
======  =====  ========================  ================  ==================
0.2     4      0.51                      0.13 at 0.45      +-1.0 Rs
0.35    4      0.29                      0.17 at 0.55      +-1.0 Rs
0.5     4      0.32                      0.26 at 0.88      +-1.0 Rs
1.0     4      0.33                      0.47 at 1.0       +-1.0 Rs
0.2     8      1.09                      0.24 at 0.75      +-1.0 Rs
0.35    8      0.56                      0.25 at 0.83      +-1.0 Rs
0.5     8      0.36                      0.27 at 0.85      +-1.0 Rs
1.0     8      0.32                      0.47 at 1.0       +-1.0 Rs
======  =====  ========================  ================  ==================

Timing loop
-----------

Timing NCO
~~~~~~~~~~

The timing NCO eta is an unsigned Q0.32 register, modulo 1. On every input
sample x[n] (``sample_i.valid``) the unit does, in this order:

.. code-block:: text

   s   = step + v                     v = loop output in force, see below
   if eta < s: an interpolant falls in this sample, mu = mu(eta)
   eta = (eta - s) mod 2^32

One NCO cycle is half a symbol, so interpolants come every 2 to 4 input
samples. With ``v = 0`` an interpolant falls every 1 / W samples exactly.

The fractional interval is mu = eta / W, formed with the host's reciprocal
``step_recip`` (1 / W, unsigned Q3.21, ``round(2^53 / step)``):

``mu = min(65535, floor(eta[31:8] * step_recip / 2^29))``, unsigned Q0.16

Because step_recip is the reciprocal of the nominal step, not of s, mu is off
by the relative size of v, at most 2,250 ppm at the recommended limits, which
moves an interpolant by less than 0.003 samples. A value of eta at or above W
(possible when v > 0) gives mu = 65535.

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

An interpolant found at sample n lies at the time n - 2 + mu, between x[n - 2]
and x[n - 1], and uses the four samples x[n - 3] to x[n] from a history of four
samples in flops. It is the cubic Lagrange polynomial through them, written
with the coefficients scaled by 6 and evaluated by Horner's rule in mu. Per
component:

.. code-block:: text

   v3 = -x[n-3] + 3 x[n-2] - 3 x[n-1] +   x[n]
   v2 =  3 x[n-3] - 6 x[n-2] + 3 x[n-1]
   v1 = -2 x[n-3] - 3 x[n-2] + 6 x[n-1] -   x[n]
   v0 =  6 x[n-2]
   t2 = v2 + floor(mu v3 / 2^16)
   t1 = v1 + floor(mu t2 / 2^16)
   Y  = v0 + floor(mu t1 / 2^16)
   y  = sat16(rhe(Y * 43691 / 2^18))

The three Horner products use one multiplier per component in turn, and the
last step divides by 6 (43691 = round(2^18 / 6)). Y fits 22 bits, so only y
can saturate, and a saturated interpolant pulses ``sat_o``. The fixed-point
steps add at most about half an LSB to the cubic interpolation.

Interpolants alternate between on-time and mid-symbol, starting with an
on-time one after a clear. ``interp_o`` carries each for one clock with
``valid``, ``on_time`` and the 16-bit complex value.

Gardner detector
~~~~~~~~~~~~~~~~

At every on-time interpolant y_k, with the mid-symbol interpolant m before it
and the on-time interpolant y_(k-1) before that, the error is

.. code-block:: text

   e_raw = m_re (y_re,k - y_re,k-1) + m_im (y_im,k - y_im,k-1)     exact, 34 bits
   e     = e_raw >>> 10                                             24 bits

The first on-time interpolant after a clear gives no error. e is positive when
the interpolants are late. Near lock the mean error is
``E[e] = K_g P_on tau / 2^10``, with tau the timing error in symbols, P_on the
mean on-time power ``E[|y_k|^2]`` and K_g the normalized S-curve slope below,
from a numerical evaluation with random QPSK symbols and raised-cosine pulses.
For a signal at the AGC target, P_on is the mean matched-filter power divided
by (1 - alpha/4).

======  ===========  ===========================
alpha   K_g          S-curve peak / P_on
======  ===========  ===========================
0.2     0.62         0.10
0.35    1.07         0.17
0.5     1.50         0.24
1.0     2.65         0.43
======  ===========  ===========================

Loop filter
~~~~~~~~~~~

The proportional-integral filter is updated once per Gardner error while
``run_i`` is high and ``hold_i`` low. The coefficients use the receiver's
register form, ``m = c[31:6]`` (26-bit two's complement) and ``s = c[5:0]``,
applied as ``P(c, e) = floor(m e / 2^s)``, so the value is m 2^-s in NCO LSBs
per error LSB. Both must be positive.

.. code-block:: text

   p   = P(kp, e) limited to [-prop_limit, prop_limit]
   nu' = nu + P(ki, e)
   nu  = nu' limited to [-int_limit, int_limit]
   v   = nu + p

nu is the integrator (Q0.32 step units, the same units as ``step``). ``sat_o``
pulses for one clock on an update where nu' or p was limited. ``flag_o`` is a
level, high while |nu| > ``int_flag``, and follows nu two clocks later.
``rate_offset_o`` is nu, sign-extended, so the symbol-rate offset is
``rate_offset_o / step`` (positive when the symbols arrive faster than
nominal).

The new v applies from the input sample after the one that produced the
on-time interpolant. While ``run_i`` is low or ``hold_i`` is high, the
proportional term is dropped (v = nu) and nu holds. ``clear_i`` zeroes eta, nu,
p, the four-sample history and the Gardner state.

Recommended limits, in the units of ``step``:

=============  ================  ===================================
Field          ppm of W          value for W = 0.5
=============  ================  ===================================
int_limit      250               round(250e-6 step) = 536,871
int_flag       200               429,497
prop_limit     2,000             4,294,967
=============  ================  ===================================

The integrator limit sits a little above the largest tracked offset of 200 ppm,
so the flag shows an offset at the edge of the range before the limit is hit.
The proportional path is limited only far outside it. A limit on the whole
output at the tracked offset would clip the Gardner noise on one side only,
and at low Eb/N0 the clipped part would walk the timing off by whole symbols. With the split limits the integrator holds the offset
and the proportional path keeps its zero-mean noise.

Loop design
~~~~~~~~~~~

Per symbol the loop is

.. code-block:: text

   tau_(k+1) = tau_k - v_k / (W 2^32)           (symbols)
   e_k       = Kd tau_k                         Kd = K_g P_on / 2^10

The loop output of update k applies from the next input sample, so it moves
the following on-time interpolant, and the loop has exactly the one update of
delay of the NCO. With ``K0 = 1 / (W 2^32)`` and the normalized gains
``Kp' = Kd K0 kp`` and ``Ki' = Kd K0 ki`` the characteristic polynomial is
``z^2 + (Kp' + Ki' - 2) z + (1 - Kp')``. The host picks Bn Ts (0.0005 to 0.01)
and the damping zeta (0.707) and uses the bilinear design:

.. code-block:: text

   theta = Bn Ts / (zeta + 1 / (4 zeta))
   Kp'   = 4 zeta theta / (1 + 2 zeta theta + theta^2)
   Ki'   = 4 theta^2 / (1 + 2 zeta theta + theta^2)
   kp    = Kp' W 2^32 / Kd
   ki    = Ki' W 2^32 / Kd

then writes m and s for each with the largest s that keeps |m| < 2^25. The
one update of delay is the NCO's own and is part of the polynomial above.
Compared with the continuous-time design the crossover at Bn Ts = 0.01 loses
about 2 degrees of phase margin, which we accept.

Example: alpha = 0.35, target 26.0, W = 0.5, Bn Ts = 0.01, zeta = 0.707. P_on
is 2^26 / 0.9125 = 7.35e7, Kd = 1.07 * 7.35e7 / 1024 = 76,700, theta =
0.009428, Kp' = 0.02640, Ki' = 3.52e-4, kp = 739 and ki = 9.86. At
Bn Ts = 0.0005, Kp' = 1.34e-3 and Ki' = 8.9e-7 (kp = 37.3, ki = 0.025).

Stability bound
~~~~~~~~~~~~~~~

The loop is stable for 0 < Kp' < 2, Ki' > 0 and 2 Kp' + Ki' < 4. COMMIT uses a
bound on each coefficient that implies these for every legal step and roll-off
at the configured AGC target. With T = ``target[15:8] + 1`` (the target power
rounded up to a whole log2 unit), the host values must satisfy

``0 < kp < 2^(38 - T)`` and ``0 < ki < 2^(38 - T)``

In register terms this is ``m > 0`` and ``m < 2^(s + 38 - T)`` for each
coefficient, always true on the upper side when s + 38 - T >= 25. The bound
follows from K_g <= 2.65, P_on <= 2^T / 0.75 and W >= 0.25, which give Kp' and
Ki' below 0.88 each. For the example above (T = 27) the limit is 2,048.

Symbol slip
~~~~~~~~~~~

The unit counts windows of 1,024 on-time interpolants. Over each window it
adds ``v - R`` on every input sample into an exact sum D, where R is nu at the
start of the window. D is the timing, in NCO cycles of 2^32, that the loop has
moved against a clock running at the rate it had at the start. At the end of a
window ``slip_o`` pulses for one clock if ``|D| >= 2^32``, half a symbol, and D
restarts from zero. Noise in lock moves D by about one percent of that. A slip
that spreads over two windows by equal halves can go unreported, and during
pull-in from a large offset the first windows report slips.

Ports
-----

=================  =====  =====================  ==============================================
Port               Dir    Type                   Notes
=================  =====  =====================  ==============================================
``mbt_tlm_agc``
clk_i, rst_ni      in     logic                  600 MHz, asynchronous active-low reset
cfg_i              in     tlm_agc_cfg_t
run_i, hold_i      in     logic                  levels
clear_i            in     logic                  pulse
sample_i           in     tlm_chain_sample_t     24-bit chain samples
mf_i               in     tlm_sample_t           matched-filter output, detector input
sample_o           out    tlm_sample_t           scaled samples
gain_o             out    signed [15:0]          G, signed Q8.8
limit_o            out    logic                  pulse
sat_o              out    logic                  pulse
``mbt_tlm_mf``
coef_i             in     [32:0][17:0]           h[0] to h[32], signed Q1.17
clear_i            in     logic                  pulse
sample_i           in     tlm_sample_t
sample_o           out    tlm_sample_t
sat_o              out    logic                  pulse
``mbt_tlm_band_edge``
cfg_i              in     tlm_filter_cfg_t       be_re, be_im, be_block_log2
clear_i            in     logic                  pulse
sample_i           in     tlm_sample_t           AGC output
error_o            out    tlm_be_error_t         one per block
``mbt_tlm_timing``
cfg_i              in     tlm_timing_cfg_t
run_i, hold_i      in     logic                  levels
clear_i            in     logic                  pulse
sample_i           in     tlm_sample_t           matched-filter output
interp_o           out    tlm_interp_t           on-time and mid-symbol
flag_o             out    logic                  level, abs(nu) > int_flag
sat_o              out    logic                  pulse
rate_offset_o      out    signed [31:0]          nu
slip_o             out    logic                  pulse
=================  =====  =====================  ==============================================

The ``be_block_log2`` of ``tlm_filter_cfg_t`` belongs to the band-edge unit,
and its ``mf_coef`` is wired to ``coef_i`` of the matched filter. Configuration
should change only together with ``clear_i``.

Latency
-------

=====================================================  =======================
Path                                                   Clocks
=====================================================  =======================
``sample_i.valid`` to ``sample_o.valid`` (AGC)         AGC_LATENCY = 10
``sample_i.valid`` to ``sample_o.valid`` (MF)          MF_LATENCY = 76
last ``mf_i`` of a block to the new ``gain_o``         GAIN_LATENCY = 17
``sample_i.valid`` to ``interp_o.valid`` (timing)      TIMING_LATENCY = 20
last input of a block to ``error_o.valid``             BE_LATENCY = 210 + writes
=====================================================  =======================

A latency of L means that an input valid in clock n gives an output valid in
clock n + L. The band-edge path is the one exception to a fixed latency,
because each input sample written while a band-edge output is computed delays
it by a clock. With inputs 76 clocks apart it is 213 clocks. The unit testbench
(``make test-tlm_sync``) measures these figures. The loop output of a timing
update is in force before the next input sample, which the assertion
``timing_update_in_time_a`` checks at the 76-clock spacing. An on-time interpolant found
at timing input n stands for the instant n - 2 + mu, so from the AGC input to
the on-time instant there are 32 samples of matched-filter delay and 2 - mu
samples of interpolator delay, and the value leaves AGC_LATENCY + MF_LATENCY +
TIMING_LATENCY clocks after the AGC input sample n.

Every unit needs its inputs at least ``MF_SPACING`` = 76 clocks apart, which
covers every legal setting. The assertions ``mf_spacing_a``,
``be_spacing_a``, ``agc_spacing_a`` and ``timing_spacing_a`` fire below it.

Assertions
----------

* Input spacing at every unit, as above.
* A limited integrator or output raises its pulse in the same clock as the
  result.
* The gain lies in [GAIN_MIN, GAIN_HI] and is constant while a sample is being
  scaled.
* A timing update completes before the next input sample.
* On-time and mid-symbol interpolants alternate.
