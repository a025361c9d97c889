.. ============================================================================
.. rx_frontend.rst : receive front end and acquisition arithmetic
.. ============================================================================

=======================================
NVU-1 Receive Front-End Specification
=======================================

1 Design
========

Each receive chain has one ``nvu_rfe``. It removes the DC offset of the ADC samples, runs an AGC
loop that drives the gain-step word of the analog front end, and derotates the samples by a 24-bit
NCO through an eight-lane phase rotator. ``nvu_acq`` takes the derotated samples of the chain that
``cfg_chain`` selects, requantizes them to 5 bits, correlates them against the loaded preamble code
at eight outputs per cycle, combines the correlator magnitudes noncoherently per code slot over M
symbols, and compares the largest slot with a CFAR threshold from a running noise estimate. A hit
gives the detection, the slot and the coarse peak time. The correlator keeps running after the
detection and feeds ``nvu_sfd``.

The figures of the receive path hold for signals whose AGC window peak (section 2.7) lies between
AGC_CFG.LOW and AGC_CFG.HIGH, with a noise RMS of at least one ADC step in I and in Q. The AGC keeps
the peak in that band while it hunts. With the AGC off (AGC_CFG.EN clear) the host must keep it
there through AGC_CFG.INIT.

Every operation below is on integers and is exact. The arithmetic is fixed by this document, so a
bit-exact model needs nothing else. Port names and the cycle-tag convention are those of the NVU-1
Interface Specification, section 5.

1.1 Notation
------------

The operators below are used throughout.

==========================  ===================================================================
Notation                    Meaning
==========================  ===================================================================
``a >>> n``                 Arithmetic shift right, which is floor(a / 2^n) for any sign of a
``clamp(a, lo, hi)``        min(max(a, lo), hi)
``|a|``                     Absolute value, so the ADC value -128 has magnitude 128
``port cycle p``            The cycle in which a sample set is on ``adc_i``/``adc_q`` and
                            ``seq_time`` holds T(p)
``seq_x(p)``                The value of input ``seq_x`` in cycle p
==========================  ===================================================================

2 nvu_rfe
=========

2.1 Ports
---------

One instance serves one chain. The ports are listed below. Lane vectors hold lane k at
``[k*W +: W]``, and lane 0 is the earliest sample.

======================  ====  =====  ==============================================================
Port                    Dir   Width  Description
======================  ====  =====  ==============================================================
``clk``                 in    1      Clock
``rst_n``               in    1      Asynchronous reset, active low
``adc_i``               in    64     ADC in-phase samples, 8 lanes x 8-bit two's complement
``adc_q``               in    64     ADC quadrature samples, same layout
``seq_time``            in    40     System time T(p)
``seq_phase``           in    4      Sequencer phase
``seq_rx_start``        in    1      Operation starts with the next port cycle
``seq_rx_on``           in    1      Receiver running
``seq_frame_end``       in    1      Operation ended, unfreezes the AGC
``seq_abort``           in    1      Abort pulse
``acq_detect``          in    1      Preamble detected, freezes the AGC
``cfo_nco_word``        in    24     NCO frequency word, two's complement
``cfo_nco_load``        in    1      Load ``cfo_nco_word``
``cfo_slip``            in    1      Slip command, aligned with ``rfe_i``/``rfe_q``
``cfo_slip_dir``        in    1      0: REPEAT, 1: SKIP
``cfo_slip_lane``       in    3      First affected lane
``cfg_agc_en``          in    1      AGC enable
``cfg_agc_init``        in    5      Gain word loaded at every start
``cfg_agc_high``        in    7      Upper level threshold
``cfg_agc_low``         in    7      Lower level threshold
``cfg_dc_shift``        in    4      DC loop shift
``rfe_i``               out   80     Derotated in-phase samples, 8 lanes x 10 bits
``rfe_q``               out   80     Derotated quadrature samples, same layout
``rfe_valid``           out   1      Samples valid
``rfe_cyc``             out   30     Cycle tag, T(p) bits [39:10] of the port cycle
``rfe_gain``            out   5      Gain-step word to the AFE
``rfe_gain_step``       out   1      First output cycle carrying a new gain
``rfe_gain_delta``      out   3      Signed gain change in steps, zero without a step
``rfe_clip_cnt``        out   16     Clipped ADC samples of the operation, saturating
``rfe_nco_phase``       out   24     NCO phase of lane 0 of the current port cycle
``rfe_dly_i``           out   80     ``rfe_i`` delayed by ``NVU_RFE_DLY_CYC`` cycles
``rfe_dly_q``           out   80     ``rfe_q`` delayed by the same amount
``rfe_dly_valid``       out   1      ``rfe_valid`` delayed by the same amount
``rfe_dly_cyc``         out   30     Cycle tag of the delayed samples
``rfe_dly_slip``        out   1      ``cfo_slip`` delayed by the same amount
``rfe_dly_slip_dir``    out   1      ``cfo_slip_dir`` delayed by the same amount
``rfe_dly_slip_lane``   out   3      ``cfo_slip_lane`` delayed by the same amount
======================  ====  =====  ==============================================================

2.2 Operation and latency
-------------------------

An operation starts with the port cycle after a cycle s with ``seq_rx_start`` set. Port cycle p is
valid when all of these hold:

* p > s, where s is the latest cycle with ``seq_rx_start`` set,
* ``seq_rx_on(p)`` is set,
* no cycle in s+1 to p has ``seq_abort`` set.

The sample set of port cycle p leaves on ``rfe_i``/``rfe_q`` in cycle p + ``NVU_RFE_LAT`` = p + 5,
with ``rfe_valid`` equal to the validity of p and ``rfe_cyc`` equal to ``seq_time(p)[39:10]``. The
pipeline never stalls, and every port cycle produces one output cycle whether or not it is valid.
The configuration inputs must be stable during an operation.

2.3 Clip counter
----------------

A lane is clipped when its I or its Q sample equals -128 or +127. ``rfe_clip_cnt`` is set to zero
by ``seq_rx_start`` and then adds, for every valid port cycle, the number of clipped lanes of that
cycle (0 to 8), saturating at 65,535. It holds its value between operations. The value that
includes port cycle p is visible from cycle p + 4.

2.4 DC removal
--------------

The DC loop works in half ADC steps, and I and Q each have their own loop. A 27-bit signed
accumulator A holds the DC estimate with 18 fraction bits below the half step, so the estimate in
half steps is ``D = A >>> 18`` (-256 to 255).
For lane k of port cycle p, with ADC value x, the corrected sample is::

   y = 2 x - D(p)                                   (10-bit signed, -511 to 510)

The loop uses the sum of the eight corrected samples of a port cycle::

   S(p)   = y_0 + y_1 + ... + y_7                   (13-bit signed)
   inc(p) = S(p) * 2^(15 - cfg_dc_shift)    if p is valid, else 0
   A      = clamp(A + inc(p), -2^26, 2^26 - 1)

so each cycle moves D by the mean of y times 2^-cfg_dc_shift. The loop has a delay of four cycles:
D(p) is formed from A after the increments of port cycles s+1 to p-4 only, applied in order. A is
set to zero by ``seq_rx_start`` (so D = 0 for port cycles s+1 to s+4) and holds its value between
operations. Because of the delay, a shift below 3 can make the loop oscillate. The reset value of
DC_CFG is 8.

2.5 NCO
-------

The NCO phase P is 24 bits, 2^24 being one turn. The frequency word W is the phase advance per
sample, two's complement. ``rfe_nco_phase`` in cycle p is P(p), the phase of lane 0 of port
cycle p. The updates are::

   P(p+1) = 0                          if seq_rx_start(p)
   P(p+1) = (P(p) + 8 W(p)) mod 2^24   otherwise
   W(p+1) = cfo_nco_word(p)            if cfo_nco_load(p), else W(p)

Reset sets P and W to zero. A load therefore changes the advance from port cycle p+1 on, and the
phase stays continuous. Both chains receive the same start and load in the same cycle, so their
phases are always equal.

2.6 Phase rotator
-----------------

Lane k of port cycle p is rotated by the angle 2 pi a / 256, where the 8-bit address is the lane
phase rounded to nearest::

   a = ((P(p) + k W(p) + 2^15) mod 2^24) >> 16

The coefficients are read from a 256-entry table of 10-bit signed values::

   C[a] = round(511 cos(2 pi a / 256))
   S[a] = round(511 sin(2 pi a / 256))

No entry lies within 0.01 of a rounding tie, so any round-to-nearest gives the same table. The
hardware holds the 65 values ``round(511 sin(2 pi j / 256))``, j = 0 to 64, and builds C and S from
them by quadrant symmetry, which gives exactly the same entries. The derotation multiplies by
exp(-j 2 pi a / 256), so a positive W removes a positive frequency::

   u_I = y_I C[a] + y_Q S[a]                        (20-bit signed)
   u_Q = y_Q C[a] - y_I S[a]
   out = clamp((u + 256) >>> 9, -512, 511)          (for u_I and u_Q alike)

The output is therefore in half ADC steps with a gain of 511/512, rounded half up. ``rfe_i`` and
``rfe_q`` carry ``out`` of every lane.

2.7 AGC
-------

The AGC measures the raw ADC samples. The level of a port cycle is
``lvl(p) = max over lanes of max(|I|, |Q|)`` (0 to 128), and the measure is the peak level over a
window of ``NVU_AGC_WIN`` = 64 valid port cycles. The gain word G is 5 bits. The AFE applies a new
gain word to the ADC samples ``NVU_AFE_GAIN_LAT`` = 4 cycles after ``rfe_gain`` changes. After every
step the AGC skips ``NVU_AGC_HOLD`` = 8 valid port cycles before it starts a new window, which
covers the seven port cycles that still carry the previous gain.

The AGC state is G, a hold count H, a window count n, the window peak and a freeze flag F. Reset
sets G = 16 (``NVU_AGC_GAIN_RST``) and the rest to zero. In port cycle s with ``seq_rx_start`` set,
G takes ``cfg_agc_init``, H takes 8, and n and F are cleared. ``rfe_gain`` shows the loaded word
from cycle s+4. This initial load is not a step and is not signalled, so the ADC samples of port
cycles s+1 to s+7 still carry the previous gain. For every later port cycle p the update below runs,
in this order.

1. If p is valid, the window advances. When H > 0, H is decremented and the cycle is skipped.
   Otherwise the peak takes ``lvl(p)`` when n = 0 and ``max(peak, lvl(p))`` after that. When
   n = 63 the window closes and n returns to 0, otherwise n is incremented.
2. A closing window may step the gain if ``cfg_agc_en`` is set, ``seq_phase(p)`` is RX_HUNT, F is
   clear and ``acq_detect(p)`` is clear. The step is down (G - 1) if peak > ``cfg_agc_high`` and
   G > 0, otherwise up (G + 1) if peak < ``cfg_agc_low`` and G < 31, otherwise there is no step. A
   step sets H to 8.
3. F is cleared if ``seq_frame_end(p)`` or ``seq_abort(p)`` is set, and set otherwise if
   ``acq_detect(p)`` is set.

A step decided at port cycle p changes ``rfe_gain`` in cycle p+4, the new gain reaches the ADC
samples of port cycle p+8, and ``rfe_gain_step`` is set with ``rfe_gain_delta`` = +1 or -1 in output
cycle p+13, the output cycle of port cycle p+8. ``rfe_gain_delta`` is zero in every other cycle.
Steps are therefore at least 72 port cycles apart. The threshold compare is unsigned, with the
7-bit thresholds zero-extended. The requantizer of ``nvu_acq`` bounds HIGH (section 3.2).

2.8 Delayed stream
------------------

The units that follow frame timing (``nvu_cir``, ``nvu_sts`` and ``nvu_dem``) take a second copy of
the output stream that runs ``NVU_RFE_DLY_CYC`` = 96 cycles behind ``rfe_i``/``rfe_q``.
``nvu_acq`` keeps the undelayed stream. The delay lets ``nvu_sfd``, which works on the correlator
output, issue its CIR commands and its frame timing before the samples they refer to reach these
units. In output cycle c::

   rfe_dly_i(c)     = rfe_i(c - 96)            (likewise rfe_dly_q, rfe_dly_valid)
   rfe_dly_cyc(c)   = rfe_cyc(c) - 96
   rfe_dly_slip(c)  = cfo_slip(c - 96)         (likewise the direction and the lane)

The cycle tag stays the port time of the delayed samples, so every command given as a time, such as
``sfd_acc_time``, needs no change. The tag is derived from the undelayed tag rather than stored,
which is exact because ``seq_time`` advances by one cycle tag per cycle.

Slip commands are defined against the undelayed stream (NVU-1 Interface Specification, section
5.1). Every consumer of the delayed stream must apply each slip ``NVU_RFE_DLY_CYC`` cycles after
it arrives, that is, in the cycle whose delayed samples carry the tag that the slip refers to.
``nvu_rfe`` carries the slip with the samples on ``rfe_dly_slip``, ``rfe_dly_slip_dir`` and
``rfe_dly_slip_lane`` for units that take it from there. A unit that reads ``cfo_slip`` directly
and follows the delayed stream delays it by the same amount itself.

The delay is a circular buffer of 128 words of 166 bits in ``nvu_ram_2p``. Port A writes the
current output cycle and port B reads the word written 95 cycles earlier, whose data appear one
cycle later. Samples, valid bit and slip command are stored. The buffer runs while the stream is
valid or a slip arrives, and for 96 cycles after that, so every word behind the read pointer holds a
clear valid bit when it stops. After reset ``rfe_dly_valid`` and ``rfe_dly_slip`` stay low until
the buffer has been filled once, which takes 96 cycles. After ``seq_abort`` the delayed stream
still delivers up to 96 cycles of the aborted run, which the consumers ignore because the abort
has already returned them to idle.

The delay follows from the SFD timing of the NVU-1 SFD Unit Specification, sections 8.2 and 10.
The preamble-end decision is made about 81 cycles after the start of the window of its symbol in
the undelayed stream, and the next CIR symbol can start only 2 cycles after that window start when
``cfg_cir_peak`` is N - 1, so the freeze needs a delay above 81 cycles to act from the next symbol
in every mode. The commit comes about 83 cycles after the start of the window of SFD symbol S-2,
and the RMARKER sample about N/4 + 2 cycles after it, so the commit needs a delay above 81 - N/4
cycles, that is 66 at N = 62. The value 96 leaves at least 13 cycles for the freeze and 30 for the
commit, and the delay still fits a 128-word buffer.

3 nvu_acq
=========

3.1 Ports
---------

The ports are listed below. ``rfe_*_0`` and ``rfe_*_1`` are the outputs of the chain 0 and
chain 1 instances of ``nvu_rfe``.

=========================  ====  =====  =========================================================
Port                       Dir   Width  Description
=========================  ====  =====  =========================================================
``clk``                    in    1      Clock
``rst_n``                  in    1      Asynchronous reset, active low
``rfe_i_0``, ``rfe_q_0``   in    80     Chain 0 samples
``rfe_valid_0``            in    1      Chain 0 valid
``rfe_cyc_0``              in    30     Chain 0 cycle tag
``rfe_gain_step_0``        in    1      Chain 0 gain step
``rfe_gain_delta_0``       in    3      Chain 0 gain change
``rfe_i_1``, ``rfe_q_1``   in    80     Chain 1 samples
``rfe_valid_1``            in    1      Chain 1 valid
``rfe_cyc_1``              in    30     Chain 1 cycle tag
``rfe_gain_step_1``        in    1      Chain 1 gain step
``rfe_gain_delta_1``       in    3      Chain 1 gain change
``cfg_chain``              in    1      Chain to acquire on
``cfg_prf``                in    1      0: L = 4, 1: L = 2
``cfg_code_len``           in    1      0: Lc = 31, 1: Lc = 127
``cfg_acq_m``              in    5      Symbols per round M, 4 to 16
``cfg_acq_cfar``           in    8      CFAR factor, unsigned Q4.4
``host_code``              in    256    Preamble code, element i at [2i+1:2i]
``seq_phase``              in    4      Sequencer phase
``seq_rx_start``           in    1      Operation start
``seq_abort``              in    1      Abort pulse
``acq_detect``             out   1      Preamble detected, one-cycle pulse
``acq_peak_time``          out   40     Time of the first sample of the peak slot
``acq_slot``               out   7      Peak slot index
``acq_corr_i``             out   96     Correlator in-phase output, 8 lanes x 12 bits
``acq_corr_q``             out   96     Correlator quadrature output, same layout
``acq_corr_valid``         out   1      Correlator output valid
``acq_corr_cyc``           out   30     Cycle tag of the correlator output
``acq_noise``              out   24     Noise estimate used by the detection
=========================  ====  =====  =========================================================

The longest code that the unit holds is the parameter ``LONG_CODE_LEN`` of ``nvu_acq``, which
defaults to ``NVU_ACQ_LC_LONG`` = 127. Every simulation and the full-size synthesis use the
default, and this section describes it. A value of 31 serves only the reduced-size layout of the
unit, where the correlator latency no longer equals ``NVU_ACQ_CORR_LAT`` (NVU-1 Synthesis and
Layout Set-up, section 7.2).

3.2 Runs and requantization
---------------------------

``nvu_acq`` uses the samples, valid bit, tag, gain step and gain delta of the chain that
``cfg_chain`` selects. A run is a maximal sequence of cycles in which the selected valid bit is
set and ``seq_abort`` is clear, both taken in the cycle in which the samples reach ``nvu_acq``.
``nvu_rfe`` never marks the port cycle of ``seq_rx_start`` valid, so every operation begins a new
run. Samples are numbered m = 0, 1, 2 and so on from lane 0 of the first cycle of the run. Each
10-bit sample v, I and Q alike, is requantized to 5 bits::

   q = clamp((v + 8) >>> 4, -15, 15)

Every part from -247 to 247 passes unclipped. The AGC must keep the samples within that range,
because clipping I and Q separately turns the phase of a sample by an amount that depends on the
phase, and the template, the carrier loop and the offset fit follow that error. The level of
section 2.7 is the larger part of an ADC sample, so a sample of level P has an amplitude of up to
1.414 P, reached at 45 degrees. After DC removal and derotation its parts stay within 247 at every
phase when P is at most 87. HIGH must therefore not exceed 87, which is its reset value. An offset
of the ADC input adds to the amplitude and is not covered by this bound.

The clamp of 15 keeps the correlator output within the 12 bits of ``acq_corr_i`` and
``acq_corr_q`` (127 x 15 = 1,905), on which the arithmetic of ``nvu_sfd`` is sized. A HIGH of 96
would need a clamp of 17, which does not fit.

3.3 Correlator
--------------

The code element c_i (i = 0 to 126) is +1 for ``2'b01``, -1 for ``2'b11`` and 0 otherwise, and
elements i >= Lc are taken as 0. The correlator output for sample m, for I and Q alike, is::

   corr(m) = sum over i = 0 .. Lc-1 of c_i q(m + i L)           (-1,905 to 1,905)

so the peak falls on the sample that carries code element c_0 of a symbol. The correlator always
waits for the full window of 64 cycles. Output cycle X (lanes m = 8X to 8X+7) is produced when
run cycle X+63 has arrived, and is valid only when the run holds both cycles. It leaves on
``acq_corr_i``/``acq_corr_q`` as 12-bit values, with ``acq_corr_valid`` set and
``acq_corr_cyc`` equal to the tag of cycle X, ``NVU_ACQ_CORR_LAT`` = 68 cycles after the selected
``rfe_cyc`` carried that tag. The output is produced for the whole run and does not stop at the
detection.

3.4 Slot statistics
-------------------

The symbol has N = Lc L samples and Lc code slots of L samples each. Sample m lies in symbol
t = m div N, slot j = (m mod N) div L. Rounds are groups of M symbols from the start of the run,
so round r holds symbols r M to r M + M - 1. The magnitude of one correlator output and the slot
statistic are::

   mag(m)   = max(|I|, |Q|) + (min(|I|, |Q|) >> 1)              (0 to 2,857)
   v(t, j)  = sum over u = 0 .. L-1 of mag(t N + j L + u)       (0 to 11,428)
   R(r, j)  = sum over the M symbols t of round r of v(t, j)     (18 bits)

At the end of round r the hardware forms::

   peak(r)  = max over j of R(r, j)
   slot(r)  = the lowest j with R(r, j) = peak(r)
   sum(r)   = min(sum over j of R(r, j), 2^24 - 1)               (24 bits)

The sum saturates only when the correlator outputs of a round are close to full scale nearly
everywhere, which no preamble produces. The statistics are held in Lc registers that rotate by one
slot per L samples, so the slot counter wraps by compare and subtract and no divider is needed.

3.5 Noise estimate and detection
--------------------------------

The noise estimate E is 24 bits unsigned, in the units of ``sum``. It is invalid at the start of a
run. Rounds and gain steps are processed in the order of their correlator cycles, and each round
that ends is handled as follows.

1. A round marked dirty (section 3.6) is discarded. It changes neither E nor the detection state,
   and it sets the clean-round requirement.
2. Otherwise, if E is invalid, the round is tested as in step 4 with sum(r) in place of E. E then
   takes sum(r), E becomes valid and the requirement is cleared.
3. Otherwise, if the clean-round requirement is set, E is updated as in step 4 without a detection
   test, and the requirement is cleared.
4. Otherwise the round is tested with the E of the previous rounds, taken no lower than the
   floor F::

      F       =  (M x N) >> 2
      detect  =  Lc x 16 x peak(r)  >  cfg_acq_cfar x max(E, F)  (unsigned, strictly greater)

   and then E is updated::

      E = E + ((sum(r) - E) >>> 2)

A round passes when the test of step 2 or step 4 passes. A detection is made at the end of a round
that passes when the round before it, in the order above, also passed, and all of these hold:

* no detection has been made in the current operation,
* ``seq_phase`` is RX_HUNT in the cycle before ``acq_detect`` is set,
* the run's first correlator output has reached the detector after the latest ``seq_rx_start``,
  with no ``seq_abort`` since.

At most one detection is made per operation. E keeps updating after it.

When ``nvu_sfd`` abandons a detection, the sequencer aborts the units and restarts the hunt with
``seq_rx_start`` (NVU-1 Sequencer Specification, section 4.5). The unit takes that restart as an
operation start, so it builds a fresh E from the first clean round of the new run and may detect
again. No other input is needed for it.

A single passing round is not enough, because the correlator looks N samples ahead. A round that
ends less than N samples before the preamble starts holds only the partial correlations of the
first preamble symbol, and their sidelobes can pass in the wrong slot. The round after it holds
the whole first symbol and passes in the true slot. A round that is dirty, that serves to refresh
E, or whose test fails breaks the sequence, so its successor can only be the first of a new pair.

The first clean round of a run is tested against its own sum because the preamble can already be
on the air when the hunt starts, as it is when a delayed receive is placed on an expected frame.
Such a preamble is detected at the end of the second round. A noise round passes against its own
sum no more often than against the E of earlier rounds, because its own sum contains its peak.

The detection comes at most 3M symbols after the preamble starts, and about 2M symbols when the
preamble stands well above the threshold, because the round in which it starts can then pass.
The coarse estimate and the settling of the NVU-1 Offset Tracker Specification, section 5.2, then
take five symbols and about 115 cycles before the template starts, which is about 20 symbols at
N = 62, 12 at N = 124, 9 at N = 254 and 7 at N = 508. A preamble keeps template symbols only when
it is longer than the detection time and this latency together. With the reset value M = 8 a
32-symbol preamble at N = 62 is therefore lost, and such a preamble needs M = 4.

The pair works only while the round before the partial one fails. In a quiet channel nearly every
requantized sample is zero and E falls towards zero, so without a floor a single stray step of q
would make that round pass and pair it with the partial round in the wrong slot. F is the E of a
round whose correlator outputs have a mean magnitude of 1/4. At a CFAR factor of 4 a round tested
against F needs a peak above M L, which a few stray steps cannot reach, while a round of the
weakest preamble that still requantizes to a step exceeds it severalfold. With noise of 2 ADC
steps RMS or more E stays above F and the floor has no effect. The pair is not required to agree
in slot, because the pair of the partial round and the first whole round, which detects in the
true slot, would then be refused and the detection would come a round later.

3.6 Gain steps
--------------

A gain step of the selected chain is marked by ``rfe_gain_step`` on the cycle with tag Y, whose
samples are the first at the new gain. Correlator cycles X with Y - 69 <= X <= Y are dirty, which
covers every window that holds samples of both gains. A round is dirty when any correlator cycle
holding at least one of its slots is dirty. Rounds can end in the middle of a cycle, so such a cycle
can make two rounds dirty.

E is rescaled when correlator cycle Y has been reached, after every round that ended before cycle
Y - 69 and before every later round. A second step with Y2 - 69 <= Y is merged with the first into
one step at Y2. With d the signed step count (the merged deltas added in order, the running sum
clamped to -4 to 3 after each addition)::

   E = min((E x K[d]) >> 9, 2^24 - 1)

K[d] is 512 x 2^(d/2) rounded, one 3 dB step being a factor of the square root of two in amplitude.
Its values are listed below.

======  =====  =====  =====  =====  =====  =====  =====  =====
d       -4     -3     -2     -1     0      1      2      3
K[d]    128    181    256    362    512    724    1024   1448
======  =====  =====  =====  =====  =====  =====  =====  =====

The rescale changes no validity or requirement flag. Steps from ``nvu_rfe`` are at least 72 cycles
apart, so they are never merged in normal operation.

3.7 Detection outputs and latency
---------------------------------

On a detection ``acq_detect`` is set for one cycle, and ``acq_slot``, ``acq_peak_time`` and
``acq_noise`` take new values in the same cycle and hold them until the next detection.
``acq_slot`` is slot(r). ``acq_peak_time`` is the system time of the first sample of that slot in
the last symbol of the round, ``{tag, lane, 7'b0}``, where tag and lane are those of that sample.
The true peak lies within the L samples of the slot, up to the pulse spread. ``acq_noise`` is the E
of the test before the floor is applied.

``acq_detect`` is set ``NVU_ACQ_DET_LAT`` = 75 cycles after the selected ``rfe_cyc`` carried the
tag of the correlator cycle that holds the last slot of the round, which is 7 cycles after that
cycle left on ``acq_corr_*``.

4 Constants
===========

The constants below are in ``nvu_rfe_defs.vh`` and ``nvu_acq_defs.vh``.

======================  =====  ===============================================================
Name                    Value  Meaning
======================  =====  ===============================================================
``NVU_RFE_LAT``         5      Port cycle to ``rfe_*`` output, cycles
``NVU_AFE_GAIN_LAT``    4      ``rfe_gain`` change to the first ADC samples at the new gain
``NVU_AGC_WIN``         64     AGC window, valid port cycles
``NVU_AGC_HOLD``        8      AGC hold after a step and after a start, valid port cycles
``NVU_AGC_GAIN_RST``    16     Gain word after reset
``NVU_DC_FRAC``         18     Fraction bits of the DC accumulator below the half step
``NVU_ROT_AW``          8      Rotator phase address bits
``NVU_ROT_AMP``         511    Rotator coefficient amplitude
``NVU_ACQ_Q_W``         5      Requantized sample width
``NVU_ACQ_CORR_LAT``    68     ``rfe_*`` to ``acq_corr_*``, cycles
``NVU_ACQ_DIRTY``       69     Correlator cycles before a step that are dirty
``NVU_ACQ_DET_LAT``     75     ``rfe_*`` of the last slot to ``acq_detect``, cycles
======================  =====  ===============================================================

5 Assertions
============

The bound checkers check the rules below in every test.

=================================================================  ================================
Rule                                                               Checker
=================================================================  ================================
Both chains' ``rfe_nco_phase`` are equal in every cycle             ``nvu_rfe_pair_chk``
``rfe_gain`` changes only by one step, four cycles after a port     ``nvu_rfe_chk``
cycle in RX_HUNT, or to ``cfg_agc_init`` after a start
``rfe_gain_delta`` is +1 or -1 with a step and zero otherwise       ``nvu_rfe_chk``
``rfe_gain_step`` follows its gain change by exactly 9 cycles        ``nvu_rfe_chk``
``acq_detect`` only follows a cycle in RX_HUNT                      ``nvu_acq_chk``
No ``acq_detect`` within one round (M N samples) after a step of    ``nvu_acq_chk``
the selected chain
``acq_corr_cyc`` advances by one in consecutive valid cycles        ``nvu_acq_chk``
=================================================================  ================================
