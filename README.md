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

Figures from the CI run of commit 645ed74, the commit that was synthesized,
laid out and run at gate level, unless a row says otherwise.

| Target | Measured | Make target |
|---|---|---|
| NCO spurs at least 110 dBc below a full-scale tone | worst -123.4 dBc over the phase-word searches at fs/3, fs/5, fs/8 and fs/12 (sine and cosine), typical word -132.4 dBc, worst word through the CIC -117.4 dBc | `make test-frontend` |
| Channel-0 power within 0.02 dB of the model over 60 dB | worst 0.0016 dB from -5 to -65 dBFS | `make test-meas` |
| Channel 35 dB below channel 0 within 0.05 dB and 0.3° | worst 0.0078 dB and 0.028° | `make test-meas` |
| RMS phase error within 10% of the square root of Bn/(C/N0), 35 to 60 dB-Hz, 10 Hz, 200,000 loop samples | RMS ratio at 5 kSPS, second order 0.982, 1.045, 1.051, 1.018; third order 1.000, 0.992, 1.032, 0.974 (35, 40, 50, 60 dB-Hz). At 1 MSPS 200,000 samples cannot decide it (see known issues) | `make test-track` |
| Same, over longer runs (an earlier commit, not rerun after the timing changes) | 5 kSPS, 4,000,000 samples: 1.022, 1.012, 1.016, 1.017; 1 MSPS, 40,000,000 samples: 1.047 (35 dB-Hz), 1.075 (40 dB-Hz), 50 and 60 dB-Hz not run | `make test-long` |
| Doppler rate 5 kHz/s with the third-order loop, and a rate step during handover | no cycle slip, written rate within 0.03% and 0.08% | `make test-track` |
| 40 dB-Hz carrier within half a bin in 95 of 100 seeds | 125 kSPS, one spectrum per step, line test on: 100 of 100; 1 MSPS, 8 spectra per step, line test on: 100 of 100 (one run, `acq_long`) | `make test-acq`, `make test-long` |
| Record stream rate | 1.000 beat per clock with TREADY high | `make test-output` |
| Channel-0 C/N0 estimate, 30 to 65 dB-Hz | worst error 0.32 dB | `make test-holdover_ind` |
| Held frequency after a 5 s fade on a 5 kHz/s ramp | -0.065 Hz against a derived bound of 0.46 Hz | `make test-holdover_ind` |
| 90% of lines and branches in every unit | every unit 95.9% of lines and 96.4% of branches or more; whole design 99.2% of lines and 98.1% of branches | `make coverage` |
| Cover points of the verification plan | 57 of 57 hit | `make coverage` |
| Planted faults killed or proved equivalent | 31 faults of eight units in CI: 28 killed, M40 and M45 proved equivalent in the same run, M30 waived with its reason | `make mutants` |
| Planted faults of the telemetry demodulator killed or proved equivalent | 30 faults of five units in CI: 24 killed, M50, M52, M59, M61 and M72 proved equivalent in the same run, M69 waived with its reason; 9.9 CPU-minutes in the faulty copies with the compiler cache empty of them, 27.8 for the whole run with the proofs and the benches' builds | `run_mutants.py --units tlm_front,tlm_sync,tlm_demod,tlm_output,tlm_ctrl`, the demodulator's part of `make mutants` |
| Proofs | five proofs pass (the joined FIFO-and-stream proof to depth 18, and the adders and carry-save trees at all 32 sizes the design uses), and every harness's concurrent assertions pass in the simulator | `make formal` |
| 600 MHz at the slow corner, whole design | worst setup slack -30.6 ps, total -37.3 ps, 280,475 cells, 52,134 um2, no latch (miss, see known issues) | `make synth` |
| 600 MHz after layout, unit by unit, slow and fast corners | every unit meets setup and hold at both corners, every net routed, no DRC violation; smallest margins 9.9 ps setup (u_cn0, WC) and 3.0 ps hold (u_meas, BC) | `make pnr` |
| Routed netlist equal to its RTL | every unit proved | `make equiv` |
| Netlist from unknown register values leaves reset with every control output known | passes | `make gl` |
| Main path on the synthesized netlist | `main_lock_centre` passes: search, verification, FLL and PLL lock over 8.17 million clocks with every check of the top bench and the model (NCO in lock within 10.3 Hz of the carrier, mean +5.4 Hz against 23.3 Hz), about 88 minutes | `make gl` |

The layout figures per unit (cells, area, utilization, slack at each corner,
DRC count) are in `tools/README.rst`. The whole design is about 280,000 cells,
past the router's practical size, so each block that `mbt_top` instantiates is
laid out whole and alone with the same configuration and constraints. None is
laid out at a reduced size.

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
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the whole design, with the
waivers in `rtl/lint/waivers.vlt`. `make test` builds every bench in `dv/`
once, with line and branch counters, and runs their tests in one pool, except
the top-level tests marked `long` in `dv/top/tests.list`; `make test-<bench>`
runs one bench the same way. Each long test has its checks made in CI by a
unit bench or a shorter top-level test, as `doc/verification.rst` gives.
`make elab` checks the whole design for latches, combinational loops and
undriven or multiply driven nets. `make coverage` reports the line and
branch coverage of the RTL per unit and for the whole design, and the cover
points of the verification plan, from the run of `make test` on the same
commit (or runs the tests itself).
`make formal` checks that the adder proofs list every adder and carry-save
tree size that the design uses, runs the five proofs of `formal/` and then
every proof harness's concurrent assertions in the simulator. `make mutants`
runs the planted-fault table (`dv/mutants/mutants.tsv`, which holds
deliberate test bugs applied to copies) with the equivalence proofs of the
survivors, and `make mutants-assert` (outside CI) runs the deliberate faults
of `dv/mutants/assertion_faults.tsv`, each of which must fire its named
assertion in the halfband engine.

`make test-long`, `make synth`, `make pnr`, `make equiv` and `make gl` run
outside CI. `make test-long` runs the statistical benches `track_long` and
`acq_long` and the top-level tests marked `long`, and every release runs it.
`make gl` runs the reset check from unknown register values in the
simulator's four-state mode, then `main_lock_centre` on the synthesized
netlist in its compiled two-state mode. The Python model needs NumPy and SciPy at the versions pinned in
`dv/requirements.txt`. The team's tool commands and versions, and which tool
runs each step, are in `tools/README.rst`.

## Known issues

Each line names a miss, a failing test kept in the suite (`known-fail` in its
`tests.list`, run but not failing CI), a coverage shortfall listed in
`dv/coverage_known.tsv`, or a weakness, with its reason.

Timing and layout

- `make synth` on commit bdcfd72 meets 600 MHz with 26.4 ps to spare, but 7 register endpoints stay under the 40 ps margin, in paths that have not changed since commit 645ed74, where they were over 40 ps: the COMMIT check of the register file (APB address to `rd_q` and `mantissa_lead_q`, worst 26.4 ps) and the lower add of the measurement integrate-and-dump from the AGC output (worst 31.1 ps). The netlist timing uses ideal clocks and fan-out wire estimates before any repair.
- Layout, the equivalence check and the gate-level run have not been repeated since the AGC update, the compensating FIR pair sums and the measurement squarer gained their pipeline stages, so the layout and gate-level figures belong to commit 645ed74.
- Synthesis draws the cells anew after any edit, and unchanged paths moved by up to 100 ps between whole-design runs, so the margin of any one path is not settled by one run.
- The units are laid out alone, so the wiring between them and the top-level clock and reset trees are not laid out; the SDC port budgets stand in for the neighbours.
- Smallest layout margins (`make pnr`, commit 645ed74): setup 9.9 ps (u_cn0, WC) and 14.6 ps (u_agc, WC), hold 3.0 ps (u_meas, BC) and 3.7 ps (u_output, BC).
- Synthesis keeps the 32 sign-extension copies of the holdover sums' frequency register, so the sign bit of the incoming frequency drives their 32 D pins, a fan-out that is left to layout to buffer.
- The gate-level runs use functional cell models without SDF timing and our own models of the RAM macros, and the compiled two-state run hands the testbench's reset to the netlist on the falling clock edge, so a reset assertion reaches the netlist up to half a clock late.
- The main-path test on the netlist runs in the simulator's compiled two-state mode at about 1,500 clocks a second, so `make gl` took about 88 minutes, over the hour it was meant to stay under.

Tests kept as known failures

- `pn_1m_35`, `pn_1m_40`, `pn_1m_50`, `pn_1m_60` (`make test-track`): 0.2 s of signal cannot measure a 10 Hz loop's RMS error to 10% (the variance scatters by about 70%); `make test-long` decides the 1 MSPS rate. `pn_1m_50` passed in the last run.
- `loads_same_commit` (`make test-tlm_ctrl`): a COMMIT in IDLE that changes `FE_FMIN` or `FE_FMAX` together with `SEQ_NOMINAL` clamps its host load against the limits in force before that COMMIT, while the interface page has the load take the values of that COMMIT. `loads` commits the limits first and passes.

CI

- `.ci/run` in a fresh clone took 85 minutes (593 core-minutes, 27,900 core-seconds of them in the 48 top-level tests) on an idle 8-core machine before eight top-level tests moved to `make test-long`. Without them, and with the faster stimulus scripts, we estimate about 400 core-minutes and 58 minutes, still over the 40 minutes that the receiver's CI may take; the run has not been timed since.
- The line and branch counters make the top bench about 1.5 times slower (`main_lock_centre` and `seq_holdover` run for a fixed number of clocks with and without them). Counting them at the top bench only in the units that no unit bench tests would be the next cut, but the unit benches have not been shown to reach 90% on their own.
- The coverage figures of the table come from a run with every top-level test. `make coverage` has not been run with the long tests left out, so a line or branch that only a long test reaches would now count as missed.
- The five equivalence proofs of the demodulator's planted faults, each with one control, add 12.9 CPU-minutes (7.0 minutes with three jobs) to `make mutants`, and the five demodulator benches are built once more for the faulty copies.
- In that run `reg_commit` failed before simulation, because its case list still held the old convergence-off setting (a zero FLL dwell), which the model, following the specification, no longer counts as off. The case list was corrected afterwards and `reg_commit` passed alone on the release RTL; the coverage figures of that run count every other test.

Verification gaps

- Planted fault M30 (the reset value of the acquisition cancel) survives every test and is waived on an argument from the code (`dv/mutants/waivers.tsv`), because an equivalence proof over the sequencer and the acquisition unit together did not close.
- M25 and M26 are caught by the sequencer's own VERIFY-bound assertion in `seq_verify_bound` before the test reaches its own count of the VERIFY visit, so the test's check alone has not been shown to catch them.
- The sequencer and steering assertions (`new_line_not_held_a`, `pll_exit_counts_a`, `clamped_write_stops_a`) run in simulation only, because the proofs leave out the RTL's own assertions.
- `make test-long` has not rerun the tracking runs (`track_long`) since the timing changes in the loop filter, the coherent sum and the multipliers, so its figures in the table come from an earlier commit; `make test-track` passes on the changed RTL, and `acq_long` was rerun with the line test on.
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
- Planted fault M69 (the telemetry arbiter's first offer after reset) survives and is waived (`dv/mutants/waivers.tsv`), because the output page leaves that offer open and both orders keep its rules.
- M72 removes the three W1C flag checks of `mbt_tlm_regs`, and its proof reads the unit for synthesis, where the checks are empty, so it shows only that the design is unchanged.
- `draw.py` also draws lines that only feed checks (continuation lines of a multi-line assertion, `ifndef SYNTHESIS` checkers, assertion-only vectors and generate loops), so M56, M66 and M72 test the checks rather than the design.
- The demodulator's equivalence proofs read the submodules that a fault does not touch as black boxes, so they rest on those submodules being the same files on both sides.
- The carrier unit's planted faults run on `tlm_carrier`, which does not hold `mbt_tlm_demod.sv`; none of the wrapper's lines was drawn, and a later draw there could not be caught before a bench holds it.
- `loads` leaves out nominal values exactly on a tracking limit, because the pages do not say whether such a host load counts as clamped.
- `gardner_exact` sends interpolants 8 clocks apart, closer than the timing unit does, and the detector inside the timing unit is checked only through the closed-loop tests.

Design

- The line test cannot see a line whose neighbour M + GAP + 1 to M + GAP + G bins away is within a factor `LINE_RATIO` in power, excluded and held lines included, and at 1 MSPS with the recommended settings a hump-edge window still passes it with a probability of up to 0.22; the acquisition page states both.
- A seed tick late in its interval leaves chain samples mixed under the acquisition's NCO in the next interval, which still counts; no case was found where this changes a loss or recovery count.
- The lock-dwell check assumes loops of the design procedure (damping 0.7071); for another loop the host must size the dwell, and a narrow loop at short updates (2.5 Hz third order at 64 us) is refused for every 16-bit dwell.
- `BIN_FREQ` is not checked against R, H and D, and the order of the lock thresholds, of `GAIN_INIT` and `GAIN_MAX`, and `BW_DB` are not checked; the units use them as written, and a wrong `BIN_FREQ` moves every sweep step and reported frequency.
- The model's loop design (`dv/model/mbt_model/loop_design.py`) drops a real integrator of very narrow third-order loops ((wn T)^3 below about 1e-9) through a fixed root tolerance; no test uses such a loop.
- Clearing ENABLE drops the measurement interval in progress, but records of later complete intervals still come in IDLE, because records do not depend on ENABLE.
- The mixer saturation flag can never be raised, because the sine never reaches full scale, and the CIC comb flag cannot be raised with a legal pre-shift; both flags are kept, and top-level assertions check that neither rises.
- A host write of SECONDS can make time go backwards; this is the one exception to monotonic timestamps.
- `mbt_acq.sv` (664 lines of logic), `mbt_holdover_tracker.sv` (631) and `mbt_cn0_est.sv` (601) are at or over the split point.
- The compensating FIR and halfband 1 repeat their output requantization and lane tagging (about 30 lines), and they keep their histories in registers (under the macro size, and both need more than one access per clock); they are 60% of the chain's area.
