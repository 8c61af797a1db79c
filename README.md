# Mashhad-BTR

Mashhad-BTR is a four-channel digital beacon tracking receiver in hand-written
SystemVerilog, clocked at 600 MHz by the ADC sample clock on ASAP7. It takes
four 14-bit real-IF channels, mixes them to baseband with one 48-bit NCO, finds
the beacon carrier with an FFT search, holds it with an FLL-assisted PLL, and
measures the power of channel 0 and the amplitude and phase of channels 1 to 3
against it. Channel 0 carries the copolar or monopulse-sum signal, and
channels 1 to 3 any signal coherent with it.

The receiver was released as 1.0 and holds every unit at the top level
`mbt_top`. This tree carries the corrections made to it since: the sideband
search ranks lines by power, a PPS input held high across a reset no longer
makes an edge, a COMMIT in IDLE loads the NCO within the limits it commits,
the AGC gain stays inside the range the gain application can take, the C/N0
result keeps the bandwidth constant of its own interval, and a loop write held
exactly at a tracking limit loses its rate, so the NCO never passes the limit.
The reset and PPS ports of every unit are timed in layout. The C/N0
estimator forms its square over three clocks, so its result comes 34 clocks
after the interval's last tick, and the record builder's drop count and the
COMMIT check's R x D product start from registers. Whole-design synthesis, layout of every
unit at both corners, the equivalence checks and the gate-level run were made
on commit d0542fd, whose RTL is that of this tree, and all met or passed. The
repository also holds a second block on the same chip and clock, the BPSK/QPSK
telemetry demodulator `mbt_tlm_top`, described in its own section below. The
demodulator is not part of the receiver's release.

```
                 4 x 14 bit @ 600 MSPS
                        |
              +---------v----------+      frequency, rate      +-------------+
              | NCO, sine, mixers  |<--------------------------|  NCO steer  |<-- owner
              | 8 CIC integrators  |                           +-------------+     |
              | shared comb engine |                              ^  ^  ^  ^      |
              +---------+----------+                   host ------+  |  |  |      |
                        | lane stream                               |  |  |      |
              +---------v----------+                                |  |  |      |
              | comp FIR, halfband |                                |  |  |      |
              | engines, 63-tap FIR|                                |  |  |      |
              +---------+----------+                                |  |  |      |
                        | loop-rate set (4 complex channels)        |  |  |      |
              +---------v----------+   coherent sums                |  |  |      |
              |        AGC         |<--------------+                |  |  |      |
              +---------+----------+               |                |  |  |      |
                        | normalized set           |                |  |  |      |
        +---------------+--------+---------+-------+--------+       |  |  |      |
        v               v        v         v                v       |  |  |      |
  +-----------+  +-----------+ +-----+ +----------+  +-------------+|  |  |      |
  | FFT search|  | FLL / PLL | | C/N0| | holdover |  | measurement ||  |  |      |
  +-----+-----+  +-----+-----+ +--+--+ +----+-----+  +------+------+|  |  |      |
        |              |          |         |               |       |  |  |      |
        +--------------+----------+---------+---> sequencer +-------+--+--+------+
                                                      |             |
  APB4 <--> register file (shadow, COMMIT, W1C)       v             v
  PPS  ---> timestamps ------------------------> records, FIFO ---> AXI4-Stream
```

## Features

The list names what is built and tested here. The known issues at the end
name what misses its target or is not built.

- 48-bit phase accumulator with a 64-bit frequency register (48.16) and a
  32-bit rate word, load and add writes skewed across the chunks so that a
  retune lands on one sample with no phase step, and tracking limits enforced
  by a pipelined late clamp that releases on the next in-range write.
- Quarter-wave sine of 512 entries at interval midpoints with first-order
  correction, rounded once: the table entries and the correction carry guard
  bits and only the sum is rounded to the 22-bit output. The customer asked
  for an 18-bit sine. The error budget in `doc/frontend.rst` shows that 18
  to 21 bits cannot hold every spur 110 dBc down, so the sine is 22 bits and
  the mixers round it inside their two-stage multiplies.
- Four mixers, eight five-stage CIC integrator lanes pruned for R = 1,000, one
  shared comb engine, R from 16 to 1,000 with host pre-shift and gain
  correction.
- Folded compensating FIR by 2, halfband 1, one engine for halfbands 2 to 6
  whose history sits in two RAM banks with circular addressing per stage and
  channel, and a 63-tap programmable FIR decimating by 1 to 8, with
  convergent rounding and a saturation flag at every requantization. Every
  engine shares one carry-save multiply-accumulate. Loop rates from 5 kSPS to
  1 MSPS.
- Log-domain AGC on the channel-0 coherent-sum power, one gain for all eight
  lanes of a set, changed only between sets.
- Coherent sums, a pipelined CORDIC for the phase and frequency
  discriminators, a one-zero double-integrator FLL, a second- or third-order
  PLL with host-written bilinear-transform coefficients, and a lock detector
  on the running average of normalized I. The third-order prototype has every
  pole pair damped at 0.707. The PLL starts from the rate the FLL leaves, and
  every handover length works with both loop orders.
- 1,024-point radix-2² FFT with block floating point in one RAM, power
  averaged over 1 to 256 spectra, peak window of 2M+1 bins, in-band noise
  density, candidate and verification thresholds in the log2 domain, a line
  test that makes a window stand above guard bins on both sides, so that the
  edge of a wide noise hump is not taken for a line, a peak that counts only
  above the noise density, so that a silent input never gives a candidate,
  fractional-bin interpolation on bins with the noise density taken off, a
  frame-relative centre-out sweep with add-mode NCO writes, a four-entry
  exclusion list and a search around a verified line for a stronger one.
- C/N0 estimator, holdover with an alpha-beta tracker of frequency and rate,
  loss and recovery counted only over intervals that a loop or the holdover
  unit owned, a held rate taken from the loop after the lock dwell, held
  frequency stopped at the tracking limits, and a narrow search after a
  timeout.
- Sequencer with IDLE, SEARCH, VERIFY, FLL, PLL, HOLDOVER and REACQUIRE, one
  NCO owner per state, a counter on every wait, and a recovery budget.
- Integrate-and-dump measurement at 1 Hz to 1 kHz, channel-0 power in dB and
  relative amplitude and phase of channels 1 to 3.
- PPS timestamps with an acceptance window and a flywheel, records of
  measurements, events and status on a 64-bit AXI4-Stream through a FIFO that
  admits or drops whole records and counts the drops. A two-beat prefetch
  buffer lets the stream carry one beat per clock.
- APB4 register file with shadowed configuration and a checked COMMIT, which
  also refuses a CIC pre-shift that would wrap the comb and a lock or FLL
  dwell too short for the loop in use, and the C header
  `include/mbt_regs.h`.

The specification is in `doc/` (start at `doc/index.rst`). Ports and registers
are in `doc/interface.rst`.

## Measured results

Whole-design synthesis, layout, the equivalence checks and the gate-level
run were made on commit d0542fd, and the unit-bench and `make test-long`
figures on commit 1280f25. The RTL of both is that of this tree. Coverage,
planted faults and proofs come from the `.ci/run` named in the known issues.

| Target | Measured | Make target |
|---|---|---|
| NCO spurs at least 110 dBc below a full-scale tone | worst -123.4 dBc over the phase-word searches at fs/3, fs/5, fs/8 and fs/12 (sine and cosine), typical word -132.4 dBc, worst word through the CIC -115.8 dBc | `make test-frontend` |
| Channel-0 power within 0.02 dB of the model over 60 dB | worst 0.0016 dB from -5 to -65 dBFS | `make test-meas` |
| Channel 35 dB below channel 0 within 0.05 dB and 0.3° | worst 0.0078 dB and 0.028° | `make test-meas` |
| RMS phase error within 10% of the square root of Bn/(C/N0), 35 to 60 dB-Hz, 10 Hz, 200,000 loop samples | RMS ratio at 5 kSPS, second order 0.982, 1.045, 1.051, 1.018; third order 1.000, 0.992, 1.032, 0.974 (35, 40, 50, 60 dB-Hz). At 1 MSPS 200,000 samples cannot decide it (see known issues) | `make test-track` |
| Same, over longer runs | 5 kSPS, 4,000,000 samples: 1.022, 1.012, 1.016, 1.017; 1 MSPS, 40,000,000 samples: 1.047, 1.075, 0.962, 0.952; 1 MSPS, 200,000,000 samples: 1.036, 1.017, 0.995, 0.992 (35, 40, 50, 60 dB-Hz) | `make test-long` |
| Doppler rate 5 kHz/s with the third-order loop, and a rate step during handover | no cycle slip, written rate off by 0.026% and 0.084% | `make test-track` |
| 40 dB-Hz carrier within half a bin in 95 of 100 seeds | 125 kSPS, one spectrum per step, line test on: 100 of 100; 1 MSPS, 8 spectra per step, line test on: 100 of 100 | `make test-acq`, `make test-long` |
| Record stream rate | 1.000 beat per clock with TREADY high | `make test-output` |
| Channel-0 C/N0 estimate, 30 to 65 dB-Hz | worst error 0.32 dB (`cn0_levels`) | `make test-holdover_ind` |
| Held frequency after a 5 s fade on a 5 kHz/s ramp | -0.065 Hz against a derived bound of 0.46 Hz | `make test-holdover_ind` |
| 90% of lines and branches in every unit | every unit of both blocks 96.3% of lines and 96.7% of branches or more; both blocks together 99.3% of lines and 98.4% of branches | `make coverage` |
| Cover points of the verification plan | 57 of 57 hit | `make coverage` |
| Planted faults killed or proved equivalent | 31 faults of eight units: 28 killed, M40 and M45 proved equivalent in the same run, M30 waived with its reason | `make mutants` |
| Proofs | all seven proofs pass (the adders and carry-save trees at every size the receiver uses, the record FIFO, the stream transmitter, the joined FIFO and stream to depth 18, the sequencer bound, the demodulator's symbol FIFO and its Farrow interpolator against the version before its operand retiming), and every harness's concurrent assertions pass in the simulator | `make formal` |
| 600 MHz at the slow corner, whole design | met (commit d0542fd): worst setup slack +59.4 ps, no negative slack, 281,630 cells, 52,291 um2, no latch, no register endpoint under 40 ps | `make synth` |
| 600 MHz after layout, unit by unit, slow and fast corners, with separate minimum and maximum delays on every port | every unit meets setup, hold, recovery and removal at both corners, every net routed, no DRC violation; smallest margins 56.1 ps setup (u_frontend, WC), 3.4 ps hold (u_meas, BC) and 25.5 ps removal (u_sequencer, BC), on commit d0542fd | `make pnr` |
| Routed netlist equal to its RTL | every unit proved, on commit d0542fd | `make equiv` |
| Netlist from unknown register values leaves reset with every control output known | passes, on commit d0542fd | `make gl` |
| Main path on the synthesized netlist | `main_lock_centre` passes: search, verification, FLL and PLL lock, 6,951,542 stream cycles with every check of the top bench and the model (36 checks, no error; NCO in lock within 14.3 Hz of the carrier, mean -2.2 Hz against a tolerance of 23.3 Hz), on commit d0542fd, about 69 minutes of wall time beside a CI run | `make gl` |

The layout figures per unit (cells, area, utilization, slack at each corner,
DRC count) are in `tools/README.rst`. The whole design is about 280,000 cells,
past the router's practical size, so each block that `mbt_top` instantiates is
laid out whole and alone with the same configuration and constraints. None is
laid out at a reduced size. Every port of a unit has the SDC's port budget
(330 ps maximum and 30 ps minimum delay), `rst_ni` and `pps_i` included,
because inside the chip these carry the outputs of the reset and PPS
synchronizers. The layout times setup, hold, recovery and removal at the WC
and BC corners. The only false paths are those from the chip's own `rst_ni`
and `pps_i` pins into the two synchronizers, which only the top levels hold.
The measurement unit's repair aims 30 ps past the clock (`syn/pnr/meas.mk`),
after a first attempt that missed setup by 4.4 ps at WC.

## MAC count

The worst CIC output rate is 300 MS/s over the eight lanes (R = 16). Each
engine's MAC count is its multiplies per output times its worst lane output
rate, divided by 600 MHz and rounded up.

| Engine | Multiplies per output | Worst lane outputs | Derived | Built |
|---|---|---|---|---|
| CIC comb and gain | 1 | 300 MS/s | 0.5, so 1 | 1 |
| Compensating FIR (folded) | 10 | 150 MS/s | 2.5, so 3 | 4, because lanes can arrive in a burst |
| Halfband 1 | 6 | 75 MS/s | 0.75, so 1 | 1 |
| Halfbands 2 to 6 | 6 | 72.7 MS/s | 0.73, so 1 | 1 |
| Programmable FIR | 63 | 8 MS/s | 0.84, so 1 | 2, because I and Q share a RAM word |

The FFT takes 10,287 clocks a transform, under 2% of the 1,024 samples it
needs at 1 MSPS, so one butterfly and one complex multiplier are enough.

## Telemetry demodulator

`mbt_tlm_top` demodulates one suppressed-carrier BPSK or Gray-coded QPSK
telemetry signal, 1 ksym/s to 1 Msym/s, from the IF channel that the host
selects. It runs on the receiver's 600 MHz clock and takes the same four ADC
words, with its own APB4 registers, its own AXI4-Stream and its own PPS
input. The carrier is recovered by a Costas loop assisted by a band-edge FLL,
both steering the block's own 48-bit NCO, and the symbol timing by a Gardner
detector steering a cubic Farrow interpolator. Soft decisions leave in
timestamped packets. The design is in `doc/telemetry.rst` and the unit pages
it links, and its ports and registers are in the last section of
`doc/interface.rst`, with the C header `include/mbt_tlm_regs.h`.

```
 ADC words --> channel select --> mixer <-- NCO <-- steering <-- host / sweep / loops
                                    |
                       2 CIC lanes, comb, compensating FIR, 0 to 6 halfbands
                                    |  fs_mf = 600 MHz / (2 R 2^H), 4 to 8 samples a symbol
                          AGC gain (one for I and Q)
                         /          |
         band-edge filters    matched filter --> AGC detector
                |                   |
               FLL           Farrow, Gardner, timing loop
                |                   | on-time interpolants
                +----> carrier <----+--> CORDIC, Costas loop, lock, Es/N0
                       loops        |
                                    v
                 soft decisions, symbol packets, status and event packets
                 two FIFOs --> AXI4-Stream            PPS --> timestamps
 APB4 <--> registers, COMMIT checks, sequencer (IDLE, PULL_IN, SWEEP, LOCK, TRACK, HOLD)
```

### Features

- Channel select, the receiver's NCO (frequency, rate and phase words,
  tracking limits) and 22-bit sine, one complex mixer, two five-stage CIC
  lanes with R from 16 to 1,000, and the receiver's comb, compensating FIR and
  halfband engine set to two lanes by parameters whose defaults leave the
  receiver as it was (its synthesis gives the same cells, area and slack).
- Log-domain AGC with one gain for I and Q, levelling the matched-filter
  output power, and a 65-tap symmetric matched filter with host-written taps
  on one time-shared MAC.
- Two band-edge filters with complex host-written taps on their own MAC,
  every fourth sample, whose averaged power difference drives a one-zero
  double-integrator FLL. Its error stays watched in LOCK and TRACK, so a
  false lock at Rs/M ends in PULL_IN.
- Modulo-1 timing NCO with mu from a host-written reciprocal, cubic Lagrange
  Farrow interpolator, Gardner detector, and a PI loop whose integrator stops
  near 250 ppm with a flag at 200 ppm while the proportional path is limited
  only near 2,000 ppm.
- CORDIC on each on-time interpolant, Costas error modulo 2 pi / M (QPSK
  settles at odd multiples of 45 degrees), a second- or third-order loop with
  host-written bilinear coefficients, handover from the FLL, and NCO writes of
  frequency and rate, on one update engine built from the receiver's loop
  filters.
- Lock detector on the running mean of cos(M phi) with thresholds and
  dwells, M2M4 Es/N0 per block in dB, and the symbol-rate offset report.
- 8-bit soft decisions in symbol packets whose modulation and length are
  latched at open, which close early on leaving TRACK, on ENABLE cleared and
  before a restart COMMIT, with the header written last holding the true
  count and the unused reservation returned. Status and event packets have a
  FIFO of their own, the transmitter switches queues only between packets,
  drops are whole and counted, and every packet carries a PPS timestamp.
- APB4 register file with shadowed configuration and a COMMIT that checks 17
  rules, among them a nominal timing step inside 0.25 to 0.5, R 2^H of at
  least 38 and upper bounds on every loop coefficient, and a sequencer with a
  counter on every wait and one NCO owner per state, including a centre-out
  sweep of add-mode writes.

### Measured results

Figures of the demodulator's own targets. The simulation figures were
measured on commit 1280f25 and synthesis on commit d0542fd, and the RTL of
both is that of this tree. Each long run of `make test-long` runs one seed,
the one that `dv/tlm_demod_long/tests.list` gives, and the known issues
list the long run that was not run.

| Target | Measured | Make target |
|---|---|---|
| Implementation loss at most 0.5 dB at BER 1e-3, roll-off 0.35, 100 ppm symbol-rate offset, carrier Rs/32 off at the start | BPSK 0.12 dB (95% interval -0.02 to 0.26 dB) over 128,576 bits; QPSK 0.33 dB (0.19 to 0.47 dB) over 108,864 bits; both at Eb/N0 = 6.79 dB with no cycle or symbol slip. The shorter QPSK run of CI gives 0.14 dB (-0.06 to 0.34 dB) over 63,616 bits; the 10,000-symbol run cannot decide the target (see known issues) | `make test-long` (`ber_bpsk_1e3_150k`, `ber_qpsk_1e3_75k`), `make test-tlm_demod` (`ber_qpsk_1e3_40k`) |
| Same at BER 1e-5 | BPSK 0.28 dB (95% interval 0.02 to 0.53 dB), 16 errors in 872,704 bits; QPSK -0.04 dB (-0.40 to 0.28 dB), 8 errors in 869,568 bits; both at Eb/N0 = 9.59 dB with no cycle or symbol slip. So few errors leave the BPSK interval past 0.5 dB (see known issues) | `make test-long` (`ber_bpsk_1e5_1m`, `ber_qpsk_1e5_500k`) |
| From up to Rs/16 off and a random symbol phase at Eb/N0 = 4 dB, lock within 5,000 symbols in 95 of 100 seeds | miss: 39 of 100 seeds lock in time (`acq_100_runs`) and 9 of 20 (`acq_20_runs`); the model gives 45 of 100 and 11 of 20 on the same runs. A carrier exactly between two sweep steps is pulled in by the FLL alone and reaches TRACK after 19,490 of the test's 20,000 symbols, on the fourth LOCK visit (`acq_between_steps`) | `make test-long` |
| No lock at a wrong frequency with the carrier Rs/M or Rs/2M off | BPSK Rs/2 and Rs/4, QPSK Rs/4 and Rs/8, from the prediction and forced into LOCK there: every run ends within 0.0014 Rs of the true carrier, six in TRACK and one in LOCK, and no TRACK interval is more than 0.0019 Rs off. Each forced run leaves the wrong frequency on the band-edge alarm 517 to 641 symbols after it is forced. The CI run at Rs/2 ends in TRACK 0.0001 Rs off | `make test-long` (`false_*`), `make test-tlm_demod` (`false_bpsk_rs2_forced`) |
| 200 ppm and a 5 kHz/s ramp at Eb/N0 = 4 dB with no cycle or symbol slip | 1 Msym/s: no slip over 10^6 symbols, TRACK from symbol 3,291 to the end, BER 1.34e-2 against 1.25e-2 in theory; the CI run has no slip and a BER of 1.27e-2 against 1.25e-2 in theory. 1 ksym/s: no slip over 10,000 symbols, BER 1.25e-2 against 1.25e-2. Each test forces LOCK on the predicted carrier, and the 10^6-symbol run at 1 ksym/s was not run | `make test-long` (`track_1m_1e6`, `track_1k_10k`), `make test-tlm_demod` (`track_1m`) |
| Pull-in from half a symbol of timing error | within 0.05 symbol 1,344 symbols after the step, on the check's 64-symbol grid | `make test-long` (`timing_pullin`) |
| Es/N0 estimate within 0.5 dB from 3 to 15 dB | demodulator bench, mean error -0.39, -0.21, -0.25, +0.04 and -0.28 dB at 3, 6, 9, 12 and 15 dB over three blocks of 4,096 symbols each after the loops settle, worst single block 0.71 dB at 3 dB; carrier bench per block within 0.28 dB at 3, 8 and 15 dB | `make test-long` (`esn0_3` to `esn0_15`), `make test-tlm_carrier` |
| Noise alone: no TRACK | none over 10^6 symbols, with the carrier lock never set, and none over the 3,968 symbols of the CI run | `make test-long` (`noise_only_1e6`), `make test-tlm_demod` (`noise_only`) |
| Every symbol of TRACK delivered once and in order in whole packets while TREADY allows, drops counted | BPSK and QPSK at 1 Msym/s and at 7.9 samples a symbol from IF: every packet matches the model, zero decision errors; under backpressure 31 status and event packets dropped whole and counted; 18 symbol packets dropped with exact counts in `symbol_drops` | `make test-tlm_top`, `make test-long` (`symbol_drops`) |
| 600 MHz at the slow corner | met (commit d0542fd): worst setup slack +39.1 ps, no negative slack, 227,626 cells, 41,433 um2, no latch, one endpoint under 40 ps (the record builder's drop counter) | `make synth-tlm` |
| Planted faults | 30 faults of five units: 24 killed, M50, M52, M59, M61 and M72 proved equivalent, M69 waived with its reason (`.ci/run` on commit 4e4852b) | `make mutants` |
| Symbol FIFO: nothing lost or repeated through the reservation and the late header, bounded open packet | both proved unbounded at depth 8 and N of at most 9 (`.ci/run` on commit 4e4852b) | `make formal` |

### MAC count

At R = 16 the CIC gives 37.5 MS/s per lane, the worst rate of every front-end
engine, since R 2^H of at least 38 bounds only the matched filter. The
matched filter's worst rate is 600 MHz / 76 = 7.9 MS/s.

| Engine | Multiplies per output | Worst outputs | Derived | Built |
|---|---|---|---|---|
| Mixer | 2 per sample | 600 MS/s | 2.0, so 2 | 2 |
| CIC gain | 1 | 75 MS/s (2 lanes) | 0.125, so 1 | 1 |
| Compensating FIR (folded) | 10 | 37.5 MS/s (2 lanes) | 0.63, so 1 | 1 |
| Halfband 1 | 6 | 18.75 MS/s | 0.19, so 1 | 1 |
| Halfbands 2 to 6 | 6 | 18.2 MS/s | 0.18, so 1 | 1 |
| Matched filter (33 symmetric pairs a lane) | 66 | 7.9 MS/s | 0.87, so 1 | 1 |
| Band-edge filters (4 real sums of 33 taps) | 132 | 7.9 MS/s / 4 | 0.43, so 1 | 1 |
| AGC gain | 1 a lane | 7.9 MS/s | 0.03, so 1 | 1, for I and then Q |
| Farrow interpolator (Horner) | 3 a lane | 2 MS/s (two interpolants a symbol) | 0.02, so 1 | 1 a lane, used three times |


## Running it

The test command, which CI runs (`.ci/run`), is

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both top levels, `mbt_top`
(`rtl/mbt.f`) and `mbt_tlm_top` (`rtl/tlm.f`), with the waivers in
`rtl/lint/waivers.vlt` and `rtl/lint/tlm_waivers.vlt`. `make test` builds every bench in `dv/`
once, with line and branch counters, and runs their tests in one pool, except
the top-level tests marked `long` in `dv/top/tests.list`; `make test-<bench>`
runs one bench the same way. Each long test has its checks made in CI by a
unit bench or a shorter top-level test, as `doc/verification.rst` gives.
`make elab` checks both top levels for latches, combinational loops and
undriven or multiply driven nets. `make coverage` reports the line and
branch coverage of the RTL per unit and for the whole design, and the cover
points of the verification plan, from the run of `make test` on the same
commit (or runs the tests itself).
`make formal` checks that the adder proofs list every adder and carry-save
tree size that the receiver uses, runs the seven proofs of `formal/` and then
every proof harness's concurrent assertions in the simulator. `make mutants`
runs the planted-fault table (`dv/mutants/mutants.tsv`, which holds
deliberate test bugs applied to copies) with the equivalence proofs of the
survivors, and `make mutants-assert` (outside CI) runs the deliberate faults
of `dv/mutants/assertion_faults.tsv`, each of which must fire its named
assertion in the halfband engine.

`make test-long`, `make synth`, `make synth-tlm`, `make pnr`, `make equiv`
and `make gl` run outside CI. `make test-long` runs the statistical benches
`track_long` and `acq_long`, the receiver's top-level tests marked `long`, the
demodulator's long runs (`tlm_demod_long`, hours each) and its long top-level
tests (`tlm_top_long`), and every release runs it. `make synth-tlm`
synthesizes the demodulator alone with the same script and constraints.
`make gl` runs the reset check from unknown register values in the
simulator's four-state mode, then `main_lock_centre` on the synthesized
netlist in its compiled two-state mode. The Python model needs NumPy and SciPy at the versions pinned in
`dv/requirements.txt`. The team's tool commands and versions, and which tool
runs each step, are in `tools/README.rst`.

## Known issues

Each line names a miss, a failing test kept in the suite (`known-fail` in its
`tests.list`, run but not failing CI), a coverage shortfall listed in
`dv/coverage_known.tsv`, or a weakness, with its reason.

Beacon receiver: timing and layout

- The netlist timing of `make synth` uses ideal clocks and fan-out wire estimates before any repair.
- The retimed drop count and COMMIT product are not proved equal to their old forms (a proof of the old against the new builder was left undecided). The output bench's 16 tests gave the same port logs on both builders, the new assertions (`count_step_a`, `count_restart_a`, `rd_product_a`) state the old rules, and the top bench's register and record tests pass.
- Synthesis draws the cells anew after any edit, and unchanged paths moved by up to 100 ps between whole-design runs, so the margin of any one path is not settled by one run.
- The units are laid out alone, so the wiring between them and the top-level clock and reset trees are not laid out; the SDC port budgets stand in for the neighbours.
- Smallest layout margins (`make pnr`, commit d0542fd): setup 56.1 ps (u_frontend, WC), hold 3.4 ps (u_meas, BC) and 4.4 ps (u_agc, BC), removal 25.5 ps (u_sequencer, BC) and 25.7 ps (u_nco_steer, BC). The reset port of a unit stands for the output of the reset synchronizer with the port budget of the SDC, so the release of reset into each unit is timed against that budget, not against a laid-out reset tree of the whole chip.
- Synthesis keeps the 32 sign-extension copies of the holdover sums' frequency register, so the sign bit of the incoming frequency drives their 32 D pins, a fan-out that is left to layout to buffer.
- The gate-level runs use functional cell models without SDF timing and our own models of the RAM macros, and the compiled two-state run hands the testbench's reset to the netlist on the falling clock edge, so a reset assertion reaches the netlist up to half a clock late.
- The main-path test on the netlist runs in the simulator's compiled two-state mode, and `make gl` still takes about an hour: on commit d0542fd the test ran about 69 minutes beside a CI run, after the netlist, the reset check and the build.

Beacon receiver: tests kept as known failures

- `pn_1m_35`, `pn_1m_40`, `pn_1m_50`, `pn_1m_60` (`make test-track`): 0.2 s of signal cannot measure a 10 Hz loop's RMS error to 10% (the variance scatters by about 70%); `make test-long` decides the 1 MSPS rate. `pn_1m_50` passed in the last run.

CI

- `.ci/run` in a fresh clone of commit 4e4852b with an empty HOME passed all six targets (270 tests passed and 8 known failures ran, of which `pn_1m_50` passed; every unit at 96.3% of lines and 96.7% of branches or more, all 57 cover points hit; 61 planted faults killed, proved equivalent or waived as the tables give; seven proofs) in 79 minutes, while long simulations of `make test-long` shared the 8 cores. The commits after 4e4852b change documents and the model of `agc_headroom`, which runs only in `make test-long`. The time on an idle machine has not been measured.
- CI misses its half-hour aim: besides the 79 minutes above, a fresh-clone run of commit 9c6b223 with less other work on the machine took 35 minutes. The 49 top-level tests of CI take most of the core time.
- The line and branch counters make the top bench about 1.5 times slower (`main_lock_centre` and `seq_holdover` run for a fixed number of clocks with and without them). Counting them at the top bench only in the units that no unit bench tests would be the next cut, but the unit benches have not been shown to reach 90% on their own.

Beacon receiver: verification gaps

- `sideband_power` plays the fault as found on one noise seed at the acquisition bench, with the bench's own signal levels (the per-bin SNRs of 80 and 70 dB-Hz at 1 MSPS, and the out-of-band carrier scaled to 0.36 at step 0), not through the ADC and the chain; its six-seed repeat was not run. `sideband_tie` builds a tie of the power keys in the model's rounding.
- The AGC gain limits are tested at the load of `GAIN_INIT` in SEARCH (`agc_gain_floor`, `agc_gain_ceiling`). The limits on a loop update in FLL and PLL and a `GAIN_MAX` below -24.0 are checked by the AGC's assertions only.
- The COMMIT edge tests (`commit_loop_rate`, `commit_output_rate`, `commit_holdover_rate`, `commit_dwell_rate`) write R, D, H, the dump length or the interval last before a COMMIT, but never the PLL coefficients or `LOCK_DWELL`, so a check that read those one write late would not be caught.
- The drop tests of the output bench cannot tell whether a refused record frees its queue place in its refusal clock or in the next, because a full FIFO with a steady stream of triggers gives the same drops either way.
- `reset_pps_held_traffic` resets with no APB transfer in flight, and `pps_i` rises 20 to 200 clocks before that reset.
- The C/N0 estimator copies the bandwidth constant of an interval at its end and again when its result sequence starts; that the next interval end cannot come in between rests on the spacing that `one_result_a` asserts, argued from the code.
- Planted fault M30 (the reset value of the acquisition cancel) survives every test and is waived on an argument from the code (`dv/mutants/waivers.tsv`), because an equivalence proof over the sequencer and the acquisition unit together did not close.
- M25 and M26 are caught by the sequencer's own VERIFY-bound assertion in `seq_verify_bound` before the test reaches its own count of the VERIFY visit, so the test's check alone has not been shown to catch them.
- The sequencer and steering assertions (`new_line_not_held_a`, `pll_exit_counts_a`, `clamped_write_stops_a`) run in simulation only, because the proofs leave out the RTL's own assertions.
- `stat40` and `stat40_1m` replay only their first seed bit for bit against the model; the other 99 seeds check the hit count.
- `hump_edge` finds the beacon on its suite seed and on 11 of 12 other seeds tried outside the suite; on seed 2 an eligible hump edge beats the beacon in its verification spectra twice, with the model agreeing, because verification takes the largest eligible window in band.
- The line test's exact threshold edge is checked at the candidate pass only (`line_equal`, `line_above`); the verification pass is covered by the replayed seeds.
- At the top level a retune inside a CIC decimation happens at one phase of the 75-clock period (`main_lock_sweep`, in `make test-long` only); `cic_retune` at the front-end bench is the bit-exact check.
- The zero-threshold, zero-dwell FLL setting, for which COMMIT now applies both dwell checks, is not played by a test.
- `seq_reacq_budget` runs with a legal lock dwell but does not check the held rate; `seq_holdover`, `seq_reacquire` and `seq_pll_holdover` keep the 500 Hz main-path loop, and the other holdover tests use a 1,050 Hz loop.
- `acq_silent` allows 10% on each window and on the sweep deadline, a margin of the test and not of the specification.
- `pll3_entry_ramp_hmax` passes narrowly (0.0104 turn against 0.0111), and with `handover_updates` at 65,535 the handover lasts 65,535 updates, so those tests count slips from 1 s after PLL entry.
- The lock level's wait for the handover end is checked by the sequencer proof and the holdover bench's stand-in sequencer, not by a bench with the real sequencer and loop together.
- `seed_owned_interval` seeds while a loop owns the NCO, which the unit's ports allow but the real sequencer never does.
- `dv/holdover` was written together with the unit, so only `dv/holdover_ind` is an independent check of holdover.
- The decimation bench's arbitration cover points and its check of the write order read the halfband engine's internal signals by name, and the three assertion faults of `dv/mutants/assertion_faults.tsv` run with `make mutants-assert`, outside CI.
- The adder proofs prove each carry-save tree assuming two step facts that the step task of its width proves, because the trees of 48 bits did not close directly.
- The joined FIFO-and-stream proof is bounded to depth 18; the unbounded argument rests on the two separate proofs.
- The sequencer proof covers settings up to 2; in the simulator the harness reaches watched cycles of at most 13 loop samples and none of its cover points at setting 3.
- The M40 equivalence proof leaves out the unit's own `read_is_granted_a`, which the FIFO's behaviour makes unreachable (argued from the code).

Beacon receiver: design

- The line test cannot see a line whose neighbour M + GAP + 1 to M + GAP + G bins away is within a factor `LINE_RATIO` in power, excluded and held lines included, and at 1 MSPS with the recommended settings a hump-edge window still passes it with a probability of up to 0.22; the acquisition page states both.
- A seed tick late in its interval leaves chain samples mixed under the acquisition's NCO in the next interval, which still counts; no case was found where this changes a loss or recovery count.
- The lock-dwell check assumes loops of the design procedure (damping 0.7071); for another loop the host must size the dwell, and a narrow loop at short updates (2.5 Hz third order at 64 us) is refused for every 16-bit dwell.
- `BIN_FREQ` is not checked against R, H and D, and the order of the lock thresholds, of `GAIN_INIT` and `GAIN_MAX`, and `BW_DB` are not checked; the units use them as written, and a wrong `BIN_FREQ` moves every sweep step and reported frequency. The AGC still limits its gain to -24.0 and min(`GAIN_MAX`, 23.996) whatever the two gain fields hold.
- The model's loop design (`dv/model/mbt_model/loop_design.py`) drops a real integrator of very narrow third-order loops ((wn T)^3 below about 1e-9) through a fixed root tolerance; no test uses such a loop.
- Clearing ENABLE drops the measurement interval in progress, but records of later complete intervals still come in IDLE, because records do not depend on ENABLE.
- The mixer saturation flag can never be raised, because the sine never reaches full scale, and the CIC comb flag cannot be raised with a legal pre-shift; both flags are kept, and top-level assertions check that neither rises.
- A host write of SECONDS can make time go backwards; this is the one exception to monotonic timestamps.
- `mbt_acq.sv` (685 lines of logic), `mbt_holdover_tracker.sv` (631) and `mbt_cn0_est.sv` (622) are over the split point, and `mbt_agc.sv` (564) is near it.
- The sideband power key is a Q8.8 log2 with an 8-bit mantissa, so two lines whose window powers differ by less than about 0.4% (0.02 dB) can rank as a tie, and the earlier line is then kept.
- A rise of `pps_i` after the synchronizer has sampled it low in reset, but before the release reaches the edge detectors, counts as an edge after the release. The interface page allows it (an edge counts after a low sample, in reset or after it), but no test places a rise there.
- The simulation-only checks of the PPS rule (both top levels and the timestamp unit) and of a COMMIT load against its own limits (both register files) are written out in each place, about 15 lines each, rather than shared in one checker.
- The PPS synchronizer's two flops have no reset, so that they sample `pps_i` through a reset; they start unknown and are filled within the two clocks of the reset synchronizer's release, which the gate-level reset check covers with `pps_i` low from the start only.
- The compensating FIR and halfband 1 repeat their output requantization and lane tagging (about 30 lines), and they keep their histories in registers (under the macro size, and both need more than one access per clock); they are 60% of the chain's area.

Telemetry demodulator: timing

- `make synth-tlm` meets 600 MHz with +39.1 ps; the record builder's drop counter (39.1 ps), the sequencer's band-edge tick counter (54.9 ps) and the shared halfband RAM read (59.0 ps) are the thinnest paths, and one run does not settle their margins.
- The Farrow unit loads its multiplier operand a clock early from registers. `make formal` proves the unit equal at its ports to a form that selects the operand in the same clock (`formal/farrow_retime.sby`), but only under the unit's own input rules: no start while a pass runs or in the clock after a load, and none before the first coefficients. Without either of the first two the versions differ, so those assertions must hold in the timing unit.
- `formal/mbt_tlm_farrow_prev.sv` repeats most of the Farrow unit, because it is the proof's reference, the unit with the operand selected in the same clock (written by `formal/farrow_prev.py`).
- The demodulator has not been laid out, proved equal to its netlist or run at gate level.
- Three places exceed the 24-bit adder rule and pass synthesis: the timing unit's 44-bit negation in front of its slip adder, the band-edge detector's 48-bit error shift and the AGC's 48-bit input to the shared log2.

Telemetry demodulator: tests kept as known failures

- `ber_qpsk_1e3` (`make test-tlm_demod`): 21 errors in 11,648 bits on 1280f25, 0.52 dB with a 95% interval of 0.09 to 0.93 dB, so 10,000 symbols cannot decide 0.5 dB; `ber_qpsk_1e3_40k` decides the target in CI.
- `restart_commit` (`make test-tlm_top`): after a restart COMMIT the sequencer declares the timing loop settled by a symbol count alone (`TIMING_SETTLE`), and TRACK starts while the timing is still near half a symbol, with decision errors. With a settle count of 2,500 symbols the timing is right (`restart_commit_settled` in `make test-long`, no decision error on 1280f25).
- `sweep_between` (`make test-tlm_top`): the COMMIT bound on the FLL coefficients refuses the carrier page's own FLL designs by a factor of about 46, so the largest legal FLL is too slow to pull in a carrier half a sweep step away. The band-edge slope K_be that the bound rests on is stated about 4 times too large in the symbol-sync and carrier pages (a factor of samples per symbol is missing; the model measures about 4,970 against 19,000), and the exponent of that slope also differs between the control and the carrier pages.
- `pullin_4sps_wide` (`make test-tlm_sync`): at a timing-loop bandwidth Bn Ts of 0.01 the integrator wanders on a clean signal (about 70 ppm rms, measured before the release), so its 500-symbol mean reads 119.3 ppm for an offset of 100 ppm on 1280f25, outside the 15% check.
- `acq_100_runs` and `acq_20_runs` (`make test-long`, `tlm_demod_long`): from offsets uniform over plus or minus Rs/16 at Eb/N0 = 4 dB, 39 of 100 and 9 of 20 seeds reach TRACK within 5,000 symbols on 1280f25, against the 95 of 100 that the target asks. The model gives 45 of 100 and 11 of 20 on the same runs, so the plan's acquisition scheme itself falls short here (see the design list for the two causes).
- `acq_1_run` (`make test-long`, `tlm_demod_long`): seed 3 enters LOCK at symbol 1,000 with 0.003 Rs left, the NCO then ramps to 0.078 Rs off at the FLL's rate, and the LOCK visit times out; it is one of the misses of the runs above.

Telemetry demodulator: verification gaps

- `restart_lock` only asks that no TRACK comes before the lock on the new carrier. With its convergence dwell of 16 updates the FLL hands over about 0.11 Rs from a carrier Rs/8 away and the block does not lock again on 1280f25 (the model agrees); `restart_relock` plays the same restart with a dwell of 256 and asks for the relock, TRACK and error-free frames within 5,000 symbols, a budget taken from the acquisition target, on one seed.
- After a clear in mid-stream the first AGC gain of the RTL (54 to 29 or 30) differs from the model's (54 to 65 or 66), and the RTL relocks more slowly than the model in `restart_relock` (3,847 against 3,294 symbols on 1280f25); the cause was not traced.
- The demodulator bench writes its settings directly, so sets that COMMIT would refuse are not caught there: in `restart_lock` the model's register rule gives a convergence level of 28 above the band-edge alarm level of 25.
- The adder proofs cover the sizes the receiver uses; four adder and eleven carry-save tree sizes that only the demodulator uses are checked by the immediate assertions of its unit benches, not proved.
- The 25 Hz bound of `fll_bias_bpsk` is the test's own, and the band-edge clear and rounding tests run on one seed each.
- The model's QPSK test frames carry the sync marker reversed on Q, which biases the band-edge error by about -5 LSB in those runs.
- `lock_load_handover` requires TRACK between 2 clocks and 3 symbols after the LOCK entry; the 2-clock bound is the test's own, so a stale confirmation that reached the sequencer a few clocks late would pass it.
- The sequencer cases of `tlm_ctrl` that enter LOCK on a lock not yet confirmed have not been shown to fail on a sequencer that takes an unconfirmed lock into TRACK.
- The check that a demodulator COMMIT load meets the limits of its own COMMIT reads the shadow set of the register file by hierarchical name, in simulation only.
- `ber_bpsk_1e5_1m` (`make test-long`) counts 16 errors, so its 95% interval (0.02 to 0.53 dB) reaches past the 0.5 dB target; the check passes on the estimate of 0.28 dB, and a run that decides the target at 95% needs several times as many bits.
- `track_1k_1e6` (10^6 symbols of 200 ppm and 5 kHz/s at 1 ksym/s, `make test-long`) was not run: at 8,000 clocks a symbol it takes about a day. Every other long run of `tlm_demod_long` ran on 1280f25, one seed each.
- `acq_between_steps` passes with TRACK after 19,490 of its 20,000 symbols, after three 4,000-symbol LOCK visits at 4 dB have timed out, so the pass rests on one seed with 510 symbols to spare.
- The demodulator bench appears to apply each host NCO setting 8 samples late, so at 1 ksym/s on the 5 kHz/s ramp the forced LOCK of `track_1k_10k` starts about 5e-3 Rs off the carrier and the Costas loop pulls in for about 2,000 symbols before TRACK; this was read from the bench's outputs and not traced.
- The top bench checks soft values against a tap on the demodulator wrapper's output, not against an independent demodulator model; the signal path is checked through the decisions and the symbol latency only. Because of the FLL bound above, the FLL and the band-edge alarm are hardly exercised at the top level, carrier offsets there stay at 500 Hz or less, and the third-order Costas loop is not run there.
- The demodulator's own cover points are named `*_c`, not `cp_*`, so `make coverage` does not count them; `restart_waited_c` and `both_pending_c` are never hit.
- The unit benches of the front end, symbol sync, carrier, output and control were written together with their units; `tlm_demod` and `tlm_top` are the independent checks.
- The symbol FIFO proofs run at depth 8 and N of at most 9; the life proof assumes the FIFO grants a write within two clocks, which holds for the FIFO alone.
- The slip detector works on windows of 1,024 symbols with a half-symbol threshold, so a slip split over two windows can be missed; no test covers it.
- Planted fault M69 (the telemetry arbiter's first offer after reset) survives and is waived (`dv/mutants/waivers.tsv`), because the output page leaves that offer open and both orders keep its rules.
- M72 removes the three W1C flag checks of `mbt_tlm_regs`, and its proof reads the unit for synthesis, where the checks are empty, so it shows only that the design is unchanged.
- `draw.py` also draws lines that only feed checks (continuation lines of a multi-line assertion, `ifndef SYNTHESIS` checkers, assertion-only vectors and generate loops), so M56, M66 and M72 test the checks rather than the design.
- The demodulator's equivalence proofs read the submodules that a fault does not touch as black boxes, so they rest on those submodules being the same files on both sides.
- The carrier unit's planted faults run on `tlm_carrier`, which does not hold `mbt_tlm_demod.sv`; none of the wrapper's lines was drawn, and a later draw there could not be caught before a bench holds it.
- `loads` leaves out nominal values exactly on a tracking limit. The control pages say that such a load counts as clamped (zero rate and `CLAMP_HIT`), and only the receiver's `seq_ramp_limit` meets that case, through a loop write held at `FMAX`.
- `gardner_exact` sends interpolants 8 clocks apart, closer than the timing unit does, and the detector inside the timing unit is checked only through the closed-loop tests.
- The five equivalence proofs of the demodulator's planted faults, each with one control, add 12.9 CPU-minutes (7.0 minutes with three jobs) to `make mutants`, and the five demodulator benches are built once more for the faulty copies.

Telemetry demodulator: design

- With one band-edge output per FLL update and the largest FLL gain, the FLL wanders about 1.1 to 1.4 kHz rms on clean QPSK (the model agrees), so it can hand the Costas loop an offset near its lock-in range; only a smaller gain or a longer band-edge block narrows it.
- A band-edge error that leaves in the clock of a clear or load still becomes an FLL request, and a matched-filter output in flight at a clear reaches the timing unit as its first sample.
- HOLD keeps the last loop write, whose proportional term was made on the fade's noise, so in `fade_hold` the NCO holds 1,582 Hz off the carrier on 1280f25. The test passes because the block locks again after the fade and keeps the lock.
- At the handover the Costas loop's rate state starts from the FLL's, and at 4 dB the FLL is still pulling in when the 1,000-symbol timing settle hands over, so it can leave about 2e-5 Rs a symbol, which the Costas loop keeps as a ramp until it locks. In `acq_1_run` the NCO runs from 0.003 Rs to 0.078 Rs off in LOCK. In the model's runs of `acq_100_runs`, 21 of the 33 runs handed over below 1e-5 Rs a symbol reach TRACK, against 6 of the 30 above 2e-5. A trial of the model with the rate state started from the prediction at the handover (not kept in the repository) raised its count for `acq_20_runs` from 11 to 15 of 20; the other misses start the Costas loop 0.012 to 0.030 Rs off, past its pull-in at 4 dB, which only a quieter FLL at the handover narrows.
- The model's convergence level of 27 accepts an averaged band-edge error of about 0.127 Rs, wider than the Rs/16 acquisition range, so at 4 dB the handover is timed by the timing settle alone. On noise alone the FLL is declared converged and the sequencer enters LOCK (`noise_only`, at symbol 2,949 on 1280f25); the lock is never confirmed, so TRACK does not follow.
- With no symbol-rate offset, the timing loop's rate sits at its 250 ppm limit from about symbol 520 to 1,000 of `acq_1_run`, in the RTL and in the model; the cause was not traced.
- The lock dwell floor of 2^(`AVG_SHIFT` + 2) also slows every lock, a relock in HOLD included, by up to that many symbols.
- `LOCK_TIMEOUT` must exceed the lock dwell floor plus the rise of the restarted average, or every LOCK visit times out, and COMMIT does not check it: the reset `LOCK_TIMEOUT` of 1,024 fails for `AVG_SHIFT` 8 or more.
- The model's host settings (`dv/model/mbt_model/tlm_config.py`) give lock dwells of 2^(`AVG_SHIFT` + 1) (512 at the acquisition settings), which the detector raises to its floor (1,024), and do not apply the 1/(2 Bn T) rule.
- The lock detector never confirms on fewer than 2^(`AVG_SHIFT` + 2) metrics, which keeps a Costas loop at Bn T = 0.005 or wider that still slips cycles out of TRACK at `AVG_SHIFT` 4 or more, but a narrower loop's beats can outlast that floor (68 symbols at a threshold of half the mean for Bn T = 0.0025), and COMMIT does not check the carrier page's `LOCK_DWELL` >= 1 / (2 Bn T) rule, so that rule rests on the host. The pull-in figures are from a noiseless phase-domain model of the second-order loop. `lock_confirmed` is not visible to the host.
- The FLL's running averages (`A += (x - A) >>> s`) settle about 2^(s-1) below the mean of the error, which makes the band-edge alarm asymmetric; the demodulator bench sets its thresholds with that bias.
- The timing-loop example of the symbol-sync page gives Kp' = 0.02640 where its formula gives 0.02631.
- The averaged band-edge error in the status is bits 23 to 8 of the error, so an offset of Rs/16 reads about 1 at the band-edge slope that the model measures (about 4,970 LSBs per Rs), too coarse to be useful.
- The carrier loop's integrators are not limited to the NCO's tracking limits; a clamp hit reloads the loop state instead, so one update can wind up.
- The COMMIT rules bound each loop coefficient on its own, which is necessary but not sufficient for stability.
- `make elab` warns that the register file's tap reads (`mbt_tlm_reg_config.sv`, shadow read) can index past the 33 taps; each read is taken only when `tap_in_range` holds, so the warning is left standing rather than widened to 64 entries.
- The matched-filter and band-edge taps are held three times (shadow, pending and active sets), about 5,300 flops.
- The output unit needs its symbols at least 16 clocks apart (asserted); the matched-filter spacing of at least 76 clocks always gives that.
- The register file repeats the receiver's APB transfer control (about 30 lines) rather than sharing a module with it, and the demodulator's top bench and its demodulator and carrier benches repeat the clock, reset and bus-model hookup of the receiver's top and tracking benches (up to about 90 lines) rather than sharing a harness.
