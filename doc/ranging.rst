.. ============================================================================
.. ranging.rst : timestamp, drift and first-path agreement rules
.. ============================================================================

===================================
NVU-1 Ranging Results Specification
===================================

1 Scope
=======

This document fixes how the offset tracker (``nvu_cfo``), the STS unit (``nvu_sts``) and the
first-path unit (``nvu_fp``) turn their measurements into the RX and STS timestamps and the attack
flag. The rules below bind those units and the reference model alike, and the unit specifications
give the arithmetic. The sequencer assembles the timestamps as the NVU-1 Frame Sequencer
Specification states.

2 Drift residuals
=================

The carrier and the sample clock share one crystal, so the receive timing drifts against the
transmitter by the clock offset. ``nvu_cfo`` integrates this drift in units of 1/128 sample and
issues a whole-sample slip each time the drift lies half a sample from the middle of the range
that it spans over the accumulated samples. The residual r(n) is the drift at sample n less the
slips issued before it. It is positive when the signal lies later than the receive timing assumes,
and it stays within half a sample and a small margin of that middle for the whole frame. The NVU-1
Offset Tracker Specification gives the arithmetic.

``nvu_cfo`` reports three figures per frame, each in 1/128 sample.

================  ==============================================================================
Signal            Definition
================  ==============================================================================
cfo_res_mean      mean of r over the preamble CIR samples, each weighted as it entered the CIR
cfo_res_sts       mean of r over the samples accumulated into the STS CIR
cfo_res_span      largest minus smallest r over the samples accumulated into the preamble CIR
================  ==============================================================================

The STS accumulation has its own mean because it covers a different stretch of the drift ramp than
the preamble. At 40 ppm the two means differ by up to half a sample, so they are never mixed.

The timestamps do not take the difference between r at the RMARKER and these means, because r
follows the loop's frequency word and carries its noise. They take the drift terms
``cfo_drift_rx`` and ``cfo_drift_sts`` instead, which move each first path from the mean time of
its samples to the RMARKER at the least-squares clock offset of the frame, with the whole slips in
between counted exactly. The NVU-1 Offset Tracker Specification (section 8.3) gives the arithmetic.

The span is taken after slips, so it never exceeds 128 plus twice the margin of 8 and the drift of
one cycle. It is the span that the first-path refinement uses to select its smeared pulse
template. A span computed as drift rate times accumulation length is wrong for every accumulation
that contains a slip and must not be used.

3 First-path agreement
======================

Both first paths are referred to the RMARKER with their own residuals before they are compared.
With ``fp_index`` and ``fp_sts_index`` in 1/128 sample of their CIR's tap numbering, the
disagreement is::

   d = (fp_sts_index - cfo_res_sts) - (fp_index - cfo_res_mean)

The STS first path is trusted only when all conditions below hold:

* the leading-edge search in the STS CIR found a tap above its thresholds,
* the STS CIR peak is at least five times the STS noise floor, and
* the STS CIR peak exceeds the mean magnitude of the five smaller of its seven sidelobe taps (the
  STS taps a nonzero multiple of eight taps away from it), less the noise floor, by at least
  STS_CFG.PNR (unsigned Q5.3 amplitude ratio).

The STS first path agrees with the preamble's when it is trusted and ``|d|`` does not exceed
8 x STS_CFG.MARGIN. A frame whose STS first path does not agree sets ``fp_attack``, raises the
ATTACK event and sets RES_FRAME.ATTACK. Its ``fp_sts_valid`` stays clear, so RES_FRAME.STS_VALID
stays clear, STS_FP_INDEX keeps its earlier value and STS_TS must not be used. A frame that agrees
sets STS_VALID and no ATTACK. The preamble timestamps are reported in every case. The NVU-1
First-Path Unit Specification (section 5.2) gives the arithmetic and the reason for the sidelobe
taps.

4 Frame counter
===============

The STS frame counter is the committed field STS_FRAME, loaded at every operation start and every
auto re-arm and never advanced by the hardware, as the NVU-1 Air Format Specification states. A
missed frame therefore costs only that frame.
