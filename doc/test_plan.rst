.. ============================================================================
.. test_plan.rst : top-level control, register and TX test plan
.. ============================================================================

==================================================
NVU-1 Test Plan: Control, Registers and Transmit
==================================================

1 Bench
=======

The bench ``nvu_tb_top`` drives ``nvu_top`` through its ports only. It contains the APB4 host
model ``nvu_apb_host``, a 62.4 MHz clock, a reset driver that asserts ``rst_n`` at a random point
of the cycle, ADC inputs carrying uniform noise of +/-3 LSB, a port monitor and a cycle watchdog.
Every bound checker of ``dv/checkers`` is compiled in. A test is selected with ``+test=<name>``,
and the list ``dv/tests/top_tx.list`` gives each test its seed name and post-checks.

The host model starts a transfer 1 ns after a rising edge, samples ``pready``, ``pslverr`` and
``prdata`` at the falling edge, and inserts a random idle gap of zero to three cycles before each
transfer unless a test asks for back-to-back transfers. It fails the run when a transfer is
dropped or changed while waiting, when ``pready`` or ``pslverr`` is unknown, and when the wait
states exceed the limit that the test sets.

Cycle numbers count from the end of reset. Cycle 0 is the cycle that starts at the second rising
edge after ``rst_n`` rises, and its system time is zero. The monitor samples the ports at every
falling edge and writes ``ports.txt`` in the test folder. The file holds every nonzero pulse with
its cycle and lane, every edge of ``afe_tx_en`` and ``afe_rx_en``, every APB transfer, every reset,
and one record for each frame that a test starts (committed configuration, tables, CTRL cycle and
DX_TIME). The post-checks read this file.

While the logic is in reset the monitor requires ``pready``, ``irq``, both AFE enables and the
pulse port to be low and ``afe_gain`` to hold 16 on both chains, from the first falling clock edge
after a rising edge in reset. Outside the frames that a test expects,
a pulse or a high ``afe_tx_en`` fails the test, and ``afe_rx_en`` may be high only while a test
expects a reception.

2 Reference Models
==================

Expected values come from the Python package ``nvu_model`` and from the register and timing
model inside the bench. Both are written from the NVU-1 Interface Specification, the NVU-1 Air
Format Specification and the NVU-1 Frame Sequencer Specification. The models are listed below.

==================  =================================================================
Model               Contents
==================  =================================================================
``air.py``          Pulse stream of a frame for a configuration (air format)
``seq.py``          Transmit schedule, TX timestamp, late rule, timeouts, re-arm timing
``regs.py``         Register map, PSLVERR rules, wait states, read-back, DIRTY
``check_tx.py``     Placement of every frame on the pulse port and comparison with the
                    dump
==================  =================================================================

``check_tx`` places each frame by its RMARKER (DX_TIME for a delayed TX, lane 0 of the CTRL cycle
plus 16 for an immediate one) and compares the set of nonzero pulses of the whole run with the
union of the expected frames. Because both sides are compared as sets of nonzero samples, every
sample of every frame is checked, zeros included, and any pulse outside a frame fails. A frame
cut by reset must match up to the reset. A frame cut by ABORT must match up to the CTRL write,
may continue for up to ``NVU_ABORT_BOUND`` cycles, and must then stop. ``check_tx`` also checks
the ``afe_tx_en`` edges and TX_TS of every complete frame and that the bench and model agree on
which starts are late.

``regs`` replays every APB transfer of the dump against the register map. It checks PSLVERR,
wait states, read-back of every RW register and table, zero reads of WO and CMD registers, the
reset values after each reset, unlisted bits, and STATUS.DIRTY.

3 Tests
=======

The tests are listed below. Every test starts from a random initial state with assertions on,
ends with ``TEST PASSED`` only after all its checks have run, and prints
``TEST FAILED: <test>: <check>, mode, seed, cycle, expected, seen`` for each mismatch.

The test runner (``dv/run_tests.py``) passes a test when the bench exits with code 0 and prints
``TEST PASSED`` and no failure, ``%Error`` or ``%Fatal`` line, and its post-check exits with code 0.
A test named in ``dv/tests/known_issues.list`` is reported as KNOWN, and not counted as failed,
only when it fails exactly by the signature of its entry. The bench must end through its own
count of failed checks and ``$fatal`` with exit code 1, or pass and leave the post-check to exit
with code 1, and the failure lines must match the patterns of the entry one for one, in the order
printed. Any other outcome of a listed test fails the run, for example a bound assertion, a
signal, a wall-clock time-out or a failure line that the entry does not hold. A listed test that
passes is counted as passed and marked, so that its entry can be removed. The header of the list
gives the format.

=======================  ===================================================================  =======
Test                     Checks                                                               State
=======================  ===================================================================  =======
top_reg_reset            Reset value of every register, three resets with random traffic      written
                         between them, CIR windows read zero and CIR_VALID clear before any
                         publish, ``afe_gain`` and ``irq`` after reset
top_reg_access           RW read-back with random data, WO reads zero, CMD reads zero,        written
                         PSLVERR for unmapped and misaligned addresses, partial strobes, RO
                         writes, RX buffer and CIR writes, PSR 31/32/4096/4097 and M 0 to
                         31, TX_START with RX_START, DIRTY set by shadow writes only and
                         cleared by COMMIT, HOLD and HELD, ABORT while idle, back-to-back
                         traffic, wait states of registers and windows
top_reg_shadow           An uncommitted shadow set leaves the frame on the committed set,     written
                         COMMIT with TX_START uses the new set, ABORT with TX_START and
                         COMMIT commits and starts nothing
top_reset_traffic        A read held through reset and a write set up in the last reset       written
                         cycle complete one cycle after reset ends (interface 2.1), a TX
                         buffer write whose wait state meets reset completes in cycle 2,
                         reset in a frame and in a reception, reset values afterwards, a
                         clean frame afterwards
top_tx_pulse_p62_c31     Every sample of each frame against ``air.py``, RMARKER on DX_TIME,   written
top_tx_pulse_p62_c127    ``afe_tx_en`` span, TX_TS, pulse count, phases TX_WAIT and TX_SHR,
top_tx_pulse_p124_c31    BUSY, TX_DONE, RES_FRAME. Both SFD lengths, PSR 32 to 4,096, random
top_tx_pulse_p124_c127   codes (entries 2'b10 included), example codes, random schedules and
                         antenna delays, delayed and immediate starts
top_tx_full              Frames with 1, 2 and 4 STS segments and payloads at both rates and   written
                         both PRFs, compared sample by sample
top_tx_data              PHR and payload without STS at both PRFs, both rates and both code   written
                         lengths, LEN 0, 1, 2, 39, 55, 68, 80, 127, 1,023 and random (39 and
                         80 fill one and two RS blocks exactly), compared sample by sample,
                         afe_tx_en falling after the last payload sample, reset in the
                         payload of a 1,023-octet frame and a clean frame after it
top_tx_ts                TX_TS = DX_TIME + ANT_DLY.TX modulo 2^40 with random schedules and   written
                         delays (0, 65,535 and random), immediate TX at lane 0 of W+16
top_late                 Delayed TX at 0, -1, 127, 128, 129 samples from W+16 and far in the  written
                         past and future, delayed RX around W+4 likewise: LATE, no pulse,
                         enables low, idle, no result set, FRAME_CNT unchanged
top_abort                ABORT in TX_WAIT, TX_SHR, TX_STS, TX_DATA, RX_WAIT and RX_HUNT,      written
                         twice each: PHASE idle by W+8 polled every other cycle, ABORTED irq
                         by W+9, enables low from W+2, pulses stopped, tables, TX buffer and
                         results kept, a frame afterwards
top_busy                 Table, key, IV and TX buffer writes while busy in TX and in RX: no   written
                         PSLVERR, ignored (read-back and pulses unchanged), ERR flags and
                         BUSY_WR, TX_START and RX_START while busy set CMD_BUSY, shadow
                         writes and COMMIT accepted, ERR sticky and W1C per bit
top_rx_timeout           Immediate and delayed RX on noise: ``afe_rx_en`` from H, PTO and     written
                         FTO expiry, events, RES_FRAME (new set, FAILED, STATS_VALID),
                         FRAME_CNT, endless hunt with both timeouts zero
top_commit_rearm         Auto re-arm on PTO with COMMIT from three cycles before the copy     written
                         cycle to two after it: each re-arm time shows which PTO was active
top_irq                  IRQ_EN masking, W1C of other bits and of zero, LATE, TX_DONE after   written
                         the last sample, BUSY_WR, PTO, W1C from three cycles before the PTO
                         event to two after it (same cycle leaves the bit set)
top_phase_edges          Phase changes of frames with one STS segment to the cycle: TX_SHR    written
                         at the first sample, TX_STS at the RMARKER cycle, TX_END after the
                         STS, IDLE after the last sample, by back-to-back STATUS reads
top_abort_built          The same as top_abort without the TX_STS and TX_DATA aborts, on its  written
                         own seed. It predates the STS and payload transmission and stays as
                         a second seed of the other phases
top_reg_unlisted         Unlisted bits of every register read zero and ignore writes          written
top_fast_restart         300 re-arms on PTO = 16 and 300 starts with PTO = 1, no assertion    written
=======================  ===================================================================  =======

4 Cover Points
==============

The cover points below are reached by the named tests. Every point is asserted by its test
(the test fails when the point is not reached), except the one marked random, which depends on
the seed. Each point is also written as ``cover property`` statements in
``dv/checkers/nvu_top_cov.sv``, which is bound to ``nvu_top`` in every top-level bench, and
``make coverage`` reports the hits of each (section 10). The statements sample the sequencer's
start pulse, command pulses and active configuration, and the APB port.

=============================  ==================================  ===============================
Cover point                    Cover properties                    Covered by
=============================  ==================================  ===============================
PRF x code length x SFD        ``c_tx_p62_c31_s8`` to              top_tx_pulse_* (all eight)
                               ``c_tx_p124_c127_s16``, eight
PSR 32 and 4,096               ``c_tx_psr_32``, ``c_tx_psr_4096``  top_tx_pulse_p62_c31,
                                                                   top_tx_pulse_p124_c31
STS 1, 2, 4 segments           ``c_tx_sts_1``, ``_2``, ``_4``      top_tx_full
Payload at 6.8 and 27.2 Mb/s   ``c_tx_rate_6m8``, ``_27m2``        top_tx_full, top_tx_data
First sample on lanes 1 to 7   ``c_tx_lane_1`` to ``_7``           top_tx_pulse_*, top_tx_ts
                                                                   (random)
Late boundary, TX and RX       ``c_late_tx_first_taken``,          top_late (one sample either
                               ``c_late_tx_last_late`` and the     side)
                               two ``c_late_rx_*``
Abort per phase                ``c_abort_tx_wait``, ``_tx_shr``,   top_abort (six phases)
                               ``_tx_sts``, ``_tx_data``,
                               ``_rx_wait``, ``_rx_hunt``
COMMIT at copy -3 to +2        ``c_commit_copy_m3`` to ``_p2``     top_commit_rearm
Reset in frame, RX, APB wait   ``c_reset_in_tx``, ``_rx``,         top_reset_traffic
                               ``_wait``
Every PSLVERR rule             ``c_err_unmapped``,                 top_reg_access
                               ``_misaligned``, ``_strobe``,
                               ``_read_only``, ``_rx_buffer``,
                               ``_cir_window``, ``_psr_range``,
                               ``_acq_m_range``, ``_both_starts``
=============================  ==================================  ===============================

The late points compute the first preamble cycle F of a delayed TX from DX_TIME and the SHR span
and take W as the cycle before the command pulse. The first point accepted is F = W+16 on lane 0
and the last one refused is F = W+15 on lane 7, and for RX the cycles W+4 and W+3 hold DX_TIME.
The COMMIT points count from the cycle in which the write to CTRL with COMMIT completes to the
re-arm copy (``seq_cfg_load`` with the REARM event). The reset points take the state at the last
rising edge before the edge that samples ``rst_n`` low, because the reset is asynchronous. An
aligned read that fails can only be an unmapped address, so that is how the unmapped point is
recognized.

5 Interpretations
=================

The bench makes the assumptions below where the specification leaves a detail open.

* A SYS_TIME_LO read may return the counter of its setup cycle or of its completing cycle. The
  schedules use the cycle count since reset.
* ERR.CMD_ILLEGAL is not checked after TX_START with RX_START, because an access with PSLVERR has
  no other effect.
* A key or IV write while busy sets ERR.BUSY_KEY.
* A TX buffer write held through reset may complete in the first or the second cycle after reset,
  because its wait state may be served again.
* ``afe_rx_en`` falls within two cycles after the PTO or FTO expiry cycle H + PTO, and the PTO
  interrupt rises six to eight cycles after it. The event itself is raised with STATS_VALID, four
  cycles after the cycle that follows the expiry, and the W1C sweep of top_irq relies on that cycle.
* The REARM interrupt follows the copy cycle by one to three cycles, and that latency is then
  required to stay constant. The copy cycle and the restart three cycles after it are taken from
  the NVU-1 Frame Sequencer Specification, because the interface specification only says that
  hunting restarts at once.
* STATUS.PHASE is required to show TX_WAIT from W+4, where W is the CTRL write cycle, because the
  read latency of STATUS is not specified.

6 Limits
========

The system time cannot be set from the host. It is zero after reset and takes 2^30 cycles to
wrap, far beyond a simulation run, so no test at the top level reaches the wrap of the system
time in a frame or of TX_TS. The modulo 2^40 rule is stated by the sequencer assertions
``a_tx_delayed_edge`` and ``a_tx_ts``, but they reach the wrap only in a bench that can preset the
counter, and the formal proof of the sequencer covers the abort bound only. The far-past and
far-future cases of top_late exercise the modulo comparison of the late rule without a wrap.

The RMARKER position is not checked on its own. Each delayed frame is placed from DX_TIME and
compared sample by sample, so a frame whose RMARKER is off by one sample fails the comparison.

Receive phases after RX_HUNT need a detected preamble, and REARM and ABORT last only a few
cycles, so abort in those phases is not tested here. The sequencer formal cover reaches abort
from REARM and ABORT.

7 End-to-End Ranging
====================

7.1 Bench
---------

The bench ``nvu_tb_e2e`` holds two instances of ``nvu_top``, the anchor and the tag, on one clock.
Each device has its own reset, released a random number of cycles apart, so the two system times
differ. Each device is driven by its own firmware model ``nvu_peer_model``, which contains an
``nvu_apb_host`` and, for two-way ranging, the responder sequence. The pulse port of each device
feeds one ``nvu_channel_model``, whose output passes through one ``nvu_adc_model`` into the ADC
ports of the other device. Both directions use the same paths, so the channel is reciprocal. The
tests draw a fractional delay of 2 to 32 samples, optional later paths up to 16 samples behind the
first, a random phase per path, an angle of arrival per link within +/-60 degrees, Gaussian noise
of 2 LSB, and a crystal offset within +/-40 ppm unless the test fixes it. The offset is applied both as sample-timing drift and as
carrier rotation, with the sender's crystal fast for a positive offset, and the drift of each frame
is referred to its RMARKER sample, so the true delay at the RMARKER is the path delay whatever the
offset. NCO_INIT is zero unless the test preloads the true offset. Each device has a physical
delay from its DAC to its antenna and from its antenna to its ADC, drawn up to 20,000 units, and
the channel adds the sender's TX delay and the receiver's RX delay to every path. ANT_DLY is
programmed to these delays. AGC is off and the gain word stays at its reset value, so the ADC has
unit gain. Every bound checker of ``dv/checkers`` is compiled in, and ``rst_n`` falls 1 ns after
time zero so that every asynchronous reset sees an edge.

The receiving antennas are half a carrier wavelength apart. A path that arrives at angle theta from
broadside reaches antenna 1 later than antenna 0 by sin(theta) / (2 f_c), up to 67 ps at 60 degrees
with the 6.4896 GHz carrier (13 times the sample rate) of the bench, and antenna 1 takes the phase
that this delay gives at the carrier, -pi sin(theta) against antenna 0. The path delays of a link
run from the transmitting antenna 0 to the receiving antenna 0, so the truth of every RX timestamp
is taken at antenna 0, and TX timestamps refer to antenna 0 as well. With the delay of antenna 1 at
zero (``nvu_tb_rx``) the channel renders exactly as before.

The bench finds every time base from the ports. The system time of a device is zero in the cycle
that starts at the second rising edge after its ``rst_n`` rises, and a SYS_TIME_LO read of each
device checks this in every test. A sample on the pulse port and a sample at the ADC port are
placed in the channel model's sample count by the cycle in which they are on the port, so the true
arrival of any pulse-port time is known in the time base of the receiving device.

7.2 Expected values
-------------------

The reference models are ``ranging.py`` (channel truth and timestamp rules), ``fp.py`` (first-path
search, refinement and PDoA, bit-exact and float, with its own fraction table), ``cfo.py`` (offset
tracker arithmetic, bit-exact and float), ``sfd.py`` (SFD tracker) and ``target.py`` (target
figures) in ``dv/model/nvu_model``, with self-tests in ``dv/model/tests``. The bench computes the float
expectations in the same way and checks them during the run, and the post-check ``check_e2e``
repeats them from the trace ``e2e_trace.txt`` and adds the bit-exact comparisons. The rules are
listed below.

========================  ========================================================================
Quantity                  Expected value and tolerance
========================  ========================================================================
TX_TS                     DX_TIME + ANT_DLY.TX modulo 2^40, exact
First pulse, pulse count  First nonzero code element of the first preamble symbol, DX_TIME - 128
                          (PSR + S) N ahead of the RMARKER, exact
RX_TS, formula            RX_TS - (RMARKER + FP_INDEX - 128 PEAK_TAP - ANT_DLY.RX) modulo 2^40 is
                          the drift term ``cfo_drift_rx``, which lies within two samples
                          (255 units)
RX_TS, truth              True first-path arrival at the ADC port in the receiver's time base less
                          ANT_DLY.RX, which is the arrival at the antenna, within 128 units (one
                          sample) or the tolerance that the test states
SLIPS                     At least the whole samples of drift over the accumulated symbols, at
                          most the drift over the whole frame plus one, and SKIPs (negative) for a
                          positive offset
RMARKER                   Coarse peak time of the strongest path (bit-exact acquisition model on
                          the dumped ADC samples) plus the whole symbols to the true RMARKER and
                          one sample per slip before it, exact (NVU-1 SFD Unit Specification,
                          section 7.3). Slip times are not readable, so the count is SLIPS or,
                          because only the last slip can follow the RMARKER, SLIPS less one. In
                          every received frame, within the RMARKER bound of the NVU-1 Ranging
                          Results Specification against the strongest path's arrival
DETECT                    The first interrupt after the start rises one to three cycles after the
                          bit-exact ``acq_detect`` cycle
First-path results        FP_INDEX, FP_AMP, PEAK_AMP, NOISE and PDOA from the search, refinement
                          and PDoA of the NVU-1 First-Path Unit Specification on both published
                          CIRs read over APB, exact for one of the span bins within 24 units of the
                          span that the true offset gives (the span is not readable)
CIR                       Normalized correlation with the noise-free despread channel, smeared over
                          the drift of the accumulation and shifted by up to 1.5 samples for the
                          unreadable mean residual, at least 0.9 over the search window; peak within
                          one tap of the strongest path; FP_INDEX within one tap of the first path
STS first path            STS_FP_INDEX, STS_VALID and ATTACK (``fp_sts_index``, ``fp_sts_valid``,
                          ``fp_attack``) from the STS search, trust and agreement of the NVU-1
                          First-Path Unit Specification (section 5) on the 64 STS taps that
                          ``nvu_fp`` read, exact. The taps, residuals and configuration are traced
                          at the unit's ports by ``nvu_tb_fp_trace`` while the test dumps the tag's
                          commands or runs with ``+fptrace``
                          at the best shift
Offset                    CFO_PPM and CFO_NCO within 1 ppm of the sender's true offset, a positive
                          offset being a fast sender. The bound is 3 ppm with N = 62 and fewer than
                          64 preamble symbols, the error that the NVU-1 Offset Tracker
                          Specification (section 7.1) expects there
Round trip                (t4 - t1) - (t3 - t2) equals twice the time of flight, antenna to
                          antenna, within 256 units, because ANT_DLY equals the physical delays
========================  ========================================================================

The RMARKER bound is evaluated per frame from the true offset of the link, the combining length
M of ACQ_CFG, the coarse projection count K of the mode, PSR and S, as the ranging specification
states it. The bench checks it during the run (``rmarker_residual`` in ``nvu_tb_e2e.sv``) and
``check_e2e`` again from the trace. It replaces the bench's earlier one-sample bound after the path,
which no specification stated and which failed frames of the target run whose RMARKER lay 136 to
179 units after the strongest path with RX_TS within a few units of the truth. The exact rule above
needs the dumped ADC samples and is not checked in the target run.

Every frame that a test reports received (RX_DONE) must have RX_TS within one sample of the true
first path at antenna 0. The bench checks this in every received frame of ``check_rx``, and the STS
and data tests check it in every frame that ``data_frame`` receives. ``check_e2e`` repeats it on
every ``#rx`` record, and fails a record of a frame that was not received unless the test allows
failed frames (``--allow-fail``) and the bench marked the frame as failed with its failed set.

The one-sample tolerance on RX_TS holds for the leading-edge search at tap resolution as well as
for the refined first path, so the general tests do not depend on the refinement. Its accuracy is
checked bit-exactly against the model, against 32 units in the weak-path tests, and statistically
in the target run. A multipath test keeps the first path at most 6 dB below the strongest, except
the weak-path tests, which lower the PEAK fraction to 1/32.

The first path is formed from both chains, so every bit-exact check of it needs the CIRs of both.
The bench announces each read-back with its tap range (``#cirs``), and the post-check fails a
frame whose read-back lacks a chain or any tap of that range.
The span is not readable, so the post-check accepts a candidate span bin only when FP_INDEX,
PDOA and FP_AMP all equal the model's for that bin.

The model self-test ``test_fp`` draws 3,000 frames of one path at an accumulated-CIR PNR of 30 dB,
with a random fractional delay, carrier phase, span bin and angle of arrival within 60 degrees,
and independent noise per chain. Its RMS errors against the path at antenna 0 are listed below
(``python3 dv/model/tests/test_fp.py``, run by ``make ci``, on commit ``38b90f6``). The self-test
requires two chains to gain at least 2 dB over one and 99 % of frames within 2 LSB of the float
model, and that no first path passes the combined peak slot.

==============================================  ==========
Estimator                                       RMS error
==============================================  ==========
Float, chain 0 alone on its own lobe tap        45.1 ps
Float, both chains, not referred                37.6 ps
Float, both chains, referred to antenna 0       31.6 ps
Bit-exact model, both chains, referred          32.0 ps
==============================================  ==========

The bit-exact model lies within 2 LSB of the float model in 99.9 % of these frames.

The post-check ``check_sfd`` compares the ports of ``nvu_sfd`` with the SFD tracker model. The
monitor ``nvu_tb_sfd_trace``, bound to every ``nvu_sfd``, writes the unit's events to the trace as
``E`` records (detection with the configuration and the drift rate, coarse word, slips, CIR start,
freeze, resume, commit, confirm, cancel, RMARKER, phase and abort) and every projection as a ``Q``
record. When the test asks for it, it also writes the correlator stream as ``X`` records, from a
detection in RX_HUNT to 16 cycles after the verdict, an abort or the phase exit. The check places
the tracking windows on the traced stream by the rules of the NVU-1 SFD Unit Specification, section
4, moves them by the traced slips and runs the tracker model on them under the rule that SFD_CFG
selects. The items below must match, in the cycles of section 10 of that specification.

==================  ============================================================================
Quantity            Rule
==================  ============================================================================
Projections         Every projection with ``sfd_proj_tpl``, as P >> 8 saturated to 24 bits.
                    DIFF projections over taps 14 to 21 until the coarse word is loaded,
                    template projections over all 32 taps after it, and at most one more
                    after the verdict
Preamble ends       Every ``sfd_acc_freeze`` and ``sfd_acc_resume`` of the model in order and
                    no other, each within one cycle, because a slip between tap 0 of the CIR
                    symbol and the window centre moves the CIR grid but not the window
CIR start           ``sfd_acc_time`` of the start search (section 8.1), and ``sfd_acc_start``
                    from the decision cycle to 27 cycles after the end of the window that
                    loads the template
Commit              ``sfd_commit`` in the model's cycle, with the RMARKER of the symbol after
                    the SFD at that cycle
Verdict             ``sfd_confirm`` or ``sfd_cancel`` in the model's cycle, and after a confirm
                    the RMARKER moved by the slips up to it. A phase exit cancels an open
                    accumulation in the next cycle
==================  ============================================================================

The soft value y and the decision d of a symbol are not on the unit's ports. A difference in the
low 8 bits of a projection therefore shows only when it changes a decision, the commit or the
verdict. The correlator stream is taken as traced, because acquisition is compared with the model
by ``check_e2e``. A trace cut short or without a detection that the unit accepts fails the check.

The offset tracker's self-tests ``test_cfo`` and ``test_fit`` check the bit-exact coarse rule, the
fit load, the loop and the fit against float values. ``test_cfo`` also feeds the loop a data phase
that arrives six updates late, starting 2 ppm off, and checks that the data shifts of the NVU-1
Offset Tracker Specification, section 6.3, keep it within a quarter turn while the gears of the
blocks let it slip. ``test_fit`` prints the per-mode figures
of the NVU-1 Offset Tracker Specification, section 7.1, and fails when a mode that met the offset
requirement there misses it. ``cfo_pull_in.py`` checks that requirement in every mode and runs as
``cfo_pull_in_model`` (section 7.7). The script ``cfo_coarse_chain.py`` measures the coarse error
of the 31-chip modes through the receive-chain model. It takes about four minutes for 200 frames
per mode, so it runs by hand outside CI (``python3 dv/model/tests/cfo_coarse_chain.py 200``).

7.3 Tests
---------

The tests of ``dv/tests/e2e.list`` are listed below. All run frames without STS and payload.

=======================  ==============================================================================
Test                     Checks
=======================  ==============================================================================
e2e_frame_*              One delayed frame from the anchor to the tag. TX side, RX_TS against the
                         truth and the formula, RMARKER, CIR readback, bit-exact RMARKER and first path
e2e_multipath_*          As e2e_frame with three or four paths, the first 3 or 6 dB below the strongest
e2e_offset_n124          As e2e_frame with +20 ppm in the channel and the true offset in NCO_INIT
e2e_slip_*               As e2e_frame at +40 and -40 ppm in every symbol length, with a preamble long
                         enough for two or more slips inside the accumulation (DR-1, DR-3)
e2e_long_*               As e2e_frame at 40 ppm with 1,024 and 4,096 preamble symbols, so the
                         refinement runs on a span taken after many slips (DR-3, SR-4)
e2e_cir_exact_*          With CFO_CFG.HOLD, the published CIRs of both chains against the model, every
                         tap exact. The front end of the NVU-1 Receive Front-End Specification runs on
                         the dumped ADC samples with NCO_INIT, and the accumulation and despreading of
                         the NVU-1 CIR Unit Specification run over a window that ends with the
                         preamble-end symbol, SFD symbol j0, whose coarse peak lies (S - j0) N samples
                         before the RMARKER. The first symbol is searched, and ACC_COUNT must equal
                         the window length plus s_j0 - 1 (NVU-1 SFD Unit Specification, section 8.3).
                         The slips are those of the held loop of the NVU-1 Offset Tracker
                         Specification, section 7, from the bit-exact detection cycle, exact to the
                         cycle. The skipped count may not exceed the S - 1 - j0 SFD symbols after the
                         preamble end. The frames run at 0 ppm, except nco_n124 and slip_* at
                         40 ppm with the offset held in NCO_INIT. The loop_* frames run with the
                         loop closed. Bound monitors trace the NCO loads and slips that ``nvu_cfo``
                         issues (``nvu_tb_cfo_trace``) and the commands that ``nvu_cir`` receives
                         with their cycle tags (``nvu_tb_cir_trace``), and these drive the model
                         instead of the window search. The skipped count must then equal the
                         model's, and held frames check the traced slips against the held-loop rule
e2e_wrap_n124            The time counter of both devices is preloaded 4,000 cycles before the 40-bit
                         wrap by a deposit in the first cycle after a reset. Frame 1 has its first
                         preamble sample before the wrap and its RMARKER after it at both devices.
                         Frame 2 has TX_TS = RMARKER + ANT_DLY.TX after the anchor's wrap with the
                         RMARKER before it, and RX_TS before the tag's wrap with the received RMARKER
                         after it. Every check of e2e_frame applies modulo 2^40
e2e_weak_first_*         Three paths, the first 20 dB below the strongest and at least 4 samples ahead
                         of it, PEAK fraction 1/32, RX_TS within 32 units of the true first path
e2e_mode_*               Every PRF and code length, SFD of 8 and 16, PSR 32, 64, 1,024 and 4,096
e2e_twr_*                Poll from the anchor, reply from the tag's responder firmware after a
                         programmed delay, round trip from the four timestamps, reply TX_TS exact
e2e_sfdto_edge_n124      The same noise-free frame three times on the same relative schedule: the
                         detection-to-SFD distance D is measured on ``irq``, then SFDTO = D must
                         receive the frame with the same timestamp and SFDTO = D - 1 must fail it
e2e_sfd_fail_*           TX SFD table differs from the receiver's in the last element: SFD_FAIL, a
                         failed set without timestamps, no CIR published, re-arm, then a good frame
                         received without a new start
e2e_sfd_last_*           With the SFD ports traced, a last SFD symbol of the wrong polarity and a
                         pulse where the receiver's table holds 0, each under the soft rule
                         (SFD_CFG = 0x6000_0040) and each followed by a good frame, then the wrong
                         polarity and a good frame under the mismatch rule with ERRS = 1. A wrong
                         symbol must raise SFD_FAIL without SFD or RX_DONE, open one failed set
                         without timestamps and publish no CIR, and ``check_sfd`` compares every
                         frame. n124 and n62_s16 run at 0 ppm, slip_n124 at +40 ppm with 512
                         preamble symbols, so slips move the windows and the RMARKER
e2e_pullin_*             One frame of the target test at N = 62 or N = 124, +40 or -40 ppm,
                         NCO_INIT = 0, the soft SFD rule and 12 dB per symbol (30 dB over 64
                         accumulated symbols). The post-check holds the coarse word to the NVU-1
                         Offset Tracker Specification, section 5.2, and runs the loop of section 6
                         and the fit of section 6.4 from it on the traced projections and NCO
                         loads. The loop's words must equal the traced loads up to the last block,
                         and the fit word of the preamble finish (section 6.5) must be loaded 36
                         to 92 cycles after ``sfd_confirm``. F after that load must lie within
                         1 ppm (218 LSB) of the word of the channel's offset
e2e_rearm_n124           AUTO_REARM through PTO, SFDTO (a TX table of all +1) and SFD_FAIL, then a
                         good frame; result sets opened equal operations ended
e2e_back2back_n124       Three frames one gap apart with delays 3.37 samples apart, the receiver
                         re-armed at once. The noise taps and first-path window of both chains are
                         read during the next frame, with FRAME_CNT unchanged over the read, and
                         the first path is checked bit-exactly on them
e2e_cir_hold_n124        Frame 2 under RESULTS_HOLD while the host reads the CIR window: every read,
                         the results and the CIR stay those of frame 1, DROP_CNT and DROPPED; a
                         third frame after the release publishes normally
e2e_cir_live_n124        The same without hold: every read is a tap of frame 1 or frame 2 and the
                         window switches once, frame 2 publishes
e2e_reset_mid_n124       Tag reset after detection: ports quiet in reset, a read held through reset,
                         reset values, a second reset with a SYS_TIME_LO read set up in the first
                         cycle after it (zero, no wait state), then a good frame
e2e_decoy_*              Three combining rounds of the code sent by the channel model end k slots
                         before the real preamble, k = 1 to 16 (every third k at N = 508), so the
                         detection falls k slots ahead of the path (RR-1). Each frame is received
                         with RX_TS within one sample and the RMARKER within its bound, or fails
                         with its failed set
e2e_decoy_pto_n124       Only the copy of the code, PTO expiring from four symbols before to six
                         after the detection, SFDTO and FTO off. Every reception fails with its
                         failed set by PTO plus K + 3 + 64 + S symbols (RR-2)
e2e_pto_next_n124        No preamble: PTO with its failed set and no detection, then a frame that
                         is received
e2e_sfd_guard_*          Soft SFD rule on a table ending in 0 (0x3473) and on one ending in two
                         equal elements (0xF473), N = 62 and 124. Two genuine frames are received.
                         Three frames with one SFD symbol changed to favour a commit one symbol
                         early, and three late, at 30 dB PNR, are received with the true RX_TS or
                         fail, never a symbol off (RR-3)
e2e_abort_sweep_n62      A false detection on the copy of the code with nothing after it and a host
                         abort 0 to 479 cycles after the DETECT interrupt, one frame per cycle, so
                         that an abort falls in every cycle of the detection check and of an abandon
                         and restart (RR-2). ABORTED, ``afe_rx_en`` low within the abort bound and
                         no later event, then a frame that is received
e2e_sfd_halfturn_*       CFO_CFG.HOLD with NCO_INIT set to turn the carrier by 0.3 to 0.7 turn
                         between the middle of the template and the SFD, so the SFD arrives
                         inverted against the template, at N = 62 and 124. Each frame fails or is
                         received with RX_TS within one sample (RR-3)
e2e_restart_expiry_n124  Noise only at CFAR 1/16 and DET_CFG FACTOR 31.9 over four symbols, so
                         every detection is abandoned. With the tag reset and its noise replayed
                         from every start, PTO and then FTO expire from Y-2 to Y+4 around the
                         restart's ``seq_rx_start`` in Y+1. Each reception fails by its timer with
                         the failure outputs in the next cycle, and one expiry of each timer falls
                         in Y+1
range_hold_after_loop_*  Held frame after a closed-loop frame, RX_TS equal to the formula without drift
range_preload_n508       Offsets 25 to 35 ppm beyond a preload of 390 to 410 ppm, both signs, received
e2e_quiet_*              Quiet channel: no detection pair of a noise round and a partial round
=======================  ==============================================================================

7.4 Top-level checker
---------------------

``dv/checkers/nvu_top_chk.sv`` is bound to ``nvu_top`` and uses its ports only. It follows the
configuration and the result reads on the APB port and asserts the rules below.

=====================  =============================================================================
Assertion              Rule
=====================  =============================================================================
a_sys_time             A SYS_TIME_LO read returns the time of its setup cycle
a_tx_ts                TX_TS less ANT_DLY.TX is the RMARKER of a sent frame: its first preamble
                       sample, 128 (PSR + S) N earlier, is in the ``afe_tx_en`` rise cycle, and the
                       frame ends at or after the sample before the RMARKER
a_rmarker_window       A read RMARKER lies in a cycle in which ``afe_rx_en`` was high
a_rx_ts_window         RX_TS plus ANT_DLY.RX lies in [RMARKER - 128 PEAK_TAP, RMARKER + 128 (514 -
                       PEAK_TAP)]
a_pulse_enable         No pulse while ``afe_tx_en`` is low
a_no_reserved_code     No lane carries 2'b10
a_tx_rx_exclusive      ``afe_tx_en`` and ``afe_rx_en`` are never high together
a_quiet_in_reset       ``pready``, ``irq``, both enables and the pulse port are low in reset
=====================  =============================================================================

7.5 Limits
----------

The wrap test deposits into the time counter ``u_seq.cyc_q`` that the NVU-1 Frame Sequencer
Specification names, given to the bench as the define ``NVU_TB_TIME_PATH`` in its file list. The top-level checker takes the applied offset in its
``time_shift`` variable. The drift terms of
``nvu_cfo`` are not readable from the host, so RX_TS is checked against the formula only up to the
drift term, which section 7.7 checks against CFO_PPM, or against the traced residuals in a frame
without a fit slope, and against the truth in the target run.

7.6 Target run
--------------

The list ``dv/tests/target.list`` runs 400 line-of-sight frames in sixteen shards of 25 frames
(e2e_target_0 to e2e_target_15), in the mode of 62.4 MHz PRF, Lc = 127, SFD 8, 64 preamble symbols
and one STS segment without payload. Each frame draws a new fractional delay, a new offset within
+/-40 ppm, a new angle of arrival and new antenna phases, and NCO_INIT is zero. SFD_CFG holds the
soft setting that the NVU-1 SFD Unit Specification recommends at this PNR (0x6000_0040).

The accumulated-CIR PNR of a frame is the despread peak of a path on a sample instant over the RMS
noise of one tap. For a path amplitude A (16 LSB), code weight W (126), n coherently accumulated
symbols (ACC_COUNT) and a noise deviation sigma per component, ADC rounding included, it is::

   PNR = A W n / (sigma sqrt(2 W n)) = A sqrt(W n / 2) / sigma

n is known only once the frame has been received, so every frame sets the channel noise for
PNR = 30 dB at the mean ACC_COUNT of the frames that the shard received before it (48 for the first
one), less the rounding noise of 1/12 LSB^2 per component. The summary forms the PNR of every
received frame from its own noise and ACC_COUNT and fails when their mean is more than 0.1 dB from
30 dB. At this level a symbol's correlation peak is only about five times the mean noise
magnitude, so the acquisition CFAR factor is 1.625.

The tag is programmed as firmware would program it. PTO covers the lead and the SHR, and SFDTO is
one SHR length, so a frame whose SFD is missed fails with SFDTO. SFD_CFG comes from the list entry,
and without one the bench uses the mismatch rule with ERRS = 2. Every shard checks each received
frame as e2e_frame does, and checks STS_VALID without ATTACK. A lost frame fails its shard.

The bench classes every frame and prints the count of each class at the end of ``sim.log``. A frame
that ends without RX_DONE is lost, and it must have been ended by one failure rule in the cycle of
that rule: SFDTO exactly SFDTO + 1 cycles after the detection, SFD_FAIL one cycle after the cancel
that the sequencer takes, or PHR_ERR or PTO within the frame. It must also leave a failed result
set of its own, numbered after the previous set, with STATUS.BUSY clear. A receiver that is still
busy fails these checks as a hang, and it is aborted with CTRL.ABORT so that the run can go on. A
received frame is marked when RX_TS lies more than the tolerance from the truth and, with STS, when
STS_VALID is clear or ATTACK is set. With a payload (``+len``) a frame reported good in RX_INFO
without PAY_ERR must carry the length and every octet that was sent. The entry
``e2e_target_summary`` sends no frame. It waits for the sixteen shard traces of the same build, for
at most 540 seconds because the test runner stops a post-check after 600, and prints the figures
below with ``python3 -m nvu_model.target``. A figure that misses its target, a shard that does not
close its trace and every lost frame fail that entry. The summary also gives how many frames were
detected and how many had their SFD confirmed.

Every lost frame is listed by the summary with its offset, fractional delay, events, ACC_COUNT,
skipped symbols, SLIPS, CFO_PPM and the last NCO word loaded before the SFD. Symbol decisions and
projections are not visible at the ports, so the list gives instead, for every SFD symbol, the
true drift since the accumulation start less the slips issued before it. The accumulation start
and the slips come from the trace monitors of the tag (``nvu_tb_cir_trace`` and
``nvu_tb_cfo_trace``), which the target run enables without the ADC samples. The bias per offset
bin takes each bin as closed below and open above, the +40 ppm bin closed at 40 ppm.

==========================================  ============================================
Figure                                      Target
==========================================  ============================================
Frames received                             400 of 400
First-path RMS error against the truth      at most 40 ps
First-path bias                             at most 20 ps in magnitude
Frames within 2 LSB of the float model      at least 99 %
PDoA RMS error (chain 1 less chain 0)       at most 3 degrees
Clock-offset RMS error (CFO_PPM)            at most 0.1 ppm
TS_READY after the last STS pulse           at most 2,496 cycles in the worst frame
Bias per ppm bin of +/-5 ppm at 0, 10, 20,  at most 20 ps in magnitude (DR-2)
30 and 40 ppm, both signs
==========================================  ============================================

The truth is the arrival of the RMARKER over the first path at the tag's antennas, in the tag's
time. The channel refers the drift of a frame to its RMARKER, so this is the path delay whatever the
offset. RX_TS is compared with it directly, because ANT_DLY.RX equals the physical delay. The
TS_READY latency runs from the cycle in which the last STS pulse of the first path reaches the
tag's ADC port to the rise of ``irq`` while only TS_READY is enabled, so it includes the interrupt
latency.

Each shard reads the noise taps and the first-path window of both chains after every frame. The
float model refines the first path on these taps in floating point, from the lobe tap that the
bit-exact search of the NVU-1 First-Path Unit Specification gives, with an exact division and an
exact inversion of the smeared-pulse ratio. The span is not readable, so it is taken from the true
offset as the NVU-1 Ranging Results Specification (section 2) bounds it: the drift over the
accumulated and skipped symbols (ACC_COUNT), or one sample plus the drift of one cycle once a slip
has been issued. The
accumulation and despreading before it are integer sums, so this figure measures the fixed-point
refinement. The same taps give the share of frames whose FP_INDEX and PDOA equal the bit-exact model
for one of the span bins that the true offset allows.

The target list takes over an hour of simulation, so it runs with ``make target`` and not in CI.
CI runs ``e2e_target_slice`` and ``e2e_target_slice_soft`` from ``dv/tests/slice.list`` instead,
the same 32 frames of one seed in the same mode and at the same noise setting, under the mismatch
rule with ERRS = 2 and under the soft setting. The bench checks every frame as a shard does, so a lost
frame fails it, and the post-check compares every received frame with the bit-exact model. The
figures of the slice are printed with ``python3 -m nvu_model.target --report`` and are not judged,
because 32 frames cannot measure the 400-frame targets. A genuine STS must never raise ATTACK, so the
bench fails a received frame with ATTACK or STS_VALID clear, and ``check_e2e --no-attack`` fails
any frame of the trace, lost ones included, whose events hold ATTACK.

The list also runs 20 frames in the same conditions at the other symbol lengths, without targets.
``e2e_figures_n62`` (124.8 MHz PRF, Lc = 31), ``e2e_figures_n124`` (62.4 MHz PRF, Lc = 31) and
``e2e_figures_n254`` (124.8 MHz PRF, Lc = 127) print the figures with ``python3 -m nvu_model.target
--report``, and ``e2e_payload_n62``, ``_n124`` and ``_n254`` send the same frames with a 20-octet
payload. The target test traces the projections of the tag (``nvu_tb_sfd_trace``), and in these
six runs the post-check ``check_e2e --coarse`` compares the coarse word loaded after every
detection in RX_HUNT with the rule of the NVU-1 Offset Tracker Specification, section 5.2, from the
traced DIFF projections and the word loaded before the detection.

On ``7825f27``, the design before the coarse sum of K DIFF projections and the fit load, with the
bench that classes every frame (``e286552``) and the test runner, the six runs gave the results
below. The coarse word equalled the rule in all 152 detections. In the 80 detections with 31-chip
codes the CORDIC magnitude of D was 52 to 119, so the word was never taken, and in the 72 with
127-chip codes it was 202 to 1,937. No frame was left busy, and no payload reported good differed
from the one sent. Every run failed there.

=================  ===========================================================================
Test               Frames
=================  ===========================================================================
e2e_figures_n62    10 lost, 6 by SFDTO 559 cycles after the detection and 4 by SFD_FAIL. The
                   10 received have RX_TS within a sample, one of them with ATTACK
e2e_figures_n124   4 lost by SFD_FAIL. target3, target10 and target18 received with RX_TS three
                   symbols (47,600 units) early, each with ATTACK and STS_VALID clear
e2e_figures_n254   target18 (-27.4 ppm) lost by SFDTO after repeated false preamble ends, with
                   the coarse word taken, so the figures are not printed
e2e_payload_n62    13 lost, 7 by PHR_ERR (3 of them locked three symbols early), 2 by SFDTO and
                   4 by SFD_FAIL. The 7 received carry the payload that was sent
e2e_payload_n124   13 lost, 7 by PHR_ERR (4 of them locked three or six symbols early), 1 by
                   SFDTO and 5 by SFD_FAIL. The 7 received carry the payload that was sent
e2e_payload_n254   every SFD at the right RMARKER. 7 lost by PHR_ERR without ATTACK, and 9 of the
                   13 received report a payload error in RX_INFO and PAY_ERR. The 4 reported
                   good carry the payload that was sent
=================  ===========================================================================

The cause of the short-code results is given in the NVU-1 Offset Tracker Specification, section
7.1, and the NVU-1 SFD Unit Specification, section 7.1. The payload errors at N = 254 have not
been compared with the data-path model at this noise level (about 27 LSB of noise per component
against a path amplitude of 16).

On ``fd416c5``, the RTL before the current receive-path changes, every run but ``e2e_payload_n254`` was repeated. The coarse word
equalled the rule after every detection, and no frame was received with RX_TS more than 128 units
from the truth. ``e2e_figures_n62`` and ``e2e_payload_n62`` receive all 20 frames and pass, the
payload run with the payload that was sent. ``e2e_figures_n124`` loses target17 by SFD_FAIL,
``e2e_payload_n124`` loses 3 frames by PHR_ERR and ``e2e_figures_n254`` loses target18 by SFDTO as
before, each with a failed result set and the receiver idle, so these three fail and are known
issues.

7.7 Accuracy tests
------------------

The tests of ``dv/tests/accuracy.list`` cover the cases of the accuracy review (NVU-1 Design
Review Table, AR-1 to AR-5). They run at 62.4 MHz PRF with Lc = 127, one line-of-sight path and
NCO_INIT = 0, at the default noise of 2 LSB (about 61 dB PNR) unless stated. Each also passes the
checks of e2e_frame on every received frame. The bounds are listed below with their source.

============================  ===================================================================
Test                          Frames and checks
============================  ===================================================================
e2e_sweep_n508_f1,            60 dB PNR. Offsets of -40, -20, 0, +20 and +40 ppm, fractional
e2e_sweep_n508_f4,            delays of 0.1, 0.4 and 0.7 sample (one run each), the example SFD
e2e_sweep_n508_f7             table (the preamble-end symbol is a -1 element) and 32'h0000F47C
                              (a 0 element), 40 frames per run. RX_TS holds whole units of
                              15.65 ps, so each point is the mean error of four frames whose
                              true arrival steps by a quarter unit. That mean must stay within
                              5 ps of its value at 0 ppm (AR-2)
e2e_sfd_slip_edge_pos40,      A calibration frame of 40 symbols gives the accumulation start
e2e_sfd_slip_edge_neg40       from ACC_COUNT. Two frames at +40 (or -40) ppm then take the
                              preamble length that puts the middle of the SFD at a drift of half
                              a sample and of a whole sample since that start, within 0.1 sample,
                              and must be received with RX_TS within one sample of the truth
e2e_slip_pairs_n508_*         4,096 symbols at 0, +0.3 and -0.3 ppm with the slips of
                              ``cfo_slip`` traced. Slips at least 256 cycles apart, no two
                              opposite slips closer than one sample of true drift (a slip pair,
                              so none at these offsets), at most the whole samples of drift plus
                              one, and SKIPs only for a fast sender (AR-4)
e2e_sts_phase_n508            One STS segment at 0 ppm with the phase of the path at antenna 0
                              set to 0.45, -0.45 and 0.5 turn, which the STS partial sums carry.
                              CFO_PPM within 0.1 ppm of the truth in each frame (AR-1)
e2e_sts_phase_n508_pos20      The same frames at +20 ppm, where the RX_TS drift term is about
                              -43 units and the post-check below compares it with CFO_PPM
e2e_sfd_clean_n508            256 + 8 preamble symbols at 30 dB PNR with no SFD (the anchor sends
                              every SFD element as +1) under the soft SFD rule, SFD_CFG =
                              0x6000_0040. The frame must end at the SFD timeout without SFD or
                              SFD_FAIL
e2e_sfd_burst_n508            Eight frames at 40 dB PNR whose SFD symbols lie in a noise burst
                              14 dB above the preamble's noise, about 9 dB per symbol, under the
                              soft rule. Every frame must be received. ``e2e_sfd_burst_hard_n508`` in ``make target`` sends the
                              same frames under the mismatch rule with ERRS = 2 for comparison
e2e_sfd_clean_trace_n508,     The runs of e2e_sfd_clean_n508 and e2e_sfd_burst_n508 on the same
e2e_sfd_burst_trace_n508      seeds with the SFD ports and the correlator stream traced, and
                              ``check_sfd`` (section 7.2) on every detection
e2e_sfd_last_pnr30_n508       The frames of e2e_sfd_last_n124 (section 7.3) at N = 508 and 30 dB
                              PNR, with ERRS = 2 for the mismatch rule as in the target runs, and
                              ``check_sfd`` on every frame
e2e_half_sample_n508          The path half a sample past a tap at antenna 0 and angles of +-20
                              and +-60 degrees, so antenna 1 sees it up to 0.033 sample either
                              side. RX_TS within 40 ps of the truth at antenna 0, and
                              floor(FP_INDEX / 128) not past the peak tap of m0 + m1, the summed
                              magnitudes of section 3.1 of the NVU-1 First-Path Unit
                              Specification over the read-back window. FP_INDEX and PDOA
                              bit-exact on both chains' noise taps and window (AR-3)
e2e_twr_angle_n508            Five two-way exchanges at 0 ppm with the angles at tag and anchor
                              of (0, 0), (60, 60), (-60, -60), (30, -45) and (-45, 30) degrees.
                              Each RX_TS within 20 ps, and the round trip within 40 ps, of its
                              value at broadside (AR-5)
e2e_twr_angle_c16_n508        The same on a carrier of 16 sample rates: CFO_CFG.SCALE = 15625,
                              and the channel rotates the offset and delays antenna 1 at that
                              carrier
cfo_sts_slot_edge             No frame. The post-check replays the NCO loads recorded for the
                              worst offset frame of the target run (``target8`` of
                              ``e2e_target_4`` on ``7065cfc``, path 3.96 samples into the coarse
                              slot, -15.42 ppm) through the bit-exact loop and fit, and runs 64
                              model frames with that offset and path position and control frames
                              with the path in the middle of the slot taps. CFO_PPM and F must lie
                              within 1 ppm of the truth in every frame (AR-1). Fails, known issue
cfo_pull_in_model             No frame. The post-check runs the float model of the NVU-1 Offset
                              Tracker Specification, section 7.1, over 400 frames in each of the
                              eight modes (N = 62 to 508, without and with one STS segment) at
                              12 dB per symbol and offsets uniform in +-40 ppm. F after the fit
                              load at the SFD must lie within 1 ppm of the truth in every frame
                              and CFO_PPM within 0.25 ppm RMS. Fails at N = 62, known issue
sfd_inverted_commit           No frame. The post-check runs the SFD tracker model on the
                              correlator windows of an N = 62 and an N = 124 frame at 30 dB with
                              the coarse word skipped, generated by the receive-chain model with
                              the loop closed (``gen_sfd_inverted.py``), and on a noise-free
                              inverted stream, under the soft setting and the mismatch rule. A
                              commit may fall only on the SFD's own window (NVU-1 SFD Unit
                              Specification, sections 7.1 to 7.3, DR-7). Fails, known issue
============================  ===================================================================

The results below come from two runs. The first ran every test on commit ``ee7b91f``, the bench
of section 11 with the design before the offset fit and the centred slips, with the runner's
``run_one`` and the post-checks. The second is ``make test`` in ``bash .ci/run`` on commit
``c1d7f76``, which holds both and ran every test here except the slip-pair frames, which moved to
``make target`` and have not run on that design. The sweeps stand in the known issues.

``make target`` ran on ``4a5bc8f`` (the offset fit and the centred slips, ERRS = 2), on
``7065cfc`` (the two-chain first path, the soft SFD setting and the drift terms) and on
``fd416c5`` (the coarse sum of K DIFF projections, the fit load and the STS trust rule, the
RTL of ``fd416c5``). On ``4a5bc8f`` the slip-pair frames pass and 384 of 400 target frames are received.
On ``7065cfc`` all 400 are received and the summary misses only the clock-offset RMS error
(0.121 ppm). The post-checks of the slip-pair frames on ``7065cfc`` failed on the drift-term check
for slips inside the window, and pass on the same outputs with the check of ``51999b4``. On
``fd416c5`` all 400 are received, the summary meets every target and 3 of the 16 shards fail on
the earlier one-sample RMARKER bound. The slip-pair frames did not run there. With the bound of
the ranging specification, the same RTL (commit ``00eb90f``) passes all sixteen shards and the
summary: 400 of 400 frames received, first-path RMS error 26.9 ps, bias +0.6 ps, PDoA 2.24
degrees RMS, clock offset 0.080 ppm RMS and TS_READY at most 313 cycles after the last STS pulse. The figures of these
runs are listed in NVU-1 ranging baseband, release candidate, section 4.

==========================  ==========  ==================================  ===========================
Test                        Seed name   ``ee7b91f``                         ``c1d7f76``
==========================  ==========  ==================================  ===========================
e2e_sweep_n508_f1           ptarmigan   fail, 7.8 to 27.4 ps from 0 ppm     fail, 0.0 to 23.5 ps
e2e_sweep_n508_f4           whinchat    fail, 19.6 to 43.0 ps from 0 ppm    fail, 3.9 to 11.7 ps
e2e_sweep_n508_f7           serin       fail, 7.8 to 35.2 ps from 0 ppm     fail, 0.0 to 15.7 ps
e2e_sfd_slip_edge_pos40     bustard     pass                                pass
e2e_sfd_slip_edge_neg40     crossbill   pass                                pass
e2e_slip_pairs_n508_zero    dunnock     pass                                not run
e2e_slip_pairs_n508_pos03   eagle       pass                                not run
e2e_slip_pairs_n508_neg03   flamingo    pass                                not run
e2e_sts_phase_n508          goldcrest   pass                                pass
e2e_half_sample_n508        jacksnipe   pass                                pass
e2e_twr_angle_n508          hawkowl     pass                                pass
==========================  ==========  ==================================  ===========================

On ``ee7b91f`` every sweep failed at all eight points away from 0 ppm, with both SFD tables, and
the sign of the difference alternated from one offset to the next, so it was not proportional to
the offset. On ``c1d7f76`` 4, 3 and 5 of the eight points fail in the three sweeps. Every other
check of the 40 frames passes in both runs.

The post-check of every end-to-end frame also compares the RX_TS drift term (RX_TS less the
sequencer formula without it) with the term that CFO_PPM gives by the rule of the NVU-1 Offset
Tracker Specification, section 8.3, over the accumulation window that ACC_COUNT, the SFD table
and PEAK_TAP place, within one unit. It applies to frames whose window has no gap, and to frames
with slips only below 35 ppm and with at most the template's 64 accumulated symbols, because slip
times are not in the frame record and a slip can fall inside a longer window. Slips inside the
window are held bit-exact by ``cfo_unit_drift``.

A frame whose fit cannot have a slope is checked against the residual fallback of the same section
instead. For every frame the bench traces, at the ports of ``nvu_cfo`` from the detection to
``cfo_drift_valid``, the template projections, the STS partial sums, ``cfo_res_mean``,
``cfo_drift_rx`` and ``cfo_res_live`` in the delayed cycle of the RMARKER, which is r_m. A received
frame without that line fails. A HOLD frame, or one with fewer than 2 B template projections (B of
the NVU-1 Offset Tracker Specification, section 5.2) and at most one partial sum, has at most one
point in each fit source, whatever the magnitude gate drops. In such a frame CFO_PPM must equal P
of CFO_NCO (section 7.1), ``cfo_drift_rx`` must equal sat(8 (r_m - ``cfo_res_mean``)), and the RX_TS
term must follow from it exactly when the frame's first path is traced, and within one unit
otherwise. Every other frame keeps the check above with its tolerance of one
unit, also when the gate has left it without a slope. The model self-test ``test_drift_check``
feeds the check wrong terms, RX_TS values and CFO_PPM figures and expects each one to fail.

The tests of this section, e2e_sfd_fail_n124, e2e_sfd_fail_n62_s16, e2e_sfdto_edge_n124,
e2e_range_n508_pos50 and _neg50, the slice and the soft slice were also run by hand
(``dv/run_tests.py`` without coverage) on commit ``8f269d6``, which takes the drift terms from the
fitted slope and adds the soft SFD rule, with the bench of ``428ca99``. The table gives the
results. The slip-pair frames and e2e_twr_angle_n508 were not run.

==========================  ================================================================
Test                        ``8f269d6``
==========================  ================================================================
e2e_sweep_n508_f1           fail, 0.0 to 15.7 ps from 0 ppm, 5 of 8 points
e2e_sweep_n508_f4           fail, 0.0 to 7.8 ps, 1 of 8 points
e2e_sweep_n508_f7           fail, 3.9 to 11.7 ps, 3 of 8 points
e2e_sts_phase_n508,         pass, drift term within one unit of CFO_PPM in all 6 frames
e2e_sts_phase_n508_pos20
e2e_sfd_clean_n508          pass, 264 symbols at 30 dB, SFD timeout without SFD or SFD_FAIL
e2e_sfd_burst_n508          pass, 8 of 8 frames (the mismatch rule received 6 of 8)
e2e_target_slice_soft       pass, 32 of 32 frames, first-path RMS 31.9 ps, bias +3.2 ps,
                            clock offset 0.085 ppm RMS
other tests listed above    pass
==========================  ================================================================

In the sweeps the drift term, rounded once to 1/128 sample, is the same in the four frames of a
point and adds up to 4.5 ps. The rest is the first-path fraction, which moves by up to 12 ps as
the mean residual shifts the lobe across the fraction table, whose span bins are 1/8 sample wide
and whose interpolation is floored.

The specifications give no per-frame bound for these cases, so the bounds are the requirements'
figures: 0.1 ppm for the clock offset, 40 ps for the first path and 20 ps for the bias. The
sweep's 5 ps and the slip spacing of 256 cycles (NVU-1 Interface Specification, section 5.1) are
the exceptions. The accuracy of the sweep's mean is a quarter unit (3.9 ps) in the worst case,
against about 1.2 ps of noise per frame at 60 dB.

The two-chain first path of the NVU-1 First-Path Unit Specification (sections 3.4 to 4.2) was run
on commit ``01832e6`` with the runner (``dv/run_tests.py --only``, coverage off). The results are
listed below. Every first-path check in these tests is bit-exact on the read-back of both chains.

=====================================  ===========================================================
Tests                                  Result
=====================================  ===========================================================
e2e_back2back_n124, e2e_half_sample    pass
_n508, e2e_twr_angle_n508,
e2e_weak_first_*, e2e_frame_*,
e2e_multipath_*
e2e_cir_exact_n124, _n508, _s16_n254,  pass
_loop_n508, e2e_mode_* (the five with
CIR read-back), e2e_offset_n124,
e2e_twr_n124, e2e_cir_hold_n124,
e2e_cir_live_n124, e2e_sts_phase_n508
e2e_target_slice                       32 of 32 frames received, FP_INDEX and PDOA bit-exact and
                                       within 2 LSB of the float model in all 32, first-path RMS
                                       31.1 ps, bias +6.8 ps, PDoA RMS 2.04 degrees. The bench
                                       fails on its listed loop-word and ATTACK checks, so the
                                       post-check and report were run by hand on its output
=====================================  ===========================================================

The target list, the sweeps, the slip-edge tests and the STS and data lists were not run on this
commit.

7.8 Results
-----------

On the RTL of ``fd416c5``, ``bash .ci/run`` on commit ``191e411`` ran 188 tests, of which 180 passed and
8 failed as listed known issues (``e2e_target_slice``, ``e2e_pullin_n62_neg40``,
``cfo_pull_in_model``, ``cfo_sts_slot_edge``, ``sfd_inverted_commit`` and the three sweeps).
``e2e_sfd_fail_n62_s16``, ``e2e_pullin_n62_pos40`` and ``e2e_mode_n62_s8_p32`` pass there. The
rest of this section records earlier runs.

The signature rule for known issues (section 3) was run on commit ``40f75d3``, whose RTL is that
of ``8f06782``, and on a copy of it outside the repository with one fault, the RX antenna delay
subtracted twice in ``nvu_seq_ts.v`` (``rx_fp_now = fp_ofs - peak_ofs - ant_dly - ant_dly``).
Both runs used ``python3 dv/run_tests.py --jobs 4 --no-coverage --only`` on the seven listed tests
of CI. The table below gives the outcome.

=============================  ==========================================  ====================
Test                           ``40f75d3``                                 With the fault
=============================  ==========================================  ====================
e2e_sweep_n508_f1              KNOWN, 2 of 8 points past the 5 ps bound    FAIL, ``a_ts_rx``
e2e_sweep_n508_f7              KNOWN, 3 of 8 points past the 5 ps bound    FAIL, ``a_ts_rx``
e2e_pullin_n62_neg40           KNOWN, CFO_PPM and CFO_NCO 1.49 ppm off     FAIL, ``a_ts_rx``
e2e_sfd_guard_pair_n62         KNOWN, late0 and late2 1.7 ppm off          FAIL, ``a_ts_rx``
e2e_target_slice               KNOWN, target23 lost by SFD_FAIL            FAIL, ``a_ts_agree``
cfo_sts_slot_edge              KNOWN, model figures of the entry           KNOWN
cfo_pull_in_model              KNOWN, model figures of the entry           KNOWN
=============================  ==========================================  ====================

With the fault the runner counted the five end-to-end tests as failed and exited with 1. The two
model tests run no frame (``+frames=0``), so the fault cannot reach them. The runner of
``8f06782`` reported all seven tests of the faulted copy as KNOWN, with 0 failed and exit 0. The
eight listed tests of ``target.list`` failed on the same two assertions in the faulted copy. On
``40f75d3`` itself, ``e2e_payload_n254`` and ``e2e_sfd_burst_hard_n508`` failed as listed, and
``e2e_figures_n124``, ``e2e_figures_n254``, ``e2e_lost_n124_target17``,
``e2e_lost_n254_target18`` and ``e2e_lost_payload_n124`` passed. ``e2e_payload_n124`` received
all 20 frames with their payloads but failed its post-check on the CIR shape of target17
(correlation 0.891 against 0.9), which is not its listed failure, so it failed.

The tests of the detection check, the SFD confirm guard and the STS timestamps were run on commit
``00eb90f``, whose RTL is that of ``fd416c5``, by ``python3 dv/run_tests.py --jobs 2 --no-coverage``
on the lists that hold them. The detection check and the confirm guard are not in that RTL. The
table below gives the outcome.

=============================  ===========================================================
Tests                          Result on ``00eb90f``
=============================  ===========================================================
e2e_decoy_n508                 pass, k = 1 received with the true RX_TS, the other five fail
                               by SFDTO
e2e_decoy_n62                  fail, known issue: k = 4 to 7 received up to 4,144 units early
                               and k = 8 to 16 up to 5,584 units late
e2e_decoy_pto_n124             fail, known issue: the receiver tracks the false detection
                               without end once PTO expires after it
e2e_pto_next_n124              pass
e2e_abort_sweep_n62            pass, 480 aborts, 120 CPU-seconds
e2e_sfd_guard_*                pass at N = 124 and for 0xF473 at N = 62. For 0x3473 at
                               N = 62 one late-pushed frame is received about 209 symbols
                               off (known issue)
e2e_sfd_halfturn_n124          pass, three frames fail and two are received within 8 units
e2e_sfd_halfturn_n62           fail, known issue: frames received three and six symbols early
sts_truth_*, sts_angle_*       pass, RX_TS and STS_TS within 9 units of the truth
e2e_twr_angle_c16_n508         pass, every RX_TS within 15.7 ps and the round trip within
                               31.3 ps of broadside
e2e_target_7, _12, _14         pass with the derived RMARKER bound. The RMARKER of the frames
                               that failed the earlier bound lies 135 to 158 units after the
                               strongest path at 24 to 29 ppm, against bounds of 257 to 282
=============================  ===========================================================

Every list was run by ``bash .ci/run`` on a clean clone of commit ``9b079ed``, which holds every
unit. Of the 174 tests, 150 passed and 23 failed as listed in ``dv/tests/known_issues.list``. The
one other failure, the first-path check of ``e2e_mode_n508_s16_p32``, came from the span bins of
the check, which left out the case of symbols frozen after the last accumulated one. The check
was corrected and passes on the outputs of that run. The table below gives the outcome of the end-to-end and target
lists. Section 8.6 gives the STS and data lists.

=============================  ===========================================================
Tests                          Result
=============================  ===========================================================
e2e_slip_*, e2e_long_*         pass, every symbol length at +40 and -40 ppm with NCO_INIT = 0,
                               4,096 symbols without loss of lock
e2e_frame_n124, e2e_multipath  pass, FP_INDEX, FP_AMP and PDOA equal to the bit-exact model
_*, e2e_mode_* (7 of 8)
e2e_weak_first_*               pass, RX_TS within 32 units with the first path 20 dB down
e2e_twr_*, e2e_wrap_n124       pass
e2e_rearm, e2e_back2back,      pass
e2e_cir_hold, e2e_cir_live,
e2e_reset_mid, e2e_sfd_fail
_n124
e2e_frame_n508                 pass, RMARKER on the coarse-peak model once the slip before
                               it is counted
e2e_mode_n62_s8_p32            pass, CFO_PPM within the 3 ppm bound for N = 62 and 32 symbols
e2e_sfd_fail_n62_s16           fail, CFO_NCO 1.03 ppm off against the 1 ppm bound for N = 62
                               and 64 symbols
e2e_sfdto_edge_n124            pass, since detection needs two passing rounds
e2e_cir_exact_*                pass, both CIRs bit-exact in every symbol length, at 40 ppm
                               held in NCO_INIT, and with two REPEAT (N = 124) and three SKIP
                               (N = 508) slips inside the accumulation at the cycles of the
                               held-loop rule. The window holds the preamble-end symbol, and
                               ACC_COUNT reads the coherent count, two below the window length.
                               With the loop closed, loop_n508 and loop_n62 (two slips each)
                               pass
e2e_target_*, e2e_figures_*    fail, frames lost after detection and CFO_PPM errors of
                               about 1 ppm, figures in the table below
=============================  ===========================================================

The full target run of 400 frames ran in ``bash .ci/run`` on commit ``9b079ed`` and again on
``f78e28d``, after the STS partial sums were widened to the coarse-peak slot, with
SFD_CFG.ERRS = 2 and the noise set for 48 accumulated symbols (PNR 29.7 dB; the mean accumulation
was 44.6 symbols). ``e2e_target_summary`` printed the figures below. Two earlier partial runs
(250 frames before the two-round detection, 52 frames after it) gave 40.2 and 48.2 ps RMS and
0.81 and 0.60 ppm.

==========================================  ====================  ===========================
Figure                                      Target                400 frames
==========================================  ====================  ===========================
Frames received                             400 of 400            367, every frame detected
First-path RMS error                        at most 40 ps         45.3 ps
First-path bias                             at most 20 ps         +1.4 ps
Frames within 2 LSB of the float model      at least 99 %         100 %
FP_INDEX and PDOA bit-exact with the model                        100 %
PDoA RMS error                              at most 3 degrees     2.16 degrees
Clock-offset RMS error                      at most 0.1 ppm       0.803 ppm, 0.336 ppm on f78e28d
TS_READY after the last STS pulse           at most 2,496 cycles  312 cycles
==========================================  ====================  ===========================

The 33 lost frames ended with SFD_FAIL or SFDTO after detection. The bias follows the offset, from
-36.7 ps in the -40 ppm bin to +28.7 ps in the +40 ppm bin, and misses its bound in five of the
nine 10-ppm bins. Because FP_INDEX is bit-exact with the model in every frame, the timestamp error
beyond the first path comes from the RMARKER and residual terms of RX_TS or from the CIR itself.
The clock-offset error was traced to the STS phase detector. It takes its partial sums on the
coarse-peak tap, while the first path lies up to four samples later, and a loop model driven at the
resulting signal level gives the same 0.6 to 0.8 ppm. At N = 62 and 124 (``e2e_figures_*``) some
frames with large negative offsets ended with CFO_PPM near NCO_INIT, so the coarse step did not take
effect there. That case was later traced to the magnitude floor of the coarse estimate (section
7.6).

The sixteen shards of 25 frames took 3,900 seconds of simulation in that run, about 240 seconds
each on eight cores.

The pull-in tests, ``e2e_sfd_fail_n62_s16``, both slices and the STS attack tests were run by hand
with ``dv/run_tests.py`` and its coverage build on commit ``43e1eb4``, whose RTL is that of
``5adab49``. F at the SFD was taken from each trace with ``check_e2e --sfd-word`` of commit
``2c9b6bb``, and in every frame the loop model's words equalled the traced NCO loads. The table
gives the results.

==================================  ===========================================================
Test                                Result
==================================  ===========================================================
e2e_pullin_n62_pos40                fail (known issue), received, coarse word not taken (CORDIC
                                    magnitude 67), F at the SFD 36.6 ppm short of +40 ppm
e2e_pullin_n62_neg40                fail (known issue), received, magnitude 106, F 38.2 ppm short
                                    of -40 ppm
e2e_pullin_n124_pos40               fail (known issue), lost by SFD_FAIL, magnitude 52, F after
                                    the last block 33.6 ppm short of +40 ppm
e2e_pullin_n124_neg40               fail (known issue), received 6 symbols early, magnitude 82, F
                                    32.7 ppm short of -40 ppm
e2e_sfd_fail_n62_s16                pass, CFO_NCO 0.12 ppm and CFO_PPM 0.03 ppm from the true
                                    -32.038 ppm after the re-arm
e2e_target_slice                    fail (known issue), F at the SFD within 0.45 ppm in all 32
                                    frames, CFO_NCO of target25 1.09 ppm off at the frame end,
                                    target26 ATTACK with STS_VALID clear
e2e_target_slice_soft               pass, F at the SFD within 0.42 ppm in all 32 frames, no
                                    ATTACK
sts_forged, sts_forged_p124,        pass, ATTACK with STS_VALID clear in all ten forged frames and
sts_early_preamble                  in both frames shifted by 6 samples, the aligned frame trusted
==================================  ===========================================================

The target test was also run by hand in the conditions of the pull-in tests with 16 frames at
offsets uniform within +-40 ppm (seed ``dipper``). The coarse word was skipped after every
detection (CORDIC magnitudes 51 to 113). At N = 62, F at the SFD came within 1 ppm of the true word
in 1 of 16 frames (-3.6 ppm), and at N = 124 in 7 of 16, none beyond 11.6 ppm. The same frame at
N = 62 and +40 ppm with the noise of 30 dB per symbol still gave a magnitude of 88, so the floor is
missed at the signal level of the target runs whatever the noise.

The offset tests were run again by hand on the offset tracker with the coarse sum of K DIFF
projections, the wide first loop updates and the fit load (NVU-1 Offset Tracker Specification,
sections 5.2, 6.3 and 6.5), with ``dv/run_tests.py`` and its coverage build on commit ``da08250``,
whose RTL is that of ``e33869b``, and ``check_e2e --coarse --sfd-word`` of commit ``32148c1``. In
every frame of the pull-in tests and of both slices the coarse word, the loop's NCO loads and the
fit load of the preamble finish equalled the model on the traced projections. The table gives the
results.

==================================  ===========================================================
Test                                Result
==================================  ===========================================================
e2e_pullin_n124_pos40               pass, coarse word 9525 (true 8724), F after the fit load
                                    0.11 ppm from the true word, loop F before it 2.52 ppm
e2e_pullin_n124_neg40               pass, coarse word -7511 (true -8724), F after the fit load
                                    0.34 ppm from the true word
e2e_pullin_n62_pos40                fail (known issue), coarse word 1308 against 8724, 34 ppm
                                    short, lost by SFD_FAIL with F 21.1 ppm short
e2e_pullin_n62_neg40                fail (known issue), received, coarse word 21.9 ppm short, F
                                    after the fit load 1.37 ppm from the true word
e2e_sfd_fail_n62_s16                pass, CFO_NCO and CFO_PPM 0.15 ppm from the true -32.038 ppm
                                    after the re-arm
e2e_target_slice                    fail (known issue), target26 ATTACK with STS_VALID clear. F
                                    after the fit load within 0.22 ppm and CFO_NCO within 0.46
                                    ppm in all 32 frames
e2e_target_slice_soft               pass, F after the fit load within 0.19 ppm and CFO_NCO within
                                    0.51 ppm in all 32 frames
cfo_pull_in_model                   fail (known issue), N = 62 only, figures of section 7.1
e2e_mode_n62_s8_p32                 fail, not received (events 0x4, no SFD). With K = 12 the
                                    template starts 28 symbols after the detection, at about the
                                    last symbol of the 32-symbol preamble
==================================  ===========================================================

On the same build every other test of the end-to-end, STS, data and cfo_unit lists passed (45,
18, 23 and 7 tests). Of the accuracy list only ``cfo_pull_in_model`` was run, and the other unit
lists and the host, rx, top_tx and target lists were not run.

8 STS and Data Path
===================

8.1 Benches
-----------

The STS and data tests run in two benches. The unit bench ``nvu_sts_tb`` drives ``nvu_sts``
through the ports of the NVU-1 STS Unit Specification. It first takes every keystream bit of a
frame through ``tx_sts_take`` at a random rate, then drives the delayed sample stream of both chains
with a synthetic STS response built from those bits, random noise and slips, and records the 64
streamed taps. The top-level tests run in ``nvu_tb_e2e`` (section 7) through the tasks of
``dv/tb/nvu_tb_e2e_data.sv``, which set MODE.STS, RATE and PAYLOAD, the key, IV, STS_FRAME and
TX_LEN on top of the end-to-end configuration. The anchor's pulses are written to the trace as
``P`` records while a test asks for them, and the tag's ADC samples while a noise burst is placed.

8.2 Reference models
--------------------

The models below are written from the NVU-1 Air Format Specification (sections 5 and 6) and the
NVU-1 STS Unit Specification, and checked by their own self-tests in ``dv/model/tests``.

==================  ==========================================================================
Model               Contents and its independent check
==================  ==========================================================================
``sts.py``          Keystream, pulse placement and float STS CIR. The keystream is compared
                    with AES-CTR of the ``cryptography`` package for nine keys, IVs and frame
                    counters, including carries out of the low 32 bits and the 2^128 wrap
``check_sts.py``    Bit-exact STS CIR from the delayed stream: positions with the slips taken
                    only after the RMARKER, windows of 64 taps per pulse, per-cycle saturating
                    addition at 24 bits. Checked against the float STS CIR without slips
``coding.py``       CRC-16, convolutional encoder, soft Viterbi decoder (64 states), RS(63,55)
                    encoder and decoder. The decoder is compared with ``galois`` and
                    ``reedsolo`` for 0 to 8 symbol errors in full and shortened blocks, and the
                    Viterbi decoder with an exhaustive search up to ten bits and with a plain
                    second decoder on long noisy blocks
``data.py``         Float BPM-BPSK receiver with a known channel (rake over the pulse taps,
                    soft position and polarity, Viterbi, RS, CRC) and the reference link used
                    for the SNR statements. The self-test decodes 1,023 octets without error
                    at 9.0 dB (6.8 Mb/s) and 17.0 dB (27.2 Mb/s)
``check_data.py``   Post-check of the end-to-end STS and data tests
``fp.py``           Bit-exact STS first path, trust and agreement. The model test
                    ``test_sts_trust`` checks the trust rule on hand-built CIRs and measures
                    the genuine, forged and shifted rates of the NVU-1 First-Path Unit
                    Specification (section 5.2) on STS CIRs formed from the keystream
                    correlation at every lag
==================  ==========================================================================

``check_data`` rebuilds every dumped frame with ``air.py`` and requires the nonzero pulses of
the port to equal the frame's, sample by sample, with no pulse outside a frame. For a frame hit by a
noise burst it decodes the dumped ADC samples of the selected chain with ``data.py``, using the
true path gain, phase and arrival, and requires PHR_ERR and PAY_ERR to match the model's PHR CRC
and its RS or payload CRC outcome, and the RX buffer to equal the payload when the model
corrects the frame. For a test run at an SNR below the default it requires that the float
reference decodes the same payload without error at that SNR.

SNR is given per sample as A^2 / (2 sigma^2), where A is the path amplitude at the ADC port and
sigma the noise deviation of I and of Q. The default of A = 40 and sigma = 2 is 23 dB.

8.3 Checks in the bench
-----------------------

The rules that the bench applies to every received frame are listed below.

========================  ========================================================================
Quantity                  Expected value
========================  ========================================================================
TX of a frame             TX_DONE, TX_TS = DX_TIME + ANT_DLY.TX, ``afe_tx_en`` from the first
                          preamble cycle to the cycle of the last STS, PHR or payload sample
Good reception            RX_DONE, no PHR_ERR or PAY_ERR, TS_VALID, not FAILED
PHR fields                RX_INFO length, rate and PHR valid equal to the sent frame, PHR valid
                          clear without payload
Payload                   Every octet of the RX buffer equal to the sent payload
Honest STS                STS_VALID set, ATTACK clear, STS_FP_INDEX within 256 units (the default
                          margin of two samples) of FP_INDEX
TS_READY latency          From the cycle of the last STS pulse's first-path arrival at the ADC
                          port to the ``irq`` rise of TS_READY, at most 2,496 cycles. The
                          interrupt latency is included, so the figure is an upper bound
Forged or shifted STS     ATTACK event and RES_FRAME.ATTACK, STS_VALID clear, TS_VALID still set
========================  ========================================================================

In every frame with STS the bound checker ``nvu_fp_chk`` also requires ``sts_done`` to come after
the later ``cir_dsp_done`` of its frame (``a_fp_sts_after_pair``), because ``nvu_fp`` compares the
STS first path with the preamble first path that it holds when the STS refinement ends (NVU-1
First-Path Unit Specification, section 6).

8.4 Tests
---------

The unit tests are listed in ``dv/tests/sts_unit.list`` and the top-level tests in
``dv/tests/sts.list``, ``dv/tests/data.list`` and ``dv/tests/paths.list``.

=============================  ===================================================================
Test                           Checks
=============================  ===================================================================
sts_unit_ks_*                  Every keystream bit of a four-segment frame at both PRFs against
                               AES-CTR, one with an IV that carries out of its low word
sts_unit_cir_*                 STS CIR of both chains bit-exact against the model at both PRFs
                               and 1, 2 and 4 segments, offsets from -63 to 31, up to eight slips
                               of both kinds after the RMARKER and one before it, partial-sum count
sts_unit_sat_p4_g4             Full-scale aligned pulses over four segments: the saturated taps
                               and ``sts_sat`` equal the model's
sts_unit_abort_p4_g2           Abort in the first segment: idle in the next cycle, no stream, then
                               a complete frame
sts_s{0,1,2,4}_p{62,124}       One frame per STS mode: TX pulses against the air model, honest
                               STS, TS_READY latency (worst case printed)
sts_slip_40ppm                 One frame at +40 and one at -40 ppm with NCO_INIT = 0, a slip inside
                               the segment: honest STS, SLIPS not zero
sts_drift_40ppm                Two frames at +40 and two at -40 ppm with N = 62 and two
                               segments: never flagged at the default margin (SR-3)
sts_forged                     Six frames whose anchor key differs from the tag's (SR-2)
sts_forged_p124                The same with four frames at 124.8 MHz (P = 4), N = 254 and two
                               segments
sts_truth_*                    Frames at +40, -40 and 0 ppm with NCO_INIT = 0 and 1, 2 and 4
                               segments: STS_VALID without ATTACK, RX_TS and STS_TS within one
                               sample of the true first path at antenna 0 (RR-5)
sts_angle_c13, sts_angle_c16   Frames at +-40 ppm and +-60 degrees on carriers of 13 and 16 sample
                               rates with STS_CFG.MARGIN = 8: STS_VALID without ATTACK, both
                               timestamps within one sample of the truth (RR-5)
sts_early_preamble             An attacker's preamble and SFD in the tag's code, sent by the channel
                               model, with the anchor's valid STS and no anchor preamble: aligned
                               (trusted), six samples early (late STS) and six samples late
                               (advanced STS), both flagged
sts_frame_counter              Frames F, F+2 and F+4 received after F+1 is lost in the channel and
                               F+3 fails its SFD, with the tag firmware setting STS_FRAME before
                               each re-arm (SR-1)
sts_abort_mid                  ABORT inside the first segment: idle within the abort bound,
                               ABORTED, ``afe_rx_en`` low, then a frame with its STS
sts_fto_mid                    FTO expiring a third into the first segment: FTO, failed set,
                               re-arm, then a frame with its STS
sts_fto_edge_n62               One segment and a payload, FTO expiring from four cycles before
                               ``sts_done`` to two after it: FTO with the failure outputs in the
                               next cycle, no ``sts_done`` after the failure, then a frame with its
                               payload and STS
sts_reset_mid                  Tag reset inside the first segment, reset values, then a frame
sts_busy_key                   Key and IV writes after DETECT: ERR.BUSY_KEY, BUSY_WR, the frame
                               and the next one keep an honest STS
data_none_r68, data_len*       No payload, 0, 1, 127 and 1,023 octets at both rates
data_mode_*                    Both PRFs, both code lengths, SFD 8 and 16, STS 0, 1, 2 and 4 and
                               both rates in four frames
data_rs_fix, data_rs_fail      A noise burst over 16 or 90 payload symbols, outcome against the
                               float receiver on the same samples, which must find corrected RS
                               symbols within the limit, or an uncorrectable block (PAY_ERR)
data_phr_err                   A burst over 24 PHR symbols: PHR_ERR, failed set, RX buffer
                               unchanged, auto re-arm, then the next frame received
data_back2back                 Three frames of 37, 127 and 5 octets, re-armed at once
data_twr                       Two-way ranging with 90 octets in the poll and 48 in the reply,
                               round trip within 256 units
data_rx_buffer                 RX buffer sweeps with one wait state while 300 octets arrive over
                               those of an earlier frame: every read is the old or the new word
data_irq_all                   Every event of the interrupt table seen in IRQ_PEND, each from the
                               step meant to raise it, ``irq`` low when masked
data_dr4_p40, data_dr4_m40     1,023 octets at 6.8 Mb/s at +40 and -40 ppm with NCO_INIT = 0 at
                               9.0 dB SNR (sigma 10), where the float reference decodes without
                               error (DR-4)
data_dr4_r272_p40              The same at 27.2 Mb/s and 17.0 dB SNR (sigma 4)
data_dr7_no_sts                A frame without STS with payload in each of the eight preamble modes,
                               and a frame with a wrong last SFD symbol that is cancelled with no
                               PHR decoded and the RX buffer unchanged (DR-7)
range_slip_confirm_*           Payload frames at offsets that slip between commit and confirm
range_short_n62_*              PSR 32 to 48 at N = 62, preamble 0 to 20 symbols into the hunt,
                               PSR 64 at noise 12 and 16, where the PHR and payload data
                               updates start in the early gears of the blocks, PSR 32 at noise 8
                               and 12 and with ACQ_CFG M = 8
range_short_n*_p*_{neg,pos}*   PSR 32, 40 and 48 at N = 62 and 124, -40 to +40 ppm, four frames
                               each (``short.list``)
range_hunt_*                   Preamble 0 to 2 symbols into the hunt, so that the first
                               acquisition round holds it, N = 62 to 508, M = 4, 8 and 16
data_loop_*                    Short preambles at N = 62 (PSR 40), 124 and 254 (PSR 32), whose
                               data updates start at k < 16, and slips between commit and
                               confirm at N = 508, with ``+looptrace``, which traces every
                               projection, verdict and NCO load and the ``dem_phase_err`` of
                               every ``dem_phase_valid``. ``check_e2e --data-loop`` runs the loop
                               and fit of e2e_pullin_* up to the fit load, whose cycle it takes
                               from the trace, and then every data update with the data shifts
                               of the NVU-1 Offset Tracker Specification, section 6.3. Every NCO
                               load from the last block to the frame end must equal the model's
                               word in the model's cycle, 4 cycles after ``dem_phase_valid``, and
                               CFO_NCO must equal the model's F at the frame end. The STS
                               partial sums are not traced, so the check holds for frames
                               without STS
data_acc_phr_fail_n508         ACC_COUNT of a set lost by PHR_ERR after a longer frame is its own
data_level_n62_p69             N = 62 payloads with the preamble at 92 to 96 ADC steps, AGC off
payload_mix_n*                 Receptions with and without payload in a random mix without a reset,
                               a payload frame right after one without at least twice, at N = 62,
                               124 and 508
marker_slip_n508_*             Offsets aimed so that a slip falls on the RMARKER sample or in its
                               cycle, the RMARKER lane steered by the path delay. The bench names
                               each frame's geometry from the slips and ``sfd_rmarker`` at
                               ``nvu_top`` and fails when a requested geometry is missing. Every
                               frame is received with RX_TS (and STS_TS) within 32 units
gains_n*_r*                    Payload frames with CFO_CFG KP and KI of 2 and 4, 2 and 5, 2 and 6,
                               3 and 5, 6 and 12, and 15 and 15 at every N and both rates, -27 to
                               +37 ppm. Every frame is received with its payload
data_loop_gains_n*             As gains_*, with ``+looptrace``: every data-phase NCO load against
                               the loop model of ``check_e2e --data-loop`` at the frame's KP and KI
gears_*                        Payload frames of 68 to 100 octets, the soft SFD rule, no
                               SFDTO and a frame timeout: KI 4 with KP 2, 8, 11 and 15 at fixed
                               offsets at N = 254 and 508, ten pairs from the corners of the
                               CFO_CFG field at every N and both rates within 40 ppm (PSR 64),
                               eight pairs, large KP and KI among them, after 4,096 to 512
                               preamble symbols at N = 62 to 508, about 500 blocks that climb the
                               gear ladder to gear 6, and field values of KP 1 and KI 1 to 3 at
                               N = 508. Every frame is received with its payload and RX_TS, and
                               every NCO load after the coarse word equals the loop model at the
                               frame's KP and KI
paths_held_n*, paths_loop_n*   Three paths of 0.6, 1.0 and 0.5 at 0, 8.599 and 15.241 samples, the
                               strongest half a sample between two taps, PSR 128, every N, the
                               offset held at 0 ppm or the loop closed. Every frame is received
                               without an abandon, with the RMARKER on the strongest path
paths_random_n*                Random channels of 2 to 4 paths inside 16 samples with the
                               strongest path at a random fraction, every N, judged as
                               paths_held_*. Fails at N = 62, 124 and 508, known issue: in one
                               or two channels of each the RMARKER lies 5.7 to 11.4 samples
                               before the strongest path, on a comparable path (NVU-1 SFD Unit
                               Specification, section 5.4) or, at N = 124, on the coarse slot
                               of the first path with t_p at the last tap of the pass window.
                               RX_TS is within one unit in every frame
paths_comparable_a_n124        Comparable paths whose other paths together hold more power than
                               the strongest, random phases, PSR 128, four frames. Every frame is
                               received without an abandon and judged as paths_held_*, and
                               ``check_sfd`` compares the traced SFD ports with the tracker
                               model. Three paths of 0.796, 1.0 and 0.846 at 0, 5.607 and 15.928
                               samples, the strongest half a sample between two taps at the
                               detection check, N = 124, the offset held at 0 ppm
paths_comparable_b_n124        As paths_comparable_a_n124 with four paths of 0.580, 0.852, 0.855
                               and 1.0 at 0, 3.884, 6.385 and 11.628 samples, the strongest at a
                               random fraction, N = 124, the loop closed at +13.69 ppm
paths_comparable_c_n508        As paths_comparable_a_n124 with four paths of 0.817, 0.720, 1.0
                               and 0.651 at 0, 4.400, 7.203 and 9.797 samples, the strongest at a
                               random fraction, N = 508, the offset held at 0 ppm
paths_comparable_six_n124      Six paths of 1.000, 0.865, 0.749, 0.954, 0.863 and 0.789 at 0,
                               2.413, 5.132, 7.291, 10.319 and 15.501 samples, the strongest half
                               a sample between two taps at the detection check, N = 124, the loop
                               closed at -5.44 ppm, four frames. Random phases, a noise-free
                               preamble peak of 70 LSB with noise of 1 LSB, ACQ_CFG at reset, PSR
                               128, the soft SFD rule, DET_CFG 0, the preamble one acquisition
                               round plus 60 to 100 cycles after the receive start and angles of
                               arrival within 10 degrees. Every frame is received with RX_TS on
                               the first path, and ``check_sfd`` compares the SFD ports with the
                               tracker model. The RMARKER may lie on any path of the channel and
                               an abandon only at the re-centre limit (DET_STAT abandons no more
                               than re-centres), the exceptions of comparable paths in the NVU-1
                               SFD Unit Specification, section 5.4
paths_comparable_seven_n508    As paths_comparable_six_n124 with seven paths of 0.693, 0.807,
                               0.689, 0.801, 1.000, 0.725 and 0.885 at 0, 2.142, 4.525, 7.300,
                               9.674, 11.725 and 14.769 samples, N = 508, the offset held at 0 ppm
paths_many_n*                  Random channels of 5 to 7 paths within 16 samples and at least 2
                               samples apart, every path at 0.6 to 1.0 of the strongest, judged
                               as paths_comparable_six_n124 without the port trace. Two channels
                               at every N, the first held at 0 ppm with the strongest path at
                               fraction 0.5, the second in the loop within 20 ppm at a random
                               fraction, starting at 7, 6, 5 and 7 paths at N = 62 to 508 and one
                               path fewer in the second channel
=============================  ===================================================================

8.5 Limits
----------

The STS CIR is not readable through the host, so its bit-exact comparison is made in the unit
bench. The accumulator saturation is likewise reached only there. At the top level a front-end
sample is at most 254 (twice the ADC code) before derotation, and 32,768 pulses of it stay below
2^23, so only a rotation that the bench does not control could saturate a tap. The burst tests place
their errors with noise, so the number of corrected RS symbols is whatever the float receiver
finds on the same samples, and the exact limit of four symbols per block is checked on the
decoder model against ``galois`` and ``reedsolo``.

The despread ends at most 1,100 cycles after the SFD confirmation, and the last STS window more
than 4,000 cycles after the RMARKER, so no top-level frame brings ``sts_done`` before the preamble
pair. No bench drives ``nvu_fp`` alone, so ``a_fp_sts_after_pair`` guards an order that no test
produces.

8.6 Results
-----------

The model self-tests pass (``python3 dv/model/tests/test_coding.py``, 538 checks, and
``test_sts.py``, 78 checks). ``test_sts_trust`` passes with no genuine failure at the target in
2,000 frames for each segment count, at most 2 of 150 forged frames valid in any case and no
shifted frame valid (``make ci``, commit ``e917e6a``, NVU-1 First-Path Unit Specification, section
5.2). On the integrated top level (section 7.8) the STS and data lists
give the outcome below.

==============================  =============================================================
Tests                           Result
==============================  =============================================================
sts_unit_*                      pass, keystream equal to AES-CTR and STS CIR equal to the model
sts_s*_p62, sts_s4_p124         pass
sts_slip_40ppm,                 pass, no honest frame flagged at +40 and -40 ppm
sts_drift_40ppm
sts_abort_mid, sts_fto_mid,     pass
sts_reset_mid, sts_busy_key
sts_s1_p124, sts_s2_p124        pass
sts_frame_counter               pass, frames F, F+2 and F+4 received with an honest STS
sts_forged, sts_forged_p124,    pass, ATTACK with STS_VALID clear for every forged or shifted
sts_early_preamble              STS, aligned STS trusted
data_len*, data_mode_*,         pass, PHR fields, statuses and every RX buffer octet equal to
data_rs_*, data_phr_err,        the model
data_back2back,
data_rx_buffer,
data_dr7_no_sts, data_irq_all
data_dr4_p40, data_dr4_m40      pass, 1,023 octets at 9.0 dB per-sample SNR
data_dr4_r272_p40               pass, with half-sample slips once the accumulations are over
data_twr                        pass, reply payload at the anchor, round trip within its bound
==============================  =============================================================

The worst TS_READY latency after the last STS pulse at the ADC port is 312 cycles in the STS
tests of every segment count at both PRFs and in the 400 frames of the target run, within the
2,496-cycle budget.

9 Offset Tracker Unit Bench
===========================

The unit bench ``nvu_cfo_tb`` drives ``nvu_cfo`` alone, with every bound checker compiled in. Its
frames run open loop (CFO_CFG.HOLD set, default SCALE) except in the hysteresis and fit tests, and
they accumulate symbols of 64 cycles from the reference capture on, with the symbol starts, the
confirm and the weight masks that ``nvu_sfd`` would give. A model of the slip rule of the NVU-1
Offset Tracker Specification, section 7.3, runs beside the unit on the drift rate that the unit
forms from its frequency word, and every slip must come in the cycle and direction that the model
gives. The bench keeps its own saturating count of the slips and its own sums of the accumulated
residuals. The tests are listed in ``dv/tests/cfo_unit.list`` and are described below.

=====================  ==========================================================================
Test                   Checks
=====================  ==========================================================================
cfo_unit_hold_ppm      Eight frames at NCO_INIT of +-480, +-40, 4 and 0 ppm and two random offsets
                       within +-480 ppm. Slips to the cycle, ``cfo_slip_cnt`` in every cycle and
                       after the frame, ``cfo_ppm`` and ``cfo_nco_end`` equal to P and NCO_INIT,
                       mean 35 cycles after the confirm, smear width 97 cycles after it, and
                       ``cfo_res_live`` in every cycle.
cfo_unit_slip_sat      One frame at +480 ppm that runs for 32,784 SKIP slips (about 8.5 million
                       cycles). The count must reach -32,768 and hold there for the last 16 slips.
                       A second frame must start again from zero.
cfo_unit_data_slips    Five frames that run 20,000 cycles past the confirm. Slips go on around the
                       same middle, to the cycle.
cfo_unit_weights       Frames whose last entered symbol, or two of the last, carry the marks of
                       element -1 and 0, and frames at +-480 ppm of which one slips inside the
                       marked symbol. ``cfo_res_mean`` equals the weighted mean of the bench.
cfo_unit_hysteresis    A closed-loop frame at +10 ppm whose loop word is walked by projections
                       to -0.3 ppm after the first slip and then dithers by +-1.15 ppm. The
                       residual turns back to the threshold it has just left, and the bench
                       counts the cycles in which only the margin holds a slip back, which must
                       be some. The slip pair comes only past the margin.
cfo_unit_fit           Six closed-loop frames at N = 124 from synthetic windows, two clean, two at
                       9 dB per symbol and two with one STS segment of partial sums 0.45 and 0.3
                       turn from the template's phase. The bench records every NCO load and every
                       update into the fit, and ``check_cfo`` requires the fit result and
                       ``cfo_ppm`` to equal the bit-exact model of section 6.4 of the NVU-1 Offset
                       Tracker Specification. A clean frame must be within 0.02 ppm of its offset.
                       With ``--loop`` every later NCO load must equal the loop model replayed
                       from the coarse word (sections 6.3 and 6.5), with one fit load per finish
                       that gives a slope.
cfo_unit_drift         Three open-loop frames at +-480 and +10 ppm with the RMARKER and one STS
                       segment, whose last symbol carries the mark of element -1 or 0, and three
                       closed-loop frames, two on offsets near +-300 ppm preloaded by NCO_INIT
                       with slips inside the CIR and the STS. The bench keeps its own sums of the
                       delayed-cycle time and slip count, and ``cfo_drift_rx`` and
                       ``cfo_drift_sts`` must equal section 8.3 of the NVU-1 Offset Tracker
                       Specification, from CFO_PPM in a fitted frame and from the residuals in an
                       open-loop frame, where the form with the word's rate must agree within 2.
                       The NCO loads of the closed-loop frames are checked with ``--loop`` as in
                       ``cfo_unit_fit``.
cfo_unit_marker        Three open-loop frames at +-480 ppm and three closed-loop frames near
                       +-300 ppm, each committed with the RMARKER on the first sample of a slip
                       (moved by it, a SKIP with ``sfd_rmarker_skip``) or on lane 7 before an
                       unmoved SKIP. r_m and K_m after every capture of every test, and both
                       drift terms, must count exactly the slips at or before the boundary of
                       section 8.2 of the NVU-1 Offset Tracker Specification.
cfo_unit_long_tpl      Accumulations of 64 to 90 symbols. ``cfo_res_tpl`` at every confirm equals
                       the bench's weighted mean over the symbols of the template.
cfo_unit_restart       Open-loop restarts at +-480 ppm, a double restart and closed-loop restarts.
                       No slip from the restart until two cycles after the next reference, the
                       slip count cleared, and every report of the new accumulation equal to the
                       bench's own sums. A clean frame must be within 0.005 ppm of its offset.
cfo_unit_widths        Frames with a zero variance, a zero and a negative weighted count and one
                       saturated width. ``cfo_res_span`` 97 cycles after the confirm and
                       ``cfo_span_sts`` 80 cycles after the last STS cycle equal the bench's
                       variance widths (NVU-1 Offset Tracker Specification, section 8.5).
=====================  ==========================================================================

The open-loop offsets stay within +-480 ppm, where slips come no closer than 260 cycles, so the
256-cycle slip spacing never defers one. The saturation test is the one that catches mutant M27.
With the thresholds never disarmed, ``cfo_unit_hysteresis`` fails on ``a_slip_pair``.

10 Coverage
===========

10.1 Collection
---------------

Every bench of ``make test`` is built with Verilator line coverage (``--coverage-line``), which
counts every statement block and both arms of every ``if``, ``case`` and conditional operator, and
with user coverage (``--coverage-user``), which counts every ``cover property``. The control file
``dv/coverage.vlt`` limits the instrumentation to ``rtl/`` and holds every exclusion with its
reason. Each test writes ``coverage.dat`` into its own folder, and the test runner deletes the
file of an earlier run before the test starts.

``make coverage`` reads the data of the last ``make test`` and fails when there is none. A test
that fails through ``$fatal`` or a time-out writes no data. The check names every test without
data and fails if one of them is not in ``dv/tests/known_issues.list``. Data older than the
binary of its bench counts as missing. The benches instantiate the
RTL under different paths (the unit benches, ``nvu_tb_top``, ``nvu_tb_rx``, ``nvu_tb_host`` and
the two devices of ``nvu_tb_e2e``), so the instance path of every point is replaced by its unit
(the folder under ``rtl/``), and the parameter suffix of its module is dropped, before
``verilator_coverage`` merges the files. A point therefore counts as hit when any test reaches it
in any instance and any parameter set.

The outputs are placed in ``build/coverage``. They are the report of ``verilator_coverage
--report summary,hier`` (``report.txt``), the merged data (``merged.dat``) and the sources
annotated with their counts (``annotated/``), where every point that was not hit is marked
``%000000``.

10.2 Targets
------------

The check requires the rules below. A figure below its target fails the check and is listed in
the known issues (NVU-1 ranging baseband, release candidate, section 6), and the target is not changed.

==============================  ============================================================
Figure                          Target
==============================  ============================================================
Line coverage of ``rtl/``       at least 90 %
Branch coverage of ``rtl/``     at least 90 %
Test plan cover points          every point of ``nvu_top_cov`` (section 4) hit at least once
==============================  ============================================================

The figures per unit and the cover points of the other checkers are reported but not required.

10.3 Exclusions
---------------

The exclusions of ``dv/coverage.vlt`` are listed below.

==============================  ============================================================
Excluded                        Reason
==============================  ============================================================
``dv/``                         Testbench, models and checkers, not part of the design
Verilator's ``verilated_std``   The simulator's own ``std`` package (process, semaphore)
``rtl/fp/nvu_fp_tpl_rom.v``     Generated constant table of 508 entries. Each case item is
                                a table entry, and which entries a frame reads depends on
                                its fractional delay and offset. The first-path results
                                that read the table are compared with the bit-exact model
==============================  ============================================================

10.4 Results
------------

On the RTL of ``fd416c5``, ``make coverage`` in ``bash .ci/run`` on commits ``b871f9d`` and ``191e411``
gives 99.3 % of the line points of ``rtl`` (1,865 of 1,879) and 98.6 % of the branch points (1,944
of 1,972), with every test-plan cover point hit. The per-unit figures below are of an earlier run.

The figures below come from ``dv/coverage.py`` on the design of commit ``f1a1503`` (the RTL
before the last merge of the offset-tracker and SFD changes), with every list run except
``target.list``, whose shards are known issues. Of the 144 tests, 133 wrote data, and the 11
without data are known issues that end in ``$fatal``. ``cfo_unit.list`` did not exist yet. The
points are Verilator's, one line point per statement block, so the totals are far below the
number of source lines.

=========  ======================  ======================
Scope      Line                    Branch
=========  ======================  ======================
rtl        99.3 % (1,570/1,581)    98.7 % (1,644/1,666)
acq        97.4 % (75/77)          100.0 % (104/104)
cfo        100.0 % (120/120)       97.1 % (167/172)
cir        99.0 % (101/102)        98.7 % (223/226)
dem        99.2 % (238/240)        98.7 % (302/306)
fp         97.8 % (91/93)          100.0 % (186/186)
host       100.0 % (146/146)       100.0 % (98/98)
include    100.0 % (74/74)         100.0 % (12/12)
lib        100.0 % (4/4)           100.0 % (14/14)
rfe        99.1 % (115/116)        98.6 % (71/72)
seq        96.2 % (51/53)          98.7 % (75/76)
sfd        100.0 % (129/129)       97.1 % (165/170)
sts        99.7 % (327/328)        97.7 % (125/128)
tx         100.0 % (99/99)         100.0 % (102/102)
=========  ======================  ======================

All 54 test plan cover points are hit. Of the cover points of the other checkers, only
``nvu_cir_bank_chk.c_fwd_done`` (a read that meets the pending write of its word) is not hit.
The line points not hit are listed below.

==============================  ============================================================
Source and line                 Block not reached
==============================  ============================================================
``nvu_acq_stat.v`` 246, 249     Clamp of the summed gain step to DELTA_MAX and DELTA_MIN
``nvu_cir_map.v`` 277           ``lane_sum < 0``, the wrap of a negative lane sum
``nvu_dem_rs_solve.v`` 274      Default arm of the solver state machine
``nvu_dem_sched.v`` 329         ``both_end`` in the queue advance
``nvu_fp_refine.v`` 224, 227    Saturation of ``scale_value`` to 16 bits
``nvu_rfe_sin_rom.v`` 79        Default arm of the sine table
``nvu_seq.v`` 302, 310          Frame timeout (FTO) in RX_TRACK, RX_SFD and RX_PHR
``nvu_sfd_ctrl.v`` 507          ``srch_q`` advance of the accumulation candidate
``nvu_sts_sbox.v`` 270          Default arm of the S-box
==============================  ============================================================

11 Bench Build
==============

The test runner verilates each bench and then compiles the generated C++ with ``make`` as a
separate step. In ``nvu_tb_e2e`` the test library (``nvu_tb_e2e_tests.sv``,
``nvu_tb_e2e_data.sv`` and ``nvu_tb_e2e_accuracy.sv``) is included into the class ``e2e_tests``,
which is declared inside the bench module, and the main ``initial`` block calls ``run_test`` of
its one object. The methods reach every variable and instance of the bench by name as before.
Verilator emits each class method as a function of its own, whereas a task of the module is
inlined at every call site. With the tests as module tasks, the main ``initial`` block held every
test and a copy of each host access, configuration and check task per call. The scheduler then
saw an initial class of over half a million nodes, its ``sched-gather`` stage took nearly all of
Verilator's memory, and gcc got the whole library as one coroutine.

Two steps remain processes of the module. The time counter deposit of the wrap test is made by a
bench process at the request of the test, because Verilator refuses a blocking write from a class
method to a register that the design assigns with a nonblocking one. The request completes in the
time step in which it is made. The pulse dump for the air-format post-check is an ``always``
block of the bench.

The figures below were measured with the runner's Verilator flags and coverage on, on the shared
machine (8 cores, load average 15 to 30). Verilator ran under ``/usr/bin/time -v`` with
``--stats`` on main (commit ``dd8718a``) and on the class bench (commit ``ee7b91f``). The compile
of the class bench is the runner's ``build`` step (``make test`` builds the same way) at two jobs,
timed from its child processes, less the verilation. The compile of main was measured earlier on
main and was not repeated.

==========================================  ===========================  ==========================
Quantity                                    Main, ``dd8718a``            Class, ``ee7b91f``
==========================================  ===========================  ==========================
Verilator peak resident memory              10.07 GB                     0.64 GB
Memory after ``sched-gather``               9,829 MB                     447 MB
Trigger expressions (``act`` region)        2,069                        15
Verilator CPU time                          211 s                        64 s
Compile CPU time                            17.4 min (earlier run)       13.1 min (600 s wall)
Largest C++ file                            17.3 MB, the tests           5.7 MB, the RTL
Largest C++ file of the tests               17.3 MB                      1.1 MB
==========================================  ===========================  ==========================

Memory is no longer a limit for this bench, and verilation takes less than a third of its former
CPU time. The compile falls by about a quarter only, because 74 MB of the 84 MB of generated C++
is the RTL with its coverage counters, which is compiled at ``-O1`` as before. The C++ of the
tests alone compiles in 166 s at ``-O1``. The runner still compiles at ``-O0`` any C++ file over
4 MB that holds a bench's timed ``initial`` coroutine, and no file of ``nvu_tb_e2e`` meets that
rule now.

The tests below were run on the class bench with the runner's ``run_one``. Each ends at the same
simulated time and with the same number of checks as on main.

=====================  ======  ============  ==================  ============================
Test                   Result  Checks        Simulated time      Simulation speed
=====================  ======  ============  ==================  ============================
e2e_frame_n124         pass    269           79 us               22.9 us/s
e2e_multipath_n124     pass    269           79 us               22.2 us/s
e2e_slip_n124_pos40    pass    19            142 us              24.3 us/s
e2e_rearm_n124         pass    40            145 us              22.1 us/s
data_len127_r68        pass    16            204 us              22.4 us/s
sts_s1_p62             pass    15            100 us              23.8 us/s
=====================  ======  ============  ==================  ============================

The same tests simulated at 1.1 to 2.0 us/s in a full CI run of main's bench. That run had more
jobs on the machine, so the ratio is not exact, but the simulation is many times faster. The
likely cause is the scheduler's 15 trigger expressions in place of 2,069, which has not been
profiled.
