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
   * - ``det_echo``
     - The detector reports the sync end of the strongest path. With a
       second path 6 dB stronger and 240 samples behind the first, every
       sync is reported 240 samples late (also at 8, 32, 96 and 160
       samples). The test expects the first path. A first-path rule was
       tried once and could not be separated from noise at 10 dB SNR
       (``det_stats``), and the corrected end would be known only about
       62 cycles after the first path's end, later than the T1 capture
       starts. The specification (section 5.2) states that a strongest
       path lagging the first by more than the back-off is not supported.
       A fix needs an earlier end test or a later capture start, which
       changes the acquisition timing and needs a review first.
   * - ``top_two_path``
     - The same cause at the top level. With the later path 6 dB stronger
       and 240 samples behind, the windows follow the later path, the first
       path's next symbol enters every window, and the design and the model
       differ in which symbols they erase (the design erases 173 of them).
   * - ``top_drift_short``
     - Forty-eight superframes of N_data 1 at +20 ppm. No re-time, no
       spurious move and no LLR difference against the model, but one CE
       window lies 1.26 samples from the true arrival against the test's
       limit of 1.25. The equalizer's rate starts at 0 after an acquisition
       and converges over several superframes, and the offset that builds
       up meanwhile is pulled back by the sync correction (section 5.10) at
       a gain of 1/4 only. A gain of 1/2 passes this test but moves the
       windows after a single sync two samples off. The test takes the
       integer offset of its reference from the first slot it sees, which
       its author gives as uncertain by up to half a sample. That was not
       checked.
   * - ``top_drift_pair2`` (``make test-long``)
     - A full superframe of 1024-QAM with a drift rate that makes moves
       fall due inside midamble pairs. Moves, windows and the EVM agree
       with the model (both -34.91 dB), but two single LLRs near zero, in
       data symbols 605 and 657, differ from the model by 5 units against a
       tolerance of 4 plus a quarter of the model's value. The design's
       tones within ±8 of DC are 0.26 dB better than the model's in this
       run. The cause is not found. The test passed before the sync
       correction and the model's capture and DC-rounding changes were
       merged, and it runs outside CI.
   * - ``top_slip_midamble`` in the coverage build
     - The coverage build draws other impairments from the same seed (SNR
       40 dB, offset -1.29, 393 Hz of phase noise, a rejected estimate).
       The slip in the last data slot before the first midamble is not
       found by the design (SLIP 0, no refresh skipped, nothing erased),
       and from data symbol 72 on about 650 LLRs a symbol leave with
       confident signs opposite to the model's. Either the design passes
       corrupted data unflagged or the model is wrong here. The cause is not
       found. In the simulator the test passes. Listed in
       ``dv/tests/known_fail_coverage.list``.
   * - ``top_drift_short2`` in the coverage build
     - With the other draw, one CE window lies 1.29 samples from the true
       arrival against the limit of 1.25, and two LLR magnitudes in
       superframe 1 differ from the model. The same cause as
       ``top_drift_short`` is likely. Listed in
       ``dv/tests/known_fail_coverage.list``.
   * - Channel estimator timing
     - A synthesis of the channel estimator alone after this change misses
       the 2,222 ps clock by 37 ps (layout estimate of the synthesis). The
       path is the gain multiply of the shared ``amr_cordic_rot``, whose
       inputs grew from 18 to 20 bits. Splitting that multiply over one more
       stage is the likely fix. Not laid out.

2. Features not yet built
=========================

The features below are specified or planned but not built.

.. list-table:: Features not yet built
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - First-path timing
     - See ``det_echo`` above.
   * - Gate-level checks
     - The synthesized netlist has not been simulated, and no netlist has
       been started from unknown values.

3. Weaknesses
=============

The weaknesses below were found by tests, by the designers or by reasoning.
None of them fails a test at this commit.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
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
   * - Rate after an acquisition
     - The equalizer's rate is cleared by the first CE of a lock, but the
       estimator takes the rate of the latest published loop state at its
       capture start. The preamble estimate of a new lock therefore uses the
       rate of the previous lock. The estimator cannot tell an acquisition
       from SEARCH without a signal from the frame controller.
   * - Sync correction not reviewed
     - The correction of the timing accumulator from confirmed syncs and
       the wider bound for a move against the latest one (section 5.10) were
       added after the review of the sample-clock tracking change, and have
       not had that review.
   * - False slips at low SNR
     - The coarse pilot slope reports false slips when the pilots' SNR
       falls below about 25 dB. A false slip now also moves the loop's tau
       by one sample and erases the rest of its epoch until the window
       moves.
   * - ``ch_eq`` on other seeds
     - About 15 % of seeds outside the test's seed list fail on the
       equalizer's loop-delta check, and seed 38 on an EVM erasure. Both
       fail on the earlier design too. The cause is not found.
   * - FFT drops of other slots
     - The FFT output buffer's guard drops a window that would overwrite an
       unread symbol. Only a dropped DATA window is counted and logged. A
       dropped PAIR, CE or header window is not.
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
   * - Layout coverage
     - Blocks above 40,000 cells are laid out as their parts. The logic that
       joins the parts, and hold between blocks, is timed only in the
       whole-design synthesis.
   * - Channel store area
     - The store uses 40 small single-port macros.
   * - File size
     - ``amr_est_post.sv`` holds 676 lines and ``amr_ctrl_sched.sv`` 617,
       past the house limit of about 600 lines of logic a file.
   * - Timing of this change
     - The whole-design synthesis and layout figures of the README were
       taken before the sample-clock tracking, the recovery changes and the
       file splits. Only the channel estimator (see above) and the
       equalizer (met with 16 ps to spare, layout estimate) were
       synthesized alone since.
