.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

=========================
NVU-1 Design Review Table
=========================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases through it. A second
review of the plan added the SR findings, the review of the accuracy redesign (centred
slips, a least-squares clock offset and a two-chain first path) added the AR findings, and the
review of the detection check, the SFD confirm guard, the carrier and STS referral, the single
rounding and the drift-following rake weights added the RR findings. Every
finding below was fixed in the architecture or the specification, and the fix column gives the
design as built. The table gives each failing case, its severity, the fix and the test or run
that covers it. Every finding has its test. The tests run in CI (``make ci``), apart from the
target run, the figure and payload runs and the slip-pair frames of ``make target`` (NVU-1 Test
Plan, sections 7.6 and 7.7). The outcomes are those of ``bash .ci/run`` on commit ``edbebb9``
and of ``make target`` on commit ``fd416c5``, whose RTL is older, unless the row names another
commit. A figure of ``make target`` is therefore one of the older RTL. A test that fails is listed
in ``dv/tests/known_issues.list``, and its row says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - At +20 ppm with 48 accumulated symbols of N = 508 the first path sits at the mean drift
       residual, about 0.24 sample away from a single residual, so one residual misplaced the
       timestamp by about 490 ps. A slip inside the window split the pulse.
     - The drift term ``cfo_drift_rx`` moves the first path from the mean time of the
       accumulated samples to the RMARKER at the fitted clock offset, with the whole slips in
       between counted exactly. Slips are centred on the residual range of the template
       (AR-4), so a slip inside the window leaves a sawtooth of one sample, never a split pulse.
     - ``e2e_slip_*`` (+40 and -40 ppm in every symbol length, slips inside the accumulation,
       RX_TS against the truth) pass. ``e2e_target_summary`` (bias and RMS over uniform +/-40
       ppm, 400 frames) gives +0.6 ps bias and 26.9 ps RMS, both met. 3 of the 16 shards
       ``e2e_target_*`` fail on the bench's RMARKER bound and are known issues. The bound is the
       bench's own, because the specifications bound neither the coarse slot against the path nor
       the residual at the RMARKER (NVU-1 Test Plan, section 7.2).
   * - DR-2
     - high
     - The drift smears the accumulated pulse by up to 0.85 sample at 40 ppm, moving a
       threshold-crossing estimate by up to 232 ps.
     - The first path is refined against the pulse smeared by the reported span.
     - ``e2e_target_summary`` (bias per 10-ppm bin from -40 to +40 ppm against 20 ps): -6.3 to
       +7.8 ps, met. The noise-free sweeps of AR-2 hold the remaining deviation over the offset.
   * - DR-3
     - high
     - Slips reached only the CIR and STS units, so a long preamble at 40 ppm left the SFD
       window and the RMARKER was off by a sample.
     - Slips go to every unit that holds sample timing with matched delay.
     - ``e2e_long_n124_p4096_pos40``, ``e2e_long_n62_p4096_neg40`` (4,096 symbols at 40 ppm),
       ``e2e_slip_*`` (RMARKER and RX_TS on frames with slips). Pass.
   * - DR-4
     - high
     - The demodulator had no timing or carrier tracking over long payloads.
     - Slips move the rake fingers and the carrier loop stays closed for the whole frame.
     - ``data_dr4_p40``, ``data_dr4_m40`` (1,023 octets at 6.8 Mb/s, +40 and -40 ppm, NCO_INIT = 0,
       9.0 dB per-sample SNR at which the float reference decodes without error),
       ``data_dr4_r272_p40`` (27.2 Mb/s at +40 ppm), ``cfo_unit_data_slips``. All pass. No test
       sends 1,023 octets at 27.2 Mb/s and -40 ppm. Slips keep the residual within half a sample
       of the middle of the template's range for the whole frame, so the fingers stay within
       about half a sample of the signal.
   * - DR-5
     - high
     - The despreader could read the banks while a resumed or restarted accumulation wrote them.
     - Despreading starts after SFD confirmation and the drain. A new accumulation waits for an
       idle despreader.
     - ``cir_mixed_*`` (a false preamble end resumed two symbols later, restart requests during
       despreading wait for the idle despreader), ``cir_abort_n124``, and the assertion
       ``a_dsp_drained`` of ``nvu_cir_chk`` (no bank access or pending sample while the
       despreader runs) in every test. Pass. The ``cir_banks`` proof starts its read-back only
       from drained banks, so it covers the bank arbitration and not the drain itself.
   * - DR-6
     - high
     - The first-path unit read the published buffer, which was published only after it
       finished.
     - ``nvu_fp`` reads the working buffer named by the despreader's done. Publishing switches
       only the host's window.
     - ``cir_mixed_*`` (working buffer named by done, publish on ``fp_done``),
       ``e2e_back2back_n124`` (back-to-back frames with different delays, each timestamp
       checked), ``e2e_cir_live_n124``. Pass.
   * - DR-7
     - high
     - Without STS the SFD was confirmed after the RMARKER, so the first PHR symbols were lost.
     - Frame timing is committed from the first S-1 SFD symbols and confirmed by the last.
     - ``e2e_sfd_fail_n124``, ``e2e_sfd_fail_n62_s16`` (a wrong last SFD symbol cancels the
       frame), ``data_dr7_no_sts`` (a frame without STS with payload in each of the eight
       preamble modes, and a cancelled frame that decodes no PHR), ``e2e_sfd_last_*`` (a last
       SFD symbol of the wrong polarity or sent where the table holds 0 raises SFD_FAIL without
       RX_DONE under the soft and the mismatch rule, with the ports of ``nvu_sfd`` checked by
       ``check_sfd``). All pass. With projections inverted against the template the soft rule
       commits three symbols off the SFD and confirms on the sign of an element-0 symbol, and the
       frame is reported good with RX_TS three symbols off, flagged only by ATTACK when it carries
       an STS. The earlier offset tracker gave such frames with 31-chip codes at 30 dB
       (``e2e_figures_n124`` on ``7825f27``). None was seen in the 31-chip figure and payload runs
       on ``fd416c5``, and ``sfd_inverted_commit`` keeps the commit in the model, where it fails
       (known issue).
   * - DR-8
     - high
     - PDoA at the leading-edge tap gave about 5.3 degrees RMS.
     - PDoA uses both chains' complex amplitudes at the refined first path.
     - ``e2e_target_summary`` (PDoA RMS against 3 degrees): 2.24 degrees, met. PDOA is
       bit-exact with the model on both chains in every frame of the run.
   * - DR-9
     - medium
     - A preamble-only frequency estimate cannot reach 0.1 ppm in short modes.
     - The carrier loop runs through the whole frame, and CFO_PPM, latched at frame end, is the
       least-squares slope of the carrier phase over the preamble, SFD and STS updates (AR-1).
     - ``e2e_target_summary`` (CFO_PPM RMS against 0.1 ppm in the default mode): 0.080 ppm on
       ``fd416c5``, met, after 0.121 ppm on ``7065cfc``. On ``7065cfc`` the 38 frames whose
       strongest path lay more than half a sample outside the STS slot taps gave 81 % of the
       squared error, because their partial sums carry almost no signal yet steer the loop and
       enter the fit at full weight. ``cfo_sts_slot_edge`` reproduces that worst frame in the model
       and fails (known issue).
       The coarse sum takes 12 or 6 DIFF projections over the eight taps around the coarse peak
       with a floor per projection, the first loop updates are wider in the 31-chip modes and the
       fit loads its word after the preamble (NVU-1 Offset Tracker Specification, sections 5.2 and
       6.5). The figures of the other symbol lengths come from ``e2e_figures_n62``,
       ``e2e_figures_n124`` and ``e2e_figures_n254``. On ``fd416c5`` ``e2e_figures_n62`` receives
       all 20 frames with a clock-offset RMS of 0.012 ppm, and the runs at N = 124 and 254 each
       lose one frame and stop before their figures (known issues). ``e2e_lost_n124_target17`` and
       ``e2e_lost_n254_target18`` trace those frames and find every stage equal to the bit-exact
       model: a coarse word 25.6 ppm off, because the path lies half outside the DIFF taps, and a
       detection on noise 22 slots from the path. The model figures of every
       mode are given in the NVU-1 Offset Tracker Specification, section 7.1, and
       ``cfo_pull_in_model`` checks the pull-in limit of that section in the float model, which is
       missed at N = 62 only (known issue). ``e2e_pullin_n62_pos40``, ``e2e_pullin_n124_pos40`` and
       ``e2e_pullin_n124_neg40`` hold the loop word at the SFD within 1 ppm at +-40 ppm in the
       RTL, and ``e2e_pullin_n62_neg40`` ends 1.49 ppm off (known issue).
   * - DR-10
     - medium
     - A short frame published a new CIR while the host was still reading the previous one.
     - The results hold bit stops later frames from latching or publishing.
     - ``e2e_cir_hold_n124``, ``e2e_cir_live_n124``, ``host_result_set``, ``host_hold_sweep``.
       Pass.
   * - DR-11
     - medium
     - A +6 dB AGC step left the CFAR noise estimate 6 dB low and caused false detections.
     - The noise estimate is rescaled by the known step and one clean round is required after a
       step with the estimate valid. The first clean round of a run is tested against its own sum.
     - ``rx_agc_noise_p0``, ``rx_agc_noise_p1`` (steps without a preamble),
       ``rx_agc_preamble_p0``, ``rx_agc_preamble_p1``. Pass.
   * - DR-12
     - medium
     - An auto re-arm copied a half-written register set.
     - A commit bit copies the whole shadow set. Start and re-arm use the committed set.
     - ``top_commit_rearm`` (COMMIT from three cycles before the copy to two after it).
       Pass.
   * - DR-13
     - medium
     - Unused low bits of the delayed time made the TX timestamp differ from the schedule.
     - Bits [6:0] of the delayed time are read-only zero.
     - ``top_tx_ts``, ``top_tx_pulse_*`` (exact TX timestamps over random schedules),
       ``e2e_wrap_n124`` (TX_TS and RX_TS across the 40-bit wrap, with the time counter
       preloaded by the bench). Pass.
   * - DR-14
     - medium
     - The leading-edge search read the result RAM tap by tap through the host's port.
     - Peak and noise come from the despreader stream and a tap window is captured in flops.
     - ``e2e_*`` (FP_INDEX bit-exact against the first-path model on the CIRs read back), the
       assertion of ``nvu_fp_chk`` that ``fp_done`` comes exactly at the fixed latency, and
       ``e2e_back2back_n124`` (CIR reads while the next frame is processed). Pass, apart from
       the known issues of the end-to-end accuracy runs, none of which is a first-path mismatch.
   * - SR-1
     - high
     - The STS frame counter rule was open. A receiver that missed one frame generated the
       wrong keystream for every later frame, and busy writes could not repair it.
     - The counter is the committed field STS_FRAME, loaded at every start and re-arm and never
       advanced by the hardware.
     - ``sts_frame_counter`` (frames F, F+2 and F+4 keep an honest STS after F+1 is lost and F+3
       fails its SFD). Passes.
   * - SR-2
     - high
     - A forged frame with random STS polarities gave a noise-only STS CIR whose random first
       path agreed with the preamble in about 8% of frames.
     - An STS first path that is missing, whose peak is below five STS noise floors or below
       STS_CFG.PNR times the level of its five smaller sidelobe taps (a nonzero multiple of eight
       taps away) above that floor, or that lies beyond the margin counts as disagreement. A
       forged STS puts random copies of the channel on those taps. The attack flag is set and
       STS_VALID stays clear, so the STS timestamp is not used. The earlier rule on all seven
       sidelobe taps failed a weak genuine STS on thermal noise (slice frame ``target26``).
     - ``sts_forged`` (six frames with a wrong key), ``sts_forged_p124`` (four at 124.8 MHz),
       ``sts_early_preamble`` (an attacker's preamble six samples early and six samples late).
       All three pass: every forged and shifted frame raises ATTACK with STS_VALID clear, and the
       aligned frame is trusted. The model test
       ``test_sts_trust`` gives the genuine and forged rates per segment count and PRF (NVU-1
       First-Path Unit Specification, section 5.2), and ``e2e_target_slice`` and
       ``e2e_target_slice_soft`` fail any genuine frame with ATTACK (``check_e2e --no-attack``).
       No frame of the 400-frame target run raised ATTACK.
   * - SR-3
     - high
     - The STS and preamble CIRs cover different parts of the drift ramp, so an honest frame at
       40 ppm showed up to half a sample of disagreement.
     - ``nvu_cfo`` reports a separate STS mean residual and both first paths are referred to the
       RMARKER with their own residuals before the margin compare.
     - ``sts_drift_40ppm`` (two frames each at +40 and -40 ppm, N = 62, two segments, default
       margin) and ``sts_slip_40ppm``; ``cfo_res_sts`` is also modelled in
       ``dv/model/nvu_model/cfo.py`` (mean rule, self-tested). Both tests pass.
   * - SR-4
     - medium
     - The smear span was drift rate times accumulation length, which ignores slips and reached
       83 samples at 4,096 symbols.
     - The span is measured on the residual after slips.
     - ``e2e_long_*`` (1,024 and 4,096 symbols at 40 ppm, RX_TS against the truth with the
       template from the span after slips), span rule self-tested in ``test_cfo.py``. Pass.
   * - SR-5
     - medium
     - Results hold could pair one frame's timestamps with the previous frame's statistics and
       drop the current frame's own statistics.
     - One numbered result set per operation with valid flags. Hold blocks new sets but lets the
       owning operation complete its own.
     - ``host_result_set``, ``host_hold_sweep``, ``host_rx_hold_sweep``. Pass.
   * - SR-6
     - high
     - A slip that takes effect at a cycle boundary sends lane 7 of one cycle and lane 0 of the
       next to one entry while the first read-modify-write is in flight, losing a sample.
     - The bank pipeline forwards the in-flight sum to a back-to-back access of one entry.
     - ``cir_hazard_n62``, ``cir_hazard_n508`` (slip at lane 0), the ``cir_banks`` proof
       (bounded at 11 steps). Pass.
   * - AR-1
     - high
     - A least-squares fit of the frame's carrier phase with one intercept: the STS partial sums
       carry the channel phase at the STS tap, uniform over a full turn, so the fit sees a phase
       step between sources and gives 0.34 to 0.43 ppm RMS, worse than the loop word.
     - One slope with a separate intercept per source (preamble and SFD projections, STS partial
       sums). SFD projections enter with the polarity removed by the decision, and blocks
       without signal are dropped.
     - ``e2e_sts_phase_n508`` (channel phase of 0.45, -0.45 and 0.5 turn at the STS tap, CFO_PPM
       within 0.1 ppm in each frame), ``cfo_unit_fit`` (STS partial sums 0.45 and 0.3 turn from
       the template's phase, fit equal to the bit-exact model), model test ``test_fit`` (one
       intercept against one per source) pass. ``e2e_target_summary`` (clock-offset RMS with one
       STS segment) gives 0.080 ppm against 0.1 ppm, met, after 0.121 ppm on ``7065cfc`` before
       the fit load. The STS source of the frames whose path lies outside the slot taps carries
       noise only but enters the fit at the weight of a clean block, which ``cfo_sts_slot_edge``
       reproduces in the model (known issue, NVU-1 Offset Tracker Specification, section 7.1).
   * - AR-2
     - high
     - The symbol that ends the preamble is an SFD symbol of weight 0 or -1. Counted at +1 in the
       mean residual and the smear histogram while it enters the CIR with its weight, it moves
       the mean by about 2r/n, 20 ps (0 element) to 42 ps (-1 element) at 40 ppm with 48
       symbols, the measured 0.8 ps per ppm.
     - Every accumulated symbol enters the mean residual and the histogram with its CIR weight.
     - ``e2e_sweep_n508_f1``, ``_f4``, ``_f7`` (60 dB PNR, -40 to +40 ppm, three fractional
       delays, preamble end on a 0 and on a -1 element, error within 5 ps of 0 ppm) fail and are
       known issues: the error moves 0.0 to 15.7 ps from 0 ppm, through the rounding of the drift
       term and of the first-path fraction and the span bins of the fraction table, not through
       the symbol weights. ``e2e_target_summary`` (bias per 10-ppm bin) meets 20 ps in every bin.
   * - AR-3
     - high
     - A two-chain fraction with each chain's own lobe tap: with the path at tap 20.5 the chains
       pick taps 20 and 21 in about 1.4 % of frames, the combined ratio cancels and the error is
       half a sample (1,001 ps), about 118 ps RMS from those frames, and the first path can pass
       the peak.
     - One lobe tap, edge and peak from the combined magnitude of both chains, each chain
       projected onto its own phase at that common tap after one common scaling shift, and the
       projections summed (NVU-1 First-Path Unit Specification, sections 3.4 to 3.6).
     - ``e2e_half_sample_n508`` (path half a sample past a tap at antenna 0, antenna 1 up to
       0.033 sample either side, RX_TS within 40 ps, both chains read back and FP_INDEX bit-exact
       with the model), ``e2e_back2back_n124`` (both chains read back in every frame), the
       assertion of ``nvu_fp_chk`` that the first path never passes the combined peak, model
       test ``test_fp`` (two chains against one, no first path past the lobe or the peak). All
       pass.
   * - AR-4
     - medium
     - Centred thresholds without hysteresis: at +0.3 ppm a 4,096-symbol preamble reaches +0.5,
       slips to -0.5, and a loop word dipping below zero triggers the opposite slip within 64
       cycles, repeatedly.
     - Hysteresis on the thresholds, with the span allowing for the margin. The slips are centred
       on the middle of the residual range of the symbols that the SFD template holds, not on
       the residual at the accumulation start, which the float model showed to lose more frames
       (NVU-1 Offset Tracker Specification, section 7.3).
     - ``e2e_slip_pairs_n508_zero``, ``e2e_slip_pairs_n508_pos03``, ``e2e_slip_pairs_n508_neg03``
       (4,096 symbols, slips traced, no slip pair) in ``make target``, ``e2e_sfd_slip_edge_pos40``,
       ``e2e_sfd_slip_edge_neg40`` (SFD where the drift sits at the centred and at the
       whole-sample threshold), the assertion ``a_slip_pair`` of ``nvu_cfo_chk``. The edge tests
       pass. The slip-pair frames passed on ``4a5bc8f``. On ``7065cfc`` their simulations passed
       and their post-checks failed in the end-to-end drift-term check, which then counted slips
       inside accumulations longer than the template. That check was restricted in ``51999b4``,
       and the same post-checks pass on the same outputs. On ``1d55f23``, whose RTL is the
       earlier RTL of ``fd416c5``, all three pass with 0 slips, 1 SKIP and 1 REPEAT and no slip pair.
   * - AR-5
     - medium
     - Receive timestamps at the midpoint of the antennas and transmit timestamps at antenna 0:
       each two-way-ranging leg is off by (d/2) sin(theta)/c, 27 ps at 60 degrees, which depends
       on the angle so no antenna delay absorbs it. A bench with per-antenna phase only cannot
       see it.
     - The first path is referred to antenna 0 through the measured PDoA and the weight of chain
       1 in the combined fraction (NVU-1 First-Path Unit Specification, section 4.2). The bench's
       channel gives each antenna the delay that its phase implies, and the truth is taken at
       antenna 0.
     - ``e2e_twr_angle_n508`` (five exchanges up to 60 degrees at both ends, each RX_TS within
       20 ps and the round trip within 40 ps of broadside) passes. ``e2e_target_summary`` (angles
       of arrival within +-60 degrees, truth at antenna 0) meets the first-path figures. The
       referral holds for a carrier of 13 times the sample rate only (NVU-1 First-Path Unit
       Specification, section 4.2).
   * - RR-1
     - high
     - A noise detection just before the real preamble gives the right coarse word from the real
       path, but the template builds the path up to 16 taps from the window centre. A check that
       only asks whether a path shows passes, and the CIR start, noise floor and first-path window
       are placed from the false peak, so a weak first path can be missed and a late timestamp
       reported as good.
     - The detection check of ``nvu_sfd`` (NVU-1 SFD Unit Specification, sections 5.4 to 5.6) runs
       after DET_CFG.SYMS template symbols (default 7) and looks once more at twice that before it
       abandons. It finds a path when the strongest pair of adjacent template taps holds at least
       DET_CFG.FACTOR (default 16.375) times either of two noise figures of one template tap and one
       aligned group of four taps holds at most a quarter of the pair. One noise figure is taken
       from the scatter of the windows about their mean, in which every path that stays in place
       cancels, so the other paths of a multipath channel do not count as noise. The other is the
       mean power of the other 30 taps, which the SFD symbols that enter the template of a short
       preamble do not raise. The quiet group turns away a template of the steady code sidelobes of
       a path just outside the window, which the scatter also cancels, because the sidelobes fill
       every group, while paths within about 16 samples of each other leave a group at one end of
       the window clear. A path within one code slot of the window centre passes, a path elsewhere
       re-centres the frame through ``sfd_restart`` (coarse timing from the template peak, NCO word
       kept, template, CIR, slips, residuals and fit restarted), and no path abandons it. DET_STAT
       counts re-centres and abandons.
     - ``e2e_decoy_n62`` and ``e2e_decoy_n508`` (a false detection on three rounds of the code
       ending 1 to 16 slots before the real preamble, every frame received within one sample of
       the truth or failed), ``paths_held_*`` and ``paths_loop_*`` (a three-path channel with the
       strongest path between two taps, every N) and ``paths_comparable_a_n124``,
       ``paths_comparable_b_n124`` and ``paths_comparable_c_n508`` (three and four comparable
       paths whose other paths hold more power than the strongest, every frame received without an
       abandon and the SFD ports against the tracker model) pass on ``9855e99``. On the same
       commit ``range_short_n62_p32_s12`` (a 32-symbol preamble at N = 62) receives hunt12, whose
       first look holds two SFD symbols and passes by the other taps alone, and fails as a listed
       known issue for the payloads of two other frames. ``paths_comparable_six_n124``,
       ``paths_comparable_seven_n508`` and ``paths_many_*`` (six, seven and 5 to 7 comparable
       paths) fail with the former share floor and pass on ``cb49a26``. The model study
       ``sfd_det_check.py`` at the defaults finds a path in 16 of 16,000 forced noise detections
       at either look, where the scatter adds none from FACTOR 127 up, and misses it in 1 of 7,915
       line-of-sight and 2 of 7,921 multipath genuine detections at 30 dB PNR and in 4 of 25,715
       detections on channels of two to seven comparable paths, all seven with the coarse word
       80 to 164 ppm off. Its decoys at N = 124, a line of sight 20 dB above that noise with the
       window ending before it, find a path in 275 of 499 (72 centred), which no rule on the
       template separates from a weak line of sight (README, known issues). Of 1,981
       short-preamble detections at N = 62 it misses 397, all with three or four SFD symbols in
       the first look, where the template holds a net path of 2 windows of 7 and the other-taps
       test loses about 40 %. On ``9855e99`` ``paths_random_n254`` passes and ``paths_random_*``
       at N = 62, 124 and 508 fail as listed known issues, in which the RMARKER of one or two
       channels lies 5.7 to 11.4 samples before the strongest path (NVU-1 SFD Unit Specification,
       section 5.4) with RX_TS within one unit.
   * - RR-2
     - high
     - A false detection two symbols before the preamble timeout: the check runs past the
       timeout. Tested only while hunting, the timeout leaves the receiver hunting for ever after
       the abandon; tested in every state, it kills a genuine detection just before it. An abort
       one cycle before a resume leaves ``nvu_acq`` hunting while ``nvu_seq`` is idle.
     - The abandon is a request to ``nvu_seq``, which alone returns the units to the search, with
       the priority abort, timeout, abandon. The timeout's expiry is latched in every state,
       ignored while the check is pending, cleared by a passed check, and fails the reception at
       once if latched when the check fails (NVU-1 Frame Sequencer Specification).
     - ``e2e_decoy_pto_n124`` (timeout expiring from four symbols before to six after a false
       detection with nothing after it), ``e2e_pto_next_n124`` (no preamble, then a received
       frame) and ``e2e_abort_sweep_n62`` (a host abort in each of the 480 cycles after the
       DETECT interrupt of a false detection) pass. The proofs ``seq_abort`` (unbounded, with the
       abandon) and ``seq_pto`` (unbounded, PTO below 8) pass. The sweep does not observe the
       abandon cycle itself, so that it covers every cycle of the abandon is not shown.
   * - RR-3
     - high
     - The soft confirm on the last SFD element: a table ending in 0 never confirms, a table
       ending in two equal elements confirms a commit one symbol early, and a fixed fraction of
       the template energy fails genuine frames.
     - The confirm rests on the last nonzero element, s_h y_h of at least 0.125 of the commit
       energy, the preamble symbol before the SFD projecting at least 0.25 of it, and the soft
       correlation at the commit at least two symbol energies above the alignments one symbol
       early and late (NVU-1 SFD Unit Specification, section 7.2). The preamble-symbol test is
       an addition to the architecture: without it 102 of 2,000 model frames turned against the
       template confirmed three symbols early, and with a sign test only the stored N = 124 case
       still confirmed three symbols late. The table rules are in section 7.4.
     - ``sfd_inverted_commit`` (stored cases), ``e2e_sfd_guard_zero_n62``, ``_n124``,
       ``e2e_sfd_guard_pair_n62``, ``_n124`` (tables ending in 0 and in two equal elements,
       commits pushed one symbol early and late), ``e2e_sfd_halfturn_n62``, ``_n124`` (loop half
       a turn off), the model tests of ``test_sfd.py`` and the assertion ``a_confirm_guard``.
   * - RR-4
     - high
     - Rake weights renewed once per block: at 6.8 Mb/s and +40 ppm the path drifts almost a
       sample over an RS block, the live residual alone leaves the template's own mean residual
       as a standing loss, and a slip during a weight computation applies the weights one finger
       off.
     - ``nvu_dem`` renews the finger weights from the template interpolated at
       ``cfo_res_live - cfo_res_tpl`` whenever that has moved by 1/8 sample, forms each renewal
       for the slip counts q - 1, q and q + 1, and applies the set whose tag matches the count of
       the symbol (NVU-1 Demodulator Specification, section 4).
     - ``dec_renew`` (every renewal and weight against the bench's own implementation), the
       ``data_*`` tests, ``e2e_payload_n124`` in ``make target``, and the implementation-loss
       study ``dem_impl_loss.py``: 0.72 dB from the float rake at N = 124 and 2.66 dB at N = 254
       at 10 % PHR failures, against the 1 dB asked (section 6 of the README).
   * - RR-5
     - high
     - The STS CIR lies later in the frame than the preamble CIR, so its path sits at another
       mean residual (0.25 sample apart at +10 ppm, N = 254, one segment). With one residual per
       frame the STS timestamp is 500 to 610 ps off and the agreement sees 15 to 18 cm on an
       honest frame.
     - ``nvu_cfo`` keeps a weighted mean residual and a smear width for each accumulation, the
       STS first path is refined with the STS width from both chains and referred to antenna 0
       like the preamble's, STS_TS takes its own drift term, and ``nvu_seq`` compares the two
       drift-corrected, referred arrival times against STS_CFG.MARGIN (NVU-1 Ranging Results
       Specification, section 5).
     - ``sts_truth_s1_n254``, ``_s2_n124``, ``_s4_n508`` (STS_TS and RX_TS within one sample of
       the truth at +40, -40 and 0 ppm), ``sts_angle_c13`` and ``sts_angle_c16`` (+-40 ppm,
       +-60 degrees, MARGIN 8, STS_VALID and no ATTACK), ``sts_forged``, ``sts_forged_p124``,
       ``sts_early_preamble`` and the model tests ``test_cfo`` (the STS drift at +10 ppm, N = 254)
       and ``test_sts_trust`` (no genuine failure in 3,000 frames per segment count). A slip
       inside the STS splits the STS smear, which moves the noise-free STS_TS by up to 51 ps
       (``sts_smear_sweep.py``, section 6 of the README).
   * - RR-6
     - high
     - A preamble already on the air when the hunt starts (a delayed receive placed on an expected
       frame) sets E from its own first round, which then cannot pass, so the detection comes a
       round late. At N = 62 with 32 symbols and M = 4 the template then starts on the SFD and the
       frame ends by SFDTO (preamble 0.4 to 2.3 symbols into the hunt, 3 of 3 lost).
     - The first clean round of a run is tested against its own sum and can open the pair (NVU-1
       Receive Front-End Specification, section 3.5). The same section gives the preamble length
       that a round length M needs, and M = 8 remains too long for 32 symbols at N = 62.
     - ``range_hunt_*`` (N = 62 to 508, M = 4, 8 and 16, preamble 0 to 2 symbols into the hunt),
       ``test_acq``, ``range_short_n62_p32``. ``range_short_n62_p32_m8`` is a listed known issue
       (README section 6).
   * - RR-7
     - high
     - After a short preamble the carrier loop is still in its first gears when the PHR starts.
       The data phase reaches the loop 125 to 350 cycles late, where those gears are unstable: in
       32-symbol frames at N = 62 and 0 ppm the data phase error grows until the BPSK decision
       slips half a turn (8 of 21 frames lost by PAY_ERR, CFO_PPM up to 5.8 ppm off).
     - Every data-phase update takes the fixed shifts sp = 3 and si = 7, whatever KP and KI,
       because smaller legal shifts are unstable at that delay too (NVU-1 Offset Tracker
       Specification, sections 3 and 6.3).
     - ``range_short_n62_*``, the 24 tests of ``short.list`` (N = 62 and 124, PSR 32 to 48, -40 to
       +40 ppm), ``data_loop_*`` (every data-phase load against the loop model), ``gains_*``
       and ``data_loop_gains_*`` (KP and KI of 2 and 4, 2 and 5, 2 and 6, 3 and 5, 6 and 12, 15 and 15 at every N), ``test_cfo``,
       ``test_cfo_data_loop``. ``range_short_n62_p32_s12`` and ``range_short_n62_p64_s16`` are listed known issues
       (README section 6).
   * - RR-8
     - high
     - The first gears of projection blocks and STS partial sums followed KP and KI, so KI = 4 gave
       an integral shift of 0 in gear 0 and KP = 2 a proportional shift of 0. At N = 254 and 508
       the block angles grew through those gears and no SFD was committed (4 of 36 frames at
       KI = 4 lost). A last gear with sp = KP and si = KI is also undamped at the delay of its
       source for 78 of the 168 legal pairs, and a slow last gear reached after sixteen updates
       lets the phase pass a quarter turn over a long preamble.
     - Blocks and STS partial sums climb a ladder of gears from the shifts 1 and 3, one and two
       shifts more per gear, each gear twice as long as the one before, up to si = KI and
       sp = min(KP, KI - 2) (NVU-1 Offset Tracker Specification, sections 3 and 6.3).
     - ``gears_ki4_n508_r68``, ``gears_ki4_n254_r272`` (KI 4 with KP 2, 8, 11 and 15, lost
       frames before the mend), ``gears_corners_*``, ``gears_long_*`` (512 to 4,096 symbols up the
       ladder), ``gears_fields_n508``, every NCO load replayed against the loop model, and the
       model tests ``test_cfo_gear_loop`` (every reachable gear stable at the delay of its source,
       no legal pair past a quarter turn over 4,096 symbols) and ``test_cfo``.
