Acquisition
===========

The acquisition unit finds the carrier before the tracking loop takes over. It
sweeps the NCO across the search span in steps, takes a 1,024-point spectrum of
channel 0 at each step, and looks for a line that stands far enough above the
noise density. A line that passes the candidate threshold is verified at once
with fresh spectra taken with the NCO moved onto it. A verified line is handed
over with its frequency interpolated to 1/64 bin, and the NCO is left on it.
When the host sets a sideband search, the unit first searches the steps around
the one that found the line and hands over the strongest verified line, so
that a telemetry sideband cannot win over a carrier just outside the band.
The line discrimination and noise-density estimate follow the method of
*Receptor Digital para Medição de Balizas de Satélite*, section 3.1.3 (signal
power from the strongest line and its neighbours, noise density from the
remaining in-band lines, weighted mean for the frequency). Its constants are
not used.

The unit is ``mbt_acq`` (``rtl/acq/``). It contains the FFT engine
(``mbt_fft``), the power accumulator (``mbt_spectrum_accum``), the on-the-fly
peak search (``mbt_peak_search``), the threshold and interpolation arithmetic
(``mbt_freq_interp``) and the sweep control. The sweep control keeps its
state machine in ``mbt_acq`` and has four helpers: the sample capture
(``mbt_acq_capture``), the step and sideband order with the plan of the next
move (``mbt_acq_plan``), the exclusion list (``mbt_acq_exclusion``), and the
offset product and status frequency sum (``mbt_acq_freq``). The shared iterative divider ``mbt_divider`` sits in
``rtl/common/``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - 600 MHz clock, active-low asynchronous reset
   * - ``cfg_i``
     - in
     - ``acq_cfg_t``
     - configuration, sampled continuously (see the table below)
   * - ``centre_i``
     - in
     - ``freq_t``
     - search centre, the host nominal frequency
   * - ``ctrl_i``
     - in
     - ``acq_ctrl_t``
     - ``start`` and ``cancel`` pulses, ``narrow`` qualifies ``start``
   * - ``set_i``
     - in
     - ``loop_set_t``
     - normalized loop-rate sets, only channel 0 is used
   * - ``nco_status_i``
     - in
     - ``nco_status_t``
     - only ``freq`` is used
   * - ``nco_cmd_o``
     - out
     - ``nco_cmd_t``
     - one-clock writes to the NCO
   * - ``status_o``
     - out
     - ``acq_status_t``
     - events and results

Configuration
-------------

The host keeps ``cfg_i`` stable while the unit is busy. Frequencies inside the
unit are counted in bins of the 1,024-point spectrum, and ``bin_freq`` converts
them to NCO units.

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``step_bins``
     - unsigned 10 bits
     - sweep step in bins, at most the in-band width minus the window, so
       that a carrier between two steps lies wholly inside one of them
   * - ``bin_freq``
     - unsigned 32 bits
     - width of one bin in NCO frequency LSBs (600 MHz / 2^48), that is
       2^38 / (loop rate decimation from the ADC) rounded to an integer
   * - ``span_steps``
     - unsigned 8 bits
     - steps each side of the centre in a wide search
   * - ``narrow_steps``
     - unsigned 8 bits
     - steps each side in a narrow search (REACQUIRE)
   * - ``search_rate``
     - ``rate_t``
     - NCO rate loaded at the start of a wide search
   * - ``n_spectra_m1``
     - unsigned 8 bits
     - spectra averaged at a sweep step, minus one
   * - ``n_verify_m1``
     - unsigned 8 bits
     - spectra averaged for a verification, minus one
   * - ``window_half``
     - 0 to 3
     - M, the signal window is 2M+1 bins
   * - ``inband_lo``, ``inband_hi``
     - bin numbers
     - first and last in-band bin, inside the programmable FIR passband
   * - ``settle``
     - unsigned 16 bits
     - loop samples dropped after every NCO write
   * - ``cand_thresh``
     - unsigned Q8.8 log2
     - candidate threshold on the window-to-noise-density ratio
   * - ``verify_thresh``
     - unsigned Q8.8 log2
     - verification threshold on the same ratio
   * - ``verify_window``
     - unsigned 8 bits
     - largest distance in bins of the verified peak from bin 512. It should
       be at least 2M, because the candidate centre and the verification peak
       centre can each lie M bins from the line
   * - ``excl_bins``
     - unsigned 8 bits
     - half-width of an exclusion entry in bins
   * - ``excl_sweeps``
     - unsigned 8 bits
     - sweep ends an exclusion entry lives, 0 disables the list
   * - ``sideband_steps``
     - unsigned 8 bits
     - steps searched on each side of the step that found a verified line,
       0 disables the sideband search
   * - ``line_ratio``
     - unsigned 8.8
     - least ratio of the window power to the guard power in the line test
       (``ACQ_LINE`` bits 15:0)
   * - ``guard_gap``
     - 0 to 3
     - bins left out between the window and its guard bins
       (``ACQ_LINE`` bits 17:16)
   * - ``guard_bins``
     - 0 to 3
     - guard bins on each side of the window, 0 turns the line test off
       (``ACQ_LINE`` bits 21:20)

The host must keep ``inband_hi - inband_lo + 1 > 2M + 1``,
``inband_lo >= M`` and ``inband_hi <= 1023 - M``. When ``guard_bins`` (G) is
not 0 it must also keep ``inband_lo >= M + GAP + G`` and
``inband_hi + M + GAP + G <= 1023`` (GAP is ``guard_gap``), so that the guard
bins of every eligible window lie inside the spectrum. COMMIT checks both
rules. Products of a bin count and
``bin_freq`` must fit in a ``freq_t`` (shifted left by 16), which holds for any
span of plus or minus 1 MHz.

Spectrum bins
-------------

Bins are numbered in natural frequency order. Bin ``b`` (0 to 1023) holds the
DFT coefficient ``X[k]`` with ``k = (b + 512) mod 1024``, so bin 512 is DC,
bin 0 is the negative Nyquist frequency and bin 1023 is +511 bins. The line in
bin ``b`` sits at

::

    f = f_NCO + (b - 512) x bin_freq

in NCO LSBs, where ``f_NCO`` is the NCO frequency during the capture. For
example, at a 1 MSPS loop rate a bin is 976.6 Hz and bin 600 is 85.9 kHz
above the NCO.

Sample capture
--------------

Every spectrum starts with a capture of 1,024 samples. The capture takes
``set_i.ch[0]`` of each set with ``set_i.valid`` high. After each NCO write it
drops ``settle`` valid sets and stores the next 1,024. The settle count starts
on the clock after the one on which the write is on ``nco_cmd_o``. A set that
arrives on the write clock itself is neither counted nor stored. Spectra after
the first at one NCO position (when N is more than 1) follow without a settle.

The transform and the accumulation pass take fixed times, so the next capture
of an average can be placed exactly. If the last set of a capture arrives on
clock ``L``, the next capture stores the first valid set on clock
``L + 12,348`` or later. Every set in between is dropped. For the last capture
of an average the decision follows instead (see Budgets).

Each 24-bit component is reduced to 18 bits by a right shift of 6 with
convergent rounding (round half to even) and saturation to
``[-131072, 131071]``. Sample ``n`` of the capture (0 to 1023) is written to
FFT RAM address ``n``.

FFT
---

The transform is a 1,024-point radix-2² decimation in frequency with the kernel
``e^{-j 2 pi n k / N}`` and no normalization other than the block scaling. It
runs in place in one 1,024 x 36-bit RAM behind ``mbt_ram_sp`` (18-bit real
part in bits 35:18, 18-bit imaginary part in bits 17:0). The input is in
natural order and the output is in bit-reversed order: ``X[k]`` is at address
``bitrev10(k)``.

There are five passes, ``s = 0`` to 4. Pass ``s`` has a quarter span
``Q = 4^(4-s)`` and 256 groups. Group ``g`` (0 to 255) takes four points at
addresses ``a_p = base + p Q`` (``p`` = 0 to 3), where ``j = g mod Q`` and
``base = 4 Q floor(g / Q) + j``. In bits, ``a_p`` is ``g`` with ``p`` inserted
at bit ``2(4-s)``. One radix-2² butterfly computes, in full precision::

    a0 = x0 + x2,  a2 = x0 - x2,  a1 = x1 + x3,  a3 = x1 - x3

    b3 = -j a3 = (Im a3, -Re a3)

    y0 = a0 + a1,  y1 = a0 - a1,  y2 = a2 + b3,  y3 = a2 - b3

Output ``y_p`` is multiplied by the twiddle ``W = cos t - j sin t`` with
``t = 2 pi e / 1024`` and ``e = d(p) (j 4^s mod 256)``, where
``d = (0, 2, 1, 3)`` for ``p = (0, 1, 2, 3)``, and written back to ``a_p``.
In the last pass every twiddle is 1.

Twiddles come from a constant quarter-wave table
``T[r] = round(65536 cos(2 pi r / 1024))``, ``r`` = 0 to 256. With
``e = 256 q + r``:

.. list-table::
   :header-rows: 1

   * - q
     - C (cos)
     - S (sin)
   * - 0
     - ``T[r]``
     - ``T[256-r]``
   * - 1
     - ``-T[256-r]``
     - ``T[r]``
   * - 2
     - ``-T[r]``
     - ``-T[256-r]``

Each output component is

::

    Re z = rne((Re y C + Im y S) / 2^(16+sh))

    Im z = rne((Im y C - Re y S) / 2^(16+sh))

where ``rne`` rounds half to even and ``sh`` is the pass shift. Block floating
point picks ``sh`` from ``A``, the largest component magnitude written by the
previous pass (by the capture for pass 0): ``sh`` is 0 if ``A < 2^14``, 1 if
``A < 2^15``, 2 if ``A < 2^16`` and 3 otherwise. The hardware takes ``A`` as
the bitwise OR of the magnitudes, which gives the same leading one.

A pass can shift by up to 3 bits, and not only 2, to avoid any saturation.
The butterfly grows a component by at most 4, and the twiddle can turn a
vector with equal components onto one axis, which adds a factor of sqrt 2.
With ``A`` just below 2^17 a shift of 2 would allow components near
sqrt 2 x 2^17 (about 185,000), past the 18-bit limit of 131,071. With the
thresholds above, ``A < 2^(14+sh)``, so the worst result is
4 sqrt 2 x 2^14 (about 92,700) for every shift, and every result fits in 18
bits. The block exponent is ``E = sum of sh`` (0 to 15), and the
spectrum is ``X[k] = 2^E X_RAM[k]`` up to rounding.

The engine uses one butterfly and one complex multiplier (four real multiplies
in two register stages, then a carry-save sum and a chunked add). Every group
takes eight RAM clocks: four reads, then the four writes of the group read
before it. A pass is 257 such frames (2,056 clocks) and one set-up clock, in
which the shift of the pass is taken from ``A`` of the whole previous pass. A
transform therefore takes 5 x 2,057 + 2 = 10,287 clocks, counting the start
clock and the done clock.

The engine can also be driven on its own, which is how the testbench checks
it against NumPy. Its ports are in the table below. Loads, reads and the start
are accepted only while ``busy_o`` is low, and the loads of a transform must
begin at address 0, because a load to address 0 restarts the magnitude OR that
sets the first pass shift.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``load_valid_i``
     - in
     - 1
     - write one input sample to RAM address ``load_addr_i`` (sample ``n`` at
       address ``n``)
   * - ``load_addr_i``
     - in
     - 10
     - input sample index
   * - ``load_re_i``, ``load_im_i``
     - in
     - 18 each
     - input sample, signed
   * - ``start_i``
     - in
     - 1
     - start a transform on the loaded samples
   * - ``busy_o``
     - out
     - 1
     - high from the clock after ``start_i`` to the clock before ``done_o``
   * - ``done_o``
     - out
     - 1
     - one-clock pulse 10,286 clocks after the ``start_i`` clock, with
       ``busy_o`` already low
   * - ``exponent_o``
     - out
     - 4
     - block exponent ``E``, valid from ``done_o`` until the clock after the
       next ``start_i``
   * - ``read_en_i``
     - in
     - 1
     - read one bin
   * - ``read_bin_i``
     - in
     - 10
     - natural-order bin ``b`` (512 is DC), not the RAM address
   * - ``read_re_o``, ``read_im_o``
     - out
     - 18 each
     - ``X_RAM`` of that bin, signed, valid on the clock after ``read_en_i``
       only
   * - ``abort_i``
     - in
     - 1
     - stop the transform, ``busy_o`` is low on the next clock

After an abort the RAM holds a partly transformed block and ``exponent_o`` is
meaningless. Both are defined again only after a new load and a complete
transform.

Power accumulation
------------------

After each transform one accumulation pass reads the spectrum in natural bin
order and adds the power into a 1,024 x 36-bit power RAM, also behind
``mbt_ram_sp``. For bin ``b`` with ``X_RAM = (re, im)``::

    P = re^2 + im^2

    T = floor(P 4^(E_n - E_ref) / 256)

where ``E_n`` is the block exponent of this spectrum and ``E_ref`` that of the
first spectrum of the same average. The first spectrum writes ``S_b = T``,
later ones write ``S_b + T``, both saturated at 2^36 - 1. N spectra (1 to 256)
are averaged at a sweep step and ``n_verify_m1 + 1`` for a verification, both
exactly as configured. The pass spends two clocks per bin because the power
RAM has one port (a read and a write per bin).

Peak and noise on the fly
-------------------------

The last accumulation pass of an average streams ``S_b``, in bin order, through
the peak search. Nothing searches the RAM afterwards. The search keeps the last
2M+1 values and forms the window sum centred on bin ``c``::

    W_c = sum of S_{c+i}, i = -M .. M

A centre is eligible when ``inband_lo + M <= c <= inband_hi - M``, ``c`` is
not inside an exclusion range (below) and the window passes the line test
(next section). The peak is the eligible centre with the largest ``W_c``, the
lowest ``c`` on a tie. The search also sums all in-band bins,
``I = sum of S_b`` for ``inband_lo <= b <= inband_hi``, and copies the 2M+1
window values of the current peak. ``I`` takes every in-band bin, whether or
not its window is eligible.

Line test
~~~~~~~~~

The window-to-noise metric alone cannot tell a line from the edge of a wide
noise hump (a strong interferer or a modulation spectrum): a window just
inside the hump holds as much power over the noise density as a line does.
A line is narrow, so it must also stand above the bins next to it. With
G = ``guard_bins`` and GAP = ``guard_gap``, the guard sum of the window
centred on ``c`` takes G bins on each side, starting GAP bins past the
window's edge::

    H_c = sum of S_{c-M-GAP-j} + S_{c+M+GAP+j},  j = 1 .. G

and the window passes the line test when G is 0 or

    256 W_c > line_ratio x H_c

exactly, in integers. The comparison is strict, so an all-zero neighbourhood
fails. GAP keeps the guard bins clear of the part of the line that spills
past the window. Guard bins need not be
in band, and they are used whether or not they fall in an exclusion range.
The test applies in every spectrum, sweep steps and verifications alike, as a
condition of eligibility. A hump edge that fails it therefore cannot be the
peak, and a true line elsewhere in the same spectrum still can, unless another
line sits in its guard bins (see the blind zone below). The test changes only
which centres are eligible. The metric, the noise density and the fractional
bin are formed from the peak as before.

The search holds 2(M + GAP + G) + 1 bins, the window and both guard groups,
and decides on centre ``c`` when bin ``c + M + GAP + G`` arrives. No second
pass reads the power RAM. The host rules in Configuration keep every guard
bin of an eligible window inside the spectrum.

Choosing the line test
~~~~~~~~~~~~~~~~~~~~~~

Let the line carry ``A`` times the noise power of one bin and sit ``delta``
bins from the window centre. It puts ``A g(i - delta)`` into bin ``c + i``,
where ``g`` is the Dirichlet kernel (close to ``sinc^2``). With N spectra
averaged and every power taken in units of the noise of one bin, ``2N W`` is a
noncentral chi-square variable with ``2N(2M + 1)`` degrees of freedom and
noncentrality ``2N A`` times the sum of ``g`` over the window. ``2N H`` is an
independent one with ``4NG`` degrees of freedom and noncentrality ``2N A``
times the sum of ``g`` over the guard bins. With ``R = line_ratio / 256`` the
probability that the window fails the test is

::

    P_fr = P(W <= R H) = integral of F_W(R h) f_H(h) dh,  h = 0 .. infinity

where ``F_W`` is the distribution function of ``W`` and ``f_H`` the density
of ``H``. The spill of a line past the window falls off only as
``1 / (pi^2 d^2)``. With M = 1 and ``delta = 0.5`` the bin at ``c + 2``
still holds 4.5% of the line, and at 125 kSPS that is almost four times the
noise of a bin. GAP = 1 leaves that bin out, and the first guard bin then
holds 1.6% of the line.

A 40 dB-Hz line gives ``A = 81.9`` at 125 kSPS and ``A = 10.24`` at 1 MSPS.
For M = 1 the expression gives:

.. list-table::
   :header-rows: 1

   * - Loop rate, N
     - GAP, G, ``line_ratio``
     - ``delta`` = 0
     - ``delta`` = 0.25
     - ``delta`` = 0.5
   * - 125 kSPS, 1
     - 1, 3, ``0x0400`` (4.0)
     - 3.0e-4
     - 5.8e-3
     - 4.4e-2
   * - 1 MSPS, 8
     - 1, 3, ``0x0140`` (1.25)
     - 1.8e-3
     - 7.6e-3
     - 3.0e-2
   * - 1 MSPS, 8
     - 1, 3, ``0x0180`` (1.5)
     - 2.3e-2
     - 6.5e-2
     - 1.7e-1

The first two rows are the recommended settings for the two configurations.
The figures are for the window centred on the bin nearest the line. The
neighbouring windows that also hold the line are eligible on their own, so a
line is lost from a spectrum less often than the table says. A failure in a
sweep step only costs that step. A failure in a verification rejects the
line and puts it on the exclusion list, so the verification figure is the
one that counts, and ``line_ratio`` is kept low for that reason.

The test removes most, but not all, hump edges. Take a flat hump well above
the floor and a window just inside its edge. The inner guard bins hold hump
power and the outer ones floor power, so ``W / H`` is near ``(2M + 1) / G``,
which is 1 for M = 1 and G = 3. Its spread comes from the hump's own noise:
``W / (W + H)`` follows a beta distribution with parameters ``(2M + 1) N`` and
``GN``. The edge window then passes with probability at most 0.058 at
125 kSPS with ``line_ratio = 4.0`` and 0.22 at 1 MSPS with 1.25 (the floor
power in the outer guard bins only lowers these). At 1 MSPS with 8 spectra a
40 dB-Hz line stands only about 10 dB above a bin's noise, which leaves no
ratio that both keeps the line and rejects the edge with a wide margin.

The recommended settings were worked out for M = 1 only. For another M the
ratio must stay above ``(2M + 1) / G`` (as a real number, ``line_ratio / 256``),
or hump edges are no longer rejected. At M = 0 GAP must also be at least 2. A
line midway between two bins puts 4.5% of its power into the bin 1.5 bins
away, which is the first guard bin when GAP is 1, and with M = 0, GAP = 1 and
the rest of the 125 kSPS settings a 40 dB-Hz line midway between bins fails
the test in 87% of spectra. GAP = 2 alone is not enough at that ratio, because
a one-bin window holds only 40% of such a line (the test still fails in about
60% of spectra), so ``line_ratio`` has to be worked out again for M = 0 from
the expression above.

The test has a blind zone around every line. Take a second line whose
distance from the first is M + GAP + 1 to M + GAP + G bins, so that each line
falls in the guard bins of the other's window. If the second line puts more
than ``W_c / R`` into the guard sum of the first line's window, that window
fails. When the two lines are within a factor R of each other in power, the
same holds the other way round, so neither line may be found. For example, at
125 kSPS with the recommended settings two lines 4 bins apart with the second
3 dB down leave the first with ``W / H`` near 2 and the second near 0.5, both
below 4. The first line is then found only after a rare noise excursion, and
the second not at all. The same happens when the neighbour is a line that is
excluded, or held as the best line of a sideband search, because guard bins
are used whether or not they fall in an exclusion range. Its own window is not
eligible, but its power still counts against the windows 3 to 5 bins away
(for M = 1, GAP = 1 and G = 3).

Thresholds
----------

The noise density is the in-band power less the peak window, over the
remaining in-band bins::

    rho = (I - W_c) / K,  with K = inband_hi - inband_lo + 1 - (2M + 1)

The test statistic is the window power over the noise density, ``W_c / rho``,
compared in the log2 domain so that no divide is needed::

    metric = L(W_c) - L(I - W_c) + L(K)

``L`` is a Q8.8 log2. For ``x >= 1`` with its leading one at bit ``p``, take
the eight bits below the leading one as ``m`` (zero-filled on the right when
``p < 8``) and ``L(x) = 256 p + LT[m]``, where
``LT[m] = round(256 log2(1 + m/256))`` is a constant table. ``L(0) = 0``. The
metric is signed.

A peak counts only when its window power exceeds the noise density,
``W_c > rho``. In the log domain this is taken as ``W_c > 0`` and
``metric > 0``. The explicit test on ``W_c`` matters because ``L(0) = 0``:
with every bin zero the metric would be ``L(K)``, well above a usual
threshold, although the ratio is 0/0. A step finds a candidate when a peak
exists, it counts, and ``metric >= cand_thresh``. A verification passes when
a peak exists, it counts, ``|c - 512| <= verify_window`` and
``metric >= verify_thresh``. A silent input (every bin zero) therefore never
gives a candidate and never verifies, whatever the thresholds. Both
thresholds are unsigned Q8.8, so a ratio of 20 (13 dB) is ``0x0452``. Note that
the window holds 2M+1 bins of noise too, so noise alone gives a ratio near
2M+1 plus the spread of the largest window. No window function is applied
before the FFT, so a strong line away from a bin centre leaks into the noise
estimate. For a line 0.3 bin off centre with M = 1, about 12% of its power
falls outside the window, so at a high SNR the metric approaches
``log2(0.88 K / 0.12)``, about 12.5 (3,200 in Q8.8) for K = 797, however strong
the line. Thresholds must be set well below that.

Fractional bin
--------------

A verified peak is refined to 1/64 bin by the weighted mean of its window,
after the noise floor has been taken out of every window bin. Without that
step the floor adds the same power to all 2M+1 bins and pulls the mean
towards the centre bin. At 10 dB per bin that is enough to push a line that
sits more than a bin from the centre outside half a bin.

The floor is the noise density ``rho`` of Thresholds, now formed with
``mbt_divider``. Each window bin loses it and is limited at zero::

    N = I - W_c,  K = inband_hi - inband_lo + 1 - (2M + 1)

    rho = floor(N / K)

    t_i = max(0, S_{c+i} - rho),  i = -M .. M

``N`` is at most 46 bits (1,024 bins of 36 bits), ``K`` is at least 1 by the
host rules in Configuration, and ``rho`` and every ``t_i`` are unsigned. The
weighted mean of the ``t_i`` is then taken exactly as the plain one was::

    num = sum of i t_i,  den = sum of t_i,  i = -M .. M

    sh = max(0, bitlen(den) - 20),  a = floor(128 |num| / 2^sh),
    b = floor(den / 2^sh)

    frac = sign(num) floor((floor(a / b) + 1) / 2)

``num`` is signed and fits in 41 bits, ``den`` in 39 bits, and ``a`` in 29
bits. ``frac`` is in 1/64 bin (at most 64M in magnitude) and is 0 when
``den`` is 0 (every window bin at or below the floor) or M is 0. With M = 0
there is no interpolation at all, and a carrier between two bins is reported
up to half a bin off before any verification error, so the half-bin
detection target needs M of 1 or more. The line offset from the NCO is
``q = 64 (c - 512) + frac`` in 1/64 bin, that is ``q x bin_freq x 2^10`` in
``freq_t`` units. Only a verification computes ``frac``. A sweep step needs
the metric alone.

For example, with M = 1, K = 797, ``I - W_c = 7,970,000`` and the window
``S = (1,200, 30,000, 14,000)``, the floor is ``rho = 10,000`` and
``t = (0, 20,000, 4,000)``. Then ``num = 4,000``, ``den = 24,000``,
``sh = 0``, ``a = 512,000``, ``b = 24,000``, ``floor(a / b) = 21`` and
``frac = 11``, that is +0.17 bin. The plain mean of the same window gives
+0.28 bin, and its ``c - 1`` bin would count with a weight of 1,200 where the
line puts nothing.

Why the subtraction is needed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let the line carry ``A`` times the noise power of one bin (``A`` = 10.24, or
10.1 dB, for 40 dB-Hz at a 1 MSPS loop rate, and 81.9 at 125 kSPS) and sit
``delta`` bins from the window centre. Without a window function its share
of bin ``c + i`` is ``g(i - delta)``, the Dirichlet kernel, close to
``sinc^2``. Averaged over N spectra each bin has the mean
``rho (A g_i + 1)`` and the variance ``rho^2 (1 + 2 A g_i) / N``. To first
order the plain mean and the noise-subtracted mean expect

::

    f_plain = sum(i A g_i) / (A sum(g_i) + 2M + 1)

    f_sub = sum(i g_i) / sum(g_i)

and both have the variance ``sum((i - f)^2 (1 + 2 A g_i) / N) / D^2``,
with ``D = A sum(g_i) + 2M + 1`` for the plain mean and ``D = A sum(g_i)``
for the subtracted one. The floor shrinks the plain mean by the factor
``A sum(g_i) / (A sum(g_i) + 2M + 1)``, which the subtraction removes. What
is left is the bias of a three-bin power mean on the ``sinc^2`` shape, and
that is small wherever it matters. The clamp only touches bins that hold
almost no line power, and it is left out of these figures.

The window centre is the largest 2M+1 sum, not the largest bin. With a line
on a bin centre the three windows that contain it differ only by noise in
their outer bins, so the centre is often one bin off the line, and after the
move onto a candidate the line can sit up to 1.5 bins from bin 512.
For M = 1, bias and standard deviation in bins are:

.. list-table::
   :header-rows: 1

   * - ``delta``
     - Plain, A = 10.24, N = 8
     - Subtracted, A = 10.24, N = 8
     - Plain, A = 81.9, N = 1
     - Subtracted, A = 81.9, N = 1
   * - 0
     - 0, 0.038
     - 0, 0.049
     - 0, 0.017
     - 0, 0.017
   * - 0.5
     - -0.186, 0.088
     - -0.079, 0.119
     - -0.096, 0.098
     - -0.079, 0.102
   * - 1.0
     - -0.227, 0.059
     - 0, 0.077
     - -0.035, 0.026
     - 0, 0.027
   * - 1.2
     - -0.477, 0.068
     - -0.243, 0.092
     - -0.280, 0.047
     - -0.243, 0.049

At 1 MSPS with 8 spectra a line 1.2 bins from the centre is reported within
half a bin only about 60% of the time with the plain mean, and with a margin of
2.8 standard deviations with the subtracted one. At 125 kSPS the floor is
19 dB down and both means pass with room. The subtraction costs a little
variance near the centre, where there is plenty of margin.

Sweep
-----

The sweep works relative to a frame frequency that moves at the search rate.
At a wide start the unit loads the NCO with ``centre_i`` and
``search_rate``. From then on every write is an add-mode write of a frequency
offset only (``mode = NCO_ADD``, ``freq_en = 1``, ``rate_en = 0``), so the
ramp is never lost and the NCO always sits at the frame plus a whole number of
bins. The unit keeps that number, the NCO offset ``o``, and never needs the
frame itself. A change of ``n`` bins is written as ``n x bin_freq x 2^16`` in
``freq_t`` units, since the frequency word has 16 fraction bits. A narrow
start (``start`` with ``narrow``, for REACQUIRE) takes the current NCO
frequency and rate as the frame. Step 0 of a narrow search begins with an
add-mode write of zero, which starts the settle count like any other write.

Steps go centre out, with index 0, +1, -1, +2, -2 up to +S and -S (S is
``span_steps``, or ``narrow_steps`` in a narrow search). Step ``i`` sits at
``o = i step_bins``. Every step begins with exactly one NCO write (the load at
a wide start, otherwise an add-mode write of the offset change, which can be
zero), then the settle, then N spectra and the decision.

When a step has no candidate the sweep moves to the next step. After step -S
the unit raises ``SWEEP_END``, increments ``sweep_count``, ages the exclusion
list and starts the next sweep at step 0. It repeats until a line verifies or
the host cancels.

A candidate is verified at once. The unit raises ``CANDIDATE`` and moves the
NCO by ``c - 512`` bins so that the line sits in bin 512, which makes the
candidate offset ``o + (c - 512)`` the new NCO offset. After the settle it
averages ``n_verify_m1 + 1`` spectra and applies the verification test. On
failure it raises ``REJECTED``, enters the candidate into the exclusion list and
moves on to the step after the one that found it (after ``SWEEP_END`` if that
was step -S).

On success the line is handed over, unless a sideband search is set (next
section). The hand-over moves the NCO from its offset ``o`` onto the line at
``v + frac/64`` bins from the frame, where ``v`` is the line offset
``o + (c - 512)`` of the verification spectrum. The move in 1/64 bin is

::

    d = 64 (v - o) + frac

and is written as ``d x bin_freq x 2^10``. Without a sideband search ``o`` is
the candidate offset and ``d`` equals ``q``. The unit waits 64 clocks after
that write and raises ``VERIFIED``. It is then idle, and the NCO is left on the
line with the search rate still running.

Exclusion list
--------------

The list has four entries. Each holds a candidate offset from the frame in
bins, ``o + (c - 512)``, and a count. A rejected candidate is entered with
count ``excl_sweeps`` (nothing is entered when ``excl_sweeps`` is 0). A free
entry is used first, otherwise the entry with the lowest count, the lowest
index on a tie. Every ``SWEEP_END`` decrements the counts, and an entry whose
count reaches 0 is freed. An entry is therefore excluded for the rest of the
sweep that rejected it and ``excl_sweeps - 1`` more sweeps. While the NCO
offset is ``o``, an entry with offset ``x`` excludes the window centres

::

    x - excl_bins - o + 512 <= c <= x + excl_bins - o + 512

in every spectrum, verification spectra included. A start clears the list.

Sideband search
---------------

A steady telemetry sideband can pass verification while the carrier lies
outside the band seen at that step. Take a 1 MSPS loop rate (976.6 Hz bins),
an in-band range of plus or minus 410 bins (400 kHz) and a step of 780 bins,
with the carrier at +614 bins (600 kHz, 60 dB-Hz) and a sideband at +102 bins
(100 kHz, 50 dB-Hz). Step 0 sees only the sideband, and its verification
passes. To catch this case we search again around the step that found the
first verified line and keep the strongest line by power.

The search is set by ``sideband_steps`` (``D``), and 0 turns it off. When a
verification passes and ``D`` is not 0, the unit raises ``LINE_HELD`` and holds
the line as the best one, with its ``v``, ``frac``, peak centre, metric and
power key (below). Let
``i0`` be the index of the sweep step whose spectrum gave the first candidate.
The unit then visits the steps ``i0 + 1``, ``i0 - 1``, ``i0 + 2``,
``i0 - 2`` up to ``i0 + D`` and ``i0 - D`` in that order, and skips every step
whose index lies outside ``-S`` to ``S``. Each visit is an ordinary step (one
add-mode write from the present NCO offset to ``i step_bins``, the settle,
``n_spectra_m1 + 1`` spectra and the candidate test). While the search runs,
the best line excludes window centres exactly like an exclusion entry with
``x = v`` of the best line, so a line already held cannot come back as a
candidate. It is useful to set ``excl_bins`` to at least 2M, so that windows
that only overlap the line are excluded too.

A candidate found in a visited step raises ``SIDE_CANDIDATE`` and is verified
as usual. If the verification passes, the unit raises ``LINE_HELD``, and the
line replaces the best one when its power key is strictly larger (the earlier
line stays on a tie). If it fails, the unit raises ``SIDE_REJECTED`` and enters
the candidate into the exclusion list. Either way the search goes on with the next step of
the list. After the last one the unit hands the best line over with the move
``d`` given in Sweep, where ``o`` is now the offset of the last step or
candidate visited, and raises ``VERIFIED`` 64 clocks after the write. No
``SWEEP_END`` is raised and the exclusion list is not aged during the search.

Lines are ranked by power and not by the metric, because the metric cannot
rank strong lines. Without a window function a line off a bin centre spills
part of its power past its 2M+1 bins into the noise estimate, so its metric
levels off however strong it is (near 12.5 in log2 for M = 1 at 0.3 bin off
centre, and lower at half a bin, see Thresholds). A weaker line on a bin centre
spills almost nothing and scores higher. From about 60 dB-Hz at 125 kSPS and
70 dB-Hz at 1 MSPS a sideband 10 dB below the carrier can thus beat it on the
metric. Every verified line of a sideband search is given the power key

::

    U = L(W_c) + 512 E_ref

where ``W_c`` is the peak window power of its verification spectrum, ``L`` is
the Q8.8 log2 of Thresholds and ``E_ref`` is the block exponent of the first
spectrum of that verification average. The power RAM holds powers in units of
``4^E_ref`` (see Power accumulation), so ``U`` is the log2 of the window power
in fixed units, in unsigned Q8.8. It is below 17,664 and fits in 16 bits.
No other term is needed, because every verification averages exactly
``n_verify_m1 + 1`` spectra and the AGC is frozen in SEARCH, VERIFY and
REACQUIRE (see :doc:`control`). The event fields do not change, and
``peak_log2`` at ``LINE_HELD`` is still the metric.

In the example above with ``D = 1`` the events are ``CANDIDATE`` (sideband,
step 0), ``LINE_HELD``, ``SIDE_CANDIDATE`` (carrier, step +1, found in bin
``614 - 780 + 512 = 346``), ``LINE_HELD`` and ``VERIFIED`` with ``v = 614``.
Step -1 is visited too and finds nothing. The search costs up to ``2D`` steps
and ``2D`` verifications, so the sequencer's verification timeout must cover it.

Start, cancel and status
------------------------

``ctrl_i.cancel`` stops the unit at once. The engines abandon their work, no
further NCO write or event is issued, and ``busy`` falls on the next clock. The
NCO is left where it is. A ``start`` while busy restarts the unit as if cancel
and start had come in turn. When ``start`` and ``cancel`` come in the same
clock, cancel wins and start is ignored. A start clears ``sweep_count`` and the
exclusion list.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``event_kind``
     - one-clock pulse of ``CANDIDATE`` (1), ``VERIFIED`` (2), ``REJECTED``
       (3), ``SWEEP_END`` (4), ``SIDE_CANDIDATE`` (5), ``LINE_HELD`` (6) or
       ``SIDE_REJECTED`` (7), otherwise ``NONE`` (0)
   * - ``busy``
     - high from the clock after a start until the clock of ``VERIFIED`` or a
       cancel
   * - ``verifying``
     - high from ``CANDIDATE`` until the matching ``VERIFIED`` or
       ``REJECTED``, so it stays high through a sideband search
   * - ``freq``
     - absolute NCO frequency of the line: at ``CANDIDATE`` and
       ``SIDE_CANDIDATE`` ``F + (c - 512) bin_freq 2^16`` for the candidate, at
       ``VERIFIED`` ``F + d bin_freq 2^10`` with ``d`` the final move in 1/64
       bin (see Sweep). ``F`` is ``nco_status_i.freq`` on the clock on which the
       corresponding write is on ``nco_cmd_o``, which is the frequency before
       the write because the NCO applies a write after that clock
   * - ``frac_bin``
     - ``frac`` at ``VERIFIED`` and ``LINE_HELD``, 0 at the other events
   * - ``peak_bin``
     - peak centre ``c`` of the spectrum behind the event
   * - ``peak_log2``
     - ``metric`` of that spectrum, clamped to 0 below
   * - ``line_offset``
     - offset of the line from the frame in whole bins, ``o + (c - 512)`` of
       the spectrum that found it. At ``LINE_HELD`` it is ``v``, that is
       ``o + (c - 512)`` of the verification spectrum with ``o`` the NCO
       offset during that verification. At ``VERIFIED`` it is ``v`` of the
       line handed over. It is never rounded from ``q``
   * - ``sweep_count``
     - completed sweeps since the start

The result fields change only with an event and hold otherwise.
``SWEEP_END`` reports a summary of the sweep it ends. ``peak_log2`` is the
largest clamped metric among the sweep-step spectra of that sweep, where a
spectrum with no peak, or whose peak does not count (``W_c > rho`` fails),
gives 0. Verification spectra and sideband visits do not enter it, and it
starts again at 0 with every sweep. ``peak_bin`` and ``frac_bin`` are 0, and
``freq``, ``line_offset`` and ``verifying`` keep their values.

A silent input, or one with nothing in band but zeros, gives exactly this
pattern: ``SWEEP_END`` every 2S + 1 steps with ``peak_log2 = 0``,
``sweep_count`` counting up, ``busy`` high and ``verifying`` low, and no
``CANDIDATE`` or ``REJECTED`` in between. A ``SWEEP_END`` with
``peak_log2 = 0`` means that no step of the sweep had a peak that counts. That
is the case for silence, and with the line test on it is also the usual case
for noise without a line, because most noise-only spectra have no window that
passes the line test. With the recommended settings at 1 MSPS and in-band bins
128 to 895, a noise-only sweep of three steps reports 0 with a probability of
about 0.86. The host should therefore read ``peak_log2 = 0`` as "no signal",
which covers both. With the line test off, noise alone gives a positive
``peak_log2`` (a ratio near 2M + 1). The unit keeps sweeping until the host
cancels it. ``REJECTED`` and ``SIDE_REJECTED`` keep the
``freq`` and ``line_offset`` of their candidate event and report the
``peak_bin`` and ``peak_log2`` of the verification spectrum. ``LINE_HELD``
keeps ``freq`` and reports ``frac_bin``, ``peak_bin``, ``peak_log2`` and
``line_offset`` of the verification spectrum.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - Capture
     - 1,024 valid sets, plus ``settle`` after a write
   * - Transform
     - 10,287
   * - Accumulation pass
     - 2,057 (two per bin plus 9 of latency)
   * - Peak search after the last bin
     - 11
   * - Decision (noise, three logs, metric)
     - 11
   * - Fractional bin (noise density divide, subtraction, weighted sums,
       scaling, divide)
     - about 262
   * - Planning the next sweep or sideband step
     - 5, plus 5 for every sideband step skipped outside the span
   * - Offset product for an NCO write
     - 32
   * - Handover wait before ``VERIFIED``
     - 64

With sets fed on every clock, a sweep step with N = 1 and a settle of 16
costs about 13,450 clocks. At a 1 MSPS loop rate the capture alone takes
614,400 clocks, so the engine is idle 98% of the time and one FFT buffer is
enough.

Divider
-------

``mbt_divider`` is an unsigned restoring divider with parameters
``DIVIDEND_W`` and ``DIVISOR_W``. ``start_i`` is accepted when ``busy_o`` is
low. The quotient (``DIVIDEND_W`` bits) and remainder are valid when
``done_o`` pulses and hold until the next start. The trial value and the
divisor rotate through one adder a chunk of at most 24 bits at a time, and
the choice between the difference and the restored value is made in the clock
after the last chunk. Each quotient bit therefore takes
``ceil((DIVISOR_W + 1) / 24) + 1`` clocks, and a divide takes that times
``DIVIDEND_W`` clocks plus one. A divisor of 0 gives a quotient of all ones
and the dividend as the remainder. The acquisition unit uses 46-bit dividends
and 20-bit divisors (2 clocks per bit, 93 clocks), once for the noise density
and once for the fraction.
