=========================
Disko-DSP Test Plan
=========================

1 Approach
==========

Every test runs in a C++ harness on Verilator with assertions on, from random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) and with a
fixed seed. The harness drives the ports of ``dk_dsp`` and compares every
output, every cycle, with the bit-exact C++ model of the block. The model and
the tests are written from the Interface Specification only. A cycle watchdog
fails a test that does not finish. ``make test-top-model`` runs every test
with a second copy of the model in place of the design, so a test whose own
expectations disagree with the model fails without any RTL.

The AFE model applies the responses of the channel generator (cable insertion
loss for 30, 55 and 100 m, hybrid echo, three NEXT aggressors, AWGN) on an
oversampled grid, samples with the phase words and their stated latency, and
quantizes to 10 bits with clipping. The link partner precodes PAM16 with the
generator's coefficients, or in the adaptive tests with the coefficients the
block exports. A double-precision NumPy model of the same algorithm gives the
reference slicer SNR.

``dk_thp`` also has a unit testbench, which compares the precoder with the
bit-exact model and with a double-precision direct-form precoder. ``dk_ckpt``
has a unit testbench (``make test-ckpt``) with its own cycle model written from
the Interface Specification, section 14. It models every coefficient holder of
the build, with reads answered two cycles after the request, writes landing one
cycle later and random adaptation updates in between, and compares the bus,
the events and the status with the model every cycle. Its diagnostic cases
(``diag_stream``, ``diag_snap_rb``, ``diag_flush``, ``diag_random_mix``)
offer diagnostic reads beside APB traffic, snapshots, rollbacks, commands,
mode and rate changes, resets and flushes of the diagnostic buffer. They check
against the model that the other requesters' bus cycles are unchanged, and
independently of it that the reads reach the bus in request order as reads,
that each answer is the word its holder sampled four cycles after the grant,
that only a flush drops a read, and that a free bus gives one read per clock.
Its self-test (``make test-ckpt-bench``) lets the model stand in for the
design and requires each of 12 planted faults to be caught. The recovery part of
``dk_super`` (``dk_recov``) has a unit testbench (``make test-super``) with its
own cycle model of the Interface Specification, section 15, a behavioural
stand-in for ``dk_ckpt`` and scripted MSE, flag, saturation, timing-loss and
acknowledge inputs, and compares every output every cycle at every rate of
both builds. Its self-test (``make test-super-bench``) lets the model stand in
for the design and requires each of 22 planted faults in a copy of the model
to be caught. The training schedule ``dk_sched`` has a unit testbench
(``make test-sched``) with its own cycle model of the Interface Specification,
sections 13.1 to 13.5. Directed cases take TRAIN through TSET, TDFE and TADP
to the export, select the cursor-only and the preset start, check that the
first FFE update of TADP reads ``FFE_START`` after reset and after a restart,
fail each guard rule on one pair until the stop, run attempts without a DFE
preset start in which the B1 rule must not apply, reach the training limit in
TDFE and in TADP, place the stop on the exact strobe of the progress bound
of section 13.5 for three sets of limits, and flush in TRAIN during and after
an export, after which the DFE must adapt again and the next TADP export. The assertion ``a_train_progress``
checks the same bound in every case. A random run of both builds then draws modes, rates, flushes, the
configuration, the MSE and the guard measures, and must reach an export, a
guard failure, a restart, a stop and both starts. Every output is compared
with the model every cycle.

The cursor gain measure of the export guard is checked outside CI by
``make guard-gain``. It runs training tests on the model harness with
``+guard_dump``, which prints ``GUARD_GAIN_MEAS`` and the FFE taps of every
pair at the end of TRAIN, and computes the expected measure in NumPy
(``dv/py/guard_gain.py``) from those taps and the cable model alone: the
combined response ``g`` of cable and FFE, its decision lag (the first lag
above half the largest tap) and the spread of a block mean given in the
Interface Specification, section 11. A pair fails when its measure lies more
than four standard deviations and one unit from ``g[d]``. With ``--numpy``
the script checks the NumPy model's own measure at its guard judgment the
same way.

The NumPy adaptive model can close the timing loop of the Interface
Specification, section 6 (``dv/py/tim_loop.py``). Each vector is then sampled
at the loop phase left by the last update at least 28 clocks before its ADC
strobe (28 vectors at 10G), with the channel generator's linear interpolation
between the response grid points. The closed-loop reference of
``adapt_timing`` (``dv/tests/cases/adapt_ref_loop.txt``) is made this way.
Outside CI, ``make tim-loop`` checks the sampler against the fixed-phase taps
of the channel generator at eight codes (largest difference at most ``1e-6``
ADC LSB) and runs the loop alone in the DATA scenarios of ``tim_converge``,
``tim_converge_slave`` and ``tim_wander`` against the limits of those tests.

Gate-level runs sit outside CI. ``make gl-reset-<unit>`` starts a unit
netlist from X in Icarus and checks its control outputs out of reset.
``make gl-top`` builds the full-build harness with the routed or synthesized
netlists of ``dk_regs``, ``dk_super``, ``dk_ckpt``, ``dk_diag``,
``dk_timing``, ``dk_rxcond`` and ``dk_slicer`` in place of their RTL and runs
``data_30m_10g`` and ``ffe_divergence`` against the model as usual. A copy
of the slicer netlist with one decision bit inverted on one condition failed
``data_30m_10g`` at cycle 8,793, so the netlists are in the compared path.
``make gl-unit-ffe`` runs the ``dk_ffe`` bench on the whole netlist, or on
the netlists of its five parts joined by the RTL of ``dk_ffe`` when the
parts are routed or ``GL_PARTS=1`` is set.

2 Test list
===========

The table below lists the tests of ``make test``. The suite and the build of
each test are defined in the test runner. A name with the suffix ``_ap`` runs
the same test on the ap build, and ``_noisy`` adds the channel's AWGN.

Training from the presets is the longest run of the suite, so ``make test``
runs it on one channel length per rate and build, noise-free and with AWGN,
with one data seed: 100 m at 10G, 55 m at 5G and 30 m at 2.5G in the full
build, 100 m at 5G and at 2.5G in the ap build. The noise-free 100 m runs
carry the 45 dB residual check with adapted coefficients. The other twenty
``adapt_<length>m_<rate>`` tests run in ``make test-long`` at the length of
``make test``. Every noise-free case also runs there on five data seeds with
DATA four times as long, against the NumPy model's mean over its own five
seeds, and the runner reports the worst, the mean and the spread of the
design's seeds for the SNR and for its gap to the reference.
The SNR target on every channel model is still measured in ``make test`` by
the ``data_*`` tests, and the burst, divergence and latency targets by their
own tests.

.. list-table:: Tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``thp_*`` (unit)
     - Random PAM16 streams against the bit-exact model and the direct-form
       reference within the rounding bound; pre-fold values on the fold edges,
       rounding ties, fold counts of 7 and -8; reordered, duplicate,
       incomplete and out-of-range load streams; loads in DATA and in reset;
       reset in mid-stream; DATA entry 63 and 64 clocks after the last change;
       bus writes to the shadow set in DATA; every rate of both builds; flush.
   * - ``data_<length>m_<rate>``
     - DATA mode end to end on each channel model and rate of both builds,
       noise-free and with AWGN: bit-exact against the model, no symbol errors
       on noise-free channels, slicer SNR within 0.5 dB of the NumPy
       reference, and the MSE and SNR margin registers against an estimator
       run over the port values.
   * - ``latency_10g``
     - ADC port to PCS port latency at 10G, measured with a marker, failing
       above 28 clocks.
   * - ``fold_boundary``
     - Symbols at the modulo-fold boundary end to end, in the precoder and in
       the slicer.
   * - ``tim_converge``, ``tim_converge_slave``, ``tim_wander``
     - The timing loop in DATA mode converges from a phase offset with a
       bounded residual frequency error, in master and in slave mode, and
       tracks a bounded wander.
   * - ``tim_wrap``
     - A pair's phase word crosses 1023/0 both ways and dithers on the
       boundary in DATA mode, bit-exact and with no SNR loss.
   * - ``tim_loss``
     - The unwrapped phase beyond the limit reports timing loss.
   * - ``canc_lead``, ``canc_rates``
     - The leading echo of a newer symbol stays inside the canceller window
       after a phase movement of one symbol, and the leading taps cancel at
       every rate.
   * - ``adc_missing``, ``adc_offstrobe``, ``underrun``
     - Converter and PCS port errors, their flags, counters and interrupts.
   * - ``load_faults``, ``load_in_data``
     - Load stream faults through the top, and no load accepted in DATA.
   * - ``reset_midtraffic``, ``reset_first_cycle``, ``reset_held_apb``
     - Reset in mid-traffic, an APB access, a load word and an ADC vector in
       the first cycle after reset, and an access whose setup cycle falls in
       reset.
   * - ``rate_change``
     - Rate changes of both builds with their flush cycle, and a refused rate.
   * - ``apb_protocol``, ``apb_unmapped``, ``reg_reset_values``
     - Back-to-back transfers, wait states, every PSLVERR case, PSTRB and
       register reset values.
   * - ``commit_rates``, ``commit_b2b``, ``coef_rw``, ``coef_update_collision``
     - Commit on the strobe at every rate, window accesses right behind a
       commit, coefficient write and read-back in every holder's range, and a
       bus write meeting a loop update.
   * - ``header_check``
     - The C register header against the block through APB.
   * - ``irq_clear_strobe``
     - ADC_MISSING (byte 0) and ACK_IGNORED (byte 2) raised in TRAIN, then
       cleared by writes of ones to ``IRQ_STATUS`` with each of the 16
       ``pstrb_i`` values. Only the bits in bytes whose strobe is set clear
       (Interface Specification, section 9.1). The test computes every read
       from that rule on its own, besides the comparison with the model, and
       checks ``irq_o`` with every bit enabled. An ignored acknowledge
       reported in the access cycle of a clear of byte 2 keeps its bit.
   * - ``loops_data``, ``loops_data_clean``
     - AGC, DC and baseline-wander loops in TRAIN and DATA with a DC offset
       and a slow baseline ramp at the ADC. The loop states read over the
       coefficient window equal a replay of the loop equations over the
       test's own samples and the port errors, and move toward the target,
       the offset and the ramp. No symbol errors on the noise-free case.
   * - ``flags_counts``
     - Clipped, impulse and missing vectors. CLIP_CNT, IMP_CNT and
       ADC_MISS_CNT equal the counts of the stimulus, and MSE and the loop
       states hold through the impulse hang-over and follow only unflagged
       vectors.
   * - ``counter_saturation``
     - UNDERRUN_CNT holds at 0xFFFF after 70,000 underruns, clears on a
       write, and counts the event of the clearing cycle.
   * - ``sat_sources``
     - Each saturation source on its own (a clamped conditioned sample, an
       echo replica or canceller output, a NEXT replica, the unfolded FFE
       value, the timing phase) against counts from the stimulus, with the
       SATURATION interrupt bit.
   * - ``rate_change_data``
     - A change to 2.5G in DATA with traffic: the flush cycle, no output from
       vectors before the flush, then DATA at 2.5G with its own coefficients
       and no symbol errors.
   * - ``test-model``
     - Hand-computed checks of the model alone: first FFE and DFE updates,
       the canceller block schedule, and convergence of the echo, FFE and
       adjoint paths on small cases. Four constructed echo tap vectors give
       a diagnostic result of every flag, a tie in the hybrid window and in
       the run, a scaled gain, a negative origin and a saturated distance,
       worked out by hand, and twelve random vectors are checked against a
       separate whole-vector search of the rules of the Interface
       Specification, section 16.2.
   * - ``adapt_<length>m_<rate>``
     - Training through QUIET, TRAIN (presets, TDFE, FFE anneal, export into
       the link partner's precoder) and DATA on each channel model, rate and
       build, noise-free and with AWGN, compared bit for bit with the model.
       Every register keeps its reset value. The host writes only
       ``ADAPT_CTRL`` (the enables, ``SCHED_EN``, ``PRESET_EN``, and
       ``FFE_PC`` where the preset file says so) and the preset of the
       channel's class over the coefficient window, read back. Checks: TDFE
       seen, one export, ``GUARD_FAIL_CNT`` and ``RESTART_CNT`` 0 at the
       end of TRAIN and ``GUARD_STATUS`` 0 after the DATA window,
       ``GUARD_GAIN_MEAS`` of every pair inside the ``GUARD_GAIN`` limits at
       the end of TRAIN, and no symbol errors on noise-free channels. The slicer SNR is taken over the
       window of the NumPy reference (``dv/py/adapt_model.py``) at the end of
       DATA, at least 32,768 symbols per pair after at least 8,192 symbols of
       DATA. It must be steady (two standard deviations of the estimate, from
       16 block means, at most 0.1 dB, and a change of at most 0.15 dB when
       the older half of the window is left out) and within 0.5 dB of the
       reference. On the noise-free 100 m model the combined echo and NEXT
       residual with the adapted coefficients must be at least 45 dB below
       the echo.
   * - ``adapt_guard_late``
     - The one-symbol-late preset of the 55 m 10G channel (``late`` in the
       preset file) leads TRAIN into the DFE's second stable state. Each
       trigger is rejected by the export guard: no export word on the port
       and none at the partner, ``GUARD_FAIL_CNT`` and ``RESTART_CNT``
       counting, the ``RESTART`` interrupt, the phase back in TSET and the
       preset loaded again (FFE taps read in TDFE). After ``RESTART_LIMIT``
       restarts the next rejection raises ``full_retrain_o``, ``STATUS``
       bit 8, ``FULL_RETRAIN_CNT`` and its interrupt, and the schedule stays
       in TADP with no export. The FFE main tap of every pair is then tap 7.
       ``GUARD_STATUS`` counts every restart, and at the stop it holds
       ``RESTARTS`` equal to ``RESTART_LIMIT`` and ``MAIN_FAIL`` set for
       every pair whose main tap, read from the FFE taps, is not tap 6.
   * - ``adapt_guard_collapse`` (``make test-long``)
     - The collapsed set of the guard study on the 100 m 10G channel: the
       cursor-only start with ``FFE_STEP`` 0x00050B05 (``FFE_START`` 5),
       ``SCHED_HOLD`` 0x10000040 (``ANNEAL`` 4096), ``EXPORT_DWELL`` 0x800
       and no training limit, every other register at reset. The NumPy model
       reaches the trigger with the FFE collapsed about 109,000 strobes into
       TRAIN and rejects it by GAIN on every pair (``make study-train`` with
       ``--cand collapse --chan 100:10g:full --seeds 1 --train 270000
       --set gain_en=1 main_en=1 b1_en=1 restart_limit=3``, which rejects
       at TRAIN vector 108,897). The first restart must
       come within 218,000 TRAIN strobes, with no export word before it and
       none at the partner, ``GUARD_FAIL_CNT`` and ``RESTART_CNT`` 1, the
       phase in TSET, ``GAIN_FAIL`` set in ``GUARD_STATUS``, and a
       ``GAIN_FAIL`` bit set on exactly the pairs whose ``GUARD_GAIN_MEAS``
       lies outside the ``GUARD_GAIN`` limits.
   * - ``adapt_train_limit``
     - ``TRAIN_LIMIT`` 40 on a correct preset: every attempt restarts on the
       limit, exactly ``T_SETTLE + TRAIN_LIMIT * 256`` strobes after the one
       before, with ``GUARD_FAIL_CNT`` 0, the same restart checks and the
       same stop after ``RESTART_LIMIT``. ``GUARD_STATUS`` counts the
       restarts and names no rule. QUIET drops the request and clears the
       count, and the next TRAIN restarts again instead of stopping, with a
       count of one.
   * - ``adapt_impulse``
     - Impulse bursts during training from the preset of the 100 m 2.5G
       channel, with the same SNR checks over the unflagged vectors and the
       residual check. The assertions of every adaptive unit check that no update
       uses a flagged vector.
   * - ``adapt_rate_change``
     - Rate changes while adapting: the remaining canceller error shrinks by
       the same factor per symbol at every rate.
   * - ``adapt_dfe_boundary``
     - A three-tap channel with a first post-cursor of 1.5 times the cursor,
       DFE only: the feedback across the two lanes of a vector locks with no
       decision errors in the last quarter, and the export follows.
   * - ``adapt_timing``
     - The timing loop enabled from QUIET in master mode at ``KP_SHIFT`` 2,
       ``KI_SHIFT`` 8 and ``KO_SHIFT`` 2, and held by the schedule until the
       anneal of a preset start ends. The slicer SNR is held within 0.5 dB of
       the NumPy model run with the same detector and loop, which samples
       echo, NEXT and the far end at its own loop phase. The settled phase of
       both and the fixed-phase SNR at the design's phase are figures.
   * - ``sched_phases``, ``reset_mid_schedule``
     - Schedule phases and timers over ``SUPER_STATUS``, holds and
       initialization, and a reset in mid-schedule with an access in the
       first cycle after it.
   * - ``export_backpressure``, ``export_taps_hold``
     - Export under random backpressure, the word held while not accepted,
       tap 1 limiting, and the DFE taps read over the bus unchanged from the
       first export word on.
   * - ``export_abort_quiet``, ``export_abort_off``, ``export_abort_reset``
     - An export aborted by a mode change or a reset in mid-stream, with the
       status bits, the interrupt and the next export after the abort.
   * - ``export_flush_abort``, ``export_flush_done``, ``export_flush_preset_ap``
     - A rate change in TRAIN while an export streams and after it has
       completed: the flush aborts the running export, the DFE taps move
       again in the next TADP, and the second export sends taps trained
       since the flush, not the cursor-only or preset start, equal to the
       taps read back.
   * - ``apb_reset_begun``, ``regs_new``
     - APB accesses begun one, two and several cycles before reset ends, and
       the new registers, shadows, live copies and counters.
   * - ``coef_collision_adapt``, ``sat_update_counts``
     - A bus write and an update meeting on one coefficient of the echo,
       NEXT, FFE and DFE (the bus write wins, a read returns the value before
       the update), and update saturation counts.
   * - ``dfe_clamp_flush``
     - A summing-point clamp on every TRAIN vector up to a rate change, so
       that a clamping vector stands at every stage from ``c_adc + 16`` to
       ``c_adc + 20`` in the flush cycle: ``SAT_DFE`` counts exactly the
       vectors whose ``c_adc + 20`` is before the flush cycle.
   * - ``partner_loss`` (unit)
     - Partner-side loss of the precoder against a double-precision direct
       form on the 100 m 10G coefficient sets.
   * - ``canc_manual_modes``, ``canc_manual_modes_2g5``
     - With ``SCHED_EN`` clear and the echo and NEXT updates enabled, direct
       mode changes between QUIET, DATA and TRAIN: an echo tap moved off its
       case value is updated in every mode and, in QUIET, moves back toward
       it.
   * - ``canc_clamp_limits``
     - The canceller output clamped at both limits, seen at the slicer
       through one FFE tap, with the echo saturation events counted.
   * - ``ckpt_*`` (unit)
     - SECDED code against an independent computation (every single-bit error
       corrected, every double-bit error detected); snapshots with and without
       APB traffic, promotion and rollback with every holder word checked;
       every abandon cause, also in the completion cycle; preset writes that
       leave a snapshot running and writes just outside the preset ranges
       that abandon it; bank commands on
       every state and every pair of coinciding commands; rollback with no
       valid bank; single and double injected errors; stop and flush during a
       rollback; reset in mid-snapshot and mid-rollback with an access in the
       first cycle after it; a random mix. Both builds.
   * - ``adapt_drift`` (``make test-long``)
     - A million DATA vectors on ``ch_30m_10g_late``, the 30 m 10G channel
       sampled 5/16 symbol late, whose FFE (loaded from the case with the
       precoders, because blind training does not reach it) has a negative
       real response relative to its cursor above about 0.6 of Nyquist. The
       cancellers train from zero in QUIET and adapt at ``CANC_D`` 11, the
       only register not at its reset value. The
       test checks the negative response, and that the echo and NEXT
       residual and the slicer SNR do not fall by more than 1 dB and 0.5 dB
       and the canceller norm moves less than 0.5 dB. Plain-error LMS loses up
       to 20 dB of residual on the same run in the NumPy model.
   * - ``canc_track_rate_<rate>`` (10G and ap 5G in ``make test``, the
       others in ``make test-long``)
     - DATA on the 30 m case with its fixed coefficients and precoders, the
       echo and NEXT updates enabled in DTRK at the reset ``CANC_D``. The AFE
       raises the hybrid echo gain by 0.5 dB. After half a time constant the
       part of the step left on the echo taps, projected on the taps before
       the step, gives the time constant of every pair, which must be within
       25 % of the Interface Specification, section 12.4.
   * - ``canc_track_step_<rate>``, ``canc_track_drift_<rate>``
       (``make test-long``)
     - The same link with the echo gain raised by 1 dB at once, or lowered
       by 1 dB over four time constants. The return is the first point after
       which the echo and NEXT residual of the coefficients read over the bus
       is at least 45 dB below the echo and the slicer SNR of the next 16,384
       symbols is within 0.5 dB of its value before the change, on every
       pair, within 12 time constants of the step or 10 of the end of the
       drift. The return time is a figure.
   * - ``train_slave_freq_10g``, ``train_slave_freq_2g5``
     - Training from reset through the schedule with the preset start, as a
       timing slave with ``KP_SHIFT`` 2, ``KI_SHIFT`` 8 and ``KO_SHIFT`` 2,
       the partner's signal drifting at the tolerated residual frequency
       error of section 13.2 (+20 ppm at 10G, -20 ppm at 2.5G) from the
       first TRAIN strobe, echo and NEXT without it. The export within
       65,536 TRAIN vectors, no symbol error in DATA on the noise-free 30 m
       case and no timing loss are required. The phase error is the
       sampling phase of the partner's signal against the phase the loop
       settles on at the end of DATA. Its largest value in TRAIN and in DATA
       must stay within the offset the trained link tolerates, measured
       afterwards with the loop and every update stopped: the largest offset
       of a ladder from 8 to 256 codes at which, in both directions, every
       pair's slicer MSE stays below ``MSE_TARGET`` with no symbol error.
   * - ``train_slave_budget_10g``, ``train_slave_budget_2g5``,
       ``train_slave_drift_10g``, ``train_slave_drift_2g5``
     - The same training and checks within the residual error budget of
       section 13.2, with ``TIM_STEP`` written to ``KP_SHIFT`` 2,
       ``KI_SHIFT`` 8 and ``KO_SHIFT`` 14. The budget tests build up 12
       codes at 10 ppm on the partner's signal from the first TRAIN strobe
       and then hold them (+10 ppm on 30 m 10G, -10 ppm on 100 m 2.5G). The
       drift tests apply a lasting +0.1 ppm on 30 m 10G and -0.1 ppm on
       100 m 2.5G. The largest phase move in TRAIN from the phase at its
       start and the phase error against the lock point are figures.
   * - ``adapt_wander`` (``make test-long``)
     - Phase word peak, sampling-phase residual against the last slot before
       a 17 codes rms wander (at most a quarter of it) and the FFE centroid
       (at most 0.25 taps) over 400,000 DATA vectors.
   * - ``canc_quiet_blip``
     - Ten QUIET excursions of one or two strobes in DATA with the cancellers
       adapting and ``SCHED_EN`` clear, each one clock later than the one
       before, so the updates dropped on a selection change fall on every
       round-robin block. The schedule returns to HOLD and then DTRK.
   * - ``recov_paths_10g``, ``_5g``, ``_2g5`` and the ap cases
     - One run through every recovery path at each rate: divergence with no
       valid bank to FR_REQ, acknowledge and READAPT back to WATCH, promotion,
       rollback and VERIFY back to WATCH with the restored words checked,
       the episode limit, a divergence with ``X`` set, the acknowledge
       timeout to FULL, ``REC_EN`` cleared, a divergence in the verify
       window, READAPT ending out of margin, failure by timing loss, and QUIET
       dropping both requests.
   * - ``recov_stuck_adc`` (R12)
     - One pair's ``adc_valid_i`` held low in DATA: ``fr_req_o`` rises in the
       cycle given by ``FLAG_LIMIT``, with no rollback and the valid bank kept.
   * - ``recov_ack`` (R13)
     - Acknowledges before a request, twice, in READAPT and in FULL are
       ignored and counted. ``fr_req_o`` falls after the first one, FULL comes
       exactly ``ACK_TIMEOUT`` strobes after a missing one, and a mode change
       during a rollback stops it with both banks invalidated.
   * - ``recov_episode_rollback``, ``recov_sat_divergence``
     - The episode limit during a rollback (``rb_stop``, words already written
       kept) with a corrected word counted, and a divergence by the saturation
       rule alone followed by an uncorrectable word that ends the rollback in
       FR_REQ.
   * - ``recov_reset``
     - Resets in mid-snapshot and mid-rollback with an APB access and a
       coefficient-window read in the first cycle after each, and every
       recovery register back at its reset value.
   * - ``recov_regs``, ``header_check``
     - Reset values, masks, byte strobes, read-only errors, the ``MSE_CEIL``
       limit, counters, W1C of the new interrupt bits, and the C header
       against the specification tables.
   * - ``burst_recovery``, ``burst_recovery_valid`` (R15)
     - A full-scale 2,000-symbol impulse burst on one pair in DATA, before and
       with a valid snapshot: the MSE is back within 0.5 dB of its value before
       the burst 10,000 symbols after it, with no retrain request and no
       rollback.
   * - ``ffe_divergence``
     - An FFE cursor tap written to three quarters of its value: divergence
       detected within 4,096 symbols, and the MSE within 0.5 dB of its value
       before the fault 20,000 symbols after it.
   * - ``burst_in_snapshot``
     - An impulse burst during a snapshot write abandons it, and the older
       bank stays valid and is restored by a later rollback.
   * - ``ecc_single_rollback``, ``ecc_double_rollback``
     - A single-bit error injected with ``CKPT_INJECT`` is corrected and
       counted and the rollback completes. A double-bit error ends the
       rollback at that word and raises ``fr_req_o``.
   * - ``rate_change_linked`` (R4)
     - A rate change from 10G to 2.5G in DATA (5G to 2.5G in the ap build):
       flush, both banks empty, recovery back to IDLE, and ``full_retrain_o``
       held until QUIET.
   * - ``persistent_fault``, ``persistent_fault_latent_ap``, ``slow_drift``,
       ``recurring_fault``, ``recurring_fault_expired`` (R2)
     - An FFE step committed 16 times too large ends in fast retrain within
       the bound after one rollback. A slow rise of the noise is detected
       against a reference that never rises. A second divergence within the
       episode length of the last rollback raises ``fr_req_o`` after a
       promotion, and one after it rolls back again.
   * - ``snap_start_divergence`` (R3)
     - A divergence that starts with a snapshot write: the snapshot holding the
       diverged set is never promoted, and the older bank is restored.
   * - ``ceiling_26db`` (S1)
     - A diverged FFE on a link at 26 dB slicer SNR whose MSE stays below twice
       the reference is caught by the ceiling within 4,096 symbols, and no
       snapshot is promoted.
   * - ``sat_rule_flagged`` (R15)
     - FFE clamps on flagged vectors do not trip ``SAT_LIMIT``, and the same
       clamps on unflagged vectors trip it.
   * - ``recov_rollback_flush``
     - A divergence declared at the strobe that samples a new rate, so the
       ``rb_start`` of the ROLLBACK entry falls in the flush cycle with a
       VALID bank: no word is written back, ``ROLLBACK`` and ``FULL_RETRAIN``
       are counted, ``fr_req_o`` stays low, both banks are EMPTY after the
       flush and ``full_retrain_o`` rises at the end of the second cycle after
       that strobe. The ``rb_empty`` path itself cannot be reached at the top
       level (see the known issues).
   * - ``recov_snap_preset``
     - Window writes to the first and last FFE and DFE preset words during a
       snapshot in DATA: the snapshot completes and is counted, the presets
       read back as written, and a tap write in the next snapshot abandons
       it.
   * - ``thp_bus_b1_limit``
     - Bus writes to precoder tap 1 below, at and beyond the limit, both
       signs, including words whose upper 16 bits are not a sign extension:
       the tap reads back limited to 16383 or -16383, each limited write
       counts once in ``LOAD_ERR_CNT`` and raises ``irq_o`` in the sixth cycle
       after the commit strobe, and the precoder uses the limited value after
       the DATA entry, compared every cycle with the model and the reference
       precoder.
   * - ``cbus_commit_cycles``
     - At every rate a committed write of a timing offset changes ``phase_o``
       in the fourth cycle after the commit strobe (the write lands at the end
       of the third).
   * - ``cbus_read_cycles``
     - A ``COEF_CMD`` read set up in cycle ``r`` reads the AGC gain, which
       grows by a known step every clock, as it stands in ``r + 3`` and
       completes after four wait cycles, and a read set up in the commit
       strobe is taken in the cycle after it.
   * - ``adapt_ctrl_cycles``
     - Setting and clearing ``DFE_EN`` with the schedule off changes the soft
       values at the PCS port from the sixth cycle after the register write,
       because the controls follow ``ADAPT_CTRL`` two cycles after the write.
   * - ``status_ready_cycle``
     - The ``STATUS`` ready bit of a pair whose shadow is changed by a bus write
       landing in cycle ``L`` reads clear from ``L + 1`` through ``L + 64`` and
       set from ``L + 65``, at the fastest rate and at 2.5G.
   * - ``init_bus_collision``
     - With ``HOLDOFF`` at 1 the TRAIN strobe is placed so that the FFE and
       DFE initialization at the TSET entry falls from three cycles before to
       three cycles after the landing of a committed write to an FFE or DFE
       tap. Read back in TSET, the tap holds the written value when the write
       lands in or after the initialization cycle, and the initial value
       (the cursor value of ``FFE_INIT`` or zero) when it lands earlier.
   * - ``timing_bus_collision``
     - With ``SCHED_EN`` clear and ``TIM_EN`` set the timing loop updates
       ``PH`` and ``IN`` in every clock of a TRAIN link at one strobe per
       clock. A committed write to either word lands in a cycle of its loop
       update and reads back unchanged in the next cycle, and the loop is
       shown to move the word again afterwards.
   * - ``thp_bus_load_collision``
     - A load word for an open set transfers from four cycles before to four
       cycles after the landing of a committed write to the same precoder
       tap. The tap always reads back the bus value. A word taken after the
       landing is a duplicate and raises ``LOAD_ERR_CNT`` by one, and a word
       taken in or before the landing cycle raises nothing.
   * - ``diag_abort_rate``
     - A scan of four pairs at the fastest rate is aborted by a rate change
       while pair 2 is scanned. Pairs 0 and 1 hold the result computed from
       the loaded taps, pairs 2 and 3 read aborted, ``ABORTED`` is set and
       ``irq_o`` rises with ``DIAG_DONE`` three cycles after the flush cycle.
       A refused rate code in mid-scan aborts nothing. A scan at 2.5G then
       uses the 2.5G settings, and a start whose start cycle is the flush
       cycle of the change back aborts its pairs at once.
   * - ``diag_flush_end``
     - Flushes from a rate change at one strobe per clock, placed on the
       cycles around the end of a one-pair scan. A flush in the last result
       cycle lets the pair finish with ``ABORTED`` clear, and one in the
       result cycle of pair 2 of a two-pair scan keeps its result and aborts
       pair 3. A flush in the cycle after the last result cycle carries
       ``diag_done``, which sets ``DIAG_DONE``, and a clear of ``DIAG_DONE``
       whose access cycle is the next cycle leaves it clear. A start in that
       flush cycle is taken and aborted at once, and its own ``diag_done``
       keeps ``DIAG_DONE`` set against the same clear. A start while busy in
       the cycle before a flush, whose ``diag_error`` falls in the flush
       cycle, and one in the flush cycle itself each count one
       ``DIAG_ERR_CNT`` and abort the scan. ``irq_o`` rises in the cycle of
       section 16.6 in every case.
   * - ``diag_abort_mode``
     - The same abort by a change to QUIET. A scan in the unchanged mode ends
       normally, and a one-pair scan ends in the result cycle that sections
       14.1 and 16.4 give for a free bus (``u + 264`` at 10G, ``u + 143`` at
       5G in the ap build). A start in the cycle of a mode change aborts the
       selected pairs with ``BUSY`` clear, and with ``BUSY`` set it counts
       one ``DIAG_ERR_CNT`` and aborts the running scan. An abort in the
       result cycle of pair 2 keeps its result and aborts pair 3, and one in
       the result cycle of the last pair lets the scan finish. A start with no
       pair in an abort cycle raises ``DIAG_DONE`` and leaves ``ABORTED``
       clear.
   * - ``diag_abort_rollback``
     - On a 30 m DATA link with the recovery enabled and a VALID bank, the
       divergence is placed so that the ``rb_start`` falls in mid-scan: the
       pair finished before reads its result, the others read aborted, and
       ``DIAG_DONE`` reaches ``irq_o`` three cycles after the ``rb_start``.
       A second scan started during the rollback gets the bus only after the
       rollback's last write and reads the restored taps. The restored
       timing offsets of pairs 0 and 3 show on ``phase_o`` in the exact
       cycles of section 14.6, so the rollback is not delayed.
   * - ``diag_start_rollback``
     - A start whose start cycle is the ``rb_start`` cycle: every selected
       pair reads aborted, ``BUSY`` is never set, nothing is counted as an
       error, and the rollback restores ``OF[3]`` in its own cycle.
   * - ``diag_start_busy``
     - A start while ``BUSY`` is set is ignored and counted, ``DIAG_CTRL``
       takes its fields, and the running scan ends with its own pairs and
       polarity. With the measured one-pair scan length checked against
       sections 14.1 and 16.4, a result read set up in the result cycle
       returns the old value and one set up in the next cycle the new value,
       ``DIAG_STATUS`` shows ``BUSY`` and the pair in the result cycle and is
       clear in the next, a start in the last result cycle is an error and
       a start in the next cycle is taken. ``DIAG_ERR_CNT`` keeps its count
       without ``pstrb_i[0]`` and clears on a write.
   * - ``diag_apb_collision``
     - ``COEF_CMD`` reads during a four-pair scan each complete after four
       wait cycles with the right word. Committed writes to a pair ahead of
       the scan show in its result, and to a pair behind it do not. A
       committed write to the reflection peak of a one-pair scan, swept over
       the scan, switches the result once from the new to the old tap, at
       the offset that sections 8.1, 9.3 and 14.1 give.
   * - ``diag_snapshot_collision``
     - A scan started while a snapshot runs ends after it. ``CKPT_STATUS``,
       read every other cycle, shows the snapshot running for its ``W + 4``
       cycles, ``SNAP_DONE_CNT`` is 1 and nothing is abandoned, and the
       results match the loaded taps.
   * - ``diag_reset_midscan``
     - A block reset in mid-scan clears every result, ``DIAG_STATUS``,
       ``DIAG_CTRL``, ``DIAG_ERR_CNT`` and ``DIAG_DONE``, and no event
       follows. A result read and, after a second reset, a start set up in
       the first cycle out of reset are taken, the start scanning the
       cleared taps to no reflection on every pair.
   * - ``diag_random``
     - Twenty-four scans, each with new rate settings (including negative
       and large origins, a first tap beyond the last and every segment
       shift), gains, echo taps, pairs and polarity. Some meet a second
       start, window reads, a mode change, a rate change or a reset. An
       uninterrupted scan gives the result of the rules of section 16.2 on
       every selected pair, an interrupted one shows finished pairs followed
       by aborted ones, and ``DIAG_ERR_CNT`` counts the second starts.
   * - ``super_*`` (unit)
     - Every row of the recovery state table, every exit and its commands,
       the priorities at one strobe, the reference and margin limits, snapshot
       start, abandon, probation, promotion and discard, saturation windows,
       the flagged-count failure, the episode limit and the recent-rollback
       rule, acknowledges, rate-change flushes, counts of 0 and counts beyond
       16 bits, and seeded random runs with live register changes. Both
       builds, every rate.
   * - ``diag_<rate>_a``, ``diag_<rate>_b``
     - Cable diagnostics at every rate of both builds (``_ap`` on the ap
       build). The generator's fault cases put one fault per pair over the
       30 m case: an open and a short at three or more distances across the
       rate's reach, a 1 m section of 120 ohm and one of 80 ohm. QUIET runs
       with a silent partner, the AGC off and a different gain per pair
       (1.0, 1.5, 0.75 and 1.25), then the four pairs are scanned with the
       reset settings, whose values are read and checked first. The class
       must equal the true class, the distance must lie within one tap plus
       3 % of the true distance, ``DIAG_GA`` must equal the written gain, and
       the hybrid tap must lie within one tap of the largest echo sample of
       the window. The fault at the first scanned tap must carry ``TAIL``,
       the one at the reach limit ``CUT``, and no other fault a flag. In
       ``diag_2g5_b`` pair 0 is sampled 2 symbols late and pair 3 1.7
       symbols early. The hybrid peak of pair 0 moves by two taps, so an
       origin that did not follow it would put the short at 4.1 m 1.02 m
       off, beyond the tolerance of 0.63 m.
   * - ``diag_normal_<length>m_<rate>``
     - The same training and scan on the terminated 30 m 10G, 55 m 5G,
       100 m 5G and 100 m 2.5G cases, and on the 55 m 2.5G and 100 m 5G
       cases of the ap build: class no reflection with ``TAP``, ``DIST``,
       ``PEAK`` and both flags at 0 on every pair.
   * - ``diag_quiet_settle_<rate>`` (``make test-long``)
     - The errors of the scanned echo taps at unit gain against the channel
       after 40,000 and 48,000 symbols of QCAN on the fault case ``b`` of
       the rate, one test per rate of each build. After 48,000 symbols every
       tap must lie within 10 % of the rate's smallest reset mismatch
       threshold, and within 10 % of the reset mismatch threshold of its own
       segment, with the segment counted from the pair's hybrid peak.
   * - ``diag_live_10g``, ``diag_live_5g_ap``
     - One 1 m section of 120 or 80 ohm per pair between 5 and 20 m. The
       pairs are scanned in QUIET at a gain of 2.25 and again in DATA at unit
       gain, after 8,192 symbols with the partner sending, the cancellers
       adapting from the case's coefficients and no symbol error. Both scans
       must give the true class and a distance within the tolerance, and the
       two distances must agree within it.


The diagnostic tests take their expected values from the true fault
positions that the channel generator writes into each fault case (metres
and round-trip symbols), never from a scan. QUIET runs 320 strobes of HOLD
and QSET and then 48,000 symbols of QCAN at the reset ``CANC_Q``.

The scan compares each tap only with the thresholds of its own segment
(section 16.2), so ``diag_quiet_settle_<rate>`` (``make test-long``) also
holds each tap to 10 % of the mismatch threshold of its segment. The limit
of 10 % of the smallest threshold fails at 2.5G in the full build (20.4
against 18.3, Known Issues), and the limit per segment is met at every
rate. In a probe with the bit-exact model standing in for the
design, which gave the same 20.4, that error sits on tap 16 of pair 0, the
peak of the short at 4.1 m in segment 0, whose threshold is 1,929, and every
other scanned tap lay within 5.2. The largest errors fall 2.2- to
3.4-fold from 40,000 to 48,000 symbols, so the taps are
still settling, and in the probe the largest error sat on the largest
scanned tap. The table below gives the figures of one run on the design
(seed 42). The ratio is the largest over the scanned taps of the error over
the mismatch threshold of the tap's segment, and its limit is 0.10.

.. table:: Scanned echo tap error after QCAN, unit gain (``make test-long``)

   =====  =====  ==============  ==============  ==============  ==============
   Build  Rate   Largest 40,000  Ratio 40,000    Largest 48,000  Ratio 48,000
   =====  =====  ==============  ==============  ==============  ==============
   full   10G    83.7            0.09            30.2            0.04
   full   5G     86.5            0.04            25.5            0.04
   full   2.5G   69.4            0.06            20.4            0.03
   ap     5G     84.5            0.05            38.4            0.04
   ap     2.5G   60.4            0.06            22.7            0.05
   =====  =====  ==============  ==============  ==============  ==============

With the limit per segment, 40,000 symbols of QCAN also meets it on these
cases. The tests keep 48,000 symbols.

A smaller ``CANC_Q``, tried in a probe outside the suite, left larger
errors after the same QCAN. Taps near a reflection that runs past the last
tap keep moving at about the size of the farthest thresholds, because the
part beyond the window is never cancelled. ``dv/py/diag_expect.py``
applies the scan rule with the reset settings to the ideal echo taps of a
case and prints each fault's peak against its thresholds.

3 Mutants
=========

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
``rtl/`` and runs the test the row names. The rows are deliberate test bugs,
never a switch in the design. They were drawn by ``dv/mutants/draw.sh`` (half
from control logic) before any run, 37 rows over the eleven units, of which
36 remain (a row leaves the table when its line is gone). Five rows were
written by hand for the training redesign: the preconditioner and the gain
measure (``ffe-004``, ``dfe-004``, against ``make test-eq``) and the TDFE
exit, the export guard and the restart limit (``super-008`` to
``super-010``, against ``make test-sched``). Four rows were drawn later
by the same script from the lines of ``dk_diag`` and ``dk_ckpt_diag``, and
all four fell in ``dk_diag`` (``diag-001`` to ``diag-003`` against
``diag_random``, ``diag-004`` against ``diag_abort_mode``), 45 rows in all. A row is
killed when its test fails, the cycle watchdog included. A build error or a
wall-clock time-out is no kill. A row whose mutation leaves the optimized
Yosys netlist of its module unchanged is equivalent, and a waived row carries
its reason in ``dv/mutants/waivers.tsv``. The target fails on any survivor.
A row whose line moved follows its text when exactly one line of the file
holds it, and the verdict names the new line. A row whose text is gone or not
unique is stale and fails the target. Each verdict gives the CPU time of the
row, its build included.

Each row names the shortest test known to kill it. The FFE rows run on the
unit bench of ``dk_ffe`` and ``dk_dfe``, which compares every FFE tap with
its reference in every cycle. The DFE rows run on ``sat_update_counts``,
which adapts both equalizers in TRAIN with every output compared with the
model, because the unit bench checks the DFE taps only after an
initialization. The comment header of the table gives the earlier test of
each retargeted row and the reason.

The top-level copies are verilated without the DFG pass (``-fno-dfg``) and
compiled at -O0 through the compiler cache, which the unmutated copy fills
before the first row. Without the pass, a mutation inside an expression
changes only the generated files of its own logic, so the other files are
cache hits. A mutation that adds or removes signals, such as a generate
condition or a width, changes the model headers and recompiles the whole
model. The log of the table ends with its cache hits, misses and hit rate.

4 Formal proofs
===============

``make formal`` proves properties of small units with SymbiYosys and runs a
Verilator testbench for each proof. Every proof has its own harness in
``dv/formal/<proof>/``, which instantiates the units on their ports, models
their environment from the Interface Specification and states each property
as a single clocked expression, the form the formal front end accepts. The
testbench of the proof drives the same harness with seeded random stimulus for
a fixed number of cycles and holds the same properties as concurrent SVA. It
fails on any assertion and when a case that its properties depend on never
occurs.

A proof passes when its job proves every property and its testbench passes.
A failed, undecided or timed-out job fails the target. Each job is unbounded
(k-induction or PDR) or states its depth, and the table below gives the reason
that depth covers the property. ``FORMAL_JOBS``
(default: the number of cores) sets how many jobs run side by side, and
``FORMAL_TIMEOUT`` (default 120 s) limits each job and each testbench. A job
file with tasks runs as one job per task, and its proof passes only when
every task passes. The target prints one line per proof and ends with the
count of passed and failed proofs.

The table below lists the proofs. No size is reduced, because each unit is
small at its full size. The times are the wall-clock seconds of each job in
one run of ``make formal`` with four jobs side by side. A proof with tasks
lists the time of each task.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 10 20 40 10 14 6

   * - Proof
     - Modules and sizes
     - Property
     - Engine
     - Bound
     - Time
   * - ``secded``
     - ``dk_ckpt_enc``, ``dk_ckpt_dec``, ``dk_ckpt_fix``, the full (39,32)
       code
     - For any data word and any two error positions (a position above 38
       inverts nothing, equal positions cancel): the codeword is that of
       section 14.3, written out independently in the harness. A word without
       error passes unchanged and is neither corrected nor uncorrectable.
       Every single-bit error, in a data, check or parity bit, is corrected to
       the written data with the syndrome of the decode table. Every
       double-bit error is uncorrectable and never reported as corrected.
     - smtbmc (Yices)
     - Depth 1. The units are combinational, so one step with free inputs
       covers every data word and every error pair.
     - 5 s
   * - ``ckpt_arb``
     - ``dk_ckpt_arb``, ``dk_ckpt_diag`` and ``dk_coef_window`` of the full
       build, 22 modeled holders and the OR of their answers, full widths
     - The bus carries, one cycle after the grant, exactly the first valid
       request in the order APB window, rollback, snapshot, diagnostic, or
       nothing, and the grants match, so at most one requester owns a cycle
       and no window request is lost. A read that the window raises in cycle
       ``g`` finds the word of its own address, as it stands in ``g + 2``, on
       the ORed answer in ``g + 3``. ``COEF_RDATA`` takes that word at the
       end of ``g + 3`` and holds its value in every other cycle, so the
       window takes each answer once and never the answer to a rollback,
       snapshot or diagnostic request. The harness keeps the diagnostic
       requests taken in a ring of two. The diagnostic is granted exactly in
       the cycles that no other requester takes and no flush falls in while
       the ring holds a request, and the bus then carries the oldest one as a
       read, so none is lost, repeated or reordered. A bus cycle granted to
       the diagnostic never has its write bit set. ``diag_ready_o`` is high
       exactly when the ring holds fewer than two requests, from the second
       cycle out of reset. A diagnostic read granted in ``g`` is answered
       once on ``diag_rsp_o`` in ``g + 4`` with the word of its address as it
       stands in ``g + 2``, unless a flush falls in ``g + 1`` to ``g + 3``,
       and ``diag_rsp_o`` carries no other answer. Each holder answers two
       cycles after the bus request and drives 0 without a hit. The word read
       is its address XOR a key that is free in every cycle, so a word taken
       from another request or cycle differs. The APB side of the window, the
       rollback and snapshot requests and the diagnostic request and flush
       are free in every cycle, which includes every pattern that
       ``dk_regs``, the rollback, the snapshot and ``dk_diag`` can raise.
     - ABC PDR
     - Unbounded
     - 43 s (two jobs side by side on a shared machine)
   * - ``export``
     - ``dk_export``, 4 pairs of 48 taps (192 words)
     - Under any ``ex_ready``, strobe, mode and reset pattern: ``ex_valid_o``
       rises in the cycle after a start and stays high without a gap up to
       the last transfer or an abort. Words go out in pair then tap order,
       none lost or repeated, with ``ex_last_o`` on word 191. A word not
       accepted is held unchanged. The outputs are 0 while ``ex_valid_o`` is
       low. The coefficient is the tap value of the cycle before the word
       first appears, tap 1 limited. A strobe leaving TRAIN aborts the export,
       before its first word at ``t0``, and a last transfer in that strobe
       cycle completes it. The done and abort events follow one cycle later.
       Each tap value is its pair and tap XOR a key that is free in every
       cycle, so a tap taken from a wrong place or cycle differs.
     - ABC PDR
     - Unbounded
     - 18 s
   * - ``canc_tap_update``
     - ``dk_canc_rr``, two ``dk_canc_err`` and ``dk_canc_coef`` (echo with 16
       taps, NEXT with 3 sets of 8 taps), gradients free, full and ap builds
       as tasks ``full`` and ``ap``
     - Every tap of an enabled canceller is written at least once in any 8
       consecutive fed clocks, so the count of fed clocks since its last
       write stays below 8. The vectors of each source are assumed at least
       S clocks apart, and the rate changes only with a flush.
     - smtbmc (Yices)
     - Unbounded, k-induction with k = 18
     - 4 s (full), 4 s (ap)
   * - ``recov_progress``
     - ``dk_recov``, ``rec_cfg_i`` free at full width with only
       ``EPISODE_LIMIT`` held constant, MSE, flag, saturation, checkpoint and
       acknowledge inputs free
     - Every run of states outside IDLE, WATCH with X clear, FR_REQ, READAPT
       and FULL lasts fewer than B = 4 (EPISODE_LIMIT 256 + 1) + 8 clocks. A
       strobe is assumed at least every 4 clocks.
     - smtbmc (Bitwuzla)
     - Unbounded, k-induction with k = 4
     - 1 s
   * - ``sat_no_wrap``
     - One task each: ``rnd``, ``counter`` (``dk_counter``, width 3),
       ``canc`` (``dk_canc_coef``, 16 taps, full 26-bit words), ``ffe``
       (``dk_ffe_lms`` with ``dk_ffe_step``, 2 lanes, taps 0, 5, 7 and
       23), ``dfe`` (``dk_dfe``, taps 1 and 48) and ``timing``
       (``dk_timing``, full build)
     - Every saturating update matches the clamped reference for any previous
       value and step and never wraps, and its event is raised exactly when
       a clamp occurs. The canceller event leaves ``dk_canc_coef`` in the
       cycle of the write. The DFE event leaves its register one cycle after
       the update and also carries the summing-point clamps, which the flush
       masks. The timing reference reads the loop shifts and ``master_i`` of
       the previous cycle, as the unit does. The statistics counter never
       wraps. The full 24-tap FFE is selected with ``-G AllTaps=1``.
     - smtbmc (Bitwuzla)
     - Unbounded, k-induction with k = 1
     - 1 s (rnd), 1 s (counter), 5 s (canc), 24 s (ffe), 31 s (dfe), 92 s
       (timing)

The table below lists the testbenches of the proofs. Each runs with seed 1
(``FORMAL_SEED``).

.. list-table:: Formal testbenches
   :header-rows: 1
   :widths: 12 10 78

   * - Proof
     - Cycles
     - Cases that must occur
   * - ``secded``
     - 20,000
     - Words without error, double-bit errors, and a single-bit error at each
       of the 39 positions.
   * - ``ckpt_arb``
     - 20,000
     - Window reads answered and window writes, window answers in the cycle
       before or after the answer to a rollback or snapshot read, bus
       requests without a hit, rollback and snapshot grants, and rollback and
       snapshot requests held behind a higher one. Diagnostic grants,
       diagnostic requests held behind a higher one, answers, answers dropped
       by a flush, a full buffer and a run of at least three diagnostic
       grants in a row. The window sees random accesses to its registers with
       the handshake of ``dk_regs``, the diagnostic offers a request in 70 %
       of the cycles and flushes in 2 %, and the block is reset every 4,000
       cycles.
   * - ``export``
     - 40,000
     - Completed exports, aborted exports, starts dropped at ``t0``, held
       words, limited tap 1 words, and a last transfer in a strobe cycle that
       leaves TRAIN.
   * - ``canc_tap_update``
     - 200,000
     - Runs of eight fed clocks in the full and the ap build.
   * - ``recov_progress``
     - 400,000
     - Runs that end, and runs ended by the episode timer.
   * - ``sat_no_wrap``
     - 100,000
     - Clamps of the counter, the canceller, the FFE, the DFE and the timing
       loop, and FFE steps of the cursor pair.

The proofs do not cover the snapshot and rollback requesters of ``dk_ckpt``,
whose bus timing is checked by the ``dk_ckpt`` unit testbench, nor the
snapshot's choice of its own answers, nor the ``SUPER_STATUS`` bits and
``EXPORT_LIMIT_CNT`` of the export. The ``ckpt_arb`` harness writes the OR of
the holders' answers itself, so the OR in ``dk_dsp`` and the APB handshake of
``dk_regs`` around the window are not part of the proof.

5 Coverage
==========

``make coverage`` runs ``make test`` on coverage builds of both top-level
harnesses and of the ``dk_thp``, ``dk_ckpt`` and ``dk_recov`` unit benches
(Verilator ``--coverage-line`` and ``--coverage-user``). Every simulation
writes its own data file, and ``dv/cov/report.py`` sums them over both builds
and every bench. The figures count the files under ``rtl/`` only. A line is
hit when a statement block that contains it ran. A branch is an arm of an
``if``, ``else if``, ``else``, ``case`` item or ``?:`` operator as Verilator
instruments it. The target fails below 90 % of lines or of branches, or when
a cover point is not hit, and prints both figures and every unhit cover
point. CI computes the figures from the suite run itself, so the suite is
not run twice.

The table below gives the figures of one run of ``.ci/run`` on a clean clone
(the unit benches and the 179 top-level tests of ``make test``, both builds),
to which the data of the three tests ``init_bus_collision``,
``timing_bus_collision`` and ``thp_bus_load_collision``, added after that
run, were joined from a rebuilt coverage harness before
``dv/cov/report.py`` was run.

.. list-table:: Coverage of the RTL
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Target
   * - Lines
     - 98.3 % (2,472 of 2,514)
     - at least 90 %
   * - Branches
     - 98.6 % (970 of 984)
     - at least 90 %
   * - Cover points
     - 41 of 41 hit
     - every point

Most unhit lines are constant functions (the tree shape of ``dk_csa_reduce``
and the offset table of ``dk_canc_err``), which run during elaboration and
never in simulation. They are counted, not excluded. Two cover points, an
initialization meeting an update in the FFE and in the DFE, were removed
because the schedule never lets the two meet (section 5.2). The 17 cover
points of the cable diagnostics and of the diagnostic reads of ``dk_ckpt``
were added after that run and are not part of these figures.

5.1 Exclusions
--------------

The table below lists what the figures leave out. ``dv/cov/exclusions.txt``
holds any further exclusion with its reason, and it is empty in this release.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - Code between ```ifndef SYNTHESIS`` and its ```else`` or ```endif``
     - Feeds only assertions (for example the bus-only copy of the canceller
       words in ``dk_canc_coef``). It is not part of the netlist.
   * - Assertions and cover statements
     - Verilator does not count them as lines or branches.

5.2 Cover points
----------------

The cover points are ``cover property`` statements in ``dv/cov``, bound into
the design modules, so the RTL carries none of them. The table below lists
them. A point bound into a module with several instances is hit when any
instance reaches it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 35 65

   * - Cover points
     - Hit when
   * - ``c_phase_off`` to ``c_phase_dtrk``
     - The schedule is in each of OFF, HOLD, QSET, QCAN, TSET, TADP and DTRK.
   * - ``c_rec_idle`` to ``c_rec_full``
     - The recovery supervisor is in each of IDLE, WATCH, ROLLBACK, VERIFY,
       FR_REQ, READAPT and FULL.
   * - ``c_arb_apb_rb``, ``c_arb_apb_snap``
     - The APB window and the rollback, or the APB window and the snapshot,
       request the coefficient bus in one cycle. A rollback and a snapshot
       never request together, because ``dk_ckpt`` never runs both (its
       assertion ``a_snap_rb_exclusive``), so that pair has no cover point.
   * - ``c_arb_apb_diag``, ``c_arb_rb_diag``, ``c_arb_snap_diag``
     - A buffered diagnostic read waits in a cycle in which the APB window,
       the rollback or the snapshot requests the bus.
   * - ``c_ckpt_diag_full``, ``c_ckpt_diag_drop``
     - The diagnostic request buffer of ``dk_ckpt`` holds two requests, and a
       diagnostic flush meets a read in flight.
   * - ``c_diag_no_reflection`` to ``c_diag_aborted``
     - A pair's result shows each class written by a scan: no reflection,
       open, short, high impedance, low impedance and aborted. Class none is
       the reset value, so it has no cover point.
   * - ``c_diag_cut``, ``c_diag_tail``
     - A pair's result has the ``CUT`` flag, or the ``TAIL`` flag, set.
   * - ``c_diag_abort_flush``, ``c_diag_abort_mode``, ``c_diag_abort_rb``
     - A flush, a change of the current mode or a ``rb_start`` command falls
       in a cycle in which ``DIAG_STATUS.BUSY`` is set.
   * - ``c_diag_start_busy``
     - A start while a scan runs raises the error event.
   * - ``c_echo_bus_update``, ``c_next_bus_update``
     - A bus write lands in the block of echo or NEXT taps that an update
       writes in the same cycle.
   * - ``c_ffe_bus_update``, ``c_ffe_bus_init``
     - A bus write and an update, and a bus write and an initialization, meet
       in the FFE in one cycle. An initialization never meets an update, so
       that pair has no cover point. The initialization is written only in
       the cycle after the strobe that enters TSET, with ``SCHED_EN`` set
       (Interface Specification, section 13.3). The phase is then TSET, which
       disables the FFE and DFE updates (section 13.2), and the recovery
       supervisor is in IDLE outside DATA (section 15.4).
   * - ``c_dfe_bus_update``, ``c_dfe_bus_init``
     - The same two collisions in the DFE.
   * - ``c_timing_bus_phase``, ``c_timing_bus_integ``
     - A bus write to the phase or to the integrator in a cycle of its loop
       update.
   * - ``c_loop_bus_update``
     - A bus write to an AGC, DC or baseline-wander state in a cycle of its
       update.
   * - ``c_thp_bus_load``
     - A bus write and a load word on the same precoder tap in one cycle.
   * - ``c_counter_clear_event``, ``c_irq_clear_event``
     - A counter cleared, or an interrupt bit written with one, in a cycle of
       its event.
   * - ``c_rate_full_10g``, ``c_rate_full_5g``, ``c_rate_full_2g5``,
       ``c_rate_ap_5g``, ``c_rate_ap_2g5``
     - DATA at every rate of both builds.
   * - ``c_thp_fold_max``, ``c_thp_fold_min``, ``c_thp_code_low``,
       ``c_thp_code_high``
     - In DATA the precoder's fold count reaches 7 and -8, and its DAC code
       both ends of the fold range.
   * - ``c_slicer_fold_low``, ``c_slicer_fold_high``
     - In DATA the folded slicer input reaches both ends of the fold range.
   * - ``c_phase_wrap_up``, ``c_phase_wrap_down``
     - In DATA a pair's phase word steps from 1023 to 0 and from 0 to 1023.
