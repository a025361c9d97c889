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
Format Specification and the NVU-1 Frame Sequencer specification. The models are listed below.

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

=======================  ===================================================================  =======
Test                     Checks                                                               State
=======================  ===================================================================  =======
top_reg_reset            Reset value of every register, three resets with random traffic      written
                         between them, CIR windows read zero and CIR_VALID clear before any
                         publish, ``afe_gain`` and ``irq`` after reset
top_reg_access           RW read-back with random data, WO reads zero, CMD reads zero,        written
                         PSLVERR for unmapped and misaligned addresses, partial strobes, RO
                         writes, RX buffer and CIR writes, PSR 31/32/4096/4097 and M 0 to 31,
                         TX_START with RX_START, DIRTY set by shadow writes only and cleared
                         by COMMIT, HOLD and HELD, ABORT while idle, back-to-back traffic,
                         wait states of registers and windows
top_reg_shadow           An uncommitted shadow set leaves the frame on the committed set,     written
                         COMMIT with TX_START uses the new set, ABORT with TX_START and
                         COMMIT commits and starts nothing
top_reset_traffic        A read held through reset completes in cycle 0, a write set up in    written
                         the last reset cycle completes in cycle 0 and takes effect, a TX
                         buffer write whose wait state meets reset completes after it, reset
                         in a frame and in a reception, reset values afterwards, a clean
                         frame afterwards
top_tx_pulse_p62_c31     Every sample of each frame against ``air.py``, RMARKER on DX_TIME,    written
top_tx_pulse_p62_c127    ``afe_tx_en`` span, TX_TS, pulse count, phases TX_WAIT and TX_SHR,
top_tx_pulse_p124_c31    BUSY, TX_DONE, RES_FRAME. Both SFD lengths, PSR 32 to 4,096, random
top_tx_pulse_p124_c127   codes (entries 2'b10 included), example codes, random schedules and
                         antenna delays, delayed and immediate starts
top_tx_full              Frames with 1, 2 and 4 STS segments and payloads at both rates and   written
                         both PRFs, compared sample by sample
top_tx_ts                TX_TS = DX_TIME + ANT_DLY.TX modulo 2^40 with random schedules and   written
                         delays (0, 65,535 and random), immediate TX at lane 0 of W+16
top_late                 Delayed TX at 0, -1, 127, 128, 129 samples from W+16 and far in the  written
                         past and future, delayed RX around W+4 likewise: LATE, no pulse,
                         enables low, idle, no result set, FRAME_CNT unchanged
top_abort                ABORT in TX_WAIT, TX_SHR, TX_STS, TX_DATA, RX_WAIT and RX_HUNT,      written
                         twice each: PHASE idle by W+8 polled every other cycle, ABORTED irq
                         by W+9, enables low from W+2, pulses stopped, tables, TX buffer and
                         results kept, a frame afterwards
top_busy                 Table, key, IV and TX buffer writes while busy in TX and in RX:      written
                         no PSLVERR, ignored (read-back and pulses unchanged), ERR flags and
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
top_sfd_timeout          SFDTO and SFD_FAIL at the top level                                 planned
top_hold                 RESULTS_HOLD with back-to-back frames, DROPPED and DROP_CNT          planned
=======================  ===================================================================  =======

4 Cover Points
==============

The cover points below are reached by the named tests. Every point is asserted by its test
(the test fails when the point is not reached), except the one marked random, which depends on
the seed.

=============================  ==============================================================
Cover point                    Covered by
=============================  ==============================================================
PRF x code length x SFD        top_tx_pulse_* (all eight)
PSR 32 and 4,096               top_tx_pulse_p62_c31, top_tx_pulse_p124_c31
STS 1, 2, 4 segments           top_tx_full
Payload at 6.8 and 27.2 Mb/s   top_tx_full
First sample on lanes 1 to 7   top_tx_pulse_*, top_tx_ts (random)
Late boundary, TX and RX       top_late (one sample either side)
Abort per phase                top_abort (six phases)
COMMIT at copy -3 to +2        top_commit_rearm
Reset in frame, reception,     top_reset_traffic
APB wait state
Every PSLVERR rule             top_reg_access
=============================  ==============================================================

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
  interrupt rises two to four cycles after it. The event itself is raised in the cycle after the
  expiry, as the NVU-1 Frame Sequencer specification gives, and the W1C sweep of top_irq relies on
  that cycle.
* The REARM interrupt follows the copy cycle by one to three cycles, and that latency is then
  required to stay constant. The copy cycle and the restart three cycles after it are taken from
  the NVU-1 Frame Sequencer specification, because the interface specification only says that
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
