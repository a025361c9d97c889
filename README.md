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
| Carrier and clock offset tracking (`nvu_cfo`): coarse estimate, second-order loop on both NCOs, least-squares offset fit, drift, centred slips, residual reports | built |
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
| `make test` | every test in `dv/tests/*.list` except `target.list`, with assertions on and random initial state |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points, merged from the data of the last `make test` (`doc/test_plan.rst`, section 10) |
| `make elab` | Yosys `read_slang` of the whole design, latch, loop and driver checks |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests, and the equivalence proofs of `dv/mutants/equiv/`. Each copy is verilated again but compiles only the C++ files that its fault changed, reusing the objects of the last `make test` |
| `make target` | `dv/tests/target.list`, outside CI: the 400-frame target run in sixteen shards of 25 frames (`e2e_target_0` to `e2e_target_15`), its summary `e2e_target_summary`, and the figure runs `e2e_figures_n62`, `e2e_figures_n124` and `e2e_figures_n254` |
| `make synth` | full-size synthesis and setup timing before placement, outside CI (`syn/README.rst`) |
| `make netlist` | the top-level register and TX tests with the netlists of `nvu_host`, `nvu_seq` and `nvu_tx`, and each unit netlist started from X in Icarus, outside CI (`syn/README.rst`, section 8) |

CI runs one fixed-seed slice of the target conditions instead of the target run. The test
`e2e_target_slice` (`dv/tests/slice.list`) sends 32 frames, checks every frame received and
bit-exact with the model, and prints the figures in its `post.log` without judging them. Work that
changes an accuracy figure runs `make target` and updates the accuracy table below.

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
| Slips, offset and residual reports of `nvu_cfo` | every slip in the cycle and direction of the slip-rule model, open loop and with a dithering loop word, no slip pair inside the hysteresis margin, CFO_PPM and NCO word equal to the formulas, slip count saturating at -32,768, mean residual by CIR weight equal to the bench's 35 cycles after the confirm | `make test` (`cfo_unit_hold_ppm`, `cfo_unit_slip_sat`, `cfo_unit_data_slips`, `cfo_unit_weights`, `cfo_unit_hysteresis`) |
| Least-squares clock offset of `nvu_cfo` | equal to the bit-exact model in six closed-loop frames, with and without STS partial sums far from the template's phase, clean frames within 0.02 ppm | `make test` (`cfo_unit_fit`), commit `d6c2091` |
| Ends of the offset range, +50 and -50 ppm at N = 508, NCO_INIT = 0 | frames received, CFO_PPM within 0.003 ppm of the offset | `make test` (`e2e_range_n508_pos50`, `e2e_range_n508_neg50`), commit `d6c2091` |
| Clock offset of the float model, 64 symbols at 30 dB, +-40 ppm | 0.055 ppm RMS at N = 508 without STS and 0.037 ppm with one STS segment, the other modes in the NVU-1 Offset Tracker Specification, section 7.1 | `make ci` (model test `test_fit`), commit `5cc6c73` |
| Keystream | equal to AES-128 counter mode of the cryptography package | `make ci` (model self-test), `make test` (`sts_unit_ks_*`) |
| Payload decoding | 1,023 octets at both rates, RS corrections and failures, PHR CRC error, equal to the model | `make test` (`data_*`) |
| Payload of 1,023 octets at +40 and -40 ppm, NCO_INIT = 0 | decoded without error at 9.0 dB per-sample SNR at 6.8 Mb/s, where the float model decodes it without error, and at 27.2 Mb/s at +40 ppm | `make test` (`data_dr4_p40`, `data_dr4_m40`, `data_dr4_r272_p40`) |
| Two-way ranging with a payload and one STS segment | poll and reply decoded, round trip within its bound | `make test` (`data_twr`) |
| Every event of the interrupt table | raised by its source at the top level, including SFDTO, PAY_ERR and ATTACK | `make test` (`data_irq_all`, `top_irq`) |
| Timestamps readable after the last STS pulse | at most 312 cycles (budget 2,496) in 1, 2 and 4 segments at both PRFs | `make test` (`sts_s*`, target run) |
| Line and branch coverage of `rtl/` | 99.1 % of line points (1,578 of 1,592) and 98.3 % of branch points (1,656 of 1,684), all 54 test-plan cover points hit | `make coverage` after `make test` |
| Tests | 175 listed, 154 pass and 21 fail as listed known issues (the target list, and `e2e_sfd_fail_n62_s16`) | `make test` (lists without the target list on `f78e28d`, target list on `9b079ed`) |
| Deliberate one-line faults (30 drawn) | 27 caught by their tests, M19 and M29 proved equivalent by unbounded SymbiYosys miters, 1 survivor waived as equivalent in every reachable state (M30) | `make mutants` (all 30 rows in `bash .ci/run` on `9b079ed`, rows M23 to M30 again on `f78e28d`) |
| Cells as synthesized, full design | 1,527,387 cells, 72,015 flops, 22.43 mm2 with macros | `make synth`, commit `13ecfea` (`syn/README.rst`) |
| SRAM macros | 61, 5.12 mm2, all provided by the PDK, no RAM built from flops | `make synth`, commit `13ecfea` |
| Cells per unit | `u_sts` 350,796, `u_sfd` 200,195, `u_dem` 197,741, each `u_cir` about 165,000, `u_acq` 159,772, `u_fp` 133,992, each `u_rfe` 49,168, `u_cfo` 34,309, others below 10,000 | `make synth`, commit `13ecfea` |
| Worst setup slack at 62.4 MHz, slow corner | +3.55 ns, no failing path (zero wire load, before placement) | `make synth`, commit `13ecfea` |
| Worst setup slack at 62.4 MHz, fast corner | +10.69 ns, no failing path (zero wire load, before placement) | `make synth`, commit `13ecfea` |

The accuracy targets were measured by the target run (list `dv/tests/target.list`, now `make target`,
printed by `e2e_target_summary`) over 400 frames at 62.4 MHz PRF, Lc = 127, SFD 8, 64 preamble
symbols and one STS segment, line of sight, random fractional delay, a random offset within
+-40 ppm and SFD_CFG.ERRS = 2, at an accumulated-CIR PNR of 29.7 dB. The table gives the run on
commit `f78e28d`. The run on `9b079ed`, before the STS partial sums covered the coarse-peak slot,
gave the same figures except 0.803 ppm.

| Figure | Target | Measured |
|---|---|---|
| Frames received | 400 of 400 | 367, every frame detected, 33 lost at the SFD |
| First-path RMS error against the true delay | at most 40 ps | 45.3 ps |
| First-path bias | at most 20 ps | +1.4 ps over all frames, from -36.7 ps at -40 ppm to +28.7 ps at +40 ppm |
| Frames within 2 LSB of the float model | at least 99 % | 100 %, and FP_INDEX and PDOA bit-exact with the model in every frame |
| PDoA RMS error | at most 3 degrees | 2.16 degrees |
| Clock-offset RMS error | at most 0.1 ppm | 0.336 ppm |
| TS_READY after the last STS pulse | at most 2,496 cycles | 312 cycles in the worst frame |

## Known issues

Failing tests are listed with their reasons in `dv/tests/known_issues.list`. The other known
issues are listed below.

| Issue | Reason |
|---|---|
| Accuracy targets missed | first-path RMS error 45.3 ps against 40 ps, clock-offset RMS error 0.336 ppm against 0.1 ppm, and 33 of 400 frames lost at the SFD. Widening the STS partial sums from the coarse-peak tap to its slot brought the ppm error from 0.803 ppm down; forming them on the rake fingers of `nvu_dem` is the remaining proposal. The first-path bias grows with the offset (about 0.8 ps per ppm), not yet explained. Second attempt at these targets |
| Frames lost at the SFD near the target PNR | with SFD_CFG.ERRS = 2, 33 of 400 target frames end with SFD_FAIL or SFDTO after detection. The NVU-1 SFD Unit Specification, section 3, recommends ERRS = 1 or 2 at this PNR |
| Loop word in short modes | N = 62 gives few loop updates. In `e2e_sfd_fail_n62_s16` (64 symbols, after a re-arm) CFO_PPM, now from the least-squares fit, is 0.03 ppm off, but the loop word CFO_NCO is 1.03 ppm off against the bench's 1 ppm (NVU-1 Offset Tracker Specification, section 7.1) |
| One mutant waiver | M30 survives and is waived as equivalent in every reachable state, with its reasoning in `dv/mutants/waived.tsv`; it is not proved by the miters tried so far, which that file lists |
| Synthesis of the latest changes | `make synth` ran on `13ecfea`. The later changes to detection, SFD matching, the STS trust test, the STS partial sums over the coarse-peak slot, the centred slips, the offset fit and the demodulator's soft-value queue have not been synthesized |
| Layout not run | `make pnr` does not exist yet, and hold timing has not been checked |
| CI time | the limits are 150 CPU-minutes for `bash .ci/run`, 30 minutes on eight cores and 100 minutes on two. No complete run has confirmed them since the target list left CI. In a run of commit `2e31403` on a heavily shared eight-core machine, lint, elab, formal, the model self-tests and the bench builds of `make test` took about 54 CPU-minutes, a figure that includes the first minutes of simulation. A mutant copy of `nvu_tb_top` that reuses the test build's objects took 38 CPU-seconds in all, against 423 CPU-seconds for a full build of that bench |
| Tests that stop through `$fatal` write no coverage data | so the known failures add nothing to the coverage figures |
| Accumulation-bank saturation not exercised | it needs more than 16,384 accumulated symbols |
| Bound checkers start after the first clock edge | flops behind the reset synchronizer keep their power-up state until then in simulation |
| The top-level timestamp checker runs in the end-to-end bench only | it takes every TX_TS read as the stamp of a transmitted frame, which does not hold for the reset value read under results hold |
