..
   ===========================================================================
   equalizer.rst : amr_equalizer microarchitecture
   ===========================================================================

=============================
Equalizer and tracker
=============================

1. Design
=========

``amr_equalizer`` equalizes every tone of a header or data symbol, removes
the predicted timing ramp from the 56 pilots, measures the common phase
error, pilot EVM, coarse slope and fine timing residual from them, updates
the timing and residual-offset loops, and rotates the data tones by the
updated ramp and the common phase. Each data tone carries the weight of
its soft bits, scaled by its symbol's noise factor and divided by the
sample-clock offset's leakage, and its inverse MMSE gain. Only the data tones are passed on.
Pilots come first, so the data tones wait in a fixed delay until their
symbol's results are known. The unit is split into the modules of the next
table.

=====================  ======================================================
Module                 Content
=====================  ======================================================
``amr_equalizer``      Input, tone equalization, symbol decisions, slip
                       erasure, status
``amr_eq_tone``        MMSE equalization, soft-bit weight, gain and bias of
                       one tone
``amr_eq_pilot``       Pilot ramp removal, phase, slope, EVM
``amr_eq_evm_sum``     Pilot error sum from the full-width pilot sums
``amr_eq_factor``      Noise factor of a data symbol from its pilots
``amr_eq_fine``        Fine timing residual from mirror pilot pairs
``amr_eq_slip_cpe``    Pilot phase with the ramp moved by one sample
``amr_eq_track``       Timing loop, ramp set-up, residual offset loop
``amr_eq_rotate``      Wait line, gain ring, result sets, data-tone rotation,
                       point factor of the soft-bit weight
``amr_eq_leakage``     Sample-clock leakage of the soft-bit weight, cut to the
                       ``snr`` field
``amr_eq_ramp``        Per-tone ramp angles, four tones a beat
``amr_ch_delay``       Wait line memory (shared with the channel estimator)
=====================  ======================================================

The ports added for sample-clock timing are given in the next table. The
other ports are described in the interface specification.

======================  =====  ================================================
Port                    Dir    Use
======================  =====  ================================================
``ch_eq_status_valid``  in     Pair report of the channel estimator
``ch_eq_status``        in     ``ch_status_t``: pair descriptor and slip
``eq_timing``           out    ``timing_t``: published loop state, ``valid``
                               asserted for one cycle per publication
``eq_ch_ce_lost``       out    One-cycle pulse at the decision of a header
                               that gives up its superframe's channel
======================  =====  ================================================

``sf_cfg`` carries the four copies of the equalizer configuration kept by
superframe. The copy of a symbol's ``sf_seq`` is selected at its first beat
and registered, and that register drives every use of the configuration
until the next symbol starts. The decision, the loop updates and the data
ramp of a symbol are formed within about 100 cycles of its first beat,
long before the next symbol can start, so each symbol is decided with its
own superframe's values. A pair report between two symbols uses those of
the symbol before it, which belongs to the same superframe.

2. Equalization
===============

Each tone is equalized as y = Y H* / (\|H\|^2 + sigma^2) x 2^(e_sym - e_CE)
with Y, H and sigma^2 in mantissa units and the exponent difference taken
from the channel stream. The denominator goes to ``amr_recip``, conj(H) is
multiplied by the reciprocal's mantissa and cut to 18 bits, and the
product with Y is shifted to the output format. There is no divide. The
formats on the output stream are given in the next table.

=============  ===============================================================
Field          Format
=============  ===============================================================
tone           Q2.13, saturated to +-32,767
snr            g^2 / sigma^2 = (16 + bits 3 to 0) x 2^(bits 8 to 4 - 18)
inverse_gain   1 / g = (1 + bits 11 to 0 / 4,096) x 2^(bits 15 to 12)
erase          ``h_bad`` of the tone, or the symbol erased
first, last    first and last data beat (266 beats a symbol)
sym_erase      the symbol is erased
=============  ===============================================================

2.1 Soft-bit weight and gain
----------------------------

The soft-bit weight of a data tone is g^2 / sigma^2 of the functional
specification's section 4.4 for f = 1,

   w = \|H\|^2 / v,

with v = sigma_n^2 + e(k) the LLR noise variance. A pilot's weight is the
inverse of its MMSE output's error variance,
(\|H\|^2 + sigma_n^2)^2 / (v \|H\|^2), because the noise factor's
prediction (section 2.2) is taken on the MMSE output. ``amr_eq_tone``
forms v from the channel stream's ``noise_var``, ``distortion`` and
``smoothed`` fields and the tone index. Without smoothing v = 2 sigma_n^2.
With smoothing v = (1 + c) sigma_n^2 + D, where D is the ``distortion``
field as it arrives and c is the share of white noise that the tone's
smoother filter keeps, taken exactly from the filter taps as given in the
next table. The specification rounds these to 0.22, 0.375 and 0.60.

=====================  ============  ==========================
Tones                  c             Filter
=====================  ============  ==========================
\|k\| = 3 to 558       56 / 256      (1 2 2 2 1) / 8
\|k\| = 2 and 559      96 / 256      (1 2 1) / 4
\|k\| = 1 and 560      154 / 256     (10 6 3 0 -3) / 16
=====================  ============  ==========================

These are the filters without a DC guard band. The channel estimator's
guard band bounds (``ch_eq_guard``) select each tone's filter by the same
rule that the smoother uses, so the tones beside the band take 154 / 256
and 96 / 256, and a tone that the smoother passed unsmoothed takes
v = 2 sigma_n^2 as without smoothing.

The ``distortion`` field must carry the D of the tone itself, including the
factor 1.6 of the edge tones, because the equalizer does not scale it. The
exception is a one-sided filter beside the guard band, whose D the
equalizer doubles, saturating at the top of the 32-bit figure. The MMSE
filter keeps using sigma_n^2.

Two ``amr_recip`` instances give 1 / \|H\|^2 and 1 / v beside the one of
the denominator. The inverse gain 1 / g = (\|H\|^2 + sigma_n^2) / \|H\|^2
is the denominator's 16-bit mantissa times the 18-bit mantissa of
1 / \|H\|^2, cut to 16 bits. A data tone's weight is the 16-bit mantissa
of \|H\|^2 times that of 1 / v, cut to 16 bits. A pilot's weight is the
denominator's mantissa times that of 1 / v, cut to 16 bits and multiplied
by the inverse gain. The reciprocal of v is lowered by two LSBs, more than
its rounding error, so that no weight exceeds the exact one. The weight
leaves the tone equalizer as a float with an 8-bit fraction and a 5-bit
exponent, w = (1 + m / 256) x 2^(e - 14), and every cut rounds it down. A
zero v gives the all-ones code, and a zero channel or a weight below
2^-14 the least code. A finite weight stops one step below the all-ones
code.

The inverse gain leaves with its 12 fraction bits cut from the 16-bit
ratio, within 2^-11 below and 2^-15 above the exact value. A ratio that
rounding takes just below one is sent as one. A zero channel and a gain
of 2^16 or more take the all-ones code, just below 2^16.

For the noise factor, the tone equalizer also gives the squared bias
(1 - g)^2 = (sigma_n^2 / (\|H\|^2 + sigma_n^2))^2 in 2^-26 units, at most 1.
The upper 16 bits of sigma_n^2 are multiplied by the denominator's
reciprocal mantissa, and the product's upper 16 bits, less two for the
reciprocal's own error, are squared and shifted to the output. Every cut
rounds down, so the bias lies at most 2^-12 of itself plus one LSB below
the exact value and never above it.

The tone equalizer also gives the channel estimate's share a = e / v =
1 - sigma_n^2 / v in 1/64 steps, rounded up, as a 7-bit code from 0 to
64. It multiplies the upper 16 bits of sigma_n^2 by the mantissa of 1 / v,
shifts the product to 64 sigma_n^2 / v with six fraction bits, adds one
of these (2^-12 of the share) and takes the floor, so that the exact half
of an unsmoothed tone stays at 32. For a pilot the distortion D is
limited to sigma_n^2 before v is formed, so the pilots' weights carry the
limited prediction of section 2.2. Data tones keep their whole D.

The data tones carry the weight and the share through the wait line, and
their inverse gains through a second ring of 85 cycles (``u_gain_wait``,
64 bits wide), which skips the rotators and meets the tones at the
output. The weight is multiplied by the symbol's 1 / f (section 2.2) and kept
with eight fraction bits. It is then divided by the point's factor of the
specification's section 4.4, formed with u = 1 / f as

   G = u (1 + a (Q - 1)) + (1 - u) 23/8,

which equals (1 + a (Q - 1) + (f - 1) 23/8) / f. Q = max(1, \|y\|^2) is
taken from the tone before its rotation, which has the same magnitude,
with each rail rounded up to 2^-9. The steps are given in the next table.

======  ==============================================================
Cycle   Step after the wait line
======  ==============================================================
1       Rail magnitudes, weight and factor registered
2       \|y\|^2, weight times 1 / f, u in 2^-12 units (rounded down)
3       Q - 1 in 2^-8 units (rounded up), (1 - u) 23/8 (rounded up)
4       a (Q - 1)
5       A = 1 + a (Q - 1) in 2^-14 units
6       u A in 2^-12 units (rounded up)
7       G = u A + (1 - u) 23/8
8       Leading one of G, six fraction bits rounded up, 1 / G from a
        64-entry table rounded down
9       Weight times 1 / G, eight fraction bits kept
======  ==============================================================

G is at least 1, so the division never raises a weight. The weight is
then divided by the leakage of section 2.3 and cut to the ``snr`` field.
These cycles lie inside the rotators' latency, and the output timing of
section 6 is unchanged. The field spans 2^-14 to 253,952, and a weight below the range
is sent as 2^-14, where every soft bit rounds to zero. The all-ones code
of a zero v is passed on without the factor, so that those soft bits
saturate as the specification requires for a zero noise variance.
Together the cuts lower the weight by at most 14 % against the exact one
for a tone with \|y\|^2 up to 23/8, so the soft bits are never more
confident than the specification's.

2.2 Noise factor
----------------

``amr_eq_factor`` forms the factor f = max(1, E / E_p) of every data symbol
from its own pilots. E_p is the sum of 1 / w over the valid pilots, taken
from the weights that the tone equalizers give the pilots, whose
distortion is limited to sigma_n^2 (section 2.1). Each 1 / w comes
from a table of 256 / (257 + m) on the eight fraction bits, one step above
the weight, so that the sum is never above the exact one. The terms are
summed in 2^-30 units, and each is limited to just under 64, which can only
raise f. The sums run in two 18-bit halves that are joined once per
symbol, so that no stage holds an add wider than 24 bits. The bias sum B
of the valid pilots, taken from the tone equalizers' (1 - g)^2 in 2^-26
units, runs beside it on 33 bits and is complete one stage earlier. The
pilot error sum is that of ``amr_eq_evm_sum`` (section 4), the sum of
\|z - 1\|^2 over the valid pilots in 2^-26 units, before the EVM's
division and rounding. E is that sum, cut to 17 bits and rounded up, less
B shifted to the same scale and rounded down. A negative difference counts
as zero. The formats are given in the next table.

==============  ===========================================================
Quantity        Format
==============  ===========================================================
E               error sum cut to 17 bits, rounded up, less the bias sum at
                the same scale, rounded down
1 / E_p         ``amr_recip`` mantissa plus two LSBs, above its rounding
                error
f               E / E_p rounded up to 8 significant bits, then max(1, f)
1 / f           mantissa / 256 x 2^-shift, mantissa 128 to 256 from a
                128-entry table rounded down, shift 0 to 31
==============  ===========================================================

The header, an erased symbol and a symbol whose quotient is below 1 take
f = 1. The factor is written into the symbol's result set three cycles
after the decision. E_p is ready about 16 cycles after the last pilot
leaves the tone equalizers, and the EVM numerator arrives two cycles
before the decision, so the factor applies to the symbol that measured it.

2.3 Sample-clock leakage
------------------------

The weight S = g^2 / sigma^2 of section 2.1 becomes S / (1 + (1 + Q) c(k) S)
with c(k) = k^2 r^2 K and K = (2 pi / 2,304)^2 / 12, as in the functional
specification's section 4.4. The tracker registers the rate r one cycle
after the decision, when it holds the symbol's own update, and passes it
to ``amr_eq_rotate`` with the result set (``apply_rate``). A held symbol
keeps the rate it had, and the loop switched off gives r = 0.

The leakage is formed in ``amr_eq_leakage``, which the rotator contains.
It takes the rate with the result set, and the tone's index, \|y\|^2 and
point weight from the rotator's pipeline at the cycles of the tables
below. It forms r^2 K once per symbol, as a 16-bit mantissa rounded up
and a shift, and writes it into a set of the symbol's parity beside the
results. The steps are given in the next table, counted from the cycle in
which the results are written.

=======  ===================================================================
Cycle    Step
=======  ===================================================================
1        \|r\| and its leading one
2        Mantissa of \|r\| rounded up to 16 bits
3        Square, 17 x 17 bits
4        Square rounded up to 16 bits
5        Times K = 42,589 x 2^-36 (rounded up), 17 x 16 bits
6        Product rounded up to 16 bits, written with its shift
=======  ===================================================================

The set is written five cycles before the first data tone of the symbol
reads it, eight cycles after that tone leaves the wait line. Every data
tone then takes the steps of the next table, after the point weight of
section 2.1, and all of them lie inside the rotators' latency.

=======  ===================================================================
Cycle    Step after the wait line
=======  ===================================================================
3        1 + Q in 2^-6 units (rounded up), from the same \|y\|^2 as G
8        k^2
9        k^2 times the symbol's mantissa, 19 x 17 bits
10       Leading one, c(k) rounded up to 12 bits
11       c(k) S on the weight's 9-bit mantissa
12       (1 + Q) c(k) S, 22 x 13 bits, and its shift
13       Shift to 2^-16 units, with the bits shifted out as a sticky bit
14       Divisor D = 1 + (1 + Q) c(k) S, rounded up, 37 bits
15-21    1 / D (``amr_recip``, 18-bit mantissa)
22       Weight times 1 / D lowered by two LSB
23       Leading one and cut to the ``snr`` field
24       Output register
=======  ===================================================================

Every step rounds the divisor up. c(k) lies at most 2^-10 above the exact
value, and 1 + Q at most 2^-6 above its own rounded Q. With the weight's
cut to eight fraction bits before the division, these lower the weight by
at most 1.3 % beyond the figures of section 2.1. A symbol with r = 0 or a
tone with k = 0 skips the division, so its field equals the point weight's
cut exactly. The all-ones weight of a zero v enters the division as the
top of the field, which lowers it to just below 1 / ((1 + Q) c(k)).

3. Timing ramps
===============

Ramp angles are held in 2^-27 turns, so the step per tone, (tau - w) / N
turns, is tau - w itself in its 2^-16 sample units and every angle k (tau
- w) / N is exact modulo one turn. ``amr_eq_ramp`` forms the four angles
of a beat from the previous tone's angle plus a multiple of the step, taken
from a table of one to seven steps that the tracker fills once per symbol.
No tone index is multiplied. Pilots are evenly spaced, so pilot lane l is
l + 1 steps of 20 tones past the previous beat's last pilot, starting from
k = -570. Data tones step by their index difference (one, or two across a
pilot or DC), starting from k = -561. The start angles -570 x step and
-561 x step are formed as two constant products of three terms each and
one add. The angle is rounded to 2^-16 turns at the rotator.

The tracker predicts tau_p in four stages after a symbol's first beat
enters and has the pilot ramp ready eight cycles later, well before the
first pilot leaves the tone equalizers. The pilots pass one
``amr_cordic_rot`` per lane with the ramp angle, after their known sign is
taken off.

4. Pilot statistics
===================

Pilot p is valid when its channel word is good and the symbol is not
erased on the channel stream. With z_p the pilot after sign and ramp
removal, the unit forms S = sum z_p, P = sum \|z_p\|^2, the count n and the
slope sum sum z_p z_(p-1)* over neighbouring valid pilots (20 tones apart,
also across DC). Two ``amr_cordic_vec`` instances give the phase error
theta = arg S and the slope, both in 2^-16 turns. Each takes its sum
shifted down to 16 bits of magnitude on the larger rail for the phase, and
to 17 bits for the slope. The slope's angle then lies within 0.75 of a unit
of the exact one (0.5 of it from the output rounding), inside the 1 unit
of the specification.

The EVM is taken after the phase error is removed. Because theta is the
angle of S, the sum over the valid pilots of \|z_p e^(-j theta) - 1\|^2
equals P - 2 \|S\| + n, so no second pass over the pilots is needed. At
40 dB SNR the two terms agree to about one part in 30,000, and the
magnitude of the phase vectoring, with its 16 input bits, would leave
about one significant bit. ``amr_eq_evm_sum`` therefore takes \|S\| from
the full sums. It folds S into the first quadrant, scales both rails by
1 / K of its 16 steps (a 31-bit constant one LSB low, in three 11-bit
slices) and runs a vectoring on 40-bit rails with 14 guard bits, whose x
then ends as 2 \|S\| in 2^-26 units. The error sum P + n - 2 \|S\| is raised
by 32 LSB, the bound of the truncations, so that it never falls below the
exact sum, and it lies at most 128 LSB (2^-19) above it. It is ready 21
cycles after the symbol's sums, one cycle before the phase. The EVM is
that sum times 2^16 / n, from a table, saturated to 0xFFFF.

``amr_eq_fine`` keeps the seven negative pilot beats in flops. Positive
beat 7 + j meets beat 6 - j with the lanes reversed, so each positive
pilot k is paired with -k in the cycle it arrives. The pair product
z_k z\_-k* is cut to 16 bits with unit magnitude at 2^14, then k Im and
k (k Re / 2^10) are summed into A and B. The reciprocal of B (``amr_recip``)
and A aligned to B's leading one give A / B with 16 fractional bits, which
a constant product turns into e = -(A / B) / 2 pi, because
(N / 4 pi) x 2^-10 = 1 / 2 pi. The result has 22 fractional bits and is
limited to one sample. Each multiply is at most 16 x 19 bits.

5. Decisions and loops
======================

The decisions are given in the next table.

===============  ============================================================
Result           Rule
===============  ============================================================
pilots_short     n below ``cfg.min_pilots``, or n = 0
evm_erase        EVM above ``cfg.evm_erase`` and not short, or for a header
                 with a slip of its own the moved EVM above it
evm_loss         EVM above ``cfg.evm_loss`` and not short
epoch erase      a slip was recorded for the symbol's sf_seq and epoch
lost erase       a header of the symbol's sf_seq gave up the channel
slip             +1 when the slope is below -320, -1 above 320, else 0,
                 never when short, epoch-erased or lost-erased, and 0 when
                 the moved fit is not the better one or, for a header,
                 when its moved EVM fails
jump             \|e\| above a quarter sample with ``timing_enable`` high,
                 not short, not epoch- or lost-erased and no slip, or a
                 slope past the bound whose slip was dropped
channel lost     a header with a slope past the bound or a jump, before
                 either is dropped
erase            channel-stream erase, short, evm_erase, epoch erase, lost
                 erase, a slip in a data symbol, or a jump
phase removed    theta, the moved theta of a kept header with its own
                 slip while ``timing_enable`` is high, or 0 when short
timing update    not erased, or a slip
evm_none         channel-stream erase, short, epoch or lost erase, reported
                 so that the frame controller leaves the symbol out of the
                 EVM-loss count
===============  ============================================================

The slip record holds one superframe number and epoch. It is set by a slip
found in the pilots or by a pair report with a non-zero slip, and cleared
by the decision of a symbol outside that superframe and epoch.

A header keeps a slip found in its own pilots. Its pilots were turned
with the predicted ramp, and the updated tau is one sample away, so
``amr_eq_slip_cpe`` sums the same pilots turned by exp(+j 2 pi k / N) and
by exp(-j 2 pi k / N) beside the other statistics, from a table of the 56
turns with 10 fractional bits. The sign of the slope sum picks one of the
two sums, a negative slope being a slip of +1, and one ``amr_cordic_vec``
gives its angle two cycles before the decision. The angle is used only for
a header with its own slip while ``timing_enable`` is high. The header's
data tones take the updated tau like any updated symbol.

Every slope past the bound is tested against the moved fit. The plain
error sum P + n - 2 \|S\| arrives with the moved magnitude, two cycles
before the decision, and the pilot power less that sum gives 2 \|S\| in
Q26, which is registered. In the next cycle it is compared with 2 \|S'\|,
and the slip stands only when the moved sum is the larger. The comparison
uses the same shift of the moved magnitude as the threshold test below and
adds one register and one 44-bit comparison beside it. It does not depend
on ``timing_enable`` or ``cfg.evm_erase``.

The header is kept only when its moved EVM passes ``cfg.evm_erase``. The
CORDIC magnitude of the chosen sum gives 2 \|S'\| in Q26 after the same
shifts as the plain statistics, and ``amr_eq_pilot`` holds the pilot power
plus count, sum \|z\|^2 + n, from its own sums. The threshold times n is
taken from that power one cycle ahead, so the decision is one comparison,
registered one cycle before the symbol's other results. With
``timing_enable`` low the plain EVM decides. The 10-bit turns leave the
moved magnitude within about 2^-9 of the exact one.

A header with a slope past the bound or a jump gives up the channel of its
superframe. The
block records the header's sf_seq, erases every later symbol of it (lost
erase) and pulses ``eq_ch_ce_lost``, so that the channel estimator marks
its store lost. The record is cleared by the decision of a symbol of
another superframe. Symbols already past the channel estimator when the
store is lost are covered by the record, later ones arrive erased.

A one-sample slip turns neighbouring pilots by 20 / 2,048 turn, 640 in the
slope's units. A window one sample early gives a negative slope and a slip
of +1, which means that the far end's symbols now arrive one sample later,
as the frame controller counts it.

A window that straddles a slip can show a slope inside ±320 and a fine
residual of a sample or more, or a slope past ±320 of either sign. The
jump rule and the moved-fit test erase that symbol and keep the loop where
it was, so that the next symbol or the midamble pair sees the whole slip. The fine residual is registered when it arrives, nine
cycles ahead of the symbol's other pilot results.

The published tau is the measured timing tau_p + e, formed beside the
loop's own tau_p + e 2^-timing_kt, so that no part of a measurement is lost
to the frame controller when the loop restarts at the next CE.

The timing state is written by three sources: the rebase at the first
symbol of a new superframe, the update at a symbol's decision, and a pair
slip report. The update adds its step to the symbol's own prediction, and
a pair report adds its sample to both the state and the prediction in
flight, so a report is never lost against an update. The data-tone ramp
is formed in three stages after the decision and written with the phase
error and the erase bit into the result set of the symbol's parity.

The residual-offset loop error is theta in 2^-32 turns. Every data symbol
that is not erased updates the integrator I by error x 2^-loop_ki and sets
``eq_corr_delta`` to -(error x 2^-loop_kp + I), so a positive phase error
lowers the NCO step. An erased data symbol holds both. ``eq_corr_delta_valid``
is asserted once per data symbol, held or not, with ``eq_ctrl_valid``.
``ctrl_eq_loop_clear`` clears I and the held delta.

6. Timing
=========

The data tones leave the tone equalizers into a 61-cycle wait line, then
pass the ramp generator, the angle stage and one ``amr_cordic_rot`` per
lane. The results are held in two sets selected by symbol parity, so
back-to-back symbols do not overwrite each other's. The delays are given
in the next table, counted from the cycle a beat enters.

=========================================  ========
Step                                       Cycles
=========================================  ========
Decision after the last pilot enters       72
``eq_ctrl_valid``, ``eq_timing.valid``     73
Noise factor written                       75
Result set written                         76
First data beat leaves the wait line       79
Data tone at the output                    103
=========================================  ========

The output has a 14-cycle gap at the start of every symbol, where the
pilots were. The soft-bit weight takes the stages of the tone equalizer
that the former SNR sum took, and the noise factor, the point's factor and
the leakage are applied beside the rotators, so none of them changes a
figure of the table. The delta timing of
727 cycles and the slip report timing of the functional specification
are unchanged. Every pipeline stage holds at most one 17 x 19 multiply
(the leakage's k^2 product, 16 x 19 elsewhere), one
add of up to 40 bits, a three-operand add of 26 bits (the timing state), or
a constant product of three terms. The 35-bit sums of the complex product
are split at bit 18 with a registered carry, and the residual-offset loop
forms its shifted terms two cycles before the decision. Synthesis of the
whole unit at the slow corner met 2,222 ps with 21 ps to spare by the
layout estimate (214,744 cells), on the product after the MMSE
reciprocal. The moved header phase adds about 15,000 cells, because the
same synthesis gave 199,387 cells and 8 ps without it.
The rotators remove their gain with a carry-save sum, and the MMSE
denominator saturates after its register, ahead of the reciprocal. These
took the gain product of the data-tone rotators and the denominator add,
which missed by 6 ps in the whole-design synthesis, off the latest paths.
The unit has not been laid out. These figures predate the soft-bit
weight and the noise factor. The three modules that these changed were
synthesized alone at the slow corner afterwards, with the results of the
next table. The slack is what synthesis leaves after trading time for
area, and the whole unit has not been synthesized again.

=================  ======  ========  ==========================================
Module             Cells   Slack     Latest path
=================  ======  ========  ==========================================
``amr_eq_tone``    17,295  2 ps      share of the estimate error, 32 x 8 bits
``amr_eq_factor``  7,118   5 ps      E times 1 / E_p, 17 x 18 bits
``amr_eq_rotate``  44,142  3 ps      data-tone rotator stage
=================  ======  ========  ==========================================

With the filter choice beside the DC guard band, the same synthesis gives
``amr_eq_tone`` 17,325 cells and 3 ps, on the error step of the power
reciprocal, and the whole unit 228,110 cells and 2 ps. The filter choice
from the guard bounds leaves more than 1.6 ns of slack at the tone's first
register.

The full-width error sum adds ``amr_eq_evm_sum``, which synthesis alone
gives 9,942 cells and 1 ps, with a 42-bit add in its last stage. Its
layout meets the slow corner with 161 ps to spare. The pilot module with
it, synthesized whole, gives 92,229 cells and 10 ps.

The inverse gain, the data tones' weight and the pilots' bias sit in
stages 4 to 8 of the tone equalizer (the mantissa of \|H\|^2 beside that
of sigma_n^2, a 16 x 18 product of sigma_n^2 and the denominator's
reciprocal, a 16 x 16 square, and the gain and bias codes). The inverse
gains' ring holds no logic of its own, and the bias sum of
``amr_eq_factor`` runs beside the predicted sum, with its subtraction in
the second stage of the measured sum. No figure of the timing table
changes. Synthesized alone at the slow corner, ``amr_eq_tone`` on commit
9a403ca and the other two on commit dcb8c36, the three modules give the
results of the next table.

=================  ======  ========  ==========================================
Module             Cells   Slack     Latest path
=================  ======  ========  ==========================================
``amr_eq_tone``    20,629  5 ps      share of the estimate error, 32 x 8 bits
``amr_eq_factor``  7,982   2 ps      Newton step of the reciprocal of E_p
``amr_eq_rotate``  52,409  12 ps     data-tone rotator stage
=================  ======  ========  ==========================================

The whole unit then gives 261,990 cells and misses 2,222 ps by 19 ps, on
the share of the estimate error in a tone equalizer. The same synthesis of
commit 8f49cf8, before these changes, gives 252,290 cells and misses by
21 ps, on the residual-offset loop's integrator from a configuration
input. The layout of the three modules is given in the implementation
notes, section 5.1. With the leakage term, ``amr_eq_rotate`` alone
synthesizes to 75,459 cells with 6 ps of slack at the slow corner, with the
leakage inside or in ``amr_eq_leakage``. Its layout with ``amr_eq_leakage``
meets both corners with 149 ps of setup slack at the slow one. The whole
unit has not been synthesized again since.


7. Verification
===============

The ``ch_eq`` test described with the channel estimator compares every
equalized data tone with the double-precision model with the timing loop
off. A tone passes within 4e-3 plus 1 % of its magnitude plus the share
of the store's rounding bound given with that test, and the EVM
within 10 % plus 2e-4. It also checks the erase bits, the SNR weight, the
inverse gain, the slip for a window one sample late and one sample early,
and the loop delta of every data symbol. The reference forms the weight
g^2 / sigma^2 of section 2.1 with v(k) and the noise factor f of every
data symbol, taken from the model's unrounded pilot error sums less the
pilots' biases, and with H rounded to the store's LSB, because a tone
faded to a few LSB changes its weight by tens of percent with that
rounding. The reference weight includes the point's factor of
section 2.1, with a and Q taken exactly from v(k) and the expected tone,
and the pilots' prediction with D limited to sigma_n^2. The weight must
lie within 0.88 to 1.06 of it. Weights fail only on the seeds where the
unit smooths a CE symbol that the specification leaves unsmoothed
(section 6 of the channel estimator notes). The point's factor takes the
excess of f at 23/8, so a noise factor that the unit measures a few
percent high lowers the weight by about three times as much. With the
pilot error sum of full precision, the 16 seeds of the test pass and the
worst weight lies 10.2 % from the reference. With the earlier error sum,
whose f came out up to 2.6 % above the reference's here, 11 of the 16
seeds fail on weights 12 % to 17 % low. The reference takes no leakage
term, because the equalizer's timing loop is off in this test or sees
pilots without drift, so r stays near zero. With the leakage term in the
design the worst weight of the 16 seeds still lies 10.2 % from the
reference.

The inverse gain must lie within 2^-11 of the reference 1 / g plus
1 - g times the relative error that the unit's own sigma_n^2 (2^-10) and
its store (the store's bound plus half an LSB in each part) may give
\|H\|^2. Tones whose store bound reaches \|H\| are not checked. On the
16 seeds about 52,000 gains per seed are checked, and the worst lies
3.0e-2 from the reference, on a tone faded to 1 / g of about 20.

The ``eq_tone_share`` test drives one tone equalizer with 20,000 random
tones (channel, sigma_n^2, D, smoothing, filter, index and pilot flag),
a quarter of them on a channel faded to at most 1 to 1,024 LSB in each
part. It checks each weight against the exact value of section 2.1 (never
above it, at least 0.985 of it below the top code, and the least code for
a weight below 2^-14), each share code against the exact a in 1/64 steps
rounded up, each inverse gain against the exact value (2^-11 below to
2^-15 above, and the all-ones code from 2^16 on) and each bias (never
above the exact value, and at most 2^-12 of it plus one LSB below). On
seeds 1 to 3 the lowest weight lies 0.996 of the exact one, 165 to 213
weights lie below 2^-14, the inverse gains lie 0.99973 to 1.000006 of the
exact ones with 114 to 134 at the all-ones code, the lowest bias of 4,096
LSB or more lies 0.99959 of the exact one, and about 2,400 pilots per
seed have their D limited.

The soft-bit weight and the noise factor are compared with the model in
the top-level tests, where every soft bit of a delivered symbol must lie
within the scoreboard's tolerance of the model's. Over the data symbols
whose model factor exceeds 1.05, the design's factor lies from 0.8 %
below to 1.8 % above the model's on ``top_evm`` seeds 1 to 3 (167
symbols), and from 1.7 % below to 2.5 % above on ``top_pn_calib`` seeds
1 and 2 (506 symbols). The error sums lie within 2.7 % of the model's,
because the equalized pilots differ, and the rounding of the quotient and
its inverse raises f by 0.01 % to 1.13 %.

The ``eq_evm_sum`` test drives ``amr_eq_evm_sum`` alone and compares
every error sum with P + n - 2 \|S\| of the same pilots in double
precision. It runs ten corners (full-scale pilots in each quadrant, half
of them negated, one LSB, no pilots, and zero pilots counted) and 3,000
random pilot sets of 0 to 56 pilots, each at an amplitude of 0.2 to 3.8,
a random phase and an SNR of 0 to 70 dB (40 dB drawn more often, one set
in ten without noise), rounded and saturated to the tone format. The
first set enters in the cycle after reset, and a reset lands while a set
is in the pipeline. Every sum must lie between the exact one and 2^-19
above it, and on the sets of 56 pilots at 40 dB within 2^-9 of it. On
seeds 1 to 3 every sum lies 27 to 80 LSB of 2^-26 above the exact one,
and the worst share at 40 dB is 1.3e-4.

The ``eq_timing`` test drives the equalizer alone with header and data
symbols whose pilots carry the far end's timing ramp against the window,
a random common phase and noise (pilot SNR about 31 dB, data tones
noiseless). The window follows the far end with the schedule's 5/8
hysteresis, so ``win_offset`` changes by one sample at a time. A reference
in the testbench computes the specification's prediction, slopes, fine
residual, updates, holds and slip rules in double precision with the
state in the specification's formats. The test runs:

- a 140-symbol superframe with midambles at -0.046 samples a slot from a
  zero rate, and a 70-symbol superframe that keeps the rate;
- 100 symbols at +0.046 after a ``lock_first`` superframe;
- holds on a descriptor erase, on too few valid pilots and on pilot EVM
  over the threshold, and a zero delta from an erased data symbol after a
  loop clear;
- a slip found in the pilots and one reported for a midamble pair, each
  followed by the window move two symbols later with a new epoch;
- a slip with the EVM erasure threshold at 0xFFFF, where only the epoch
  rule erases;
- eight data symbols whose pilots carry a ramp of ±0.058 rad a pilot in
  each half, which passes the slip bound with either sign while neither
  the predicted nor the moved ramp fits, four with the EVM erasure
  threshold at its default and four at 0xFFFF, each erased without a slip
  and with the loop held, and each followed by a clean symbol;
- a superframe whose first symbol to arrive is data symbol 70, so that the
  CE slot comes from a data symbol's index;
- the loop switched off, with no state published.

Every published state (measured tau, r, slot and superframe) must match
the reference within 1e-3 samples for tau and 1e-4 samples a slot for r, every
data tone within 4e-3 plus 1.2 % of its magnitude, and every erase bit and
slip exactly. The SNR field of every data tone of a kept symbol must lie
from 0.86 to 1 times the reference weight S / (1 + (1 + Q) c(k) S) of
section 2.3, with S = 512 / G from the channel stream (\|H\|^2 / v = 512,
a = 1/2), Q from the expected tone, f from the reference's pilot error
less the pilots' bias, and r the reference's rate after the symbol's
update. At ±0.046 samples a slot the divisor reaches 1.48 at the band
edge, so the design before the leakage term fails this check with fields
up to 1.43 times the reference. In the superframe that keeps the rate, every data tone's
phase against what was sent must stay within 0.03 rad. The results on
seeds 1 and 2 are given in the next table.

======  =========  ==========  ============  ==================  ============  ===============
Seed    Symbols    States      Worst tau     Worst data phase    Worst tone    SNR fields
======  =========  ==========  ============  ==================  ============  ===============
1       493        460         6.1e-5        9.9e-3 rad          3.0e-4        0.916 to 0.999
2       493        460         7.6e-5        1.1e-2 rad          3.2e-4        0.919 to 0.999
======  =========  ==========  ============  ==================  ============  ===============

The checkers assert 266 beats per output symbol, no pilot on the output,
erased tones on erased symbols, that every symbol decided after a slip
record of its superframe and epoch leaves erased (a header with its own
slip aside), that the moved phase is ready two cycles before each
decision and the plain error sum with it, that a slip is published
with its status, no publication while the loop is off, one prediction at a
time, that no data beat leaves the wait line before its symbol's results
are written, that no data tone reads the leakage constant before its
symbol's constant is written, tone steps of one to seven in the data ramp, and that every
positive pilot meets its own mirror. The noise factor checker asserts that
the inverse of E_p is known before the EVM numerator arrives and that
numerator two cycles before the decision, that a factor follows every
decision by three cycles with a mantissa from 128 to 256, that it is 1 for
the header and erased symbols, and that the noise factor, the point's
factor and the leakage never raise a tone's weight.
Further checkers assert that the error sum is ready before the phase, and
that pilot sums enter ``amr_eq_evm_sum`` at least 21 cycles apart and
leave it 21 cycles later.
