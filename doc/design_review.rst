..
   ===========================================================================
   design_review.rst : findings against the receiver plan
   ===========================================================================

=====================
Design review record
=====================

1. Findings
===========

The plan was reviewed against the requirements before design work, and a
second set of cases was worked through later by reading the plan. Each row
below gives the failing case, its severity, the fix taken into the
specification or the reason for none, and the test or run that covers it.
A row whose test does not exist yet says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A streaming core gives T2's last bin about 256 + L cycles after the
       last T2 sample, so storing both symbols before the ratio lanes run
       ends past the 1,000-cycle deadline.
     - high
     - Ratio lanes take tone pairs as the core completes them, one ratio per
       tone from both symbols, weak-tone threshold from T1's power.
     - ``est_basic`` (ready cycle on every pair)
   * - DR-2
     - The pair's inner delayed slot boundary lies inside the T1 window, and
       the tracker and the estimator write the NCO step 8 cycles apart.
     - high
     - Estimator sets taken only at the first slot after a pair, loop
       deltas only at data slots, step and delta held apart and summed.
     - ``corr_basic`` (swap timing with a midamble)
   * - DR-3
     - Pilots (all 2 mod 4) cannot be read four a cycle from tone-banked
       single-port memories, and the header's pilots follow the CE symbol
       too closely for a store write.
     - high
     - Pilots in flops in the FFT output buffer and the channel store, each
       tone written within 14 cycles or forwarded.
     - ``fft_path`` (budget), ``ch_eq`` (CE then header)
   * - DR-4
     - A midamble pair has no pilots, so its common phase error enters the
       refreshed half and the halves disagree afterwards.
     - high
     - Each refreshed half rotated by -arg(sum H_pair H_stored*) first.
     - ``ch_eq`` (refresh with a phase step)
   * - DR-5
     - A far end restarting mid-superframe puts a preamble on data slots,
       whose LLRs leave unflagged, and the new sync is ignored.
     - high
     - Per-symbol pilot-EVM erasure, every sync captured and estimated, a
       sync more than a prefix off with a passing estimate drops lock.
     - ``ctrl_recovery`` (far-off sync), ``top_recovery``
   * - DR-6
     - A slip before a midamble refreshes a half with a ramp, reads half a
       slip in the pilot slope and leaves the timebase one sample off.
     - high
     - Slip also detected from the pair's slope against the stored half,
       after the pair's timing ramp is removed. A pair with a slip, or in
       the epoch of a slip the equalizer found, does not refresh. Window
       and input timebase move, and the symbols of the old epoch are
       erased.
     - ``ch_eq`` (slip in the last data slot before a midamble and in a
       midamble's prefix), ``ctrl_recovery`` (window and timebase moved),
       ``top_slip_midamble_prefix``, ``top_slip_midamble``,
       ``top_slip_midamble_draw`` and ``top_slip_midamble_t1`` (see DR-24
       and DR-25)
   * - DR-7
     - An uncorrectable channel-store word on a pilot still feeds every
       pilot statistic and turns every tone by 0.055 rad, unflagged.
     - high
     - Per-pilot invalid mask from ECC and erasure, masked pilots left out,
       symbol erased below a minimum count.
     - ``ch_eq`` (bit flips on a pilot)
   * - DR-8
     - Dropping TVALID mid-packet on a soft reset breaks AXI4-Stream and
       merges two symbols into one packet without erasure tags.
     - high
     - The output stage finishes the open packet with erased LLRs and TLAST
       and counts it dropped; a first-beat bit in TUSER.
     - ``obuf_stream``, ``top_reset``
   * - DR-9
     - With N_data = 1 the configuration shadow switches before the previous
       header is checked, so an intact header fails.
     - medium
     - Superframe-shaping configuration copied into each slot descriptor.
     - ``ctrl_sched``, ``regs_apb``
   * - DR-10
     - A 32-sample back-off ramp across tones becomes a gain error after
       smoothing, a -30 dB floor.
     - medium
     - Ramp removed before smoothing and put back after.
     - ``ch_eq`` (back-off ramp)
   * - DR-11
     - Sixteen unscrambled header copies give a 64-periodic spectrum and
       about 22 dB peak-to-average, so the header clips.
     - medium
     - Header tones multiplied by a known ±1 sequence, removed in the
       combiner.
     - ``model_papr`` (every one of 2,002 header words within 1 dB of the
       data's 99.9th-percentile peak-to-average, worst 11.53 dB against
       11.60 dB, and 25 to 30 dB without the sequence), ``top_hdr_clip``
       (with the largest data sample at full scale the header peaks 2.2 to
       2.6 dB below it and passes unsaturated), ``ctrl_header`` (sequence
       removed and copies combined)
   * - DR-12
     - At a 0.45 fractional offset the leakage near DC exceeds the image, and
       a spread bound set from noise alone rejects valid estimates.
     - low
     - Ratio mean over 12 <= \|b\| <= 550 whatever the coarse offset, spread
       bound sized for the leakage.
     - ``est_targets``
   * - SR-1
     - A midamble with an uncorrectable delay-line word or an FFT overflow
       refreshes half the channel store, and the next 128 data symbols
       leave corrupted and unflagged.
     - high
     - A flagged or overflowed pair does not refresh. The skip is counted
       and the half is not counted as refreshed.
     - ``ch_eq`` (flagged midamble)
   * - SR-2
     - A sample-clock offset of 1 ppm drifts 0.15 sample over 64 data slots,
       0.25 rad at tone 560, which outer 1024-QAM points cannot take.
     - high
     - A second-order timing loop in the equalizer removes a per-tone ramp,
       and the input side moves windows by whole samples from one timing
       accumulator.
     - ``top_drift`` (+20 ppm), ``eq_timing``, ``ctrl_timing``; outside CI
       ``top_drift_m20`` and ``top_drift_p1`` (make test-long)
   * - SR-3
     - After a flagged CE symbol, midambles align each half to the corrupted
       stored half, so the halves keep opposite phase errors.
     - high
     - After a flagged CE symbol, data stays erased until the next unflagged
       CE symbol is stored, whatever the midambles do.
     - ``ch_eq`` (flagged CE)
   * - SR-4
     - A slip found late is corrected again in the next, intact superframe,
       whose symbols are then erased.
     - medium
     - A slip report counts only for the superframe that measured it, so a
       superframe timed from its own sync is never moved by an older slip.
     - ``top_slip_late``, ``ctrl_recovery`` (stale slip)
   * - SR-5
     - A multipath timing change of a few samples between superframes drops
       lock and discards good symbols in flight.
     - medium
     - A sync within one prefix of its prediction re-times only its own
       superframe. Lock is dropped only for larger differences.
     - ``ctrl_recovery`` (sync one prefix off)
   * - SR-6
     - The FFT core writes eight bins 256 apart in one cycle, all in the
       same k mod 8 bank of the output buffer.
     - high
     - Output buffer banked by (k + floor(k / 256)) mod 8.
     - ``fft_path`` (distinct banks asserted for the eight bins written
       and the four tones read in each cycle)

2. Sample-clock tracking
========================

The timing loop, the window moves and the estimator's rate term were
reviewed once more before they were built, with the specification of the
rest of the receiver as it stood. The findings are given in the next table,
and each fix is in the specification.

.. list-table:: Findings on sample-clock tracking
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - At -20 ppm every move is -1 sample. When the lane wraps from 0 to 7
       the moved slot's first output cycle is the previous window's last
       beat, so the earlier symbol is flagged and erased.
     - high
     - At a lane wrap the slot start is marked one beat later with
       ``prefix_short`` and the aligner drops one prefix beat fewer.
     - ``ctrl_timing``, ``align_basic``, ``top_drift`` (six wraps, nothing
       erased); outside CI ``top_drift_wrap``
   * - DR-14
     - A move on PAIR2 shifts the last beats of T1, and the corrupted half
       refreshes the channel for 128 symbols unflagged.
     - high
     - Moves only at SYNC, HDR and DATA slots. A pair and the CE keep one
       position, and a move due there waits for the next such slot.
     - ``ctrl_timing`` (move due on a PAIR2), ``top_drift`` (three moves
       deferred past a pair); outside CI ``top_drift_pair2`` (two moves
       deferred)
   * - DR-15
     - Resetting the timing at each CE loses the fraction. With N_data 1 at
       20 ppm the sync is re-timed after about ten superframes, and the
       hand-over from one CE to the next fires spurious moves.
     - high
     - One input-side accumulator, never reset while locked, corrected from
       each returned tau relative to its own value at the CE slot. The CE
       re-bases only the equalizer's ramp.
     - ``ctrl_timing`` (40 superframes of N_data 1 and 2), ``top_drift_short``
       and ``top_drift_short2`` (no re-time, no spurious move; see the known
       issues for the window lag); outside CI ``top_drift_wrap``
   * - DR-16
     - The T1-to-T2 timing step biases the half-band Moose estimate by
       about 0.0056 subcarrier at 20 ppm, with the sign of the populated
       half, and every midamble re-injects it.
     - moderate
     - The estimator adds b r / 2,304 to the fractional offset, with the
       latest published rate.
     - ``est_targets`` at +20 and -20 ppm, ``top_drift`` (EVM of the first
       ten symbols after each midamble against the model)

3. Sync correction and recovery rules
=====================================

The correction of the timing accumulator from confirmed syncs, the wider
bound for a move against the latest one, and the recovery rules of section
7.1 of the specification (erasure by descriptor after a slip, the slip from
a midamble pair, the FFT output buffer's guard and the accounting of
abandoned slots) were reviewed after they were built, from the
specification alone. Cases that hold are listed too, with the test that
runs them. The last two rows were found while debugging a slip before a
midamble.

.. list-table:: Findings on the sync correction and recovery rules
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - N_data 100 and a one-sample slip early in the header slot, so that
       the CE window has the old timing and the header window the new. The
       header's pilots show the slip, the slip rule erases the header, the
       header fails and all 100 data symbols are dropped and counted (1,024
       at the longest superframe).
     - medium (symbols lost, counted)
     - A header is not erased by a slip found in its own pilots, nor by its
       pilot EVM then. Its common phase is taken again with the ramp moved
       by the whole sample (both directions are summed beside the pilot
       statistics), its tones take the updated tau, and the CRC decides.
       The slip is still reported and erases the rest of its epoch.
     - ``ch_eq`` (a header one sample late keeps its tones and reports
       the slip). ``top_slip_in_header``: the design's header passes and no
       symbol is dropped on both seeds. It and the CE-window slip tests
       whose header shows the slip pass only with the reference model's
       rule and its noise figures (see the known issues).
   * - DR-18
     - N_data 8 and a slip of +1 before data symbol 3. The equalizer's
       report arrives while the next superframe's pair is created, so the
       slip is not taken, but its timing report still moves the accumulator
       one sample and the next header moves. With N_data 65 the report
       arrives after the next CE slot, and the 7/8 bound holds off a move
       back.
     - none, holds
     - None. A slip that is not taken leaves its timing report to be
       applied as usual.
     - ``top_slip_stale_eq``, ``top_slip_stale_eq_early``,
       ``top_slip_stale_pair``, ``top_slip_stale_pair_early``,
       ``top_slip_stale_pair_drift`` (20 ppm)
   * - DR-19
     - The far end steps by two samples at a sync. The sync is confirmed,
       the windows stay two samples off, and the correction moves the
       accumulator by 0.5, 0.375, 0.28 and so on, giving two moves and no
       erasure. A step of three samples and one of 256 re-time, one of -257
       drops lock and acquires again, and nothing moves with the timing
       loop off.
     - none, holds
     - None.
     - ``top_sync_step_p2``, ``top_sync_step_m2``, ``top_sync_step_p3``,
       ``top_sync_step_m3``, ``top_sync_step_prefix``,
       ``top_sync_step_far``, ``top_sync_step_untimed``
   * - DR-20
     - A step of +1 at superframe 3 and -1 at superframe 8. The move back
       runs against the latest move and waits for the 7/8 bound, about six
       superframes against about two with 5/8.
     - none, holds
     - None.
     - ``top_sync_step_back`` (slot starts against the model's schedule)
   * - DR-21
     - At 20 ppm three superframes of N_data 200 take the accumulator about
       30 samples from the acquisition grid. The far end restarts after data
       symbol 100, and late reports of the old superframe, one of them a
       slip measured on a window that holds the new preamble, arrive after
       the far-off sync.
     - none, holds
     - None. 54 moves for a drift of 53.5 samples, largest window error
       1.05 samples.
     - ``top_restart_drift``
   * - DR-22
     - A slip inside the CE window. The channel estimate mixes both
       timings, and every later symbol measured against it shows a fraction
       of a sample. On seed 29 of the sweep (896 samples in) the header
       passed, the data reported slips that were not real with a saturated
       pilot EVM, and the EVM-loss verdict came after the next sync and lost
       that superframe. On seed 16 (448 samples in) the header's CRC decided
       on copies that summed near zero, so design and model disagreed. On
       seed 66 (2,040 samples in) the header showed a clean slip and the
       data left with 5,607 wrong signs against 4,650 predicted.
     - high (next intact superframe lost)
     - A header whose pilots show a slip or a quarter-sample residual gives
       up the channel. The superframe's later symbols are erased, report no
       slip, hold both loops and stay out of the EVM-loss count, and the
       store is lost until the next CE. A slipped header is kept only when
       its moved EVM passes the erasure threshold, so a header near the slip
       bound fails on either side of it and moves no window (section 5.8).
       Model figures: moved EVM 1.80 on seed 29, 0.0046 on seed 66.
     - ``top_slip_in_ce_sweep`` (66 seeds in ``make test-long``, the seeds
       file in ``make test``), ``top_slip_in_ce``, ``top_slip_in_ce_edge``,
       ``top_slip_in_ce_lost``, ``top_slip_in_header`` (slip before the
       header window, header kept), ``ch_eq`` (slipped header against the
       erasure threshold)
   * - DR-23
     - A -1 lane-wrap move at the first DATA slot after a midamble pair
       leaves the FFT output buffer 5 cycles to spare, not 6.
     - none, holds
     - The figure in the specification is corrected.
     - ``top_drift_wrap`` (``make test-long``)
   * - DR-24
     - A slip in the middle of the last data window before a midamble gives
       a coarse pilot slope inside its bound and a fine residual of 2.8
       samples. The loop takes it into tau, the pair's ramp is removed with
       that tau, its slope misses the slip, the half is refreshed with the
       slip in it and later symbols leave with wrong timing, untagged.
     - high
     - A symbol without a slip whose fine residual exceeds a quarter sample
       is erased and holds both loops.
     - ``top_slip_midamble_draw``, ``top_slip_midamble`` (coverage build)
   * - DR-25
     - A slip inside the T1 window keeps the pair's slope inside its bound
       and refreshes a half with part of the slip, and symbols leave after
       the window move with a timing error in that half, untagged.
     - high
     - When the first symbol after a refresh reports a slip of the pair's
       superframe and epoch, the stored estimate is given up and the rest
       of the superframe is erased until the next CE.
     - ``top_slip_midamble_t1``

4. First-path acquisition
=========================

The first-path rule of the frame detector, the 15-cycle delay of the
estimator's stream and the longer capture lead (sections 5.2, 6.2 and 7.1
of the specification) were reviewed after they were built, from the
specification, the model and the testbench, without the RTL bodies. The
findings are given in the next table. DR-27, DR-28, DR-30, DR-31 and DR-33
are fixed. DR-29 is improved and DR-26 is traded for a lower false rate.
Both still fail in some draws and are also listed in the known issues.

.. list-table:: Findings on the first-path acquisition
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-26
     - Two paths, the earlier 6 dB down, s samples apart, 15 dB SNR. The
       first path is found in 20 of 20 draws for s from 128 to 248, but in
       9 to 14 for s from 8 to 32, 19 at 64, 14 at 250 and 5 to 12 from
       252 to 255. The other draws report the strongest path. At the top
       level with s = 252 and a back-off of 0, a missed first path left 3.7
       to 4.7 times more wrong-sign soft bits than their magnitudes
       predict. Misses at s of 16 to 48 with the default back-off left no
       more wrong signs than predicted.
     - high (data unflagged for s above 248)
     - Built in part. Candidates are the lobes of the pair-prefix
       correlation, two a beat, so the strongest path's own peaks hide
       none, with the thresholds of section 5.2. A candidate must also
       reach 256 and 10 times the correlation's measured floor, and be the
       largest lobe within seven samples, because a false candidate moves
       the report. From 100 to 254 the first path is found within a sample
       in every draw on seeds 1 to 3, and at 255 in 11 of 12. From 8 to 64
       the strongest path's pair masks the first path's correlation to 120
       to 300, below the floor, and the strongest path is reported in 5 to
       12 of 12 draws a spacing (53 of 72). Before the floor, 4 of 2,000
       preambles of ``det_stats_echo`` were reported 5 to 210 samples off
       either path, and none are now.
     - ``det_first_path_rule`` (fails), ``top_first_path_252``
   * - DR-27
     - A path 256 samples ahead is reported as the first path, where the
       rule names the strongest, and a path 255 ahead is reported at 256.
       Both reports come from the end test of the strongest path's previous
       period.
     - low
     - Built. The end test also needs the pair correlation to exceed the
       metric one period later by a quarter of the chain level or to reach
       7/4 of it, and the search never reaches 256 samples ahead. A path
       at 255 is reported at 254 or 255, and one at 256 is reported at
       255 in 1 of 12 draws, which section 5.2 now leaves free.
     - ``det_first_path_rule``
   * - DR-28
     - An echo 3 dB down 40 samples behind the strongest path at 30 dB SNR
       is reported as a first path 217 samples ahead in 1 of 24 draws, and
       an echo 1 dB down 128 behind once 140 samples ahead. The echo's
       continuing sync correlates with the training tones at multiples of
       8 in the pair-prefix reference. The windows then take 17 samples of
       the echo's previous symbol. Not reproduced at the top level in 32
       superframes.
     - medium (rare, data unflagged)
     - Built. A candidate's pair correlation must be at least twice its
       value one period earlier, and 3/8 of the strongest path's where its
       window holds only syncs, because the sync's leak reaches about 1/4
       of it about 140 samples ahead. The floor of DR-26 removed the last
       three draws of 800 in ``det_echo_behind`` seeds 1 to 5 that took an
       echo about 193 behind as a first path 63 or 64 ahead. No echo
       behind was taken in those draws, in ``det_first_path_rule`` seeds 1
       to 3 or in the 4,000 preambles of ``det_stats`` seeds 1 to 20.
     - ``det_first_path_rule``, ``det_echo_behind``, ``det_stats``
   * - DR-29
     - An echo 1 dB down 128 samples behind at 10 dB SNR. The preamble is
       missed in 9 of 24 draws, against the requirement of 198 in 200. The
       peak of a period moves between the strongest path and the echo, so
       two peaks lie 384 or 128 samples apart and the chain of 6 peaks
       breaks.
     - medium (preamble missed, nothing delivered)
     - Built in part. While armed, a peak up to 514 samples after the last
       one links when its M lies within a factor of two of the chain
       level, a spacing of 384 or more counts two periods, and the lag-256
       sum still takes exact periods only. Now a peak up to four periods
       after the last links while armed and counts its nearest number of
       periods, because two paths 96 to 160 samples apart leave up to three
       periods without a peak. Where the first path's pair masks the later
       path's last period and no peak forms at either end, a fill one
       period after the last chain entry runs the end test and the
       first-path search there, and a report needs 5 periods, not 6. With
       two such paths the plateau can also hold through the pair, and a
       chain reached the pair's repeats 2,048 and 4,096 samples after a
       report, so end tests at those repeats are rejected. Missed in none
       of 12 draws on seeds 1 to 3. In ``det_stats_echo`` seeds 1 to 10,
       198 to 200 of 200 are found, none in the noise-only slots. Seed 2
       fails on two strongest-path ends one sample late and seed 6 on a
       coarse offset 0.271 off at -4.49. Most of the 9 misses left have
       two paths within 2.5 dB, where the metric one period after the true
       end is lifted to 136 to 305 and the end test's ratio of 7/4 fails.
     - ``det_first_path_rule`` (fails), ``det_stats_echo``
   * - DR-30
     - A path at 1/16 of the strongest's power 100 samples ahead at 40 dB
       is taken as the first path in 4 of 24 draws, and one at exactly 1/8
       is missed in 2. The rule is stated in power but applied to the
       detector's metric.
     - low
     - Built. Section 5.2 states the rule on the metrics and a band at the
       ports (1/4 or more always taken, below 1/32 never, free between).
       The path at 1/16 was taken in none of 12 draws.
     - ``det_first_path_rule`` (checks at 1/8 and 1/16 now free)
   * - DR-31
     - The first path's reported end is one sample off on one preamble of
       seeds 6, 7, 11, 12 and 16 of ``det_echo``, and two samples off in 7
       of 380 draws near 253 ahead. A confirmed sync then moves the timing
       accumulator by up to 3/8 or 5/8 sample, not the 1/8 of section 5.10,
       and one sync can move the windows by a sample.
     - low (one-sample move, nothing erased)
     - Figure corrected. Section 5.2 gives a first path's end within one
       sample, and section 5.10 the correction of up to 3/8 sample and the
       one-sample window move that follows. Every draw of ``det_echo`` and
       ``det_echo_jitter`` lies within one sample. A path 7 ahead was
       reported 9 ahead in 1 of 12 draws of ``det_first_path_rule``.
     - ``det_echo_jitter``, ``det_echo`` (both pass)
   * - DR-32
     - The noise variance is the 5-tap smoother's residual even with
       smoothing disabled. On a two-path channel (first path 6 dB down, 240
       samples ahead) at 35 dB SNR it comes out at -8.5 dB of the mean
       \|H\|^2 against a true -35 dB, the MMSE filter shrinks every tone,
       and the EVM is -13.7 dB in design and model alike. About 1,350 of
       6,384 64-QAM hard decisions per symbol are wrong. The soft bits
       predict more wrong signs than occur (1,849 against 15,851 for
       64-QAM, 534 against 12,616 for 256-QAM).
     - high (64-QAM and above unusable on such a channel, soft bits not
       over-confident)
     - The noise variance is taken from the preamble's training pair
       (sections 5.7 and 6.3), and a CE symbol is smoothed only when the
       last stored one left a residual of at most twice that variance, so
       the reset configuration leaves such a channel unsmoothed. The rule
       that software clears ``SMOOTH_ENABLE`` on long channels is gone.
     - ``top_two_path`` and ``top_two_path_bits256`` seed 1 at the reset
       configuration, ``model_llr_calib`` (both two-path cases).
       ``top_two_path_bits`` fails on one weak tone whose LLRs are near zero
       in the model too (see the known issues).
   * - DR-33
     - In SEARCH a gain step requested up to 14 cycles before a sync report
       lands inside the T1 capture (46 cycles with a first path 255 ahead),
       against section 7.3, which keeps the pair free of steps from the
       report on. T1 and T2 then differ in gain, which biases the
       acquisition's estimate.
     - medium (not measured)
     - Built. The detector's armed state leaves on ``det_cond_armed``, and
       the input conditioning raises no request while it is high (section
       7.3 of the specification states the condition at the ports).
     - ``cond_basic`` (no request while armed), the checker of the input
       conditioning, and ``top_gain_search`` (steps landed in T1 on seeds 34
       and 51 before the hold)
   * - DR-34
     - With the gain loop closed, a step taken in lock lands inside a DATA
       slot and most often inside that symbol's FFT window, which then
       holds two gains. The symbol leaves unerased with confident wrong
       soft bits, and the rest of the superframe is equalized with a
       channel of the old gain. The DC estimate held in lock misses the
       offset scaled by the step, and in SEARCH a step inside the sync-slot
       DC window mixes two offsets in the window mean (1 % to 50 % off).
     - high (data unflagged)
     - Built. The radio must step by exactly 2 in amplitude, DC offset
       included. The input conditioning scales its DC estimate at the
       landing and undoes the step on the stream with an exponent of -2 to
       +2, cleared at the next sync slot in lock and at each request in
       SEARCH. A report within 293 cycles of a landing keeps the scaled
       estimate instead of the window mean (sections 5.1 and 7.3 of the
       specification).
     - ``top_gain_fade``, ``top_gain_rise``, ``top_gain_search`` and
       ``top_reset_gain`` against the compensating model, ``cond_basic``,
       the checker of the input conditioning

The cases that hold were worked as well: two first-path candidates (the
earliest is taken), an echo's fold lobe older than a true first path, echoes
6 dB down 200 behind and 3 dB down 40 behind (the strongest is reported in
``det_first_path``), a first path 248 samples ahead with no back-off at the
top level (``top_first_path_far``), the report latency of at most 71 cycles
after the reported end, a sync one prefix late with a first path 255 ahead
(reported 103 cycles after the predicted pair start, inside the 104-cycle
window), and the estimator's budget of 585 cycles. On seeds 4 to 20,
``det_stats`` found 3,400 of 3,400 preambles exactly with no false report,
and ``det_echo`` found 97 of 102 exactly and the rest one sample off.

5. Soft-bit noise variance
==========================

The noise variance from the training pair, the per-superframe smoothing
choice, the channel estimate's own error and the per-symbol noise factor
(sections 4.4, 5.7, 5.8 and 6.3 of the specification) were reviewed from
the requirements and the changed sections before the RTL was written. The
findings and those of the model built from the same text are given in the
next table.

.. list-table:: Findings on the soft-bit noise variance
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-35
     - A header whose own pilots show a slip measures its pilot EVM
       against the old ramp (0.85 against an erasure threshold of 0.125),
       so the EVM erasure would erase it and the CRC would never decide.
     - medium
     - Such a header is not erased for its pilot EVM either.
     - ``top_slip_in_header``, ``ch_eq`` (header one sample late)
   * - DR-36
     - A sample-clock offset of 20 ppm turns T2 against T1 by 0.036
       samples. Over all bins at once that adds 1.9 x 10^-4 to q, four
       times the noise ratio at 40 dB SNR, and every LLR of 1024-QAM would
       be 6.5 dB under-confident.
     - medium
     - C is summed in 8 groups of bins and S is the sum of their
       magnitudes, which leaves less than 3 x 10^-6 at 20 ppm.
     - ``est_targets`` (+20 and -20 ppm), ``top_drift``
   * - DR-37
     - The header's verdict reaches the frame controller after the first
       data symbol's EVM result, so a result counted on arrival could
       return the receiver to search on a superframe whose header then
       fails.
     - medium
     - Each EVM result waits for its header's verdict and is applied in
       order.
     - ``ctrl_recovery`` (a result sent ahead of its verdict)
   * - DR-38
     - A write to ``SMOOTH_ENABLE`` takes effect at a superframe boundary
       of the input side while a midamble pair, or with N_data 1 the CE
       symbol itself, is still in the delay line, so a refresh could be
       smoothed against the CE's choice and its e(k).
     - medium
     - The choice and ``SMOOTH_ENABLE`` are latched when the CE symbol
       reaches the channel estimator and hold until the next one.
     - ``top_first_path_far`` (smoothing cleared), ``top_two_path``
   * - DR-39
     - One distortion figure D for every tone leaves the band edges (whose
       filter passes a late path up to 1.56 times as strongly) and the dips
       of a three-path channel up to 1.4 dB over-confident, 3 dB after a
       channel change.
     - medium
     - D per group of 16 tones, and 1.6 D on \|k\| = 1 and 560.
     - ``model_llr_calib``, ``top_two_path_bits256``
   * - DR-40
     - At 40 dB SNR the predicted pilot EVM is only 4.4 LSBs of the EVM
       format, and a noise factor from rounded EVMs leaves the LLRs 0.8 dB
       over-confident (1.5 dB at 45 dB).
     - medium
     - f is formed from the unrounded sums with 8 significant bits and may
       round up only.
     - ``top_pn_calib``, ``ch_eq``
   * - DR-41
     - f is taken from 40 to 56 pilots and has a 13 to 16 % spread, so
       with a real excess noise about 6 % of symbols are more than 1 dB
       over-confident.
     - low
     - None. The calibration of every tested case stays within twice the
       prediction, and a running mean would delay the factor after a
       change.
     - ``top_pn_calib``, ``model_llr_calib``
   * - DR-42
     - With ``HDR_FAIL_MAX`` 0 a link whose headers all fail would never
       count a symbol toward the EVM loss, and only the watchdog could
       leave TRACK.
     - low
     - Failed-header symbols are left out only while the header rule is
       enabled.
     - ``ctrl_recovery``
   * - DR-43
     - The weak-tone test keeps the strong bins only, and with the window
       on a quarter of the bins fail it, so q over the used bins came out
       25 % low in the model (estimate error 0.31 and 1.33 of sigma_n^2
       against 0.22 and 1.0).
     - medium
     - q is formed over every candidate bin.
     - ``model_llr_calib`` (0.204 and 0.988)
   * - DR-44
     - A data symbol erased before its pilots are measured has no EVM of
       its own, and the text did not say whether it counts toward the EVM
       loss.
     - low
     - It neither counts nor restarts the count.
     - ``ctrl_recovery``
   * - DR-45
     - The sync-slot DC estimate was the plain mean of seven sync periods.
       At a carrier offset away from a multiple of 8/7 subcarrier the
       turning sync and its image stay in it, up to +27 dB over the
       estimate's noise at 40 dB SNR, and on seed 2 of
       ``top_two_path_bits256`` (offset -2.6) a soft bit near DC leaves
       confidently wrong.
     - high
     - A least-squares fit over the seven period sums removes both turning
       parts at the coarse offset. Within 0.3125 subcarrier of a multiple
       of 8 the plain mean is kept, because the fit's noise grows without
       bound there (specification, section 5.1).
     - ``cond_basic`` (offsets -2.6, 4.3 and 0.2), ``top_dc_sweep``,
       ``top_dc_sweep_bpsk``, ``top_two_path_bits256``
   * - DR-46
     - The last three or four data symbols' EVM results reach the frame
       controller after the next superframe's sync slot has begun. An
       EVM-loss run completed then passed through LOST and SEARCH and
       abandoned the next superframe, whose sync had been confirmed on
       time.
     - high (next intact superframe lost)
     - A run completed by a result of an earlier superframe after the sync
       of the one being created was confirmed, re-timed or taken as far
       off enters ACQUIRE on that superframe, counts the lost lock and
       discards the older results still on their way (section 8). The
       controller proof checks that this verdict enters ACQUIRE and that
       every other loss still reaches SEARCH within 16 cycles.
     - ``top_evm_loss_late`` (seeds 1 to 4), ``ctrl_recovery`` (late EVM
       loss), ``make formal`` (``ctrl_return``, depth 24)

6. DC guard
===========

The DC guard that follows the derotated offset, the smoothing beside it
and the doubled variance of the tones next to it (sections 5.7 and 5.9 of
the specification) were worked through against the DC estimate of section
5.1 before the RTL was changed. The findings are given in the next table.

.. list-table:: Findings on the DC guard
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-1
     - The fixed guard \|k\| <= ``DC_GUARD`` must span the whole offset
       range of ±4.5 and erases 12 of the 1,064 data tones, yet the DC
       residual always lands on the tone nearest -eps.
     - low (throughput)
     - The guard is centred on the tone nearest -eps_hat of the set that
       derotated the symbol. ``DC_GUARD`` is its half-width, 3 after
       reset, which erases at most 7 data tones.
     - ``dmp_llr``, ``top_dc_sweep``, ``top_dc_sweep_bpsk``
   * - DC-2
     - A midamble's set is armed while the last data symbols before the
       pair are still in the pipeline. A guard moved at the arm would leave
       the DC residual of those symbols unerased.
     - medium (data unflagged)
     - The centre is looked up by the symbol's ``coef_id``, which the
       corrector stamps at the slot where the coefficients change.
     - ``dmp_llr`` (set armed while a symbol is on its way),
       ``top_dc_sweep``
   * - DC-3
     - With the least-squares DC estimate at \|eps_c\| = 0.3125 (19.0 dB
       over the plain mean's noise) the tone at distance G + 1 from the
       centre carries 2.9 sigma_n^2 at G = 1, 1.2 at G = 2 and 0.62 at
       G = 3 at 40 dB SNR. Below the reset value its soft bits are
       over-confident.
     - medium (soft bits over-confident)
     - The reset value is 3, and the tones at distance G + 1 take twice
       the LLR variance of section 4.4. At the reset value the sweep at
       40 dB measured at most 0.44 sigma_n^2 of residual beside the guard
       (eps = +0.33) and 0.27 further out, and at 10 dB at most 0.10
       beside it. G = 2 would leave about 0.84 sigma_n^2 on the tone at
       distance 3 at eps = +0.33, scaled from the 13.3 measured on k = -1,
       and 1.16 just below \|eps_c\| = 0.3125, which the sweep does not
       reach.
     - ``top_dc_sweep`` seeds 1 to 10, ``top_dc_sweep_bpsk``, ``dmp_llr``
   * - DC-4
     - The 5-tap smoother passes 1/16 of a guard tone's residual power to
       its neighbour. At 40 dB SNR that adds up to 1.08 sigma_n^2 at G = 1
       and 0.12 sigma_n^2 at G = 3 to the estimate error of a tone outside
       the guard, against its own 0.22 sigma_n^2.
     - medium (soft bits over-confident)
     - Each half is smoothed in runs between the guard band and the band
       edges, with one-sided filters at the ends of a run and the guard
       band and runs shorter than five left unsmoothed. e(k) follows the
       filter, and a one-sided filter beside the band takes 2 D.
     - ``ch_eq`` (five guard bands with refreshes), ``top_dc_sweep``
   * - DC-5
     - A write to ``DC_GUARD`` lands at the input side's superframe
       boundary while the last data symbols of the previous superframe are
       still in the pipeline, and would move their guard and the band of
       a stored estimate.
     - low
     - The demapper takes the half-width at each header and the channel
       estimator latches the band with the CE symbol.
     - ``dmp_llr``, ``ch_eq`` (writes after the header and the CE)

7. Findings by test after the DC guard
=======================================

The faults below were found by tests and traced by reading the design and
the model, not by a review of the plan. Their fixes changed sections 3.3,
4.4, 5.2, 5.7, 5.8, 5.9, 5.10, 6.3, 6.5, 7.2 and 8 of the specification
and section 5.4 of the interface specification. No review by reviewers
outside that work was held for the changed sections. DC-3 and DC-4 above
give the guard's reset value and smoothing as they were reviewed, and FT-5
gives them as they are now. DC-5 gives the guard's half-width as it was
reviewed, and FT-8 gives it as it is now.

.. list-table:: Findings by test
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FT-1
     - A CE symbol taken across a slip 64 to 320 samples into its window,
       or under phase noise, leaves an error that is fixed per tone. It is
       multiplicative for the data, so the corner points of 1024-QAM carry
       up to 3.2 times the variance that the soft bits assume, and groups
       whose D overstates the error held the noise factor at 1. Up to 153
       signs at \|LLR\| 16 or more were wrong in one superframe.
     - high (confident wrong soft bits)
     - The channel estimate's share of the variance is taken at the
       equalized point's power, the noise factor's excess is weighted by
       23/8, and the pilots' prediction limits D to sigma_n^2 (sections 4.4
       and 5.8).
     - ``top_slip_in_ce_sweep`` (seeds 1 to 66 in ``make test-long``),
       ``top_pn_calib``, ``top_drift``, ``top_slip_in_ce_edge``,
       ``top_slip_in_header``, all with the confident check,
       ``eq_tone_share``, ``model_llr_calib``
   * - FT-2
     - The estimate's whole offset is taken from the coarse offset, so a
       coarse offset 8 subcarriers off near the edge of the range passes
       every check of section 6.5.
     - high (superframe on the wrong branch)
     - A branch check compares the power of five-tone groups at the edge
       of the pair's populated half when \|eps_c\| exceeds 3.5 (section
       6.5).
     - ``est_checks``, ``top_branch_off``
   * - FT-3
     - The pilots' error sum E was formed from a magnitude whose inputs
       were cut to 15 bits, so at 40 dB SNR it kept about one significant
       bit and the noise factor read up to 1.6 times the exact one.
     - medium (soft bits under-confident)
     - E is taken from the uncut pilot sums through a wide vectoring of its
       own, with its limits stated in section 5.8.
     - ``eq_evm_sum``, ``top_dc_sweep``
   * - FT-4
     - The estimator's transform rounds its multiplier operands to 16
       bits, which puts a floor of about 3.3e-7 under q. At 40 dB 43 of 120
       pairs lay more than 2^-7 from the model's q. The group sums of q
       were also cut to 30 bits.
     - low (q a little high)
     - The estimator's instance of the transform takes 18-bit operands,
       and q's group sums are scaled to 36 bits (section 6.3).
     - ``est_q_floor``, ``est_noise_floor``, ``fft_core_fine``,
       ``top_dc_sweep``
   * - FT-5
     - The one-sided filters beside the DC guard kept 0.60 and 0.375 of the
       estimate's noise, and the 1024-QAM EVM of the tones within 8 of the
       guard's centre lay 1.01 to 1.28 dB above the band's at four offsets
       of the DC sweep.
     - low (EVM beside the guard)
     - The smoothing band stops two tones inside the guard, and
       ``DC_GUARD`` resets to 4 (sections 5.7 and 5.9).
     - ``ch_eq``, ``top_dc_sweep``
   * - FT-6
     - The model formed its coarse offset from the raw samples, and the
       design from the signs of the sync, so the DC fit of section 5.1
       left a different residual near DC in design and model.
     - low (model mismatch)
     - Section 5.2 states the design's coarse offset exactly, and the model
       is built from it.
     - ``top_dc_sweep``, ``top_dc_sweep_bpsk`` (coarse offset checked
       against the model)
   * - FT-7
     - A one-sample slip 1,724 samples into a QPSK data slot at 35 dB
       leaves 564 samples of the window after it. The interference of the
       two timings gave that window a coarse slope past the bound with the
       wrong sign, so the window moved the wrong way and two more slips
       followed, and 21 data symbols left erased instead of about seven.
     - medium (symbols lost, timing thrown off)
     - A slope past the bound is a slip only when the pilots turned by it
       fit better than the plain ones. Otherwise the symbol is erased and
       holds both loops without a slip, and the next symbol reports the
       slip (sections 5.8 and 5.10).
     - ``eq_timing`` (windows that pass the bound with a moved fit worse
       than the plain one), ``top_slip_straddle``.
   * - FT-8
     - The channel estimator, the equalizer and the demapper read their
       configuration from the active copy, which changes at the input-side
       boundary while they still work on the previous superframe about
       1,900 cycles behind. A write to ``LLR_SCALE`` split one 16-QAM
       packet between two scales, and with N_data of 6 or less a write to
       ``DC_GUARD`` reached the header of the superframe before its
       boundary.
     - medium (soft bits at the wrong scale)
     - Each superframe takes ``EQ_EVM``, ``EQ_LOOP``, ``EQ_TIMING`` and
       ``DMP`` with N_data when its preamble pair slot is created, into one
       of four copies that the units select by ``sf_seq`` (section 7.2 of
       the specification, section 5.4 of the interface specification).
     - ``regs_apb`` (copies by superframe), ``dmp_llr`` (the next
       superframe's copy written during a superframe),
       ``top_staged_llr_scale``, ``top_staged_evm_erase``,
       ``top_staged_dc_guard`` (which passes on the design before the fix
       as well).

8. Findings at the ports
========================

The faults below were found by driving the block's ports against the
specification and traced in the design. FT-7 and FT-8 above were found the
same way. Each fix changed the specification sections named in its row,
and no review by reviewers outside that work was held for them. Each test
named below fails on the design before its fix, except where the row says
otherwise.

.. list-table:: Findings at the ports
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT-1
     - With ``HDR_FAIL_MAX`` of 1 to 3 and N_data of 2 to 5, the verdict of
       the last failed header arrives 190 to 1,050 cycles after the next
       superframe's sync slot has ended. Lock was lost at the verdict and
       the slots already created for that superframe were abandoned, so
       the next intact superframe was lost.
     - high (intact superframe lost)
     - A header-failure verdict that belongs to a superframe older than the
       one being created enters ACQUIRE on that superframe, as a late
       EVM-loss verdict does (sections 7.1 and 8).
     - ``top_header_fail_late``, ``ctrl_recovery``, ``make formal``
       (``ctrl_return``)
   * - PT-2
     - A slip report of superframe f that arrives while the SYNC slot of
       f + 1 is being created was taken, because that slot still carried
       the number of f. The window moved at the HDR slot of f + 1 while its
       CE window had not, and every data symbol of f + 1 left erased.
     - high (intact superframe erased)
     - The SYNC slot is the first slot of the next superframe, so from
       its creation a report of the superframe before is dropped and not
       counted (section 5.8).
     - ``top_slip_report_in_sync_slot``, ``ctrl_recovery``
   * - PT-3
     - The soft bits measured the MMSE output y = g s + n against the unit
       points. On a tone in a channel null the inner bits favoured the
       inner levels at \|LLR\| 17 to 31, and 9 to 70 soft bits per run were
       wrong at \|LLR\| 16 or more. Faded tones at 10 to 14 dB left sign
       bits wrong at up to 29.
     - high (confident wrong soft bits)
     - The demapper measures y / g against the unit points with the weight
       g^2 over the noise variance, and the noise factor takes the pilots'
       bias (1 - g)^2 off their error sum (sections 4.4 and 5.8).
     - ``top_null_tones``, ``top_faded_tones``, ``dmp_llr``,
       ``eq_tone_share``
   * - PT-4
     - Over two paths of equal level the frame detector gave two reports
       for one preamble 9 cycles apart, missed syncs whose tones fell in
       exact nulls, and, after a lone sync slot followed at once by a whole
       superframe, restarted its chain at its limit so that the real sync
       was not reported. The same restart lost about one sync in 30 soft
       resets released at random times.
     - high (superframe lost or re-timed)
     - The chain keeps its latest periods at its limit, the sync end is
       judged with the lag-256 correlation, reports are at least 32 cycles
       apart, and a report clears the chain (section 5.2).
     - ``det_two_path``, ``det_two_path_null``, ``det_sync_run``,
       ``top_sync_once_two_paths``, ``top_sync_tone_nulls``,
       ``top_sync_after_lone_sync``, ``top_sync_after_soft_reset`` (which
       passes on the design before the fix as well)
   * - PT-5
     - A sync reported less than 290 valid beats after a reset found the DC
       window not yet full, so the fit loaded nothing, while the report
       still started an acquisition. The data tones 5 to 12 from DC of that
       superframe left wrong at \|LLR\| up to 28.
     - high (confident wrong soft bits)
     - The detector reports no sync until the DC window is full after a
       reset (sections 5.1 and 5.2).
     - ``det_reset_window``, ``top_reset_sync_straddle``
   * - PT-6
     - A far end that returned 2^15 to 2^16 cycles after lock was lost was
       never framed. The schedule issued a marker only when its 16-bit
       stamp was later than the last one, which was kept across the stop,
       so every new marker looked older and was discarded.
     - high (link down for up to 73 us more)
     - The schedule's order state is cleared when it stops (section 7.1).
     - ``top_return_after_long_search``, ``ctrl_recovery``
   * - PT-7
     - After a far-off sync, a tracker delta formed under the old estimator
       set reached the corrector after the new set was taken and ran the
       first data symbols of the next superframe. Their innermost soft bits
       fell to 0.23 to 0.44 of the later symbols' weight.
     - medium (soft bits under-confident)
     - The corrector drops every delta for 576 cycles after it takes a new
       set (section 5.4).
     - ``top_far_sync_old_delta``
   * - PT-8
     - Both synchronized resets were released into the blocks with no
       recovery or removal check on any layout, because every block run
       made its reset input a false path.
     - medium (release timing unchecked)
     - Each block takes its reset from a release register of its own at
       the top level, and each block run times recovery and removal from
       that input at both corners (implementation notes, section 2).
     - ``make pnr`` of every block (implementation notes, section 5.1)
   * - PT-9
     - The frame controller dropped a timing report of a slot created
       before the latest slip move, and kept the record of that move
       across a loss of lock, while an acquisition restarts the slot count
       at 0. After a new lock within 63 slots of a slip move, the reports
       of the new lock were dropped as stale, so its windows went without
       correction for up to 63 slots.
     - medium (windows drift after a re-acquisition)
     - A slip move counts only in the slot numbering it was made in, so
       the record is cleared when the schedule stops and at an acquisition
       (section 5.10).
     - ``ctrl_slip_restart``, ``top_slip_then_reacquire``

9. Frequency-dependent IQ correction
====================================

This section reviews the planned frequency-dependent IQ correction, the
first step after release 1.0, before any of its design work. No part of it
is built, so the tests named in the last column do not exist yet and each
is to be written with the feature.

The frequency-dependent IQ correction was read against the framing, the
acquisition timing, the estimator equations, the error handling and the
targets of the architecture. Each case was computed with a double-precision
NumPy model kept outside the repository. The model sends a training pair in
the time domain through the carrier offset, the mixer, both rail filters and
noise, forms the group means, the refill and the seven-tap fit as written, and
measures the image per group of 16 tones from the fitted taps and the true
rail responses. No RTL, testbench or other project document was read, and no
test was run. The faults found are listed in the next table.

.. list-table:: Review of the frequency-dependent IQ correction
   :header-rows: 1
   :widths: 6 36 8 32 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - FD-1
     - First set after acquisition, or any set from a transmitter with the
       release's framing and N_data up to 64, at 40 dB SNR, f = 0.45, 6 dB
       image rejection, 0.1-sample skew and 10 % cutoff mismatch. With q(0)
       extrapolated linearly from the two groups nearest DC, 18 % of sets miss
       35 dB in some group (worst -27.9 dB) with the Hamming window and 62 %
       (worst -8.1 dB) without it. Flat impairments alone miss in 21 % with the
       window (worst -27.4 dB), so the reset value of the enable bit breaks the
       release target. At 10 dB SNR the bounds of FD-5 reject 19 to 47 % of
       first sets, which abandons the acquisition.
     - High
     - The constant phase of q is taken from a least-squares fit of arg q over
       all 34 measured groups on the basis 1, f and f^3 (a constant 3 x 34
       matrix after one CORDIC pass). The Hamming window is required while the
       enable bit is high. The model then gives a worst group of -37.7 dB at 40
       dB SNR and no reject in 800 first sets at 10 dB.
     - fdiq_refill_first_preamble (both framings, either half first, 40 and 10
       dB SNR, f from 0.05 to 0.45 plus up to 4)
   * - FD-2
     - Flat impairments only (psi 15 degrees, eta 15 %), 40 dB SNR, enable bit
       high. On a refilled set the imaginary part of m is the extrapolated Im
       W(0), so the MSE of m, and of the beta-hat formed from it, lies 12 to 21
       dB above the release's noise-limited -69.9 dB, and 6.4 dB above it with
       the fix of FD-1. The band-average image is -46.8 dB, and -64.1 dB with
       both halves measured, because the fit passes 0.28 of one group's noise
       where the release averages 539 tones.
     - Medium
     - The claim that the release's image and beta-hat figures hold within 1 dB
       is replaced by figures of this step taken from the model, one pair for a
       refilled set and one for two measured halves. The release's figures
       apply with the enable bit low.
     - fdiq_flat_figures
   * - FD-3
     - Alternating preambles, N_data up to 64. A gain step in track moves the
       I/Q gain ratio from 0.5 to 0.8 dB (psi 1 degree, 0.1-sample skew, 10 %
       cutoff mismatch). The next set joins the new half to the kept half, and
       its worst group is -34.4 dB (-29.9 dB for a 0.5 dB change) until the
       other half is measured a superframe later. A refilled half would give
       -56 dB. A half whose own pairs keep failing, or one kept while the
       enable bit was low, ages without limit.
     - Medium
     - The kept half is marked filled, so that the next accepted pair refills
       it, at every granted gain step, at the rising edge of the enable bit, at
       every acquisition, and once it is older than a programmed number of
       superframes (2 after reset).
     - fdiq_kept_half_gain_step
   * - FD-4
     - The slot map puts the next capture 288 + 288 + 48 = 624 cycles after t0,
       not 636, which leaves 54 cycles after the release's 570. With N_data =
       129 and midamble 1 rejected, midamble 2 must refill the other half. The
       refill puts q(0) (a divide, a square root and a reciprocal) and 34
       complex divides at one reciprocal per cycle ahead of m, about 60 cycles
       at six stages a unit. The image-ratio check needs W_fit at 68 centres
       (476 complex multiply-adds), which the budget leaves out.
     - Medium
     - The deadline becomes the requirement's 1,000 cycles. The next pair
       writes its first group near t0 + 1,200 (its T2 bins), so nothing of the
       old set is overwritten before then. The specification gives a cycle
       budget per step (group means, fill, q(0), refill, fit, m, passes,
       checks) with the multipliers that each step uses.
     - fdiq_set_ready_midamble_refill
   * - FD-5
     - 10 dB SNR, f = 0.45, both halves measured. The spread statistic
       ``||g||^2 - w^H F^H F w`` has a median of 0.41 to 0.87, where the
       release's per-tone spread is 0.10 to 0.16 (p99 0.21), so a bound kept
       from the release rejects almost every pair. At 6 dB, 0.1-sample skew and
       10 % cutoff mismatch the largest ``|W_fit|^2`` is -3.8 dB at 40 dB SNR,
       above the -6 dB of the worst required input. None of the three checks
       has a bound.
     - Medium
     - The spread is scaled to per-tone units as 16/61 of the statistic and
       bounded at 0.5. The largest ``|W_fit|^2`` is bounded at -2 dB and the
       in-band variance at 0.04. With the fix of FD-1 every first set of the
       model at 10 dB SNR passes these (600 sets, maxima 0.46, -2.6 dB and
       0.031).
     - fdiq_check_bounds_10db
   * - FD-6
     - Two-ray channel inside the prefix, second ray 2 samples late at 0.95
       amplitude, weak-tone threshold 10 dB below the mean of T1. Tones 443 to
       560 are weak, so groups 27 to 33 of the half (bins 444 to 550) are
       empty. Group 33 has no outer neighbour and groups 28 to 32 have only
       empty ones, so the mean of the neighbours is undefined.
     - Medium
     - A group with fewer than half of its tones used keeps the stored value
       when its half was measured before. Otherwise it takes the linear
       interpolation between the nearest used groups, or the nearest used group
       at an end, in one pass each way over the 34 flops. A half with fewer
       than 17 used groups rejects the set.
     - fdiq_notch_group_fill
   * - FD-7
     - The bin set 12 to 550 holds 539 bins, which is 33 groups of 16 and one
       of 11, not "about 34". P, the mirror of the refill and the per-group
       target depend on the exact map. The target's groups of 16 tones include
       tones 1 to 11 and 551 to 560 (up to absolute 564.45 with the offset),
       which no group contains.
     - Low
     - Group j (0 to 32) covers ``|b|`` = 12 + 16j to 27 + 16j and group 33
       covers 540 to 550, each centred at its mean bin. The target is measured
       over tones K = 16i + 1 to 16i + 16 (i = 0 to 34) on both sides at
       absolute frequency K + eps.
     - fdiq_group_map
   * - FD-8
     - A window move or a slip shifts the read offset of the delay line by one
       sample at a slot start. Taps ``w_-1`` to ``w_-3`` make the last three
       outputs of the window before it read samples across that step, so the
       transient is not confined to the prefix. At 6 dB, 0.1-sample skew and 10
       % cutoff mismatch ``|w_-1|`` is 0.059 and the error is -54 dB of the
       symbol energy.
     - Low
     - None to the datapath. The specification states the transient and bounds
       it at -50 dB of the symbol energy.
     - fdiq_window_move_transient
   * - FD-9
     - The place where the enable bit acts is not given. If the corrector
       zeroes v from the shadowed register, a write of 0 in track takes effect
       at the input-side superframe boundary, while the corrector is four slots
       behind. The last four slots of the old superframe then lose their taps,
       which at 0.1-sample skew leaves a -21 dB image at tone 560 on data
       symbols that are not flagged.
     - Low
     - The estimator applies the bit when it forms a set (v = 0 and beta_0 the
       mean of rho_b), and the set carries it. The corrector never reads the
       register.
     - fdiq_enable_toggle_in_track
   * - FD-10
     - No format is given for group means or taps. At 10 dB SNR, 6 dB,
       0.1-sample skew and 10 % cutoff mismatch, tap components reach 1.02,
       refilled group means 2.14 (0.81 with the fix of FD-1), and ``|W_fit|``
       reaches 2.8 out of band, where the filter raises the noise by up to 10
       dB.
     - Low
     - Group means and taps are 16-bit signed with a range of plus or minus 2
       and saturate. The filter sum has two integer bits more than the
       release's matrix path, and a saturation in the corrector is counted and
       flagged like an input saturation.
     - fdiq_tap_range_10db
