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
   * - ``top_drift``
     - The pilot phase slope is not removed per tone, so a sample-clock
       offset between the radios accumulates a timing error across a
       superframe (review case SR-2). At 1 ppm the model's own 256-QAM EVM
       falls from -40.6 dB to -11.4 dB over 128 symbols.
   * - ``top_e2e``
     - At 1024-QAM and 40 dB SNR the hard decisions agree with the model's,
       but single LLRs in 65 symbols of the third superframe differ from
       the model by 6 to 12 units in both directions, beyond the tolerance
       of 4 plus a quarter of the model's value. At the weights of strong
       tones a difference of 0.8 % in the equalized value moves an LLR that
       far. The model has no residual-offset loop, while the design runs
       the loop of the specification, which is the likeliest cause. Not
       proven.
   * - 1024-QAM EVM target
     - The target of an equalized 1024-QAM EVM at 32 dB SNR within 0.5 dB
       of the model is not measured yet. No test reads the equalizer output
       at the top level. The model alone gives -33.6 dB (``model_self``).
   * - ``top_stall``
     - Two single 64-QAM LLRs are about ten units above the model under
       334 Hz of phase noise, with hard decisions in agreement. The same
       cause as ``top_e2e`` is suspected. Not proven.
   * - Runs of the coverage build
     - Nine tests fail in the coverage build, whose random stream acts as a
       new seed. They are listed with their reasons in
       ``dv/tests/known_fail_coverage.list``.

2. Features not yet built
=========================

The features below are specified or planned but not built.

.. list-table:: Features not yet built
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Slip from the pair's slope
     - A slip is detected from the data symbols' pilot slope only. The
       comparison of a midamble pair's slope against the stored half
       (review finding DR-6) is not built, so a slip just before a
       midamble is found only at the next data symbol.
   * - Per-tone timing ramp
     - Needed for sample-clock drift, see ``top_drift`` above.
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
   * - DC estimate with a carrier offset
     - The sync-slot mean leaks part of the sync itself once the signal is
       rotated by the carrier offset, about 4 % of one tone's amplitude at
       the worst offsets (near 0.57, 1.71, 2.86 and 4.0 subcarriers, an
       estimate, not measured). This is marginal for 1024-QAM on the tones
       beside DC.
   * - DC at the first acquisition
     - The first 39 cycles of the first pair are corrected with the running
       estimate before the sync-slot estimate is loaded. A gain step inside
       the sync slot would bias the estimate, and gain steps are not blocked
       there.
   * - Band-edge tones
     - The edge tones are not smoothed, so their estimate carries the full
       noise of the CE symbol.
   * - Early tracking
     - The preamble offset error is about 0.005 subcarrier and the loop
       settles for about 30 symbols.
   * - Detector timing
     - Timing is exact when the first multipath arrival is the strongest. A
       stronger later path pulls the reported sync end to that path.
   * - FFT window spacing
     - The output buffer is safe only under the window-spacing rule of the
       specification. A violation is asserted in simulation but would
       overwrite an unread symbol in silicon.
   * - Output buffer bursts
     - A symbol is stored whole before it is sent, so symbols closer than
       one symbol apart can drop under backpressure.
   * - Drops at a far-off sync
     - Slots abandoned when lock is dropped for a sync more than a prefix
       off are not counted as dropped; only the loss of lock is counted.
   * - Slip in flight
     - After a slip, symbols already in flight rely on the pilot-EVM
       erasure rather than on the descriptor's erase bit.
   * - Estimator pipeline reset
     - The estimator resets its transform from a register when a capture
       restarts. The release timing of that internal reset is not checked
       by any layout run.
   * - Untested estimator check
     - No test drives the ``weak_tones`` check, because no channel of the
       model leaves fewer than 64 tones above the threshold.
   * - Layout coverage
     - Blocks above 40,000 cells are laid out as their parts. The logic that
       joins the parts, and hold between blocks, is timed only in the
       whole-design synthesis.
   * - Channel store area
     - The store uses 40 small single-port macros.
   * - File size
     - ``amr_channel_est.sv`` holds about 920 lines, and
       ``amr_equalizer.sv`` and ``amr_est_post.sv`` about 700, past the
       house limit of about 600 lines of logic a file. They are not split
       yet.
   * - Timing of late changes
     - The synthesis and layout figures were taken before the last changes
       to the input conditioning (sync-slot DC window) and the equalizer
       (full SNR weight, with one more reciprocal per lane). Those paths
       have not been timed since.
