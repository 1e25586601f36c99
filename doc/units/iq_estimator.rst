..
   ===========================================================================
   iq_estimator.rst : IQ imbalance and carrier offset estimator
   ===========================================================================

==============================
IQ and offset estimator
==============================

1. Design
=========

``amr_iq_estimator`` measures the IQ imbalance and the fractional carrier
offset from the training pair and returns the corrector's coefficient set
and NCO step, together with the noise ratio q of the pair. It works on the
undelayed conditioned stream. A start marks
the first beat of the T1 window, and the 512 beats from there (T1, then
T2) pass through an optional Hamming window into the unit's own streaming
FFT core, which takes 18-bit multiplier operands to keep its rounding out
of the noise ratio. The bins that the ratio needs are kept in a bin store. A
sequencer reads the tone pairs (b, -b) in the order in which the core
completes them and feeds two ratio lanes, which sum the per-tone ratio,
its square, the Moose term and the pair power. A sequential stage then
forms the mean ratio, runs the four fixed-point passes through one square
root and one reciprocal, computes the coefficients and the offset, and
applies the checks. The noise ratio is formed beside it by a stage of its
own. The equations are those of the functional specification, section
6, in the convention r = alpha z + beta z*.

The unit is built from the modules in the next table, listed in
``rtl/est.f``.

=========================  ===================================================
Module                     Content
=========================  ===================================================
amr_iq_estimator           Top, pipeline flush, loop rate, result register
amr_est_capture            Start and beat count, window, level of T1, flags
amr_fft_core               Streaming 2,048-point transform (FFT unit)
amr_est_bins               Normalization, bin store, T1 power, pair sequencer
amr_est_edge               Band-edge powers and the branch test
amr_est_ratio_lane         Per-tone ratio, square and Moose term, two of them
amr_est_post               Sequence, shared arithmetic, sums, result
amr_est_passes             Mean ratio, alpha and beta passes
amr_est_coef               Determinant and coefficients
amr_est_offset             Fractional offset, rate term, total offset
amr_est_checks             Spread and offset tests, reject bits
amr_est_noise              Noise ratio from the group sums
amr_est_table_pkg          Window, output-cycle map and pair schedule
=========================  ===================================================

The table package is written by ``scripts/gen_est_tables.py`` and must be
regenerated, never edited.

2. Ports
========

The ports are listed in the next table.

====================  =====  ===========  ====================================
Port                  Dir    Type         Description
====================  =====  ===========  ====================================
clk                   in     1            Clock
rst_n                 in     1            Asynchronous reset, active low
cfg                   in     cfg_est_t    Window enable, check bounds
cond_est_valid        in     1            Conditioned beat valid
cond_est_beat         in     sample_beat  Eight samples with sat and unc
ctrl_est_start        in     1            Beat is the first of T1
ctrl_est_lower_half   in     1            The pair populates k = -1 to -560
ctrl_est_coarse       in     12           eps_c, 8 fractional bits
ctrl_est_acquire      in     1            The pair is that of an acquisition
eq_est_timing         in     timing_t     Published loop state, rate used
est_ctrl_valid        out    1            One-cycle pulse with a new result
est_ctrl_result       out    est_result   Coefficients, step, offsets, q, checks
====================  =====  ===========  ====================================

``ctrl_est_start``, ``ctrl_est_lower_half``, ``ctrl_est_coarse`` and
``ctrl_est_acquire`` are taken in the cycle in which both
``ctrl_est_start`` and ``cond_est_valid`` are high. A start without a valid beat is ignored. Only
valid beats are counted into the windows. ``est_ctrl_result`` keeps the
last result until the next ``est_ctrl_valid``. The rate of the latest
``eq_est_timing`` with ``valid`` set is held, and each start takes the
value held in its cycle, or zero when ``ctrl_est_acquire`` is high.

3. Operation
============

3.1 Capture and window
----------------------

Beat n of a window holds samples 8n to 8n + 7. With ``cfg.window_enable``
set, sample m of each window is multiplied by
w(m) = 0.54 - 0.46 cos(2 pi m / 2047), held as an unsigned value with 15
fractional bits and rounded back to 16 bits. With the window off the
samples pass unchanged. The capture stage takes four cycles.

The capture ORs the magnitude of every windowed T1 sample. With e the
position of the leading one, the bins of both windows are later shifted
right by max(0, e - 9) with rounding. For an OFDM training symbol this
places the mean tone between 2^11 and 2^12, about 24 dB below the 16-bit
limit. A ``sat`` or ``unc`` flag on any of the 512 beats sets the
``flagged`` check.

3.2 Bin store
-------------

Output cycle t of a core window carries bins k1 + 256 l in lane l, with
k1 the bit reversal of t. The pair (b, -b) with b = k1 + 256 l lies in
cycle t and in the cycle of 256 - k1, lane 7 - l. Only lanes 0, 1, 2, 5, 6
and 7 can hold a bin with 12 <= \|b\| <= 550, so only these are kept. Each
bin is normalized, saturated to +-32767 and stored with a clip bit.

The two cycles of a pair class share one address, and the earlier one is
written to an early bank and the later one to a late bank. Class 0 holds
the two cycles that are their own mirror (k1 = 0 in the early bank,
k1 = 128 in the late one). T1 and T2 have their own banks, so there are
four.

3.3 Weak-tone threshold
-----------------------

During T1 the populated bins of the candidate set are squared, each power
is shifted right by 9 and the powers are summed (the sum S). A tone is
used only when its T1 power P, with the same shift, satisfies
539 P >= S / 2^weak_shift, which is the specification's comparison with
the mean over the 539 candidate bins multiplied out. The sequencer starts
only after S is complete.

With \|m_c\| below 11, which covers the coarse range, every bin with
12 <= \|b\| <= 550 on the populated side maps to a populated tone, so the
candidate set does not depend on the coarse offset.

3.4 Pair sequence
-----------------

The schedule lists 283 steps of up to two pairs, in the order in which the
core completes the pair classes. A step is issued once its class's later
T2 cycle has been written and the threshold is known. It reads one
address of all four banks, and the next cycle hands each lane its four
bins. For a lower-half pair the populated bin is the negative one. Each
lane takes one pair per cycle, so the 539 pairs take 283 issue cycles.

3.5 Ratio lanes
---------------

For each pair a lane forms num = R1(-b) R1(b) + R2(-b) R2(b),
den = \|R1(b)\|^2 + \|R2(b)\|^2 and R1*(b) R2(b) with one 16x16 multiply
per product. The reciprocal of den is taken through the common
reciprocal, whose latency is absorbed by an eight-entry queue of
numerators. The ratio rho_b is rounded to 14 fractional bits and
saturated to +-2. A lane sums rho_b, \|rho_b\|^2 and the Moose term, and
counts the tones used. A tone is left out when it is weak, when any of its
four bins clipped, or when den is zero.

For the noise ratio a lane also sums den and the Moose term per group of
\|b\| over every candidate pair, weak, clipped or not, and sums den over
all of them. The schedule table gives the group of each pair. These sums
take the products whole, without rounding, because q is the small
difference between two of them.

3.6 Mean, passes and coefficients
---------------------------------

The post stage adds the two lanes' sums. beta_0 is the sum of rho_b
multiplied by the reciprocal of the count. Each of the four passes squares
Im beta, takes the square root of 1 - Im^2 beta and its reciprocal, and
forms alpha and the next beta = beta_0 alpha*. The result uses alpha of
the fourth pass and the beta computed from it, so that beta / alpha*
equals beta_0. D = \|alpha\|^2 - \|beta\|^2 goes through the reciprocal
once more, and the four coefficients are formed with it.

The offset is eps_f = angle(sum R1*(b) R2(b)) / 2 pi, taken by the CORDIC
after the sum is shifted into 18 bits. The sample-clock term b r / 2,304
of the functional specification, section 5.10, is added to the angle,
and the sum wraps modulo one subcarrier into [-0.5, 0.5). The term is
formed while the lanes run, in four pipeline stages from the start's half,
coarse offset and rate. With b2 = 2b = +-561 + 2 m_c it is
q r16 / 2^19 in 2^-16 subcarrier, where q = round(b2 7,282 / 2^8) stands
for b2 2^8 / 9 and r16 is the rate rounded to 18 fractional bits and
saturated to 16 bits. The error of the term is below 2e-5 subcarrier over
the rate range of +-20 ppm. Then m = round(eps_c - eps_f), rounding halves
up, eps_hat = m + eps_f and the NCO step is -eps_hat 2^21 computed from
eps_f with 16 fractional bits. The wrap changes m by one and leaves
eps_hat as it was.

3.7 Noise ratio
---------------

``amr_est_noise`` starts when the lane sums are complete and takes 68
cycles, well inside the 172 cycles that the passes and coefficients take,
so the result cycle does not move. The sums are scaled by the one shift
that gives the total power P 36 bits, which leaves them whole at the
bin store's normal level. Near q = 2^-20 a group's P_j - 2 \|C_j\| is
only about 2^-20 of P_j, so every bit cut from the sums before the
difference is formed costs a bit of q. For each of the eight groups j the stage
forms N_j = P_j^2 - 4 \|C_j\|^2 from the squares of 18-bit halves, kept
from bit 26, and the part

   P_j - 2 \|C_j\| = N_j / (P_j + 2 \|C_j\|).

Only the denominator needs 2 \|C_j\|, which the common square root gives
to 16 bits, so the part keeps the precision of the exact N_j. One group
enters every three cycles. The parts are summed with 8 fractional bits to
D, and q = D / (P - D) is taken through the common reciprocal, rounded to
the 11-bit mantissa and saturated to 0 below and 2047/1024 above. A group
without a used tone contributes nothing. The two lanes' Moose sums of a
group are sign-extended before they are added, because the component of
C_j across its axis is small and the lanes often hold it with opposite
signs.

3.8 Checks
----------

The checks are those of the functional specification, section 6.5. The
check bounds use the formats of the next table.

===============  ==========================================================
Field            Format
===============  ==========================================================
im_beta_max      Unsigned, 16 fractional bits, compared with \|Im beta\|
image_max        Unsigned, 16 fractional bits, compared with \|beta\|^2
spread_max       Unsigned, 16 fractional bits, compared with the spread
offset_max       Unsigned, 12 fractional bits (subcarriers)
weak_shift       Threshold is the mean T1 power times 2^-weak_shift
===============  ==========================================================

The spread test compares the sum of \|rho_b\|^2 with
n (spread_max + \|beta_0\|^2), which equals the mean of
\|rho_b - beta_0\|^2 against spread_max without a divide. An FFT overflow
in either window sets ``flagged`` as well, because the bins of such a
window are not meaningful.

``amr_est_edge`` forms the branch test from the normalized tones of core
lanes 2 and 5, which carry bins 512 to 767 and -768 to -513, so the edge
region of either half passes one bin a cycle and needs no store. The
position of each bin against the edge comes from the bit-reversed output
cycle and m_c. Each bin power is (re^2 + im^2) / 2^9, truncated as for the
T1 power sum, and the group sums take 27 bits. The sums are scaled and
compared in two registered stages after the last T2 cycle, so the result
is ready about 520 cycles before the post stage reads it, which the bound
checker asserts.

4. Formats
==========

The internal and result formats are given in the next table.

======================  ========  ==========  ================================
Value                   Bits      Fraction    Note
======================  ========  ==========  ================================
Stored bin              2 x 16    none        Normalized, +-32767
rho_b                   2 x 16    14          Saturated at +-2
Sum of rho_b            2 x 26    14
Sum of \|rho_b\|^2      32        18
Moose term              2 x 43    none        Whole products
Group sums              3 x 40    none        Per lane and group of \|b\|
Scaled sums of q        36        none        P with its leading one at bit 35
Noise ratio             16        none        Mantissa x 2^-(exponent + 10)
Working alpha, beta     2 x 16    14          Post stage
c11 to c22              18        14          Result
nco_step                32        32          Turns per sample, 2^-32
eps_hat, eps_frac       16        12          Rounded from 16 bits
beta_re, beta_im        18        16          Two low bits zero
======================  ========  ==========  ================================

5. Timing
=========

The latencies are listed in the next table, counted from the cycle of the
last T2 beat at the input (t0).

==================================  =============================
Event                               Cycle
==================================  =============================
First T2 bin from the core          t0 + 36
Last pair step issued               t0 + 371
Both lanes drained                  t0 + 391
Noise ratio formed                  t0 + 461
est_ctrl_valid                      t0 + 570
Requirement                         t0 + 1,000
==================================  =============================

Synthesis of the unit alone at the slow corner gives 219,322 cells and
meets the 2,222 ps clock with 56 ps to spare by the layout estimate, with
the noise ratio (15,232 cells in ``amr_est_noise``, 17 ps to spare alone
by the same estimate, at the sum of two lanes' group values). These
figures predate the transform's 18-bit operands, whose rotators and DFT8
came to about 7,000 cells more when laid out, and the unit was not
synthesized again. The layout figures of the parts are given in the
implementation document.

The latency is fixed while the common blocks keep their latencies. Every
stage holds at most one multiply or one add of about 32 bits. The
multipliers are 16x16, but for the 18x16 twiddle multipliers of the
transform, whose latency is that of the data path's core. The
post stage is a state machine that shares four multipliers, one
reciprocal, one square root and one CORDIC, and gives each variable
shift, multiply and rounding a state of its own. The state machine,
the shared blocks and the operand selection sit in ``amr_est_post``,
which sends each step as a strobe to the registers of the passes
(``amr_est_passes``) and of the coefficients (``amr_est_coef``).

6. Memories
===========

The bin store is the only array over 4,096 bits. It is listed in the next
table.

==============================  =======  ========  =============================
Array                           Words    Bits      Access
==============================  =======  ========  =============================
T1 early, T1 late, T2 early,    128      198       One write per output cycle,
T2 late                                            one read per issued step
==============================  =======  ========  =============================

Each bank is an ``amr_ram_1r1w`` wrapper. A step reads a class only in a
cycle after its last write, so no read meets a write to the same word. The
ratio queue (2 x 8 x 70 bits), the group sums (2 x 8 x 3 x 40 bits) and
the window and schedule tables are
flops and constants.

7. Restart and reset
====================

A start while an earlier capture, transform or computation is in progress
abandons the earlier pair. The core needs windows at least 256 cycles
apart, so one cycle after a start a synchronous flush clears the control
state of the transform, the bin store, the lanes and the post stage:
counters, valid and first flags, the sequencer, the sums and the state
machine. Data registers are not cleared. The capture stage drops the older
beats still in its pipeline, so the core gets no beat in the cycle of the
flush, and the start beat reaches it three cycles later.

The common square root, reciprocal and CORDIC are not flushed. Each lane
counts the requests in its reciprocal, and at a flush marks them stale, so
that their results are discarded as they leave. The post stage is in its
idle state when the results of the abandoned pair leave its blocks, at
most 21 cycles after the flush, and ignores them. A result formed in the
cycle of a start still leaves in the next cycle. Any later result of the
abandoned pair is suppressed.

``rst_n`` is the only reset of the unit. After it the unit accepts a start
in the first cycle, and a reset in mid-pair gives no result for that
pair.

8. Verification
===============

8.1 Testbench
-------------

The testbench is class based and takes its expected values from the
project's double-precision model. Each case renders one superframe through
the model's impairment channel (IQ imbalance, offset, up to four paths
within the prefix, noise and 12-bit conversion), drives the converter
samples shifted into the 16-bit conditioned format, and compares the
result with the model's estimate of the same samples. The coarse offset is
the true offset plus an error of up to 0.25 subcarrier. The unit starts
from random state in every test.

The tests are listed in the next table.

================  ==============================================================
Test              Content
================  ==============================================================
est_basic         Random pairs of both halves, with and without the window, a
                  start in the first cycle after reset, a start in mid-pair and
                  a reset in mid-pair, ready cycle against t0 + 1,000. A pair
                  cut by a start 1 to 1,080 beats after its own (23 points,
                  covering the capture, both transforms, the sequencer, the
                  lanes, the passes and the cycle of the result), each followed
                  by a pair that must match the model. No clock edge may see a
                  reset of the transform, bin store or post stage other than
                  ``rst_n``.
est_targets       Residual image at 40 dB SNR for 6, 10.3 and 24.4 dB rejection
                  with fractional offsets 0.05 and 0.45 and whole offsets 0, +4
                  and -4, without and with the window, the same at +20 and
                  -20 ppm sample-clock offset with the rate given as the loop
                  holds it, MSE of beta-hat over eight pairs, offset 0.49 beside
                  a whole step, saturated training at 6 dB rejection
est_acquire       Four pairs at a time: the acquisition and a tracked pair of a
                  lock at +20 or -20 ppm, then those of a new lock at the
                  opposite offset, begun while the estimator holds the rate
                  that the first lock published. Both halves, whole offsets 0,
                  +4 and -4. Residual image against the target, eps_hat against
                  the true offset within 0.0025 while tracking, and within the
                  step bias b r / 2,304 plus 0.0025 at an acquisition. A
                  failing pair prints the checks that rejected it and its own
                  seed and coarse error, from which a directed test repeats it
est_branch_notch  The tracked pair of est_acquire's first lock at -4.300 on the
                  lower half as the coverage build drew it, and its
                  acquisition pair on the same channel. Three paths put a
                  -25 dB notch on tones -557 and -558. The reject bits of
                  both pairs must equal the model's, which rejects both by
                  the branch check alone
est_checks        Each of the im_beta, image, spread and offset checks alone,
                  and weak_tones on a channel of 16 equal paths 10 samples
                  apart, rejected at weak_shift 0 and accepted at weak_shift 1.
                  A coarse offset 8 subcarriers off at -4.45, +4.45, -3.45 and
                  +3.45 on both halves at 10 and 35 dB SNR, and 72 correct
                  coarse offsets (48 of
                  them beyond 3.5 subcarriers) at 10 dB SNR, all at 6 dB image
                  rejection on one path. Only the branch bit is compared
                  there
est_noise         ``amr_est_noise`` alone. The testbench draws the bins of 539
                  candidate tones with T2 turned by the offset, splits them
                  between the two lanes in turn and drives the lanes' group
                  sums. q is compared with the formula of the functional
                  specification, section 6.3, in double precision on the same
                  bins. Fractional offsets 0, +-0.25, +-0.5 and 0.75, which put
                  every group's Moose term on an axis, and 0.1 and 0.371, at 30,
                  40 and 45 dB SNR, then 16 random pairs at 25 to 50 dB
est_noise_floor   The same at 56 to 60 dB SNR, where q is about 2^-20
est_q_floor       The whole estimator on 12 pairs of one path with the window on
                  and the channel's noise off, fractional offsets 0.05 to 0.45
                  from the whole one. The floor is q less the model's q, and
                  must lie above 0 and at most 2^-22 on every pair
================  ==============================================================

A pair passes when every reject bit agrees with the model and, for an
accepted estimate, each coefficient is within 2e-3, beta within 2e-3, and
eps_hat, eps_frac and the offset given by the NCO step within 1e-3
subcarrier. The noise ratio passes when it lies within 2^-8 of the exact
value relative to it, for exact values of 2^-20 and above, and below
2^-19 otherwise. The bound checker asserts only its format. The residual image is computed from the hardware's
coefficients applied to alpha z + beta z* with the true alpha and beta.

At +-20 ppm the hardware's eps_hat must also lie within 0.0025 subcarrier
of the channel's true offset. Without the rate term it would be about
0.0056 off. The model's estimate is given the same rate.

The bound checker ``amr_iq_estimator_checker`` asserts the deadline, a
single result per completed pair, the core's bin order, no core input in
the cycle of a flush, no core result after it, and the order and depth of
each lane's queue. Its modules bound to the passes and the coefficient
stage assert that the sequencer gives them one step a cycle in order, and
that the square root never sees an operand above one.

8.2 Results
-----------

The figures measured on the seeds in each test folder are listed in the
next table.

==========================================  ===================  ============
Figure                                      Measured             Test
==========================================  ===================  ============
Result after the last T2 sample             570 cycles           est_basic
Largest coefficient error against model     7.6e-4               est_basic
Largest eps_hat error against model         1.4e-4 subcarrier    est_basic
Lowest residual image, window off           38.4 dB              est_targets
Lowest residual image, window on            58.4 dB              est_targets
Lowest residual image at +-20 ppm           41.2 dB              est_targets
eps_hat against true offset at +-20 ppm     within 0.0017        est_targets
eps_hat at an acquisition at +-20 ppm       within 0.0068        est_acquire
Lowest residual image across a new lock     48.1 dB              est_acquire
beta-hat MSE against the model's            -0.19 to +0.42 dB    est_targets
eps_hat at 0.49 beside a whole step         within 1e-4          est_targets
Saturated training at 6 dB rejection        rejected, flagged    est_targets
Relative error of the noise ratio           below 4.9e-4         est_noise
Relative error of q at about 2^-20          below 4.7e-4         est_noise_floor
Floor of q, window on, noise off            1.7e-8 to 1.5e-7     est_q_floor
==========================================  ===================  ============

The coefficients do not depend on the rate, so the rate taken at an
acquisition moves only the offset. Run with the previous lock's rate at
the acquisition, as the estimator took it before, est_acquire measured the
same residual images and an eps_hat error of up to 0.0115 subcarrier at
the acquisitions of the second lock, and failed on every one of them.

The target for the residual image is 35 dB. Without the window the lowest
figure occurs at a fractional offset of 0.45 with multipath, where leakage
into the mirror bins limits the model to the same value. The window lowers
that leakage by about 20 dB. The weak-tone decision is taken on rounded
powers, so a tone at the threshold can fall on the other side than in the
model, which moves a coefficient by up to about 1e-3 (seen once in 24
seeds of est_basic).
