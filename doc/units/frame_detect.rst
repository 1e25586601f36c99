..
   ===========================================================================
   frame_detect.rst : amr_frame_detect microarchitecture
   ===========================================================================

=============================
Frame detector
=============================

1. Design
=========

``amr_frame_detect`` watches the undelayed conditioned stream in every state
of the receiver and reports each sync it confirms with the cycle stamp and
lane of the sync end and the coarse offset eps_c. It has no backpressure and
advances on every valid input beat. Four blocks are placed in a row:

``amr_det_lag``
   Lag-256 delay-and-correlate on samples rounded to 8 bits. It arms the
   detector while the repeated segments make a plateau.

``amr_det_xcorr``
   Correlation of the sign bits of the input with three references of 128
   samples each: the first and second halves of the sync segment (head and
   tail) and the first 128 samples of the training pair's prefix. Each
   reference is cut to eight levels per rail, so each tap is a sign
   comparison and each sum a weighted count of disagreements.

``amr_det_peak``
   The metric M = \|head(m - 128)\|^2 + \|tail(m)\|^2 of every sample m,
   its sum over periods Ms(m) = M(m) + 3/4 Ms(m - 256), and a peak search
   over a window of 41 beats.

``amr_det_sync``
   The chain of peaks spaced one segment apart, the lag-256 and lag-128
   phase sums for the coarse offset, the arctangent (``amr_cordic_vec``),
   the end test and the report.

Sign quantization makes the cross-correlation independent of the signal
level, and the correlation with the upper-half segment rejects the image,
which a plain lag-256 phase would not.

2. Ports
========

The ports are listed in the next table.

====================  =====  =============  ==========================================
Port                  Dir    Type           Description
====================  =====  =============  ==========================================
cfg                   in     cfg_det_t      Plateau threshold and minimum length
cond_det_valid        in     1              Input beat valid
cond_det_beat         in     sample_beat_t  Eight conditioned samples
ctrl_det_cycle        in     CYCLE_W        Stamp of the input beat
det_ctrl_valid        out    1              One-cycle pulse per confirmed sync
det_ctrl_sync         out    det_sync_t     Stamp, lane, coarse offset and metric
====================  =====  =============  ==========================================

The fields of ``det_ctrl_sync`` hold their values until the next report.
``cycle`` is the stamp of the beat that holds the sync end (the first
sample of the pair's prefix) and ``lane`` its lane. ``coarse`` is eps_c in
subcarriers, signed, with 8 fraction bits. ``metric`` is the chain level of
section 4.3 (the squared sign correlation divided by 256). It lies near
500 at 10 dB SNR and near 2,300 without noise.

3. Configuration
================

The configuration fields and their proposed reset values are given in the
next table.

=============  ========  ===============================================
Field          Reset     Meaning
=============  ========  ===============================================
threshold      0x2666    Plateau threshold as a fraction of 2^16 (0.15)
plateau_min    48        Beats above the threshold that arm the detector
=============  ========  ===============================================

The plateau test is 2 \|P\| >= threshold / 2^16 x R, where P is the lag-256
correlation over 32 beats and R the power over 64 beats, so that R covers
both windows of the product. \|P\| is taken as max + 3/8 min of the rail
magnitudes, which lies within 7 % of the true value. Because the sync has
70 of the 1,120 active tones and no boost, its own SNR is 12 dB below the
data SNR. At 10 dB data SNR and 6 dB image rejection the plateau can fall
to about 0.2, which sets the default threshold.

4. Operation
============

4.1 Arming
----------

The detector is armed when the plateau test has held for ``plateau_min``
consecutive beats. It stays armed for 48 beats after the last beat that
passed the test, so that dips at low SNR do not disarm it. A report needs
the detector armed.

4.2 Peaks
---------

Each beat gives the largest Ms of its eight lanes, the lower lane winning a
tie. A beat is a peak when its value exceeds the 20 older beats and is not
exceeded by the 20 newer ones, so two peaks are always more than 160
samples apart and every sample between two sync peaks has one of them
within reach. The sum over periods steadies the peak position, which would
otherwise move by a sample in about 7 % of periods at 10 dB. Against a
plain sum over three periods, the recursive sum gives the last peak of the
sync about 3 dB more margin and needs one delay instead of two.

4.3 Chain and coarse offset
---------------------------

A peak 254 to 258 samples after the previous one extends the chain,
otherwise it starts a new chain. The chain level is the mean of the chain
level and the new peak's M (not Ms), starting from the first peak. For a
peak exactly 256 samples after the previous one the sums are extended as

   L += head(p) head*(p - 256) + tail(p) tail*(p - 256),

   S += tail(p) head*(p),

and S alone is extended for any chained peak. eps_lag = 8 arg(L) / 2 pi is
exact modulo 8 subcarriers. eps_split = 16 arg(S) / 2 pi has the range of
16 subcarriers but a bias of a few tenths, because the two halves weight the
segment differently. eps_c is eps_lag moved by 8 subcarriers toward
eps_split when they differ by more than 4, on the side that keeps it within
the acquisition range. Every chained peak sends L and S, scaled to 18 bits,
through the arctangent, and the report uses the result formed from the
peaks before the last one, which is ready by the time the last peak is
checked.

4.4 End test and report
-----------------------

Each peak p is checked when the stream reaches p + 256. The check passes
when all of the following hold:

* the detector is armed;
* the chain holds at least 6 peaks;
* the coarse offset was formed in the same chain;
* the pair-prefix correlation at p + 128 is at least 2^16, or at least 2^15
  with M(p + 256) below 7/16 of the chain level.

The pair that follows a sync starts with a known prefix. Its correlation
has a median of 1.5 x 10^5 at 10 dB SNR, against 6,055 where the sync
continues and a noise mean of 3,744. The sync end is then p + 1, in the next
beat when p is in lane 7. A report clears the chain.

For 640 beats after a report, which covers the pair, a chain must reach 3/8
of the reported level to be reported. The decaying sum leaves copies of the
sync peaks for several periods after the sync, and the pair's own tones on
multiples of 8 form a weak periodic copy of the segment. Together they form
a chain that meets a pair-prefix match 2,048 samples after the sync end,
where the pair repeats its prefix. That chain is rejected twice, because
the plateau has ended and because of the level rule.

4.5 Latency
-----------

The input beat, its valid and its stamp are registered first, because the
valid is the enable of most of the detector. The report comes 39 cycles
after the cycle in which the beat holding the sync end was at the input,
or 38 cycles when the sync end is in lane 0.

A new sync can be reported at any time after a report, the next
superframe's sync included, under the level rule of section 4.4 for the
first 640 beats.

4.6 Reset and start
-------------------

After reset the detector needs 129 input beats before it can report a
peak, while the delay lines fill. Delayed values are taken as zero until
their line has been written once from known data, so the running sums and
the period sum start clean from any initial state.

5. Storage
==========

The larger arrays are listed in the next table.

=======================  =============  ====================================
Array                    Size           Implementation
=======================  =============  ====================================
Lag-256 sample delay     32 x 128 bits  ``amr_ram_1r1w`` (flops)
Lag product history      32 x 40 bits   Flops
Power history            64 x 20 bits   Flops
Head delay               16 x 192 bits  Flops
Period sum delay         32 x 144 bits  ``amr_ram_1r1w`` (register file)
Pair correlation delay   16 x 128 bits  Flops
Peak window              41 entries     Flops, about 2,900 bits after
                                        pruning of unused fields
=======================  =============  ====================================

The reference levels are constants. The segment levels come from the 8-bit
table of ``amr_seq_pkg`` with a step of 34, and the pair-prefix levels are
computed at elaboration from the training signs with a step of 12.55.

6. Implementation
=================

Synthesis of the unit alone at the slow corner (ASAP7, regular threshold,
2,222 ps) gives 140,146 cells, of which 24,540 are registers, and an area of
19,802 um^2. The clock is met by the layout estimate with 9 ps to spare, and
the latest path runs from the period sum into the peak window. About two
thirds of the gates are the weighted counts of the three correlators. Layout
has not been run.

7. Verification
===============

Two tests drive the detector directly with conditioned 16-bit samples built
by a double-precision generator from the specification. The channel applies
the offset, r = alpha z + beta z*, multipath with the first path strongest
and up to three echoes 9 to 26 dB weaker at delays of 6 to 200 samples,
noise and 12-bit quantization. SNR is the power of a data symbol over the
noise power. The results on fixed seeds are given in the next table.

===============  ==============================================  ================================
Test             Conditions                                      Result
===============  ==============================================  ================================
``det_timing``   11 offsets from -4.49 to 4.49 with 0.49 beside  19 of 19 found on each of seeds
                 integer steps, 6 dB image rejection, 15 dB SNR  1 to 6, all exact, worst coarse
                 (one at 10 dB), the next superframe, pairs and  error 0.099, latency 39
                 midambles at 25 to 40 dB, reset inside a sync,
                 noise, three input cycles without a valid beat
                 inside an armed sync
``det_stats``    200 preambles at 10 dB SNR, offsets to 4.49,    200 of 200 on each of seeds 1 to
                 image rejection 6 to 24.4 dB, then 200          10, all exact, no false report,
                 noise-only slots                                no report and no armed cycle in
                                                                 noise, worst coarse error 0.083
===============  ==============================================  ================================

Each preamble starts at a random sample, so the sync end falls in every
lane. CI runs seeds 1 to 3 of each test.

A third test, ``det_echo``, sends six preambles over two paths 240
samples apart, the later one 6 dB stronger, at 15 dB SNR. 240 samples is
the largest spacing that the default back-off of 16 samples leaves inside
the 256-sample prefix. The expected sync end is that of the first path.
The test fails on seeds 1 to 3: every sync is found with the right coarse
offset, but its end is reported 240 samples late, on the stronger path.
The same happened with the later path 8, 32, 96 and 160 samples behind.

The checker asserts a one-cycle report, at least 32 cycles between reports,
peaks at least 21 cycles apart, no report without the plateau, known
outputs and no report in reset.

8. Limits
=========

The timing is exact when the first path is the strongest. With a later path
stronger than the first, the reported end follows the stronger path, as
the functional specification, section 5.2, states. Two obstacles stand
in the way of timing on a weaker first path. The sync is periodic, so a
path 240 samples early and one 16 samples late give the same peak pattern,
and only the pair's prefix tells them apart. And the frame controller starts
the capture of T1 60 cycles after the reported end, while the end test
checks the last peak p only when the stream reaches p + 256. With the
paths 240 samples apart that is 62 cycles after the first path's end, so
a report that corrects the end then comes too late for the capture. A fix
needs an end test that decides on the prefix correlation alone, 16 cycles
earlier, or an earlier capture inside the pair's prefix. Both change the
detector's latency or the frame controller's schedule, and neither has
been made.

A trial kept the strongest beat 9 to 159 samples after each chain peak as
a possible earlier path and tested its pair correlation one period later,
as the end test does. It reported the first path of ``det_echo`` within
one sample in 5 of the 6 syncs of seed 1, where that correlation was about
64 to 71 in metric units. In the single-path syncs of ``det_stats`` at
10 dB, though, the same test saw noise up to 81 (76 at the 99th
percentile), and one early report appeared in 200 preambles. A threshold
cannot separate the two, so the trial was not kept.

The detector has not been run below 10 dB SNR in a regression test.
