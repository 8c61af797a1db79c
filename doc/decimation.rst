Decimation chain
================

The decimation chain (``mbt_decim``) takes the eight lane streams of the CIC
down to the loop rate. A compensating FIR decimates by 2 and flattens the
CIC droop, up to six halfbands decimate by 2 each, and a 63-tap programmable
FIR decimates by D = 1 to 8. Every stage is a time-shared engine that serves
all eight lanes. The result leaves as one ``loop_set_t`` per loop-rate instant,
holding the four complex channels of that instant together.

.. list-table:: Ports of ``mbt_decim``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - 600 MHz clock, asynchronous active-low reset
   * - ``flush_i``
     - in
     - logic
     - one-clock pulse, clears delay lines, phases and the set index
   * - ``cfg_i``
     - in
     - ``decim_cfg_t``
     - ``hb_count`` (H), ``fir_decim`` (D), ``fir_coef[63]``
   * - ``lane_i``
     - in
     - ``lane_sample_t``
     - lane samples from the CIC
   * - ``sat_i``
     - in
     - ``sat_flags_t``
     - front-end saturation pulses
   * - ``set_o``
     - out
     - ``loop_set_t``
     - one loop-rate set per valid clock

The loop rate is

.. math::

   f_L = \frac{600\ \mathrm{MHz}}{R \cdot 2 \cdot 2^H \cdot D}

where R is the CIC ratio, H the number of active halfbands (0 to 6) and D the
programmable FIR decimation. The specification allows 5 kSPS to 1 MSPS, and
the register file refuses other settings.

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Taps
     - Decimation
     - Coefficients
     - Worst input rate (8 lanes)
     - Engine
   * - Compensating FIR
     - 20, symmetric
     - 2
     - fixed table
     - 300 MS/s (R = 16)
     - ``mbt_comp_fir``, 4 multipliers into one accumulator
   * - Halfband 1
     - 19, halfband
     - 2
     - fixed table
     - 150 MS/s
     - ``mbt_halfband``, 1 multiplier
   * - Halfbands 2 to 6
     - 19, halfband
     - 2 each
     - same table as halfband 1
     - 145.3 MS/s in, 72.7 MS/s out, all five together
     - ``mbt_halfband_engine``, 1 multiplier, history in RAM
   * - Programmable FIR
     - 63
     - D = 1 to 8
     - host, ``cfg_i.fir_coef``
     - 150 MS/s in, at most 8 MS/s out
     - ``mbt_prog_fir``, 2 multipliers

H selects how many halfbands run, counted from halfband 1:

.. list-table::
   :header-rows: 1

   * - H
     - Stages that run
   * - 0
     - compensating FIR, programmable FIR
   * - 1
     - compensating FIR, halfband 1, programmable FIR
   * - 2 to 6
     - compensating FIR, halfbands 1 to H, programmable FIR

Halfbands beyond H get no input and stay idle. A value of H above 6 acts as 6,
a D of 0 acts as 1 and a D above 8 acts as 8. The register file never writes
such values.

Input stream
------------

``lane_i`` carries one lane sample per valid clock from the CIC. For each CIC
output instant the lanes arrive in the order 0 to 7. Lane 2c is the in-phase
and lane 2c+1 the quadrature part of channel c. At most one sample arrives per
clock, and at R = 16 one arrives every 2 clocks on average. The chain relies on
two samples of the same lane being at least 16 clocks apart, which holds for
every R of 16 or more. The data are 24-bit two's complement.

``sat_i`` carries the front-end saturation pulses (bits ``mixer``, ``cic_comb``
and ``cic_gain``), which are merged into the set flags.

Arithmetic
----------

Every stage computes an exact sum and then requantizes it once:

.. math::

   y = \mathrm{sat}_{24}\left(\mathrm{round}\left(\frac{1}{2^{17}}
       \sum_k c_k\, x_{n-k}\right)\right)

The coefficients :math:`c_k` are 18-bit signed integers read as 1.17 (a value of
131071 is just under 1.0). The data :math:`x` are 24-bit signed integers. The
sum is formed exactly in a 48-bit accumulator: symmetric pairs are added first
to 25 bits, every product is 18 x 25 bits, and no stage can come near the
accumulator range (the largest possible sum, in the programmable FIR, is below
:math:`2^{47}`). ``round`` is convergent rounding: the sum is divided by
:math:`2^{17}` and rounded to the nearest integer, with an exact half going to
the even integer (so 5.5 becomes 6, 6.5 becomes 6, -2.5 becomes -2).
:math:`\mathrm{sat}_{24}` clips to -8,388,608 .. 8,388,607 and raises that
stage's saturation flag. Data between stages are always 24 bits.

A model needs only this formula, the coefficients, the decimation phase below
and the input stream. The pipelining inside the engines does not change any
value.

Decimation phase and flush
--------------------------

Each stage numbers its own input instants n = 0, 1, 2 and so on from reset or
from the last ``flush_i``. An instant is complete when its lane 7 has arrived.
Before instant 0 every delay line holds zeros, so :math:`x_{n-k} = 0` for
:math:`n - k < 0`.

* A decimate-by-2 stage (compensating FIR or halfband) produces output m from
  input instant n = 2m + 1: :math:`y_m = \sum_k c_k x_{2m+1-k}`.
* The programmable FIR produces output m from input instant n = mD + D - 1:
  :math:`y_m = \sum_{k=0}^{62} c_k x_{mD+D-1-k}`. With D = 1 every input
  instant gives an output, with D = 3 instants 2, 5, 8 and so on.

A pulse on ``flush_i`` clears every delay line, every phase counter, the
staging registers of a partly received instant, every computation in flight
and the set index. The histories kept in RAM are masked rather than cleared,
with the same effect. A lane sample in the same clock as the flush is
discarded too. Samples and partial results that entered before the flush never reach
``set_o``. ``cfg_i`` may change only in the clock of a flush (the
register file changes it only on a commit, which also flushes), and the new
value applies to everything after the flush. The sticky saturation flags are
not cleared by a flush, so a saturation just before a commit is still
reported, in the first set after it.

Compensating FIR
----------------

The compensating FIR is a 20-tap symmetric filter at the CIC output rate
:math:`f_C = 600\ \mathrm{MHz}/R`. It was designed as a weighted minimax fit
(least squares with Lawson reweighting) to :math:`1/\mathrm{sinc}^5(f/f_C)`
from 0 to :math:`0.1 f_C` and to zero from :math:`0.4 f_C` to :math:`0.5 f_C`
(stopband weight 10). The band that folds onto 0 to :math:`0.1 f_C` after the
decimation is the stopband. The coefficients are rounded to 18 bits and the
centre pair is trimmed so that the DC gain is exactly 1 (the coefficients sum
to 131072). The generator ``rtl/decim/gen_decim_coefs.py`` holds the procedure
and writes ``rtl/decim/mbt_decim_coefs.sv``.

.. list-table:: Compensating FIR coefficients (k = 0 .. 9; c_{19-k} = c_k)
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - c_k
     - 94
     - 102
     - -728
     - -880
     - 2903
     - 4076
     - -8044
     - -14763
     - 17361
     - 65415

The passband gain rises to about +0.72 dB at :math:`0.1 f_C` to undo the
droop, so a full-scale tone near that edge can saturate this stage.

Halfbands
---------

All six halfbands use one 19-tap design, with the centre tap c_9 = 65536
(exactly 0.5) and every other even-offset tap zero. The five side taps were
fitted by Lawson reweighting so that the response is flat to 0.1 of the
halfband input rate, which also places the stopband from 0.4 to 0.5. They are
rounded to 18 bits and c_8 is trimmed so that the DC gain is exactly 1.

.. list-table:: Halfband coefficients (c_{18-k} = c_k, odd k other than 9 are zero)
   :header-rows: 1

   * - k
     - 0
     - 2
     - 4
     - 6
     - 8
     - 9
   * - c_k
     - 87
     - -692
     - 2968
     - -9707
     - 40112
     - 65536

The chain is therefore flat and free of aliases up to 0.2 of the rate at the
programmable FIR input, that is to :math:`\pm 0.2 D f_L` complex. With D of 2
or more this covers :math:`\pm 0.4 f_L`, and the programmable FIR sets the
final band. With D = 1 and H of 1 or more the usable band ends near
:math:`\pm 0.2 f_L`.

Programmable FIR
----------------

The programmable FIR has 63 taps with the host coefficients
``cfg_i.fir_coef[k]``, k = 0 .. 62, signed 1.17, applied as
:math:`y_m = \sum_{k=0}^{62} c_k x_{mD+D-1-k}` (``fir_coef[0]`` multiplies the
newest sample). No symmetry is assumed. Only every D-th output is computed,
which is the cost of a polyphase decimator. The filter must be designed by the
host for its own input rate :math:`D f_L`. A DC gain of 1 means coefficients
that sum to 131072, which does not fit a single tap, so a pass-through
(D = 1) uses a tap of 131071 and loses 1 LSB in :math:`2^{17}`.

Output set
----------

``set_o`` is valid for one clock per loop-rate instant. ``set_o.ch[c].re`` is
lane 2c and ``set_o.ch[c].im`` is lane 2c+1 of the same programmable-FIR
output m, so all four channels belong to one instant.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - one clock per set, at least 600 clocks apart at legal settings
   * - ``index``
     - 0 for the first set after reset or flush, then +1 per set, wrapping
       at 16 bits
   * - ``flags``
     - every saturation since the previous set (see below)
   * - ``ch[3:0]``
     - the four complex channels, 24-bit re and im

Flags are sticky between sets. A set carries the OR of every stage
saturation since the set before it:

* ``mixer``, ``cic_comb``, ``cic_gain``: a pulse on ``sat_i`` in clock t is
  reported in the first set whose valid clock is t + 2 or later;
* ``comp_fir``, ``halfband1``, ``prog_fir``: saturation in that stage, reported
  in the set that the saturated sample belongs to or an earlier one;
* ``halfband``: saturation in any of halfbands 2 to 6;
* ``agc``: always 0 here (set by the AGC).

Engines and MAC count
---------------------

The MAC count of each engine follows from its worst input: multiplies per
output times lane outputs per second, over 600 MHz, rounded up. The
compensating FIR and the halfbands fold their symmetric taps, so a multiply
covers a pair of taps, and the halfband centre tap takes one multiply of its
own.

.. list-table::
   :header-rows: 1

   * - Engine
     - Multiplies per output
     - Worst lane outputs
     - Derived
     - Built
     - Reason for the difference
   * - Compensating FIR
     - 10
     - 150 MS/s
     - 2.5, so 3
     - 4
     - one output instant (8 lanes) must finish reading within two input
       instants (32 clocks at R = 16), and the lanes can arrive in a burst;
       4 multipliers need 24 clocks
   * - Halfband 1
     - 6
     - 75 MS/s
     - 0.75, so 1
     - 1
     -
   * - Halfbands 2 to 6
     - 6
     - 72.7 MS/s
     - 0.73, so 1
     - 1
     -
   * - Programmable FIR
     - 63
     - 8 MS/s
     - 0.84, so 1
     - 2
     - one RAM word holds the in-phase and quadrature samples of a channel, so
       both are multiplied together and the one-port RAMs stay below half busy

Multiply-accumulate
-------------------

Every engine uses the same multiply-accumulate (``mbt_decim_mac``), which
accepts one product per multiplier every clock. In its first register stage
each 18 x 25 product is reduced to a sum word and a carry word by a tree of
full adders (``mbt_carry_save_tree``, shared with the front end). The sign bit
of the data is flipped, so the data word reads as the unsigned value
u = d + 2^24 and every partial product is a plain unsigned row. The row of
coefficient bit 17, which weighs -2^17, is inverted bit by bit (all 48 bits),
which gives -(u x 2^17) - 1 modulo 2^48. The rows therefore sum to
c x d + c x 2^24 - c[17], and a correction that depends only on the
coefficient, -c x 2^24 + c[17], is reduced beside them. For example, with
c = -1 and d = 0 the rows sum to -2^24 - 1 and the correction to 2^24 + 1.
This keeps the data sign bit off a 48-bit sign extension, whose fan-out would
otherwise set the clock.

In the second stage the product words, the correction words and the
accumulator are added in another carry-save tree. The accumulator therefore
stays in two words and its loop contains full adders but no carry chain. After
the last product of a sum, the lower 24 bits of the two words are added in
the third stage and the upper 24 bits with that carry in the fourth, so no
adder is wider than 24 bits. A sum leaves four clocks after its last product.
The pair sum ahead of each multiplier is split as well: its lower 4 bits are
added in the clock that reads the taps, bits 4 to 13 in the next and the upper
bits in the clock after.

The compensating FIR feeds its four products of a clock into one such
accumulator, so there is no separate sum of four partial results. The
programmable FIR builds four sums in turn in a ring of accumulators, one per
channel.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Stage
     - Size
     - Storage
   * - Compensating FIR
     - 21 x 8 x 24 = 4,032 bits
     - registers, shifted once per input instant
   * - Halfband 1
     - 20 x 8 x 24 = 3,840 bits
     - registers, shifted once per input instant
   * - Halfbands 2 to 6
     - 2 x 256 x 48 = 24,576 bits (240 words of each bank used)
     - two one-port RAMs (``mbt_ram_sp``, macro ``fakeram_256x64``),
       circular buffers per stage and channel
   * - Programmable FIR
     - 2 x 128 x 48 = 12,288 bits
     - two one-port RAMs (``mbt_ram_sp``), channels 0 and 1 in one, 2 and 3
       in the other

The compensating FIR and halfband 1 keep their delay lines in registers
(``mbt_lane_delay``). Lanes 0 to 6 of an instant wait in staging registers
and the whole instant shifts in when lane 7 arrives. The lines hold one entry
more than the taps. An engine that is still reading one output instant when
the next input instant shifts in reads one entry further down, which lets the
reads span up to two input instants.

Both arrays are under 4,096 bits, so the RAM wrapper would keep them in flops
anyway, and their rates rule out a one-port RAM as well. The compensating FIR
reads 8 taps per clock. Halfband 1 needs 11 reads per lane output at 75 MS/s
plus 150 MS/s of writes, about 1.6 accesses per clock. With the word packing
of halfbands 2 to 6 it would fit two banks of its own, but each would hold
only 2,304 bits. Sharing the banks of halfbands 2 to 6 does not work either.
Halfband 1 would read both banks in 24 of every 64 clocks at R = 16, at times
set by its own input, and the shared engine cannot wait for it without
changing its latency.

The programmable FIR RAMs are circular buffers of 64 instants per channel.
Taps older than the first instant after a flush are masked to zero instead of
being read, so the RAMs are never cleared. The FIR reads taps from the oldest
(k = 62) to the newest (k = 0), and for each tap the four channels in turn, so
a pass lasts 252 clocks. Its first read is in the clock of the lane 7 that
triggers it. Writes go to whichever RAM is not being read in that clock. A set
period shorter than 252 clocks (a loop rate above 2.38 MSPS, outside the
specification) makes an output instant arrive while the previous pass is still
running. That output is dropped and an assertion fires.

Halfbands 2 to 6 in RAM
-----------------------

The shared engine keeps the history of all five stages in two RAM banks. A
word holds the in-phase and quadrature samples of one channel at one input
instant (in-phase in bits 47:24). Each stage counts its own input instants n
modulo 32. The sample pair of channel c at instant n goes to bank n[1]:

.. list-table::
   :header-rows: 1

   * - Instant
     - Used as
     - Slots per bank and channel
     - Word address (s = 0 for halfband 2)
   * - odd, n = 2j + 1
     - the ten folded taps
     - 8
     - 32 s + 8 c + n[4:2]
   * - even, n = 2q
     - the centre tap
     - 4
     - 160 + 16 s + 4 c + n[3:2]

Output m of a stage reads odd instants 2(m - i) + 1 and 2(m - 9 + i) + 1 for
pair i = 0 to 4, and even instant 2m - 8 for the centre tap. The two instants
of a pair differ by 2(9 - 2i), which is 2 modulo 4, so they always sit in
different banks and one clock reads both. For example, output m = 20 reads
instants 41 and 23 (banks 0 and 1) for pair 0 and instant 32 (bank 0) for the
centre tap.

A pass serves one output instant of one stage: 8 lanes x 6 steps, steps 0 to
4 for the pairs and step 5 for the centre tap. The steps of an in-phase lane
(2c) read the words of channel c, both banks in steps 0 to 4 and one bank in
step 5. Both pair sums are formed from the words, the in-phase sum goes to the
multiplier and the quadrature sums wait in six registers. The quadrature lane
(2c + 1) then uses them and reads nothing. One bank access per word serves
two lanes, so both banks are idle for 6 of every 12 clocks of a pass.

Writes wait for a clock in which their bank is not read. There are two
sources, the output of halfband 1 into stage 2 and the engine's own output on
its way to the next stage. Each holds an in-phase sample until its quadrature
partner arrives and then one word for writing, with the first source first
when both want one bank. A bank is never read for more than 6 clocks in a
row, and a source delivers a word at most every 12 clocks (its lanes are 6
clocks apart), so one word of buffer per source is enough. At R = 16 and
H = 6 the engine is busy for 31 passes of 48 clocks in every 2,048 clocks,
and a bank serves at most 24 reads and 8 writes in a pass.

A stage requests a pass in the clock in which the lane 7 of an odd instant
reaches it, and the engine grants the lowest waiting stage whenever no pass
runs. The first read is in the clock of the grant, which hides the clock of
RAM latency, so a pass started on an idle engine delivers its lanes with the
same latency as halfband 1. Passes follow each other with no gap.

The following cases are handled as stated.

* A read and a write of one bank in one clock cannot happen, because the read
  takes the port and the write waits. A read of a word whose write is still
  waiting cannot happen either. The newest word of channel c is complete when
  lane 2c + 1 arrives, 36 - 12c clocks before the lane 7 that requests the
  pass. The pass reads it 12c clocks after its grant, and a waiting write
  goes in within 7 clocks. An assertion checks both the bank and the address.
* A write never overwrites a word that a waiting or running pass still needs.
  A stage may request output m + 1 (at instant 2m + 3) only once the pass of
  output m is over, and an assertion checks this as in halfband 1. Odd
  instant 2j + 1 is read by outputs j to j + 9, and its slot is next written
  by instant 2j + 33. Even instant 2q is read by output q + 4, and its slot is
  next written by instant 2q + 16. Before either write the stage has
  requested a later output (at instant 2j + 21 or 2q + 11), so the last pass
  that reads the old word is over.
* A flush clears the instant counters, the requests, the write buffers and
  the pass, and drops every result in flight as in the other stages. The RAM
  is not cleared. Each stage counts its outputs since the flush (up to 15),
  and every tap of an instant before the flush is read as zero. Words of a
  partly received instant are overwritten later or masked. The flush is kept
  off the path from a lane to the RAM address, so a grant or a write may
  still reach the RAM in the clock of the flush. This does no harm, because
  that read is dropped and the write lands before any word of the new run.
* A reset in mid-traffic has the same effect as a flush. The RAM keeps its
  contents, which are masked in the same way. The RAM enables depend only on
  control registers that the reset clears, so no access happens while the
  reset is asserted.

Latency
-------

Latency is counted from the clock in which a stage receives the lane 7
sample that completes an output instant to the clock in which the first lane
of that output leaves the stage. The figures follow from the pipeline
registers and hold for any R, and the decimation testbench (``make
test-decim``) is where they are checked.

.. list-table::
   :header-rows: 1

   * - Stage
     - Latency (clocks)
     - Output spacing
   * - Compensating FIR
     - 13
     - one lane every 3 clocks
   * - Halfband 1
     - 14
     - one lane every 6 clocks
   * - Halfbands 2 to 6
     - 14 when the engine is idle, plus up to 48 for every pass ahead of it
     - one lane every 6 clocks
   * - Programmable FIR
     - 256 to channel 0, then channels 1 to 3 on the next clocks
     - one channel per clock
   * - Set output
     - ``set_o.valid`` 260 clocks after the lane 7 that completes instant
       mD + D - 1 at the programmable FIR input
     - one set

The shared engine serves the lowest waiting halfband first. A pass takes 48
clocks, so halfbands 3 to 6 can wait behind one pass of each lower stage.

Figures
-------

The filter figures below are computed by the generator
(``python3 rtl/decim/gen_decim_coefs.py --report``) from the rounded
coefficients. The responses of the RTL are measured by the decimation
testbench (``make test-decim``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - CIC and compensating FIR ripple, 0 to 0.1 f_C, R = 16
     - 0.0030 dB peak to peak
   * - CIC and compensating FIR ripple, 0 to 0.1 f_C, R = 1000
     - 0.0004 dB peak to peak
   * - Compensating FIR attenuation, 0.4 to 0.5 f_C
     - 98.0 dB
   * - Compensating FIR and CIC (R = 16) attenuation, 0.4 to 0.5 f_C
     - 110.0 dB
   * - Halfband ripple, 0 to 0.1 of its input rate
     - 0.00016 dB peak to peak
   * - Halfband attenuation, 0.4 to 0.5 of its input rate
     - 94.9 dB
