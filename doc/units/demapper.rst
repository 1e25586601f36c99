..
   ===========================================================================
   demapper.rst : amr_demapper microarchitecture
   ===========================================================================

=============================
Soft demapper
=============================

1. Design
=========

``amr_demapper`` computes the max-log soft bits of every data tone from the
equalizer, sends those of the header to the frame controller and packs
those of the data symbols 48 to a beat for the output buffer. The unit is
split into the modules of the next table.

=====================  ======================================================
Module                 Content
=====================  ======================================================
``amr_demapper``       Verdict, data delay, symbol decisions, header beats
``amr_dmp_llr``        Soft bits of one tone, four instances
``amr_dmp_pack``       Packing into beats, padding, drop marker
=====================  ======================================================

2. Soft bits
============

2.1 Closed form
---------------

Each tone is demapped at z = y / g, the equalized tone times the inverse
MMSE gain that the equalizer sends with it, as the functional
specification's section 4.4 allows. The real and imaginary axes are
demapped apart, because the Gray mapping of section 3.4 of the functional
specification puts separate bits on each axis and the distance along the
other axis cancels. An axis with b bits has L = 2^b levels at the odd
integers -(L - 1) to L - 1 after z is multiplied by sqrt(2 (2^m - 1) / 3)
(1 for BPSK), and the position x is limited to 128 either side. For bit i the levels with
equal bit values form runs of 2^(b - i) levels. The nearest level n is
found by rounding and clipping, and the nearest level with the other bit
value, o, is the level just across the nearer edge of n's run. Then

   d1^2 - d0^2 = +-(n - o)(2x - n - o)

in level units, with the sign set by the bit of n. This is exact max-log,
not the usual approximation, and needs one small multiply per bit with no
search over points.

2.2 Scaling
-----------

The output is round(L x llr_scale / 16) with
L = (d1^2 - d0^2) x g^2 / sigma^2 in the unit-power constellation, where
llr_scale is the copy of the symbol's own superframe, selected by its
``sf_seq`` as the beat enters the first stage, rounded half away from zero
and saturated to +-31. The SNR field holds
g^2 / sigma^2 as (16 + f) x 2^(e - 18), with the fraction f in bits 3 to 0
and the exponent e in bits 8 to 4, so it spans 2^-14 to 253,952 and
already includes the symbol's noise factor and the point's factor of the
functional specification's section 4.4. The inverse gain
(1 + m / 4,096) x 2^e' comes with 12 fraction bits and a 4-bit exponent.

The root sqrt(2 (2^m - 1) / 3) is held as a 16-bit mantissa and an
exponent from 0 to 4. Its mantissa times 1 + m / 4,096 gives an 18-bit
factor, rounded down, and the tone times that factor is shifted by both
exponents to one bit past the Q8.12 level point, limited to 128 levels
and rounded. The factor carries 2^-16 of itself. The weight
(16 + f) x llr_scale, times 1 / (2 (2^m - 1) / 3) from a table, is
normalized to a 12-bit mantissa, so every soft bit is one 30 x 12
multiply and a shift of up to 59 bits. With the least SNR field and x at
its limit, a BPSK soft bit at ``llr_scale`` 255 is 0.498 before rounding,
so a weight below the field's range gives soft bits of 0. The pipeline
has ten stages, as given in the next table.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        Input register
2        Root of the normalization times the inverse gain, shift amount
3        Tone times the factor, SNR mantissa times scale
4        Shift, limit and rounding to Q8.12 level units, weight times the
           inverse normalization
5        Nearest level, weight normalization, shift amount
6        Opposite level and the two factors of each bit
7        Distance difference of each bit, in bit order
8        Weighting
9        Shift to one bit past the output point
10       Rounding and saturation
=======  ===================================================================

3. Symbols
==========

3.1 Header
----------

A header symbol is demapped as BPSK. Each beat of four data tones goes to
the frame controller as one ``hdr_llr_t`` beat, 266 a symbol, 11 cycles
after it arrives. The soft bits are sent as received, with the scrambler
still on, ``index`` is the data tone number of lane 0 and ``sf_seq`` is
the local superframe count of the header's descriptor.

3.2 Verdict
-----------

Data beats wait 8 cycles before they are demapped, and header beats do
not, so a verdict for a header whose last soft bit left in cycle t is in
time for the first data beat when its pulse comes no later than t + 10.
The verdict register keeps the last verdict. A data symbol goes out when,
at its first beat, the verdict is ``ok``, its ``sf_seq`` equals the
symbol's own descriptor count and its modulation code is 0 to 5. The
modulation then holds for the whole symbol.

3.3 Data symbols
----------------

The soft bits of data tone d are numbered j = m d + i and packed in the
order of section 4.4 of the functional specification. A symbol takes the
beats of the next table.

============  =======  ===========
Modulation    Bits     Beats
============  =======  ===========
BPSK          1        23
QPSK          2        45
16-QAM        4        89
64-QAM        6        133
256-QAM       8        178
1024-QAM      10       222
============  =======  ===========

The packer holds two beats as 24 groups of four soft bits. A tone beat
adds m groups, so at most one beat completes per input, and the tail of a
symbol can leave one cycle after the last full beat. Positions after the
last soft bit are zero with their erasure bit set.

A soft bit is erased, zero with its erasure bit set, when its tone is
erased on the equalizer stream (bad channel word), when the symbol is
erased (``sym_erase``) or when the descriptor's ``erase`` is set. The
last two also set ``sym_erased`` in TUSER, and ``dmp_regs_erased`` pulses
once for such a symbol. A symbol of a superframe whose estimate was
rejected is not erased, and carries ``est_rejected`` in TUSER.

3.4 DC guard
------------

The soft bits of the data tones within ``DC_GUARD`` of the tone nearest
-eps_hat are erased as well, at most 2 ``DC_GUARD`` + 1 tones a symbol (9
after reset). A table of four centres, one for each coefficient set
number, is written with floor(-eps_hat + 1/2) whenever the frame
controller arms a set that is not a kept one, and the symbol's
``coef_id`` selects its entry. This is the set that the corrector used on
the symbol, so the guard moves only at the slot where the coefficients
change, even while a later set is already armed. The half-width is taken
from the header's own superframe copy at the first beat of each header and
holds for the superframe's data symbols. The guard flags are formed as a data beat
enters the 8-cycle wait and travel beside it.

The tones at distance ``DC_GUARD`` + 1 from the centre take their soft
bits at half the weight, which is one off the exponent of their SNR field,
and a field at exponent 0 is passed unchanged. The header and the pilots
are not affected.

3.5 Dropped symbols
-------------------

A data symbol without a passing verdict is dropped. Its first beat leaves
as a marker, a beat with ``first`` and ``last`` set and
``dmp_obuf_sym_beats`` = 0, which the output buffer counts as a dropped
symbol and does not store. Nothing else of the symbol leaves.

4. Timing
=========

The demapper needs at least one idle cycle between the last data beat of
a symbol and the first of the next, so that a drop marker cannot meet the
tail beat of the symbol before. The equalizer leaves 14.

5. Verification
===============

The ``dmp_llr`` test sends 14 superframes, each a header and one to three
data symbols, through every modulation twice with ``llr_scale`` drawn
from 1 to 255. Every superframe after the first arms a new coefficient
set with an offset from -4.5 to +4.5 (often a halfway point or the range
end), sets its own copy of ``llr_scale`` and of ``DC_GUARD`` (0 to 15)
before the header, writes the next superframe's copy after the header, and
arms the next set while its first data symbol is on its way, which the
second data symbol then uses. Tones are drawn around the constellation
points with noise, scaled by a drawn gain g, a few far outside it, with SNR
fields over the exponents 4 to 31, random tone erasures, symbol erasures
and descriptor erasures. Half of the tones carry
the inverse gain's zero code (g = 1), one in twenty its all-ones code, one
in ten an exponent of 4 to 15 and the rest an exponent of 0 to 3. One
superframe in five gets a failing verdict. Every verdict comes up to 7
cycles after the last header soft bit, while the first data symbol is
already arriving.

The model computes each soft bit of z = y / g, limited to 128 levels, by
searching the levels of each axis in double precision. A soft bit passes
within 1 LSB plus 2 % of the model's magnitude. The test also checks the
erasure bits, the padding, the beat count, TLAST, the first bit, every
TUSER field, the header beats and their indices, the drop markers and the
``dmp_regs_erased`` count. Seeds 1 to 3 check 133,552, 137,776 and
143,104 soft bits, and all pass. The
checker asserts that erased soft bits are zero, that -32 is never sent,
that a header beat never meets a delayed data beat, that the guard's
centres and half-width change only at an armed set and a header, and that
every tone inside the guard enters the soft-bit lanes erased.

Synthesis of the unit alone at the slow corner on commit dcb8c36 gives
86,883 cells and meets the 2,222 ps clock with 30 ps to spare by the
layout estimate, on the weighting multiply. ``amr_dmp_llr`` alone gives
18,279 cells and 21 ps on the same multiply. Its second stage holds the
16 x 13 product of the root and the inverse gain, and the fourth the shift,
limit and rounding of the position. The layout of ``amr_dmp_llr``, and of
the unit as its parts, is given in the implementation notes, section 5.1. The
DC guard's distance test ahead of the data wait keeps 171 ps.
