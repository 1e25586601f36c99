..
   ===========================================================================
   known_issues.rst : open failures, misses and features not yet built
   ===========================================================================

=============
Known issues
=============

1. Findings that hold a release
===============================

No finding holds release 1.0. The soft bits' variance carries the leakage
of the sample-clock offset (specification, section 4.4), and the coverage
build's draw of ``top_drift``, which left confidently wrong soft bits
without it, passes. None of the failures, limits and weaknesses below
passes corrupted data unflagged or stops the block.

2. Failing tests and missed targets
===================================

The tests below fail at this commit. A listed run stays in ``make test``
and is reported as a known failure (``dv/tests/known_fail.list``, and
``dv/tests/known_fail_coverage.list`` for the coverage build), which name
the failing seeds and the failure that each is listed for. A listed run
that fails in any other way fails its target, so every other check of the
scoreboard, soft-bit confidence and symbol accounting among them, still
holds on these runs.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``det_stats_echo``, seed 2
     - At 10 dB SNR over one echo within the prefix, 200 of 200 preambles
       are found on seeds 1 to 10 with no report in the noise slots, which
       meets the requirement. Seed 2 reports the strongest path's end one
       sample late once, against section 5.2's exact sample for an arrival
       on a sample. The draw has a first path 199 samples ahead at
       -6.3 dB, whose pair correlation of 210 lies below the first-path
       floor of 256, so the strongest path is reported. The first path's
       pair starts inside the strongest path's last segment with 9 dB more
       power than its sync and takes over the sign decisions of the tail
       half. In the last period \|tail\|^2 falls to a third at the
       strongest path's last sample and by a quarter one sample later, so M
       is 382 there against 538, and the period sum peaks one sample late
       (1,803 against 1,698). The periods before peak on the exact sample.
       The model's period sums equal the design's at every sample of the
       draw, so the design follows the steps of section 5.2, and those
       steps miss the section's own timing rule here. The same draw peaks
       on the exact sample without the first path's pair, and without the
       first path. In the model's peaks of seeds 1 to 20 (4,000 draws) no
       other draw with its paths 8 to 249 samples apart has its last peak
       one sample off while the peak of the period before is exact.
   * - ``det_first_path_rule``
     - The first-path band of section 5.2 is missed near the strongest path.
       A first path 6 dB down at 15 dB SNR, 8 to 64 samples ahead, gives a
       pair correlation below the first-path floor and is reported on the
       strongest path in 53 of 72 draws, and at 255 ahead in 1 of 12
       (DR-26). Seeds 1 to 3 fail 18 of 92 draws each. The floor keeps the
       false first paths near one in 10^5 preambles, as section 5.2
       requires, and three designs of the first-path search were built.
   * - ``top_drift_short``
     - Forty-eight superframes of N_data 1 at +20 ppm. One CE window lies
       1.26 samples from the true arrival against the test's limit of 1.25.
       The equalizer's rate starts at 0 after an acquisition and converges
       over several superframes, and the offset that builds up meanwhile is
       pulled back by the sync correction (section 5.10) at a gain of 1/4
       only. A gain of 1/2 passes this test but moves the windows after a
       single sync two samples off.
   * - ``top_drift_short2_draw``, and ``top_drift_short2`` in the coverage
       build
     - The same scenario at -20 ppm with one echo at 46 samples, on the
       coverage build's draw. One CE window lies 1.29 samples from the true
       arrival.
   * - ``est_acquire`` in the coverage build
     - On the coverage build's draw the estimate of the first lock at
       eps = -4.300, -20 ppm, three paths, 10.3 dB image rejection and
       40 dB SNR is rejected by the branch check of section 6.5, in design
       and model alike, and the first lock fails. The paths put a -25 dB
       notch on tones -557 and -558, inside the inner group, which lies
       21.6 dB below the mean bin and 11.2 dB below the deeper group. The
       estimate itself is right (-4.2999). ``est_branch_notch`` holds the
       draw and passes, because the model rejects it too (weakness "Branch
       check under multipath").
   * - ``top_sync_step_m3_draw``, and ``top_sync_step_m3`` in the coverage
       build
     - The coverage build's draw, repeated in ``make test`` by the draw
       test. The model's r / 2 sigma_n^2 of superframe 5 lies 1.9e-4 above
       the smoothing bound and the design's sigma_n^2 0.33 % above the
       model's, so the design smooths the CE symbol of superframe 6 and the
       model does not. Data symbol 2 then leaves 138 LLR magnitudes below
       the model's (noise factor 2.69 against 4.02, 2.68 in the model's
       smoothed run). Section 5.7 allows either choice within its band,
       and the model applies no band unless a test sets one (weakness
       "Smoothing choice at its bound").
   * - ``top_sync_equal_paths`` seed 6
     - Every sync is reported once and every slot lies where the model places
       it. Over two paths of equal level 143 samples apart, pilot k = -210 of
       superframe 4 lies in a deep fade. Its channel estimate is 84 store LSB
       in magnitude in the design and 98 in the model, with sigma_n of 200 LSB.
       The two estimates lie 17.5 LSB apart, the largest gap among the 56
       pilots, whose estimates differ by 7.8 LSB rms. The pilot's MMSE gain is
       therefore 0.151 in the design and 0.194 in the model. In the design this
       raises its bias from 0.650 to 0.721, lowers its predicted variance from
       0.313 to 0.256 and lowers its error in data symbol 0 from 1.224 to
       0.953, while the errors of the other 55 pilots sum to within 0.004 of
       each other. E less the bias sum is 0.383 in the design and 0.728 in the
       model, against an E_p of 0.516 and 0.572, so the design's noise factor
       is 1 and the model's 1.27. The symbol then leaves 31 LLR magnitudes
       above the model's tolerance. Given its own Y and H, the equalizer gives
       the pilot's output and bias of section 5.8 to within its LSBs, and the
       model follows the same section on its own estimate (weakness "Noise
       factor at a faded pilot").

3. Requirements and sign-off items not met
==========================================

The items below miss a requirement or a rule of the release's sign-off.

.. list-table:: Items not met
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Cover point not reached
     - ``c_fit_dropped`` (a gain step that lands in the 16 cycles between a
       sync report and the load of its fit, which then loads nothing) is
       reached by no test. It is listed in
       ``dv/tests/known_fail_coverage.list``.
   * - Time of a CI run
     - The requirements aim at half an hour for the whole CI run.
       Clean-clone runs of ``.ci/run`` on eight cores took 20 min 46 s on
       065056b alone, 48 min 28 s on the sources of da708e1 beside a
       ``make pnr`` of every unit, and 32 min 5 s on ee78821 beside two
       other simulation jobs. The time follows the load and speed of the
       machine. In the run on ee78821 the coverage build's Verilator builds
       of the top-level testbench took 309 to 350 s, against 763 to 988 s
       before long generated functions were split.
   * - Review of the changed sections
     - The fixes of section 7 of the design review record changed the
       soft bits' variance, the coarse offset's statement, the smoothing
       beside the DC guard, the estimator's checks, the slip test and the
       configuration kept by superframe. They were found and
       checked by tests, and no review by reviewers outside that work was
       held for the changed sections.
   * - Register flush branches
     - Flush branches that repeat a block's reset assignments were folded
       into one clear in the estimator's noise ratio only. The other blocks
       keep theirs, because their layouts are signed off on their present
       text.

4. Limits of operation
======================

The limits below are stated in the specification and hold by design.

.. list-table:: Limits of operation
   :header-rows: 1
   :widths: 25 75

   * - Limit
     - Reason
   * - First superframe after a reset
     - The first CE symbol stored after a reset is not smoothed (section
       5.7), so its estimate carries the full noise of the CE symbol. The
       model's 1024-QAM EVM at 32 dB SNR is then -31.6 dB against -33.5 dB
       smoothed (``model_self``).
   * - First-path timing
     - A path ahead of the strongest is taken only when its pair
       correlation reaches 256 and 10 times the floor measured over the
       last period (section 5.2), which keeps false first paths near one in
       10^5 preambles at 10 dB SNR. At 15 dB a first path 6 dB down then
       gives too small a correlation and is not taken (DR-26). A first path
       that is not taken leaves the windows on the strongest path, and the
       back-off of 16 samples covers a first path up to 16 samples ahead.
   * - Tones near DC
     - Every data tone within ``DC_GUARD`` (4 after reset) of the tone
       nearest -eps_hat leaves erased, at most 9 of the 1,064 data tones,
       and the data tones at distance ``DC_GUARD`` + 1 take twice their LLR
       variance (section 5.9). With the DC estimate of section 5.1 the
       residual DC power at 40 dB SNR is at most 0.26 sigma_n^2 beside the
       guard and 0.18 further out, and inside it up to 12.7, all at
       eps = 0.330. At 10 dB the figures are 0.31, 0.21 and 13.9, at
       eps = -0.300 (``top_dc_sweep`` and ``top_dc_sweep_bpsk``, seeds 1 to
       10).
   * - Tones beside the DC guard
     - The smoothing band stops two tones inside the DC guard (section
       5.7), so with ``DC_GUARD`` of 2 or more every data tone outside the
       guard takes the 5-tap filter. Only the DC gap's own edge tones (±1,
       ±2) keep the one-sided and (1 2 1) / 4 filters. The 1024-QAM EVM of
       the data tones within 8 of the guard's centre, outside the guard,
       lies at most 0.82 dB above the band's over the 30 offsets of
       ``top_dc_sweep`` (seeds 1 to 10, 0.83 dB in the model), at
       eps = 0.330, where the data symbols' own DC residual averages 0.16
       sigma_n^2 over those tones. The margin to the test's 1 dB is 0.18 dB.
   * - Soft-bit weight
     - The soft bits' variance takes the channel estimate's share at the
       equalized point's power and the noise factor's excess at 23/8
       (section 4.4), which covers the corner points of 1024-QAM under an
       error that is fixed per tone. On a clean 1024-QAM channel at 40 dB
       the mean LLR magnitude is 0.92 to 0.95 of the former rule's after a
       smoothed CE symbol and 0.90 after an unsmoothed one, and 0.71 to 0.98
       of it under 450 Hz of phase noise (``model_llr_calib``,
       ``top_pn_calib``). The wrong signs then total 0.29 to 0.55 of what
       the magnitudes predict in ``top_evm`` seed 1, so the soft bits are
       pessimistic.
   * - Clip level
     - The corrector flags a sample whose corrected or derotated rail
       saturates (section 5.4). The NCO turns every sample to any phase, so
       the gain must keep the sample's magnitude, not only the converter's
       rails, below full scale, which can take up to 3 dB more back-off.
       ``top_hdr_clip_adc`` seed 2 erases 2 of 64 data symbols at a gain set
       on the rails alone.
   * - Gain steps of the radio
     - The compensation of section 5.1 is exact only when the radio steps
       by exactly 2 in amplitude with its DC offset, as the interface
       specification requires.

5. Weaknesses
=============

The weaknesses below were found by tests, by the designers, by the review
or by reasoning. Where one of them makes a test fail, section 2 names the
test.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Smoothing under phase noise
     - The training pair's two symbols share most of their phase-noise
       interference, so the noise variance from the pair leaves it out,
       while the CE symbol's own interference enters its residual. Under a
       few hundred Hz of phase noise the residual then exceeds twice the
       noise variance and the CE symbol is not smoothed, which cost about
       6 dB of EVM on seed 1 of ``top_slip_midamble`` (334 Hz). The noise
       factor keeps the soft bits calibrated, not the EVM. The mean noise
       factor of the previous superframe could widen the bound.
   * - Slip early in the CE window
     - A slip 64 to 320 samples into the CE window leaves the header's fine
       residual under a quarter sample, so the channel taken across the
       slip is kept and the data leave unerased at -9.4 to -16.9 dB EVM
       (256-QAM at 40 dB). Their noise factor reads 14 to 300, so their soft
       bits keep almost no weight, and none of them is wrong at \|LLR\| 16
       or more (``top_slip_in_ce_sweep``). A header residual bound cannot
       tell these slips from drift, because a slip 64 samples in leaves a
       residual of 0.041 to 0.074 sample, against up to 0.046 of drift
       between CE and header at 20 ppm before the rate converges.
   * - Slip in the header's own window
     - A slip that falls in the header's prefix or window gives up the
       channel as one in the CE window does (section 5.8), because the two
       cannot be told apart, so the superframe's data leave erased
       (``top_slip_in_header``). The channel comes back at the next CE
       symbol, not at a midamble refresh, because a refreshed half would be
       aligned to the channel taken across the slip.
   * - EVM loss with short superframes
     - With N_data of 3 or less every EVM-loss verdict arrives after the next
       sync (section 8), so the receiver enters ACQUIRE on that superframe
       and never returns to SEARCH by this rule. The watchdog still runs.
   * - Gain step in the pair of an acquisition
     - Gain requests are held while the detector is armed. A step raised
       just before the detector arms lands in the pair when it arms less
       than 30 cycles before the pair's first sample (section 7.3). The step
       is compensated on the stream, so the pair keeps one level, but no
       seed of the gain tests lands a step there.
   * - DC estimate kept from the search IIR
     - A report whose DC window holds a step keeps the IIR's estimate in
       SEARCH (section 5.1), not the fit. On a lead-in shorter than the
       IIR's time constant of 4,096 beats it has not converged. Over seeds
       1 to 40 of ``top_gain_search_quiet`` it lies 5.0 to 7.0 codes from
       the offset on five seeds, and the 16-QAM tones within 8 of DC
       equalize at -12.3 to -22.1 dB in that superframe against -23.1 to
       -24.4 dB over the band, in design and model alike, with no sign
       against the bits sent. The next sync report loads the fit. The
       scenario's soft-bit checks are set for 16-QAM, and 1024-QAM was not
       measured.
   * - Search-mode steps in ``top_gain_search``
     - With a converter offset of 20 to 40 codes the detector arms on the
       lead-in and holds every request before the first acquisition, so
       that test no longer steps the gain while searching.
       ``top_gain_search_quiet`` covers it with the offset within 2 codes.
   * - Noise factor spread
     - The factor is taken from 40 to 56 pilots and spreads by 13 to 16 %,
       so with a real excess noise about 6 % of symbols are more than 1 dB
       over-confident (DR-41).
   * - Noise factor at a faded pilot
     - The bias (1 - g)^2 and the predicted variance of a pilot whose
       \|H\|^2 lies near or below sigma_n^2 change quickly with its channel
       estimate, and the estimate of such a tone is mostly noise. In
       ``top_sync_equal_paths`` seed 6 a gap of 0.09 sigma_n between the two
       estimates of a pilot at \|H\|^2 = 0.24 sigma_n^2 moves E less the
       bias sum by 0.35 and E_p by 0.056, and decides whether f leaves 1.
       The fixed-point data path and the double-precision model differ by
       that much on some tones, so a symbol whose factor lies near 1
       because of such a pilot can fail the scoreboard's magnitude check
       while both sides follow section 5.8. Leaving pilots below a gain bound
       out of E, the bias sum and E_p would remove this, but it is a change
       of section 5.8 and has not been tried.
   * - Coarse offset over two near-equal paths
     - Section 5.2 forms the lag-256 sum only from links exactly 256
       samples long. Over two paths of similar level the hold of the peak
       rule keeps the chain on one path, but noise still moves a period's
       peak to the other path now and then. Over ``det_stats_echo`` seeds 1
       to 40 (outside ``make test``, which runs seeds 1 to 10), one of 8,000
       reports lay beyond the 0.25 budget, at 0.273 over an echo 11 samples
       behind at -0.4 dB (seed 33), against 7 beyond it, up to 0.557, before
       the hold. Over ``det_stats_two_path`` seeds 1 to 20 one report at
       10 dB lay at 0.252 over paths 10 samples apart (seed 15). A
       floating-point model of the peak stage, run outside the project over
       400 draws of two paths within 1 dB and 240 to 255 samples apart,
       whose lobes lie 1 to 16 samples apart from one period to the next,
       gave 5 or 6 over budget with holds of 1/16 to 3/16 and with the
       former rule alike. An error beyond
       0.375 fails the estimator's offset check, so the superframe is
       flagged and the previous set is kept.
   * - Detection over an echo within 3.2 dB
     - Over ``det_stats_echo`` seeds 1 to 40, 9 of 8,000 preambles were
       missed at 10 dB SNR, every one with the echo within 3.2 dB of the
       strongest path: six with the paths 250 to 255 samples apart, two 1
       sample apart (a notch in the band), and one each 193 and 199 apart.
       Seed 12 finds 198 of 200. The requirement's 198 of 200 is measured
       over one path (``det_stats``). Seed 38 reports a path 255 samples
       ahead one sample late, 256 samples after the earlier path's end,
       which the test counts as a false report and a miss. Seven echoes
       253 to 255 samples behind are reported one sample early (seeds 12,
       21, 26, 33, 36 and 39).
   * - Detection over two paths
     - ``det_stats_two_path`` seeds 6 to 20, outside ``make test``, fail on
       three seeds. Seed 6 misses a sync 255 samples ahead of a path 1.9 dB
       weaker at 10 dB. The later path's sync runs 255 samples longer, so
       the earlier path's end test fails with M(p + 256) of 390 against a
       pair correlation of 426 at a chain level of 954, and with the plateau
       not yet ended. The later path's own end test fails on a pair
       correlation of 112, below the floor of 128, because the earlier
       path's pair masks it. The chain then runs on into the pair and passes
       2,047 samples after the earlier path's end, where the pair repeats
       its prefix (pair correlation 299), and the repeat windows of section
       5.2 only follow a report. Seed 8 reports a first path 78 samples
       ahead at 0.31 of the later path's power on the later path at 35 dB.
       The first path's pair correlation is 250, below the floor of 256 and
       ten times the measured floor (260), with its sum at 0.39 of the peak.
       Section 5.2 states its band only where the correlation clears 256, so
       the report follows the section, while the test takes a masked first
       path as free only within 64 samples. Seed 15 gives the coarse offset
       above. The 35 dB groups found 2,999 of 3,000 and the 10 dB groups
       2,984 of 3,000 over those seeds.
   * - Second report in the pair
     - ``det_stats_echo`` seed 20 (outside ``make test``) reports the sync
       of an echo 247 samples ahead at -0.1 dB correctly and then once more,
       2,895 samples after the first path's end, inside the training pair.
       Over the two paths the pair's tones at multiples of 8 give peaks with
       M up to 243, so a new chain reaches a level of 195 against 154, 3/8
       of the reported 410. Two peaks 256 samples apart, a peak 212
       samples later linked by the armed rule, two fills and a peak 117
       samples after the second fill, which replaces it, reach five periods.
       That peak's end test passes on a pair correlation of 162 with
       M(p + 256) of 28, 361 beats after the report, between the two repeat
       windows.
   * - Fill replacement in samples
     - Section 5.2 lets a peak less than 21 beats after a fill's beat take
       its place, while the chain measures the spacing in samples
       (less than 168). A peak exactly 21 beats after the fill in a lower
       lane (161 to 167 samples) therefore replaces it in the design and
       not in the model. No test has met the case.
   * - Coarse offset in the model over near-equal paths
     - Over two paths of similar level the design's and the model's
       coarse offsets differ by up to 6/256 subcarrier on about one
       superframe in ten, because a sign that differs between the design's
       and the model's conditioned samples can tip a peak decision whose
       margin is a few units. The tests over such channels hold the design
       to the budget of section 5.2 and print the difference.
   * - First-path margins
     - Over the 4,000 preambles of ``det_stats`` the largest false lobe in
       the first-path search was 200 against the floor of 256, and the
       measured floor in the sync lay between 11.3 and 25.7. The tail
       extrapolates to about one false candidate in 10^5 preambles.
   * - Channel estimator tables
     - The distortion table is not double-buffered. A CE symbol rewrites its
       group figures while the previous symbol's last look-ups finish about
       45 cycles ahead, which rests on reasoning and has no assertion. The
       figures reach the header 10 cycles before it needs them.
   * - Slip near the end of a window
     - A data symbol whose window holds only its last few samples past a
       slip shows a fine residual below a quarter sample and is not erased
       by the slip rules. Its noise factor follows its pilot error, and it
       is erased only when its pilot EVM exceeds ``EVM_ERASE``.
   * - DC estimate near a multiple of 8 subcarriers
     - Within 0.3125 subcarrier of a multiple of 8 the sync slot's plain
       mean is loaded (section 5.1), because the fit's noise grows without
       bound there. Its sync leak reaches +20.2 dB over the estimate's noise
       at 40 dB SNR (+12.4 dB at 32 dB) and lands within 0.3125 subcarrier
       of DC after derotation, inside the guard. Just above the bound the
       fit's noise is +19.0 dB over the plain mean's (+10.1 dB at 0.5, 2.8 dB
       or less from 0.75 on).
   * - DC load after the report
     - The fitted estimate is loaded 16 cycles after the sync report, and
       the first beat it corrects leaves 20 cycles after it. With a first
       path n samples ahead of the strongest, the first ceil(n / 8) - 1
       beats of T1 (at most 31) still carry the previous estimate.
   * - Smoothing choice at its bound
     - The design forms r and 2 sigma_n^2 in fixed point, and either choice
       is correct within the band of section 5.7. The model decides in
       double precision, so a test whose ratio falls within the band
       accepts either outcome only where it sets ``choice_band``, and none
       does at this commit. ``top_slip_stale_pair_draw`` lies 1.1e-3 below
       the bound and passes with the model's choice, and
       ``top_sync_step_m3_draw`` lies 1.9e-4 above it and fails. The band
       holds 2^-7 of the design's q against the model's, about 0.85 % on
       either side at 36 dB SNR, so a model that applied it by default
       would accept either choice on more draws.
   * - False slips at low SNR
     - At 10 dB with BPSK the coarse pilot slope has an rms of about 86
       units, so the bound of 320 is crossed about once in 200 symbols. Such
       a crossing fails the slip test of section 5.8, because the pilots
       turned by a whole sample fit worse than the plain ones, so the
       symbol is erased alone and the window does not move. The margin of
       the test against noise below 10 dB is not measured.
   * - Branch check under multipath
     - The branch check of section 6.5 judges five-tone groups at the edge
       of the pair's populated half, and its figures cover one path. A
       notch over the inner group rejects a correct estimate, and a notch
       over the outer group hides a branch error. Over 20,000 pairs of the
       model alone on ``est_acquire``'s channel (main path 1, other paths
       0.5 CN(0,1) at 1 to 40 samples, 25 and 40 dB SNR, ±20 ppm, both
       halves), it rejected 0 of 2,285 correct estimates over one path,
       0.6 % over two, 2.0 % over three and 2.2 % over four, and missed 0,
       4.8 %, 8.4 % and 9.3 % of branch errors. The rates do not change
       between 25 and 40 dB, so the channel sets them. No single ratio of
       the inner group to the deeper one removes both, and over a static
       channel with such a notch every preamble at that offset is rejected,
       so the receiver does not lock (``est_branch_notch``). A superframe
       taken on the wrong branch reads its pilots 8 tones away, so by
       reasoning its pilot EVM exceeds ``EVM_ERASE`` and its header fails
       its CRC.
   * - Window drops at the top level
     - Only the windows of a pair timed from a new sync can be dropped by
       the FFT output buffer at the top level (``top_retime_drop``). The
       rules for a dropped CE, header or midamble window are tested at unit
       level only (``fft_path``, ``ctrl_recovery``).
   * - Late midamble result
     - With N_data 64k + 1 the next capture starts 636 cycles after a
       midamble's last T2 sample. The estimator takes 570 cycles, so the
       1,000-cycle limit of the requirements alone does not guarantee the
       set (``ctrl_late_result``, ``top_mid_result``).
   * - Sync end in the model
     - The model predicts the sync end from the rounded slot start, not
       from the rounded arrival of the pair. At ±20 ppm the two differ for
       slot-start fractions within 0.046 of one half.
   * - Output buffer bursts
     - A symbol is stored whole before it is sent, so symbols closer than
       one symbol apart can drop under backpressure.
   * - Early tracking
     - The preamble offset error is about 0.005 subcarrier and the residual
       offset loop settles for about 30 symbols.
   * - Channel store area
     - The store uses 40 small single-port macros.
   * - Layout coverage
     - The release layout (``make pnr``) takes blocks above 40,000 cells as
       their parts, so the logic that joins the parts (about 19,000 cells in
       the equalizer's pilot stage, 11,400 in its rotation stage, 7,700 in
       the channel estimator's front end and 6,400 in the frame detector at
       their last count, less elsewhere), the paths between blocks and the
       reset nets of the top level are not in any signed-off layout. The
       whole design was laid out in one piece on 971c147 (implementation
       notes, section 5.3): every net routed, no router violation, setup
       78.4 ps and hold 26.7 ps at the slow corner, 786.2 ps and 5.6 ps at
       the fast corner, positive recovery and removal. Its equivalence
       check did not decide, without a named reset and with ``rst_n`` held
       for four cycles (budget of 3,600 s spent at 19.9 GB), so that run
       does not sign off. The present reset release has not been laid out
       in one piece.
   * - Late tracker delta after a new set
     - The corrector drops every tracker delta for 576 cycles after it takes
       a new estimator set (section 5.4). A delta of the old grid's last
       data slot falls within that window because the path from a data
       slot to its delta has a fixed length. That rests on reasoning and on
       ``top_far_sync_old_delta``, and no assertion checks it.
   * - Chain restart after a soft reset
     - The restart of the detector's chain at its limit, which lost about
       one sync in 30 soft resets released at random times, is mended in
       section 5.2 and tested at unit level (``det_sync_run``).
       ``top_sync_after_soft_reset`` passes on the design before the mend as
       well, so the case was not reproduced at the top level.
   * - Staged DC guard
     - ``top_staged_dc_guard`` passes on the design before the guard was
       carried with its superframe as well, so the case of a write that
       governs a superframe before its boundary is covered at the top level
       for the soft-bit scale and the erasure bound only.
   * - Reset release at the top level
     - The net from ``rst_n`` to the reset synchronizers and release
       registers is not timed, and those from the release registers to the
       blocks are timed against each block's input budget only
       (implementation notes, section 6).
   * - Whole-design timing margin
     - The whole design meets 450 MHz by 23 ps in the synthesis estimate of
       the layout (``make synth`` in the ``make pnr`` of da708e1), on a path
       inside the equalizer's fine pilot stage. Synthesis trades spare time
       for area, so the figure is small by construction and moves between
       runs by tens of picoseconds: 31 ps on 58bb4f4 and 1 ps on 591f0af.
       The one layout of the whole design (971c147) met setup by 78.4 ps at
       the slow corner.
