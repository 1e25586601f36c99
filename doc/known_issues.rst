..
   ===========================================================================
   known_issues.rst : open failures, misses and features not yet built
   ===========================================================================

=============
Known issues
=============

1. Failing tests and missed targets
===================================

The tests and targets below fail at this commit. A listed test stays in
``make test`` and is reported as a known failure.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - ``top_slip_in_header``
     - A one-sample slip early in the header slot leaves the CE window with
       the old timing and the header window with the new. The header's
       pilots show the slip, the slip rule of section 5.8 erases the header,
       the header fails and all data symbols of the superframe are dropped
       and counted (100 of 100 on both seeds). Nothing leaves unflagged.
       The proposed fix (review finding DR-17) lets the CRC decide on a
       header turned with the updated tau. It changes the specification
       first and is not built.
   * - ``top_drift_short``
     - Forty-eight superframes of N_data 1 at +20 ppm. No re-time, no
       spurious move and no LLR difference against the model, but one CE
       window lies 1.26 samples from the true arrival against the test's
       limit of 1.25. The equalizer's rate starts at 0 after an acquisition
       and converges over several superframes, and the offset that builds
       up meanwhile is pulled back by the sync correction (section 5.10) at
       a gain of 1/4 only. A gain of 1/2 passes this test but moves the
       windows after a single sync two samples off.
   * - ``top_drift_short2_draw``, and ``top_drift_short2`` in the coverage
       build
     - The same scenario at -20 ppm with one echo at 46 samples, on the
       draw of the coverage build (fixed in ``top_drift_short2_draw`` so
       that it fails in the simulator too). One CE window lies 1.29 samples
       from the true arrival, and two LLRs on tone 4 in superframe 1 differ
       from the model (-16 against -7, and 4 against -6). The window lag is
       likely the cause of ``top_drift_short``. The LLRs are not explained.
   * - ``top_slip_in_ce`` in the coverage build
     - A slip inside the CE window on the coverage build's draw (40 dB,
       offset -1.29, 393 Hz of phase noise). The design fails the header of
       the slipped superframe and drops its 40 data symbols, counted, while
       the model passes the header and delivers them at -6.4 dB EVM with
       about a third of their bits wrong. The test expects the design to pass
       every header that the model passes. Neither side follows a rule of the
       specification for this case (review finding DR-22), which must be
       settled first. Listed in ``dv/tests/known_fail_coverage.list``.

2. Limits of operation
======================

The limits below are stated in the specification and hold by design.

.. list-table:: Limits of operation
   :header-rows: 1
   :widths: 25 75

   * - Limit
     - Reason
   * - Channel smoothing on long channels
     - The 5-tap smoother passes a path 240 samples after the first with a
       gain of 0.65, so smoothing must be disabled for channels with a
       strong path more than about 32 samples late (section 5.7).
       ``top_two_path`` runs with smoothing off.
   * - First-path timing
     - A first path is taken when it reaches 1/8 of the strongest path's
       level and its pair-prefix correlation passes a fixed threshold
       (section 5.2). A weaker first path is not found, and the windows then
       follow the strongest path.

3. Weaknesses
=============

The weaknesses below were found by tests, by the designers, by the review
or by reasoning. None of them fails a test at this commit.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Slip near the end of a window
     - A data symbol whose window holds only its last few samples past a
       slip shows a fine residual below a quarter sample and is not erased
       by the slip rules. Its bits are degraded in proportion to the part
       past the slip, and it is erased only when its pilot EVM exceeds
       ``EVM_ERASE``. With 1024-QAM the threshold must be set low for such
       symbols to be erased. The bit check of the slip tests leaves that
       symbol out.
   * - Slip early in the CE window
     - A slip in the first 200 samples of the CE window passes the header,
       and the superframe's data leave unerased at -12 to -17 dB EVM in the
       model and the design alike, with soft bits that predict more wrong
       signs than occur (review finding DR-22). This is corrupted data
       that leaves unflagged, and the reason that this commit is not a
       release. A CE window taken across a slip needs a test of its own, for
       example the pilot slope of the CE symbol against the header's.
   * - Soft bits on clean superframes
     - On seed 3 of ``top_slip_in_ce_edge``, clean superframes had more
       wrong-sign soft bits than their magnitudes predict (18 against 1.0,
       and 40 against 6.7). Not investigated.
   * - First-path margins
     - The first-path test has 1.9 dB of margin for a path 6 dB down at
       15 dB SNR, and the worst false candidate seen at 10 dB SNR was
       1.2 dB below the threshold. Only seeds 1 to 3 of ``det_echo`` and
       ``det_stats`` were run. The DC window can take up to five beats of a
       leading first path's pair. The change of acquisition timing has not
       had a design review.
   * - Tones near DC at some offsets
     - At carrier offsets halfway between multiples of 8/7 subcarrier
       (near 0.57, 1.71, 2.86 and 4.0) the sync-slot DC mean leaks part of
       the sync, and the 1024-QAM EVM of the tones within ±8 of DC is up to
       3.8 dB worse than the band's, in the design and the model alike
       (``top_evm``). A least-squares estimate over the seven period sums
       would remove the leak but adds about 2.3 dB of noise at 0.57
       subcarrier, by calculation. Not built.
   * - Gain step in a sync slot
     - Gain steps are blocked for 576 cycles after every sync report and,
       while locked, allowed only in DATA slots. A step that lands in a
       sync slot while the receiver searches is not prevented and biases
       only that superframe's DC estimate. The radio stub of the testbench
       applies no step, so the bias is not measured.
   * - False slips at low SNR
     - The coarse pilot slope reports false slips when the pilots' SNR
       falls below about 25 dB. A false slip also moves the loop's tau by
       one sample and erases the rest of its epoch until the window moves.
       At low pilot SNR the fine residual can also pass a quarter sample and
       erase single symbols. Neither was measured below 25 dB.
   * - ``ch_eq`` on other seeds
     - About 15 % of seeds outside the test's seed list fail on the
       equalizer's loop-delta check, and seed 38 on an EVM erasure. Both
       fail on the earlier design too. The cause is not found.
   * - Window drops at the top level
     - By the spacing rule, only the windows of a pair timed from a new sync
       can be dropped by the FFT output buffer at the top level
       (``top_retime_drop``). The rules for a dropped CE, header or
       midamble window are tested at unit level only (``fft_path``,
       ``ctrl_recovery``).
   * - Late midamble result
     - With N_data 65 a midamble's estimate is ready only about 70 cycles
       before the next sync's capture starts when it takes 560 cycles. The
       specification allows 1,000 cycles, and a result that late would be
       dropped by the capture rule of section 6.5. Not tested.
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
     - The whole design meets 450 MHz by 5 ps in the synthesis estimate of
       the layout (``make synth``). Synthesis trades spare time for area, so
       the figure is small by construction, but the design has not been laid
       out in one piece.
   * - Header peak-to-average
     - The header's ±1 sequence (review finding DR-11) is checked for
       removal and combining only. No test measures the header's
       peak-to-average or clipping.
