Telemetry front end and decimation
==================================

The demodulator takes one of the four IF channels and brings it down to the
matched-filter rate in two units. The front end (``mbt_tlm_frontend``) picks
the channel that the host selects, mixes it to baseband with its own 48-bit
NCO and runs two five-stage CIC lanes, one for I and one for Q. The
decimation chain (``mbt_tlm_decim``) follows with the compensating FIR by 2
and up to six halfbands, and hands one complex 24-bit sample to the matched
filter at

.. code-block:: text

   fs_mf = 600 MHz / (2 R 2^H)

where R is the CIC ratio (16 to 1,000) and H the number of active halfbands
(0 to 6). There is no programmable FIR here, because the matched filter
follows directly.

Both units are built from the receiver's modules. The NCO, the sine unit, the
mixer, the CIC integrators, the comb engine, the compensating FIR, halfband 1
and the halfband engine are the same RTL, with a lane or channel count set to
two lanes (one channel) instead of eight lanes (four channels). Wherever this
page does not say otherwise, the arithmetic, the number formats and the
decimation phases are those of :doc:`frontend` and :doc:`decimation` for
lanes 0 and 1 (channel 0 there), so the receiver's model of the chain applies
to them. The testbench below checks levels, frequencies and delays, not
values bit for bit.

Ports
-----

``mbt_tlm_frontend``

==================  ====  ====================  ==========================================
Port                Dir   Type                  Use
==================  ====  ====================  ==========================================
``clk_i``           in    logic                 600 MHz sample clock
``rst_ni``          in    logic                 asynchronous reset, active low
``cfg_i``           in    tlm_front_cfg_t       channel, R, pre-shift, gain, phase word,
                                                limits (``hb_count`` unused here)
``flush_i``         in    logic                 restart the CIC
``adc_valid_i``     in    logic                 one sample per channel in this clock
``adc_data_i``      in    adc_word_t [3:0]      14-bit samples, left justified
``nco_cmd_i``       in    nco_cmd_t             frequency and rate writes
``nco_status_o``    out   nco_status_t          frequency, rate, clamp and gap pulses
``nco_phase_o``     out   logic [47:0]          phase of the sample entering the mixer
``lane_o``          out   lane_sample_t         lane 0 (I) and lane 1 (Q) at 600 MHz / R
``sat_o``           out   tlm_chain_flags_t     ``mixer``, ``cic_comb``, ``cic_gain`` pulses
==================  ====  ====================  ==========================================

``mbt_tlm_decim``

==================  ====  ====================  ==========================================
Port                Dir   Type                  Use
==================  ====  ====================  ==========================================
``clk_i``           in    logic                 600 MHz clock
``rst_ni``          in    logic                 asynchronous reset, active low
``cfg_i``           in    tlm_front_cfg_t       ``hb_count`` (H) only
``flush_i``         in    logic                 clear delay lines, phases and passes
``lane_i``          in    lane_sample_t         lanes 0 and 1 from the front end
``sat_i``           in    tlm_chain_flags_t     front-end saturation pulses
``sample_o``        out   tlm_chain_sample_t    one complex sample per valid clock
==================  ====  ====================  ==========================================

The other bits of the front end's ``sat_o`` are always zero.

Channel select and mixer
------------------------

``cfg_i.channel`` picks the ADC word that goes to the mixer. The other three
channels are never used. The selected word is ``x = adc_data_i[channel] >>>
2`` (14 bits, signed), and one complex mixer forms

.. code-block:: text

   I = rs(x * cos, 17, 18)
   Q = rs(x * (-sin), 17, 18)

with the rounding rule ``rs`` and the 22-bit cosine and negated sine of
:doc:`frontend`. For a real tone at f_t and an NCO at f_n, I + jQ holds the
wanted image at f_t - f_n and the other one at -(f_t + f_n), which the CIC
and the filters after it remove. A tone above the NCO therefore shows a
positive frequency (Q lags I by 90 degrees).

The channel is a restart-class setting. It is registered once and must change
only together with a flush, like R, the pre-shift and the gain.

NCO
---

The NCO is the receiver's ``mbt_nco`` unchanged, with its 48-bit phase, the
64-bit frequency (48.16, in units of 600 MHz / 2^48 per clock), the 32-bit
rate (2^-16 frequency LSB per clock), the 24-bit phase word and the tracking
limits with their late clamp. The update rule, the write timing
(``nco_cmd_i`` in clock k decides the frequency of the sample of clock
k + 1, and shows on ``nco_status_o`` in clock k + 5), the clamp trip points
and the rules the host must keep for the limits are those of :doc:`frontend`.
A write never steps the phase, so every retune, sweep step and loop write is
phase continuous. ``nco_phase_o`` in clock n is the phase of the ADC sample
of clock n - 10.

CIC lanes
---------

The two lanes are the receiver's pruned five-stage integrators, with the
pre-shift and gain correction of :doc:`frontend`:

.. code-block:: text

   cic_shift = largest s with 2^s * R^5 <= 2^50    (s = 30 at R = 16, 0 at R = 1000)
   cic_gain  = round(2^(67 - cic_shift) / R^5)     (2^17 <= cic_gain < 2^18, unsigned 1.17)

With these settings the DC gain from the mixer output to the lane is 64
times 2^s R^5 ``cic_gain`` / 2^67, which is 64 to within 4 parts per million.
For example, R = 38 gives ``cic_shift = 23`` and ``cic_gain =
round(2^44 / 38^5) = 222025``.

The comb engine is the receiver's ``mbt_cic_comb`` with a lane count of 2. A
decimation start issues lane 0 and lane 1 on two consecutive clocks, each
through the five combs, the rounding to 24 bits (flag ``cic_comb``) and the
gain multiply with its rounding (flag ``cic_gain``). If the last ADC sample of
a decimation window is the sample of clock n, lane 0 leaves in clock n + 36
and lane 1 in clock n + 37.

Decimation chain
----------------

The compensating FIR (20 taps, decimating by 2) and the halfbands (19 taps,
decimating by 2 each) use the coefficients, the convergent rounding, the
24-bit saturation and the decimation phase of :doc:`decimation`. Each stage
numbers its input instants from the last flush, an instant is complete when
its lane 1 arrives, and output m is taken from input instant 2m + 1.

==========  ==============================  ===============================
H           Stages                          Output rate
==========  ==============================  ===============================
0           compensating FIR                600 MHz / 2R
1           compensating FIR, halfband 1    600 MHz / 4R
2 to 6      and halfbands 2 to H            600 MHz / (2 R 2^H)
==========  ==============================  ===============================

A value of H above 6 acts as 6. Halfbands beyond H get no input.

``sample_o`` is valid for one clock per output. ``sample_o.data.re`` is lane
0 (I) and ``sample_o.data.im`` lane 1 (Q) of the same output instant.
``sample_o.flags`` carries every saturation since the previous valid sample.

The chain is flat and alias-free to 0.2 of the last stage's input rate, that
is to plus and minus 0.4 fs_mf, where the halfband (or, at H = 0, the
compensating FIR) stopband starts. The figures of :doc:`decimation` hold
(ripple under 0.003 dB to 0.1 f_C at R = 16, stopband attenuation above 94
dB). At 4 samples a symbol and roll-off 1.0 the signal reaches 0.25 fs_mf.

Engines
~~~~~~~

=====================  ================================  ====================================
Stage                  Engine                            Pass
=====================  ================================  ====================================
compensating FIR       ``mbt_comp_fir``, 1 multiplier    2 lanes x 10 steps = 20 clocks
halfband 1             ``mbt_halfband``, 1 multiplier    2 lanes x 6 steps = 12 clocks
halfbands 2 to 6       ``mbt_halfband_engine``, 1        2 lanes x 6 steps = 12 clocks
                       multiplier, history in RAM
=====================  ================================  ====================================

The compensating FIR runs one multiplier here instead of the receiver's
four, because two lanes leave it enough time. A pass must end before the
second input instant after its start, 32 clocks at R = 16. The halfband
engine keeps one channel instead of four in its two RAM banks (stage s,
odd slot n[4:2] at word 8s + n[4:2], even slot n[3:2] at word 80 + 4s +
n[3:2]).

With one channel the newest word of a stage is complete in the same clock
as the lane 1 that requests the pass, and the pass would read that word in
its first clock. We therefore hold a grant back while a word is arriving or
waiting to be written, which adds 2 clocks to the engine's latency and
never more than 8 when a pass of another stage is reading the bank.

Gain
----

A tone of amplitude a (in 14-bit LSBs, so a full-scale tone has a = 8191)
on the selected channel at f_t, with the NCO at f_n, gives at the chain output
a complex tone at f_t - f_n of amplitude

.. code-block:: text

   |y| = 512 a (1 - 20 / 2^21) K |P(f_t - f_n)|     (24-bit LSBs)

   K = 2^s R^5 cic_gain / 2^67
   P(f) = C5(f) F(f) B1(f) ... BH(f)

The factor 512 is one half (the real tone's wanted image) times 16 (the
mixer) times 64 (the CIC with the nominal shift and gain), and 2^21 - 20 is
the sine amplitude. The responses are, with fs = 600 MHz and c_k, h_k the
coefficients of :doc:`decimation`,

.. code-block:: text

   C5(f) = ( sin(pi f R / fs) / (R sin(pi f / fs)) )^5
   F(f)  = sum_k c_k exp(-j 2 pi f k R / fs) / 2^17                  k = 0 .. 19
   Bi(f) = sum_k h_k exp(-j 2 pi f k 2^i R / fs) / 2^17               k = 0 .. 18

and only their magnitudes enter the level, because every filter is linear
phase. A full-scale tone near the NCO therefore lands at 4.19 million, half
of the 24-bit range, and a tone at -20 dBFS at 419,000. Signals at f_t + f_n
and every other IF channel contribute nothing above the rounding noise.

The host can raise the level by a cic_gain above the formula (up to 2 times).
A tone near 0.1 f_C also gains up to 0.72 dB in the compensating FIR. Either
can saturate the chain, which raises its flag.

Group delay
-----------

The carrier loops and the symbol timestamps need the time from an ADC
sample to the chain output that it is the centre of. Every filter is linear
phase, so the delay from the newest ADC sample of an output to that output is
the sum of the filters' centres, and the pipeline adds a fixed number of
clocks:

.. code-block:: text

   D(R, H) = 2.5 (R - 1) + 9.5 R + 18 R (2^H - 1) + L(H)      clocks of 600 MHz

The three terms are the CIC (five boxcars of R samples), the compensating FIR
(centre 9.5 taps at 600 MHz / R) and the halfbands (centre 9 taps at
600 MHz / (2^i R) for halfband i). L(H) is the pipeline, from the clock of the
last ADC sample of the output's newest decimation window to the clock in
which ``sample_o.valid`` is high:

=====  ===========  =====================================================
H      L(H)         Path
=====  ===========  =====================================================
0      68           front end 37, compensating FIR 30, output register 1
1      88           and halfband 1, 20
2      110          and halfbands 2 to H with the engine idle, 22 each
3      132
4      154
5      176
6      198
=====  ===========  =====================================================

From H = 3 a pass of a lower halfband can be running when a stage asks for
the engine, and the stage then waits for it. A pass lasts 12 clocks, and L(H)
can grow by up to 12 clocks for each of halfbands 2 to H - 1. The waits repeat
with every output, so the delay is the same for every sample of a run.

=========================  =========  ==============  ===========
Setting                    fs_mf      D (clocks)      D
=========================  =========  ==============  ===========
R = 38, H = 0              7.89 MHz   521.5           0.87 us
R = 75, H = 0              4.00 MHz   965.5           1.61 us
R = 16, H = 2              4.69 MHz   1,163.5         1.94 us
R = 1000, H = 6            4.69 kHz   1,146,195.5     1.91 ms
=========================  =========  ==============  ===========

The last row uses L(6) = 198, the value with the engine idle. In samples of
fs_mf the delay is 6.0 to 6.9 at H = 0, 7.5 to 8.6 at H = 1 and 8.2 to 9.2 at
H of 2 or more.

Flags
-----

======================  ==========================================================
Flag                    Raised by
======================  ==========================================================
``mixer``               a mixer product outside 18 bits, which cannot happen with
                        the 22-bit sine
``cic_comb``            the comb output outside 24 bits, which cannot happen with a
                        legal pre-shift
``cic_gain``            the gain product outside 24 bits
``comp_fir``            the compensating FIR output outside 24 bits
``halfband1``           halfband 1
``halfband``            any of halfbands 2 to 6
======================  ==========================================================

Each flag is a pulse at its stage. ``mbt_tlm_decim`` ORs them into a sticky
word, which leaves with the next valid sample and is then cleared. A front-end
pulse in clock t is reported in the first sample whose valid clock is t + 2 or
later. A flag of a chain stage is reported with the sample that the saturated
value belongs to or an earlier one.

Flush and reset
---------------

``flush_i`` restarts both units. The CIC integrators, the decimation counter
and the comb delays clear as in :doc:`frontend`, and every delay line, phase
counter, pass and result in flight of the chain is dropped as in
:doc:`decimation`. The first output after a flush is taken from the 2^(H+1)-th
CIC output, and the first ceil(S / (2 R 2^H)) outputs hold the filters'
start-up, with the span S = 5 (R - 1) + 19 R + 36 R (2^H - 1) clocks. That is
12 outputs at H = 0 and 18 at H = 6. The NCO is never touched by a flush, and
the sticky flags are kept, so a saturation just before a restart is still
reported in the first sample after it. Channel, R, pre-shift, gain and H may
change only in the clock of a flush.

Reset clears every register. After reset the NCO has zero phase, frequency
and rate, and the chain starts as after a flush.

MAC count
---------

Every engine's count is its multiplies per output times its worst output
rate, over 600 MHz, rounded up. COMMIT accepts R = 16 with H of 2 or more,
and R 2^H of at least 38 bounds only the matched filter, so R = 16 sets the
worst rate of every engine here. At R = 16 the CIC gives 37.5 MS/s per lane.

===================  ===========  ==============================  =============  =====
Engine               Multiplies   Worst outputs (2 lanes)         Derived        Built
===================  ===========  ==============================  =============  =====
mixer                2 per        600 MS/s (every ADC sample)     2.0, so 2      2
                     sample
CIC gain             1            75 MS/s                         0.125, so 1    1
compensating FIR     10           37.5 MS/s                       0.63, so 1     1
halfband 1           6            18.75 MS/s                      0.19, so 1     1
halfbands 2 to 6     6            18.2 MS/s (9.38 + 4.69 + ...    0.18, so 1     1
                                  + 0.29)
===================  ===========  ==============================  =============  =====

The compensating FIR and the halfbands fold their symmetric taps, so one
multiply covers a pair of taps and the halfband centre tap takes one of its
own. At R = 16 the compensating FIR is busy 20 of every 32 clocks, halfband
1 12 of every 64, and the halfband engine at H = 6 runs 31 passes of 12
clocks in every 2,048 clocks.

Verification
------------

The front-end testbench (``make test-tlm_front``) plays a tone on
one channel with other tones on the other three, sets the NCO near it, and
fits the chain output at the known frequencies. It compares the level with
the gain formula above (responses computed from the coefficients), the
frequency with the NCO offset, the phase with the group delay formula, and
it looks for the other channels' tones at the offsets where they would land
if their channel were selected. Every flag must stay low. A last test
doubles the gain on a full-scale tone with the NCO at zero and expects
``cic_gain``.

=========  ===============  ============  ==========  ==============  ==========
Test       Setting          Level         Delay       Other channels  Residue
=========  ===============  ============  ==========  ==============  ==========
r38_h0     R = 38, H = 0    -0.00001 dB   521.50      -118.5 dB       -96.1 dBc
r16_h2     R = 16, H = 2    -0.00000 dB   1,163.50    -115.1 dB       -93.9 dBc
r250_h6    R = 250, H = 6   -0.00002 dB   286,695.54  not separable   -127.8 dBc
sat_gain   R = 16, H = 2    ``cic_gain`` in 59 of 89 samples
=========  ===============  ==========================================================

Levels are against the formula, delays in clocks (the formula gives 521.5,
1,163.5 and 286,695.5), and the other channels' figures are the worst of the
three tones against their level had their channel been selected. The slow
setting captures only 15 samples after the start-up, so its other channels
carry the wanted frequency with other levels and phases, and a wrong channel
would show in the level and the phase instead.
