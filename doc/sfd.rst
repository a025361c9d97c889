.. ============================================================================
.. sfd.rst : SFD detection and frame timing unit
.. ============================================================================

==================================
NVU-1 SFD Unit Specification
==================================

1 Design
========

``nvu_sfd`` locks onto the preamble after acquisition and gives the frame its timing reference.
After ``acq_detect`` it follows the correlator output of ``nvu_acq`` and captures, for every
preamble symbol, a window of 32 correlator outputs around the coarse peak. Once the coarse carrier
offset is loaded it adds the windows coherently into a template and asks ``nvu_cir`` to start
accumulating. Every window is projected onto the template. The first symbol whose projection falls
well below that of the preamble marks the preamble end, and template and CIR accumulation freeze
from the next symbol on. The following symbols are matched against the SFD table, either by
counting wrong ternary decisions or by a soft correlation of their projections. The frame timing
is committed after S-1 SFD symbols and confirmed or cancelled by the last one.

A detection can come from noise, so the unit checks it on the template a few symbols after the
template starts. A template passes when its strongest pair of adjacent taps stands well above the
noise of the template, leaves one group of taps of the window quiet and lies near the window centre.
A strong pair elsewhere in the window re-centres the unit on the stronger tap of that pair, and the
template and the CIR start again. A template without a strong pair is looked at once more after as
many symbols again, and only a second miss makes the unit ask ``nvu_seq`` to abandon the frame. The
preamble end and the SFD are sought only after the check has passed.

The unit works on the correlator stream only, so every time it reports is derived from
``acq_corr_cyc`` and the window position. It runs from ``clk`` and ``rst_n``, never stalls the
stream and contains no RAM. The template is held in flops and is read by ``nvu_dem`` for its rake
fingers.

``nvu_cir`` accumulates the delayed ``rfe`` stream, which runs ``NVU_RFE_DLY_CYC`` = 96 cycles
behind the stream that feeds ``nvu_acq`` (NVU-1 Receive Front-End Specification, section 2.8).
The unit places every CIR command against that delayed stream, so the CIR takes exactly the
symbols that the template takes, and the frame timing is known before the RMARKER sample reaches
the units that follow frame timing.

Port names and the cycle-tag convention are those of the NVU-1 Interface Specification, section 5.
The correlator output is defined in the NVU-1 Receive Front-End Specification, section 3, and the
CIR commands in the NVU-1 CIR Unit Specification, section 4.

2 Ports
=======

The ports are listed below. Lane vectors hold lane k at ``[k*W +: W]``.

======================  ===  =====  ==============================================================
Port                    Dir  Width  Description
======================  ===  =====  ==============================================================
``clk``                 in   1      Clock, 62.4 MHz
``rst_n``               in   1      Asynchronous reset, active low
``seq_phase``           in   4      Sequencer phase
``seq_abort``           in   1      Abort pulse
``acq_detect``          in   1      Preamble detected, one-cycle pulse
``acq_peak_time``       in   40     Time of the first sample of the peak slot
``acq_slot``            in   7      Peak slot, not used
``acq_corr_i``          in   96     Correlator I, 8 lanes x 12 bits
``acq_corr_q``          in   96     Correlator Q, same layout
``acq_corr_valid``      in   1      Correlator output valid
``acq_corr_cyc``        in   30     Cycle tag of the correlator output
``cfo_coarse_done``     in   1      Coarse carrier offset loaded, level
``cfo_slip``            in   1      Slip command, aligned with the ``rfe`` stream
``cfo_slip_dir``        in   1      0: REPEAT, 1: SKIP
``cfo_slip_lane``       in   3      First affected lane
``cfo_rate``            in   28     Drift rate, NVU-1 Offset Tracker Specification, section 7.1
``cfg_prf``             in   1      0: L = 4, 1: L = 2
``cfg_code_len``        in   1      0: Lc = 31, 1: Lc = 127
``cfg_sfd_len``         in   1      0: S = 8, 1: S = 16
``cfg_cir_peak``        in   9      CIR tap of the coarse peak
``cfg_sfd``             in   32     SFD_CFG, section 3
``cfg_det``             in   32     DET_CFG, section 3
``cfg_acq_m``           in   5      Acquisition round length M in symbols
``host_sfd_tbl``        in   32     SFD table, element j in bits [2j+1:2j]
``dem_tpl_addr``        in   5      Template read tap
``sfd_tpl_data``        out  48     Template tap, I in [23:0], Q in [47:24]
``sfd_acc_start``       out  1      Start a CIR accumulation, one cycle
``sfd_acc_time``        out  33     Sample time of tap 0 of the first CIR symbol
``sfd_acc_freeze``      out  1      Freeze the CIR from its next symbol, one cycle (section 8.2)
``sfd_acc_resume``      out  1      Resume the CIR from its next symbol, one cycle (section 8.2)
``sfd_commit``          out  1      Frame timing committed, one cycle
``sfd_confirm``         out  1      SFD confirmed, one cycle
``sfd_cancel``          out  1      Frame cancelled, one cycle
``sfd_rmarker``         out  40     RMARKER time at the ADC port, bits [6:0] zero
``sfd_rmarker_skip``    out  1      ``sfd_rmarker`` holds a SKIP at its own sample (section 7.3)
``sfd_proj_valid``      out  1      Projection valid, one cycle per symbol
``sfd_proj_i``          out  24     Projection, real part
``sfd_proj_q``          out  24     Projection, imaginary part
``sfd_proj_tpl``        out  1      The projection is onto the template (0: onto the previous window)
``sfd_acc_count``       out  13     Coherent symbol count of the CIR, section 8.3
``sfd_acc_on``          out  1      The delayed samples of the previous cycle entered the CIR,
                                    section 8.3
``sfd_acc_sym``         out  1      A CIR symbol starts in the delayed cycle, section 8.3
``sfd_acc_neg``         out  16     History of entered symbols with SFD element -1, section 8.3
``sfd_acc_zero``        out  16     History of entered symbols with SFD element 0, section 8.3
``sfd_acc_wt``          out  1      ``sfd_acc_neg`` and ``sfd_acc_zero`` valid, one cycle
``sfd_check_pend``      out  1      Detection check pending, level (section 5.4)
``sfd_check_pass``      out  1      Detection check passed, one cycle
``sfd_restart``         out  1      Re-centre, one cycle (section 5.5)
``sfd_abandon``         out  1      Abandon request to ``nvu_seq``, one cycle (section 5.6)
======================  ===  =====  ==============================================================

``cfg_*`` and ``host_sfd_tbl`` are sampled at ``acq_detect`` and must not change until the unit is
idle again. The symbol length N = Lc L follows from ``cfg_prf`` and ``cfg_code_len`` as the NVU-1
Air Format Specification gives it. The template address is driven by ``nvu_dem`` and therefore
carries its prefix.

3 Configuration
===============

Register SFD_CFG (0x088) holds the thresholds below. A zero in END, TERN or ARM selects the value
in the Default column, so the reset value 0 is a working setting.

=======  =======  ========  ==================================================================
Bits     Field    Default   Meaning
=======  =======  ========  ==================================================================
[7:0]    END      128       Preamble-end threshold, unsigned Q0.8 fraction of the preamble
                            projection
[15:8]   TERN     128       Symbol decision threshold, unsigned Q0.8, same scale
[19:16]  ERRS     0         Mismatches allowed among the first S-1 SFD decisions
[23:20]  ARM      8         Template symbols needed before the preamble-end test starts
[31:24]  SOFT     0         Soft commit threshold, unsigned Q0.8 of the preamble projection per
                            nonzero table element. 0 selects the mismatch count
=======  =======  ========  ==================================================================

SOFT selects the commit and confirm rules of section 7. With SOFT = 0 the unit counts mismatched
ternary decisions, and ERRS sets how many are allowed. With ERRS = 0 a single wrong decision loses
the frame. The table limits ERRS (section 7.4). The example tables of the NVU-1 Air Format
Specification allow ERRS up to 3 (S = 8) and up to 6 (S = 16), because the 8-symbol table matches
its first seven elements with 4 mismatches six symbols early and the 16-symbol table with 7
mismatches eleven symbols early.

With SOFT other than 0 the unit correlates the projections with the table and ERRS is not used.
This rule is the one to use at low peak-to-noise ratio. At the accuracy targets (30 dB
accumulated-CIR PNR with 64 preamble symbols, about 12 dB per symbol) the recommended setting is
SOFT = 96 (0.375) and END = 64 (0.25), with TERN, ERRS and ARM left at 0, that is SFD_CFG =
0x6000_0040. The lower END keeps noisy preamble symbols from opening false preamble ends, each of
which freezes the template for S-1 symbols.

Register DET_CFG (0x08C) sets the detection check of section 5.4. A zero field selects the value in
the Default column.

=======  =======  ========  ==================================================================
Bits     Field    Default   Meaning
=======  =======  ========  ==================================================================
[7:0]    FACTOR   131       Strongest pair of adjacent template taps against either noise
                            figure of one template tap, unsigned Q5.3 (131 is 16.375)
[15:8]   SYMS     7         Template symbols at the check. A value of 1 acts as 2, because a
                            template of one window has no scatter, and values above 64 act as 64
[31:16]  --       0         Reserved
=======  =======  ========  ==================================================================

The defaults are ``NVU_SFD_DET_FACTOR_DEF`` and ``NVU_SFD_DET_SYMS_DEF``. They come from the study
of section 5.4. A FACTOR of F asks the pair for F/8 times the noise power of one template tap,
taken as the smaller of the two figures of section 5.4, so the default of 16.375 sets the threshold
about 12.1 dB above that figure. The quiet-group bound of the check, a quarter of the pair, is
fixed. With SYMS at 7 or less the check passes before the preamble-end test arms at the default
ARM of 8, even at N = 62, so the check does not delay the preamble-end test of a detection that
passes the first look, which matters most in a 32-symbol preamble. Such a preamble at N = 62 with
ACQ_CFG M = 4 starts its template only a few symbols before the SFD (NVU-1 Receive Front-End
Specification, section 3.5), so the check and the preamble-end test come on SFD symbols, and the
SFD symbols before the preamble end is found enter the template.

The decisions and soft values of the symbols before the check passes are kept, and they enter the
sums of later tests. A frame is lost to the SFD timeout only when the decision of its commit
symbol u_s + S - 2 comes before the check passes.

4 Tracking window
=================

4.1 Position
------------

Correlator output lane k of the cycle tagged X is taken as the output for sample time 8X + k.
The coarse peak sample is p = ``acq_peak_time[39:7]``. Window tap t of a symbol holds the output
for sample time w + t, t = 0 to 31, where the window start w is kept as a 33-bit sample time. Tap
16 of the first window holds the coarse peak position moved by the lead g of section 4.3, so the
first window starts at p + g - 16 + k N for some k of at least 1. Tap 16 is called the coarse peak
position of the grid in the rest of this specification.

The window of one symbol is captured in the cycles tagged C+1 to C+4, where C = w[32:3]. In the
cycle tagged C+1+c the unit forms taps 8c to 8c+7 from lanes w[2:0] to 7 of the previous cycle
and lanes 0 to w[2:0]-1 of the current one. The next start is w + N, and no divider is needed
because the start is carried as a sample time and compared as a cycle tag.

After ``acq_detect`` the unit searches for the first window, one candidate per cycle, starting
with k = 1 in the second cycle after the detection. A candidate is taken when its C is at least the
``acq_corr_cyc`` of that cycle plus 2, otherwise N is added. The search ends within 12 cycles of
``acq_detect`` in every mode, because the peak slot lies in the symbol that has just passed.

The stream must stay valid while the unit tracks. A cycle without ``acq_corr_valid`` before the
SFD is confirmed returns the unit to idle (section 9).

4.2 Slips
---------

A slip command is aligned with the ``rfe`` stream, which runs ``NVU_ACQ_CORR_LAT`` = 68 cycles
ahead of the correlator output. The unit takes slips from the cycle after ``acq_detect`` until
``sfd_confirm``. It gives each slip the sample time s = 8 (``acq_corr_cyc`` + 68) +
``cfo_slip_lane`` of its arrival cycle and holds it until it applies. A slip moves by one sample
every window whose tap 16 lies at or after s, +1 for REPEAT and -1 for SKIP. Because the template
is held in window coordinates it moves with the window and its taps are never shifted. Slips are at
least 256 cycles apart, so one held slip is enough.

The CIR start and the RMARKER follow the same windows. A slip that arrives two or more cycles
before ``sfd_acc_start`` moves ``sfd_acc_time`` (section 8.1). A slip that arrives in the cycle
before ``sfd_acc_start`` while the start lies ahead of the undelayed stream, or later with s at or
before ``sfd_acc_time``, is dropped, because ``nvu_cir`` ignores it and the RMARKER must stay on
the CIR tap grid. A slip at or before the RMARKER moves ``sfd_rmarker``, and a SKIP at the
RMARKER's own sample also sets ``sfd_rmarker_skip`` (section 7.3).

``nvu_cir`` receives every slip ``NVU_RFE_DLY_CYC`` cycles after the unit, together with the
delayed samples it refers to. The unit applies the same delay wherever it models the CIR symbol
grid (section 8.3).

4.3 Drift lead
--------------

Between the detection round and the detection check the path moves against the window grid in
the direction of the drift, and the slips of ``nvu_cfo`` follow only part of that movement.
``acq_peak_time`` stands for the middle of the detection round, half a round before
``acq_detect``. No slip is issued from the coarse load to the capture of the accumulation
reference (NVU-1 Offset Tracker Specification, section 7.3), and while the template fills, the
residual moves up to a whole sample from its first value before the first slip. At 430 ppm,
N = 508 and M = 4 this adds up to about 1.3 samples at the check. The first window is therefore
placed ahead by the lead g::

   span = (M + 7) N + 192                                              (1/16 cycle)
   g    = clamp(((cfo_rate >>> 8) x span + 2^22) >>> 23, -7, 7)

which is the drift at ``cfo_rate`` over (M + 7) N / 16 + 12 cycles rounded to whole samples. M
is ``cfg_acq_m`` and N the symbol length of ``cfg_prf`` and ``cfg_code_len``. The span covers half
the detection round, the cycles from the detection to the first template window and half of a
template of 7 symbols. The unit forms g continuously and takes it at ``acq_detect``, when
``cfo_rate`` still holds the rate of NCO_INIT. g is 0 for every NCO_INIT within +-80 ppm in every
mode, so it acts only on a preloaded offset, whose drift it removes to within that of the
remaining +-50 ppm. A re-centre places the grid by the template peak and takes no lead.

5 Template and projection
=========================

5.1 Template
------------

Window u is the complex vector w_u[t] = ``acq_corr_i`` + j ``acq_corr_q`` for taps t = 0 to 31.
The template T holds 32 complex taps of 18 bits per part. Every window updates it in one of the
four ways below. The mode is chosen three cycles after the window end cycle (section 10), from the
state left by the decision of the previous symbol.

==========  ================================  ===============================================
Mode        Chosen when                       Update
==========  ================================  ===============================================
DIFF        ``cfo_coarse_done`` has not been  T = w_u, the template count n is 1
            seen high
FIRST       ``cfo_coarse_done`` is high and   T = w_u, n = 1, the template starts with this
            the template has not started      symbol and the CIR start search begins
ADD         the template has started, is not  T = T + w_u, n = n + 1
            frozen and n < 64
HOLD        otherwise                         none
==========  ================================  ===============================================

A frozen template is one whose preamble end has been seen and not yet resumed. Only a re-centre
(section 5.5) starts the template again within a frame. Drift never does, because the slips of
``nvu_cfo`` keep every window within about half a sample of its centre (NVU-1 Offset Tracker
Specification, section 7.3). The cap of ``NVU_SFD_TPL_MAX`` = 64 symbols keeps T within 18 bits. Note that the template keeps its last
contents when the unit goes idle and is overwritten by the next FIRST or DIFF update.

5.2 Projection
--------------

Window u is projected onto the template as it stands before the update by window u::

   P_u = sum over t of conj(T[t]) w_u[t]                   (36 bits per part)

The sum runs over taps 0 to 31 when T holds the template. When it holds only the previous window
(a DIFF projection), it runs over taps ``NVU_SFD_DIFF_LO`` = 14 to ``NVU_SFD_DIFF_HI`` = 21, the
eight taps centred on the peak slot at L = 4, and the products of the other taps are taken as 0.
Those taps hold little of the signal before the coarse word is loaded, while their noise products
would enter the coarse estimate of ``nvu_cfo`` in full. With 31-chip codes at the accuracy targets
they raise its RMS error by about three quarters at N = 62 and by a third at N = 124 (NVU-1 Offset
Tracker Specification, section 7.1).

The template energy ``E = sum over t of |T[t]|^2`` (41 bits) is kept alongside T. It is updated
exactly, without squaring the template, to ``E + 2 Re(P_u) + |w_u|^2`` for ADD and to ``|w_u|^2``
for DIFF and FIRST, where::

   |w_u|^2 = sum over t of ( Re(w_u[t])^2 + Im(w_u[t])^2 )                    (29 bits)

The window power sum Q, the sum of ``|w_u|^2`` over the windows of the template (35 bits), is kept
beside E for the detection check of section 5.4. It is set to ``|w_u|^2`` for DIFF and FIRST and to
``Q + |w_u|^2`` for ADD. HOLD leaves n, E and Q unchanged, and a detection, a re-centre, an abandon
or the return to idle sets all three to 0.

``sfd_proj_valid`` is set for one cycle for every window captured while n is at least 1, with::

   sfd_proj_i = sat24(Re(P_u) >>> 8)
   sfd_proj_q = sat24(Im(P_u) >>> 8)

``sfd_proj_tpl`` is set when T held the template, and is clear when it held only the previous
window (DIFF). The DIFF projections are the products of successive windows that ``nvu_cfo`` uses
for its coarse estimate. Projections stop with ``sfd_confirm``, except that one window already
captured can still give a projection after it.

5.3 Symbol decision
-------------------

With n and E taken before the update by window u, the decision variable and thresholds are::

   z_u  = 256 n Re(P_u)
   A    = END x E
   B    = TERN x E

where END and TERN are the SFD_CFG values after default substitution. For a clean preamble
z_u/E is close to 256 because Re(P_u) approaches E/n. The ternary decision is d_u = +1 when
z_u > B, -1 when z_u < -B and 0 otherwise.

The soft rule of section 7 works on the soft value y_u = n Re(P_u), a signed 43-bit integer, so
z_u = 256 y_u. Every comparison in this section and in section 7 is made on exact integers,
without rounding or saturation.

5.4 Detection check
-------------------

Every accepted detection is checked once on the template, and again after each re-centre. The
check window is the window whose update brings the template count n to D, where D is DET_CFG.SYMS
after default substitution and limited to 2 to 64. With T, n, E and Q taken after the update by the
check window, the unit forms the figures below::

   p_t  = Re(T[t])^2 + Im(T[t])^2                        t = 0 to 31    (36 bits)
   S    = max over t = 0 to 30 of ( p_t + p_(t+1) )                     (37 bits)
   t_s  = the lowest t for which p_t + p_(t+1) = S
   t_p  = t_s + 1 when p_(t_s+1) > p_(t_s), otherwise t_s
   G    = min over k = 0 to 7 of ( p_4k + p_(4k+1) + p_(4k+2) + p_(4k+3) )  (38 bits)
   V    = n Q - E                                                       (42 bits)

and finds a path when S is not zero, the pair passes either noise test and the weakest group of
four taps is quiet::

   256 (n - 1) S >= F V                                          (scatter test)
   240 S         >= F (E - S)                                    (other-taps test)
   4 G           <= S                                            (quiet group)

where F is DET_CFG.FACTOR after default substitution and 4 is ``NVU_SFD_DET_QUIET``. Every
comparison is made on exact integers.

The two noise tests measure the pair against two estimates of the noise power of one template tap,
V / (32 (n - 1)) and (E - S) / 30, and pass when the pair is at least F/8 times either of them,
that is the smaller one. V equals the sum over the taps t and over the pairs of windows u < v of
``|w_u[t] - w_v[t]|^2``, the scatter of the windows about their mean, and is never negative. A path
that stays in place is the same in every window and cancels, so V holds no power of the channel's
paths, however many share the window. It does hold every change between windows. In a short
preamble the template starts a few symbols before the SFD (section 3), and SFD symbols of polarity
-1 and 0 then enter the check window, cancel part of the template and raise V far above the noise.
The other 30 taps hold no such change on a line-of-sight channel but do hold the other paths of a
multipath channel. Each estimate is therefore high in the case where the other is right, and the
smaller one follows the noise in both. A template of one window has no scatter, which is why D is
at least 2.

The groups of the quiet test are the eight aligned groups of four taps, one per scan step, and G
is the power of the weakest of them. The test is needed because V cancels everything that is the
same in every window, not only the paths in it. A detection a few code slots ahead of the preamble
places the window just before the real path, and the template then holds the steady code
sidelobes of that path, spread over the whole window. Such a template passes the scatter test
(S = 1,366, E = 11,288 and V = 10,174 at n = 7 in a frame of ``e2e_decoy_n62``), but its
sidelobes fill every group, with G from 0.52 to 1.18 S in the looks of ``e2e_decoy_n62`` that pass
the scatter test. Paths that lie within about 16 samples of each other, with the pair near tap 16,
leave a group at one end of the window that holds only noise and pulse tails, however many paths
share the window and however much of E they hold. A channel whose comparable paths fill every
group of the window is turned away like a sidelobe template. The test does not measure the pair
against E, so a pair that holds as little as 0.15 of E, as at the first looks of the six- and
seven-path templates of the study below, passes it.

Near the noise threshold a group that holds only noise carries about four tap powers of noise
against a pair of F/8, about 16, tap powers, so G grows towards S/4 as a template approaches the
threshold of the noise tests. The study below runs at 30 dB PNR and does not reach that region
for the long preambles.

A path that falls between two taps shares its power between them, so the pair holds nearly all of it
wherever the path lies, while the strongest tap alone can hold less than half. The position t_p is
the stronger tap of that pair, because a weaker path that stays on one tap can outweigh each tap of
a stronger path split between two, and a re-centre on the strongest single tap would then place the
RMARKER on the weaker path. On a line-of-sight path t_p is the strongest single tap. The taps 0 and
31 pair only with their inner neighbours. The unit scans the template in eight steps of four taps,
and the pair across a step boundary takes the last tap of the previous step.

When the first look finds no path and D is at most 32, the check takes a second look, by the same
tests. It is made on the first window that brings n to 2D or more among the windows whose update
mode is chosen 16 or more cycles after the window end cycle of the first look. That window brings n
to 2D in every mode. Nothing is output after the first look, and the template, the CIR and the
histories carry on. When D is above 32, or the second look also finds no path, the unit abandons. A
genuine template gains about 3 dB of peak against noise from the doubled length, while the peak of a
noise template does not grow. This keeps weak frames (9 dB per symbol) that miss the first look by
noise alone. A path found off centre by either look re-centres at once.

The defaults come from the model study ``dv/model/tests/sfd_det_check.py``, run as
``sfd_det_check.py 2000 --noise 4000 --jobs 3`` (25 minutes on three cores). Its frames run through
the model of the receive chain at the 30 dB PNR of the figure runs and the acquisition CFAR factor
of 1.625, with a random fractional delay and an offset up to 40 ppm, and their templates are kept
after each of the first 16 symbols. Each symbol length (N = 62, 124, 254 and 508) runs 4,000 forced
noise detections and the channels of the table below, whose amplitudes are given against the
strongest path. The short-preamble channels run at N = 62 only.

=================  ======================================================================  ======
Channel            Paths                                                                   Frames
=================  ======================================================================  ======
Line of sight      One path                                                                2,000
Multipath          The multipath channel of the testbench: a first path 3 to 6 dB below    2,000
                   the strongest and up to two more paths of 0.2 to 0.5, all within 16
                   samples of the strongest
Fixed              0.6, 1.0 and 0.5 at 0, 8.599 and 15.241 samples, with fixed phases      500
(a)                0.796, 1.0 and 0.846 at 0, 5.607 and 15.928 samples, the strongest      500
                   half a sample between two taps at the check
(b)                0.580, 0.852, 0.855 and 1.0 at 0, 3.884, 6.385 and 11.628 samples       500
(c)                0.817, 0.720, 1.0 and 0.651 at 0, 4.400, 7.203 and 9.797 samples        500
(d)                1.000, 0.865, 0.749, 0.954, 0.863 and 0.789 at 0, 2.413, 5.132, 7.291,  500
                   10.319 and 15.501 samples, the strongest half a sample between two
                   taps at the check
(e)                0.693, 0.807, 0.689, 0.801, 1.000, 0.725 and 0.885 at 0, 2.142, 4.525,  500
                   7.300, 9.674, 11.725 and 14.769 samples, the strongest half a sample
                   between two taps at the check
Random comparable  2 to 4 paths within 16 samples and at least 2 samples apart, the        2,000
                   first at 0.5 to 0.9 when it is not the strongest and the others at
                   0.3 to 0.9
Random 5 to 7      5 to 7 paths within 16 samples and at least 2 samples apart, each at    2,000
                   0.6 to 1.0
Short preamble     One path at N = 62, the template starting 3, 4, 5 or 6 symbols before   2,000
                   the SFD
Short, bench       As the short preamble, at the noise of ``range_short_n62_p32_s12``      2,000
                   (a noise sigma of 4.8 against 10.5)
Decoy              One path 20 dB above the noise of the other channels, the detection     500
                   moved 20 to 64 samples (whole slots) ahead of the path, so that the
                   window ends before the path and its pulse
=================  ======================================================================  ======

Every channel other than the fixed one takes random path phases, and every channel other than (a),
(d) and (e) places its strongest path at a random fraction of a sample. In channels (a) to (e) the
other paths together hold more power than the strongest. The short-preamble frames use ACQ_CFG
M = 4 and the example 8-symbol SFD table of the NVU-1 Air Format Specification, appendix A.1, and a
quarter of them start the template at each of the four distances, so the first look holds 4, 3, 2
or 1 SFD symbols and the second look the whole SFD. The model starts the template of a 32-symbol
preamble at symbol 30 to 37, so each such frame first runs with a long preamble to find the start
of its template and then runs the same draws with the SFD placed that many symbols later. A
detection counts as genuine when a path lies within taps 16 - L to 16 + 2L of its first window.
The decoy frames are not genuine detections and are counted apart.

FACTOR 131 is the lowest value at which the noise templates find a path at either look in no more
than 16 of 16,000, a rate of 1e-3. The table below gives the noise templates that find a path,
pooled over the symbol lengths, for the check and for each of its noise tests alone with the quiet
group.

======  ==================  ==================  ==================
FACTOR  Either test,        Scatter test,       Other-taps test,
        first / either      first / either      first / either
        look                look                look
======  ==================  ==================  ==================
110     69 / 131            9 / 13              64 / 125
124     22 / 41             1 / 2               22 / 40
127     13 / 29             0 / 0               13 / 29
130     6 / 17              0 / 0               6 / 17
131     6 / 16              0 / 0               6 / 16
132     5 / 15              0 / 0               5 / 15
======  ==================  ==================  ==================

From FACTOR 127 up the scatter test passes no noise template, so the noise rate of the check is
that of the other-taps test. The quiet group turns away none of the noise templates that the noise
tests pass from FACTOR 120 up, so at 131 the rate equals that of the former check with the share
floor. At the default 3, 4, 5 and 4 of 4,000 noise templates find a path at N = 62, 124, 254 and
508.

The table below gives the results at the defaults, SYMS 7 with the second look at 14, over all
symbol lengths. For comparison it also gives the former check, the same noise tests with the share
floor 5 S >= E in place of the quiet group, at the same FACTOR. A t_p counts as off the strongest
path when it lies more than one tap from that path at a first look that finds a path.

===================================================  ================  ================
Templates at SYMS 7 and the second look,             Check,            Former,
all symbol lengths                                   F 131             F 131
===================================================  ================  ================
Noise, path at the first look                        6 of 16,000       6 of 16,000
Noise, path at either look                           16 of 16,000      16 of 16,000
Line of sight, no path at either look                1 of 7,915        1 of 7,915
Line of sight, second look needed                    0 of 7,915        0 of 7,915
Line of sight, t_p off the path                      0 of 7,915        0 of 7,915
Multipath, no path at either look                    2 of 7,921        2 of 7,921
Multipath, second look needed                        0 of 7,921        0 of 7,921
Multipath, t_p off the strongest path                53 of 7,921       53 of 7,921
Fixed, no path at either look                        0 of 1,978        0 of 1,978
Fixed, second look needed                            0 of 1,978        0 of 1,978
Fixed, t_p off the strongest path                    1 of 1,978        1 of 1,978
(a), no path at either look                          0 of 1,983        0 of 1,983
(a), second look needed                              0 of 1,983        0 of 1,983
(a), t_p off the strongest path                      728 of 1,983      728 of 1,983
(b), no path at either look                          0 of 1,984        0 of 1,984
(b), second look needed                              0 of 1,984        0 of 1,984
(b), t_p off the strongest path                      442 of 1,984      442 of 1,984
(c), no path at either look                          0 of 1,973        0 of 1,973
(c), second look needed                              0 of 1,973        0 of 1,973
(c), t_p off the strongest path                      103 of 1,973      103 of 1,973
(d), no path at either look                          0 of 1,980        348 of 1,980
(d), second look needed                              0 of 1,980        163 of 1,980
(d), t_p off the strongest path                      1,695 of 1,980    1,277 of 1,980
(e), no path at either look                          1 of 1,978        1,201 of 1,978
(e), second look needed                              0 of 1,978        178 of 1,978
(e), t_p off the strongest path                      894 of 1,978      191 of 1,978
Random comparable, no path at either look            0 of 7,902        0 of 7,902
Random comparable, second look needed                0 of 7,902        0 of 7,902
Random comparable, t_p off the strongest path        384 of 7,902      384 of 7,902
Random 5 to 7, no path at either look                3 of 7,915        806 of 7,915
Random 5 to 7, second look needed                    0 of 7,915        332 of 7,915
Random 5 to 7, t_p off the strongest path            3,134 of 7,915    2,460 of 7,915
Short preamble, no path at either look               397 of 1,981      397 of 1,981
Short preamble, second look needed                   4 of 1,981        4 of 1,981
Short preamble, t_p off the path                     1 of 1,981        1 of 1,981
Short, bench, no path at either look                 0 of 1,978        0 of 1,978
Short, bench, second look needed                     0 of 1,978        0 of 1,978
Short, bench, t_p off the path                       0 of 1,978        0 of 1,978
===================================================  ================  ================

The former check fails a genuine template whose pair holds less than a fifth of E, as the first
looks of channels (d), (e) and many of the random channels of 5 to 7 paths do. The noise tests
alone, without the quiet group, give the same figures as the check on every channel of the table,
so at 30 dB PNR the quiet group costs no genuine template. The seven genuine long-preamble
detections without a path, one on line of sight, two on multipath, one on channel (e) and three on
random channels of 5 to 7 paths, all at N = 254, have coarse words 80 to 164 ppm off the offset,
so their templates hold no path and every statistic of the study loses them.

The short-preamble templates without a path at either look are given below by the SFD symbols in
the first look, at FACTOR 131, each test with the quiet group. The net path of a look adds the
table elements of its windows, a preamble window counting +1.

=====================  ==========  ======  ============  ===============  ============
SFD symbols in the     Net path    Frames  Scatter       Other-taps       Either
first look                                 test          test             test
=====================  ==========  ======  ============  ===============  ============
4                      2 of 7      495     486           194              194
3                      2 of 7      493     476           203              203
2                      4 of 7      496     0             0                0
1                      5 of 7      497     0             0                0
=====================  ==========  ======  ============  ===============  ============

With 3 or 4 SFD symbols in the first look the check windows hold a net path of only 2 windows of
7. The check and the former check lose about 40 % of these templates, and the scatter test alone
nearly all of them. A second look cannot keep a frame whose first look holds SFD symbols, because
the decision of its commit symbol u_s + S - 2 comes before that verdict (section 3). At the noise
of the bench the check loses none of the 1,978 short-preamble templates, while the scatter test
loses 421 of 495 with 4 and 391 of 496 with 3 SFD symbols in the first look.

With 2 SFD symbols in the first look, the case of the frame hunt12 of ``range_short_n62_p32_s12``,
every template of the study also passes the scatter test. The testbench frame reaches V = 14.4 S
(S = 71,797, E = 108,451 and V = 1,033,326 at n = 7) and passes by the other-taps test alone. That
difference between the model and the testbench is not traced.

The weakest margins among the genuine templates whose coarse word lies within 20 ppm of the offset
are given below in dB, at the better of the two looks. The margin of a test is its left side over
its right side. That of the noise tests is the larger margin of the two, that of the quiet group
is S over 4 G, and that of the former share floor is 5 S over E.

======================  ================  ================  ================
Channel                 Noise tests,      Quiet group       Former share
                        F 131                               floor
======================  ================  ================  ================
Line of sight           +7.6              +10.0             +5.7
Multipath               +4.4              +8.2              +1.9
Fixed                   +7.6              +9.6              +3.2
(a)                     +7.5              +9.3              +1.9
(b)                     +8.3              +8.8              +1.3
(c)                     +9.4              +9.9              +1.3
(d)                     +10.0             +8.0              -0.5
(e)                     +9.1              +7.2              -1.0
Random comparable       +6.5              +8.8              +1.2
Random 5 to 7           +7.5              +7.5              -1.1
Short, 1 SFD symbol     +3.9              +6.6              +4.5
Short, 2 SFD symbols    +2.4              +4.5              +3.9
Short, 3 SFD symbols    -5.1              -1.7              -1.4
Short, 4 SFD symbols    -4.3              -2.8              -0.7
Short, bench, 1         +8.3              +12.1             +6.0
Short, bench, 2         +7.7              +10.5             +5.8
Short, bench, 3         +1.5              +4.1              +3.4
Short, bench, 4         +2.2              +4.4              +3.7
======================  ================  ================  ================

On the long preambles G is at most 0.048 S at the better look. Of the short-preamble templates
that pass the noise tests, 586 stand less than 3 dB above FACTOR 131, and the quiet group turns
none of them away, with G at most 0.18 S (a margin of 1.4 dB).

The decoy frames give the false detections that the quiet group is there for. The table below
gives, by symbol length, the decoy templates that find a path at either look and, of them, those
whose finding look has t_p in the pass window and so passes at once. A decoy that finds a path off
centre re-centres on a sidelobe pair, and the study does not follow it further.

====  ======  =================  =================  =================
N     Frames  Check, F 131       Former, F 131      Noise tests alone
====  ======  =================  =================  =================
62    500     38 / 4             37 / 2             393 / 53
124   499     275 / 72           318 / 90           365 / 95
254   492     2 / 0              2 / 0              2 / 0
508   500     3 / 1              3 / 1              3 / 1
====  ======  =================  =================  =================

At N = 62 the quiet group turns away 355 of the 393 decoys that the noise tests pass, about as many
as the share floor. At N = 124 the templates of these decoys hold one pair that stands out of a low
floor of sidelobes and noise, so the template looks like a weak line of sight. G is then as small as
in a genuine template (0.02 to 0.25 S at the first looks that find a path) and the pair holds 0.16
to 0.45 of E. The check finds a path in 275 of 499 such decoys, 72 of them centred, and the former
check in 318, 90 centred. No rule on the template alone separates these decoys from a genuine path,
so they are a limit of the check.

The verdict follows from the table below, where L is the spreading factor and R counts the
re-centres since the detection.

==========================================  ===============  ==================================
Template                                    Verdict          Output
==========================================  ===============  ==================================
Path found, t_p within 16 - L/2 to 16+3L/2  Pass             ``sfd_check_pass``
Path found elsewhere, R below the limit     Re-centre        ``sfd_restart``
Path found elsewhere, R at the limit        Abandon          ``sfd_abandon``
No path at the first look, D <= 32          Second look      none
No path at the second look, or D > 32       Abandon          ``sfd_abandon``
==========================================  ===============  ==================================

The pass window holds 2L + 1 taps, from L/2 taps before the peak slot to L/2 taps after the tap
that follows it, because a path anywhere in the slot can put its strongest tap one tap past the
slot. The output is set for one cycle, 16 cycles after the window end cycle of the window of the
look that gives it. With ``NVU_SFD_RECENTRE_MAX`` = 1 a second off-centre peak abandons the frame,
because a genuine path lands within one sample of tap 16 after a re-centre.

Paths of comparable strength are the exception. The strongest pair can then lie on a path other than
the strongest, because the pair of each path depends on its fraction of a sample and on the phases
of the paths next to it. The position t_p follows that pair. The results of the study count such
first looks as t_p off the strongest path, 37 % of the templates of channel (a), 22 % of channel
(b), 86 % of channel (d), 45 % of channel (e) and 40 % of the random channels of 5 to 7 paths. The
former check shows fewer on (d), (e) and the random channels of 5 to 7 paths only because it finds
fewer paths at the first look. The look
passes when t_p lies in the pass window and re-centres on it otherwise, so the RMARKER and the CIR
can be placed on a path several samples from the strongest. RX_TS is not affected, because the
first path is measured in the CIR from the RMARKER (section 7.3). When the look after a re-centre
finds the pair off centre again, the detection is abandoned and the hunt restarts.

``sfd_check_pend`` is high from the cycle after an accepted ``acq_detect`` up to and including the
cycle of ``sfd_check_pass`` or ``sfd_abandon``, and low whenever the unit is idle. A re-centre
leaves it high, and so does a second look. While the check has not passed, the preamble-end test
of section 6 and the commit test of section 7.1 are not run. A decision is tested only when its
cycle, 8 cycles after the window end cycle, comes after the cycle of ``sfd_check_pass``. At
N = 62 the window after that of the passing look ends 7 or 8 cycles after it, so its decision is
never tested. At the other symbol lengths the first tested decision is that of the next window.

5.5 Re-centre
-------------

A re-centre moves the window grid so that the template peak becomes tap 16, and starts the
template, the CIR and the symbol histories again. In the cycle R of ``sfd_restart`` the unit does
the following.

* It drops every window whose capture has started by cycle R and whose projection has not been
  issued by then. Such a window gives no projection, no decision and no template update. At
  N = 62 the window after that of the deciding look has issued its projection before cycle R, and
  that projection stands. ``nvu_cfo`` drops it with the rest of its state on ``sfd_restart``.
* It moves the grid. The candidate is w + t_p - 16, where w is the start of the next window as the
  tracker holds it after cycle R, with the slips applied to it up to cycle R. From cycle R+2 on the
  candidate is tested once per cycle as in the first-window search of section 4.1: it is taken when
  its bits [32:3] are at least ``acq_corr_cyc`` + 2, otherwise N is added. A held slip stays held
  and moves the windows of the new grid by the rule of section 4.2.
* It clears the template state, so the first window of the new grid takes the FIRST update (DIFF
  while ``cfo_coarse_done`` is low) and a new CIR start search follows it (section 8.1). The
  template count n is then 0, so that window gives no projection and no decision, as the first
  window after a detection does.
* It ends the CIR accumulation of the frame without ``sfd_cancel``. The command queue and the
  accumulation replay of section 8.3 are emptied, no CIR command is issued from cycle R until the
  new ``sfd_acc_start``, and ``nvu_cir`` drops its accumulation on ``sfd_restart``.
* It clears the decision and soft value histories, so the tests of sections 6 and 7 count their
  symbols from the new grid on.

The symbol index keeps counting across a re-centre. The slips received before it keep their place
in the CIR start rules of section 8.1, because they are part of the sample stream. ``nvu_cfo``
keeps its NCO word and restarts its slips, residuals and fit on ``sfd_restart``.

5.6 Abandon
-----------

In the cycle after ``sfd_abandon`` the unit stops tracking and issues no further command, projection
or event. It then waits for ``nvu_seq``: ``seq_abort`` returns it to idle, and a phase exit returns
it to idle with ``sfd_cancel`` when an accumulation is open (section 9). A new detection is accepted
only from idle. ``nvu_seq`` decides whether the abandon is taken, and a taken abandon begins with
``seq_abort`` (NVU-1 Sequencer Specification, section 4.5).

6 Preamble end
==============

The preamble-end test runs on every window u for which all of the following hold: the detection
check has passed (section 5.4), the template has started, it is not frozen, n is at least ARM, and
``sfd_acc_start`` has been issued. Symbol u is the preamble end when z_u < A.

At the preamble end the unit freezes the template from symbol u+1 on, issues ``sfd_acc_freeze``,
and takes u as SFD symbol j0, the index of the first element of the SFD table that is not +1. The
SFD therefore starts at u_s = u - j0. A table whose first S-1 elements are all +1 cannot be
detected, and the SFD timeout of the sequencer then ends the frame. With the example tables of the
NVU-1 Air Format Specification j0 = 0.

7 SFD detection
===============

7.1 Commit
----------

The table is matched on every symbol c once the detection check has passed and the CIR
accumulation has started, whether or not a preamble end is open. The test needs at least S-1
decisions since the first window of the grid, that of the detection or of the latest re-centre,
and a table whose first S-1 elements are all +1 never passes. Table elements 2'b10 are taken
as 0 throughout. Symbol c - S + 2 + j is compared with element s_j for j = 0 to S-2 by one of the
two rules below.

With SOFT = 0 the unit counts the mismatches between d_(c-S+2+j) and s_j. The test passes when the
count does not exceed ERRS.

With SOFT other than 0 the unit forms, for each j, a term from the soft value y of symbol
c - S + 2 + j::

   m_j = s_j y     when s_j is +1 or -1
   m_j = -|y|      when s_j is 0

   Y_c = sum over j = 0 .. S-2 of m_j                      (48 bits, signed)

The test passes when::

   256 Y_c >= SOFT x K x E

where K is the number of elements among s_0 to s_{S-2} that are not 0, and E is the template
energy that the decision of symbol c uses (section 5.3). Y_c is formed on every decision, and the
confirm test of section 7.2 uses the sums of the decisions on either side of the commit. The soft
test also needs S symbols, the S-1 of the sum and the one before them, to have been projected onto
the template (``sfd_proj_tpl`` set) since the latest FIRST update, so that neither Y_c nor Y_(c-1)
holds a window of the coarse estimate. Those windows do not scale with E.

A zero element subtracts the magnitude of its projection, because a window that is shifted
against the SFD puts a preamble or SFD symbol where the table holds 0. With equal terms and the
example tables, every window that holds preamble symbols then scores at most 0 against K, and a
clean preamble scores -3 (S = 8) or -5 (S = 16). Note that each term keeps the n and E of its own
symbol. After the preamble end these no longer change, so the sum is then in the scale of E.

That bound holds only while the projections keep the polarity of the template. A frame whose
coarse offset error lies beyond the pull-in range can settle half a turn off the template (NVU-1
Offset Tracker Specification, section 7.1), and every term then changes sign. With the example table of 8 symbols the window three symbols
before the SFD scores +4 against K = 5 and the window three symbols after it scores +2, while the
true window scores -5, so both pass the commit test at SOFT = 96. The confirm tests of section 7.2
cancel such a commit, because its confirm symbol carries SFD element 0 or no signal and the symbol
before it is turned. The test
``sfd_inverted_commit`` runs the tracker model on the correlator windows of two such frames,
generated by the model of the receive chain with the loop closed, and on a noise-free inverted
stream.

If the test passes, symbol c is taken as SFD symbol S-2, so u_s = c - S + 2, and the frame timing
is committed: ``sfd_commit`` is set for one cycle and ``sfd_rmarker`` takes the RMARKER time in
the same cycle. Both rules decide in the same cycle, so the latencies of section 10 hold for
either.

A preamble end at symbol u that has not led to a commit by the decision of symbol u_s + S - 2,
with u_s = u - j0, was false. The unit then issues ``sfd_acc_resume``, the template resumes from
symbol u_s + S - 1, and the preamble-end test starts again with that symbol. When the preamble end
and a failed preamble end fall on the same symbol, neither ``sfd_acc_freeze`` nor
``sfd_acc_resume`` is issued.

The match runs on every symbol because a preamble symbol whose projection falls below the END
threshold in noise opens a false preamble end, and the true SFD can start before that false one
has failed. A commit can therefore follow a preamble end other than the one that opened the SFD, or
come while no preamble end is open. In the latter case template and CIR have taken the SFD
symbols so far, and the accumulation count accounts for them (section 8.3).

7.2 Confirm
-----------

The verdict on a commit at symbol c = u_s + S - 2 is given on the decision of the last symbol
u_s + S - 1, so the latencies of section 10 hold for every table. It rests on the last nonzero
element of the table, s_h, where h is the highest j with s_j other than 0, and never on an element
0. Symbol u_s + h is the confirm symbol. When the table ends in 0 it lies among the commit symbols,
and the last symbol must then also have the decision d = 0 under either rule. That symbol cannot
confirm a frame, but a pulse where the table holds 0 cancels it.

With SOFT = 0 the frame is confirmed when the decision of the confirm symbol equals s_h.

With SOFT other than 0 the frame is confirmed when all four tests below hold::

   256 s_h y_h          >= NVU_SFD_CONF_FRAC x E_c
   256 y_p              >= NVU_SFD_PRE_FRAC x E_c
   256 (Y_c - Y_(c-1))  >= NVU_SFD_ALIGN_GAP x E_c
   256 (Y_c - Y_(c+1))  >= NVU_SFD_ALIGN_GAP x E_c

Here y_h is the soft value of the confirm symbol and y_p that of symbol u_s - 1, the preamble
symbol before the SFD (section 5.3). E_c is the energy that the decision of symbol c used, and
Y_(c-1), Y_c and Y_(c+1) are the sums of section 7.1 formed on the decisions of symbols c-1, c and
c+1. Y_(c-1) and Y_(c+1) match the table one symbol early and one symbol late over the same
elements s_0 to s_{S-2}, and both use only symbols decided by the verdict. The constants are
``NVU_SFD_CONF_FRAC`` = 32 (0.125), ``NVU_SFD_PRE_FRAC`` = 64 (0.25) and ``NVU_SFD_ALIGN_GAP`` =
512 (2.0), all unsigned Q.8.

The soft value carries the template count n, so a clean symbol gives s_h y_h close to E at every
template length. The first test only asks for 0.125 of that, because a single symbol at 9 dB per
symbol has a noise spread of about a quarter of E, and a fraction of 0.375 lost about 1 % of such
frames. Its role is to cancel a confirm symbol that holds no signal, which scores 0 on a clean
stream. The third and fourth tests reject a commit one symbol early or late, which the first test
alone passes when the table ends in two equal elements. A clean stream with the example tables is
8 or more symbol energies ahead of both neighbours (section 7.4), so the gap of 2 leaves a wide
noise margin. The second test rejects a commit on projections turned against the template, where
the symbol before the committed SFD is a turned preamble symbol and projects near -E. A sign test
alone is not enough: on the stored case of a frame whose projections turn over the SFD at N = 124,
a commit three symbols after the SFD passes the other tests with y_p = +0.116 E. A quarter of E
cancels that commit and, at three noise spreads below E at 9 dB per symbol, costs about 0.1 % of
genuine frames.

On a confirmation ``sfd_confirm`` is set for one cycle and the unit stops tracking. Otherwise
``sfd_cancel`` is set for one cycle and the unit returns to idle. Each frame therefore gives at most
one of ``sfd_confirm`` and ``sfd_cancel``, and never without a ``sfd_commit`` before it.

7.3 RMARKER
-----------

The RMARKER is the first sample after the last SFD symbol. ``sfd_rmarker`` is given in the CIR tap
numbering that ``nvu_seq`` uses, as the sample time of the coarse peak position of symbol
u_s + S::

   sfd_rmarker = { w(u_s + S) + 16, 7'b0 }

so the RX timestamp is ``sfd_rmarker`` plus the first-path offset from CIR tap ``cfg_cir_peak``.
w(u_s + S) is the window start that the tracker would use for that symbol, including the slips
held or arriving up to the commit. A slip that arrives between commit and confirm with s at or
before the RMARKER sample moves ``sfd_rmarker`` by one sample two cycles after its arrival.
Every slip is compared with the RMARKER as it stood before that slip, exactly as a window compares
its tap 16 (section 4.2).

A SKIP whose sample s is the RMARKER sample itself moves the marker to s - 1, and the moved marker
alone cannot tell it from a SKIP one sample after an unmoved marker. ``sfd_rmarker_skip`` is
therefore set, with ``sfd_rmarker``, when the marker holds a SKIP at its own sample, so that this
sample lies at ``sfd_rmarker[39:7]`` + 1. It is set at the commit when the SKIP has already moved
window u_s + S, is held, or arrives with the commit, and later when a SKIP that arrives between
commit and confirm moves the marker from its own sample. It is cleared at every other commit.
Both outputs hold their values until the next commit. The units that follow frame timing take
the slip boundary B = ``sfd_rmarker[39:7]`` + ``sfd_rmarker_skip`` and treat a slip with s <= B
as counted in ``sfd_rmarker`` (NVU-1 Interface Specification, section 5.1).

7.4 SFD table rules
-------------------

The host must load an SFD table that meets the rules below. The clean stream gives every preamble
symbol the soft value E, SFD symbol j the value s_j E and every later symbol 0, and Yc(d) is the sum
of section 7.1 over this stream in units of E, for the alignment d symbols late (d = 0 is the true
one).

* At least one of s_0 to s_{S-2} is not +1, and s_0 should not be +1, so that the preamble end
  falls on the first SFD symbol (section 6).
* The table holds at least one element other than 0.
* No alignment d < 0 passes the commit test of section 7.1. Under the mismatch rule its mismatch
  count exceeds ERRS, and under the soft rule Yc(d) stays below SOFT x K / 256.
* Under the soft rule, Yc(0) - Yc(-1) and Yc(0) - Yc(+1) are both at least 4, twice
  ``NVU_SFD_ALIGN_GAP``.
* Under the soft rule, no inverted alignment confirms: for every d other than 0 at which the
  negated clean stream reaches the commit threshold SOFT x K / 256, the negated clean value of
  symbol d + h, multiplied by s_h, is not positive.

The example tables meet every rule, with ERRS within the limits of section 3. With S = 8,
Yc(0) = 5, Yc(-1) = -5 and Yc(+1) = -3. With S = 16, Yc(0) = 11 and Yc(-1) = Yc(+1) = -5. No
early alignment scores above -1 (S = 8) or 0 (S = 16), so the soft rule never commits them early.
The third rule does not follow from the others. The table (-1, +1, -1, +1, +1, -1, +1, +1) meets
the others but reaches Yc(-5) = 3, above the threshold of 2.625 at SOFT = 96. Inverted, the S = 8
table reaches the threshold of SOFT = 96 at d = -3 and d = +3, whose confirm symbols carry element
0 and no signal, and the S = 16 table reaches it nowhere. A table that ends in 0 or in two equal
elements is legal when it meets the rules.

8 CIR commands
==============

8.1 Start
---------

In the cycle after the FIRST update, the unit takes the start w and the symbol index v of the
window that the tracker will capture next and searches for the first CIR symbol. The candidate
for its tap 0 is a = w + 16 - ``cfg_cir_peak`` + k N, k = 0, 1, 2 and so on, one candidate per
cycle. With r = ``acq_corr_cyc`` + 68, the cycle tag of the undelayed stream, a candidate is taken
when a[32:3] is at least r - 96 + 4, that is, four cycles ahead of the delayed stream, and one of
the following holds:

* a[32:3] is at least r + 4, so the candidate lies ahead of the undelayed stream as well;
* a[32:3] is at most r - 3, no slip arrived in the previous cycle, and a exceeds the sample time
  of every earlier slip of the frame by more than 2.

``sfd_acc_start`` is then set for one cycle with ``sfd_acc_time`` = a, so the coarse peak lands on
tap ``cfg_cir_peak`` and CIR symbol 0 is window symbol v + k. Every slip that is held when the
search starts or arrives during it, up to the cycle before the candidate is taken, moves
``sfd_acc_time`` by one sample, because the rules above place every such slip before the first
CIR sample. A slip in the cycle of the decision is dropped when the candidate lies ahead of the
undelayed stream. Otherwise it lies after the first CIR sample and is tracked like any later slip.
``sfd_acc_time`` holds its value until the next start. The search ends within 24 cycles of the
FIRST update. After a re-centre the search runs again from the FIRST update of the new grid, and
the slips of the frame before the re-centre still count as earlier slips.

8.2 Freeze, resume and stop
---------------------------

A freeze decided at the preamble end u, and a resume decided at symbol u_s + S - 2, must act
from CIR symbol u+1 and u_s + S - 1 respectively, the same symbols from which the template
freezes and resumes. ``nvu_cir`` applies a command from the first symbol that starts in the input
cycle of the command or later. The unit therefore queues each command with its symbol index and
issues it in the second cycle after the cycle in which the delayed stream carries the first sample
of the decided CIR symbol, or in the cycle after the decision when that symbol has already started.
The queue holds ``NVU_SFD_CMD_DEPTH`` = 4 commands. Commands leave it in order, so freeze and
resume still alternate, and the unit never issues both in one cycle. ``sfd_confirm`` stops the
accumulation and ``sfd_cancel`` discards it. Either one, a new start, a re-centre or an abort
empties the queue.

With the delay of section 1, the decision always comes before the next CIR symbol starts in the
delayed stream. The closest case is ``cfg_cir_peak`` = N - 1, where the command leads that start
by at least 13 cycles. When the decided symbol starts after the decision, which happens for small
``cfg_cir_peak``, the command leads the next start by about N/8 - 2 cycles. When the commit follows an
open preamble end, at most one SFD symbol, the preamble-end symbol u, therefore enters the CIR, as
it enters the template. When u has not
started in the delayed stream by ``sfd_confirm``, no SFD symbol enters. This can happen only when
the preamble end falls on one of the last SFD symbols.

When the sequencer leaves the receive phases (a timeout or a failure elsewhere) while an
accumulation that the unit started is neither confirmed nor cancelled, the unit sets
``sfd_cancel`` for one cycle so that ``nvu_cir`` returns to idle. The sequencer ignores that pulse
because it is no longer in RX_TRACK or RX_SFD.

8.3 Accumulation count
----------------------

To report the coherent count, the unit replays the CIR symbol grid in delayed time. Every CIR symbol
start is found from ``sfd_acc_time``, N and the slips, each slip taken ``NVU_RFE_DLY_CYC`` + 1
cycles after its arrival. A start enters when the target state after the commands of its cycle is
accumulate and no ``sfd_confirm`` or ``sfd_cancel`` is present. The replay keeps the number of
entered symbols and which of the last 16 starts entered. At ``sfd_confirm``::

   sfd_acc_count = a + sum over j = 0 .. S-1 of (s_j - 1) e_j

where a counts every entered symbol, e_j is 1 when SFD symbol j entered, and s_j is the table
element with 2'b10 taken as 0. A symbol that has not started by ``sfd_confirm`` never enters. With
an open preamble end, only the preamble-end symbol can enter with an element other than +1, so the
count is the number of accumulated preamble symbols plus the polarity of that symbol when it
entered. The count saturates to 0 to 8,191. It is valid from the third cycle after ``sfd_confirm``,
is zero from the second cycle after the next ``acq_detect`` or ``sfd_restart``, and holds its value
in between. A re-centre empties the replay, which starts again with the next ``sfd_acc_start``.
``nvu_cir`` reports the skipped symbols itself on ``cir_skip_count``.

``nvu_cfo`` weights its mean residual by the same elements, and the replay gives it what it needs.
``sfd_acc_sym`` is set in every cycle of the replay in which a CIR symbol starts, whether it enters
or not. ``sfd_acc_on`` states in cycle t whether the delayed samples of cycle t-1 belong to an
entered symbol. It takes the verdict of a start in the cycle after that start, so the cycle in which
a symbol starts counts to the new symbol, and it clears in the cycle after ``sfd_confirm``,
``sfd_cancel``, ``sfd_restart``, an abort or a new detection. Two cycles after ``sfd_confirm``,
``sfd_acc_wt`` is set for one cycle, and bit i of ``sfd_acc_neg`` (``sfd_acc_zero``) is set when the
i-th latest symbol started before ``sfd_confirm`` (bit 0 the latest) is an SFD symbol that entered
and whose element is -1 (0). Each marked symbol takes two (one) from the count above, so the masks
and ``sfd_acc_count`` always agree. The masks hold their values until the next confirmation.

9 Abort, phase exit and reset
=============================

The effect of each stop condition is given below.

======================  ================================================================
Condition               Effect
======================  ================================================================
``seq_abort``           Idle in the next cycle. No command or event is issued after the
                        abort cycle.
Phase exit              ``seq_phase`` other than RX_HUNT to RX_END while the unit is
                        active returns it to idle in the next cycle, with ``sfd_cancel``
                        as in section 8.2.
Stream gap              ``acq_corr_valid`` low while tracking before ``sfd_confirm``
                        returns the unit to idle in the next cycle, with ``sfd_cancel``
                        when an accumulation is open. The sequencer then fails the
                        frame with SFD_FAIL.
Abandon                 The unit waits for the sequencer from the cycle after
                        ``sfd_abandon`` (section 5.6).
``rst_n`` low           Every register clears, including the template.
======================  ================================================================

A detection is accepted only while the unit is idle and ``seq_phase`` is RX_HUNT. After
``sfd_confirm`` the unit stays locked, with the template readable, until the phase leaves the
receive phases.

10 Latencies
============

The latencies below are in cycles. The window end cycle of a symbol is the cycle whose
``acq_corr_cyc`` is C+4, with C as in section 4.1.

=================================================================  ========================
Item                                                               Value
=================================================================  ========================
Window end cycle to ``sfd_proj_valid``                             7
Window end cycle to ``sfd_acc_freeze`` or ``sfd_acc_resume``       at least 10 (section 8.2)
Window end cycle of symbol u_s + S - 2 to ``sfd_commit``           11
Window end cycle of symbol u_s + S - 1 to ``sfd_confirm``          9
or ``sfd_cancel``
``sfd_confirm`` to a valid ``sfd_acc_count``                        3
``acq_detect`` to the end of the first-window search               at most 12
FIRST update to ``sfd_acc_start``                                  at most 24
Window end cycle of the deciding look to a check output            16
``sfd_restart`` to the first test of the new window grid            2
``seq_abort`` to idle                                              1
``dem_tpl_addr`` to ``sfd_tpl_data``                               1
=================================================================  ========================

Note that the correlator output lags the undelayed ``rfe`` stream by 68 cycles. When the window
of symbol u_s + S - 2 starts in cycle C, ``sfd_commit`` is asserted while ``nvu_rfe`` delivers the
undelayed cycle tagged about C + 83, and the RMARKER sample leaves the delayed stream in the cycle
tagged about C + 2 + N/4 + 96. The commit therefore leads the RMARKER in the delayed stream by about
N/4 + 15 cycles, as the table below gives.

=======  ====================================
N        Commit ahead of the RMARKER, cycles
=======  ====================================
508      142
254      78
124      46
62       30
=======  ====================================

``nvu_dem`` therefore knows the PHR start before the RMARKER sample reaches it in every mode.

11 Template read port
=====================

``sfd_tpl_data`` holds tap ``dem_tpl_addr`` of the template one cycle after the address, I in
bits [23:0] and Q in bits [47:24], each sign-extended from 18 bits. Tap t lies t - 16 samples from
the coarse peak position, that is at CIR tap ``cfg_cir_peak`` + t - 16. The port reads the
template as it stands, so it is stable only after the preamble end.

12 Interfaces to acquisition and CIR
=====================================

The unit relies on the following properties of its neighbours.

* ``acq_corr_valid`` is high in every cycle from ``acq_detect`` to the end of the frame and
  ``acq_corr_cyc`` advances by one per cycle, as the NVU-1 Receive Front-End Specification states
  for a run.
* ``acq_corr_cyc`` + ``NVU_ACQ_CORR_LAT`` is the ``rfe_cyc`` of the same cycle. The unit uses it to
  stamp slips and to place the CIR start.
* ``nvu_cir`` takes its samples and slips from the delayed stream of ``nvu_rfe``, whose tag is
  ``rfe_cyc`` - ``NVU_RFE_DLY_CYC``.
* ``acq_peak_time`` is the first sample of the peak slot in a symbol that has already left the
  correlator, and the true peak lies within the L samples after it. The slot therefore spans taps
  16 - g to 15 + L - g of the first window (section 4.3).
* ``cfo_rate`` holds the drift rate of NCO_INIT from a few cycles after ``seq_rx_start`` until the
  coarse load, so it is steady at ``acq_detect``.
* ``nvu_cir`` is idle when ``sfd_acc_start`` is issued. The sequencer re-arms only when
  ``cir_idle`` is high, and the unit issues one start per detection or re-centre. A re-centre
  drops the accumulation of ``nvu_cir`` at least 8 cycles before the next start.
* ``nvu_cir`` ignores slips at or before the first accumulated sample and applies freeze and resume
  from its next symbol start, as the NVU-1 CIR Unit Specification states.

13 Assertions
=============

The bound checker ``nvu_sfd_chk`` checks the rules below in every test.

=================================================================  ================================
Rule                                                               Property
=================================================================  ================================
``sfd_confirm`` only after a ``sfd_commit`` of the same frame      ``a_confirm_after_commit``
At most one of ``sfd_confirm`` and ``sfd_cancel`` per frame,       ``a_one_verdict``
never both in one cycle
At most one ``sfd_commit`` per frame, and one ``sfd_acc_start``    ``a_one_commit``,
per detection or re-centre                                         ``a_one_start``
Freeze and resume alternate, the first one being a freeze, and     ``a_freeze_order``,
neither comes before ``sfd_acc_start``                             ``a_resume_order``
Window chunks run 0 to 3 in consecutive cycles                     ``a_chunk_seq``
Every window starts within one sample of the first window plus     ``a_window_step``
whole symbols plus the slips received
The first window has tap 16 within one sample of the coarse peak   ``a_window_drift``
plus the lead and whole symbols
No output pulse and idle within ``NVU_ABORT_BOUND`` cycles after   ``a_abort_idle``
``seq_abort``
No CIR symbol after the preamble end enters the CIR until a        ``a_one_sfd_symbol``
resume reopens it
The CIR command queue never overflows                              ``a_command_room``
Weight marks sit on entered symbols, at most one per symbol        ``a_weight_marks``
The weight marks take as much from the count as the SFD elements   ``a_weight_total``
The soft sum of the older symbols has settled before the next      ``a_soft_ready``
decision uses it
The soft test of every decision equals the sum of section 7.1      ``a_soft_sum``
recomputed from the soft values, the table and SOFT
A soft commit follows at least S template projections              ``a_soft_window``
Every DIFF projection equals sat24(P >>> 8) over taps 14 to 21     ``a_diff_taps``
of the previous and the current window
``sfd_rmarker_skip`` rises or is set at a commit only when one of  ``a_rmarker_skip``
the two latest slips was a SKIP at ``sfd_rmarker[39:7]`` + 1
Every look finds a path by the quiet group and either noise test   ``a_check_noise``
and places t_p as section 5.4 gives, recomputed from the
template taps that the scan reads and the unit's own n and Q
E of every look equals the sum of its tap powers, and V is never   ``a_check_energy``
negative
Every look has n of at least 2 and at least D                      ``a_check_count``
One check verdict at a time, only while a check is pending         ``a_check_verdict``
``sfd_check_pend`` only while the unit is active                   ``a_check_pend``
No preamble end, commit or confirm while the check is pending      ``a_check_first``
At most ``NVU_SFD_RECENTRE_MAX`` re-centres per detection          ``a_recentre_limit``
Before a re-centre, an abandon with D <= 32 follows at least       ``a_check_again``
2D - 1 template projections
No CIR command between ``sfd_restart`` and the next start          ``a_restart_quiet``
Under the soft rule the verdict equals the tests of section 7.2,   ``a_confirm_guard``
recomputed from the soft values
=================================================================  ================================
