.. ============================================================================
.. ranging.rst : timestamp, drift and first-path agreement rules
.. ============================================================================

===================================
NVU-1 Ranging Results Specification
===================================

1 Design
========

The RX and STS timestamps and the attack flag are built from the results of three units. The offset
tracker (``nvu_cfo``) gives the drift of each accumulation, the first-path unit (``nvu_fp``) gives
each first path referred to antenna 0, and the sequencer (``nvu_seq``) adds them to the RMARKER
time, rounds the sum once and decides the agreement of the two first paths. The rules below bind
those units and the reference model alike. The unit specifications give the arithmetic, and the
sequencer's part is in the NVU-1 Frame Sequencer Specification, section 6.

2 Drift residuals
=================

The carrier and the sample clock share one crystal, so the receive timing drifts against the
transmitter by the clock offset. ``nvu_cfo`` integrates this drift in units of 1/128 sample and
issues a whole-sample slip each time the drift lies half a sample from the middle of the range
that it spans over the accumulated samples. The residual r(n) is the drift at sample n less the
slips issued before it. It is positive when the signal lies later than the receive timing assumes,
and it stays within half a sample and a small margin of that middle for the whole frame. The NVU-1
Offset Tracker Specification gives the arithmetic.

``nvu_cfo`` reports the figures below for every accumulation, each in 1/128 sample.

================  ==============================================================================
Signal            Definition
================  ==============================================================================
cfo_res_mean      mean of r over the preamble CIR samples, each weighted as it entered the CIR
cfo_res_sts       mean of r over the samples accumulated into the STS CIR, over all segments
cfo_res_span      largest minus smallest r over the samples accumulated into the preamble CIR
cfo_span_sts      largest minus smallest r over the samples accumulated into the STS CIR
================  ==============================================================================

The STS accumulation has its own mean and span because it covers a later stretch of the drift ramp
than the preamble. At +10 ppm with N = 254 and one segment the two means lie 0.25 sample apart, and
at 40 ppm up to half a sample, so they are never mixed. Each span selects the smeared pulse
template with which ``nvu_fp`` refines the first path of its own CIR.

The timestamps do not take the difference between r at the RMARKER and these means, because r
follows the loop's frequency word and carries its noise. They take the drift terms
``cfo_drift_rx`` and ``cfo_drift_sts`` instead, which move each first path from the mean time of
its samples to the RMARKER at the least-squares clock offset of the frame, with the whole slips in
between counted exactly. Both are signed in 1/1024 sample and are not rounded to the time unit
(NVU-1 Offset Tracker Specification, section 8.3).

The span is taken after slips, so it never exceeds 128 plus twice the margin of 8 and the drift of
one cycle. A span computed as drift rate times accumulation length is wrong for every accumulation
that contains a slip and must not be used.

3 Referral to antenna 0
=======================

The two-chain first path lies between the antennas, at a point set by the combining weights, while
the transmit timestamps refer to antenna 0. ``nvu_fp`` therefore refers both first paths to
antenna 0 through the PDoA measured at the first path. The path difference in samples is
PDoA / (2 pi C), where C is the carrier in sample rates. The carrier is taken from the programmed
CFO_CFG.SCALE field, which is proportional to 1/C:

   1/C = SCALE / 250,000

A SCALE of 0 selects ``NVU_CFO_SCALE_DEF`` = 19,231, a carrier of 13 sample rates, exactly as
``nvu_cfo`` does. SCALE = 15,625 gives C = 16. There is no other carrier setting, so the offset
tracker and the referral can never disagree. The NVU-1 First-Path Unit Specification (section 4.2)
gives the arithmetic and its rounding.

4 Single rounding
=================

The first paths ``fp_index`` and ``fp_sts_index`` are unsigned tap x 1024 + fraction, and the
fraction is carried unrounded to that resolution. With the drift terms at the same resolution,
every term of a timestamp below the time unit reaches the sequencer's sum, which is rounded once,
half up, to the time unit. The rounding error is then independent of the offset and of the
fractional delay. The NVU-1 Frame Sequencer Specification (section 6.1) gives the sum.

The host registers FP_INDEX and STS_FP_INDEX keep their 16-bit format of tap x 128 + fraction. Each
is the wide index rounded half up, (index + 4) >> 3, and limited to 65,535.

5 First-path agreement
======================

The STS first path is compared with the preamble's as two drift-corrected arrival times, both
referred to antenna 0 and to the RMARKER, never as tap positions. In 1/1024 sample the
disagreement is::

   D = (fp_sts_index + cfo_drift_sts) - (fp_index + cfo_drift_rx)

D is the difference of STS_TS and RX_TS before rounding. ``nvu_fp`` reports in ``fp_sts_trust``
whether the STS first path can be used at all: the leading-edge search in the STS CIR found a tap
above its thresholds, and the STS peak passed its noise and sidelobe tests against STS_CFG.PNR
(NVU-1 First-Path Unit Specification, section 5.2).

The STS first path agrees with the preamble's when it is trusted and ``|D|`` does not exceed
64 x STS_CFG.MARGIN, MARGIN being in 1/16 sample. A frame with STS that agrees sets STS_VALID and
no ATTACK. A frame with STS that does not agree, because its STS first path is untrusted or lies
outside the margin, raises the ATTACK event and sets RES_FRAME.ATTACK, and its STS_VALID stays
clear. STS_FP_INDEX then keeps its earlier value and STS_TS must not be used. The preamble
timestamps are reported in every case. A frame without STS sets neither flag.

The smallest supported MARGIN is 8 (half a sample, about 30 cm). Genuine frames at every offset and
angle of arrival of the requirements, on every carrier that SCALE sets, agree within it. A smaller
MARGIN is accepted by the register but gives no such guarantee.

6 RMARKER against the path
==========================

The RMARKER that ``nvu_sfd`` reports is the start of the detected coarse slot, carried forward by
whole symbols and moved by every slip issued before the RMARKER sample. Its distance from the true
arrival t_s of the strongest path at the ADC port is therefore the slot error of the detection less
the residual r at the RMARKER, which is the drift since the detected round that the slips have not
removed.

The slot holds the correlator peak of the strongest path within its L samples, up to the pulse
spread (NVU-1 Receive Front-End Specification, section 3.7). The pulse of the NVU-1 Air Format
Specification (section 7) is zero at every nonzero multiple of the sample period, so its main lobe,
and with it the spread, reaches one sample either side of the path. The slot start therefore lies
between L + 1 samples before the path and one sample after it.

The residual is bounded by the slip rule of the NVU-1 Offset Tracker Specification (sections 7.2
and 7.3). With rho the magnitude of the clock offset in samples per sample, M the combining length
of ACQ_CFG and K the number of DIFF projections of the coarse estimate (12, 6, 4 and 4 at N = 62,
124, 254 and 508, and 4 below 64 preamble symbols), the first CIR sample, where the slips are
centred, comes at most T1 samples after the start of the detected round::

   T1 = (M + K + 3) N + 8 (75 + 22 + 80 + 24 + 96)

The cycle counts are the detection latency, the coarse load, the settling wait, the CIR start
search and the delayed stream. R is cleared at the detection and follows NCO_INIT until the coarse
load, so R can differ from the true drift by rho T1, and the path has drifted by at most rho T1 at
the first CIR sample. The range of R over the template grows with the drift until it spans one
sample, so its middle lies within half a sample and 8 rho of the first value. From then on R stays
within half a sample, the hysteresis margin m = 1/16 sample and 8 rho of that middle, and R differs
from the true drift by less than m. Together these bound the magnitude of r by
2 rho T1 + 1 + 16 rho + 2m. A frame that drifts by less than half a sample from the detected round
to the RMARKER sees no slip, and the magnitude of r is then at most rho T + m, with
T = (PSR + S + M) N. The residual bound is::

   E = m + min(rho T, 2 rho T1 + 1 + 16 rho + m)

and the RMARKER R_M lies within::

   -(L + 1 + E) <= R_M - t_s <= 1 + E   samples

The table gives the bound in time units for PSR = 64, S = 8 and M = 4.

=====  ===============  ===============  ===============
N      0 ppm            20 ppm           40 ppm
=====  ===============  ===============  ===============
62     -392 to 136      -404 to 148      -416 to 160
124    -648 to 136      -672 to 160      -696 to 184
254    -392 to 136      -441 to 185      -491 to 235
508    -648 to 136      -747 to 235      -846 to 334
=====  ===============  ===============  ===============

The bound does not cover a detection on noise or on a path other than the strongest, which the
detection check of ``nvu_sfd`` re-centres or abandons (NVU-1 SFD Unit Specification, section 5.4).
A detection one slot off whose path still lies within the check's pass window of one code slot
either side of the window centre is kept without a re-centre, and its RMARKER can then lie up to L
samples further from the path than the bound gives.

7 Frame counter
===============

The STS frame counter is the committed field STS_FRAME, loaded at every operation start and every
auto re-arm and never advanced by the hardware, as the NVU-1 Air Format Specification states. A
missed frame therefore costs only that frame. The restart of the hunt after an abandon loads the
same value again, because the active set is not reloaded.
