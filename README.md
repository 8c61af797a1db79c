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

| Target | Measured | Make target |
|---|---|---|
| NCO spurs at least 110 dBc below a full-scale tone | worst -123.4 dBc over the phase-word searches at fs/3, fs/5, fs/8 and fs/12 (sine and cosine), typical word -132.4 dBc, worst word through the CIC -115.8 dBc | `make test-frontend` |
| Channel-0 power within 0.02 dB of the model over 60 dB | worst 0.0016 dB from -5 to -65 dBFS | `make test-meas` |
| Channel 35 dB below channel 0 within 0.05 dB and 0.3° | worst 0.0078 dB and 0.028° | `make test-meas` |
| RMS phase error within 10% of the square root of Bn/(C/N0), 35 to 60 dB-Hz, 10 Hz, 200,000 loop samples | RMS ratio at 5 kSPS, second order 0.982, 1.045, 1.051, 1.018; third order 1.000, 0.992, 1.032, 0.974 (35, 40, 50, 60 dB-Hz). At 1 MSPS 200,000 samples cannot decide it (see known issues) | `make test-track` |
| Same, over longer runs | 5 kSPS, 4,000,000 samples: 1.022, 1.012, 1.016, 1.017; 1 MSPS, 40,000,000 samples: 1.047 (35 dB-Hz), 1.075 (40 dB-Hz), 50 and 60 dB-Hz not run | `make test-long` |
| Doppler rate 5 kHz/s with the third-order loop, and a rate step during handover | no cycle slip, written rate within 0.03% and 0.08% | `make test-track` |
| 40 dB-Hz carrier within half a bin in 95 of 100 seeds | 125 kSPS, one spectrum per step: 99 and 100 of 100 in the last two runs; 1 MSPS, 8 spectra per step: 99 and 100 of 100 in the last two runs | `make test-acq`, `make test-long` |
| Record stream rate | 1.000 beat per clock with TREADY high | `make test-output` |
| Channel-0 C/N0 estimate, 30 to 65 dB-Hz | worst error 0.32 dB | `make test-holdover_ind` |
| Held frequency after a 5 s fade on a 5 kHz/s ramp | -0.065 Hz against a derived bound of 0.46 Hz | `make test-holdover_ind` |
| 90% of lines and branches in every unit | every unit 95.9% of lines and 96.1% of branches or more; whole design 99.2% of lines and 98.0% of branches | `make coverage` |
| Cover points of the verification plan | 54 of 55 hit in the full run; the COMMIT-as-first-access point missed by one clock in its own expression, and after its correction it is hit by `reset_first_commit` (see known issues) | `make coverage` |
| Planted faults killed or proved equivalent | 31 faults of eight units in CI: 28 killed, M40 and M45 proved equivalent in the same run, M30 waived with its reason | `make mutants` |
| Proofs | four proofs pass (the joined FIFO-and-stream proof to depth 18), and every harness's concurrent assertions pass in the simulator | `make formal` |
| 600 MHz at the slow corner, whole design | worst setup slack -103.2 ps, total -2.11 ns, 263,035 cells, 49,250 um2, no latch (miss, see known issues) | `make synth` |
| 600 MHz after layout, unit by unit, slow and fast corners | every unit meets setup and hold at both corners, every net routed, no DRC violation; smallest margins 5.9 ps setup (u_agc, WC) and 3.0 ps hold (u_agc, BC) | `make pnr` |
| Routed netlist equal to its RTL | every unit proved | `make equiv` |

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
once, with line and branch counters, and runs all their tests in one pool;
`make test-<bench>` runs one bench. `make elab` checks the whole design for
latches, combinational loops and undriven or multiply driven nets. `make
coverage` reports the line and branch coverage of the RTL per unit and for
the whole design, and the cover points of the verification plan, from the
run of `make test` on the same commit (or runs the tests itself).
`make formal` checks that the adder proofs list every adder and carry-save
tree size that the design uses, runs the five proofs of `formal/` and then
every proof harness's concurrent assertions in the simulator. `make mutants`
runs the planted-fault table (`dv/mutants/mutants.tsv`, which holds
deliberate test bugs applied to copies) with the equivalence proofs of the
survivors, and `make mutants-assert` (outside CI) runs the deliberate faults
of `dv/mutants/assertion_faults.tsv`, each of which must fire its named
assertion in the halfband engine.

`make test-long`, `make synth`, `make pnr`, `make equiv` and `make gl` run
outside CI. `make gl` runs the reset check from unknown register values in
the simulator's four-state mode, then `main_lock_centre` on the synthesized
netlist in its compiled two-state mode. The Python model needs NumPy and SciPy at the versions pinned in
`dv/requirements.txt`. The team's tool commands and versions, and which tool
runs each step, are in `tools/README.rst`.

## Known issues

Each line names a miss, a failing test kept in the suite (`known-fail` in its
`tests.list`, run but not failing CI), a coverage shortfall listed in
`dv/coverage_known.tsv`, or a weakness, with its reason.

Timing and layout

- The whole design misses 600 MHz at synthesis by -103.2 ps (total -2.11 ns, `make synth`): the holdover divider's trial subtraction (-101.6 ps) and the acquisition sweep plan's side offset (-103.2 ps) lead, after two attempts on each. The netlist timing uses ideal clocks and fan-out wire estimates before any repair, and every unit meets setup and hold at both corners after layout (`make pnr`).
- Synthesis figures move by tens of picoseconds from run to run after unrelated edits, so the margins of the AGC detector cross product, the C/N0 pair add and the coherent sum's sign register (each met in the last run, missed by up to 37 ps in an earlier one) are not settled.
- The units are laid out alone, so the wiring between them and the top-level clock and reset trees are not laid out; the SDC port budgets stand in for the neighbours.
- The layouts are not all of one commit, because the RTL changed during the runs (`tools/README.rst` names each unit's commit); the last timing changes in the tracking, AGC, C/N0, divider and acquisition RTL have not been laid out. The sequencer and the NCO steering were laid out and proved equal again after their last fixes; `make synth` of the whole design has not been rerun since those fixes.
- Smallest layout margins: setup 5.9 ps (u_agc, WC) and 7.3 ps (u_meas, WC), hold 3.0 ps (u_agc, BC).
- The main-path test has not run at gate level: `main_lock_centre` takes about two hours on the netlist, so `make gl` runs `main_enable_abort`, which passed.
- The gate-level runs use functional cell models without SDF timing and our own models of the RAM macros.

Tests kept as known failures

- `pn_1m_35`, `pn_1m_40`, `pn_1m_50`, `pn_1m_60` (`make test-track`): 0.2 s of signal cannot measure a 10 Hz loop's RMS error to 10% (the variance scatters by about 70%); `make test-long` decides the 1 MSPS rate.
- `hump_edge` (`make test-acq`): the edge of a 58 dB-Hz noise hump 10 kHz wide passes verification 113 bins from the beacon, with the model agreeing; the window-to-noise test cannot tell a wide hump's edge from a line.

Verification gaps

- Planted fault M30 (the reset value of the acquisition cancel) survives every test and is waived on an argument from the code (`dv/mutants/waivers.tsv`), because an equivalence proof over the sequencer and the acquisition unit together did not close.
- M25 and M26 are caught by the sequencer's own VERIFY-bound assertion in `seq_verify_bound` before the test reaches its own count of the VERIFY visit, so the test's check alone has not been shown to catch them.
- The new sequencer and steering assertions (`new_line_not_held_a`, `pll_exit_counts_a`, `clamped_write_stops_a`) run in simulation only, because the proofs leave out the RTL's own assertions.
- `make test-long` has not rerun the 1 MSPS phase-error runs at 50 and 60 dB-Hz, nor the 200,000,000-sample runs, with the new third-order design.
- `stat40` and `stat40_1m` check only the hit count, not a bit-exact replay against the model.
- The outcome of `hump` depends on the acquisition's decision timing: it is a statistical test on one seed.
- A silent input gives every bin zero and a metric that passes the candidate threshold, so the sweep cycles through rejections instead of reporting no signal.
- At the top level a retune inside a CIC decimation happens at one phase of the 75-clock period (`main_lock_sweep`); `cic_retune` at the front-end bench is the bit-exact check.
- The top-level noise comes from a looped file of 2^20 samples (1.75 ms), so its spectrum is a set of lines 572 Hz apart. The loops and the records see the same few lines near the carrier rather than independent noise, so the top-level rate, phase and `agc_headroom` power checks, whose tolerances assume independent noise, do not really exercise their noise margins.
- `seq_enable_holdover`, `seq_enable_reacquire`, `seq_drift_beyond` and `seq_low_search` still use a lock dwell of 4 updates, shorter than the holdover specification requires; they check transitions and the ENABLE rules, not the held rate.
- `pll3_entry_ramp_hmax` passes narrowly (0.0104 turn against 0.0111), and with `handover_updates` at 65,535 the handover never ends, so those tests count slips from 1 s after PLL entry.
- The lock level's wait for the handover end is checked by the sequencer proof and the holdover bench's stand-in sequencer, not by a bench with the real sequencer and loop together.
- The specification does not say whether a seed clears an interval's owner flag; no test tells the two readings apart.
- `dv/holdover` was written together with the unit, so only `dv/holdover_ind` is an independent check of holdover.
- The shared halfband engine's rate assertions (request overrun, write overrun, read before write) have never been seen to fire, and its write arbitration between two waiting sources is not covered.
- The joined FIFO-and-stream proof is bounded to depth 18; the unbounded argument rests on the two separate proofs.
- The sequencer proof covers settings up to 2; in the simulator the harness reaches watched cycles of at most 13 loop samples and none of its cover points at setting 3.
- The M40 equivalence proof leaves out the unit's own `read_is_granted_a`, which the FIFO's behaviour makes unreachable (argued from the code).
- The coverage figures come from a CI run in which `seq_verify_bound` failed at its start, because a merge had dropped the line of the model that writes its expectations, and `cp_first_access_commit` was missed by its own expression. Both were corrected afterwards and checked in runs of those tests alone (the cover point in a coverage run of `reset_first_commit`, hit twice), not in a full `make coverage`.

Design

- Clearing ENABLE drops the measurement interval in progress, but records of later complete intervals still come in IDLE, because records do not depend on ENABLE.
- The mixer saturation flag can never be raised, because the sine never reaches full scale, and the CIC comb flag cannot be raised with a legal pre-shift; both flags are kept, and top-level assertions check that neither rises.
- A CIC pre-shift larger than the host formula gives is accepted by COMMIT, and the comb then wraps without raising its flag.
- A host write of SECONDS can make time go backwards; this is the one exception to monotonic timestamps.
- `mbt_holdover_tracker.sv` has 640 non-blank lines, a little over the split point, about 90 of them ports and declarations.
- CI (`.ci/run`) took 47 minutes in a fresh clone on 8 cores, over the half-hour aim. The 44 top-level tests alone take about 15,500 core-seconds with line and branch counters on (the longest, `seq_reacq_search`, 24 minutes), and about a third of the top bench's simulation time goes to the exact-sum assertion of the 221 prefix adders, which stays on.
- The compensating FIR and halfband 1 repeat their output requantization and lane tagging (about 30 lines), and they keep their histories in registers (under the macro size, and both need more than one access per clock); they are now 60% of the chain's area.
