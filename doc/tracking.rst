Carrier tracking, AGC and lock
==============================

The tracking unit closes the carrier loop on channel 0. It sums M AGC-normalized
loop samples coherently, takes the angle of each sum with one pipelined CORDIC,
and runs either a frequency-locked loop (FLL) or a phase-locked loop (PLL) on
that angle. Each completed sum is one loop update, and every update in FLL or
PLL mode writes an absolute frequency and rate to the NCO. The NCO ramps at the
written rate until the next update, and the loop's own frequency state advances
by the same ramp, so the two never drift apart. The AGC sits in front of the
tracking unit. It measures the channel-0 carrier power from the same coherent
sums and scales all eight lanes of a set by one gain, so it never changes a
ratio between channels.

.. code-block:: text

   loop_set_t --> mbt_agc --> normalized set --> mbt_coherent_sum (ch 0)
                    ^                                  |
                    |            coh_sum_t (sum_o)     |
                    +----------------------------------+
                                                       v
                 mbt_discriminator (normalize, mbt_cordic, phase, frequency, cos)
                          |                 |                    |
                   mbt_fll_filter     mbt_pll_filter       mbt_lock_detect
                          \________________/
                                  |
                              nco_cmd_o (load mode, freq and rate)

Number formats use these conventions. An angle is a 24-bit two's complement
fraction of a turn, so the value ``a`` means ``a / 2^24`` turns and the range is
[-0.5, 0.5) turn. Frequencies are ``freq_t`` (48.16 fixed point, one integer
LSB is 600 MHz / 2^48, 2.13 uHz). Rates are ``rate_t`` (one LSB is 2^-16
frequency LSB per ADC sample, 0.0195 Hz/s). ``f_adc`` is 600 MHz. ``>>>`` is an
arithmetic shift right, which rounds towards minus infinity.

Coherent sum
------------

Channel 0 of every valid set (``set_i.valid``) is added into a complex sum. A sum
holds M = 2^k loop samples. The unit uses ``k = cfg_i.fll_sum_log2`` while the
mode is ``TRK_FLL`` and ``k = cfg_i.pll_sum_log2`` in every other mode. The value
of k, and the mode, are latched when a sum starts and hold for the whole sum, so
a change of M or of mode takes effect only on a sum boundary. The sum in
progress completes with the k it started with.

The sum is exact. Its real and imaginary parts are 40-bit two's complement
values (``SUM_W``), which holds 2^15 samples of 24 bits without overflow, so k
ranges from 0 to 15.

Every completed sum is sent on ``sum_o`` (``coh_sum_t``) for one clock, in every
mode, with ``sum_log2 = k``. The AGC and the C/N0 estimator take their input from
there. The sum counter restarts on ``ctrl_i.load``: the partial sum is dropped
and the next valid set starts a new sum, because those samples were taken while
another unit was steering the NCO.

Discriminators
--------------

Normalization
~~~~~~~~~~~~~

A sum is scaled before the CORDIC so that its larger component lies in
[2^20, 2^21) in magnitude. For each component x, the bit vector
``x ^ (x >>> 1)`` marks where x differs from its sign. Let p be the highest bit
position (0 to 38) set in the OR of those vectors for the real and the
imaginary part. If p >= 20 both parts are shifted right arithmetically by
p - 20, otherwise they are shifted left by 20 - p. The results fit 22-bit two's
complement. If no bit is set (both parts are 0 or -1) the sum is called empty,
its angle is 0 and its cosine is 32767.

CORDIC
~~~~~~

``mbt_cordic`` runs in vectoring mode with a 24-bit two's complement datapath
for x, y and the angle z, one iteration per pipeline stage. With the normalized
inputs (x0, y0):

1. Pre-rotation. If x0 < 0, then x = -x0, y = -y0 and z = -2^23 (half a turn).
   Otherwise x = x0, y = y0 and z = 0.
2. Iterations i = 0 to 21. If y >= 0, then x += y >>> i, y -= x >>> i and
   z += A[i]. Otherwise x -= y >>> i, y += x >>> i and z -= A[i]. All three
   updates use the values from before the iteration, and z wraps modulo 2^24.
3. The angle is z.

``A[i] = round(atan(2^-i) / (2*pi) * 2^24)``, with ties rounded away from zero.
The x output grows by the CORDIC gain (about 1.647) and is not used, since the
loops take only the angle and the AGC computes its own power. The magnitude of
x and y stays below 2^23, so nothing saturates in the CORDIC.

Phase, frequency and cosine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For sum n with angle z[n]:

* The phase error is ``e_p[n] = z[n]`` (24-bit, turns).
* The frequency error is ``e_f[n] = z[n] - z[n-1]`` modulo 2^24 (24-bit, turns
  per update). This is the angle of s[n] conj(s[n-1]) computed as a difference
  of two CORDIC angles, which needs no complex multiply. It is valid only if
  sum n-1 exists since the last restart and had the same k. The first sum after
  ``ctrl_i.load`` and the first sum after a change of k give no frequency error.
* The lock input is ``cos[n] = C(z[n][23:14])``, the cosine of the angle from a
  constant table with 10 address bits (Q1.15, see `Constant tables`_).

``status_o.phase_error`` is ``z[n][23:8]`` of the last processed sum, which is
the phase error in Q1.15 of pi.

Loop filter
-----------

The FLL and the PLL share two integrators, which are the loop's frequency and
rate states. The FLL filter (one zero and a double integrator) adds its
increments into both. The PLL filter adds a proportional term to the NCO write,
and its increments go into the same two integrators, the rate one only when the
loop is third order. Third order is therefore the second-order loop plus
``pll_c3`` and the rate update, and it is selected by ``cfg_i.pll_third_order``.
The second-order loop has no rate state, so every PLL update with
``pll_third_order = 0`` leaves rho at zero.

States
~~~~~~

=========  =====================  ==========================================================
State      Format                 Meaning
=========  =====================  ==========================================================
nu         64-bit, ``freq_t``     loop frequency, the NCO frequency without the proportional term
rho        48-bit signed          loop rate in units of 2^-16 ``rate_t`` LSB (``rate_t`` with 16 fraction bits)
rho_w      32-bit, ``rate_t``     rate written at the last update, ``rho >>> 16``
=========  =====================  ==========================================================

Coefficient registers
~~~~~~~~~~~~~~~~~~~~~

Each coefficient register is 32 bits and holds a mantissa and a right shift:
``m = c[31:6]`` (26-bit two's complement) and ``s = c[5:0]`` (0 to 63). The
loop applies a coefficient to an error e (24-bit integer) as the exact integer

``P(c, e) = floor(m * e * 2^16 / 2^s)``

so the coefficient value is ``m * 2^-s`` in the units below. The host picks the
largest s for which ``|m| < 2^25``.

=============  ==========================  =====================================  ======================
Register       Multiplies                  Adds into                              Unit of ``m * 2^-s``
=============  ==========================  =====================================  ======================
``pll_c1``     e_p                         NCO write only (proportional)          f_adc / 2^24 Hz per turn
``pll_c2``     e_p                         nu                                     f_adc / 2^24 Hz per turn
``pll_c3``     e_p (third order only)      rho                                    f_adc^2 / 2^40 Hz/s per turn
``fll_c1``     e_f                         nu                                     f_adc / 2^24 Hz per turn
``fll_c2``     e_f                         rho                                    f_adc^2 / 2^40 Hz/s per turn
=============  ==========================  =====================================  ======================

With f_adc = 600 MHz the first unit is 35.763 Hz per turn and the second
327,418 Hz/s per turn.

Update equations
~~~~~~~~~~~~~~~~

An update happens at the end of each sum that started in ``TRK_FLL`` or
``TRK_PLL`` if the mode at the end of the sum is still ``TRK_FLL`` or
``TRK_PLL``. The sum's latched mode selects the equations. All arithmetic
below is exact (the datapath is wide enough), followed by the stated limits.

Terms, all zero unless stated:

* PLL sum: ``p = P(pll_c1, e_p)``, ``dnu_p = P(pll_c2, e_p)``, and
  ``drho_p = P(pll_c3, e_p)`` if ``pll_third_order`` is set.
* FLL sum with a valid e_f: ``dnu_f = P(fll_c1, e_f)``, ``drho_f = P(fll_c2, e_f)``.
* PLL sum during handover (``h < handover_updates``, see below) with a valid
  e_f: ``dnu_f`` as for an FLL sum, and ``drho_f`` as for an FLL sum only if
  ``pll_third_order`` is set.
* Ramp advance: ``adv = rho_w * loop_decim * 2^k``, where k is the sum's own k
  and ``loop_decim`` is the number of ADC samples per loop sample. This is
  exactly what the NCO added to its frequency since the last write, because
  consecutive writes are ``loop_decim * 2^k`` ADC samples apart.

Update:

.. code-block:: text

   rho'  = rho + drho_p + drho_f
   rho   = rho' limited to [-2^47, 2^47 - 1]
   nu'   = nu + adv + dnu_p + dnu_f
   nu    = nu' limited to [limit_lo, limit_hi]
   if nu' was outside the limits: rho = 0
   if PLL sum and pll_third_order = 0: rho = 0
   rho_w = rho >>> 16
   write freq = (nu + p) limited to [limit_lo, limit_hi], rate = rho_w

The ramp advance of an update uses the rate written by the update before, so
the frequency stays continuous when rho is cleared. ``status_o.integrator_sat``
pulses for one clock on an update where rho' or nu' was limited. Clearing rho
in the second-order loop is not a limit and raises no flag. The written
frequency is limited too, but that is not an integrator and raises no flag. The
limits are the tracking limits that also clamp the NCO, so the loop never winds
up against the NCO's own clamp.

NCO write
~~~~~~~~~

Each update issues one ``nco_cmd_o`` with ``valid = 1``, ``mode = NCO_LOAD``,
``freq_en = 1``, ``rate_en = 1``. No write is issued in ``TRK_OFF`` or
``TRK_HOLD``, or for a sum whose update was skipped. The write follows the last
loop sample of its sum after a fixed number of clocks, ``TRACK_LATENCY``
(see `Latency`_), so writes are evenly spaced.

Owner change and hold
~~~~~~~~~~~~~~~~~~~~~

``ctrl_i.load`` marks an owner change. It restarts the coherent sum and arms a
reload. The first update after it replaces the old states before adding any
increment:

.. code-block:: text

   rho   = nco_status_i.rate * 2^16
   rho_w = nco_status_i.rate
   nu + adv is replaced by nco_status_i.freq + nco_status_i.rate * LOAD_LEAD

``nco_status_i`` is sampled when the update starts, 27 clocks before the write
leaves ``nco_cmd_o``. ``LOAD_LEAD`` (a parameter of ``mbt_track``, 34 by
default) is the number of ADC samples from the frequency shown on
``nco_status_i`` to the first sample stepped with the write. It is 27 clocks
to the write, 2 through the steering, 1 for the write to decide the next
sample and 4 for the status delay of the NCO. The first write therefore
continues the ramp the NCO was already on, provided ``adc_valid_i`` stays high
(the ramp advance counts clocks as samples). In FLL mode that first update
has no valid e_f, so it writes the NCO's own frequency and rate back.

``TRK_HOLD`` freezes nu, rho, rho_w, the handover count and the FLL average,
and writes nothing. Sums still complete and go out on ``sum_o``. The lock
detector is cleared. Leaving hold goes through a load, so the loop restarts
from the NCO.

``TRK_OFF`` behaves like hold. The sequencer must pulse ``load`` whenever
tracking takes the NCO back. A write whose update started before a load, or
before a change to ``TRK_OFF`` or ``TRK_HOLD``, is dropped at the port. Its
states have already been committed, which does not matter because the next
entry into tracking reloads them.

Handover
~~~~~~~~

The FLL and the PLL share nu and rho, and the sequencer does not pulse
``load`` between FLL and PLL mode because the NCO owner stays the same. The
PLL's rate state is therefore loaded from the FLL's rate at handover: the
first PLL update starts from the rho that the last FLL update left, and the
NCO is already ramping at it. A Doppler rate that the FLL has followed is not
an error the PLL must pull in, which matters because a 10 Hz third-order loop
cannot take a rate step of more than about 80 Hz/s without slipping (see
`Cycle slips`_).

The handover count h is cleared whenever the mode is not ``TRK_PLL`` and on
``ctrl_i.load``. It counts PLL updates and stops at 65,535. While
``h < handover_updates`` the FLL terms are added to the PLL update, using the
frequency error of successive PLL sums and the FLL coefficients unchanged
(their values do not depend on T, see the design procedure). After that the
FLL is removed. ``status_o.handover_done`` is high in ``TRK_PLL`` while
``h >= handover_updates``, so with ``handover_updates = 0`` it is high from
the start of PLL mode. The first PLL sum after an FLL sum with a different k
has no valid e_f, so it carries no FLL term. Every value of
``handover_updates`` works with both loop orders.

Third order. During the handover both the FLL rate term and the PLL rate term
go into rho. The loop is then a wide type-3 loop with gains
``c1 + cf1``, ``c2 + T cf2`` and ``c3``, so a rate step during the handover is
followed with no steady phase error, and when the FLL term is removed rho
already holds the new rate. The remaining transient is rung out by the
third-order prototype below, whose pole pair has a damping of 0.7071 (and 0.5
or more in the discrete loop within the Bn T limits).

Second order. The loop has no rate state. The first PLL update takes its ramp
advance at the rate the FLL left, which keeps the frequency continuous, and
then clears rho and rho_w, so the NCO stops ramping at the write. During the
handover only the FLL frequency term is added. The FLL rate estimate is never
kept, because the noise of a wide FLL's rate can be far larger than the rate a
narrow second-order loop can carry (78 Hz/s for 10 Hz, see `Loop limits`_). A
true Doppler rate r then gives the usual static phase error ``r / wn^2`` turn
(wn in rad/s), so the second-order loop serves carriers whose rate stays within
its hold-in limit in `Loop limits`_.

During the handover the FLL gains act on the PLL's update period, so the FLL's
Bn times the PLL's T must also meet the limit in `Largest Bn T`_.

Loop rate output
~~~~~~~~~~~~~~~~

``status_o.loop_rate`` (``rate_t``) is the PLL's filtered rate state as an NCO
rate word, ``rho_w`` after the update. It is written by every third-order PLL
update, including the handover updates, and ``status_o.loop_rate_valid``
pulses for one clock with each such value, in the clock where its NCO write
leaves ``nco_cmd_o``. When that write is dropped at the port (see above), the
pulse is dropped too and loop_rate keeps its last value. Between pulses, and
in every other mode, loop_rate holds the last value. It is 0 after reset.

With the second-order loop the rate state is zero, so loop_rate_valid never
pulses and loop_rate keeps its last third-order value (0 after reset). A user
of the rate, such as the holdover tracker, must then take the rate from its own
estimate.

FLL convergence
~~~~~~~~~~~~~~~

On each FLL update with a valid e_f, ``x = e_f >>> 1`` (23-bit, units of
2^-23 turn) goes into a running average A (24-bit signed, same units). The
first x after a clear loads A directly, later ones do
``A = A + ((x - A) >>> fll_avg_shift)``. The test is
``|A| < fll_conv_thresh * 8``, which puts the threshold in units of 2^-20 turn
per update (a threshold of t Hz is ``t * T * 2^20``). A dwell count D counts
consecutive updates that pass and clears on one that fails. It stops at
65,535. ``status_o.fll_converged`` is high in ``TRK_FLL`` while
``D >= fll_conv_dwell``. A, D and the first-sample flag are cleared when the
mode is not ``TRK_FLL`` and on ``ctrl_i.load``.

One update of A and D takes four clocks (the difference, its shift, the add,
and the test on the new A), so ``fll_converged`` moves ``FLL_STATUS_LATENCY``
clocks after the last set of the sum (see `Latency`_). A clear in between
drops the update.

Lock detection
--------------

Lock uses the normalized in-phase component of the PLL sums, which is the
cosine of their angle (``I / |s|``). For every PLL update the detector does

``L = L + ((cos[n] * 2^7 - L) >>> lock_avg_shift)``

where L is 24-bit signed in Q2.22. ``status_o.lock_metric = L >>> 7`` (Q1.15).
``pll_locked`` is set on an update where ``lock_metric >= lock_thresh`` and
cleared on one where ``lock_metric < unlock_thresh``, both thresholds being
Q1.15 two's complement. L and the flag are cleared whenever the mode is not
``TRK_PLL`` and on ``ctrl_i.load``.

The detector also takes four clocks per update: the difference, its shift, the
add into L, and the threshold test on the new metric. ``lock_metric`` therefore
moves ``LOCK_METRIC_LATENCY`` clocks after the last set of the sum and
``pll_locked`` one clock later (see `Latency`_).

Without noise and at zero phase error the metric settles at 32,767. For a phase
error with variance sigma^2 (rad^2) its mean is about exp(-sigma^2 / 2), so
0.995 at 10 Hz and 35 dB-Hz. Note that the per-sum phase noise enters here, not
the loop phase error, so the thresholds depend on the SNR per sum
(C/N0 * T). At 15 dB per sum the mean is about 0.98, and a threshold of 0.85
with an unlock threshold of 0.6 leaves margin (thesis, section 4.5, used 0.9 on
an AGC-normalized I average).

Coefficient design
------------------

The host computes the coefficients. The loop is designed as a discrete loop
with update period T = M / f_loop and loop delay tau, and the natural frequency
is adjusted until the realized noise bandwidth equals the requested Bn. The
filter follows from the bilinear transform of the analog loop filter, as in
"Implementación en FPGA de un sistema totalmente digital de recuperación de
reloj", section "Filtro de lazo". The analog loop relations come from
"Receptor digital para medição de balizas de satélite", sections 2.1.5 to 2.1.9.

Analog prototypes
~~~~~~~~~~~~~~~~~

The analog loop filter from phase error (turns) to NCO frequency (Hz) is
F(s) = K1 + K2 / s + K3 / s^2.

* Second-order PLL: K1 = 2 zeta wn, K2 = wn^2, K3 = 0, with
  Bn = (wn / 2) (zeta + 1 / (4 zeta)). The default damping is zeta = 0.7071.
* Third-order PLL: K1 = a wn, K2 = a wn^2, K3 = wn^3 with a = 1 + sqrt(2).
  The closed-loop denominator is (s + wn)(s^2 + sqrt(2) wn s + wn^2), a real
  pole at -wn and a pole pair with a damping of 0.7071, both at wn. The noise
  bandwidth is ``Bn = wn (a^3 + a^2 - a) / (4 (a^2 - 1)) = 0.9053 wn``.
* FLL, from frequency error (Hz) to NCO frequency: F(s) = K1 / s + K2 / s^2 with
  K1 = 2 zeta wn, K2 = wn^2 and the second-order Bn relation.

We do not use the common third-order set K1 = 2.4 wn, K2 = 1.1 wn^2: its
complex pole pair has a damping of 0.22, so a rate error left at handover rings
for a long time and can slip a cycle before the loop settles. At 10 Hz its
slowest mode decays with a time constant of 530 ms, against 128 ms for the
prototype above.

Bilinear transform
~~~~~~~~~~~~~~~~~~

With 1/s -> (T/2)(1 + z^-1)/(1 - z^-1) and u = 1 - z^-1, the PLL filter becomes
``(K1 - K2 T/2 + K3 T^2/4) + (K2 T - K3 T^2)/u + K3 T^2/u^2``. The hardware
structure is ``c1 + c2/u + T c3 z^-1/u^2``, in which the rate state adds
``c3 T`` to nu one update late. Matching the two gives

.. code-block:: text

   c1 = K1 - K2 T / 2 + K3 T^2 / 4     (Hz per turn)
   c2 = K2 T                           (Hz per turn)
   c3 = K3 T                           (Hz/s per turn)

and, with the third-order prototype,

.. code-block:: text

   c1 = a wn - a wn^2 T / 2 + wn^3 T^2 / 4
   c2 = a wn^2 T
   c3 = wn^3 T

For the second order K3 = 0, so c3 = 0 and c1 = 2 zeta wn - wn^2 T / 2.

For the FLL the error is e_f = f_err T and the same steps give ``cf1 = K1`` (Hz
per turn) and ``cf2 = K2`` (Hz/s per turn). The bilinear transform also gives
a direct term ``-K1 T / 2 + K2 T^2 / 4`` that the FLL structure has no place
for. It is dropped, and the bandwidth match below absorbs the difference.
Because cf1 and cf2 do not contain T, the same FLL registers serve at the PLL
update period during handover.

Discrete loop model
~~~~~~~~~~~~~~~~~~~

The model works on updates n, uses the phase error e in turns and treats the NCO
as continuous in time. Write n lands at ``(n + 1) T + tau`` on the time axis of
the sum windows, where window n is [nT, (n + 1) T) and
``tau = TRACK_LATENCY / f_adc + tau_chain``. ``tau_chain`` is the group delay
from the NCO to the loop samples for the configuration in use. Let
``tau = (q + d) T`` with integer q >= 0 and 0 <= d < 1, and ``g = 1 - d``.

The controller gives the written frequency F and rate R (z-transforms in
z^-1):

.. code-block:: text

   PLL:  F = (c1 + c2/u + T c3 z^-1/u^2) E        R = (c3/u) E
   FLL:  F = (cf1 + T cf2 z^-1/u) E               R = cf2 E
         (the FLL sees E_f = u E, which is already folded in here)

The NCO phase at the start of segment k is Theta, with
``Theta = z^-1 (T F + T^2 R / 2) / u``. The NCO phase averaged over window n is

.. code-block:: text

   Phi = z^-(1+q) [ Theta + (T g^2 / 2) F + (T^2 g^3 / 6) R
                    - z^-1 ( (T d^2 / 2) F + (T^2 d^2 (3 - d) / 6) R ) ]

The open loop is G = Phi / E and the closed loop is H = G / (1 + G), after
common factors of u are cancelled. The realized noise bandwidth is

``Bn_realized = sum(h[n]^2) / (2 T)``

where h is the impulse response of H (Parseval, since H(1) = 1). With this
definition the loop phase error variance is ``Bn / (C/N0)`` rad^2 for
discriminator noise of variance ``1 / (2 (C/N0) T)`` rad^2 per sum.

Procedure
~~~~~~~~~

1. Start from the analog wn for the requested Bn.
2. Compute c1, c2, c3 (or cf1, cf2) for T and build H for T and tau.
3. Solve for wn (for example with ``scipy.optimize.brentq`` between 0.2 and
   1.5 times the analog wn) so that Bn_realized equals Bn, and check that every
   pole of H lies inside the unit circle and that every complex pole pair has
   a damping of 0.5 or more. A pole z maps to ``s = ln(z) / T`` and its damping
   is ``-Re(s) / |s|``.
4. Encode each coefficient as m and s in the units of the register table.

Examples for Bn = 10 Hz with tau = 0.2 ms:

=========  =======  ======================  ===============  ===============  ==============
T          Order    wn / analog wn          c1 (Hz/turn)     c2 (Hz/turn)     c3 (Hz/s/turn)
=========  =======  ======================  ===============  ===============  ==============
10 ms      2        0.813                   20.51            2.353            0
10 ms      3        0.820                   20.89            1.979            7.423
1 ms       2        0.975                   25.83            0.3381           0
1 ms       3        0.976                   25.89            0.2807           1.254
=========  =======  ======================  ===============  ===============  ==============

(The 1 ms rows use tau = 0.1 ms.) These figures come from the procedure above,
which the tracking testbench's model implements independently.

Largest Bn T
~~~~~~~~~~~~

The procedure can match Bn far beyond the point where the loop still behaves
like its analog prototype, so the limit is set by closed-loop peaking and
damping. The table gives the largest Bn T for which the peaking of the matched
discrete loop stays within 1 dB of the analog prototype (2.1 dB for the second
order, 2.95 dB for the third order) and every complex pole pair keeps a damping
of 0.5 or more. With tau = 2T the delay adds a pole pair whose damping sets the
limit.

==========  ==================  ==================  ===========
tau / T     Second-order PLL    Third-order PLL     FLL
==========  ==================  ==================  ===========
0           0.14                0.20                0.14
0.5         0.095               0.145               0.095
1           0.07                0.11                0.07
2           0.025               0.025               0.025
==========  ==================  ==================  ===========

The specification limit is Bn T <= 0.07 for every loop with tau <= T, and Bn T
<= 0.025 with tau up to 2T. In the third-order loop the matched wn falls as Bn
T grows (0.82 of the analog value at Bn T = 0.1), which raises the phase error
under jerk, so keep Bn T below 0.05 where Doppler dynamics matter. The FLL's
short M usually makes tau a large part of T, and the chain group delay
dominates tau there.

Loop limits
~~~~~~~~~~~

These are the relations of a high-gain loop from the thesis (sections 2.1.5 to
2.1.9), written for both prototypes and evaluated for Bn = 10 Hz with the
analog wn (18.86 rad/s for the second order with zeta = 0.7071, 11.05 rad/s for
the third order). Phase errors are in turns, wn in rad/s. The dynamic limits
use the slip criterion below with the noise at 35 dB-Hz, which leaves 0.22 turn
for the dynamic error. Noise makes the acquisition figures optimistic. A
digital integrator has unlimited DC gain, so static hold-in and pull-in are not
bounded by the loop itself.

==================  ==============================  ===============  ==============================  ===============
Limit               Second order                    10 Hz            Third order                     10 Hz
==================  ==============================  ===============  ==============================  ===============
Noise bandwidth     (wn/2)(zeta + 1/(4 zeta))       10 Hz            0.9053 wn                       10 Hz
Threshold           loop SNR (C/N0)/(2 Bn) = 10 dB  23 dB-Hz         same                            23 dB-Hz
Lock-in             2 zeta wn / (2 pi) Hz           4.2 Hz           a wn / (2 pi) Hz                4.2 Hz
Pull-in             unbounded, T_PI = df^2 /        20 Hz in 1.7 s   unbounded                       FLL pulls in
                    (2 zeta wn^3), df in rad/s
Hold-in (static)    limit_lo, limit_hi              tracking limits  limit_lo, limit_hi              tracking limits
Hold-in (dynamic)   rate r: error r / wn^2          78 Hz/s          jerk J: error J / wn^3          300 Hz/s^2
Pull-out            frequency step df: peak         9.1 Hz           frequency step: peak            8.9 Hz
                    0.456 df / wn                                    0.273 df / wn
Rate step           peak 1.04 dr / wn^2             75 Hz/s          peak 0.336 dr / wn^2            80 Hz/s
==================  ==============================  ===============  ==============================  ===============

The peak factors are the largest phase error of the prototype's error response
to a unit step of frequency or rate. The third-order loop follows a constant
Doppler rate with no steady error. A 5 kHz/s ramp is therefore followed once it
is in rho, and because the FLL hands its rate over, the ramp does not appear
to the PLL as a rate step. At the 10 Hz
design the jerk allowed by the criterion is 300 Hz/s^2.

Cycle slips
~~~~~~~~~~~

The discriminator is a four-quadrant angle, so a slip happens when the phase
error passes half a turn and the loop settles one turn away. We take a loop to
be free of slips when the peak dynamic phase error plus three times the RMS
phase noise stays below a quarter turn:

``e_dyn + 3 sqrt(Bn / (C/N0)) / (2 pi) < 0.25`` turn

where e_dyn is the steady or peak error of the dynamics in `Loop limits`_. At
35 dB-Hz and 10 Hz the noise term is 0.027 turn.

A slip is measured on the unwrapped phase error, the carrier phase minus the
NCO phase averaged over each sum, in turns and followed from sum to sum. One
slip is counted each time that error, rounded to the nearest whole turn,
changes value. A test that checks for slips starts counting at the end of the
handover and requires a count of zero.

FLL sum and convergence test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The convergence average A is built from differences of noisy angles, so a
threshold only means something if the noise left in A is well below it. A
threshold of 1 Hz with M = 64 at 1 MSPS and ``fll_avg_shift = 4`` never passes
even at 50 dB-Hz, because A then carries about 40 times the threshold in noise.
Let ``T_f = 2^fll_sum_log2 / f_loop`` and let C/N0 be the lowest value at which
the FLL must converge. One FLL sum then has the phase noise

``sigma_phi = 1 / (2 pi sqrt(2 (C/N0) T_f))`` turn.

We choose the FLL settings in this order:

1. Sum length. ``(C/N0) T_f`` must be at least 6 (8 dB per sum). Below that,
   successive angles often differ by more than half a turn, each such wrap puts
   a whole turn into e_f, and neither the loop nor A settles. The pull-in range
   ``1 / (2 T_f)`` must also cover the frequency error left by acquisition.
2. FLL bandwidth. The loop frequency follows the latest angle noise, about
   ``cf1 sigma_phi`` Hz RMS. Three times that should stay inside the PLL's
   lock-in range ``zeta wn / pi`` Hz (0.42 Bn for the second-order PLL).
3. Threshold t in Hz. At most a third of the PLL lock-in range, for example
   1 Hz for a 10 Hz PLL. ``fll_conv_thresh = round(t T_f 2^20)``.
4. Average shift s. The smallest ``fll_avg_shift`` with
   ``2^-s sigma_phi / T_f <= t / 4``. The left side is the RMS noise of A at
   zero frequency error in Hz. It falls with ``2^-s`` rather than
   ``2^(-s/2)`` because the angle noise of successive differences cancels in
   the sum.
5. Dwell. ``fll_conv_dwell`` at least ``2^(s+1)``, two time constants of A.
6. Handover. Any ``handover_updates`` works with either order (see
   `Handover`_). The FLL's Bn times the PLL's T must meet the limit in
   `Largest Bn T`_, because the FLL gains act at the PLL update period during
   the handover. A handover of a few times ``1 / (Bn_fll T)`` updates lets a
   rate step that arrives during the handover settle before the FLL leaves.
   With the third-order loop the error in the rate the FLL leaves reaches the
   PLL as a rate step, so three times the RMS rate noise of the converged FLL
   at the lowest C/N0 must stay below the rate step in `Loop limits`_ (80 Hz/s
   at 10 Hz). That noise is the RMS of e_f times the root of the sum of squares
   of the discrete FLL's impulse response from e_f to rho. A narrower FLL, or
   a longer FLL sum, lowers it.

A loop whose error stays at 2t or more then keeps A four standard deviations
away from the threshold for the whole dwell, so it is not declared converged.
A smaller s or a shorter dwell makes convergence faster and the test weaker.
The bilinear coefficients do not change any of this, since A only watches the
loop.

For the 10 Hz design at 1 MSPS (t = 1 Hz):

=========  ===============  =====  ===========  ============  ================  ========
C/N0       fll_sum_log2     T_f    (C/N0) T_f   sigma_phi     fll_conv_thresh   s, dwell
=========  ===============  =====  ===========  ============  ================  ========
40 dB-Hz   11               2 ms   20.5         0.025 turn    2147              6, 128
35 dB-Hz   12               4 ms   13.0         0.031 turn    4295              5, 64
=========  ===============  =====  ===========  ============  ================  ========

Settings for the main-path test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level main-path test runs the chain at R = 75, H = 2, D = 1, so the
loop rate is 1 MSPS and ``loop_decim = 600``. To keep it short we widen both
loops and use 1 ms sums, which still gives 10 dB per sum at 40 dB-Hz and a
pull-in range of 488 Hz, half an acquisition bin. The coefficients follow the
design procedure with tau = 50 us.

=====================  =============================  ================================
Field                  Value                          Meaning
=====================  =============================  ================================
fll_sum_log2           10                             T_f = 1.024 ms
pll_sum_log2           10                             T = 1.024 ms
fll_c1                 0x6A3D2E17                     118.7 Hz per turn (FLL Bn 50 Hz)
fll_c2                 0x582DE05E                     7,049 Hz/s per turn
pll_c1                 0x54CBD397                     94.77 Hz per turn (Bn 40 Hz)
pll_c2                 0x453BC55B                     4.836 Hz per turn
pll_c3                 0                              second order
pll_third_order        0
handover_updates       0                              no handover
fll_conv_thresh        4295                           4 Hz
fll_avg_shift          6 at 40 dB-Hz, 4 at 50 dB-Hz
fll_conv_dwell         128 (40 dB-Hz), 32 (50 dB-Hz)
lock_thresh            27853                          0.85
unlock_thresh          19661                          0.60
lock_avg_shift         4
AGC target             0x1F00                         P = 31.0
AGC loop_shift         2
=====================  =============================  ================================

The PLL lock-in range is 17 Hz and the FLL frequency noise at 40 dB-Hz is
4.2 Hz RMS, so rule 2 holds. At 40 dB-Hz the average has a time constant of
66 ms and the dwell lasts 131 ms on top of the pull-in, so a test should allow
about half a second of signal for the FLL. At 50 dB-Hz the shorter average is
enough and the two take 16 ms and 33 ms.

AGC
---

Detector
~~~~~~~~

The detector is the log2 of the channel-0 carrier power per loop sample, taken
from each ``sum_i`` with ``sum_i.valid``:

``P = log2(re^2 + im^2) - 2 k``

with re and im in LSBs of the 24-bit loop word, so a full-scale complex carrier
(amplitude 2^23) gives P = 46. The sum levels the carrier rather than the
wideband noise, because noise adds only ``sigma^2 / M`` to ``|sum|^2 / M^2``.
At 15 dB SNR per sum the bias is 0.14 dB. In FLL mode the shorter sums have
lower SNR, and the AGC then levels carrier plus noise (3 dB at 0 dB per sum).

The AGC computes ``|sum|^2`` itself, with one 16 x 16 multiplier, rather than using
the CORDIC magnitude. The larger component is brought below 2^15 by a right
shift b = max(0, p - 14), with p found as in the tracking normalization but
over the 40-bit sum. Then ``Q = (re >>> b)^2 + (im >>> b)^2`` (32-bit unsigned)
and ``P = log2(Q) + 2 b - 2 k``, where log2 is ``mbt_log2`` rounded to Q8.8.
A zero Q gives P = 0.

Loop
~~~~

The gain state G is the log2 of the amplitude gain, signed Q8.8. On each
detector value, unless ``freeze_i`` is high,

.. code-block:: text

   G' = G + ((target - P) >>> (loop_shift + 1))
   G  = G' limited to [-24.0, GAIN_HI]

G always lies in [-24.0, GAIN_HI]. In Q8.8 the lower bound is -6144, and
GAIN_HI = min(``gain_max``, 6143), where 6143 is 23.996. A ``gain_max`` below
-6144 is treated as -6144. With these bounds gs stays within -24 to 23, the
range that the gain application and the measurement unit are built for.
``status_o.gain_limit`` pulses when G' was limited. ``reset_gain_i`` loads
``gain_init``, limited to the same range without a pulse on
``status_o.gain_limit``, and takes priority over an update in the same clock.
Note that a ``gain_max`` lowered below G by a live commit leaves G where it is
until the next update or load, which is limited to the new GAIN_HI. The extra
shift by one turns a power error into an amplitude step, so the loop gain per
update is ``2^-loop_shift``. A value of 2 or more is recommended because the
gain reaches the sums with up to one sum of delay. ``status_o.gain_log2`` is G
and ``status_o.frozen`` is ``freeze_i``.

Gain application
~~~~~~~~~~~~~~~~

G becomes a mantissa and a shift: ``gm = E(G[7:0])`` (18-bit unsigned, 1.17,
from the antilog table) and ``gs = G >>> 8`` (integer part, -24 to 23). Every
lane sample x (24-bit) of a set becomes

``y = round_half_even(x * gm * 2^(gs - 17))``, limited to [-2^23, 2^23 - 1].

G is latched when a set enters, so every lane of one set uses the same gain and
a new gain takes effect only between sets. One multiplier serves all eight
lanes in turn. ``set_o`` carries the set with ``valid``, ``index`` and
``flags`` passed through, and ``flags.agc`` is set if any lane of the set was
limited.

Headroom
~~~~~~~~

The AGC levels the carrier, not the noise. At 35 dB-Hz and 1 MSPS the noise is
25 dB above the carrier in one loop sample, and channels 1 to 3 may carry a
crosspolar signal up to 30 dB stronger than the channel-0 copolar carrier. Both
must pass the 24-bit word without clipping.

* Target: P = 31.0 (``target = 0x1F00``). The levelled carrier amplitude is
  2^15.5 (46,341 LSB), 15 log2 units (45.2 dB) below full-scale power.
* Noise at 35 dB-Hz and 1 MSPS: 25 dB above the carrier, so a complex standard
  deviation of 2^19.65 and 2^19.15 per component. A 4.5-sigma peak per
  component is 2.6 x 10^6, 10 dB below full scale.
* Crosspolar carrier 30 dB above channel 0: amplitude 1.47 x 10^6. Adding a
  4.5-sigma noise peak of equal noise density gives 4.1 x 10^6, 6.2 dB below
  full scale (2^23 = 8.39 x 10^6).

So the target leaves about 45 dB above the levelled carrier, which covers the
30 dB crosspolar case with noise peaks at the lowest tracked C/N0 and the
highest loop rate, with 6 dB to spare. Beyond that a lane saturates and
``flags.agc`` reports it.

``gain_max`` bounds the gain when the carrier fades and the loop is not
frozen. Set it to the gain that brings a carrier at the lowest tracked C/N0 to
the target: ``gain_max = (31.0 - log2(N0_out * 10^3.5)) / 2``, where N0_out is
the noise density at the chain output in LSB^2/Hz. With it, noise after the
AGC never exceeds 25 dB above the target per sample at 1 MSPS, which is the
case above.

Shared log2
-----------

``mbt_log2`` takes an unsigned integer of a parameter width (up to 64 bits) and
returns its log2 as an unsigned fixed-point number with 6 integer and 16
fraction bits. The leading one at position n gives the integer part. The bits
below it, left-aligned to 16 bits as r, give the fraction by interpolation in a
65-entry table: with i = r[15:10] and t = r[9:0],
``frac = L[i] + (((L[i+1] - L[i]) * t) >> 10)``, where
``L[j] = round(65536 * log2(1 + j/64))``. A zero input gives 0 and a zero flag.
The worst error is about 5e-5 (0.0002 dB).

Constant tables
---------------

The tables are in ``rtl/track/mbt_track_tables_pkg.sv``, generated by
``rtl/track/gen_track_tables.py``. Rounding is half away from zero.

======  ==========  ==================================================  ===================
Table   Entries     Value                                               Use
======  ==========  ==================================================  ===================
A       22          round(atan(2^-i) / (2 pi) * 2^24)                   CORDIC angles
C       256         round(32767 cos(2 pi (j + 0.5) / 1024))             lock cosine
L       65          round(65536 log2(1 + j/64))                         log2 fraction
E       256         round(2^17 * 2^(j/256))                             AGC mantissa
======  ==========  ==================================================  ===================

For the 10-bit angle index a = z[23:14] (unsigned), with quadrant ``a[9:8]`` and
j = ``a[7:0]``, the cosine is C[j], -C[255-j], -C[j] and C[255-j] in quadrants
0 to 3.

Ports
-----

``mbt_track``:

=================  =====  ==================  =================================================
Port               Dir    Type                Notes
=================  =====  ==================  =================================================
clk_i, rst_ni      in     logic               600 MHz, asynchronous active-low reset
cfg_i              in     track_cfg_t         see the field table
ctrl_i             in     track_ctrl_t        mode (level) and load (pulse)
set_i              in     loop_set_t          normalized sets, channel 0 used
nco_status_i       in     nco_status_t        freq and rate, sampled at a reload
nco_cmd_o          out    nco_cmd_t           one load-mode write per update
sum_o              out    coh_sum_t           every completed sum, one clock
status_o           out    track_status_t      levels, except integrator_sat and loop_rate_valid
=================  =====  ==================  =================================================

``mbt_agc``:

=================  =====  ==================  =================================================
Port               Dir    Type                Notes
=================  =====  ==================  =================================================
clk_i, rst_ni      in     logic
cfg_i              in     agc_cfg_t
freeze_i           in     logic               level, hold G
reset_gain_i       in     logic               pulse, G = gain_init limited to [-24.0, GAIN_HI]
set_i              in     loop_set_t          from the decimation chain
sum_i              in     coh_sum_t           detector input
set_o              out    loop_set_t          scaled set, ``AGC_LATENCY`` clocks after set_i
set_gain_o         out    signed Q8.8         log2 gain applied to the set on set_o, held
status_o           out    agc_status_t        gain_log2, frozen, gain_limit (pulse)
=================  =====  ==================  =================================================

Configuration fields
~~~~~~~~~~~~~~~~~~~~

``track_cfg_t``:

=====================  ======  ==============================================================
Field                  Bits    Meaning
=====================  ======  ==============================================================
fll_sum_log2           4       k in FLL mode, M = 2^k
pll_sum_log2           4       k in every other mode
fll_c1, fll_c2         32      FLL coefficients (m, s)
pll_c1, pll_c2         32      PLL proportional and frequency coefficients (m, s)
pll_c3                 32      PLL rate coefficient (m, s), used if pll_third_order
pll_third_order        1       third-order PLL
handover_updates       16      PLL updates that still carry the FLL term
fll_conv_thresh        16      unsigned, 2^-20 turn per update
fll_conv_dwell         16      consecutive passing FLL updates
fll_avg_shift          4       FLL average shift
lock_thresh            16      Q1.15
unlock_thresh          16      Q1.15, below lock_thresh
lock_avg_shift         4       lock average shift
loop_decim             20      ADC samples per loop sample, R * 2^(H+1) * D
limit_lo, limit_hi     64      tracking limits, the same values as the NCO clamp
=====================  ======  ==============================================================

``agc_cfg_t``: ``target`` (Q8.8 unsigned log2 power per sample), ``loop_shift``
(4 bits), ``gain_init`` and ``gain_max`` (Q8.8 signed log2 amplitude gain).

Latency
-------

=====================================================  ==========================
Path                                                   Clocks
=====================================================  ==========================
last set of a sum to ``sum_o.valid``                   SUM_LATENCY = 2
last set of a sum to ``nco_cmd_o.valid``               TRACK_LATENCY = 56
``nco_status_i`` sampled to ``nco_cmd_o.valid``        WRITE_DELAY = 27
last set of a PLL sum to the new ``lock_metric``       LOCK_METRIC_LATENCY = 32
last set of a PLL sum to the new ``pll_locked``        LOCK_LATENCY = 33
last set of an FLL sum to the new ``fll_converged``    FLL_STATUS_LATENCY = 33
``set_i.valid`` to ``set_o.valid`` (AGC)               AGC_LATENCY = 115
``sum_i.valid`` to the new gain (AGC)                  GAIN_LATENCY = 18
=====================================================  ==========================

A latency of L means that an input valid in clock n gives an output valid in
clock n + L. Every path has a fixed latency.

Inputs must be spaced at least as follows, which the loop rate limit of 1 MSPS
(600 clocks per set) always meets. Unit testbenches may feed faster, down to
these limits, and the assertions named in the table fire below them.

=========================  ==================================  ======================
Input                      Minimum spacing of valid clocks     Assertion
=========================  ==================================  ======================
``mbt_track`` set_i        2 clocks                            ``sample_spacing_a``
``mbt_track`` sums         27 clocks (``2^k`` sets for every   ``start_when_idle_a``
                           k in use)
``mbt_agc`` set_i          ``AGC_LATENCY`` = 115 clocks        ``set_spacing_a``
``mbt_agc`` sum_i          ``GAIN_LATENCY`` = 18 clocks        ``sum_spacing_a``
=========================  ==================================  ======================

One update occupies the loop filter for 27 clocks, so with sets 2 clocks apart
k must be at least 4. The AGC detector holds the shift and k of a sum until its
log2 is done, and the gain update after it takes three clocks (the error, then
the shifted step beside the room to each limit, then the limited sum). The
limit tests read the room registered from the gain of the clock before, which
is exact only while updates are more than one clock apart, so a sum counts as
in the unit until its gain is in. ``mbt_track`` never produces sums that close.

Assertions
----------

The RTL checks these properties with concurrent assertions:

* The gain used for a set does not change while its lanes are scaled.
* A limited integrator (nu, rho, AGC gain) raises its flag in the same update.
* The AGC gain lies in [-24.0, 23.996], a load gives ``gain_init`` limited
  without raising the flag, and an update leaves the gain at or below GAIN_HI.
* ``nco_cmd_o.valid`` is only asserted in ``TRK_FLL`` or ``TRK_PLL``.
* The FLL term is only added in PLL mode while ``h < handover_updates``.
* A second-order PLL update leaves rho at zero.
* ``loop_rate_valid`` only pulses with an NCO write of a third-order PLL
  update, and then ``loop_rate`` equals the written rate.
