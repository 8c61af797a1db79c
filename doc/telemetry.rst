Telemetry demodulator
=====================

The telemetry demodulator (``mbt_tlm_top``) is a second block beside the
beacon receiver. It runs on the same 600 MHz clock and takes the same four
ADC words, and it demodulates one suppressed-carrier BPSK or Gray-coded QPSK
signal from the IF channel that the host selects. The carrier is recovered by
a Costas loop, assisted by a band-edge FLL, that steers the block's own 48-bit
NCO. The symbol timing is recovered by a Gardner detector that steers a cubic
Farrow interpolator. Soft decisions leave in timestamped packets on a 64-bit
AXI4-Stream. The block has its own APB4 registers (:doc:`interface`, last
section), its own stream and its own PPS input, and it shares no state with
the receiver.

::

   ADC words --> channel select --> mixer <-- NCO <-- steering <-- host / sweep / loops
                                      |
                                 2 CIC lanes, comb
                                      |
                     compensating FIR, 0 to 6 halfbands       (fs_mf, 4 to 8 samples a symbol)
                                      |
                             AGC gain (one for I and Q)
                           /          |
             band-edge filters   matched filter --> AGC detector
                    |                 |
                   FLL           Farrow, Gardner, timing loop
                    |                 | on-time interpolants
                    +---> carrier <---+--> CORDIC, Costas loop, lock, Es/N0
                          loops       |
                                      v
                      soft decisions, packets, FIFOs --> AXI4-Stream
   APB4 <--> registers, COMMIT checks, sequencer        PPS --> timestamps

What it does
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Range
   * - Modulation
     - BPSK and Gray-coded QPSK, suppressed carrier, NRZ-L symbols
   * - Symbol rate Rs
     - 1 ksym/s to 1 Msym/s, any value between
   * - Pulse shape
     - root-raised cosine, 65-tap matched filter with host-written taps,
       roll-off 0.2 to 1.0
   * - Symbol-rate offset
     - plus or minus 200 ppm, pulled in and tracked
   * - Carrier offset at the start
     - plus or minus Rs/16 pulled in by the FLL, and a host-set sweep for a
       wider span
   * - Doppler rate
     - 5 kHz/s, tracked by the third-order Costas loop
   * - Output
     - 8-bit soft decisions per dimension in packets of 64 to 1,024 symbols,
       with status and event packets, all timestamped from the PPS

The Costas loop leaves the phase ambiguity of the constellation, 180 degrees
for BPSK and 90 degrees for QPSK. Resolving it, framing and decoding belong
to the frame processor that reads the stream.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 40 18 20

   * - Unit
     - Job
     - Rate
     - Specification
   * - Front end and chain
     - channel select, the receiver's NCO and sine, one complex mixer, two
       CIC lanes and their comb, the compensating FIR and 0 to 6 halfbands
     - 600 MSPS down to fs_mf
     - :doc:`tlm_frontend`
   * - Symbol synchronization
     - AGC, 65-tap matched filter, band-edge filters, timing NCO, Farrow
       interpolator, Gardner detector and timing loop filter
     - fs_mf in, two interpolants a symbol out
     - :doc:`tlm_sync`
   * - Carrier and quality
     - band-edge FLL, CORDIC, Costas detector and loop filter, handover,
       NCO writes, lock detector, Es/N0 and the symbol-rate offset report
     - band-edge block rate and symbol rate
     - :doc:`tlm_carrier`
   * - Output
     - soft decisions, symbol, status and event packets, PPS timestamps,
       two FIFOs and the stream transmitter
     - symbol rate in, one beat a clock out
     - :doc:`tlm_output`
   * - Control
     - APB4 register file with shadowed COMMIT, sequencer, NCO owner and the
       frequency sweep
     - APB and symbol rate
     - :doc:`tlm_control`

The front end reuses the receiver's modules with a lane or channel count as a
parameter. Every such parameter defaults to the receiver's value, so the
receiver is built exactly as before.

Rates
-----

The matched filter runs at

   fs_mf = 600 MHz / (2 R 2^H)

where R is the CIC ratio (16 to 1,000) and H the number of active halfbands
(0 to 6). The host picks R and H so that fs_mf lies between 4 Rs and 8 Rs.
The nominal timing step is W = 2 Rs / fs_mf, so W lies between 0.25 and 0.5
and at most one interpolant falls in any input sample. A solution exists for
every symbol rate in range. At 1 Msym/s, H = 0 and R = 38 to 75. At
1 ksym/s, H = 6 and R = 587 to 1,000. For example, 250 ksym/s with R = 75 and
H = 1 gives fs_mf = 1 MHz and W = 0.5.

COMMIT refuses a set whose nominal step lies outside 0.25 to 0.5 and a set
with R 2^H below 38, because that would run the matched filter above
7.9 MSPS and past its MAC budget. R = 16 stays legal with H of 2 or more.

MAC budget
----------

Each engine's MAC count is its products per output times its worst output
rate, divided by 600 MHz and rounded up. The worst rates are those the
commit checks allow (R 2^H of at least 38). The front-end engines follow the
receiver's derivation with two lanes instead of eight. The table of built
engines is in the README.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Engine
     - Products per output
     - Worst output rate
     - Load on one MAC
   * - Matched filter (33 symmetric products a lane)
     - 66 for I and Q
     - 7.9 MSPS
     - 521 million a second, 87%
   * - Band-edge filters (33 complex taps, two edges from four real sums)
     - 132
     - 7.9 MSPS / 4
     - 261 million a second, 43%

The band-edge outputs only feed a power average, so they are computed on
every fourth sample and get a MAC of their own.

Loop delay and latency
----------------------

Both carrier loops and the timing loop see the delay of everything between
the NCO and their detector: the mixer, the CIC, the compensating FIR and the
halfbands, the AGC, the matched filter, the Farrow interpolator and, for the
Costas loop, the CORDIC and the steering. At 4 samples a symbol this adds up
to about 8 symbols. The loop design procedures of :doc:`tlm_sync` and
:doc:`tlm_carrier` include that delay, so the realized bandwidths equal the
requested ones, and COMMIT refuses loop coefficients that the stability rule
rejects. The latency from an ADC sample to the on-time instant of a symbol,
which the symbol timestamps refer to, is given in :doc:`tlm_output`.

Targets
-------

These are the block's own targets. The README gives the measured figures
with the make target that measured each.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Target
     - Where measured
   * - Implementation loss at most 0.5 dB against theory for BPSK and QPSK,
       roll-off 0.35, 100 ppm symbol-rate offset and a carrier offset of
       Rs/32 at the start, at BER 1e-3 (and 1e-5 in the long runs)
     - demodulator bench, fed at the matched-filter input
   * - From a carrier offset of up to Rs/16 and a random symbol phase at
       Eb/N0 = 4 dB, lock within 5,000 symbols in at least 95 of 100 seeds
     - demodulator bench
   * - No lock on noise alone over 10^6 symbols, and no false lock when the
       carrier starts Rs/M or Rs/2M from the prediction or a sweep step
     - demodulator bench
   * - 200 ppm symbol-rate offset and a 5 kHz/s Doppler ramp with no cycle
       or symbol slip over 10^6 symbols at Eb/N0 = 4 dB
     - demodulator bench, 1 ksym/s and 1 Msym/s
   * - Es/N0 estimate within 0.5 dB from 3 to 15 dB
     - demodulator bench
   * - Every symbol of TRACK delivered once and in order in whole packets
       while TREADY allows, drops counted
     - top-level bench
   * - 600 MHz at the slow corner
     - synthesis

Invariants
----------

Three invariants hold, each carried by assertions in the RTL:

- every symbol is delivered at most once, in order, inside a whole packet,
  an open packet closes within a bound, and neither queue waits on the
  other's open packet;
- the NCO phase is continuous across every retune, sweep step and loop
  write, as in the receiver;
- every overflow saturates and raises its flag.
