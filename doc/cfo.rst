.. ============================================================================
.. cfo.rst : carrier and clock offset tracker
.. ============================================================================

=====================================
NVU-1 Offset Tracker Specification
=====================================

1 Design
========

``nvu_cfo`` measures the carrier offset of a received frame, steers the NCO of both ``nvu_rfe``
chains, and derives the sample-clock drift from the same estimate, because carrier and sample clock
share one crystal. It issues the whole-sample slips that keep the receive timing on the signal and
reports the fractional residuals that the timestamp needs.

After ``acq_detect`` the unit adds 4 to 12 successive-window products of ``nvu_sfd`` (the DIFF
projections), takes their angle, and converts it to a coarse frequency word, which it loads into
both NCOs. It then raises ``cfo_coarse_done``, so ``nvu_sfd`` starts its template and the CIR
accumulation. From then on a second-order loop runs on the angle of partial accumulations of the
projections onto the template, and later on the STS and data phase detectors, until the frame ends.
Once the preamble and SFD are over, the slope of the offset fit below replaces the loop's frequency
estimate, so the PHR, the STS and the payload run on the fitted word.

The loop's frequency estimate is multiplied by the programmed scale to give a running offset in
ppm, and that figure by a constant to give the drift per cycle. The offset reported for the frame is
not taken from the loop, whose word carries the loop's noise, but from a least-squares fit of the
frame's carrier phase against time (section 6.4). The drift is integrated into a residual R in
1/128 sample. A slip is issued whenever R lies half a sample from the middle of the range of R over
the symbols that the SFD template holds, with a hysteresis margin against slip pairs, and R is
corrected by every slip. The CIR, the SFD template and its projections, the STS CIR and the rake
fingers of ``nvu_dem`` therefore all see the signal within about half a sample of one point. A copy
of R delayed by ``NVU_RFE_DLY_CYC`` = 96 cycles follows the delayed sample stream. For each of the
two accumulations, the preamble CIR and the STS CIR over all its segments, the unit forms from it
the mean of R over the accumulated samples, each weighted as it entered the CIR, and the smear width
of R over them, which is the width of the uniform box that has the same variance as those weighted
residuals. It also forms the mean over the symbols of the SFD template and R at the RMARKER,
and it gives ``nvu_dem`` the delayed copy itself as the live residual of the samples that its rake
fingers see.

R follows F, so the loop's noise reaches it. The drift terms that the timestamps need, from the
accumulated samples to the RMARKER, are therefore formed again once the fit has finished, as the
fitted slope times the time between them plus the whole slips issued between them (section 8.3).
The loop, the NCO word, the slips and the smear widths keep running on F.

Angles come from one pipelined CORDIC in vectoring mode (``nvu_cfo_cordic``). The unit contains no
divide operator. The mean residuals come from two shift-and-subtract engines, the slope of the fit
from a third one once or twice per frame, and the two drift terms from a fourth one. One sequential
engine forms both smear widths with a digit-serial multiplier and a bit-serial square root
(section 8.5).

When the detection check of ``nvu_sfd`` re-centres the frame (``sfd_restart``), the unit keeps its
NCO word and loop and starts the accumulation state afresh (section 9.2).

Signal names and the cycle-tag convention are those of the NVU-1 Interface Specification, section 5.
The NCO and the delayed stream are specified in the NVU-1 Receive Front-End Specification, sections
2.5 and 2.8, the projections in the NVU-1 SFD Unit Specification, section 5.2, and the use of the
residuals in the NVU-1 Ranging Results Specification, section 2.

2 Ports
=======

The ports are listed below. All outputs are registers unless the description says otherwise.

======================  ===  =====  ==============================================================
Port                    Dir  Width  Description
======================  ===  =====  ==============================================================
``clk``                 in   1      Clock, 62.4 MHz
``rst_n``               in   1      Asynchronous reset, active low
``seq_phase``           in   4      Sequencer phase
``seq_abort``           in   1      Abort pulse
``seq_rx_start``        in   1      Hunting starts, loads NCO_INIT
``seq_frame_end``       in   1      Operation ended, latches the ppm figure
``cfg_prf``             in   1      0: L = 4, 1: L = 2
``cfg_code_len``        in   1      0: Lc = 31, 1: Lc = 127
``cfg_psr``             in   13     PSR, preamble symbols (32 to 4,096)
``cfg_sts_segs``        in   2      STS segments, 0, 1, 2 or 4
``cfg_nco_init``        in   24     NCO_INIT
``cfg_cfo``             in   32     CFO_CFG, section 3
``acq_detect``          in   1      Preamble detected
``rfe_dly_cyc``         in   30     Cycle tag of the delayed stream (chain 0)
``sfd_proj_valid``      in   1      Projection valid
``sfd_proj_i``          in   24     Projection, real part
``sfd_proj_q``          in   24     Projection, imaginary part
``sfd_proj_tpl``        in   1      1: onto the template, 0: onto the previous window (DIFF)
``sfd_acc_start``       in   1      CIR accumulation started
``sfd_acc_time``        in   33     Sample time of the first CIR sample
``sfd_acc_on``          in   1      Delayed samples of the previous cycle enter the CIR
``sfd_acc_sym``         in   1      A CIR symbol starts in the delayed samples of this cycle
``sfd_acc_neg``         in   16     Started symbols that entered with SFD element -1, section 8.2
``sfd_acc_zero``        in   16     Started symbols that entered with SFD element 0, section 8.2
``sfd_acc_wt``          in   1      ``sfd_acc_neg`` and ``sfd_acc_zero`` valid, one cycle
``sfd_commit``          in   1      Frame timing committed
``sfd_confirm``         in   1      SFD confirmed
``sfd_cancel``          in   1      Frame cancelled
``sfd_restart``         in   1      Detection check re-centres the frame, one cycle, section 9.2
``sfd_rmarker``         in   40     RMARKER time
``sfd_rmarker_skip``    in   1      ``sfd_rmarker`` holds a SKIP at the RMARKER's own sample
``sts_part_valid``      in   1      STS partial sum valid
``sts_part_i``          in   48     STS partial sum, real part, chain 0 in [23:0]
``sts_part_q``          in   48     STS partial sum, imaginary part, same layout
``dem_phase_valid``     in   1      Data phase error valid
``dem_phase_err``       in   16     Data phase error, 2^16 per turn, signed
``cfo_nco_word``        out  24     NCO frequency word (a multiplexer, section 5)
``cfo_nco_load``        out  1      Load the word into both NCOs
``cfo_coarse_done``     out  1      Coarse word loaded, level
``cfo_slip``            out  1      Slip command on the undelayed stream
``cfo_slip_dir``        out  1      0: REPEAT, 1: SKIP
``cfo_slip_lane``       out  3      First affected lane, always 0
``cfo_slip_cnt``        out  16     Slips of the operation, signed
``cfo_rate``            out  28     Drift rate of section 7.1, signed
``cfo_ppm``             out  32     Clock offset latched at frame end, 2^-16 ppm, signed
``cfo_nco_end``         out  24     F latched at frame end, for the host statistics
``cfo_res_mean``        out  16     Mean R over the preamble CIR, by CIR weight, 1/128 sample, signed
``cfo_res_span``        out  8      Smear width of R over the preamble CIR, 1/128 sample
``cfo_res_sts``         out  16     Mean R over the STS CIR samples, 1/128 sample, signed
``cfo_span_sts``        out  8      Smear width of R over the STS CIR, 1/128 sample
``cfo_res_tpl``         out  16     Mean R over the SFD template, by CIR weight, 1/128 sample, signed
``cfo_res_valid``       out  1      ``cfo_res_mean`` and ``cfo_res_tpl`` valid, level (section 8.5)
``cfo_res_live``        out  16     R of the delayed samples of this cycle, 1/128 sample, signed
``cfo_drift_rx``        out  19     Drift term of the RX timestamp, 1/1024 sample, signed
``cfo_drift_sts``       out  19     Drift term of the STS timestamp, 1/1024 sample, signed
``cfo_drift_valid``     out  1      ``cfo_drift_rx`` and ``cfo_drift_sts`` valid, level
======================  ===  =====  ==============================================================

``nvu_sts`` and ``nvu_dem`` take their slips from ``rfe_dly_slip``, ``rfe_dly_slip_dir`` and
``rfe_dly_slip_lane``, which carry ``cfo_slip`` with the delay of their samples. The STS partial
sums of ``nvu_sts`` and the data phase errors of ``nvu_dem`` keep the loop updated after the SFD,
through the STS segments and through the PHR and payload.

An STS partial sum is the sum of the keystream-weighted terms that ``nvu_sts`` adds into the STS CIR
taps of the coarse peak slot over 1,024 samples, as the NVU-1 STS Unit Specification defines it.
Only chain 0 is used. The data value is the decision-directed phase error of the rake-combined
symbols, one value per 512 samples. The loop normalizes each source to its period (section 6.3).

3 Configuration
===============

Register CFO_CFG (0x084) holds the fields below. A zero field selects the default, so the reset
value 0 is a working setting for a 6.4896 GHz carrier (13 times the sample rate).

=======  =======  ========  ==================================================================
Bits     Field    Default   Meaning
=======  =======  ========  ==================================================================
[15:0]   SCALE    19231     ppm per frequency-word LSB, unsigned, in 2^-22 ppm
[19:16]  KP       3         Proportional gain shift of the last gear of blocks and STS sums
[23:20]  KI       7         Integral gain shift of the last gear of blocks and STS sums
[24]     HOLD     0         Open loop, W stays NCO_INIT for the whole frame
=======  =======  ========  ==================================================================

For a carrier of C times the sample rate, SCALE = round(2^22 / (C x 2^24 x 10^-6)), so 19231 for
C = 13 and 15625 for C = 16. KP and KI must be at least 2 and 4, and a smaller nonzero value acts
as 2 or 4. They set only where the gear ladder of section 6.3 stops, and its proportional shift is
at most KI - 2, so a pair with KI below KP + 2 ends at sp = KI - 2. The first gears and the data
updates take fixed shifts.

With HOLD set, ``acq_detect`` raises ``cfo_coarse_done`` in the next cycle, no coarse estimate is
made and the loop never updates W, so the frame runs on NCO_INIT as a preloaded offset. The ppm
figure, the drift, the slips and the residual reports follow from NCO_INIT as usual, except that
slips stay disabled from ``acq_detect`` until the accumulation reference is captured. HOLD serves
production test and bit-exact comparisons against a fixed NCO word.

4 Phase measurement
===================

Every angle is computed by the CORDIC below from a complex value (x, y) of 28-bit two's
complement, sign-extended from the source. The datapath is 30 bits wide and angles z are held
modulo 2^20 per turn.

1. Pre-rotation. When x < 0, x0 = -x, y0 = -y and z0 = 2^19. Otherwise x0 = x, y0 = y, z0 = 0.
2. Sixteen micro-rotations, i = 0 to 15, with arithmetic right shifts:
   when y_i >= 0, x_(i+1) = x_i + (y_i >>> i), y_(i+1) = y_i - (x_i >>> i), z_(i+1) = z_i + A_i,
   otherwise x_(i+1) = x_i - (y_i >>> i), y_(i+1) = y_i + (x_i >>> i), z_(i+1) = z_i - A_i.
3. The angle is e = ((z_16 + 8) >>> 4) mod 2^16, read as a signed 16-bit value (2^16 per turn),
   and the magnitude is M = x_16, which is never negative and fits 29 bits.

The constants A_i = round(2^20 atan(2^-i) / 2 pi) are listed below.

====  ========  ====  ========  ====  ========  ====  ========
i     A_i       i     A_i       i     A_i       i     A_i
====  ========  ====  ========  ====  ========  ====  ========
0     131072    4     10417     8     652       12    41
1     77376     5     5213      9     326       13    20
2     40884     6     2607      10    163       14    10
3     20753     7     1304      11    81        15    5
====  ========  ====  ========  ====  ========  ====  ========

The CORDIC accepts one value per cycle and gives its angle ``NVU_CFO_CORDIC_LAT`` = 18 cycles
after the value is presented.

5 NCO word and coarse estimate
==============================

5.1 NCO word
------------

The unit holds the word W (24 bits) that the NCOs run on. ``cfo_nco_word`` is ``cfg_nco_init`` in a
cycle with ``seq_rx_start`` and W otherwise, and ``cfo_nco_load`` is set with ``seq_rx_start`` and
in every cycle in which W takes a new value. ``seq_rx_start`` also sets W to ``cfg_nco_init``, so
NCO_INIT remains the starting word of every operation, and it clears the loop state of section 6. W
keeps its value when the unit goes idle.

The unit keeps a frequency estimate F beside W. F is the word without the proportional term of the
loop (section 6.3). Outside the fine loop F equals W. After a fit load (section 6.5) F and W both
hold the fitted word until the next update.

``cfo_nco_end`` (register CFO_NCO) takes F, not W, at ``seq_frame_end``. After the last update W
keeps that update's proportional term, which is the phase error of one block times the gain and
not a frequency. While the loop is still pulling in a coarse error its sign stays the same over
several updates, so it is largest at the end of a short frame. In ``e2e_sfd_fail_n62_s16`` (N = 62,
64 symbols, six blocks after settling) W ended 1.03 ppm from the true word on commit 4a5bc8f, while
F, traced at the frame end of the same run, ended 0.12 ppm from it. The NCO runs on W as before.

5.2 Coarse estimate
-------------------

``acq_detect`` while ``seq_phase`` is RX_HUNT starts a frame (section 9). The unit adds the first K
DIFF projections (``sfd_proj_tpl`` clear) that follow, without rounding, into D = D_I + j D_Q,
where K is given per mode below. In the cycle after the K-th one, the CORDIC is presented with::

   x = D_I + K/2        y = D_Q + K/2

and gives the angle d (2^16 per turn) and the magnitude M. The coarse word is::

   Wc = W + ((d x RS) >>> 16)      (mod 2^24)

where RS = round(2^24 / N) for the symbol length N of the mode. When M is below
``NVU_CFO_COARSE_MIN`` x K, with ``NVU_CFO_COARSE_MIN`` = 4, d is taken as 0 and Wc = W. W takes
Wc, and the load is issued, 22 cycles after the K-th DIFF projection. ``cfo_coarse_done`` is raised
``NVU_CFO_SETTLE_CYC`` = 80 cycles after the load and stays high until the unit goes idle. The wait
covers the front end and the correlator latency of 68 cycles, so the first template window and
nearly all of the CIR see the coarse word. A template that starts on a window from before the load
holds a phase offset, which the loop would take for a frequency error.

The term K/2 restores the mean of the projections, which ``nvu_sfd`` truncates by 8 bits (NVU-1
SFD Unit Specification, section 5.2) and so lowers by half an LSB in each part. With 31-chip codes
at the target ratio a DIFF projection is only 8 to 18 LSB, and the uncorrected sum of K of them
would turn the angle by up to 0.09 rad, which is 17 ppm at N = 62 for a carrier of 13 times the
sample rate. x and y fit the 28-bit input of the CORDIC for every K of the table, also with
saturated projections. The floor of 4 LSB of CORDIC magnitude per projection rejects only sums that
hold no correlator output. At the target ratio M is about 13 to 30 per projection with 31-chip
codes and 50 to 480 with 127-chip codes.

The table gives the constants of each mode.

=====  ======  ======  ===  ======  ===
N      RS      RB      B    B x N   K
=====  ======  ======  ===  ======  ===
62     270600  33825   8    496     12
124    135300  33825   4    496     6
254    66052   33026   2    508     4
508    33026   33026   1    508     4
=====  ======  ======  ===  ======  ===

The product d x RS removes the phase advance of one symbol. At 50 ppm and a carrier of 16 times the
sample rate that advance is 0.41 turn at N = 508, so the estimate is unambiguous at every symbol
length within the offset range of section 7.1. Note that the DIFF projections that ``nvu_sfd`` gives
between the load and ``cfo_coarse_done`` are ignored.

K is chosen against the pull-in range of the fine loop. The loop corrects its first error only
about two blocks after the template starts, and by then the projections must still lie within a
quarter turn of the template. In the float model of section 7.1 at the target ratio this holds for
a coarse error of up to about 20 ppm at N = 62 and 124 with the first updates of section 6.3,
15 ppm at N = 254 and 10 ppm at N = 508. The error of the coarse word falls with K x N. The table
gives its RMS value and the value that 1 frame in 400 exceeds, from the same window model over
8,000 draws (``make ci``, model test ``test_fit``, commit 911491b).

=====  ===  =========  ===============
N      K    RMS, ppm   1 in 400, ppm
=====  ===  =========  ===============
62     4    13.5       41.9
62     12   4.9        15.7
124    4    6.6        21.3
124    6    4.6        13.9
254    4    3.2        10.4
508    4    1.6        5.0
=====  ===  =========  ===============

A larger K delays the template and the CIR by K - 4 symbols and takes their blocks from the fit,
so K stops where the tail of the coarse error meets the pull-in range. K x N is 744 in both 31-chip
modes.

When ``cfg_psr`` is below ``NVU_CFO_K_PSR_MIN`` = 64, K is 4 in every mode. A short preamble has no
room for the delay. With 32 preamble symbols at N = 62 and K = 12 the template started about one
symbol before the end of the preamble, so no preamble end was found and the frame was lost
(``e2e_mode_n62_s8_p32``). The pull-in figures of section 7.1 hold for 64 preamble symbols.

6 Fine loop
===========

6.1 Projection blocks
---------------------

From ``cfo_coarse_done`` on, every projection with ``sfd_proj_tpl`` set is taken with its polarity
removed: when ``sfd_proj_i`` is negative, the value is negated (on 25 bits). This is the symbol
decision of ``nvu_sfd``, so SFD symbols of polarity -1 count like preamble symbols, and it holds
before the SFD is confirmed, which is needed because projections stop at ``sfd_confirm``. The
values are added into a block sum Q, and after B values (section 5.2) Q is presented to the CORDIC
in the next cycle and cleared. A block is never carried across the end of the frame, and a partial
block at the end is dropped.

A block that carries no signal, such as an SFD symbol of polarity 0 with B = 1, has a random angle,
so weak blocks are dropped by their magnitude. The unit keeps the mean magnitude A of the accepted
blocks, cleared at ``acq_detect``. A block whose 4 M is below A is dropped and does not count as an
update. An accepted block sets A to M when A is zero, and to A + ((M - A) >>> 3) otherwise, with
the difference taken on 30 bits and the result truncated to 29.

6.2 STS and data sources
------------------------

An ``sts_part_valid`` value is presented to the CORDIC in the cycle after it arrives, like a full
block, and a block presented in the same cycle wins over it. The angle of the first STS partial sum
of a frame becomes the reference r_s and gives no update. Every later one gives the update angle
e = (angle - r_s) mod 2^16. A ``dem_phase_valid`` value is used as the angle directly, in the
cycle after it arrives, and is dropped when a CORDIC angle comes out in that cycle. The sources are
never active together in a frame, so these rules only settle collisions of a faulty neighbour.

An STS partial sum covers the taps of the coarse peak slot (NVU-1 STS Unit Specification, section
4.5), so it holds the signal wherever the path lies within that slot. Its phase is the channel phase
at those taps, which has no relation to the phase of the SFD template. The first partial sum of a
frame therefore only sets the reference r_s, and the fit of section 6.4 gives the STS its own
intercept. Between slips the path moves up to half a sample either way, so it can leave the slot
taps. The partial sums then hold a sidelobe of the pulse, whose sign is opposite to the main lobe,
and their angles near half a turn still update the loop and the fit (section 7.1).

6.3 Loop filter
---------------

Each update has an angle e (2^16 per turn, signed) and a normalization constant R_e: RB of the
table in section 5.2 for a projection block, 16384 (2^24 / 1,024) for the STS and 32768
(2^24 / 512) for the data source. The frequency error that would turn e over one block is::

   f = (e x R_e) >>> 16

The loop keeps an integral I (26 bits, signed), cleared at ``seq_rx_start`` and at ``acq_detect``.
Let k be the number of updates before this one since ``cfo_coarse_done`` rose, held at 16,384 once
it gets there. An update from any source counts towards k, except a dropped block, the first STS
partial sum and an update that meets a fit load. The gear g is 0 for k below 8, and gear g from 1
on starts at k = 2^(g+2), so g = floor(log2 k) - 2 and at most 12. A projection block or an STS
partial sum takes the shifts of its gear::

   SI_LAST = max(KI, 4)
   SP_LAST = min(max(KP, 2), SI_LAST - 2)
   sp      = min(1 + g, SP_LAST)
   si      = min(3 + 2g, SI_LAST)

where KP and KI are the fields of CFO_CFG after a zero field has selected its default. For every
legal pair the ladder ends at si = KI and sp = min(KP, KI - 2). A data update takes
sp = ``NVU_CFO_DATA_SP`` = 3 and si = ``NVU_CFO_DATA_SI`` = 7 whatever k, the mode, KP and KI.
The table below lists the gears with the shifts of the default pair and of the slowest legal pair.

====  ================  ==============  ================
g     k                 KP 3, KI 7      KP 13, KI 15
====  ================  ==============  ================
0     0 to 7            1, 3            1, 3
1     8 to 15           2, 5            2, 5
2     16 to 31          3, 7            3, 7
3     32 to 63          3, 7            4, 9
4     64 to 127         3, 7            5, 11
5     128 to 255        3, 7            6, 13
6     256 to 511        3, 7            7, 15
7     512 to 1,023      3, 7            8, 15
8     1,024 to 2,047    3, 7            9, 15
9     2,048 to 4,095    3, 7            10, 15
10    4,096 to 8,191    3, 7            11, 15
11    8,192 to 16,383   3, 7            12, 15
12    16,384            3, 7            13, 15
====  ================  ==============  ================

Shifts are given as sp, si. The update is::

   I = I + (f >>> si)
   F = Wc + I                         (mod 2^24)
   W = Wc + I + (f >>> sp)            (mod 2^24)

with the new I on the right, and the load is issued with the new W. Both shifts round half up:
for s > 0, f >>> s stands for (f + 2^(s-1)) >>> s on 21 bits, and f >>> 0 is f. A floored shift
would settle the loop on a small positive phase error, whose proportional term keeps F several LSB
below W.

The ladder starts from the shifts of the default pair, so gears 0 and 1 pull in the coarse error
whatever KP and KI, except that KI 4 gives si = 4 in gear 1. Each later gear adds one to sp and two
to si, which halves the proportional gain, quarters the integral gain and keeps the damping of the
default pair, so the settling time of the loop doubles from gear to gear. Each gear lasts twice as
long as the one before for that reason, and every gear settles to the same degree before the next
one narrows the loop. Gears of a fixed eight updates hand a slow gear, such as sp = 8 and si = 15, a
residual that drives the phase past a quarter turn. KP and KI only stop the ladder, and a pair whose
last gear comes late in the preamble runs on an earlier gear until then.

Every gear keeps sp at least two below si because of the delay of its sources. A block or a
partial sum reaches the NCO late, from the centre of the samples it measures to the first sample
that runs on its load, by 1.2 to 2.1 update periods (table below). At that delay the proportional
gain must be at least four times the integral gain, or it cannot damp the loop. With sp = KP and
si = KI, 78 of the 168 legal pairs would be unstable at N = 62 and 66 at N = 508, among them KP 15
with KI 4 (spectral radius 1.045) and KP 8 with KI 8 (1.001). A gap of one shift is not enough,
because it leaves a radius of 0.999994 at N = 62, which passes 1 at 16 cycles more delay.

The model test ``test_cfo_gear_loop`` takes one update of each source as a linear map, as the data
test below does, with the phase measured against a fixed reference, as the SFD template is from
its 64th window on. The table gives the update period, the delay, the spectral radius of gear 0
at that delay, and the largest radius of the 78 other gears that any value of the KP and KI fields
can reach, over delays up to 32 cycles beyond the one given.

=========  ======  =======  ======  ===========
Source     Period  Delay    Gear 0  Later gears
=========  ======  =======  ======  ===========
N = 62     62      128.5    0.9975  0.999971
N = 124    62      120.9    0.9720  0.999969
N = 254    63.5    105.2    0.8969  0.999964
N = 508    63.5    73.6     0.7063  0.999956
STS        128     193.0    0.8494  0.999958
=========  ======  =======  ======  ===========

Periods and delays are in cycles. The largest radius of the later gears comes from sp = 13 and
si = 15 at every source, where the gains are so small that the loop only just moves, and KP 3 with
KI 7 gives 0.926 to 0.932. Gear 0 is close to 1 at N = 62, where it follows the wide first updates
below for four updates only.

The same test runs the gear sequence window by window, with the template adding every window up to
64, from the coarse error that 1 frame in 400 exceeds (section 5.2) and from 2.5 ppm for the STS
partial sums. It covers 4,096 symbols at N = 62 and the same time at the other sources, which is
512 updates at N = 62 and 124, 500 at N = 254 and 508 and 248 STS partial sums. The table gives the
largest angle of a projection or partial sum over every legal pair, in units of 2^-16 turn, against
the 16,384 units of a quarter turn, and the number of legal pairs that pass a quarter turn with
the ladder and with three gears of eight updates each ((1, 3), (2, 5), then the last gear).

=========  ===========  =============  ===========  ===========
Source     Offset, ppm  Largest angle  Ladder       Three gears
=========  ===========  =============  ===========  ===========
N = 62     15.7         11,732         0            36
N = 124    13.9         8,581          0            0
N = 254    10.4         7,056          0            35
N = 508    5.0          3,168          0            15
STS        2.5          5,886          0            7
=========  ===========  =============  ===========  ===========

With the ladder the largest angle of every legal pair is that of gears 0 and 1, as for KP 3 and
KI 7. Three gears let it pass a quarter turn for pairs with KP of at least 6 and KI of at least
12, up to 61,647 units at N = 62 for KP 13 and KI 15. The same ladder with eight updates per gear
still leaves 14, 21 and 5 legal pairs past a quarter turn at N = 62, 254 and 508.

In the 31-chip modes (N = 62 and N = 124) the first four updates use fixed shifts in place of
those of gear 0, independent of KP and KI, when they come from a projection block or an STS partial
sum.

=========  ====  ====
k          sp    si
=========  ====  ====
0          0     0
1 to 3     1     2
=========  ====  ====

The coarse word of these modes is the least accurate (section 5.2), and the first update at full
gain corrects most of its error before the projections have turned far against the template. In
the float model of section 7.1 this widens the pull-in range at N = 62 and 124 from about 15 to
about 20 ppm. The same updates make the loop lose frames at N = 254 and 508, whose blocks hold
only one or two symbols, so these modes keep gear 0.

The data phase reaches the loop late. A data update measures samples that ran on a word loaded
about 125 cycles earlier in the PHR and 325 to 350 cycles earlier in the payload. At that delay
the loop is unstable with the shifts of gears 0 and 1, with the fixed first shifts, and with many
legal settings of KP and KI, so the data updates take fixed shifts that are stable at every delay
of the data phase. A short preamble leaves the loop in its first gears at the SFD, and CFO_CFG
can hold any legal KP and KI, but neither changes the data updates.

The model test ``test_cfo_data_loop`` takes one data update every 64 cycles as a linear map, with
the phase step of each update formed from the words in effect around a delay of 100 to 400
cycles. The table gives the largest spectral radius over that range.

==============================  ================
Data shifts (sp, si)            Spectral radius
==============================  ================
3, 7 (the data updates)         0.966
2, 4                            1.099
2, 6                            1.026
3, 5                            1.048
==============================  ================

With sp = 3 and si = 7 the radius is at least 0.902 over the range, and a residual offset of
2.5 ppm at the start of the PHR turns the data phase by at most 10,525 of the 16,384 units of a
quarter turn, past which the BPSK decisions would slip by half a turn.

The updates of each source reach W a fixed time after the source delivers. The table gives the
cycles from the delivering input to the load.

==============================================  ======
Source                                           Cycles
==============================================  ======
Fourth DIFF projection (coarse)                  22
Last projection of a block                       22
``sts_part_valid``                               22
``dem_phase_valid``                              4
Fit result ready (section 6.5)                   1
==============================================  ======

6.4 Offset fit
--------------

The frame's offset is the slope of its unwrapped carrier phase against time. At every accepted
update the phase is the NCO phase advanced since the first accepted update, which is exact because
the unit knows every word it loaded and the cycles each one ran, plus the measured angle. The fit
has one slope and a separate intercept for each of two sources:

* source 0, the projection blocks of section 6.1 (preamble and SFD symbols), which share the phase
  of the SFD template;
* source 1, the STS partial sums, which carry the channel phase at the STS slot taps.

Data phase errors steer the loop only. A block dropped by the magnitude gate gives no point, and
every STS partial sum gives one, the first with angle 0. An update is taken in the cycle c in which
its angle leaves the CORDIC.

The NCO phase is taken at the samples that the angle measures, not at c. During the pull-in the word
changes within the 125 cycles between those samples and their angle, and a phase taken at c would
follow words loaded after the samples. The unit therefore keeps a lagged word W_d. A load in cycle l
reaches W_d in cycle l + ``NVU_CFO_FIT_LAG`` + 1, with ``NVU_CFO_FIT_LAG`` = 125 (the correlator,
the window, half a block and the CORDIC). ``acq_detect`` sets W_d to the current word from the next
cycle on. A queue of four loads holds the words on their way. It takes only the loads of a running
frame and is emptied at ``acq_detect``. The NCO_INIT load of every start and re-arm comes while the
unit is idle and is not queued, because ``acq_detect`` sets W_d to the current word and follows the
start by at least two combining rounds, far more than 125 cycles. Starts and re-arms can therefore
come at any rate. Within a frame, updates load at least 62 cycles apart and a fit load (section
6.5) adds at most one, so no 127 cycles hold more than three loads and four entries are enough.

For the first accepted update of the frame, in cycle c0, the unit takes W_0 = W_d. From the next
cycle on it adds 8 (W_d - W_0) into the phase Q (40 bits, 2^-24 turn, wrapping), with the difference
taken as a signed 24-bit value. An update in cycle c then has::

   t   = min(c - c0, 2^20 - 1) >>> 4                  (16 bits, units of 16 cycles)
   psi = (Q >>> 8) + e + a                            (32 bits, 2^-16 turn, wrapping)

where e is the angle of the update (2^16 per turn), the block angle for source 0 and
(angle - r_s) mod 2^16 for source 1. The term a corrects source 0 for the template, which adds
every window that is projected onto it and so turns with the projections. A projection onto a
template of n windows turns it by about 1/(n+1) of its angle. The k-th template projection of the
frame has n = min(k, 64), weight r(n) = round(2^15 / (n + 1)) for n < 64 and r(64) = 0, and a block
of B projections with weights r_1 to r_B gives::

   H = r_1 + ... + r_B
   G = floor((sum over j of (r_1 + ... + r_(j-1))) / B)
   a = A + ((e x G) >>> 15)                           for the block
   A = A + ((e x H) >>> 15)                           after it (32 bits, wrapping)

A is cleared at ``acq_detect``, and a = 0 for source 1. The weights are a generated constant table
(``nvu_cfo_weights.vh``). The count k includes the projections of blocks that the gate drops, whose
angle is not added to A. The unit does not see the template's freeze at the preamble end, so the SFD
projections keep their weights, as in the float model of section 7.1.

Each source s keeps the running sums below, cleared at ``acq_detect``. An update adds 1, t, t^2,
psi and t x psi. A source whose count has reached 8,191 takes no further update.

=========  =====  =======  ====================================================
Sum        Bits   Signed   Largest value
=========  =====  =======  ====================================================
n_s        13     no       8,191
S_t        29     no       n_s x (2^16 - 1)
S_tt       45     no       n_s x (2^16 - 1)^2
S_p        45     yes      n_s x 2^31
S_tp       61     yes      n_s x (2^16 - 1) x 2^31
=========  =====  =======  ====================================================

The fit closes when the accumulations are over, which is when ``cfo_res_valid`` is high and, in a
frame with STS, the last cycle of the STS set of section 8.2 has passed. In a frame with STS it
closes ``NVU_CFO_FIT_WAIT`` = 64 cycles later, because the last STS partial sum reaches the CORDIC
up to about 30 cycles after the end of the set. The last block of a frame without STS leaves the
CORDIC about 27 cycles after ``sfd_confirm``, before ``cfo_res_valid``. The unit then forms, with
m_s = max(n_s, 1)::

   C_s = n_s S_tp - S_t S_p
   D_s = n_s S_tt - S_t^2
   C   = C_0 m_1 + C_1 m_0                            (89 bits)
   D   = D_0 m_1 + D_1 m_0                            (73 bits)
   q   = sign(C) x min(floor(|C| x 2^9 / D), 2^31 - 1)
   f   = 2^8 W_0 + q                                  (2^-8 NCO LSB)
   P_f = sat32((f x SCALE) >>> 14)                    (2^-16 ppm)

with W_0 signed. C/D is the pooled slope in 2^-16 turn per 16 cycles, so q is the offset from W_0 in
2^-8 NCO LSB. When D is 0, which happens with fewer than two updates in every source, the fit has no
slope. Every update of the sums and every product of the finish shares one multiplier of 17 by 76
bits, registered and followed by the adder, one operation per cycle. An update takes five cycles
and the finish sixteen products, the 31-step shift-and-subtract divider and the scale product. The
fit result is ready at most 56 cycles after the close. That is about 91 cycles after
``sfd_confirm`` in a frame without STS, and about 220 cycles after the last STS pulse at the ADC
port in a frame with STS, inside the 2,496-cycle result budget. ``cfo_ppm`` takes P_f at
``seq_frame_end`` when the fit has finished with a slope in that frame (section 7.1), and the
drift terms of section 8.3 take their rate from P_f.

In a frame with STS the unit also runs the finish once without closing, in the first cycle in
which ``cfo_res_valid`` is high (the preamble finish). It uses the sums as they stand, which hold
the preamble and SFD blocks only, and its q serves only the fit load of section 6.5. It sets neither
P_f nor the fit result that ``cfo_ppm`` and section 8.3 wait for. The sums keep their values and
take the STS updates afterwards. The preamble finish is over about 91 cycles after ``sfd_confirm``.
The first STS partial sum ends 192 cycles after the RMARKER capture and reaches the fit about 200
cycles after ``sfd_confirm`` at the earliest, so no update finds the engine busy. In a frame
without STS the finish at the close is the preamble finish.

6.5 Fit load
------------

The loop's F carries the noise of its first gears and pulls in only slowly, so at the end of a
short preamble it can lie a few ppm from the offset while the fit is within a fraction of a ppm.
Every finish of section 6.4 that gives a slope therefore loads its result into the loop, with
W_0 and q of that finish::

   Wf = (W_0 + ((q + 2^7) >>> 8))      (mod 2^24, the sum on 33 bits)
   F  = Wf
   W  = Wf
   I  = Wf - Wc                        (taken as a signed 24-bit value, sign-extended to 26 bits)

The load of Wf is issued in the cycle after the result is ready. A frame with STS has two fit
loads, after the preamble finish and after the close, and a frame without STS has one. The fit load
does not change the gear count k of section 6.3, and later updates add to the new I as usual. A
loop update whose load falls in the same cycle as a fit load is dropped and does not count towards
k. There is no fit load in a HOLD frame, after a finish without a slope, or when the unit has gone
idle before the result.

7 Clock offset, drift and slips
===============================

7.1 Offset in ppm
-----------------

A running offset is computed from F in a four-stage pipeline::

   P(t+2)    = sat32((F(t) x SCALE) >>> 6)          (2^-16 ppm)
   rate(t+4) = -((P(t+2) x 17180) >>> 20)           (2^-20 of 1/128 sample per cycle)

F is taken as a signed 24-bit value. 17180 is round(2^14 x 10^-6 x 2^20), so rate is the drift of 8
samples at offset P. ``cfo_rate`` carries rate to ``nvu_sfd``, which places its first tracking
window by it (NVU-1 SFD Unit Specification, section 4.3). A positive offset (the transmitter's
crystal fast against the receiver's, a positive W) shortens the received symbols, so the signal
moves towards earlier CIR taps and the rate is negative. The drift, the slips and the NCO word
follow F.

``cfo_ppm`` is latched in the cycle of ``seq_frame_end`` and held until the next one. It takes P_f
of section 6.4 when the fit of the frame has finished with a slope, and P otherwise, which covers
HOLD frames, frames without a confirmed SFD and a fit that has not finished.

The offset range of the design is +-50 ppm around the offset that NCO_INIT preloads, for a carrier
of up to 16 times the sample rate. The coarse estimate sets it, because the phase advance of one
symbol of N = 508 must stay below half a turn (61.5 ppm at 16 times the sample rate). NCO_INIT may
preload up to +-430 ppm, so that the total stays within the +-480 ppm that slips 256 cycles apart
can follow.

The table gives the error of ``cfo_ppm`` and of F that the float model of the phase detectors,
the loop and the fit reaches over 400 frames per row: 64 preamble symbols with detection at the
tenth, the example SFD of 8 symbols, NCO_INIT = 0, offsets uniform within +-40 ppm, and 12 dB per
symbol, which is the 30 dB accumulated-CIR peak-to-noise ratio of the accuracy targets. F at the
SFD is the word after the fit load of the preamble finish (section 6.5), which the PHR, the STS and
the payload start on. The loop column gives the worst F at the last preamble block, before that
load. The figures were produced by ``make ci`` (model test ``test_fit``) on commit 911491b.

=====  ===========  ========  ============  =========  ============  =============  ==========
N      STS          RMS       90 % within   Median     F at SFD,     Frames with    Loop F,
                                                       worst         F over 1 ppm   worst
=====  ===========  ========  ============  =========  ============  =============  ==========
508    none         0.055     0.087         0.036      0.20          0              0.29
508    1 segment    0.037     0.061         0.024      0.18          0              0.28
254    none         0.097     0.155         0.061      0.34          0              0.80
254    1 segment    0.040     0.068         0.026      0.26          0              0.66
124    none         0.213     0.358         0.143      0.73          0              3.62
124    1 segment    0.040     0.063         0.027      0.76          0              3.54
62     none         0.828     1.314         0.577      2.52          89             7.45
62     1 segment    0.041     0.071         0.026      2.30          83             7.71
=====  ===========  ========  ============  =========  ============  =============  ==========

All figures are in ppm. This specification requires, in every mode, F within 1 ppm of the true
word at the end of the preamble in every frame and ``cfo_ppm`` within 0.25 ppm RMS. The accuracy
target of 0.1 ppm RMS applies to N = 508 and is measured by the target run of the end-to-end
bench. The limit of this section holds at N = 124 to 508. At N = 62 it does not hold, and the
model test ``cfo_pull_in_model`` checks it in every mode.

At N = 62 the error is set by the number of preamble symbols that the template sees, not by the
loop. Detection at the tenth symbol, 12 DIFF projections and the settling time of 80 cycles (10
symbols at N = 62) leave about 28 template symbols before the SFD, and the fit of such a frame
reaches about 0.8 ppm RMS. With the true offset in place of the coarse word and the template
started at the detection, which no rule of this unit can do, 400 frames of the same conditions
give 0.29 ppm RMS and a worst F at the SFD of 1.02 ppm (``test_fit``, same commit). With one STS
segment the fit meets the RMS limit, and F is within 0.13 ppm of the true word at the frame end,
but not at the SFD.

Before the changes of sections 5.2, 6.3 and 6.5 the same run gave 8.7 ppm RMS at N = 62 without STS
(commit 5cc6c73). The coarse word came from four DIFF projections with an RMS error of 13 ppm,
and in about one frame in five the loop had not pulled it in by the end of the preamble. In the
design, the floor of 128 on the magnitude of four 31-chip DIFF projections (52 to 119 at the target
ratio) skipped the coarse word in every frame of the 31-chip modes, so the loop had to pull in the
whole offset, which it does only up to about 15 ppm. F ended a few ppm off also in frames that
pulled in, because the first gears of the loop leave their noise in I (the loop column). The wide
first updates of section 6.3 add to that noise at N = 62 and 124, which the fit load removes.

The float model takes each window as one value at the ratio per symbol, so it leaves out the noise
that the other taps of a tracking window add to its projection. It applies the coarse word without
the floor of section 5.2, which lies about three times below the magnitudes of the target ratio.
The DIFF projections suffer most from the missing noise, because the products of the noise taps of
two windows grow with the square root of K, not with K. The script
``dv/model/tests/cfo_coarse_chain.py`` runs 200 frames per 31-chip mode at the target level from
the channel through the front-end and correlator models and gives the coarse error below (commit
e7c8afb, run by hand outside CI). The DIFF projections take taps 14 to 21 (NVU-1 SFD Unit
Specification, section 5.2), and the rows over 32 taps show the same frames without that limit. The
last column counts the frames whose coarse error lies beyond the pull-in range of 20 ppm of section
5.2.

=====  =================================  ==========  ============  ===============
N      DIFF sum                           RMS, ppm    Worst, ppm    Beyond 20 ppm
=====  =================================  ==========  ============  ===============
62     section 5.2, K = 12                8.0         31.2          2 of 200
62     section 5.2 over 32 taps, K = 12   14.7        43.3          33 of 200
62     taps 14 to 21, K = 24, float       5.4         16.8          0 of 200
124    section 5.2, K = 6                 6.1         20.2          1 of 199
124    section 5.2 over 32 taps, K = 6    9.4         27.3          7 of 199
124    taps 14 to 21, K = 12, float       3.8         12.1          0 of 199
=====  =================================  ==========  ============  ===============

The coarse word is taken in every frame of the 31-chip modes, but its error still lies beyond the
pull-in range in about one frame in 100 at N = 62 and one in 200 at N = 124, and those frames are
expected to be lost in the design. At N = 124 one frame of the 200 gave no detection.

The end-to-end bench runs at a far higher ratio (about 38 dB per symbol at N = 62) and checks
``cfo_ppm`` and F at frame end (CFO_NCO) of every frame against 1 ppm, or 3 ppm at N = 62 with
fewer than 64 symbols. At that ratio the model test ``test_fit`` (N = 62, 16 SFD symbols, 300
frames per row, commit 911491b) keeps F at frame end and the fit within 0.12 ppm when detection
comes at the tenth symbol, and gives up to 0.78 ppm for both when it comes at the fortieth.

With 127-chip codes at the target ratio the remaining error comes from the STS source. The partial
sums add the L = 4 slot taps of the coarse peak slot (NVU-1 STS Unit Specification, section 4.5).
When the strongest path lies more than half a sample outside those taps, the partial sums carry
a weak or inverted sidelobe, yet they steer the loop at the full gain of section 6.3 and enter the
fit of section 6.4 with the weight of a clean block. In the target run (``make target`` on commit 7065cfc)
38 of the 400 frames are of this kind. They give 0.354 ppm RMS and 81 % of the squared error,
against 0.056 ppm for the other 362 frames. They include the frame whose CFO_PPM is 1.24 ppm off
and the four frames whose F ends more than 1 ppm off after moving during the STS updates. A replay
of the recorded loop words through the fit model gives CFO_PPM within 0.0003 ppm of the design's in
all 400 frames, so the error lies in the method of this section, not in its arithmetic. The test
``cfo_sts_slot_edge`` replays the worst frame and runs model frames with its offset and path
position. With the fit load of section 6.5 the target run gives 0.080 ppm RMS and no frame beyond
1 ppm (``make target``, commit ``fd416c5``), so the partial sums at the slot edge no longer break
the accuracy target there.

Three changes have been studied on the model, outside the test lists, and none of them is in the
design:

* the two fit sources pooled by the inverse of their residual variance (section 6.4), which in the
  replay of the 400 frames gives 0.052 ppm RMS and brings the worst frame from 1.24 to 0.19 ppm;
* the STS partial sums steering only the proportional term of the loop (sections 6.2 and 6.3),
  which lowers the RMS error of F in the model from 0.255 to 0.143 ppm;
* partial-sum taps that follow the path instead of the slot, which changes ``nvu_sts`` (NVU-1 STS
  Unit Specification, section 4.5).

7.2 Residual
------------

R is a signed residual of 32 bits with 20 fraction bits, in 1/128 sample. R(t) is the residual of
the undelayed samples that ``nvu_rfe`` delivers in cycle t, so R > 0 means that the signal lies
later than the receive timing assumes. ``acq_detect`` (section 5.2) clears R, the slip hold-off and
the hysteresis state, and from the next cycle on::

   R(t+1) = R(t) + rate(t) - 2^27 s(t+1)

where s(t+1) is +1 for a REPEAT slip issued in cycle t+1, -1 for a SKIP, and 0 otherwise. R stops
with the frame and holds its value.

7.3 Slips
---------

Slips are centred on the middle of the range that the SFD template covers. The template holds the
first ``NVU_SFD_TPL_MAX`` = 64 symbols accumulated into the CIR, because template and CIR start
with the same symbol and freeze and resume on the same symbols. With lo and hi in cycle t the
smallest and largest delayed residual R_d over the accumulated cycles of those symbols up to delayed
cycle t-2 (section 8.2, 1/16 unit, both 0 before the first accumulated cycle), the unit forms twice
the distance of R from their middle::

   D(t) = 2 R(t) - 2^16 (lo + hi)

A slip is issued in cycle t+1 when all of the following hold in cycle t:

* D(t) >= 2^27 + m_r (REPEAT) or D(t) <= -2^27 - m_s (SKIP), so R lies half a sample or more from
  the middle;
* slips are enabled (below);
* no slip was issued in the 255 cycles up to and including cycle t.

m_r and m_s are 0 while the threshold is armed and 2^24 otherwise, which moves the threshold out by
the margin ``NVU_CFO_MARGIN`` = 8 (1/16 sample). A REPEAT disarms the SKIP threshold, which is
armed again in the first later cycle with D >= -2^27 + 2^24, when R is back inside the band by the
margin. A SKIP likewise disarms the REPEAT threshold until D <= 2^27 - 2^24. ``acq_detect`` and
the reference capture arm both thresholds.

Slips are therefore at least ``NVU_SLIP_MIN_CYC`` = 256 cycles apart. ``cfo_slip_lane`` is always
0, so a slip applies to the whole cycle t+1. ``cfo_slip_cnt`` counts REPEAT slips as +1 and SKIP
slips as -1, saturating at the 16-bit limits. It is cleared at ``acq_detect`` and holds its value
after the frame.

Slips are enabled from ``acq_detect`` until the coarse load, and again from the capture of the
accumulation reference until the unit goes idle. At ``sfd_acc_start`` the unit takes the cycle tag
a = ``sfd_acc_time[32:3]`` of the first CIR sample, and in the cycle t in which ``rfe_dly_cyc``
equals a it captures the reference. The delayed residual of that cycle is then the first value of
lo and hi, and slips are enabled from cycle t+2 on. Slips are disabled in between, so no slip can
fall between the first CIR sample and the capture. A restart disables them again until the capture
of the next accumulation (section 9.2). The path drifts against the windows in these cycles and
while the range below widens, and ``nvu_sfd`` places its first window ahead by the drift that the
rate of NCO_INIT gives (NVU-1 SFD Unit Specification, section 4.3).

While the template fills, the range widens with the drift until R lies half a sample beyond its
middle, which is about a whole sample from its first value, and a slip then sends R half a sample
below the middle. From then on the range spans one sample and R follows a sawtooth around its
middle. lo and hi hold their values once the template is full and after the accumulation, so the
same rule runs through a longer accumulation, the STS, PHR and payload. Every window, projection,
CIR symbol, STS pulse and rake finger therefore lies within half a sample and the margin of the
centre of the template, where the projection of a 2 ns pulse keeps more than half its value at
every fractional delay. Note that a rule centred on the first value of R would not do this. Near
20 ppm it would slip just before the SFD and place the SFD symbols three quarters of a sample from
the centre of a template built on one side of them.

The margin needs the drift to turn back by 1/16 sample before a slip pair can form. R differs
from the drift of the true offset by about the loop's carrier phase error divided by the carrier
ratio (13), well below the margin, so a frame at a steady offset within the range has no slip
pair, also when the loop word dithers around zero. The range of R over the accumulation is at most
one sample and twice the margin, plus the drift of one cycle.

8 Residual reports
==================

8.1 Delayed residual
--------------------

The unit writes V(t) = R(t) >>> 16 (16 bits, 1/128 sample with 4 fraction bits) into a 128-word
circular buffer every cycle and reads it back so that the delayed residual is::

   R_d(t) = V(t - 96)

which belongs to the delayed samples of cycle t, tagged ``rfe_dly_cyc(t)``. The buffer is
``nvu_ram_2p``. Port B reads the word written 94 cycles earlier, and R_d(t) is that word registered
once, so R_d is a register in the cycle of its samples.

The words written up to the cycle of ``acq_detect`` hold R of an earlier frame. The unit reads them
as 0, so R_d(t) = 0 from the cycle after ``acq_detect`` to the 96th, whose delayed samples precede
the detection, and R_d(t) = V(t - 96) from the 97th on. Every delayed cycle of a frame therefore
carries the residual of that frame alone, also when the template, the CIR or the reference capture
start on samples from before the detection, as they do with HOLD.

The live residual for the rake fingers of ``nvu_dem`` is R_d rounded to 1/128 sample::

   cfo_res_live(t) = (R_d(t) + 8) >>> 4

It is registered from the same word, so in cycle t it belongs to the delayed samples that
``nvu_rfe`` presents in cycle t (``rfe_dly_i``, ``rfe_dly_q``, tag ``rfe_dly_cyc(t)``). A slip that
``rfe_dly_slip`` carries in cycle t is already contained in ``cfo_res_live`` of cycle t, which then
steps by 128 against its drift (down for REPEAT, up for SKIP). The output follows R_d while the unit
is active and holds its value while it is idle, and it is 0 after reset.

R counts from ``acq_detect`` and is not moved by the reference capture or by a restart, so only a
difference against a mean of the same frame has a meaning. ``nvu_dem`` interpolates its template by
``cfo_res_live - cfo_res_tpl``, which is the movement of its samples since the template was built.

8.2 Accumulation statistics
---------------------------

``sfd_acc_on`` in cycle t states that the delayed samples of cycle t-1 enter the CIR. The unit
keeps, over every such cycle, the sum S and the count n of R_d(t-1) and the sum S_Q of R_d(t-1)^2
(51 bits, unsigned) for the smear width of section 8.5. The preamble set is cleared at
``sfd_acc_start``.

Two more values of each delayed cycle t are summed beside R_d for the drift terms of section 8.3:

* T(t), the delayed cycles since the reference capture of section 7.3 (20 bits, unsigned). T is 0
  up to and including the capture cycle, then T(t+1) = min(T(t) + 1, 2^20 - 1). Every capture
  restarts it, and ``acq_detect`` clears it.
* K_d(t) = K(t - 96), where K(t) counts the slips of cycles up to t since ``acq_detect``, +1 for a
  REPEAT and -1 for a SKIP (16 bits, signed, wrapping). A slip is counted in the cycle in which
  ``cfo_slip`` is high, which is the cycle in which it reaches R, so a slip reaches K_d in the same
  cycle as R_d. Unlike ``cfo_slip_cnt``, K does not saturate.

The preamble set keeps S_T and S_K, the sums of T(t-1) and K_d(t-1) over the same cycles as S
(40 bits unsigned and 36 bits signed).

lo and hi of section 7.3 are kept apart from these. The cycle after an ``sfd_acc_sym`` that is
accumulated starts a new symbol, and only the cycles of the first 64 such symbols update lo and
hi. The same cycles form the template set, with the sum S_p and the count n_p of R_d (36 and 20
bits). They are the cycles of the symbols that the SFD template holds, because template and CIR
start, freeze and resume on the same symbols and the template keeps the first 64 (NVU-1 SFD Unit
Specification, section 5.1).

The mean weights every cycle with the weight that its symbol entered the CIR with, because an SFD
symbol of element 0 or -1 that entered at +1 would move the mean by about 2r/n samples (20 to 40 ps
at 40 ppm). ``sfd_acc_sym`` marks the delayed cycle in which a CIR symbol starts, whether it enters
or not, and the cycle after it starts a new symbol sum. The unit keeps the sum and count of R_d of
the last 16 started symbols in one ring, entry 0 holding the latest, and stops moving them at
``sfd_confirm``. Each entry i holds, over the cycles of its symbol, the sum S_i (23 bits) and count
n_i (7 bits) of R_d, the sum Q_i of R_d^2 (37 bits, unsigned), the sums S_T,i and S_K,i of T and
K_d (27 and 23 bits), and a bit b_i that is
set when the symbol belongs to the template set. A symbol that starts without entering the CIR
gets an entry of zeros. Two cycles after ``sfd_confirm``, ``sfd_acc_wt`` delivers the history masks
``sfd_acc_neg`` and ``sfd_acc_zero`` of ``nvu_sfd`` (NVU-1 SFD Unit Specification, section 8.3),
where bit i stands for entry i. The unit then takes, one entry per cycle over 16 cycles::

   S_w  = S   - sum over i of k_i S_i            n_w  = n   - sum over i of k_i n_i
   S_Qw = S_Q - sum over i of k_i Q_i            (52 bits, signed)
   S_Tw = S_T - sum over i of k_i S_T,i          S_Kw = S_K - sum over i of k_i S_K,i
   S_pw = S_p - sum over i of k_i b_i S_i        n_pw = n_p - sum over i of k_i b_i n_i

with k_i = 2 for a bit of ``sfd_acc_neg``, 1 for a bit of ``sfd_acc_zero`` and 0 otherwise. The
template holds an SFD symbol with the same weight as the CIR, since it adds the raw window of that
symbol. The smear width takes the same weights as the mean.

The STS set is found from the RMARKER, without help from ``nvu_sts``. With t_m the cycle of the
RMARKER capture below and d = t - t_m, the set holds R_d(t) of every cycle with
64 + 4,160 g <= d < 4,160 (g + 1) for g = 0 to G - 1, where G is the number of STS segments. These
are the 32,768 samples of each segment after its 512-sample gap, in whole cycles. The slips that
fall inside the STS move the segments by at most seven samples at 50 ppm and are ignored by the
set, but K_d counts them. The STS set also keeps S_Ts and S_Ks, the sums of T(t) and K_d(t) over
its cycles, its count n_s, and the sum S_Qs of R_d(t)^2 (45 bits, unsigned) for its smear width.
Every cycle of the STS set has weight 1. The STS set is cleared at ``sfd_confirm``.

The residual at the RMARKER is taken after ``sfd_commit``, in the first cycle t in which
``rfe_dly_cyc`` equals ``sfd_rmarker[39:10]``, together with T_m = T(t) and the slip count K_m.
``sfd_rmarker`` contains every slip whose first sample lies at or before the boundary sample::

   m_b = sfd_rmarker[39:7] + sfd_rmarker_skip          (whole samples)

(NVU-1 SFD Unit Specification, section 4.2), and K_m and r_m count exactly these slips. Every slip
applies from lane 0 of its cycle, so each slip of cycle t lies at or before m_b, and K_d(t) and
R_d(t) contain it. A slip of cycle t + 1 lies at or before m_b only when ``sfd_rmarker_skip`` is
set and ``sfd_rmarker`` lies on lane 7. That slip is the SKIP at the RMARKER's own sample, and the
capture adds it with its step of one sample (2048 in R_d)::

   c   = 1 when sfd_rmarker_skip = 1 and sfd_rmarker[9:7] = 7, otherwise 0
   K_m = K_d(t) - c
   r_m = (R_d(t) + 2048 c + 8) >>> 4

A slip of a later cycle is counted neither in ``sfd_rmarker`` nor in K_m. Note that a SKIP one
sample after an unmoved RMARKER on lane 7 gives the same ``sfd_rmarker`` as a SKIP at the RMARKER's
own sample, and only ``sfd_rmarker_skip`` tells the two apart.

The statistics of the preamble CIR are closed two cycles after ``sfd_confirm``. After the weighting
walk::

   cfo_res_mean = sign(S_w) x min(32767, floor((|S_w| + 8 n_w) / (16 n_w)))   (0 when n_w <= 0)

and ``cfo_res_valid`` rises with the mean. ``cfo_res_tpl`` is formed by the same rule from S_pw and
n_pw, and ``cfo_res_sts`` from S and n of the STS set, starting two cycles after its last cycle.

Each quotient comes from a shift-and-subtract engine of 15 steps, which starts with the dividend
bits above the 15 quotient bits in its remainder and saturates when they reach the divisor. One
engine forms ``cfo_res_mean`` and later ``cfo_res_sts``, and a second one forms ``cfo_res_tpl`` in
the same cycles as ``cfo_res_mean``. ``cfo_res_mean``, ``cfo_res_tpl`` and ``cfo_res_valid`` are
valid 35 cycles after ``sfd_confirm``, and ``cfo_res_sts`` 18 cycles after the last cycle of the
STS set. Note that the RMARKER passes the delayed stream up to
about 80 cycles after ``sfd_confirm``, so r_m can be taken after ``cfo_res_valid`` rises.

A CIR symbol start in the middle of a cycle counts the whole cycle to the new symbol, which moves
the mean by less than 0.05 LSB in every mode.

When the accumulation holds 64 symbols or fewer, the template set is the whole preamble set and
``cfo_res_tpl`` equals ``cfo_res_mean``. With a longer accumulation the template set covers its
first 64 symbols, and the two means differ by the drift between the two sets.

``acq_detect`` clears r_m, the five reports and ``cfo_res_valid``, and they hold their values
after the frame. With ``sfd_cancel`` no mean is formed.

8.3 Drift terms
---------------

Because R is the position of the signal against the receive timing, the first path in the CIR lies
at the mean of R over the accumulated samples and the RMARKER at r_m. The difference moves the
first path to the RMARKER. Over the cycles from a sample to the RMARKER, R changes by the sum of
the drift rates minus 2^27 for every slip in between, so the difference holds the integral of F
over 30 to 40 us, where 0.3 ppm of loop noise is worth about 10 ps. The unit therefore forms the
drift terms with the fitted slope in place of F and counts the slips exactly. They replace
r_m - ``cfo_res_mean`` and r_m - ``cfo_res_sts`` in the timestamps. K_m counts the same slips as
``sfd_rmarker`` (section 8.2), so a slip at or before m_b moves ``sfd_rmarker`` and enters the
term once with its step, and a later slip enters neither.

The terms are formed once per frame, starting in the first cycle in which the fit result of
section 6.4 is ready and r_m has been taken. When the fit has a slope, its drift rate is::

   rate_f = -((P_f x 17180) >>> 20)               (28 bits, 2^-20 of 1/128 sample per cycle)

with P_f of section 6.4, and each term is formed from the count, T sum and K sum of its set:
n_w, S_Tw and S_Kw of the preamble set for ``cfo_drift_rx``, and n_s, S_Ts and S_Ks of the STS set
for ``cfo_drift_sts``::

   A    = n T_m - S_T                             (44 bits, signed)
   B    = n K_m - S_K                             (40 bits, signed)
   X    = rate_f A - 2^27 B                       (72 bits, signed)
   term = floor(X / (2^17 n)), limited to -262143 and 262143

The term is 0 when n <= 0. A/n is the time from the mean of the set to the RMARKER in cycles and B/n
the mean count of slips in between, so X/n is the change of a residual that runs at the fitted rate
over that time, in 2^-20 of 1/128 sample, which is 2^-17 of the 1/1024 sample of the term. The
quotient is floored (rounded towards minus infinity) and never rounded to 1/128 sample here.
``nvu_seq`` adds the term to the first path at 1/1024 sample and rounds the sum once to the time
unit. The other terms of that sum are whole units of 1/1024 sample, so the rounded sum with the
floored term equals the rounded sum with the exact quotient in its place. The limit is 256 samples
either way.

When the fit has finished without a slope (a HOLD frame, or fewer than two updates in every
source), the terms fall back to the residuals of F, scaled to 1/1024 sample::

   cfo_drift_rx  = sat(8 (r_m - cfo_res_mean))
   cfo_drift_sts = sat(8 (r_m - cfo_res_sts))

where sat limits to -262143 and 262143. In a HOLD frame F is the constant NCO_INIT, so the
fallback and the fit form agree to within the rounding of r_m and the means to 1/128 sample.

The products share one multiplier of 28 by 44 bits, signed, with registered operands and product.
The quotients come from a shift-and-subtract engine of 18 steps on the magnitude. It divides
floor((abs(X) + c) / 2^17) by n, with c = 2^17 n - 1 for a negative X and 0 otherwise, starts with the
bits above the 18 quotient bits in its remainder, and saturates when they reach n. The sign is
applied to the quotient afterwards. ``cfo_drift_valid`` rises 48 cycles after the start cycle when
the fit has a slope and in the cycle after it otherwise, and both terms are valid with it.
``acq_detect`` clears both terms and ``cfo_drift_valid``, and they hold their values after the
frame. A computation still running when the unit goes idle is dropped, and ``cfo_drift_valid``
stays low.

The fit closes when the accumulations are over (section 6.4), so the slope covers every update
that came before the timestamps can be formed. In a frame with STS the fit covers the preamble, SFD
and STS updates and finishes about 220 cycles after the last STS pulse at the ADC port, so
``cfo_drift_valid`` rises at most about 280 cycles after it. In a frame without STS the fit closes
at ``cfo_res_valid``, 35 cycles after ``sfd_confirm``, and covers the preamble and SFD blocks only.
The data phase errors of the PHR and payload steer the loop and never enter the fit, so a frame
with payload has the same slope in its timestamp and in CFO_PPM. ``cfo_drift_valid`` then rises
at most about 140 cycles after ``sfd_confirm``, which is the RMARKER capture and the fit at their
latest plus the engine, long before ``nvu_fp`` has despread the CIR.

8.4 Use of the reports
----------------------

``nvu_seq`` adds ``cfo_drift_rx`` to the RX timestamp and ``cfo_drift_sts`` to the STS timestamp
at 1/1024 sample, and waits for ``cfo_drift_valid`` when it comes after ``fp_done`` (NVU-1 Frame
Sequencer Specification, section 6). ``sfd_rmarker`` contains the slips at or before m_b of
section 8.2, which are the slips that K_m counts. ``nvu_fp`` selects the smeared pulse template of the preamble lobe by
``cfo_res_span`` and that of the STS lobe by ``cfo_span_sts`` (section 8.5). ``nvu_dem`` follows the path between
slips with ``cfo_res_live - cfo_res_tpl`` (section 8.1).

The residual of a cycle belongs to the delayed samples that carry its tag, and a slip reaches R and
K_d in the same cycle tag in which it reaches the CIR, so R_d, T, K_d, the CIR, ``sfd_rmarker`` and
the STS set use one time base. A constant offset between R and the true drift cancels in the
difference, which depends only on the drift between the accumulated samples and the RMARKER.

8.5 Smear width
---------------

``nvu_fp`` refines each lobe against the pulse template smeared by a uniform box, with the box
width taken from ``cfo_res_span`` or ``cfo_span_sts`` (NVU-1 First-Path Specification, section
3.6). The residuals of an accumulation are not spread like a box. Near 40 ppm the drift over the
accumulation is a little under one sample, the values near its ends are thinly filled, and the SFD
symbols enter with their own weights. The unit therefore reports the width of the box that has the
same variance as the weighted residuals, which is sqrt(12) times their standard deviation.

For a set with count n, sum S and square sum Q of R_d (1/2048 sample), the width is::

   V     = n Q - S^2                                 (72 bits, signed)
   Z     = floor(sqrt(12 V))                         (38 bits, unsigned)
   width = min(255, floor((Z + 8 n) / (16 n)))       (1/128 sample)

and the width is 0 when n <= 0 or V <= 0. ``cfo_res_span`` takes n_w, S_w and S_Qw of the preamble
set after the walk of section 8.2, and ``cfo_span_sts`` takes n_s, S and S_Qs of the STS set, so
it is 0 in a frame without STS. V / n^2 is the weighted variance of R_d, and because 8n and 16n are
whole numbers, the width equals floor(sqrt(12 V) / (16 n) + 1/2) exactly. A residual that drifts
evenly over r gives a width of about r.

One engine forms both widths, each in 78 cycles, with the steps below. The products and the
square root are exact, so the result does not depend on the step order.

==========  ======  ============================================================================
Step        Cycles  Operation
==========  ======  ============================================================================
Load        1       n, S and Q taken, 12 Q and abs(S) formed, a zero result flagged for n <= 0 or
                    Q < 0
Products    29      12 n Q with ten 2-bit digits of n, then 12 S^2 with eighteen 2-bit digits of
                    abs(S) against 12 abs(S). Each digit times the shifted multiplicand is registered
                    and added into 12 V in the next cycle, so the last one adds in cycle 29
Root        38      Restoring square root of 12 V (76 bits), two radicand bits and one bit of Z
                    per cycle, with a zero result flagged in the first cycle for V <= 0
Divide      9       Saturation test (Z + 8n >= 4096 n), then eight shift-and-subtract steps
Write       1       The width is written to its output
==========  ======  ============================================================================

The engine starts for the preamble set in the cycle in which the mean engines start, 19 cycles
after ``sfd_confirm``, so ``cfo_res_span`` is final 97 cycles after ``sfd_confirm``. It starts for
the STS set two cycles after the last cycle of that set, so ``cfo_span_sts`` is final 80 cycles
after that last cycle. A start that finds the engine busy waits for it. ``cfo_res_valid`` does not
cover the widths, and ``nvu_fp`` reads them at fixed times after its own inputs (NVU-1 First-Path
Specification, section 2).

Both read times are met in every mode. The despreader of ``nvu_cir`` gives at most one tap per
cycle after ``sfd_confirm``, so the later ``cir_dsp_done`` comes at least 63 cycles after it
(N = 62), and ``nvu_fp`` reads ``cfo_res_span`` at least 126 cycles after ``sfd_confirm``. The
last STS window ends at most 12 cycles before the last cycle of the STS set (STS_CFG.OFFSET =
-128 at P = 8, with seven samples of slip), and ``sts_done`` follows the last window by at least
65 cycles, so ``cfo_span_sts`` is final at most 27 cycles after ``sts_done``.

``acq_detect`` and a restart clear both widths and stop the engine. Both widths hold their values
after the frame, and a width still in the engine when the unit goes idle is dropped.

9 Frame control, abort and reset
================================

9.1 Start and end
-----------------

The unit is idle after reset. ``acq_detect`` with ``seq_phase`` RX_HUNT starts a frame in any state.
The conditions below end it, and the unit is idle in the next cycle.

======================  ================================================================
Condition               Effect
======================  ================================================================
``seq_abort``           Idle, no update, load or slip after the abort cycle
``seq_rx_start``        Idle, W = ``cfg_nco_init`` loaded, I cleared
``seq_frame_end``       Idle, ``cfo_ppm`` and ``cfo_nco_end`` latched
Phase exit              ``seq_phase`` outside RX_HUNT to RX_END while active
``rst_n`` low           Every register clears, W = 0, ``cfo_coarse_done`` low
======================  ================================================================

An update whose angle is still in the CORDIC when the unit goes idle is discarded, and so is a fit
that has not finished. The reports,
``cfo_slip_cnt``, ``cfo_ppm`` and ``cfo_nco_end`` keep their values while the unit is idle, so the
host statistics taken four cycles after ``seq_frame_end`` see the frame's values also when an auto
re-arm loads NCO_INIT in between. W and F keep their values until the next ``seq_rx_start``.

9.2 Restart
-----------

``sfd_restart`` is taken in a cycle in which the unit is active and neither a condition of the table
above nor a frame start occurs. The detection check of ``nvu_sfd`` has then found the path away
from the window centre and re-centres the frame, so the carrier estimate stays good while every
accumulation starts again from the next ``sfd_acc_start``. The table lists what the restart keeps
and what it drops, all in the cycle after the restart cycle.

==================================  ==============================================================
State                               At the restart
==================================  ==============================================================
W, F, I, Wc, update count k         Kept, ``cfo_coarse_done`` stays high
Lagged word W_d and its queue       Kept
R, K, slip hold-off, arming         Kept running, the next capture arms both thresholds
``cfo_ppm``, ``cfo_nco_end``        Kept
Angles in the CORDIC                Discarded
Block sum, block count              Cleared, a partial block is dropped
Block magnitude mean A              Cleared, so the next accepted block sets it
Template projection count, r_s      Cleared, the next template projection has n = 1
Offset fit                          Sums, counts, first update, phase Q, template correction A,
                                    close, finishes and result cleared
Slips                               None after the restart cycle until two cycles after the next
                                    reference capture, ``cfo_slip_cnt`` = 0, lo = hi = 0
Reference and RMARKER captures      Disarmed
Preamble, template and STS sets     Cleared with the ring, the walk, both mean engines and the
                                    width engine
r_m, T_m, K_m                       Cleared
Reports                             ``cfo_res_mean``, ``cfo_res_span``, ``cfo_res_tpl``,
                                    ``cfo_res_sts``, ``cfo_span_sts``, ``cfo_res_valid``, both
                                    drift terms and ``cfo_drift_valid`` cleared
==================================  ==============================================================

An ``sfd_acc_start`` in the restart cycle is taken after the restart, so it arms the reference
capture of the new accumulation. An angle that leaves the CORDIC in the restart cycle or earlier
still updates the loop, because the loop is kept, but gives no fit point, because the fit is
cleared in that cycle.

The block magnitude mean is cleared because a template that starts again gives projections about
n times smaller than those of a template of n windows, and the old mean would drop every block.

R is not cleared. R_d lags R by 96 cycles, and a capture less than 96 cycles after the restart
would otherwise take lo and hi from a value of R from before the clear while the slip rule ran on
the cleared R. Because R counts on, the next capture centres the slips on the new accumulation in
the same way as the first capture of a frame does. T restarts at that capture as usual, and K_d
differences do not depend on the count at the restart.

10 Assertions
=============

The bound checkers ``nvu_cfo_chk``, ``nvu_cfo_fit_chk`` and ``nvu_cfo_term_chk`` check the rules below in every bench
that instantiates the unit.

=================================================================  ==========================
Rule                                                               Property
=================================================================  ==========================
Slips are at least 256 cycles apart                                ``a_slip_spacing``
A slip follows a cycle in which the unit was active and slips      ``a_slip_window``
were enabled
``cfo_slip_lane`` is 0 whenever ``cfo_slip`` is set                 ``a_slip_lane``
The count follows every slip by one in its direction and holds     ``a_slip_count``
otherwise
A slip against the direction of the previous one comes only with   ``a_slip_pair``
R back inside the band by the margin since then, or past the
band and the margin
Once the reference is taken and no slip is held off, R lies        ``a_residual_band``
within the band and the margin of the middle, plus the drift of
one cycle
``seq_rx_start`` loads ``cfg_nco_init``                             ``a_nco_start``
``cfo_nco_word`` changes only with ``cfo_nco_load``                 ``a_nco_stable``
``cfo_coarse_done`` rises exactly 80 cycles after the coarse load   ``a_coarse_order``
of the frame, or at once with HOLD
No load other than the start and no slip from an idle unit         ``a_idle_quiet``
Idle, without ``cfo_coarse_done`` or slip, after ``seq_abort``      ``a_abort_quiet``
The divider is never started while busy                            ``a_div_busy``
``cfo_res_valid`` rises only after a confirmed SFD                  ``a_mean_order``
At the RMARKER capture, ``sfd_rmarker_skip`` comes only with       ``a_mark_skip_lane``,
``sfd_rmarker`` on lane 7 and with a SKIP that reaches K in the    ``a_mark_skip_next``
next cycle
The width engine is never started while busy                       ``a_width_busy``
A smear width changes only when the width engine writes it, at a   ``a_width_write``
frame start or at a restart
The weighted count is at most the cycle count and at least that    ``a_weight_count``
count less twice the cycles of 16 symbols
No slip from a restart until two cycles after the next reference   ``a_restart_quiet``
capture
A restart clears ``cfo_slip_cnt``                                  ``a_restart_count``
A frame that leaves RX_END after its SFD confirm with fit updates  ``a_fit_at_end``
ends after the fit has finished
Every fit update arrives while the fit is open and idle            ``a_fit_spacing``
No NCO load of a running frame finds the lag queue full            ``a_fit_fifo``
The fit closes after the accumulations are over, in a frame with   ``a_fit_close``
STS at least 64 cycles after
The divider never runs with D = 0, and every step gives one        ``a_fit_divisor``,
quotient bit (remainder below twice the shifted divisor)           ``a_fit_remainder``
The fit result is ready within 56 cycles of the close              ``a_fit_latency``
A fit load comes only in the cycle after a finish that gave a      ``a_fit_load``
slope, at most twice in a frame with STS and once without
The fit result is set only by the finishing steps                  ``a_fit_valid``
``cfo_drift_valid`` rises only after the fit result is ready and   ``a_drift_order``
r_m has been taken
``cfo_drift_valid`` rises 48 cycles after that, or 1 in the        ``a_drift_latency``
fallback
The drift terms change only while ``cfo_drift_valid`` is low       ``a_drift_stable``
The drift divider is never loaded while busy                       ``a_drift_busy``
Every step of the drift divider leaves the remainder below the     ``a_drift_remainder``
divisor
=================================================================  ==========================
