# Disko-DSP

Disko-DSP is the digital signal processor between the converters and the PCS
of a four-pair NBASE-T copper PHY (10GBASE-T, 5GBASE-T, 2.5GBASE-T). Each pair
precodes PAM16 with the link partner's Tomlinson-Harashima coefficients,
cancels its own echo and the near-end crosstalk of the other three pairs,
equalizes the cable and slices PAM16 decisions. A timing loop drives one phase
word per pair. The block runs on one 400 MHz clock and is written in
SystemVerilog for ASAP7. This is release 1.0, which the version fields of the
`ID` register give.

```
              tx idx    +--------+  DAC codes                                   dac_data_o
  PCS ----------------->| dk_thp |---------+-----------------------------------------------> AFE
      load stream ----->|        |         | transmit history
                        +--------+         v
                                 +---------+   +---------+
                                 | dk_echo |<--| dk_next |<-- other pairs' histories
                                 +---------+   +---------+
                                      | replicas, subtraction     ^ adjoint error
  ADC  +-----------+  S               v          C   +--------+  +--------+  +-----------+  soft, decision
  ---->| dk_rxcond |-------------->( - )------------>| dk_ffe |->| dk_dfe |->| dk_slicer |---------------> PCS
       +-----------+                                 +--------+  +--------+  +-----------+
            ^  BLW error                                 ^ slicer error            |  error, y, d, flags, MSE
            +---------------------------------------------------------------------+
       +-----------+  phase_o                                                      |
  AFE <| dk_timing |<----------------------------------------------------------------+
       +-----------+
       +-----------+  holds, enables, steps
       | dk_super  |----------------------------> every adaptive unit
       +-----------+  DFE taps as precoder coefficients --> export stream --> PCS
            |  ^      MSE, flags, events --> health, recovery --> fr_req_o, full_retrain_o
   commands v  | events
       +-----------+  coefficient bus to every holder (APB, rollback, snapshot)
       |  dk_ckpt  |  two 2048 x 39 SECDED banks
       +-----------+
            ^ APB window
       +-----------+  configuration, statistics, interrupts
  APB <>|  dk_regs |
       +-----------+
```

## Features

The table below lists the two builds, selected by the top-level parameter
`ApBuild`.

| Build | Rates | Symbols per strobe | Echo taps | NEXT taps | FFE taps | DFE taps | Precoder taps |
|-------|-------|--------------------|-----------|-----------|----------|----------|---------------|
| full  | 10G, 5G, 2.5G | 2 | 256 | 3 x 64 | 24 | 48 | 48 |
| ap    | 5G, 2.5G      | 1 | 128 | 3 x 32 | 24 | 48 | 48 |

Built in this release:

- Transmit: PAM16 and PAM2 mapping, a 48-tap Tomlinson-Harashima precoder in
  one-step look-ahead form with fold-count candidate selection and a fed-back
  value six bits finer than the DAC code, a shadow coefficient set loaded from
  the load stream or the coefficient bus, and per-rate DAC delay.
- Receive: ADC capture with missing and off-strobe detection, clip and impulse
  flags, digital AGC, DC and baseline-wander loops, echo and NEXT cancellers in
  pipelined carry-save trees, a 24-tap FFE with a modulo-32 path to the slicer,
  a 48-tap training DFE with candidate selection across the two lanes, the
  modulo-PAM16 and PAM2 slicers, MSE and SNR margin.
- Adaptation: delayed LMS in the echo and NEXT cancellers with round-robin
  updates of one eighth of the taps per clock, from the canceller output in
  QUIET and from the slicer error through the time-reversed FFE in TRAIN and
  DATA; LMS on every FFE and DFE tap every strobe with annealed FFE steps;
  saturation counted per unit; no update from a flagged vector.
- Supervisor (training part): the schedule of holds, enables and steps within
  QUIET, TRAIN and DATA, equalizer initialization, and the export of the DFE
  taps as the partner's precoder coefficients on a valid/ready stream with
  abort on a mode change.
- Training: a start from FFE and DFE presets that the host writes for the
  cable class over the coefficient window, a DFE-first phase (TDFE) with the
  FFE held, a fixed preconditioner on the FFE update for the 100 m classes,
  and an export guard (cursor gain, main FFE tap, first DFE tap) that
  restarts training on a wrong lock and raises the full-retrain request
  after a programmed number of restarts. The host reads each pair's cursor
  gain measure, and the rules and pairs of the last guard failure with the
  restart count in a status register. The register reset values train
  every channel case of both builds.
- Timing: symbol strobe for every rate, Mueller-Muller detectors on unfolded
  values, a common second-order loop with per-pair offsets, circular phase
  words and timing-loss detection.
- APB4 registers with shadowed step sizes, an indirect coefficient window,
  statistics counters and interrupts. The C header is `include/dk_regs.h`.
- Checkpoint store `dk_ckpt`: two banks of 2048 x 39 bits with a (39,32)
  SECDED code, coefficient-bus arbitration (APB, rollback, snapshot), snapshot
  and rollback engines and register-controlled error injection.
- Supervisor (recovery part): a reference MSE that only falls, an absolute
  ceiling, divergence by MSE ratio or unflagged saturation rate, failure by
  timing loss or a pair flagged too long, snapshots with probation, rollback
  with a verify window, fast-retrain request and acknowledge, re-adaptation,
  full-retrain request, and the episode and recent-rollback limits that bound
  every episode. A rate change in a mode other than OFF invalidates the
  snapshots and raises the full-retrain request.
- Unit boundaries: every signal from one unit to another leaves its unit
  from a register, so each unit is timed and laid out on its own.
- Cable diagnostics `dk_diag` (Interface Specification, section 16): on a
  host start, the echo taps of the selected pairs are read over the
  coefficient bus at the lowest priority, the origin is taken at each pair's
  hybrid peak, thresholds given before the AGC are scaled by the pair's
  `GA`, and the first run of taps above them gives the class (no
  reflection, open, short, high or low impedance, aborted), the `CUT` and
  `TAIL` flags and the distance in centimetres. Flush, rate change, mode
  change and rollback abort a scan, and `DIAG_DONE` is raised in every case.
  `dk_diag` is placed and routed with positive slack at both corners under
  the earlier SDC, which had no clock uncertainty, drive or load (Known
  Issues).

Not built: the layout of `dk_ffe` whole, whose smallest size is beyond these machines, finished layouts of the five parts of `dk_ffe`, layouts under the present SDC of every unit but `dk_ckpt`, `dk_slicer`, `dk_rxcond`, `dk_timing` (both builds) and `dk_regs` (full build), and training as a timing slave with more than a small residual frequency error (see `doc/known_issues.rst`).

## Documents

| Document | Content |
|----------|---------|
| `doc/interface.rst` | Interface Specification: ports, formats, latencies, registers |
| `doc/design_review.rst` | Design review findings and their tests |
| `doc/test_plan.rst` | Test plan |
| `doc/known_issues.rst` | Known issues, missed targets, units not built |

## Running

The test command is `make lint elab formal coverage mutants`, which `.ci/run`
calls after installing what it needs. Lint and elaboration run first. The
proofs, `make coverage` and the mutant table then start together and share
the cores. `make coverage` builds both top-level harnesses with coverage
beside the unit benches and then runs the suite, so it gives both the test
results of `make test` and the coverage figures. The suite runner starts the
tests with the longest time limits first. `.ci/run` prints the wall and CPU
time of each stage, the hit rate of its two compiler caches (one for the
suite, benches and proofs, one for the mutant table) and, at the end, the
wall and CPU time of the whole run against its limits. The top-level
harnesses, the unit benches and the testbenches of the proofs are compiled
through the compiler cache, in the suite and in the mutant copies.

`.ci/run` installs NumPy and SciPy with pip. Where the first `python3` on
`PATH` is the distribution's own Python, pip refuses (PEP 668), and
`.ci/run` installs `python3-numpy` and `python3-scipy` with apt instead, or
failing that, both packages into a virtual environment under `build/venv`.

| Target | Does |
|--------|------|
| `make lint` | Verilator `-Wall` and slang on both builds, and a Verilator check that every cover point bind names signals of its module |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net, and every reset net on asynchronous flop pins only |
| `make test` | Model self-checks, the `dk_thp`, `dk_ckpt` and `dk_recov` unit cases, the `dk_ckpt` and `dk_recov` bench self-tests and the top-level tests, every output compared with the bit-exact model |
| `make formal` | The SymbiYosys proofs of `dv/formal`, each followed by a Verilator testbench of the same properties |
| `make coverage` | `make test` on coverage builds, then line, branch and cover point figures of the RTL, failing below 90 % or on an unhit cover point |
| `make test-long` | Longer runs of the same tests, the long adaptation runs and the adaptive runs on the channel lengths that `make test` leaves out |
| `make test-top-model` | The top-level tests with the model standing in for the design |
| `make mutants` | Runs the mutant table (deliberate test bugs, 45 rows), each mutant on a copy of `rtl/` |
| `make synth` | Synthesis and slow-corner timing of every unit at full size, both builds |
| `make syn-<unit>` | Synthesis and slow-corner timing of one unit, ASAP7, 2.5 ns |
| `make pnr` | Layout of every unit that fits these machines, one after the other, and the layout summary, full build or with `UNIT_AP=1` the ap build |
| `make pnr-<unit>` | Layout of one unit and its summary line, `UNIT_AP=1` for the ap build |
| `make gl-reset-<unit>` | Gate-level reset check of the unit's routed netlist, or its synthesized netlist if it has not been laid out, `UNIT_AP=1` for the ap build |
| `make gl-unit-<unit>` | Gate-level test of `dk_echo`, `dk_next`, `dk_ffe`, `dk_dfe` or `dk_thp_pair` at its layout size in its own bench |
| `make gl-top` | Top-level tests with the netlists of `dk_regs`, `dk_super`, `dk_ckpt`, `dk_diag`, `dk_timing`, `dk_rxcond` and `dk_slicer` in place of their RTL |

The limits of `.ci/run` are 30 minutes of wall time on 8 cores, 150 CPU
minutes, and 100 minutes of wall time on 2 cores. The last run of the
present tree, on a clean clone with an empty HOME and an empty compiler cache,
on 8 cores of a 2.0 GHz Xeon that ran nothing else, passed in 66 min 44 s and
358.2 CPU minutes, over the 30-minute and the CPU limits (Known Issues). Its
stages are given in the table below. No two-core run of this tree has been
made; at this CPU time it cannot finish within the two-core limit.

| Stage | Make target | Figure |
|-------|-------------|--------|
| Lint and elaboration, both builds | `make lint elab` | 21.1 CPU min, passed |
| Proofs and their testbenches | `make formal` | 13.1 CPU min, 6 of 6 passed |
| Harness builds, unit benches and suite on coverage builds | `make coverage` | 192.4 CPU min |
| Top-level tests on the coverage harnesses, 240 tests | `make coverage` | 117.1 CPU min of the above, 238 passed, 2 known failures |
| Coverage of the RTL | `make coverage` | 98.6 % of lines, 98.6 % of branches, 62 of 62 cover points hit |
| Mutant table, 45 rows | `make mutants` | 131.1 CPU min, 42 killed, 2 equivalent, 1 waived (`ffe-003`), compiler cache hit rate 83.8 % |

## Measured results

The table below lists the measured results against the targets of the
requirements, each with the make target that measured it. The SNR figures are
the range over the four pairs. For the fixed-coefficient tests the reference
is the double-precision NumPy model of the same data path
(`dv/py/ref_model.py`); for the adaptive tests it is the NumPy model of the
same adaptive algorithm (`dv/py/adapt_model.py`), run from the same presets
through the same schedule on the same channel. Where the test runs the timing
loop, that model runs the same loop and samples at its own loop phase
(`dv/py/tim_loop.py`). Every adaptive test writes
only the adaptation enables and the presets of its channel's length class
(`dv/tests/cases/presets.txt`) and leaves every other register at its reset
value. Its SNR is measured at the end of DATA over at least 32,768 symbols.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Latency, ADC port to PCS port, 10G (`latency_10g`) | 20 clocks | at most 28 | `make test` |
| Fixed coefficients: largest SNR gap to the reference, all 30 DATA tests | 0.21 dB below | at most 0.5 dB | `make test` |
| Fixed coefficients: echo and NEXT residual below the echo, noise-free 100 m, all rates (`canc_rates`) | 61.7 to 65.3 dB | at least 45 dB | `make test` |
| Trained from reset with the presets and the register reset values, 100 m 10G, noise-free (`adapt_100m_10g`) | 31.76 to 34.10 dB, gap -0.27 to -0.07 dB, no symbol errors, export at TRAIN vector 37,962, no guard failure, `GUARD_GAIN_MEAS` 1,106 to 1,164 at the end of TRAIN | within 0.5 dB, no errors | `make test` |
| Same, 100 m 10G with AWGN (`adapt_100m_10g_noisy`) | 28.82 to 30.85 dB, gap -0.15 to +0.03 dB (146 symbol errors, as the case is designed for about 30 dB) | within 0.5 dB | `make test` |
| Same, 55 m 5G, noise-free and AWGN (`adapt_55m_5g`) | 45.97 to 47.49 dB, gap -0.14 to -0.04 dB, no symbol errors | within 0.5 dB | `make test` |
| Same, 30 m 2.5G, noise-free and AWGN (`adapt_30m_2g5`) | 50.56 to 51.18 dB, gap -0.28 to -0.02 dB, no symbol errors | within 0.5 dB | `make test` |
| Five data seeds per noise-free case, every length and rate of both builds, on the design (`make test-long`) | 14 of 15 cases pass on every seed; `adapt_55m_10g` fails on seeds 1, 2, 3 and 5 of the present tree with pair 1 0.51 to 0.53 dB above the NumPy mean of its five seeds, and its run at the `make test` length (`adapt_55m_10g.short`) passes; largest spread of one pair over the seeds 0.19 dB; no guard failure (table below) | within 0.5 dB | `make test-long` |
| Steady-state SNR estimate, every adaptive test above | standard deviation at most 0.04 dB, drift when the older half of the window is dropped at most 0.12 dB | under 0.1 dB | `make test` |
| Echo and NEXT residual with adapted coefficients, noise-free 100 m 10G (`adapt_100m_10g`) | 50.9 to 53.3 dB | at least 45 dB | `make test` |
| Same, with impulse bursts during training (`adapt_impulse`) | 57.3 to 59.3 dB, SNR gap -0.22 dB or better | at least 45 dB | `make test` |
| Wrong lock (one-symbol-late preset, 55 m 10G) rejected by the export guard (`adapt_guard_late`) | no export, 3 restarts, then the full-retrain request; FFE main tap 7, `b1` 0.95 to 0.97; `GUARD_STATUS` 0x000300F0 (MAIN on every pair, 3 restarts) | never exported | `make test` |
| Collapsed FFE (cursor-only start, `FFE_START` 5, 100 m 10G) rejected by the export guard (`adapt_guard_collapse`) | first trigger 107,125 strobes into TRAIN rejected by GAIN on every pair, `GUARD_GAIN_MEAS` -1 to 0, `GUARD_STATUS` 0x0001000F, no export | never exported | `make test-long` |
| Training limit restarts and stop (`adapt_train_limit`, full and ap) | 3 restarts at exactly `T_SETTLE + 256 * TRAIN_LIMIT` strobes apart, then the full-retrain request | as the Interface Specification, section 13.5 | `make test` |
| Timing loop together with adaptation, 30 m 10G (`adapt_timing`) | 48.13 to 48.39 dB, gap -0.34 to +0.10 dB to the NumPy model with the same loop, settled at phase code 1 on every pair (NumPy 1 to 2) | within 0.5 dB | `make test` |
| Canceller tracking time constant in DATA at the reset `CANC_D` 13 (`canc_track_rate_10g`, `canc_track_rate_5g_ap`) | 596,000 to 653,000 symbols at 10G, 834,000 to 911,000 at 5G ap | within 25 % of the Interface Specification, section 12.4 | `make test` |
| Canceller return after a 1 dB echo step and a slow echo drift in DATA, every rate of both builds (`canc_track_step_*`, `canc_track_drift_*`) | residual back to at least 45 dB below the echo after 541,000 to 672,000 symbols for the step and 319,000 to 455,000 after the drift, at `CANC_D` 10 | at least 45 dB, SNR within 0.5 dB | `make test-long` |
| Slave training within the residual frequency error budget, 10G and 2.5G (`train_slave_budget_*`, `train_slave_drift_*`) | export, no symbol errors; largest phase error in TRAIN 11.0 codes at 10G | as the Interface Specification, section 13.2 | `make test` |
| Slave training with a lasting 20 ppm (`train_slave_freq_*`) | no export | beyond the budget | `make test` (known failure) |
| Canceller drift on a channel whose FFE response is negative relative to its cursor, one million DATA vectors (`adapt_drift`) | residual rose from 49.1 to 51.5 dB to 53.3 to 57.5 dB, SNR held (measured before the training redesign) | residual not 1 dB lower, SNR not 0.5 dB lower | `make test-long` |
| Sampling phase under a 17 codes rms wander with the FFE adapting (`adapt_wander`) | 1.99 to 2.03 codes rms, phase word peak 29 codes against a bound of 128, FFE centroid moved less than 0.005 taps | at most 25 % of the wander | `make test-long` |
| Precoder partner-side loss against a double-precision direct form, 100 m 10G sets, worst pair (`partner_loss`) | 0.046 dB full and ap | test limit 0.1 dB | `make test-thp` |
| Timing loop end offset from the channel's sampling phase (`tim_converge`, `tim_converge_slave`) | at most 0.13 codes | at most 2 codes | `make test` |
| Wander tracking error (`tim_wander`), 17 codes rms of wander | 1.73 to 1.77 codes rms | at most 25 % | `make test` |
| Same two scenarios on the timing loop of the NumPy model alone | end offset at most 0.08 codes, wander tracking error 1.76 to 1.79 codes rms, no symbol errors | as the two rows above | `make tim-loop` |
| MSE 10,000 symbols after a full-scale 2,000-symbol burst on one pair, no retrain request (`burst_recovery`, `burst_recovery_valid`, full and ap) | -0.08 to +0.14 dB from its value before the burst | within 0.5 dB | `make test` |
| Detection of a corrupted FFE tap (`ffe_divergence`) | 586 symbols full, 288 ap | within 4,096 symbols | `make test` |
| MSE 20,000 symbols after the same fault, rolled back (`ffe_divergence`) | +0.14 dB full, 0.00 dB ap | within 0.5 dB | `make test` |
| Divergence at 26 dB slicer SNR caught by the ceiling (`ceiling_26db`) | 2,209 symbols full, 2,284 ap, no promotion | within 4,096 symbols | `make test` |
| Persistent fault (FFE step 16 times too large) to the fast-retrain request, one rollback (`persistent_fault`) | 18,295 clocks full, 17,886 ap | within the bound, 131,084 clocks | `make test` | `make test` |

The table below gives the same adaptive measurements in the ap build.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Trained from reset with the presets and the register reset values, 100 m 5G, noise-free and AWGN (`adapt_100m_5g_ap`) | 38.84 to 41.26 dB, gap -0.25 to -0.05 dB, no symbol errors | within 0.5 dB, no errors | `make test` |
| Same, 100 m 2.5G, noise-free and AWGN (`adapt_100m_2g5_ap`) | 43.90 to 45.41 dB, gap -0.21 to +0.01 dB, no symbol errors | within 0.5 dB, no errors | `make test` |
| Echo and NEXT residual with adapted coefficients, noise-free 100 m 5G and 2.5G | 55.3 to 58.2 dB | at least 45 dB | `make test` |
| Same, with impulse bursts during training (`adapt_impulse_ap`) | 55.4 to 58.3 dB | at least 45 dB | `make test` |

The table below gives every noise-free adaptive case of both builds over
data seeds 1 to 5 on the design, measured by `make test-long` on 22 December
2026 with the RTL of commit a4f4075 and the testbench of commit 1fd1aa8. Each
seed was run alone through the runner of `make test-long`. That testbench
read `GUARD_STATUS` once after TRAIN, where the present one reads it after
the DATA window, so a run of the present tree can differ by a few hundredths
of a dB. On the present tree pair 1 of `adapt_55m_10g` ends 0.43 to 0.53
dB above the NumPy mean (43.70 to 43.80 dB), so seed 2 fails too, at
+0.51 dB, and seed 4 alone passes. The four values of a cell are pairs 0
to 3. The gap is taken to the NumPy model's mean over
its own five seeds, and the spread is the largest difference between two
seeds on one pair. Every seed exported at the first trigger (TRAIN vector
37,962 at 10G and 5G ap, 37,925 at 5G full and 2.5G ap, 37,888 at 2.5G full)
with `GUARD_STATUS`, `GUARD_FAIL_CNT` and `RESTART_CNT` at 0 and
`GUARD_GAIN_MEAS` from 1,110 to 1,184. The 75 runs took 101 CPU minutes.

| Case | Seeds passed | Lowest SNR (dB) | Mean SNR (dB) | Largest gap (dB) | Mean gap (dB) | Spread (dB) |
|------|--------------|-----------------|---------------|------------------|---------------|-------------|
| `adapt_30m_10g` | 5 of 5 | 48.86 48.63 48.99 48.62 | 48.94 48.68 49.04 48.64 | -0.19 +0.38 -0.17 -0.14 | -0.11 +0.34 -0.12 -0.12 | 0.18 |
| `adapt_55m_10g` | 2 of 5 | 44.27 43.76 44.56 43.70 | 44.29 43.79 44.59 43.73 | -0.18 +0.56 -0.14 +0.08 | -0.16 +0.52 -0.11 +0.02 | 0.09 |
| `adapt_100m_10g` | 5 of 5 | 33.73 32.34 33.98 31.88 | 33.75 32.39 34.11 31.95 | -0.14 -0.18 -0.26 -0.15 | -0.12 -0.13 -0.13 -0.08 | 0.19 |
| `adapt_30m_5g` | 5 of 5 | 50.01 49.90 50.14 49.81 | 50.10 49.96 50.18 49.93 | -0.22 -0.15 -0.19 -0.24 | -0.13 -0.09 -0.15 -0.12 | 0.18 |
| `adapt_55m_5g` | 5 of 5 | 47.53 47.11 47.54 47.07 | 47.54 47.17 47.60 47.11 | -0.10 -0.18 -0.11 -0.18 | -0.09 -0.12 -0.05 -0.14 | 0.13 |
| `adapt_100m_5g` | 5 of 5 | 41.35 40.64 41.63 40.52 | 41.37 40.66 41.70 40.59 | -0.14 -0.10 -0.23 -0.18 | -0.12 -0.08 -0.16 -0.11 | 0.12 |
| `adapt_30m_2g5` | 5 of 5 | 51.01 50.87 51.05 50.78 | 51.07 50.93 51.09 50.88 | -0.25 -0.28 -0.29 -0.34 | -0.19 -0.22 -0.25 -0.24 | 0.15 |
| `adapt_55m_2g5` | 5 of 5 | 48.99 48.83 49.18 48.80 | 49.07 48.86 49.20 48.82 | -0.31 -0.20 -0.24 -0.17 | -0.23 -0.17 -0.22 -0.15 | 0.15 |
| `adapt_100m_2g5` | 5 of 5 | 45.20 44.73 45.47 44.67 | 45.23 44.77 45.49 44.71 | -0.12 -0.13 -0.12 -0.19 | -0.09 -0.09 -0.10 -0.15 | 0.07 |
| `adapt_30m_5g_ap` | 5 of 5 | 50.06 49.93 50.16 49.85 | 50.12 49.99 50.23 49.95 | -0.18 -0.15 -0.19 -0.20 | -0.12 -0.09 -0.12 -0.10 | 0.18 |
| `adapt_55m_5g_ap` | 5 of 5 | 47.36 47.01 47.48 46.99 | 47.43 47.06 47.56 47.04 | -0.16 -0.19 -0.18 -0.15 | -0.09 -0.14 -0.10 -0.10 | 0.15 |
| `adapt_100m_5g_ap` | 5 of 5 | 41.23 40.50 41.58 40.47 | 41.27 40.54 41.60 40.50 | -0.15 -0.18 -0.09 -0.09 | -0.11 -0.14 -0.07 -0.06 | 0.10 |
| `adapt_30m_2g5_ap` | 5 of 5 | 50.92 50.78 51.03 50.78 | 50.99 50.87 51.09 50.82 | -0.28 -0.32 -0.26 -0.30 | -0.21 -0.23 -0.20 -0.26 | 0.17 |
| `adapt_55m_2g5_ap` | 5 of 5 | 48.98 48.75 49.14 48.76 | 49.03 48.80 49.20 48.78 | -0.24 -0.22 -0.21 -0.17 | -0.19 -0.17 -0.15 -0.15 | 0.12 |
| `adapt_100m_2g5_ap` | 5 of 5 | 45.03 44.57 45.33 44.54 | 45.10 44.62 45.40 44.60 | -0.22 -0.18 -0.20 -0.17 | -0.15 -0.13 -0.13 -0.11 | 0.14 |


The table below lists synthesis and slow-corner timing at 2.5 ns, full
build (synthesis and static timing with ideal clocks and 500 ps port budgets,
before placement). Per-pair units are one pair. The SDC column tells which
synthesis constraints the run was taken under. The present SDC
(`syn/constraint.sdc`) takes 60 ps of setup and 20 ps of hold uncertainty,
drives every input through a `BUFx2_ASAP7_75t_R` cell, loads every output
with 10 fF and excludes paths from `rst_ni` only where they end at the
asynchronous pins of registers. The earlier SDC had no uncertainty, drive or
load and excluded every path from `rst_ni`.

| Unit | Cells | Worst setup slack | Worst path | SDC | Make target |
|------|-------|-------------------|------------|-----|-------------|
| `dk_echo` (one pair, 256 taps, with its update logic) | 807,557 | +290 ps | `adapt_i` to a coefficient register | earlier | `make synth` |
| `dk_next` (one pair, three 64-tap cancellers) | 608,916 | +242 ps | `ctrl_i` (rate) to a product register | earlier | `make syn-next` |
| `dk_ffe` (one pair, with its update logic, preconditioner and presets) | 359,015 | +218 ps | a preconditioner pass register to the next pass | present | `make syn-ffe` |
| `dk_thp` (whole, four pairs) | 914,188 | +108 ps | an X register (fed-back output) of pair 2 to a product register | present | `make syn-thp THP_TOP=dk_thp` |
| `dk_thp_pair` (one pair's precoder) | 257,521 | +238 ps | `level_i` to the level-term register of lane 1 (the recursion loop +365 ps) | present | `make syn-thp` |
| `dk_dfe` (one pair, with presets and the gain measure) | 57,241 | +419 ps | `ffe_valid_i` to a head register of the feedback tree | present | `make syn-dfe` |
| `dk_timing` | 41,892 | +211 ps | `tim_y_i` to a detector product register | present | `make syn-timing` |
| `dk_super` (with the recovery part, the export guard and the export abort on a flush) | 15,396 | +804 ps | `rec_cfg_i` (recovery configuration) to a margin count register | present | `make syn-super` |
| `dk_regs` (with the diagnostic registers) | 21,114 | +1,298 ps | `paddr_i` to the address register of the coefficient window | present | `make syn-regs` |
| `dk_rxcond` (one pair) | 7,141 | +210 ps | `cfg_i` (DC shift) to the DC loop accumulator | present | `make syn-rxcond` |
| `dk_slicer` (one pair) | 4,789 | +1,030 ps | the MSE accumulator through its adder | present | `make syn-slicer` |
| `dk_ckpt` (with two `fakeram7_2048x39` macros and the diagnostic reads) | 2,487 | +1,423 ps | `run_i` to the bank address register of the rollback reads | present | `make syn-ckpt` |
| `dk_diag` | 9,344 | +931 ps | multiplier index register to the product register | present | `make syn-diag` |

Counting the per-pair units four times and `dk_thp` whole, the units above
add up to about 8.4 million cells, two thirds of them in `dk_echo` and
`dk_next`, far beyond what the stock flow places and routes on these
machines (Known Issues). `make synth` runs every unit at full size in both
builds from the same config and SDC. The rows other than that of `dk_echo`
come from runs of one unit each (`make syn-<unit>`). The Yosys step of the
whole `dk_thp` took 1 h 4 min on one core with a peak of 4.2 GB.

The two rows taken under the earlier SDC were not run again, because each
of these units takes hours in technology mapping. They also come from
earlier RTL. The `dk_echo` row is from a `make synth` run of an earlier
release, made before the carry-save reducer and the round-robin checker
became shared modules and before the saturation events of the cancellers
left from a register. The reducer was proven equal to the old trees by
induction, and the checker is not synthesized. A `make syn-echo` run on the
RTL with the cable diagnostics was stopped after about two hours in
technology mapping. The `dk_next` row comes from the RTL of release 1.0.

The replica trees alone (`dk_canc_fir`, full build) give 45,710 cells at
+498 ps with 16 taps and 176,228 cells at +314 ps with 64 taps under the
present SDC, both from `ctrl_i` (rate) to a product register
(`make syn-canc_fir UNIT_TAPS=16`, `UNIT_TAPS=64`).

The table below lists the ap build of every unit, each from one run of the
same flow under the present SDC.

| Unit, ap build | Cells | Worst setup slack | Worst path | Make target |
|----------------|-------|-------------------|------------|-------------|
| `dk_echo` (one pair, 128 taps, with its update logic) | 238,262 | +403 ps | `ctrl_i` (rate) to a product register | `make syn-echo UNIT_AP=1` |
| `dk_next` (one pair, three 32-tap cancellers) | 177,632 | +372 ps | `ctrl_i` (rate) to a product register | `make syn-next UNIT_AP=1` |
| `dk_ffe` (one pair, with its update logic, preconditioner and presets) | 230,345 | +363 ps | the step shift register through the step and the tap write to a tap register | `make syn-ffe UNIT_AP=1` |
| `dk_thp` (whole, four pairs) | 553,525 | +513 ps | an X register (fed-back output) of pair 1 to a product register | `make syn-thp THP_TOP=dk_thp THP_AP=1` |
| `dk_dfe` (one pair) | 37,799 | +570 ps | `ffe_valid_i` to a head register of the feedback tree | `make syn-dfe UNIT_AP=1` |
| `dk_timing` | 32,118 | +301 ps | `tim_d_i` to a detector product register | `make syn-timing UNIT_AP=1` |
| `dk_super` | 15,903 | +807 ps | `rec_cfg_i` (recovery configuration) to the probation timer | `make syn-super UNIT_AP=1` |
| `dk_regs` | 21,278 | +1,317 ps | `mse_i` to the read data register | `make syn-regs UNIT_AP=1` |
| `dk_rxcond` (one pair) | 4,776 | +672 ps | `cfg_i` (DC shift) to the DC loop accumulator | `make syn-rxcond UNIT_AP=1` |
| `dk_slicer` (one pair) | 2,480 | +1,400 ps | the slicer error register to the error square register | `make syn-slicer UNIT_AP=1` |
| `dk_ckpt` | 2,464 | +1,397 ps | `apb_req_i` to the bank address register of the rollback reads | `make syn-ckpt UNIT_AP=1` |
| `dk_diag` | 9,166 | +936 ps | multiplier index register to the product register | `make syn-diag UNIT_AP=1` |

The paths from `run_i` to `tx_ready_o`, to `ld_ready_o` and through the
symbol strobe of the precoder are timed only in the whole `dk_thp`. The
table below gives their slack in both builds, which
`make syn-thp THP_TOP=dk_thp` and `make syn-thp THP_TOP=dk_thp THP_AP=1`
report after the worst endpoints.

| Path from `run_i` | Full build | Ap build |
|-------------------|------------|----------|
| to `tx_ready_o` | +1,365 ps | +1,368 ps |
| to `ld_ready_o` | +1,374 ps | +1,372 ps |
| through the strobe to the stage-1 registers | +1,667 ps | +1,634 ps |
| to any register (a register of a preparation engine, through the load handshake) | +889 ps | +1,070 ps |

## Cable diagnostics

The table below gives the reach of a scan with the reset settings, for a
hybrid peak at tap 8 (Interface Specification, section 16.1).

| Build | Rate | Metres per tap | First scanned tap | Last tap | Reach |
|-------|------|----------------|-------------------|----------|-------|
| full  | 10G  | 0.127 | 23 (1.9 m) | 255 | 31.5 m |
| full  | 5G   | 0.255 | 16 (2.0 m) | 255 | 62.9 m |
| full  | 2.5G | 0.510 | 13 (2.5 m) | 255 | 125.9 m |
| ap    | 5G   | 0.255 | 16 (2.0 m) | 127 | 30.3 m |
| ap    | 2.5G | 0.510 | 13 (2.5 m) | 127 | 60.6 m |

The top-level tests train the echo cancellers in QUIET with a silent
partner on fault cases of the channel generator (`dv/py/chan_gen.py
--faults`, one fault per pair over the 30 m case), then scan the four
pairs with the reset settings. The expected class and distance come from
the true fault position that the generator writes into each case. The
table below lists the results with the make target that measured each.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Opens, shorts, 120 and 80 ohm sections across each rate's reach, both builds (`diag_<rate>_a`, `diag_<rate>_b`) | class exact and distance within tolerance for every fault, `TAIL` on the fault at the first scanned tap and `CUT` on the open at the reach limit | class exact, distance within one tap plus 3 % | `make test` |
| Terminated 30, 55 and 100 m channels (`diag_normal_*`) | no reflection on every pair | no reflection | `make test` |
| Same fault in QUIET and in DATA at different `GA` (`diag_live_10g`, `diag_live_5g_ap`) | same class, distances within tolerance | same class and distance | `make test` |
| Pair sampled 2 symbols late and one 1.7 symbols early (`diag_2g5_b`) | distance within tolerance | within tolerance | `make test` |
| Echo tap error after the 48,000 QCAN symbols of the scan tests, fault cases `b`, every rate of both builds (`diag_quiet_settle_<rate>`) | at most 0.05 of the mismatch threshold of the tap's segment; largest error 20.4 to 38.4 at unit gain, 2.5G of the full build above its limit of 18.3 (known failure) | none in the requirements, test limits 0.10 of the segment's and of the smallest threshold | `make test-long` |
| Threshold margins per segment on the ideal echo taps, 1 m sections, opens and shorts every half tap | smallest section peak 0.75 to 1.09 of the mismatch threshold over the rate sets, 0.4 to 6.1 % of the sections missed in 11 of the 40 segments; fault threshold at least 2.17 times the largest section peak, smallest open or short peak at least 1.55 times the fault threshold (Known Issues) | none in the requirements | `make diag-margin` |
| Aborts by each cause, start while busy, flushes around the end of a scan, collisions with APB reads, snapshot and rollback, reset in mid-scan (`diag_abort_*`, `diag_start_*`, `diag_flush_end`, `diag_*_collision`, `diag_reset_midscan`, `diag_random`, both builds) | pass, every output equal to the bit-exact model in every cycle; the rollback and the snapshot keep their cycles | as the Interface Specification, sections 14.1 and 16 | `make test` |

## Layout

Each unit is placed and routed on its own by the stock OpenROAD flow for
ASAP7 at 2,500 ps, from one config (`syn/pnr/config.mk`, the unit chosen by
`UNIT`) and one SDC (`syn/pnr/constraint.sdc`). `UNIT_AP=1` selects the ap
build (`make pnr-<unit> UNIT_AP=1`, `make pnr UNIT_AP=1`). Its runs have a
folder of their own (`ap/<unit>` in the layout folder) and the design name
`dk_<unit>_ap`, so they never share a folder with the full build.

The SDC contains the following constraints, and no timing exception:

- A clock uncertainty of 60 ps for setup and 20 ps for hold. The clock
  comes from the PLL with at most 40 ps of period jitter (Interface
  Specification, section 1), and 20 ps is kept as margin for on-chip
  variation. Launch and capture of a hold check share one edge, so the
  jitter drops out of hold.
- A `BUFx2_ASAP7_75t_R` driving every input but the clock, standing for the
  end of the wire from the driving register.
- A load of 10 fF on every output, about 55 um of signal wire and the D pin
  of the register at its end.
- Separate minimum and maximum input and output delays on every port, each
  with its reason in the SDC.

Setup and hold are analysed and repaired at the slow (WC) and fast (BC)
corners together. A step after the flow's final report (`syn/pnr/final.tcl`)
writes the worst setup and hold slack of each corner, the cells and area
without physical-only cells, the count of signal nets without a routed wire
and, read back from the timer with `write_sdc`, the setup and hold clock
uncertainty in force and the counts of inputs without a driving cell and
outputs without a load. `syn/pnr_report.py` reads that report and the
router's DRC report, prints one line per unit with its build and fails on a
missing report, an unparsed or missing line, a negative slack, a DRC
violation, an unrouted net, a zero clock uncertainty or a port without its
driving cell or load.

`make gl-reset-<unit>` loads the routed netlist of a unit (or its
synthesized netlist from `make syn-<unit>`, at the layout size if there is
one) of the build that `UNIT_AP` selects into Icarus with the ASAP7 cell
models and no delays. Every flop starts at X. The testbench drives known
random inputs, holds reset for 8 cycles, releases it and checks that the
control outputs listed in `dv/gl/control.txt` (valid, mode, flags, events,
requests, state and status) are known in reset and over the 64 cycles
after it. The precoder pair has no
control output, so its two code outputs are checked instead.

Per-pair units are laid out as one pair. The cancellers and the precoder
pair do not fit the machines at full size (252,000 to 808,000 cells), so
they are laid out with fewer taps, set by parameters whose defaults give the
full size. The table below gives the layout size of every unit and the
parameters that `syn/pnr/config.mk` sets in each build. The ap build has
one lane where the full build has two. `dk_ffe_lms` has neither a build
nor a lane parameter and is the same logic in both builds. Every ap size
elaborates with Yosys and `read_slang` from the layout sources.

| Unit | Layout size | Parameters, full build | Parameters, ap build |
|------|-------------|------------------------|----------------------|
| `dk_rxcond`, `dk_slicer` | One pair | `ApBuild 0` | `ApBuild 1` |
| `dk_timing`, `dk_regs`, `dk_super`, `dk_diag` | Whole unit | `ApBuild 0` | `ApBuild 1` |
| `dk_ckpt` | With its two `fakeram7_2048x39` macros | `ApBuild 0` | `ApBuild 1` |
| `dk_echo` | One pair, 8 taps | `ApBuild 0 EchoTaps 8` | `ApBuild 1 EchoTaps 8` |
| `dk_next` | One pair, one 8-tap canceller of the three, on a history as long as its window | `ApBuild 0 NextTaps 8 EchoTaps 8 Cancellers 1` | `ApBuild 1 NextTaps 8 EchoTaps 8 Cancellers 1` |
| `dk_thp_pair` | One pair's precoder recursion and output stages, 4 taps | `Lanes 2 Taps 4` | `Lanes 1 Taps 4` |
| `dk_dfe` | One pair, 22 taps | `ApBuild 0 Taps 22` | `ApBuild 1 Taps 22` |
| `dk_ffe` | One pair, 8 taps, synthesized only | `ApBuild 0 Taps 8` | `ApBuild 1 Taps 8` |
| `dk_ffe_filt` | Filter datapath of one pair, 8 taps | `Lanes 2 Taps 8` | `Lanes 1 Taps 8` |
| `dk_ffe_grad` | Regressor delay, error products and lane sum of the update of one pair, 8 taps | `Lanes 2 Taps 8` | `Lanes 1 Taps 8` |
| `dk_ffe_lms` | Update tags and the four preconditioner passes of one pair, 8 taps | `Taps 8` | `Taps 8` |
| `dk_ffe_coef` | Taps, presets, bus port, error window, step with its rounding and saturating tap write, saturation event and main-tap measure of one pair, 8 taps | `Lanes 2 Taps 8` | `Lanes 1 Taps 8` |
| `dk_ffe_adjoint` | Adjoint error path of one pair, 8 taps | `Lanes 2 Taps 8` | `Lanes 1 Taps 8` |

A reduced size has the register stages and control logic of the full size.
Each replica tree keeps its three register stages, with 4 levels of 3:2
compressors between them at 8 taps against 13 at 256 taps and 10 at 64
taps. The update keeps eight round-robin blocks, each now of one tap, and
the regressor read keeps its block and offset multiplexers over the history
of the largest update offset. The error sequencing, the saturation and event
logic and the bus port are unchanged. The following differences remain:

- A set of 8 taps fills only part of its address stride, so the bus decode
  gains a tap range compare that the full sizes do not need.
- The rate select and the update controls drive far fewer loads, so the
  fan-out paths are shorter than at full size.
- `dk_next` keeps one canceller, because three of 8 taps (the fewest the
  round robin allows) synthesize to 87,742 cells. Its set decode then
  compares against one set, and its saturation event takes one flag instead
  of three.
- The precoder pair keeps the loop, the level terms, the accumulator taps
  of two products and of one and the output stages, with 4 accumulator taps
  instead of 48. The shadow set and the preparation engine stay in `dk_thp`
  and are not in the pair.
- `dk_dfe` keeps 22 of its 48 taps. The feedback tree, the candidate
  selection across the lanes, the update with its saturation, the gain
  measure, the presets with the `b1` latch and the bus port keep the
  register stages of the full size. The carry-save trees of the older taps
  reduce 20 and 19 operands instead of 46 and 45, with 7 and 6 levels of
  3:2 compressors instead of 9, so the slack into the head registers of the
  layout does not stand for the deeper tree of the full size. The bus map
  keeps its full ranges, and tap and preset words 23 to 48 of a pair give no
  hit. The update window keeps its 24 vectors.
- `dk_ffe` keeps 8 of its 24 taps with every stage of the full size: the
  product, group, half and result stages with the modulo path, the update
  with its annealed step and four preconditioner passes, the adjoint, the
  presets, the main-tap measure and the bus port. Each half of the adder
  tree sums one group of four products instead of three, and the adjoint
  tree takes 9 operands instead of 25. The adjoint window, the flag window
  and the output pipeline keep their full length, because the cancellers
  expect the adjoint error at the full-size latency. At 124,084 cells, about
  15,000 a tap, the unit still does not fit these machines, so it is
  synthesized and simulated at this size and laid out in parts.

`dk_ffe` consists of five parts, each with a layout size of its own at the
8 taps of the unit: the filter datapath (`dk_ffe_filt`), the regressor,
error products and lane sum of the update (`dk_ffe_grad`), the update tags
and preconditioner passes (`dk_ffe_lms`), the taps with their presets, bus
port, error window and tap write (`dk_ffe_coef`, whose step, rounding and
saturating write sit in `dk_ffe_step`), and the adjoint error path
(`dk_ffe_adjoint`). The split leaves the flattened Yosys elaboration of
`dk_dsp` unchanged in both builds, with the same count of every cell type
and width (167,183 cells in the full build, 108,107 in the ap build). The
taps, the lane sum, the stage enables, tags and last pass of
the update, the saturation flag of the filter and the clamp of the adjoint
leave their parts from registers. The error window flag is the OR of the
slicer flags with the window count, so it passes from `dk_ffe_coef` into
`dk_ffe_lms` and `dk_ffe_adjoint` without a register. The SDC budgets that
path as a port class of its own, given in the table below.

| Port | Part | Maximum delay | Minimum delay |
|------|------|---------------|---------------|
| `window_o` (output) | `dk_ffe_coef` | 1,000 ps | -20 ps |
| `err_window_flag_i` (input) | `dk_ffe_lms`, `dk_ffe_adjoint` | 1,500 ps | 20 ps |

Together with the 500 ps input budget of the slicer flags, this gives the
OR in `dk_ffe_coef` 1,000 ps and each receiving part 1,000 ps up to its
product tag register.

The table below gives the rule that each size parameter must meet.
Elaboration stops with an error on a value that breaks it.

| Parameter | Unit | Rule |
|-----------|------|------|
| `EchoTaps` | `dk_echo` | A power of two, at least 8, so every round-robin block holds whole taps |
| `NextTaps` | `dk_next` | A power of two, at least 8 |
| `EchoTaps` | `dk_next` | At least `NextTaps`, so the histories cover the largest update window |
| `Cancellers` | `dk_next` | 1 to 3 |
| `Taps` | `dk_thp_pair` | At least twice `Lanes` |
| `Taps` | `dk_dfe` | From twice the lane count to 48 |
| `Taps` | `dk_ffe` | A multiple of 8 from 8 to 24 |
| `Taps` | `dk_ffe_filt` | A multiple of 8 |
| `Taps` | `dk_ffe_coef` | From 8 to 24 |

The table below lists synthesis and slow-corner timing of the reduced units
at their layout size, from the layout config and its present SDC, whose
maximum port delays equal the 500 ps budgets of the synthesis tables above
and which takes the same uncertainty, drive and load as the present
synthesis SDC. The layout SDC has no exception for the reset, and synthesis
leaves the reset net unbuffered behind the `BUFx2_ASAP7_75t_R` cell that
drives `rst_ni`, so the recovery checks at the asynchronous pins fail
before placement in six of the ten units. Those checks form their own path
group and are listed apart from the worst setup slack of the clocked paths.

| Unit, layout size | Cells | Worst recovery slack (`rst_ni`) | Worst setup slack | Worst path | Make target |
|-------------------|-------|---------------------------------|-------------------|------------|-------------|
| `dk_echo`, 8 taps | 35,169 | -1,219 ps | +501 ps | `ctrl_i` (rate) to a product register | `make syn-echo UNIT_LAYOUT=1` |
| `dk_next`, one 8-tap canceller | 29,980 | +1,100 ps | +488 ps | `ctrl_i` (rate) to a product register | `make syn-next UNIT_LAYOUT=1` |
| `dk_thp_pair`, 4 taps | 35,559 | +485 ps | +390 ps | `level_i` to the level-term register of lane 1 (the recursion loop +465 ps) | `make syn-thp_pair UNIT_LAYOUT=1` |
| `dk_dfe`, 22 taps | 31,140 | -2,810 ps | +633 ps | `ffe_valid_i` to a head register of the feedback tree | `make syn-dfe UNIT_LAYOUT=1` |
| `dk_ffe`, 8 taps | 123,285 | -10,391 ps | +359 ps | a preconditioner pass register to the next pass | `make syn-ffe UNIT_LAYOUT=1` |
| `dk_ffe_filt`, 8 taps | 43,648 | -1,465 ps | +336 ps | `coef_i` (the taps from `dk_ffe_coef`) to a product register | `make syn-ffe_filt UNIT_LAYOUT=1` |
| `dk_ffe_grad`, 8 taps | 29,598 | -1,478 ps | +990 ps | an error register to a product register | `make syn-ffe_grad UNIT_LAYOUT=1` |
| `dk_ffe_lms`, 8 taps | 20,337 | -858 ps | +878 ps | `err_window_flag_i` (the window flag from `dk_ffe_coef`) to the product tag register | `make syn-ffe_lms UNIT_LAYOUT=1` |
| `dk_ffe_coef`, 8 taps | 11,533 | +271 ps | +726 ps | `grad_i` (the last pass from `dk_ffe_lms`) through the tap write to a tap register | `make syn-ffe_coef UNIT_LAYOUT=1` |
| `dk_ffe_adjoint`, 8 taps | 27,913 | +996 ps | +698 ps | `coef_i` (the taps from `dk_ffe_coef`) to a product register | `make syn-ffe_adjoint UNIT_LAYOUT=1` |

Under the layout SDC before it gained the uncertainty, drive and load,
`dk_dfe` gave 28,417 cells at 20 taps, 33,635 at 24 and 37,922 at 28,
`dk_next` with three 8-tap cancellers gave 87,742 cells at +536 ps and
`dk_thp_pair` with 8 taps 56,194 cells at +292 ps. These sizes were not run
again.

The table below lists the units laid out under the present SDC from the
RTL of this release, with slack in ps and area in um2 of standard cells and
macros, as printed by `syn/pnr_report.py`. Every run had the 60 ps setup
and 20 ps hold uncertainty in force, with no input left without its driving
cell and no output without its load. `make gl-reset-<unit>` passed on the
routed netlist of each, with `UNIT_AP=1` for the ap build. The testbench
drives the `run_i` input of `dk_ckpt` and `dk_timing` with the reset, as the
register copy in the reset synchronizer does.

| Unit | Build | Size | Cells | Area | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Make target |
|------|-------|------|-------|------|--------|--------|--------|--------|-----|----------|-------------|
| `dk_ckpt` | full | two banks | 3,617 | 7,207.1 | +1,123.7 | +64.1 | +1,576.6 | +14.2 | 0 | 0 | `make pnr-ckpt` |
| `dk_ckpt` | ap | two banks | 3,642 | 7,210.0 | +1,094.3 | +64.5 | +1,576.8 | +8.4 | 0 | 0 | `make pnr-ckpt UNIT_AP=1` |
| `dk_slicer` | full | one pair | 5,184 | 645.2 | +849.9 | +37.4 | +1,695.3 | +8.2 | 0 | 0 | `make pnr-slicer` |
| `dk_slicer` | ap | one pair | 2,650 | 335.7 | +1,144.5 | +15.5 | +1,727.9 | +3.7 | 0 | 0 | `make pnr-slicer UNIT_AP=1` |
| `dk_rxcond` | full | one pair | 7,557 | 940.5 | +140.7 | +23.1 | +1,128.4 | +5.7 | 0 | 0 | `make pnr-rxcond` |
| `dk_rxcond` | ap | one pair | 5,256 | 640.2 | +373.2 | +25.3 | +1,246.1 | +3.4 | 0 | 0 | `make pnr-rxcond UNIT_AP=1` |
| `dk_timing` | full | whole | 43,559 | 5,097.5 | +52.7 | +47.5 | +1,091.6 | +9.7 | 0 | 0 | `make pnr-timing` |
| `dk_timing` | ap | whole | 33,046 | 3,824.4 | +43.4 | +47.4 | +1,136.2 | +7.1 | 0 | 0 | `make pnr-timing UNIT_AP=1` |
| `dk_regs` | full | whole | 23,842 | 3,096.3 | +463.6 | +47.8 | +1,258.0 | +11.2 | 0 | 0 | `make pnr-regs` |

The worst setup path of `dk_timing` at WC starts at a registered shift of
the loop (`kp_shift_q` in the full build, `ko_shift_q` in the ap build) and
ends at a phase register in the full build and at a timing loss event
register in the ap build. That of `dk_rxcond` runs from `cfg_i` to the DC
loop accumulator in both builds.

Units that have not been laid out under the present SDC, in one build or
in both, are listed in `doc/known_issues.rst` with their figures under the
earlier SDC, which had no clock uncertainty, driving cell or load.

`dk_ckpt` is laid out on a 96 by 190 um die, with its two banks facing each
other across a channel that holds the cells and the pins. `clk_i` and both
bank clock pins sit at the foot of the channel, and one clock tree serves
the registers and the banks with no delay buffers in front of the bank
clock pins. Every input has a 20 ps minimum delay against the ideal clock,
so the hold repair must make up each register's clock latency. On a square
core the latency came to 342 ps, and the repair stopped at the flow's
buffer limit with -91.2 ps left. The unit's pins lie along 42 um of one
edge, which the floorplan of the whole block must allow. The ap build has
the same ports and banks, so it takes the same floorplan.

`dk_diag` takes most of its 1,377 registers straight from its ports (the
register sets, `GA`, the mode and the bus answers), and 633 of them must be
held for the whole clock latency of about 160 ps at WC. This needs about
2,520 hold buffers, just over the 20 % of the cell count that the flow's
repair after the clock tree may insert. The flow stopped there with
-10.4 ps left, so for this unit the repair runs in a hook after the clock
tree with a limit of 40 % (`syn/pnr/cts_repair.tcl`), in both builds.

`dk_super` reads the DFE taps of every pair, so its 4,105 ports need a die
perimeter of about 394 um, four times that of a square core at the usual
utilization for its cells. It is laid out at 10 % utilization.

`make gl-reset-<unit>` passed on the synthesized netlists of `dk_ffe_filt`
and `dk_ffe_adjoint`, of `dk_regs` with the diagnostics and of `dk_super`
from the RTL before the reset copy `run_i`. It has not been run on
`dk_ffe_grad`, `dk_ffe_lms` and the present `dk_ffe_coef`.

The runs of `make gl-top` and `make gl-unit-<unit>` below took the routed
netlists of the earlier SDC and have not been repeated on the present
layouts.

`make gl-top` runs top-level tests with unit netlists in place of their RTL
(`dv/gl/top.sh`). It takes the routed netlist of each of `dk_regs`,
`dk_super`, `dk_ckpt`, `dk_diag`, `dk_timing`, `dk_rxcond` and `dk_slicer`, or its
synthesized netlist where there is no layout, turns the ASAP7 cells into
logic with the cell functions of the Liberty files, wraps it in the RTL port
list and builds the full-build harness, which compares every output with the
bit-exact model as in `make test`. It runs `data_30m_10g` and
`ffe_divergence` by default. Both passed with the routed netlists of the
six units before `dk_diag`. They passed again with the routed netlists of
`dk_diag` and `dk_ckpt` and the synthesized netlists of the other five,
whose layouts were not on the machine or not finished, and on the same
harness `diag_10g_a`, `diag_abort_mode` and `diag_apb_collision` passed as
well. The harness build took 52 minutes on two shared cores with a peak of
3.3 GB.

`make gl-unit-<unit>` runs one test of a datapath unit at its layout size in
a bench of its own (`dv/gl/<unit>`), on its routed netlist, or on its
synthesized netlist at that size where there is no layout. The cells become
logic in the same way, and every bench computes its expected values from the
Interface Specification and fails on a missing netlist. The table below lists
the runs. A copy of each netlist with one cell output inverted failed its
bench, so the netlists are in the compared path. For the parts of `dk_ffe`
the inverted cell drove a bit of the adjoint error, and the bench reported
10,912 failures.

| Unit | Netlist | Stimulus and checks | Result | Make target |
|------|---------|---------------------|--------|-------------|
| `dk_echo`, 8 taps | routed | taps over the coefficient bus, random PAM16 codes at 10G, 5G and 2.5G with a flush between rates, two QUIET adaptation stretches; every canceller output, saturation event, history word and bus read | 8,287 vectors, 4,833 updates, pass | `make gl-unit-echo` |
| `dk_next`, one 8-tap canceller | routed | the same for the replica | 8,283 vectors, 4,826 updates, pass | `make gl-unit-next` |
| `dk_dfe`, 22 taps | synthesized and routed, one run each | summing point, decisions, update with its flag window and saturation, events, gain blocks, presets with the `b1` latch, bus reads, every output every cycle | 60,001 checks, pass | `make gl-unit-dfe` |
| `dk_ffe`, 8 taps | synthesized, whole, as the three parts of its earlier split and as its five parts, each set of parts joined by the RTL of `dk_ffe`, one run each | outputs, adjoint errors, saturation, main-tap flag and bus reads over 20,000 cycles with preconditioned updates and preset starts | 16,401 vectors, 10,527 updates, pass | `make gl-unit-ffe`, `make gl-unit-ffe GL_PARTS=1` |
| `dk_thp_pair`, 4 taps | synthesized and routed, one run each | four coefficient sets, 7,628 vectors at the 10G, 5G and 2.5G spacing; both codes of every vector against the recursion | 30,512 checks, pass | `make gl-unit-thp_pair` |
