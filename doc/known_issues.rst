==========================
Disko-DSP Known Issues
==========================

1 Features not built
====================

Every unit of the plan is placed in ``dk_dsp``. The table below lists what
is not built.

.. list-table:: Not built
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Effect
   * - Layout (``make pnr``)
     - ``make pnr`` and ``make pnr-<unit>`` lay out one unit at a time, in
       either build (``UNIT_AP=1`` for the ap build). The whole block is not
       laid out, and the cancellers, the precoder pair and the DFE are laid
       out at reduced tap counts (README, Layout), so their fan-out paths and
       the deeper trees of the full size are not timed after routing.
       ``dk_ffe`` is laid out in five parts at 8 taps, its smallest size
       (README, Layout). None of the five parts has been laid out yet, so the
       gate-level test of ``dk_ffe`` ran on their synthesized netlists.
       Section 6 lists the units not laid out under the present SDC.
   * - Formal proofs, parts
     - ``make formal`` proves the SECDED code, the bus arbitration, the
       export stream, the canceller tap update, the saturation logic and the
       supervisor bound (Test Plan, section 4). The DFE saturation proof
       covers taps 1 and 48 and the FFE proof 4 of the 24 taps in CI, the ap
       build of the DFE and timing loop is not proven, and the snapshot and
       rollback requesters of ``dk_ckpt`` are covered by its unit testbench
       only.

2 Failing tests
===============

Tests that fail stay in the suite and are listed in the known-failure list
(``dv/tests/known_fail.txt``) with the same reason. Each entry names one run
by the label its runner prints. A top-level run is labelled by its test
name, and in ``make test-long`` a run on a data seed carries the suffix
``.seed<n>`` and the run of ``make test`` length of a moved adaptive case the
suffix ``.short``. A case of a unit testbench is labelled
``<unit>_<build>.<case>``. A failure of any run that is not listed fails its
target, and an entry that names no run is an error. The list is the
authority, and this section groups its entries.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Runs
     - Reason
   * - ``adapt_55m_10g.seed1``, ``.seed2``, ``.seed3`` and ``.seed5``
       (``make test-long``)
     - On the design pair 1 ends 0.51 to 0.53 dB above the NumPy mean of
       its own five seeds (43.78 to 43.80 against 43.27 dB), and seed 4
       passes at 0.43 dB. One NumPy seed ends at 41.48 dB on that pair,
       while the design's five seeds span 0.10 dB. The run of ``make test``
       length (``adapt_55m_10g.short``) passes.
   * - ``train_slave_freq_10g``, ``train_slave_freq_2g5``
     - Training from reset with the preset start as a timing slave with a
       lasting 20 ppm, far beyond the residual error budget of the Interface
       Specification, section 13.2, does not export in the bit-exact model
       (run with the loop released from the TDFE entry). The tests
       ``train_slave_budget_*`` and ``train_slave_drift_*`` at the budget
       pass. The phase words run
       about 520,000 codes in TRAIN and the MSE of pair 3 diverges at 10G.
       The same happens at 2 to 10 ppm, and at 10G with ``KP_SHIFT`` 0 and
       at 0 ppm. Only 2.5G at 0 ppm passes. With echo and NEXT removed from
       the channel both rates export with no symbol error at 20 ppm, so the
       phase word that follows the error moves the echo and NEXT sampling
       (section 3.1) away from the cancellers faster than they adapt, about
       1,800 codes over TRAIN. At 10G pair 3 then still moves 55 codes in
       TRAIN against the 32 codes the trained link tolerates.
   * - ``diag_quiet_settle_2g5`` (``make test-long``)
     - In the full build at 2.5G the largest error of the scanned echo taps
       after the 48,000 QCAN symbols of the diagnostic tests is 20.4 at unit
       gain, above 18.3 (10 % of the smallest mismatch threshold of the
       rate). The error sits on tap 16 of pair 0, the peak of the short at
       4.1 m in segment 0. The test's other limit, 10 % of the threshold of
       each tap's own segment, is met with 0.03. The taps are still
       settling (the largest error falls 3.4-fold from 40,000 to 48,000
       symbols), and a longer QCAN was not tried.

3 Missed targets and open weaknesses
====================================

The table below lists the targets not met or not measured, and the
weaknesses found by probes and by reasoning.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Description
   * - Diagnostic tests on the sizing cases
     - The diagnostic tests use the same channel models and 1 m sections on
       which the reset thresholds were sized (Diagnostic threshold sizing,
       below). On the ideal taps the sections of the fault cases clear their
       mismatch threshold by 1.04 to 2.5 times and the opens and shorts
       their fault threshold by 1.7 to 3.1 times (``dv/py/diag_expect.py``),
       so passing tests say little about other cables or sampling phases.
   * - Diagnostic scans in DATA
     - ``diag_live_*`` start DATA from the case's coefficients at unit gain
       instead of training through TRAIN, and set the QUIET gain by a write
       to ``GA`` with the AGC off instead of letting the AGC settle. Each
       diagnostic test runs one noisy seed.
   * - Adaptive SNR with a data seed
     - ``make test`` runs each adaptive case on one data seed. The five-seed
       runs of ``make test-long`` cover the noise-free cases only, so the
       noisy cases have been run on one seed.
   * - DFE false lock
     - The DFE of section 12.5 learns only from its own decisions. With a
       large first post-cursor (``b1`` of 1.5) the eye starts closed, lock
       takes about 16,000 symbols, and a second stable state exists near
       ``b1 = 0.5`` with every decision one symbol late. An independent
       evaluation of the specification stayed in it for one stimulus sequence
       of 64,000 symbols. ``adapt_dfe_boundary`` passes with its fixed seed.
       The export guard rejects such a set by its main-tap rule, shown from
       a one-symbol-late preset on the 55 m 10G channel
       (``adapt_guard_late``), but without ``PRESET_EN`` the rule that
       compares ``b1`` with its preset does not apply.
   * - S2 channel not reached by training
     - ``adapt_drift`` loads an FFE with a negative real response relative to
       its cursor from the case ``ch_30m_10g_late``. Blind training on that
       channel, and on bridged-tap channels tried, ends at an FFE with a
       positive response (31 to 39 dB against 44 dB with the MMSE
       equalizer), so the case is not reached through the schedule.
   * - Export of a collapsed set
     - At 100 m 10G with ``FFE_START`` 5 the NumPy model reaches a TRAIN MSE
       below ``EXPORT_MSE`` with the FFE collapsed (combined cursor gain
       0.02), so the MSE trigger alone can export a meaningless set. The
       export guard of section 13.4 rejects it with the GAIN rule enabled
       (the reset value). With every rule disabled the trigger exports it
       as before. On the design ``adapt_guard_collapse`` (``make
       test-long``) reaches this state 107,125 strobes into TRAIN, and GAIN
       rejects it on every pair. A copy of that test with ``GAIN_EN``
       cleared failed by its bound of 218,000 strobes without a trigger, not
       by an export. The extra register write probably moves the run onto
       another path, as the trigger came 90,785 and 107,125 strobes into
       TRAIN in two versions of the test that differ by one register write
       of the reset value. The test has thus not been shown to catch an export of
       the collapsed set, and it runs one seed.
   * - Gain block and the attempt
     - The gain block of the GAIN rule is aligned neither with the training
       attempt nor with the dwell. A restart does not empty it, so the first
       block after a restart can hold symbols of the rejected set, and in the
       ap build, where the reset ``EXPORT_DWELL`` of 16,384 strobes lasts one
       block, the last complete block can begin before the dwell. With the
       reset schedule at least two blocks complete in an attempt before its
       first trigger, and no judgment of the five-seed runs of the bit-exact
       model came near a limit (1,109 to 1,219 against 864 and 1,440). In the
       five-seed runs of the design the measure at the end of TRAIN lay
       from 1,110 to 1,184. A
       schedule that the host shortens (``FFE_HOLD``, ``ANNEAL``,
       ``EXPORT_DWELL``) can judge a set by a block of the attempt before it.
   * - Timing hold in TRAIN
     - The timing loop receives no update in TSET, TDFE and the FFE anneal
       of TADP, after either start (Interface Specification, section 13.2).
       At the reset values that is 20,736 strobes from the TSET entry after a
       preset start and 12,544 after a cursor-only start. In slave mode a
       frequency offset is not tracked in that time, and the loop starts with
       the phase error it built up.
   * - Frequency error in slave training
     - A slave does not train with a lasting frequency error of more than
       about 0.1 ppm, because the phase word that follows the far-end signal
       moves the echo and NEXT sampling away from the cancellers (Interface
       Specification, section 13.2). Training through a real crystal offset
       needs a transmit clock that follows the loop, or cancellers that
       follow the phase, and neither is built. The tolerances of section 13.2
       were checked only with the bit-exact model standing in for the design,
       by a scenario that is not in the suite, with the error on the far-end
       signal alone, one noise-free seed per run: a lasting 0.1 ppm on 100 m
       2.5G full and 100 m 5G ap, 0.1 to 0.3 ppm on 30 m 10G, 10 ppm held to
       12 codes on 30 m 10G, 100 m 2.5G full and 55 m 2.5G ap exported near
       38,000 TRAIN vectors with no symbol error in DATA, while a lasting
       0.5 ppm (30 m 10G), 0.2 ppm (100 m 2.5G full) and 100 ppm held to 8
       or 16 codes (100 m 2.5G full) did not export. With the error applied
       to the echo and NEXT as well, the same scenario trained at up to
       100 ppm. The 100 m 10G case was not run, and the design itself has
       not run the scenario.
   * - Restart state
     - A restart of training keeps the timing phase and the canceller state
       of the failed attempt, so the next attempt can fall into the same
       lock (Design Review, T8). The restart limit then ends the search with
       the full-retrain request.
   * - Unsaved taps written during a snapshot
     - A window write to a DFE tap or a precoder shadow tap abandons a
       running snapshot, although neither is saved (Interface Specification,
       section 14.2). Only the preset words are exempt (Design Review, T15).
       A host that rewrites these taps often in DATA can keep the banks from
       being refreshed.
   * - Cable class of the preset
     - The block does not choose the preset. The adaptive tests write the
       preset of the channel's own length, the pair average of the MMSE
       equalizers of the same cable model, so the tests do not show how a
       host finds the class of a real cable. A preset of the wrong class is
       not detected by the guard: in the NumPy model the 30 m preset on the
       55 m 10G channel exports with ``b1`` inside the window and ends at
       39.6 to 41.1 dB instead of 43.8 to 44.6 dB.
   * - Five-seed runs of the adaptive tests
     - Every noise-free adaptive case of both builds was run on the design
       over the five data seeds of ``make test-long``, each seed alone, at
       the present register reset values (``FFE_START`` 8, ``ANNEAL`` 4,096,
       README). All 75 runs
       exported at the first trigger with no guard failure, so the guard
       rejected no correct set. 14 cases passed on every seed, and
       ``adapt_55m_10g`` failed on seeds 1, 3 and 5. On the present tree it
       fails on seed 2 as well (Failing tests). A seed that
       fails stops at the SNR check, so its symbol errors are not counted.
       The largest spread of one pair over the seeds is 0.19 dB on the
       design, against 2.41 and 2.54 dB of the NumPy model at 55 m and 30 m
       10G. The testbench draws its data from its own generator, so data
       seed 4 of the design is not the stimulus of NumPy seed 4. The noisy
       cases were not run over five seeds.
   * - Steadiness margin of the noisy 100 m 10G case
     - A version of the adaptive tests that read ``GUARD_STATUS`` once
       after TRAIN, which moves the rest of the run by a few cycles, failed
       ``adapt_100m_10g_noisy`` on the design by its steadiness check (pair
       2, standard deviation of the estimate 0.055 dB against the 0.05 dB
       that the 0.1 dB limit on two standard deviations allows). The read
       now follows the DATA window, which leaves the cycles up to the end of
       the window as they were, and the case passes (standard deviation
       0.04 dB on every pair). Passing runs of the adaptive tests show a
       standard deviation of at most 0.04 dB, so the check has little
       margin on this case, and a small change of the test's timing can
       fail it.
   * - Seed spread at 30 m and 55 m 10G
     - In the NumPy model at the register reset values, the five data seeds
       of the noise-free 30 m and 55 m 10G cases spread by 2.54 and 2.41 dB
       on pair 1, and by 0.46 dB on pair 3 at 55 m, with no symbol errors
       and no guard failure. Seed 4 is thrown at the first FFE step
       (``FFE_START`` 8) about 1,000 vectors into TADP, on a stretch of the
       PAM2 training data rich in low frequencies. The pair then retrains to
       a set whose FFE tail (taps 7 to 23) and DFE taps 1 to 17 are displaced
       together along a direction that the PAM2 error hardly resolves, and
       the floor steps pull it back by only 0.004 over 50,000 vectors, so
       the exported precoder lies 0.13 from the MMSE precoder of the pair
       against 0.01 for the other seeds. A smaller DFE step
       (``DFE_SHIFT`` 6) does not prevent this. With ``FFE_START`` 9 and
       ``ANNEAL`` 8,192 no seed is thrown (section 5). The register reset
       values of the design are unchanged, because the adaptive tests of
       ``make test`` were not run on a design with these values.
   * - Gate-level unit benches after the shared helpers
     - ``tb_gl_ffe``, ``tb_gl_dfe``, ``tb_echo`` and ``tb_next`` take their
       helpers from ``dk_tb_pkg`` and ``canc_bench.svh``. Since then all four
       have been built and run on the RTL in place of a netlist, with the same
       output as before, and ``make gl-unit-echo`` has passed on a netlist of
       ``dk_echo`` synthesized at its layout size. ``tb_gl_ffe``,
       ``tb_gl_dfe`` and ``tb_next`` have not run on a netlist since.
   * - Echo and NEXT update saturation timing
     - Every signal that goes from one unit to another leaves its unit from
       a register. The update saturation of the echo and NEXT cancellers
       passes one more OR gate before its register than before. Their ap
       build (``make syn-echo UNIT_AP=1``, ``make syn-next UNIT_AP=1``) and
       layout sizes time it, and no full-build run of ``dk_echo`` or
       ``dk_next`` has.
   * - Register values of the directed adaptive tests
     - The ``adapt_<length>m_<rate>`` tests train with every register at its
       reset value. The directed tests program the values they need, each
       with its reason in the test: ``CANC_D`` 11 in ``adapt_drift``,
       ``TIM_STEP`` in ``adapt_timing`` and ``adapt_wander``, ``IMP_CFG`` in
       ``adapt_impulse``, ``TRAIN_LIMIT`` 40 in ``adapt_train_limit``, and
       the step shifts and timers of the three-tap channels of
       ``adapt_dfe_boundary`` and ``adapt_rate_change``.
   * - Timing loop shifts and reference of ``adapt_timing``
     - ``adapt_timing`` and ``adapt_wander`` train at ``KO_SHIFT`` 2, while
       the Interface Specification, section 13.2, gives ``KO_SHIFT`` 14 for
       training. In the NumPy model with the loop closed, the 30 m 10G case
       on data seed 1 ends at 48.24 to 48.47 dB with ``KO_SHIFT`` 2 and at
       48.64 to 49.04 dB with 14, and its echo and NEXT residual is 1.9 to
       3.9 dB worse at 2. The design has not run ``adapt_timing`` at
       ``KO_SHIFT`` 14. The closed-loop reference is one data seed, and over
       seeds 1 to 5 the NumPy model spans 0.39 dB on pair 0 (48.29 to
       48.67 dB) and at most 0.20 dB on the other pairs, against a test
       tolerance of 0.5 dB. These figures were measured by ``make tim-loop``
       with ``TIM_LOOP_FLAGS`` set to ``--spread 1 2 3 4 5`` and to
       ``--spread 1 --ko 14``.
   * - Mutants of the checkpoint and the recovery supervisor
     - The ``dk_ckpt`` rows and the ``dk_recov`` rows (``super-004`` to
       ``super-007``) run against the unit testbenches, which are faster than
       the top-level recovery tests. Four rows are a small sample of the
       recovery rules, and each was killed by many cases at once.
   * - Unit bench of the DFE
     - The unit bench of ``dk_ffe`` and ``dk_dfe`` (``make test-eq``) checks
       the DFE taps only after an initialization, and the summing point only
       through the gain measure, which takes the signs of the design's own
       decisions. ``dfe-001`` to ``dfe-003`` survived on it in a trial run of
       those rows, so they run on ``sat_update_counts``, where the
       comparison with the model kills each of them.
   * - Impulse bursts and the saturation rule
     - A full-scale 2,000-symbol burst raises no saturation event in DATA on
       any channel case, because the receive path has headroom for a
       full-scale ADC input. ``burst_recovery`` therefore cannot show that the
       saturation rule ignores flagged vectors. ``sat_rule_flagged`` shows it
       with FFE clamps on missing ADC vectors instead.
   * - Detection time of a step-size fault
     - An FFE step committed 16 times too large leaves the MSE only 20 to 40
       percent above the reference for up to about 9,600 symbols in the ap
       build before it diverges, so ``persistent_fault`` reports its
       detection time as a figure and checks only the retrain within the
       bound. The 4,096-symbol detection target is checked on a corrupted FFE
       tap (``ffe_divergence``: 586 symbols full, 288 ap).
   * - Recovery margins and seeds
     - The 0.5 dB recovery checks run at one seed each in the suite. With
       adaptation running the MSE of the same run varies by -0.26 to +0.38 dB
       over seeds 1 to 10 in the model, so the margin to the limit is small.
       The recovery tests use the 55 m channels at 10G and 5G and the 30 m
       channel at 2.5G only.
   * - Recovery reset values
     - ``VERIFY_SETTLE`` resets to 16,384 strobes because the MSE estimate
       needs several time constants to fall after a diverged set is
       restored. The verify window, a snapshot and its probation then take
       about 24,000 strobes, inside the episode length of 32,768 strobes, but
       the recovery tests program shorter windows and most of them do not
       run with the reset values.
   * - Rollback without a valid bank at the top level
     - A divergence with no VALID bank goes to FR_REQ without a rollback, and
       no command, register or injected error can empty a bank that the
       supervisor has seen VALID before its ``rb_start`` is taken: only
       ``invalidate`` empties a VALID bank, and it is issued only on the exit
       to IDLE. The ``rb_empty`` path of ``dk_ckpt`` is therefore reached only
       by its unit testbench and by the behavioural store of the ``dk_recov``
       bench. ``recov_rollback_flush`` covers the nearest top-level case, an
       ``rb_start`` in a flush cycle with a VALID bank.
   * - Unit benches of the recovery supervisor
     - The ``dk_recov`` unit testbench drives a behavioural stand-in for
       ``dk_ckpt`` whose snapshot and rollback lengths are programmable, and a
       simplified schedule. The episode bound assertion sits in ``dk_recov``
       and is not exercised there against the real store.
   * - Diagnostic reads in the ``dk_ckpt`` testbench
     - The cycle model of the diagnostic buffer in the ``dk_ckpt`` unit
       testbench was written from section 14.1 of the Interface Specification
       together with the RTL, so the two share one reading of that section.
       The testbench therefore also checks the reads without the model: the
       request order on the bus, the answer word of each read four cycles
       after its grant, drops only by a flush and one read per clock on a
       free bus.
   * - Scope of the ``ckpt_arb`` proof
     - The proof takes ``dk_ckpt_arb`` and ``dk_ckpt_diag`` on their own
       ports. The reset gating and the wiring of the diagnostic port inside
       ``dk_ckpt`` are checked by the ``dk_ckpt`` unit testbench only, and the
       path through ``dk_diag`` by the top-level tests.
   * - Canceller adaptation in DATA at the reset step
     - With ``CANC_D`` at its reset value, an echo tap pushed off its value
       moved back only 632 LSB in a DATA run at 10G, against 137,000 to
       643,000 LSB in QUIET, and moved 2,900 LSB further away at 2.5G
       (``canc_manual_modes``, model and design agree). The push of a
       quarter of the tap puts a residual of more than one PAM16 level at
       the slicer, where the modulo-slicer error gives the update no reliable
       sign (Design Review, section 7.6). The tracking range and time
       constants are now in the Interface Specification, section 12.4, and
       ``canc_track_rate_*`` checks them with a step inside the range.
   * - Echo change of 1 dB in DATA
     - A 1 dB step of the echo gain leaves a residual of 0.33 to 0.65 level
       rms (peak 1.1 to 2.2) at the slicer on the 30 m cases, beyond the
       tracking range of the Interface Specification, section 12.4. It still
       returns, after 573,000 symbols at 10G (7.2 time constants) and
       541,000 to 672,000 at the other rates and builds (``canc_track_step_*``
       in ``make test-long``, ``CANC_D`` 10). On the 55 m 10G and the 100 m
       cases it leaves 0.98 to 5.3 levels
       rms, and the NumPy model does not move back at all (residual 11 to 18
       dB below the echo after 300,000 symbols, from 19 dB), so such a
       change is a divergence for the recovery supervisor. The tests use the
       30 m cases only.
   * - Tracking tests at ``CANC_D`` 13
     - The return figures were measured at ``CANC_D`` 10. At 13 every
       return takes about eight times as long, and at 2.5G about ten times
       (NumPy: the 1 dB step at 10G is back to 47 to 49 dB after 4.8
       million symbols). The step and drift tests then take hours of
       simulation in the full build at 2.5G, so they run in ``make
       test-long`` only. At 13 only ``canc_track_step_10g`` (back after
       4,366,000 symbols, 7.0 time constants) and ``canc_track_rate_*`` (half
       a time constant) were run, with the model in place of the design.
   * - ``canc_step_wide``
     - Its tap-movement figure is 0 LSB on the correct design, so it shows
       that wide step fields are carried to the cancellers only through the
       comparison with the model, not through its own figure.
   * - Full-size synthesis
     - The full build of two units has not been synthesized under the
       present synthesis SDC (60 ps setup uncertainty, input drive, output
       load and the reset exception only at the asynchronous pins), because
       each takes hours in technology mapping. Their last figures were taken
       under the earlier SDC on earlier RTL and are listed in the table
       below. Every other unit in the full build and every unit in the ap
       build has figures under the present SDC (README).

       .. list-table:: Full build not re-timed under the present SDC
          :header-rows: 1
          :widths: 30 15 15 40

          * - Unit
            - Cells
            - Slack
            - Run
          * - ``dk_echo``
            - 807,557
            - +290 ps
            - ``make synth``, earlier release, before the shared reducer
              and the registered saturation events
          * - ``dk_next``
            - 608,916
            - +242.4 ps
            - ``make syn-next``, release 1.0

       A run of ``dk_echo`` on the RTL with the cable diagnostics was
       stopped after about two hours in technology mapping. The layout
       sizes of ``dk_dfe`` at 20, 24 and 28 taps, of ``dk_next`` with three
       cancellers and of ``dk_thp_pair`` with 8 taps were not run again
       either.
   * - Reset recovery before placement
     - The layout SDC times the reset at the asynchronous pins, and
       synthesis leaves the reset net unbuffered behind the
       ``BUFx2_ASAP7_75t_R`` cell that drives ``rst_ni``. At the layout size
       before placement, the recovery checks fail in ``dk_echo``
       (-1,219 ps), ``dk_dfe`` (-2,810 ps), ``dk_ffe`` (-10,391 ps),
       ``dk_ffe_filt`` (-1,465 ps), ``dk_ffe_grad`` (-1,478 ps) and
       ``dk_ffe_lms`` (-858 ps) (README, Layout). These checks are met only
       if layout buffers the net, and only the routed figures show it.
   * - CI time
     - The last run of ``.ci/run`` on a clean clone of the present tree,
       with an empty compiler cache, on 8 cores of a 2.0 GHz Xeon that ran
       nothing else, passed in 66 min 44 s and 358.2 CPU minutes, over the
       30-minute limit on 8 cores and the limit of 150 CPU minutes (README,
       Running). No two-core run of this tree has been made. At 358 CPU
       minutes two cores need at least 179 minutes, so a two-core run
       exceeds its limit of 100 minutes and the 120 minutes after which a
       run does not land. The largest parts are the suite on the coverage
       harnesses (117.1 CPU minutes for 240 tests), the harness builds and
       unit benches with coverage (75.3), and the mutant table (131.1), in
       which every top-level row verilates the whole design and the rows
       whose mutation changes the signals of the model compile the whole
       model again. No test length was trimmed.
   * - Timing not measured
     - Setup and hold after routing at the slow and fast corners are
       measured only for the units laid out (README, Layout). The synthesis
       figures of the other units are taken before placement with ideal
       clocks and 500 ps port budgets.
   * - Gate-level unit benches
     - The benches of ``make gl-unit-<unit>`` drive a unit's own ports, whose
       timing between units the Interface Specification does not give. The
       canceller benches take the replica latency from the package constant
       and assume that history index ``i`` is the code ``i`` positions behind
       the newest, visible from the cycle after its write. They hold the
       adjoint error at 0, so only the QUIET error source adapts, and they
       run one seed of the full build. The DFE bench flushes only with no
       vector in flight. The precoder pair bench compares its codes two
       clocks after the input vector, a latency that was read from the RTL
       at the pair's ports, because no document gives it. Its recursion and
       codes come from the Interface Specification, section 4.2.
   * - FFE window flag between parts
     - The error window flag is the OR of the slicer flags with the window
       count of ``dk_ffe_coef`` and enters ``dk_ffe_lms`` and
       ``dk_ffe_adjoint`` without a register. The layout SDC splits the
       period between the parts (README, Layout), so the flag is timed in
       each part against its budget and not along the whole path.
   * - Equivalence of the FFE split
     - The split of ``dk_ffe`` into five parts was checked by
       ``make test-eq`` (3 configurations, 0 failures), by ``data_30m_10g``,
       ``adapt_100m_10g`` and ``ffe_divergence`` in the full build and
       ``ap_30m_5g``, ``adapt_100m_5g_ap`` and ``ffe_divergence_ap`` in the
       ap build, and ``make gl-unit-ffe GL_PARTS=1`` passed on the five
       synthesized part netlists. The flattened elaboration of ``dk_dsp``
       has the same count of every cell type and width as that of the
       unsplit unit in both builds. No equivalence proof of the five-part
       split was run. A Yosys equivalence proof of the earlier three-part split was
       stopped in its induction step, so it is no result.
   * - Time of the FFE saturation proof
     - The ``ffe`` task of ``sat_no_wrap`` now proves the gradient, pass and
       write modules together. On the fully loaded shared machine it passed
       in 643 s of wall time, over the 600 s task limit that ``.ci/run``
       gives, where the task on the tree before the split took 462 s there.
       Its time on an idle machine was not measured.
   * - Gate-level reset check
     - ``make gl-reset-<unit>`` simulates the netlist with the ASAP7 cell
       models and no delays, so it shows X propagation only, not timing.
       It checks the outputs listed for the unit in ``dv/gl/control.txt``
       and leaves data outputs unchecked.
   * - Area
     - The units of the full build add up to about 8.0 million cells before
       placement (README), seven tenths of it in the echo and NEXT
       cancellers, against the plan's estimate of about two million. The
       stock flow routes about 30,000 cells an hour and 60,000 cells take
       18 GB, so layout can only be done unit by unit, one pair each, with
       the cancellers at reduced tap counts, and the whole block does not fit
       these machines.
   * - Second port model of the precoder unit
     - The ``dk_thp`` unit testbench wraps the shared precoder model in its own
       cycle model of the unit's ports (shadow set, load stream, events), which
       duplicates part of the block model.
   * - Diagnostic threshold sizing
     - The reset thresholds of the cable diagnostics (Interface Specification,
       section 16.3) were sized on ideal echo taps of the channel models, not
       on trained taps, so the noise of the trained taps is not in the
       margins. The thresholds are absolute values before the AGC, while the
       channel models scale the analog gain per case (0.90 to 1.34 at 10G,
       0.80 to 1.16 at 5G, 0.72 to 0.96 at 2.5G). Measured on the ideal taps
       with 1 m sections placed every half tap on every pair, the smallest
       section peak lies below the mismatch threshold in some segment of
       every rate set except 2.5G of the ap build (down to 0.75 of it at 5G),
       and 0.4 to 6.1 percent of the placements in those segments are missed
       (section 4). In the near ones among them (segments 0 to 2) the largest
       terminated tap leaves the threshold only 1.19 to 1.43 times above it,
       so no threshold can raise both margins there, and the thresholds were
       left unchanged. The fault thresholds keep at least 2.17 times from
       the sections and 1.55 times from the opens and shorts. In segments 5
       to 7 of the full build the mismatch thresholds stay near 0.07 of a
       full reflection, because lower values let the taps moved by an open at
       the reach limit start an early run (``diag_10g_a``, ``diag_5g_a`` and
       ``diag_2g5_a`` failed that way), a bound that the ideal taps do not
       show. There about 6 percent of the 1 m sections at 2.5G (segments 6
       and 7, about 98 m to 126 m) and 2 percent at 5G (segment 6, about
       49 m to 57 m) are missed. The echo of the channel models ends at
       300 ns, so beyond it the terminated channels set no bound.
   * - Diagnostic fault just before the first scanned tap
     - A reflection whose peak falls a tap or two before the first scanned
       tap starts the run on its trailing lobe, which can have the opposite
       sign. An open at 1.78 m was reported as low impedance on the first
       scanned tap, so with ``TAIL``, at 10G and 5G once the reset ``SKIP``
       moved that tap to 1.9 m and 2.0 m. ``TAIL`` marks such a result as
       doubtful.
   * - Diagnostic origin near a fault
     - The origin is the largest tap of the hybrid window. An open or short
       whose reflection falls inside the window and exceeds the hybrid's own
       peak is taken as the origin, and the pair then reports a later
       reflection or none. With the reset windows this needs a fault within
       about 0.8 m at 10G, 1.3 m at 5G and 1.5 m at 2.5G of the hybrid peak,
       all nearer than the first scanned tap. Not tested.
   * - Snapshot cycles in the diagnostic tests
     - ``diag_snapshot_collision`` reads ``CKPT_STATUS`` every other cycle,
       so its own check places the end of the snapshot within two cycles. A
       snapshot delayed by one cycle is caught there only by the comparison
       of every read with the model.
   * - Limit of unanswered diagnostic reads
     - The limit of eight accepted and unanswered reads (Interface
       Specification, section 16.4) cannot be reached. With the two-entry
       buffer and the answer four cycles after the grant (section 14.1), at
       most five reads are accepted and unanswered at the end of a cycle, as
       section 16.4 now states. No test can therefore tell a design that
       ignores the limit from one that keeps it, and the hold of the next
       read at the limit in ``dk_diag`` is never exercised. Its bound
       assertion is kept. The bound of five is shown by reasoning only and
       is not checked by an assertion or a test.

4 Diagnostic threshold margins
==============================

``make diag-margin`` (``dv/py/diag_margin.py``) measures the margins of the
reset thresholds of section 16.3 of the Interface Specification on the ideal
echo taps of the channel generator, with the origin at the hybrid peak of
each pair. The terminated 30, 55 and 100 m channels are taken at their own
gain. A 1 m section of 120 ohm and one of 80 ohm, an open and a short are
placed on every pair of the 30 m channel at its gain, every half tap from
the first scanned tap to three taps before the last tap, and each is
counted in the segment of its peak. Trained taps, the sampling phases of a
live link and other cables are not covered.

The table below gives, per segment, the mismatch threshold over the largest
scanned terminated tap (mismatch low), the smallest section peak over the
mismatch threshold (mismatch high), the fault threshold over the largest
section peak (fault low) and the smallest open or short peak over the fault
threshold (fault high). A ratio below 1 is a miss on the ideal taps, and the
last column counts the section placements whose peak is not above the
mismatch threshold. ``none`` marks a segment with no terminated echo.

.. table:: Threshold margins per segment (``make diag-margin``)

   =====  =====  =======  ============  =============  =========  ==========  ===============
   Build  Rate   Segment  Mismatch low  Mismatch high  Fault low  Fault high  Sections missed
   =====  =====  =======  ============  =============  =========  ==========  ===============
   full   10G    0        1.43          0.96           2.77       2.37        2 of 272
   full   10G    1        1.24          0.85           2.58       1.95        2 of 512
   full   10G    2        1.29          0.88           3.33       1.55        18 of 510
   full   10G    3        1.27          1.02           3.05       1.87        0 of 506
   full   10G    4        14.21         1.62           3.15       2.08        0 of 512
   full   10G    5        1.95          1.02           3.04       2.03        0 of 512
   full   10G    6        18.57         1.04           2.90       2.26        0 of 504
   full   10G    7        267.67        1.05           3.13       2.31        0 of 336
   full   5G     0        1.23          0.75           2.41       2.33        5 of 384
   full   5G     1        1.19          0.82           2.98       1.66        30 of 512
   full   5G     2        1.53          1.25           3.07       1.83        0 of 504
   full   5G     3        9.33          1.60           3.03       1.99        0 of 512
   full   5G     4        none          1.63           2.81       2.10        0 of 504
   full   5G     5        none          1.01           2.86       2.15        0 of 512
   full   5G     6        none          0.97           3.16       2.00        10 of 504
   full   5G     7        none          1.06           3.20       2.17        0 of 336
   full   2.5G   0        1.21          1.08           2.17       2.03        0 of 432
   full   2.5G   1        1.54          1.23           2.83       1.73        0 of 504
   full   2.5G   2        none          1.60           2.65       1.94        0 of 512
   full   2.5G   3        none          1.75           2.62       2.14        0 of 504
   full   2.5G   4        none          2.27           2.68       2.05        0 of 512
   full   2.5G   5        none          1.04           2.81       2.06        0 of 504
   full   2.5G   6        none          0.86           2.95       2.10        31 of 508
   full   2.5G   7        none          0.95           2.96       2.20        20 of 332
   ap     5G     0        1.38          0.88           2.52       2.46        2 of 128
   ap     5G     1        1.23          0.75           2.39       2.35        3 of 256
   ap     5G     2        1.27          0.77           3.17       1.93        3 of 256
   ap     5G     3        1.45          1.09           3.27       1.75        0 of 256
   ap     5G     4        11.08         1.23           3.33       1.76        0 of 248
   ap     5G     5        1.53          1.25           3.30       1.97        0 of 256
   ap     5G     6        11.38         1.60           3.34       2.18        0 of 256
   ap     5G     7        190.50        1.63           3.44       2.36        0 of 80
   ap     2.5G   0        1.29          1.09           2.31       2.44        0 of 168
   ap     2.5G   1        1.24          1.10           2.39       2.16        0 of 264
   ap     2.5G   2        1.64          1.36           3.14       1.77        0 of 253
   ap     2.5G   3        14.33         1.33           3.15       1.88        0 of 251
   ap     2.5G   4        none          1.54           3.03       2.16        0 of 256
   ap     2.5G   5        none          1.60           2.98       2.19        0 of 256
   ap     2.5G   6        none          1.58           2.74       2.26        0 of 256
   ap     2.5G   7        none          1.65           2.75       2.59        0 of 74
   =====  =====  =======  ============  =============  =========  ==========  ===============


5 Seed spread with the proposed training values
===============================================

``SPREAD_FIX`` of the NumPy model sets ``FFE_START`` to 9 and ``ANNEAL`` to
8,192 and keeps every other register at its reset value. The export then
comes at TRAIN vector 41,260 at 10G and 41,270 to 41,275 at 5G and 2.5G,
4,096 strobes later than at the reset values. The table below gives the
noise-free cases that were run with it over the five data seeds. The spread
is the highest minus the lowest seed, and the change is the mean against the
five-seed reference at the reset values, both per pair in dB. The 10G cases
were run by ``make seed-spread SPREAD_FLAGS="--fixed --cases
30:10g:full,55:10g:full,100:10g:full"`` (424 s of CPU), the others by the
long-run generator of the NumPy model with these values in place of the
reset values, from its figures rounded to 0.01 dB. The 30 m cases at 5G and 2.5G of both builds were not run, nor were
the noisy cases.

.. list-table:: Five-seed spread with FFE_START 9 and ANNEAL 8,192
   :header-rows: 1
   :widths: 25 40 35

   * - Case
     - Spread, pairs 0 to 3
     - Change of the mean
   * - 30 m 10G full
     - 0.04 0.06 0.12 0.05
     - +0.01 +0.44 +0.04 -0.01
   * - 55 m 10G full
     - 0.16 0.07 0.10 0.10
     - -0.04 +0.62 -0.02 +0.07
   * - 100 m 10G full
     - 0.14 0.09 0.20 0.20
     - -0.04 -0.13 -0.06 -0.08
   * - 55 m 5G full
     - 0.09 0.18 0.10 0.06
     - 0.00 +0.02 +0.03 -0.02
   * - 55 m 2.5G full
     - 0.10 0.04 0.10 0.08
     - +0.02 0.00 -0.03 +0.02
   * - 55 m 5G ap
     - 0.07 0.06 0.14 0.08
     - 0.00 0.00 -0.05 0.00
   * - 55 m 2.5G ap
     - 0.04 0.11 0.12 0.14
     - +0.03 0.00 0.00 +0.01
   * - 100 m 5G full
     - 0.09 0.08 0.05 0.04
     - -0.01 0.00 -0.04 +0.02
   * - 100 m 2.5G full
     - 0.06 0.04 0.06 0.04
     - +0.02 0.00 0.00 -0.03
   * - 100 m 5G ap
     - 0.10 0.08 0.05 0.04
     - 0.00 -0.01 0.00 +0.01
   * - 100 m 2.5G ap
     - 0.04 0.10 0.10 0.07
     - -0.03 -0.05 -0.02 -0.01

The 100 m 10G case loses up to 0.13 dB of its mean, and in the reference
run of ``make test`` length (data seed 1) its pairs 2 and 3 end 0.17 and
0.25 dB lower. With
``ANNEAL`` 4,096 instead, pair 3 of that case lost 0.2 to 0.4 dB. The noisy
100 m 10G case of ``make test`` exports at TRAIN vector 47,980 instead of
37,180, because its MSE dwell restarts. At 5G and 2.5G the export comes
3,730 vectors before the end of the 45,000-vector TRAIN of the test plans.

6 Layouts not repeated under the present SDC
============================================

The layout SDC holds a clock uncertainty, a driving cell on every input and
a load on every output (README, Layout). The units in the table below have
not been laid out under it in the builds named, because the machine time
went to the units laid out first. The detailed routing of ``dk_timing``
alone took about 11 GB for most of an hour in the full build and 9 GB in
the ap build. The layouts of ``dk_regs`` in the ap build and of
``dk_diag`` in both builds were started and were still in detailed routing
when this list was written.

The figures are the best each unit reached, from ``make pnr-<unit>`` in
the full build under the earlier SDC, which had none of the three
constraints, with slack in ps and area in um2. No unit was laid out in the
ap build before. The earlier ``dk_regs`` layout predates its diagnostic
registers and the ``IRQ_STATUS`` strobes, and the earlier ``dk_super``
layout predates the end of the export on a flush cycle. ``dk_ffe_lms`` has
neither a build nor a lane parameter, so one layout will serve both builds.

.. list-table:: Units not laid out under the present SDC
   :header-rows: 1
   :widths: 24 14 10 10 10 8 10 8

   * - Unit
     - Builds not laid out
     - Cells
     - Area
     - WNS WC
     - WHS WC
     - WNS BC
     - WHS BC
   * - ``dk_regs``
     - ap
     - 13,288
     - 1,737.8
     - +1,018.6
     - +51.0
     - +1,508.0
     - +20.3
   * - ``dk_diag``
     - full and ap
     - 12,815
     - 1,604.7
     - +513.4
     - +40.3
     - +1,602.6
     - +20.6
   * - ``dk_super``
     - full and ap
     - 21,048
     - 2,030.8
     - +121.0
     - +67.5
     - +1,172.5
     - +30.8
   * - ``dk_dfe``
     - full and ap
     - 31,117
     - 3,848.7
     - +346.9
     - +72.5
     - +1,272.1
     - +31.9
   * - ``dk_echo``
     - full and ap
     - 36,715
     - 4,676.1
     - +221.7
     - +49.2
     - +1,191.0
     - +13.9
   * - ``dk_next``
     - full and ap
     - 31,125
     - 3,851.0
     - +239.3
     - +65.8
     - +1,187.1
     - +27.4
   * - ``dk_thp_pair``
     - full and ap
     - 35,146
     - 4,084.8
     - +95.3
     - +60.3
     - +1,237.2
     - +25.0
   * - ``dk_ffe_filt``, ``dk_ffe_grad``, ``dk_ffe_lms``, ``dk_ffe_coef``, ``dk_ffe_adjoint``
     - full and ap
     - none
     - none
     - none
     - none
     - none
     - none
