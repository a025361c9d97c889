.. ============================================================================
.. fp.rst : first-path unit specification
.. ============================================================================

===================================
NVU-1 First-Path Unit Specification
===================================

1 Design
========

``nvu_fp`` finds the first path of a received frame in the preamble CIRs of both chains, refines
it to 1/1024 sample, measures the phase difference of the two chains there and refers the result to
antenna 0 on the carrier that CFO_CFG.SCALE programs. In a frame with STS it searches and refines
the STS CIRs of both chains in the same way, with the STS smear, and reports whether the STS first
path can be trusted. The comparison of the two first paths belongs to ``nvu_seq``. The unit
watches the despread tap streams of both ``nvu_cir`` instances as they are written into the working
buffers and never reads the result RAM. While the taps pass, each chain's stream gives its peak,
its noise floor and a 32-tap window of magnitudes and complex values around the programmed peak
tap, all held in flops. The STS CIRs of ``nvu_sts`` are read once through the read port after
``sts_done`` and handled the same way. Every step takes a fixed number of cycles.

The unit is built from the modules listed below. The internal widths and constants are in
``nvu_fp_defs.vh``.

======================  ==============================================================
Module                  Contents
======================  ==============================================================
``nvu_fp``              Window and noise bounds, carrier factor, STS reads, job control
``nvu_fp_chain``        Magnitude, peak, noise sum and window capture of one stream
``nvu_fp_mag``          Three-stage magnitude pipeline
``nvu_fp_search``       Combined peak, thresholds and leading-edge search
``nvu_fp_refine``       Lobe tap, ratio and fraction, shared by both searches
``nvu_fp_refer``        Chain weight, PDoA, referral to antenna 0 and the wide index
``nvu_fp_div``          Ten-step restoring divider for the ratio and weight
``nvu_fp_trust``        STS combined peak, sidelobe sum and trust level
``nvu_fp_cordic``       Pipelined CORDIC for the phase of each chain
``nvu_fp_tpl_rom``      Smeared-pulse fraction table, generated
======================  ==============================================================

The fraction table ``nvu_fp_tpl_rom.v`` is written by ``rtl/fp/gen_nvu_fp_tpl_rom.py`` (Python with
NumPy) and must not be edited by hand.

The unit runs from ``clk`` and ``rst_n`` only and never stalls the despreader or the STS unit.

2 Ports
=======

The ports are listed below. Chain c of a per-chain vector is held in bit c, or in bits
``[c*9 +: 9]`` for ``cir_dsp_tap`` and ``[c*24 +: 24]`` for the tap values.

======================  ===  =====  ===========================================================
Port                    Dir  Width  Description
======================  ===  =====  ===========================================================
``clk``                 in   1      Clock, 62.4 MHz
``rst_n``               in   1      Asynchronous reset, active low
``seq_abort``           in   1      Abort pulse
``seq_phase``           in   4      Sequencer phase, not used by the unit
``cir_dsp_valid``       in   2      Despread tap valid, per chain
``cir_dsp_tap``         in   18     Tap index, per chain
``cir_dsp_i``           in   48     Despread tap I, 24-bit two's complement, per chain
``cir_dsp_q``           in   48     Despread tap Q, same layout
``cir_dsp_done``        in   2      Despreading finished, one cycle, per chain
``cir_dsp_buf``         in   2      Working buffer, per chain, read by the checker only
``sts_done``            in   1      STS accumulation finished, one cycle
``sts_cir_i``           in   48     STS tap I, per chain, one cycle after ``fp_sts_addr``
``sts_cir_q``           in   48     STS tap Q, same layout
``cfo_res_span``        in   8      Residual span of the preamble CIR, 1/128 sample
``cfo_span_sts``        in   8      Residual span of the STS CIR, 1/128 sample
``cfg_chain``           in   1      Chain whose amplitude, peak and noise are reported
``cfg_cir_peak``        in   9      CIR_CFG.PEAK_TAP
``cfg_cfo_scale``       in   16     CFO_CFG.SCALE, 0 selects 19,231
``cfg_fp_noise``        in   8      FP_CFG.NOISE, unsigned Q4.4
``cfg_fp_peak``         in   8      FP_CFG.PEAK, unsigned Q0.8
``cfg_sts_segs``        in   2      MODE.STS, nonzero for a frame with STS
``cfg_sts_offset``      in   8      STS_CFG.OFFSET, signed taps
``cfg_sts_pnr``         in   8      STS_CFG.PNR, unsigned Q5.3
``fp_sts_rd``           out  1      STS CIR read strobe
``fp_sts_addr``         out  6      STS CIR tap address
``fp_done``             out  1      Results valid and the working buffers released, one cycle
``fp_index``            out  19     Preamble first path, tap x 1024 + fraction
``fp_amp``              out  24     Magnitude at the lobe tap of the first path
``fp_peak``             out  24     Peak magnitude
``fp_noise``            out  24     Noise floor
``fp_pdoa``             out  16     Phase of chain 1 less phase of chain 0, 2^16 per turn
``fp_sts_index``        out  19     STS first path, tap x 1024 + fraction, preamble tap numbering
``fp_sts_trust``        out  1      STS first path found and trusted (section 5.2)
======================  ===  =====  ===========================================================

The ``cfg_*`` inputs must hold their values from two cycles before the first tap of a despread
to its ``fp_done``, because the window and noise bounds are registered from ``cfg_cir_peak``. The
active set satisfies this because it changes only at an operation start or a re-arm.
``cfo_res_span`` must hold its final value from 97 cycles after ``sfd_confirm`` to ``fp_done``, and
``cfo_span_sts`` from 100 cycles after ``sts_done`` to ``fp_done``. The unit reads
``cfo_res_span`` 63 cycles after the later ``cir_dsp_done`` and ``cfo_span_sts`` 125 cycles
after ``sts_done``.

3 Preamble first path
=====================

3.1 Magnitude
-------------

Every tap is reduced to an unsigned 24-bit magnitude::

    m = max(abs(I), abs(Q)) + floor(min(abs(I), abs(Q)) / 2)

The absolute values are exact, so abs(-2^23) = 2^23, and the largest m is 12,582,912. The estimate
lies between 1.0 and 1.118 times the true modulus. Peak, noise, thresholds and the lobe search use
m, and the refinement uses the complex values.

3.2 Peak and noise floor of a chain
-----------------------------------

The peak of a chain is the largest m over all taps of its despread, and its peak tap is the
earliest tap that holds it. A CIR whose taps are all zero has its peak tap at 0.

The noise sum of a chain is the sum of m over the taps just ahead of the window. With the window
start W = PEAK_TAP - 24, the noise count is C = 2^k, the largest power of two that is not above
min(W, 128), and the noise taps are W - C to W - 1. The noise floor of the chain is::

    noise = floor(S / C),   S = sum of m over the noise taps

When W is zero or negative there are no noise taps, and S and the floor are zero. For the reset
value PEAK_TAP = 32 the noise taps are 0 to 7. A PEAK_TAP of 152 or more gives the full count of
128.

The peak and noise floor of the chain that ``cfg_chain`` selects are reported (section 3.7). The
search itself uses the combined figures of section 3.4.

3.3 Window
----------

Each chain captures the magnitude and the complex value of taps W to W + 31 (PEAK_TAP - 24 to
PEAK_TAP + 7) into 32 window slots, slot s holding tap W + s. The window is cleared when tap 0 of
a despread arrives, so a slot whose tap is negative or not below the symbol length N holds zero.
PEAK_TAP + 7 must be below N for the window to be complete. The window lengths before and after
PEAK_TAP allow a first path up to 24 taps (about 48 ns) ahead of the coarse peak.

3.4 Combined magnitude and leading-edge search
----------------------------------------------

Edge, lobe and peak are taken once for both chains, from the combined magnitude of each slot::

    M(s) = m_0(s) + m_1(s)

where m_c(s) is the magnitude of slot s in chain c. M is unsigned and at most 25,165,824. The
combined peak P_c is the largest M(s) over slots 0 to 31, and the peak slot p is the lowest slot
that holds it. A window of zeros gives p = 0. The combined noise floor uses the noise sums S_0 and
S_1 of both chains (section 3.2)::

    N_c = floor((S_0 + S_1) / C)

and is zero when there are no noise taps. Two thresholds are formed from these figures::

    T_noise = floor(NOISE x N_c / 16)
    T_peak  = floor(PEAK x P_c / 256)

and T is the larger of the two. Slot s qualifies when both conditions below hold:

* M(s) is greater than T, and
* s is not above p.

The edge slot e is the lowest qualifying slot. When no slot qualifies, there is no edge and the
first path is tap W + p without refinement (section 3.7). The search treats all 32 slots in
parallel.

The peak is taken within the window, because the two despreads arrive independently and only the
window holds both chains tap by tap. The coarse timing places the strongest path on PEAK_TAP, so a
stronger path after the window does not occur in practice. The checker confirms that the first
path never passes the combined peak slot.

The search runs forward from the window start because a first path well below the peak is often
separated from the peak by a dip below the thresholds. A search backward from the peak would stop
at that dip and report a later lobe. The forward search accepts the earliest crossing instead, and
only the noise threshold keeps it from starting on noise.

A path 20 dB below the peak has a tap magnitude of about 0.1 of the peak. It can be found only when
PEAK is 25 (0.098) or lower and its combined magnitude also exceeds T_noise. The reset value
PEAK = 64 (0.25) finds paths down to about 12 dB below the peak.

3.5 Lobe tap
------------

The refinement is anchored on the top of the lobe that the edge belongs to, not on the edge slot,
so the result does not move when the threshold decision moves between neighbouring taps of one
lobe. With M(s) = 0 for s above 31, the lobe slot is::

    l = e + d, d the smallest of 0, 1, 2 with M(e + d) >= M(e + d + 1)
    l = e + 3  when there is no such d

The lobe slot is never above p, because M(p) is not below M(p + 1). Both chains refine around the
same slot l. Two chains that each chose their own lobe could pick neighbouring taps when the path
lies half a sample past a tap, and their ratios would then cancel.

3.6 Fraction
------------

The fraction is found from the slots l - 1, l and l + 1 of both chains. A slot outside 0 to 31
contributes zero. Both chains are scaled to 16 bits by one common shift, so that each keeps its
weight in the sums below::

    k = max(0, bitlength(max(m_0(l), m_1(l))) - 15)
    v = sat16(x >>> k)     for I and Q of each of the three slots of each chain

where bitlength(0) = 0, ``>>>`` is the arithmetic shift (rounding towards minus infinity) and sat16
limits to -32,768 to 32,767. With ``(I_-, Q_-)``, ``(I_0, Q_0)`` and ``(I_+, Q_+)`` the scaled
slots l - 1, l and l + 1 of chain c, the taps of each chain are projected onto that chain's own
phase at the lobe slot::

    a_c = I_- I_0 + Q_- Q_0
    b_c = I_0 I_0 + Q_0 Q_0
    c_c = I_+ I_0 + Q_+ Q_0

and the two chains are summed::

    num = (c_0 - a_0) + (c_1 - a_1)
    den = (2 b_0 - a_0 - c_0) + (2 b_1 - a_1 - c_1)

All of these are exact integers. The ratio is quantized to 10 fraction bits without a divide::

    q = 1024                            when den <= 0 or abs(num) >= den
    q = floor(1024 abs(num) / den)      otherwise

so q lies in 0 to 1,024. The fraction table (section 3.8) maps q to a fraction u in 1/1024 sample,
interpolated linearly between its ratio points and between its span points. With s the span
(``cfo_res_span`` for the preamble), the indices are::

    B   = floor(s / 16),   r_s = s mod 16      (B from 0 to 15)
    j   = floor(q / 32),   r   = q mod 32      (j from 0 to 32)

and the fraction is::

    x_B = (32 - r) TPL(B, j)     + r TPL(B, j + 1)
    x_H = (32 - r) TPL(B + 1, j) + r TPL(B + 1, j + 1)
    u   = floor(((16 - r_s) x_B + r_s x_H + 256) / 512)

When j = 32, r is zero and the terms of point j + 1 drop out. Every term is an exact unsigned
integer, so u lies in 0 to 512 and is rounded only once. The signed fraction of the combined
estimate is u_s = -u when num < 0, else u. The phase difference (section 4.1) interpolates at the
fraction in 1/128 sample::

    g = floor((u + 4) / 8)              0 to 64
    f = -g when num < 0, else g

The first path refers to antenna 0 and is given in section 4.2.

3.7 Results
-----------

When there is an edge, ``fp_index`` is given by section 4.2 and ``fp_amp`` is the magnitude
m_c(l) of the chain that ``cfg_chain`` selects. When there is none, ``fp_index`` is
1024 (W + p), limited to 0 to 524,287, ``fp_amp`` is the peak of the selected chain and
``fp_pdoa`` is zero. The mapping to the result registers is given below.

================  ==============  ================================================================
Output            Register        Value
================  ==============  ================================================================
``fp_index``      FP_INDEX        First path at antenna 0, tap x 1024 + fraction
``fp_amp``        FP_AMP          m of the selected chain at the lobe slot
``fp_peak``       PEAK_AMP        Peak of the selected chain (section 3.2)
``fp_noise``      NOISE           Noise floor of the selected chain (section 3.2)
``fp_pdoa``       PDOA            Section 4.1
================  ==============  ================================================================

The host register FP_INDEX keeps its 16-bit format of tap x 128 + fraction and is formed by the
sequencer from the wide index (NVU-1 Frame Sequencer Specification). The peak-to-noise ratio of a
frame is PEAK_AMP / NOISE. It is not a register and is formed by software. The outputs are
registered together and change only in the cycle of ``fp_done``. They hold their values until the
next ``fp_done`` and are zero after reset. ACC_COUNT is not a first-path result. ``nvu_host`` takes
it from ``nvu_sfd`` and ``nvu_cir`` when the operation ends (NVU-1 Interface Specification,
section 4.5), so a reception that fails before its search still reports its own count.

The sequencer adds the drift term to ``fp_index`` at 1/1024 sample and rounds the sum once to the
time unit, so the fraction reaches the timestamp without a rounding of its own. A first path on
PEAK_TAP adds no offset to the RMARKER time.

3.8 Fraction table
------------------

The table holds, for every span point B from 0 to 16 and every ratio point j from 0 to 32, the
fraction at which the noise-free ratio of the smeared pulse equals j / 32::

    TPL(B, j) = floor(1024 x phi + 1/2),  phi in [0, 1/2] with R_B(phi) = j / 32

The smeared pulse is the pulse p(t) of the NVU-1 Air Format Specification (section 7) averaged over
a box of width s_B = 16 B / 128 sample centred on zero::

    p_B(t) = (1 / s_B) x integral of p(t - x) dx over -s_B / 2 <= x <= s_B / 2

with p_0 = p, and the ratio of a lobe whose centre lies phi after its tap is::

    R_B(phi) = (p_B(1 - phi) - p_B(-1 - phi)) / (2 p_B(-phi) - p_B(-1 - phi) - p_B(1 - phi))

R_B rises from 0 at phi = 0 to 1 at phi = 1/2 for every span point, so TPL(B, 0) = 0 and
TPL(B, 32) = 512. The span points lie on the span values 0, 16, ... 256, so the interpolation of
section 3.6 covers every 8-bit span without a floored bin. The generator checks the rise,
evaluates the box by the midpoint rule over 4,096 points and solves for phi by 60 bisection steps.
Table entry {B, j} is ROM address 64 B + j, and the ROM returns TPL(B, j) and TPL(B, j + 1)
together, with TPL(B, 32) in both halves for j = 32. A lobe with a negative ratio is the mirror
image, because p_B is even, so the table needs no negative half. The sums over two chains keep this
mapping, because both chains see the same pulse shape.

The box is centred, so the refined first path refers to the middle of the smeared lobe. Over a
sawtooth of residuals this is the mean time of the accumulated samples, from which the drift term
``cfo_drift_rx`` of the sequencer moves it to the RMARKER (NVU-1 Offset Tracker Specification,
section 8.3).

3.9 Choice of estimator
-----------------------

The two-chain fraction was chosen with a floating-point study on the reference model's pulse and
fraction table. It used one line-of-sight path with random fractional delay and carrier phase,
3,000 frames, and noise independent per chain with a standard deviation in each of I and Q 30 dB
below the path amplitude, without offset smear. The angle of arrival was uniform over the range
given in each column, with per-antenna delay and phase as in the bench. The study is not part of the repository. Its results are listed below as RMS errors
against the path at antenna 0.

===============================================  ==========  ==========  ==========
Estimator                                        Broadside   +-60 deg    +-90 deg
===============================================  ==========  ==========  ==========
Three slots, chain 0 alone                       47.1 ps     47.1 ps     47.1 ps
Three slots, both chains, not referred           33.0 ps     40.6 ps     44.5 ps
Three slots, both chains, referred               33.0 ps     33.9 ps     37.0 ps
Five-slot matched template, both, referred       31.6 ps     32.5 ps     35.8 ps
===============================================  ==========  ==========  ==========

The two chains gain the expected 3 dB. The wider template gains about 1.4 ps more and was not
taken, because it needs a new table and a search over the fraction. The loss at angles near
+-90 degrees comes from frames whose PDoA wraps at half a turn (section 4.2).

4 Phase difference and antenna referral
=======================================

4.1 Phase difference
--------------------

The complex amplitude of each chain is interpolated linearly at the refined first path from the
scaled slots of section 3.6. With g' = abs(f) (0 to 64) and the neighbour slot n = l + 1 when
f >= 0, else n = l - 1::

    z_c = (128 - g') v_c(l) + g' v_c(n)          for I and Q separately
    x_c = Re(z_c) >>> 5,  y_c = Im(z_c) >>> 5

Each (x_c, y_c) gives the angle theta_c in 2^16 per turn by the CORDIC below, in 21-bit two's
complement arithmetic, where all three updates of a step use the values before the step::

    theta = 0
    if x < 0: x = -x, y = -y, theta = 32768
    for i = 0 to 13:
        if y >= 0: x = x + (y >>> i), y = y - (x >>> i), theta = theta + A_i
        else:      x = x - (y >>> i), y = y + (x >>> i), theta = theta - A_i
    theta_c = theta mod 2^16

The step angles A_0 to A_13 are round(2^16 atan(2^-i) / (2 pi)): 8192, 4836, 2555, 1297, 651,
326, 163, 81, 41, 20, 10, 5, 3 and 1. The result is::

    fp_pdoa = (theta_1 - theta_0) mod 2^16

read as a signed value, so a positive PDOA means that chain 1 leads chain 0. Both chains use the
common shift of section 3.6, which changes neither angle.

4.2 Referral to antenna 0
-------------------------

Transmit timestamps refer to antenna 0, which transmits, but the combined fraction lies between
the antennas. A path that reaches antenna 1 later than antenna 0 by D samples turns chain 1 by
-2 pi C D, where C is the carrier in sample rates, so::

    PDOA = -C x 2^16 x D

and the two-chain estimate lies about w D / 1024 samples after the path at antenna 0, where w is
the weight of chain 1 in the sums of section 3.6. The weight is taken from the lobe slot::

    w = 1024                            when b_0 = 0
    w = floor(1024 b_1 / (b_0 + b_1))   otherwise

so w lies in 0 to 1,024. The carrier is the one that CFO_CFG.SCALE programs for the offset
tracker, C = 250,000 / SCALE, and there is no other carrier setting. With SCALE the value of
``cfg_cfo_scale``, or 19,231 when it is zero, the carrier factor is::

    G = floor((4096 SCALE + 7812) / 15625)

which is SCALE x 2^16 / 250,000 rounded to the nearest integer, so G / 2^32 stands for
1 / (C x 2^16). G is 5,041 for SCALE = 19,231 (C = 13) and 4,096 for SCALE = 15,625 (C = 16), and
lies in 0 to 17,180 over the field. With P the value of ``fp_pdoa`` read as signed (-32,768 to
32,767), the referral in 1/1024 sample is::

    R = floor((w x P x G + 2^31) / 2^32)

and R lies in -135 to 134 over every field value, in -39 to 39 at C = 13. The first path is::

    fp_index = max(0, min(524287, 1024 (W + l) + u_s + R))

The sum u_s + R lies in -647 to 646, so floor(``fp_index`` / 1024) is at or below W + l, and so at
or below the combined peak slot. No rounding takes place in the unit beyond that of u and R.

The referral is exact while the PDoA does not wrap. The bench and the intended antennas keep the
angle of arrival within +-60 degrees, where abs(PDOA) is at most 0.433 turn. Near +-90 degrees noise
can wrap the PDoA across half a turn, and the first path then moves by up to w / (1024 C) sample
(77 ps at w = 1,024 and C = 13).

5 STS first path
================

5.1 Reads and window
--------------------

In a frame with STS (``cfg_sts_segs`` nonzero) the unit reads STS taps 0 to 63 of both chains
through the read port in the 64 cycles that follow ``sts_done``, one per cycle in increasing order.
STS tap j corresponds to preamble tap PEAK_TAP + OFFSET + j, with OFFSET the signed
STS_CFG.OFFSET. The STS taps of both chains run through the steps of sections 3 and 4 with the
figures listed below, so the STS first path is combined from both chains and referred to antenna 0
by the same rule as the preamble's.

=========================  ==================================================================
Figure                     STS value
=========================  ==================================================================
Combined magnitude M(j)    m_0(j) + m_1(j) of STS tap j
Peak and peak tap P_s      Largest M over STS taps 0 to 63, earliest on a tie, value peak_s
Noise floor N_s            floor(sum of M over STS taps 0 to 7 / 8)
Window                     STS taps 8 to 39 in slots 0 to 31
Thresholds                 Section 3.4 with N_s and peak_s, same NOISE and PEAK
Qualifying slots           Section 3.4 with the slot limit P_s - 8 in place of p
Lobe slot l_s              Section 3.5 on the STS window
Fraction u_s               Section 3.6 on the STS window, span s = ``cfo_span_sts``
PDoA and weight            Sections 4.1 and 4.2 on the STS window, not reported
Referral R_s               Section 4.2 with the same carrier factor G
=========================  ==================================================================

With the reset OFFSET of -16 the STS window covers preamble taps PEAK_TAP - 8 to PEAK_TAP + 23.
The STS first path is::

    fp_sts_index = max(0, min(524287, 1024 (PEAK_TAP + OFFSET + 8 + l_s) + u_s + R_s))

When the STS search has no edge, ``fp_sts_index`` is 1024 (PEAK_TAP + OFFSET + P_s), limited the
same way.

5.2 Trust
---------

The STS first path is trusted when the STS search found an edge and the STS peak stands clear of
the noise floor and of the sidelobe taps. The sidelobe taps are the seven STS taps whose distance
from P_s is a nonzero multiple of eight. Eight is a multiple of the pulse spacing P at both PRFs,
so the rule does not depend on the PRF. A forged STS correlates with the receiver's keystream only
by chance. Its CIR repeats the channel every P taps with random gains, and the sidelobe taps hold
copies of the same order as the peak. A genuine STS leaves correlation sidelobes near 1/64 of the
peak and thermal noise on them, and a real echo can lie a multiple of eight taps after another
path.

With the combined magnitudes M of the seven sidelobe taps in increasing order M_1 to M_7, the
sidelobe sum is taken over the five smallest::

    S_side = M_1 + M_2 + M_3 + M_4 + M_5

The two largest are left out, so up to two echoes on the sidelobe taps cost no trust. Equal values
may be ordered either way, because the sum does not change. With PNR the unsigned STS_CFG.PNR
field, ``fp_sts_trust`` is set when all of the following hold:

* the STS search found an edge,
* peak_s >= 5 x N_s, and
* 40 x peak_s + 5 x PNR x N_s >= PNR x S_side.

The last condition reads peak_s >= (PNR / 8) x (S_side / 5 - N_s). PNR is therefore unsigned Q5.3,
the least ratio of the peak to the mean level of the five sidelobe taps above the noise floor.
Every term is an exact unsigned integer, and each side of the compare is below 2^37. The noise
floor is subtracted because a genuine STS whose peak drops towards the thermal noise, for example
after a loss of coherence during the accumulation, would otherwise fail on noise alone. The floor
condition keeps a weak forged STS untrusted, whose sidelobe taps then hold mostly noise. All three
figures are sums over both chains, so the ratios of the rule keep their meaning.

S_side equals the sum of M over the eight STS taps whose index is congruent to P_s modulo 8, less
the three largest M among them, the largest being peak_s. It is formed while the taps are read by
keeping the sum and the three largest M of each of the eight classes.

The comparison of ``fp_sts_index`` with ``fp_index``, each corrected by its own drift term, and the
STS_VALID and ATTACK results are formed by ``nvu_seq`` (NVU-1 Frame Sequencer Specification).
In a frame without STS, ``fp_sts_index`` is zero and ``fp_sts_trust`` is clear.

The reset values PNR = 160 (20.0) and the floor factor of five were set with the model test
``test_sts_trust`` (``python3 dv/model/tests/test_sts_trust.py``, run by ``make ci``) on the
single-chain STS search of the previous design, commit ``e917e6a``, and checked against 432 traced
genuine frames at the target conditions (``make target`` and ``e2e_target_slice``, commit
``000f0a7``). There, no genuine frame at the target failed, 0 of 2,000 for each segment count, the
weakest genuine frame reached peak_s / N_s = 6.9, and a forged STS, drawn with a sender keystream
independent of the receiver's, was trusted and agreed in at most 2 of 150 frames per case. These
figures have not yet been repeated with the two-chain rule above.

5.3 Results and publishing
--------------------------

In a frame without STS, ``fp_done`` follows the preamble search. In a frame with STS, the preamble
results are held inside the unit and every output changes in the single ``fp_done`` that follows
the STS search, because the sequencer samples both first paths and the trust in that cycle. The
outputs ``fp_index``, ``fp_amp``, ``fp_peak``, ``fp_noise`` and ``fp_pdoa`` always describe the
preamble CIRs.

6 Despread pair and publishing
==============================

Both ``nvu_cir`` instances despread after every ``sfd_confirm``. A chain's despread is finished by
its ``cir_dsp_done``. When both chains have finished, the preamble search starts. ``fp_done`` is
asserted exactly once per finished pair, or, in a frame with STS, once per finished pair and
``sts_done``, whichever comes later. Both ``cir_dsp_done`` pulses may fall in one cycle.

``fp_done`` goes to both ``nvu_cir`` instances and to ``nvu_seq``. Because the unit never reads
the result RAM, each ``nvu_cir`` publishes on ``fp_done`` the working buffer that its own
``cir_dsp_buf`` names, and the host window can switch without waiting for any access of this unit.

A tap 0 on a chain starts a new despread for that chain and reloads its peak, noise sum and
window. A chain that has finished must not deliver taps again before ``fp_done`` or an abort,
because the search reads the chain figures in place. The despreaders meet this rule because a new
accumulation takes hundreds of cycles. In a frame with STS the rule ends when the preamble result
is due (section 9), because a frame can fail in its STS without ``sts_done``. A despread that starts
after that point drops the waiting results, and no ``fp_done`` follows for the failed frame.

One refinement and referral serve the preamble and the STS search in turn. ``sts_done`` must
therefore not come before the preamble result is due (section 9), and no ``cir_dsp_done`` may
come between ``sts_done`` of a frame with STS and the following ``fp_done`` or abort. The order
holds in the block by a wide margin, because the despread ends at most 1,100 cycles after
``sfd_confirm`` (NVU-1 CIR Unit Specification, section 9), while the last STS window ends more
than 32,000 samples (4,000 cycles) after the RMARKER (NVU-1 STS Unit Specification, section 4.4),
and a new despread needs a new preamble. The bound checker asserts both rules
(``a_fp_sts_after_pair`` and ``a_no_pair_in_sts_job``).

7 Configuration
===============

The register fields used by the unit are given below.

====================  ===================  ======  ================================================
Field                 Bus                  Reset   Use
====================  ===================  ======  ================================================
MODE.CHAIN            ``cfg_chain``        0       Chain of FP_AMP, PEAK_AMP and NOISE
MODE.STS              ``cfg_sts_segs``     0       Frame with STS when nonzero
CIR_CFG.PEAK_TAP      ``cfg_cir_peak``     32      Window and noise taps
CFO_CFG.SCALE         ``cfg_cfo_scale``    0       Carrier of the referral, 0 selects 19,231
FP_CFG.NOISE          ``cfg_fp_noise``     48      Noise factor, unsigned Q4.4 (3.0)
FP_CFG.PEAK           ``cfg_fp_peak``      64      Peak fraction, unsigned Q0.8 (0.25)
STS_CFG.OFFSET        ``cfg_sts_offset``   -16     STS tap 0 relative to PEAK_TAP
STS_CFG.PNR           ``cfg_sts_pnr``      160     STS peak to sidelobe excess, Q5.3 (20.0)
====================  ===================  ======  ================================================

With NOISE at 3.0 a tap of Rayleigh noise crosses T_noise with a probability of about 10^-3, so
about 2% of frames start the search on noise over a full window. A NOISE of 4.0 lowers this to
about 4 x 10^-6 per tap.

8 Abort and reset
=================

``seq_abort`` clears every stream stage, the finished state of both chains, the STS reads, the
searches, the refinement and the referral. The unit is idle from the cycle after ``seq_abort``,
well inside the bound of 7 cycles. Taps, ``cir_dsp_done`` and ``sts_done`` in the cycle of
``seq_abort`` are ignored, and no ``fp_done`` follows for a job interrupted by an abort. A
``fp_done`` already due in the cycle of ``seq_abort`` is still asserted in that cycle. The result
outputs keep their values.

``rst_n`` low clears every register, including the result outputs. The window and noise bounds
and the carrier factor are registered from ``cfg_cir_peak`` and ``cfg_cfo_scale`` again from the
first cycle after reset, so the two-cycle rule of section 2 also applies after reset.

9 Latencies
===========

The timing figures a testbench needs are given below, in cycles. The refinement rotates each
window once through a fixed 33-cycle pass and then runs a fixed pipeline, so neither figure depends
on the data.

============================================================  ========
Item                                                          Value
============================================================  ========
Later ``cir_dsp_done`` to ``fp_done``, frame without STS      93
``sts_done`` to ``fp_done``, preamble result already due      155
``sts_done`` to the first ``fp_sts_rd``                       1
``seq_abort`` to idle                                         1
============================================================  ========

In a frame with STS, ``fp_done`` comes 155 cycles after ``sts_done`` or 93 cycles after the
later ``cir_dsp_done``, whichever is later. The preamble first path is therefore ready well inside
the 1,800-cycle budget after the RMARKER, and the results of an STS frame are complete 155
cycles after ``sts_done``, against the 2,496 cycles after the last STS pulse in which timestamps
must be readable. In a frame with STS the despreads finish during the STS, long before
``sts_done``, so the preamble figure does not change the time from the last STS pulse to
``fp_done``, which the STS path sets.

10 Checker
==========

``dv/checkers/nvu_fp_chk.sv`` is bound to every ``nvu_fp`` and asserts the rules below.

* Whenever ``fp_done`` is high, floor(``fp_index`` / 1024) is not above the tap W + p of the
  combined peak slot (section 3.4), which the checker finds from the tap streams of both chains
  on its own. ``fp_peak`` equals the peak of the selected chain, found the same way, and
  ``fp_amp`` is not above it.
* In a frame with STS, floor(``fp_sts_index`` / 1024) is not above the STS peak tap
  PEAK_TAP + OFFSET + P_s that the checker finds from the STS reads of both chains.
* ``fp_done`` is high exactly at the times of section 9 and in no other cycle.
* No chain delivers a tap between its ``cir_dsp_done`` and the next ``fp_done`` or abort (in a
  frame with STS, until the preamble result is due), nor while its window rotates. The STS windows
  rotate only after the STS reads.
* ``sts_done`` of a frame with STS comes no earlier than the preamble result is due, and no
  ``cir_dsp_done`` follows it before the next ``fp_done`` or abort (section 6).
* Each ``cir_dsp_buf`` holds its value from the chain's ``cir_dsp_done`` to ``fp_done``.
* STS reads start at address 0 in the cycle after ``sts_done`` of a frame with STS and step by one.
* A frame without STS reports no STS first path and no trust.
* In a frame with STS the unit's outcome of the floor and sidelobe conditions of section 5.2
  equals the one that the checker forms from the STS taps it reads on its own, and a trusted STS
  first path passes them.
* The unit is idle in the cycle after ``seq_abort``.
