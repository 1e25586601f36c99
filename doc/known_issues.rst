..
   ===========================================================================
   known_issues.rst : open failures, misses and features not yet built
   ===========================================================================

=============
Known issues
=============

1. Open findings that block a release
=====================================

The findings below can hand the decoder soft bits that are more confident
than their errors allow, or have not been measured well enough to rule that
out. Each needs a change of the RTL that is not built at this commit. The review record (section 4) gives the detector cases in full.

.. list-table:: Findings that block a release
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - First path missed close to the strongest path (DR-26)
     - A first path 6 dB down at 15 dB SNR is missed in 3 to 5 of 12 draws
       when it lies 8, 12, 16 or 32 samples ahead of the strongest path, and
       in 2 of 24 draws at 254 and 255 (one of them a missed preamble),
       against the band of section 5.2 (``det_first_path_rule``, fails).
       With a back-off below 16 samples a miss near 255 makes the windows
       follow the strongest path, and the soft bits then carry 3.7 to 4.7
       times more wrong signs than their magnitudes predict
       (``top_first_path_252``).
   * - Echo behind taken as a first path (DR-28)
     - An echo 1 to 2 dB down about 193 samples behind the strongest path at
       30 dB SNR is reported as a first path 63 or 64 samples ahead in 3 of
       800 draws of ``det_echo_behind`` (seeds 1 to 5), where the
       candidate's window overlaps the strongest path's pair and the weaker
       pair test applies. The reports 139 to 140 and 256 samples ahead of
       the earlier build are gone.
   * - Soft bits under phase noise
     - Section 4.4 of the specification now scales the LLR variance of each
       data symbol by its noise factor and adds the channel estimate's own
       error, and the model follows it. In ``model_llr_calib`` every
       superframe of 1024-QAM and 256-QAM at 40 dB with 450 Hz of phase
       noise meets the rule of ``llr_calibration`` (4,262 wrong signs where
       3,880 are predicted at 1024-QAM, at most 2,104 against 1,604 in one
       superframe). The design at this commit does not carry the factor or
       the estimate error, and its LLRs are up to 31 where the model's are
       17 to 21 (``top_e2e``, ``top_evm``).
   * - Gain step before a late arming (DR-33)
     - Gain requests are held while the detector is armed. A step raised
       just before the detector arms can still land in the pair when the
       detector arms less than 30 cycles before the pair's first sample
       (section 7.3 of the specification). The step is compensated on the
       stream (section 5.1), so the pair keeps one level as long as the
       radio steps by exactly 2. The model now compensates as well, but no
       seed of ``top_gain_search`` or ``top_gain_search_quiet`` lands a step
       in the pair of an acquisition from SEARCH, so that case has not been
       run against it.
   * - DC estimate kept from the search IIR
     - A report whose window holds a step keeps the IIR's estimate in
       SEARCH (section 5.1 of the specification). On a lead-in shorter than
       the IIR's time constant of 4,096 beats the estimate has not
       converged. In ``top_gain_search_quiet`` it lies 5.0 to 7.0 codes from
       the offset at the converter on five of 40 seeds. On the four of them
       whose superframe is delivered, the tones within 8 of DC equalize at
       -15.2 to -23.8 dB against -25.1 to -26.6 dB over the band. Design
       and model agree, and no sign against the bits sent was seen at
       16-QAM. The effect at 1024-QAM has not been measured.

2. Failing tests and missed targets
===================================

The tests below fail at this commit. A listed test stays in ``make test``
and is reported as a known failure (``dv/tests/known_fail.list``, and
``dv/tests/known_fail_coverage.list`` for the coverage build).

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``det_first_path_rule``
     - Fails on seeds 1 to 3 (5, 11 and 9 of 92 draws). A first path 6 dB
       down is missed and the strongest path reported in 16 of 60 draws
       from 8 to 32 samples ahead and in 1 of 12 at 255 (DR-26), and no
       sync is reported in 1 of 12 at 254. A path 7 ahead is reported 8 or
       9 ahead in 4 of 12 draws, and a path 256 ahead is reported 255 ahead
       in 1 of 12. With an echo 1 dB down 128 behind at 10 dB SNR the
       preamble is missed in 2 of 12 draws (DR-29). The test holds paths 7,
       8, 255 and 256 ahead to the band stated when it was written, which
       the present text of section 5.2 leaves free (section 5.6 of the
       verification plan).
   * - ``top_two_path_bits``
     - The design at this commit still takes the noise variance from the
       smoother's residual, which on a channel with a strong path 240
       samples late holds the channel's own variation, so its hard
       decisions are wrong (DR-32) and no packet matches the model. The
       model, with the noise variance of section 5.7, equalizes both
       superframes at -30.0 and -31.6 dB with no bit error.
   * - ``top_slip_in_ce_lost``
     - Seed 35 of the CE-window slip sweep, with the slip 1,088 samples into
       the window. The header window lies wholly after the slip and shows
       it in its own pilots. The model passes that header (section 5.8) and
       erases every data symbol of the superframe, most of them by the slip
       rule, which leaves its EVM-loss count at 1, so it keeps lock. The
       design at this commit fails the header and returns to search by the
       EVM-loss rule over the dropped superframe's data, which section 8
       now leaves out of the count. Seeds 32 and 36 of the sweep in ``make
       test-long`` were not run again.
   * - ``top_slip_in_header``
     - A one-sample slip early in the header slot leaves the CE window with
       the old timing and the header window with the new. The model passes
       the header as section 5.8 now requires. The design at this commit
       still erases it, fails the header and drops the superframe's 100
       data symbols (seeds 1 and 2), and its LLRs of the other superframes
       exceed the model's magnitude tolerance on many symbols.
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
       arrival. Superframe 1's pair also arrives 0.55 samples after a
       sample that the detector reports, where the model takes the nearer
       one, so the design's DC window starts one beat earlier and the DC
       estimates differ. Both are allowed (section 5.2), and the tone that
       this moved (k = 4) is erased by the DC guard.
   * - ``det_stats_echo``
     - At 10 dB SNR over one echo within the prefix, 195 to 200 of 200
       preambles are found on seeds 1 to 10, and seeds 1, 2 and 4 stay
       below the 198 of the specification (DR-29). Seeds 3, 4, 6, 7 and 8
       show reports on neither path: 210 samples ahead of an echo that was
       the earliest path, 26 or 5 samples ahead of a first path, and 9
       samples ahead of the main path with an echo 247 behind. Seed 9 shows
       two false reports 2,048 samples apart, and seed 6 a coarse offset
       0.271 subcarrier off at -4.49. Seeds 5 and 10 pass.
   * - ``det_echo_behind``
     - Seven of 800 draws fail on seeds 1 to 4. Three echoes 1 to 2 dB down
       about 193 samples behind are reported as a first path 63 or 64
       ahead (DR-28). In four draws with an echo 1.1 to 2.6 dB down 31 to
       40 samples behind, no sync is reported. The cause of these misses
       was not found. Seed 5 passes.
   * - ``top_echo_behind``, seeds 57 and 80
     - The DR-28 report at the top level. Windows of 5 of 16 superframes
       (seed 57) and of 1 (seed 80) are re-timed 138 to 140 samples early,
       and their soft bits differ from the model's. Their wrong signs stay
       below the count that their magnitudes predict.
   * - ``top_first_path_252``
     - A first path 6 dB down 252 samples ahead with no back-off. Half of
       the headers fail where the model passes them, and the superframes
       that leave have symbols erased that the model keeps, as when the
       windows follow the strongest path after a missed first path (DR-26).
       The windows' position was not logged.
       Their unerased soft bits carry up to 2.0 times the wrong signs that
       their magnitudes predict, inside the limit of the soft-bit check.

3. Limits of operation
======================

The limits below are stated in the specification and hold by design.

.. list-table:: Limits of operation
   :header-rows: 1
   :widths: 25 75

   * - Limit
     - Reason
   * - Long channels
     - The 5-tap smoother passes a path 240 samples after the first with a
       gain of 0.65, so a CE symbol is smoothed only when the one before it
       showed a residual within 2 sigma_n^2 (section 5.7). On a first path
       6 dB down 240 samples ahead the residual is 600 to 730 times the
       noise variance and no CE symbol is smoothed, and 64-QAM and 256-QAM
       at 35 dB meet the soft-bit rule in the model (``model_llr_calib``).
   * - First superframe after a reset
     - The first CE symbol stored after a reset is not smoothed (section
       5.7), so its estimate carries the full noise of the CE symbol. The
       model's 1024-QAM EVM at 32 dB SNR is then -31.6 dB against -33.5 dB
       smoothed, and noise-free 256-QAM at ±20 ppm shows 1 and 3 bit
       errors in that superframe (``model_self``, which smooths its single
       CE symbol for these cases).
   * - First-path timing
     - At 15 dB SNR and above a path ahead of the strongest is taken with
       1/4 of its power or more and never below 1/32 (section 5.2). A first
       path that is not taken leaves the windows on the strongest path. A path 6 dB down is found reliably from
       64 to 248 samples ahead (DR-26). Closer misses are covered by the
       back-off up to 16 samples, and at 24 to 48 samples they left no more
       wrong signs than predicted.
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

4. Weaknesses
=============

The weaknesses below were found by tests, by the designers, by the review
or by reasoning. None of them fails a test at this commit.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Slip early in the CE window
     - A slip in about the first 450 samples of the CE window (250 with
       smoothing off) passes the header, and the superframe's data leave
       unerased at -18 to -12 dB EVM in the model and the design alike
       (DR-22). The slip's interference enters the CE symbol's noise
       variance, so their soft bits predict more wrong signs than occur
       (3 to 9 times with smoothing at 256-QAM and 1024-QAM, 1.5 to 2 times
       without).
       ``top_slip_in_ce``, ``top_slip_in_ce_edge`` and
       ``top_slip_in_ce_sweep`` check that no such superframe carries more
       wrong signs than predicted. A later slip fails the header.
   * - Slip near the end of a window
     - A data symbol whose window holds only its last few samples past a
       slip shows a fine residual below a quarter sample and is not erased
       by the slip rules. Its bits are degraded in proportion to the part
       past the slip, and it is erased only when its pilot EVM exceeds
       ``EVM_ERASE``. The bit check of the slip tests leaves that symbol
       out.
   * - Tones near DC at some offsets
     - At carrier offsets halfway between multiples of 8/7 subcarrier
       (near 0.57, 1.71, 2.86 and 4.0) the sync-slot DC mean leaks part of
       the sync, and the 1024-QAM EVM of the tones within ±8 of DC is up to
       3.8 dB worse than the band's, in the design and the model alike
       (``top_evm``). The tones within ±6 are erased. A least-squares
       estimate over the seven period sums would remove the leak but adds
       about 2.3 dB of noise at 0.57 subcarrier, by calculation.
   * - First-path margins
     - The first-path test has 1.9 dB of margin for a path 6 dB down at
       15 dB SNR, and the worst false candidate seen at 10 dB SNR was
       1.2 dB below the threshold. Neither figure was measured again after
       seeds 4 to 20 were added to ``det_echo`` and ``det_stats``. The DC
       window can take up to five beats of a leading first path's pair.
   * - False slips at low SNR
     - The coarse pilot slope reports false slips when the pilots' SNR
       falls below about 25 dB. A false slip also moves the loop's tau by
       one sample and erases the rest of its epoch until the window moves.
       At low pilot SNR the fine residual can also pass a quarter sample and
       erase single symbols. Neither was measured below 25 dB.
   * - Window drops at the top level
     - By the spacing rule, only the windows of a pair timed from a new sync
       can be dropped by the FFT output buffer at the top level
       (``top_retime_drop``). The rules for a dropped CE, header or
       midamble window are tested at unit level only (``fft_path``,
       ``ctrl_recovery``).
   * - Late midamble result
     - With N_data 64k + 1 the next capture starts 636 cycles after a
       midamble's last T2 sample (924 with 64k + 2). A later result is
       lost (section 6.5), and the data symbols after that midamble keep
       the previous set. The estimator takes 570 cycles, so the 1,000-cycle
       limit of the requirements alone does not guarantee the set
       (``ctrl_late_result``, ``top_mid_result``).
   * - Sync end in the model
     - The model predicts the sync end from the rounded slot start, not
       from the rounded arrival of the pair. At ±20 ppm the two differ for
       slot-start fractions within 0.046 of one half. Not changed, because
       it could move other tests' verdicts.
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
       end and 6,400 in the frame detector, less elsewhere), and hold between
       blocks, are timed only in the whole-design synthesis.
   * - Whole-design timing margin
     - The whole design meets 450 MHz by 20 ps in the synthesis estimate of
       the layout (``make synth``). Synthesis trades spare time for area, so
       the figure is small by construction, but the design has not been laid
       out in one piece.
