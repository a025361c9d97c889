.. ============================================================================
.. cir.rst : CIR accumulator and despreader specification
.. ============================================================================

===================================
NVU-1 CIR Unit Specification
===================================

1 Design
========

``nvu_cir`` accumulates the derotated samples of one receive chain coherently over the preamble,
despreads the sum with the preamble code into a 512-tap complex CIR, and keeps two CIR buffers so
that the previous CIR stays readable by the host. ``nvu_top`` holds one instance per chain.

The samples are added into eight two-port accumulation banks (128 x 48 each), eight
read-modify-writes per cycle, at 24 bits per I and Q. The banks hold a superperiod of
S = lcm(N, 8) entries, so the eight samples of a cycle always fall in eight different banks and
each tap of the symbol has S/N copies. Whole-sample slips from ``nvu_cfo`` move the entry map. A
slip that sends two samples of one cycle to one bank parks the later one in a pending register.

After the SFD is confirmed and the bank pipeline and the pending register have drained, the
despreader reads both ports of every bank, folds the S/N copies of each tap and correlates the
folded symbol with the code. The rounded taps are streamed to ``nvu_fp`` and written into the
working half of a 1,024 x 48 single-port result RAM. The host reads the other half, the
published buffer, and publishing swaps the two.

The unit runs from ``clk`` and ``rst_n`` only and never stalls its sample input.

The longest code and the largest spreading factor are the parameters ``LONG_CODE_LEN`` and
``MAX_SPREAD`` of ``nvu_cir``, which default to ``NVU_CIR_LC_LONG`` = 127 and 4. Every simulation
and the full-size synthesis use the defaults, and this document describes them. Smaller values
serve only the reduced-size layout of the unit (NVU-1 Synthesis and Layout Set-up, section 7.2).

2 Ports
=======

The ports are listed below. Lane k of a lane vector is held in bits ``[k*10 +: 10]``. Every input
is sampled on the rising edge of ``clk``. "Cycle c" is the cycle in which an input is high.

======================  ===  =====  ===========================================================
Port                    Dir  Width  Description
======================  ===  =====  ===========================================================
``clk``                 in   1      Clock, 62.4 MHz
``rst_n``               in   1      Asynchronous reset, active low
``seq_abort``           in   1      Abort pulse
``seq_phase``           in   4      Sequencer phase, not used by the unit
``rfe_i``               in   80     Derotated I samples, 8 lanes of 10-bit two's complement
``rfe_q``               in   80     Derotated Q samples, same layout
``rfe_valid``           in   1      Samples valid
``rfe_cyc``             in   30     Cycle tag, system time bits [39:10] of lane 0
``cfg_prf``             in   1      0: L = 4 (62.4 MHz), 1: L = 2 (124.8 MHz)
``cfg_code_len``        in   1      0: Lc = 31, 1: Lc = 127
``cfg_cir_shift``       in   4      Despreader output shift s
``host_code``           in   256    Preamble code, element i in bits [2i+1:2i]
``sfd_acc_start``       in   1      Start an accumulation
``sfd_acc_time``        in   33     Sample time (system time bits [39:7]) of the first sample
``sfd_acc_freeze``      in   1      Freeze from the next symbol boundary
``sfd_acc_resume``      in   1      Resume from the next symbol boundary
``sfd_confirm``         in   1      SFD confirmed, end the accumulation and despread
``sfd_cancel``          in   1      SFD failed, discard the accumulation
``sfd_restart``         in   1      Re-centre, discard the accumulation and wait for a new start
``cfo_slip``            in   1      Slip command
``cfo_slip_dir``        in   1      0: REPEAT, 1: SKIP
``cfo_slip_lane``       in   3      First affected lane
``fp_done``             in   1      First path finished on the working buffer
``host_pub_en``         in   1      The operation owns the host result set and may publish
``host_cir_rd``         in   1      Host read request
``host_cir_addr``       in   9      Host read tap, 0 to 511
``cir_host_rdata``      out  48     Host read data, I in [23:0], Q in [47:24]
``cir_host_ready``      out  1      Host read data valid, one cycle
``cir_dsp_valid``       out  1      Despread tap valid
``cir_dsp_tap``         out  9      Tap index of that tap
``cir_dsp_i``           out  24     Despread tap I
``cir_dsp_q``           out  24     Despread tap Q
``cir_dsp_done``        out  1      Despreading finished, one cycle
``cir_dsp_buf``         out  1      Working buffer of the current or last despread
``cir_idle``            out  1      Neither accumulating nor despreading
``cir_acc_count``       out  13     Symbols accumulated
``cir_skip_count``      out  13     Symbols skipped while frozen
``cir_sat``             out  1      Sticky saturation of the accumulation or the despread
``cir_pub_valid``       out  1      A CIR is published
``cir_pub``             out  1      One cycle after each publish
``cir_slip_defer``      out  1      A slip command was deferred or dropped, one cycle
======================  ===  =====  ===========================================================

``cfg_prf`` and ``cfg_code_len`` are sampled in the cycle of an accepted ``sfd_acc_start``.
``cfg_cir_shift`` and ``host_code`` are sampled when despreading begins and must not change from
``sfd_confirm`` to ``cir_dsp_done``. A code element 2'b01 is +1, 2'b11 is -1, and 2'b00 and 2'b10
are 0.

3 Modes
=======

The mode fixes the dimensions below. The entries of the superperiod fill words 0 to S/8 - 1 of
every bank.

=========  ========  ===  =====  ======  =====  ========  ========  ==========
PRF        Lc        L    N      S       S/N    K         Blocks    Groups
=========  ========  ===  =====  ======  =====  ========  ========  ==========
62.4 MHz   31        4    124    248     2      32        4         16
62.4 MHz   127       4    508    1,016   2      32        16        64
124.8 MHz  31        2    62     248     4      16        4         16
124.8 MHz  127       2    254    1,016   4      16        16        64
=========  ========  ===  =====  ======  =====  ========  ========  ==========

K is the number of taps the despreader computes at once, Blocks is ceil(N/K) and Groups is the
number of cycles in which one block sees every folded tap (section 6.2).

4 Accumulation
==============

4.1 Input alignment
-------------------

Every command input is aligned with the samples present on ``rfe_i`` and ``rfe_q`` in the same
cycle, as the interface conventions state for slips. The input cycle X below is the cycle whose
samples carry ``rfe_cyc`` = X. Lane k of it has sample time 8X + k. A cycle with ``rfe_valid``
low carries no samples, does not advance the entry map and ignores a slip command.

4.2 Start
---------

``sfd_acc_start`` is accepted only in a cycle in which ``cir_idle`` is high, and is ignored
otherwise. An accepted start samples the mode and drives ``cir_idle`` low from the next cycle.
Both symbol counts and ``cir_sat`` read zero from the second cycle after it. The first accumulated
sample n0 is the sample with sample time ``sfd_acc_time``. It is tap 0 of the first symbol. It may
arrive in the cycle of the start or any later cycle less than 2^29 cycles later. If the cycle that should carry it has
already passed, n0 is lane 0 of the first valid input cycle from the start cycle on, so the start
cycle itself supplies n0 when it is valid. No earlier sample is accumulated.

4.3 Entry map
-------------

Every valid sample n from n0 on has a position p(n), counted in entries from n0:

* p(n0) = 0;
* p(n) = p(n-1) + 1 for an ordinary sample;
* p(n) = p(n-1) for the first sample of a REPEAT slip;
* p(n) = p(n-1) + 2 for the first sample of a SKIP slip.

Sample n is added into entry e(n) = p(n) mod S, which is held in bank e mod 8 at word e div 8.
Its tap is p(n) mod N and its symbol number is floor(p(n) / N). Sample n starts a symbol when it is
n0 or when its symbol number is larger than that of sample n-1. A SKIP over a boundary therefore
makes the sample after the skipped position the start of the symbol. Each symbol is either
accumulated whole or skipped whole.

4.4 Slips
---------

A slip command in input cycle X with lane j applies to lane j of cycle X, so lane j is the first
sample of the slip. Lane 0 makes the slip take effect at the cycle boundary. A slip applies only to
samples after n0. Slip commands are processed from the cycle that carries n0 until the accumulation
has stopped (section 4.6) and every position below S has passed. Outside this window they are
ignored and never deferred. In the cycle that carries n0, a slip at lane j less than or equal to
the lane of n0 is ignored. Slips after the stop have no effect on the result.

Applied slips must be at least ``NVU_SLIP_MIN_CYC`` = 256 cycles apart. A slip command that
arrives less than 256 cycles after the last applied slip of the same accumulation is deferred to
the same lane of the first valid input cycle at least 256 cycles after that slip. While a deferred
slip waits, a further slip command is dropped. ``cir_slip_defer`` is high for one cycle, two
cycles after the input cycle of each deferred or dropped command. The first slip of an
accumulation is never deferred.

4.5 Freeze and resume
---------------------

The unit keeps a target state, set to accumulate by an accepted start, to frozen by
``sfd_acc_freeze`` and to accumulate by ``sfd_acc_resume``. When both arrive in one cycle the
freeze wins. At every symbol start, the symbol takes the target state as it stands after the
commands of the input cycle that carries the symbol start. A command therefore acts from the first
symbol whose first sample lies in its own input cycle or later, and a freeze followed by a resume
before the next symbol start has no effect.

``cir_acc_count`` counts the accumulated symbols and ``cir_skip_count`` the frozen ones, up to the
stop of section 4.6. Both saturate at 8,191 and hold their values until the next accepted start.
A count changes two cycles after the input cycle that carries the symbol start.

4.6 Stop
--------

``sfd_confirm`` stops the accumulation. It acts like a freeze that no resume can undo: the
symbol in progress is completed when it is being accumulated, no symbol after it is accumulated
or counted, and the unit then drains. If the unit is frozen when ``sfd_confirm`` arrives, the
accumulation stops in that input cycle.

4.7 Accumulated contents
------------------------

When the accumulation stops, entry e of the superperiod holds

    A[e] = sum of x(n) over every accumulated sample n with e(n) = e,

separately for I and Q, for every e from 0 to S-1. An entry that received no sample holds zero.
Samples of skipped symbols, samples before n0 and samples after the stop contribute nothing.
The result depends neither on the position of the slips within a cycle nor on the order of the
additions.

Every read-modify-write saturates its 24-bit result to [-2^23, 2^23 - 1] and sets ``cir_sat`` if
it had to. An entry receives one sample per S/N symbols, plus one for each REPEAT slip on it, so
no entry can saturate in an accumulation of fewer than 16,000 symbols, and the reference model can
use exact sums.

4.8 Bank pipeline
-----------------

The facts below are internal, but the unit checker relies on them.

* A new accumulation clears what it uses. The first access to every position p < S writes its
  sample instead of adding it, because it is the first access to that entry since the start. While
  the unit is frozen or stopped and positions below S remain, it keeps writing zeros at those
  positions, so every entry has been written before despreading. A skipped position below S is
  written with zero.
* A REPEAT slip at lane j > 0 adds the two samples before the access. A REPEAT slip at lane 0
  accesses the entry of lane 7 of the previous cycle again one cycle later.
* A SKIP slip at lane j > 0 sends lanes 0 and 7 to one bank. Lane 7 is parked in the pending
  register and added at the next access to its entry, or written in the first cycle without any
  access. A SKIP slip at lane 0 puts no two samples in one bank.
* The read is issued three cycles after the input cycle and the write two cycles after the read,
  so an entry is written five cycles after its input cycle. The last two results of every bank
  are forwarded to a read of the same word, so back-to-back accesses to one entry add exactly.
* The pending register is free whenever a SKIP slip arrives. It empties at the next access to its
  entry, at most S/8 + 2 cycles later, or in the first cycle without accesses, and slips are at
  least 256 cycles apart.

5 Drain
=======

Despreading begins when all of the following hold: the accumulation has stopped, every position
below S has been written, no access is in the bank pipeline, and the pending register is empty.
When ``sfd_confirm`` arrives while the unit is frozen and at least S positions have passed, this
takes at most 8 cycles.

6 Despreading
=============

6.1 Result
----------

The despreader folds the copies of every tap and correlates the folded symbol with the code,
separately for I and Q:

    F[m] = sum of A[m + jN] for j = 0 to S/N - 1,  m = 0 to N-1

    h[k] = sum of c_i F[(k + iL) mod N] for i = 0 to Lc-1,  k = 0 to N-1

h is exact (34 bits). The output tap is rounded half up and saturated:

    y[k] = sat24(floor(h[k] / 2^s + 1/2))

where s is ``cfg_cir_shift`` (0 to 15) and sat24 limits to [-2^23, 2^23 - 1]. For s = 0 the tap is
h[k] itself. A tap that saturates sets ``cir_sat``.

6.2 Schedule
------------

The despreader computes K consecutive taps at once in 8L accumulators. For each block of K taps it
streams the folded symbol past the accumulators, 2L folded taps per cycle, and adds each folded
tap with its code element into every accumulator of the same residue mod L. This is 64 ternary
additions per cycle for L = 4 and 32 for L = 2. A block takes Groups cycles. The finished block is
copied to an output register while the next block is computed, and the next block waits only if
the output register has not been emptied.

6.3 Output stream
-----------------

Taps 0 to N-1 leave in increasing order, one per cycle at most, with ``cir_dsp_valid`` high and
the tap index on ``cir_dsp_tap``. In the same cycle the tap is written to address
``{cir_dsp_buf, tap}`` of the result RAM. Gaps between taps depend on the mode and on host reads.
``cir_dsp_done`` is high for one cycle, one cycle after the last tap. ``cir_dsp_buf`` names the
working buffer from the start of despreading and holds it until the next despreading begins.
Taps N to 511 of the working buffer are not written.

``cir_idle`` is high again from the cycle of ``cir_dsp_done``. In the largest mode
``cir_dsp_done`` comes at most 1,100 cycles after ``sfd_confirm``, when the unit is frozen at the
confirmation and at least S positions have passed.

7 Result buffers and host port
==============================

7.1 Buffers
-----------

Result RAM address ``{b, k}`` holds tap k of buffer b. One buffer is published and the other is
the working buffer, which is always the one not published. After reset nothing is published and
the working buffer is 0.

``fp_done`` publishes when ``host_pub_en`` is high in its cycle and a despread has finished
(``cir_dsp_done`` in an earlier cycle) that has not yet been followed by ``fp_done``, by an abort
or by the start of another despread. Publishing makes that working buffer the published one, with
its N, and sets ``cir_pub_valid`` from the next cycle on. ``fp_done`` without ``host_pub_en``
publishes nothing, and the next despread overwrites the same working buffer. Any other
``fp_done`` is ignored, and so is an ``fp_done`` in the cycle of ``seq_abort``.
``cir_pub_valid`` is cleared only by reset.

7.2 Host reads
--------------

A read is outstanding from its ``host_cir_rd`` cycle through its ``cir_host_ready`` cycle, and
``host_cir_rd`` while a read is outstanding is ignored. An accepted read in cycle c returns
``cir_host_ready`` high for one cycle in cycle c+3, with ``cir_host_rdata`` valid in that cycle
only. The data is tap ``host_cir_addr`` of the buffer published in cycle c. It is zero when nothing
is published or when the tap is N or above for the N of that buffer.

The result RAM has one port. A host read takes it in the cycle after ``host_cir_rd`` and the
despreader writes only in cycles that no host read takes, so the host latency is fixed and the
despreader keeps at least three of every four cycles.

8 Cancel, abort and reset
=========================

The outcome of each stop condition is given below.

==================  ==============  ===========================================================
Event               Acts in         Effect
==================  ==============  ===========================================================
``sfd_cancel``      accumulation    ``cir_idle`` high two cycles later. The banks and pending
                                    register are discarded. Counts and ``cir_sat`` hold. No
                                    despreading.
``sfd_restart``     accumulation    As ``sfd_cancel``. The next ``sfd_acc_start`` begins a new
                                    accumulation.
``seq_abort``       every state     ``cir_idle`` high in the next cycle. Commands in the abort
                                    cycle are ignored. A despread in progress stops without
                                    ``cir_dsp_done``, and the taps it wrote stay in the working
                                    buffer. Counts and ``cir_sat`` hold.
``rst_n`` low       every state     Counts, ``cir_sat`` and ``cir_pub_valid`` clear. The RAMs
                                    keep undefined contents, which are never read unwritten.
==================  ==============  ===========================================================

``sfd_cancel`` in the input cycle of ``sfd_confirm`` wins over it, and a later ``sfd_cancel`` is
ignored. The accumulation states are those from an accepted ``sfd_acc_start`` until the confirmation
stops the accumulation, whether the unit waits for the first sample, accumulates or is frozen.
``sfd_restart`` is taken in any of them, including the cycle of ``sfd_acc_start`` itself, whose
start it then drops, and is ignored in every other state. ``nvu_sfd`` issues it only before a
commit, and its next ``sfd_acc_start`` follows at least 8 cycles later. In every case the published
buffer and host reads are unaffected, except that reset unpublishes. A start accepted in the cycle
in which ``cir_idle`` rises is served normally.

9 Latencies and bounds
======================

The timing figures a testbench needs are summarised below, in cycles.

=====================================================  ========================
Item                                                   Value
=====================================================  ========================
``sfd_acc_start`` to ``cir_idle`` low                  1
Input cycle of a symbol start to count change          2
Input cycle of a slip command to ``cir_slip_defer``    2
Minimum applied slip spacing                           256
Bank read-modify-write, read to write                  2 (at most 4 allowed)
Confirm while frozen to despreading start              at most 8
Confirm to ``cir_dsp_done``, N = 508 or 254            at most 1,100
Last ``cir_dsp_valid`` to ``cir_dsp_done``             1
``fp_done`` to ``cir_pub_valid`` and window switch     1
``host_cir_rd`` to ``cir_host_ready``                  exactly 3
``seq_abort`` to ``cir_idle`` high                     1 (bound 8)
``sfd_cancel`` to ``cir_idle`` high                    2
``sfd_restart`` to ``cir_idle`` high                   2
=====================================================  ========================

10 Verification
===============

The bound checker ``nvu_cir_chk`` holds the assertions below. They run in every simulation that
includes the checker list.

=====================  ========================================================================
Assertion              Rule
=====================  ========================================================================
``a_conserve``         The accepted samples since the start equal the values in flight plus the
                       values already handed to the banks, for I and Q separately.
``a_pend_free``        A parked sample never finds the pending register occupied.
``a_dsp_drained``      No bank access and no pending sample exists while the despreader runs.
``a_abort_idle``       ``cir_idle`` is high in the cycle after ``seq_abort``.
``a_rmw_exact``        Every bank write equals a zero-latency reference of the bank, so
                       back-to-back accesses to one word add exactly (one per bank).
=====================  ========================================================================

The SymbiYosys proof ``cir_banks`` connects the routing stage and two banks at a small size (two
lanes, two banks of four words, samples in [-1, 1], 8-bit sums). Free inputs drive the lane
operations, skipped-entry writes and parked samples under the rules the entry map guarantees, and
the banks are read back through the despreader ports once drained. Every entry must then hold the
sum of the samples sent to it. The proof is bounded to a depth of 11 steps, enough for a parked
sample to be merged or written alone, for back-to-back accesses to one word and for the drain and
read-back. It takes about one minute. Removing either forwarding path of a bank or the pending
merge makes it fail.
