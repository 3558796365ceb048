# Disko-DSP

Disko-DSP is the digital signal processor between the converters and the PCS
of a four-pair NBASE-T copper PHY (10GBASE-T, 5GBASE-T, 2.5GBASE-T). Each pair
precodes PAM16 with the link partner's Tomlinson-Harashima coefficients,
cancels its own echo and the near-end crosstalk of the other three pairs,
equalizes the cable and slices PAM16 decisions. A timing loop drives one phase
word per pair. The block runs on one 400 MHz clock and is written in
SystemVerilog for ASAP7.

```
              tx idx    +--------+  DAC codes                              dac_data_o
  PCS ----------------->| dk_thp |---------+------------------------------------------> AFE
      load stream ----->|        |         | transmit history
                        +--------+         v
                                 +---------+   +---------+
                                 | dk_echo |<--| dk_next |<-- other pairs' histories
                                 +---------+   +---------+
                                      | replicas, subtraction
  ADC  +-----------+  S               v          C   +--------+  +-----------+  soft, decision
  ---->| dk_rxcond |-------------->( - )------------>| dk_ffe |->| dk_slicer |---------------> PCS
       +-----------+                                 +--------+  +-----------+
            ^  BLW error                                               |  error, y, d, flags
            +----------------------------------------------------------+
       +-----------+  phase_o                                          |
  AFE <| dk_timing |<--------------------------------------------------+
       +-----------+
       +-----------+  coefficient bus to every holder, configuration, statistics
  APB <>| dk_regs  |
       +-----------+
```

## Features

The table below lists the two builds, selected by the top-level parameter
`ApBuild`.

| Build | Rates | Symbols per strobe | Echo taps | NEXT taps | FFE taps | Precoder taps |
|-------|-------|--------------------|-----------|-----------|----------|---------------|
| full  | 10G, 5G, 2.5G | 2 | 256 | 3 x 64 | 24 | 48 |
| ap    | 5G, 2.5G      | 1 | 128 | 3 x 32 | 24 | 48 |

Built in this release:

- Transmit: PAM16 and PAM2 mapping, a 48-tap Tomlinson-Harashima precoder in
  one-step look-ahead form with fold-count candidate selection, a shadow
  coefficient set loaded from the load stream or the coefficient bus, and
  per-rate DAC delay.
- Receive: ADC capture with missing and off-strobe detection, clip and impulse
  flags, digital AGC, DC and baseline-wander loops, echo and NEXT cancellers in
  pipelined carry-save trees, a 24-tap FFE with a modulo-32 path to the slicer,
  the modulo-PAM16 and PAM2 slicers, MSE and SNR margin.
- Timing: symbol strobe for every rate, Mueller-Muller detectors on unfolded
  values, a common second-order loop with per-pair offsets, circular phase
  words and timing-loss detection.
- APB4 registers with shadowed step sizes, an indirect coefficient window,
  statistics counters and interrupts. The C header is `include/dk_regs.h`.

Not built yet: LMS adaptation, the DFE and export stream, the checkpoint store
and the recovery supervisor (see `doc/known_issues.rst`).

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
| `make test` | 32 unit cases of `dk_thp` and 75 top-level tests, every output compared with the bit-exact model |
| `make test-long` | Longer runs of the same tests |
| `make mutants` | Runs the mutant table, each mutant on a copy of `rtl/` |
| `make syn-<unit>` | Synthesis and slow-corner timing of one unit, ASAP7, 2.5 ns (`thp`, `rxcond`, `ffe`, `canc_fir`, `slicer`, `timing`, `regs`) |

## Measured results

The table below lists the measured results against the targets of the
requirements, each with the make target that measured it. The SNR figures are
the range over the four pairs. The reference is the double-precision NumPy
model of the same data path (`dv/py/ref_model.py`) on the same channel.

| Result | Measured | Target | Make target |
|--------|----------|--------|-------------|
| Latency, ADC port to PCS port, 10G (`latency_10g`) | 20 clocks | at most 28 | `make test` |
| Slicer SNR 30 m 10G, noise-free | 49.08 to 49.63 dB | within 0.5 dB of the reference | `make test` |
| Slicer SNR 55 m 10G, noise-free | 43.99 to 44.88 dB | within 0.5 dB | `make test` |
| Slicer SNR 100 m 10G, noise-free | 33.28 to 35.00 dB | within 0.5 dB | `make test` |
| Slicer SNR 100 m 10G, AWGN | 30.02 to 31.64 dB | within 0.5 dB | `make test` |
| Largest SNR gap to the reference, all 30 DATA tests (rates and builds) | 0.22 dB below | at most 0.5 dB | `make test` |
| Symbol errors on the noise-free channels | 0 | 0 | `make test` |
| Echo and NEXT residual below the echo, noise-free 100 m, all rates (`canc_rates`) | 61.7 to 65.3 dB | at least 45 dB | `make test` |
| Same, including the ADC's own rounding | 43.9 to 48.8 dB | reported only | `make test` |
| Timing loop end offset from the channel's sampling phase (`tim_converge`, `tim_converge_slave`) | at most 0.13 codes | at most 2 codes | `make test` |
| Wander tracking error (`tim_wander`), 17 codes rms of wander | 1.73 to 1.77 codes rms | at most 25 % | `make test` |
| Precoder loop setup slack, one pair, full build, 2.5 ns, slow corner | +610 ps (135,604 cells) | at least 0 | `make syn-thp` |
| Same, ap build | +965 ps (76,444 cells) | at least 0 | `make syn-thp` (`THP_AP=1`) |
| Mutants of `dk_thp` | 3 killed, 1 waived as equivalent | no unwaived survivor | `make mutants` |

The table below lists the synthesis and slow-corner timing of each unit at
2.5 ns, full build, from `make syn-<unit>` (synthesis and static timing with
ideal clocks and 500 ps port budgets, before placement). `dk_canc_fir` is one
canceller's replica trees; it was run at 16 and 64 taps as a stand-in for the
256-tap echo.

| Unit | Configuration | Cells | Worst setup slack | Make target |
|------|---------------|-------|-------------------|-------------|
| `dk_thp_pair` | one pair, full build | 135,604 | +610 ps | `make syn-thp` |
| `dk_thp_pair` | one pair, ap build | 76,444 | +965 ps | `make syn-thp` (`THP_AP=1`) |
| `dk_rxcond` | one pair | 6,832 | +203 ps | `make syn-rxcond` |
| `dk_ffe` | one pair | 125,966 | +372 ps | `make syn-ffe` |
| `dk_canc_fir` | 16 taps, 2 lanes | 45,665 | +551 ps | `make syn-canc_fir` |
| `dk_canc_fir` | 64 taps, 2 lanes | 176,470 | +407 ps | `make syn-canc_fir` (`UNIT_TAPS=64`) |
| `dk_slicer` | one pair | 5,045 | +303 ps | `make syn-slicer` |
| `dk_timing` | four pairs | 38,477 | +81 ps | `make syn-timing` |
| `dk_regs` | full build | 6,396 | +1,306 ps | `make syn-regs` |

The residual including ADC rounding sets the converter's own quantization
against the echo. The canceller residual subtracts that rounding, which the
testbench knows exactly, and is the figure held against the 45 dB target.
The ap build of the receive units, the full 256-tap echo tree, the whole
`dk_thp`, placement, routing and the fast corner have not been run (see
`doc/known_issues.rst`).
