.. ============================================================================
.. interface.rst : NVU-1 ports, registers and unit interfaces
.. ============================================================================

=============================
NVU-1 Interface Specification
=============================

1 Block
=======

NVU-1 is a two-chain impulse-radio UWB ranging baseband. It runs on one clock, ``clk`` at 62.4 MHz,
and one asynchronous active-low reset, ``rst_n``. Every sample port carries eight samples per cycle,
lane 0 first in time. The host sees the block through one APB4 slave and one interrupt line. The air
format is specified in the NVU-1 Air Format Specification, the receive front end and acquisition in the
NVU-1 Receive Front-End Specification, the CIR unit in the NVU-1 CIR Unit Specification, the offset
tracker in the NVU-1 Offset Tracker Specification, SFD detection and frame timing in the NVU-1 SFD
Unit Specification, the sequencer in the NVU-1 Frame Sequencer Specification, the PHR and payload
receiver in the NVU-1 Demodulator Specification and the encoders and decoders in the NVU-1 Channel
Coding Specification. The STS keystream and the STS CIR are specified in the NVU-1 STS Unit
Specification, the first path and PDoA in the NVU-1 First-Path Unit Specification, and the rules
that turn their results into timestamps and the attack flag in the NVU-1 Ranging Results
Specification.

1.1 Time base
-------------

System time is a 40-bit count of units of 1/(128 x 499.2 MHz), about 15.65 ps. It advances by 1,024
units every cycle, so bits [9:0] of the counter are always zero. The sample of lane k in cycle c, at
the ADC ports and at the pulse port alike, is at system time ``T(c) + 128 k``, where ``T(c)`` is the
counter value in cycle c. Every time in this document is modulo 2^40. A time A is said to be before a
time B when ``(B - A) mod 2^40`` lies in [1, 2^39 - 1].

1.2 Ports
---------

The top level ``nvu_top`` has the ports below. Vectors that carry lanes hold lane k at bits
``[k*W +: W]``. Vectors that carry both chains hold chain 0 in the low half.

=================  ====  =====  ================================================================
Port               Dir   Width  Description
=================  ====  =====  ================================================================
``clk``            in    1      Clock, 62.4 MHz
``rst_n``          in    1      Asynchronous reset, active low
``paddr``          in    16     APB4 address (byte)
``psel``           in    1      APB4 select
``penable``        in    1      APB4 enable
``pwrite``         in    1      APB4 write
``pwdata``         in    32     APB4 write data
``pstrb``          in    4      APB4 write strobes
``pprot``          in    3      APB4 protection, ignored
``prdata``         out   32     APB4 read data
``pready``         out   1      APB4 ready
``pslverr``        out   1      APB4 error
``irq``            out   1      Interrupt, active high, level
``adc_i``          in    128    ADC in-phase samples, 2 chains x 8 lanes x 8-bit two's complement
``adc_q``          in    128    ADC quadrature samples, same layout
``afe_gain``       out   10     Gain-step word per chain, 5 bits each, 3 dB per step
``afe_rx_en``      out   1      AFE receive enable
``afe_tx_en``      out   1      AFE transmit enable
``tx_pulse``       out   16     Ternary pulse per lane, 2'b00 = 0, 2'b01 = +1, 2'b11 = -1
=================  ====  =====  ================================================================

1.3 Reset
---------

``rst_n`` is asserted asynchronously and released through a two-flop synchronizer inside the
block, so the logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. There is
one reset domain. While the logic is in reset the block accepts no transfer: ``pready`` is low, so an
APB transfer that is started during reset is held in its access phase and completes normally once
reset has ended. ``irq``, ``afe_rx_en``, ``afe_tx_en`` and ``tx_pulse`` are zero, ``afe_gain`` holds
the AGC_CFG reset gain of 16, and the ADC ports are ignored. After reset every register holds the
reset value in section 3, the system time is zero, the sequencer is idle, no CIR has been published
and the TX and RX buffer contents are undefined. The first APB access in the first cycle after reset
ends is served like any other.

2 APB slave
===========

2.1 Transfers
-------------

The slave follows APB4. Register accesses complete in their first access cycle (no wait states),
and so does an access to an unmapped address, with ``pslverr``. Buffer accesses insert exactly one
wait state. A CIR window read inserts between one and ``NVU_CIR_WAIT_MAX`` = 4 wait states, and a
CIR window access that fails inserts one. ``pprot`` is ignored.

A register read returns the value that the register holds in the setup phase of the transfer. A
register write takes effect at the end of its completing cycle. A transfer that was held in reset is
taken up in the first cycle after reset ends and completes one cycle later than the counts above.

2.2 Errors
----------

``pslverr`` is asserted in the completing cycle of an access, and the access has no other effect,
in the cases below.

* The address is not mapped (section 3), or ``paddr[1:0]`` is not zero.
* A write has ``pstrb`` other than 4'hF.
* A write addresses a read-only register, the RX buffer or a CIR window.
* A write to PSR holds a value outside 32 to 4,096, or a write to ACQ_CFG holds a combining count M
  outside 4 to 16. Only the field is checked, and the other bits of the word are ignored.
* A write to CTRL sets both TX_START and RX_START. Its one effect is to set ERR.CMD_ILLEGAL, and its
  other bits are ignored.

A read of a write-only register (STS_KEY, STS_IV) returns zero without error. A write to a table,
the key, the IV or the TX buffer while the block is busy (STATUS.BUSY set) is ignored, completes
without error, and sets the matching ERR flag and the BUSY_WR event. A read of the TX buffer while the
block is busy returns zero without error. Where an access depends on STATUS.BUSY, the value in its
setup phase counts.

3 Register map
==============

The registers are listed below. Offsets are bytes. Every register is 32 bits, and bits not listed
read as zero and ignore writes. Access types are RO (read only), RW, WO (write only, reads zero),
W1C (write one to clear) and CMD (write one to act, reads zero). An offset not listed in this table
or in the windows of section 3.5 is unmapped.

3.1 Control and status
----------------------

==========  ===========  ======  ============  ===========================================================
Offset      Name         Access  Reset         Fields
==========  ===========  ======  ============  ===========================================================
0x000       ID           RO      0x4E565531    Block identifier "NVU1"
0x004       VERSION      RO      0x00010000    Register map version
0x008       CTRL         CMD     0             [0] TX_START, [1] RX_START, [2] DELAYED, [3] ABORT, [4] COMMIT
0x00C       HOLD         RW      0             [0] RESULTS_HOLD
0x010       STATUS       RO      0             [3:0] PHASE, [4] BUSY, [5] CIR_VALID, [6] DIRTY, [7] HELD
0x014       IRQ_PEND     W1C     0             [17:0] event flags, section 4.6
0x018       IRQ_EN       RW      0             [17:0] event enables
0x01C       ERR          W1C     0             [0] BUSY_KEY, [1] BUSY_TABLE, [2] BUSY_TXBUF, [3] CMD_BUSY,
                                               [4] SLIP_DEFER, [5] CMD_ILLEGAL, [6] STS_UNDERRUN
0x020       SYS_TIME_LO  RO      0             System time [31:0], reading it captures [39:32]
0x024       SYS_TIME_HI  RO      0             [7:0] system time [39:32] as captured
==========  ===========  ======  ============  ===========================================================

STATUS.PHASE is the sequencer phase (section 5.2), encoded as in the table below.

=====  ==========  =====  ==========
Value  Phase       Value  Phase
=====  ==========  =====  ==========
0      IDLE        8      RX_TRACK
1      TX_WAIT     9      RX_SFD
2      TX_SHR      10     RX_STS
3      TX_STS      11     RX_PHR
4      TX_DATA     12     RX_DATA
5      TX_END      13     RX_END
6      RX_WAIT     14     ABORT
7      RX_HUNT     15     REARM
=====  ==========  =====  ==========

BUSY is set whenever PHASE is not IDLE, and also in the cycle after a CTRL write that starts an
operation. CIR_VALID is set once a CIR has been published. DIRTY is set by a write to any shadow
register and cleared by COMMIT. HELD mirrors RESULTS_HOLD once it has taken effect.

3.2 Shadowed configuration
--------------------------

These registers are written into a shadow set and read back from it. CTRL.COMMIT copies the whole
shadow set into the committed set in one cycle. The committed set is copied into the active set when
a TX or RX operation starts and at every auto re-arm, and the units run from the active set.
An accepted start loads the active set in the cycle of its CTRL write, so the set holds from the
command pulse on. A re-arm loads it on ``seq_cfg_load``.

==========  ===========  ======  ============  ===========================================================
Offset      Name         Access  Reset         Fields
==========  ===========  ======  ============  ===========================================================
0x040       MODE         RW      0             [0] PRF (0: 62.4 MHz, 1: 124.8 MHz), [1] CODE_LEN (0: 31,
                                               1: 127), [2] SFD_LEN (0: 8, 1: 16), [4:3] STS (0, 1, 2 or 4
                                               segments), [5] RATE (0: 6.8, 1: 27.2 Mb/s), [6] PAYLOAD,
                                               [7] AUTO_REARM, [8] CHAIN (acquisition and first-path
                                               figures)
0x044       PSR          RW      64            [12:0] preamble symbols, 32 to 4,096
0x048       DX_TIME_LO   RW      0             [31:7] delayed time [31:7], [6:0] read-only zero
0x04C       DX_TIME_HI   RW      0             [7:0] delayed time [39:32]
0x050       ANT_DLY      RW      0             [15:0] TX antenna delay, [31:16] RX antenna delay, time units
0x054       PTO          RW      0             Preamble-detect timeout in cycles, 0 disables
0x058       SFDTO        RW      0             SFD timeout in cycles after detection, 0 disables
0x05C       FTO          RW      0             Frame timeout in cycles after the operation starts, 0 disables
0x060       NCO_INIT     RW      0             [23:0] initial NCO frequency word, two's complement
0x064       AGC_CFG      RW      0x18571000    [0] EN, [12:8] INIT gain, [22:16] HIGH level, [30:24] LOW level
0x068       DC_CFG       RW      0x00000008    [3:0] DC removal shift
0x06C       ACQ_CFG      RW      0x00004008    [4:0] M (4 to 16), [15:8] CFAR factor (unsigned Q4.4)
0x070       CIR_CFG      RW      0x00000020    [8:0] PEAK_TAP, [15:12] despreader SHIFT
0x074       FP_CFG       RW      0x00004030    [7:0] NOISE factor (Q4.4), [15:8] PEAK fraction (Q0.8)
0x078       STS_CFG      RW      0x00A020F0    [7:0] STS window OFFSET (signed taps), [15:8] attack
                                               MARGIN (1/16 sample), [23:16] minimum STS PNR (Q5.3)
0x07C       STS_FRAME    RW      0             STS frame counter value loaded at every start and re-arm
0x080       TX_LEN       RW      0             [9:0] payload length in octets
0x084       CFO_CFG      RW      0             [15:0] SCALE (2^-22 ppm per NCO LSB, 0 selects 19231),
                                               [19:16] KP, [23:20] KI (gain shifts at which the gear
                                               ladder of the preamble, SFD and STS updates stops,
                                               0 selects 3 and 7, KP 1 acts as 2 and KI 1 to 3 as 4,
                                               the last gear takes min(KP, KI - 2) as its proportional
                                               shift; PHR and payload updates always take 3 and 7),
                                               [24] HOLD (open loop)
0x088       SFD_CFG      RW      0             [7:0] END, [15:8] TERN (unsigned Q0.8, 0 selects 0.5),
                                               [19:16] ERRS, [23:20] ARM (0 selects 8), [31:24] SOFT
                                               (unsigned Q0.8, 0 selects the mismatch count)
0x08C       DET_CFG      RW      0             [7:0] FACTOR (detection check threshold of the
                                               strongest pair of adjacent template taps against
                                               either noise figure of one template tap, unsigned
                                               Q5.3, 0 selects 16.375), [15:8] SYMS (template
                                               symbols at the check, 0 selects 7, 1 acts as 2), see
                                               the NVU-1 SFD Unit Specification, section 3
==========  ===========  ======  ============  ===========================================================

3.3 Idle-only tables
--------------------

These registers are not shadowed. A write is accepted only while STATUS.BUSY is clear (section 2.2).

==========  ===========  ======  ============  ===========================================================
Offset      Name         Access  Reset         Fields
==========  ===========  ======  ============  ===========================================================
0x0C0       STS_KEY0..3  WO      0             AES-128 key, word 0 least significant
0x0D0       STS_IV0..3   WO      0             STS IV, word 0 least significant
0x0E0       CODE0..7     RW      0             Preamble code, element i in CODE[i/16] bits [2(i%16)+1:2(i%16)]
0x100       SFD_TABLE    RW      0             SFD elements, element j in bits [2j+1:2j]
==========  ===========  ======  ============  ===========================================================

3.4 Results
-----------

The results form one numbered set (section 4.5). All are RO with reset value zero.

==========  ==============  =================================================================
Offset      Name            Fields
==========  ==============  =================================================================
0x140       RES_FRAME       [15:0] set number, [16] IS_TX, [17] TS_VALID, [18] FP_VALID,
                            [19] STATS_VALID, [20] STS_VALID, [21] ATTACK, [22] FAILED
0x144       TX_TS_LO/HI     TX timestamp [31:0], then [39:32] at 0x148
0x14C       RX_TS_LO/HI     RX timestamp, same layout
0x154       RMARKER_LO/HI   Raw RMARKER time, same layout
0x15C       STS_TS_LO/HI    STS timestamp, same layout
0x164       FP_INDEX        [15:0] preamble first path at antenna 0, tap x 128 + fraction
0x168       STS_FP_INDEX    [15:0] STS first path at antenna 0, same format
0x16C       FP_AMP          [23:0] first-path amplitude of the MODE.CHAIN chain
0x170       PEAK_AMP        [23:0] peak amplitude of the MODE.CHAIN chain
0x174       NOISE           [23:0] noise floor of the MODE.CHAIN chain
0x178       ACC_COUNT       [12:0] coherent symbol count, [28:16] skipped symbols
0x17C       PDOA            [15:0] phase difference, 2^16 = one turn, signed
0x180       CFO_PPM         Clock offset, signed, 2^-16 ppm
0x184       CFO_NCO         [23:0] Loop frequency word F at frame end
0x188       SLIPS           [15:0] whole-sample slips, signed
0x18C       AGC_STAT        [4:0] chain 0 gain, [12:8] chain 1 gain, [23:16] chain 0 gain
                            steps, [31:24] chain 1 gain steps, steps saturating at 255
0x190       CLIP_CNT        [15:0] chain 0 clipped samples, [31:16] chain 1, saturating
0x194       CIR_STAT        [0] chain 0 CIR saturated, [1] chain 1, [2] STS CIR saturated
0x198       FRAME_CNT       Operations ended since reset, a late operation not counted
0x19C       DROP_CNT        [15:0] operations whose results were dropped under hold
0x1A0       RX_INFO         [9:0] received payload length, [16] rate, [17] PHR valid,
                            [18] PHR CRC error, [19] payload error (an RS block
                            uncorrectable or the payload CRC failed)
0x1A4       ACQ_NOISE       Acquisition noise estimate at detection
0x1A8       RS_CORR         [10:0] RS symbols corrected in the payload
0x1AC       DET_STAT        [7:0] re-centres, [15:8] abandons, each saturating at 255
==========  ==============  =================================================================

The coherent symbol count in ACC_COUNT is the accumulated symbol count with the SFD polarities
applied (SFD Unit Specification, section 8.3). The CIR amplitudes scale with it, not with the raw
number of accumulated symbols. Both fields describe the accumulation of the operation's own
confirmed SFD, also when the reception fails after its SFD and before its first path is found. A
TX, and an RX that ends before its SFD is confirmed, report zero in both fields.

``nvu_fp`` delivers both first paths at 1/1024 sample. FP_INDEX and STS_FP_INDEX hold them rounded
half up to 1/128 sample, (index + 4) >> 3, and limited to 65,535. The timestamps are formed from the
unrounded values (NVU-1 Ranging Results Specification, section 4).

RX_INFO and RS_CORR read zero after a reception without payload.

DET_STAT counts the events of the detection check over the operation, from its start or its latest
auto re-arm to its end. A re-centre is a pulse of ``sfd_restart``, and an abandon is a restart of
the hunt that the sequencer has taken (``seq_abandon``). An abandon that meets a timeout is a
failure and is not counted.

3.5 Windows
-----------

The buffer and CIR windows are listed below.

=================  ======  ==================================================================
Range              Access  Contents
=================  ======  ==================================================================
0x1000 - 0x13FF    RW      TX buffer, 1 KiB, byte 0 in bits [7:0] of word 0
0x1400 - 0x17FF    RO      RX buffer, 1 KiB, same packing
0x2000 - 0x2FFF    RO      Chain 0 published CIR, tap k I at 0x2000 + 8k, Q at 0x2004 + 8k,
                           24-bit two's complement sign-extended to 32 bits
0x3000 - 0x3FFF    RO      Chain 1 published CIR, same layout
=================  ======  ==================================================================

The receiver writes the RX buffer ahead of the host. A host read that meets a receiver write of the
same word returns either the old or the new contents. The receiver leaves at least one idle cycle
between two RX buffer writes, which a host read needs to keep its single wait state.

4 Register behaviour
====================

4.1 Commands
------------

A write to CTRL acts in the cycle it completes. TX_START starts a transmission and RX_START a
reception, at once or, with DELAYED, at DX_TIME. ABORT stops the operation in progress. COMMIT copies
the shadow set into the committed set. Where bits meet in one write, the outcome is fixed:

* COMMIT is applied first, so a start in the same write runs under the newly committed set.
* ABORT discards TX_START and RX_START of the same write. COMMIT in that write still applies.
* A start while BUSY is set is ignored and sets ERR.CMD_BUSY.
* TX_START with RX_START is an error (section 2.2).
* DELAYED without a start has no effect.
* ABORT while idle has no effect and raises no event.

4.2 Transmit timing
-------------------

For a delayed TX, DX_TIME is the RMARKER time at the pulse port. The first preamble sample leaves at
``DX_TIME - 128 (PSR + S) N``, where S is the SFD length and N the symbol length in samples. For an
immediate TX the first preamble sample leaves at lane 0 of the cycle ``NVU_TX_IMM_CYC`` = 16 cycles
after the CTRL write, and the RMARKER time follows from it the same way. In both cases the TX
timestamp is the RMARKER time plus the TX antenna delay, modulo 2^40, exactly. A delayed TX whose first
preamble sample is less than ``NVU_TX_SETUP_CYC`` = 16 cycles after the CTRL write, or before it, is
late: the LATE event is raised, nothing is sent, ``afe_tx_en`` stays low and the sequencer returns to
idle. ``afe_tx_en`` is high from the cycle carrying the first preamble sample to the cycle carrying the
last sample of the frame.

4.3 Receive timing
------------------

For a delayed RX, DX_TIME names the cycle in which the receiver starts: hunting starts with the
cycle whose time holds DX_TIME, including the lanes of that cycle ahead of DX_TIME[9:7]. For an immediate
RX, hunting starts with lane 0 of the cycle ``NVU_RX_IMM_CYC`` = 4 cycles after the CTRL write. A
delayed RX with DX_TIME less than ``NVU_RX_SETUP_CYC`` = 4 cycles after the CTRL write, or before it,
is late, as for TX. ``afe_rx_en`` is high from the first hunting cycle to the end of the frame.

The timeouts count cycles. PTO runs from the first hunting cycle and fails the reception when no
preamble is detected within it, or when a detection made within it is later abandoned. SFDTO runs
from detection and fails it when no SFD is confirmed within it. An SFD confirmed in the same cycle as the SFDTO expiry wins. FTO runs from the first hunting cycle
to the end of the frame. A failure raises its event (PTO, SFDTO, FTO or SFD_FAIL), latches the
statistics with RES_FRAME.FAILED, and ends the reception, or, with MODE.AUTO_REARM set in the
active set, re-arms it.

Every detection is checked by ``nvu_sfd`` when its template holds DET_CFG.SYMS symbols and, when no
path is found and SYMS is at most 32, once more at twice that. A path away from the window centre
re-centres the receiver, and a detection without a path is abandoned. After an abandon the receiver
hunts again without software action, under the same active set, with the NCO at NCO_INIT and the AGC
hunting, and PTO and FTO keep running from the first hunting cycle. A detection check that passes
ends the hold of PTO over the reception. An abandon raises no event and ends no operation. The NVU-1
Frame Sequencer Specification, section 4.5, gives the cycles, and the NVU-1 SFD Unit Specification
the check.

4.4 Auto re-arm and abort
-------------------------

An auto re-arm copies the committed set into the active set, raises the REARM event and restarts
hunting at once, never at DX_TIME. The copy takes the committed set as it stood before the cycle of the
copy, so a COMMIT that completes in the same cycle as a re-arm takes effect at the next start or
re-arm. A re-arm never starts a new CIR accumulation while a despreader is still busy.

ABORT moves the sequencer to idle within ``NVU_ABORT_BOUND`` = 8 cycles of the CTRL write, and every
unit is idle by then. The ABORTED event is raised. Buffers, tables and results keep their contents.

4.5 Results and hold
--------------------

Each operation that produces a result owns a numbered result set. A TX opens its set when its first
preamble sample leaves, with TX_TS valid. An RX opens its set when its SFD is confirmed, or at its
failure if it fails earlier. An operation aborted before it has opened a set opens none and changes
no result register other than FRAME_CNT. Opening a set clears every valid flag, increments the set
number and records IS_TX and FAILED. The set fills in as the results of its operation arrive. Each valid flag
is set together with the registers in the table below, and registers that the operation does not
write keep the values of an earlier set. The CIR of an RX is published only by the operation that
owns the current set, and before TS_READY is raised.

============  ======================================  ===============================================
Flag          Set when                                Registers written with it
============  ======================================  ===============================================
TS_VALID      a TX set opens                          TX_TS
TS_VALID      the RX timestamps are formed            RX_TS, RMARKER, STS_TS (STS_TS without
                                                      meaning in a frame without STS)
FP_VALID      the preamble first path is finished     FP_INDEX, FP_AMP, PEAK_AMP, NOISE, PDOA
STS_VALID     the RX timestamps are formed, and the   STS_FP_INDEX
              STS first path is trusted and agrees
              with the preamble's
STATS_VALID   the operation ends                      ACC_COUNT, CFO_PPM, CFO_NCO, SLIPS, AGC_STAT,
                                                      CLIP_CNT, CIR_STAT, RX_INFO, ACQ_NOISE,
                                                      RS_CORR, DET_STAT (without meaning in a
                                                      TX set)
============  ======================================  ===============================================

In a frame with STS, ATTACK is set with TS_VALID when STS_VALID is not, as the NVU-1 Ranging
Results Specification states (section 5). STS_TS is then still written but must not be used.
RX_TS, CFO_PPM, CFO_NCO, the PHR and the payload of such a frame must not be trusted either, because
the STS also steers the offset tracker and can disturb them.
FAILED is also set when the operation ends in failure. The set number, FRAME_CNT and DROP_CNT wrap around.
The statistics and STATS_VALID are taken ``NVU_HOST_STAT_DLY`` = 4 cycles after the operation
ends, so that the clip counts include the port cycles still inside the front end. The end events
(TX_DONE, RX_DONE, PTO, SFDTO, FTO, SFD_FAIL and PHR_ERR) and PAY_ERR are raised in the same cycle
as STATS_VALID is set, so an interrupt handler always finds the statistics of its event valid.
They are delayed the same way when the results are dropped under hold. ABORTED is raised when the
abort completes, within the abort bound, and the statistics of an aborted operation that has opened
its set follow four cycles later.

A gain step counts in AGC_STAT in the cycle of its ``rfe_gain_step`` pulse, nine cycles after the
change of ``afe_gain``. The count restarts ``NVU_HOST_STAT_DLY`` cycles after every operation end,
dropped or not, and a pulse in that cycle is not counted.

While RESULTS_HOLD is set, no new set opens, and an operation that would open one leaves every result
register and the published CIR unchanged, increments DROP_CNT and raises the DROPPED event. The
operation that owned the set when hold was set still completes it. A write to HOLD takes effect in the
next cycle, so an operation that opens a set in the same cycle as the write sees the old value.
FRAME_CNT counts every operation that ends, dropped or not.

4.6 Events and interrupt
------------------------

An event raised in cycle c sets its IRQ_PEND bit from cycle c+1. ``irq`` is high while any bit of
``IRQ_PEND & IRQ_EN`` is set, and follows IRQ_PEND and IRQ_EN in the same cycle. An event and a W1C
write on the same bit in the same cycle leave the bit set.

====  ===========  ============================================================
Bit   Event        Raised when
====  ===========  ============================================================
0     TX_DONE      The last sample of a transmitted frame has left
1     RX_DONE      A reception has ended without failure
2     DETECT       A preamble is detected
3     SFD          An SFD is confirmed
4     PTO          The preamble-detect timeout expires
5     SFDTO        The SFD timeout expires
6     FTO          The frame timeout expires
7     SFD_FAIL     The last SFD symbol fails confirmation
8     LATE         A delayed operation is late
9     PHR_ERR      The PHR CRC fails
10    PAY_ERR      A payload RS block is uncorrectable or the payload CRC fails
11    ATTACK       The STS first path is untrusted or disagrees beyond the margin
12    BUSY_WR      A write to a table, the key, the IV or the TX buffer was refused
13    ABORTED      An abort has completed
14    TS_READY     Timestamps, first path and PDoA of the current set are
                   readable. Raised for a reception only, never for a TX
15    DROPPED      An operation's results were dropped under hold
16    CIR_PUB      A CIR was published
17    REARM        The receiver re-armed
====  ===========  ============================================================

ERR flags are sticky. A flag set and a W1C write in the same cycle leave the flag set.

4.7 System time reads
---------------------

A read of SYS_TIME_LO returns the counter bits [31:0] and captures bits [39:32] of the same cycle,
which SYS_TIME_HI returns until the next SYS_TIME_LO read. Result registers are stable while their set
is complete or held, so no capture is needed for them.

4.8 CIR window
--------------

A CIR window read returns the tap of the buffer that is published in the first access cycle of the
transfer. A read whose first access cycle comes before any CIR has been published returns zero after
one wait state, and STATUS.CIR_VALID is clear until then. The read goes to the chain as
``host_cir_rd`` in that cycle, and the chain answers with ``cir_host_ready`` in the same cycle or at
most three cycles later.

5 Unit interfaces
=================

5.1 Conventions
---------------

Unit outputs carry the unit name as prefix (``seq_``, ``tx_``, ``rfe_``, ``acq_``, ``cir_``,
``cfo_``, ``sfd_``, ``sts_``, ``fp_``, ``dem_``, ``host_``). Configuration from the active set is
prefixed ``cfg_``. A sample stream carries a valid bit and a cycle tag ``*_cyc``, the system time bits
[39:10] of its lane-0 sample at the ADC port, so every unit can report events as system times
whatever its own latency. Event times are 40-bit system times at sample resolution, bits [6:0] zero
unless a fraction is stated.

Slips are whole-sample changes of the receive timing. A slip command is aligned with the ``rfe``
output stream: a slip in the cycle that carries cycle tag X with lane k applies to lane k of cycle X
and every later sample. A REPEAT slip maps the first affected sample to the same tap as the sample
before it. A SKIP slip leaves one tap without a sample. Slips are at least ``NVU_SLIP_MIN_CYC`` = 256
cycles apart. Every unit that holds sample timing delays the command with its own sample pipeline.

Let s be the sample time of the first affected sample, 8X + k. A slip with s at or before the
RMARKER sample, as it stood before that slip, moves ``sfd_rmarker`` by one sample, -1 for SKIP and
+1 for REPEAT. ``sfd_rmarker_skip`` is 1 exactly when ``sfd_rmarker`` holds a SKIP whose s was the
RMARKER sample itself. Every unit that relates slips to the RMARKER uses the boundary
B = ``sfd_rmarker[39:7]`` + ``sfd_rmarker_skip`` (whole samples). A slip with s <= B lies inside
the RMARKER and is already counted in ``sfd_rmarker``, and a slip with s > B lies after it. The
drift terms of ``nvu_cfo`` count exactly the slips inside the RMARKER, so RX_TS does not depend on
where a slip falls against it.

5.2 Sequencer phase
-------------------

``seq_phase`` is broadcast to every unit. Its encoding is that of STATUS.PHASE (section 3.1), with
the constants ``NVU_PH_*`` in ``nvu_params.vh``. ``seq_abort`` is a one-cycle pulse in the cycle
after the CTRL write completes, and every unit that receives it returns to idle within
``NVU_ABORT_BOUND`` - 1 = 7 cycles of it, so the whole block is idle within ``NVU_ABORT_BOUND``
cycles of the write. The sequencer also asserts
``seq_abort`` when it takes an abandon, with ``seq_abandon`` in the same cycle and the phase REARM,
and the units treat it as any other abort. Only ``nvu_host`` tells the two apart.

5.3 Signals
-----------

The signals between units are listed below by source unit. Widths use the names of
``nvu_params.vh``.

==========================  ==========================  ============  =========================================
Signal                      Width                       Destination   Meaning
==========================  ==========================  ============  =========================================
``seq_time``                TIME_W                      all           System time, bits [9:0] zero
``seq_phase``               PHASE_W                     all           Sequencer phase
``seq_abort``               1                           all           Abort pulse, host abort or abandon
``seq_cfg_load``            1                           host          Re-arm: copy committed set to active set
``seq_tx_start``            1                           tx, sts       Start the frame, see below
``seq_tx_lane``             LANE_W                      tx            Lane of the first preamble sample
``seq_rx_start``            1                           rfe, acq,     Start hunting with the next ADC cycle
                                                        cfo, sts,
                                                        dem
``seq_rx_on``               1                           rfe           Receiver running
``seq_frame_end``           1                           rfe, cfo,     Operation ended (unfreezes the AGC)
                                                        host
``seq_evt``                 EVT_W                       host          Event pulses, IRQ_PEND bit positions
``seq_res_open``            1                           host          Open a result set
``seq_res_is_tx``           1                           host          The set belongs to a TX
``seq_res_failed``          1                           host          The operation failed
``seq_tx_ts``               TIME_W                      host          TX timestamp, valid with seq_res_open
``seq_rx_ts``               TIME_W                      host          RX timestamp
``seq_rmarker``             TIME_W                      host          Raw RMARKER time
``seq_sts_ts``              TIME_W                      host          STS timestamp
``seq_ts_valid``            1                           host          RX, RMARKER and STS times valid
``seq_sts_valid``           1                           host          STS first path trusted and agreeing
``seq_attack``              1                           host          Frame with STS not ``seq_sts_valid``
``seq_abandon``             1                           host          Abandon taken, hunt restarts
``seq_busy``                1                           host          Not idle
``tx_pulse``                LANES x PULSE_W             port          Pulse lanes
``tx_busy``                 1                           seq           Frame in progress
``tx_done``                 1                           seq           Last frame sample has left
``tx_buf_rd``               1                           host          TX buffer read strobe
``tx_buf_addr``             BUF_AW                      host          TX buffer word address
``tx_sts_take``             2                           sts           Keystream bits taken, 0 to 2
``rfe_i``, ``rfe_q``        LANES x SMP_W               acq           Derotated samples
``rfe_valid``               1                           acq           Samples valid
``rfe_cyc``                 CYC_W                       acq           Cycle tag
``rfe_gain``                GAIN_W                      port          Gain-step word
``rfe_gain_step``           1                           acq, host     Gain changed, aligned to the samples
``rfe_gain_delta``          3                           acq           Signed steps of that change
``rfe_clip_cnt``            COUNT_W                     host          ADC clip count of the operation
``rfe_nco_phase``           NCO_W                       checker       NCO phase, for the equal-phase check
``rfe_dly_i``, ``_q``       LANES x SMP_W               cir, sts,     Samples delayed by NVU_RFE_DLY_CYC
                                                        dem
``rfe_dly_valid``           1                           cir, sts,     Delayed samples valid
                                                        dem
``rfe_dly_cyc``             CYC_W                       cir, sts,     Cycle tag of the delayed samples
                                                        dem, cfo
``rfe_dly_slip``            1                           cir, sts,     Slip command, delayed with the samples
                                                        dem
``rfe_dly_slip_dir``        1                           same          REPEAT or SKIP
``rfe_dly_slip_lane``       LANE_W                      same          First affected lane
``acq_detect``              1                           seq, rfe,     Preamble detected
                                                        sfd, cfo
``acq_peak_time``           TIME_W                      sfd, seq      Time of the coarse peak sample
``acq_slot``                7                           sfd           Code slot of the peak
``acq_corr_i``, ``_q``      LANES x CORR_W              sfd           Correlator output
``acq_corr_valid``          1                           sfd           Correlator output valid
``acq_corr_cyc``            CYC_W                       sfd           Cycle tag of that output
``acq_noise``               24                          host          Noise estimate at detection
``cir_dsp_valid``           1                           fp            Despread tap valid
``cir_dsp_tap``             TAP_W                       fp            Tap index
``cir_dsp_i``, ``_q``       CIR_W                       fp            Despread tap value
``cir_dsp_done``            1                           fp, seq       Despreading finished
``cir_dsp_buf``             1                           fp            Working buffer written
``cir_idle``                1                           seq           Accumulator and despreader idle
``cir_acc_count``           ACCCNT_W                    none          Symbols accumulated, raw count
``cir_skip_count``          ACCCNT_W                    host          Symbols skipped while frozen
``cir_sat``                 1                           host          Sticky saturation
``cir_pub_valid``           1                           host          A CIR is published
``cir_pub``                 1                           host          Pulse after each publish (CIR_PUB event)
``cir_slip_defer``          1                           host          A slip was deferred or dropped
``host_cir_rd``             1                           cir           CIR window read request, one outstanding
``host_cir_addr``           TAP_W                       cir           CIR window tap, answered after 3 cycles
``cir_host_rdata``          2 x CIR_W                   host          CIR window read data
``cir_host_ready``          1                           host          CIR window read done
``sfd_acc_start``           1                           cir, cfo      Start accumulation
``sfd_acc_time``            SMPT_W                      cir, cfo      Sample time of tap 0 of the first symbol
``sfd_acc_freeze``          1                           cir           Freeze from the next symbol boundary
``sfd_acc_resume``          1                           cir           Resume from the next symbol boundary
``sfd_confirm``             1                           cir, seq,     SFD confirmed, despreading may start
                                                        sts, dem,
                                                        cfo
``sfd_commit``              1                           seq, dem,     Frame timing committed
                                                        cfo
``sfd_cancel``              1                           cir, seq,     Last SFD symbol failed
                                                        dem, cfo
``sfd_check_pend``          1                           seq           Detection check pending, level
``sfd_check_pass``          1                           seq           Detection check passed, pulse
``sfd_restart``             1                           cir, cfo,     Re-centre, pulse: template, CIR, slip
                                                        host          and residual state dropped
``sfd_abandon``             1                           seq           No path, pulse: abandon request
``sfd_rmarker``             TIME_W                      seq, dem,     RMARKER sample time
                                                        sts, cfo
``sfd_rmarker_skip``        1                           dem, sts,     ``sfd_rmarker`` holds a SKIP at its own
                                                        cfo           sample, section 5.1
``sfd_proj_valid``          1                           cfo           Per-symbol projection valid
``sfd_proj_i``, ``_q``      24                          cfo           Projection onto the template
``dem_tpl_addr``            5                           sfd           Template read address
``sfd_tpl_data``            2 x CIR_W                   dem           Template tap, one cycle later
``sfd_proj_tpl``            1                           cfo           Projection taken against the template
``sfd_acc_count``           ACCCNT_W                    host          Accumulated symbols, SFD polarities applied
``cfo_nco_word``            NCO_W                       rfe x2        NCO frequency word
``cfo_nco_end``             NCO_W                       host          Loop word F latched at frame end
``cfo_nco_load``            1                           rfe x2        Load the word, both chains together
``cfo_slip``                1                           rfe, sfd,     Slip command, on the undelayed
                                                        seq           stream (rfe delays it for cir,
                                                                      sts and dem)
``cfo_slip_dir``            1                           same          REPEAT or SKIP
``cfo_slip_lane``           LANE_W                      same          First affected lane, always 0
``cfo_slip_cnt``            16                          host          Slips of the operation, signed
``cfo_rate``                28                          sfd           Drift rate, 2^-27 sample per cycle
``cfo_coarse_done``         1                           sfd           Coarse frequency loaded
``cfo_ppm``                 32                          host          Clock offset, 2^-16 ppm
``cfo_res_mean``            16                          checker       Mean residual of the preamble CIR
``cfo_res_sts``             16                          checker       Mean residual of the STS CIR
``cfo_res_span``            CFO_SPAN_W                  fp            Residual span after slips, 1/128 sample
``cfo_span_sts``            CFO_SPAN_W                  fp            Residual span of the STS CIR, valid with
                                                                      ``cfo_res_sts``
``cfo_res_valid``           1                           dem           Mean and span valid
``cfo_res_live``            CFO_REP_W                   dem           Residual since the slip reference now,
                                                                      signed, 1/128 sample
``cfo_res_tpl``             CFO_REP_W                   dem           Weighted mean residual of the SFD
                                                                      template, signed, 1/128 sample
``cfo_drift_rx``            TS_DRIFT_W                  seq           Drift term of RX_TS, 1/1024 sample
``cfo_drift_sts``           TS_DRIFT_W                  seq           Drift term of STS_TS, 1/1024 sample
``cfo_drift_valid``         1                           seq           Both drift terms valid
``sfd_acc_on``              1                           cfo           Previous delayed cycle enters the CIR
``sfd_acc_sym``             1                           cfo           A CIR symbol starts in the delayed cycle
``sfd_acc_neg``, ``_zero``  16                          cfo           Entered SFD symbols of element -1 and 0
``sfd_acc_wt``              1                           cfo           The two masks valid, one cycle
``dem_phase_valid``         1                           cfo           Data phase error valid
``sts_tx_bits``             2                           tx            Next two keystream bits, bit 0 first
``sts_tx_valid``            1                           tx            At least two keystream bits held
``sts_cir_valid``           1                           checker       STS CIR tap stream valid, 64 cycles
``sts_cir_tap``             6                           checker       STS tap index of the stream, 0 to 63
``sts_cir_i``, ``_q``       2 x CIR_W                   fp            STS tap of both chains, stream or read
``fp_sts_rd``               1                           sts           STS CIR read request
``fp_sts_addr``             6                           sts           STS CIR read tap, data next cycle
``sts_done``                1                           fp, seq       STS CIR finished and streamed
``sts_sat``                 1                           host          Sticky STS CIR saturation
``sts_part_valid``          1                           cfo           Partial sum valid
``sts_part_i``, ``_q``      2 x CIR_W                   cfo           Partial sums of the coarse peak slot
``sts_underrun``            1                           host          Keystream underrun (ERR.STS_UNDERRUN)
``fp_done``                 1                           cir, seq,     First path finished on the working buffer
                                                        host
``fp_index``                TS_IDX_W                    seq, host     First path at antenna 0, tap x 1024 +
                                                                      fraction
``fp_sts_index``            TS_IDX_W                    seq, host     STS first path at antenna 0, same format
``fp_sts_trust``            1                           seq           STS first path trusted, with ``fp_done``
``fp_amp``, ``fp_peak``     24                          host          Amplitudes
``fp_noise``                24                          host          Noise floor
``fp_pdoa``                 16                          host          Phase difference
``dem_phr_valid``           1                           seq, host     PHR CRC good, level
``dem_phr_err``             1                           seq, host     PHR CRC failed, level
``dem_done``                1                           seq           Payload finished, level
``dem_pay_err``             1                           seq, host     Payload error, level with dem_done
``dem_rs_fixed``            11                          host          RS symbols corrected in the payload
``dem_rx_len``              10                          host          PHR LEN, with dem_phr_valid
``dem_rx_rate``             1                           host          PHR RATE, with dem_phr_valid
``dem_buf_*``               write port                  host          RX buffer writes
``dem_phase_err``           16                          cfo           Decision-directed phase error,
                                                                      2^16 per turn
``host_cmd_tx``             1                           seq           TX_START
``host_cmd_rx``             1                           seq           RX_START
``host_cmd_delayed``        1                           seq           DELAYED with the start
``host_cmd_abort``          1                           seq           ABORT
``host_pub_en``             1                           cir           The operation owns the result set
``host_tx_buf_rdata``       32                          tx            TX buffer read data, one cycle later
``cfg_*``                   per field                   units         Active set fields
==========================  ==========================  ============  =========================================

The statistics inputs of the host (``rfe_clip_cnt``, ``acq_noise``, ``sfd_acc_count``, the
``cir_`` counts and flags, ``sts_sat``, ``cfo_ppm``, ``cfo_nco_end``, ``cfo_slip_cnt`` and the
``dem_`` status and length signals) are levels that describe the current operation. Each must hold
its value from the end of the operation until ``NVU_HOST_STAT_DLY`` cycles after ``seq_frame_end``,
when the host takes them. ``sfd_acc_count`` and ``cir_skip_count`` keep an earlier frame's values
until the next accumulation, so the host takes them only for a set that an SFD confirmation opened
(section 3.4).

``seq_tx_start`` is asserted ``NVU_TX_LAT`` = 2 cycles before the cycle whose time holds the first
preamble sample, and ``nvu_tx`` drives that sample on lane ``seq_tx_lane`` of that cycle. The lanes
before it in that cycle carry zero.

5.4 Configuration buses
-----------------------

``nvu_host`` drives the active set to the units as the buses below. Tables are not shadowed and are
driven straight from their registers.

==================  ======  ==================  ==================  ======  ==================
Bus                 Width   Field               Bus                 Width   Field
==================  ======  ==================  ==================  ======  ==================
``cfg_prf``         1       MODE.PRF            ``cfg_agc_low``     7       AGC_CFG.LOW
``cfg_code_len``    1       MODE.CODE_LEN       ``cfg_dc_shift``    4       DC_CFG
``cfg_sfd_len``     1       MODE.SFD_LEN        ``cfg_acq_m``       5       ACQ_CFG.M
``cfg_sts_segs``    2       MODE.STS            ``cfg_acq_cfar``    8       ACQ_CFG.CFAR
``cfg_rate``        1       MODE.RATE           ``cfg_cir_peak``    9       CIR_CFG.PEAK_TAP
``cfg_payload``     1       MODE.PAYLOAD        ``cfg_cir_shift``   4       CIR_CFG.SHIFT
``cfg_rearm``       1       MODE.AUTO_REARM     ``cfg_fp_noise``    8       FP_CFG.NOISE
``cfg_chain``       1       MODE.CHAIN          ``cfg_fp_peak``     8       FP_CFG.PEAK
``cfg_psr``         13      PSR                 ``cfg_sts_offset``  8       STS_CFG.OFFSET
``cfg_dx_time``     40      DX_TIME             ``cfg_sts_margin``  8       STS_CFG.MARGIN (seq)
``cfg_tx_ant_dly``  16      ANT_DLY.TX          ``cfg_sts_pnr``     8       STS_CFG.PNR
``cfg_rx_ant_dly``  16      ANT_DLY.RX          ``cfg_sts_frame``   32      STS_FRAME
``cfg_pto``         32      PTO                 ``cfg_tx_len``      10      TX_LEN
``cfg_sfdto``       32      SFDTO               ``cfg_cfo``         32      CFO_CFG
``cfg_fto``         32      FTO                 ``cfg_sfd``         32      SFD_CFG
``cfg_nco_init``    24      NCO_INIT            ``host_code``       256     CODE0..7, element i at [2i+1:2i]
``cfg_agc_en``      1       AGC_CFG.EN          ``host_sfd_tbl``    32      SFD_TABLE
``cfg_agc_init``    5       AGC_CFG.INIT        ``host_sts_key``    128     STS_KEY0..3
``cfg_agc_high``    7       AGC_CFG.HIGH        ``host_sts_iv``     128     STS_IV0..3
``cfg_det``         32      DET_CFG (sfd)       ``cfg_cfo_scale``   16      CFO_CFG.SCALE (fp)
==================  ======  ==================  ==================  ======  ==================

``nvu_cfo`` loads the active NCO_INIT at every operation start and at the restart after an abandon,
and steers the word from the coarse estimate on. ``cfg_cfo_scale`` is SCALE as programmed, and
``nvu_fp`` selects the default for 0 exactly as ``nvu_cfo`` does. The phase-detector inputs from ``nvu_sts`` and ``nvu_dem`` are defined in the NVU-1
Offset Tracker Specification, section 2, which also gives the timing of every ``cfo_`` signal.

5.5 STS CIR read port
---------------------

``nvu_fp`` reads the STS CIR of both chains through the port below after ``sts_done``. STS tap j
(0 to 63) holds the sum for preamble-CIR tap PEAK_TAP + OFFSET + j, where OFFSET is the signed
STS_CFG.OFFSET field, so both CIRs share one tap numbering.

=================  ====  ==========  ========================================================
Signal             Dir   Width       Description
=================  ====  ==========  ========================================================
``fp_sts_rd``      fp    1           Read strobe
``fp_sts_addr``    fp    6           STS tap j
``sts_cir_i``      sts   2 x 24      I of tap j, chain c in bits ``[c*24 +: 24]``, two's complement
``sts_cir_q``      sts   2 x 24      Q of tap j, same layout
``sts_done``       sts   1           STS accumulation finished, one cycle
=================  ====  ==========  ========================================================

The read data belong to the address of the previous cycle and are valid in the cycle after the
strobe. A read costs nothing else, and ``nvu_fp`` may read one tap in every cycle. The STS CIR must
hold its contents from ``sts_done`` until the next operation start, because ``nvu_fp`` reads all
64 taps once, in increasing order, starting in the cycle after ``sts_done``. ``sts_done`` is
asserted once per frame with STS, after the last STS pulse has entered the STS CIR, and never in
a frame without STS. A tap that has saturated holds its saturated value.

