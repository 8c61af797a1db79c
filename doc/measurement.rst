Measurement
===========

The measurement unit turns the AGC-normalized loop samples into one result per
output interval: the channel-0 carrier power, and the amplitude and phase of
channels 1 to 3 relative to channel 0. Each active channel is summed
coherently over the interval (integrate and dump), and the linear AGC gain of
every set is summed beside it. At the end of the interval one shared
normalizer, one squarer, one log2 unit and one CORDIC turn the sums into
logarithms and angles, and a multiply by 10 log10 2 gives decibels. Records
come at most once per 600,000 clocks, so a single set of engines serves all
channels with time to spare.

The method is the coherent detector of the thesis *Receptor digital para
medição de balizas de satélite* (chapter 2 introduction, and chapter 6 for the
copolar and crosspolar channels): the Cartesian components are low-pass
filtered before power and phase are taken, because noise that has been
squared can no longer be removed and leaves an offset. Our low-pass filter is
the integrate-and-dump. For a carrier of amplitude ``a`` per sample in complex
noise of variance ``s2`` per sample, ``|Z|^2`` over N samples carries
``N^2 a^2`` of carrier and only ``N s2`` of noise, so the bias falls with N.
Since channels 1 to 3 go through the same NCO, chain and AGC gain as channel
0, their ratio to channel 0 does not depend on the AGC at all.

.. code-block:: text

   set_i, set_gain_i --> mbt_integrate_dump --> sums Z0..Z3, gain sum A
                                                     |
                      normalize --+--> mbt_cordic --> angles
                                  |
                                  +--> square --> mbt_log2 --> log2 |Z|^2, log2 A
                                                                 |
                                            mbt_log_db (x 10 log10 2, round) --> result_o

Number formats
--------------

A loop sample is 24-bit two's complement per component (``data_t``). The AGC
gain of a set is given as G, the signed Q8.8 log2 of the amplitude gain, and
the AGC applied exactly ``g = gm * 2^(gs - 17)`` with ``gm = E[G[7:0]]``
(18-bit, the antilog table of the tracking unit) and ``gs = G >>> 8``.
Results are ``db_t`` (signed Q8.8 dB, one LSB is 1/256 dB) and ``angle_t``
(signed 16-bit, pi is 2^15, one LSB is 0.0055 degree). ``>>>`` is an
arithmetic shift right and rounds towards minus infinity.

Integrate and dump
------------------

Intervals
~~~~~~~~~

An interval is ``dump_length`` consecutive sets (clocks with
``set_i.valid``). A value of 0 acts as 1. The settings ``cfg_i.active`` and
``cfg_i.dump_length`` are sampled with the first set of each interval and
hold for the whole interval, so a change takes effect at the next interval
boundary. Channel 0 is always measured, because every other result refers to
it, so the mask in use is ``cfg_i.active | 4'b0001``. An inactive channel is
not summed and takes no slot in the engines.

The first set after reset starts an interval. ``restart_i`` drops the
interval in progress, and the next set starts a new one. A set in the same
clock as ``restart_i`` is not used. An interval whose last set came before
``restart_i`` still gives its result.

Sums
~~~~

For every active channel c the unit keeps ``Z_c``, the exact sum of the
complex samples ``set_i.ch[c]`` over the interval, in 44-bit two's complement
per component. At most 2^20 - 1 samples of at most 2^23 in magnitude are
summed, so ``|Z_c| < 2^43`` per component and these sums can never overflow.
They carry no saturation logic, and an assertion checks that the top chunk
never overflows.

The gain sum A is the exact sum of ``T = gm * 2^(gs + 24)`` over the sets of
the interval, an 85-bit unsigned integer. T is the linear gain in units of
2^-41. The AGC keeps its gain in [-24.0, 23.996] whatever ``GAIN_INIT`` and
``GAIN_MAX`` hold (see :doc:`tracking`), which gives gs from -24 to 23 on
every set from ``mbt_agc``. With gs in that range ``T < 2^65`` and A cannot
overflow. The unit still limits gs on its own input: a set with gs outside
-24 to 23 is summed with gs taken as -24 or 23 and sets the interval's
``sat`` bit. In ``mbt_top`` this cannot happen, and the limit only protects
the sum when the unit is driven on its own.

The unit also keeps the OR of ``set_i.flags`` over the sets of the interval
and the index of its last set.

Results
-------

Normalization
~~~~~~~~~~~~~

Each channel sum is scaled as in the tracking unit (see ``tracking.rst``,
normalization), here over 44 bits. For each component x, the bits of
``x ^ (x >>> 1)`` mark where x differs from its sign. Let p be the highest
position (0 to 42) marked in either component. Both components are shifted by
``v = (x * 2^20) >>> p``, which keeps the larger one in [2^20, 2^21) in
magnitude and fits 22-bit two's complement. If no bit is marked the sum is
empty.

The gain sum A is never zero, since every T is at least 2^17. Let n be the
position of its leading one (17 to 84). It is scaled to
``v_A = floor(A * 2^20 / 2^n)``, which lies in [2^20, 2^21).

Power
~~~~~

For a channel, the components are cut to 16 bits, ``u = v >>> 6``, and squared:
``q = u_re^2 + u_im^2`` (32-bit unsigned, at least 2^28). The log2 unit
(``tracking.rst``, shared log2) gives ``int`` and ``frac`` of q, and

``L_c = (int + 2 p - 28) * 2^16 + frac``

is log2 ``|Z_c|^2`` with 16 fraction bits (unsigned, below 88 * 2^16). For the
gain, with ``frac_A`` the log2 fraction of v_A (its integer part is always 20),

``M = n * 2^16 + frac_A``

is log2 A with 16 fraction bits.

The channel-0 carrier amplitude before the AGC is ``|Z_0| / (A * 2^-41)``
whatever the AGC did within the interval, and full scale is a complex sample
of magnitude 2^23, so in log2 units of power

``X_0 = L_0 - 2 M + 36 * 2^16``

and for channels 1 to 3 the ratio to channel 0 is

``X_k = L_k - L_0``.

Decibels
~~~~~~~~

Each X is converted by one multiply with ``K = 197283``
(``round(10 log10(2) * 2^16)``) and rounded to 1/256 dB, half up:

``dB(X) = floor((X * K + 2^23) / 2^24)``, limited to [-32768, 32767].

A limited value sets ``result_o.sat``. ``power_db = dB(X_0)`` and
``rel_db[k] = dB(X_k)``.

Phase
~~~~~

For each non-empty active channel the CORDIC of the tracking unit
(``tracking.rst``, CORDIC) takes ``(v_re, v_im)`` and returns the angle
``theta_c`` in 24-bit turns. The relative phase is the angle of
``Z_k conj(Z_0)``. We compute it as the difference of the two angles, as the
tracking unit does for its frequency discriminator, so no complex multiply is
needed. With ``d = theta_k - theta_0`` modulo 2^24,

``rel_phase[k] = ((d + 128) mod 2^24) >> 8``

taken as 16-bit two's complement, which rounds half up to the ``angle_t``
grid and wraps at plus and minus pi.

Special cases
~~~~~~~~~~~~~

=====================================  =================================================
Case                                   Result
=====================================  =================================================
Channel k (1 to 3) inactive            ``rel_db[k] = 0``, ``rel_phase[k] = 0``
Channel k empty                        ``rel_db[k] = -32768``
Channel 0 empty                        ``power_db = -32768``, and ``rel_db[k] = 32767``
                                       for every non-empty active k
Any empty channel                      its angle is taken as 0 in the phase formula
=====================================  =================================================

These values do not set ``sat``.

Result
~~~~~~

``result_o`` carries one result per interval, with ``valid`` high for one
clock:

=============  ===================================================================
Field          Value
=============  ===================================================================
active         the mask in use for the interval, bit 0 always set
last_index     ``set_i.index`` of the last set of the interval
power_db       channel-0 power in dB relative to a full-scale complex sample
rel_db         channel k power relative to channel 0, dB
rel_phase      phase of channel k relative to channel 0
flags          OR of ``set_i.flags`` over the sets of the interval
sat            a gain term or a result was limited in this interval
=============  ===================================================================

Between results the fields hold their last values, and ``valid`` is 0.

Accuracy
--------

The sums are exact, so the error comes only from the steps after them. The
table gives bounds worked out from the formats, not measurements.

==============================================  ===============  ===============  ==========
Source                                          power_db         rel_db           rel_phase
==============================================  ===============  ===============  ==========
Sum cut to 22 bits (``2^-20`` relative)         0.00001 dB       0.00002 dB       0.0002 deg
Components cut to 16 bits before squaring       0.0008 dB        0.0015 dB        none
Gain sum cut to 21 bits                         0.00002 dB       none             none
log2 interpolation, 5e-5 per log                0.0005 dB        0.0003 dB        none
K rounded (1e-7 relative, at 128 dB)            0.00002 dB       0.00002 dB       none
CORDIC, 22 iterations, two angles               none             none             0.002 deg
Output rounding, half an LSB                    0.002 dB         0.002 dB         0.003 deg
Total                                           0.004 dB         0.004 dB         0.006 deg
Target                                          0.02 dB          0.05 dB          0.3 deg
==============================================  ===============  ===============  ==========

The targets therefore leave room for the quantization of the loop samples
themselves. A channel 35 dB below a carrier levelled at the AGC target
(amplitude 2^15.5) has an amplitude of 824 LSB. On a noiseless carrier at DC
the rounding of each sample to 24 bits can bias the sum by up to 0.71 LSB per
sample, which is at most 0.0075 dB and 0.05 degree. A crosspolar channel
stronger than channel 0 gives a positive ``rel_db`` and needs nothing
special. The AGC headroom (``tracking.rst``, headroom) sets how much stronger
it may be before its samples saturate and ``flags.agc`` reports it.

Timing
------

``result_o.valid`` follows the ``set_i.valid`` of the last set of an interval
by exactly ``RESULT_LATENCY = 44`` clocks, whatever the mask and the data.
A latency of L means that a set valid in clock n gives a result valid in
clock n + L.

Sets must be at least ``SET_SPACING = 64`` clocks apart (assertion
``set_spacing_a``). The AGC delivers them at least 115 clocks apart and the
loop rate limit of 1 MSPS gives 600, so this holds in the receiver. With this
spacing every ``dump_length`` from 1 up is legal, since a result is complete
before the next interval can end. A unit testbench may feed sets down to
this spacing.

Ports
-----

``mbt_meas``:

==============  =====  ========================  ===========================================================
Port            Dir    Type                      Notes
==============  =====  ========================  ===========================================================
clk_i, rst_ni   in     logic                     600 MHz, asynchronous active-low reset
cfg_i           in     meas_cfg_t                active channels and ``dump_length``, sampled per interval
restart_i       in     logic                     pulse, drop the interval in progress
set_i           in     loop_set_t                AGC-normalized sets
set_gain_i      in     logic signed [15:0]       G of the set on ``set_i``, signed Q8.8, valid with it
result_o        out    meas_result_t             one result per interval
==============  =====  ========================  ===========================================================

In ``mbt_top`` the inputs come from these places:

==============  ========================================================================
Port            Source
==============  ========================================================================
cfg_i           active configuration of the register file
restart_i       restart-commit flush (as the chain flush) or the first clock of IDLE
set_i           ``u_agc.set_o``
set_gain_i      ``u_agc.set_gain_o`` (a port to add to ``mbt_agc``, see below)
==============  ========================================================================

``mbt_agc`` needs one more output for this unit. ``set_gain_o``
(``logic signed [LOG2_W-1:0]``) is the G that was applied to the set on
``set_o``, and it is valid in every clock where ``set_o.valid`` is high. The
AGC status ``gain_log2`` cannot be used instead, since the gain can move
between the time a set enters the AGC and the time it leaves.

Configuration
-------------

The register file should provide these fields:

==============  ======  ============  =========  ====================================================
Field           Bits    Reset value   Class      Meaning
==============  ======  ============  =========  ====================================================
MEAS_ACTIVE     4       0xF           restart    channels measured, bit 0 is forced on
DUMP_LENGTH     20      1000          live       loop samples per result, 1 to 1,048,575
==============  ======  ============  =========  ====================================================

The reset value 1000 gives 1 kHz at the reset loop rate of 1 MSPS. The output
rate is ``f_loop / dump_length`` and must lie between 1 Hz and 1 kHz, which
the commit check can test as
``600,000 <= dump_length * loop_decim <= 600,000,000``. The unit itself
works for every value.

Files
-----

``rtl/meas/meas.f`` lists ``mbt_integrate_dump.sv``, ``mbt_log_db.sv`` and
``mbt_meas.sv``. The unit also instantiates ``mbt_cordic`` and ``mbt_log2``
and reads the tables of the tracking unit, so a build of ``mbt_meas`` needs
``rtl/track/mbt_track_tables_pkg.sv``, ``rtl/track/mbt_log2.sv`` and
``rtl/track/mbt_cordic.sv`` ahead of ``meas.f``. The top-level file list
provides them through ``track.f``.

Assertions
----------

* A gain term out of range sets the interval's ``sat`` (``gain_sat_flag_a``),
  and a limited result that is used sets ``result_o.sat``
  (``result_sat_flag_a``, and ``limit_flag_a`` in ``mbt_log_db``).
* An interval never ends while the previous result is still being computed
  (``dump_when_idle_a``), and a result leaves only in the clock after the last
  step of the schedule (``one_result_a``), so every interval gives exactly one
  result.
* The mask in use changes only with the first set of an interval
  (``active_stable_a``).
* Neither the channel sums nor the gain sum overflow (``sum_no_overflow_a``,
  ``gain_no_overflow_a``), and the leading one of the gain sum lies between
  17 and 84 (``gain_lead_range_a``).
* Sets are at least ``SET_SPACING`` clocks apart (``set_spacing_a``).
* The shared log2 and CORDIC results come back in the slots the schedule
  expects (``log_schedule_a``, ``gain_log_whole_a``, ``angles_done_a``,
  ``db_done_a``).
