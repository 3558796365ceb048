==========================================
Disko-DSP Interface Specification
==========================================

.. contents::
   :local:
   :depth: 2

1 Design
========

Disko-DSP (top module ``dk_dsp``) is the signal processor between the
converters and the PCS of a four-pair NBASE-T copper PHY. Each pair maps the
PCS transmit indices to PAM16 (or PAM2 in training), precodes them with the
link partner's Tomlinson-Harashima coefficients and drives its DAC. On the
receive side each pair conditions the ADC samples, subtracts its own echo and
the near-end crosstalk of the other three pairs, equalizes the cable and
slices PAM16 decisions for the PCS. A timing loop drives one phase word per
pair to the phase interpolators.

Everything runs on one clock (``clk_i``, 400 MHz, at most 40 ps of period
jitter) with one asynchronous active-low reset (``rst_ni``). The APB4 port uses the same clock and reset.

Two builds come from one source, selected by the top-level parameter
``ApBuild``. The table below lists them. ``P`` is the number of symbols per
pair moved on one strobe.

.. table:: Builds

   =====  =======  ============  ===  =========  =========  ========  ========
   Build  ApBuild  Rates         P    Echo taps  NEXT taps  FFE taps  THP taps
   =====  =======  ============  ===  =========  =========  ========  ========
   full   0        10G 5G 2.5G   2    256        3 x 64     24        48
   ap     1        5G 2.5G       1    128        3 x 32     24        48
   =====  =======  ============  ===  =========  =========  ========  ========

The block contains ``dk_thp``, ``dk_rxcond``, ``dk_echo``, ``dk_next``,
``dk_ffe``, ``dk_dfe``, ``dk_slicer``, ``dk_timing``, ``dk_super`` (training
schedule, export and recovery), ``dk_ckpt``, ``dk_diag`` (cable
diagnostics) and ``dk_regs``.

2 Clock, reset and symbol strobe
================================

2.1 Reset
---------

``rst_ni`` asserts asynchronously and is released through a two-flop
synchronizer. The block leaves reset in the cycle that begins with the second
rising edge of ``clk_i`` at which ``rst_ni`` is sampled high. That cycle is
called the first cycle out of reset. While the block is in reset every output
is at its reset value, ``tx_ready_o``, ``ld_ready_o`` and ``pready_o`` are
low, and no port accepts a transfer. An APB access, a load word or an ADC
vector offered in the cycles before the first cycle out of reset is not
taken. There is one clock domain, so a reset always resets the whole block.

A reset clears every register: control state, coefficients, loop states,
delay lines, the precoder state and the shadow set. After reset every
coefficient is zero.

2.2 Symbol strobe
-----------------

Symbol-rate state (delay lines, histories, loop states) advances once per
vector. The converter and PCS ports transfer only in strobe cycles. The strobe
period depends on the rate and the build, as listed in the table below.

.. table:: Strobe period in clocks

   ======  ==========  ==========  ========
   Rate    Baud/pair   full build  ap build
   ======  ==========  ==========  ========
   10G     800 MBd     1           refused
   5G      400 MBd     2           1
   2.5G    200 MBd     4           2
   ======  ==========  ==========  ========

A strobe counter is zero in the first cycle out of reset and counts modulo the
period. A cycle is a strobe cycle when the counter is zero. Pipeline registers
move every clock with a valid bit, so every latency in clocks in this
document is the same at every rate.

After reset the current rate is 10G in the full build and 5G in the ap build.
``rate_i`` is sampled in every strobe cycle. When a strobe cycle samples a
supported rate that differs from the current rate, the vectors transferred in
that cycle are the last ones of the old rate. The next cycle is the flush
cycle. It is not a strobe cycle, and at its end every pipeline valid bit
clears, so vectors still in flight produce no further output, loop update or
event. The transmit histories, the precoder state, the FFE delay line, the
timing detector's previous samples and the impulse hang-over counter clear at
the same time. Coefficients and loop states are kept. In the flush cycle
``dac_valid_o`` is low, ``rx_valid_o`` still shows a vector that reached the
receive output register in the strobe cycle, and no event is reported. The new rate applies
from the cycle after the flush cycle, which is a strobe cycle.

An unsupported rate (code 3, or 10G in the ap build) is refused: the current
rate is kept and the ``rate_refused`` event (section 9.6) fires in the first
strobe cycle that samples the new unsupported value (the first strobe out of
reset included). The event fires again only after ``rate_i`` has been sampled
at a different value in between.

``mode_i`` is sampled in every strobe cycle. The vectors transferred in that
cycle, on the transmit and the receive side, are processed in the sampled
mode, and the mode travels with them down the pipeline. The block's current
mode is the value sampled at the last strobe (OFF after reset).

2.3 Symbol numbering
--------------------

Vectors are numbered in the order of their strobes. Vector ``w`` holds symbols
``n = P*w + l`` for lane ``l = 0 .. P-1``. Lane 0 is the earlier symbol. All
vectors of the ports are packed with lane 0 in the low bits, and pair 0 in the
low bits above that (``[pair][lane][bit]``).

3 Ports
=======

The table below lists every port. Widths use ``P`` from the build table.
Data ports are packed arrays ``[3:0][P-1:0][W-1:0]``. Reset value applies
while the block is in reset. Timing refers to section 7.

.. table:: Ports of ``dk_dsp``

   ===================  ===  ===============  =====  ==============================================
   Port                 Dir  Width            Reset  Function
   ===================  ===  ===============  =====  ==============================================
   clk_i                in   1                        400 MHz clock
   rst_ni               in   1                        Asynchronous reset, active low
   adc_valid_i          in   4                        Per pair: ADC vector present
   adc_data_i           in   4 x P x 10               Two's complement ADC samples
   tx_valid_i           in   1                        PCS transmit vector present
   tx_ready_o           out  1                0      High in every strobe cycle out of reset
   tx_idx_i             in   4 x P x 4                Transmit indices
   ld_valid_i           in   1                        Load stream word present
   ld_ready_o           out  1                0      Load stream accepted (section 4.5)
   ld_pair_i            in   2                        Load word pair
   ld_tap_i             in   6                        Load word tap, 1 to 48
   ld_coef_i            in   16                       Load word coefficient, Q3.13
   ld_last_i            in   1                        Last word of a set
   rate_i               in   2                        0 10G, 1 5G, 2 2.5G, 3 none
   mode_i               in   2                        0 OFF, 1 QUIET, 2 TRAIN, 3 DATA
   master_i             in   1                        Timing master when high
   fr_ack_i             in   1                        Fast-retrain acknowledge
   psel_i               in   1                        APB4 select
   penable_i            in   1                        APB4 enable
   pwrite_i             in   1                        APB4 write
   paddr_i              in   12                       APB4 byte address
   pwdata_i             in   32                       APB4 write data
   pstrb_i              in   4                        APB4 byte strobes
   pprot_i              in   3                        APB4 protection, ignored
   prdata_o             out  32               0      APB4 read data
   pready_o             out  1                0      APB4 ready
   pslverr_o            out  1                0      APB4 error
   dac_valid_o          out  1                0      DAC vector present
   dac_data_o           out  4 x P x 10       0      DAC codes
   rx_valid_o           out  1                0      Receive vector present
   rx_soft_o            out  4 x P x 12       0      Soft values (section 5.6)
   rx_dec_o             out  4 x P x 4        0      Decisions (section 5.6)
   phase_o              out  4 x 10           0      Phase words to the interpolators
   ex_valid_o           out  1                0      Export stream word present
   ex_ready_i           in   1                        Export stream accepted
   ex_pair_o            out  2                0      Export word pair
   ex_tap_o             out  6                0      Export word tap
   ex_coef_o            out  16               0      Export word coefficient
   ex_last_o            out  1                0      Export last word
   fr_req_o             out  1                0      Fast-retrain request
   full_retrain_o       out  1                0      Full-retrain request
   irq_o                out  1                0      Interrupt, active high
   ===================  ===  ===============  =====  ==============================================

No output depends combinationally on an input. ``tx_ready_o``,
``ld_ready_o`` and ``pready_o`` are formed from registers and the synchronized
reset. ``dac_valid_o`` is its register masked by the flush register, because
the flush cycle is known only from ``rate_i`` in the cycle before it. Every
other output comes straight from a register.

3.1 Converter ports
-------------------

The DAC vector of transmit vector ``w`` is on ``dac_data_o`` with
``dac_valid_o`` high in the strobe cycle ``c_tx(w) + Ldac``, where ``c_tx(w)``
is the strobe cycle in which the PCS transferred vector ``w`` and ``Ldac`` is
the DAC delay of section 7. ``dac_valid_o`` is therefore high only in strobe
cycles. The DAC vector is sent in every mode (all zero in OFF).

The AFE presents an ADC vector with ``adc_valid_i`` high in strobe cycles. The
AFE round trip is ``Tafe = 8`` clocks: the ADC vector numbered ``w`` is the one
presented in the strobe cycle ``Tafe`` clocks after DAC vector ``w`` left the
DAC port. The AFE samples ADC symbol ``n`` at the time of DAC symbol ``n``
plus the phase of the pair's phase word, in units of 1/1024 of a symbol. A
phase word takes effect on the ADC vector presented ``Tpi = 4`` clocks after
the cycle in which it is on ``phase_o``. A step of the phase word from 1023 to
0 is one step of 1/1024 symbol like any other. The AFE keeps delivering one
sample per symbol slot and never slips.

A strobe cycle with ``adc_valid_i`` low on a pair is a missing vector: the
pair's vector is taken as all zero samples, flagged as impulse, and the
``adc_missing`` event fires. ``adc_valid_i`` high in a cycle that is not a
strobe cycle is ignored, and the ``adc_offstrobe`` event fires, except in a
flush cycle, where it fires no event. Both events are counted in every mode
except OFF. The clip, impulse and saturation events of a vector are counted in
every mode, OFF included, so a missing vector in OFF counts in ``IMP_CNT``
only.

3.2 PCS ports
-------------

``tx_ready_o`` is high in every strobe cycle out of reset and low otherwise.
A strobe cycle with ``tx_valid_i`` high transfers the vector on ``tx_idx_i``.
A strobe cycle with ``tx_valid_i`` low is an underrun: every symbol of the
vector is sent as a zero level (section 4.1), and the ``underrun`` event fires
in QUIET, TRAIN and DATA.

The receive output of ADC vector ``w`` is on ``rx_soft_o`` and ``rx_dec_o``
with ``rx_valid_o`` high in cycle ``c_adc(w) + 20``, where ``c_adc(w)`` is the
strobe cycle in which the ADC vector was presented. There is no backpressure.

4 Transmit path
===============

4.1 Index mapping and modes
---------------------------

In DATA mode index ``i`` (0 to 15) maps to the PAM16 level ``a = 2i - 15``.
In QUIET and TRAIN only bit 0 of each index is used: 1 maps to the PAM2 level
+9 and 0 to -9. An underrun symbol has level 0 in every mode.

The DAC code is the transmitted value in units of 1/32 of a level, as a 10-bit
two's complement number, so the code spans exactly the fold range [-16, 16).
In OFF mode the code is 0. In QUIET and TRAIN the precoder is bypassed and the
code is ``32 * a`` (``+288`` or ``-288``, 0 on an underrun). In DATA mode the
code is the precoder output ``X[n]`` of section 4.2.

4.2 Precoder
------------

Each pair precodes with the feedback polynomial
``B(z) = 1 + b1 z^-1 + ... + b48 z^-48`` of the live coefficient set. The
coefficients are 16-bit two's complement numbers ``Bk`` with 13 fraction bits
(``bk = Bk / 8192``, Q3.13). Tap 1 always satisfies ``|B1| <= 16383``
(``|b1| < 2``), because the load stream drops a tap 1 outside that range
(section 4.5) and a bus write limits it (section 8.2).

The precoder uses a one-step look-ahead form. ``B(z)`` is multiplied by
``N(z) = 1 - b1 z^-1 + n2 z^-2``, which cancels the ``z^-1`` term of the
product, and ``N(z)`` is applied to the extended symbol. ``n2`` is
``b1^2 / 4``, which places a double root of ``N(z)`` at ``b1 / 2``, inside the
unit circle for every permitted ``b1``. All arithmetic below is on integers.

Look-ahead coefficients, computed when the set is prepared (section 4.4)::

   N2 = (B1 * B1 + 2^14) >> 15                        (0 .. 8191, n2 = N2 / 8192)
   Ck = (Bk * 2^13 - B1 * B(k-1) + N2 * B(k-2) + 2^9) >>> 10      for k = 2 .. 50
        with B0 = 8192 and Bk = 0 for k > 48

``Ck`` has 16 fraction bits (``ck = Ck / 65536``) and is exact in 21-bit two's
complement for every ``|B1| <= 16383``. ``c1`` is zero by construction and is
not used.

Recursion for symbol ``n`` with level ``a[n]``. ``X`` is the DAC code (units
of 1/32), ``Xf`` the fed-back value (units of 1/2048), ``E`` the extended
symbol (an integer) and ``U`` the pre-fold sum in units of ``2^-27``, computed
modulo ``2^36``::

   U[n]  = a[n] * 2^27 - (B1 * E[n-1]) * 2^14 + (N2 * E[n-2]) * 2^14
           - sum(k = 2 .. 50) Ck * Xf[n-k]                      (mod 2^36)
   R[n]  = (U[n] + 2^21) >>> 22                                  (14 bits, mod 2^14)
   X[n]  = R[n][9:0]                                             (two's complement)
   W[n]  = R[n][13:10] + R[n][9]                                 (4 bits, mod 16, two's complement)
   E[n]  = a[n] - 32 * W[n]
   Rf[n] = (U[n] + 2^15) >>> 16                                  (20 bits, mod 2^20)
   Xf[n] = Rf[n] - 2^16 * W[n]                                   (17 bits, two's complement)

``R`` is the pre-fold value rounded half up to the DAC grid. ``X`` is ``R``
folded into [-16, 16), and ``W`` is the fold count with ``R = X + 1024 W``
modulo ``2^14``. ``E`` is an exact 10-bit two's complement integer. ``Rf`` is
the pre-fold value rounded half up to a grid 64 times finer than the DAC
code, and ``Xf`` is ``Rf`` folded with the fold count of the DAC code, so
``Xf = 64 * X + D`` with ``D = Rf - 64 * R`` in [-32, 32]. ``Xf`` lies in
[-32800, 32736] and is the low 17 bits of ``Rf - 2^16 * W`` taken modulo
``2^20``. Nothing in the precoder saturates: every sum is taken modulo the
stated power of two.

The recursion is exact THP on the fed-back value, ``Xf(z) B(z) = E(z)`` up to
the rounding error, whenever the fold count stays in [-8, 7]. That holds
whenever ``sum |bk| <= 12``. Two roundings pass through ``1 / N(z)``: the
rounding of ``U`` to the fine grid (at most ``2^-12`` level per symbol) and the
rounding of the ``Ck`` (``|dk| <= 2^-17`` each, acting on values of at most
16.02). The DAC code differs from ``Xf`` by at most 1/64 level, and this
difference reaches the partner through ``B(z)`` only. The partner therefore
sees ``x * b = e + err`` with
``|err| <= sum |h| * (2^-12 + 16.02 * sum |dk|) + (1 + sum |bk|) / 64``,
where ``h`` is the impulse response of ``1 / N(z)``. For ``|b1|`` near 2 the
roots of ``N(z)`` approach the unit circle and the first term grows (Disko-DSP
Known Issues, section 3).

The precoder state (``Xf`` and ``E`` history) is zero after reset, at every
DATA entry and at a flush. Outside DATA it stays zero.

4.3 Two symbols per strobe
--------------------------

In the full build lane 0 holds the even symbol ``n`` and lane 1 the symbol
``n+1`` of the same strobe. ``U[n+1]`` depends on ``E[n]`` only through
``-B1 * 32 * (-W[n])``, so the hardware forms the 16 candidates of ``U[n+1]``
for every fold count ``W[n]`` in parallel and selects one with ``W[n]``. The
result is identical to the recursion of section 4.2 taken symbol by symbol.

4.4 Shadow set, preparation and commit
--------------------------------------

The partner's coefficients are loaded into a shadow set of 4 pairs x 48 taps,
each with a valid bit. A pair's shadow is complete when all 48 valid bits of
that pair are set. Every change of a pair's shadow (a load word written or a
coefficient-bus write to a tap of that pair) restarts that pair's preparation,
which computes ``N2`` and ``Ck`` from the shadow. A pair's set is ready when
its shadow is complete and at least 64 clocks have passed since its last
change: a change in cycle ``t`` makes it ready from cycle ``t + 64`` on, if no
later change occurred. The ready bits of ``STATUS`` follow one cycle behind:
in cycle ``t`` they show which sets were ready in cycle ``t - 1``.

The DATA entry is the strobe cycle that samples ``mode_i = DATA`` while the
current mode is not DATA. In that cycle each pair whose set is ready makes it
live (``Bk``, ``N2``, ``Ck``), and its precoder state clears. Each pair whose
set is not ready gets an all-zero live set (``B = 1``), so its codes are
``32 * a`` folded, and the ``thp_incomplete`` event fires once for the entry.
The same event raises ``full_retrain_o`` (section 15.4). The live set does not
change while the mode stays DATA.

4.5 Load stream
---------------

The load stream is valid/ready. A word transfers in a cycle with
``ld_valid_i`` and ``ld_ready_o`` both high. ``ld_ready_o`` is high out of
reset while the current mode is not DATA, and low in reset and in DATA.
The first word after reset and the first word after a word with
``ld_last_i`` high begin a new set. That word first clears every valid bit of
all four pairs, then is processed like any other word.

A word is processed as follows, in this order:

1. A tap outside 1 to 48, or tap 1 with a coefficient outside (-2, 2) (that is
   ``|B1| >= 16384``), is out of range. The word is dropped and the
   ``load_error`` event fires.
2. A word for a pair and tap whose valid bit is already set is a duplicate.
   The word is dropped, the earlier value is kept, and ``load_error`` fires.
3. Otherwise the coefficient is written, the valid bit is set, and the pair's
   preparation restarts.

``ld_last_i`` on a dropped word still ends the set. A set that is incomplete
when its last word arrives is not an error by itself. It becomes one at the
DATA entry (section 4.4).

A load word and a coefficient-bus write that land on the same tap in one
cycle are resolved in that order: the word is processed first (it is not a
duplicate of the bus value), and the bus write then sets the tap and its
valid bit, so the tap takes the bus value.

4.6 Transmit history
--------------------

Each pair's DAC codes are written, ``P`` at a time, into that pair's transmit
history, which feeds the pair's echo canceller and the NEXT cancellers of the
other three pairs. The history is written ``ThpLatency = 4`` clocks after the
transmit strobe and is cleared by reset and flush. The alignment of the
cancellers is defined at the ports in section 5.3.

5 Receive path
==============

5.1 Capture and flags
---------------------

The ADC samples ``A`` are 10-bit two's complement (full scale -512 to 511).
Each vector carries two flags, which stay with it to the PCS port:

* clip: any sample of the vector is -512 or 511.
* impulse: an impulse event in this vector or in one of the ``IMP_HOLD``
  vectors before it. An impulse event is a missing vector or any sample with
  ``|A| >= IMP_THRESH``, where ``IMP_THRESH = 0`` disables the threshold.

With a hang-over counter ``H`` (cleared by reset and flush) the impulse flag
of a vector is ``event or H != 0``, after which ``H`` becomes ``IMP_HOLD`` on
an event and ``H - 1`` otherwise (never below 0). A vector is flagged when
either flag is set.

5.2 Conditioning
----------------

Conditioned samples are 16-bit two's complement with 2 fraction bits (units of
1/4 ADC LSB). Each loop updates only when its enable bit is set, the vector is
unflagged, and the loop is not held. With the enable bit clear the loop state
is frozen and its correction is still applied. Every saturation in this
section raises the ``sat_cond`` event of the pair.

AGC. The gain state ``GA`` is 24-bit unsigned (reset ``0x100000``). The gain
is ``G = GA[23:8]`` with 12 fraction bits (1.0 after reset)::

   Y[l] = sat16((A[l] * G + 2^9) >>> 10)
   D    = sum over lanes (AGC_TARGET - |Y[l]|)
   GA  <= clampU24(GA + (D >>> AGC_SHIFT))

DC removal. The state ``DA`` is 24-bit two's complement (reset 0)::

   dc   = DA >>> DC_SHIFT
   Z[l] = sat16(Y[l] - dc)
   DA  <= sat24(DA + sum over lanes Z[l])

Baseline-wander removal. The state ``BA`` is 24-bit two's complement (reset
0). It is driven by the slicer error ``err`` of section 5.6 and updates only in
TRAIN and DATA::

   blw  = BA >>> 8
   S[l] = sat16(Z[l] - blw)
   BA  <= sat24(BA + ((sum over lanes err[l]) * 64 >>> BLW_SHIFT))

Each loop reads its enable bit, shift, target and hold in the cycle in which
it forms its update (AGC ``c_adc + 3``, DC ``c_adc + 4``, BLW ``c_adc + 19``).
The BLW state is written at the end of ``c_adc + 20``. A bus write to ``BA``
that lands at the end of ``c_adc + 19`` is included in the update, and one
that lands at the end of ``c_adc + 20`` wins over it. An update whose cycle
``c_adc + 20`` is a flush cycle is dropped.
``IMP_CFG`` is read in the ADC strobe cycle.

``S`` is the conditioned sample. ``>>>`` is an arithmetic shift (floor),
``sat16`` and ``sat24`` saturate to the signed width, and ``clampU24`` to
[0, 2^24 - 1]. Each loop's update becomes visible to a later vector after the
loop delay of section 7.2.

5.3 Echo and NEXT cancellers
----------------------------

Let ``x_q[m]`` be the DAC code of symbol ``m`` of pair ``q``, with
``x_q[m] = 0`` for symbols sent before the last reset or flush. For receive
symbol ``n`` of pair ``p`` the replicas are::

   echo[n]    = sat20((sum(k = 0 .. Te-1) Fe[k] * x_p[n + 6 - k] + 2^11) >>> 12)
   next_j[n]  = sat20((sum(k = 0 .. Tn-1) Fn_j[k] * x_q(j)[n + 6 - k] + 2^11) >>> 12)

``Te`` and ``Tn`` are the echo and NEXT tap counts of the build. ``Fe`` and
``Fn`` are the top 18 bits (the filter bits) of the 26-bit stored
coefficients, in units of ``2^-16`` ADC LSB per DAC code step. The replicas
are in units of 1/16 ADC LSB. The canceller
window leads the receive symbol by 6 transmit symbols, so the leading echo of a
symbol newer than ``n`` stays inside the window for any phase movement up to
the largest timing-loss limit (4 symbols, section 6) plus two symbols of
interpolation. NEXT canceller ``j`` (0 to 2) of pair ``p`` is fed by the
``j``-th other pair in increasing pair order: ``q(j)`` is the ``j``-th element
of ``{0, 1, 2, 3}`` without ``p``.

The canceller output is::

   C[n] = sat18(4 * S[n] - echo[n] - next_0[n] - next_1[n] - next_2[n])

``C`` is 18-bit two's complement in units of 1/16 ADC LSB. The difference is
formed exactly before one saturation, so the replicas add no rounding beyond
their own 1/16 LSB grid. A saturated replica
raises ``sat_echo`` or ``sat_next``, and a saturated ``C`` raises ``sat_echo``.

The sums are exact: no partial sum is saturated or wraps. The filter
coefficients are read in cycle ``c_adc(w) + 1`` for the receive vector ``w``.
A coefficient written on the bus at the end of cycle ``t`` applies to every
vector with ``c_adc(w) + 1 > t``.

The transmit history and the DAC delay of section 7 are chosen so that the
replica of ``x[n + 6]`` is ready when receive symbol ``n`` reaches the
subtraction at every rate. Internally the history word that multiplies tap
``k`` of lane ``l`` is ``k + off + (P - 1 - l)`` positions behind the newest
code, with the per-rate ``off`` of section 7.

5.4 Feed-forward equalizer
--------------------------

The FFE has 24 taps with the cursor at tap 6. Its coefficients are stored in
28 bits, of which the top 20 (``Ff[k]``, units of ``2^-20`` level per LSB of
``C``) are the filter bits. With ``C`` from section 5.3::

   V[n]  = sum(k = 0 .. 23) Ff[k] * C[n - k]             (exact, units 2^-20 level)
   Yr[n] = (V[n] + 2^12) >>> 13                           (units 2^-7 level)

``C[m]`` is zero for symbols before the last reset or flush. Every tap has a
preset word of the same format (section 8.2). The filter
coefficients are read in cycle ``c_adc(w) + 9``. In DATA mode the value passed
to the slicer is ``Yr[11:0]``, which is ``Yr`` modulo 32 levels and is never
clamped. In the other modes it is ``sat12(Yr)``. The unfolded copy
``Yu = sat18(Yr)`` goes to the timing detector. A clamp of ``Yu``, and in
QUIET and TRAIN a clamp of ``sat12(Yr)``, raises ``sat_ffe``.

5.5 Modulo slicer and training slicer
-------------------------------------

In DATA mode the slicer input ``q`` is the 12-bit folded value (two's
complement, units of 1/128, range [-16, 16)). The decision is the nearest odd
level, ties going up::

   d     = 2 * floor(q / 256) + 1                   (level, -15 .. 15)
   idx   = q[11:8] ^ 4'b1000                        (index, 0 .. 15)
   err   = q - 128 * d                              (units 1/128)
   du    = 2 * floor(Yu / 256) + 1                  (unfolded decision, 11 bits)

In OFF, QUIET and TRAIN the slicer is the PAM2 slicer on ``q = sat12(Yr)``,
or in TRAIN with ``DFE_EN`` set on ``q`` after the DFE of section 12.5::

   d     = +9 if q >= 0, else -9
   idx   = 1 if q >= 0, else 0
   err   = q - 128 * d
   du    = d

``err`` is 13-bit two's complement.

5.6 PCS outputs
---------------

``rx_soft_o`` is ``q`` and ``rx_dec_o`` is ``idx``, per pair and lane.

5.7 MSE and SNR margin
----------------------

Each pair keeps ``M``, 32-bit unsigned, reset 0. For every unflagged vector in
TRAIN or DATA mode, lane 0 then lane 1::

   e  = clamp(err, -2048, 2047)
   M <= M + ((((e * e) << 8) - M + 2^10) >>> 11)

The step is rounded half up, so the estimate carries no bias from the shift.

The MSE register reads ``M >> 8`` (24 bits, units of ``2^-14`` level squared).
The SNR margin reads ``sat24s(MSE_TARGET - (M >> 8))``, positive while the MSE
is below the target. The update of vector ``w`` is visible from cycle
``c_adc(w) + 21``. An update whose cycle ``c_adc(w) + 20`` is a flush cycle is
dropped.

6 Timing recovery
=================

6.1 Detector
------------

Each pair computes a Mueller-Muller error per symbol::

   z[n] = y[n] * d[n-1] - y[n-1] * d[n]

In OFF, QUIET and TRAIN ``y`` is the PAM2 soft value ``q`` and ``d`` the PAM2
level. In DATA ``y`` is the unfolded value ``Yu`` and ``d`` the unfolded
decision ``du``, because the folded values carry no timing information under
precoding. In OFF and QUIET the error is 0. After reset and after a flush the
previous symbol is ``y = d = 0`` and unflagged. For lane 0, ``n - 1`` is the last symbol of the
previous vector of the pair, whatever its mode. The pair error of vector ``w``
is ``zp = sum over lanes z`` when neither vector ``w`` nor ``w - 1`` is
flagged. Otherwise the pair is frozen for this vector.

6.2 Loop
--------

The loop state is the common phase ``PH``, the integrator ``IN`` and the pair
offsets ``OF[p]``, all 32-bit two's complement in units of ``2^-12`` phase code
(bits 21:12 are the code, bits 31:22 whole symbols). All are reset to 0. With
``u`` the number of unfrozen pairs and ``K = {0, 256, 128, 85, 64}``::

   avg   = (sum over unfrozen pairs zp) * K[u] >>> 8
   IN   <= sat32(IN + rnd(avg, KI_SHIFT))            slave mode only
   PH   <= sat32(PH + rnd(avg, KP_SHIFT) + IN')
   OF[p]<= sat32(OF[p] + rnd(zp - avg, KO_SHIFT))    unfrozen pairs only

``rnd(v, s)`` is ``(v + 2^(s-1)) >>> s`` for ``s > 0`` and ``v`` for
``s = 0``, a shift rounded half up. A floor shift would bias the integrator
by half an LSB per vector, which the loop could only cancel with a standing
phase error.

``IN'`` is the integrator after this update (unchanged in master mode,
``master_i`` high). In slave mode the integrator takes up only a residual
frequency error, because the frequency of a slave must be removed outside
the block (section 13.2). The offsets follow only the difference between a pair's
error and the average, so the common phase and the offsets cannot drift
against each other while their sum stays put. The loop state of vector ``w`` is written at the end of
cycle ``c_adc(w) + 23``, and ``TIM_EN`` and the loop hold of the supervisor
are read in that cycle. The shifts, ``TIM_LIMIT`` and ``master_i`` are read
one cycle earlier, in cycle ``c_adc(w) + 22``. The loop updates once per vector
when ``TIM_EN`` is set and the vector's mode is TRAIN or DATA. A saturation
raises the ``tim_sat`` event.

6.3 Phase words and timing loss
-------------------------------

The phase word of pair ``p`` is bits 21:12 of ``PH + OF[p]`` taken modulo
``2^32``, so the common phase, the offsets and their sum wrap modulo 1024 with
no jump. ``phase_o`` shows ``PH + OF[p]`` as they stood at the end of the
cycle before, so the update of vector ``w`` shows from cycle
``c_adc(w) + 24``, and a bus write that lands at the end of cycle ``t`` shows
from ``t + 1``.

The unwrapped phase of pair ``p`` is ``(PH + OF[p]) >>> 12`` computed in 33
bits, in codes. Timing is lost on pair ``p`` when it lies outside
``[-1024 * L, 1024 * L]`` with ``L = min(TIM_LIMIT, 4)`` symbols. The
``timing_loss`` event of the pair fires in the loop update that enters that
condition, judged on the state before and after that update. A bus write that
moves the phase beyond the limit raises no event by itself.

7 Latency and per-rate constants
================================

7.1 Latencies
-------------

The table below lists the fixed latencies in clocks, from the strobe cycle of
the vector at the named port.

.. table:: Latencies

   ==========================================  =======
   Path                                        Clocks
   ==========================================  =======
   Transmit strobe to history write            4
   Transmit strobe to DAC port (``Ldac``)      Table 7.3
   ADC strobe to conditioned sample            6
   ADC strobe to canceller output              8
   ADC strobe to FFE output                    16
   ADC strobe to PCS port (``rx_valid_o``)     20
   ADC strobe to phase word update             24
   AFE round trip, DAC port to ADC port        8
   Phase word to sampling (interface)          4
   Coefficient bus request to read data        2
   ==========================================  =======

7.2 Loop delays
---------------

A loop update made by vector ``w`` is first used by vector ``w + D``. The
table below gives ``D`` in vectors. It follows from the stages of the loops:
the AGC gain is read in cycle ``c_adc + 1`` and written at the end of
``c_adc + 3``; the DC state is read in ``c_adc + 4`` and written at the end
of the same cycle; the BLW state is read in ``c_adc + 5`` and written at the
end of ``c_adc + 20``.

.. table:: Loop delays in vectors

   =====  ============  ==========  ============  ==========  ============
   Loop   10G full      5G full     2.5G full     5G ap       2.5G ap
   =====  ============  ==========  ============  ==========  ============
   AGC    3             2           1             3           2
   DC     1             1           1             1           1
   BLW    16            8           4             16          8
   =====  ============  ==========  ============  ==========  ============

7.3 Per-rate constants
----------------------

The table below gives the DAC delay and the history offset. With the AFE round
trip of 8 clocks and the latencies above, each rate's history holds the code
of symbol ``n + 6`` when receive symbol ``n`` reaches the subtraction.

.. table:: Per-rate constants

   ======  ===============  ===================
   Rate    ``Ldac`` clocks  ``off`` (positions)
   ======  ===============  ===================
   10G     4                10
   5G      4                2
   2.5G    8                0
   ======  ===============  ===================

8 Coefficient bus
=================

8.1 Protocol
------------

The coefficient bus is internal. It carries one request per clock (valid,
write, 13-bit word address, 32-bit data) from ``dk_ckpt`` to every coefficient
holder, granted to the APB window of ``dk_regs``, the rollback, the snapshot
or the diagnostic reads of ``dk_diag`` (section 14.1). The request is driven from a register of ``dk_ckpt``,
and its cycle on the bus is the request cycle of this section. Each holder
decodes its own range. A write is applied at the end of the cycle after the
request. A read samples the word in the cycle after the
request and returns it two cycles after the request, in order. Values are
sign-extended to 32 bits on reads (zero-extended for ``GA``), and the low
bits of the written word are taken.

A bus write and a loop update that meet on the same word in the same cycle
resolve with the bus write winning: the update is lost. A read in that cycle
returns the value before the update.

8.2 Address map
---------------

The table below gives the word address map. ``p`` is the pair (0 to 3). Every
address not listed is unmapped, and so are the echo taps 128 to 255 and the
NEXT taps 32 to 63 in the ap build.

.. table:: Coefficient bus map

   ================================  ======  ==========================================
   Word address                      Bits    Content
   ================================  ======  ==========================================
   p*0x400 + 0x000 + k  (k < 256)    26 s    Echo tap k
   p*0x400 + 0x100 + 0x40*j + k      26 s    NEXT canceller j (0 to 2), tap k (k < 64)
   p*0x400 + 0x1C0 + k  (k < 24)     28 s    FFE tap k
   p*0x400 + 0x1E0 + k  (k < 24)     28 s    FFE preset of tap k
   p*0x400 + 0x200 + k  (1..48)      16 s    Precoder shadow tap k
   p*0x400 + 0x240                   24 u    AGC gain state GA
   p*0x400 + 0x241                   24 s    DC state DA
   p*0x400 + 0x242                   24 s    BLW state BA
   p*0x400 + 0x250                   32 s    Timing offset OF[p]
   p*0x400 + 0x300 + k  (1..48)      24 s    DFE tap Bd[k]
   p*0x400 + 0x340 + k  (1..48)      24 s    DFE preset of tap Bd[k]
   0x1000                            32 s    Timing common phase PH
   0x1001                            32 s    Timing integrator IN
   ================================  ======  ==========================================

The preset words hold the start of training that the host chooses for the
cable. Each has the format of its tap (the stored ``W`` of section 5.4 or
``Bd`` of section 12.5), is written and read like the tap with the cycles of
section 8.1, and is cleared by reset. Only a bus write changes a preset, and
presets are not checkpointed.

An initialization pulse of section 13.3 (``ffe_init`` or ``dfe_init`` of the
adaptation controls) in a cycle in which the ``preset`` bit of the training
controls (section 11) is set loads every tap of the unit from its preset
instead of the cursor-only start. The tap takes the preset as it stands in
the pulse cycle, so a preset write that lands at the end of the pulse cycle is
not seen by that initialization and applies to the next one. A bus write to a
tap that lands at the end of the pulse cycle wins over the initialization of
that tap, as in section 12.1, and every other tap is initialized. With the
``preset`` bit clear the pulse gives the cursor-only start of section 13.3,
and the presets are not read.

A bus write to a precoder tap writes the shadow set, sets that tap's valid bit
and restarts the pair's preparation. It does not begin a new set and is never
checked for duplicates. The coefficient is the low 16 bits of the written word
(``B``, two's complement). For taps 2 to 48 it is written unchanged. Tap 1 is
limited to ``[-16383, 16383]`` like the load stream's range (``|b1| < 2``):

* ``B >= 16384`` is written as 16383,
* ``B <= -16384`` is written as -16383,
* a limited write fires the ``load_error`` event, which increments
  ``LOAD_ERR_CNT`` and sets ``IRQ_STATUS.LOAD_ERROR``.

A write requested in cycle ``r`` is applied at the end of cycle ``r + 1``
(section 8.1), and its ``load_error`` is reported in cycle ``r + 2``. A load
word error reported in the same cycle still counts once. A read of a precoder
tap returns the shadow value, so a limited tap 1 reads back as 16383 or
-16383. The live set changes only at a DATA entry.

9 Registers
===========

9.1 APB4 protocol
-----------------

``dk_regs`` is an APB4 slave with 32-bit data and a 12-bit byte address.
Registers are word aligned and the two low address bits are ignored. A
transfer completes in the access cycle with ``pready_o`` high.
``pready_o`` is low in idle and setup cycles, and high in every access cycle
except:

* while the block is in reset (it is low),
* an access to ``COEF_CMD`` with a read command, which waits until the bus read
  data is in ``COEF_RDATA``. A read command to an unmapped word completes in
  its first access cycle, unless it waits for a committed write (below),
* an access to ``COEF_ADDR``, ``COEF_WDATA`` or ``COEF_CMD`` whose setup cycle
  falls while a committed coefficient write is pending. When a write was armed
  at the ``COMMIT`` access, it is pending from the cycle after that access up
  to and including the commit strobe. When a ``COEF_WDATA`` write arms it
  after the ``COMMIT`` access, it is pending from the cycle after that write.
  A ``COMMIT`` with nothing armed holds no access. Such an access completes
  in the second cycle after the commit strobe at the earliest (a ``COEF_CMD``
  read is taken in the cycle after the commit strobe, section 9.3).

An access whose setup cycle falls while the block is in reset is not taken.
A cycle out of reset with ``psel_i`` and ``penable_i`` high that belongs to no
transfer whose setup cycle was seen out of reset (the access phase of a
transfer begun in reset, for example) is answered in the next cycle with
``pready_o`` and ``pslverr_o`` high, and the access has no effect. A transfer
begun one or more cycles before the first cycle out of reset and held in its
access phase therefore completes with an error in the second cycle out of
reset, and no access waits forever.

The access is decoded in its setup cycle (``psel_i`` high, ``penable_i``
low), and ``prdata_o``, ``pslverr_o`` and ``pready_o`` come from registers.
``prdata_o`` carries the register value as it stood in the cycle before the
completing cycle, and 0 for writes and errors. Outside a completing cycle it
is 0. ``pslverr_o`` is high in the completing cycle of
an erroneous access, which has no other effect:

* an unmapped address, read or write,
* an access phase without a setup cycle out of reset,
* a write to a read-only register,
* a ``COEF_WDATA`` write while ``COEF_ADDR`` holds an unmapped word address,
* a ``COEF_CMD`` read command while ``COEF_ADDR`` holds an unmapped word
  address.

``pstrb_i`` selects the bytes written. Bytes with a clear strobe keep their
value, except that the limit of ``MSE_CEIL`` (section 15) applies to the
merged value and can change either byte of that field. A write to
``COMMIT``, ``COEF_CMD`` or a counter acts only if ``pstrb_i[0]`` is set. A
write with ``pstrb_i = 0`` to a read-only register is still an error.
``pprot_i`` is ignored.

9.2 Register map
----------------

The table below lists the registers. Access: RW read-write, RO read-only, WO
write-only (reads return 0), W1C write one to clear, SH shadowed (section 9.3).

.. table:: Register map

   ======  =================  ======  ===========  ================================================
   Offset  Name               Access  Reset        Fields
   ======  =================  ======  ===========  ================================================
   0x000   ID                 RO      0x444B0100   [7:0] minor version, [15:8] major version, [31:16] block code 0x444B
   0x004   BUILD              RO      build        [0] ap build, [15:8] NEXT taps, [31:16] echo taps
   0x008   STATUS             RO      rate         [1:0] rate, [3:2] mode, [7:4] precoder set ready per pair, [8] full-retrain request
   0x00C   CTRL               RW      0x00000000   [0] AGC_EN, [1] DC_EN, [2] BLW_EN, [3] TIM_EN
   0x010   COMMIT             WO      -            [0] 1: commit at the next strobe
   0x014   LOOP_STEP          RW SH   0x000A1008   [3:0] AGC_SHIFT, [12:8] DC_SHIFT, [19:16] BLW_SHIFT
   0x018   TIM_STEP           RW SH   0x000E140C   [4:0] KP_SHIFT, [12:8] KI_SHIFT, [20:16] KO_SHIFT
   0x01C   LOOP_STEP_LIVE     RO      0x000A1008   Live value of LOOP_STEP
   0x020   TIM_STEP_LIVE      RO      0x000E140C   Live value of TIM_STEP
   0x024   AGC_TARGET         RW      0x00000640   [15:0] AGC target per lane, 1/4 LSB    
   0x028   IMP_CFG            RW      0x00400000   [9:0] IMP_THRESH, [31:16] IMP_HOLD
   0x02C   TIM_LIMIT          RW      0x00000002   [2:0] timing-loss limit in symbols (max 4)
   0x030   MSE_TARGET         RW      0x00000D9A   [23:0] MSE target, units 2^-14
   0x034   ADAPT_CTRL         RW      0x00000000   [0] ECHO_EN, [1] NEXT_EN, [2] FFE_EN, [3] DFE_EN, [4] PRESET_EN, [5] FFE_PC, [8] SCHED_EN, [9] REC_EN
   0x038   CANC_STEP          RW SH   0x000D0C06   [4:0] CANC_Q, [12:8] CANC_T, [20:16] CANC_D
   0x03C   FFE_STEP           RW SH   0x00050B08   [4:0] FFE_START, [12:8] FFE_FLOOR, [20:16] DFE_SHIFT
   0x040   COEF_ADDR          RW SH   0x00000000   [12:0] word address, [31] auto-increment
   0x044   COEF_WDATA         RW SH   0x00000000   Write data; a write arms a coefficient write
   0x048   COEF_RDATA         RO      0x00000000   Read data of the last read command
   0x04C   COEF_CMD           WO      -            [0] 1: read COEF_ADDR now
   0x050   IRQ_STATUS         W1C     0x00000000   Interrupt status, bits of section 9.6
   0x054   IRQ_ENABLE         RW      0x00000000   Interrupt enable, same bits
   0x058   CANC_STEP_LIVE     RO      0x000D0C06   Live value of CANC_STEP
   0x05C   FFE_STEP_LIVE      RO      0x00050B08   Live value of FFE_STEP
   0x060   UNDERRUN_CNT       RW0     0x00000000   [15:0] PCS underruns
   0x064   LOAD_ERR_CNT       RW0     0x00000000   [15:0] load stream errors and limited precoder bus writes
   0x068   TIM_SAT_CNT        RW0     0x00000000   [15:0] timing loop saturations
   0x070   SCHED_HOLD         RW      0x10000040   [15:0] HOLDOFF, [31:16] ANNEAL, in strobes
   0x074   SCHED_SETTLE       RW      0x01000100   [15:0] Q_SETTLE, [31:16] T_SETTLE, in strobes
   0x078   FFE_INIT           RW      0x00004000   [19:0] FFE cursor start value, filter units, signed
   0x07C   EXPORT_MSE         RW      0x00000C00   [23:0] export threshold, units 2^-14
   0x080   EXPORT_DWELL       RW      0x00004000   [15:0] export dwell in strobes
   0x084   SUPER_STATUS       RO      0x00000000   [2:0] phase, [12:8] FFE shift A, [16] ACTIVE, [17] DONE, [18] ABORTED, [19] LIMITED
   0x088   EXPORT_LIMIT_CNT   RW0     0x00000000   [15:0] limited export taps
   0x08C   CKPT_STATUS        RO      0x00000000   [1:0] bank 0, [3:2] bank 1, [4] snapshot running, [5] rollback running
   0x090   CKPT_INJECT        RW      0x00000000   Error injection, fields of section 14.8
   0x094   REC_STATUS         RO      0x00000000   [2:0] recovery state, [3] episode flag X, [4] REF_VALID
   0x098   REC_CEIL           RW      0x000011EC   [12:0] MSE_CEIL (limited to 4588), [18:16] DIV_SHIFT
   0x09C   REC_DIV            RW      0x20000100   [15:0] DIV_COUNT, [31:16] REF_SETTLE
   0x0A0   REC_SAT            RW      0x00400400   [15:0] SAT_WINDOW, [31:16] SAT_LIMIT
   0x0A4   REC_SNAP           RW      0x10000400   [15:0] SNAP_INTERVAL, [31:16] PROBATION
   0x0A8   REC_VERIFY         RW      0x40000800   [15:0] VERIFY, [31:16] VERIFY_SETTLE
   0x0AC   REC_RETRAIN        RW      0x40001000   [15:0] ACK_TIMEOUT, [31:16] READAPT
   0x0B0   REC_LIMIT          RW      0x00802000   [15:0] FLAG_LIMIT, [23:16] EPISODE_LIMIT
   0x0B4   ECC_CORR_CNT       RW0     0x00000000   [15:0] corrected snapshot words
   0x0B8   ECC_UNCORR_CNT     RW0     0x00000000   [15:0] uncorrectable snapshot words
   0x0BC   SNAP_DONE_CNT      RW0     0x00000000   [15:0] snapshots written
   0x0C0   SNAP_ABANDON_CNT   RW0     0x00000000   [15:0] snapshots abandoned
   0x0C4   SNAP_PROMOTE_CNT   RW0     0x00000000   [15:0] snapshots promoted
   0x0C8   ROLLBACK_CNT       RW0     0x00000000   [15:0] rollbacks
   0x0CC   FAST_RETRAIN_CNT   RW0     0x00000000   [15:0] fast-retrain requests
   0x0D0   FULL_RETRAIN_CNT   RW0     0x00000000   [15:0] full-retrain requests of section 15.5
   0x0D4   ACK_IGNORED_CNT    RW0     0x00000000   [15:0] ignored acknowledges
   0x0D8   SCHED_TRAIN        RW      0x01002000   [15:0] FFE_HOLD, [31:16] TRAIN_LIMIT, section 13.5
   0x0DC   GUARD_GAIN         RW      0x05A00360   [11:0] GAIN_MIN, [27:16] GAIN_MAX, units 1/128 level
   0x0E0   GUARD_CTRL         RW      0x08000307   [0] GAIN_EN, [1] MAIN_EN, [2] B1_EN, [11:8] RESTART_LIMIT, [29:16] B1_WINDOW
   0x0E4   GUARD_FAIL_CNT     RW0     0x00000000   [15:0] export guard failures
   0x0E8   RESTART_CNT        RW0     0x00000000   [15:0] training restarts
   0x0EC   GUARD_STATUS       RO      0x00000000   [3:0] GAIN_FAIL, [7:4] MAIN_FAIL, [11:8] B1_FAIL, [19:16] RESTARTS, section 13.5
   0x0F0   DIAG_CTRL          RW      0x00000000   [0] START, [7:4] PAIRS, [8] POLARITY, section 16.3
   0x0F4   DIAG_STATUS        RO      0x00000000   [0] BUSY, [5:4] PAIR, [8] ABORTED, section 16.3
   0x0F8   DIAG_ERR_CNT       RW0     0x00000000   [15:0] diagnostic starts while busy
   0x100   pair registers     -       -            Pair p at 0x100 + 0x40 * p, below
   0x200   diag results       RO      0            Pair p at 0x200 + 0x20 * p, section 16.3
   0x300   diag settings      RW      build        Rate r at 0x300 + 0x40 * r, section 16.3
   ======  =================  ======  ===========  ================================================

The table below lists the registers of pair ``p`` at offset ``0x100 + 0x40*p``.

.. table:: Pair registers

   ======  ===============  ======  =======  ==========================================
   Offset  Name             Access  Reset    Fields
   ======  ===============  ======  =======  ==========================================
   0x00    SAT_COND         RW0     0        [15:0] conditioning saturations
   0x04    SAT_ECHO         RW0     0        [15:0] echo and subtraction saturations
   0x08    SAT_NEXT         RW0     0        [15:0] NEXT saturations
   0x0C    SAT_FFE          RW0     0        [15:0] FFE clamps
   0x10    CLIP_CNT         RW0     0        [15:0] clipped vectors
   0x14    IMP_CNT          RW0     0        [15:0] impulse events
   0x18    ADC_MISS_CNT     RW0     0        [15:0] missing ADC vectors
   0x1C    ADC_OFF_CNT      RW0     0        [15:0] off-strobe ADC valids
   0x20    TLOSS_CNT        RW0     0        [15:0] timing-loss events
   0x24    MSE              RO      0        [23:0] MSE, units 2^-14 level squared
   0x28    SNR_MARGIN       RO      0x0D9A   [23:0] MSE_TARGET - MSE, saturated, signed, [31:24] 0
   0x2C    PHASE            RO      0        [9:0] phase word of the pair
   0x30    SAT_DFE          RW0     0        [15:0] DFE saturations
   0x34    MSE_REF          RO      0        [23:0] reference MSE ``R[p]``, 0 while invalid
   0x38    GUARD_GAIN_MEAS  RO      0        [31:0] ``gain_o`` of the pair (section 11), sign-extended
   ======  ===============  ======  =======  ==========================================

RW0 counters count events, saturate at 0xFFFF, and clear on any write with
``pstrb_i[0]`` set. One event increments a counter by one, and several sources
of one counter in one cycle still increment it by one. An event in the cycle
of a clear is counted after it, so the counter reads 1.

9.3 Shadow registers and commit
-------------------------------

Writes to ``LOOP_STEP``, ``TIM_STEP``, ``CANC_STEP``, ``FFE_STEP``, ``COEF_ADDR`` and ``COEF_WDATA`` land in
shadow registers, and reads return the shadow. A write to ``COEF_WDATA`` also
arms a coefficient write. A write of 1 to ``COMMIT`` in cycle ``a`` makes the
first strobe cycle ``s > a`` the commit strobe. At the end of ``s`` the live
step sizes take the shadow values, and the armed coefficient write, if any, is
issued and disarmed. The write issued at the commit strobe carries
``COEF_WDATA`` to ``COEF_ADDR`` as they stand in that strobe. ``dk_regs``
raises the write request in cycle ``s + 1``, the request is on the bus in
cycle ``s + 2`` (section 14.1) and the write lands at the end of ``s + 3``.
Several commits before the strobe act as one. With auto-increment set,
``COEF_ADDR`` increments by one after each issued write and each read command.
The 13-bit word address wraps from ``0x1FFF`` to 0, and bit 31 is kept.

A ``COEF_CMD`` read command is taken in the setup cycle ``r`` of its access,
or in the cycle after the commit strobe when that setup cycle falls while a
committed write is pending (section 9.1). ``dk_regs`` raises the read request
of ``COEF_ADDR`` in cycle ``r + 1``, the request is on the bus in cycle
``r + 2``, and the word is read as it stands in cycle ``r + 3``. The read data
is in ``COEF_RDATA`` at the end of ``r + 4``, and the access completes in cycle
``r + 5``. An issued write and a taken read command never raise a request in
the same cycle, and the write of a commit strobe is always on the bus before a
read taken after it.

9.4 Live registers
------------------

``CTRL``, ``AGC_TARGET``, ``IMP_CFG``, ``TIM_LIMIT``, ``MSE_TARGET``,
``ADAPT_CTRL``, ``SCHED_HOLD``, ``SCHED_SETTLE``, ``FFE_INIT``, ``EXPORT_MSE``,
``EXPORT_DWELL``, ``SCHED_TRAIN``, ``GUARD_GAIN``, ``GUARD_CTRL``,
``CKPT_INJECT`` and the ``REC_*`` configuration registers are live: a write in cycle ``t`` applies from cycle ``t + 1``. The fields that
the supervisor passes on in its adaptation controls (``ADAPT_CTRL`` enable
bits and the live step fields) reach the adaptive units one cycle later, from
cycle ``t + 2`` (section 13.2).

9.5 Statistics timing
---------------------

Every event is reported to ``dk_regs`` in a fixed cycle and counted at the end
of it, so a read in a later cycle includes it:

* receive events of ADC vector ``w`` (``adc_missing``, ``clip``, ``impulse``,
  ``sat_cond``, ``sat_echo``, ``sat_next``, ``sat_ffe``): cycle
  ``c_adc(w) + 20``,
* ``adc_offstrobe`` in cycle ``c``: cycle ``c + 20``,
* ``timing_loss`` and ``tim_sat`` of the update of vector ``w``: cycle
  ``c_adc(w) + 24``,
* coefficient update saturations (``sat_echo``, ``sat_next``, ``sat_ffe``,
  ``sat_dfe``) and the ``ef`` clamp: the cycle of section 12,
* ``export_done`` of a last word transferred in cycle ``c``, ``export_abort``
  of an aborting strobe or flush cycle ``c`` and a limited export tap
  presented first in cycle ``c``: cycle ``c + 1``,
* ``guard_fail`` and ``restart`` of strobe cycle ``s`` (section 13.5): cycle
  ``s + 1``, also when it is a flush cycle,
* ``underrun`` in strobe cycle ``c``, ``load_error`` of a word accepted in cycle
  ``c`` or of a limited precoder bus write applied at the end of cycle ``c``,
  ``thp_incomplete`` and ``rate_refused`` in strobe cycle ``c``: cycle
  ``c + 1``,
* ``snap_done``, ``snap_abandon``, ``rb_corrected`` and ``rb_uncorrectable``
  raised in cycle ``c``: cycle ``c + 1``, when ``dk_ckpt`` reports them
  (section 14.8),
* the recovery events of section 15.5: the cycle after their cause,
* ``diag_done`` and ``diag_error``: the cycles of sections 16.4 and 16.6,
  also when it is a flush cycle.

``MSE``, ``SNR_MARGIN``, ``PHASE``, ``MSE_REF``, ``GUARD_GAIN_MEAS``,
``GUARD_STATUS``, ``CKPT_STATUS``, ``REC_STATUS``, ``DIAG_STATUS`` and the
diagnostic results read the live values.

9.6 Interrupts
--------------

Each interrupt status bit is set at the end of the cycle in which one of its
events is reported. A write of one clears a bit at the end of the access
cycle, and an event in the same cycle wins. ``irq_o`` is the registered OR of
``IRQ_STATUS & IRQ_ENABLE``, so it follows a status or enable change by one
cycle. The table below lists the bits.

.. table:: Interrupt status bits

   ===  ================  ==============================================
   Bit  Name              Events
   ===  ================  ==============================================
   0    ADC_MISSING       adc_missing on any pair
   1    ADC_OFFSTROBE     adc_offstrobe on any pair
   2    UNDERRUN          underrun
   3    LOAD_ERROR        load_error
   4    THP_INCOMPLETE    thp_incomplete
   5    RATE_REFUSED      rate_refused
   6    TIMING_LOSS       timing_loss on any pair
   7    SATURATION        any sat_* event on any pair, or tim_sat
   8    EXPORT_DONE       export_done
   9    EXPORT_ABORT      export_abort
   10   ECC_CORRECTED     rb_corrected
   11   ECC_UNCORRECTED   rb_uncorrectable
   12   SNAP_PROMOTED     promoted
   13   SNAP_ABANDONED    snap_abandon
   14   ROLLBACK          rollback
   15   FAST_RETRAIN      fast_retrain
   16   FULL_RETRAIN      full_retrain
   17   ACK_IGNORED       ack_ignored
   18   RESTART           restart
   19   DIAG_DONE         diag_done
   ===  ================  ==============================================

10 Errors
=========

The table below lists every error case and its outcome.

.. table:: Error outcomes

   ==================================================  ==============================================================
   Case                                                Outcome
   ==================================================  ==============================================================
   ``adc_valid_i`` low in a strobe cycle               Zero vector flagged as impulse, ``adc_missing`` (not in OFF)
   ``adc_valid_i`` high off a strobe                   Ignored, ``adc_offstrobe`` (not in OFF)
   ``tx_valid_i`` low in a strobe cycle                Zero level sent, ``underrun`` (not in OFF)
   Saturation or clamp on the data path                Value clamps, per-unit event, counted
   Load word out of range or duplicate                 Dropped, ``load_error``
   Bus write of precoder tap 1 out of range            Limited to 16383 or -16383, ``load_error`` (section 8.2)
   DATA entry with a pair's set not ready              Zero set on that pair, ``thp_incomplete``, ``full_retrain_o``
   Load word offered in DATA or in reset               Not accepted (``ld_ready_o`` low)
   Unsupported rate                                    Refused, current rate kept, ``rate_refused``
   Rate change                                         Flush (section 2.2), schedule back to HOLD
   Rate change outside OFF                             Snapshots invalidated, ``full_retrain_o`` (section 15.4)
   Divergence in WATCH                                 Rollback, or ``fr_req_o`` with ``X`` set or no valid bank
   Divergence in the verify window, or a failure       ``fr_req_o`` without rollback
   Uncorrectable snapshot word or no valid bank        Rollback ends, ``fr_req_o``
   Corrected snapshot word                             Written corrected, counted
   ``fr_ack_i`` without a request, or a second one     Ignored, counted, ``ACK_IGNORED``
   No acknowledge in time, or no recovery              ``full_retrain_o`` until OFF or QUIET
   Mode change or rate change during an export         Export aborted, ``export_abort`` (section 12.6)
   Export guard fails at the MSE trigger               No export, counted, restart (section 13.5)
   No export within ``TRAIN_LIMIT``                    Restart (section 13.5)
   Restart beyond ``RESTART_LIMIT``                    No export in this TRAIN, ``full_retrain_o``
   Export tap 1 outside ``[-16383, 16383]``            Limited, counted, ``SUPER_STATUS.LIMITED``
   Unwrapped phase beyond the limit                    ``timing_loss``
   Diagnostic start while a scan runs                  Ignored, ``diag_error``, counted (section 16.6)
   Abort cause during a diagnostic scan                Unfinished pairs aborted, ``diag_done`` (section 16.6)
   APB unmapped or illegal access                      ``pslverr_o``, no effect
   APB access begun in reset and held                  ``pslverr_o`` in the second cycle out of reset, no effect
   ==================================================  ==============================================================

11 Internal interfaces
======================

This section fixes the interfaces between units so that they can be built and
replaced one at a time. Widths and structures are defined in ``dk_pkg``. Every
signal from one unit to another leaves its unit from a register. Between the
units the top level adds only wiring and the OR of the holders' answers on the
coefficient bus.

* ``ctrl_t`` from ``dk_timing`` to every unit: the strobe of the port cycle,
  the flush pulse (high in the flush cycle), the current rate and the current
  mode. Units clear their valid bits and symbol-rate state at the end of the
  flush cycle and suppress every loop update and event in it. The strobe
  comes straight from its register, which holds 1 in reset, so a unit that
  forms a port from it gates it with the reset.
* Transmit: ``dk_thp`` delivers the DAC codes of a vector with a valid bit
  ``ThpLatency`` clocks after its strobe to the pair's ``dk_echo``, which keeps
  the history and exports it to the other pairs' ``dk_next``.
* Receive: every stage passes a valid bit, the vector's mode and its flags with
  the samples. ``dk_rxcond`` delivers ``S`` at ``c_adc + 6``, ``dk_echo`` the
  canceller output at ``c_adc + 8`` (it subtracts the NEXT replicas of
  ``dk_next``), ``dk_ffe`` the folded value and ``Yu`` at ``c_adc + 16``,
  ``dk_slicer`` the PCS outputs and the timing and error values at
  ``c_adc + 20``.
* Every receive unit reports its events aligned to ``c_adc + 20``
  (``cond_evt_t`` from ``dk_rxcond``, one saturation bit from each of
  ``dk_echo``, ``dk_next`` and ``dk_ffe``). ``dk_thp`` reports ``tx_evt_t``
  and ``dk_dfe`` one saturation bit. These events and the saturation bits
  leave ``dk_echo``, ``dk_next``, ``dk_ffe``, ``dk_dfe``, ``dk_thp`` and
  ``dk_timing`` from registers with no flush mask after the register, and
  ``dk_regs`` and ``dk_super`` drop the ones that fall in the flush cycle,
  because the flush is not known a cycle ahead. A receive event of vector
  ``w`` in a flush cycle ``f`` is therefore counted when ``c_adc(w) + 20``
  is before ``f`` and dropped when it is ``f``. A vector with
  ``c_adc(w) + 20`` after ``f`` is still in flight at the end of ``f`` and
  raises no event (section 2.2), so its unit masks the event with the flush
  before the register. ``dk_thp`` delivers its transmit history valid bit
  unmasked as well, and ``dk_echo`` lets the flush win over a history write
  in the flush cycle.
* ``dk_super`` drives ``adapt_t`` to every pair from a register: the loop holds, the
  canceller enables, error source and step shift, the FFE enable, step shift
  and initialization pulse, the DFE enable, update enable and initialization
  pulse. Units read it in the cycle in which they write an update, except
  the FFE step shift, which is read one cycle earlier (section 12.2). Its
  timing is given in section 13.2.
* ``dk_super`` drives the training controls ``train_ctl_t`` to every pair from
  a register beside ``adapt_t``. ``dk_ffe`` and ``dk_dfe`` read ``preset`` in
  the cycle of an initialization pulse (section 8.2), and ``dk_ffe`` reads
  ``ffe_pc`` in cycle ``c_adc(w) + 23`` for the update of vector ``w``
  (section 12.2).
* ``dk_ffe`` and ``dk_dfe`` deliver the export guard measures below to
  ``dk_super`` from registers.
* ``dk_ffe`` delivers the adjoint error vector of section 12.3 with its valid
  bit and flag to the pair's ``dk_echo`` and ``dk_next`` in its arrival cycle.
* Every coefficient holder takes ``cbus_req_t`` from a register of
  ``dk_ckpt`` and answers with ``cbus_rsp_t`` registered two cycles after the
  request. ``dk_ckpt`` arbitrates the bus between the APB window of
  ``dk_regs``, the rollback, the snapshot and the reads of ``dk_diag``
  (section 14.1). The top level ORs
  the answers of every holder and passes the result to ``dk_regs`` and
  ``dk_ckpt``, and each takes only the answers to its own requests.
* ``dk_super`` sends ``ckpt_cmd_t`` to ``dk_ckpt`` and receives its
  ``ckpt_evt_t`` events and ``ckpt_status_t``. ``dk_ckpt`` reports the same
  ``ckpt_evt_t`` to ``dk_regs``. It reports ``rec_evt_t`` and
  ``rec_status_t`` to ``dk_regs``, and takes the ``rec_cfg_t`` fields of the
  recovery registers.
* ``dk_regs`` drives the diagnostic start pulse, ``DIAG_CTRL`` and the three
  rate sets of section 16.3 to ``dk_diag`` from registers. ``dk_diag`` returns
  the result registers, ``DIAG_STATUS`` and the ``diag_done`` and
  ``diag_error`` events from registers. It takes ``ctrl_t`` and the
  ``rb_start`` bit of ``ckpt_cmd_t`` to detect the abort cycles of section
  16.6.
* ``dk_diag`` sends its reads to ``dk_ckpt`` as ``cbus_rd_req_t`` (valid and
  word address) from a register and takes ``diag_ready_o`` of ``dk_ckpt``,
  also a register. ``dk_ckpt`` returns the answers in order as
  ``cbus_rd_rsp_t`` (valid and read data) from a register. ``dk_diag`` also
  drives a flush from a register, which drops its reads in ``dk_ckpt``
  (section 16.6). The diagnostic never writes.

The export guard of section 13.4 reads three measures of every pair, listed in
the table below. Each is a register output, and the table gives its value in
cycle ``t``. After reset ``main_tap_o`` is 0 in the first cycle out of reset
and the other two are 0.

.. table:: Export guard measures

   ===============  ======  =====  ===================================================
   Port             Unit    Bits   Value in cycle ``t``
   ===============  ======  =====  ===================================================
   ``main_tap_o``   dk_ffe  1      1 when ``|Ff[6]| >= |Ff[k]|`` for every ``k``, taps
                                   as they stand in cycle ``t - 2``
   ``gain_o``       dk_dfe  16 s   Cursor gain of the last complete block
   ``b1_preset_o``  dk_dfe  16 s   ``Bd[1]`` preset ``>>> 8`` latched at the last
                                   DFE preset start before cycle ``t``
   ===============  ======  =====  ===================================================

``Ff[k]`` are the 20-bit filter bits of section 5.4, and the magnitudes are
exact (``|-2^19| = 2^19``), so a tie goes to the cursor. The taps of cycle
``t - 2`` include the writes made at the end of cycle ``t - 3``.

A DFE preset start is a cycle in which ``dfe_init`` of the adaptation controls
and the ``preset`` bit of the training controls are both set (section 8.2).
In that cycle ``dk_dfe`` latches ``Bd[1]`` preset ``>>> 8`` (the filter bits of
section 12.5) as the preset stands in the cycle, which is the value the
initialization loads into tap 1. A preset start in cycle ``p`` therefore drives
``b1_preset_o`` from cycle ``p + 1`` until and including the cycle of the next
preset start. The latched value is kept when a bus write to tap 1 wins over
the initialization in cycle ``p``. A preset write, a ``dfe_init`` pulse with
``preset`` clear and a flush leave ``b1_preset_o`` unchanged, so a preset
written during an attempt is first seen after the next preset start. Reset
sets it to 0.

The cursor gain is measured over blocks of 16,384 symbols of unflagged TRAIN
vectors. Every valid vector whose mode is TRAIN and whose clip and impulse
flags (section 5.1) are both clear adds, for each lane,
``s[n_l] * Yu[n_l]`` to the block sum ``Gs``, with ``Yu`` the unfolded FFE
output of section 5.4 and ``s`` the PAM2 decision of the TRAIN slicer of
section 5.5 for that symbol (+1 when ``q >= 0``, else -1, with ``q`` taken
after the DFE when ``DFE_EN`` applies, section 12.5). A flagged TRAIN vector
adds nothing and does not count. When the block holds 16,384 symbols it is
complete::

   gain_o <= sat16(Gs >>> 14)        (units 1/128 level, 1152 for a gain of 1)

and the next block starts empty. ``Gs`` is 33 bits two's complement and never
wraps, because ``|s * Yu| <= 2^17`` (``Yu`` is ``sat18``) and a block holds
``2^14`` terms, so ``|Gs| <= 2^31``. The mean ``Gs >>> 14`` (floor shift) lies
in ``-2^17`` to ``2^17``, so the clamp to 16 bits acts when the mean is below
-32768 or above 32767. Such a clamp raises no event and is not counted.

A valid vector of any other mode, and a flush, empty the block and set
``gain_o`` to 0, so ``gain_o`` is 0 until a block completes in the current
TRAIN. For vector ``w`` the change is seen from cycle
``c_adc(w) + 19``, and for a flush in cycle ``f`` from cycle ``f + 1``.
The host reads ``gain_o`` of pair ``p`` in ``GUARD_GAIN_MEAS`` (section 9.2).

With correct decisions, ``Yu[n] = sum(m) g[m] * a[n - m]`` for the partner's
PAM2 symbols ``a``, and ``s[n] = a[n - d]`` at the decision lag ``d``. The
block mean is then ``g[d]`` plus the terms of every other lag, which average
to zero over random data but spread the mean of one block with the standard
deviation::

   sigma = sqrt(sum(m != d) g[m]^2 / 16384)      (units 1/128 level)

The post-cursors taken by the DFE count in this sum, because ``Yu`` is taken
before the DFE. A measure after the DFE would not show a collapsed FFE, whose
decisions the DFE alone can sustain. At 100 m 10G the first post-cursor is
about 1.6 times the cursor and ``sigma`` is 23 to 26 (``make guard-gain``),
so a correct set lies more than 11 ``sigma`` inside either limit of the reset
``GUARD_GAIN``. A block of 1,024 symbols would have four times the spread,
and the limits would lie only about three of its ``sigma`` away.

12 Adaptation
=============

12.1 Common rules
-----------------

The echo and NEXT cancellers, the FFE and the DFE adapt by least-mean-squares
updates of their stored coefficients. Each update is enabled by the
supervisor (section 13) and reads its step shift from it in the cycle in which
the update is written, except the FFE, which reads it one cycle earlier
(section 12.2). ``rnd(v, s)`` is the shift rounded half up of section
6.2. Each stored coefficient saturates at its stated width. A saturated
update raises the unit's event (``sat_echo``, ``sat_next``, ``sat_ffe`` or
``sat_dfe``), reported in the cycle after the update is written, also when a
bus write or an initialization in the same cycle replaces the result.

An update whose error comes from a flagged vector, or whose regressors include
a sample of a flagged vector from the receive stream, is suppressed. The
vectors that each update depends on are listed with it below. A flush clears
every error and regressor history, so an update never uses a value from
before the flush, and an error vector whose window crosses a flush is never
formed. Update events that fall in a flush cycle are dropped, while an
initialization pulse in a flush cycle is applied.

A bus write and an update that meet on one coefficient in one cycle resolve
with the bus write winning (section 8.1). An initialization (section 13.3)
wins over an update and loses to a bus write.

``S`` is the strobe period in clocks (1, 2 or 4). ``n_l = P * w + l`` is the
symbol of lane ``l`` of vector ``w``. Vector windows are counted in vectors of
the receive stream, flagged or not.

12.2 Feed-forward equalizer
---------------------------

The FFE updates every tap from the slicer error ``err`` of section 5.5 and the
canceller outputs ``C`` that the filter used::

   g[k]  = sum over lanes err[n_l] * C[n_l - k]                k = 0 .. 23
   u[k]  = rnd(v[k], Sf)
   W[k] <= sat28(W[k] - u[k])

``W[k]`` is the 28-bit stored tap of section 5.4 and ``Sf`` the FFE step shift.
``v`` is the preconditioned gradient ``v4`` below for a TRAIN vector when the
``ffe_pc`` training control is set in cycle ``c_adc(w) + 23``, and ``g``
otherwise. DATA vectors are never preconditioned. In DATA the two taps beside
the cursor move together: ``u[5]`` and ``u[7]`` are both replaced by
``(u[5] + u[7]) >>> 1`` before the saturating add, so their difference keeps
its value from the end of training.

The preconditioner is ``Q^T Q`` with ``Q = (1 - 0.75 z^-1)^2``, truncated to
the 24 taps. It takes four passes, each over all taps at once from the result
of the pass before (``v0 = g``). The first two look at the next tap and the
last two at the previous one::

   v1[k] = v0[k] - v0[k+1] + (v0[k+1] >>> 2)        v0[24] = 0
   v2[k] = v1[k] - v1[k+1] + (v1[k+1] >>> 2)        v1[24] = 0
   v3[k] = v2[k] - v2[k-1] + (v2[k-1] >>> 2)        v2[-1] = 0
   v4[k] = v3[k] - v3[k-1] + (v3[k-1] >>> 2)        v3[-1] = 0

The passes are exact. ``>>> 2`` is the floor shift and the only rounding
before ``rnd``, and no pass saturates. ``g`` fits 32 bits two's complement and
each pass needs at most one more bit, so ``v4`` fits 36 bits.

The update of vector ``w`` is written at the end of cycle ``c_adc(w) + 27``,
preconditioned or not, with the step shift ``Sf`` the supervisor drives in
cycle ``c_adc(w) + 26`` and the FFE enable it drives in cycle
``c_adc(w) + 27``. It adds to the taps as they stand in cycle
``c_adc(w) + 27``, so a bus write that lands at the end of
``c_adc(w) + 26`` is included and one that lands at the end of
``c_adc(w) + 27`` wins (section 8.1), and the DATA rule for taps 5 and 7
applies in the same cycle. A saturated update raises ``sat_ffe`` in cycle
``c_adc(w) + 28``. The update is made when the vector's mode is TRAIN or DATA
and the FFE is enabled, and it is suppressed when any of the vectors ``w - Wf``
to ``w`` is flagged, with ``Wf = 12`` for ``P = 2`` and ``Wf = 23`` for
``P = 1``.

12.3 Adjoint error
------------------

In TRAIN and DATA the canceller error is the slicer error filtered by the
time-reversed FFE taps. For symbol ``n``::

   Fa[j]  = Ff[j] >>> 4                                        (16 bits)
   ef[n]  = sat16(rnd(sum(j = 0 .. 23) Fa[j] * err[n + j], 8))

``Ff`` are the filter bits of section 5.4, read in cycle
``c_adc(w + Ka) + 21``, with ``Ka = 12`` for ``P = 2`` and ``Ka = 23`` for
``P = 1``. The error vector ``ef`` of vector ``w`` arrives at the cancellers
in cycle ``c_adc(w + Ka) + 24``, when the last ``err`` it needs is known. It
is flagged when any of the vectors ``w`` to ``w + Ka`` is flagged, and it is
valid when the mode of vector ``w`` is TRAIN or DATA. A clamp of a valid
``ef``, flagged or not, raises ``sat_ffe`` in cycle ``c_adc(w + Ka) + 25``.

12.4 Echo and NEXT cancellers
-----------------------------

Each canceller updates one eighth of its taps per clock. The round-robin
block of cycle ``u`` is ``r(u) = u mod 8``, with ``u`` counted from 0 in the
first cycle out of reset and never cleared by a flush. Block ``b`` holds taps
``b * T / 8`` to ``(b + 1) * T / 8 - 1`` of a canceller with ``T`` taps.

The error vector ``ec`` comes from one of two sources, selected by the
supervisor:

* QUIET source: ``ec[n] = C[n]`` of a vector whose mode is QUIET, arriving in
  cycle ``c_adc(w) + 9``, flagged when vector ``w`` is flagged.
* Adjoint source: ``ec[n] = ef[n]`` of section 12.3.

Each error vector is applied in the ``S`` cycles ``a + 2`` to ``a + S + 1``
after its arrival cycle ``a``, one block per cycle. The update written at the
end of cycle ``t`` in that range is, for every tap ``k`` of block ``r(t)``::

   g[k]  = sum over lanes ec[n_l] * x_q[n_l + 6 - k]
   W[k] <= sat26(W[k] + rnd(g[k], Sc))

``W[k]`` is the 26-bit stored coefficient of section 5.3, ``x_q`` the transmit
history of the canceller's own pair (echo) or aggressor ``q(j)`` (NEXT
canceller ``j``), with ``x_q[m] = 0`` for symbols sent before the last reset or
flush, and ``Sc`` the canceller step shift. The update is made when the
canceller is enabled in cycle ``t``, the error vector comes from the selected
source and is not flagged. The source selection is also read in cycle
``t - 2``, when the regressor is read, and an update whose selection in cycle
``t - 2`` differs from that in cycle ``t`` is not made. The
selection follows the mode, and the first error vector of a new mode arrives
at least nine cycles after the change, so with ``SCHED_EN`` set this rule
never drops an update of the schedule. The echo canceller and the three NEXT cancellers
of a pair use the same error vector and the same block index.

Every tap of an enabled canceller is therefore updated within eight clocks
whenever error vectors keep arriving unflagged and the selection holds, at
every rate. With ``SCHED_EN`` clear a mode change into or out of QUIET drops
the updates written within two cycles of it. Because each
error vector is applied ``S`` times, the supervisor adds ``log2 S`` to the
programmed step shift (section 13.2), so that the adaptation per symbol is the
same at every rate of a build.

In DATA the cancellers track a change of the echo or NEXT through the
adjoint error of the modulo slicer, which folds the residual at the slicer
into one decision interval. Tracking therefore holds only while the residual
that the change leaves at the slicer stays below one PAM16 level. The
residual of a 0.5 dB change of the echo gain then decays with the time
constant of the table below. At 2.5G and ``CANC_D`` 13 the rounding of the
update, whose shift includes ``log2 S``, makes the decay slower than eight
times that at ``CANC_D`` 10, more so in the full build, and slower still as
the residual shrinks (about 5,000,000 symbols for a 0.25 dB change in the
full build). A larger residual slows the update,
and from about one level rms it no longer moves toward the change. Such a
disturbance is not tracked and is a divergence for the recovery supervisor
(section 15).

.. table:: DATA tracking time constant in symbols

   ======  ==========  ==============  ==============
   Rate    Build       ``CANC_D`` 10   ``CANC_D`` 13
   ======  ==========  ==============  ==============
   10G     full        80,000          620,000
   5G      full, ap    110,000         880,000
   2.5G    full        130,000         1,400,000
   2.5G    ap          130,000         1,150,000
   ======  ==========  ==============  ==============

12.5 Decision-feedback equalizer
--------------------------------

The DFE of a pair has 48 taps ``Bd[k]`` (``k = 1 .. 48``), 24-bit two's
complement, each with a preset word of the same format (section 8.2). Its
filter bits ``b[k] = Bd[k] >>> 8`` have the precoder format Q3.13. A DFE
preset start also latches the filter bits of the ``Bd[1]`` preset as
``b1_preset_o`` (section 11). The DFE acts on vectors whose mode is TRAIN while
``DFE_EN`` is set.
The slicer input of section 5.5 is then::

   R[n] = (9 * sum(k = 1 .. 48) b[k] * s[n - k] + 2^5) >>> 6     (units 1/128)
   q[n] = sat12(Yu[n] - R[n])

``s[m]`` is +1 when the PAM2 decision of symbol ``m`` was +9 and -1 when it
was -9. It is 0 for symbols before the last reset or flush and for symbols of
DATA vectors. In the other modes and with ``DFE_EN`` clear ``R[n] = 0``, so
``q = sat12(Yu) = sat12(Yr)`` as before. The taps used for vector ``w`` are
read in cycle ``c_adc(w) + 15`` and ``DFE_EN`` in cycle ``c_adc(w) + 16``.
The DFE adds no latency. A clamp of ``q`` while ``R`` is applied raises
``sat_dfe`` in cycle ``c_adc(w) + 20``, and the clamp of ``sat12(Yr)`` keeps
raising ``sat_ffe`` as section 5.4 states.

The update of a TRAIN vector ``w`` is::

   g[k]   = sum over lanes err[n_l] * s[n_l - k]                k = 1 .. 48
   Bd[k] <= sat24(Bd[k] + rnd(64 * g[k], Sd))

It is written at the end of cycle ``c_adc(w) + 18`` when the supervisor
enables DFE updates, and suppressed when any of the vectors ``w - Wd`` to
``w`` is flagged, with ``Wd = 24`` for ``P = 2`` and ``Wd = 48`` for ``P = 1``.
``Sd`` is ``DFE_SHIFT``.

12.6 Export of the precoder coefficients
----------------------------------------

The export stream sends the DFE filter bits of the four pairs to the link
partner as its precoder coefficients, 192 words in pair then tap order (pair
0 taps 1 to 48 first). The coefficient of a word is ``b[k]`` of that pair and
tap. Tap 1 is limited to ``[-16383, 16383]`` (``|b1| < 2``). A limited tap
increments ``EXPORT_LIMIT_CNT`` and sets ``SUPER_STATUS.LIMITED``.

The export starts in the cycle ``t0`` after the strobe cycle in which the
supervisor's trigger holds and the export guard passes (section 13.4). From
``t0`` until the next strobe that samples a mode other than TRAIN or the next
flush cycle, every DFE update is dropped. The first word is on the port from
cycle ``t0 + 1``. A word transfers in a cycle with ``ex_valid_o`` and
``ex_ready_i`` high, and the next word is on the port in the following cycle,
so an export takes 192 cycles under constant ready. While ``ex_valid_o`` is
high and ``ex_ready_i`` low the word is held. ``ex_last_o`` is high with
word 191. The coefficient of a word is the tap value in the cycle before the
word first appears on the port. After the last transfer ``ex_valid_o`` falls,
``SUPER_STATUS.DONE`` is set and the ``EXPORT_DONE`` event is reported.

A strobe that samples a mode other than TRAIN during an export aborts it, and
so does a flush cycle (section 2.2): ``ex_valid_o`` is low from the next
cycle, ``SUPER_STATUS.ABORTED`` is set and the ``EXPORT_ABORT`` event is
reported. The partner has then seen a set without ``ex_last_o`` and must
discard it. A flush ends the export and the freeze because the attempt after
it initializes the taps again (section 13.3) and a set trained at the old rate
does not fit the new one. The DFE then adapts again, so a later export sends
the taps trained since the flush. A reset ends an export at once, with every
export output at its reset value. A reset clears the status bits like every
other register, so the partner sees only the missing ``ex_last_o``.

``ex_pair_o``, ``ex_tap_o``, ``ex_coef_o`` and ``ex_last_o`` are 0 whenever
``ex_valid_o`` is low. ``SUPER_STATUS.ACTIVE`` equals ``ex_valid_o``. ``DONE`` and ``ABORTED`` are set
at the end of the cycle in which their event is reported and cleared at the
end of ``t0`` of the next export. ``LIMITED`` is cleared only by reset. A last
word that transfers in a strobe cycle sampling another mode or in a flush
cycle completes the export. When the strobe at ``t0`` samples another mode,
or ``t0`` is a flush cycle, the export aborts before its first word. Export
events are reported in a flush cycle too. No initialization pulse of section
13.3 falls in a cycle with ``ex_valid_o`` high, because every entry to TSET
follows a mode change, a flush or a restart, and no restart is due while an
export runs (section 13.5).

13 Supervisor
=============

13.1 Training schedule
----------------------

``dk_super`` runs a schedule of phases within the mode sampled on
``mode_i``. The phase and its timer change only at the end of strobe cycles
and of flush cycles. The table below gives the phases.

.. table:: Schedule phases

   =====  ======  ==============================================  ==================================
   Code   Phase   Entered                                          Left
   =====  ======  ==============================================  ==================================
   0      OFF     A strobe samples OFF                             A strobe samples another mode
   1      HOLD    A mode change or a flush, mode not OFF           After ``HOLDOFF`` strobes
   2      QSET    From HOLD in QUIET                               After ``Q_SETTLE`` strobes
   3      QCAN    From QSET                                        Mode change
   4      TSET    From HOLD in TRAIN, or a restart                 After ``T_SETTLE`` strobes
   5      TADP    From TSET without TDFE, or from TDFE             Mode change or restart
   6      DTRK    From HOLD in DATA                                Mode change
   7      TDFE    From TSET, ``PRESET_EN`` set, ``FFE_HOLD`` > 0   After ``FFE_HOLD`` strobes, restart
   =====  ======  ==============================================  ==================================

With ``m`` the mode of a strobe cycle and ``mp`` the mode of the previous
strobe cycle (OFF after reset), each strobe cycle does the following:

1. If ``m != mp``: the phase becomes OFF when ``m`` is OFF and HOLD otherwise,
   and the timer ``T`` becomes 0.
2. Otherwise, when a restart of section 13.5 is due, the phase becomes TSET
   with ``T = 0``, and steps 3 and 4 are skipped.
3. In a timed phase (HOLD, QSET, TSET, TDFE) with limit ``L``: when
   ``T + 1 >= L`` the next phase is entered with ``T = 0``, else ``T``
   increments. HOLD goes to QSET, TSET or DTRK by the mode. TSET goes to TDFE
   when ``FFE_HOLD`` is not 0 and ``ADAPT_CTRL.PRESET_EN`` is set in that
   strobe cycle, and to TADP otherwise. TDFE goes to TADP. A cursor-only start
   therefore never passes through TDFE.
4. In TADP the anneal shift ``A`` steps (section 13.2).

A flush cycle sets the phase to HOLD with ``T = 0``, or OFF when the current
mode is OFF. The limits are 16-bit registers, so no phase but QCAN, TADP,
DTRK and OFF lasts more than 65,536 strobes. A limit of 0 acts as 1, except
that ``FFE_HOLD`` of 0 at the end of TSET skips TDFE.

13.2 Outputs
------------

The supervisor drives the loop holds of ``dk_rxcond`` and ``dk_timing`` and the
adaptation controls of the adaptive units from registers, so a phase takes
effect in the cycle after the strobe that enters it. The controls of cycle
``t`` follow the phase, the anneal shift ``A``, the recovery state of section
15.4, the export freeze of section 12.6 and the current mode as they stand in
cycle ``t``. They follow the register fields (``ADAPT_CTRL``, ``CANC_STEP_LIVE``
and ``FFE_STEP_LIVE``) and the current rate as they stood in cycle ``t - 1``.
A register write that completes in cycle ``t`` therefore reaches the controls
in cycle ``t + 2``, and a step size committed at the end of strobe ``s`` in
cycle ``s + 2``. The table below gives the controls per phase. ``run`` releases a loop's hold (the loop still needs its
``CTRL`` enable bit), ``-`` holds it or disables the update.

.. table:: Phase outputs

   =====  ===  ===  ===  ======  ===============  ===========  ============
   Phase  AGC  DC   BLW  Timing  Echo and NEXT    FFE          DFE update
   =====  ===  ===  ===  ======  ===============  ===========  ============
   OFF    -    -    -    -       -                -            -
   HOLD   -    -    -    -       -                -            -
   QSET   run  run  -    -       -                -            -
   QCAN   -    run  -    -       QUIET, CANC_Q    -            -
   TSET   run  run  -    -       -                -            -
   TDFE   -    run  run  run*    adjoint, CANC_T  -            run
   TADP   -    run  run  run*    adjoint, CANC_T  ``A``        until export
   DTRK   -    run  run  run     adjoint, CANC_D  FFE_FLOOR    -
   =====  ===  ===  ===  ======  ===============  ===========  ============

The timing loop (``run*``) is held in TDFE, and in TADP while ``A`` is below
``FFE_FLOOR``, whatever ``ADAPT_CTRL.PRESET_EN`` reads. The detector works on
the output of an FFE that is held in TDFE and far from convergence during the
anneal, and a loop that follows it there can lock away from the phase at which
the cancellers were trained in QCAN, after a preset start as well as after a
cursor-only start.

The canceller error source is the QUIET source while the current mode is
QUIET and the adjoint source otherwise, in every phase. The echo, NEXT, FFE
and DFE updates also need their ``ADAPT_CTRL`` enable bits. The canceller step shift is the phase's ``CANC_*`` field plus
``log2 S`` of the current rate. The DFE step is ``DFE_SHIFT`` in TDFE and
TADP. The FFE step shift is driven in every phase, also where the FFE does
not adapt: ``FFE_START`` in TSET and TDFE, ``A`` in TADP, and ``FFE_FLOOR``
in every other phase and with ``SCHED_EN`` clear (``FFE_START`` in READAPT,
section 15.4). The FFE reads the shift one cycle ahead of its enable (section
12.2), so the first update of TADP uses ``FFE_START``, the value of ``A`` at
TADP entry. ``A`` is set to ``FFE_START`` when TADP is entered, from TSET or from
TDFE, and increments by one every ``ANNEAL`` strobes of TADP while it is
below ``FFE_FLOOR``; the anneal timer counts only then. ``A`` keeps its value
outside TADP (0 after reset) and ``SUPER_STATUS`` shows it.

With ``ADAPT_CTRL.SCHED_EN`` clear the schedule still runs, TDFE included, but
drives no holds and no hold-off: every loop follows its ``CTRL`` bit alone,
the cancellers adapt in QUIET (QUIET source, ``CANC_Q``), TRAIN (adjoint,
``CANC_T``) and DATA (adjoint, ``CANC_D``), the FFE in TRAIN and DATA at
``FFE_FLOOR``, and the DFE in TRAIN, each when its enable bit is set. No
initialization, no export and no restart take place.

The training controls ``train_ctl_t`` leave ``dk_super`` from a register
beside the adaptation controls. In every cycle ``t`` their ``preset`` and
``ffe_pc`` bits are ``ADAPT_CTRL.PRESET_EN`` and ``ADAPT_CTRL.FFE_PC`` as they
stood in cycle ``t - 1``, in every phase.

A timing slave must have its frequency error removed outside the block. The
echo and NEXT are sampled at the loop's phase, like the far-end signal, while
the transmit symbols stay on ``clk_i``. A loop that followed a lasting
frequency error would therefore move the echo and NEXT away from the
cancellers trained in QCAN, which in TRAIN follow such a movement only over a
few codes. The system must derive ``clk_i``, and with it the transmit and
sampling clocks of the converters, from the frequency recovered from the
partner, so that only a residual error reaches the loop. The loop starts with
``IN = 0`` after reset and its detector error is 0 in QUIET, so nothing is
learnt before TRAIN. In TRAIN the loop is held through TSET, TDFE and the
anneal, and a residual error builds up phase unopposed over that time. With
the schedule registers at their reset values the hold lasts 20,736 strobes
from TSET entry after a preset start (256 in TSET, 8,192 in TDFE and three
anneal steps of 4,096) and 12,544 strobes after a cursor-only start.

The residual error is given as a phase budget, the phase in codes that it
accumulates on the far-end signal from the first TRAIN strobe to the export.
One ppm moves the phase by 0.001024 codes per symbol, so a lasting 0.1 ppm
accumulates about 7.8 codes over a TRAIN of 38,000 vectors in the full build
and 3.9 codes in the ap build. With the ``ADAPT_CTRL`` enables, ``SCHED_EN``,
``PRESET_EN`` and ``CTRL.TIM_EN`` set, the presets of the cable written,
``TIM_STEP`` written by the host to ``KP_SHIFT`` 2, ``KI_SHIFT`` 8 and
``KO_SHIFT`` 14 (its reset value differs) and the schedule registers at their
reset values, training tolerates an excursion of 12 codes built up at 10 ppm
and then held, and a lasting error of 0.1 ppm, of either sign. The other
``CTRL`` loops may be on or off. The table below gives the cases in which
these figures were run, on the bit-exact model with the error on the far-end
signal alone and one noise-free seed per case. They were run with the loop
released from the first TDFE strobe after a preset start, and have not been
run again with the hold given above. The design has not run them, and the 10G
100 m and 5G full cases were not run (Known Issues).

.. table:: Residual frequency error in training, cases run

   ======  =====  =====  ========================  ===============================
   Rate    Build  Cable  12 codes at 10 ppm        Lasting error
   ======  =====  =====  ========================  ===============================
   10G     full   30 m   trains                    0.1 to 0.3 ppm train, 0.5 not
   2.5G    full   100 m  trains                    0.1 ppm trains, 0.2 ppm not
   5G      ap     100 m  not run                   0.1 ppm trains
   2.5G    ap     55 m   trains                    not run
   ======  =====  =====  ========================  ===============================

An excursion built up faster is outside the budget, because 100 ppm held to 8
or 16 codes did not train on 100 m 2.5G in the full build.

The pair offsets must follow slowly in training. While the FFE adapts it can take up a phase shift
of its own pair, and an offset loop as fast as the common loop (``KO_SHIFT``
2) walks along with it until a pair's MSE stays above ``EXPORT_MSE``, even
without a frequency error.

13.3 Initialization
-------------------

When ``SCHED_EN`` is set the supervisor initializes the equalizers of every
pair with one-cycle pulses (``ffe_init``, ``dfe_init``) in the cycle after a
strobe of TSET, which depends on ``ADAPT_CTRL.PRESET_EN``:

* With ``PRESET_EN`` clear, the strobe that enters TSET gives the cursor-only
  start. With ``FFE_EN`` set every FFE tap becomes 0 except the cursor tap,
  which becomes ``FFE_INIT * 2^8`` (the filter value ``FFE_INIT``), and with
  ``DFE_EN`` set every DFE tap becomes 0.
* With ``PRESET_EN`` set, the strobe at which TSET ends after its
  ``T_SETTLE`` strobes (entering TDFE or TADP) gives the preset start. With
  ``FFE_EN`` set every FFE tap and with ``DFE_EN`` set every DFE tap is
  loaded from its preset word (section 8.2).

Each initialization uses ``SCHED_EN``, ``FFE_EN``, ``DFE_EN`` and
``PRESET_EN`` as they stand in its strobe cycle, and the ``preset`` bit of the
training controls in the pulse cycle carries the same ``PRESET_EN``. A
``PRESET_EN`` change during TSET can therefore give both initializations or
neither.

The host can write the preset words at any time, also while an attempt runs
(section 13.5). A write changes neither the taps nor the guard of the running
attempt. It takes effect only at the next preset start, which loads the words
as they stand in its pulse cycle, and at which ``dk_dfe`` latches the
``b1_preset_o`` that the B1 rule of that attempt uses (section 12.5). To try
another cable class after a restart, the host writes the whole class while
the attempt before it runs, because a class that is only partly written at a
preset start gives a mixed start.

13.4 Export trigger and guard
-----------------------------

In TADP, with ``SCHED_EN`` and ``DFE_EN`` set, ``A`` equal to ``FFE_FLOOR``,
no export started since TADP was entered and the schedule not stopped
(section 13.5), each strobe cycle counts a dwell counter ``D`` up when the
``MSE`` register of every pair is below ``EXPORT_MSE`` and clears it in every
other strobe cycle, whichever condition fails. With ``FFE_START`` above
``FFE_FLOOR``, ``A`` never equals the floor and no export takes place. The
trigger holds in a strobe cycle that samples TRAIN in which the condition
holds and ``D + 1 >= EXPORT_DWELL``, and no trigger is judged while an export
runs. One export is made per TADP phase. An export aborted by a mode change
is not retried until TRAIN is entered again, and one aborted by a flush is
retried in the TADP phase after the flush.

The export guard is judged in every strobe cycle ``s`` in which the trigger
holds. When it passes, the export starts in the next cycle (section 12.6).
When it fails, no export starts and the schedule restarts or stops (section
13.5). Each enabled rule of the table below must pass on every pair. The rules
are evaluated in cycle ``s - 1`` and registered, from the measures of section
11, the DFE filter bits, the fields of ``GUARD_GAIN`` and ``GUARD_CTRL`` and
the B1 arming below as they stand in cycle ``s - 1``.

.. table:: Export guard rules

   =====  =======================  ==============================================
   Rule   Enabled by               Passes on pair ``p`` when
   =====  =======================  ==============================================
   GAIN   ``GAIN_EN``              ``GAIN_MIN <= gain_o <= GAIN_MAX``
   MAIN   ``MAIN_EN``              ``main_tap_o`` is 1
   B1     ``B1_EN``, armed         ``|b[1] - b1_preset_o| <= B1_WINDOW``
   =====  =======================  ==============================================

``gain_o`` and ``b1_preset_o`` are signed, ``GAIN_MIN``, ``GAIN_MAX`` and
``B1_WINDOW`` unsigned, and ``b[1]`` is ``Bd[1] >>> 8`` of the pair (section
12.5). Every difference and comparison is exact. With no rule enabled the
guard always passes, and the export follows the MSE trigger alone.

The B1 rule applies only in an attempt that has had a DFE preset start.
It is armed from the cycle after a ``dfe_init`` pulse whose ``preset`` bit is
set, and disarmed at the end of every cycle that enters TSET or whose next
phase is HOLD or OFF, so it is clear after reset, after a cursor-only start,
and after a preset start with ``DFE_EN`` clear. ``ADAPT_CTRL.PRESET_EN`` at
the trigger plays no part.

The rules cover the wrong locks of the guard study (Design Review, section
7.5) as follows. GAIN rejects a collapsed FFE and part of the early locks,
whose ``G`` of 0.73 to 0.81 straddles ``GAIN_MIN``. MAIN rejects the early
lock (main tap 5) and a set one symbol late (main tap 7). After a preset
start B1 rejects the lock of ``hold_pc``, the early lock and the late lock at
55 m 10G, while the late lock at 30 m 2.5G lies only 0.05 beyond
``B1_WINDOW``. MAIN is thus the only rule that rejects the late lock with
margin and the early lock without a preset start, so ``MAIN_EN`` must stay
set.
Without a preset start the lock of ``hold_pc`` passes GAIN and MAIN and is
not rejected by the guard.

``ADAPT_CTRL`` and the step fields reach the controls one cycle after they
apply to the schedule (section 13.2).

The rules of every pair are registered separately for ``GUARD_STATUS``. In a
strobe cycle ``s`` in which the guard fails, ``GAIN_FAIL``, ``MAIN_FAIL`` and
``B1_FAIL`` take the rules that failed in cycle ``s - 1``, one bit per pair
(bit ``p`` of each field for pair ``p``), and the register shows them from
cycle ``s + 1``. The fields keep the last failure until the next one, through
a pass, an export and a mode change, and only reset clears them. A failure
with several rules or pairs sets every bit that failed.

13.5 Restart and training limit
-------------------------------

A training attempt runs from a strobe that enters TSET until the next such
strobe, or until the phase becomes HOLD or OFF. An attempt that does not
export a set which passes the guard is restarted from TSET, so the
initialization of section 13.3 runs again. The schedule keeps a training timer ``U`` (24 bits), a restart count ``Rc`` and
a stop flag. All three are 0 after reset and become 0 at the end of every
strobe or flush cycle whose next phase is OFF or HOLD, so ``Rc`` counts the
restarts since TRAIN was entered from HOLD. ``U`` also becomes 0 whenever TSET
is entered. At the end of each strobe cycle in TDFE or TADP without a mode
change and without a restart ``U`` increments, and it stops at ``2^24 - 1``.

In a strobe cycle ``s`` in TDFE or TADP without a mode change, with
``SCHED_EN`` set and the stop flag clear, a retry is due when either of the
following holds, with ``SCHED_EN``, ``TRAIN_LIMIT`` and ``RESTART_LIMIT`` as
they stand in cycle ``s``:

* the export guard fails (section 13.4),
* ``TRAIN_LIMIT`` is not 0, ``U + 1 >= TRAIN_LIMIT * 256``, no export runs
  (``ex_valid_o`` low in cycle ``s``), no export starts at ``s``, and the
  phase is TDFE or no export has started since TADP was entered.

A due retry is a restart when ``Rc < RESTART_LIMIT``. The phase becomes TSET
with ``T = 0`` and ``U = 0``, and ``Rc`` increments. ``A`` keeps its value
until TADP is entered again. Otherwise the schedule stops: the stop flag is
set, the phase and ``T`` go on as if no retry were due (TDFE still goes to
TADP and ``A`` still anneals), and the full-retrain request of section 15.5 is
raised. No trigger, guard or limit is judged while the stop flag is set, so
no export follows in this TRAIN. A ``RESTART_LIMIT`` of 0 stops at the first
due retry. ``RESTART_LIMIT`` has four bits, so one TRAIN makes at most 15
restarts. A search over more cable classes than that leaves TRAIN through the
full-retrain request of the stop, and the host continues it after TRAIN is
entered again.

``GUARD_STATUS.RESTARTS`` reads ``Rc``. It changes at the end of the strobe
or flush cycle that changes ``Rc``, so after a restart at ``s`` it reads the
new count from cycle ``s + 1``, and it reads 0 from the cycle after one whose
next phase is HOLD or OFF.

The events are reported in cycle ``s + 1``, also when it is a flush cycle:
``guard_fail`` for every failed guard (counted in ``GUARD_FAIL_CNT``),
``restart`` for every restart (counted in ``RESTART_CNT``, interrupt bit
``RESTART``), and for a stop the ``full_retrain`` event of section 15.5. One
strobe gives at most one retry, whichever condition causes it.

With ``TRAIN_LIMIT`` not 0 training ends within a bound. Let ``e`` be a
strobe that enters TSET from HOLD with ``SCHED_EN`` set and no export
running. While the mode stays TRAIN without a flush, and ``SCHED_EN``,
``T_SETTLE``, ``TRAIN_LIMIT`` and ``RESTART_LIMIT`` keep their values, an
export trigger passes the guard or the schedule stops no later than the
strobe ``(RESTART_LIMIT + 1) * (T_SETTLE + 256 * TRAIN_LIMIT)`` strobes after
``e``, with a ``T_SETTLE`` of 0 counted as 1. After a stop
``full_retrain_o`` rises at the end of the following cycle. ``FFE_HOLD`` does
not add to the bound, because ``U`` counts the strobes of TDFE as well. When
no set reaches ``EXPORT_MSE`` the stop falls exactly on that strobe. With the
reset values the bound is 4 x 65,792 = 263,168 strobes.

14 Checkpoint store
===================

``dk_ckpt`` keeps copies of the adaptive state in two banks and writes a copy
back over the coefficient bus on request. It also arbitrates the coefficient
bus. The decisions (when to write, promote, discard or roll back) are made by
the recovery part of ``dk_super`` and reach ``dk_ckpt`` as commands.

14.1 Bus arbitration
--------------------

Four requesters share the coefficient bus with fixed priority: the APB
window of ``dk_regs`` first, then the rollback, then the snapshot, then the
reads of the cable diagnostics unit ``dk_diag``. One request is granted per
clock, and the granted request is on the bus in the next cycle. An APB
request that ``dk_regs`` raises in cycle ``g`` is granted in ``g``. A
rollback, snapshot or diagnostic request that is not granted is held and
repeated in the next cycle. A cycle is free for the rollback when the APB
window raises no request in it, free for the snapshot when neither the APB
window nor the rollback does, and free for the diagnostic when none of the
three does. The answer to a granted read is on the ORed answer of the holders
three cycles after the grant. ``dk_regs`` and the snapshot take it there, and
each takes only the answers to its own reads.

Because the diagnostic has the lowest priority, the cycles of the APB window
(section 9.3), the snapshot (section 14.5) and the rollback (section 14.6)
are the same with or without diagnostic reads.

The diagnostic reads pass through a two-entry request buffer in ``dk_ckpt``.
The table below lists the ports between ``dk_diag`` and ``dk_ckpt``. Every
one of them is driven from a register of the unit that sends it.

.. table:: Diagnostic read ports of ``dk_ckpt``

   ================  ===  =================  =====  ==============================================
   Port              Dir  Type               Reset  Function
   ================  ===  =================  =====  ==============================================
   ``diag_req_i``    in   ``cbus_rd_req_t``         Read request, valid bit and 13-bit address 
   ``diag_ready_o``  out  1                  0      The buffer can take a request in this cycle
   ``diag_rsp_o``    out  ``cbus_rd_rsp_t``  0      Answer, valid bit and 32-bit read data    
   ``diag_flush_i``  in   1                         Drop the buffered reads and their answers
   ================  ===  =================  =====  ==============================================

A request is taken at the end of a cycle ``c`` in which ``diag_req_i.valid``
and ``diag_ready_o`` are high and ``diag_flush_i`` is low. ``diag_ready_o``
is high in ``c`` when the buffer holds fewer than two requests at the start
of ``c``. It is low in reset and in the first cycle out of reset. A request
offered while ``diag_ready_o`` is low is not taken, and ``dk_diag`` may keep
it or change it.

The buffer issues its requests in the order taken. The oldest one is granted
in the first cycle ``g >= c + 1`` that is free for the diagnostic. It is a
read on the bus in ``g + 1``, the word is read as it stands in ``g + 2``
(section 8.1), and ``diag_rsp_o`` carries it with ``diag_rsp_o.valid`` high
in ``g + 4``. Every granted read that no flush drops gives exactly one
answer, in the order of the requests. The data is extended as in section 8.1 and is 0 for an unmapped
address. ``diag_rsp_o.rdata`` has no meaning while ``diag_rsp_o.valid`` is
low.

With the bus free for the diagnostic, a request in the request register of
``dk_diag`` in cycle ``c`` is answered in ``c + 5``. A request offered in
every cycle is then taken in every cycle and answered in every cycle, one
read per clock. When a higher requester holds the bus the buffer fills, and
``diag_ready_o`` drops in the cycle after the second request is taken.

The diagnostic port has no write bit and no write data, so every bus cycle
granted to it is a read. Its reads change no coefficient, bank or event, and
an answer to a diagnostic read never reaches ``COEF_RDATA`` or a bank.

``dk_diag`` raises ``diag_flush_i`` in the cycle after an abort cycle
(section 16.6). In a cycle ``f`` with ``diag_flush_i`` high, the buffer is
emptied at the end of ``f``, a request offered in ``f`` is not taken, and no
diagnostic read is granted in ``f``. Reads granted before ``f`` still take
their bus cycles but give no answer after ``f``. ``diag_rsp_o.valid`` is
therefore low in cycles ``f + 1`` to ``f + 4``, and every later answer
belongs to a request taken after ``f``. An answer in ``f`` or before
belongs to a request taken before ``f``. ``diag_ready_o`` is high in
``f + 1``. A reset empties the buffer and drops the answers in flight in the
same way.

14.2 Checkpointed words
-----------------------

A snapshot holds the words below in the order given, and word ``i`` of the
list is stored at RAM address ``i``. For each pair ``p`` from 0 to 3:

1. echo taps 0 to ``E - 1`` (``p*0x400 + k``),
2. NEXT canceller 0, 1 and 2, taps 0 to ``N - 1`` each
   (``p*0x400 + 0x100 + 0x40*j + k``),
3. FFE taps 0 to 23 (``p*0x400 + 0x1C0 + k``),
4. ``GA``, ``DA``, ``BA`` and ``OF[p]`` (``p*0x400 + 0x240``, ``0x241``,
   ``0x242``, ``0x250``),

followed by the timing integrator ``IN`` (``0x1001``). With ``E`` and ``N``
the echo and NEXT tap counts of the build, a snapshot holds
``W = 4*(E + 3*N + 28) + 1`` words, 1,905 in the full build and 1,009 in the
ap build. The common phase ``PH`` follows the partner's clock and is not
saved. The precoder and DFE taps are not saved.

14.3 SECDED code
----------------

Every RAM word is a (39,32) extended Hamming codeword ``c`` of the 32-bit bus
word ``d``. Data bit ``d[i]`` is given the position ``q(i)``, the ``i``-th
integer from 3 upward that is not a power of two (``q(0) = 3``, ``q(1) = 5``,
``q(2) = 6``, ``q(3) = 7``, ``q(4) = 9``, up to ``q(31) = 38``). Then:

* ``c[31:0] = d``,
* ``c[32 + j]`` for ``j`` from 0 to 5 is the XOR of every ``d[i]`` whose
  ``q(i)`` has bit ``j`` set,
* ``c[38]`` is the XOR of ``c[37:0]``.

A word ``r`` read from the RAM is decoded with the syndrome ``s``, bit ``j``
of which is ``r[32 + j]`` XOR every ``r[i]`` (``i < 32``) whose ``q(i)`` has
bit ``j`` set, and the parity ``e``, the XOR of ``r[38:0]``. The table below
gives the outcome.

.. table:: SECDED decode

   ===========  ========================  ==============================================
   ``e``        ``s``                     Outcome
   ===========  ========================  ==============================================
   0            0                         Clean, ``d = r[31:0]``
   1            0                         Corrected, the error is in ``c[38]``
   1            ``2^j``                   Corrected, the error is in ``c[32 + j]``
   1            ``q(i)``                  Corrected, ``d[i]`` is inverted
   1            any other value           Uncorrectable
   0            not 0                     Uncorrectable
   ===========  ========================  ==============================================

14.4 Banks
----------

Each bank is a 2048-word single-port RAM of 39 bits with one cycle of read
latency (the ``fakeram7_2048x39`` macro in layout). A bank is EMPTY, PENDING
or VALID, and at most one bank is VALID. After reset both banks are EMPTY.
Every state change below takes effect at the end of the cycle named.

* A snapshot writes the bank that is not VALID. When neither bank is VALID it
  writes the PENDING bank if there is one, and bank 0 otherwise. The bank
  becomes EMPTY when the snapshot starts and PENDING when it completes.
* ``promote``: a PENDING bank becomes VALID and the other bank EMPTY.
* ``discard``: a PENDING bank becomes EMPTY.
* ``invalidate``: both banks become EMPTY and a running snapshot is
  abandoned.

A command that finds no bank in the state it acts on does nothing.
``CKPT_STATUS`` shows the states.

14.5 Snapshot
-------------

A ``snap_start`` command in cycle ``t`` is taken when no snapshot or rollback
runs, and ignored otherwise. The snapshot issues the bus reads of the words of
section 14.2 in order: the read of word ``k`` is granted in the ``(k+1)``-th
cycle ``u_k >= t + 1`` that is free for the snapshot and is on the bus in
``u_k + 1``. Its codeword is written into the bank at address ``k`` at the end
of cycle ``u_k + 4``. In cycle ``u_(W-1) + 4`` the snapshot completes:
``snap_done`` is raised and the bank becomes PENDING at its end.

A snapshot is abandoned in a cycle ``a`` in which any of the following holds:
an ``abandon`` or ``invalidate`` command, a ``rb_start`` command, an APB write
request raised by ``dk_regs`` to any word other than an FFE or DFE preset
(``p*0x400 + 0x1E0 + k`` with ``k < 24``, ``p*0x400 + 0x340 + k`` with ``k``
from 1 to 48), a flush, or a current mode that differs from the current mode
of the cycle before (the cycle after a strobe cycle that samples a new mode).
A preset write is exempt because the presets are not saved (section 14.2),
and a write to an unmapped word still abandons the snapshot. From cycle
``a`` on, no read is granted and no RAM word is written, the bank becomes
EMPTY at the end of ``a`` and ``snap_abandon`` is raised in ``a``. An abandon
in the completion cycle wins, so the last word is not written. The supervisor
raises ``abandon`` for a flagged vector and for an MSE outside its margin.

14.6 Rollback
-------------

An ``rb_start`` command in cycle ``t`` is taken when no rollback runs (a
running snapshot is abandoned in ``t``). With no VALID bank, ``rb_empty`` is
raised in ``t + 1`` and nothing else happens. Otherwise the VALID bank is
read in address order and each word is decoded and written back over the bus:
the write of word ``k`` is granted in the ``(k+1)``-th cycle ``u_k >= t + 3``
that is free for the rollback, with the decoded data, is on the bus in
``u_k + 1`` and lands at the end of ``u_k + 2`` (section 8.1). A corrected
word is written with its corrected data and raises ``rb_corrected`` in
``u_k``. An uncorrectable word is not written: ``rb_uncorrectable`` is raised
in ``u_k`` and the rollback ends there, leaving the words already written in
place. After the grant of the last word, ``rb_done`` is raised in
``u_(W-1) + 1``. A rollback changes no bank
state.

An ``rb_stop`` command or a flush in cycle ``a`` ends a running rollback:
from cycle ``a`` on no write is granted, and ``rb_done`` is not raised. A
write granted before ``a`` still lands. The
supervisor freezes every adaptive unit while a rollback runs.

14.7 Coinciding requests
------------------------

A snapshot runs from the cycle ``t`` of its taken ``snap_start`` through its
completion or abandon cycle. A rollback runs from the cycle ``t`` of its
``rb_start`` with a VALID bank through the cycle that reports ``rb_done`` or
``rb_uncorrectable``, or the cycle of the ``rb_stop`` or flush that ends it. A
A ``snap_start`` in the last cycle of any run and a ``rb_start`` in the last
cycle of a rollback are ignored, while a ``rb_start`` in the completion cycle
of a snapshot abandons it and is taken. The rules below settle the remaining
cases.

* Commands of one cycle act in the order ``invalidate``, ``discard``,
  ``promote``, ``rb_start``, ``snap_start``, and then the completion or
  abandon of a running snapshot, each on the bank states the ones before
  left. A ``promote`` in the completion cycle of a snapshot finds no PENDING
  bank.
* A ``snap_start`` in a cycle with an abandon cause of section 14.5 raises
  ``snap_abandon`` in that cycle, empties its bank and issues no read.
* A ``snap_start`` with a ``rb_start`` that finds a VALID bank is ignored.
* A ``rb_start`` in a flush cycle or together with ``rb_stop`` starts nothing
  and raises nothing when a bank is VALID, and raises ``rb_empty`` in
  ``t + 1`` when none is.
* A rollback reads the bank that was VALID in its start cycle to its end,
  whatever later commands do to the bank states.
* An ``rb_stop`` or flush in a cycle ``u_k`` wins over word ``k``: it is not
  written and raises nothing. In the ``rb_done`` cycle it suppresses
  ``rb_done``.
* ``dk_regs`` takes the ORed answer of the holders only three cycles after
  the grant of its own read, so the answers to the snapshot reads and
  rollback writes never reach ``COEF_RDATA``.

14.8 Error injection and events
-------------------------------

The register ``CKPT_INJECT`` (reset 0) inverts stored bits for test, as it
stands in the cycle ``u_k + 4`` of the write. While ``EN`` is set, every snapshot write of word ``INDEX`` stores
its codeword with bit ``BIT_A`` inverted, and with ``DOUBLE`` set also bit
``BIT_B``. A bit number above 38 inverts nothing, and ``BIT_B`` equal to
``BIT_A`` inverts that bit once. The table below gives its fields.

.. table:: CKPT_INJECT fields

   =======  ========  ==========================================
   Bits     Field     Meaning
   =======  ========  ==========================================
   [0]      EN        Inject on every write of word ``INDEX``
   [1]      DOUBLE    Invert ``BIT_B`` as well
   [7:2]    BIT_A     First codeword bit
   [13:8]   BIT_B     Second codeword bit
   [26:16]  INDEX     Word of section 14.2
   =======  ========  ==========================================

``dk_ckpt`` reports the events ``snap_done``, ``snap_abandon``,
``rb_empty``, ``rb_corrected``, ``rb_uncorrectable`` and ``rb_done`` to the
supervisor and to the statistics from a register, in the cycle after the one
in which sections 14.5 to 14.7 raise them.
It shows the bank states, a running snapshot and a running rollback in
``CKPT_STATUS`` (``[1:0]`` bank 0, ``[3:2]`` bank 1, each 0 EMPTY, 1
PENDING, 2 VALID, ``[4]`` snapshot running, ``[5]`` rollback running). Bits 4
and 5 are set from ``t + 1`` through the last cycle of the run.

15 Recovery supervisor
======================

The recovery part of ``dk_super`` watches the link in DATA, takes snapshots
while it is healthy, and restores one when it diverges. It runs while
``ADAPT_CTRL.REC_EN`` is set. Its configuration registers are listed in the
table below. They are live (section 9.4), and every count is in strobes.

.. table:: Recovery configuration

   =================  ===========  =====  ==============================================
   Field              Register     Reset  Meaning
   =================  ===========  =====  ==============================================
   ``MSE_CEIL``       REC_CEIL     4588   Absolute MSE ceiling, units ``2^-14``
   ``DIV_SHIFT``      REC_CEIL     0      Margin ``R >> DIV_SHIFT`` above the reference
   ``DIV_COUNT``      REC_DIV      256    Strobes out of margin before divergence
   ``REF_SETTLE``     REC_DIV      8192   Strobes from WATCH entry to the reference     
   ``SAT_WINDOW``     REC_SAT      1024   Saturation window length
   ``SAT_LIMIT``      REC_SAT      64     Saturation cycles allowed per window
   ``SNAP_INTERVAL``  REC_SNAP     1024   Strobes between snapshots
   ``PROBATION``      REC_SNAP     4096   Minimum probation of a snapshot
   ``VERIFY``         REC_VERIFY   2048   Minimum verify window
   ``VERIFY_SETTLE``  REC_VERIFY   16384  Verify strobes before divergence is judged
   ``ACK_TIMEOUT``    REC_RETRAIN  4096   Strobes in FR_REQ without acknowledge
   ``READAPT``        REC_RETRAIN  16384  Re-adaptation window
   ``FLAG_LIMIT``     REC_LIMIT    8192   Consecutive flagged strobes before failure
   ``EPISODE_LIMIT``  REC_LIMIT    128    Episode length, units of 256 strobes
   =================  ===========  =====  ==============================================

Every field is 16 bits wide except ``MSE_CEIL`` (13), ``DIV_SHIFT`` (3) and
``EPISODE_LIMIT`` (8). A write of ``MSE_CEIL`` above 4588 (0.28 level
squared) stores 4588, which keeps the ceiling below the 1/3 level squared that
the modulo slicer reports for random input. Every field but ``MSE_CEIL`` and
``DIV_SHIFT`` acts as 1 when it is 0, the limits ``SAT_LIMIT`` and
``FLAG_LIMIT`` included. ``VERIFY_SETTLE`` resets to eight time constants of the
MSE estimate of section 5.7 in the ap build (2,048 vectors each), because
after the restore of a diverged set the estimate starts near 1/3 level
squared. ``EPISODE_LIMIT`` resets to a value that leaves room for a rollback,
the verify window, a snapshot and its probation.

15.1 Judgement at strobes
-------------------------

The state, its timers and every rule below change and are judged only at the
end of strobe cycles and of flush cycles. Inputs that arrive in other cycles
are collected and judged at the end of the first strobe cycle at or after
their cycle:

* the ``MSE`` register of every pair (section 5.7) as it stands in the strobe
  cycle,
* the receive flag of pair ``p`` in a strobe cycle, which is set when the
  slicer output of that cycle (``c_adc + 20``) holds a valid vector of pair
  ``p`` with a clip or impulse flag,
* ``timing_loss`` events of any pair,
* saturation cycles: a cycle counts once when it reports a ``sat_cond``,
  ``sat_echo``, ``sat_next``, ``sat_ffe`` or ``sat_dfe`` event of a pair whose
  slicer output in that cycle is not a flagged vector, or a ``tim_sat`` event,
* the events of ``dk_ckpt`` (section 14.8) and ``fr_ack_i``.

The commands to ``dk_ckpt`` come from a register. A decision at the end of
cycle ``s`` issues its commands in cycle ``s + 1``, and several commands of
one decision go out in the same cycle. The adaptation controls follow the
registered state, so a state takes effect in the cycle after the strobe that
enters it, as the phases of section 13 do.

15.2 Health
-----------

The reference ``R[p]`` of pair ``p`` becomes ``MSE[p]`` at the strobe that
ends ``REF_SETTLE`` strobes counted from the entry into WATCH from IDLE, in
whatever state, and from
then on becomes ``MSE[p]`` at every strobe at which ``MSE[p]`` is lower, so it
can only fall. It is invalid before that and in IDLE. ``REC_STATUS.REF_VALID``
and the ``MSE_REF`` pair registers show it.

Pair ``p`` is out of margin at a strobe when ``MSE[p] > MSE_CEIL``, or when
``R[p]`` is valid and ``MSE[p] > R[p] + (R[p] >> DIV_SHIFT)``. The ceiling
applies before the reference exists and to promotion.

Each pair has an out-of-margin count that increments at every strobe at which
the pair is out of margin and clears at every other strobe. A divergence is
declared at a strobe at which some count reaches ``DIV_COUNT`` (is at or
above it), or at which
the saturation cycles collected in the current saturation window exceed
``SAT_LIMIT``. Saturation windows are consecutive runs of ``SAT_WINDOW``
strobes. Collection starts in the cycle after the strobe that enters WATCH
from IDLE, the cycles of a window include those of its last strobe cycle,
and the next window starts from zero.

A failure is declared at a strobe at which a ``timing_loss`` event has been
collected, or at which the flagged count of some pair exceeds ``FLAG_LIMIT``.
The flagged count of a pair increments at every strobe with its receive flag
set and clears at every other strobe. A failure skips the rollback.

The counts run in every state but IDLE and clear in IDLE. Divergence and
failure are acted on in WATCH and VERIFY only (section 15.4). The first
divergence of an episode is one acted on in WATCH with ``X`` clear.

15.3 Snapshots
--------------

In WATCH a snapshot is started (``snap_start``) at a strobe at which all of
the following hold: the reference was valid before the strobe (so the strobe
that takes it starts no snapshot), no snapshot runs, no bank is
PENDING, every pair is within margin and no receive flag is set, and at
least ``SNAP_INTERVAL`` strobes have passed since the entry into WATCH or
since the strobe that collected the last ``snap_done`` or ``snap_abandon`` or
issued the last ``promote`` or ``discard``.

The supervisor judges these conditions on what it knows in the strobe cycle.
A snapshot runs in a strobe cycle that carries its ``snap_start`` command or
in which ``CKPT_STATUS`` shows a running snapshot (bit 4 covers the cycles
from the one after the command through the completion or abandon cycle). A
bank is PENDING when ``CKPT_STATUS`` shows it, or when the strobe collects a
``snap_done``. A bank is VALID when ``CKPT_STATUS`` shows it.

While a snapshot runs, a strobe in WATCH with a receive flag set or a pair out
of margin issues ``abandon``. A ``snap_done`` starts the probation of the
PENDING bank at the strobe that collects it, which is not itself a probation
strobe, also when the same strobe issues ``abandon``. The probation lasts
``P`` strobes, ``P`` being the larger of ``PROBATION`` and
``DIV_COUNT + 4096``. A probation strobe with a receive flag set or a pair out
of margin issues ``discard`` and ends the probation. The strobe that ends
``P`` probation strobes without either issues ``promote``, and the episode
flag ``X`` clears.

Leaving WATCH for ROLLBACK or FR_REQ issues ``abandon`` and ``discard``
whatever the bank states are, and a probation ends. Commands that find
nothing to act on do nothing (section 14.4). No snapshot runs outside WATCH.

A window of ``N`` strobes (``REF_SETTLE``, ``SNAP_INTERVAL``, ``P``,
``VERIFY``, ``ACK_TIMEOUT``, ``READAPT``, ``SAT_WINDOW``) that starts at
strobe ``s`` ends at strobe ``s + N``, counting strobes only.

15.4 Recovery states
--------------------

The table below gives the recovery states, their adaptation and their exits.
``REC_STATUS`` shows the state code.

.. table:: Recovery states

   ====  ========  ===================================  ======================================================================================
   Code  State     Adaptation                           Left
   ====  ========  ===================================  ======================================================================================
   0     IDLE      schedule (section 13)                A strobe in DTRK with ``REC_EN`` set: WATCH
   1     WATCH     schedule                             Divergence: ROLLBACK, or FR_REQ with ``X`` set, a recent rollback or no VALID bank. Failure: FR_REQ
   2     ROLLBACK  every loop held, every update off    ``rb_done``: VERIFY. ``rb_uncorrectable`` or ``rb_empty``: FR_REQ
   3     VERIFY    schedule                             End of the window: WATCH. Divergence or failure: FR_REQ
   4     FR_REQ    schedule, ``fr_req_o`` high          Acknowledge: READAPT. ``ACK_TIMEOUT`` strobes: FULL
   5     READAPT   schedule, ``FFE_START``, ``CANC_T``  After ``READAPT`` strobes: WATCH when every pair is within margin, FULL otherwise
   6     FULL      schedule, ``full_retrain_o`` high    Mode other than DATA (below)
   ====  ========  ===================================  ======================================================================================

A strobe that samples a mode other than DATA, a flush, a strobe with
``REC_EN`` clear, and a strobe in a schedule phase other than DTRK (the
registered phase in that cycle) return the state to IDLE from any state. The
exit from a state other than IDLE issues ``rb_stop``, ``abandon`` and
``invalidate``, and every exit drops ``fr_req_o``, clears ``X`` and
invalidates the reference. IDLE is left for WATCH at a strobe whose
registered phase is DTRK, so WATCH starts one strobe after DTRK.

The entry into ROLLBACK issues ``rb_start`` (with ``abandon`` and ``discard``,
above) and sets ``X``. Every loop of section 13.2 is held and every
adaptive update is off from the next cycle until the state is left. VERIFY is
entered at the strobe that collects ``rb_done`` and lasts the larger of
``VERIFY`` and ``VERIFY_SETTLE + DIV_COUNT`` strobes. The out-of-margin counts
restart at its entry, and both divergence rules are judged only at its
strobes after the first ``VERIFY_SETTLE``, so the MSE estimate can fall after
the restore. A count that passed ``DIV_COUNT`` during the settle diverges at
the first judged strobe, because a count reaches ``DIV_COUNT`` when it is at
or above it. A failure ends the window at once, also during the settle. A
divergence at the last strobe of the window wins over the return to WATCH.
In ROLLBACK the episode limit wins over ``rb_done``, ``rb_uncorrectable`` and
``rb_empty`` collected at the same strobe. In READAPT the FFE step is ``FFE_START`` and the canceller
step ``CANC_T`` (plus ``log2 S``), and the other controls are those of DTRK.

``fr_req_o`` rises at the end of the strobe that enters FR_REQ and falls at the
end of the first cycle in which ``fr_ack_i`` is high while ``fr_req_o`` is
high. The strobe that collects that acknowledge enters READAPT. Every other
cycle with ``fr_ack_i`` high is an ignored acknowledge, reported and counted.
``ACK_TIMEOUT`` strobes of FR_REQ without an acknowledge enter FULL, and the
request falls at the same time. An acknowledge collected at the strobe at
which the timeout ends wins and enters READAPT.

``full_retrain_o`` rises at the end of the cycle after the strobe that enters
FULL, at the end of the cycle after the flush cycle of a rate change while
the current mode is not OFF, whatever ``REC_EN`` is, and at the end of the
cycle after a strobe at which the training schedule stops (section 13.5), and
at the end of a DATA-entry strobe with a set not ready (section 4.4). It falls
at the end of a strobe cycle that samples OFF or QUIET, except when it rises at
the end of the same cycle. A rate change thus flushes (section 2.2), takes the
step sizes of the new rate (section 13.2), invalidates both banks through the
exit to IDLE, and raises the full-retrain request.

The episode flag ``X`` is set by the entry into ROLLBACK and cleared by a
promotion and by IDLE, so a divergence after a fast retrain and before the
next promotion raises ``fr_req_o`` again instead of restoring the older set.
The episode timer is 0 when ``X`` is set and at the entry into FR_REQ, and
increments at every strobe in WATCH, ROLLBACK or VERIFY with ``X`` set. The
strobe at which it reaches ``EPISODE_LIMIT * 256`` enters FR_REQ, and in
ROLLBACK it issues ``rb_stop`` whatever that strobe collected.

A rollback is recent for ``EPISODE_LIMIT * 256`` strobes from the strobe that
enters ROLLBACK, counted in every state but IDLE, and IDLE ends it. A
divergence in WATCH while a rollback is recent goes to FR_REQ even when a
promotion has cleared ``X``. A fault that the restored set does not remove,
such as a step size programmed too large, can stay quiet through the verify
window and the next probation, and this rule keeps it from rolling back again
and again.

At a strobe where several rules hold, the exit to IDLE comes first, then a
failure, then the episode limit, then a divergence, then the snapshot rules.

15.5 Events and bound
---------------------

The supervisor reports ``promoted`` (a ``promote`` issued), ``rollback`` (the
entry into ROLLBACK), ``fast_retrain`` (the entry into FR_REQ),
``full_retrain`` and ``ack_ignored`` in the cycle
after their cause, also when that cycle is a flush cycle, and ``dk_regs``
counts them at its end. The events of ``dk_ckpt`` are counted in a flush
cycle too. ``full_retrain``
is reported for the entry into FULL, for the flush cycle of a rate change
outside OFF and for a stop of the training schedule (section 13.5), also
while ``full_retrain_o`` is already high. The stop reaches the same request
whatever ``REC_EN`` and the recovery state are.

From the strobe that declares the first divergence of an episode, the block
is within ``B`` clocks in WATCH with ``X`` clear, or has raised ``fr_req_o`` or
``full_retrain_o``, or has returned to IDLE (which includes leaving DATA),
with::

   B = 4 * (EPISODE_LIMIT * 256 + 1) + 8

Every episode reaches FR_REQ through the episode timer at the latest, and the
strobe period is at most four clocks. A concurrent assertion in ``dk_super``
checks the bound in simulation.

16 Cable diagnostics
====================

A trained echo canceller holds the impulse response of everything its own
transmit signal meets: the hybrid and the AFE first, then every impedance
discontinuity along the cable. ``dk_diag`` reads the echo taps of the selected
pairs over the coefficient bus and reports, per pair, the nearest significant
reflection with its class and distance. A reflection with round-trip delay
``tau`` appears ``tau / T`` taps after the hybrid's own peak, where ``T`` is
the symbol period. An open end reflects with the sign of the incident wave, a
short with the opposite sign, and a section of other impedance with a smaller
coefficient of the sign of its impedance step. A terminated link partner
reflects almost nothing.

The host runs a scan in QUIET with a silent partner, where the cancellers
learn the echo alone, or in DATA on the live taps. The scan changes no mode,
writes no coefficient and only reads. It is not atomic: adaptation continues
while the taps are read.

16.1 Reach
----------

The table below gives the cable length per tap (velocity 0.68 c) and the reach
of a scan with the reset settings of section 16.3, for a hybrid peak at tap 8.
The first scanned tap is the origin plus ``SKIP``, and the last scanned tap is
the last echo tap of the build.

.. table:: Reach per rate and build

   =====  ======  ===========  ==================  ==========  ===========
   Build  Rate    Metres/tap   First scanned tap   Last tap    Reach
   =====  ======  ===========  ==================  ==========  ===========
   full   10G     0.127        23 (1.9 m)          255         31.5 m
   full   5G      0.255        16 (2.0 m)          255         62.9 m
   full   2.5G    0.510        13 (2.5 m)          255         125.9 m
   ap     5G      0.255        16 (2.0 m)          127         30.3 m
   ap     2.5G    0.510        13 (2.5 m)          127         60.6 m
   =====  ======  ===========  ==================  ==========  ===========

16.2 Scan of one pair
---------------------

Every tap value in this section is the 18 filter bits ``Fe[k]`` of the stored
echo tap (section 5.3), that is bits ``[25:8]`` of the read word, two's
complement. The magnitude ``|Fe[k]|`` is exact (``|-2^17| = 2^17``). ``E`` is
the echo tap count of the build. The settings are those of the rate set
selected by the current rate in the start cycle (section 16.4).

Gain. The first read of a pair returns its ``GA`` (section 5.2). The gain
``G = GA[23:8]`` (16 bits unsigned, 12 fraction bits) scales every threshold
of the set::

   Tm[s] = (MISMATCH[s] * G + 2^11) >> 12
   Tf[s] = (FAULT[s]    * G + 2^11) >> 12

``MISMATCH[s]`` and ``FAULT[s]`` are 16-bit unsigned, so the products are
exact 32-bit values and ``Tm`` and ``Tf`` are 20-bit unsigned. Thresholds are
therefore given in units of ``Fe`` at unit gain, before the AGC.

Origin. The hybrid peak ``h`` is the tap in ``HYB_FIRST`` to
``max(HYB_FIRST, HYB_LAST)`` with the largest ``|Fe[k]|``. Of several equal
magnitudes the lowest tap is taken. The origin is the signed value
``o = h + CAL``, and the first scanned tap is
``f = max(0, o + SKIP)``. When ``f > E - 1`` no tap is scanned.

Segments. Tap ``k`` (``k >= f``) lies in segment
``s(k) = min(7, (k - o) >> SEG_SHIFT)``. ``k - o`` is never negative.

Run. Tap ``k`` is above the mismatch threshold when ``|Fe[k]| > Tm[s(k)]``.
The run is the first set of consecutive scanned taps that are all above the
mismatch threshold, from the lowest scanned tap above it to the last tap
before the next tap that is not above it, or to tap ``E - 1``. Its peak ``m``
is the tap of the run with the largest ``|Fe[k]|``, the lowest one of several
equal magnitudes. Taps after the run do not change the result.

Class. The class follows from the run as given in the table below.
``neg`` is ``(Fe[m] < 0) xor POLARITY`` and ``big`` is
``|Fe[m]| > Tf[s(m)]``.

.. table:: Result classes

   ====  ==============  =============================================
   Code  Class           Condition
   ====  ==============  =============================================
   0     none            After reset, or the pair was never scanned
   1     no reflection   No scanned tap above the mismatch threshold
   2     open            Run found, ``big``, not ``neg``
   3     short           Run found, ``big``, ``neg``
   4     high impedance  Run found, not ``big``, not ``neg``
   5     low impedance   Run found, not ``big``, ``neg``
   6     aborted         The scan of the pair did not finish (16.6)
   ====  ==============  =============================================

Flags. ``CUT`` (cut off at the reach limit) is set when the run contains tap
``E - 1``. ``TAIL`` (possibly the hybrid's tail) is set when the run starts
at ``f``. Both can be set together.

Distance. With ``d = m - o`` (9 bits unsigned, at most 383)::

   DIST = min(65535, (d * DIAG_SCALE + 2^7) >> 8)

in centimetres, with ``DIAG_SCALE`` in units of 1/256 cm per tap. The product
is exact (25 bits).

Result. The pair's result registers (section 16.5) take the values in the
table below when its scan finishes.

.. table:: Result fields after a finished scan

   ============  ==========================  ==========================
   Field         Run found                   No reflection
   ============  ==========================  ==========================
   ``CLASS``     2 to 5                      1
   ``CUT``       as above                    0
   ``TAIL``      as above                    0
   ``TAP``       ``m``                       0
   ``HYB_TAP``   ``h``                       ``h``
   ``DIST``      as above                    0
   ``PEAK``      ``Fe[m]``                   0
   ``HYB``       ``Fe[h]``                   ``Fe[h]``
   ``GA``        ``GA`` as read              ``GA`` as read
   ============  ==========================  ==========================

16.3 Registers
--------------

The host writes ``DIAG_CTRL`` with ``START`` set and the pairs to scan. The
table below gives the control and status registers.

.. table:: Diagnostic control and status

   ======  ==============  ======  ===========================================
   Offset  Name            Access  Fields
   ======  ==============  ======  ===========================================
   0x0F0   DIAG_CTRL       RW      [0] START (write 1 to start, reads 0), [7:4] PAIRS mask, [8] POLARITY
   0x0F4   DIAG_STATUS     RO      [0] BUSY, [5:4] PAIR scanned while busy, [8] ABORTED
   0x0F8   DIAG_ERR_CNT    RW0     [15:0] starts while busy
   ======  ==============  ======  ===========================================

``PAIR`` shows the lowest selected pair whose scan has not finished while
``BUSY`` is set, and 0 otherwise. ``ABORTED`` is set when a scan ends with
at least one pair written aborted (section 16.6) and cleared when a scan is
started.

The results of pair ``p`` are read-only registers at ``0x200 + 0x20*p``,
listed in the table below. Offsets 0x14 to 0x1C of each block are unmapped.

.. table:: Diagnostic result registers

   ======  ===========  ======  =====================================================
   Offset  Name         Access  Fields
   ======  ===========  ======  =====================================================
   0x00    DIAG_RESULT  RO      [2:0] CLASS, [4] CUT, [5] TAIL, [15:8] TAP, [23:16] HYB_TAP
   0x04    DIAG_DIST    RO      [15:0] DIST in cm
   0x08    DIAG_PEAK    RO      [17:0] PEAK, sign-extended to 32 bits
   0x0C    DIAG_HYB     RO      [17:0] HYB, sign-extended to 32 bits
   0x10    DIAG_GA      RO      [23:0] GA
   ======  ===========  ======  =====================================================

The settings of rate ``r`` (0 10G, 1 5G, 2 2.5G) are read-write registers at
``0x300 + 0x40*r``, listed in the table below. Offsets 0x04, 0x0C and 0x30 to
0x3C of each block are unmapped. The 10G set is present in the ap build and
is never selected there.

.. table:: Diagnostic rate settings

   ======  ==============  ======  ================================================
   Offset  Name            Access  Fields
   ======  ==============  ======  ================================================
   0x00    DIAG_WINDOW     RW      [5:0] HYB_FIRST, [13:8] HYB_LAST, [23:16] SKIP, [31:24] CAL (signed)
   0x08    DIAG_SCALE      RW      [15:0] DIAG_SCALE (1/256 cm per tap), [18:16] SEG_SHIFT
   0x10    DIAG_TH0        RW      [15:0] MISMATCH[0], [31:16] FAULT[0]
   ...     ...             ...     ...
   0x2C    DIAG_TH7        RW      [15:0] MISMATCH[7], [31:16] FAULT[7]
   ======  ==============  ======  ================================================

The reset values of ``DIAG_WINDOW`` and ``DIAG_SCALE`` are given in the table
below. The hybrid window covers a phase movement of the echo of about six taps
at 10G and fewer at the slower rates, where a close fault would otherwise
fall into it. The skip passes the ringing of the hybrid, which lasts a fixed
time, and the connector reflections within about 1.8 m of the port.

.. table:: Reset values of the window and scale

   =====  ====  ===========  ==========  =====================================
   Build  Rate  DIAG_WINDOW  DIAG_SCALE  Meaning
   =====  ====  ===========  ==========  =====================================
   both   10G   0x000F0E02   0x00050CBE  window 2 to 14, skip 15, 12.74 cm, shift 5
   full   5G    0x00080D03   0x0005197B  window 3 to 13, skip 8, 25.48 cm, shift 5
   full   2.5G  0x00050B05   0x000532F7  window 5 to 11, skip 5, 50.96 cm, shift 5
   ap     5G    0x00080D03   0x0004197B  window 3 to 13, skip 8, 25.48 cm, shift 4
   ap     2.5G  0x00050B05   0x000432F7  window 5 to 11, skip 5, 50.96 cm, shift 4
   =====  ====  ===========  ==========  =====================================

``CAL`` resets to 0 at every rate, because the hybrid peak and the peak of a
reflection at zero distance fall on the same tap with the front-end filters
of the channel models. The reset thresholds are given in the table below as
``MISMATCH / FAULT`` per segment. The register word is
``FAULT * 65536 + MISMATCH``. The 10G set is the same in both builds. They
were sized on the ideal echo taps of the project's channel models, with the
hybrid peak at tap 8. Each mismatch threshold is the geometric mean of the
largest scanned tap of the terminated 30, 55 and 100 m channels in the segment
and the smallest peak of a 1 m section of 120 or 80 ohm placed in it, and at
least 0.6 of that peak. In segments 5 to 7 of the full build the mismatch
threshold is kept near 0.07 of a full reflection at the far end of the
segment instead, because the part of a reflection beyond the last tap moves
the trained taps there by more than the sections reach. Each fault threshold
is the geometric mean of the largest section peak and the smallest open or
short peak in the segment.

.. table:: Reset thresholds, MISMATCH / FAULT

   =======  ============  ============  ============  ============  ============
   Segment  10G           5G full       2.5G full     5G ap         2.5G ap
   =======  ============  ============  ============  ============  ============
   0        2299 / 15000  2282 / 12934  1929 / 11163  2173 / 13365  2048 / 11852
   1        2341 / 13815  1886 / 11070  1026 / 8126   2282 / 12816  1893 / 10511
   2        1859 / 11778  1073 / 8436   569 / 5158    2009 / 11789  1096 / 9039
   3        1498 / 9522   672 / 5947    351 / 3328    1546 / 10525  946 / 7444
   4        867 / 7384    490 / 4193    181 / 2365    1163 / 9170   748 / 5912
   5        1003 / 5533   643 / 3327    298 / 1716    1073 / 7829   569 / 4558
   6        873 / 4439    512 / 2744    230 / 1249    819 / 6567    423 / 3478
   7        803 / 4010    416 / 2229    183 / 905     762 / 5775    391 / 2955
   =======  ============  ============  ============  ============  ============

16.4 Scan sequence and cycles
-----------------------------

A write to ``DIAG_CTRL`` with ``START`` set and ``pstrb_i[0]`` set, whose
access cycle is ``a``, makes ``u = a + 1`` the start cycle. A start in a
cycle in which ``BUSY`` is set is an error (section 16.6). Otherwise the start
is taken: ``PAIRS``, ``POLARITY`` and the rate set of the current rate are
taken as they stand in ``u`` (a write whose access cycle is ``u - 1`` or
earlier is included), and later writes do not change the running scan.
``BUSY`` is set from ``u + 1`` through the cycle in which the scan ends, so a
scan that ends in ``u`` never shows it.

The selected pairs are scanned one after the other in ascending order. A scan
with no pair selected ends in ``u``. For each pair ``p`` the engine issues
reads to the coefficient bus in this order:

1. ``GA`` (word ``p*0x400 + 0x240``),
2. the window taps ``HYB_FIRST`` to ``max(HYB_FIRST, HYB_LAST)`` in ascending
   order (word ``p*0x400 + k``),
3. the scanned taps ``f`` to ``E - 1`` in ascending order.

``dk_diag`` is the fourth requester of the coefficient bus, after the APB
window, the rollback and the snapshot. It presents one read at a time from a
register, and a read is accepted in a cycle in which it is presented and
``dk_ckpt`` shows ready. The next read of the order above is presented in the
cycle after the acceptance, so reads go out one per cycle while the bus is
free. A read is presented only while fewer than 8 accepted reads are
unanswered. Section 14.1 gives the cycles from the acceptance to the request
cycle on the bus and to the answer. The word is sampled as section 8.1 states.
Answers return in order.

With the cycles of section 14.1 the limit of 8 is never reached, so it
changes no cycle of a scan. A read granted in ``g`` is answered in ``g + 4``,
so at the end of a cycle at most four granted reads are unanswered, and only
when a read was granted in that cycle. The buffer holds at most two reads,
and it ends a cycle with two only when no read was granted in it. At the end
of any cycle at most five accepted reads are therefore unanswered (four
granted and one buffered on a free bus, or three granted and two buffered in
the first cycle in which a higher requester holds the bus). Reads dropped by
a flush or a reset no longer count as unanswered.

The cycles of pair ``p`` are the following, with ``g`` the cycle in which the
answer to its ``GA`` read reaches ``dk_diag``, ``w`` that of its last window
tap and ``l`` that of its last scanned tap:

* The ``GA`` read of the first selected pair is presented in ``u + 1``, and
  that of every later pair in the cycle after the result cycle of the pair
  before it. The first window read follows it as above.
* The first scanned tap is presented in ``b = max(w + 3, g + 17)``.
* The results are written at the end of the result cycle ``e = l + 4``, or
  ``e = b`` when no tap is scanned.

The scan ends in the result cycle of the last selected pair. ``BUSY`` is
clear from the next cycle, and the ``diag_done`` event is reported in that
cycle (section 9.5).

16.5 Results and reset
----------------------

The results of a pair are written in one cycle, at the end of its result
cycle, and stay until the end of the next result cycle of that pair. A pair
that is not selected keeps its results. An APB read of a result register
whose setup cycle is the result cycle returns the old value, and one whose
setup cycle is later returns the new value (section 9.1).

A block reset stops a scan at once. It clears every result to 0 (class
none), ``DIAG_STATUS`` to 0, ``DIAG_ERR_CNT`` to 0 and the ``DIAG_DONE``
interrupt status bit to 0, as it does every register, and raises no event.
Reads accepted before the reset are not answered. A start written in the
first access possible after reset is taken like any other.

16.6 Abort and errors
---------------------

A cycle ``c`` is an abort cycle when any of these holds:

* ``c`` is a flush cycle (section 2.2), which covers every rate change,
* the current mode in ``c`` differs from the current mode in ``c - 1``,
* the supervisor issues ``rb_start`` in ``c`` (section 14.7), whether or not
  a rollback starts.

An abort cycle ends a running scan in ``c``, unless ``c`` is the result cycle
of the last selected pair, which then finishes normally. Every selected pair
whose result cycle is not ``c`` or earlier is written with class aborted and
every other field 0 at the end of ``c``. A pair whose result cycle is ``c``
gets its normal result. ``ABORTED`` is set at the end of ``c`` when a pair is
written aborted, ``BUSY`` is clear from ``c + 1``, and ``diag_done`` is reported in ``c + 1``, so the host
is never left waiting. In ``c + 1`` ``dk_diag`` raises its flush to
``dk_ckpt``, which drops every diagnostic read that it holds or has in flight
(section 14.1). An answer that still reaches ``dk_diag`` in ``c + 1`` is
ignored, and no answer to a read of the ended scan arrives later. The flush is
raised after every abort cycle, also when no scan runs.

A start taken in an abort cycle (``u = c``) issues no read: every selected
pair is written aborted at the end of ``u``, and ``diag_done`` is reported in
``u + 1``. A start in the cycle of a ``rb_start`` is such a case.

The ``diag_done`` and ``diag_error`` events are reported in the cycles given
in this section and in section 16.4 also when that cycle is a flush cycle, and
``diag_done`` sets ``DIAG_DONE`` and ``diag_error`` increments
``DIAG_ERR_CNT`` there. They are exempt from the rule of section 2.2 that no
event is reported in a flush cycle, because a flush does not undo the scan or
the refused start that they report. A scan whose last
result cycle ``e`` is followed by a flush cycle ``e + 1`` therefore reports
``diag_done`` in the flush cycle. A start in that flush cycle is taken,
because ``BUSY`` is clear, and is aborted there, so ``diag_done`` is
reported once more in ``e + 2``.

A start in a cycle in which ``BUSY`` is set is ignored and reported as the
``diag_error`` event in the next cycle. This holds also when that cycle is an
abort cycle or a result cycle, and the running scan continues or ends as if the
start had not been written. A start in the cycle after the scan ends is taken.

16.7 Coinciding events
----------------------

The table below gives the outcome of the events that can meet in one cycle.

.. table:: Coinciding events

   ======================================================  ===================================================
   Events in one cycle                                     Outcome
   ======================================================  ===================================================
   APB read setup cycle and a result cycle                 Old value returned
   Start and abort cause, ``BUSY`` clear                   Scan taken and ended at once, selected pairs aborted
   Start and ``rb_start``, ``BUSY`` clear                  Same as above, the rollback runs normally
   Start and abort cause, ``BUSY`` set                     Start counted as an error, running scan aborted
   Start and the last result cycle                         Start counted as an error, scan finishes normally
   Abort cause and a result cycle other than the last      That pair's result kept, later pairs aborted
   Abort cause and the last result cycle                   Scan finishes normally, ``diag_done`` in the next cycle
   ``diag_done`` or ``diag_error`` and a flush cycle       Event reported and counted
   Scan read sampling a word that a bus write updates      Value before the write (section 8.1)
   Scan read sampling a word that a rollback writes        Value before the write (section 8.1)
   Scan read sampling a word that adaptation updates       Value before the update (section 8.1)
   ``DIAG_CTRL`` or rate-set write during a scan           Register written, running scan unchanged
   ======================================================  ===================================================
