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
flag. These units are specified here ahead of their RTL, so the rules below bind their design and
the reference model. The sequencer assembles the timestamps as the NVU-1 Sequencer Specification
states.

2 Drift residuals
=================

The carrier and the sample clock share one crystal, so the receive timing drifts against the
transmitter by the clock offset. ``nvu_cfo`` integrates this drift in units of 1/128 sample and
issues a whole-sample slip each time the drift since the start of the current accumulation reaches
one sample. The residual r(n) is the drift at sample n less the slips issued before it. It is
positive when the signal lies later than the receive timing assumes, and during an accumulation it
stays within one sample of its value at the first accumulated sample. The NVU-1 Offset Tracker
Specification gives the arithmetic.

``nvu_cfo`` reports four figures per frame, each in 1/128 sample.

================  ==============================================================================
Signal            Definition
================  ==============================================================================
cfo_res_rmarker   r at the RMARKER sample
cfo_res_mean      mean of r over the samples accumulated into the preamble CIR
cfo_res_sts       mean of r over the samples accumulated into the STS CIR
cfo_res_span      largest minus smallest r over the samples accumulated into the preamble CIR
================  ==============================================================================

The STS accumulation has its own mean because it covers a different stretch of the drift ramp than
the preamble. At 40 ppm the two means differ by up to half a sample, so they are never mixed.

The span is taken after slips, so it never exceeds 128 plus the drift of one cycle. It is the span that the first-path refinement uses to select its smeared pulse
template. A span computed as drift rate times accumulation length is wrong for every accumulation
that contains a slip and must not be used.

3 First-path agreement
======================

Both first paths are referred to the RMARKER with their own residuals before they are compared.
With ``fp_index`` and ``fp_sts_index`` in 1/128 sample of their CIR's tap numbering, the
disagreement is::

   d = (fp_sts_index - cfo_res_sts) - (fp_index - cfo_res_mean)

The STS first path is trusted only when both conditions below hold:

* the leading-edge search in the STS CIR found a tap above its thresholds, and
* the STS CIR peak exceeds its noise floor by at least STS_CFG.PNR (unsigned Q4.4 amplitude ratio).

A frame whose STS first path is not trusted is treated as disagreeing. In that case and whenever
``|d|`` exceeds 8 x STS_CFG.MARGIN, ``fp_attack`` is set, the ATTACK event is raised and
RES_FRAME.ATTACK is set. An untrusted STS first path leaves ``fp_sts_valid`` clear, so RES_FRAME.STS_VALID
stays clear and STS_TS is not reported. The preamble timestamps are reported in every case.

4 Frame counter
===============

The STS frame counter is the committed field STS_FRAME, loaded at every operation start and every
auto re-arm and never advanced by the hardware, as the NVU-1 Air Format Specification states. A
missed frame therefore costs only that frame.
