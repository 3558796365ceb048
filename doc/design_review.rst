=============================
Disko-DSP Design Review
=============================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through the plan and
recomputed its budgets. A second review of the plan added the cases of section
3. Every fault that held is listed below with its severity, the fix in the
design, and the test or run that covers it. Where that test does not exist
yet, the row says so.

2 Findings of the first review
==============================

The table below lists the findings of the first review.

.. list-table:: First review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - R1
     - serious
     - Slave mode 100 ppm off: every phase wrap slipped a sample into a small realignment buffer, which overflowed and forced endless retrains.
     - Loop timing is an interface rule. The AFE rotates its sampling clock continuously and never slips. Phase words, offsets and their sum wrap modulo 1024. The unwrapped phase has a limit that reports timing loss.
     - ``tim_wrap``, ``tim_loss`` (``make test``)
   * - R2
     - serious
     - A persistent fault diverged, rolled back and diverged again forever. A slow drift was re-baselined at every snapshot.
     - Reference MSE fixed when DATA settles and only falling. A divergence in the verify window, before the next promotion or within the episode length of the last rollback goes to fast retrain (Interface Specification, section 15.4).
     - ``persistent_fault``, ``persistent_fault_latent_ap``, ``slow_drift``, ``recov_episode_rollback``; unit cases ``second_divergence`` and ``episode_limit`` of ``make test-super``
   * - R3
     - serious
     - A divergence starting with a snapshot made the diverged set the valid bank.
     - Snapshots are promoted only after a probation longer than detection plus MSE settling (Interface Specification, section 15.2). The pending state and the bank that stays valid are built in ``dk_ckpt``.
     - ``snap_start_divergence``; bank states and commands in ``coincide`` and ``bank_commands`` of ``make test-ckpt``; probation in ``snapshot_promote`` and ``probation_discard`` of ``make test-super``
   * - R4
     - serious
     - No divergence baseline before the first snapshot or after a rate change. 10G coefficients kept at 2.5G.
     - Absolute MSE ceiling before the reference exists. A rate change outside OFF flushes, takes the step sizes of the new rate, invalidates the snapshots and raises ``full_retrain_o``. An unsupported rate is refused.
     - ``rate_change``, ``rate_change_data``, ``rate_change_linked``, ``recov_paths_*`` (divergence with no valid bank)
   * - R5
     - serious
     - Direct-form two-symbol precoder loop is 2.4 to 3.0 ns at the slow corner.
     - One-step look-ahead form with fold-count candidate selection, look-ahead coefficients prepared in the shadow set.
     - ``make syn-thp``, ``test-thp``
   * - R6
     - serious
     - The Mueller-Muller detector on folded values has zero mean at every phase under precoding.
     - DATA mode uses the unfolded FFE output and unfolded decision.
     - ``tim_converge``, ``tim_wander``
   * - R7
     - moderate
     - Canceller regressor aligned to FFE tap 0 in TRAIN and DATA.
     - The regressor is taken at the full error delay, which includes the adjoint filter over all 24 FFE taps and the fixed cursor (tap 6). The history is sized for the largest delay of each build.
     - Adaptive tests compared bit for bit with the model, whose regressor index follows the specification; with the regressor moved by one symbol the NumPy model's QUIET training diverges (residual below 0 dB), so the 45 dB residual check of ``adapt_100m_2g5`` fails on it
   * - R8
     - moderate
     - One DAC delay in clocks misses the leading echo at 2.5G.
     - Per-rate DAC delay and history offset.
     - ``canc_rates``
   * - R9
     - moderate
     - Saturating the FFE sum before the fold turns an overshoot into a wrong symbol.
     - The DATA path to the slicer is taken modulo 32 and the precoder sums are modular. The unfolded timing copy is clamped and counted.
     - ``fold_boundary``, ``test-thp``
   * - R10
     - moderate
     - A bus write to a precoder tap in DATA changed the live tap but not the look-ahead operands.
     - Bus writes go to the shadow set and take effect at the next DATA entry.
     - ``test-thp`` (shadow write in DATA)
   * - R11
     - moderate
     - The DFE kept adapting after export. A mode change during export had no outcome.
     - DFE updates dropped from the export start until TRAIN is left. Export aborted on a mode change or reset, with a status bit and an interrupt for the mode change.
     - ``export_taps_hold``, ``export_abort_quiet``, ``export_abort_off``, ``export_abort_reset``, ``export_backpressure``
   * - R12
     - moderate
     - ``adc_valid_i`` stuck low on one pair froze all loops with no failure reported.
     - A pair flagged for more than ``FLAG_LIMIT`` strobes is a failure that goes to fast retrain without rollback.
     - ``recov_stuck_adc``; unit case ``failure`` of ``make test-super``
   * - R13
     - moderate
     - Early, double and missing fast-retrain acknowledges had no outcome.
     - Acknowledge counted only while the request is high. The first drops the request, later ones are ignored and counted. A mode change out of DATA aborts recovery.
     - ``recov_ack``, ``recov_paths_*``; unit case ``fast_retrain`` of ``make test-super``
   * - R14
     - moderate
     - A duplicate load word stood in for a missing tap.
     - A valid bit per pair and tap. Duplicates and out-of-range words are errors. An incomplete set at DATA entry is refused.
     - ``test-thp``, ``load_faults``
   * - R15
     - moderate
     - A full-scale impulse burst saturates the FFE and trips the saturation-rate rule.
     - Saturation events are counted on every sample, and those reported with a flagged vector stay out of the divergence rule.
     - ``burst_recovery``, ``burst_recovery_valid``, ``sat_rule_flagged``; unit case ``saturation`` of ``make test-super``
   * - R16
     - moderate
     - Layout of the ap build at reduced taps is still about 570,000 cells.
     - Layout unit by unit, one pair each.
     - ``make pnr-slicer``, ``make pnr-rxcond`` and ``make pnr-ckpt`` (README, Layout); the other units not run yet

3 Findings of the second review
===============================

The table below lists the cases of the second review. Each was checked
against the design as built.

.. list-table:: Second review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - S1
     - serious
     - At 26 dB slicer SNR a diverged FFE raises the folded slicer's MSE only to 1/3 (2.4 dB), below a 3 dB divergence ratio, so the link stays up with random decisions.
     - The absolute MSE ceiling applies at all times, to divergence detection and to snapshot promotion, and its register is limited to 0.28 level squared.
     - ``ceiling_26db``; unit case ``ceiling`` of ``make test-super``
   * - S2
     - moderate
     - Echo and NEXT updates after the FFE are scaled by the FFE response relative to its cursor, which can be negative, so the cancellers drift at those frequencies.
     - The canceller update error is filtered with the time-reversed FFE taps (adjoint LMS). The history is longer by that delay.
     - Built. ``adapt_drift`` (``make test-long``) on a channel whose FFE has a negative real response relative to its cursor; the FFE is loaded from the case, because blind training did not reach such an FFE
   * - S3
     - serious
     - A permitted phase movement of one symbol puts the leading echo of a newer symbol outside the canceller window.
     - The canceller window leads the receive symbol by 6 symbols: the largest timing-loss limit (4 symbols) plus 2 for interpolation. The DAC delay and history offset keep those replicas ready at every rate.
     - ``canc_lead``, ``canc_rates``
   * - S4
     - moderate
     - In DATA an adaptive FFE follows a slow phase drift, so the detector loses its restoring force and the phase wanders.
     - In DATA the FFE taps beside the cursor keep their difference from the end of training. Both models follow the same rule.
     - Built and compared bit for bit in every DATA phase of the adaptive tests. ``adapt_wander`` (``make test-long``): residual 1.8 to 1.9 codes rms against a 17 codes rms wander, FFE centroid unmoved
   * - S5
     - serious
     - The look-ahead set takes about 100 clocks to compute, but the first DATA symbols are due at once.
     - The look-ahead set is prepared in the shadow whenever a pair's shadow changes and is ready 64 clocks later. A DATA entry before then is treated as an incomplete set.
     - ``test-thp`` (entry 63 and 64 clocks after the last change)

4 Review of the adaptation design
=================================

The adaptation, DFE, export and schedule rules of the Interface
Specification, sections 12 and 13, were worked through with concrete cases
before their RTL. The table below lists the faults found and their fixes.

.. list-table:: Adaptation review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - A1
     - serious
     - Without a DFE in training the FFE converges to a linear equalizer. In DATA the partner's precoder then puts its own output, not the symbol, at the slicer, and decision-directed tracking fails.
     - The DFE trains with the FFE, and its taps are exported as the partner's precoder coefficients, so the FFE trained in TRAIN is the one DATA needs.
     - ``adapt_30m_10g`` and the other adaptive tests through DATA
   * - A2
     - serious
     - An FFE at all-zero coefficients never leaves zero under decision-directed LMS: the PAM2 decision of a zero output is constant and its error is uncorrelated with the regressors.
     - The supervisor sets the FFE cursor tap to ``FFE_INIT`` and clears the DFE when TSET is entered.
     - ``sched_phases``, adaptive tests
   * - A3
     - moderate
     - Round-robin updates run per clock, so at 5G and 2.5G every tap is updated two and four times as often per symbol as at 10G.
     - Each error vector is applied in exactly ``S`` cycles and the supervisor adds ``log2 S`` to the canceller step shift.
     - ``adapt_rate_change``
   * - A4
     - moderate
     - A held error vector reused on every clock keeps adapting on a stale error after the error stream stops.
     - Each error vector is applied in the ``S`` cycles after its arrival only.
     - Canceller assertions ``a_blocks_within_eight``, adaptive tests
   * - A5
     - moderate
     - An export started in the trigger strobe needs a combinational freeze from ``dk_super`` into ``dk_dfe`` to stop that cycle's update.
     - The export starts in the cycle after the trigger strobe, and the DFE update enable comes from a register.
     - Export tests
   * - A6
     - moderate
     - The canceller error source switched at a phase change inside QUIET while QUIET error vectors were still arriving.
     - The error source follows the mode in every phase.
     - Adaptive tests (assertion ``a_selection_stable``)
   * - A7
     - moderate
     - The clamp of the DFE summing point was counted nowhere.
     - It raises ``sat_dfe`` in the port cycle of its vector.
     - ``sat_update_counts``

5 Review of the landed code
===========================

A code review of the receive path, ``dk_thp``, ``dk_regs`` and the testbench
as first landed found the cases below.

.. list-table:: Code review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - C1
     - serious
     - An APB access whose setup cycle fell in reset was never answered, so a master that started during reset hung the system bus.
     - An access phase with no setup cycle seen out of reset is answered with PSLVERR in the second cycle out of reset.
     - ``apb_reset_begun`` (access begun one, two and several cycles before reset ends), ``reset_held_apb``
   * - C2
     - moderate
     - The slicer error reached the BLW saturation event of ``dk_rxcond`` and crossed into ``dk_regs`` without a register.
     - The slicer hands the vector to the BLW loop one cycle before the port. The update and its event are formed there, and the event leaves from a register.
     - ``loops_data``, ``sat_sources``
   * - C3
     - moderate
     - The coefficient-bus holder logic was written again in every holder, and one loop-register pattern three times in ``dk_rxcond``.
     - One bus port module (``dk_cbus_port``) in every holder and one loop-register module (``dk_loop_reg``).
     - ``coef_rw``, ``coef_update_collision``, ``coef_collision_adapt``
   * - C4
     - minor
     - Assertion labels followed two conventions.
     - Every label is ``a_snake_case``.
     - ``make lint``
   * - C5
     - moderate
     - Only ``dk_thp`` had mutants.
     - The shares of every unit with passing tests were drawn with the committed script before any run, half from control logic: 33 rows over the eleven units, three of them for ``dk_ckpt``. Survivors got new tests (``canc_manual_modes``, ``canc_clamp_limits``) or a netlist equivalence check, and one row is waived.
     - ``make mutants`` in CI
   * - C6
     - minor
     - A self-test script planted faults in a model copy outside CI.
     - Removed. The mutant table does that job for the design. The ``dk_ckpt`` testbench's own self-test, which plants nine faults in its model standing in for the design, runs in ``make test`` (``test-ckpt-bench``).
     - ``make test``

6 Budgets
=========

The reviewers recomputed the budgets below and found them to close. The
figures measured on the built design are in the README.

* Receive latency of 20 clocks at 10G against the 28-clock limit.
* 1,906 checkpoint words in the full build against 2,048 per bank.
* 45 dB of cancellation with two bits below the ADC LSB through the
  conditioning, the replica and the subtraction.
