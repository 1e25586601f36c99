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
   detector while the repeated segments make a plateau, and tells the end
   test when the periodic part has ended.

``amr_det_xcorr``
   Correlation of the sign bits of the input with three references of 128
   samples each: the first and second halves of the sync segment (head and
   tail) and the first 128 samples of the training pair's prefix. Each
   reference is cut to eight levels per rail, so each tap is a sign
   comparison and each sum a weighted count of disagreements.

``amr_det_peak``
   The metric M = \|head(m - 128)\|^2 + \|tail(m)\|^2 of every sample m,
   its sum over periods Ms(m) = M(m) + 3/4 Ms(m - 256), a peak search
   over a window of 41 beats, and the first-path search over the lobes of
   the pair-prefix correlation ahead of each peak.

``amr_det_sync``
   The chain of peaks spaced one segment apart, the lag-256 and lag-128
   phase sums for the coarse offset, the arctangent (``amr_cordic_vec``),
   the end test and the report.

Sign quantization makes the cross-correlation independent of the signal
level, and the correlation with the upper-half segment rejects the image,
which a plain lag-256 phase would not.

The unit also passes the conditioned stream on to the estimator 15 cycles
(``EST_DELAY_CYCLES``) late, because a sync reported on a first path ahead
of the strongest arrives after the T1 capture would have started on the
undelayed stream.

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
det_cond_armed        out    1              Plateau test armed (section 4.1)
det_est_valid         out    1              Input beat valid, 15 cycles late
det_est_beat          out    sample_beat_t  Input beat, 15 cycles late
====================  =====  =============  ==========================================

The fields of ``det_ctrl_sync`` hold their values until the next report
or withheld sync (section 4.7).
``cycle`` is the stamp of the beat that holds the sync end of the first
path (the first sample of its pair's prefix) and ``lane`` its lane. ``coarse`` is eps_c in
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
the detector armed. The armed state leaves on ``det_cond_armed``, which
holds the gain-step requests of the input conditioning.

4.2 Peaks
---------

Each beat gives the largest Ms of its eight lanes, the lower lane winning a
tie. A beat is a peak when its value exceeds the 20 older beats, is not
exceeded by the 15 newer beats next to it, and the 16th to 20th newer beats
stay at or below the sum that its own sample would reach one period later
with the same M, M + Ms - floor(Ms / 4). No peak is taken within 20 beats
after another, so two peaks are always more than 160 samples apart, and
every sample between two sync peaks has one of them within reach. A beat 32
beats after the last peak is compared at
Ms + floor(Ms / 8) + floor(Ms / 16), except with the two beats next to it,
and the far newer beats then stay at or below the larger of that and the
grown sum. The sum over periods steadies the peak position, which would
otherwise move by a sample in about 7 % of periods at 10 dB. Against a plain sum over three periods,
the recursive sum gives the last peak of the sync about 3 dB more margin
and needs one delay instead of two.

The allowance on the far newer beats matters while the sum rises through
the first periods of a sync. Over two paths 96 to 160 samples apart the
lobes of the two paths alternate 12 to 20 beats apart, and a lobe of the
later path is followed by the earlier path's lobe of the next period, which
has been summed over one period more. Compared plainly over 20 newer beats,
neither lobe would be a peak until the sum had settled, six to eight periods
into the nine-period sync. The allowance is the lobe's own growth over one
period, 1.75 at the first period and 1 once the sum has settled, so a
settled sum compares as a plain one and a noise peak ahead of the sync is
not taken in place of a much larger first sync lobe.

Over two such paths of similar level the peak of a period can go to either
path by noise, and a peak on the later path puts the earlier path's next
lobe in the dead time. The hold of about 19/16 one period after a peak
keeps the chain on one path, so that its links are of exactly one period
and add lag-256 terms to the coarse offset. The two beats next to the
centre are compared with its plain sum, because a lobe at a beat boundary
can give the last peak the sample on the wrong side, which the hold would
otherwise keep. The next centre's reference value (its sum or its held
sum) and the bound for its far newer beats (its grown sum, or the larger of
that and its held sum) are registered one beat ahead.

Over two paths 96 to 160 samples apart within 2 % in amplitude, with data
before each preamble, the detector reported every preamble once at 35 dB
SNR and 198 to 200 of 200 at 10 dB on ``det_stats_two_path`` seeds 1 to 5,
and superframes sent back to back over such a channel keep their lock and
are all delivered (``top_sync_equal_paths``). The sweep of
``det_stats_two_path_sweep`` found all 288 preambles at 35 dB with the paths
40 to 200 samples apart at amplitude ratios 0.8 to 1.02.

4.3 Chain and coarse offset
---------------------------

A peak 254 to 258 samples after the previous one extends the chain. While
the detector is armed, a peak up to 1,026 samples after the previous one
also extends it when its M lies within a factor of two of the chain level.
With an echo of similar level the peak of a period can move between the two
paths, and the spacing becomes 256 plus or minus the echo delay, or a
period can pass without a peak. Such a spacing counts as the nearest whole number
of periods. The count stops at 14, and the chain goes on linking. Any other
peak starts a new chain.
The chain level is the mean of the chain level and the new
peak's M (not Ms), starting from the first peak. For a peak exactly 256
samples after the previous one the sums are extended as

   L += head(p) head*(p - 256) + tail(p) tail*(p - 256),

   S += tail(p) head*(p),

and S alone is extended for any chained peak. Both sums hold the latest 13
peaks of the chain. The terms of every peak are kept, and each new peak
takes off the S term of the peak 13 before it and the L term of the peak
12 before it, whose link reaches back to a peak that has already left. A
chain that runs into a sync from a lone sync slot, or from the decaying
sums of the slots before it, therefore ends with the sync's own peaks, as
does a chain that started in the sync. eps_lag = 8 arg(L) / 2 pi is
exact modulo 8 subcarriers. eps_split = 16 arg(S) / 2 pi has the range of
16 subcarriers but a bias of a few tenths, because the two halves weight the
segment differently. eps_c is eps_lag moved by 8 subcarriers toward
eps_split when they differ by more than 4, on the side that keeps it within
the acquisition range. Every chained peak whose sums hold an L term sends
L and S, scaled to 18 bits, through the arctangent, and the report uses the
result formed from the peaks before the last one, which is ready by the
time the last peak is checked. A chain whose sums hold no L term has no
coarse offset, and the results still on their way are dropped.

When the centre of the peak window passes two beats beyond one period after
the last chain entry without a peak, a fill is placed exactly one period
after that entry, in its lane, and counts one period. A fill is an entry of
the chain with the level unchanged and no phase products, so the next peak
does not extend L, and its end test
and first-path search run as for a peak. With two paths of similar level 96
to 160 samples apart and the chain on the later path, the first path's pair
masks the later path's last segment, whose peak then does not form, and the
earlier path's last lobe lies within the window of the later path's
previous one, so neither end gives a peak. The fill puts the end test at
the later path's end, where the first-path search finds the earlier path.
With the chain on the earlier path, its last lobe is a peak and its own end
test passes. A fill needs an armed chain of two
periods or more, and at most two follow each other. A real peak less than
21 beats after a fill replaces it and links from the entry before it. The
fill is decided two beats after its position leaves the centre, while the
window still holds its stamp, and eight beats before its end test.

4.4 End test and report
-----------------------

Each peak p is checked when the stream reaches p + 256. The check passes
when all of the following hold:

* the detector is armed;
* the chain counts at least 5 periods;
* the coarse offset was formed in the same chain;
* the pair-prefix correlation at p + 128 is at least 2^16, or at least 2^15
  with M(p + 256) below 7/16 of the chain level or the sync ended by the
  lag test below;
* that correlation exceeds M(p + 256) by a quarter of the chain level, or
  reaches 7/4 of M(p + 256), or the sync has ended by the lag test below.

The last condition rejects the peak one period before the strongest path's
last one when a path up to 256 samples ahead starts its pair there. The
strongest path's sync then still runs at p + 256, and that path's pair
correlation is a quarter of the chain level or less, against a half or more
at a true sync end. An echo 31 to 40 samples behind the strongest path, or
phase noise, lifts M(p + 256) after a true sync end to about a quarter of
the level, and the first form then fails. The pair correlation was at least
1.94 times M(p + 256) at those ends and at most 1.59 times at the rejected
peaks (``det_echo_behind``, ``det_first_path_rule``, ``top_drift_short2``
and ``top_pn_calib``), so the ratio form passes them.

The lag test takes the lag-256 correlation P and the power R of the plateau
test (section 3) over the 32 beats that end two beats before the beat of
p + 256. They hold the period after p moved 9 to 16 samples earlier. The sync
has ended when 2 \|P\| < 3/16 R, a fixed fraction that does not follow the
plateau threshold. Two paths of similar level split the chain level between
them, while the pair leaves M(p + 256) where it is. At a true end the pair
correlation can then fall to about M(p + 256), and M(p + 256) can stay above
7/16 of the level, so without the lag test both the low floor and the last
condition fail. No periodic part is left once the last path's sync has
ended, and by a temporary monitor 2 \|P\| / R was at most 0.15 at those ends
(``det_two_path_null``, ``det_stats_echo``). At the rejected peaks the
strongest path's sync runs on under the earlier path's pair, and 2 \|P\| / R
was at least 0.26 (``det_first_path_rule``, ``det_echo_behind``,
``det_stats_echo``). An echo behind the reported path keeps P high after a
true end, so the lag test cannot replace the two forms above.

The pair that follows a sync starts with a known prefix. Its correlation
has a median of 1.5 x 10^5 at 10 dB SNR, against 6,055 where the sync
continues and a noise mean of 3,744. The sync end is then p + 1, in the next
beat when p is in lane 7. A report clears the chain, and a peak that
arrives in the cycle of the report starts a new chain instead of joining
the one reported. The rest of the same preamble then cannot reach five
periods before its sync ends, and two reports are at least 32 cycles apart.

For 640 beats after a report, which covers the pair, a chain must reach 3/8
of the reported level to be reported, and no end test passes while 224 to
288 or 480 to 544 beats have passed since the report. Those windows hold the
peaks that lie 2,048 or 4,096 samples, plus or minus 256, after the
reported peak, where the pair repeats its prefix in T1 and T2 on every path
of the channel. The decaying sum leaves copies of the
sync peaks for several periods after the sync, and the pair's own tones on
multiples of 8 form a weak periodic copy of the segment. Together they form
a chain that meets a pair-prefix match 2,048 samples after the sync end,
where the pair repeats its prefix. That chain is normally rejected because
the plateau has ended and because of the level rule. With two paths of
similar level the plateau can hold through the pair and the chain can reach
3/8 of the level, and the repeat windows then reject it.

4.5 First path
--------------

The sync repeats every 256 samples, so a path s samples ahead of the
strongest and an echo 256 - s samples behind it leave the same lobe in Ms.
Only the start of the pair's prefix tells them apart, so the candidates are
taken from the pair-prefix correlation c(m). A first path's pair begins s
samples before the strongest path's, and its c peaks 127 samples after its
sync end.

A sample of the previous beat is a candidate when c(m) exceeds the sample
before it, is not exceeded by any of the seven after it, reaches 256 and 10
times the measured floor, and is at least twice c(m - 256). The sync's own
leak into the pair reference repeats every period and fails the last test.
The seven samples after m are in the same beat or the next, which is the
current one. The floor is a sum S of the pair correlations that loses 1/32
of itself a beat and gains the eight values of a beat, so it holds about
32 times the mean of a beat. 10 S is registered and compared with
c(m) x 256, so the floor ends two beats before the candidate's. c(m - 256) comes from a 32-word delay
of the pair correlations, and Ms(m - 128), the sum at the sample before the
implied sync end, from a 16-word delay of the period sums, together with
the stamp of its beat. Each beat keeps its earliest and its latest
candidate, so that neither a skirt lobe of the strongest path nor a weak
early lobe hides a first path in the same beat. A history of 45 beats holds
them.

Two beats before the end test of a peak p, the candidates whose sync end
lies 8 to 255 samples ahead of p + 1 are tested against the peak, and the
flags are registered with the history shift:

* when the pair start lies 128 samples or more ahead, c(m) is at least 3/8
  of c(p + 128) and Ms(m - 128) at least 1/8 of Ms(p);
* when it lies less than 128 samples ahead, c(m) is at least 1/8 of
  c(p + 128) and Ms(m - 128) at least 3/16 of Ms(p).

The oldest candidate that passes, the earlier one of a beat first, is the
first path, and its end m - 127 is reported. Without one the end of p is
reported. The choice is registered one beat before the end test, so the
report keeps its latency. The chain, the end test and the coarse offset are
those of the strongest path.

The two levels of the pair test follow from sign quantization. A pair
window that ends before the strongest path's pair begins sees only that
path's sync, which is 12 dB below its pair, and a path 6 dB down then gives
0.5 to 0.8 of the strongest path's c, while the leak of the sync reaches
about 1/4 of it. A nearer window overlaps the strongest path's pair, which
takes most of the sign decisions, and the same path gives about 1/4. Its
sum must then reach 3/16 of the peak, because at 10 dB SNR the folded sync
lobes there reach 0.17 of the peak with a pair correlation up to 131.

The floor was set from the pair correlation itself. Over the 4,000
preambles of ``det_stats`` (10 dB SNR, seeds 1 to 20), the mean of c over
the sync lay between 11.3 and 25.7, the largest lobe of c between 8 and 255
samples ahead of the strongest path's end was 200, and 43 preambles had one
of 160 or more, 4 one of 192 or more. The tail falls by a factor of e every
13.5, which puts a lobe of 256 at about one preamble in 10^5. The earlier
floor of 128 let lobes of 131 to 193 through in ``det_stats_echo``, where a
second path lowers c(p + 128) and so the relative tests, and those reports
lay 5 to 210 samples off either path. A lobe up to seven samples ahead of a
true first path's lobe was also taken, since the oldest candidate wins.
True first paths 6 dB down at 15 dB SNR give c of 297 to 523 at 100 to 240
samples ahead (``det_echo``, ``det_first_path``), 10 to 26 times the floor.

4.6 Latency
-----------

The input beat, its valid and its stamp are registered first, because the
valid is the enable of most of the detector. The report comes 39 cycles
after the cycle in which the beat holding the strongest path's sync end
was at the input, or 38 cycles when that end is in lane 0. A first path up
to 255 samples ahead puts the report up to 71 cycles after the beat that
holds the reported end (69 in ``det_echo``).

A new sync can be reported at any time after a report, the next
superframe's sync included, under the level rule of section 4.4 for the
first 640 beats.

4.7 Reset and start
-------------------

After reset the detector needs 129 input beats before it can report a
peak, while the delay lines fill. Delayed values are taken as zero until
their line has been written once from known data, so the running sums and
the period sum start clean from any initial state.

A sync whose report falls within the first 290 valid input beats after
reset is withheld at the output. In the receiver the input is valid on
every cycle from the conditioning's first output beat, so these are the
reports for which the conditioning's DC window is not yet full (functional
specification, section 5.2). A saturating count of valid beats sets a flag
at 290, and ``det_ctrl_valid`` is the decision's report gated by that flag.
The decision itself is unchanged, so a withheld sync clears the chain and
starts the level rule and the repeat windows of section 4.4.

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
Pair correlation period  32 x 128 bits  ``amr_ram_1r1w`` (flops)
Period sum half delay    16 x 160 bits  ``amr_ram_1r1w`` (flops)
Peak window              41 entries     Flops, about 2,900 bits after
                                        pruning of unused fields
Candidate history        45 x 92 bits   Flops
Phase term history       13 x 48 and    Flops
                         12 x 50 bits
Estimator stream delay   15 x 273 bits  Flops
=======================  =============  ====================================

The reference levels are constants. The segment levels come from the 8-bit
table of ``amr_seq_pkg`` with a step of 34, and the pair-prefix levels are
computed at elaboration from the training signs with a step of 12.55.

6. Implementation
=================

Synthesis of the unit alone at the slow corner (ASAP7, regular threshold,
2,222 ps) gives 164,370 cells, of which 31,894 are registers, and an area
of 23,393 um^2. The clock is met by the layout estimate with 6 ps to spare,
and the latest path runs from the period sum into the peak window. About
two thirds of the gates are the weighted counts of the three correlators.
The estimator stream holds about 4,100 of the registers. Layout has not
been run. These figures are of the earlier first-path search over the Ms
lobes (about 2,800 registers). The search over the pair correlation replaces
it with about 10,900 bits of delays, history and flags, and has not been
synthesized. Its widest steps are the two 18-bit and two 16-bit compares of
each history slot, registered with the shift, and the priority choice over
90 flags in the next cycle.

Synthesis of ``amr_det_sync`` alone at the same corner gives 17,189 cells,
of which 3,437 are registers, about 1,300 of them in the phase term
history. Its latest path is the multiplier behind the peak input, and its
layout meets both corners (section 5.1 of the amr_ofdm_rx implementation).
The term that leaves each phase sum is taken off in the stage that forms
the increment, so the sum itself keeps a single add.

7. Verification
===============

The detector's own tests drive it directly with conditioned 16-bit samples
built by a double-precision generator from the specification. The channel
applies the offset, r = alpha z + beta z*, multipath, noise and 12-bit
quantization. SNR is the power of a data symbol over the noise power. The
results on the fixed seeds of CI are given in the next table.

========================  ==============================================  ================================
Test                      Conditions                                      Result
========================  ==============================================  ================================
``det_timing``            11 offsets from -4.49 to 4.49 with 0.49 beside  19 of 19 found on each of seeds
                          integer steps, 6 dB image rejection, 15 dB SNR  1 to 3, all exact, latency 39
                          (one at 10 dB), first path strongest with up
                          to three echoes 9 to 26 dB weaker at 6 to 200
                          samples, the next superframe, pairs and
                          midambles at 25 to 40 dB, reset inside a sync,
                          noise, three input cycles without a valid beat
                          inside an armed sync
``det_stats``             200 preambles at 10 dB SNR, offsets to 4.49,    200 of 200 on each of seeds 1 to
                          image rejection 6 to 24.4 dB, echoes as in      20, all exact, no false report,
                          ``det_timing``, then 200 noise-only slots       no report and no armed cycle in
                                                                          noise
``det_echo``              Six preambles over two paths 240 samples        6 of 6 on each of seeds 1 to 5,
                          apart, the later one 6 dB stronger, 15 dB SNR,  8 to 10, 13 to 15 and 17 to 20,
                          10.3 dB image rejection. The first path's end   all exact, latency 69
                          must lie within one sample
``det_echo_jitter``       The scenario of ``det_echo`` on seeds 6, 7,     6 of 6 on each seed within one
                          11, 12 and 16                                   sample, one preamble one sample
                                                                          off on seeds 6, 11, 12 and 16
``det_first_path``        Two candidates, an echo's fold lobe older than  Passes on seeds 1 to 3
                          a true first path, echoes 6 dB down 200 behind
                          and 3 dB down 40 behind at 30 dB, first paths
                          128, 200 and 240 ahead at 15 dB
``det_first_path_rule``   A first path 6 dB down at every spacing from 7  Fails, 18 of 92 draws on each of
                          to 256, paths at 1/8 and 1/16 in the free       seeds 1 to 3 (table below)
                          band, paths at the edges of the band, strong
                          echoes behind, an echo 1 dB down 128 behind
                          at 10 dB
``det_echo_behind``       Echoes 1 to 3 dB down 20 to 255 samples behind  160 draws on each of seeds 1 to
                          the strongest path at 30 dB SNR                 5, none reported ahead
``det_stats_echo``        200 preambles at 10 dB SNR over one echo 1 to   Fails on seeds 2 and 6, 199 or
                          255 samples ahead or behind, 0 to 15 dB below   200 of 200 on seeds 1 to 10
                          the main path, then 200 noise-only slots        (below), none in the noise-only
                                                                          slots
``det_reset_window``      Twelve resets, each released 228 to 299 beats   No report within 290 valid
                          before the end of a sync at 25 dB SNR, then a   beats of a reset, 3 or 4 syncs
                          preamble five slots later that must be found    withheld and 8 reported after
                                                                          the window on each of seeds 1
                                                                          to 3, every later preamble
                                                                          exact
``det_two_path``          40 preambles over two paths 60 to 79 samples    40 of 40 on each of seeds 1 to
                          apart whose amplitudes differ by 3 % or less,   3, one report each
                          10 to 16 dB SNR, random phases, offsets and
                          image rejection. One report a preamble, on
                          the earlier path within one sample or on
                          either path exactly
``det_two_path_null``     Four groups of 16 preambles over two equal      16 of 16 in every group on each
                          paths 40 samples apart, offset 1.3: the         of seeds 1 to 3
                          earlier path at 3/4 of a half turn, which puts
                          sync tones 96 and 352 in nulls, at 13.6, 20
                          and 30 dB SNR, and at a half turn (tones 256
                          and 512) at 20 dB. At least 15 of 16 a group
``det_sync_run``          A lone sync slot directly ahead of a sync at    28 of 28 on each of seeds 1 to
                          15 to 40 dB SNR, then 24 runs of 1 to 14        3, all exact, no other report
                          segments ahead of a sync, half of them with 1
                          to 6 periods of data between, at 15 to 40 dB,
                          echoes as in ``det_timing``
========================  ==============================================  ================================

Each preamble starts at a random sample, so the sync end falls in every
lane. Every path arrives on a sample, so the strongest path's end must be
exact and a first path's end may lie one sample off. 240 samples is the
largest spacing that the default back-off of 16 samples leaves inside the
256-sample prefix.

The failed draws of ``det_first_path_rule`` on seeds 1 to 3 (four offsets
a case and seed, twelve draws a case) are given in the next table. Every
other case passed all its draws. The failures near the strongest path
report the strongest path, because the first path's c lies below the floor
of section 4.5.

=======================================  ======  ==============================
Case                                     Failed  Outcome of the failed draws
=======================================  ======  ==============================
First path 6 dB down, 8 ahead            11      Strongest reported
First path 6 dB down, 12 ahead           12      Strongest reported
First path 6 dB down, 16 ahead           10      Strongest reported
First path 6 dB down, 24 ahead           8       Strongest reported
First path 6 dB down, 32 ahead           7       Strongest reported
First path 6 dB down, 64 ahead           5       Strongest reported
First path 6 dB down, 255 ahead          1       Strongest reported
=======================================  ======  ==============================

The outcomes of ``det_stats_echo`` are given in the next table. A report
on neither path, a coarse offset over budget or a false report fails a
seed, as do fewer than 198 preambles found.

====  =====  ==========================================================
Seed  Found  Failures
====  =====  ==========================================================
1     200    Passes
2     200    Strongest path reported one sample late with a first path
             98 ahead (-1.3 dB) and 199 ahead (-6.3 dB)
3     200    Passes
4     199    Passes, missed with an echo 223 behind (-0.4 dB)
5     200    Passes
6     200    Coarse offset -4.219 for -4.49
7     200    Passes
8     200    Passes
9     200    Passes
10    200    Passes
====  =====  ==========================================================

With an echo 223 behind on seed 4 a real peak 34 samples after the echo's
end takes the place of the fill. On seed 2 a first path 98 or 199 samples
ahead moves the peak of the strongest path's sum by one sample, and its
first-path correlation stays below the floor, so the strongest path is
reported one sample late where section 5.2 asks for its exact end.

The margins of the first-path rule were read from the correlations of
``det_first_path_rule`` seed 1 and ``det_stats`` seeds 1, 3, 4, 7, 11 and 13,
printed by a temporary monitor. A first path 6 dB down at 15 dB SNR gives a
pair correlation of 0.48 to 0.8 of the strongest path's when it lies 250 to
255 samples ahead, and 0.2 to 0.45 (123 to 206) when it lies 8 to 32 ahead,
with sums of 0.27 to 0.34 of the peak. At 10 dB the candidates of
``det_stats`` that pass the pair tests less than 128 samples ahead carry sums
of 0.13 to 0.17 of the peak and correlations up to 131, which the floor of
256 now keeps out. Those 128 or more samples ahead come mostly from the
sync's leak about 140 samples ahead, at up to 0.26 of the strongest path's
correlation. None of the 4,000 preambles of ``det_stats`` on seeds 1 to 20
took a first path.

8. Limits
=========

Paths less than 8 samples ahead of the strongest are not separated from it,
and the back-off covers them. A first path's end is found within one sample
only, and so are the ends of the search range. A first path 6 dB down at
15 dB SNR is found, within one sample, in every draw of
``det_first_path_rule`` from 100 to 254 samples ahead. From 8 to 64 samples
ahead it is missed in 5 to 12 of 12 draws a spacing, because the strongest
path's pair masks its correlation below the floor of 256, and the report
then falls back to the strongest path. At 255 one draw in 12 fell back.
The floor trades these first paths for a
false first path in about one preamble in 10^5 at 10 dB SNR.
``det_first_path_rule`` takes the paths at 1/8 and 1/16 as free, and
still requires a path 8 or 255 samples ahead at 1/4 or more to be taken and
a path 7 or 256 ahead not to be, which the present text of section 5.2
leaves free.

The detector has not been run below 10 dB SNR in a regression test.
