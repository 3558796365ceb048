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
   * - LMS adaptation
     - Echo, NEXT and FFE coefficients are fixed and loaded over the
       coefficient bus.

2 Failing tests
===============

None listed.

3 Missed targets and open weaknesses
====================================

None listed.
