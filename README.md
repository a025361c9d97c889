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
| Tracking window, template, preamble-end and SFD detection by mismatch count or soft correlation, frame timing | built |
| First path from both chains (combined magnitude, one lobe tap, both chains' projections) with noise floor, quality figures, refinement to 1/128 sample and referral to antenna 0 | built |
| PDoA at the refined first path, STS first path and agreement check | built |
| STS keystream (AES-128 counter mode), STS transmission, STS CIR per chain (`nvu_sts`) | built |
| Carrier and clock offset tracking (`nvu_cfo`): coarse estimate, second-order loop on both NCOs, least-squares offset fit, drift, centred slips, residual reports, timestamp drift terms from the fitted slope | built |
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
| `make target` | `dv/tests/target.list`, outside CI: the 400-frame target run in sixteen shards of 25 frames (`e2e_target_0` to `e2e_target_15`), its summary `e2e_target_summary`, the figure runs `e2e_figures_n62`, `e2e_figures_n124` and `e2e_figures_n254`, and the 4,096-symbol slip-pair frames `e2e_slip_pairs_n508_zero`, `_pos03` and `_neg03` |
| `make synth` | full-size synthesis and setup timing before placement, outside CI (`syn/README.rst`) |
| `make pnr` | layout of the units in `PNR_UNITS` through the stock OpenROAD flow, one unit at a time, and the table of their figures, outside CI (`syn/README.rst`, section 7) |
| `make netlist` | the top-level register and TX tests with the netlists of `nvu_host`, `nvu_seq` and `nvu_tx`, and each unit netlist started from X in Icarus, outside CI (`syn/README.rst`, section 8) |

CI runs one fixed-seed slice of the target conditions instead of the target run. The tests
`e2e_target_slice` and `e2e_target_slice_soft` (`dv/tests/slice.list`) send the same 32 frames,
under the SFD mismatch rule with ERRS = 2 and under the soft setting that the target run uses,
check every frame received and bit-exact with the model, and print the figures in their
`post.log` without judging them. Work that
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
| Timestamp drift terms of `nvu_cfo` from the fitted slope | equal to the bit-exact model in three closed-loop frames (two preloaded near +-300 ppm, slips inside the CIR and the STS) and, as the fallback to the residuals, in three open-loop frames | `make test` (`cfo_unit_drift`), commit `25055d7` |
| Ends of the offset range, +50 and -50 ppm at N = 508, NCO_INIT = 0 | frames received, CFO_PPM within 0.003 ppm of the offset | `make test` (`e2e_range_n508_pos50`, `e2e_range_n508_neg50`), commit `d6c2091` |
| Clock offset of the float model, 64 symbols at 30 dB, +-40 ppm | 0.055 ppm RMS at N = 508 without STS and 0.037 ppm with one STS segment, the other modes in the NVU-1 Offset Tracker Specification, section 7.1 | `make ci` (model test `test_fit`), commit `5cc6c73` |
| Keystream | equal to AES-128 counter mode of the cryptography package | `make ci` (model self-test), `make test` (`sts_unit_ks_*`) |
| Payload decoding | 1,023 octets at both rates, RS corrections and failures, PHR CRC error, equal to the model | `make test` (`data_*`) |
| Payload of 1,023 octets at +40 and -40 ppm, NCO_INIT = 0 | decoded without error at 9.0 dB per-sample SNR at 6.8 Mb/s, where the float model decodes it without error, and at 27.2 Mb/s at +40 ppm | `make test` (`data_dr4_p40`, `data_dr4_m40`, `data_dr4_r272_p40`) |
| Two-way ranging with a payload and one STS segment | poll and reply decoded, round trip within its bound | `make test` (`data_twr`) |
| Every event of the interrupt table | raised by its source at the top level, including SFDTO, PAY_ERR and ATTACK | `make test` (`data_irq_all`, `top_irq`) |
| Timestamps readable after the last STS pulse | at most 312 cycles (budget 2,496) in 1, 2 and 4 segments at both PRFs, unchanged by the wait for the drift terms | `make test` (`sts_s*`, target run), and `sts_s1_p62`, `sts_s4_p124`, `e2e_target_slice` on commit `25055d7` |
| Accuracy-review cases | SFD at half and at a whole sample of drift at +40 and -40 ppm received, CFO_PPM within 0.1 ppm with the STS path at 0.45, -0.45 and 0.5 turn, RX_TS within 40 ps with the path half a sample past a tap, two-way ranging within 20 ps per timestamp at angles up to 60 degrees with the truth at antenna 0 | `make test` (`e2e_sfd_slip_edge_*`, `e2e_sts_phase_n508`, `e2e_half_sample_n508`, `e2e_twr_angle_n508`), commit `c1d7f76` |
| CI slice of the target conditions, 32 frames | at the soft SFD setting of the target run, 32 received and bit-exact with the model on both chains, first-path RMS error 26.5 ps, bias +3.7 ps, PDoA RMS 2.14 degrees, clock-offset RMS 0.085 ppm, TS_READY at most 312 cycles after the last STS pulse. Not a measurement of the 400-frame targets. The same frames under ERRS = 2 (`e2e_target_slice`) are all received, and the bench fails on the loop word of one frame and the ATTACK of another (known issues) | `make test` (`e2e_target_slice_soft`, `e2e_target_slice`) in `bash .ci/run`, commit `913a9f7` |
| Line and branch coverage of `rtl/` | 99.3 % of line points (1,860 of 1,874) and 98.6 % of branch points (1,916 of 1,944), all 50 test-plan cover points hit. Two checker cover points outside the plan were not hit (`c_fwd_done` of `nvu_cir_bank_chk`, `c_queue_two` of `nvu_dem_soft_chk`) | `make coverage` after `make test` in `bash .ci/run`, commit `913a9f7` |
| Tests in CI | 174 listed, 170 pass and 4 fail as listed known issues (`e2e_target_slice` and the three offset sweeps `e2e_sweep_n508_*`) | `make test` in `bash .ci/run`, commit `913a9f7` |
| Two-device bench build | Verilator peak memory 0.64 GB and 64 s, against 10.07 GB and 211 s before the test library moved into a class | by hand with the runner's flags and coverage on, `doc/test_plan.rst`, section 11 |
| Deliberate one-line faults (30 drawn) | 27 caught by their tests, M19 and M29 proved equivalent by unbounded SymbiYosys miters, 1 survivor waived as equivalent in every reachable state (M30). M28 runs against `cfo_unit_slip_sat`, which kills it without the two-device bench | `make mutants` in `bash .ci/run`, commit `913a9f7` |
| CI run | 212 checks passed, 104.8 CPU-minutes (user plus system) and 29.4 minutes on eight cores for `bash .ci/run`, against limits of 150 and 30, on a machine that also ran a full synthesis and a layout flow at the lowest priority. Restricted to two cores (`taskset -c 0,1`), 205 checks passed in 61.9 minutes and 113.4 CPU-minutes, against a limit of 100 minutes | `/usr/bin/time -v bash .ci/run` on clean clones: eight cores on `913a9f7`, two cores on `4a5bc8f` |
| Cells as synthesized, full design | 1,527,387 cells, 72,015 flops, 22.43 mm2 with macros | `make synth`, commit `13ecfea` (`syn/README.rst`) |
| Cells as synthesized, design before the merged accuracy work | 1,587,608 cells and 61 macros, 23.08 mm2 of cells and macros: `u_sts` 368,506, `u_sfd` 198,322, `u_dem` 196,931, each `u_cir` about 166,000, `u_acq` 162,041, `u_fp` 138,055, `u_cfo` 72,321, each `u_rfe` 49,219, others below 10,000. The timing step of this run had not finished at the time of writing | synthesis step of `make synth`, commit `4a5bc8f` |
| SRAM macros | 61, 5.12 mm2, all provided by the PDK, no RAM built from flops | `make synth`, commit `13ecfea` |
| Cells per unit | `u_sts` 350,796, `u_sfd` 200,195, `u_dem` 197,741, each `u_cir` about 165,000, `u_acq` 159,772, `u_fp` 133,992, each `u_rfe` 49,168, `u_cfo` 34,309, others below 10,000 | `make synth`, commit `13ecfea` |
| Worst setup slack at 62.4 MHz, slow corner | +3.55 ns, no failing path (zero wire load, before placement) | `make synth`, commit `13ecfea` |
| Worst setup slack at 62.4 MHz, fast corner | +10.69 ns, no failing path (zero wire load, before placement) | `make synth`, commit `13ecfea` |
| Layout of `nvu_seq` and `nvu_tx` | every net routed, no router DRC violation, supplies connected. Setup and hold slack, slow and fast corner: `nvu_seq` +5.46, +0.40, +7.36, +0.16 ns, `nvu_tx` +7.14, +0.45, +9.98, +0.15 ns | `make pnr`, commit `774f5c8` (same RTL as `dd8718a`, `syn/README.rst`, section 7) |
| Layout of `nvu_host` and `nvu_rfe`, global route only | no antenna violation. Setup and hold slack, slow and fast corner: `nvu_host` +3.35, +0.25, +6.81, +0.21 ns, `nvu_rfe` +4.09, +0.37, +8.48, +0.20 ns. Detailed routing not finished | `make pnr-nvu_host` on `7a7edf1` and a flow run by hand on `dd8718a` (`syn/README.rst`, section 7) |
| Netlists of `nvu_host`, `nvu_seq` and `nvu_tx` inside the RTL top | `top_reg_access`, `top_reg_shadow`, `top_tx_full` and `top_tx_data` pass on `c014d3b`, and `top_reg_access` and `top_tx_full` again on `5c1d086` with the bench sources taken from `rtl/nvu_top.f` | `make netlist` (`syn/README.rst`, section 8) |
| Unit netlists started from X in Icarus | every control output known after reset in `nvu_host`, `nvu_seq`, `nvu_tx`, `nvu_dem`, `nvu_acq`, `nvu_rfe`, `nvu_cir`, `nvu_cfo`, `nvu_fp` and `nvu_sfd`, and unknown outputs reported when reset is never asserted. `nvu_sts` and the whole top not checked (known issues) | `make netlist`: `nvu_cfo`, `nvu_fp` and `nvu_sfd` on `450747e`, `nvu_rfe` and `nvu_cir` on `5c1d086`, the others on `c014d3b` to `2a65e38` (`syn/README.rst`, section 8.3) |

The accuracy targets were measured by `make target` (list `dv/tests/target.list`, printed by
`e2e_target_summary`) on commit `7065cfc` over 400 frames at 62.4 MHz PRF, Lc = 127, SFD 8, 64
preamble symbols and one STS segment, line of sight, random fractional delay, a random offset
within +-40 ppm, angles of arrival within +-60 degrees with the truth at antenna 0, NCO_INIT = 0,
the soft SFD setting that the NVU-1 SFD Unit Specification recommends at this PNR
(SFD_CFG = 0x6000_0040) and an accumulated-CIR PNR of 29.98 dB. The later commits change the RTL
only in `nvu_fp_refine`, where one function call took a Verilog-2005 form with the same logic.
The earlier column is `make target` on `4a5bc8f`, the design before the two-chain first path, the
soft SFD commit and the drift terms from the fitted slope, with SFD_CFG.ERRS = 2.

| Figure | Target | Measured, `7065cfc` | Measured, `4a5bc8f` |
|---|---|---|---|
| Frames received | 400 of 400 | 400, every frame detected | 384, 16 lost at the SFD |
| First-path RMS error against the true delay | at most 40 ps | 27.4 ps | 35.3 ps |
| First-path bias | at most 20 ps | -0.5 ps over all frames, -8.3 to +7.1 ps in the 10-ppm bins | +1.1 ps, -14.4 to +8.5 ps in the bins |
| Frames within 2 LSB of the float model | at least 99 % | 100 %, and FP_INDEX and PDOA bit-exact with the model on both chains in every frame | 100 %, bit-exact in 99.7 % |
| PDoA RMS error | at most 3 degrees | 2.22 degrees | 2.12 degrees |
| Clock-offset RMS error | at most 0.1 ppm | 0.121 ppm, missed (known issues) | 0.099 ppm over the 384 received frames |
| TS_READY after the last STS pulse | at most 2,496 cycles | 313 cycles in the worst frame | 312 cycles |

The 4,096-symbol slip-pair frames of `make target` (`e2e_slip_pairs_n508_*`) pass on `4a5bc8f`.
On `7065cfc` their simulations pass and their post-checks failed on the end-to-end drift-term
check, which wrongly counted slips inside long accumulations. That check was restricted to
accumulations of the template's length in `51999b4`, and the same post-checks then pass on the
same outputs.

## Known issues

Failing tests are listed with their reasons in `dv/tests/known_issues.list`. The other known
issues are listed below.

| Issue | Reason |
|---|---|
| Clock-offset RMS error | 0.121 ppm against 0.1 ppm in the 400-frame run on `7065cfc`, after the second attempt at the offset redesign (least-squares fit, then drift terms from the fit, F as CFO_NCO and the soft SFD). One frame of the 400 ends with CFO_PPM 1.24 ppm off (-14.19 against -15.42 ppm), which alone gives 0.062 ppm of the RMS. The run on `4a5bc8f` gave 0.099 ppm over its 384 received frames, which is not a 400-frame figure. The float model gives 0.037 ppm with one STS segment (NVU-1 Offset Tracker Specification, section 7.1), so the outlier's cause in the fit is open |
| Loop word after the STS updates | CFO_NCO holds the loop's frequency estimate F. The STS partial sums reach the loop without the magnitude gate of the projection blocks, and F moves during them, ending more than 1 ppm from the true word in slice frame `target25` (1.09 ppm) and in 4 of the 400 target frames. The bench bound of 1 ppm makes those shards fail (known issues). CFO_PPM and the drift terms come from the fit, not from F |
| RMARKER against the coarse slot | in 6 of the 400 target frames the RMARKER lies 136 to 179 units from the strongest path's coarse slot, against the bench bound of 128, while RX_TS is within a few units of the truth. The bound predates the centred slips and has not been re-derived |
| First-path bias over the offset | the noise-free sweeps `e2e_sweep_n508_*` hold the RX_TS error within 0.0 to 15.7 ps of its value at 0 ppm, against 5 ps. The deviation is rounding that repeats in every frame of a sweep point: the drift term and the first-path fraction are each rounded to 1/128 sample (up to 4.5 ps), and the fraction table uses span bins 16/128 sample wide with a floored ratio and interpolation (up to about 11 ps). A single rounding of the timestamp sum, which needs an unrounded fraction from `nvu_fp`, and interpolation between span bins are not made |
| SFD soft commit seen only through frame outcomes at the top level | the end-to-end bench traces no projections or decisions, so the RTL soft rule is compared with the model of `nvu_model.sfd` only through received and lost frames. The bound checker `nvu_sfd_chk` recomputes the soft test from the unit's own values in every cycle |
| Short codes at the target PNR | with 31-chip codes (`e2e_figures_n62`, `e2e_figures_n124`) some frames end without RX_DONE and some RX_TS are more than one sample from the truth, and one frame of 20 is lost at N = 254, so those figure runs stop before their figures |
| Referral to antenna 0 on one carrier | `nvu_fp` refers the first path to antenna 0 with the carrier of 13 sample rates, while the offset tracker's carrier scale is programmable. On another carrier the referral is off by the ratio of the two carriers, about 7 ps at the largest PDoA with equal chains on a carrier of 16 sample rates. The STS first path stays on the MODE.CHAIN chain, is not referred and is checked through the agreement flag only |
| False ATTACK at the target PNR | slice frame `target26` raised ATTACK with STS_VALID clear on an aligned STS under the mismatch rule. No frame of the 400-frame soft run raised it |
| Offset fit in the shortest mode | at N = 62 with 64 symbols the float model gives 8.7 ppm RMS (median 0.50 ppm), because the loop does not pull in the coarse error in about one frame in five (NVU-1 Offset Tracker Specification, section 7.1) |
| One mutant waiver | M30 survives and is waived as equivalent in every reachable state, with its reasoning in `dv/mutants/waived.tsv`; it is not proved by the miters tried so far, which that file lists |
| Synthesis of the latest changes | `make synth` ran on `13ecfea`. The later changes to detection, SFD matching, the STS trust test, the STS partial sums over the coarse-peak slot, the centred slips, the offset fit, the demodulator's soft-value queue, the two-chain first path, the soft SFD commit and the drift terms have not been through full synthesis and timing. The unit netlists of `make netlist` synthesize `nvu_cfo`, `nvu_fp` and `nvu_sfd` of `450747e` but report no timing |
| Layout incomplete | `nvu_seq` and `nvu_tx` are routed and meet timing. `nvu_host` and `nvu_rfe` reached global route only. `nvu_acq`, `nvu_cir`, `nvu_sts` and `nvu_dem` now take their code length, spreading factor, STS CIR taps and rake fingers as parameters, and `config.mk` passes reduced sizes for layout, which have not been laid out yet. `nvu_cfo`, `nvu_fp` and `nvu_sfd` have no reduced size and no layout (`syn/README.rst`, section 7) |
| X-start of `nvu_sts` and of the whole top | the unit synthesis of `nvu_sts` was stopped in ABC after 40 minutes before it wrote a netlist, so `nvu_sts` has never been started from X. The whole `nvu_top` netlist would need about 12 GB to compile in Icarus by a scale from two units, and was not tried (`syn/README.rst`, section 8) |
| Tests that stop through `$fatal` write no coverage data | so the known failures add nothing to the coverage figures |
| Accumulation-bank saturation not exercised | it needs more than 16,384 accumulated symbols |
| Bound checkers start after the first clock edge | flops behind the reset synchronizer keep their power-up state until then in simulation |
| The top-level timestamp checker runs in the end-to-end bench only | it takes every TX_TS read as the stamp of a transmitted frame, which does not hold for the reset value read under results hold |
