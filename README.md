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
            |  nvu_sfd  |-------------->|  nvu_cfo  |  slips           --> nvu_rfe, nvu_sfd, nvu_cir
            +-----------+               +-----------+  residuals, ppm  --> nvu_seq, nvu_fp, nvu_host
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
| RX timestamp at tap resolution | within one sample of the true delay | `make test` (`e2e_*`) |
| Two-way ranging round trip | within two samples of twice the true delay | `make test` (`e2e_twr_*`) |
| Deliberate one-line faults (22 drawn so far) | 20 caught by their tests, 2 waived with reasons | `make mutants` |
| Tests | 70 listed, 67 pass and 3 fail as listed known issues | `make test` |
| Cells as synthesized, full design | 938,352 (486,416 of them ABC buffers), 40,719 flops | `make synth` steps, flat netlist of `bcf24ed` |
| SRAM macros | 50, 4.08 mm2 of 13.96 mm2 | `make synth` steps, flat netlist of `bcf24ed` |
| Cells per unit | `u_sfd` 198,265, each `u_cir` about 165,000, `u_acq` 159,780, each `u_rfe` 49,500, others below 19,000 | `make synth` synthesis step, `51fd3ff` (`syn/README.rst`) |
| Worst setup slack at 62.4 MHz, slow corner | +2.25 ns, no failing path (zero wire load) | `make synth` steps, flat netlist of `bcf24ed` |
| Worst setup slack at 62.4 MHz, fast corner | +10.41 ns, no failing path (zero wire load) | `make synth` steps, flat netlist of `bcf24ed` |

The accuracy targets of the requirements (40 ps RMS, 20 ps bias, 3 degrees PDoA, 0.1 ppm) have
not been measured, because the units they depend on are not built.

## Known issues

Failing tests are listed with their reasons in `dv/tests/known_issues.list`. The other known
issues are listed below.

| Issue | Reason |
|---|---|
| Accuracy targets not measured | they need the units above |
| Noise-free frames can miss the SFD with the offset tracker in | without noise the correlator output is a few LSB, the coarse sum has no usable angle and is skipped, and in a frame seen with the end-to-end bench at zero noise (seed yellowlegs, N = 124) the SFD was not confirmed; the same frames with noise pass, and the cause is not found |
| Clock offset in short modes | N = 62 with 32 preamble symbols gives few loop updates, and its ppm figure can be off by up to 3 ppm (NVU-1 Offset Tracker Specification, section 7.1) |
| 40-bit time wrap in a frame not tested at the top | the time cannot be set from the host and wraps after 2^30 cycles |
| Timing of the hierarchical `make synth` netlist not completed | the per-unit cells come from its synthesis step; the slack figures come from the flat netlist of `bcf24ed` |
| Layout not run | `make pnr` does not exist yet, and hold timing has not been checked |
| Accumulation-bank saturation not exercised | it needs more than 16,384 accumulated symbols |
| Mutant M04 waived | the RX buffer write port is driven only by `nvu_dem` |
| Bound checkers start after the first clock edge | flops behind the reset synchronizer keep their power-up state until then in simulation |
| The top-level timestamp checker runs in the end-to-end bench only | it takes every TX_TS read as the stamp of a transmitted frame, which does not hold for the reset value read under results hold |
