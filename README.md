# Disko-DSP

Disko-DSP is the digital signal processor between the converters and the PCS
of a four-pair NBASE-T copper PHY (10GBASE-T, 5GBASE-T, 2.5GBASE-T). Each pair
precodes PAM16 with the link partner's Tomlinson-Harashima coefficients,
cancels its own echo and the near-end crosstalk of the other three pairs,
equalizes the cable and slices PAM16 decisions. A timing loop drives one phase
word per pair. The block runs on one 400 MHz clock and is written in
SystemVerilog for ASAP7.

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
       +-----------+  coefficient bus to every holder, configuration, statistics
  APB <>| dk_regs  |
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
- Timing: symbol strobe for every rate, Mueller-Muller detectors on unfolded
  values, a common second-order loop with per-pair offsets, circular phase
  words and timing-loss detection.
- APB4 registers with shadowed step sizes, an indirect coefficient window,
  statistics counters and interrupts. The C header is `include/dk_regs.h`.

Not built yet: the checkpoint store and the recovery part of the supervisor
(see `doc/known_issues.rst`).

## Documents

| Document | Content |
|----------|---------|
| `doc/interface.rst` | Interface Specification: ports, formats, latencies, registers |
| `doc/design_review.rst` | Design review findings and their tests |
| `doc/test_plan.rst` | Test plan |
| `doc/known_issues.rst` | Known issues, missed targets, units not built |

## Running

The test command is `make lint elab mutants test`, which `.ci/run` calls
after installing what it needs.

| Target | Does |
|--------|------|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | Model self-checks, the `dk_thp` unit cases and the top-level tests, every output compared with the bit-exact model |
| `make test-long` | Longer runs of the same tests and the long adaptation runs |
| `make mutants` | Runs the mutant table, each mutant on a copy of `rtl/` |
| `make synth` | Synthesis and slow-corner timing of every unit at full size, both builds |
| `make syn-<unit>` | Synthesis and slow-corner timing of one unit, ASAP7, 2.5 ns |

## Measured results

The table below lists the measured results against the targets of the
requirements, each with the make target that measured it. The SNR figures are
the range over the four pairs. For the fixed-coefficient tests the reference
is the double-precision NumPy model of the same data path
(`dv/py/ref_model.py`); for the adaptive tests it is the NumPy model of the
same adaptive algorithm (`dv/py/adapt_model.py`), run from zero coefficients
through the same schedule on the same channel.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Latency, ADC port to PCS port, 10G (`latency_10g`) | 20 clocks | at most 28 | `make test` |
| Fixed coefficients: largest SNR gap to the reference, all 30 DATA tests | 0.21 dB below | at most 0.5 dB | `make test` |
| Fixed coefficients: echo and NEXT residual below the echo, noise-free 100 m, all rates (`canc_rates`) | 61.7 to 65.3 dB | at least 45 dB | `make test` |
| Adapted from zero, 30 m 10G, noise-free (`adapt_30m_10g`) | 43.45 to 44.40 dB, gap -0.36 to +0.12 dB | within 0.5 dB | `make test` |
| Adapted from zero, 30 m 5G and 2.5G, 55 m 5G and 2.5G, full build, noise-free and AWGN | gap -0.44 dB or better, no symbol errors | within 0.5 dB | `make test` |
| Adapted from zero, 55 m 10G | one pair 1.09 dB below (noise-free), 0.78 dB (AWGN) | within 0.5 dB | `make test` (known failure) |
| Adapted from zero, 100 m 10G | no export: blind training does not converge, also in the NumPy model | within 0.5 dB | `make test` (known failure) |
| Adapted from zero, 100 m 5G, noise-free | 29.07 to 34.07 dB, gap -0.13 dB, 6 symbol errors | within 0.5 dB, no errors | `make test` (known failure) |
| Adapted from zero, 100 m 2.5G, noise-free and AWGN | 42.56 to 43.77 dB, gap -0.28 dB or better | within 0.5 dB | `make test` |
| Echo and NEXT residual with adapted coefficients, noise-free 100 m 2.5G (`adapt_100m_2g5`) | 51.3 dB | at least 45 dB | `make test` |
| Same, with impulse bursts during adaptation (`adapt_impulse`) | 50.8 dB | at least 45 dB | `make test` |
| Precoder partner-side loss against a double-precision direct form, 100 m 10G sets, worst pair (`partner_loss`) | 0.104 dB full, 0.101 dB ap (was 0.4 to 0.5 dB) | test limit 0.1 dB | `make test-thp` (known failure) |
| Timing loop end offset from the channel's sampling phase (`tim_converge`, `tim_converge_slave`) | at most 0.13 codes | at most 2 codes | `make test` |
| Wander tracking error (`tim_wander`), 17 codes rms of wander | 1.73 to 1.77 codes rms | at most 25 % | `make test` |

The table below gives the same adaptive measurements in the ap build.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Adapted from zero, 30 m and 55 m 2.5G, 30 m 5G with AWGN | gap -0.44 dB or better, no symbol errors | within 0.5 dB | `make test` |
| Adapted from zero, 30 m 5G noise-free, 55 m 5G | one pair 0.51 to 0.61 dB below | within 0.5 dB | `make test` (known failure) |
| Adapted from zero, 100 m 5G | no export: blind training does not converge, also in the NumPy model | within 0.5 dB | `make test` (known failure) |
| Adapted from zero, 100 m 2.5G, noise-free and AWGN | 42.21 to 43.91 dB, gap -0.25 dB or better | within 0.5 dB | `make test` |
| Echo and NEXT residual with adapted coefficients, noise-free 100 m 2.5G | 50.7 dB | at least 45 dB | `make test` |


The table below lists synthesis and slow-corner timing at 2.5 ns, full
build, from `make syn-<unit>` (synthesis and static timing with ideal clocks
and 500 ps port budgets, before placement). Per-pair units are one pair.

| Unit | Cells | Worst setup slack | Worst path | Make target |
|------|-------|-------------------|------------|-------------|
| `dk_thp_pair` (one pair's precoder) | 219,333 | +98 ps | `x_q` to the look-ahead accumulator | `make syn-thp` |
| `dk_rxcond` | 7,141 | +285 ps | `cfg_i` (DC shift) to the DC state | `make syn-rxcond` |
| `dk_dfe` | 50,160 | +511 ps | `ffe_valid_i` through the feedback tree | `make syn-dfe` |
| `dk_timing` | 41,089 | +45 ps | `cfg_i` (offset shift) to the timing-loss register | `make syn-timing` |
| `dk_super` | 7,532 | +1,149 ps | `cfg_i` to the canceller step output | `make syn-super` |
| `dk_regs` | 8,050 | +1,285 ps | strobe input to the coefficient bus request | `make syn-regs` |
| `dk_ffe` (with its update logic) | about 289,000 | -107 to -111 ps (miss) | step shift input to a tap register | `make syn-ffe` |

`make synth` runs every unit at full size in both builds from the same config
and SDC. Its first run did not finish in this release: the 256-tap adaptive
`dk_echo`, `dk_next` with its three 64-tap cancellers and the whole `dk_thp`
were still in technology mapping after about 40 minutes on a shared machine,
so no full-size figures are given for them or for the ap build (see `doc/known_issues.rst`). The replica trees
alone were run at 16 and 64 taps earlier (`dk_canc_fir`: 45,665 cells at
+551 ps and 176,470 cells at +407 ps).
