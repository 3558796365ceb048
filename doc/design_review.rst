=============================
Disko-DSP Design Review
=============================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through the plan and
recomputed its budgets. A second review of the plan added the cases of section
3, a review of the training redesign added the cases of section 8, and a
review of the cable diagnostics plan added the cases of section 9.
Every fault that held is listed below with its severity, the fix in the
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
     - ``make pnr-<unit>`` and ``make pnr-<unit> UNIT_AP=1`` for ``dk_ckpt``, ``dk_slicer``, ``dk_rxcond`` and ``dk_timing``, and ``make pnr-regs`` (README, Layout); the other units of the ap build not laid out (Known Issues)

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
     - Built and compared bit for bit in every DATA phase of the adaptive tests. ``adapt_wander`` (``make test-long``): residual 1.99 to 2.03 codes rms against a 17 codes rms wander, FFE centroid unmoved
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
as first landed found the cases C1 to C6 below. A later review of the landed
design found C7 and C8, and the review of release 1.0 found C15 to C18.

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
     - Removed. The mutant table does that job for the design. The ``dk_ckpt`` testbench's own self-test, which plants twelve faults in its model standing in for the design, runs in ``make test`` (``test-ckpt-bench``).
     - ``make test``
   * - C7
     - moderate
     - Signals crossed from one unit to another without a register and were timed only against assumed port budgets: the committed coefficient write left ``dk_regs`` in the commit strobe, the arbitrated bus request of ``dk_ckpt`` reached every holder's decode and the holders' answers returned into ``dk_regs`` through logic, the adaptation controls of ``dk_super`` were formed from the live registers and the mode in the cycle of use, the full-retrain set reached ``dk_thp`` through about 1,040 ps of logic, and the checkpoint events, the canceller and FFE saturation bits, the NEXT replica valid and the SNR margin left their units through gates.
     - Every output of ``dk_regs``, ``dk_super``, ``dk_ckpt``, ``dk_rxcond``, ``dk_echo``, ``dk_next``, ``dk_ffe`` and ``dk_slicer`` leaves from a register, and the top level adds only the OR of the holders' registered answers. The APB window request and the bus grant each take a register, so a committed write lands at the end of the third cycle after the commit strobe and a read command takes one more cycle. The controls are registered from the next phase and recovery state and lag the register fields by one cycle. The checkpoint events and the full-retrain set move one cycle later. The saturation bits leave from registers, and ``dk_regs`` and ``dk_super`` apply the flush mask. The cycles are in the Interface Specification, sections 9.3, 13.2, 14 and 15.4.
     - ``commit_rates``, ``commit_b2b``, ``coef_rw``, ``coef_update_collision``, ``sat_update_counts``, ``recov_paths_10g``, ``latency_10g``, ``test-ckpt``, ``test-super``, ``make syn-regs``, ``make syn-super``, ``make syn-ckpt``
   * - C8
     - minor
     - ``dk_regs`` held about 730 lines of logic against the limit of about 600.
     - The statistics counters and interrupts moved to ``dk_stats`` and the register map to the package ``dk_regs_pkg``.
     - ``make lint``, ``flags_counts``, ``counter_saturation``, ``regs_new``, ``header_check``
   * - C9
     - moderate
     - Signals left ``dk_thp``, ``dk_dfe`` and ``dk_timing`` through logic. The precoder set-ready bits were formed from the load stream inputs of the same cycle, the history valid bit and the events of ``dk_thp`` and ``dk_dfe`` were masked with the flush, and the symbol strobe was gated with the reset, so each added logic to a path ending in another unit.
     - Each leaves from a register. The ``STATUS`` ready bits follow one cycle behind, the events leave unmasked and the register file drops those of the flush cycle, the history lets the flush win over a write in the flush cycle, and the strobe register leaves ungated because every flop it reaches is in reset with it. ``dac_valid_o`` keeps its flush mask, because the flush cycle is known only from ``rate_i`` in the cycle before it.
     - ``make test-thp`` (every port compared each cycle, ``ready_64``, ``flush``, ``random_mix``), ``status_ready_cycle``
   * - C10
     - minor
     - ``dk_dfe`` had a ``freeze_i`` port that the top level tied to 0, because the freeze reaches the update through the adaptation controls.
     - Port and logic removed. Nothing in the top level is tied off.
     - ``make lint``, ``make elab``, ``export_taps_hold``
   * - C11
     - serious
     - A coefficient-bus write to precoder tap 1 was not range-checked, so ``|b1| >= 2`` made the look-ahead precoder unstable until a valid set was loaded.
     - Tap 1 is limited to ``[-16383, 16383]`` on a bus write, like the load stream's range, and the limited write raises ``load_error`` two cycles after its request.
     - ``thp_bus_b1_limit``, ``coef_rw``, ``cbus_shadow`` (unit)
   * - C12
     - moderate
     - The partner-side precoder loss was 0.104 dB on the 100 m 10G sets against the test's limit of 0.1 dB, from the 2^-13 rounding of the look-ahead coefficients amplified by 1/N(z).
     - The look-ahead coefficients carry 16 fraction bits and the pre-fold sum 36 bits in units of 2^-27. The worst pair loses 0.046 dB.
     - ``partner_loss`` (unit, full and ap)
   * - C13
     - moderate
     - ``dk_thp`` had +34 ps (whole unit) and +98 ps (one pair) of setup slack and ``dk_timing`` +45 ps before placement, too little to survive it.
     - ``dk_thp`` forms every precoder product as radix-4 Booth rows reduced in carry-save form with one carry-propagate add, holds the products of the previous vector in a register before they join the accumulators, and feeds the lane 1 candidates from the carry-save high part. ``dk_timing`` registers its shifts, ``TIM_LIMIT`` and ``master_i`` one cycle ahead (section 6.2 of the Interface Specification), and the enable and hold only gate the last selects. One pair of ``dk_thp`` has +204 ps (loop +231 ps) and ``dk_timing`` +277 ps. The port cycles of ``dk_thp`` did not move.
     - ``make syn-thp``, ``make syn-timing``, ``make test-thp``, ``tim_*``
   * - C14
     - minor
     - The ``rb_empty`` path of ``dk_ckpt`` (a rollback started with no VALID
       bank) was reached only by unit testbenches.
     - None needed. The supervisor issues ``rb_start`` only with a VALID bank,
       and only ``invalidate``, issued on the exit to IDLE, empties a VALID
       bank, so the path cannot be reached from the ports. It stays as a
       defensive outcome of section 14.6.
     - ``test-ckpt`` and ``test-super`` (the path itself),
       ``recov_rollback_flush`` (the nearest top-level case)
   * - C15
     - minor
     - Section 11 of the Interface Specification said that the receive events leave their units without a flush mask. Read alone, this made the flush mask of ``dk_dfe`` in front of its event register look wrong, because it drops the summing-point clamp of the vector at ``c_adc + 19`` in the flush cycle.
     - None in the RTL. That vector is in flight at the end of the flush cycle and raises no event (section 2.2), and ``dk_echo``, ``dk_next``, ``dk_ffe`` and the bit-exact model drop it the same way. Section 11 now states which events around a flush are counted, dropped by the register file or never raised.
     - ``dfe_clamp_flush``, ``dfe_clamp_flush_ap`` (a clamping TRAIN vector at every stage from ``c_adc + 16`` to ``c_adc + 20`` in the flush cycle)
   * - C16
     - minor
     - ``dk_thp_macc``, ``dk_thp_pair`` and ``dk_dfe`` each tied off the clock, reset and valid of ``dk_csa_reduce`` for a combinational reduction, ``dk_dfe`` through a wrapper of its own.
     - One wrapper, ``dk_csa_comb``, serves all three. The flattened Yosys elaboration of ``dk_dsp`` in both builds and of ``dk_thp_pair`` with one and two lanes gives the same statistics as before and the same RTLIL up to the names of internal nets, and a Yosys equivalence check proves ``dk_thp_pair`` with one lane equal to its earlier form.
     - ``make lint``, ``make elab``, ``make test-thp``, ``make test-eq``
   * - C17
     - minor
     - ``tb_eq``, ``tb_gl_ffe`` and ``tb_gl_dfe`` each defined ``sext``, ``sat`` and ``rnd``.
     - The testbench package ``dk_tb_pkg`` holds them and is imported by these benches and by ``tb_echo`` and ``tb_next``.
     - ``make test-eq``, and ``tb_gl_ffe`` and ``tb_gl_dfe`` run on the RTL in place of a netlist with the same output as before
   * - C18
     - minor
     - ``tb_echo`` and ``tb_next`` repeated about 100 lines: the reference arithmetic, the error report, the symbol lookup, the bus requests, the bus plan and the check of the bus answers.
     - Both include ``canc_bench.svh``, which takes the bench name, its error kinds and the bus bases from the bench.
     - ``tb_echo`` and ``tb_next`` run on the RTL in place of a netlist with the same output as before, ``make gl-unit-echo`` on a synthesized netlist

6 Budgets
=========

The reviewers recomputed the budgets below and found them to close. The
figures measured on the built design are in the README.

* Receive latency of 20 clocks at 10G against the 28-clock limit.
* 1,906 checkpoint words in the full build against 2,048 per bank.
* 45 dB of cancellation with two bits below the ADC LSB through the
  conditioning, the replica and the subtraction.

7 Training convergence study
============================

7.1 Method
----------

The study runs the double-precision model of the adaptive receiver, with the
fixed-point update steps of the Interface Specification, sections 12 and 13,
through QUIET (30,000 vectors), TRAIN (60,000 vectors) and DATA (16,000
vectors) on the channel cases of the link tests, with the register values of
the adaptive tests (``CANC_STEP`` 6, 12, 13, ``FFE_STEP`` 8, 11, 5,
``ANNEAL`` 4096, ``T_SETTLE`` 256, ``EXPORT_MSE`` 0xC00, ``EXPORT_DWELL``
0x800). The ap build runs twice the vectors, so every run has the same number
of symbols. Each candidate runs with data seeds 1, 2 and 3 unless the table
says otherwise. The candidates are options of the model that are off by
default, so the reference file of the adaptive tests is unchanged. The runs
are made by ``make study-train`` (``dv/py/train_study.py``, at most three
processes), whose ``STUDY_FLAGS`` select the candidates, channels, seeds and
TRAIN length. The canceller figures of section 7.6 are made by
``make study-canc``.

The figures of a run are the TADP vectors until the export, the TADP vectors
until the TRAIN slicer SNR of the worst pair (over 1,024 symbols) stays within
1 dB of its final value ("settled"), the PAM16 symbol errors of the four pairs
over DATA after its first 2,000 vectors, and the slicer SNR of each pair over
the last 8,192 symbols of DATA. The seed spread is the largest difference,
over the pairs, between the best and the worst seed of one pair.

7.2 Candidates and results
--------------------------

The candidates are the following:

* ``base``: the schedule of the Interface Specification, cursor-only start.
* ``hold``: the DFE adapts alone (FFE held) for the first 8,192 TADP vectors,
  then the FFE anneal of section 13.2 starts.
* ``hold_anneal``: ``hold`` with the TRAIN anneal continued to FFE shift 13
  and the DFE shift stepped with it up to 8 before the export.
* ``anneal``: ``base`` with the same finer anneal.
* ``hold_pc``: ``hold`` with the FFE update multiplied by the fixed
  preconditioner ``Q^T Q``, ``Q = (1 - 0.75 z^-1)^2``, truncated to the 24
  taps, and ``FFE_START`` 6.
* ``reference``: TRAIN decisions taken from the transmitted PAM2 symbol
  (a receiver locked to a known training sequence), cursor-only start.
* ``table_hold``, ``table_ref``: a start from a table of four insertion-loss
  classes per rate (FFE taps 3 to 9 and DFE taps 1 to 16 in steps of 1/16),
  chosen by the mean ``|C|`` in TSET, with ``hold`` or with reference
  decisions.
* ``model90_hold``: ``hold`` from the pair-average MMSE FFE and DFE of the
  same cable model at 90 m.
* ``model_hold``: ``hold`` from the pair-average MMSE FFE (24 taps) and DFE
  (48 taps) of the cable model at the channel's own length.
* ``pair_hold``: ``hold`` from the MMSE FFE and DFE of a nominal cable at
  each pair's own length, so only the skin and dielectric spread of the pairs
  is unknown to the start.
* ``model_pc``: ``model_hold`` with the preconditioner of ``hold_pc`` at
  ``FFE_START`` 8, and ``model_pc_dwell`` the same with ``EXPORT_DWELL``
  0x4000.
* ``case_hold``: ``hold`` from the case's own FFE and precoder taps, the
  bound for any preset.

The table below gives the results on the noise-free channels. Each cell
gives the TADP vectors to the export, the TADP vectors until settled, the
symbol errors and the DATA SNR in dB over the pairs and seeds, with the seed
spread in parentheses. A dash means that the candidate was not run on that
channel. "No export" means that the MSE trigger did not hold within TRAIN, so
DATA ran with a zero precoder and every pair ended near 24 dB.

.. list-table:: Training candidates, noise-free channels, TRAIN 60,000 vectors
   :header-rows: 1
   :widths: 14 22 22 22 20

   * - Candidate
     - 100 m 10G full
     - 30 m 2.5G full
     - 55 m 10G full
     - 100 m 5G ap
   * - ``base``
     - no export
     - 14,331 / 2,683 / 0 / 48.70 to 49.13 (0.29)
     - 14,316 / 41,684 to 58,684 / 0 / 38.23 to 40.37 (1.24)
     - 101,404 to 102,620 / 101,684 to 106,684 / 94 to 109 / 28.82 to 34.00 (0.37)
   * - ``hold``
     - no export
     - 22,523 / 36,683 to 43,683 / 0 / 36.29 to 37.01 (0.69)
     - 50,780 to 53,628 / 48,684 to 58,684 / 684 to 962 / 27.29 to 28.51 (1.17)
     - 100,820 to 108,396 / 94,684 to 118,684 / 677 to 761 / 27.47 to 29.51 (0.37)
   * - ``hold_anneal``
     - no export
     - 30,715 / 37,683 to 43,683 / 0 / 36.34 to 37.20 (0.81)
     - -
     - -
   * - ``anneal``
     - -
     - -
     - seed 1: 22,508 / 58,684 / 0 / 38.20 to 39.92
     - -
   * - ``hold_pc``
     - no export
     - -
     - -
     - -
   * - ``reference``
     - no export
     - -
     - -
     - -
   * - ``table_hold``
     - no export
     - -
     - -
     - -
   * - ``table_ref``
     - no export
     - -
     - -
     - -
   * - ``model90_hold``
     - no export
     - -
     - -
     - -
   * - ``model_hold``
     - 22,508 / 32,684 to 37,684 / 39 to 54 / 29.25 to 32.69 (0.29)
     - 22,523 / 9,683 / 0 / 51.07 to 51.45 (0.22)
     - 22,508 / 23,684 to 35,684 / 0 / 43.57 to 44.33 (0.23)
     - 22,508 / 77,684 to 91,684 / 0 / 39.47 to 41.27 (0.35)
   * - ``model_hold``, TRAIN 200,000
     - 22,508 / 73,684 to 96,684 / 5 to 8 / 30.28 to 33.17 (0.25)
     - -
     - -
     - -
   * - ``pair_hold``
     - 22,508 / 23,684 to 47,684 / 26 to 49 / 29.53 to 33.93 (0.22)
     - -
     - -
     - 22,508 / 87,684 to 98,684 / 0 / 38.45 to 41.85 (0.23)
   * - ``pair_pc``
     - 22,508 / 37,684 to 41,684 / 1 to 2 / 30.92 to 34.35 (0.40)
     - -
     - -
     - -
   * - ``model_pc``
     - 22,508 / 37,684 to 41,684 / 1 / 31.11 to 33.65 (0.33)
     - 22,523 / 13,683 / 0 / 48.41 to 48.81 (0.27)
     - 22,508 / 25,684 to 35,684 / 0 / 43.07 to 43.50 (0.26)
     - 22,508 / 29,684 to 34,684 / 0 / 39.68 to 40.29 (0.17)
   * - ``model_pc_dwell``
     - 36,844 / 37,684 to 41,684 / 0 to 1 / 31.38 to 33.74 (0.18)
     - -
     - -
     - -
   * - ``model_pc_dwell``, TRAIN 120,000
     - 36,844 / 46,684 to 52,684 / 0 / 31.98 to 34.17 (0.27)
     - -
     - -
     - -
   * - ``case_hold``
     - 22,508 / 10,684 to 13,684 / 0 / 32.53 to 34.53 (0.28)
     - -
     - -
     - -

The noisy channels were run with ``model_hold`` and, on the 100 m channels
at 10G and 5G, with the preconditioned candidates of section 7.4. The table
below gives the results in the same form. The noisy cases are designed for a
slicer SNR of 30 dB on the worst pair at 100 m 10G, where PAM16 has symbol
errors.

.. list-table:: ``model_hold`` on the noisy channels
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Channel
     - Export (TADP vectors)
     - Settled
     - Symbol errors
     - SNR (seed spread)
   * - 100 m 10G full, ``model_hold``
     - 29,068 to 31,708
     - 20,684 to 27,684
     - 578 to 630
     - 27.63 to 29.81 (0.22)
   * - 30 m 2.5G full
     - 22,523
     - 9,683
     - 0
     - 50.75 to 51.05 (0.14)
   * - 55 m 10G full
     - 22,508
     - 16,684 to 21,684
     - 0
     - 41.12 to 41.93 (0.35)
   * - 100 m 5G ap
     - 22,508
     - 60,684 to 64,684
     - 0
     - 38.11 to 39.74 (0.20)
   * - 100 m 10G full, ``model_pc_dwell``, TRAIN 120,000
     - 36,844 to 37,340
     - 27,684 to 32,684
     - 115 to 148
     - 28.83 to 30.97 (0.21)
   * - 100 m 5G full, ``model_pc``
     - 22,518
     - 12,686 to 14,686
     - 0
     - 38.80 to 40.00 (0.17)
   * - 100 m 5G ap, ``model_pc``
     - 22,508
     - 25,684 to 30,684
     - 0
     - 38.35 to 39.10 (0.19)

The FFE regressor sets the pace of every candidate without a close start.
The table below gives the eigenvalue spread of its correlation matrix (pair 0)
and of the product with the preconditioner of ``hold_pc``
(``make study-train STUDY_FLAGS=--spread``).

.. table:: Eigenvalue spread of the FFE regressor

   ==========  =========  ====================
   Channel     Plain      With ``Q^T Q``
   ==========  =========  ====================
   30 m 2.5G   5          293
   55 m 10G    141        50
   100 m 5G    409        39
   100 m 10G   5,356      73
   ==========  =========  ====================

With the DFE taking the post-cursor, the FFE taps after the cursor leave the
error unchanged and the slow modes are those of the pre-cursor taps. Their
spread is still 853 to 1,253 over the pairs at 100 m 10G, because the MMSE cursor at that
length is the sample before the pulse peak (the first post-cursor, 1.20 times
the cursor, becomes ``b1`` of 1.6 after the FFE). The competing decision one
symbol later is the peak itself, which is why the DFE has its second stable
state there.

7.3 Findings
------------

The start point decides the outcome. From the cursor-only start no candidate
exports at 100 m 10G within 60,000 TADP vectors, with the FFE held or not,
with the preconditioner, and with reference decisions, which remove every
false lock and leave only the slow modes. The four-class table and a start
computed for a 90 m cable do not export either. A start within the pair
spread of the true channel exports at the first strobe the schedule allows
(22,508 TADP vectors, 22,523 at 2.5G) on every noise-free channel, and with
the preconditioner on the 100 m channels at 10G and 5G every noise-free
channel of both builds ends without symbol errors (section 7.4).

Holding the FFE while the DFE adapts helps only with a close start. From the
cursor-only start it moves the post-cursor into the DFE with the FFE gain
still at 1, and the joint solution is then reached along the slow modes. At
30 m 2.5G the end point drops from 48.70 to 49.13 dB to 36.29 to 37.01 dB,
and at 55 m 10G the export comes after 50,780 to 53,628 vectors with symbol
errors in DATA.

With a close start the end point no longer depends on the path. ``b1`` of
the exported set agrees within 0.01 over the seeds, and the seed spread of the
DATA SNR is 0.22 to 0.35 dB, against 1.24 dB at 55 m 10G for ``base``. The SNR
reached is close to that of the MMSE design of the channel case (pair 0: 44.2
against 44.7 dB at 55 m 10G, 51.3 against 51.7 dB at 30 m 2.5G). A finer
anneal at the end of TRAIN did not change the exported set or the end point
(``anneal`` against ``base`` at 55 m 10G, seed 1: within 0.23 dB on every
pair), because the spread comes from the start and not from the step noise.

At 100 m 10G a close start alone is not enough. ``model_hold`` and
``pair_hold`` export a correct set, but two pairs end near 29.5 dB with 26 to
54 symbol errors, against 32.53 to 34.53 dB and no errors from the case's own
taps, because the FFE is still converging along its slowest mode when the DFE
freezes. The preconditioner takes that mode: ``model_pc`` ends at 31.11 to
33.65 dB with one error per seed, and ``model_pc_dwell`` at 31.38 to
33.74 dB with one error in one of three seeds. With 120,000 TRAIN vectors
``model_pc_dwell`` ends at 31.98 to 34.17 dB with no errors on any seed,
within 0.55 dB of the case's own taps on the worst pair.
With a stricter export threshold (``EXPORT_MSE`` 0x300) the trigger never
holds within 120,000 vectors. The preconditioner must be off on short
channels, where it raises the spread: ``model_pc`` reaches only 48.41 to
48.81 dB at 30 m 2.5G against 51.07 to 51.45 dB for ``model_hold``, and 0.5 to
0.8 dB less at 55 m 10G. At 100 m 5G in the ap build it settles in 30,000
instead of 80,000 vectors at about the same SNR.

7.4 Chosen scheme
-----------------

TRAIN starts from a preset instead of the cursor-only start. The receiver
measures the far-end level of each pair in TSET, and the preset FFE (24 taps)
and DFE (48 taps) of the nearest insertion-loss class are loaded per pair over
the coefficient bus. The DFE then adapts alone for ``FFE_HOLD`` strobes
(8,192 in the study) before the FFE anneal begins. On the 100 m classes of
10G and 5G the FFE update is preconditioned with ``Q^T Q``,
``Q = (1 - 0.75 z^-1)^2``, and at 10G the export dwell is 0x4000 strobes and
TRAIN lasts 120,000 vectors. The export needs the MSE trigger and the export
guard of section 7.5. A TADP phase that does not export within its limit
restarts from the next class.

The table below gives the chosen scheme on every noise-free channel of both
builds, seeds 1 to 3, beside the slicer SNR of the reference file of the
adaptive tests (today's schedule, one seed, TRAIN 40,000 vectors). The
preset is the pair-average one of ``model_hold`` in every row.

.. list-table:: Chosen scheme on every noise-free channel
   :header-rows: 1
   :widths: 18 26 12 22 22

   * - Channel
     - Candidate
     - Symbol errors
     - SNR in dB (seed spread)
     - Today's schedule
   * - 30 m 10G full
     - ``model_hold``
     - 0
     - 48.28 to 48.77 (0.15)
     - 43.70 to 44.39
   * - 55 m 10G full
     - ``model_hold``
     - 0
     - 43.57 to 44.33 (0.23)
     - 38.89 to 39.29
   * - 100 m 10G full
     - ``model_pc_dwell``, TRAIN 120,000
     - 0
     - 31.98 to 34.17 (0.27)
     - no export
   * - 30 m 5G full
     - ``model_hold``
     - 0
     - 50.00 to 50.50 (0.25)
     - 47.00 to 47.28
   * - 55 m 5G full
     - ``model_hold``
     - 0
     - 47.18 to 47.79 (0.15)
     - 44.34 to 44.70
   * - 100 m 5G full
     - ``model_pc``
     - 0
     - 40.32 to 41.44 (0.23)
     - 29.08 to 34.16
   * - 30 m 2.5G full
     - ``model_hold``
     - 0
     - 51.07 to 51.45 (0.22)
     - 48.67 to 48.85
   * - 55 m 2.5G full
     - ``model_hold``
     - 0
     - 48.97 to 49.41 (0.14)
     - 47.03 to 47.60
   * - 100 m 2.5G full
     - ``model_hold``
     - 0
     - 44.83 to 45.73 (0.17)
     - 43.26 to 44.09
   * - 30 m 5G ap
     - ``model_hold``
     - 0
     - 50.15 to 50.62 (0.28)
     - 47.24 to 47.56
   * - 55 m 5G ap
     - ``model_hold``
     - 0
     - 47.18 to 47.83 (0.12)
     - 44.15 to 44.89
   * - 100 m 5G ap
     - ``model_pc``
     - 0
     - 39.68 to 40.29 (0.17)
     - no export
   * - 30 m 2.5G ap
     - ``model_hold``
     - 0
     - 51.00 to 51.34 (0.19)
     - 48.90 to 49.14
   * - 55 m 2.5G ap
     - ``model_hold``
     - 0
     - 48.90 to 49.45 (0.26)
     - 47.21 to 47.72
   * - 100 m 2.5G ap
     - ``model_hold``
     - 0
     - 44.80 to 45.65 (0.08)
     - 43.04 to 44.05

The preset table is data of the system, not of the block, so it can follow
the cable model of the product. The study shows that at 100 m 10G the preset
must match each pair to within a few percent of length, so a class spacing of
10 m is too coarse. The level measure was not validated as a class selector:
the mean ``|C|`` of one pair in TSET varies by up to 13 % between seeds. The
10GBASE-T startup allows a training time of the order of 100 ms to 1 s, that
is tens of millions of vectors, so a search over classes of 2 to 5 m with
about 60,000 to 120,000 TADP vectors each fits the product. A simulation
test can afford 100,000 to 300,000 vectors, that is one class: the 100 m 10G
run above takes 166,000 vectors from QUIET to the end of DATA.

A bit-exact preconditioner needs no multiplier. ``Q^T`` and ``Q`` are each two
passes of ``u[k] - u[k + 1] + (u[k + 1] >>> 2)`` (and the mirrored pass) over
the 24 gradient sums before the rounding, that is 96 adders of about 40 bits
per pair in four pipeline stages. One adder per stage is estimated to fit
2.5 ns in ASAP7, which was not synthesized. The tap loads use the existing
coefficient bus.

7.5 Export guard
----------------

The guard is judged in the strobe in which the MSE trigger of the
Interface Specification, section 13.4, would hold. It uses quantities that
are formed over the dwell window without a multiplier, since ``s[n]`` is
+1 or -1:

* cursor gain ``G = sum(Yu[n] * s[n]) / (1152 * N)`` over the ``N`` symbols
  of the window, with ``Yu`` the FFE output in units of 1/128 level,
* main FFE tap: the cursor tap 6 has the largest ``|Ff[k]|`` of the 24 taps,
* first DFE tap ``b1`` inside the window of the preset class.

The table below gives the quantities at the export, or at the end of TRAIN
without one, for the states met in the study.

.. list-table:: Guard quantities
   :header-rows: 1
   :widths: 34 22 14 30

   * - State
     - ``G``
     - Main tap
     - ``b1`` (class value)
   * - Correct sets from a preset (``model_hold``, ``pair_hold``, ``model_pc``, ``case_hold``, noise-free and noisy)
     - 0.90 to 1.10
     - 6
     - within 0.12 of the class value
   * - Correct sets from the cursor-only start (``base``, exported)
     - 0.97 to 1.01
     - 6
     - -0.03 to 0.65, no class
   * - Collapsed FFE (``FFE_START`` 5, 100 m 10G, end of TRAIN)
     - 0.00 (one pair of 12: 0.93)
     - 6
     - 0.25 to 1.05 (1.64)
   * - Early lock (``table_hold``, 100 m 10G, 4 pairs of 12)
     - 0.73 to 0.81
     - 5
     - 0.50 to 0.63 (1.64)
   * - One symbol late (decisions delayed by one symbol, exported)
     - 0.98 to 1.00
     - 7
     - 0.49 to 0.55 at 55 m 10G (0.96), 0.06 to 0.07 at 30 m 2.5G (0.37)
   * - Lock of ``hold_pc`` (100 m 10G, end of TRAIN)
     - 0.96 to 1.02
     - 6
     - 0.91 to 0.95 (1.64)
   * - Unconverged start (``model90_hold``, 100 m 10G, end of TRAIN)
     - 0.93 to 1.00
     - 6
     - 1.46 to 1.50 (1.64)

The rules below separate every correct set from every wrong lock in the
study, with margin:

* ``G`` from 0.75 to 1.25 (correct sets 0.90 to 1.10 at the export, up to
  1.16 at the end of TRAIN, collapsed FFE 0.00),
* the main FFE tap is tap 6 (the early lock has tap 5, the late lock tap 7),
* with a preset start, ``b1`` within 0.25 of the class value (correct sets
  within 0.12, the lock of ``hold_pc`` 0.69 below, the late lock 0.41 below).

A start that has not converged (``model90_hold``) passes the guard but not
the MSE trigger, which remains the test of convergence. The correlation of the
FFE output with the next decision (``sum(Yu[n] * s[n + 1])``) was measured as
well. It stays below 0.15 in every state but the early lock (0.21 to 0.24), so
it adds nothing to the main-tap rule and is left out.

7.6 Canceller tracking in DATA
------------------------------

In DATA the canceller error is the modulo-slicer error passed through the
time-reversed FFE. The update therefore has the right sign only while the
residual of the disturbed tap stays inside the decision interval of the PAM16
slicer. A residual ``r`` of peak ``P`` levels at the slicer, with the uniform
precoder output as regressor, gives an expected update of ``gain(P)`` times
the correct one. The table below gives the gain from the sawtooth error
(``make study-canc``).

.. table:: Gain of the DATA update against the peak residual

   ===========  ====  ====  ====  =====  =====  =====  =====
   ``P``        0.9   1.0   1.2   1.4    1.6    2.0    2.5
   ``gain(P)``  1.00  1.00  0.24  -0.05  -0.14  -0.12  -0.01
   ===========  ====  ====  ====  =====  =====  =====  =====

A push of a quarter of the largest echo tap, as in ``canc_manual_modes``, puts
a residual of about 1.6 levels at the slicer at 10G and about 1.0 level at
2.5G in the model (cursor tap of the FFE, precoder output up to 512 codes), so the model moves the tap 1,200 to 4,400 LSB the wrong
way at 10G and 10,000 LSB back at 2.5G in 5,000 symbols (``make study-canc``).
The figures of the design (632 LSB back at 10G, 2,900 LSB away at 2.5G) fit
the same curve if the AGC gain of the testbench puts the 2.5G residual
between about 1.3 and 2.4 levels, but the slicer level of the testbench runs
was not measured, so this is not shown. The regressor is aligned: moving it by one symbol either way in the model reduces
the movement of a small push to noise (under 160 LSB) at both rates, while a
consistent wrong-way drift needs the sawtooth.

Within the decision interval the tracking is linear and slow. At the reset
``CANC_D`` a push of 1/8 to 1/64 of the tap returns 5 to 7 % in 5,000 symbols
at 10G and 3.4 to 3.8 % at 2.5G (time constants of about 80,000 and 140,000
symbols).
The rate differs with the FFE energy of the channel, which scales the adjoint
error.

The fix is in the specification and the test, not in the hardware. DATA
tracking holds only for residuals below one PAM16 level at the slicer, and a
larger disturbance is a divergence for the recovery supervisor. The test must
push by at most 1/16 of the tap in DATA (residual of at most 0.4 level) and check
that the tap moves back, and the specification should state the tracking
time constant at the reset ``CANC_D``.

8 Review of the training redesign
=================================

The scheme of section 7.4, with the specification text of its registers,
phases, guard and restart, was reviewed by a reviewer who had only the
requirements, the Interface Specification and the plan. The table below
lists the findings T1 to T18, each with its fix or the reason for none. A
finding without a fix is also listed in the known issues.

.. list-table:: Training redesign review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - T1
     - high
     - A restart that expects the host to write another cable class in the 256 strobes of TSET cannot finish 288 window writes in time, so the preset start loads a mix of two classes.
     - The presets can be written at any time and take effect only at the next preset start. The text that asked for writes in TSET is removed (Interface Specification, section 13.3).
     - Case ``b1_attempt`` of ``make test-sched``. No top-level test rewrites the presets during TADP.
   * - T2
     - medium
     - The B1 rule compared ``b1`` with the live preset register, so a preset written during TADP moved the reference of the running attempt, and a preset never loaded was still checked.
     - ``b1_preset_o`` holds the value latched at the DFE preset start, and the rule is armed only after a DFE preset start of the same attempt (sections 11 and 13.4).
     - ``make test-eq`` (latched value), case ``b1_attempt`` of ``make test-sched``
   * - T3
     - high
     - A lasting frequency error of a timing slave accumulates phase over TRAIN and DATA beyond the timing-loss limit and the canceller window, and the 20 ppm table could not hold.
     - The specification now states that a slave's frequency error is removed outside the block and gives the tolerance as a phase budget in codes (sections 6.2 and 13.2). Slave training from reset is not met and is listed.
     - ``train_slave_freq_10g``, ``train_slave_freq_2g5`` (known failures)
   * - T4
     - medium
     - The timing loop ran from the TDFE entry with a preset start. At 30 m 10G one pair settled at -103 codes and 27 dB in the design and the bit-exact model.
     - The loop is held in TDFE and in TADP while ``A`` is below ``FFE_FLOOR`` for both starts (section 13.2).
     - ``adapt_timing``, ``adapt_wander``
   * - T5
     - medium
     - The reset ``FFE_HOLD`` sent every cursor-only start through TDFE, which the study found among the worst candidates.
     - TDFE is entered only with ``FFE_HOLD`` not 0 and ``PRESET_EN`` set (section 13.1).
     - Case ``starts`` of ``make test-sched``
   * - T6
     - medium
     - The step shift of the first FFE update of TADP, read one cycle before its enable, was not defined for the phase before TADP.
     - The FFE shift control is ``FFE_START`` in TSET and TDFE, ``A`` in TADP and ``FFE_FLOOR`` elsewhere (section 13.2). Before the fix the design drove ``FFE_FLOOR`` there.
     - Case ``first_ffe_shift`` of ``make test-sched``, every adaptive top-level test
   * - T7
     - medium
     - A gain measure over 1,024 symbols has a spread of about 0.06 at 100 m 10G, so some correct sets fail the GAIN rule. A five-seed run made with that block rejected the correct set of data seed 5 (pair 0 measured 1,472 against ``GAIN_MAX`` 1,440), and training exported only at TRAIN vector 74,898.
     - The block is 16,384 symbols (section 11). The spread of a block mean comes from the post-cursors that ``Yu`` still holds before the DFE, and section 11 states it. The bit-exact model with a 1,024-symbol block reproduces the rejection of seed 5, and with the specified block exports at vector 37,962 with 1,109 to 1,147 on the four pairs. ``GUARD_GAIN_MEAS`` makes the measure readable.
     - ``make test-eq``, ``adapt_100m_10g`` over five seeds (``make test-long``), ``make guard-gain``
   * - T8
     - medium
     - A restart keeps the timing phase and the canceller state of the failed attempt, so the next attempt can fall into the same lock.
     - None in this release. A restart reloads the equalizers from the presets, and the restart limit ends a repeated lock with the full-retrain request.
     - ``adapt_guard_late`` (restarts reload the FFE presets)
   * - T9
     - medium
     - Training had no stated progress bound.
     - Section 13.5 states the bound, and the assertion ``a_train_progress`` of ``dk_sched`` checks it. There is no sby form of it.
     - Case ``progress_bound`` of ``make test-sched``, ``adapt_train_limit``
   * - T10
     - low
     - Updates of vectors read before the preset start land on the preset taps.
     - None. The disturbance is at most 0.07 per DFE tap, and TDFE removes it. Both models follow the same rule.
     - Every adaptive top-level test (compared with the bit-exact model)
   * - T11
     - low
     - After an export and a flush in TRAIN the DFE stays frozen, so a second export can send the untrained preset.
     - A flush cycle aborts a running export like a strobe that leaves TRAIN and ends the DFE freeze, so the attempt after the flush trains the DFE again and its export sends the taps trained since the flush (Interface Specification, section 12.6). Assertions in ``dk_sched``, ``dk_export`` and ``dk_super`` check that a flush ends the freeze and the export and that no initialization pulse falls while an export streams.
     - ``export_flush_abort``, ``export_flush_done``, ``export_flush_preset_ap``, case ``flush_export`` of ``make test-sched``, the export proof of ``make formal``
   * - T12
     - low
     - The guard is thin in some cases: without a preset start the ``hold_pc`` lock passes both remaining rules, and the early lock's gain straddles ``GAIN_MIN``.
     - Section 13.4 states which rule rejects which lock and that ``MAIN_EN`` must stay set.
     - ``adapt_guard_late`` (the MAIN rule)
   * - T13
     - low
     - The FFE write at ``c_adc(w) + 27`` lengthens the FFE loop, and ``FFE_PC`` on a short channel raises its fastest mode nine-fold.
     - ``FFE_PC`` is set only with the 100 m presets of 10G and 5G. The NumPy model has the same delay.
     - Every adaptive top-level test
   * - T14
     - low
     - The gain sum width and its clamp were not stated.
     - Section 11 states the width and the clamp.
     - ``make test-eq``, proof ``sat_no_wrap``
   * - T15
     - low
     - A preset write in DATA abandons a running snapshot, although presets are not checkpointed.
     - A window write to an FFE or DFE preset word leaves a running snapshot alone, and a write to any other word, unmapped ones included, still abandons it (Interface Specification, section 14.5). The bit-exact model follows the same rule.
     - ``recov_snap_preset``, ``recov_snap_preset_ap``, case ``preset_write`` of ``make test-ckpt``
   * - T16
     - low
     - ``RESTART_LIMIT`` allows at most 15 restarts in one TRAIN.
     - Section 13.5 states that a longer search leaves TRAIN through the full-retrain request.
     - ``adapt_train_limit``
   * - T17
     - low
     - Neither the host nor a test can see which pair failed which guard rule.
     - ``GUARD_STATUS`` holds the failing rules of every pair at the last guard failure and the restart count of the running TRAIN (sections 9.2, 13.4 and 13.5).
     - ``adapt_guard_late``, ``adapt_train_limit``, ``adapt_train_limit_ap``, case ``check_gain_rule`` of ``make test-model``
   * - T18
     - low
     - The B1 compare in one cycle is about 2 ns, and the preset words and passes add about 21,000 flops.
     - ``make syn-super`` gives +853 ps, ``make syn-ffe`` 363,068 cells at +321.6 ps and ``make syn-dfe`` 57,749 cells at +566.4 ps.
     - ``make syn-super``, ``make syn-ffe``, ``make syn-dfe``

9 Review of the cable diagnostics plan
======================================

The plan of the cable diagnostics (``dk_diag``) was reviewed before its
specification by a reviewer who had only the requirements, the plan and the
Interface Specification of release 1.0. The table below lists the findings
D1 to D5 with the fix in the Interface Specification, section 16, and the
tests that cover each.

.. list-table:: Cable diagnostics review
   :header-rows: 1
   :widths: 5 8 29 30 28

   * - Ref
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - D1
     - high
     - The echo taps are read after the digital AGC. With the partner
       sending in DATA, ``GA`` falls to about 0.45 of its QUIET value on a
       30 m cable, so an open at twice its fault threshold in QUIET reads as
       high impedance in DATA, and a mismatch disappears.
     - Every threshold is given before the AGC. The engine reads the pair's
       ``GA`` first and scales each threshold by it (section 16.2), and
       ``DIAG_GA`` reports the gain that was used.
     - ``diag_live_10g``, ``diag_live_5g_ap`` (the same sections scanned in
       QUIET and in DATA at different gains give the same class and
       distances within the tolerance)
   * - D2
     - medium
     - A skip, origin and threshold segments counted in taps and shared by
       every rate fit one rate only. Set for 10G, a 2.5G scan starts 4.6 m
       out and misses a short at 3 m. Set for 2.5G, a 10G scan reports the
       hybrid's own tail at 0.4 m on every pair.
     - Every setting counted in taps is in a register set per rate, chosen
       by the current rate at the start, with reset values per build
       (section 16.3).
     - ``diag_<rate>_a`` and ``diag_<rate>_b`` at every rate of both builds
       with the reset settings, each with a fault at the first scanned tap
   * - D3
     - medium
     - The echo moves in the canceller with each pair's receive phase. An
       origin calibrated at phase 0 puts a fault at 4.0 m at 4.9 m on a pair
       locked 1.7 taps later, outside the tolerance.
     - The origin of each pair is the hybrid peak found in a leading window
       of its own taps, plus a per-rate calibration offset, and the skip
       counts from it (section 16.2).
     - ``diag_2g5_b`` (pair 0 sampled 2 symbols late, pair 3 1.7 symbols
       early)
   * - D4
     - low
     - A reflection whose peak lies just past the last tap (an open at about
       31.6 m at 10G) is reported as a whole high-impedance reflection.
     - A run that contains the last tap carries ``CUT``, and one that starts
       at the first scanned tap carries ``TAIL`` (section 16.2).
     - ``diag_<rate>_a`` (a fault at the first scanned tap with ``TAIL`` and
       an open at the reach limit with ``CUT``, at every rate of both builds)
   * - D5
     - low
     - A block reset that aborts a scan and still raises ``DIAG_DONE``
       cannot be built, because the reset clears the status too.
     - A block reset clears the results to class none, ``DIAG_STATUS``,
       ``DIAG_ERR_CNT`` and ``DIAG_DONE`` (section 16.5).
     - ``diag_reset_midscan``, ``diag_reset_midscan_ap`` (reset in mid-scan,
       then a results read and a start in the first access after reset)
