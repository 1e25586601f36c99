..
   ===========================================================================
   channel_est.rst : amr_channel_est microarchitecture
   ===========================================================================

=============================
Channel estimator
=============================

1. Design
=========

``amr_channel_est`` turns the CE symbol into a stored channel estimate and
attaches that estimate to every tone of the header and data symbols. CE
tones and the populated half of a midamble's first training window go
through the estimation path. Header and data tones go through the lookup
path, which reads the store and passes the tones on in the order they
arrived. The unit is split into the modules of the next table.

=====================  ======================================================
Module                 Content
=====================  ======================================================
``amr_channel_est``    Symbol tracking, ramp return, store write and read
                       ports
``amr_ch_front``       Least squares, ramp removal, smoother instance
``amr_ch_smooth``      Three-beat window and the frequency smoother
``amr_ch_noise``       Noise variance from the noise ratio, residual and
                       smoothing choice
``amr_ch_distortion``  Residual by tone group, distortion of each tone
``amr_ch_refresh``     Midamble half store and refresh control
``amr_ch_align``       Phase of a midamble half against the store
``amr_ch_store``       Banked data-tone memories, pilot flops, SECDED
``amr_ch_lookup``      Lookup delay, store reads, output stream
``amr_ch_delay``       Fixed delay through a register-file ring
``amr_ch_pkg``         Widths, side record and tone helpers
=====================  ======================================================

The unit takes the four configuration copies kept by superframe
(``sf_cfg`` and ``sf_dmp``) and selects the one of the symbol at its input
by the low bits of its ``sf_seq``. ``smooth_enable`` and ``DC_GUARD`` are
therefore those of the CE symbol's superframe, and ``timing_enable`` that
of the midamble pair's.

2. Estimation path
==================

2.1 Steps
---------

Each CE tone is multiplied by its known value C(a), which only flips the
sign. The ramp is removed by a CORDIC rotation of +2 pi k T / N, the
smoother runs on the result, and a second rotation puts the back-off ramp
back. T is the back-off delta for a CE symbol and delta + tau_p - w for a
midamble pair (section 5). The value is encoded and written. The steps and
their delays are given in the next table.

==========================  ========  ========================================
Step                        Cycles    Note
==========================  ========  ========================================
Input and least squares     1         20-bit result, 2 fractional bits
Ramp angle                  4         T held from the first beat, r d, the
                                      products k T split into whole and
                                      fractional samples, then their sum.
                                      The least-squares signs and
                                      saturation share the first cycle.
Ramp removal                25        ``amr_cordic_rot``, 20-bit input
Window                      2         three beats, shifted every cycle
Smoother                    3         pair sums, filter sums, output
Ramp return                 25        ``amr_cordic_rot``, then saturated,
                                      encoded and
                                      written in the same cycle
==========================  ========  ========================================

Training tones of a pair are brought to the CE symbol's exponent by a
shift, rounded to the nearest quarter LSB when the pair's exponent is the
smaller one.

A CE tone is rounded once after the ramp removal. The least squares and
the ramp removal carry two fractional bits (a quarter LSB), the smoother
hands its sums to the ramp return with six, which holds every filter
exactly, and the ramp-return rotator rounds straight to the store's 16
bits (``OUT_DROP`` of ``amr_cordic_rot``). The rounding to the store gives
0.5 LSB and the ramp removal's rounding, as
the filter and the rotation carry it, at most sqrt(2) / 8 times the sum of
the filter's weight magnitudes, which is 0.18 LSB for most tones and 0.24
for the edge tones. Together they meet the store bound of the
specification (section 5.7). The midamble half store keeps its values
rounded to a quarter LSB, so a refreshed half carries one more rounding of
0.125 LSB.

A CE tone is written 60 cycles after it arrives. The CE symbol that is
flagged or overflowed writes nothing.

2.2 Smoother
------------

When the symbol is smoothed (section 2.3), tone a takes the weights
(1 2 2 2 1) / 8
over a - 2 to a + 2. The four tones next to an edge (a = 1, 558, 561 and
1,118) take (1 2 1) / 4. The edge tones themselves take the one-sided
weights (10 6 3 0 -3) / 16 over the edge tone and the four tones inward of
it (upward from a = 0 and 560, downward from a = 559 and 1,119). No filter
reaches across DC or past the band. The residual and the copy written to
the midamble half store are rounded to a quarter LSB.

The smoothing band around the DC guard's centre (functional specification,
section 5.7) is treated like the DC gap. Its bounds are latched at the
first beat of a clean CE symbol from the centre of the CE's coefficient
set, held in a table of four centres written at every armed set that is not
a kept one, and from the CE superframe's ``DC_GUARD`` less 2 (0 for a
``DC_GUARD`` below 3). The
two outer tones of each side of the guard therefore take the run-end
filters, and the first data tones outside it the 5-tap filter. The smoother chooses each tone's filter from its index and
the bounds one stage ahead of the window, so the choice adds no latency.
Each tone's run between the band edges and the guard gives the filter:
the ends of a run of five or more take the one-sided weights inward of the
run, the next tones (1 2 1) / 4, and a shorter run and the guard band are
passed unsmoothed. The residual r and the group residuals r_g are still
taken from the 5-tap values over the tones of the band-edge rule. The
latched bounds also go to the equalizer, which needs the same filter
choice for its share of the estimate error (``ch_eq_guard``).
The one-sided sum needs five bits above the input, and its output can
exceed the input range by 0.375, which still fits the 19-bit rotator
output of a 20-bit estimate. With smoothing disabled every tone is passed
unsmoothed.

The ``ch_eq`` test measures each edge tone's stored value against the
exact channel over 48 CE symbols. In units of the least-squares noise the
error is given in the next table (seeds 1 to 3).

=============================  ==================  ===================
Tones                          One-sided filter    Unsmoothed
=============================  ==================  ===================
Edge tones, mean of four       0.55 to 0.65        0.96
Next tones, (1 2 1) / 4        0.34 to 0.39        0.37
Inner tones, 5-tap             0.21 to 0.22        0.21
=============================  ==================  ===================

2.3 Noise figures
-----------------

The noise variance comes from the noise ratio q of the training pair. The
frame controller arms each accepted set with a set number, and the unit
keeps the estimator's q of the last four numbers in a table, written when
a set is armed. The corrector stamps the number of the set it used on the
CE slot (``coef_id``), so the CE symbol finds its own q even when a later
set has been armed before it arrives. A rejected estimate leaves the
number and the entry as they were. The ports of the next table carry the
ratio.

=======================  =====  ====================  ===========================
Port                     Dir    Type                  Description
=======================  =====  ====================  ===========================
ctrl_ch_set_valid        in     1                     A new set is armed
ctrl_ch_set_id           in     2                     Its set number
ctrl_ch_noise_ratio      in     NOISE_RATIO_W         Its noise ratio q
=======================  =====  ====================  ===========================

In the block the arm pulse of an accepted set drives ``ctrl_ch_set_valid``,
and ``ctrl_ch_noise_ratio`` is the estimator's held result, which the
estimator does not change in the cycle after a result (asserted in the
block's bound checker).

During the CE symbol the unit sums \|Y(k)\|^2 of the 16-bit tones for
k = 12 to 550, and forms 1 / (1 + q) to 16 fractional bits by restoring
division, one bit a cycle, which leaves the common reciprocal out of the
unit. Then

   sigma^2 = q / (1 + q) x sum / 539

is formed as a 16-bit mantissa and exponent and sent in the ``noise_var``
format (mantissa in bits 10 to 0, exponent in bits 15 to 11, value =
mantissa x 2^exponent in squared mantissa units of the CE symbol).

The residual of the 5-tap filter is squared at full precision over the
1,112 tones that take it, whatever the smoothing. Its sum R decides the
choice for the next CE symbol, smoothed when 2 R <= 3,197 sigma^2, which is
r <= 2 sigma^2 with r = R / (1,112 x 46 / 64). ``smooth_enable`` and
that choice are latched at the first beat of each unflagged CE symbol,
and the latched value drives the smoother for the symbol and every pair
until the next CE symbol. After reset the choice is clear.

The distortion is measured per group of 16 tones by \|k\|, 70 groups in
all, group a / 16 for active tone a. Each beat of the CE symbol lies in
one group. The mean squared residual of a group is its sum over the tones
that take the 5-tap filter, scaled by 16/14 in the four outer groups,
which hold 14 of them. It is kept with 4 fractional bits, which is
r_g x 46/64. The outer groups also keep 1.6 times their mean for the edge
tones \|k\| = 1 and 560. A header or data tone then reads its group's
mean M_g and gets

   D = max(0, M_g - sigma^2 x 46/64),

with 1.6 times both terms for an edge tone, in the ``noise_var`` format.
The shift-and-add constants for 16/14 and 1.6 are within 3e-4.

All figures of a CE symbol are published together 41 cycles after its last
tone, with ``smoothed`` set when the symbol was smoothed, and they stay
until the next unflagged CE symbol. The group means are rewritten while
the CE symbol passes. The bound checker asserts that the figures are
published before the first beat of any header leaves.

2.4 Back-off
------------

The back-off delta in samples is the descriptor's ``backoff`` field, taken
at the first beat of each CE and PAIR symbol. With delta = 0 the rotations
still run, at a cost of about 2^-16 in accuracy.

3. Store
========

The store is given in the next table.

=====================  ==========================  ===========================
Part                   Size                        Memory
=====================  ==========================  ===========================
Data tones             8 banks of 140 x 39 bits    ``amr_ram_sp``
Pilots                 56 x 39 bits                flops
Midamble half          140 x 164 bits              ``amr_ram_sp``
Lookup delay           64 x 221 bits               ``amr_ram_1r1w``
Group means            74 x 32 bits                flops
=====================  ==========================  ===========================

Data tone a is placed in bank a mod 8 at row a / 8, where a is the active
tone number. Four consecutive data tones span at most five consecutive
active tones, so a beat always uses four different banks. Pilot p is held
in flop word p. Each word holds 16-bit real and imaginary parts of H,
protected by SECDED. A single error is corrected on read and pulses
``ch_regs_corrected``. A double error marks the tone ``h_bad`` on every
read until the word is written again and pulses ``ch_regs_uncorrectable``.

4. Lookup path
==============

Header and data beats wait 48 cycles in the lookup delay and then read
the store. The first header pilot is therefore read one cycle after the
last CE pilot is written, which is the least that the registered pilot
read allows, even when the header follows the CE symbol directly.
Data-tone reads of the symbol before a midamble end 13 cycles before the
pair's own reads begin. The output follows the input by 51 cycles.

On the channel stream the tone fields are those of the FFT with three
changes, and each beat carries ``noise_var``, ``smoothed`` and one
``distortion`` per tone (section 2.3):

- the symbol information is repeated on every beat;
- ``info.exponent`` holds e_sym - e_CE in two's complement, saturated to
  -8 to 7;
- ``info.desc.erase`` is set on a data symbol when the symbol was flagged
  or overflowed, when its descriptor asked for erasure, or when no
  unflagged CE symbol has been stored since the last flagged one. On a
  header it is set only when the descriptor asks for erasure or when no CE
  symbol has been stored since reset, so a header after a flagged CE is
  equalized with the previous estimate.

The pilot bits are recomputed from k, so the CE and pair streams need no
pilot bits from the FFT.

5. Midamble refresh
===================

5.1 Timing ramp
---------------

``amr_ch_front`` keeps a copy of the equalizer's loop state (tau, r and the
slot number n of the last update). A CE symbol sets tau to 0 and n to its
slot number and clears r when it is marked ``lock_first``. An
``eq_timing`` update is taken only when its ``sf_seq`` equals that of the
latest CE, because the equalizer publishes nothing for the CE and rebases
only at its next update. At the first beat of every symbol the ramp T is
registered from the descriptor and held for the symbol, as given in the
next table. A loop update during the pair therefore waits for the next
symbol.

==========================  ==============================================
Symbol                      T (2^-16 samples, 27 bits)
==========================  ==============================================
CE                          delta
PAIR, ``timing_enable``     delta - w + tau + round(r d 2^-6), with
                            d = (s - n) mod 256
Otherwise                   delta
==========================  ==============================================

The rate and the distance d are registered at the first beat, and their
product is formed and added in the two cycles after it.
The angle k T / N is formed per tone from the whole samples of T (an
11 by 11-bit product, of which only the low 11 bits matter) and the
fractional samples (an 11 by 17-bit product, rounded to 2^-16 turns).

5.2 Phase, slope and refresh
----------------------------

The first window (PAIR) of a midamble is estimated on the half that it
populates, with the training values T(k) in place of C(a). The smoothed
values before the ramp return go to the midamble half store. After the
ramp return, ``amr_ch_align`` multiplies each tone by the conjugate of the
stored value of the same tone (bad words left out) and sums the products
over the whole half and over its first 70 beats. The whole sum, the first
part and their difference go through ``amr_cordic_vec`` on three
consecutive cycles, which gives theta and the angles of the two parts. The
slope is the second part's angle less the first's, and beyond ±4,480
(2^-16 turns) it is a slip of -1 or +1.

The refresh decision waits for both the first beat of the second window
(PAIR2) and the slope. For a lower-half pair the slope is ready first, and
for an upper-half pair about 94 cycles into PAIR2. The refresh goes ahead
when neither window was flagged or overflowed, neither descriptor asked
for erasure, a CE estimate is stored and there is no slip. A slip that the
equalizer reported (``eq_ctrl_valid`` with a nonzero ``slip``) is kept by
superframe and epoch, and a pair of that superframe and epoch is skipped
and reports slip 0, because the equalizer has already moved tau by the
whole sample and the frame controller has the slip. Otherwise
``ch_regs_refresh_skipped`` pulses once and the half keeps its old values.
In the same cycle ``ch_status_valid`` pulses with the PAIR descriptor and
the slip. A refresh reads the half store at one word a cycle and sends it
through the ramp-return rotation with the angle -2 pi k delta / N - theta,
so the half is written in the stored phase. It ends about 260 cycles into
the second window, before the next data symbol reads the store.

The second window is used only for its flags, because the store has one
port per bank and the data symbol after the pair reads it.

After a refresh the block watches the next equalizer result. When it
carries a slip of the pair's superframe and epoch, ``store_lost`` pulses
and the stored estimate is marked invalid at the next symbol boundary (the
last beat of a symbol, or at once between symbols). Every later symbol then
leaves the block with ``erase`` set, as while no valid CE is stored, and the
next CE symbol cancels a loss still waiting. This covers a slip inside T1,
whose slope can stay inside the bound while the refreshed half holds part
of the slip.

The equalizer's ``eq_ch_ce_lost`` pulse marks the store lost in the same
way. It comes at the decision of a header whose pilots show a slope beyond
the slip bound or a quarter-sample residual, because the CE window may have held the slip. The
superframe's midamble pairs then find no valid CE, so they neither refresh
a half nor report a slip.

6. Verification
===============

The ``ch_eq`` test drives the estimator and the equalizer together from a
double-precision model of the specification, with a three-path channel,
a back-off of 16 samples, noise 34 dB below the tones and a phase per
symbol. It runs, with the symbols back to back:

- CE, header and three data symbols with exponents around the CE's;
- a lower-half midamble with its own phase and a changed channel, placed
  directly after a data symbol;
- a flagged upper-half midamble, which must not refresh and must pulse
  ``ch_regs_refresh_skipped`` once;
- two bits flipped in the top pilot's flop word, two in a data word and
  one in another data word, through the macro model's bit-flip task;
- an upper-half refresh that rewrites the broken pilot;
- a flagged CE, whose data must come out erased while its header is
  equalized with the previous estimate, then a clean superframe with a new
  channel, a flagged header (not erased) and a flagged data symbol;
- a midamble whose window is one sample after the CE's, with the far end
  0.254 samples late by the published loop state (tau 0.3, r -0.046,
  three slots on), followed by data at the CE's timing;
- a slip of +1 in the last data symbol before a midamble, reported by the
  equalizer and published as tau moved by one sample, so that only the
  epoch rule skips the pair, then a slip of -1 in a midamble's prefix,
  found by the slope, each followed by data from the moved window;
- a group of tones faded at the CE that returns at a midamble above half
  the estimate's range, placed so that neither the group nor the two
  tones on each side that the smoother mixes it into hold a pilot;
- a header one sample late with the timing loop off, kept with its slip
  under a loose erasure threshold and erased without one under a tight
  threshold, each giving up the stored channel;
- eight superframes with a smoothing band, from offsets of -2.5, +4.5,
  +0.3, -1, -4.5, +2.75, -3.25 and +0.5 subcarriers and ``DC_GUARD`` of 1,
  2, 3, 15, 0, 4, 3 and 4, which place the band in the upper half (k = 3,
  5 and 2 to 4, with runs of one to four tones left between it and DC), in
  the lower half (k = -4, and -5 to -1 against the DC gap), on the DC gap
  (k = -1 to 1) and across it (k = -2 to 2 and -12 to 14), each with a
  header, data and a midamble refresh, and a write to ``DC_GUARD`` after
  the CE symbol that must not move the band;
- 48 CE symbols that measure the stored edge tones against the exact
  channel (section 2.2).

The testbench has no training pair. Before each CE symbol it arms set 0
with the noise ratio that the estimator would measure on the test's own
channel, the injected noise power over the mean channel power of k = 12 to
550, in the estimator's ratio format, and arms it again only when that
ratio changes. The model then forms sigma_n^2, the residual r, the
smoothing choice and the distortion of every group of 16 tones from the CE
symbol as the functional specification gives them, and weighs every data
tone with the estimate error and the noise factor of each symbol. The
first CE symbol after reset is not smoothed, so the first superframe,
with its midamble refreshes and store faults, runs unsmoothed. The faded
CE symbol raises r to between 1.2 and 3.4 sigma_n^2 on seeds 1 to 60, and
the CE symbol after it is smoothed only where r stayed within
2 sigma_n^2. The 48 CE symbols of the edge measurement follow a smooth
channel and are all smoothed. A new check compares the ``smoothed`` bit of
every header and data symbol on the channel stream with the model's
choice.

A monitor compares every tone written from a CE symbol with the model's
exact estimate and fails a part more than 0.75 LSB from it (the store bound
of the specification, section 5.7). On seeds 1 to 50 the worst part lies
0.65 LSB away. With the smoother's sums and the ramp return each
rounded to a quarter LSB ahead of the store, as the unit had them before,
the worst part on seed 3 was 0.81 LSB away.

A data tone's equalized value passes within 4e-3 plus 1 % of its magnitude
plus

   \|Y\| sqrt(2) b / (\|H\|^2 + sigma_n^2),

the most that a stored H within b of the exact one in each part can move
Y H* / (\|H\|^2 + sigma_n^2), with b = 0.75 LSB for a tone from a CE symbol
and 0.875 LSB for one from a refreshed half. The model keeps the exact H.
The term matters only on tones faded to a few tens of LSB, whose received
value is mostly noise. On seed 10 a header tone with \|H\| = 14.5 is stored
at the nearest whole LSB, (2, -14) for (1.60, -14.42), and equalizes
0.0065 from the model, beyond the 0.0056 that the first two terms allow.

Every pair's report is checked against the model's slope, and it must
arrive before the next symbol leaves the unit. The ramp and slip cases and
the edge measurement fail on the design before these changes (the pair
refreshes with a ramp and the edge error is 0.96).

The checkers assert that input symbols are 280 contiguous beats, that a
bank is never written and read in one cycle, that the refresh pass and
the estimation pass never meet at the ramp-return rotators, that the side
information stays aligned with the rotators, that no refresh starts on a
slip, and that each pair gives one report, with every skip reported. The
model takes the pair's phase from estimates saturated to the store's 16
bits, saturates its equalized tones to Q2.13 both before and after the
phase rotation, and holds the pilot EVM below one, as the design does.
Without these, the strong tones failed the loop-delta check on 11 of
seeds 1 to 60, and seed 38 failed on the EVM erasure, where the smoother
had also carried the strong group into the pilot at a = 689. Its seeds
file holds 1, 2, 3 and 28 and the twelve that failed, and
``make test-long`` runs seeds 1 to 50.

The estimation path keeps fractional bits up to the store because, with
whole-LSB rounding after the derotation, the smoother and the ramp return,
tones faded at the CE symbol to a few tens of LSB failed on seeds 28, 54,
55, 75 and 79 of 100 in the simulator, and on the coverage build's own
random stream. Seed 28 is kept in the seed list for this reason.

Synthesis of the unit alone at the slow corner gives 173,733 cells and
meets the 2,222 ps clock with 36 ps to spare by the layout estimate, with
the noise figures and the distortion table (16,145 cells of them in
``amr_ch_distortion``). Before them it gave 149,222 cells with 8 ps to
spare. The latest path is now the difference of a group mean and the
variance on the way to a tone's distortion. Before, it was a
micro-rotation stage of a ramp-return rotator, whose input width of 20
bits widens every rotator stage by two bits. The gain
multiply of the rotator, which missed the clock by 37 ps at this width, is
now a carry-save sum with one 32-bit add in the following stage. In the
pair phase, the zeroing of products from bad stored words was moved from
the multiply stage to the lane sums. The CE tones are registered before
their squares and 1 / (1 + q) is found by restoring division, because the
squares on the input port and the common reciprocal's Newton step missed
the clock by 162 and 34 ps in the whole unit. Layout of the whole unit was
not run.

The smoother with the guard band's filter choice, synthesized alone at the
parameters of its instance, gives 11,392 cells and meets the clock with
0 ps to spare by the layout estimate, on the choice of the one-sided
filter's direction. The tone index is registered a stage ahead of the
choice, because the index, the guard compare and the run test in one stage
left 6 ps. The whole unit has not been synthesized again.
