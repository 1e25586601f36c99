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
``amr_ch_noise``       Noise variance from the smoother residual
``amr_ch_refresh``     Midamble half store and refresh control
``amr_ch_align``       Phase of a midamble half against the store
``amr_ch_store``       Banked data-tone memories, pilot flops, SECDED
``amr_ch_lookup``      Lookup delay, store reads, output stream
``amr_ch_delay``       Fixed delay through a register-file ring
``amr_ch_pkg``         Widths, side record and tone helpers
=====================  ======================================================

2. Estimation path
==================

2.1 Steps
---------

Each CE tone is multiplied by its known value C(a), which only flips the
sign. The back-off ramp is removed by a CORDIC rotation of
+2 pi k delta / N, the smoother runs on the result, and a second rotation
puts the ramp back. The value is rounded to 16 bits, encoded and written.
The steps and their delays are given in the next table.

==========================  ========  ========================================
Step                        Cycles    Note
==========================  ========  ========================================
Input and least squares     1         18-bit result
Ramp removal                23        ``amr_cordic_rot``, 18-bit input
Window                      2         three beats, shifted every cycle
Smoother                    3         pair sums, filter sums, rounding
Ramp return                 23        ``amr_cordic_rot``, then encoded and
                                      written in the same cycle
==========================  ========  ========================================

A CE tone is written 52 cycles after it arrives. The CE symbol that is
flagged or overflowed writes nothing.

2.2 Smoother
------------

With ``cfg.smooth_enable`` set, tone a takes the weights (1 2 2 2 1) / 8
over a - 2 to a + 2. The four tones next to an edge (a = 1, 558, 561 and
1,118) take (1 2 1) / 4, and the edge tones themselves (a = 0, 559, 560
and 1,119) are passed unsmoothed, so no filter reaches across DC or past
the band. With smoothing disabled every tone is passed unsmoothed.

2.3 Noise variance
------------------

The noise comes from the residual of the 5-tap filter, whatever
``smooth_enable`` says. Over the 1,112 tones that take the 5-tap filter,
the squared residuals are summed and scaled by 1 / (1,112 x 46 / 64),
since the residual of white noise keeps 46/64 of its power. The result is
in squared mantissa units of the CE symbol and is sent on every beat as
``noise_var``, with the mantissa in bits 10 to 0 and the exponent in bits
15 to 11 (value = mantissa x 2^exponent). It is ready 38 cycles after the
last CE tone and stays until the next unflagged CE symbol.

2.4 Back-off
------------

The back-off delta is the module parameter ``BACKOFF`` in samples, 0 at
the top level. The descriptor does not carry it yet. With delta = 0 the
rotations still run, at a cost of about 2^-16 in accuracy.

3. Store
========

The store is given in the next table.

=====================  ==========================  ===========================
Part                   Size                        Memory
=====================  ==========================  ===========================
Data tones             8 banks of 140 x 39 bits    ``amr_ram_sp``
Pilots                 56 x 39 bits                flops
Midamble half          140 x 148 bits              ``amr_ram_sp``
Lookup delay           64 x 221 bits               ``amr_ram_1r1w``
=====================  ==========================  ===========================

Data tone a is placed in bank a mod 8 at row a / 8, where a is the active
tone number. Four consecutive data tones span at most five consecutive
active tones, so a beat always uses four different banks. Pilot p is held
in flop word p. Each word holds 16-bit real and imaginary parts of H
protected by SECDED. A single error is corrected on read and pulses
``ch_regs_corrected``. A double error marks the tone ``h_bad`` on every
read until the word is written again and pulses ``ch_regs_uncorrectable``.

4. Lookup path
==============

Header and data beats wait 44 cycles in the lookup delay and then read
the store, so their pilots are read 8 cycles after the last CE pilot is
written even when the header follows the CE symbol directly. Data-tone
reads of the symbol before a midamble end 9 cycles before the pair's own
reads begin. The output follows the input by 47 cycles.

On the channel stream the tone fields are those of the FFT with three
changes:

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

The first window (PAIR) of a midamble is estimated on the half that it
populates, with the training values T(k) in place of C(a). The smoothed
values before the ramp return go to the midamble half store. After the
ramp return, each tone is multiplied by the conjugate of the stored value
of the same tone (bad words left out), and the sum over the half gives
theta through ``amr_cordic_vec``. At the first beat of the second window
(PAIR2), the refresh goes ahead when neither window was flagged or
overflowed, neither descriptor asked for erasure and a CE estimate is
stored. Otherwise ``ch_regs_refresh_skipped`` pulses once and the half
keeps its old values. A refresh reads the half store at one word a cycle
and sends it through the ramp-return rotation with the angle
-2 pi k delta / N - theta, so the half is written in the stored phase.
It ends about 200 cycles into the second window, before the next data
symbol reads the store.

The second window is used only for its flags, because the store has one
port per bank and the data symbol after the pair reads it.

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
  channel, a flagged header (not erased) and a flagged data symbol.

The checker asserts that input symbols are 280 contiguous beats, that a
bank is never written and read in one cycle, that the refresh pass and
the estimation pass never meet at the ramp-return rotators, and that the
side information stays aligned with the rotators. The test passes on
seeds 1 to 3.

Synthesis of the unit alone at the slow corner gives 105,402 cells and
meets the 2,222 ps clock with 36 ps to spare by the layout estimate, on
the pair phase accumulator.
