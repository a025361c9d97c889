.. ============================================================================
.. seq.rst : frame sequencer behaviour and timing
.. ============================================================================

=====================================
NVU-1 Frame Sequencer Specification
=====================================

1 Design
========

``nvu_seq`` holds the system time, schedules every transmission and reception, runs the frame
state machine, counts the three receive timeouts, handles abort, auto re-arm and the abandon of a
false detection, assembles the timestamps and decides the agreement of the STS first path with the
preamble's. It is built from two modules. ``nvu_seq`` contains the time counter, the schedule
pipeline, the timeout counters and the state machine. ``nvu_seq_ts`` adds the receive and STS
timestamp terms, rounds them and compares them, in two registered stages. The internal steps and
constants are in ``nvu_seq_defs.vh``.

The system time is a 30-bit cycle counter placed in bits [39:10] of ``seq_time``. It is zero after
reset and advances by one every cycle, so ``seq_time`` advances by 1,024 units. Every compare
against a scheduled time is an equality on the cycle count, and every difference is taken modulo
2^30 cycles, so a schedule is unaffected when the time wraps. The counter is the register
``cyc_q`` of ``nvu_seq``, instance ``u_seq`` of ``nvu_top``. A testbench that needs the wrap within
a short run deposits a value into ``u_seq.cyc_q`` while the block is idle, and no port exists for
this.

Timing is given relative to the reference cycles below.

* W is the cycle in which the APB write to CTRL completes.
* ``nvu_host`` asserts ``host_cmd_*`` as a registered pulse in cycle W+1. The active set on
  ``cfg_*`` must hold the operation's values from cycle W+1 onwards.
* H is the first hunting cycle of a reception, the first cycle whose ADC samples are used.

2 Ports
=======

The ports are listed in the table below. Widths use the names of ``nvu_params.vh``.

=====================  ===  =============  ==========================================================
Port                   Dir  Width          Use in the sequencer
=====================  ===  =============  ==========================================================
``clk``                in   1              Clock
``rst_n``              in   1              Reset, active low
``host_cmd_tx``        in   1              TX_START pulse
``host_cmd_rx``        in   1              RX_START pulse
``host_cmd_delayed``   in   1              DELAYED, qualifies the start pulse
``host_cmd_abort``     in   1              ABORT pulse
``cfg_prf``            in   1              Symbol length
``cfg_code_len``       in   1              Symbol length
``cfg_sfd_len``        in   1              SFD length S
``cfg_sts_segs``       in   STSSEG_W       STS length, next phase and agreement
``cfg_payload``        in   1              Next phase after the STS
``cfg_rate``           in   1              Not used
``cfg_rearm``          in   1              Re-arm after a failure
``cfg_psr``            in   PSR_W          Preamble length
``cfg_dx_time``        in   TIME_W         Delayed time, bits [6:0] not used
``cfg_tx_ant_dly``     in   ANT_DLY_W      TX timestamp
``cfg_rx_ant_dly``     in   ANT_DLY_W      RX and STS timestamps
``cfg_pto``            in   TIMEOUT_W      Preamble-detect timeout
``cfg_sfdto``          in   TIMEOUT_W      SFD timeout
``cfg_fto``            in   TIMEOUT_W      Frame timeout
``cfg_cir_peak``       in   TAP_W          CIR_CFG.PEAK_TAP, timestamp reference tap
``cfg_sts_margin``     in   8              STS_CFG.MARGIN, agreement margin
``tx_busy``            in   1              Checker only
``tx_done``            in   1              Ends a transmission
``acq_detect``         in   1              Ends RX_HUNT
``acq_peak_time``      in   TIME_W         Not used
``sfd_commit``         in   1              Enters RX_SFD
``sfd_confirm``        in   1              Ends the SFD phases, captures ``sfd_rmarker``
``sfd_cancel``         in   1              SFD_FAIL failure
``sfd_check_pend``     in   1              Checker only, see section 4.5
``sfd_check_pass``     in   1              Clears the latched PTO expiry
``sfd_abandon``        in   1              Abandon request, section 4.5
``sfd_rmarker``        in   TIME_W         RMARKER time, see section 6
``cir_idle``           in   1              Gates the restart after a re-arm
``cir_dsp_done``       in   1              Not used
``fp_done``            in   1              First path ready, starts the timestamp assembly
``fp_index``           in   TS_IDX_W       Preamble first path
``fp_sts_index``       in   TS_IDX_W       STS first path
``fp_sts_trust``       in   1              STS first path trusted
``sts_done``           in   1              Ends RX_STS
``dem_phr_valid``      in   1              Ends RX_PHR
``dem_phr_err``        in   1              PHR_ERR failure
``dem_done``           in   1              Ends RX_DATA
``dem_pay_err``        in   1              PAY_ERR event
``cfo_slip``           in   1              Not used, ``sfd_rmarker`` carries the slips
``cfo_slip_dir``       in   1              Not used
``cfo_slip_lane``      in   LANE_W         Not used
``cfo_drift_rx``       in   TS_DRIFT_W     Drift term of the RX timestamp
``cfo_drift_sts``      in   TS_DRIFT_W     Drift term of the STS timestamp
``cfo_drift_valid``    in   1              Both drift terms valid, level
``seq_time``           out  TIME_W         System time
``seq_phase``          out  PHASE_W        Sequencer phase
``seq_abort``          out  1              Abort pulse, host abort or abandon
``seq_abandon``        out  1              Abandon taken, pulse with its ``seq_abort``
``seq_cfg_load``       out  1              Copy the committed set into the active set
``seq_tx_start``       out  1              Start the transmitter
``seq_tx_lane``        out  LANE_W         Lane of the first preamble sample
``seq_rx_start``       out  1              Start hunting with the next ADC cycle
``seq_rx_on``          out  1              Receiver running
``seq_frame_end``      out  1              Operation ended
``seq_evt``            out  EVT_W          Event pulses on the IRQ_PEND bit positions
``seq_res_open``       out  1              Open a result set
``seq_res_is_tx``      out  1              The set belongs to a TX
``seq_res_failed``     out  1              The operation failed
``seq_tx_ts``          out  TIME_W         TX timestamp
``seq_rx_ts``          out  TIME_W         RX timestamp
``seq_rmarker``        out  TIME_W         Raw RMARKER time
``seq_sts_ts``         out  TIME_W         STS timestamp
``seq_ts_valid``       out  1              RX, RMARKER and STS times valid
``seq_sts_valid``      out  1              STS first path trusted and agreeing, with ``seq_ts_valid``
``seq_attack``         out  1              Frame with STS that is not ``seq_sts_valid``, same cycle
``seq_busy``           out  1              Phase is not IDLE
``afe_tx_en``          out  1              AFE transmit enable
``afe_rx_en``          out  1              AFE receive enable
=====================  ===  =============  ==========================================================

``cfg_cir_peak`` is the active CIR_CFG.PEAK_TAP field of the configuration bus. The inputs marked
as not used belong to the unit interface, and no sequencer logic depends on them.

3 Command Timing
================

3.1 Starts
----------

A start is taken only in IDLE, only without ABORT in the same pulse, and never with both
TX_START and RX_START. A start in any other phase is ignored. The cycles of an accepted start
are given in the table below. D is ``cfg_dx_time[39:10]`` and F is the cycle holding the first
preamble sample.

===================  ========================  ========================  =====================
Operation            Start pulse               First field               Accepted when
===================  ========================  ========================  =====================
Immediate TX         ``seq_tx_start`` in W+14  TX_SHR from F = W+16      always
Delayed TX           ``seq_tx_start`` in F-2   TX_SHR from F             F - W in [16, 2^29-1]
Immediate RX         ``seq_rx_start`` in W+3   RX_HUNT from H = W+4      always
Delayed RX           ``seq_rx_start`` in D-1   RX_HUNT from H = D        D - W in [4, 2^29-1]
===================  ========================  ========================  =====================

The differences in the last column are taken modulo 2^30. A start outside its range is late.
A late TX raises LATE and returns to IDLE in W+6, and a late RX does so in W+3. A late operation
sends nothing, opens no result set and asserts no ``seq_frame_end``.

The receiver works in whole cycles, so a delayed reception hunts from the cycle that holds
DX_TIME, and the samples of the lanes ahead of ``cfg_dx_time[9:7]`` in that cycle are also
taken.

3.2 Transmit schedule
---------------------

The symbol length N is 2^a - 2^b samples (62 = 64 - 2, 124 = 128 - 4, 254 = 256 - 2 and
508 = 512 - 4), so the SHR span (PSR + S) N is formed from two shifts of PSR + S and one
subtraction, without a multiplier. The schedule is then computed in a four-cycle pipeline after
the command pulse. The RMARKER time R and the first preamble time F follow from the rules below.

* Delayed: R = DX_TIME and F = R - 128 (PSR + S) N.
* Immediate: F is lane 0 of cycle W+16 and R = F + 128 (PSR + S) N.

``seq_tx_lane`` is ``F[9:7]``. The TX timestamp is R plus ``cfg_tx_ant_dly``, modulo 2^40. It is
held on ``seq_tx_ts`` from W+5 and published with ``seq_res_open`` and ``seq_res_is_tx`` in cycle
F, which is the cycle that carries the first preamble sample.

3.3 Transmit phases
-------------------

The transmit phases change on the sequencer's own counts. Each phase starts in the cycle that
carries the first sample of its field. L_sts is 0 without STS and G x 33,280 + 512 samples with G
segments.

==========  ======================================  ===================================
Phase       Entered in                              Left when
==========  ======================================  ===================================
TX_WAIT     W+2                                     Cycle F starts
TX_SHR      Cycle F                                 Cycle of R starts
TX_STS      Cycle of R, with STS                    Cycle of R + 128 L_sts starts
TX_DATA     First PHR cycle, with payload           ``tx_done``
TX_END      After the last field, without payload   ``tx_done``
==========  ======================================  ===================================

``tx_done`` in any phase from TX_SHR on ends the transmission. The sequencer is IDLE in the cycle
after ``tx_done``, and TX_DONE and ``seq_frame_end`` are asserted in that cycle. ``afe_tx_en`` is
high from cycle F to the cycle of ``tx_done``. ``nvu_tx`` must therefore assert ``tx_done`` in the
cycle whose pulse port carries the last sample of the frame.

4 Receive
=========

4.1 Receive phases
------------------

The receive phases and the inputs that move them on are given in the table below.

==========  ==================================================  ==================================
Phase       Left on                                             Next phase
==========  ==================================================  ==================================
RX_WAIT     ``seq_rx_start`` cycle                              RX_HUNT
RX_HUNT     ``acq_detect``                                      RX_TRACK
RX_TRACK    ``sfd_commit``, ``sfd_confirm`` or ``sfd_abandon``  RX_SFD, as below, or REARM
RX_SFD      ``sfd_confirm`` or ``sfd_abandon``                  RX_STS, RX_PHR, RX_END, or REARM
RX_STS      ``sts_done``                                        RX_PHR or RX_END
RX_PHR      ``dem_phr_valid`` without ``dem_phr_err``           RX_DATA
RX_DATA     ``dem_done``                                        RX_END
RX_END      Timestamps published                                IDLE
==========  ==================================================  ==================================

After ``sfd_confirm`` the next phase is RX_STS when the frame has STS, otherwise RX_PHR when it
has a payload, otherwise RX_END. ``afe_rx_en`` and ``seq_rx_on`` are high from H until the
reception ends. RX_END is left once the timestamps are published, and in the next cycle the
sequencer is IDLE with RX_DONE and ``seq_frame_end`` asserted. A pulse on ``dem_pay_err`` in RX_DATA
raises PAY_ERR and the frame completes normally. An abandon (section 4.5) returns the reception to
RX_HUNT through REARM without ending it.

4.2 Timeouts
------------

Each timeout counts cycles and is disabled by a value of zero. The expiry cycles are given in the
table below. H0 is the first hunting cycle of the operation, or of its latest auto re-arm, and is
not moved by the restart after an abandon. X is the cycle of the latest ``acq_detect`` taken in
RX_HUNT.

=======  =============  =====================================================================
Timer    Expiry cycle   Wins against the expiry in the same cycle
=======  =============  =====================================================================
PTO      H0 + PTO       ``acq_detect``, see below for the latched expiry
SFDTO    X + SFDTO      ``sfd_confirm``
FTO      H0 + FTO       The end of the reception in RX_END
=======  =============  =====================================================================

The PTO expiry is latched in every phase of the reception and acts only in two places. In RX_HUNT
the latched expiry fails the reception with PTO in the expiry cycle or in any later hunting cycle,
unless ``acq_detect`` is asserted in that cycle. An ``sfd_abandon`` that arrives while the expiry is
latched, or in the expiry cycle, fails the reception with PTO instead of restarting the hunt.
``sfd_check_pass`` in RX_TRACK or RX_SFD clears the latch, and in any other phase it is ignored.
The latch has no other effect, so an expiry while a detection
check is pending (``sfd_check_pend`` high) never fails the reception, and a genuine detection close
to the expiry is kept once its check passes. A reception therefore never hunts after H0 + PTO.

SFDTO is loaded at every detection and disarmed by an abandon. A re-centre of ``nvu_sfd`` does not
restart it. FTO runs in every phase from RX_HUNT to RX_END, including the restart after an abandon.

A timer that expires without its winning input fails the reception in the expiry cycle, and the
failure outputs of section 4.3 appear in the next cycle. When FTO expires in the same cycle as
another failure, only FTO is raised.

4.3 Failures
------------

The failures are PTO, SFDTO, FTO, SFD_FAIL (``sfd_cancel`` in RX_TRACK or RX_SFD) and PHR_ERR
(``dem_phr_err`` in RX_PHR). In the cycle after a failure the sequencer asserts the failure's
event, ``seq_frame_end`` and ``seq_res_failed``. When the reception had not opened its result set
yet, ``seq_res_open`` is asserted in the same cycle, so the host opens a failed set. The sequencer
then returns to IDLE, or re-arms when ``cfg_rearm`` is set (section 5). A timestamp assembly in
flight is discarded. A host abort in the same cycle wins over every failure (section 7), and every
failure wins over an abandon in the same cycle.

4.4 Result sets and hold
------------------------

A reception opens its set with ``seq_res_open`` in the cycle after ``sfd_confirm``, and
``seq_rmarker`` holds ``sfd_rmarker`` from that cycle. The sequencer does not look at the results
hold. ``nvu_host`` judges the hold in the cycle of ``seq_res_open``, decides whether the operation
owns the set and raises DROPPED when the hold refuses it. An operation that does not own the set
changes no result register other than FRAME_CNT, which counts its ``seq_frame_end``. Its events are
raised as usual, its end event included, except TS_READY.

4.5 Abandon
-----------

``nvu_sfd`` checks every detection and asserts ``sfd_abandon`` for one cycle when the check finds
no path (NVU-1 SFD Unit Specification). The sequencer alone returns the units to the search, so a
host abort, a timeout and an abandon have one owner. An ``sfd_abandon`` in cycle A is taken when all
the conditions below hold, and is ignored otherwise.

* The phase is RX_TRACK or RX_SFD, and ``sfd_confirm`` is low.
* No ``sfd_check_pass`` has been seen since the detection, cycle A included.
* No abort and no failure is taken in cycle A. A latched or expiring PTO is such a failure.

A taken abandon has the effects listed in the table below.

=========  ==========================================================================================
Cycle      Effect
=========  ==========================================================================================
A+1        ``seq_abort`` and ``seq_abandon`` are asserted for one cycle and the phase is REARM. SFDTO
           is disarmed. PTO and FTO keep counting. ``afe_rx_en`` and ``seq_rx_on`` stay high
A+8        Every unit has returned to idle, as after a host abort (``NVU_ABORT_BOUND`` - 1 cycles
           after ``seq_abort``)
Y+1        ``seq_rx_start``, where Y is the first cycle from A+8 on with ``cir_idle`` high
Y+2        RX_HUNT. Hunting restarts as at an operation start
=========  ==========================================================================================

The units take the restart as they take an operation start. ``nvu_cfo`` loads NCO_INIT, the AGC of
``nvu_rfe`` hunts again and ``nvu_acq`` builds a fresh noise estimate. Slips, residuals, the offset
fit, the template and the CIR start afresh at the next detection. The active set is not reloaded,
DX_TIME is not used, and no event, ``seq_cfg_load``, ``seq_res_open`` or ``seq_frame_end`` is
asserted. ``nvu_host`` counts the abandons of the operation (NVU-1 Interface Specification,
section 3.4).

Between A+1 and Y+1 a host abort is taken as in every other phase. A PTO or FTO expiry in that time
fails the reception at once with its event, as in section 4.3. An expiry in Y+1 itself does not
withdraw the ``seq_rx_start`` of that cycle, so the units take the restart and then the failure. The
failure outputs follow in Y+2, the phase is IDLE, or REARM with ``cfg_rearm`` set, and RX_HUNT is
not entered. A start from RX_WAIT or from an auto re-arm cannot meet an expiry in its own cycle,
because its timers are loaded only in the cycle after it.

5 Auto Re-arm
=============

A failure with ``cfg_rearm`` set enters REARM in the next cycle, with ``seq_cfg_load`` and the
REARM event asserted in that first REARM cycle. From the second REARM cycle on, the sequencer waits
for ``cir_idle``. When ``cir_idle`` is high in cycle Y, ``seq_rx_start`` is asserted in Y+1 and
hunting restarts in Y+2, which is the new H0, with new PTO and FTO counts from the reloaded active
set. DX_TIME is not used. ``afe_rx_en`` and ``seq_rx_on`` stay high through REARM. The restart after
an abandon also passes through REARM but is a different sequence (section 4.5).

6 Timestamps
============

6.1 Assembly
------------

``sfd_rmarker`` is the RMARKER time that the coarse timing gives, with the whole slips already
counted by ``nvu_sfd``. It is the RMARKER time of a frame whose first path falls exactly on the
programmed CIR tap PEAK_TAP. ``fp_index`` and ``fp_sts_index`` are unsigned tap x 1024 + fraction in
1/1024 sample, in the tap numbering of the preamble CIR, and ``nvu_fp`` has referred both to
antenna 0, where the transmit timestamps also refer. The drift terms ``cfo_drift_rx`` and
``cfo_drift_sts`` are signed in 1/1024 sample. None of these inputs is rounded to the time unit.

The sequencer forms each offset from the RMARKER at 1/1024 sample, rounds it once to the time unit
by adding 4 and shifting right by 3 with the sign kept, and then adds the RMARKER time and
subtracts the RX antenna delay, modulo 2^40::

   E_RX   = fp_index     + cfo_drift_rx  - 1024 PEAK_TAP
   E_STS  = fp_sts_index + cfo_drift_sts - 1024 PEAK_TAP
   RX_TS  = sfd_rmarker + ((E_RX  + 4) >>> 3) - RX_ANT_DLY
   STS_TS = sfd_rmarker + ((E_STS + 4) >>> 3) - RX_ANT_DLY

E_RX and E_STS are exact in 21-bit two's complement. ``cfo_drift_rx`` moves the preamble first
path from the mean time of the accumulated samples to the RMARKER, with the fitted clock offset and
the whole slips in between, and ``cfo_drift_sts`` does the same from the STS samples (NVU-1 Offset
Tracker Specification, section 8.3).

The RX antenna delay is subtracted because the timestamps refer to the antenna, which the signal
passes before it reaches the ADC port. In a two-way exchange the RX and TX delays of both devices
then cancel against their physical delays.

6.2 STS agreement
-----------------

The sequencer compares the two drift-corrected, referred arrival times before rounding. With
MARGIN the active STS_CFG.MARGIN in 1/16 sample and a frame with STS (``cfg_sts_segs`` not zero)::

   D          = E_STS - E_RX
   sts_valid  = fp_sts_trust and |D| <= 64 MARGIN
   attack     = not sts_valid

``seq_sts_valid`` and ``seq_attack`` carry the two results. In a frame without STS both are low.
``fp_sts_trust`` states that the STS search found an edge and passed its own tests (NVU-1
First-Path Unit Specification). The NVU-1 Ranging Results Specification gives the smallest MARGIN
that is supported.

6.3 Timing
----------

The sequencer takes the first ``fp_done`` after ``sfd_confirm``, in any phase from RX_STS to
RX_END, and samples ``fp_index``, ``fp_sts_index`` and ``fp_sts_trust`` in that cycle. For a frame
with STS, ``nvu_fp`` must therefore assert ``fp_done`` once both first paths are finished. The
drift terms are sampled in the first cycle from that ``fp_done`` on in which ``cfo_drift_valid`` is
high. ``seq_rx_ts``, ``seq_sts_ts``, ``seq_sts_valid`` and ``seq_attack`` are valid with
``seq_ts_valid`` two cycles after that cycle, which is two cycles after ``fp_done`` when the terms
are already valid. TS_READY, and ATTACK when ``seq_attack`` is set, are raised in the same cycle.
The four outputs hold their values until the next ``seq_ts_valid``.

The terms are valid at most about 140 cycles after ``sfd_confirm`` in a frame without STS, well
before ``fp_done``. In a frame with STS they are valid at most about 280 cycles after the last STS
pulse, close to ``fp_done``, and the wait can move TS_READY a few cycles later. Both stay far
inside the 2,496-cycle result budget. A frame whose terms never become valid ends at the frame timeout.

7 Abort
=======

ABORT is taken in any phase other than IDLE and ABORT. ``seq_abort`` is asserted in the cycle of
the command pulse (W+1). The sequencer is in ABORT from W+2 to W+5 and in IDLE from W+6, when
ABORTED and ``seq_frame_end`` are asserted. ``afe_tx_en``, ``afe_rx_en`` and ``seq_rx_on`` are low
from W+2, and a start pulse or event due in W+2 is dropped. Every other unit must be idle by W+8,
which is ``NVU_ABORT_BOUND`` - 1 cycles after ``seq_abort``. An ABORT while ABORT is in progress
is ignored, so the bound runs from the first one. An abort in any cycle of an abandon, including
the cycle of the ``seq_abort`` that the abandon asserts, follows the same timing.

The bound is proved with SymbiYosys (``dv/formal/seq_abort``). The wrapper counts the cycles since
the CTRL write of the oldest abort and asserts that the phase is IDLE before the count reaches
``NVU_ABORT_BOUND``. Every input is free, ``sfd_abandon``, ``sfd_check_pass`` and
``sfd_check_pend`` included, and the design starts from reset at full width. The ``prove`` task uses
abc pdr and is unbounded. The properties of the abandon are proved in the same task and listed in
the table below.

==================  ===============================================================================
Property            Rule
==================  ===============================================================================
Abort bound         The phase is IDLE before ``NVU_ABORT_BOUND`` cycles from the CTRL write
Abort pulse         ``seq_abort`` is asserted with every abort taken, and otherwise only with
                    ``seq_abandon``
Abandon hold        ``seq_rx_start`` follows the ``seq_abort`` of an abandon by at least
                    ``NVU_ABORT_BOUND`` cycles
Abandon phase       ``seq_abandon`` is asserted only in REARM, with ``afe_rx_en`` high
==================  ===============================================================================

A second proof (``dv/formal/seq_abort/seq_pto.sby``, abc pdr, unbounded) shows that the reception
never hunts after H0 + PTO, over every order of detections, check results, abandons, failures and
re-arms, with every other input free. PTO is limited to values below 8 to keep the proof short,
and the counter logic does not depend on the width. The ``cover`` task of ``seq_abort`` (smtbmc,
depth 40) reaches aborts from ABORT itself, from TX_SHR, from REARM, in the cycle of an abandon and
4 and 8 cycles into its restart, and a second hunt after an abandon. With the abort phase lengthened
by three cycles the abort bound fails, and with two cycles it still holds, so the bound is tight at
W+8.

8 Events
========

The sequencer raises the events listed in the table below on ``seq_evt``, each as a one-cycle
pulse on its IRQ_PEND bit. BUSY_WR and CIR_PUB are raised by other units. An abandon raises no
event.

===========  ================================================================
Event        Cycle
===========  ================================================================
TX_DONE      After ``tx_done``
RX_DONE      After RX_END is left
DETECT       After ``acq_detect`` in RX_HUNT, again after every restart
SFD          After ``sfd_confirm``
PTO          After the failing cycle (section 4.2)
SFDTO        After the expiry cycle
FTO          After the expiry cycle
SFD_FAIL     After ``sfd_cancel``
LATE         W+6 for TX, W+3 for RX
PHR_ERR      After ``dem_phr_err``
PAY_ERR      After ``dem_pay_err`` in RX_DATA
ATTACK       With ``seq_ts_valid`` when ``seq_attack`` is set
ABORTED      W+6
TS_READY     With ``seq_ts_valid``
DROPPED      Raised by ``nvu_host``, never by the sequencer
REARM        First REARM cycle of an auto re-arm
===========  ================================================================

9 Checks
========

The timestamp assembly ``nvu_seq_ts`` is proved against the formulas of sections 6.1 and 6.2 by a
bounded proof (``dv/formal/seq_ts``, smtbmc, 12 steps from reset). Every input is free except the
active set and the RMARKER, which are held for the frame as the sequencer holds them. The proof
fails when the rounding constant or the margin comparison is changed.

The bound checker ``nvu_seq_chk`` repeats the formal properties and adds the assertions listed
below. It runs in every bench that includes ``dv/checkers/checkers.f``.

======================  ======================================================================
Assertion               Rule
======================  ======================================================================
a_time_step             ``seq_time`` advances by 1,024 every cycle
a_abort_bound           The phase is IDLE before W + ``NVU_ABORT_BOUND``
a_abort_pulse           ``seq_abort`` accompanies every accepted abort, for one cycle, and
                        is otherwise asserted only with ``seq_abandon``
a_abandon_hold          ``seq_rx_start`` comes at least ``NVU_ABORT_BOUND`` cycles after the
                        ``seq_abort`` of an abandon
a_pto_pending           PTO is never raised after a tracking cycle with ``sfd_check_pend`` high
                        and no ``sfd_abandon``
a_pto_hunt              The reception never hunts after H0 + PTO
a_tx_start_idle         ``seq_tx_start`` is never asserted while ``tx_busy`` is high
a_busy_ignored          A start while busy does not start an operation
a_tx_latency            TX_SHR, ``afe_tx_en`` and the TX set open ``NVU_TX_LAT`` cycles after the start
a_tx_imm                Immediate TX starts in W+14 on lane 0
a_tx_delayed_edge       The first preamble sample of a delayed TX is DX_TIME - 128 (PSR + S) N
a_tx_ts                 ``seq_tx_ts`` is the RMARKER time plus the TX antenna delay
a_rx_imm, a_rx_delayed  Hunting starts in W+4 or in the cycle of DX_TIME
a_ts_rx                 The RX and STS timestamps follow section 6.1
a_ts_agree              ``seq_sts_valid`` and ``seq_attack`` follow section 6.2
a_ts_wait               The timestamps are valid two cycles after the first cycle with both
                        ``fp_done`` seen and ``cfo_drift_valid``, unless the frame fails
a_phase_legal           Every phase change is one of the transitions above
======================  ======================================================================
