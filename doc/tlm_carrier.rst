Telemetry carrier recovery, lock and Es/N0
==========================================

The carrier unit of the telemetry demodulator steers the front-end NCO from two
detectors. The band-edge FLL takes the averaged band-edge error of the
symbol-sync unit and pulls the carrier in before the symbol timing or the data
matter. The Costas loop takes the angle of every on-time interpolant from one
pipelined CORDIC and locks the phase. Both loops share one frequency state and
one rate state and one update engine, and every update writes an absolute
frequency and rate to the NCO, so the NCO ramps between updates. Beside the
loops sit the lock detector, which averages cos(M phi) over the symbols, and
the M2M4 Es/N0 estimator.

.. code-block:: text

   sample_i --> mbt_tlm_agc --> mbt_tlm_mf --> mbt_tlm_timing --> on-time symbols --> symbol_o
                    |  ^             |                                   |
                    |  +-------------+ (detector)                        +--> mbt_tlm_esn0
                    v                                                    |
             mbt_tlm_band_edge --> tlm_be_error_t                        v
                                          |                   mbt_tlm_costas (mbt_cordic,
                                          v                   error mod 2 pi / M, cos M phi)
                                    mbt_tlm_fll                    |              |
                             (average, convergence,                |        mbt_tlm_lock
                              alarm, increments)                   |
                                          \________________________/
                                                     |
                                   mbt_tlm_carrier: one update engine
                                   (mbt_fll_filter, mbt_pll_filter)
                                                     |
                                                 nco_cmd_o

``mbt_tlm_demod`` wraps the symbol-sync units and these units. The formats
follow the tracking page ("Carrier tracking, AGC and lock"): an angle is a
24-bit two's complement fraction of a turn (``a / 2^24`` turns, pi = 2^23),
frequencies are ``freq_t`` (one integer LSB is 600 MHz / 2^48 per clock) and
rates are ``rate_t`` (2^-16 frequency LSB per clock). ``>>>`` is an arithmetic
shift right, which rounds towards minus infinity. ``N_s`` is
``cfg.carrier.symbol_clocks`` and ``T_f`` is ``cfg.carrier.be_clocks``.

Costas detector
---------------

Each on-time interpolant (16-bit I and Q after the AGC) is scaled by 32 and
handed to ``mbt_cordic`` in vectoring mode, so its components stay below 2^21
as the CORDIC requires. The CORDIC is the receiver's, with the pre-rotation,
22 iterations and angle table of the tracking page (section "CORDIC"). Its
angle z is the symbol phase, carrier minus NCO.

The phase error e is z taken modulo 2 pi / M and centred on zero:

* BPSK (M = 2): ``e = sign_extend(z[22:0])``, so e lies in [-2^22, 2^22). A
  BPSK symbol settles on the real axis, bit 0 on +1.
* QPSK (M = 4): ``w = (z - 2^21) mod 2^24`` and ``e = sign_extend(w[21:0])``,
  so e lies in [-2^21, 2^21). The subtraction of an eighth of a turn is the
  pi/4 rotation of the reference, which puts the symbols at odd multiples of
  45 degrees so that I and Q each carry one bit.

The error is linear over its whole range and does not depend on the symbol
amplitude. A symbol with I = Q = 0 has no angle. It gives e = 0 and a lock
input of 0, and it still counts as an update.

The lock input is ``cos(M e)``, which equals cos(M phi) with phi the phase
after the QPSK rotation. It is read from the receiver's quarter-wave cosine
table C (Q1.15) with the 10-bit index ``a = (M e)[23:14]``, that is
``e[22:13]`` for BPSK and ``e[21:12]`` for QPSK. With quadrant ``a[9:8]`` and
``j = a[7:0]`` the value is ``C[j]``, ``-C[255-j]``, ``-C[j]`` and
``C[255-j]`` in quadrants 0 to 3, where
``C[j] = round(32767 cos(2 pi (j + 0.5) / 1024))``.

Shared loop state
-----------------

The FLL and the Costas loop are built from the receiver's ``mbt_fll_filter``
and ``mbt_pll_filter``. One engine runs one update at a time. An FLL update
uses the FLL terms only and a Costas update the Costas terms only, and the two
kinds interleave freely because each reads and writes the same states:

=========  =====================  ==========================================================
State      Format                 Meaning
=========  =====================  ==========================================================
nu         64-bit, ``freq_t``     loop frequency, the NCO frequency without the proportional term
rho        48-bit signed          loop rate, ``rate_t`` with 16 more fraction bits
rho_w      32-bit, ``rate_t``     rate written by the last update, ``rho >>> 16``
=========  =====================  ==========================================================

Coefficients use the receiver's register format: ``m = c[31:6]`` (26-bit two's
complement), ``s = c[5:0]``, and a coefficient applied to a 24-bit error e is
the exact integer ``P(c, e) = floor(m * e * 2^16 / 2^s)``, in ``freq_t`` LSBs
for nu and in 2^-16 ``rate_t`` LSBs for rho.

One update does, with exact arithmetic followed by the limits:

.. code-block:: text

   adv   = rho_w * n                      (n = clocks since the previous update started)
   Costas update:  p = P(c1, e)   dnu = P(c2, e)   drho = P(c3, e) if third_order else 0
   FLL update:     p = 0          dnu = P(fll_c1, e_be)
                   drho = P(fll_c2, e_be), or 0 during the handover of a second-order loop
   rho'  = rho + drho,  limited to [-2^47, 2^47 - 1]
   nu'   = nu + adv + dnu,  limited to the freq_t range
   if nu' was limited: rho = 0
   if Costas update and third_order = 0: rho = 0
   rho_w = rho >>> 16
   write freq = nu + p (limited to the freq_t range), rate = rho_w, load mode

Every update starts a fixed ``WRITE_DELAY`` clocks before its write, so n is
also the number of clocks between the two writes, and nu advances by exactly
what the NCO added since the last write. We count n rather than take
``symbol_clocks``, because the symbols arrive with the symbol-rate offset and
the interpolator's jitter of up to one matched-filter sample, and because FLL
and Costas updates interleave. The count saturates at 2^32 - 1.
``status.loop_sat`` pulses for one clock on an update where rho' or nu' was
limited. The integrators are not limited to the tracking limits, which the loop
does not see. Instead a ``clamp_hit`` pulse on ``nco_status_i`` arms a reload
(below), so the loop restarts from the clamped NCO and does not wind up.

Update requests and order
~~~~~~~~~~~~~~~~~~~~~~~~~

A Costas request comes with every on-time symbol while ``ctrl.costas`` is high
and ``ctrl.hold`` is low. An FLL request comes with every ``be_error.valid``
while ``ctrl.hold`` is low and either ``ctrl.fll`` is high and ``ctrl.costas``
low, or ``ctrl.costas`` is high and the handover is still running (below).
Each kind has one pending slot. When both are waiting the Costas update goes
first. An update occupies the engine for ``ENGINE_CLOCKS`` = 28 clocks, and
requests of one kind are at least a few hundred clocks apart, so a slot never
holds two requests (an assertion checks it). A pending request is dropped when
its condition falls, and on ``ctrl.clear`` and ``ctrl.load``.

NCO write and reload
~~~~~~~~~~~~~~~~~~~~

Each update issues one ``nco_cmd_o`` with ``valid``, ``mode = NCO_LOAD``,
``freq_en`` and ``rate_en`` set. A write is dropped at the port when
``ctrl.hold`` is high, when its own request condition no longer holds, or when
``ctrl.clear`` or ``ctrl.load`` came after its update started. Its states are
already committed, which does no harm because the loops then reload.

A reload is armed by ``ctrl.load``, ``ctrl.clear``, a ``clamp_hit`` pulse,
every clock with ``ctrl.hold`` high, and every clock in which neither
``ctrl.fll`` nor ``ctrl.costas`` is high. The next update then starts from the
NCO instead of the old states:

.. code-block:: text

   rho   = nco_status_i.rate * 2^16
   rho_w = nco_status_i.rate
   nu + adv is replaced by nco_status_i.freq + nco_status_i.rate * LOAD_LEAD

``nco_status_i`` is sampled when the update starts. ``LOAD_LEAD`` (parameter of
``mbt_tlm_carrier`` and ``mbt_tlm_demod``, 35 by default) is the number of
clocks from the frequency shown on ``nco_status_i`` to the first NCO sample
that takes the write: 28 clocks to ``nco_cmd_o``, 2 through the steering, 1 for
the write to land and 4 for the NCO's status delay, as in the receiver. A top
level with another steering delay sets it. The increments of the reloading
update are added as usual, so a reload costs no update.

Band-edge FLL
-------------

The error ``e_be`` is ``be_error.error`` (24-bit signed). A positive value
means the carrier lies above the NCO. The FLL has one zero and a double
integrator, a frequency increment ``P(fll_c1, e_be)`` into nu and a rate
increment ``P(fll_c2, e_be)`` into rho, and it writes at the band-edge block
rate.

Convergence test
~~~~~~~~~~~~~~~~

Every ``be_error.valid`` while the FLL steers alone (``ctrl.fll`` high,
``ctrl.costas`` and ``ctrl.hold`` low) goes into a running average A
(24-bit signed) of ``x = e_be >>> 1``, exactly as in the receiver's FLL. The
first x after a clear loads A, and later ones do
``A = A + ((x - A) >>> fll_avg_shift)``. The test ``|A| < 8 * conv_thresh``
passes when the averaged error is below ``16 * conv_thresh`` LSBs of
``e_be``. A dwell count D counts
consecutive passing updates, clears on a failing one and stops at 65,535.
``status.fll_converged`` is high while the FLL steers alone and
``D >= conv_dwell``. A zero dwell passes at once. A, D and the first-sample
flag are cleared on ``ctrl.clear``, on ``ctrl.load`` and whenever the FLL does
not steer alone.

Band-edge alarm
~~~~~~~~~~~~~~~

While ``ctrl.costas`` is high and ``ctrl.hold`` low, every ``be_error.valid``
goes into a second average B of the same ``x`` with the same shift and the
same first-sample load. The test ``|B| > 8 * alarm_thresh`` (so the alarm
level is ``16 * alarm_thresh`` LSBs of ``e_be``) drives a count of consecutive
failing updates, stopped at 65,535, and ``status.be_alarm`` is high while that
count is at least ``max(alarm_dwell, 1)``. B, the count and the alarm are
cleared on ``ctrl.clear``, ``ctrl.load`` and whenever ``ctrl.costas`` is low.
During ``ctrl.hold`` they keep their values.

The alarm catches a Costas loop locked Rs/M (or Rs/2M) away from the carrier,
where cos(M phi) and M2M4 read as for a true lock but the spectrum sits off
centre. Let ``sigma_e`` be the standard deviation of one band-edge error at
zero offset and ``S(f)`` its S-curve, both from the symbol-sync page. For
independent errors, A and B have the standard deviation
``sigma_B = sigma_e sqrt(2^-s / (2 - 2^-s))`` with ``s = fll_avg_shift``, and
their samples decorrelate in about ``2^s`` updates. We choose:

1. Threshold ``a = 16 * alarm_thresh`` (in ``e_be`` LSBs) at least
   ``4.5 sigma_B``, so one update of a true lock exceeds it with probability
   ``2 Q(4.5) = 6.8e-6``.
2. ``a`` at most half of ``|S(Rs/(2M))|``, the smallest false-lock offset, so
   a false lock gives ``|B|`` at least ``2a`` on average and fails the test
   on a single update with probability at most ``Q(a / sigma_B)``, below
   3.4e-6 under rule 1.
3. Dwell ``alarm_dwell = 2^(s+2)``, about four decorrelation times. A false
   alarm then needs four roughly independent excursions, so its rate is of the
   order of ``(6.8e-6)^4`` per dwell, far below one over 10^6 symbols, and a
   false lock is reported within about ``2^(s+2) + 2^(s+1)`` FLL updates (the
   dwell plus the settling of B) with a miss probability below
   ``2^(s+2) * 3.4e-6`` per dwell.

These figures assume Gaussian, independent block errors. The demodulator
testbench measures the alarm under false lock and its absence under true
lock.

Handover
--------

The sequencer raises ``ctrl.costas`` when the FLL has converged and the timing
has settled, and pulses ``ctrl.handover``. The handover count h counts Costas
updates from that pulse and stops at 65,535. It is cleared by
``ctrl.handover``, ``ctrl.clear``, ``ctrl.load`` and whenever ``ctrl.costas``
is low. While ``h < handover_updates`` the FLL keeps writing at its own rate
next to the Costas loop. ``status.handover_done`` is high while
``ctrl.costas`` is high and ``h >= handover_updates``.

The owner does not change at the handover, so there is no reload. The Costas
loop starts from the frequency and rate the FLL left, and the NCO is already
ramping at that rate. With the third-order loop both the FLL rate term and the
Costas rate term go into rho during the handover. With the second-order loop
the first Costas update advances nu at the old rate and then clears rho, and
FLL updates during the handover add only their frequency term, because a
narrow second-order loop cannot carry the FLL's rate noise.

Costas loop filter
------------------

The Costas filter is the receiver's PLL filter: proportional ``c1`` into the
write only, ``c2`` into nu, and ``c3`` into rho when ``third_order`` is set.
Its registers are ``costas_c1``, ``costas_c2`` and ``costas_c3``. The host
writes bilinear coefficients. We work in normalized gains per update, with the
error in turns and the update period T = one symbol:

=========  ===================================  =================================
Gain       Meaning                              Register value ``m * 2^-s``
=========  ===================================  =================================
k1         phase step per turn of error         ``c1 = k1 * 2^24 / N_s``
k2         frequency step, turns per update     ``c2 = k2 * 2^24 / N_s``
k3         rate step, turns per update^2        ``c3 = k3 * 2^40 / N_s^2``
g1         FLL frequency step per unit error    ``fll_c1 = g1 * 2^48 / (K_be * N_s)``
g2         FLL rate step per unit error         ``fll_c2 = g2 * 2^64 / (K_be * N_s * T_f)``
=========  ===================================  =================================

``K_be`` is the slope of the band-edge S-curve at zero in ``e_be`` LSBs per
unit of carrier offset over Rs. From the symbol-sync page it is
``dS/d(df/Rs) * P_in / 2^10``, about 19,000 for alpha = 0.35 at 4 samples per
symbol and the AGC target of 26.0. The host picks the
largest s with ``|m| < 2^25``. The FLL gains are per FLL update, with the
error normalized to ``e_be / K_be``.

Analog prototypes and bilinear transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``w = wn T``:

* Second-order Costas: ``k1 = 2 zeta w - w^2 / 2``, ``k2 = w^2``, ``k3 = 0``,
  zeta = 0.7071, analog ``Bn = (wn / 2)(zeta + 1 / (4 zeta))``.
* Third-order Costas: with ``a = 1 + sqrt(2)``,
  ``k1 = a w - a w^2 / 2 + w^3 / 4``, ``k2 = a w^2``, ``k3 = w^3``, analog
  ``Bn = 0.9053 wn``.
* FLL, second-order frequency loop: ``g1 = 2 zeta w``, ``g2 = w^2`` with
  ``w = wn T_f`` and the second-order Bn relation.

These are the receiver's relations (tracking page, section "Bilinear
transform") written per update.

Discrete loop model with the loop delay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop delay tau runs from an NCO write to the first symbol (or band-edge
block end) that shows it in full. It is the sum of the front-end and
decimation chain delay, the matched-filter group delay (32 samples), the
interpolator, the band-edge filter and block for the FLL, the CORDIC and
engine (``SYMBOL_TO_WRITE`` clocks below), and the steering. At 4 samples per
symbol the matched filter alone is 8 symbols, so tau reaches 8 to 10 symbols.
At 8 samples per symbol it is about half that. Let ``tau = (q + d) T`` with
integer q and ``0 <= d < 1``, ``g = 1 - d`` and ``u = 1 - z^-1``.

Costas, with the symbol taken as a point sample of the phase at its on-time
instant:

.. code-block:: text

   T F    = (k1 + k2 / u + k3 z^-1 / u^2) E       (frequency written, turns per update)
   T^2 R  = (k3 / u) E                            (rate written, turns per update^2)
   Theta  = z^-1 (T F + T^2 R / 2) / u            (NCO phase at the writes)
   Phi    = z^-(q+1) [ Theta + g T F + g^2 T^2 R / 2 ]

FLL, with the error taken as the NCO frequency averaged over the block:

.. code-block:: text

   F      = (g1 u + g2 z^-1) E / u^2,   R = (g2 / u) E
   Favg   = z^-(q+1) [ (g + d z^-1) F + (g^2 / 2 + (1 - g^2) z^-1 / 2) R ]

The open loop is ``G = Phi / E`` (``Favg / E``) and the closed loop
``H = G / (1 + G)``. The realized noise bandwidth is
``Bn T = sum(h[n]^2) / 2`` over the impulse response h of H.

Design procedure
~~~~~~~~~~~~~~~~

1. Measure or compute tau for the configuration and express it in updates.
2. Start from the analog wn for the requested Bn and form the gains.
3. Solve for wn (``scipy.optimize.brentq`` between 0.2 and 1.5 times the
   analog value) so that the realized Bn T equals the request, and check that
   the impulse response of H decays and that the peak of ``|H|`` stays within
   1 dB of the analog prototype (2.1 dB for the second order, 2.95 dB for the
   third order, and the FLL as the second order).
4. Convert the gains to register values with the table above.

The loop delay makes the matched wn fall as tau grows. For Bn T = 0.01
(figures of this section from ``dv/tlm_carrier/carrier_figures.py``):

=====  =====================  =================================  ==============  ======================
tau/T  Loop                   wn / analog wn                     k1 (g1)         k2 (g2), k3
=====  =====================  =================================  ==============  ======================
0      Costas, second order   0.985                              0.02609         3.448e-4
8      Costas, second order   0.799                              0.02120         2.271e-4
0      Costas, third order    0.985                              0.02612         2.857e-4, 1.287e-6
8      Costas, third order    0.808                              0.02144         1.921e-4, 7.097e-7
8      FLL                    0.799                              0.02131         2.271e-4
=====  =====================  =================================  ==============  ======================

The largest Bn T for which the matched loop meets step 3 is 0.018
(second-order Costas and FLL) and 0.027 (third-order Costas) with
tau = 8 T, and 0.034 and 0.052 with tau = 4 T. The specification limit is
``Bn T <= 0.01`` for the Costas loop and ``Bn T_f <= 0.01`` for the FLL, for
any tau up to 10 updates. The FLL block must be at least one symbol long
(``T_f >= T``), so that the 10-update bound also covers the FLL.

Stability rule for COMMIT
~~~~~~~~~~~~~~~~~~~~~~~~~

Every design of the procedure within the limit has

``0 <= k1 <= 2^-5``, ``0 <= k2 <= 2^-11``, ``0 <= k3 <= 2^-19``,
``0 <= g1 <= 2^-5``, ``0 <= g2 <= 2^-11``

and the loop with all gains at these bounds at once is stable with a peak of
``|H|`` of 4.0 dB at tau = 10 T. COMMIT refuses a set whose coefficients break
a bound. In register terms, with each coefficient's m and s:

=============  =================================================  =====================
Register       Accepted when                                       Sign
=============  =================================================  =====================
costas_c1      ``|m| * N_s <= 2^(19 + s)``                         m >= 0
costas_c2      ``|m| * N_s <= 2^(13 + s)``                         m >= 0
costas_c3      ``|m| * N_s^2 <= 2^(21 + s)``                       m >= 0
fll_c1         ``|m| * N_s <= 2^(43 - b + s)``                     m >= 0
fll_c2         ``|m| * N_s * T_f <= 2^(53 - b + s)``               m >= 0
=============  =================================================  =====================

``b`` is ``ceil(log2(K_be))`` for the largest band-edge slope. With the
symbol-sync page's S-curve (largest slope 1.09 at 8 samples per symbol and
alpha = 0.2) and an AGC target P (log2 power, Q8.8) the slope is
``K_be = 1.09 * 2^(P - 10)``, so ``b = ceil(P + 0.125) - 10``, which is 17 at
the recommended target of 26.0. A product that exceeds 64 bits
fails. COMMIT is rare, so the register file may form the products in turn on
one multiplier. The rule bounds each gain on its own. It does not catch a set
whose gains are each legal but badly matched (for example k2 at its bound with
a tiny k1), so the host must still use the procedure.

Lock detector
-------------

``mbt_tlm_lock`` uses the receiver's running average. On every on-time symbol
while ``ctrl.run`` is high, with c the lock input of the Costas detector,

``L = L + ((c * 2^7 - L) >>> avg_shift)``

with L 24-bit signed in Q2.22, and ``status.lock_metric = L >>> 7`` (Q1.15).
L starts at 0 after ``ctrl.clear``, ``ctrl.load`` and ``ctrl.handover``. The
average keeps running in ``ctrl.hold``, so a carrier that comes back during a
hold is seen.

Each new metric is tested once. Outside lock, a lock count counts consecutive
metrics ``>= lock_thresh`` and clears on one below. The detector locks when
the count reaches the lock dwell ``D = max(lock_dwell, 2^(avg_shift+2))``,
held at 65,535. The floor keeps a lock off an average that is still settling
after a restart, and for wide enough loops off the slow beat of a Costas loop
that is still pulling in (section "Lock dwell and Costas pull-in" below gives
the limits). In lock, an unlock count
counts consecutive metrics ``< unlock_thresh`` and clears on one at or above it, and
the detector unlocks when the count reaches ``max(unlock_dwell, 1)``. Both
counts clear on every change of state and on the clears of L, and they stop at
65,535. ``ctrl.clear`` also puts the detector out of lock, so a restart never
starts in lock. A load or a handover keeps the state, because the sequencer
reads a detector that drops out of lock in LOCK or TRACK as a lost lock and
freezes the loops in HOLD. The thresholds are Q1.15 two's complement and the
unlock threshold must lie below the lock threshold. ``status.carrier_locked``
is the state.

A lock that was kept through a load or a handover has not yet been seen on the
new average, so the detector also keeps a confirmation flag
(``status.lock_confirmed``). It is cleared by ``ctrl.clear``, ``ctrl.load``
and ``ctrl.handover`` and whenever the detector leaves lock. The lock count
runs while the detector is out of lock or not confirmed, with the rule above.
When it reaches D, a detector out of lock locks and is confirmed in the same
update, and a detector in lock is confirmed. A confirmed detector in lock runs
the unlock count alone, as before. For example, a lock seen in PULL_IN, where
only the FLL steers, leaves the handover with ``carrier_locked`` at 1 and
``lock_confirmed`` at 0, and the sequencer stays in LOCK until D consecutive
metrics of the new average have reached ``lock_thresh``. A clean lock that
holds from the restart is confirmed D - 1 metrics after the average first
reaches the threshold. At ``avg_shift = 4`` and a threshold of half the mean
that is the 11th metric, so the lock is confirmed on metric 10 + D after the
handover (74 with D = 64).

The per-symbol phase noise sets the metric, not the loop's phase error. For
ideal symbols the mean and the standard deviation of cos(M phi) per symbol are:

======  ===============  ===============
Es/N0   BPSK             QPSK
======  ===============  ===============
0 dB    0.37, 0.63       0.06, 0.71
3 dB    0.57, 0.51       0.16, 0.69
6 dB    0.75, 0.33       0.36, 0.62
10 dB   0.90, 0.14       0.66, 0.41
15 dB   0.97, 0.05       0.88, 0.16
======  ===============  ===============

Noise alone gives a mean of 0 and a standard deviation of 0.71. The metric's
standard deviation is about ``sqrt(2^-avg_shift / 2)`` times the per-symbol
one. We put both thresholds at least four metric standard deviations above 0
and the lock threshold four below the mean at the lowest Es/N0 of the mission,
but at least a quarter of that mean. The detector raises the lock dwell to
its floor by itself, and the host must also make ``lock_dwell`` at least
``1 / (2 Bn T)`` symbols of the Costas loop (see below). For the unlock
dwell the floor's length is enough, but there the detector does not enforce
it. For example, QPSK at Eb/N0 = 4 dB (Es/N0 = 7 dB, mean about 0.43) with
``avg_shift = 8`` has a metric noise of 0.03, so ``lock_thresh = 0.3`` (9830) and
``unlock_thresh = 0.15`` (4915) with dwells of 1,024 symbols, far above the
100 symbols that a loop of Bn T = 0.005 asks for.

Lock dwell and Costas pull-in
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FLL hands the Costas loop a residual offset. From within the loop's
lock-in range the loop locks without a cycle slip. From beyond it the loop
slips cycles while its integrator pulls in, and every slip is a beat of
cos(M phi): the phase passes slowly through zero error, the metric rises above
the lock threshold, and it falls again at the next slip. The slowest beats
come just past the lock-in range, where the phase hangs near the edge of the
detector range before it slips. A lock confirmed on such a beat takes the
sequencer into TRACK on a loop that slips again and loses the lock there.

``dv/tlm_carrier/carrier_figures.py`` runs the second-order loop of the design
procedure in the phase domain, with the loop delay and the detector's running
average, from 24 start phases and offsets up to ``4 Bn T / M`` Rs, with no
noise. The table gives the QPSK lock-in range (the largest offset from which
no start phase within a quarter of the detector range slips) and the longest
run of metrics at or above a threshold that ends before the last cycle slip.
The thresholds are fractions of the mean of cos(M phi):

======  =====  ============  ==============  ==============  ==============
Bn T    tau/T  Lock-in (Rs)  avg_shift 2     avg_shift 4     avg_shift 6
======  =====  ============  ==============  ==============  ==============
0.005   4      0.00225       44, 34, 23      47, 32, 5       38, 0, 0
0.005   8      0.00209       46, 35, 24      49, 33, 9       41, 0, 0
0.005   10     0.00200       48, 37, 24      51, 34, 10      42, 0, 0
0.01    4      0.00413       24, 18, 11      25, 11, 0       0, 0, 0
0.01    8      0.00350       27, 20, 13      28, 14, 0       0, 0, 0
0.01    10     0.00325       29, 22, 14      29, 16, 0       6, 0, 0
0.0025  8      0.00114       88, 68, 46      92, 68, 39      95, 37, 0
======  =====  ============  ==============  ==============  ==============

Each run cell lists the thresholds 0.25, 0.5 and 0.75 of the mean in turn.

The runs are counted in symbols and do not depend on M, because the detector
is linear over its whole range of 1/M turn, so a BPSK loop has the same runs
and twice the lock-in range (0.0042 Rs at Bn T = 0.005 and tau = 8 T). The
runs grow as 1/(Bn T), to about ``0.3 / (Bn T)`` symbols at a quarter of the
mean, and a longer average shortens them only once ``2^avg_shift`` nears the
loop's own time constant. A dwell of ``1 / (2 Bn T)`` symbols is thus at
least 1.7 times the longest run of the table, and a loop that is still pulling
in cannot complete it. The floor ``2^(avg_shift+2)`` of the detector covers these runs
by itself at ``avg_shift = 4`` for loops of Bn T = 0.005 and wider, but not
for narrower ones, so the host must size the dwell for those.

For example, take clean QPSK at 1 Msym/s with Bn T = 0.005, ``avg_shift = 4``
and ``lock_thresh = 0x4000`` (half the mean). The lock-in range is about
2.1 kHz, and an FLL that hands over just past it leaves a loop whose beats
hold the metric above the threshold for up to 34 symbols. A ``lock_dwell`` of 32
would confirm such a beat. The detector counts ``D = max(32, 2^6) = 64``
metrics instead, which no beat reaches, and the rule asks for
``max(2^6, 1 / (2 x 0.005)) = 100`` symbols, which also covers a threshold of
a quarter of the mean (runs up to 51 symbols).

Es/N0 estimator
---------------

``mbt_tlm_esn0`` applies M2M4 to the on-time symbols. For a constant-modulus
signal of power S in circular Gaussian noise of power N,
``M2 = S + N`` and ``M4 = S^2 + 4 S N + 2 N^2``, so with ``a = M4 / M2^2``:

``Es/N0 = sqrt(2 - a) / (1 - sqrt(2 - a))``

The estimate needs no carrier phase and no decisions, and it holds for BPSK
and QPSK alike.

Block sums
~~~~~~~~~~

A block holds ``N = 2^(esn0_block_log2 + 6)`` symbols. ``esn0_block_log2`` is
latched when a block starts, and ``ctrl.clear`` restarts the block. Every
on-time symbol while ``ctrl.run`` is high adds to two exact sums:

.. code-block:: text

   p   = I^2 + Q^2                     (32-bit unsigned)
   S2  = sum p                         (at most 2^52)
   S4  = sum floor(p^2 / 2^20)         (at most 2^63)

Log method
~~~~~~~~~~

At the end of a block, S2 and S4 go through the shared log2 (tracking page,
section "Shared log2"), which gives ``L2`` and ``L4`` in unsigned Q6.16. Then

``x = L4 + 20 + log2(N) - 2 L2``

in signed Q7.16, which is ``log2(a)``. x is limited to [0, 1). With
``j = x[15:8]`` and ``f = x[7:0]``

``esn0_db = G[j] + floor((G[j+1] - G[j]) * f / 256)``

where G is a 257-entry table in signed Q8.8 dB,
``G[j] = round(256 * clamp(10 log10(r(j / 256)), -10, 40))`` with
``r(x) = sqrt(2 - 2^x) / (1 - sqrt(2 - 2^x))``, ``G[0] = 40.0 dB`` and
rounding half away from zero. A negative x gives ``G[0]`` and an x of 1 or more
gives ``G[256] = -10.0 dB``. A zero S2 or S4 gives -10.0 dB. The table is in
``rtl/tlm_demod/mbt_tlm_esn0_table_pkg.sv``, generated by
``rtl/tlm_demod/gen_tlm_esn0_table.py``. ``status.esn0_db`` holds the last
estimate and ``status.esn0_valid`` pulses once per block.

Accuracy
~~~~~~~~

Within the 3 to 15 dB range the table and the log2 add under 0.01 dB. The
floor in S4 adds a relative error of about ``2^19 / A^4`` to M4 for a symbol
amplitude A, which is under 0.01 dB at 15 dB for A of 2^9 or more. The
statistical error dominates. For ideal symbols, the M2M4 estimate over N
symbols has these figures (mean error and the 95th percentile of the absolute
error, both in dB, from 400 blocks of Gaussian noise and QPSK, printed by
``dv/tlm_carrier/carrier_figures.py``):

======  ===============  ===============  ===============
N       3 dB             8 dB             15 dB
======  ===============  ===============  ===============
1024    0.01, 0.89       0.04, 0.50       0.00, 0.37
4096    0.02, 0.40       0.00, 0.25       0.01, 0.21
16384   -0.01, 0.21      0.00, 0.13       0.00, 0.09
======  ===============  ===============  ===============

The bias is under 0.05 dB from 1,024 symbols up, so a block of 4,096 symbols
(``esn0_block_log2 = 6``) or more keeps 95% of the estimates within 0.5 dB from
3 to 15 dB. Timing error and residual inter-symbol interference make the
modulus vary and read as noise, so the estimate at 15 dB also depends on the
matched filter and the timing loop. Above about 28 dB the table has too few
points near x = 0 and the estimate only indicates a high Es/N0.

Symbol-rate offset
------------------

``status.rate_offset`` is the timing loop's integrator (``rate_offset_o`` of
``mbt_tlm_timing``), signed Q0.32 in units of the timing step. The symbol-rate
offset in ppm is ``rate_offset / timing.step * 10^6``, positive when the
symbols come faster than nominal. The symbol-sync page defines the loop.

Wrapper and status
------------------

``mbt_tlm_demod`` connects the units:

=================  =====================================  ===============================================
Unit               Inputs                                 Notes
=================  =====================================  ===============================================
mbt_tlm_agc        cfg.agc, run, hold, clear, sample_i    detector on the matched-filter output
mbt_tlm_mf         cfg.filter.mf_coef, clear              on the AGC output
mbt_tlm_band_edge  cfg.filter, clear or load              on the AGC output, so a block after a load
                                                          starts from the new NCO
mbt_tlm_timing     cfg.timing, run, hold, clear           on the matched-filter output
mbt_tlm_carrier    cfg.carrier, ctrl, symbols, be_error   drives nco_cmd_o
mbt_tlm_lock       cfg.lock, run, clear, load, handover   on the Costas lock input, a load or a handover
                                                          restarts the average, keeps the state and
                                                          clears the confirmation
mbt_tlm_esn0       cfg.lock.esn0_block_log2, ctrl         on the symbols
=================  =====================================  ===============================================

Ports of ``mbt_tlm_demod`` (parameter ``LOAD_LEAD``, default 35):

=================  =====  ======================  ==============================================
Port               Dir    Type                    Notes
=================  =====  ======================  ==============================================
clk_i, rst_ni      in     logic                   600 MHz, asynchronous active-low reset
cfg_i              in     tlm_demod_cfg_t
ctrl_i             in     tlm_loop_ctrl_t         levels run, fll, costas, hold; pulses handover,
                                                  load, clear
settled_i          in     logic                   ``settled_o`` of the sequencer, shown as
                                                  status_o.timing_settled
sample_i           in     tlm_chain_sample_t      chain output at the matched-filter rate
nco_status_i       in     nco_status_t            sampled at a reload, clamp_hit arms one
nco_cmd_o          out    nco_cmd_t               load-mode writes, never while ctrl_i.hold
symbol_o           out    tlm_interp_t            on-time interpolants, one clock after the timing
                                                  unit, on_time always set
status_o           out    tlm_demod_status_t      see below
=================  =====  ======================  ==============================================

``status_o`` fields:

=================  ==============================================================
Field              Source
=================  ==============================================================
agc_gain           AGC gain, signed Q8.8
agc_limit          pulse, AGC gain limited
sat                pulse, AGC output or matched filter saturated
be_error           ``be_error.error[23:8]`` of the last band-edge error
fll_converged      FLL convergence test
be_alarm           band-edge alarm
handover_done      handover count reached
timing_settled     ``settled_i``, high once the settle count of the sequencer has
                   reached ``TIMING_SETTLE`` (``STATUS.SETTLED``)
timing_flag        timing integrator past its flag level
timing_sat         pulse, timing integrator limited
rate_offset        timing integrator, Q0.32 step units
carrier_locked     lock detector state
lock_confirmed     lock confirmed by a lock dwell since the last clear, load or
                   handover, never high out of lock
lock_metric        running mean of cos(M phi), Q1.15
loop_sat           pulse, nu or rho limited
esn0_valid         pulse, one per block
esn0_db            last estimate, signed Q8.8 dB
symbol_slip        pulse from the timing unit
loop_freq          nu
loop_rate          ``rho >>> 16`` (``rate_t``)
=================  ==============================================================

Latency
-------

========================================================  ==========================
Path                                                      Clocks
========================================================  ==========================
on-time symbol into the carrier to ``nco_cmd_o``          SYMBOL_TO_WRITE = 54
``be_error.valid`` to ``nco_cmd_o``                       BE_TO_WRITE = 30
update start (``nco_status_i`` taken) to ``nco_cmd_o``    WRITE_DELAY = 28
on-time symbol to the new ``lock_metric``                 LOCK_METRIC_LATENCY = 29
on-time symbol to the new ``carrier_locked``              LOCK_LATENCY = 30
``be_error.valid`` to ``fll_converged`` or alarm          FLL_STATUS_LATENCY = 5
last symbol of a block to ``esn0_valid``                  ESN0_LATENCY = 35
========================================================  ==========================

A path of L clocks turns an input in clock n into an output in clock n + L.
An update that finds the engine busy waits up to ``ENGINE_CLOCKS`` = 28 more
clocks. Symbols must be at least ``2 * ENGINE_CLOCKS`` apart, and so must
band-edge errors, which every rate in range meets by far.

Assertions
----------

* A pending slot never receives a second request, and the engine never
  starts while busy.
* ``nco_cmd_o.valid`` is never asserted with ``ctrl_i.hold`` and every write
  is a load-mode write of frequency and rate.
* A second-order Costas update leaves rho at zero.
* The lock state changes only on a metric test or a clear, and a load or a
  handover leaves it as it was.
* The lock is confirmed only on a metric test, only while locked and only
  after at least ``2^(avg_shift+2)`` metrics at or above the threshold, and a
  clear, a load or a handover takes the confirmation away.
* The alarm average stays within its range, and the convergence and alarm
  averages never run together.
* The Es/N0 logs come out on their fixed steps, and a block end never
  overlaps a symbol.
* Every handshake valid is known after reset.

Unit testbench
--------------

``make test-tlm_carrier`` feeds the carrier unit, the lock detector
and the Es/N0 estimator from a behavioural NCO at 120 clocks a symbol (with a
jitter of up to 4 clocks), with the NCO phase delayed by 8 symbols to stand
for the chain. The Es/N0 tests run the estimator alone at 64 clocks a symbol.
Band-edge errors come every fourth symbol with a slope of 2^14 LSBs per Rs.
``check.py`` recomputes every NCO write, every lock metric and state, the FLL
convergence and alarm flags and every Es/N0 value from the formulas of this
page and compares them exactly. It also checks the cases below, whose
results are those of a run on commit 1280f25:

==============  ============================================================  ============================
Test            Case and check                                                Result
==============  ============================================================  ============================
costas_bpsk     BPSK at 0.002 Rs, 20 dB, second order, Bn T = 0.01, phase     RMS error 0.0015 turn
                error RMS under 0.02 turn over the last 500 symbols
costas_qpsk     QPSK at 0.002 Rs, third order, same check                     0.0019 turn
ramp_third      QPSK on a ramp of 0.001 Rs per 1,000 symbols, third order,    0.0017 turn, rate 1.7% high
                phase error as above, mean written rate of the last 500
                writes within 5% of the ramp
fll_pullin      FLL alone from 0.05 Rs, then handover to the Costas loop.     0.00027 Rs left, locked
                Converged, under 0.005 Rs left, no alarm, locked at the end
lock_dwell      BPSK with a noise burst (-3 dB) from symbol 1,500 to 2,000,   lock, unlock, lock
                at least three lock state changes
alarm           Costas lock with the band-edge error biased by 1,024 LSBs     alarm raised
esn0_3          three blocks of 4,096 QPSK symbols, each within 0.05 dB of    3.13, 2.90, 2.86 dB
                M2M4 in floating point, mean within 0.5 dB
esn0_8          as above at 8 dB                                              7.91, 7.72, 7.95 dB
esn0_15         as above at 15 dB                                             14.93, 15.09, 15.11 dB
esn0_floor      noise alone in 100 blocks of 64 symbols, some block at        45 blocks at -10.0 dB
                -10.0 dB and the mean below 0 dB
esn0_small      QPSK at an amplitude of 40 and 20 dB in 10 blocks of 64       40.0 dB in every block
                symbols, where the floor in S4 makes x negative, every block
                at 40.0 dB
zero_symbols    BPSK lock as in costas_bpsk with I = Q = 0 from symbol 1,500  lock, unlock, lock
                to 2,000, all 500 zero, three lock state changes and the
                phase error check
handover_busy   QPSK at 0.002 Rs, both loops steering through a handover of   15 in the same clock, 42 on
                400 updates, band-edge errors 20 to 28 clocks after every     a busy engine
                fourth symbol. At least 3 FLL requests meet a Costas request
                in the same clock and 10 find the engine busy
lock_restarts   BPSK lock as in lock_dwell with a load at symbol 1,200, a     in lock through both, out of
                handover at 1,600 and a clear at 2,200. In lock after the     lock after the clear, relock
                load and the handover with the metric restarted, out of
                lock after the clear, locked at the end
lock_beat       Clean QPSK at 0.0028 Rs, second order at Bn T = 0.005,        4 slips, the last at symbol
                lock_thresh 0.25, lock_dwell 24, avg_shift 4, handover at     325, confirmed at 718 on 64
                the start. The loop slips before it locks, the lock is not    metrics
                confirmed before the last slip, and the confirming run is
                exactly D = 64 metrics
==============  ============================================================  ============================

The first nine rows take about 110 CPU-seconds, and the four after them add
about 28 with the coverage counters on. ``lock_beat`` takes about 2 seconds
without them.
