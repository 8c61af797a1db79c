# Mashhad-BTR

Mashhad-BTR is a four-channel digital beacon tracking receiver in hand-written
SystemVerilog, clocked at 600 MHz by the ADC sample clock on ASAP7. It takes
four 14-bit real-IF channels, mixes them to baseband with one 48-bit NCO, finds
the beacon carrier with an FFT search, holds it with an FLL-assisted PLL, and
measures the power of channel 0 and the amplitude and phase of channels 1 to 3
against it. Channel 0 carries the copolar or monopulse-sum signal, and
channels 1 to 3 any signal coherent with it.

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
- Quarter-wave sine of 512 entries with first-order correction, four mixers,
  eight five-stage CIC integrator lanes pruned for R = 1,000, one shared comb
  engine, R from 16 to 1,000 with host pre-shift and gain correction.
- Folded compensating FIR by 2, halfband 1, one engine for halfbands 2 to 6,
  and a 63-tap programmable FIR decimating by 1 to 8, with convergent rounding
  and a saturation flag at every requantization. Loop rates from 5 kSPS to
  1 MSPS.
- Log-domain AGC on the channel-0 coherent-sum power, one gain for all eight
  lanes of a set, changed only between sets.
- Coherent sums, a pipelined CORDIC for the phase and frequency
  discriminators, a one-zero double-integrator FLL, a second- or third-order
  PLL with host-written bilinear-transform coefficients, FLL-to-PLL handover,
  and a lock detector on the running average of normalized I.
- 1,024-point radix-2² FFT with block floating point in one RAM, power
  averaged over 1 to 256 spectra, peak window of 2M+1 bins, in-band noise
  density, candidate and verification thresholds in the log2 domain,
  fractional-bin interpolation, a frame-relative centre-out sweep with add-mode
  NCO writes, a four-entry exclusion list and a search around a verified line
  for a stronger one.
- C/N0 estimator, holdover with an alpha-beta tracker of frequency and rate,
  loss and recovery with hysteresis, and a narrow search after a timeout.
- Sequencer with IDLE, SEARCH, VERIFY, FLL, PLL, HOLDOVER and REACQUIRE, one
  NCO owner per state, a counter on every wait, and a recovery budget.
- Integrate-and-dump measurement at 1 Hz to 1 kHz, channel-0 power in dB and
  relative amplitude and phase of channels 1 to 3.
- PPS timestamps with an acceptance window and a flywheel, records of
  measurements, events and status on a 64-bit AXI4-Stream through a FIFO that
  admits or drops whole records and counts the drops.
- APB4 register file with shadowed configuration and a checked COMMIT, and the
  C header `include/mbt_regs.h`.

The specification is in `doc/` (start at `doc/index.rst`). Ports and registers
are in `doc/interface.rst`.

## Measured results

| Target | Measured | Make target |
|---|---|---|
| NCO spurs at least 110 dBc below a full-scale tone | typical word -131.9 dBc, fs/12 -115.7 dBc, worst word found -107.6 dBc (miss, see known issues) | `make test-frontend` |
| Channel-0 power within 0.02 dB of the model over 60 dB | worst 0.0016 dB from -5 to -65 dBFS | `make test-meas` |
| Channel 35 dB below channel 0 within 0.05 dB and 0.3° | worst 0.0078 dB and 0.028° | `make test-meas` |
| RMS phase error within 10% of Bn/(C/N0), 35 to 60 dB-Hz, 10 Hz | variance ratio 1.02 to 1.04 at 5 kSPS (4,000,000 samples), 0.98 to 1.07 at 1 MSPS (200,000,000 samples) | `make test-long` |
| Same, over 200,000 loop samples | 5 kSPS: 0.963, 1.092, 1.105, 1.036; 1 MSPS: cannot be decided in 0.2 s (see known issues) | `make test-track` |
| Doppler rate 5 kHz/s with the third-order loop, and a rate step during handover | locked with no cycle slip, rate within 1% | `make test-track` |
| 40 dB-Hz carrier within half a bin in 95 of 100 seeds | 100 of 100 at 125 kSPS, one spectrum per step; 93 of 100 at 1 MSPS with 8 spectra per step | `make test-acq`, `make test-long` |
| Channel-0 C/N0 estimate, 30 to 65 dB-Hz | worst error 0.32 dB | `make test-holdover_ind` |
| Held frequency after a 5 s fade on a 5 kHz/s ramp | -0.065 Hz against a derived bound of 0.46 Hz | `make test-holdover_ind` |
| 600 MHz at the slow corner | worst setup slack -63.9 ps, 305,772 cells, 56,709 um2, no latch, every RAM over 4,096 bits a macro (miss, see known issues) | `make synth` |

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

## Running it

The test command, which CI runs (`.ci/run`), is

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on the whole design, with the
waivers in `rtl/lint/waivers.vlt`. `make test` builds each bench in `dv/` and
runs its tests, and `make test-<bench>` runs one. `make elab` checks the whole
design for latches, combinational loops and undriven or multiply driven nets.
`make mutants` runs the planted-fault table (`dv/mutants/mutants.tsv`, which
holds deliberate test bugs applied to copies). `make test-long`, `make
coverage`, `make formal` and `make synth` run outside CI. `make test SIM=team`
runs the benches in the second simulator; only the decimation bench has been
run there so far (24 passed). The Python model needs NumPy and
SciPy (`dv/requirements.txt`). The team's tool commands and versions are in
`tools/`.

## Known issues

Each line names a miss, a failing test kept in the suite (`known-fail` in its
`tests.list`, run but not failing CI), or a weakness, with its reason.

- NCO spurs miss 110 dBc for some frequency and phase-word pairs: -107.6 dBc at fs/8 (`spur_worst`) and -107.0 dBc on the cosine at fs/5 (`spur_worst_cos`), `make test-frontend`. Two designs were tried (18-bit sine, -108.7 dBc at fs/12; 19-bit sine); the rounding error of the corrected sine is still coherent at short periods.
- 600 MHz is missed at synthesis by -63.9 ps (total -1.92 ns), `make synth`. The remaining paths are the decimation MAC first-sample select, the compensating FIR carry sum, the CORDIC iterations, the FLL convergence and PLL accumulator adds, the NCO top frequency chunk, and the new commit-check product and C/N0 squarer; most had two attempts and the best figures are in `tools/README.rst`.
- Layout (`make pnr`), the equivalence check of a routed netlist and the gate-level test have not been run, so the block is not ready for release.
- The phase-error target over 200,000 loop samples cannot be decided at 1 MSPS: 0.2 s against a 10 Hz loop scatters the variance by about 70% (`pn_1m_35`, `pn_1m_40`, `pn_1m_50`, `pn_1m_60`). The long runs of `make test-long` decide it.
- `pn_5k_50` reads 1.105 over 200,000 samples, inside the statistical spread of one run; 4,000,000 samples give 1.033.
- `pn_1m_40_40000000` in `make test-long` reads 1.156, a statistical outlier replayed bit-exact against the model; 200,000,000 samples give 1.034.
- At 1 MSPS with 8 spectra per step only 93 of 100 seeds land within half a bin (`stat40_1m`, `make test-long`), because the 3-bin weighted mean is noisy at 10 dB per bin. At 125 kSPS 100 of 100 do.
- The top-level main-path tests play a 70 dB-Hz carrier, not a 40 dB-Hz one, because FLL convergence at 40 dB-Hz takes about 0.4 s of simulated time.
- `seq_holdover` fails its held-rate limit (-944.5 Hz/s against 500 Hz/s), `make test-top`. With 1 ms C/N0 intervals the first qualifying interval loads an unfiltered rate, as specified; the test setting or the rule needs a decision.
- A second-order PLL entered through an FLL handover can stay out of lock, because the FLL term leaves a rate the second-order loop cannot remove. The specification requires `handover_updates = 0` with the second-order loop; the RTL does not enforce it.
- The holdover loss count runs in every state, so a loss left over from a long low-C/N0 search sends FLL to HOLDOVER one clock after verification.
- Near the holdover frequency limit (about 300 MHz) the rate estimate stays at its own limit, where the tracking loop would clear its rate.
- No test plays a 35 dB-Hz carrier with noise through the AGC at 1 MSPS, so the 45 dB headroom is shown by calculation only.
- REACQUIRE, ENABLE cleared in HOLDOVER or REACQUIRE, the third-order loop and a rate step during handover are not exercised at the top level; the last two are tested at the tracking bench (`ramp_5k_third`, `rate_step_handover`).
- The third-order loop design has a lightly damped pole pair (damping about 0.22), so a rate error left by the handover rings for about 140 ms and can slip a cycle before lock; the specification gives no slip criterion or bandwidth rule for a 5 kHz/s ramp.
- The mixer saturation flag can never be raised, because the sine never exceeds its range; the flag and its assertion are kept.
- The record stream carries at most two beats every three clocks, to keep TREADY out of the RAM enable path.
- A host write of SECONDS can make time go backwards; this is the one exception to monotonic timestamps.
- The control unit's planted faults are not in CI yet: against the top-level tests M28 is caught, but M25 (verify timeout boundary), M26 (VERIFY wait count), M29 (a commit-check reset value) and M30 (a reset value) survive and need directed tests or a proof.
- Three surviving planted faults are waived, one more than the limit of two: M10, M40 and M45 are equivalent by reading the code (`dv/mutants/waivers.tsv`). A tool proof of M10 did not finish, and the first equivalence script was withdrawn because it accepted a reset-value change that is not equivalent.
- The sequencer proof covers settings up to 1, or up to 2 with one loop sample per interval and update; larger settings were undecided after 10 minutes.
- Coverage and the proofs run outside CI for now. `make coverage` over the unit benches gave 96% or more of lines and branches in every unit it reached; the control unit is reached only by the top bench, which was not run under coverage. `make formal` proves the record FIFO and stream (unbounded), the FIFO and stream together (to depth 18) and the sequencer bound (unbounded, small settings).
- The compensating FIR and the halfband stage share about 50 lines of staging logic, and the decimation MAC repeats the front end's carry-save reduction; both should become shared modules.
- CI takes about 30 minutes in a fresh clone, over the ten-minute aim, mostly the top-level build, the long main-path tests and the planted faults.
