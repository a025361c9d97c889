# NVU-1 ranging baseband

NVU-1 is a two-chain impulse-radio UWB ranging baseband in Verilog-2005 for IHP SG13G2. It runs on
one 62.4 MHz clock and takes eight complex samples per cycle on every sample path. The host sees it
through an APB4 slave, one interrupt line and a C register header (`sw/nvu_regs.h`).

```
             APB4, irq
                 |
            +----------+   cfg, commands    +-----------+   pulses    +----------+
            | nvu_host |------------------->|  nvu_seq  |------------>|  nvu_tx  |--> tx_pulse[15:0]
            +----------+<-------------------+-----------+             +----------+
                 ^        events, times           ^  ^
                 | CIR window, results            |  | detect, SFD, first path
  adc chain 0 -->+------------+   +-----------+   |  |
                 |  nvu_rfe   |-->|  nvu_acq  |---+  |
  adc chain 1 -->| (x2) AGC,  |   +-----------+      |
                 | DC, NCO    |         | correlator |
                 +------------+   +-----------+      |
                      |           |  nvu_sfd  |------+
                      |           +-----------+      |
                      |  commands      |             |
                      v                v             |
                 +------------+   +-----------+      |
                 |  nvu_cir   |-->|  nvu_fp   |------+
                 |    (x2)    |   +-----------+
                 +------------+

            +-----------+  projections  +-----------+  NCO word        --> nvu_rfe (both chains)
            |  nvu_sfd  |-------------->|  nvu_cfo  |  slips           --> nvu_rfe, nvu_sfd, nvu_cir,
            +-----------+               +-----------+                      nvu_sts, nvu_dem, nvu_seq
                                          ^       ^    residuals, ppm  --> nvu_seq, nvu_fp, nvu_host
                          STS partial sums|       |phase error
                 +------------+           |       |          +-----------+
  delayed    --> |  nvu_sts   |-----------+       +----------|  nvu_dem  |--> RX buffer
  samples        | AES-128 CTR|--> keystream to nvu_tx       | rake, Vit,|
                 | STS CIR x2 |--> STS CIR to nvu_fp         | RS, CRC   |
                 +------------+                              +-----------+
```

## Features

The table lists the block's features and their state in this release. Only the rows marked as
built are in the RTL.

| Feature | State |
|---|---|
| 40-bit system time, delayed TX and RX, preamble, SFD and frame timeouts, abort, auto re-arm | built |
| APB4 register file with shadow, committed and active sets, numbered result set, results hold | built |
| Preamble and SFD transmission, both PRFs, both code lengths, 32 to 4,096 symbols, SFD 8 or 16 | built |
| DC removal, AGC, 24-bit NCO and 8-lane rotator per chain | built |
| 8-lane matched correlator, noncoherent combining, CFAR detection and coarse timing | built |
| CIR accumulation with slips in eight two-port banks, despreading, double-buffered result RAM | built |
| Tracking window, template, preamble-end and SFD detection, frame timing | built |
| First path with noise floor, quality figures and refinement to 1/128 sample | built |
| PDoA at the refined first path, STS first path and agreement check | built |
| STS keystream (AES-128 counter mode), STS transmission, STS CIR per chain (`nvu_sts`) | built |
| Carrier and clock offset tracking (`nvu_cfo`): coarse estimate, second-order loop on both NCOs, ppm, drift, slips, residual reports | built |
| PHR and payload coding and demodulation (`nvu_dem`): rake, soft BPM-BPSK metrics, Viterbi, RS(63,55), CRC-16, RX buffer | built |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `nvu_top.f` (simulation build) and `nvu_top_ihp.f` (IHP SG13G2 build) |
| `rtl/lib/` | RAM and reset-synchronizer wrappers, behavioral (`sim/`) and IHP macro mapping (`ihp/`) |
| `dv/` | testbenches, bound checkers, formal proofs, the NumPy reference model, test lists |
| `doc/` | specifications in reStructuredText, starting with `interface.rst` |
| `syn/` | elaboration script and OpenROAD flow set-up |
| `sw/` | register header and its generator |

## Running

The test command is `make ci`. It runs the checks below and ends with a `N passed, N failed` line.
`bash .ci/run` installs the Python packages and runs it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, register header check |
| `make test` | every test in `dv/tests/*.list` with assertions on and random initial state |
| `make elab` | Yosys `read_slang` of the whole design, latch, loop and driver checks |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth` | full-size synthesis and setup timing before placement, outside CI (`syn/README.rst`) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Python 3.11 with
numpy, scipy, cryptography, galois and reedsolo.

## Measured results

The figures below come from the make targets named with them, run on this repository.

| Figure | Result | Measured by |
|---|---|---|
| Lint, both builds | clean | `make lint` |
| Elaboration, latches, loops, drivers | clean | `make elab` |
| Abort to idle | within 8 cycles, unbounded proof | `make formal` (`seq_abort`) |
| CIR bank arbitration loses no sample | proved, bounded at 11 steps, small size | `make formal` (`cir_banks`) |
| Despreading, largest mode | within the 1,100-cycle budget | `make test` (`cir_mixed_n508`) |
| TX timestamp | DX_TIME plus TX antenna delay, exact | `make test` (`top_tx_ts`) |
| TX pulses with STS, PHR and payload | equal to the model in every PRF, rate and STS mode tested | `make test` (`top_tx_full`, `top_tx_data`, `sts_s*`) |
| Slips at +40 and -40 ppm, NCO_INIT = 0 | frames received in every symbol length, 4,096 symbols without loss of lock | `make test` (`e2e_slip_*`, `e2e_long_*`) |
| RX timestamp, weak first path 20 dB below the peak | within 32 units of the true first path | `make test` (`e2e_weak_first_*`) |
| First path, PDoA | equal to the bit-exact model on the published CIRs | `make test` (`e2e_*` post-checks) |
| Published CIR of both chains | equal to the bit-exact model of front end, accumulation and despreading on the dumped ADC samples, every symbol length, with SKIP and REPEAT slips inside the accumulation, with the offset loop held or closed | `make test` (`e2e_cir_exact_*`) |
| 40-bit time wrap in a frame | RX and TX timestamps correct across the wrap | `make test` (`e2e_wrap_n124`) |
| STS CIR | equal to the bit-exact model, 1, 2 and 4 segments, both PRFs, with slips | `make test` (`sts_unit_*`) |
| STS agreement | every forged STS (both PRFs) and every STS shifted by 6 samples raises ATTACK with STS_VALID clear, an aligned STS is trusted | `make test` (`sts_forged`, `sts_forged_p124`, `sts_early_preamble`) |
| Open-loop offset and slips of `nvu_cfo` | CFO_PPM and NCO word equal to the formulas, slip intervals within one cycle, slip count saturating at -32,768, residual within half a sample of the mean residual once the accumulations are over in frames with a payload | `make test` (`cfo_unit_hold_ppm`, `cfo_unit_slip_sat`, `cfo_unit_data_slips`) |
| Keystream | equal to AES-128 counter mode of the cryptography package | `make ci` (model self-test), `make test` (`sts_unit_ks_*`) |
| Payload decoding | 1,023 octets at both rates, RS corrections and failures, PHR CRC error, equal to the model | `make test` (`data_*`) |
| Payload of 1,023 octets at +40 and -40 ppm, NCO_INIT = 0 | decoded without error at 9.0 dB per-sample SNR, where the float model decodes it without error, and at 27.2 Mb/s and +40 ppm at 17.0 dB | `make test` (`data_dr4_p40`, `data_dr4_m40`, `data_dr4_r272_p40`) |
| Timestamps readable after the last STS pulse | at most 312 cycles (budget 2,496) in 1, 2 and 4 segments at 62.4 MHz PRF and 4 segments at 124.8 MHz | `make test` (`sts_s*`) |
| Tests | 155 listed, 129 pass and 26 fail as listed known issues | `make test` |
| Deliberate one-line faults (30 drawn) | 27 caught by their tests, M19 and M29 proved equivalent by unbounded SymbiYosys miters, 1 survivor waived as equivalent in every reachable state (M30) | `make mutants` (rows M01 to M22 as run before, M04, M19 and M23 to M30 run here one by one) |
| Cells as synthesized, full design | 938,352 (486,416 of them ABC buffers), 40,719 flops | `make synth` steps, flat netlist of `bcf24ed` |
| SRAM macros | 50, 4.08 mm2 of 13.96 mm2 | `make synth` steps, flat netlist of `bcf24ed` |
| Cells per unit | `u_sfd` 198,265, each `u_cir` about 165,000, `u_acq` 159,780, each `u_rfe` 49,500, others below 19,000 | `make synth` synthesis step, `51fd3ff` (`syn/README.rst`) |
| Worst setup slack at 62.4 MHz, slow corner | +2.25 ns, no failing path (zero wire load) | `make synth` steps, flat netlist of `bcf24ed` |
| Worst setup slack at 62.4 MHz, fast corner | +10.41 ns, no failing path (zero wire load) | `make synth` steps, flat netlist of `bcf24ed` |

The accuracy targets are measured by the target run (`dv/tests/target.list`), whose entry
`e2e_target_summary` prints every figure against its target. The run has not completed its 400
frames on this design, because its shards passed the 600 s time-out of the test runner on a loaded
machine. The table gives the 52 frames that shards 0 to 3 completed on the design with the
two-round detection and the sliding SFD match (main at 28ca257), with SFD_CFG.ERRS = 2 and an
accumulated-CIR PNR of 29.7 dB, reduced by `nvu_model.target` from the shard traces.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Frames received | 400 of 400 | 48 of 52, every frame detected, 3 lost to SFD_FAIL and 1 to SFDTO | `make test` (`e2e_target_0` to `e2e_target_3`, partial) |
| First-path RMS error against the true delay | at most 40 ps | 48.2 ps | same |
| First-path bias | at most 20 ps | -12.7 ps | same |
| Frames within 2 LSB of the float model | at least 99 % | 100 % | same |
| PDoA RMS error | at most 3 degrees | 2.07 degrees | same |
| Clock-offset RMS error | at most 0.1 ppm | 0.60 ppm | same |
| TS_READY after the last STS pulse | at most 2,496 cycles | 312 cycles in the worst frame | same |

## Known issues

Failing tests are listed with their reasons in `dv/tests/known_issues.list`. The other known
issues are listed below.

| Issue | Reason |
|---|---|
| Accuracy targets missed | in the partial target run the first-path RMS error is 48 ps against 40 ps and the clock-offset RMS error 0.60 ppm against 0.1 ppm, because CFO_PPM is 0.3 to 1.7 ppm off in 22 of the 48 received frames. The STS phase detector of `nvu_cfo` takes the partial sums of the single STS CIR tap of the coarse peak, which is only as fine as an acquisition code slot, and in frames whose path lies a sample or more from that tap the STS updates carry mostly noise (NVU-1 Offset Tracker Specification, section 6.2). Frames are still lost after detection (4 of 52, SFD_FAIL or SFDTO), and the full 400 frames have not been run |
| SFD decisions at low SNR | With the default SFD_CFG.ERRS = 0 a single wrong SFD symbol decision loses the frame, and near the PNR of the accuracy targets single decisions do fail. The NVU-1 SFD Unit Specification, section 3, recommends ERRS = 1 or 2 there, and the target run now programs ERRS = 2. |
| Clock offset in short modes | N = 62 gives few loop updates. `e2e_mode_n62_s8_p32` (32 symbols) is 1.02 ppm off and passes, because its bench bound is the 3 ppm of the NVU-1 Offset Tracker Specification, section 7.1. `e2e_sfd_fail_n62_s16` (64 symbols, after a re-arm) is 1.03 ppm off against the 1 ppm stated there. |
| Rake fingers after long preambles | outside the accumulations slips keep the signal within half a sample of the mean residual of the CIR, which is the centre of the template only for accumulations of up to 64 symbols. With longer ones the fingers can be up to about 0.8 sample off before a slip (NVU-1 Offset Tracker Specification, section 7.4) |
| One mutant waiver | M30 survives and is waived as equivalent in every reachable state, with its reasoning in `dv/mutants/waived.tsv`; it is not proved by the miters tried so far, which that file lists, and `make mutants` has not been run over all 30 rows at once on this design |
| Synthesis not rerun with the new units | the cell counts and slacks above are from netlists of the design before `nvu_cfo`, `nvu_sts` and `nvu_dem` were added |
| Layout not run | `make pnr` does not exist yet, and hold timing has not been checked |
| CI time | the two-device bench takes about 20 minutes to compile and each mutant copy of it needs about 10 GB to build, so those copies build one or two at a time. A target shard of 25 frames with one STS segment takes about 150 s of simulation on an idle machine, so the sixteen shards take about 40 minutes of the run, which is well past the half-hour aim |
| Accumulation-bank saturation not exercised | it needs more than 16,384 accumulated symbols |
| Bound checkers start after the first clock edge | flops behind the reset synchronizer keep their power-up state until then in simulation |
| The top-level timestamp checker runs in the end-to-end bench only | it takes every TX_TS read as the stamp of a transmitted frame, which does not hold for the reset value read under results hold |
