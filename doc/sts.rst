.. ============================================================================
.. sts.rst : STS keystream and STS CIR specification
.. ============================================================================

============================
NVU-1 STS Unit Specification
============================

1 Design
========

``nvu_sts`` generates the scrambled timestamp sequence keystream and accumulates one 64-tap STS
CIR per receive chain. One iterative AES-128 core with its own key expansion runs in counter mode
and fills a keystream FIFO. The FIFO feeds ``nvu_tx`` with pulse polarities while a frame is sent,
and the STS correlator while a frame is received. The keystream format and the counter block are
those of the NVU-1 Air Format Specification, sections 5.2 and 5.3.

During reception the unit follows the delayed sample stream of ``nvu_rfe``. From the RMARKER time
given by ``nvu_sfd`` it counts the position of every sample, moving the count with every slip
after the RMARKER, and adds each sample that falls in the 64-sample window of an STS pulse into
the tap of that window, multiplied by the pulse polarity. The 64 complex taps of each chain are
held in flops. When the last window has passed, the taps are streamed to ``nvu_fp`` and
``sts_done`` ends the RX_STS phase. Partial sums of one tap go to ``nvu_cfo`` during the
segments so that the carrier loop stays closed.

The correlator has three stages. The input stage aligns the eight samples of a cycle to their
positions, the window stage moves the pulse window and takes keystream bits, and the accumulate
stage adds the weighted samples into the 64 taps of each chain. Every stage keeps up with one input
cycle per cycle, so the unit never stalls the sample stream.

The transmit half, ``nvu_tx_sts`` inside ``nvu_tx``, places the STS pulses after the SFD and
takes their polarities from the FIFO (section 5).

The tap count is the parameter ``STS_TAPS`` of ``nvu_sts``, which defaults to ``NVU_STS_TAPS`` =
64. Every simulation and the full-size synthesis use the default, and this document describes it.
A smaller value serves only the reduced-size layout of the unit (NVU-1 Synthesis and Layout
Set-up, section 7.2).

2 Ports
=======

The ports of ``nvu_sts`` are listed below. Vectors that carry both chains hold chain 0 in the low
half, and lane k of a lane vector is held in bits ``[k*10 +: 10]`` of its chain.

======================  ===  =====  ===========================================================
Port                    Dir  Width  Description
======================  ===  =====  ===========================================================
``clk``                 in   1      Clock, 62.4 MHz
``rst_n``               in   1      Asynchronous reset, active low
``seq_phase``           in   4      Sequencer phase
``seq_abort``           in   1      Abort pulse
``seq_tx_start``        in   1      TX frame start, restarts the keystream
``seq_rx_start``        in   1      Hunting start or re-arm, restarts the keystream
``cfg_prf``             in   1      0: P = 8 (62.4 MHz), 1: P = 4 (124.8 MHz)
``cfg_sts_segs``        in   2      MODE.STS, 0, 1, 2 or 4 segments
``cfg_sts_offset``      in   8      STS_CFG.OFFSET, signed taps
``cfg_sts_frame``       in   32     STS_FRAME, frame counter F
``cfg_chain``           in   1      Not used
``host_sts_key``        in   128    Key K
``host_sts_iv``         in   128    IV
``tx_sts_take``         in   2      Keystream bits taken by ``nvu_tx`` in this cycle, 0 to 2
``sts_tx_bits``         out  2      Next two keystream bits, bit 0 first
``sts_tx_valid``        out  1      At least two keystream bits are held
``rfe_dly_i``           in   160    Delayed I samples, 2 chains x 8 lanes x 10 bits
``rfe_dly_q``           in   160    Delayed Q samples, same layout
``rfe_dly_valid``       in   2      Delayed samples valid, per chain
``rfe_dly_cyc``         in   60     Cycle tag of the delayed samples, per chain
``rfe_dly_slip``        in   2      Slip command on the delayed stream, per chain
``rfe_dly_slip_dir``    in   2      0: REPEAT, 1: SKIP
``rfe_dly_slip_lane``   in   6      First affected lane, per chain
``sfd_confirm``         in   1      SFD confirmed
``sfd_rmarker``         in   40     RMARKER time in CIR tap numbering
``sfd_rmarker_skip``    in   1      ``sfd_rmarker`` holds a SKIP at the RMARKER's own sample
``fp_sts_rd``           in   1      STS CIR read request from ``nvu_fp``
``fp_sts_addr``         in   6      STS CIR read tap, 0 to 63
``sts_cir_valid``       out  1      STS CIR tap valid
``sts_cir_tap``         out  6      Tap index, 0 to 63
``sts_cir_i``           out  48     Tap I, 24 bits per chain, stream or read data
``sts_cir_q``           out  48     Tap Q, 24 bits per chain, stream or read data
``sts_done``            out  1      STS CIR finished, one cycle
``sts_sat``             out  1      Sticky saturation of either STS CIR
``sts_part_valid``      out  1      Partial sum valid, one cycle
``sts_part_i``          out  48     Partial sum I, 24 bits per chain
``sts_part_q``          out  48     Partial sum Q, 24 bits per chain
``sts_underrun``        out  1      Keystream underrun, one cycle
``sts_busy``            out  1      Keystream or STS CIR active
======================  ===  =====  ===========================================================

Both chains carry the same slip commands and the same cycle tags. The unit takes the slip, cycle
tag and valid of chain 0 for both chains, and the bound checker asserts that the chains agree.
The configuration is sampled at every keystream restart and held until the next one.

3 Keystream
===========

3.1 Counter mode
----------------

A pulse ``seq_tx_start`` or ``seq_rx_start`` with ``cfg_sts_segs`` not zero restarts the
keystream: the FIFO is emptied, the block index b is set to zero and the counter block
V_0 = (IV + F x 2^32) mod 2^128 is formed. Blocks V_b = V_0 + b are then encrypted in order and
their outputs enter the FIFO, so keystream bit m is bit 127 - (m mod 128) of the output of block
m div 128, with the output byte o_0 in bits [127:120]. Keystream bit 0 gives polarity +1 and bit 1
gives -1. A start with ``cfg_sts_segs`` zero stops the generator and empties the FIFO.

The AES core takes one cycle to load V_b XOR K and one cycle per round, so a block is finished 11
cycles after it starts. The counter is added in 32-bit parts over four cycles, after the restart
and again after every block start, while the core runs. The round keys are expanded from K alongside the rounds and are never
stored. A block starts in the cycle after the previous one has been taken by the FIFO.

3.2 FIFO
--------

The FIFO holds two 128-bit blocks and the finished block in the core, 384 bits in all. It delivers
the next three keystream bits in order, and up to three can be taken in one cycle. The takers are
``nvu_tx`` during a transmission and the window register of the correlator (section 4.3) during a
reception, never both.

The demand is at most two bits per cycle on average at P = 4, and three in a cycle with a SKIP
slip. One block therefore lasts at least 42 cycles, while the core refills a block in 12 cycles.
The first bit is needed at least 350 cycles after the restart in every mode, when the FIFO has
been full for a long time. A take of more bits than the FIFO holds is an underrun: ``sts_underrun``
is asserted for one cycle, the host sets ERR.STS_UNDERRUN, and the missing bits read as 0. The
bound checker asserts that no underrun occurs.

4 STS CIR
=========

4.1 Sample positions
--------------------

In the cycle c in which ``sfd_confirm`` is high, the unit enters reception of the STS. It samples
``sfd_rmarker`` and ``sfd_rmarker_skip`` in cycle c + 3, because a late slip can still move them
two cycles after the confirm. M = ``sfd_rmarker``[39:7] is the RMARKER sample time and
B = M + ``sfd_rmarker_skip`` is the slip boundary. The input cycle present in cycle c + 5 fixes
the position count, and tracking starts with the input cycle present in cycle c + 6. The taps,
``sts_sat`` and the partial sums are cleared in cycle c + 6.

Lane k of a tracked input cycle with tag X carries sample time u = 8X + k. The delayed stream must
be valid in every cycle while the unit tracks, as it is for a whole reception. Its position is
p(u) = u - M, corrected by the slips taken so far. A slip command at lane k is taken only when
the position of lane k before the correction is greater than ``sfd_rmarker_skip``, that is when its
sample lies after B, because ``nvu_sfd`` already counts every slip up to B in ``sfd_rmarker``. B
lies one sample after M only when a SKIP at the RMARKER's own sample has moved ``sfd_rmarker``
(NVU-1 SFD Unit Specification, section 7.3). A taken REPEAT subtracts one from the position of
lane k and of every later sample, so two samples share one position. A taken SKIP adds one, so
one position has no sample. The first tracked input cycle must lie before the RMARKER
sample. In the shortest mode (N = 62) the delayed stream carries the RMARKER about 20 cycles after
``sfd_confirm``, and more in the other modes, so tracking always starts early enough.

4.2 Accumulation rule
---------------------

With O the signed value of ``cfg_sts_offset``, STS tap t (0 to 63) corresponds to tap
``cfg_cir_peak`` + O + t of the preamble CIR. Pulse m, the j-th pulse of segment g, owns the
window of positions::

   w_m(t) = 512 + 33,280 g + P j + O + t,      t = 0 to 63

Each sample whose position equals w_m(t) is multiplied by the polarity of keystream bit m and added
into tap t of its chain, I and Q separately. Windows of different segments never overlap, and a
sample can belong to the windows of 64/P pulses of one segment. The I and Q taps are 24-bit two's
complement. All terms from one input cycle into one tap are added
first and then added into the tap with saturation at -2^23 and 2^23 - 1. A saturation sets
``sts_sat``, which stays set until the next start of tracking.

4.3 Window register
-------------------

The unit holds the polarities of 18 consecutive pulses in a window register and takes keystream
bits as pulses enter it, so every keystream bit is taken exactly once and in order. A pulse that
does not exist (j below zero or at least 32,768 / P) enters as zero and takes no bit. Between two
segments the position is reduced by 33,280 when it passes 33,024 within the gap, and the segment
number is incremented.

4.4 Completion and output
-------------------------

The last window ends at position 33,280 (G - 1) + 32,768 - P + 575 + O. Within five cycles after
the tracked input cycle that carries that position, the taps are streamed: ``sts_cir_valid`` is
high for 64 consecutive cycles with ``sts_cir_tap`` counting 0 to 63 and both chains on
``sts_cir_i`` and ``sts_cir_q``. ``sts_done`` is high for one cycle in the cycle after the last
tap. The taps keep their values until the next start of tracking.

From the cycle after ``sts_done`` on, ``nvu_fp`` can read any tap at random: a cycle with
``fp_sts_rd`` high and tap ``fp_sts_addr`` gives that tap of both chains on ``sts_cir_i`` and
``sts_cir_q`` in the next cycle, one tap per cycle. A read during the stream is ignored, because the
stream owns the read port until ``sts_done``.

Note that the stream depends on the input cycle boundaries only through the saturation rule. A
model that keeps the sum in more than 24 bits is bit-exact whenever ``sts_sat`` stays clear.

4.5 Partial sums
----------------

Tap T_pk = -O lies on the coarse peak position, which is the first sample of the peak code slot
moved by the drift lead of the NVU-1 SFD Unit Specification, section 4.3. The true peak can lie
anywhere in the L samples of that slot (same specification, section 12), so the partial sums cover
the slot taps T_pk to T_pk + L - 1, with L = 4 at P = 8 and L = 2 at P = 4. A single tap is not
enough, because with a narrow pulse two taps before the peak carry little more than sidelobes and
the self-noise of the random polarities, and the angle of such a sum is noise. Slot taps outside 0
to 63 are left out, and T_pk is clamped to 0 to 63.

The unit adds every term that it adds into a slot tap of each chain also into a 24-bit partial
register, which wraps and never saturates. When the lane-0 position of a tracked input cycle,
counted within the segment from 512 + O, has passed a multiple of 1,024 between 1,024 and 32,768,
the registers restart from that input cycle. Their previous contents are driven on ``sts_part_i``
and ``sts_part_q`` with ``sts_part_valid`` for one cycle, five cycles after that input cycle. Each
segment therefore gives 32 partial sums, one every 128 cycles. The registers are cleared at the
segment change in the gap, so the terms after the last partial sum of a segment are not reported.

5 Transmission
==============

``nvu_tx_sts`` is started by ``nvu_tx`` in the last cycle of the SFD with the offset of that
cycle's lane 0 from the RMARKER (-8 to -1 samples). It counts the sample offset d of lane 0 from
the RMARKER and sends pulse m on the lane whose offset is 512 + 33,280 g + P j, with the code
{bit, 1'b1} of keystream bit m. The pulses of one cycle take the keystream bits in lane order, at
most two per cycle, with ``tx_sts_take`` giving their count. The other lanes carry zero. The unit
stops after the last pulse of segment G - 1, or at ``seq_abort``.

Because the pulses of a cycle are known from the lane-0 offset alone, the STS does not move the
RMARKER, and the pulse port carries the STS in the cycles that the sequencer gives to TX_STS. A
cycle that needs more bits than ``sts_tx_valid`` promises raises ``sts_underrun`` in ``nvu_sts``.

6 Control, abort and reset
==========================

The unit is idle after reset, with the FIFO empty and the taps zero. ``seq_abort`` returns it to
idle in the next cycle: the AES core stops, the FIFO is emptied and tracking or streaming ends
without ``sts_done``. Tracking and streaming also end without ``sts_done`` when ``seq_phase`` is
IDLE, ABORT or REARM, which covers every timeout and failure, and a re-arm restarts the keystream
with its ``seq_rx_start``. The sequencer takes a failure in one cycle and shows the new phase in the
next, which is the cycle in which a registered ``sts_done`` would appear. ``sts_done`` and
``sts_cir_valid`` are therefore gated with ``seq_phase`` of their own cycle as well as of the cycle
before, so neither is ever high in IDLE, ABORT or REARM. ``sts_busy`` is high while the core runs,
the FIFO holds bits or the CIR is tracked or streamed.

Key and IV are write-only and are written only while the block is idle. ``nvu_host`` refuses a
write while STATUS.BUSY is set and sets ERR.BUSY_KEY, so the key and IV never change while the
unit uses them.

7 Latencies and bounds
======================

The figures below are design bounds that the tests and the bound checker use.

==========================================================  ======================
Item                                                        Value
==========================================================  ======================
Restart to the first block in the FIFO                      17 cycles
AES block                                                   11 cycles
``sfd_confirm`` to ``sfd_rmarker`` sample                   3 cycles
``sfd_confirm`` to the first tracked input cycle            6 cycles
Last window position on the delayed stream to the stream    at most 5 cycles
Stream length                                               64 cycles
``seq_abort`` to idle                                       1 cycle
==========================================================  ======================

8 Verification
==============

The bound checker ``dv/checkers/nvu_sts_chk.sv`` asserts the properties below.

======================  ======================================================================
Assertion               Property
======================  ======================================================================
a_no_underrun           No take exceeds the bits held
a_take_tx_only          ``tx_sts_take`` is at most two and zero outside TX_STS
a_fifo_bound            The two FIFO blocks never hold more than 256 bits
a_chains_agree          Both chains carry the same valid, cycle tag and slip
a_stream_first          The stream starts at tap 0
a_stream_order          ``sts_cir_tap`` counts 0 to 63 in consecutive cycles
a_done_after_stream     ``sts_done`` follows the last tap by one cycle
a_abort_idle            The unit is idle one cycle after ``seq_abort``
a_track_early           The first tracked input cycle lies before the RMARKER sample
a_slip_bound            In segment 0 a slip is taken exactly when its sample lies after B
a_key_stable            Key and IV do not change while ``sts_busy`` is set
a_take_one_user         The transmitter takes no bits while the receiver tracks
a_track_valid           The delayed stream stays valid while the unit tracks
a_track_gapless         The tag of the tracked delayed stream counts by one
a_done_phase            ``sts_done`` comes in RX_STS only
======================  ======================================================================

The unit bench ``nvu_sts_tb`` runs the tests of ``dv/tests/sts_unit.list``, whose post-check
``check_sts`` compares the keystream and the STS CIR of both chains bit-exactly with the reference
model ``nvu_model.sts`` at both PRFs, in 1, 2 and 4 segments, with slips, saturation and an abort.
The model takes its keystream from AES-128 of the cryptography package. The top-level STS tests
are in ``dv/tests/sts.list`` (NVU-1 Test Plan, section 8).

The unit is synthesized and timed in IHP SG13G2 as part of the whole design by ``make synth``, and
its reduced size is laid out by ``make pnr-nvu_sts`` (NVU-1 Synthesis and Layout Set-up, sections
6 and 7).
