..
   ===========================================================================
   known_issues.rst : open failures, misses and features not yet built
   ===========================================================================

=============
Known issues
=============

1. Failing tests and missed targets
===================================

The tests below fail at this commit. A listed test stays in ``make test``
and is reported as a known failure (``dv/tests/known_fail.list``, and
``dv/tests/known_fail_coverage.list`` for the coverage build). Two of them
hold a release. On seed 2 of ``top_two_path_bits256`` the DC residual leaks
onto a tone just outside the DC guard and leaves one soft bit confidently
wrong. On seed 29 of the CE-window slip sweep the superframe after the slip
is lost. No other listed failure hands the decoder soft bits more confident
than the scoreboard's soft-bit check allows.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``det_first_path_rule``
     - The first-path band of section 5.2 is missed near the strongest path.
       A first path 6 dB down at 15 dB SNR is missed, and the strongest path
       reported, in 16 of 60 draws from 8 to 32 samples ahead and in 1 of 12
       at 255 (DR-26). A path 7 ahead is reported 8 or 9 ahead in 4 of 12
       draws and a path 256 ahead is reported 255 ahead in 1 of 12. With an
       echo 1 dB down 128 behind at 10 dB SNR the preamble is missed in 2 of
       12 draws (DR-29). Seeds 1 to 3 fail 5, 11 and 8 of 92 draws. Two
       designs of the first-path search were built, and these are the
       figures of the second.
   * - ``det_stats_echo``
     - At 10 dB SNR over one echo anywhere within the prefix, 195 to 200 of
       200 preambles are found on seeds 1 to 10, and seeds 1, 2 and 4 stay
       below the 198 of section 5.2 (DR-29). Five reports lie on neither
       path (26 or 5 samples ahead of a first path, 210 ahead of an earliest
       echo, 9 ahead of the main path with an echo 247 behind), seed 9 shows
       two false reports 2,048 samples apart and seed 6 a coarse offset
       0.271 subcarrier off at -4.49. A superframe timed on a wrong report
       leaves its soft bits calibrated by the noise factor, or fails its
       header.
   * - ``det_echo_behind``
     - Three of 800 draws on seeds 1, 3 and 4: an echo 1 to 2 dB down about
       193 samples behind the strongest path is reported as a first path 63
       or 64 samples ahead (DR-28). The windows then take 16 samples of the
       echo's previous symbol, and the pilot error of every symbol raises
       its noise factor.
   * - ``top_echo_behind``, seeds 8 and 57
     - A strong echo behind the strongest path at the top level. LLR
       magnitudes differ from the model's on a few symbols of the last
       superframes. Every superframe is acquired, and the wrong signs stay
       below the count that the magnitudes predict.
   * - ``top_slip_in_ce_sweep``, seed 16, and seeds 29 and 66 of
       ``make test-long``
     - On seed 16 the slip falls 448 samples into the CE window. The
       header's pilot slope lies at the slip bound, so the design finds the
       slip, keeps the header and passes it by its CRC (section 5.8), where
       the model finds no slip and erases it for its pilot EVM. The design
       then counts the superframe's data toward the EVM loss and returns to
       search, and the test's counter checks follow the model. On seed 29
       (slip 896 samples in) both sides pass the header, the superframe's
       data report slips that are not real and carry a saturated pilot EVM,
       and the design returns to search by the EVM-loss rule after the next
       superframe's sync has passed. That superframe is then not framed, and
       only the one after it is delivered complete, against the recovery
       rule of the requirements. The coverage build's draw of
       ``top_slip_in_ce_lost`` shows the same. On seed 66 (slip 2,040
       samples in) the slipped superframe's soft bits carry 5,607 wrong signs
       where their magnitudes predict 4,650, within twice the prediction but
       over the test's own limit for the slipped superframe of the
       prediction plus 20. A rule for a CE symbol taken across a slip is
       needed (DR-22).
   * - ``top_two_path_bits256``, seed 2
     - One wrong sign at \|LLR\| 21 on tone k = 7, next to the DC guard, at
       a carrier offset of -2.6, where the sync leaks into the DC mean. The
       model shows the same sign. The soft-bit check fails any wrong sign of
       16 or more.
   * - ``ch_eq``, seeds 3 and 10
     - On a few tones of a smoothed CE symbol the channel store holds a value
       0.64 to 0.71 LSB above the exact estimate, where the unit notes give
       half an LSB. A header tone then equalizes 0.0065 from the reference
       against the test's tolerance of 0.0056. The rounding of the smoother
       and of the ramp rotation add up. Not fixed.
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
   * - ``top_slip_in_ce_lost`` in the coverage build
     - On the coverage build's draw, 39 of the 40 data symbols of the
       superframe after the slipped one are not delivered. The cause was not
       found. The test passes in ``make test``.
   * - ``top_slip_stale_pair`` in the coverage build
     - On the coverage build's draw, LLR magnitudes of superframe 3 lie
       outside the model's tolerance, with one confident sign against the
       model's. The cause was not found. The test passes in ``make test``.
   * - ``ch_eq`` in the coverage build
     - The store's rounding of seeds 3 and 10, above.

2. Sign-off items not met
=========================

The items below miss a rule of the release's sign-off.

.. list-table:: Sign-off items not met
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Cover points not reached
     - ``c_report_kept`` (a gain step in the DC window of a report in
       SEARCH) and ``c_comp_bound`` (the compensation at its bound of two
       steps) are reached by no test. ``c_slip_reported`` and
       ``c_header_slip_kept`` are reached by no passing run of the coverage
       build, because ``ch_eq`` fails there. All four are listed in
       ``dv/tests/known_fail_coverage.list``.

3. Limits of operation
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
     - At 15 dB SNR and above a path ahead of the strongest is taken with
       1/4 of its power or more and never below 1/32 (section 5.2). A first
       path that is not taken leaves the windows on the strongest path, and
       the back-off of 16 samples covers a first path up to 16 samples ahead.
   * - Tones near DC
     - Every data tone with \|k\| <= ``DC_GUARD`` (6 after reset) leaves
       erased, 12 of the 1,064 data tones, because the DC residual lands on
       the tone nearest -eps with up to 200 times its noise variance at
       offsets where the sync leaks into the DC mean (section 5.9).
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

4. Weaknesses
=============

The weaknesses below were found by tests, by the designers, by the review
or by reasoning. None of them fails a test at this commit.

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
   * - Slip inside the CE window with a passing header
     - The whole superframe is equalized with a channel taken across the
       slip. Its data symbols report further slips that are not real (the
       window walked to three samples against a true shift of one on seed 1
       of ``top_slip_in_ce``) and carry a saturated pilot EVM, so a
       superframe of more than ``EVM_LOSS_COUNT`` data symbols returns the
       receiver to search by the EVM-loss rule. Nothing leaves unflagged.
   * - Gain step in the pair of an acquisition
     - Gain requests are held while the detector is armed. A step raised
       just before the detector arms lands in the pair when it arms less
       than 30 cycles before the pair's first sample (section 7.3). The step
       is compensated on the stream, so the pair keeps one level, but no
       seed of the gain tests lands a step there.
   * - DC estimate kept from the search IIR
     - A report whose DC window holds a step keeps the IIR's estimate in
       SEARCH (section 5.1). On a lead-in shorter than the IIR's time
       constant of 4,096 beats it has not converged. In
       ``top_gain_search_quiet`` it lies 5.0 to 7.0 codes from the offset on
       five of 40 seeds, and the tones within 8 of DC equalize at -15.2 to
       -23.8 dB against -25.1 to -26.6 dB over the band, with no sign against
       the bits sent at 16-QAM. 1024-QAM was not measured.
   * - Search-mode steps in ``top_gain_search``
     - With a converter offset of 20 to 40 codes the detector arms on the
       lead-in and holds every request before the first acquisition, so
       that test no longer steps the gain while searching.
       ``top_gain_search_quiet`` covers it with the offset within 2 codes.
   * - Noise factor spread
     - The factor is taken from 40 to 56 pilots and spreads by 13 to 16 %,
       so with a real excess noise about 6 % of symbols are more than 1 dB
       over-confident (DR-41).
   * - First-path margins
     - False first-path candidates near the strongest path reached 131 at
       10 dB SNR against the floor of 128. The end test passes a pair
       correlation of 7/4 of the next period's metric, where early ends
       showed up to 1.59 and true ends at least 1.94.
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
   * - Tones near DC at some offsets
     - At carrier offsets halfway between multiples of 8/7 subcarrier
       (near 0.57, 1.71, 2.86 and 4.0) the sync-slot DC mean leaks part of
       the sync, and the 1024-QAM EVM of the tones within ±8 of DC is up to
       3.8 dB worse than the band's, in the design and the model alike
       (``top_evm``). The tones within ±6 are erased.
   * - False slips at low SNR
     - The coarse pilot slope reports false slips when the pilots' SNR
       falls below about 25 dB. Not measured below 25 dB.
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
     - Blocks above 40,000 cells are laid out as their parts. The logic that
       joins the parts (about 19,000 cells in the equalizer's pilot stage,
       11,400 in its rotation stage, 7,700 in the channel estimator's front
       end and 6,400 in the frame detector at their last count, less
       elsewhere, and the logic added since in the estimator's post stage,
       the channel estimator and the equalizer), and hold between blocks,
       are timed only in the whole-design synthesis.
   * - Whole-design timing margin
     - The whole design meets 450 MHz by 37 ps in the synthesis estimate of
       the layout (``make synth``). Synthesis trades spare time for area, so
       the figure is small by construction, but the design has not been laid
       out in one piece.
