.. ============================================================================
.. fp.rst : first-path unit specification
.. ============================================================================

===================================
NVU-1 First-Path Unit Specification
===================================

1 Design
========

``nvu_fp`` finds the first path of a received frame in the preamble CIR at tap resolution. It
watches the despread tap streams of both ``nvu_cir`` instances as they are written into the working
buffers, and it never reads the result RAM. While the taps pass, each chain's stream gives its
peak, its noise floor and a 32-tap window of magnitudes around the programmed peak tap, all held in
flops. When both despreads have finished, a fixed pipeline forms the thresholds from the chain
selected by ``cfg_chain``, searches that chain's window for the leading edge and publishes the
results with a one-cycle ``fp_done``.

The unit is built from the four modules listed below. The internal widths and constants are in
``nvu_fp_defs.vh``.

===================  ================================================================
Module               Contents
===================  ================================================================
``nvu_fp``           Window and noise bounds, despread pair tracking
``nvu_fp_chain``     One per chain: magnitude, peak, noise sum and window capture
``nvu_fp_mag``       Three-stage magnitude pipeline
``nvu_fp_search``    Thresholds, leading-edge search and result registers
===================  ================================================================

This form of the unit stops at tap resolution. Interpolation to 1/128 sample, PDoA and the STS
first path are later work, so ``fp_pdoa``, ``fp_sts_index``, ``fp_sts_valid`` and ``fp_attack``
are not ports of this form. Until that work is built, the top level drives the sequencer inputs
``fp_sts_index`` and ``fp_attack`` with zero.

The unit runs from ``clk`` and ``rst_n`` only and never stalls the despreader.

2 Ports
=======

The ports are listed below. Chain c of a per-chain vector is held in bit c, or in bits
``[c*9 +: 9]`` for ``cir_dsp_tap`` and ``[c*24 +: 24]`` for ``cir_dsp_i`` and ``cir_dsp_q``.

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
``cir_acc_count``       in   13     Symbols accumulated, from chain 0
``cfg_chain``           in   1      Chain whose CIR gives the first path
``cfg_cir_peak``        in   9      CIR_CFG.PEAK_TAP
``cfg_fp_noise``        in   8      FP_CFG.NOISE, unsigned Q4.4
``cfg_fp_peak``         in   8      FP_CFG.PEAK, unsigned Q0.8
``fp_done``             out  1      Results valid and the working buffers released, one cycle
``fp_index``            out  16     First path, tap x 128, fraction bits [6:0] zero
``fp_amp``              out  24     Magnitude at the first-path tap
``fp_peak``             out  24     Peak magnitude
``fp_noise``            out  24     Noise floor
``fp_acc_count``        out  13     ``cir_acc_count`` taken for the quality metrics
======================  ===  =====  ===========================================================

The ``cfg_*`` inputs must hold their values from two cycles before the first tap of a despread
to its ``fp_done``, because the window and noise bounds are registered from ``cfg_cir_peak``. The
active set satisfies this because it changes only at an operation start or a re-arm.

3 Operation
===========

3.1 Magnitude
-------------

Every tap is reduced to an unsigned 24-bit magnitude::

    m = max(abs(I), abs(Q)) + floor(min(abs(I), abs(Q)) / 2)

The absolute values are exact, so abs(-2^23) = 2^23, and the largest m is 12,582,912. The estimate
lies between 1.0 and 1.118 times the true modulus. Every figure of this document is computed from m.

3.2 Peak and noise floor
------------------------

The peak of a chain is the largest m over all taps of its despread, and its peak tap P is the
earliest tap that holds it. A CIR whose taps are all zero has P = 0.

The noise floor is the mean magnitude over the taps just ahead of the window. With the window
start W = PEAK_TAP - 24, the noise count is C = 2^k, the largest power of two that is not above
min(W, 128), and the noise taps are W - C to W - 1. The floor is::

    noise = floor(sum of m over the noise taps / C)

When W is zero or negative there are no noise taps and the floor is zero. For the reset value
PEAK_TAP = 32 the noise taps are 0 to 7. A PEAK_TAP of 152 or more gives the full count of 128.

3.3 Window
----------

Each chain captures the magnitudes of taps W to W + 31 (PEAK_TAP - 24 to PEAK_TAP + 7) into 32
window slots, slot s holding tap W + s. The window is cleared when tap 0 of a despread arrives, so
a slot whose tap is negative or not below the symbol length N holds zero. PEAK_TAP + 7 must be below
N for the window to be complete. The window lengths before and after PEAK_TAP allow a first path up
to 24 taps (about 48 ns) ahead of the coarse peak.

3.4 Leading-edge search
-----------------------

The search uses the chain selected by ``cfg_chain``. Two thresholds are formed from its figures::

    T_noise = floor(NOISE x noise / 16)
    T_peak  = floor(PEAK x peak / 256)

and T is the larger of the two. Slot s qualifies when both conditions below hold:

* m of slot s is greater than T, and
* its tap W + s is not above the peak tap P.

The first path is the tap of the lowest qualifying slot. When no slot qualifies, the first path is
the peak tap P and ``fp_amp`` is the peak. The search treats all 32 slots in parallel and takes the
same number of cycles for every frame.

The search runs forward from the window start because a first path well below the peak is often
separated from the peak by a dip below the thresholds. A search backward from the peak would stop
at that dip and report a later lobe. The forward search accepts the earliest crossing instead, and
only the noise threshold keeps it from starting on noise.

The second condition keeps the first path at or before the peak in every case. When P lies after
the window, every slot can qualify. When P lies before the window, no slot can qualify and the
first path is P.

A path 20 dB below the peak has a tap magnitude of about 0.1 of the peak. It can be found only when
PEAK is 25 (0.098) or lower and its tap also exceeds T_noise. The reset value PEAK = 64 (0.25) finds paths down to about
12 dB below the peak.

3.5 Results
-----------

The outputs are registered together and change only in the cycle of ``fp_done``. They hold their
values until the next ``fp_done`` and are zero after reset. The mapping to the result registers is
given below.

================  ==============  ================================================================
Output            Register        Value
================  ==============  ================================================================
``fp_index``      FP_INDEX        128 x first-path tap
``fp_amp``        FP_AMP          m of the first-path tap
``fp_peak``       PEAK_AMP        Peak magnitude of the selected chain
``fp_noise``      NOISE           Noise floor of the selected chain
``fp_acc_count``  ACC_COUNT       ``cir_acc_count`` in the cycle the search starts
================  ==============  ================================================================

The sequencer forms RX_TS from ``fp_index`` with the RMARKER, the residuals and the antenna delay.
A first path on PEAK_TAP therefore adds no offset to the RMARKER time.

3.6 Despread pair and publishing
--------------------------------

Both ``nvu_cir`` instances despread after every ``sfd_confirm``. A chain's despread is finished by
its ``cir_dsp_done``. When both chains have finished, the search starts, and ``fp_done`` follows
exactly ``NVU_FP_LATENCY`` = 10 cycles after the cycle of the later ``cir_dsp_done``. Both pulses
may fall in one cycle. ``fp_done`` is asserted exactly once per finished pair.

``fp_done`` goes to both ``nvu_cir`` instances and to ``nvu_seq``. Because the unit never reads
the result RAM, each ``nvu_cir`` publishes on ``fp_done`` the working buffer that its own
``cir_dsp_buf`` names, and the host window can switch without waiting for any access of this unit.

A tap 0 on a chain starts a new despread for that chain and reloads its peak, noise sum and
window. A chain that has finished must not deliver taps again before ``fp_done`` or an abort,
because the search reads the chain figures in place. The despreaders meet this rule because a new
accumulation takes hundreds of cycles.

4 Configuration
===============

The register fields used by the unit are given below.

====================  =================  ======  ===================================================
Field                 Bus                Reset   Use
====================  =================  ======  ===================================================
MODE.CHAIN            ``cfg_chain``      0       Chain searched and reported (also acquisition)
CIR_CFG.PEAK_TAP      ``cfg_cir_peak``   32      Window and noise taps
FP_CFG.NOISE          ``cfg_fp_noise``   48      Noise factor, unsigned Q4.4 (3.0)
FP_CFG.PEAK           ``cfg_fp_peak``    64      Peak fraction, unsigned Q0.8 (0.25)
====================  =================  ======  ===================================================

With NOISE at 3.0 a tap of Rayleigh noise crosses T_noise with a probability of about 10^-3, so
about 2% of frames start the search on noise over a full window. A NOISE of 4.0 lowers this to
about 4 x 10^-6 per tap.

5 Abort and reset
=================

``seq_abort`` clears every stream stage, the finished state of both chains and the search
pipeline. The unit is idle from the cycle after ``seq_abort``, well inside the bound of 7 cycles.
Taps and ``cir_dsp_done`` in the cycle of ``seq_abort`` are ignored, and no ``fp_done`` follows
for a pair interrupted by an abort. A ``fp_done`` already due in the cycle of ``seq_abort`` is
still asserted in that cycle. The result outputs keep their values.

``rst_n`` low clears every register, including the result outputs. The window and noise bounds
are registered from ``cfg_cir_peak`` again from the first cycle after reset, so the two-cycle rule
of section 2 also applies after reset.

6 Latencies
===========

The timing figures a testbench needs are summarised below, in cycles.

============================================================  ========
Item                                                          Value
============================================================  ========
Later ``cir_dsp_done`` to ``fp_done``                         10
``seq_abort`` to idle                                         1
============================================================  ========

The first path is therefore ready 10 cycles after the despreaders finish, which leaves nearly the
whole of the 1,800-cycle budget after the RMARKER to the despreaders.

7 Checker
=========

``dv/checkers/nvu_fp_chk.sv`` is bound to every ``nvu_fp`` and asserts the rules below.

* Whenever ``fp_done`` is high, ``fp_index`` divided by 128 is not above the peak tap of the
  selected chain, which the checker finds from the tap stream on its own. ``fp_peak`` equals that
  peak magnitude, ``fp_amp`` is not above it and bits [6:0] of ``fp_index`` are zero.
* ``fp_done`` is high exactly 10 cycles after the later ``cir_dsp_done`` of every pair not
  interrupted by an abort, and in no other cycle.
* No chain delivers a tap between its ``cir_dsp_done`` and the next ``fp_done`` or abort.
* Each ``cir_dsp_buf`` holds its value from the chain's ``cir_dsp_done`` to ``fp_done``.
* The unit is idle in the cycle after ``seq_abort``.
