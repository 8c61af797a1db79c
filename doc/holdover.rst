C/N0 and holdover
=================

Two units keep the receiver on a carrier through a fade. ``mbt_cn0_est`` (in
``rtl/track/``) estimates the channel-0 carrier-to-noise density once per C/N0
interval from the AGC-normalized loop samples. ``mbt_holdover`` (in
``rtl/holdover/``) learns the carrier frequency and Doppler rate from the NCO
while the PLL is locked and the C/N0 is good, declares loss and recovery from
the C/N0 with hysteresis, and on loss writes the extrapolated frequency and
the estimated rate into the NCO, which then runs open loop until the loop
takes over again. The sequencer decides the states from their outputs.

The method follows the thesis *Receptor digital para medição de balizas de
satélite* (sections 3.4.2 and 4.6): the NCO is frozen on a frequency averaged
only over periods with a good C/N0, loss and recovery use separate
thresholds, and a wait without recovery ends in a new search. We extend it
with a rate estimate, because a LEO carrier moves by kilohertz during a fade
of a few seconds, and we keep none of its constants.

Time base
---------

Both units work on loop samples (clocks with ``set_i.valid``). ``mbt_cn0_est``
marks every loop sample with a ``tick`` one clock later, and ``mbt_holdover``
does all of its per-sample work on that tick. Times are counted in ADC
samples as a 48-bit label ``tau``: the n-th tick since reset (n = 0, 1, ...)
has ``tau = n * loop_decim`` modulo 2^48. With ``adc_valid_i`` high all the
time, one ADC sample is one clock, so labels and clocks differ by a constant.

A C/N0 interval is ``2^I`` consecutive loop samples, with
``I = interval_log2``. The intervals follow each other without gaps from
reset. The settings ``sub_log2``, ``interval_log2`` and ``bw_db`` are
latched together on the first loop sample of each interval, so a change takes
effect at the next interval, and every result carries the ``bw_db`` that
belongs to the b it was summed with. A ``sub_log2`` above 10 acts as 10, and ``interval_log2`` is
limited to the range from b + 1 to 24. Choose ``I = pll_sum_log2 + k`` to make the interval 2^k PLL sums
long. The interval is not aligned to the coherent sums of the tracking unit,
which the estimator does not need.

C/N0 estimator
--------------

Method
~~~~~~

We use the narrowband-over-wideband power ratio with two sub-blocks. The
interval is cut into pairs of sub-blocks of ``L = 2^b`` loop samples each
(``b = sub_log2``). For a pair with channel-0 sums A (first sub-block) and
B (second), ``|A + B|^2`` is the narrowband power and ``|A - B|^2`` is twice
the wideband power minus the narrowband power. For a carrier of amplitude
``a`` per sample in complex noise of variance ``s2`` per sample,

.. code-block:: text

   E|A + B|^2 = 4 a^2 L^2 + 2 L s2        E|A - B|^2 = 2 L s2

so ``(S - D) / (2 D)`` estimates ``a^2 L / s2`` when S and D sum these two
powers over the interval. Multiplying by ``f_loop / L`` gives C/N0 in Hz:

``C/N0 = (S - D) / D * f_loop / 2^(b+1)``

Only differences of whole sub-blocks enter, so the estimate does not depend
on the carrier phase. A residual frequency offset ``df`` rotates B against A
by ``phi = 2 pi df L / f_loop``. With no noise the estimate then becomes
``cos(phi) / (1 - cos(phi)) * f_loop / L``, which is the ceiling that the
offset puts on the result. Short sub-blocks keep it high:

==============================  ==============  ==============  ==============
Sub-block                       df = 10 Hz      df = 100 Hz     df = 500 Hz
==============================  ==============  ==============  ==============
0.2 ms (5 kSPS, b = 0)          78.0 dB-Hz      58.0 dB-Hz      43.3 dB-Hz
0.256 ms (1 MSPS, b = 8)        74.8 dB-Hz      54.8 dB-Hz      39.5 dB-Hz
==============================  ==============  ==============  ==============

The held frequency is within a few hertz of the carrier after a normal fade,
so recovery is declared as soon as the carrier returns. A carrier that has
drifted by a large fraction of ``f_loop / (4 L)`` is not seen, and the
holdover timeout then sends the sequencer to REACQUIRE.

Arithmetic
~~~~~~~~~~

Let p be the position of a loop sample in its interval (0 to 2^I - 1) and x
its channel-0 value (``set_i.ch[0]``, 24-bit re and im). The sample belongs to
the first sub-block of a pair when ``p[b] = 0`` and to the second when
``p[b] = 1``. At the end of each pair, for the real and the imaginary part
separately:

.. code-block:: text

   u = (A + B) >>> (b + 5)          20-bit two's complement
   w = (A - B) >>> (b + 5)
   S = S + u_re^2 + u_im^2          exact, unsigned
   D = D + w_re^2 + w_im^2

``>>>`` is an arithmetic shift (floor). A pair holds 2^(b+1) samples of at most
2^23 in magnitude, so ``|u|`` and ``|w|`` stay within 2^19 and nothing
saturates. S and D start from zero in every interval and stay below 2^62 for
``I <= 24``. The shift leaves the AGC-levelled carrier (amplitude 2^15.5) at
2^11.5 in u, and the floor adds about 1/3 LSB^2 per component to D, which is
0.1 dB at 65 dB-Hz and less below.

At the end of the interval, with ``log2`` the value of ``mbt_log2`` taken as
the integer ``Lg = int * 2^16 + frac``:

.. code-block:: text

   if D == 0:          cn0 = 0x7FFF, sat = 1
   else if S <= D:     cn0 = 0x8000, no_signal = 1
   else:
       diff = Lg(S - D) - Lg(D)                    signed
       y    = (diff * 197283) >>> 24               Q8.8 dB, 197283 = round(2^16 10 log10 2)
       cn0  = y + bw_db, limited to [-2^15, 2^15 - 1], sat = 1 if limited

``bw_db`` is host-written: ``round(256 * 10 log10(f_loop / 2^(b+1)))``. For
example 5 kSPS with b = 0 gives 33.98 dB (0x21FB), and 1 MSPS with b = 8
gives 32.91 dB (0x20E8).

The estimate spreads with the number of pairs per interval, ``K = 2^(I-b-1)``.
At a sub-block SNR ``r = (C/N0) L / f_loop`` its relative standard deviation
is about ``sqrt((1 + 2 r)^2 + 1) / (2 r sqrt(K))``. At 30 dB-Hz
with 0.2 ms sub-blocks and 2,048 pairs (0.82 s) that is 0.4 dB.

Outputs
~~~~~~~

``cn0_o`` (``cn0_status_t``):

==================  ==================================================================
Field               Meaning
==================  ==================================================================
tick                pulse, one clock after every ``set_i.valid``
last                with tick, the last loop sample of an interval
interval_log2       with tick, the I of the interval that the sample belongs to
valid               pulse, result of the interval that ended, ``CN0_LATENCY`` clocks after its last tick
cn0                 signed Q8.8 dB-Hz, held until the next valid
no_signal           with cn0: S <= D
sat                 with cn0: the result was limited
==================  ==================================================================

``CN0_LATENCY`` is 34 clocks. Loop samples must be at least 8 clocks apart
(the system gives at least 600).

Holdover
--------

Estimates
~~~~~~~~~

The holdover unit keeps these states:

==========  ==============================  ==================================================
State       Format                          Meaning
==========  ==============================  ==================================================
f           ``freq_t``                      frequency estimate at time ``t_ref``
v           64-bit signed, ``freq_t``       rate estimate, frequency change per interval
r_out       ``rate_t``                      rate estimate in NCO units
t_ref       48-bit label                    reference time of f
fresh       1 bit                           f and r_out still come from the seed
seeded      1 bit                           a seed has been taken since reset
==========  ==============================  ==================================================

On every tick the unit adds ``nco_status_i.freq`` into an accumulator and
ANDs ``locked_i`` into a lock flag. At the end of the interval it forms the
mean and the midpoint time

.. code-block:: text

   z     = Fsum >>> I                  mean NCO frequency, freq_t
   Ts    = loop_decim << I             ADC samples per interval, must be < 2^32
   t_mid = tau_last - ((Ts - loop_decim) >> 1)     modulo 2^48

where ``tau_last`` is the label of the interval's last tick. For a linear ramp
the mean of equally spaced samples is the value at the midpoint, so z belongs
to ``t_mid``. ``nco_status_i`` shows the NCO 4 samples late, and that offset is
the same for every value the unit takes, so it cancels except in the load
(see `NCO load`_).

The interval qualifies when ``locked_i`` was high on every tick of it, its
C/N0 result has ``cn0 >= qualify_thresh`` and ``no_signal = 0``, and
``seeded`` is set. The sequencer drives ``locked_i`` high in PLL state once
the tracking unit has reported both ``pll_locked`` and ``handover_done`` for
``LOCK_DWELL`` consecutive tracking updates, and low again as soon as either
falls (see :doc:`control`). The dwell starts from the later of the two, so no
update with the FLL terms still in can fall inside a qualifying interval, and
the transient left when they go out has the whole dwell to decay.

The first qualifying interval after a seed sets the rate from the loop, not
from the NCO. With the third-order loop (``pll_third_order``) it takes ``r1``,
the ``loop_rate`` of the tracking status that came with the last
``loop_rate_valid`` pulse at or before the interval's last tick. That is the
loop's own filtered rate state, which the NCO rate word only follows in steps.
With the second-order loop, whose rate state does not track, it keeps the
seeded rate, so ``r1 = r_out``.

Then, with all sums exact and every result limited to its format (``sat``
pulses when a limit is hit):

.. code-block:: text

   if fresh:
       fp = f + r_out * (t_mid - t_ref)       product exact, difference taken as 33-bit signed
   else:
       fp = f + v
   if qualifies and fresh:                    first qualifying interval after a seed
       fn = z
       v  = r1 * Ts
       fresh = 0
   else if qualifies:
       e  = z - fp
       fn = fp + (e >>> alpha_shift)
       v  = v  + (e >>> beta_shift)
   else:
       fn = fp
   f = fn limited to [limit_lo, limit_hi]
   t_ref = t_mid
   if fn was outside [limit_lo, limit_hi]:
       v = 0, r_out = 0
   else if not fresh:
       r_out = convert(v)

Every interval predicts, so t_ref never falls more than one interval behind,
and only a qualifying interval corrects.

The tracking limits (``FMIN`` and ``FMAX``, ``limit_lo_i`` and
``limit_hi_i``) bound the held frequency as they bound the loop. When the new
f would leave them, f stops at the limit and the rate estimate is cleared, as
the loop clears its rate state and the NCO its rate at the same limits. Every
later prediction then stays at the limit until a qualifying interval pulls f
back inside. A limit hit also pulses ``sat``. For example, with
``FMAX`` at 200 MHz and a held ramp of +5 kHz/s that reaches it, f stays at
200 MHz and ``r_out`` reads zero from the end of that interval. This is an alpha-beta tracker with
``alpha = 2^-alpha_shift`` and ``beta = 2^-beta_shift``. It follows a constant
Doppler rate with no steady error, where a plain average of the NCO frequency
would lag a 5 kHz/s ramp by the ramp times half the averaging time.

Rate conversion
~~~~~~~~~~~~~~~

The NCO wants the rate per ADC sample, ``v / Ts``, and Ts is not a power of
two. At the end of every interval the unit starts the shared divider
(``mbt_divider``, 64-bit dividend, 33-bit divisor) on

.. code-block:: text

   E     = bit length of Ts                       (2^(E-1) <= Ts < 2^E)
   recip = floor((2^(31+E) - 1) / Ts)             2^31 <= recip < 2^32

so the reciprocal always follows the settings that were active in that
interval, which covers every commit. Then with ``vh = v >>> 32`` (signed) and
``vl = v[31:0]`` (unsigned):

.. code-block:: text

   convert(v) = floor(vh * recip * 2^(1-E)) + floor(vl * recip * 2^-(31+E))

limited to the ``rate_t`` range. The two floors make the result at most one
LSB (0.0195 Hz/s) below ``floor(v / Ts)``.

The divider works out one quotient bit per trial subtraction. The trial value
and the divisor rotate through one adder a chunk at a time, and the choice
between the difference and the restored value is made in the clock after the
last chunk. A quotient bit therefore takes ``ceil((DIVISOR_W + 1) / 24) + 1``
clocks, and ``done_o`` pulses that number times ``DIVIDEND_W`` plus one clocks
after the ``start_i`` clock. For the 64-bit dividend and the 33-bit divisor
used here that is 3 clocks per bit and 193 clocks in all, which the
processing of an interval overlaps with its first arithmetic steps.

Seed
~~~~

``seed_i`` is pulsed by the sequencer when VERIFY succeeds. On the first tick
at or after the pulse the unit takes ``f = nco_status_i.freq``, ``r_out = nco_status_i.rate``,
``t_ref`` = the tick's label, and sets ``fresh`` and ``seeded``. The lock flag
of the current interval is cleared, so the interval that holds the seed never
qualifies, and so is its owner flag (see below). Until the first qualifying interval the estimate is extrapolated
from the seed at the seed's rate. That interval then loads the measured mean
frequency and the rate ``r1`` instead of correcting, so a new carrier never
inherits the estimates of an earlier one. A seed that arrives while an interval is being
processed is applied after it, in tick order.

Loss, recovery and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~

The two counts below move only on a C/N0 result whose whole interval was
spent with a loop or the holdover unit owning the NCO (``owner_i`` is
``OWNER_TRACK`` or ``OWNER_HOLDOVER``, so the states FLL, PLL and HOLDOVER).
Like the lock flag, an owner flag is ANDed on every tick of the interval and
held with the interval's sums, and the owner must also be one of these two in
the result's ``valid`` clock. Any other result leaves the counts as they are.
For example, with ``loss_count`` = 1 and 33 ms intervals, the interval that
holds the entry to FLL from VERIFY may be mostly SEARCH and VERIFY. Its
result arrives in FLL but does not count, because its first ticks were owned
by acquisition.

The seed tick (the tick that takes the seed, see below) clears the owner flag
of its interval as it clears the lock flag, so the result of the interval that
holds the seed tick never counts, even when a loop owned the NCO on every one
of its ticks. We do this because the first samples of that interval can have
been mixed while the acquisition unit still owned the NCO (they reach the unit
through the decimation chain after the owner changed), so its C/N0 does not
describe the carrier that the loop now tracks.

Both counts clear on ``seed_i``, which marks the entry to FLL from VERIFY, and
the clear wins over a result in the same clock. A loss left from a long search at low C/N0 can therefore never
send a newly verified carrier to HOLDOVER. Each result that counts updates
them as follows, each held at 255:

* ``below`` counts consecutive intervals with ``cn0 < loss_thresh`` or
  ``no_signal``, and clears on any other.
* ``above`` counts consecutive intervals with ``cn0 >= recovery_thresh`` and
  not ``no_signal``, and clears on any other.

``status_o.low`` is ``below >= 1``, ``status_o.loss`` is
``below >= loss_count`` and ``status_o.recovered`` is
``above >= recovery_count``. ``recovery_thresh`` must be above
``loss_thresh``, which gives the hysteresis, and both counts must be at least
1. While ``hold_i`` is high the unit counts C/N0 results in ``held``, and
``status_o.timeout`` is ``held >= timeout``. ``held`` clears when ``hold_i`` is
low.

NCO load
~~~~~~~~

When ``hold_i`` rises the unit arms a load. It takes the load on the first
tick at which no interval is being processed, and writes, ``HOLD_LATENCY``
clocks after that tick,

.. code-block:: text

   f_load = f + r_out * (tau + LOAD_LEAD - t_ref)
   nco_cmd_o: valid, NCO_LOAD, freq_en, rate_en, freq = f_load, rate = r_out

where tau is the label of that tick. ``f_load`` is limited to
``[limit_lo, limit_hi]``, and when it was outside, the write carries a rate
of zero instead of ``r_out``, so the NCO stops at the limit. The load leaves
the estimates as they are, and the next interval's prediction reaches the
limit by itself. ``HOLD_LATENCY`` is 29 clocks and
``LOAD_LEAD`` is 36 samples, which is ``HOLD_LATENCY`` plus 2
clocks of steering, 1 clock for the write to reach the NCO's next sample and
4 samples for the status delay, so the written frequency is the estimate for
the first sample that steps with it. The NCO then ramps at ``r_out`` with
the loop filter frozen (``TRK_HOLD``). ``status_o.loaded`` is high from the write
until ``hold_i`` falls. Exactly one load is issued per rise of ``hold_i``,
and none once ``hold_i`` has fallen, even if its computation had started. The
tracker keeps predicting through the fade, so the estimate and the open-loop
NCO stay together. Processing an interval takes at most ``PROCESS_CLOCKS``
(400) clocks, so the load is taken within one loop sample plus that.

Settings
~~~~~~~~

``cn0_cfg_t``:

==================  ======  ===================================================
Field               Bits    Meaning
==================  ======  ===================================================
sub_log2            4       b, sub-block of 2^b loop samples, 0 to 10
interval_log2       5       I, interval of 2^I loop samples, b + 1 to 24
bw_db               16      10 log10(f_loop / 2^(b+1)), signed Q8.8 dB
==================  ======  ===================================================

``holdover_cfg_t``:

==================  ======  ===================================================
Field               Bits    Meaning
==================  ======  ===================================================
loss_thresh         16      signed Q8.8 dB-Hz
recovery_thresh     16      signed Q8.8 dB-Hz, above loss_thresh
qualify_thresh      16      signed Q8.8 dB-Hz, an interval below it never corrects
loss_count          8       intervals below loss_thresh that declare loss, 1 to 255
recovery_count      8       intervals above recovery_thresh that declare recovery, 1 to 255
timeout             16      C/N0 results in HOLDOVER before REACQUIRE
alpha_shift         4       alpha = 2^-alpha_shift, 1 to 15
beta_shift          4       beta = 2^-beta_shift, 1 to 15, with beta < 4 - 2 alpha
loop_decim          20      ADC samples per loop sample, as for tracking
==================  ======  ===================================================

Ports
~~~~~

``mbt_cn0_est``:

==============  =====  ===============  ========================================
Port            Dir    Type             Notes
==============  =====  ===============  ========================================
clk_i, rst_ni   in     logic
cfg_i           in     cn0_cfg_t        live, latched per interval
set_i           in     loop_set_t       normalized sets, channel 0 used
cn0_o           out    cn0_status_t     ticks and results
==============  =====  ===============  ========================================

``mbt_holdover``:

==================  =====  ===================  ====================================
Port                Dir    Type                 Notes
==================  =====  ===================  ====================================
clk_i, rst_ni       in     logic
cfg_i               in     holdover_cfg_t       live
limit_lo_i          in     freq_t               tracking limit ``FMIN``, live
limit_hi_i          in     freq_t               tracking limit ``FMAX``, live
third_order_i       in     logic                ``pll_third_order``, live
cn0_i               in     cn0_status_t         from ``mbt_cn0_est``
nco_status_i        in     nco_status_t         freq and rate, taken on ticks
loop_rate_i         in     rate_t               ``track_status_t.loop_rate``
loop_rate_valid_i   in     logic                pulse, ``track_status_t.loop_rate_valid``
owner_i             in     nco_owner_e          NCO owner of the sequencer state
locked_i            in     logic                level, PLL lock held for the dwell
seed_i              in     logic                pulse, first clock of FLL after VERIFY
hold_i              in     logic                level, sequencer in HOLDOVER
nco_cmd_o           out    nco_cmd_t            one load per HOLDOVER visit
status_o            out    holdover_status_t    levels, ``updated`` and ``sat`` pulses
==================  =====  ===================  ====================================

Three modules sit inside. ``mbt_holdover_sums`` keeps the sample labels, the
frequency sum, the lock flag and the loop rate, and hands a snapshot of each
interval to ``mbt_holdover_tracker``, which runs the arithmetic above and the
NCO load through ``mbt_holdover_engine`` (one add, subtract or multiply at a
time). ``mbt_holdover`` itself holds the C/N0 counts, the seed and the load
arming.

``holdover_status_t`` carries ``low``, ``loss``, ``recovered``, ``timeout``,
``loaded``, ``seeded``, ``fresh``, ``updated`` (pulse at the end of each
interval's processing), ``qualified`` (with updated, the interval corrected or
loaded the estimates), ``sat`` (pulse), ``freq`` (f), ``rate`` (r_out) and
``cn0`` (the last result).

Sequencer states
----------------

HOLDOVER and REACQUIRE join the states of :doc:`control`. The new inputs of
``mbt_sequencer`` are the ``status_o`` fields ``low``, ``loss``,
``recovered``, ``timeout`` and ``loaded`` of ``mbt_holdover``. Its new outputs
are ``hold`` (state is HOLDOVER), ``seed`` (pulse in the first clock of FLL
when it was entered from VERIFY) and ``locked`` (state is PLL and
``pll_locked`` and ``handover_done`` have both held for ``LOCK_DWELL``
updates). There is one new setting, ``REACQ_LIMIT`` (8 bits, failed narrow
searches before SEARCH).

=========  =============  ===========  ==========  ======  =====================================================
State      Code           NCO owner    Tracking    AGC     Waits for
=========  =============  ===========  ==========  ======  =====================================================
HOLDOVER   5              holdover     TRK_HOLD    frozen  recovery or timeout, at most (Th + 2) Ni + 1 samples
REACQUIRE  6              acquisition  TRK_OFF     frozen  a candidate, at most REACQ_LIMIT narrow sweeps
=========  =============  ===========  ==========  ======  =====================================================

The rows below replace the FLL and PLL rows of the transition table and add
the new states. They come after the IDLE and restart rows, and within a state
the first row that applies wins.

=============  ==================================================================  ==========  ================================
From           Condition                                                           To          Action
=============  ==================================================================  ==========  ================================
VERIFY         verified event                                                      FLL         stop acquisition, seed pulse
VERIFY         rejected event, entered from REACQUIRE                              REACQUIRE   narrow sweep goes on
VERIFY         rejected event, entered from SEARCH                                 SEARCH      sweep goes on
VERIFY         VERIFY_TIMEOUT                                                      SEARCH      new search
FLL            recovery count above RECOVERY_BUDGET                                REACQUIRE   narrow start
FLL            ``loss``, except in the ``seed`` clock                              HOLDOVER    count + 1
FLL            ``fll_converged``, after one update in this visit                   PLL
FLL            FLL_TIMEOUT                                                         SEARCH      new search
PLL            ``loss``                                                            HOLDOVER    count + 1
PLL            ``pll_locked`` fell after it was high in this visit, with ``low``    HOLDOVER    count + 1
PLL            ``pll_locked`` fell after it was high, or PLL_TIMEOUT               FLL         count + 1
HOLDOVER       ``loaded`` and count above RECOVERY_BUDGET                          REACQUIRE   narrow start
HOLDOVER       ``loaded`` and ``recovered``                                        FLL         track load pulse
HOLDOVER       ``loaded`` and ``timeout``                                          REACQUIRE   narrow start
REACQUIRE      candidate event                                                     VERIFY      remember narrow
REACQUIRE      sweep-end event that makes the failed count reach REACQ_LIMIT       SEARCH      new search
=============  ==================================================================  ==========  ================================

A narrow start cancels the acquisition unit in the first clock of REACQUIRE
and starts it with ``narrow`` in the second, as a new search does. The
acquisition unit then searches around the NCO, which the holdover load has
left at the extrapolated frequency ramping at the held rate. The failed count
counts sweep-end events in REACQUIRE and in a VERIFY entered from it, and is
cleared on every entry to REACQUIRE from FLL or HOLDOVER.

The recovery count adds one on every HOLDOVER entry and every PLL-to-FLL
return. It is cleared when ``locked`` rises and on
every entry to IDLE, SEARCH or REACQUIRE from another state.

The owner change to holdover needs no track load. The change from holdover
back to tracking pulses ``track_ctrl.load`` as every owner change does, so the
FLL starts from the held frequency and rate.

Bound from HOLDOVER entry
~~~~~~~~~~~~~~~~~~~~~~~~~

Let B be ``RECOVERY_BUDGET``, F ``FLL_TIMEOUT``, P ``PLL_TIMEOUT``, H
``HANDOVER_UPDATES``, Ld ``LOCK_DWELL`` and Th ``timeout``. Count time in loop samples, with
``Ni = 2^I`` per C/N0 interval and ``Nu = 2^max(fll_sum_log2, pll_sum_log2)``
per tracking update. A HOLDOVER visit lasts at most ``(Th + 1) Ni + Ni + 1``
loop samples: the load comes within one loop sample and one interval's
processing, and a timeout of Th results needs at most Th + 1 interval ends. A
FLL visit lasts at most ``(F + 1) Nu``, and a PLL visit that does not reach
the dwell at most ``(P + H + Ld + 2) Nu``. Every HOLDOVER visit is followed by at
most one FLL and one PLL visit before the count grows again, so after at most
B + 1 such rounds the count passes B and the next FLL or HOLDOVER state exits
to REACQUIRE:

   From any HOLDOVER entry, within
   ``(B + 1) ((Th + 2) Ni + 1 + (F + P + H + Ld + 3) Nu) + 2`` loop samples, the
   sequencer is in IDLE, SEARCH or REACQUIRE, or ``locked`` is high.

Clock cycles between loop samples do not matter, since every wait counts
loop samples, updates or intervals. The settings are live, so the bound holds
from the last change of the sequencer or holdover settings.

Held-frequency error
--------------------

After a fade that starts at time t0, the NCO error at time t is

``err(t) = df + dr (t - t_ref) + q``

where df and dr are the errors of f and ``v / Ts`` at the reference time, and
q is the rate rounding. The last qualifying interval ends no later than t0,
so ``t - t_ref <= (t - t0) + 1.5 Ti`` with ``Ti`` the interval in seconds.

* A constant Doppler rate gives no steady df or dr, so both are noise. With a
  white error of standard deviation ``sz`` on each interval mean z, the
  alpha-beta tracker's steady variances are
  ``sf^2 = sz^2 (2 alpha^2 + beta (2 - 3 alpha)) / (alpha (4 - 2 alpha - beta))``
  and ``sr^2 = sz^2 (2 beta^2 / Ti^2) / (alpha (4 - 2 alpha - beta))``.
* The rate rounding adds at most one LSB in ``convert`` and the NCO uses
  ``r_out`` exactly, so ``|q| <= 0.0195 Hz/s (t - t_ref)``. The other
  roundings are below 1e-4 Hz.

We bound ``|err| <= 4 (sf + sr (t - t_ref)) + 0.0195 Hz/s (t - t_ref)``.

Example with a 5 kHz/s ramp and a 5 s fade: ``f_loop = 5 kSPS``,
``I = 10`` (Ti = 0.2048 s), ``alpha = 1/4``, ``beta = 1/32`` and
``sz = 0.0625 Hz`` (2 Hz RMS of NCO frequency noise per loop sample in lock,
averaged over 1,024 samples). Then ``sf = 0.027 Hz``, ``sr = 0.0145 Hz/s`` and
``t - t_ref <= 5.31 s``, so the bound is 0.42 Hz + 0.10 Hz = 0.52 Hz. An
exponential average over the same data would be about 512 Hz behind. For a
PLL at 35 dB-Hz with a 10 Hz loop the phase noise is 0.056 rad, and the
interval mean has ``sz = sqrt(2) 0.056 / (2 pi Ti)``, which is 0.06 Hz for
Ti = 0.2 s, so the same bound applies. A change of Doppler rate during the fade
is not predictable, and a jerk J adds ``J (t - t_ref)^2 / 2``.

Held rate after lock
--------------------

The rate that a fade holds is ``r_out``, so its error right after lock
matters most. Let the first qualifying interval be number 0, with the true
rate rho (Hz/s) and the true frequency x_n at the midpoint of interval n.
Write the errors in frequency units per interval, ``ef_n = f_n - x_n`` and
``ev_n = v_n - rho Ti``. Interval 0 loads ``ef_0 = w_0`` and
``ev_0 = (r1 - rho) Ti``, where w_n is the error of the mean z_n. Every
later qualifying interval gives

.. code-block:: text

   [ef_n+1, ev_n+1] = A [ef_n, ev_n] + [alpha, beta] w_n+1
   A = | 1 - alpha   1 - alpha |
       | -beta       1 - beta  |

so ``ev_n = A^n[1,0] ef_0 + A^n[1,1] ev_0`` plus the filtered noise of
w_1 to w_n. The eigenvalues of A have magnitude ``sqrt(1 - alpha)``, so the
start errors decay, and the largest ``|A^n[1,1]|`` is 1 (n = 0). With
``G = max |A^n[1,0]|`` over n, which is 0.0834 for alpha = 1/4 and
beta = 1/32 and 0.174 for alpha = 1/2 and beta = 1/8, the held rate after any
number of qualifying intervals obeys

``|r_out - rho| <= |r1 - rho| + 4 (G sz / Ti + sr) + 0.0195 Hz/s``

with sz and sr as in the section above and the last term the rounding of
``convert``. The first term is the error of the loop's rate state at the end
of interval 0 with the third-order loop, and the error of the seeded rate
with the second-order loop, which the tracker then removes with the decay
of A (about 0.87 per interval for alpha = 1/4). No interval mean of the NCO
rate word enters, so a short interval no longer passes the rate steps of a
single loop update to the estimate.

The bound takes the interval means as the carrier plus white noise, so it
holds only once the loop has settled. ``LOCK_DWELL`` must therefore cover the
loop's own transient after the handover. Every qualifying interval moves v
by ``beta e``, so a loop frequency that still swings by D over the first
intervals after the dwell can add up to about ``beta D / Ti`` to the held
rate, which is 300 Hz/s for D = 10 Hz at Ti = 1.024 ms and beta = 1/32. The
held rate comes from the loop only with the third-order loop, so the dwell
is sized from that loop's slowest mode, and four of its time constants are
enough. COMMIT refuses a shorter dwell: the ``LOCK_DWELL`` check of
:doc:`interface` bounds it from below by ``PLL_C2`` or ``PLL_C3``, the loop
order and the update period, and its bound is at least four slowest time
constants of the design procedure's loops in either order. For example, the
10 Hz third-order loop has a slowest time constant of about 128 ms, so four
of them are about 0.51 s or 8,000 updates of 64 us, and the check asks for at
least 16,384 updates, because its rounding to leading ones costs a factor
of two here. The dwell counts from the end of the handover, so it need not
cover the handover too.

Example at 1 MSPS with 1.024 ms intervals (I = 10), alpha = 1/4,
beta = 1/32, a 10 Hz third-order loop at 70 dB-Hz: the phase noise is
0.001 rad, ``sz = sqrt(2) 0.001 / (2 pi Ti) = 0.22 Hz``, so
``G sz / Ti = 17.9 Hz/s`` and ``sr = 10.2 Hz/s``, and the held rate is within
``|r1 - rho| + 112 Hz/s``. At 5 kSPS with I = 10 and the numbers of the
section above the same sum is ``|r1 - rho| + 0.18 Hz/s``.

Verification
------------

The testbench in ``dv/holdover`` drives both units at a 5 kSPS loop rate
(``loop_decim`` = 120,000) with sets 8 clocks apart instead of 120,000 clocks.
Both units count time in labels of ``loop_decim`` ADC samples per set, so
ramps and fades keep their true scale in seconds while the simulation runs
15,000 times faster, and every test ends within a minute. A
behavioural NCO follows the carrier with white frequency noise while the
testbench's sequencer model is in lock, and runs open loop from the holdover
load otherwise. Every input of the units is logged, and ``check.py`` replays
it through the model (``dv/model/mbt_model/holdover.py``) and compares every
C/N0 result, every interval update and every NCO load exactly.

=====================  =========================================================================
Test                   Checks
=====================  =========================================================================
cn0_sweep              C/N0 from 30 to 65 dB-Hz in 5 dB steps, three intervals of 0.82 s each,
                       exact against the model and within 4 standard deviations (formula above)
                       plus 0.2 dB of the true value
ramp_fade              5 kHz/s ramp, 5 s fade: held-frequency error at the end of the fade within
                       the bound above, recovery declared without timeout
drift_beyond           rate change of 400 Hz/s during a 3 s fade: recovery never declared, timeout
scintillation          C/N0 crossing both thresholds every few intervals: loss, recovery and
                       qualification exactly as the model
verify_seed            a second carrier seeded after a first one: the first qualifying interval
                       loads its measured frequency and the rate r1
=====================  =========================================================================

Results of ``make test-holdover`` on commit 1280f25:

=====================  =========================================================================
Test                   Result
=====================  =========================================================================
cn0_sweep              all 24 intervals within tolerance, largest error 0.52 dB at 30 dB-Hz
                       (tolerance 1.78 dB there), 0.23 dB or less at 35 dB-Hz and above
ramp_fade              held-frequency error -0.138 Hz against the 0.52 Hz bound, recovery declared
                       0.41 s after the fade
drift_beyond           1,200 Hz off at the end of the fade, no recovery, timeout after 20 results
scintillation          4 HOLDOVER entries and 4 recoveries, 47 of 96 intervals qualified
verify_seed            rate after the second seed -3,000.02 Hz/s (carrier -3,000 Hz/s)
=====================  =========================================================================

The testbench stands in for the tracking loop and the sequencer, so the loop
dynamics around a fade (pull-in through the FLL, lock loss before the loss
count is reached) are not covered here.

Assertions
----------

* ``mbt_cn0_est``: loop samples at least 8 clocks apart, sums settled when
  they are read, no result while the previous one is still being computed,
  and every result exactly ``CN0_LATENCY`` clocks after its last tick.
* ``mbt_holdover``: an interval never ends while the previous one is still
  being processed, at most one load per ``hold_i`` rise and only while
  ``hold_i`` is high, ``Ts < 2^32``, a limited estimate raises ``sat``, the
  loss and recovery counts hold outside FLL, PLL and HOLDOVER and are zero
  after a seed, every written frequency lies within the tracking limits, a
  load at a limit carries a zero rate, and a frequency estimate that reached a
  limit leaves the rate at zero.
