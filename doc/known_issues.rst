==========================
Disko-DSP Known Issues
==========================

1 Features not built
====================

The units below are not built. The outputs that only they drive are held at
their reset values, as the Interface Specification states in section 12.

.. list-table:: Units not built
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Effect
   * - ``dk_dfe``
     - No training-mode DFE. ``ex_valid_o``, ``ex_pair_o``, ``ex_tap_o``,
       ``ex_coef_o`` and ``ex_last_o`` stay 0 and ``ex_ready_i`` is unused.
   * - ``dk_ckpt``
     - No snapshot store, rollback or SECDED. The coefficient bus is driven
       by ``dk_regs`` alone.
   * - ``dk_super``
     - No training schedule, divergence detection or recovery. ``fr_req_o``
       stays 0 and ``fr_ack_i`` is unused. The loop hold inputs are tied low.
       A rate change flushes the data path but raises no retrain request and
       invalidates no snapshot.
   * - LMS adaptation
     - Echo, NEXT and FFE coefficients are fixed and loaded over the
       coefficient bus.
   * - ``make synth``, ``make pnr``
     - Not built. Units are synthesized one at a time (``make syn-<unit>``).

2 Failing tests
===============

Tests that fail stay in the suite and are listed in the test runner's
known-failure list with the same reason.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - (none)
     -

3 Missed targets and open weaknesses
====================================

The table below lists the targets not met or not measured, and the
weaknesses found by probes and by reasoning.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Description
   * - Look-ahead rounding noise
     - The precoder feeds back the rounded DAC code, so its rounding error
       reaches the partner filtered by 1/N(z), which has a double pole at
       b1/2. On the 100 m 10G channels (b1 of 1.6 to 1.7) the NumPy model
       estimates a loss of 0.4 to 0.5 dB of the partner's slicer SNR against
       a direct-form precoder. Feeding back the pre-fold value with more
       fraction bits than the DAC code would remove most of it. The harness's
       link partner uses a direct-form precoder, so this loss does not show in
       the block's own slicer SNR.
   * - Precoder tap 1 over the bus
     - A coefficient-bus write to precoder tap 1 is not range-checked, as the
       Interface Specification states. A value with ``|b1| >= 2`` makes N(z)
       unstable and the precoder output meaningless until a valid set is
       loaded.
   * - Timing not measured
     - Every unit has been synthesized and timed alone at the slow corner
       with ideal clocks (README). Not run: placement and routing, the fast
       corner and hold, the ap build of the receive units, the whole
       ``dk_thp`` (one pair and one preparation engine were run), and the
       replica trees at the full 256 echo taps (16 and 64 taps were run). In
       the unit runs the worst paths of ``dk_rxcond``, ``dk_slicer`` and
       ``dk_timing`` begin or end at a port with a 500 ps budget; in the
       assembled block these ports face registers of the neighbouring units,
       except the combinational path from the slicer error to the BLW
       saturation event of ``dk_rxcond``, which crosses into ``dk_regs``.
   * - Precoder area
     - One pair's precoder is about 135,600 cells after synthesis, so the
       whole ``dk_thp`` is estimated at about 600,000 cells, well above the
       plan's budget for it.
   * - Second port model of the precoder unit
     - The ``dk_thp`` unit testbench wraps the shared precoder model in its own
       cycle model of the unit's ports (shadow set, load stream, events), which
       duplicates part of the block model.
   * - APB access begun in reset
     - An access whose setup cycle falls in reset is never answered, as the
       Interface Specification states, so a master that starts during reset
       waits forever.
   * - Coefficient bus holder logic
     - The request and response registers of the coefficient bus are written
       again in each holder instead of one shared helper module.
   * - Timing loop with fixed coefficients
     - The fixed coefficients are computed for phase code 0, while the
       Mueller-Muller loop settles at its own zero crossing. The timing tests
       check the loop bit for bit against the model, not the SNR at the
       settled phase.
