.. ============================================================================
.. dem.rst : PHR and payload receiver
.. ============================================================================

==================================
NVU-1 Demodulator Specification
==================================

1 Design
========

``nvu_dem`` receives the PHR and the payload of a frame and writes the decoded octets into the RX
buffer. It works on the delayed sample stream of the acquisition chain (``cfg_chain``), which
carries the frame timing of ``nvu_sfd`` ahead of the samples it refers to. At ``sfd_commit`` the
unit reads the 32 taps of the SFD template, keeps the four strongest as rake fingers, and schedules
every data burst from ``sfd_rmarker``. Each finger despreads both candidate bursts of a symbol with
the scrambler chip polarities, and the fingers are combined with conjugate weights taken from the
template. Between slips the path drifts against the fingers by up to about half a sample, so the
weights are renewed from the template interpolated to the path position that the residual of
``nvu_cfo`` gives, every time that position has moved by 1/8 sample. The combined values give the
soft position and polarity bits of the symbol. A soft Viterbi decoder turns them into the PHR bits
and, after the PHR has been checked, into the payload bits, which pass through the RS decoder and
the payload CRC on their way into the RX buffer. Once per 512 samples the unit gives ``nvu_cfo`` a
decision-directed phase error, so the carrier loop stays closed through PHR and payload.

The air format (burst positions, scrambler, code, PHR fields, RS blocks and CRC) is the one of the
NVU-1 Air Format Specification, section 6. The unit runs from ``clk`` and ``rst_n``, never stalls
the stream, and sustains 27.2 Mb/s, one symbol every two cycles.

The receiver takes the payload rate and length from the PHR. Because they are known only after
the PHR has been decoded, the payload is demodulated from a replay buffer that runs further behind
the delayed stream than the PHR does (section 3.2).

2 Ports
=======

The ports are listed below. Lane vectors hold lane k at ``[k*W +: W]`` and chain vectors hold
chain 0 in the low half.

=======================  ===  =====  ===========================================================
Port                     Dir  Width  Description
=======================  ===  =====  ===========================================================
``clk``                  in   1      Clock, 62.4 MHz
``rst_n``                in   1      Asynchronous reset, active low
``seq_phase``            in   4      Sequencer phase
``seq_abort``            in   1      Abort pulse
``seq_rx_start``         in   1      Operation start or re-arm, clears the results later
``cfg_prf``              in   1      0: 62.4 MHz, 1: 124.8 MHz mean PRF
``cfg_chain``            in   1      Acquisition chain, whose delayed stream is demodulated
``cfg_payload``          in   1      The frame carries PHR and payload
``cfg_sts_segs``         in   2      STS segments, 0, 1, 2 or 4
``host_code``            in   256    Preamble code, elements 0 to 13 seed the scrambler
``rfe_dly_*``            in          Delayed stream of both chains with its slips
``sfd_commit``           in   1      Frame timing committed, starts the unit
``sfd_confirm``          in   1      SFD confirmed
``sfd_cancel``           in   1      Frame cancelled
``sfd_rmarker``          in   40     RMARKER time
``sfd_rmarker_skip``     in   1      ``sfd_rmarker`` holds a SKIP at the RMARKER's own sample
``cfo_res_live``         in   16     Residual of the delayed samples, 1/128 sample, signed
``cfo_res_tpl``          in   16     Mean residual of the SFD template, 1/128 sample, signed
``cfo_res_valid``        in   1      ``cfo_res_tpl`` valid, level
``dem_tpl_addr``         out  5      Template read tap
``sfd_tpl_data``         in   48     Template tap, one cycle after the address
``dem_phr_valid``        out  1      PHR decoded with a good CRC, level
``dem_phr_err``          out  1      PHR decoded with a CRC error, level
``dem_done``             out  1      Payload finished, level
``dem_pay_err``          out  1      Payload error, level, valid with ``dem_done``
``dem_rx_len``           out  10     PHR LEN field, valid with ``dem_phr_valid``
``dem_rx_rate``          out  1      PHR RATE field, valid with ``dem_phr_valid``
``dem_rs_fixed``         out  11     RS symbols corrected in the payload, valid with ``dem_done``
``dem_buf_we``           out  1      RX buffer write
``dem_buf_addr``         out  8      RX buffer word address
``dem_buf_wdata``        out  32     RX buffer word, octet 4a + b in bits [8b+7:8b]
``dem_phase_valid``      out  1      Phase error valid, one cycle per 512-sample block
``dem_phase_err``        out  16     Phase error, 2^16 per turn, signed
=======================  ===  =====  ===========================================================

3 Frame timing
==============

3.1 Start
---------

The unit starts at ``sfd_commit`` when ``cfg_payload`` is set and ``seq_phase`` is one of RX_TRACK
to RX_END. The PHR starts at sample::

   P0 = sfd_rmarker[39:7] + L_sts

with L_sts = 0 without STS and G x 33,280 + 512 with G segments. Template tap t of the finger
stands for the path at sample offset t - 16 from this position (NVU-1 SFD Unit Specification,
section 11). The first PHR burst is scheduled once the finger scan of section 4 has finished and
the SFD has been confirmed. P0 and the slip boundary B of section 3.3 are always formed from
``sfd_rmarker`` and ``sfd_rmarker_skip`` of the ``sfd_confirm`` cycle, because a slip that arrives
between commit and confirm can still move the RMARKER (NVU-1 SFD Unit Specification, section 7.3).
When the finger scan has finished before the confirmation, the schedule starts in the
``sfd_confirm`` cycle itself and takes both inputs of that cycle directly. Otherwise it uses the
values registered at the confirmation.

Both conditions belong to the frame that started the unit. The end of the finger scan and
``sfd_confirm`` are registered only while the unit is in its scan state, and they are cleared when
the unit returns to idle. A confirm that comes while the unit is idle, such as that of a frame
without payload, is ignored, so it can never start the PHR of a later frame. The confirm follows the
commit by about N/8 - 2 cycles, at least five, and the finger scan takes 36 cycles, so neither can
come in the cycle of ``sfd_commit`` in which the unit starts.

3.2 Replay buffer
-----------------

From the start, every word of the delayed stream of chain ``cfg_chain`` is written into a circular
buffer of 256 words in ``nvu_ram_2p``. A word holds the samples, the valid bit and the slip command
of its cycle, the value of ``cfo_res_live`` presented in the same cycle, and the slip count q of
section 4.3. The unit reads the buffer ``NVU_DEM_LAG_PHR`` = 24 cycles behind the write for the
PHR, so that the finger scan (36 cycles after the commit) ends before the first PHR sample is read
even at N = 62, where the commit leads the RMARKER in the delayed stream by only 30 cycles. Once
the PHR has been decoded with a good CRC the read falls back to ``NVU_DEM_LAG_PAY`` = 240 cycles,
from the cycle after ``start_pay`` on. The word read in cycle x is the word written in cycle
x - 1 - lag, with the lag in force in cycle x - 1, and it keeps its own cycle tag, so a jump back
only replays words. The payload must therefore be ready to start within 216 cycles of the moment
at which the read of the PHR reaches the payload start. With the decoder latencies of section 11
it is ready after about 100 cycles.

3.3 Slips
---------

A slip read from the buffer with sample time s = {tag, ``rfe_dly_slip_lane``} moves every burst
that has not started and starts at or after s by +1 sample (REPEAT) or -1 sample (SKIP). The slip
boundary is::

   B = sfd_rmarker[39:7] + sfd_rmarker_skip

A slip with s at or before B is already counted in ``sfd_rmarker`` and is ignored. B lies one
sample after ``sfd_rmarker`` only when ``nvu_sfd`` has folded a SKIP at the RMARKER's own sample
into it, because that sample now lies at ``sfd_rmarker`` + 1 (NVU-1 SFD Unit Specification,
section 7.3). Every slip whose sample time is not after the last one taken is ignored as well,
because the replay reads the same words twice.
Once every PHR symbol has been scheduled, a slip after the payload start is not taken from the PHR
read but from the replay, so that it still moves the payload bursts. The fingers keep their
offsets from the burst, and a burst that has started when a slip arrives keeps its position.

4 Rake fingers
==============

4.1 Finger selection
--------------------

At the start the unit reads template taps 0 to 31, one per cycle. Each tap T = I + jQ (18 bits per
part) is ranked by abs(I) + abs(Q). The four largest are kept in order, and a tap replaces an entry
only when it is strictly larger, so of two equal taps the lower tap index ranks first. The weights
are scaled by one common shift s, the smallest value for which every part of every kept tap
satisfies abs(part) < 2^(7+s)::

   w_f = (I_f >>> s) + j (Q_f >>> s)          (8 bits per part, two's complement)

Finger f sits on template tap t_f and has the offset d_f = t_f - 16 samples. The taps t_f and the
shift s are fixed for the whole frame. The weights above form the scan set, which combines the
symbols until the first renewed set is in force (section 4.2). The finger count is the parameter
``FINGERS`` of ``nvu_dem``, which defaults to ``NVU_DEM_FINGERS`` = 4. Every simulation and the
full-size synthesis use the default, and a single finger serves only the reduced-size layout of the
unit (NVU-1 Synthesis and Layout Set-up, section 7.2).

4.2 Weight renewal
------------------

The path lies later than it did in the template by the displacement::

   D = cfo_res_live - cfo_res_tpl             (1/128 sample, limited to -256 to 255)

where ``cfo_res_live`` is the residual stored with the word that is read from the replay buffer
(section 3.2) and ``cfo_res_tpl`` is the input in the cycle of that read. The residual of
``nvu_cfo`` belongs to the delayed samples presented with it (NVU-1 Offset Tracker Specification,
section 8.1), so D follows the samples that the rake is summing, also while the payload replays
older words. The template mean is formed 35 cycles after ``sfd_confirm``, which can be later than
the PHR start, so renewals wait for ``cfo_res_valid``. The weights interpolate the template at a
resolution of 1/16 sample::

   E = (D + 4) >>> 3                          (1/16 sample, -32 to 32)
   k = E >>> 4,  p = E - 16 k                 (p from 0 to 15)

A renewal forms three weight sets, one for each slip count that can hold while they are in use.
The table gives them.

=====  ==========  =============  =========================
Set    Slip count  Displacement   Centre tap u of finger f
=====  ==========  =============  =========================
W(-1)  q - 1       D + 128        t_f - k - 1
W(0)   q           D              t_f - k
W(+1)  q + 1       D - 128        t_f - k + 1
=====  ==========  =============  =========================

q is the slip count of the word on which the renewal starts (section 4.3). A REPEAT slip lowers the
residual by 128 and moves every later burst one sample later, so the set for q + 1 is formed at
the displacement D - 128. Each part P (I or Q) of the weight of finger f is the template
interpolated at u - p/16 from the four taps u - 2 to u + 1 and scaled by the shift s of the
scan::

   v = c_p,0 T_P[u-2] + c_p,1 T_P[u-1] + c_p,2 T_P[u] + c_p,3 T_P[u+1]      (27 bits, signed)
   w = max(-128, min(127, v >>> (8 + s)))

Template taps outside 0 to 31 count as zero. With p = 0 the weights are the template taps, so W(0)
equals the scan set for E = 0. A weight saturates only when the interpolation reaches taps that are
not fingers. The pulse is wider than one sample, so four taps follow it more closely than linear
interpolation between two. The coefficients c_p,i in the table below, in 1/256, are the
least-squares fit of the interpolated template to the template of a path moved by p/16 sample,
over every fractional position of the path, for the pulse of the NVU-1 Air Format Specification,
section 7, rounded to integers.

==  ======  ======  ======  ======
p   c_p,0   c_p,1   c_p,2   c_p,3
==  ======  ======  ======  ======
0   0       0       256     0
1   -6      16      254     -13
2   -12     33      248     -23
3   -18     53      240     -32
4   -24     73      228     -38
5   -30     94      214     -42
6   -35     116     197     -44
7   -39     137     179     -44
8   -42     158     158     -42
9   -44     179     137     -39
10  -44     197     116     -35
11  -42     214     94      -30
12  -38     228     73      -24
13  -32     240     53      -18
14  -23     248     33      -12
15  -13     254     16      -6
==  ======  ======  ======  ======

A renewal starts in a cycle x in which all of the following hold:

* the unit is in the PHR, decode or payload state, that is from the cycle after ``start_phr`` on;
* ``cfo_res_valid`` is high;
* no renewal is running;
* the word read in cycle x is valid;
* no renewal has started since the PHR start, or abs(D - D_last) >= 16, or q differs from q_last,
  where D_last and q_last are the displacement and slip count of the last renewal started.

D and q are those of cycle x. For every finger in turn, and within a finger for W(-1), W(0) and W(+1)
in turn, the unit reads the four taps u - 2 to u + 1, one tap per cycle in cycles x + 1 to
x + 12F, and sums their products with one multiplier per part. The three new sets replace the
previous ones at once, together with their slip count, and are in force from cycle x + 12F + 5
(x + 53 with four fingers). The next renewal can start in that cycle. A slip moves D by 128 and q
by one, so it starts a renewal as soon as the running one has finished. The slip count alone also
starts one, so that sets of the current count follow even when the residual does not step in the
same word.

4.3 Slip count and choice of set
--------------------------------

The slip count q of a buffer word counts the slips of the delayed stream of chain ``cfg_chain``
from the start of the unit up to and including that word, +1 for a REPEAT and -1 for a SKIP,
modulo 4. Only differences of q are used.

A symbol has the slip count of the word in which its bin-1 burst starts, the word of tag b >> 3
for the first sample b of that burst as scheduled. It closes in the cycle in which the word of tag
(e >> 3) + 5 is read, e being the last sample of its bin-1 burst, and both of its bins are
combined with one of the sets in force in that cycle. A word can be read twice, so the read meant
is the one that demodulates the block of the symbol: the PHR read at ``NVU_DEM_LAG_PHR`` for a PHR
symbol and the replay from the cycle after ``start_pay`` for a payload symbol. With j = (q_symbol - q_set) mod 4, it takes
W(0) for j = 0, W(+1) for j = 1 and W(-1) for j = 3. A symbol that closes before the first renewed
sets are in force takes the scan set.

A set is therefore applied only while the slip count that it was computed for holds. When a slip
lands while a renewal runs, or between the word of a renewal and a symbol that the renewal serves,
the symbol differs from the sets by one count and takes the neighbouring set, whose weights belong
to the path after that slip. The renewal that the slip starts then brings sets centred on the new
count. Slips are at least 256 cycles apart and a renewal takes 53 cycles, so j = 2 cannot occur
(it would take W(0)).

The table gives the latencies.

==========================================  ==============
Step                                        Cycles
==========================================  ==============
``sfd_commit`` to the first template read   1
``sfd_commit`` to fingers and scan set      36
Start of a renewal to its sets in force     12F + 5 (53)
==========================================  ==============

5 Bursts
========

5.1 Schedule
------------

Symbol j of the PHR starts at n_0 = P0 + 64 j, and symbol j of the payload at
n_0 = P0 + 2,432 + N_d j, both moved by the slips. The hop h and the chip polarities come from the
scrambler of the NVU-1 Air Format Specification, section 6.2, seeded from ``host_code`` at the PHR
start and run on into the payload. Every symbol gives two candidate bursts, bin 0 at
n_0 + h N_cpb and bin 1 at n_0 + N_d/2 + h N_cpb, each with the chip reference
r_i = 1 - 2 z_{q+i} for i = 0 to N_cpb - 1.

5.2 Despreading
---------------

For finger f and bin b the despread sum is::

   S_{f,b} = sum over i of r_i x[n_b + i + d_f]

where x is the complex sample of the acquisition chain (10 bits per part) and n_b the burst start.
S has 15 bits per part. The combined value of bin b is::

   Y_b = sum over f of conj(w_f) S_{f,b}          (26 bits per part)

6 Soft metrics
==============

With A_b = Re(Y_b) the symbol gives::

   sel   = 1 when |A_1| > |A_0|, otherwise 0
   m_pos = |A_1| - |A_0|
   m_pol = -A_sel

so a positive metric favours a coded 1 in both cases. The metrics are scaled by a running amplitude
V. Let a = max(abs(A_0), abs(A_1)). V is set to a by the first PHR symbol and then follows::

   V = V + ((a - V) >>> 3)

after every symbol, and it is divided by 4 (V >> 2) at the start of a payload at 27.2 Mb/s,
because the burst has a quarter of the PHR chips. Symbol j is scaled with the V left by symbol j-1
(with its own a for the first PHR symbol). With p the position of the leading one of V and
k = max(p - 2, 0), the soft value of a metric m is::

   soft(m) = sign(m) x min(|m| >> k, 7)           (4 bits, two's complement)

so the mean amplitude maps to 4 to 7 and zero is an erasure. The pair (soft(m_pos), soft(m_pol))
goes to the Viterbi decoder, m_pos for generator 133 and m_pol for generator 171.

The pairs pass through a two-entry queue that gives the decoder at most one pair every second
cycle. At 27.2 Mb/s the last bursts of two successive symbols can end 13 samples apart (hop 1,
then hop 0 with a SKIP slip between them), so pairs can be ready in consecutive cycles. With s
SKIP slips between two symbols j apart, their last bursts end at least (16j - 9 - s)/8 cycles
apart, so a pair waits at most (9 + s)/8 cycles. The longest payload at 40 ppm holds at most seven
slips, so no pair waits more than two cycles and two entries are enough. The phase error of
section 8 takes the combined values without this wait.

7 Decoding and framing
======================

7.1 PHR
-------

The PHR is one coded block of 38 symbols, 32 header bits and six tail bits. The header bits h_0 to
h_31 are packed into four octets, h_{8k} in bit 0 of octet k, and run through the CRC-16. The PHR
is good when the CRC register is zero after all four octets, that is when PHR_CRC matches. LEN is
h_0 to h_9 and RATE is h_10, and RSVD is ignored.

7.2 Payload
-----------

From LEN the unit derives M = LEN + 2, D = ceil(8M / 6), B = ceil(D / 55), the size
k' = D - 55 (B - 1) of the last block and the symbol count N_pay = 6 (D + 8B) + 6. The divisions
are done by constant reciprocals that are exact over the LEN range. The payload is one coded block
of N_pay symbols. Its decoded bits, without the tail, are grouped into 6-bit RS symbols, the first
bit in bit 0, and passed block by block, k data symbols then 8 parity symbols, to the RS decoder.
The D corrected data symbols are unpacked into octets, the first bit in bit 0. The first LEN octets
are written into the RX buffer and all M octets run through the CRC-16, which must end at zero.

7.3 RX buffer
-------------

Octet i is written into word i/4, bits [8(i mod 4)+7 : 8(i mod 4)]. A word is written when its
fourth octet is complete or when it holds the last octet, and the bytes of a last partial word
above the last octet are zero. Words are written in order, once each, and never in consecutive
cycles. Nothing is written for a PHR with a CRC error.

8 Phase error
=============

For every symbol the decided bin gives the value E = abs(A_sel) + j Im(Y_sel) sign(A_sel), which
removes the BPSK modulation. The values of eight symbols at 6.8 Mb/s, or 32 symbols at 27.2 Mb/s,
that is of one 512-sample block, are summed. The PHR and the payload start new blocks, and a partial
block at the end of the PHR is dropped. The sum is shifted right (arithmetic) by the smallest amount
that leaves the leading one of abs(Re) OR abs(Im) at bit 14 or below. A vector with a negative real
part is then turned by half a turn, with the angle z starting at 2^15 instead of 0. Fifteen
vectoring iterations i = 0 to 14 follow on 18-bit x and y: when y is negative, x = x - (y >>> i),
y = y + (x >>> i) and z = z - a_i, otherwise x = x + (y >>> i), y = y - (x >>> i) and z = z + a_i,
with a_i = round(2^16 atan(2^-i) / 2 pi), that is 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20,
10, 5, 3, 1 and 1. The final z leaves on ``dem_phase_err`` (2^16 per turn) with ``dem_phase_valid``.
Because the weights are the conjugate of the template interpolated to the path, the angle is the
carrier phase against the template, which the loop of ``nvu_cfo`` drives to zero. Note that payload
values lag the delayed stream by ``NVU_DEM_LAG_PAY`` cycles more than those of the PHR.

9 Results and errors
====================

The results are held from the PHR verdict until ``seq_abort`` or until three cycles after the next
``seq_rx_start``, so the statistics taken four cycles after the frame end see them even when an
auto re-arm follows at once. The table gives the outcomes.

=========================  =============================================  ======================
Case                       Outputs                                        Sequencer
=========================  =============================================  ======================
PHR CRC good               ``dem_phr_valid``, ``dem_rx_len``,             RX_PHR to RX_DATA
                           ``dem_rx_rate``
PHR CRC error              ``dem_phr_err``, unit idle, no buffer write    PHR_ERR failure,
                                                                          re-arm when enabled
Payload good               ``dem_done``                                   RX_DATA to RX_END
RS block uncorrectable     ``dem_done`` with ``dem_pay_err``, octets      PAY_ERR, frame
or payload CRC error       written as decoded                             completes
=========================  =============================================  ======================

The unit returns to idle in the cycle after ``seq_abort``, ``seq_rx_start``, ``sfd_cancel`` or a
``seq_phase`` outside RX_TRACK to RX_END, and after its own PHR error or payload end. A running
weight renewal is dropped, and the next frame starts again from its own scan set. A frame
without payload never starts it. ``rst_n`` clears every control register and the results.

10 Latencies
============

The latencies below are in cycles.

=================================================================  ========================
Item                                                               Value
=================================================================  ========================
``sfd_commit`` to the fingers                                      36
Replay lag of the PHR and of the payload                           24 and 240
Combined value Y of a symbol to its soft pair                      2 to 4
Last combined value of a block to ``dem_phase_valid``               19
``seq_abort`` to idle                                              1
=================================================================  ========================

11 Decoder interfaces
=====================

The decoders are separate modules inside the unit. Each has ``dem_clear``, which returns it to
idle in the next cycle, and none applies backpressure.

``nvu_dem_vit`` takes one soft pair at a time, never in consecutive cycles, with ``vit_in_first``
on the first symbol of a block and ``vit_in_last`` on its last. It gives one bit per symbol, tail
bits included, in order, with ``vit_out_last`` on the last bit of the block. A block of at most 88
symbols ends within 2n + 12 cycles of its last input and any block within 300 cycles.

``nvu_dem_rs`` takes one 6-bit symbol at a time, at least two cycles apart, with ``rs_in_first``
and the data count ``rs_in_k`` on the first symbol of a block. It gives the k corrected data
symbols in order, one per cycle, with ``rs_out_last`` on the last, and with it ``rs_out_fail``
(block uncorrectable, output as received) and ``rs_out_nerr`` (symbols corrected, 0 to 4).

``nvu_dem_crc`` holds the CRC-16 register. ``crc_init`` clears it, ``crc_valid`` adds one octet
bit 0 first, and ``crc_zero`` reports a zero register one cycle after the octet.
