..
   ===========================================================================
   equalizer.rst : amr_equalizer microarchitecture
   ===========================================================================

=============================
Equalizer and tracker
=============================

1. Design
=========

``amr_equalizer`` equalizes every tone of a header or data symbol, measures
the symbol's common phase error and pilot EVM from its 56 pilots, removes
the phase from the data tones and passes only the data tones on. Pilots
come first, so the data tones wait in a fixed delay until their symbol's
results are known. The unit is split into the modules of the next table.

=====================  ======================================================
Module                 Content
=====================  ======================================================
``amr_equalizer``      Pilot statistics, decisions, loop, phase removal
``amr_eq_tone``        MMSE equalization and SNR weight of one tone
``amr_ch_delay``       Wait line for the data tones (shared with the
                       channel estimator)
=====================  ======================================================

2. Equalization
===============

Each tone is equalized as y = Y H* / (|H|^2 + sigma^2) x 2^(e_sym - e_CE)
with Y, H and sigma^2 in mantissa units and the exponent difference taken
from the channel stream. The denominator goes to ``amr_recip``, conj(H) is
multiplied by the reciprocal's mantissa and cut to 18 bits, and the
product with Y is shifted to the output format. There is no divide. The
formats on the output stream are given in the next table.

=============  ===============================================================
Field          Format
=============  ===============================================================
tone           Q2.13, saturated to +-32,767
snr            1 / sigma_eq^2 = (16 + bits 3 to 0) x 2^(bits 7 to 4 - 2)
erase          ``h_bad`` of the tone, or the symbol erased
first, last    first and last data beat (266 beats a symbol)
sym_erase      the symbol is erased
=============  ===============================================================

The weight is 1 / sigma_eq^2 = x + 2 + 1 / x with x = |H|^2 / sigma^2,
which is section 4.4's (|H|^2 + sigma^2)^2 / (sigma^2 |H|^2). A third
``amr_recip`` gives 1 / |H|^2, so 1 / x is sigma^2 times it. The two terms
are added in fixed point with 8 fractional bits, and the mantissa is
truncated to five bits. The field spans 4 to 253,952 (54 dB). The weight is
never below 4, and a larger one saturates. A zero noise variance gives the
largest weight, and a zero channel gives 4.

3. Pilot statistics
===================

Pilot p is valid when its channel word is good and the symbol is not
erased on the channel stream. With z_p = y_p P_p over the valid pilots,
the unit forms S = sum z_p, E = sum |z_p|^2, the count n and the slope sum
sum z_p z_(p-1)* over neighbouring valid pilots (20 tones apart, also
across DC). Two ``amr_cordic_vec`` instances give the phase error
theta = arg S and the slope, both in 2^-16 turns.

The EVM is taken after the phase error is removed. Because theta is the
angle of S, the sum over the valid pilots of |y_p e^(-j theta) - P_p|^2
equals E - 2 |S| + n, so no second pass over the pilots is needed. The
EVM is that sum times 2^16 / n, from a table, saturated to 0xFFFF.

The decisions are given in the next table.

===============  ============================================================
Result           Rule
===============  ============================================================
pilots_short     n below ``cfg.min_pilots``, or n = 0
evm_erase        EVM above ``cfg.evm_erase`` and not short
evm_loss         EVM above ``cfg.evm_loss`` and not short
erase            channel-stream erase, short or evm_erase
phase removed    theta, or 0 when short
slip             +1 when the slope is below -320, -1 above 320, else 0
===============  ============================================================

A one-sample slip turns neighbouring pilots by 20 / 2,048 turn, 640 in the
slope's units. A window one sample early gives a negative slope and a slip
of +1, which means that the far end's symbols now arrive one sample later,
as the frame controller counts it.
``eq_ctrl_valid`` pulses once per header and data symbol, 48 cycles after
its last pilot enters.

4. Phase loop
=============

The loop error is theta in 2^-32 turns. Every data symbol that is not
erased updates the integrator I by error x 2^-loop_ki and sets
``eq_corr_delta`` to -(error x 2^-loop_kp + I), so a positive phase error
lowers the NCO step. An erased data symbol holds both. ``eq_corr_delta_valid``
pulses once per data symbol, held or not, with ``eq_ctrl_valid``.
``ctrl_eq_loop_clear`` clears I and leaves the delta as it is.

5. Timing
=========

The data tones leave the statistics 32 cycles after they are equalized,
which leaves 3 cycles of margin after the results, and then pass one
``amr_cordic_rot`` per lane. The results are held in two sets selected by
symbol parity, so back-to-back symbols do not overwrite each other's. The
delays are given in the next table.

============================  ========
Step                          Cycles
============================  ========
Tone equalization             17
Wait line                     32
Phase removal                 21
Output register               1
============================  ========

A data tone therefore leaves 71 cycles after it enters, and the output
has a 14-cycle gap at the start of every symbol, where the pilots were.
Every pipeline stage holds at most one 16 x 18 multiply or one add of up
to 40 bits, and the 35-bit sums of the complex product are split at bit 18
with a registered carry. Synthesis at the slow corner met 2,222 ps with
13 ps to spare by the layout estimate, on the SNR product. The weight path
with its 1 / x term has not been synthesized since.

6. Verification
===============

The ``ch_eq`` test described with the channel estimator compares every
equalized data tone with the double-precision model. A tone passes within
4e-3 plus 1 % of its magnitude, and the EVM within 10 % plus 2e-4. It
also checks:

- the erase bits and the symbol erase, including a symbol over the EVM
  threshold and one with too few pilots;
- the SNR weight of every checked tone, within -12 % and +6 % of the
  model's 1 / sigma_eq^2 limited to the field's range;
- the slip for a window one sample late and one sample early;
- the loop delta of every data symbol against the model's loop, and the
  clear.

The checker asserts 266 beats per output symbol, no pilot on the output,
erased tones on erased symbols, and that no data beat leaves the wait line
before its symbol's results are written. The results on seeds 1 to 3
are given in the next table.

======  =========  =====================  ==================================
Seed    Symbols    Worst tone error       Error power below the signal
======  =========  =====================  ==================================
1       17         1.12e-3                76.1 dB
2       17         0.79e-3                76.6 dB
3       17         1.15e-3                76.6 dB
======  =========  =====================  ==================================
