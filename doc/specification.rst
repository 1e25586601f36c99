..
   ===========================================================================
   specification.rst : amr_ofdm_rx functional specification
   ===========================================================================

=====================================
amr_ofdm_rx functional specification
=====================================

1. Overview
===========

``amr_ofdm_rx`` is the receive baseband of one direct-conversion E-band radio
channel. It takes eight complex 12-bit converter samples per cycle at 450 MHz
(3.6 GS/s), finds the superframe, measures IQ imbalance and carrier offset
from the training pair, corrects both in the time domain, transforms each
symbol with a 2,048-point FFT, equalizes it and delivers 6-bit soft bits on a
288-bit AXI4-Stream. A chip carries four instances, which share nothing.

The block has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). The APB4 port runs on the same clock. The sample path has no
backpressure: a sample is taken on every cycle after reset. Flow control
exists only at the AXI4-Stream output.

The ports and registers are given in the interface specification. This
document gives the signal formats, the algorithms and the behaviour that
verification checks.

2. Numerology
=============

The fixed numbers of the design are listed in the next table.

=====================================  ====================================
Quantity                               Value
=====================================  ====================================
Sample rate, clock                     3.6 GS/s, 450 MHz, 8 samples a cycle
FFT size N                             2,048
Subcarrier spacing                     1.7578 MHz
Cyclic prefix                          256 samples (32 cycles)
Slot                                   2,304 samples (288 cycles, 640 ns)
Active tones                           k = -560 to -1 and 1 to 560 (1,120)
Pilot tones                            k = ±(10 + 20i), i = 0 to 27 (56)
Data tones                             the other 1,064 active tones
Modulations                            BPSK, QPSK, 16, 64, 256, 1024-QAM
Data symbols a superframe (N_data)     1 to 1,024
Midamble period                        a pair after every 64 data symbols
Acquisition offset range               \|eps\| < 4.5 subcarriers
=====================================  ====================================

Tone k is the FFT bin k mod 2,048. Data tone number d counts the data tones
in ascending k from d = 0 at k = -560. Active tone number a counts all
active tones in ascending k from a = 0 at k = -560.

3. Superframe
=============

3.1 Slot map
------------

A superframe is a sequence of 288-cycle slots, given in the next table.
The next superframe's sync follows the last data slot directly.

=======  ========================  ============================================
Slots    Content                   Samples
=======  ========================  ============================================
1        Sync                      s(m mod 256), m = 0 to 2,303
2        Training pair             512-sample prefix, then T1 and T2
1        Channel estimation (CE)   256-sample prefix, then the CE symbol
1        Header                    256-sample prefix, then the header symbol
N_data   Data, with midambles      256-sample prefix, then the data symbol
=======  ========================  ============================================

After data symbols 64, 128, and so on, when more data symbols follow, a
two-slot midamble pair is inserted. The number of slots in a superframe is
5 + N_data + 2 floor((N_data - 1) / 64).

A symbol with frequency-domain values X(k) is sent as
x(m) = sum over k of X(k) exp(j 2 pi k m / N) for m = 0 to 2,047, and a
single-slot symbol is sent as x((m - 256) mod 2,048) for m = 0 to 2,303 of
its slot. The pair is sent as t((m - 512) mod 2,048) for m = 0 to 4,607 of
its two slots, so T1 and T2 follow each other with no prefix between them.

3.2 Known sequences
-------------------

Every known value is BPSK, +1 for bit 0 and -1 for bit 1, with bits from one
generator. The generator is x^15 + x^14 + 1: with a 15-bit state s, each
step outputs b = s[14] XOR s[13] and then sets s = {s[13:0], b}. The first
output bit belongs to the first value of the sequence. The sequences are
listed in the next table.

==========  ======  ======  ==================================================
Sequence    Seed    Values  Tones, in order of the bits
==========  ======  ======  ==================================================
Sync        0x0F3A  70      k = 8, 16, ..., 560
Training    0x2B51  560     k = 1 to 560 (upper pair), k = -1 to -560 (lower)
CE          0x4C27  1,120   active tones a = 0 to 1,119
Pilots      0x1D63  56      pilot tones in ascending k
Header      0x6A1F  1,064   data tones d = 0 to 1,063 (scrambler)
==========  ======  ======  ==================================================

The sync segment s(n), n = 0 to 255, is the symbol with the sync values on
its tones. It populates only upper-half tones that are multiples of 8, so
it repeats every 256 samples and its image falls on empty tones.

The training symbol of the preamble and of even midambles populates the
upper half. Odd midambles (the first, third, and so on) populate the lower
half with T(-k) equal to the upper half's T(k). Pilots carry the same values
in every header and data symbol. Data, header, pilots, CE and training all
have unit mean power per active tone.

The RTL holds these sequences in ``amr_seq_pkg``, a constant table written
by ``scripts/gen_seq.py``. The reference model generates them itself.

3.3 Header
----------

The header symbol carries pilots and a 64-bit word W in BPSK. Bit i of the
header (i = 0 to 63) is W[63 - i]. Data tone d carries header bit d mod 64
for d below 1,024, and bit 0 for d from 1,024 to 1,063. The value sent on
data tone d is (1 - 2 bit) (1 - 2 h(d)), where h(d) is the header scrambler
bit of that tone. The fields of W are given in the next table.

===========  =====================================================
Bits of W    Field
===========  =====================================================
63:54        N_data - 1
53:51        Data modulation, coded as in section 3.4
50:43        Superframe sequence number of the far end
42:16        Reserved for per-group bit loading, sent as zero
15:0         CRC-16 over W[63:16], MSB first
===========  =====================================================

The CRC has polynomial x^16 + x^12 + x^5 + 1, initial value 0xFFFF, no
reflection and no final inversion.

The receiver removes the scrambler from each header LLR and adds the 16
copies of each bit. The header passes when the CRC matches, N_data equals
the copy of the configuration that the superframe's descriptors carry, and
the modulation's bit is set in the descriptor's modulation mask.

The header symbol is not erased when its window is flagged or overflowed,
or when its CE symbol was flagged, because the CRC protects it. It is then
equalized with the last stored channel estimate. Before the first CE
symbol is stored after a reset, the header is erased and fails.

The other erasure rules of section 5.8 (pilot EVM, too few valid pilots, a
slip erasure of an earlier symbol, the fine residual and the slip test)
apply to the header as to a data symbol. A slip found in the header's own
pilots does not erase it when its pilot EVM, taken again with the ramp moved
by the slip, is at most the erasure threshold. Such a header is kept and its
CRC decides (section 5.8). A header erased by these rules, or by the
``erase`` bit of its descriptor (section 7.1), reaches the frame controller
as zero LLRs, so every bit decides 1 and the CRC fails. A header whose
pilots show a slope beyond the slip bound or a fine residual beyond a
quarter sample also gives up the channel of its superframe, whether it is
kept or not (section 5.8).

3.4 Constellations
------------------

Data tones carry m = 1, 2, 4, 6, 8 or 10 bits for the modulation codes 0 to
5 (BPSK, QPSK, 16, 64, 256 and 1024-QAM). The tone's bits are b0 to
b(m-1) in the order they are sent. BPSK sends 1 - 2 b0 on the real axis.
For m of 2 or more, bits b0 to b(m/2 - 1) set the real axis and the rest the
imaginary axis. On each axis, the bits form a Gray code g with the first bit
as the most significant. With idx the binary value whose Gray code is g and
L = 2^(m/2), the axis level is L - 1 - 2 idx. Points are scaled by
1 / sqrt(2 (2^m - 1) / 3), so every constellation has unit mean power. A
bit of 0 on the first bit of an axis therefore always gives a positive
level.

Data bits are taken in order, m bits to a data tone, in ascending d.

4. Signal formats
=================

4.1 Samples
-----------

The converter delivers 12-bit two's complement I and Q per lane and an
overrange bit per lane. Lane 0 holds the earliest sample of a cycle. After
input conditioning, samples are 16-bit two's complement (``cplx_t``) with
the converter value in bits 15 to 4 at unit gain. Every sample carries two
flags, ``sat`` (saturated at the converter, in the conditioning or in the
corrector) and ``unc`` (an uncorrectable delay-line word).

4.2 Slot descriptor
-------------------

Each slot of a superframe gets a descriptor (``slot_desc_t``) when the
input-side schedule creates it. It travels with the slot's samples, tones
and LLRs, so every stage knows what it is processing and ordering holds by
construction. Its fields are given in the next table.

================  ====================================================
Field             Meaning
================  ====================================================
sf_seq            Local superframe count, from 0 after reset
slot_type         NONE, SYNC, PAIR, PAIR2, CE, HDR or DATA
midamble          The pair is a midamble
lower_half        The pair populates the lower half
data_index        Data symbol number, 0 to N_data - 1
last_data         The last data symbol of the superframe
erase             Erase the symbol (slip interval or lost channel)
cfg_n_data        Copy of N_data taken at the input-side schedule
cfg_mod_mask      Copy of the allowed modulations
coef_id           Coefficient set in use, stamped by the corrector
est_rejected      The superframe's estimate was rejected
backoff           Timing back-off of the slot's window, in samples
slot_num          Input-side slot count modulo 256 (a pair counts two)
win_offset        Window position in whole samples relative to the
                  superframe's CE window, signed, positive later
epoch             Count modulo 4 of slip moves, advanced at each one
prefix_short      The prefix is one beat short (lane wrap of a move)
lock_first        First superframe of a lock acquired from SEARCH
================  ====================================================

4.3 FFT windows and tones
-------------------------

The symbol aligner sends each FFT window as 256 consecutive cycles of eight
samples. The first beat carries the descriptor, and the last beat carries
``flagged`` when any sample in the window had ``sat`` or ``unc`` set.

The FFT's output is a tone stream of 4 tones a cycle, 280 beats per symbol.
The first beat carries the symbol information (``sym_info_t``): the
descriptor, the exponent, the overflow flag and the flagged bit. Each tone
carries its index k and a pilot bit. PAIR, PAIR2 and CE symbols leave in
ascending k. HDR and DATA symbols leave with the 56 pilots first (14 beats,
ascending k), then the 1,064 data tones in ascending k. Symbols leave in the
order their windows arrived, with no gap required between them.

Tone values use block floating point. A tone's mantissa M (16-bit signed
real and imaginary parts) and the symbol's exponent e give the DFT of the
window as X(k) = M 2^(e + 3). The mantissa is M = floor(y / 2^e + 1/2) of
the core's output y, and the exponent e is the smallest value from 0 to 9
that holds every active tone of the symbol in 16 bits. The overflow flag is
set when any value inside the transform saturated. The symbol information
is repeated on every beat of the symbol.

The FFT output buffer has two symbol buffers. With s(i) the spacing in
cycles between the first beats of windows i - 1 and i, and
d(i) = max(0, d(i - 1) + 280 - s(i)) the read lag, symbol i has been read
completely before window i + 2 needs its buffer if
s(i + 1) + s(i + 2) >= 538 + d(i). The schedule of section 3.1 meets
this with at least 5 cycles to spare at the pair. The least margin comes
from a move of -1 with a lane wrap at the first DATA slot after the pair.

A window whose buffer still holds a symbol that has not been read
completely is dropped whole. None of its tones leave, and the symbols
before and after it leave as usual. The rule above decides exactly which
windows are dropped when s and d are taken over the windows kept so far:
window i + 2 is dropped when s(i + 1) + s(i + 2) < 538 + d(i). For
example, with d = 0 at T1, a CE window 281 cycles after the first beat of
T2 is dropped and one 282 cycles after it is kept. A T2 window that
follows a dropped T1 window is dropped as well, whatever its spacing,
because a pair is only used whole.

Under the schedule of section 3.1 and the aligner's rules of section 5.5,
only the two windows of a pair timed from a new sync can follow earlier
windows closely enough to be dropped. The actions are nevertheless defined
for every slot type. Every dropped window is counted and logged
(WIN_DROPPED), and its further action depends on its slot type, as given
in the next table.

=================  ========================================================
Dropped window     Action
=================  ========================================================
Preamble T1, T2    None. The preamble pair is not used after the FFT.
Midamble T1, T2    The pair does not refresh the channel and reports no
                   slip, as for a flagged midamble. The skipped refresh is
                   counted at the drop of T2 (CH_REFRESH_SKIPPED).
CE                 The superframe's header fails when its verdict is
                   formed, whatever its CRC and fields, so that no data
                   symbol is equalized with the channel of an earlier CE.
HDR                The superframe's header fails at the drop.
DATA               The symbol is counted and logged as dropped
                   (SYM_DROPPED).
=================  ========================================================

A header failed by a drop has every action of a header failure of
section 8, and it counts towards ``hdr_fail_max``.

4.4 Soft bits
-------------

The equalized tone y of section 5.8 carries the MMSE gain
g = \|H\|^2 / (\|H\|^2 + sigma_n^2) on the point sent, y = g s + n, and
sigma^2 is the error variance of n. The demapper computes max-log LLRs
against the points of the unit-power constellation scaled by that gain,

   L = (min \|y - g s\|^2 over points with the bit set
   - min \|y - g s\|^2 over points with the bit clear) / sigma^2,

   sigma^2 = ((1 + a(k) (Q - 1) + (f - 1) P) v(k) + (1 + Q) c(k) \|H\|^2)
             x \|H\|^2 / (\|H\|^2 + sigma_n^2)^2.

Here H is the stored channel estimate of the tone, sigma_n^2 the noise
variance of section 5.7, v(k) = sigma_n^2 + e(k) the noise variance plus
the error variance e(k) of the channel estimate itself (section 5.7), and f
the symbol's noise factor (section 5.8), which is 1 for the header. The
other terms are:

- a(k) = e(k) / v(k), the channel estimate's share of v(k);
- Q = max(1, \|y\|^2), the power of the equalized tone y, at least 1;
- P = 23/8, a constant just above the peak-to-mean power of 1024-QAM
  (2.82);
- c(k) = (2 pi k r / 2,304)^2 / 12, the share of a tone's power that the
  sample-clock offset spreads into its neighbours, with r the timing
  loop's rate after the symbol's own update (section 5.10).

With z = y / g, the same LLR is

   L = (min \|z - s\|^2 over points with the bit set
   - min \|z - s\|^2 over points with the bit clear) x g^2 / sigma^2,

   g^2 / sigma^2 = \|H\|^2 / ((1 + a(k) (Q - 1) + (f - 1) P) v(k)
                   + (1 + Q) c(k) \|H\|^2).

A tone with \|H\| = 0 has g = 0, and its LLRs are 0. The header's LLRs
take the same metric.

The error of the stored estimate is the same in every symbol of the
superframe and multiplies the point sent, so on a point s it adds
\|s\|^2 e(k) rather than e(k). The term a(k) (Q - 1) takes that share at
the tone's own power, with \|y\|^2 standing for \|s\|^2, and the floor at 1
leaves the inner points at the figures of section 5.7. The noise factor
is measured on pilots of unit power, and the error it finds beyond the
figures comes mostly from the stored estimate too, so its excess f - 1 is
taken at the peak power P of every constellation. Without these terms the
corner points of 1024-QAM under 450 Hz of phase noise, and the tones of a
superframe whose CE symbol was taken across a slip, carried up to 3.2 and
14 times the error variance that their soft bits assumed. The terms cost
up to 8 % of the mean \|LLR\| of a smoothed superframe at 40 dB without
phase noise, and up to 30 % after an unsmoothed CE symbol, where e(k) =
sigma_n^2 and the corner points really do carry 1.9 times the variance
of the figures. Under 450 Hz of phase noise at 40 dB the mean \|LLR\| of a
superframe falls to 0.71 to 0.98 of the same superframe without the two terms.

A sample-clock offset turns tone k by 2 pi k r / 2,304 over one symbol, so
every tone leaks c(k) of its power into its neighbours. The training
symbols carry the same leakage in both halves of the pair, so sigma_n^2
does not see it, and the CE symbol and every refresh freeze it into the
stored estimate as an error along the point's own radius. The term
(1 + Q) c(k) \|H\|^2 takes the fresh leakage once and the frozen one at the
tone's power. At 20 ppm c(k) is 1.0e-4 at k = 280 and 4.1e-4 at k = 560,
above the noise of a strong tone at 32 dB SNR. Without the term, strong
tones near the band edge in symbols with f near 1 carried 1.7 times the
variance that their soft bits assumed, and one superframe of 1,024
1024-QAM symbols at 20 ppm and 32 dB left 5 wrong signs at \|L\| of 16 or
more where 0.02 were predicted. The term costs about 5 % of the mean
\|LLR\| at 20 ppm and nothing at 0 ppm.

A data tone just beside the DC guard takes twice this sigma^2 (section
5.9). A positive LLR favours bit 0. The output is round(L x llr_scale /
16) saturated to -31 to +31, in 6-bit two's complement. The value -32 is
never sent.

The design may round sigma^2 up, never down. It rounds a(k) up to a
multiple of 1/64, raises Q by at most 2^-6, and cuts g^2 / sigma^2 to the
four fraction bits of the SNR field. It rounds c(k) up within 2^-10 of
itself and 1 + Q up by at most a further 2^-6 in the leakage term, which
lowers g^2 / sigma^2 by at most 1.3 % more. For a tone with \|y\|^2 up to P
its g^2 / sigma^2 therefore lies from 0.86 to 1 times the exact value at
r = 0 and from 0.84 to 1 otherwise, with f as the design measured it. A
tone further out may be lower still. A tone whose g^2 / sigma^2 lies below
2^-14 gives LLRs of 0.

The design scales y to z by a factor within 2^-11 of the exact 1 / g
below it and 2^-15 above it, for H and sigma_n^2 as it holds them. A tone
whose 1 / g reaches 2^16 takes 1 / g just below 2^16, which leaves every
non-zero axis of z at 7.99 or more. Each axis of z is limited to 128 times
the point scale of section 3.4, that is to 128 for BPSK and to
128 / sqrt(2 (2^m - 1) / 3) otherwise. Both limits act only beyond the
outer level of every constellation, where they can only lower \|L\|.

The LLRs of a data symbol are numbered j = m d + i for bit i of data tone d.
LLR j goes to beat floor(j / 48) at TDATA[6 (j mod 48) +: 6]. A symbol takes
ceil(1,064 m / 48) beats, 23 for BPSK and 222 for 1024-QAM. LLR positions
past the end of the last beat carry zero with their erasure bit set. An
erased LLR carries zero with its erasure bit set. The TUSER layout is in the
interface specification.

5. Data path
============

5.1 Input conditioning
----------------------

A sample is marked ``sat`` when its overrange bit is set, when I or Q is at
the most negative or most positive code, or when the gain stage saturates.
The DC offset of each rail is estimated and subtracted. In search the
estimate is tracked by a first-order IIR with coefficient 2^-dc_shift. In
every other state the IIR holds, and each sync report of the detector loads
the estimate from 1,792 consecutive samples (seven sync periods) taken
inside the sync slot, with the part of the sync that the carrier offset
leaves in them removed. A digital gain with 8 fractional bits
follows. Gain steps are requested from the radio only while the frame
controller allows them and the detector is not armed (section 7.3), with a
settle time after each acknowledged step.

Outside SEARCH a change of the converter's offset is removed at the next
sync report. A step of about the sync's level can hide that sync. Until
the search IIR has settled, about 2^dc_shift beats after a reset, a
preamble can be missed, or reported early in its sync and acquired on a
wrong timing, when the converter's offset is of the order of the sync's
level. An offset that dominates the input forms a chain of weak peaks 256
samples apart, whose end test (section 5.2) can pass when the sync begins.
The preamble's own sync end then falls in the repeat window of that report,
so its superframe is lost and the next one is acquired as usual.

Every acknowledged step is compensated inside the conditioning, so that
nothing after it sees the step. The radio changes the converter input by
exactly a factor of 2 per step (interface specification, section 3). The
conditioning keeps a compensation exponent e, an integer from -2 to +2 that
is 0 after reset. The product of the DC-free sample and the digital gain is
multiplied by 2^e before it is rounded half up to whole output units and
saturated to 16 bits, so the sample is rounded once. A sample that
saturates there is marked ``sat``. At the converter beat on which a step
lands, e falls by one for a step up and rises by one for a step down, and
the DC estimate is doubled for a step up and halved (arithmetic shift) for
a step down. A doubled estimate is limited to the range of the lane mean
(-32,768 to +32,752 output units). The scaled estimate first corrects the
beat on which the step lands, and the scaling takes the place of the IIR
update in which the beat before it would have entered.

The exponent returns to 0 at two points, so that the gain in force changes
only where no estimate depends on it:

* Outside SEARCH, at each sync slot that the schedule creates. The first
  beat at the new exponent is the one with stamp floor(P / 8) + 7, where P
  is the slot's nominal first sample, which lies ahead of the DC window.
  Every symbol of the superframe that follows, from its sync to its last
  data symbol, therefore sees one gain, and the DC estimate loaded from its
  sync slot is measured at that gain.
* In SEARCH (``ctrl_cond_dc_freeze`` low), at each request raised. The
  first beat at 0 is the one that leaves the unit 4 cycles after the
  request is first seen high at the port, and a step that lands after it is
  compensated. A step raised before an acquisition's sync report can
  therefore land in its training pair without changing the pair's level.

In SEARCH the stream change made by the return to 0 takes the place of the
step itself, at the time of the request and under the same gating. Outside
SEARCH, a step up is not requested while e is -2 and a step down is not
requested while e is +2. The request waits for the next sync slot instead.
A compensated step up costs one bit of the conditioned stream's resolution
per step, and a compensated step down doubles the level that reaches the
gain's saturation.

The conditioned stream leaves 5 cycles after the converter beat. The
measurement window holds the 224 conditioned beats that left from 290 to 67
cycles before the cycle of the report, which leaves at least 36 beats of
the strongest path's sync slot before the window and 27 after it. A sync
end reported one sample apart can move this window by one beat. The
estimate is formed from the converter codes of the window before any
correction. After a reset (``rst_n`` or a soft reset) the window is first
full 290 cycles after the conditioned stream becomes valid, and the
detector reports no sync before then (section 5.2).

The window is split into seven periods of 32 beats, and P_p (p = 0 to 6,
earliest first) is the complex sum of the converter codes of period p. The
sync repeats every 256 samples and has no DC tone. With a carrier offset of
eps subcarriers its part of P_p turns by pi eps / 4 from one period to the
next, and its image (section 6.1) turns the other way, whatever the
channel. The plain mean S0 / 1,792 therefore holds part of the sync except
where eps is a multiple of 8/7 subcarrier. The fitted estimate d_ls removes
both turning parts by least squares, with the detector's coarse offset
eps_c (section 5.2) in place of eps. With q counted from the centre period,
its terms are

   theta = pi eps_c / 4,   c_q = cos(q theta) for q = 1, 2, 3,

   E_0 = P_3,   E_q = P_(3+q) + P_(3-q),

   C1 = 1 + 2 (c_1 + c_2 + c_3),   C2 = 1 + 2 (c_1^2 + c_2^2 + c_3^2),

   S0 = E_0 + E_1 + E_2 + E_3,   Sc = E_0 + c_1 E_1 + c_2 E_2 + c_3 E_3,

   D = 7 C2 - C1^2,   d_ls = (C2 S0 - C1 Sc) / (256 D)   (converter codes).

d_ls is the DC of the fit P = 256 d + u cos(q theta) + v sin(q theta) over
the seven periods. The weights of the periods are symmetric, so v drops
out, and they are orthogonal to both cos(q theta) and sin(q theta), so a
sync at exactly eps_c, with any channel and image, leaves nothing in d_ls.
Its noise variance is 7 C2 / D times that of the plain mean, which grows
without bound as eps_c approaches 0. The estimate loaded is chosen by the
reported coarse offset (signed, 8 fractional bits), as the next table
gives.

====================================  ======================================
Reported coarse offset                Estimate loaded, in output units
====================================  ======================================
\|eps_c\| < 80/256 or > 1,968/256      16 S0 / 1,792 (plain mean)
80/256 <= \|eps_c\| <= 1,968/256       16 d_ls
====================================  ======================================

The bound of 0.3125 subcarrier balances the two errors at 40 dB SNR for the
sync of section 3.2. The estimate repeats every 8 subcarriers, so the upper
bound keeps d_ls away from the next multiple of 8, and D stays above 0.48
wherever d_ls is used. Each c_q is cos(q theta) rounded to the nearest
multiple of 2^-15. The reference model forms both estimates in double
precision from the rounded c_q. The loaded plain mean lies below the exact
one by less than 2^-13 output units, and the loaded d_ls lies within
2^-10 output units plus 2^-15 of its magnitude of the exact value. Either
is then limited to the range of the lane mean (-32,768 to +32,752 output
units). The DC estimate is rounded half up before it is subtracted, and
``dc_enable`` low holds it at zero.

The next table gives the error of the loaded estimate as power over the
noise variance of the plain mean (sigma^2 / 1,792 for a noise variance of
sigma^2 a sample, SNR as in section 5.2). The sync leak is the worst over
the window's alignment for one path with image rejection of 6 dB or more
and an exact coarse offset.

===================  ===========  ============  ==============  ==============
Reported offset      Estimate     Noise         Leak at 32 dB   Leak at 40 dB
===================  ===========  ============  ==============  ==============
Below 0.3125         Plain mean   0 dB          up to +12.4 dB  up to +20.2 dB
0.3125 to 0.5        d_ls         +19.0 to      none            none
                                  +10.1 dB
0.5 to 0.75          d_ls         +10.1 to      none            none
                                  +2.8 dB
0.75 to 4.5          d_ls         +2.8 dB or    none            none
                                  less
===================  ===========  ============  ==============  ==============

The error of the plain mean alone over the whole range reaches +19.4 dB at
32 dB SNR and +27.4 dB at 40 dB, near eps = 4. The leak that remains below
0.3125 subcarrier lies within that distance of DC after derotation. A
coarse error of delta leaves a leak in d_ls of -38 dB plus the SNR at
delta = 0.02 and -19 dB plus the SNR at delta = 0.112 subcarrier, both
relative to the noise of the plain mean.

The load is made 16 cycles after the report, so the loaded estimate first
corrects the beat that leaves 20 cycles after the report, whichever
estimate is chosen. The load takes the place of that cycle's IIR update,
and the report takes the place of its own. A report without an earlier
path comes 38 or 39 cycles after the beat that holds the sync end (section
5.2), so the first corrected beat leaves 58 or 59 cycles after that beat.
The estimator's T1 window begins with the beat 60 cycles after it (section
6.2), so every beat from the T1 window on, the estimator's capture and
every slot that the delay line passes on from it, is corrected with the
loaded estimate. When the reported end lies n samples ahead of the strongest
path's, the first corrected beat comes up to ceil(n / 8) cycles later, and
the first ceil(n / 8) - 1 beats of the T1 window (at most 31) carry the
estimate held before the report. That estimate is the previous
superframe's in lock and the IIR's in SEARCH.

A window that holds beats from both sides of a step would mix two offsets,
and a window that ends before a step would give the old one. Let L be the
cycle in which the beat on which a step lands leaves the unit. A report
sampled in any cycle from L - 20 to L + 289 therefore keeps the estimate
that the unit holds in place of the one it would load. That estimate is the
IIR's in SEARCH, and outside SEARCH the last one loaded, in both cases
scaled at every step since. The estimate is scaled in cycle L - 4, so a
report from L - 20 to L - 5, whose load would come after the scaling,
keeps the scaled estimate. A report up to L - 21 loads its estimate, which
the step then scales.

The power figure for gain steps is the mean of I^2 + Q^2 of the raw
converter codes over 2,048 samples, in units of 2,048 code^2, saturated to
12 bits, so a full-scale sine reads 2,048. A step down is requested above
``gain_high`` and a step up below ``gain_low``. A new measurement starts
after each settle time. The allow signal and the detector's armed state
gate only the raising of a request, and an open request stays open if
either changes.

5.2 Frame detector
------------------

The detector runs on the undelayed stream at all times and in every state.
It correlates each sample with the one 256 samples earlier, detects the
plateau that the repeated segments make, and finds the sample-accurate end
of the sync by cross-correlation with the known segment. It reports the
sync end, the first sample of the pair's prefix, as a cycle stamp and a
lane. The cycle stamp is the value of the frame controller's free-running
cycle counter in the cycle that sample was at the detector's input.

The reported sync end is that of the first path of the channel. The
detector measures a path by its metric Ms, the squared sign correlation
with the two halves of the sync segment summed over periods,

   M(m) = \|head(m - 128)\|^2 + \|tail(m)\|^2,   Ms(m) = M(m) + 3/4 Ms(m - 256),

where head and tail are the correlations of the 128 samples ending at their
argument with the first and second half of the segment. Their integer form
is given with the coarse offset below. The pair-prefix
correlation c(m) is formed in the same way over the first 128 samples of the
pair's prefix, and peaks 127 samples after the sync end of a path. M and c
are in the units of the reported metric below (the squared sign correlation
over 256). The strongest path is the one whose Ms peaks highest, at sample p. A sample m at
which c(m) exceeds c(m - 1) and is not exceeded by any of c(m + 1) to
c(m + 7) gives a first-path candidate with its sync end at e = m - 127 when e lies 8 to 255
samples ahead of the strongest path's end (p - 254 <= e <= p - 7) and all of
the following hold:

* when e is 128 samples or more ahead, Ms(e - 1) is at least 1/8 of Ms(p)
  and c(m) at least 3/8 of c(p + 128);
* when e is less than 128 samples ahead, Ms(e - 1) is at least 3/16 of
  Ms(p) and c(m) at least 1/8 of c(p + 128);
* c(m) is at least 256, and at least 10 times the measured floor F(m);
* c(m) is at least twice c(m - 256).

The measured floor is the mean of c over about the last segment, kept as a
sum S that is updated once a beat from the eight values of a beat,
S <- S - S/32 + (sum of the eight c), with F = S/256. The candidate is
compared with the floor formed up to two beats before its own. In
the sync F lies between 11 and 26 at 10 dB SNR. The fixed part of the
margin sets the false rate. Over the 4,000 preambles of the detector's
statistics test the largest lobe of c ahead of the strongest path was 200,
and the tail of that maximum falls by a factor of e every 13.5, so a false
candidate is expected in about one preamble in 10^5 at 10 dB SNR. A
candidate moves the report, so it must never be taken on noise. When no
candidate passes, the strongest path is reported, and a preamble found on
its strongest path stays found.

The first path is the earliest candidate, or the strongest path when there
is none. A path 256 or more samples ahead lies outside the range, so the
report never names the sample one segment ahead of the strongest path's
end. A path 254 or 255 samples ahead is reported at its own end.

The sync is periodic, so an echo d samples behind the strongest path has
the same sync correlation as a path 256 - d samples ahead of it, and only
the pair's prefix tells the two apart. The sync of the strongest path also
leaks into c, by up to about 1/4 of c(p + 128), but that leak repeats every
segment and a pair start does not, which the last condition uses. The 3/8
applies where a candidate's pair window ends before the strongest path's
pair begins. A nearer candidate's correlation is masked by the strongest
path's pair, and a path at 1/4 of its power then gives about 1/4 of its c,
so the sum carries more of the test there.
Paths less than 8 samples apart are not separated, and the back-off covers
them.

Both ratios are taken on the detector's metrics, not on the path powers.
Where c(m) clears the floor of 256, the rule gives the following band at
the ports at 15 dB SNR and above:

=========================================  ================================
Power of a path 8 to 255 samples ahead     Outcome
=========================================  ================================
1/4 of the strongest path's or more        Always taken, and reported
                                           when no earlier path is taken
1/32 to 1/4                                Free
Below 1/32                                 Never reported
=========================================  ================================

A path less than 8 or 256 or more samples ahead is never reported. Near
the strongest path the strongest path's pair masks the first path's
correlation, and at 15 dB SNR a path 6 dB down and 8 to 64 samples ahead
gives c of about 120 to 300, so it is often below the floor and the
strongest path is reported instead. The back-off covers a first path up to
16 samples ahead.

The reported end of the strongest path lies within one sample of its
arrival, and on an arrival exactly on a sample it is that sample. The
reported end of a first path ahead of it lies within one sample of the
first path's arrival, because the strongest path's correlation adds a slope
under the first path's lobes. A path taken at 7 ahead is therefore reported
8 or 9 ahead, and one at 256 ahead is reported 254 or 255 ahead.

The detector also reports the coarse offset eps_c in subcarriers, a signed
12-bit value with 8 fractional bits. The coarse error budget is 0.25
subcarrier at 10 dB SNR with image rejection down to 6 dB and any fractional
offset. The value is formed from the sign correlations of the strongest
path's sync by the steps below, all of which are exact integer arithmetic
up to the angle.

Each input sample x(n), with n = 8c + l for lane l of valid beat c, is
reduced to its signs, u(n) = sg(Re x(n)) + j sg(Im x(n)), where sg(v) is +1
for v >= 0 and -1 for v < 0. The reference is the sync segment s(n) of
section 3.2 cut to eight levels per rail. With A the largest magnitude of
any real or imaginary part of s(n) over n = 0 to 255, a rail value v gives
the code round(127 v / A) and the level 2 floor(code / 34) + 1, an odd
integer from -7 to +7. With g(n) the complex level of segment sample n,

   head(m) = sum over i = 0 to 127 of u(m - 127 + i) g*(i),

   tail(m) = sum over i = 0 to 127 of u(m - 127 + i) g*(128 + i),

   M(m) = floor((\|head(m - 128)\|^2 + \|tail(m)\|^2) / 256),

   Ms(m) = M(m) + Ms(m - 256) - floor(Ms(m - 256) / 4).

Ms starts from zero at reset. Because of the floor, a sum started later
agrees with it to within 3 after about 40 periods.

The value of a beat is the largest Ms of its eight samples, the lowest lane
winning a tie. The peak sample p of a beat is the sample that gave the beat
its value. With v the value of a beat, a beat is a peak when all of the
following hold:

* v exceeds the value of each of the 20 beats before it;
* no value of the 15 beats after it exceeds v;
* no value of the 16th to 20th beats after it exceeds
  M(p) + v - floor(v / 4), the sum that p would reach one period later
  with the same M;
* no peak lies among the 20 beats before it.

A beat 32 beats after the last peak is held to
v + floor(v / 8) + floor(v / 16) in place of v in the first two conditions,
except against the beats just before and just after it, and to the larger
of the two bounds in the third. A peak is decided when the 20th beat after
its own arrives, and two peaks lie at least 161 samples apart.

The third condition lets a peak form while Ms still rises. Over two paths
96 to 160 samples apart the lobes of the two paths alternate 12 to 20 beats
apart, and a lobe of the later path is followed by the earlier path's lobe
of the next period, which has been summed over one period more. The two
gaps of a period add up to 32 beats, so one lobe of each period is compared
only with lobes of its own age or with the next period's under the growth
allowance, which is 1.75 in the first period of a sync and 1 once the sum
has settled. Where both lobes of a period qualify, the fourth condition
keeps the earlier. The hold keeps the chain on one of two paths whose
levels differ by less than about 19/16, so that its links are of exactly
one period and add lag-256 terms. The neighbouring beats are left out of
it, so that a lobe at a beat boundary is not held on the side that the last
peak took.

The detector keeps one chain, whose entries are peaks and fills. With q the
last entry of the chain and d = p - q, a new peak p extends the chain when
either of the following holds:

* d is 254 to 258;
* the detector is armed when p is decided, d is at most 1,026, and M(p) is
  at least half the chain level and at most twice it.

Any other peak starts a new chain with itself as the only entry. The second
rule keeps the chain where the peak of a period moves between two paths of
similar level, which spaces two peaks 256 samples plus or minus the paths'
distance apart, and where up to three periods give no peak. The chain level
is M of the chain's first peak, and each peak that extends the chain sets it
to floor((level + M(p)) / 2). The chain counts periods. A link adds
floor((d + 128) / 256) and a fill adds one, and the count stops at 14 while
the chain goes on linking.

A fill is placed at q + 256, in the lane of q, when the 34 beats after the
beat of q hold no peak, the chain counts two periods or more and the
detector is armed when the 34th of those beats is decided. A fill leaves the
chain level unchanged, and at most two fills follow each other. A peak less
than 21 beats after the beat of a fill takes its place: the fill leaves the
chain, and the peak is linked from the entry before it by the rules above.
Over two paths of similar level 96 to 160 samples apart the chain can run
on either path. On the later one, the earlier path's pair masks the later
path's last segment, so that period gives no peak, and the fill puts the
chain's end test at the later path's end.

The detector is armed once its plateau test has passed on ``plateau_min``
consecutive beats, and it stays armed until 48 beats after the test last
passed. The test passes on a beat when 2 \|P\| >= ``threshold`` R / 2^16.
Over the conditioned samples x(n), P is the sum of x(n) x*(n - 256) over
the 32 beats up to and including that beat, and R the sum of \|x(n)\|^2
over the 64 beats up to it. \|P\| is taken as the larger rail magnitude
plus 3/8 of the smaller. The test works on the samples rounded to 8 bits,
so a beat whose ratio
2 \|P\| / R differs from ``threshold`` / 2^16 by less than a sixteenth of
that value may pass or fail. A decision may take the armed state of any
beat up to four beats before or after the beat in which it is made.

Every peak of the chain adds a lag-128 term to S. A peak whose previous
entry is a peak exactly 256 samples earlier also adds a lag-256 term to L,
so a peak 255 or 257 samples after the previous one, and the peak after a
fill, add to S only. With p_(k-1) the previous entry of peak p_k, the terms
are

   L_k = head(p_k - 128) head*(p_(k-1) - 128) + tail(p_k) tail*(p_(k-1)),

   S_k = tail(p_k) head*(p_k - 128).

The sums hold the terms of the latest 13 peaks of the chain, fills not
counted, and a lag-256 term only while both peaks of its link are among
them. The report's offset is taken from the sums as they stood just before
the last entry, the one whose end test passes, joined the chain. These are
the sums over the latest 13 peaks before that entry. The offset is formed only
when they hold at least one lag-256 term, and a chain without one gives no
report. On a sync whose every period peaks at its segment end, with E the
strongest path's sync end, a chain that started in the sync holds p_k = E -
2,049 + 256 k for k = 0 to 8, so L sums the links k = 1 to 7 and S the peaks
k = 0 to 7. A chain that ran into the sync from a periodic signal ahead of
it, such as a lone sync slot sent just before, sums the sync's first eight
peaks and the five peaks before them, and the sync is reported all the
same.

Before its angle is taken, each sum is scaled into 18 bits. With h the
position of the highest set bit over both parts, where a negative part v
is taken as -v - 1, both parts are shifted right by max(0, h - 16) bits
with rounding toward minus infinity. With phi_L and phi_S the angles of the
scaled L and S in turns, in [-1/2, 1/2), the two offsets in units of 1/256
subcarrier are

   e_L = floor(2,048 phi_L + 33/64),   e_S = floor(4,096 phi_S + 17/32).

The offsets 33/64 and 17/32 in place of 1/2 come from the arctangent, which
rounds its angle twice, to 2^-23 and then to 2^-16 of a turn. e_L lies
from -1,024 to +1,024 and is exact modulo 8 subcarriers (2,048 units).
The lag-128 offset e_S has the range of 16 subcarriers but a bias of a few
tenths, and it chooses between e_L and the one other candidate eight
subcarriers away on the far side of zero:

* eps_c = e_L - 2,048 when e_L > 0 and e_S - e_L < -1,024;
* eps_c = e_L + 2,048 when e_L < 0 and e_S - e_L > 1,024;
* eps_c = e_L otherwise, so a difference of exactly 1,024 keeps e_L, and
  e_L = 0 is never moved.

A double-precision model of these steps gives the reported value exactly
unless 2,048 phi_L + 33/64 or 4,096 phi_S + 17/32 lies within 1/64 of an
integer, which covers the error of the arctangent for every scaled sum of
magnitude 2^10 or more. A model of the steps gave the reported value for
all 12 reports of ``top_dc_sweep`` seed 1 and all 200 of ``det_stats``
seed 1.

The report comes 39 cycles after the beat that holds the strongest path's
sync end was at the detector's input (38 cycles when that end is in lane 0).
The reported end can lie up to 255 samples earlier, so the report comes at
most 71 cycles after the beat that holds it. Reports are at least 32 cycles
apart.
The metric is the peak level of the cross-correlation chain (the squared
sign correlation over 256), near 500 at 10 dB SNR and near 2,300 without
noise. A sync is reported only when the known start of the pair's prefix
follows it and the sync has ended there, which the detector judges from the
metric one period after the last peak and from the lag-256 correlation over
that period (the frame detector's unit notes, section 4.4). The lag-256
test keeps a sync over two paths of equal level, whose pair correlation can
come as low as that metric. For 640 beats after a report a new chain must
reach 3/8 of the reported level, because the pair's tones at multiples of 8
carry a weak copy of the sync segment.

One preamble gives one report. The pair repeats its prefix 2,048 and 4,096
samples after the sync end (in T1 and T2), so its pair correlation peaks
again there on every path, and the weak copy of the segment can form a
chain that ends at either repeat. After a report, no sync is reported whose
strongest path's peak lies 2,048 or 4,096 samples, plus or minus 256, after
the reported peak. The report clears the chain, and a peak found in the
cycle of the report starts a new chain, so the rest of the same preamble
cannot reach the five periods a report needs before its sync ends.

The detector advances only on valid input beats. A cycle without a valid
beat changes no state, and the report's stamp still names the beat that
held the sync end.

After ``rst_n`` or a soft reset, a sync end that the detector finds while
the DC window of section 5.1 is not yet full is not reported. These are
the reports that would come less than 290 cycles after the conditioned
stream becomes valid, which it does 5 cycles after the first converter
beat that the data path takes (section 9). Such a sync is not counted in
SYNC_FOUND, starts no acquisition and corrects no timing, and its
superframe is not received. The detector's own state moves on as after a
report, so the chain is cleared and the level rule and the repeat windows
apply. The next preamble is reported and acquired as usual.

The estimator's capture of T1 would begin 59 cycles after the reported end
on the undelayed stream, before a report on a first path well ahead of the
strongest can arrive. The detector therefore passes the conditioned stream
on to the estimator 15 cycles late, with its valid, and the estimator works
on that stream only (section 6.2).

SNR is the mean power of a data symbol over the noise power in the same
2,048-bin band at the converter. The sync symbol carries 70 tones at the
unit power of every other tone, so it arrives 12 dB below a data symbol.

At 10 dB SNR the detector must find at least 198 of 200 preambles and report
none in 200 noise-only slots.

5.3 Delay line
--------------

The delay line holds 1,152 cycles (four slots) of conditioned samples with
their flags, protected by SECDED. A single-bit error is corrected and
counted. An uncorrectable word sets ``unc`` on every sample it holds.

The frame controller issues a marker for each slot: the cycle stamp c of
the input beat that holds the slot's first sample after the timing back-off,
the lane p of that sample, and the slot's descriptor. Markers are issued in
increasing stamp order, at most eight are outstanding, and each is issued
no later than 1,100 cycles after its stamp, so a marker may follow the
samples it marks (the pair's start is known only after the detector has seen
the end of the sync). The output in cycle c + 1,152 holds input samples
8c + p to 8c + p + 7, so that lane 0 of the output holds the slot's first
sample, and the slot start and descriptor are marked on that output cycle.
The lane p is taken at each slot start and holds until the next. A marker
with ``prefix_short`` set carries the stamp one above the beat of the
slot's first sample (section 5.10), so its output cycle holds the slot's
samples 8 to 15.

A marker whose output cycle has already passed, or that finds eight
markers waiting, is dropped. A dropped DATA marker is reported to the frame
controller as an abandoned slot (section 8).

5.4 Corrector and derotator
---------------------------

Each sample r = I + jQ is corrected as

   I' = c11 I + c12 Q,  Q' = c21 I + c22 Q

with the coefficients of section 6.4 (18-bit, 14 fractional bits), then
derotated by a 32-bit phase accumulator, y(n) = (I' + jQ') exp(j 2 pi
phi(n) / 2^32) with phi(n + 1) = phi(n) + step. The step is the sum of the
estimator's absolute step and the tracker's delta. The matrix and the
derotation each round every rail half up to 16 bits and saturate it, and a
saturated rail sets the sample's ``sat`` flag. The derotation keeps the
magnitude, so a sample whose magnitude exceeds a rail's full scale
saturates at some phases of the NCO. The estimator takes the stream before
the corrector and does not see these flags.

Coefficients and step change only at a delayed slot start. An estimator
set that the frame controller arms is taken at the first delayed slot start
whose type is neither PAIR nor PAIR2. An armed set marked ``keep`` leaves the
coefficients and step as they were and marks the descriptors of the
superframe ``est_rejected``. A tracker delta is taken at the next delayed
DATA slot start. Taking a new estimator set clears the tracker's delta. It
also drops a pending delta and every delta that reaches the corrector in
the 576 cycles that start with the take, because those deltas were formed
from symbols corrected under the old estimate. A data symbol's delta
reaches the corrector 727 to 751 cycles after the delayed start of its
slot (section 5.8), so no delta of a symbol before the take reaches a
symbol of the new set, whether the set is taken after a midamble or after
a far-off sync, and every delta of a symbol from the take on is kept. An
arm in the cycle of a take waits for the next boundary. The
corrector stamps ``coef_id`` and ``est_rejected`` on every beat. After
reset the coefficients are the identity and the step is zero. The phase
stays continuous across every change of step.

A change of the delay line's lane p at a slot start skips or repeats the
samples between the old and the new lane. They fall between the previous
window's last beat and the new slot's prefix, so no window loses or repeats
a sample.

5.5 Symbol aligner
------------------

From each delayed slot start, the aligner drops the prefix (32 cycles for a
single-slot symbol, 64 for the pair, one fewer when the descriptor has
``prefix_short`` set) and emits the next 256 cycles as an FFT window, and
for the pair a second window directly after the first. SYNC
and NONE slots give no window. The timing back-off is applied by the frame
controller when it marks the slot start, so a window begins back-off
samples before the nominal symbol start.

A slot start that arrives while a window is open lets that window finish
all 256 beats, flags it and cancels a pending T2 window. A slot start during
an earlier slot's prefix replaces that slot, and a prefix that ends while an
earlier window is still open gives no window. The FFT never sees a window
shorter than 256 beats. A DATA slot that gives no window for either reason
is reported to the frame controller as abandoned (section 8).

5.6 FFT
-------

The data-path FFT is a streaming 2,048-point transform at eight samples a
cycle, followed by an output buffer that emits the active tones in the
order of section 4.3 and drops a window that would overwrite a symbol not
yet read. The estimator contains a second instance of the same core,
without the output buffer and with 18-bit multiplier operands in place of
16-bit ones (section 6.3).

5.7 Channel estimator
---------------------

The least-squares estimate of each active tone is H(k) = Y(k) C(k) from the
CE symbol, where C(k) is the known CE value. The ramp exp(-j 2 pi k delta / N)
of the back-off delta is removed before smoothing across tones and put back
after it.

Each half is smoothed on its own. The smoother is (1 2 2 2 1) / 8 across
tones and (1 2 1) / 4 on k = ±2 and ±559. The edge tones ±1 and ±560 take
the one-sided filter (10 6 3 0 -3) / 16 over the edge tone and the four
tones inward of it, which is exact for a channel linear in k and keeps 0.60
of the least-squares noise power (the 5-tap filter keeps 0.22). With
smoothing disabled every tone keeps its least-squares value.

The centre of the DC guard of section 5.9 is kept out of the smoothing in
the same way as the DC gap. For the CE symbol the smoothing band B is the
set of tones with \|k - k_0\| <= max(G - 2, 0), with k_0 formed as in
section 5.9 from the eps_hat of the set that derotated the CE symbol, and G
the ``DC_GUARD`` of the CE symbol's own superframe (section 7.2).
B is latched with the smoothing choice and holds for every midamble refresh
until the next CE symbol.

Each half is split at B into runs of consecutive tones outside B. In a run
of at least five tones the first and the last tone take the one-sided
filter over themselves and the four tones inward of the run, the second and
the second-last take (1 2 1) / 4, and the others the 5-tap filter. The tones
of a shorter run and the tones inside B keep their least-squares values. A
half that B does not reach is one run, with the filters given above. For
example, k_0 = 3 with G = 3 gives B = {2, 3, 4} and leaves k = 1 as a run
of one tone, unsmoothed. Then k = 5 takes the one-sided filter over k = 5
to 9, k = 6 takes (1 2 1) / 4, and k = 7, the first data tone outside the
guard, takes the 5-tap filter.

B is two tones narrower than the guard on each side for G >= 2, so that
the one-sided filter and (1 2 1) / 4 fall on the outer tones of the guard,
whose soft bits are erased in data symbols, and every data tone outside
the guard keeps 0.22 of the least-squares noise. With B equal to the guard,
the tones beside it kept 0.60 and 0.375, which left the data tones within
8 of k_0 0.36 to 0.45 dB worse than the band at 40 dB SNR from the filters
alone.

The outer tones of the guard hold the DC residual in their least-squares
values, and the 5-tap filter passes 1/16 of a tone's residual power to each
neighbour and 1/64 to the next, with the signs of the CE values taken as
independent. At the worst offset of section 5.9 and 40 dB SNR, the
residual of the tones around the first data tone outside the guard adds
0.10 sigma_n^2 to its estimate error at G = 4 (0.057 sigma_n^2 of it from
the guard's tones) and 0.19 sigma_n^2 at G = 3. The one-sided filter on
that tone passed 0.20 and 0.31 sigma_n^2 of the same residuals. This error
is not part of e(k) below. Together with the residual of the data symbol
itself it stays below the doubled sigma^2 of the tone beside the guard
(section 5.9).

The smoother assumes that the channel varies slowly across tones. A path
tau samples after the one that the window is timed on turns by
2 pi tau / 2,048 a tone, and the 5-tap smoother passes it with a gain of
(2 + 4 cos theta + 2 cos 2 theta) / 8 at theta = 2 pi tau / 2,048. That
gain is 0.993 at 32 samples, 0.97 at 64 and 0.65 at 240, so a CE symbol is
smoothed only when its channel is known to be smooth enough.

Noise variance. The noise variance sigma_n^2 does not come from the
smoother, because the smoother's residual holds the channel's own variation
when the channel is not smooth across tones. It comes from the training
pair of the superframe's preamble, whose two symbols are identical, so that
their difference holds only noise and interference whatever the channel
(section 6.3). The pair is measured for every superframe, also at an
acquisition, before its CE symbol reaches the channel estimator. The
pilots were the other candidate. They are not used, because a pilot error
also holds the channel estimate's error and the common phase removal, and
the 56 pilots of one symbol come after the CE symbol that needs the figure.
The estimator gives the ratio q of noise to signal power per tone of the
pair. The channel estimator takes the mean M of \|H(k)\|^2 over the
least-squares estimates of the CE symbol for k = 12 to 550, the tones that
the preamble pair populates, and sets

   sigma_n^2 = q M / (1 + q),

which removes the noise's own share of M. The training and CE tones have
equal power (section 3.2). The q of the set taken at the CE slot is used,
which is the preamble's own when its estimate passed and the previous one
when it was rejected (section 6.5).

Smoothing choice. The smoother's residual r is the mean squared difference
between the least-squares and the 5-tap smoothed values over the 1,112
tones k = ±3 to ±558, divided by 46/64, the smoother's own share of white
noise. For a smooth channel r equals sigma_n^2, and a channel that the
smoother distorts by a mean squared error d^2 raises it to
sigma_n^2 + d^2 x 64/46. It is measured on every CE symbol, smoothed or
not. A CE symbol is smoothed when ``SMOOTH_ENABLE`` is set and the last
stored CE symbol before it gave r <= 2 sigma_n^2, with both figures from
that symbol. Smoothing then leaves an estimate error of 0.22 sigma_n^2 + d^2
on the inner tones against sigma_n^2 without it, and the bound 2 sigma_n^2
is where the two are about equal. After ``rst_n`` or a soft reset the first
stored CE symbol is not smoothed. The choice, with the ``SMOOTH_ENABLE`` of
the CE symbol's own superframe (section 7.2), is latched when the CE symbol
reaches the channel estimator and holds for that symbol and every midamble
refresh until the next CE symbol. With it clear no symbol is smoothed.

Fixed-point choice. The design compares R <= L without a division, where
R is the sum of the squared residual parts over the 1,112 tones and
L = 1,598.5 sigma_n^2 (2 x 1,112 x 46/64), both in squared LSB of the CE
symbol's tones. The steps and their errors are given in the next table.

====================  ==========================================  ================
Quantity              Formed as                                   Error
====================  ==========================================  ================
Residual part         c - f, with c the derotated least-squares   At most 7/8 LSB
                      value and f the 5-tap sum, each rounded
                      half up to a quarter LSB, then rounded
                      half up to a whole LSB, saturated to
                      ±32,767
R                     Exact sum of the squared parts              None
1 / (1 + q)           Restoring division to 16 fractional bits,   Below 2^-16
                      rounded down
q / (539 (1 + q))     Mantissa of q times 1 / (1 + q), bits 26    Below 1.3e-4,
                      to 11, times 62,253 (2^25 / 539 rounded),   downward
                      upper 16 bits
M                     Sum of \|Y(k)\|^2 for k = 12 to 550, cut    Below 2^-15,
                      to a 16-bit mantissa                        downward
sigma_n^2             Product of the two, cut to a 16-bit         Below 2^-15,
                      mantissa and an exponent                    downward
L                     Mantissa of sigma_n^2 times 3,197 / 2,      Below 1
                      rounded down, shifted by the exponent
                      (rounded down) and saturated
====================  ==========================================  ================

For q <= 1 and a normalized mantissa of q, L therefore lies up to 2.3e-4
below its exact value and never above it. R differs from the exact residual
sum by the sum over the 2,224 parts of 2 e d + d^2, where e is the exact
residual part and d its rounding error. With the roundings taken as
independent and uniform over their steps, the mean of d^2 is at most
0.103 LSB^2, which raises R by 229 LSB^2 on average and spreads it with a
standard deviation of 0.64 sqrt(R). Within four standard deviations, a
correct implementation may decide either way when r / (2 sigma_n^2) lies
between 1 - b_low and 1 + b_high, with sigma_n in LSB of the CE symbol's
tones:

   b_low  = 2.3e-4 + 0.15 / sigma_n^2 + 0.064 / sigma_n,

   b_high = 0.064 / sigma_n.

Outside this band the design decides as the exact comparison does. The
band takes q as the channel estimator receives it. Against a model that
keeps q exact, the design's q may lie up to 2^-7 of q apart (section 6.3),
which moves sigma_n^2 as much and adds 2^-7 to both b_low and b_high. The
design's sigma_n^2 in LSB^2 of the CE symbol's tones is the ``noise_var``
figure that it carries with every tone, the mantissa in bits 10 to 0 times
2 to the exponent in bits 15 to 11.

Estimate error. The error variance of each tone's stored estimate is

   e(k) = sigma_n^2                     without smoothing,
   e(k) = c(k) sigma_n^2 + D            with smoothing,

where c(k) is the share of white noise that the tone's filter keeps: 0.22
for the 5-tap filter, 0.375 for (1 2 1) / 4 and 0.60 for the one-sided
filter. A tone that keeps its least-squares value under smoothing (inside
B or in a run shorter than five) has e(k) = sigma_n^2. D is
the smoother's distortion, measured on the same CE symbol in groups of 16
adjacent tones (\|k\| = 1 to 16, 17 to 32 and so on in each
half), because it follows the channel's own shape
across the band. A group's residual r_g is the mean squared difference
between the least-squares and the 5-tap smoothed values over its tones with
\|k\| from 3 to 558 (14 in the first and last group of a half, 16 in the
others), divided by 46/64, and D = max(0, r_g - sigma_n^2) x 46/64 for
every tone of the group, except that tones
\|k\| = 1 and 560 take 1.6 times their group's D, because the edge filter
passes a late path's error up to 1.56 times as strongly. Every other tone
that takes the one-sided filter, which is beside B, takes 2
times its group's D. The residuals r and r_g are taken from the 5-tap
values over the same tones whatever B. The figures
sigma_n^2, D and the choice are set by the CE symbol and hold until the
next one. They are carried to the equalizer with every tone (section 4.4).

Store precision. Each part of a stored estimate is a 16-bit integer. A
tone written from the CE symbol lies within 0.75 LSB of its exact
estimate in each part, where the exact estimate is the same least-squares,
ramp and smoothing arithmetic done without rounding. The rounding to the
store gives 0.5 LSB of this and the ramp removal's rounding to a quarter
LSB the rest, because the smoothed value and the ramp return are not
rounded before the store. A refreshed half is held to a quarter LSB until
its ramp return, which adds 0.125 LSB.

A midamble pair refreshes the half it populates from the T1 window's
values, and T2 supplies only its flags. The pair's timing ramp is removed
first (section 5.10). The half is smoothed when the CE symbol was, and the
noise figures stay as the CE symbol set them. Each
refreshed half is rotated by -arg(sum of H_pair H_stored*) over that half,
so that the pair's own common phase error does not enter the estimate.
Both factors of the sum are taken in the store's format, each part rounded
and saturated to 16 bits, so a tone stronger than the store can hold
enters it saturated.

The same products z(k) = H_pair(k) H_stored*(k), with bad words left out,
are summed over the 280 tones of the half nearer k = -560 (S_A, k = -560 to
-281 or 1 to 280) and over the other 280 (S_B). The pair's slope is
arg(S_B) - arg(S_A) in 2^-16 turns, wrapped to ±2^15. The two parts are 280
tones apart, so a whole-sample slip s turns a flat channel's slope by
-8,960 s. A slope below -4,480 is a slip of +1 and one above +4,480 a slip
of -1. As in section 5.8, +1 means that the far end's symbols arrive one
sample later than the window assumes.

A pair does not refresh when either window was flagged, overflowed the FFT
or carries the descriptor's ``erase`` bit, when no CE estimate is stored,
or when its slope shows a slip. It does not refresh either when the
equalizer has reported a slip (``eq_status_t``) for a symbol of the pair's
superframe and epoch. Such a pair lies in a slip interval that the
descriptors could not yet mark, and the equalizer's move of tau already
takes the slip out of its ramp, so its slope shows none. The skip is
counted, and the half is not counted as refreshed.

Every midamble pair gives exactly one report (``ch_status_t``) with the
PAIR descriptor and its slip. The slip is 0 unless T1 was clean, a CE
estimate was stored and the equalizer had reported no slip for the pair's
superframe and epoch. The report leaves after the first beat of T2 has
arrived and before the first beat of the next symbol leaves the channel
estimator. On a nonzero slip the frame controller moves the window and the
equalizer moves tau by the whole sample.

The stored estimate is also lost when the equalizer gives up the channel
of a superframe at its header (section 5.8). The report carries the header's
descriptor, and the loss takes effect between two symbols, as below.

A slip inside the T1 window can leave the slope inside the bound, and the
refreshed half then holds part of the slip. When the equalizer reports a
slip for the first header or data symbol after a pair that refreshed, with
the pair's ``sf_seq`` and ``epoch``, the stored estimate is therefore lost.
It is marked invalid between two symbols, so every later symbol is erased
as while no valid CE is stored, until the next CE symbol. A slip in T2 or
in that symbol's own window gives up the rest of the superframe in the same
way, because it cannot be told apart from a slip inside T1.

Data tones are stored in single-port memories banked by k mod 8 with
SECDED. The 56 pilots are held in flops. Each tone is written within 14
cycles of arrival, or forwarded. An uncorrectable word marks its tone as
bad until it is rewritten. The stream to the equalizer carries the
exponent difference e_sym - e_CE, and its descriptor ``erase`` bit is set
for a flagged or overflowed symbol and while no valid CE is stored.

5.8 Equalizer and tracker
-------------------------

Each tone is equalized by the one-tap MMSE filter
y = Y H* / (\|H\|^2 + sigma_n^2) scaled by 2^(e_sym - e_CE), with the
noise variance sigma_n^2 of section 5.7. Equalized tones carry 13
fractional bits and each rail saturates just below 4, after the filter and
again after the phase rotation. Every pilot statistic is taken on the
saturated values. The common phase
error of a symbol is the angle of the sum of y_p P_p* over its valid pilots
p, and it is removed from the symbol's data tones. A pilot is invalid when
its channel word is bad or the symbol is erased. With fewer valid pilots
than ``min_pilots`` the symbol is erased and the loop holds.

The pilot EVM of a symbol is the mean of \|y_p - P_p\|^2 over valid pilots,
as an unsigned fraction with 16 fractional bits. A symbol whose EVM exceeds
the erasure threshold is erased. A second-order loop on the common phase
error gives the NCO delta that the corrector takes at a later data slot.
The pilot phase slope reveals a one-sample slip (2 pi / N per tone). A
slip of +1 means that the far end's symbols arrive one sample later than
the window assumes, which gives a negative slope. A slip found in a symbol
is applied only while the input-side schedule is still creating the slots
of that symbol's superframe. A later superframe is timed from its own sync.

The EVM is measured after the common phase is removed.

Noise factor. Phase noise gives every symbol its own intercarrier
interference, which the superframe's figures of section 5.7 do not hold.
Each data symbol therefore scales its LLR variance by the factor
f = max(1, E / E_p), where E is the sum of \|y_p - P_p\|^2 over its valid
pilots less the sum of their biases (1 - g_p)^2, with g_p the MMSE gain of
section 4.4 at pilot p, and E_p the sum that the figures predict,
v'(p) \|H_p\|^2 / (\|H_p\|^2 + sigma_n^2)^2 over the same pilots. The
bias is the error (g_p - 1) P_p that the MMSE filter itself leaves on a
pilot, which the figures do not hold. A pilot in a deep fade would
otherwise add up to 1 to E against a prediction near 0. Here
v'(p) is v(p) of section 4.4 with the smoother's distortion D of the
pilot's own tone limited to sigma_n^2, so v'(p) = v(p) for every pilot
whose D is at most sigma_n^2 and whenever the CE symbol was not smoothed.
A CE symbol taken across a slip early in its window carries an error that
is correlated across neighbouring tones. The smoother's residual sees
little of it, and the groups' D over- and understate it by up to 20
times. An unlimited D on a few pilots then held f at 1 while the tones of
other groups erred at 14 times their variance. With the limit, the data
symbols after a slip 64 to 320 samples into the CE window show an f of 14
to 300 at 40 dB SNR, and their soft bits lose nearly all their weight. Both sums are taken before any rounding to the EVM format, and E,
E_p and the quotient carry at least 8 significant bits, because at 40 dB
SNR the predicted EVM is only a few LSBs of that format. The quotient may
be rounded up, never down. The limits are given in the next table, each
against the exact value over the same pilots as the equalizer holds them,
with a pilot of unit power as 1.

=============  ================================================================
Quantity       Limit
=============  ================================================================
E              Not below the exact value, and at most 2^-18 plus 2^-14 of the
               pilot error sum and 2^-12 of the bias sum above it
E_p            At most 0.4 % of the exact sum below it and 0.03 % above it,
               with each pilot's term limited to 64
1 / f          E_p / E of the two sums above, rounded down by at most 2^-6
               of it, or 1 where E / E_p is below 1
Slope          Within 1 of the angle of the exact neighbour sum, in 2^-16
               turns
=============  ================================================================

The share of 1 / f comes from the quotient, rounded up to 8 significant
bits, and its inverse, rounded down to 8 significant bits. At 40 dB SNR,
where E is about 4e-3 over 56 pilots, the limit of E is 1.0e-3 of it. A
slip is decided as the exact angle decides it wherever that angle lies
more than 1 from the bound.

The pilots of a symbol leave the FFT before its
data tones (section 4.3), so the factor applies to the symbol that
measured it. The floor of 1 keeps the soft bits from growing more
confident than the figures of section 5.7 allow, at the cost of about
0.3 dB of LLR magnitude on symbols that the figures describe well. An
erased symbol and the header use f = 1.

The loop delta is -(e 2^-kp + I) in 2^-32 turns per sample, where e is the
common phase error in 2^-32 turns and the integrator I adds e 2^-ki per data
symbol before the delta is formed. It holds on erased symbols, and a delta
is sent once per data symbol, the held one for an erased symbol. The
loop-clear pulse of the frame controller zeroes both I and the held delta.
The default gains (kp 15, ki 20) give a proportional gain of about 0.07 per
symbol, because a step change of f moves the phase by 2,304 f per slot and
the loop sees its own result about five slots later. The slope is given in
2^-16 turns per 20 tones, and a slope beyond ±320 reports a slip when it
passes the slip test below, +1 meaning the window is one sample late. Every
pilot statistic of this section is taken after the predicted timing ramp of
section 5.10 is removed.

The delta formed from a data symbol reaches the corrector 727 cycles after
the delayed start of that symbol's slot (up to 24 cycles later for the
symbols whose FFT output runs late after a pair), which is between the
starts of the second and the third slot after it. The corrector takes the
newest delta at each delayed DATA slot start (section 5.4). Counting delayed
slot positions with a pair as two, the DATA slot at position q therefore
runs with the delta of the latest data symbol at position q - 3 or earlier.
Inside a run of data symbols the delta of data symbol j applies from data
symbol j + 3. Across a midamble the first data symbol after the pair takes
the delta of the last one before it, and a new estimator set taken there
clears it instead. The set is armed between the decisions of the third and
the second data symbol before the pair. The last two data symbols before the
pair therefore update the integrator after its clear, with common phase
errors measured under the old set, and their deltas are dropped when the set
is taken.

Slip test. A coarse slope below -320 names a slip s1 = +1, and one above
+320 a slip s1 = -1. Let S be the sum of y_p P_p* over the valid pilots,
whose angle is the common phase error, and S' the same sum with every pilot
first turned by exp(+j 2 pi k s1 / N). The slope is a slip only when
\|S'\| > \|S\|, which is when the pilot EVM under the ramp moved by the
slip (the moved EVM) is lower than the plain pilot EVM. Both sums are taken
after the predicted ramp is removed, whatever ``timing_enable``, and the
test does not depend on the erasure threshold. Where \|S'\| and \|S\| differ
by less than 2^-8 of \|S\| either outcome is allowed. A window that holds
samples from both sides of a slip can show a slope beyond the bound of
either sign, because the interference between the two timings dominates
the slope of neighbouring pilots. The moved fit is then the worse one when
the sign is wrong or when most of the window lies before the slip. A
header or data symbol whose slope passes the bound and fails the test is
erased, reports no slip, sets no slip erasure and holds both loops. It
keeps an EVM of its own. The next symbol, whose window lies wholly after
the slip, reports it, so one slip inside a window moves the window once
and erases about as many symbols as a slip between windows.

Slip erasure. A slip found in a data symbol's pilots erases that symbol, and
every later header or data symbol with the same ``sf_seq`` and ``epoch`` is
erased by that rule alone, whatever its pilot EVM. A slip found in the
header's own pilots does not erase the header by itself. Its common phase
and its tones are taken with the ramp of the updated tau, which includes the
whole-sample move, so that a header whose window lies mostly after the slip
still decodes, and the CRC decides. Its pilot EVM, measured against the old
ramp, is about 0.8, so the header is judged by its moved EVM instead, the
pilot EVM taken with every pilot turned by a further exp(+j 2 pi k s1 / N)
before the common phase is removed. With ``timing_enable`` low the ramp does
not move and the moved EVM is the plain one. A header whose slope passes the
slip test but whose moved EVM exceeds the erasure threshold is erased,
reports no slip and holds both loops. Otherwise the slip is reported and
erases the later symbols of its epoch as for a data symbol. A slip that the
channel estimator reports for a midamble pair erases every later header or
data symbol with the pair's ``sf_seq`` and ``epoch`` in the same way. The
frame controller advances the epoch when it moves the window, so the erasure
ends at the move. A symbol erased by this rule reports no slip of its own
and holds both loops. The rule is applied when the symbol's pilot results
are decided, so a report must arrive before that point for the symbol to be
covered.

A symbol whose window holds samples from both sides of a slip can also show
a coarse slope inside the slip bound. Such a symbol is recognized by its fine
residual (section 5.10). When ``timing_enable`` is high, a symbol without a
slip whose fine residual exceeds a quarter sample in magnitude is erased
and holds both loops. It reports no slip and sets no slip erasure. Its
measurement would otherwise move tau by part of the slip, and the next
symbol or midamble pair would then see less than the half sample that
reports a slip.

Slip bound at the header. The moved EVM makes the header's fate the same
on both sides of the slip bound. A header whose slope lies near ±320 is
about half a sample off under either ramp, so its pilot EVM exceeds the
erasure threshold with the slip and without it, and a header without a
slip whose fine residual exceeds a quarter sample is erased in any case.
Such a header fails whichever side of the bound its slope falls, and no
whole-sample move is taken from it. A header kept for its slip is one whose
pilots line up under the moved ramp, which happens only when the header's
window and the CE window each lie wholly on one side of the slip, or
nearly so.

CE symbol taken across a slip. A slip inside the CE window leaves a channel
estimate that mixes the two timings. The part of the window after the slip
adds interference to every tone, about -23 dB for 8 samples at either end of
the window and much more in its middle, which the noise figures of section
5.7 do not hold. Every later symbol measured against that estimate shows a
fraction of a sample of slope, which can report further slips that are not
real, and a pilot EVM over the loss threshold. The header is the first
symbol measured against the CE symbol, and its pilots show such a slip as
either a slip or a fine residual beyond a quarter sample. A slip in the
header's own prefix or window gives the same results and cannot be told
apart from one in the CE window. A slip 8 samples before the end of the CE
window gives a header that lines up under the moved ramp, like one in the
header's prefix.

The channel is therefore given up when the header's pilots show a slope
beyond ±320, whether or not it passes the slip test, or a fine residual
beyond a quarter sample (``timing_enable`` high for the latter), whether the
header is kept or erased. Every later header or data symbol with the
header's ``sf_seq`` is erased by this rule alone, whatever its ``epoch`` and
pilot EVM. It reports no slip of its own, holds both loops and has no EVM of
its own (section 8), so it neither counts toward the EVM-loss rule nor
restarts it. The channel estimator also marks the stored estimate lost, as
after a slip following a refreshed pair (section 5.7), so the superframe's
midamble pairs neither refresh it nor report a slip, and the erasure lasts
until the next CE symbol is stored. A midamble half is aligned to the stored
estimate by its common phase, and the stored estimate is the one that the
slip corrupted, so no refresh is taken before the next CE. The header's own
slip, when the header is kept, still moves the window at the next SYNC, HDR
or DATA slot (section 7.1), so the next sync is predicted where the far end
sends it. The data symbols of a kept header leave erased. Those of a failed
header are dropped and counted (section 8).

5.9 Demapper and output buffer
------------------------------

The demapper computes the LLRs of section 4.4 for DATA symbols with the
modulation of the superframe's header, and sends the LLRs of the HDR symbol
to the frame controller instead of the output, with the scrambler still on.
The header's LLRs are the scaled values of section 4.4, so an LLR_SCALE of
0 fails every header.
The frame controller answers within 8 cycles of the header's last LLR beat,
with the local ``sf_seq`` of that header. A data symbol of a superframe
whose header failed is dropped and counted, and all drops are counted by
the output buffer. LLRs round half away from zero. Symbols of a superframe
whose estimate was rejected are not erased for that reason alone and carry
only the ``est_rejected`` bit.

DC guard. The DC offset that the input conditioning leaves (section 5.1)
is a constant at the converter, which the derotation moves to -eps
subcarriers. Over one FFT window it puts the share
sin^2(pi d) / (pi d)^2 of its power P_DC on tone k, where d = k + eps is
the tone's distance from -eps, so it falls on the tone nearest -eps and,
at a fractional offset, leaks onto the tones beside it. Its soft bits would
be confidently wrong, so the data tones near -eps leave erased.

The guard's centre k_0 is the tone nearest -eps_hat,

   k_0 = floor(-eps_hat + 1/2),

where eps_hat is the offset (whole and fractional part, in the 2^-12
subcarrier units of the EST_EPS register) of the estimator set that
derotated the symbol, which is the set that its ``coef_id`` names (section
5.4). Before the first set is taken after reset, eps_hat is 0. A rejected
estimate keeps the set and so the centre. With G the superframe's own
``DC_GUARD`` (section 7.2), every LLR of a data tone with \|k - k_0\| <= G
leaves erased, in data symbols only. The guard erases at most 2G + 1 data
tones, fewer where it covers k = 0, which is not a tone, or a pilot. Pilots
and the header keep their tones, because the pilots are not demapped and the
header's CRC protects it. For example, eps_hat = +2.5 gives k_0 = -2, and
eps_hat = -2.5 gives k_0 = 3. With G = 1 these erase k = -3 to -1 and k = 2
to 4.

A data tone with \|k - k_0\| = G + 1 is beside the guard. Its soft bits are
formed with twice the sigma^2 of section 4.4, which is done by subtracting 1
from the exponent of its SNR field. A field whose exponent is already 0
keeps its value.

A tone outside the guard lies at least G + 1/2 from -eps_hat, so its
residual is at most P_DC / (pi^2 (G + 1/2)^2), with P_DC in units of the
tone's noise variance sigma_n^2 (section 5.7). The reset value of
``DC_GUARD`` is the smallest G for which no tone outside the guard carries
more than sigma_n^2 / 2 at any offset from -4.5 to +4.5. With sigma_n^2 as
the bound (G = 3), the residual of the data symbols averaged up to 0.2
sigma_n^2 over the data tones within 8 of k_0, which alone made their EVM
0.6 dB worse than the band's at 40 dB SNR. Noise alone gives the
window mean of section 5.1 a P_DC of 1.14 (2,048 / 1,792). The
least-squares estimate raises this by 19.0 dB at a coarse offset of
\|eps_c\| = 0.3125, 10.1 dB at 0.5 and at most 2.8 dB from 0.75 on. Below
0.3125 the plain mean leaves up to 12.4 dB of the sync at 32 dB SNR and
20.2 dB at 40 dB SNR, within 0.3125 subcarrier of DC. The worst offset is
therefore \|eps\| = 0.3125. The residual then lies 0.3125 subcarrier from
DC, and the nearest tones outside the guard lie G + 0.6875 from it. The
next table gives the
largest residual of a tone outside the guard over the offsets, in units of
sigma_n^2.

=====  ================  ================
G      32 dB SNR         40 dB SNR
=====  ================  ================
1      2.24              2.94
2      0.88              1.16
3      0.47              0.62
4      0.29              0.38
=====  ================  ================

The reset value is 4, which erases at most 9 of the 1,064 data tones. A tone
beside the guard then carries less than sigma_n^2 / 2 of residual, which the
doubled sigma^2 covers because the variance of section 4.4 before
equalization is at least sigma_n^2. The tones
further out carry less again and are not treated.

The output buffer holds four symbols. A symbol that cannot be taken whole
when its first beat arrives is dropped whole and counted. No partial symbol
ever leaves, TVALID is never withdrawn before its handshake, and symbols
leave in the order they arrived. Each symbol is stored whole before it is
sent.

5.10 Sample-clock timing
------------------------

The far end's converter clock differs from the local one by a relative
offset delta of up to ±20 ppm, independent of the carrier offset. A
positive delta is a fast far-end clock. Its symbols then arrive earlier
by 2,304 delta samples a slot, so the timing moves by
r = -2,304 delta samples a slot (-0.046 at +20 ppm). Timing is tracked in
the equalizer, applied there as a per-tone phase ramp, and carried to the
input side, where whole-sample moves of the windows keep the ramp small.

Sign convention. A timing tau means that the far end's symbol arrives tau
samples later than the reference window. A window taken w samples later
than the reference holds the symbol delayed by tau - w, so tone k carries
exp(-j 2 pi k (tau - w) / N), and a slope of -2 pi / N per tone is one
sample late. The reference of a superframe is its CE window (w = 0). A
window's w is the descriptor's ``win_offset``.

Loop state. The equalizer holds tau (signed, 24 bits, 16 fractional bits,
in samples), the rate r (signed, 20 bits, 22 fractional bits, in samples a
slot) and the slot number n of its last update. It is published as
``timing_t`` after every update, as described below.
The widths cover 1024-QAM over the longest superframe of 1,059 slots. At
±20 ppm tau reaches about ±49 samples against a range of ±128. The rate
spans ±0.125 samples a slot, and its step of 2^-22 sample, summed over
1,059 slots, moves tone 560 by at most 4.3e-4 rad. The step of tau turns
tone 560 by 2.6e-5 rad, both far below the 0.03 rad that the outer
1024-QAM points tolerate.

================  ========================================================
Event             Action on the loop state
================  ========================================================
CE symbol         tau = 0, n = the CE's slot_num; r is kept. A CE marked
                  ``lock_first`` also clears r.
HDR or DATA       Predict, measure, update, as below.
Other slots       No change.
================  ========================================================

The channel estimator passes no CE symbol on. The equalizer applies the
CE event when the first HDR or DATA symbol of a new ``sf_seq`` arrives,
with n = s - 1 for a header with slot number s and
n = s - 2 - j - 2 floor(j / 64) for data symbol j, both modulo 256, which
is the CE's slot number under the slot map of section 3.1.

For each HDR or DATA symbol with slot number s, the loop predicts
tau_p = tau + r d with d = (s - n) mod 256, rounded half up to the format
of tau.
Every pilot is rotated by exp(+j 2 pi k (tau_p - w) / N) before any pilot
statistic is formed, so the common phase error, the pilot EVM and both
slopes below are measured after the predicted ramp is removed.

Two slopes are measured on the valid pilots. The coarse slope is the angle
of the sum of z_i z_(i-1)* over neighbouring pilots, 20 tones apart (the
slope of section 5.8). The fine residual is

   e = -(N / (4 pi)) A / B,
   A = sum over k of k Im(z_k z\_-k*),  B = sum over k of k^2 Re(z_k z\_-k*),

over the 28 positive pilot tones k whose mirror -k is also valid, where
z_k is the pilot after the sign of its known value is removed. When B is
not positive, e is 0. The residual e is limited to ±1 sample and rounded
to 22 fractional bits. A coarse slope beyond ±320 (half a sample) that
passes the slip test of section 5.8 is a slip of ±1. The update is then

   slip of s1 = ±1:   tau = tau_p + s1,                r unchanged
   no slip:           tau = tau_p + e 2^-timing_kt,    r = r + e 2^-timing_kr

with the shifts of register EQ_TIMING (1 and 4 after reset), and n = s. Both
shifted terms are rounded down to the format of their sum, and tau and r
saturate at their ranges. The loop holds (no update, n unchanged) on an
erased symbol (descriptor erase, too few valid pilots, pilot EVM over the
erasure threshold, a fine residual beyond a quarter sample, a slope beyond
±320 that fails the slip test, or the slip erasure of section 5.8). Drift
moves the timing by at most 0.046 samples a slot, and the loop follows it at
±20 ppm to within about 0.07 samples, so the quarter-sample bound is not
reached without a slip. A slip is applied even when the pilot EVM erases its
symbol, because a one-sample slip alone lifts the EVM to about 0.8. A slip
that the channel estimator reports for a midamble pair adds its ±1 to tau
when the report arrives, leaves r and n as they are, and is published like
an update.

A publication carries the updated r, the symbol's slot number and
superframe, and as tau the measured timing tau_p + e (tau_p + s1 for a
slip), not the loop's filtered tau. The loop's tau restarts at every CE,
so a part of e left out of the report would never reach the frame
controller's accumulator. After a pair report the published tau is the
loop's tau with the slip added. ``eq_timing.valid`` is asserted for one
cycle with each publication, in the cycle that the symbol's
``eq_ctrl_valid`` is asserted. The other fields hold the last published
state. A slip found in the pilots is therefore seen by the frame controller
together with a tau that already includes it. The CE event is not
published.

Data tones. Every data tone k of the symbol is rotated by
exp(+j 2 pi k (tau - w) / N) exp(-j theta) with the updated tau and the
common phase error theta, on the rotator that removes the common phase.
A held symbol uses tau_p. The angle is formed incrementally across each
beat's four tones in 2^-27 turns, which is exact for tau in 2^-16 samples,
and is rounded to 2^-16 turns at the rotator. ``timing_enable`` low forces
tau, r and the ramp to zero, and no state is published then, so that a zero
tau never pulls the input-side accumulator back over a slip move.

Window moves. The frame controller keeps one input-side timing accumulator A
(signed, 16 fractional bits, in samples relative to the grid of the
acquisition sync) and the current whole-sample window position W. A slot is
created in the cycle whose stamp holds its nominal first sample at the
input, and a pair created from a detected sync in the cycle after the
report. Slots are numbered as they are created: the pair of an acquisition
from SEARCH is slot 0, and every later slot, SYNC included, is one more,
modulo 256. This number is the descriptor's ``slot_num``. When a slot is
created, A advances by r rounded half up to 16 fractional bits. When a
``timing_t`` arrives for slot s of superframe f, A is set to A_CE(f) + tau +
r (c - s), where A_CE(f) is the value A took when f's CE slot was created
and c the number of the latest slot created, with r (c - s) rounded half up
to 16 fractional bits, and the advance is taken from its r. The equalizer
measures tau against the CE symbol itself, whose own offset from its window
it cannot see, so that offset is carried from A and never lost at a CE. A
report takes effect within four cycles of its arrival (five when it meets a
sync correction), and a slot created in that interval uses the previous
value.

Only SYNC, HDR and DATA slots move. Such a slot that finds A - W > 5/8 after
its own advance moves W up by one sample, and one that finds A - W < -5/8
moves it down by one. A move opposite to the latest hysteresis move needs
A - W beyond 7/8 instead of 5/8, so that the noise of the sync correction
below cannot turn a window back and forth. The latest move is forgotten at
an acquisition from SEARCH and at a re-timed or far-off sync, and a slip
move does not count as one. A PAIR slot, its PAIR2 and the CE slot after a
preamble pair keep the position of the slot before them, so a superframe's
W_CE is already known when its pair is created and the preamble pair and CE
carry a ``win_offset`` of 0. A move erases nothing and counts no slip. A is
never reset while lock is held, and is cleared with r and W at an
acquisition from SEARCH. A re-timed or far-off sync moves the grid to the
detected sync, and A - W restarts at 0 there while r is kept, because the
residual against the old window says nothing about the new one. Only an
acquisition from SEARCH sets ``lock_first``. The next sync is predicted at
the grid position plus W, with the W of the SYNC slot after its own move,
and the estimator's capture follows the pair's position. Every window's ``win_offset`` is its W minus the W of its
superframe's CE slot.

The CE positions and values of A of the four latest superframes are held. A
report is dropped when its superframe's entry is no longer held, when lock
is not held, or when it is for a slot created before the latest slip move. A
slip move counts only in the slot numbering it was made in, so a move made
before the latest acquisition from SEARCH never drops a report. A
report that arrives while a slip waits is held until the move and then
judged by the same rule. A slip moves W and A together, so A - W is kept
(section 7.1).

Sync correction. The reports never show the offset of a CE window from the
far end's symbol, so an error that A carries into A_CE(f), for example from
a rate that has not yet converged after an acquisition, would otherwise
persist. A sync confirmed within two samples of its prediction (section 7.1)
is therefore taken as an absolute measurement of A. Its error is

   d = E - G - A_P,

where E is the detected sync end, G the grid position of the superframe's
preamble PAIR slot (its first sample with W = 0), and A_P the value A took
when that PAIR slot was created, after its advance. E - G is a whole number
of samples and A_P carries the fraction. The correction is c = d / 4,
rounded half up to 16 fractional bits. It is applied when the superframe's
CE slot is created: A advances by r, A_CE of the new superframe is taken,
and then c is added to A and to the A_CE of every superframe held, the new
one included. The CE slot does not move, and the next SYNC, HDR or DATA slot
applies the hysteresis to the corrected A. A report that takes effect
between the confirmation and the CE slot is applied as usual, and c is
still added at the CE slot. Because c also enters the earlier A_CE, a late
report of the previous superframe does not undo it. On the strongest
path the detector's whole-sample resolution moves A by up to 1/8 sample a
superframe, which the wider bound for a move against the latest one absorbs.
A first path ahead of the strongest can be reported one sample off (section
5.2), and d then reaches 1.5 samples and c 3/8 sample. One such sync can
move W by one sample at the next SYNC, HDR or DATA slot, and a first path
reported one sample off on every sync leaves the windows one sample off,
inside the back-off. A larger gain would move the windows after a single
sync two samples off.

No correction is made for the sync of an acquisition from SEARCH, a
re-timed or far-off sync, an unconfirmed prediction, a confirmation while
``timing_enable`` is low, or a CE slot created while a slip waits. A
confirmation is dropped when the schedule stops or is rebased before its CE
slot. The correction is added in the cycle after the CE slot is created,
and a report due to take effect in that cycle is formed again and takes
effect one cycle later, so no slot ever sees the report without it.

When a move of -1 wraps the delay line's lane from 0 to 7, the slot start is
marked one cycle later with ``prefix_short`` set, and the aligner drops one
prefix beat fewer, so the previous window keeps its last beat and the new
window starts at its intended sample. Only SYNC, HDR and DATA slots move,
so a short prefix is always 31 beats.

Midamble refresh. Before the half-band phase alignment and the slip check,
the channel estimator rotates each tone of a midamble pair by
exp(+j 2 pi k (tau_p - w) / N), with w the pair's ``win_offset``, so both
halves stay in the CE symbol's reference. tau_p = tau + r d is predicted as
in the equalizer, with d = (s - n) mod 256 and s the PAIR's slot number,
and rounded to the format of tau. The state is the latest one published
for the pair's superframe. When none has been published since the
superframe's CE, tau is 0 and n is the CE's slot number, r is kept, and a
CE marked ``lock_first`` clears r. The ramp is taken at the PAIR's first
beat and held for the pair. With ``timing_enable`` low it is zero.

Estimator. The step between T1 and T2 of r 2,048 / 2,304 samples biases
the fractional offset by -b r / 2,304 subcarrier, where b is the mean bin
of the populated half with the coarse offset (+280.5 + m_c for the upper
half, -280.5 + m_c for the lower, m_c as in section 6.3). The estimator
adds b r / 2,304 to eps_f and wraps the sum modulo one into [-0.5, 0.5)
before m is formed, and the reported eps_frac is that sum. For the pair
of an acquisition from SEARCH, whose CE carries ``lock_first``, r is 0,
as in the equalizer's loop, which clears r at that CE. The rate held
then belongs to the previous lock, whose clock offset can differ. The
frame controller marks the first capture start after SEARCH as an
acquisition. For every other pair r is the rate of the latest loop state
published with ``valid`` set before the cycle of the capture start, and 0
when none has been published since either reset. The step bias that an
acquisition's estimate keeps, up to about 0.006 subcarrier at ±20 ppm, is
removed by the residual-offset loop.

6. IQ and offset estimation
===========================

6.1 Impairment model
--------------------

The training scheme, the per-tone ratio and the time-domain correction
follow "A Very Simple Algorithm of Sequential IQ Imbalance and Carrier
Frequency Offset Compensation in Coherent Optical OFDM", sections 2 and 3,
written here in one sign convention. That paper's equation 1 drops a
conjugate and its equation 10 has the wrong sign on the imaginary part, so
the equations below replace them.

The converter output is r(n) = alpha z(n) + beta z*(n) with
z(n) = y(n) exp(j 2 pi eps n / N), where y is the received signal, eps the
carrier offset in subcarriers, alpha = cos psi + j eta sin psi and
beta = eta cos psi - j sin psi. The I rail has gain (1 + eta) and phase
+psi, the Q rail gain (1 - eta) and phase -psi. The image rejection is
\|alpha\|^2 / \|beta\|^2. At psi = 15 degrees and eta = 15 % it is 10.3 dB.

6.2 Capture
-----------

The estimator's input is the conditioned stream 15 cycles late (section
5.2). The frame controller starts the capture in the cycle whose beat begins
the T1 window at the estimator's input. The T1 window is the 256 cycles from
that beat and the T2 window the 256 cycles after it. The first beat is
the one that holds sample p + 480, where p is the first sample of the PAIR
slot with its window position W, so lane 0 lies 32 to 39 samples before
the nominal start of T1, inside the pair's prefix, which the estimator's
arithmetic tolerates. The offset of T1 inside that beat follows p, so a
slip changes the samples that the estimate is formed from. The start
also tells the estimator whether the pair is that of an acquisition, which
selects the rate of section 5.10. An optional Hamming window is applied to
both windows. A capture window that holds a flagged sample rejects the
estimate.

6.3 Estimator
-------------

With m_c the coarse offset rounded to an integer, a half rounding up, each
populated tone K is read at bin b = K + m_c and its mirror at -b. Only
bins with 12 <= \|b\| <= 550 are used, whatever m_c. The per-tone ratio
combines both symbols,

   rho_b = (R1(-b) R1(b) + R2(-b) R2(b)) / (\|R1(b)\|^2 + \|R2(b)\|^2),

which equals beta / alpha* whatever the channel. Tones whose T1 power is
below the mean T1 power times 2^-weak_shift are left out. beta_0 is the
mean of rho_b over the tones used, and the spread is the mean of
\|rho_b - beta_0\|^2.

The optional window is the symmetric Hamming window
0.54 - 0.46 cos(2 pi m / 2,047), m = 0 to 2,047, applied to both
captures. The candidate bin set does not depend on the coarse offset inside
the acquisition range, so the weak-tone test compares each tone's T1 power
times the number of candidates with the sum over the candidates, scaled by
2^-weak_shift.

Beta and alpha are found by four fixed-point passes:

   alpha_i = sqrt(1 - Im^2 beta_i) - j Re(beta_i) Im(beta_i) / sqrt(1 - Im^2 beta_i)

   beta_(i+1) = rho alpha_i*

with rho = beta_0. The fractional offset is
eps_f = angle(sum over used b of R1*(b) R2(b)) / 2 pi, in [-0.5, 0.5),
with the sample-clock term of section 5.10 added. The
total offset is eps_hat = m + eps_f with m = round(eps_c - eps_f), where a
half rounds up. The reported alpha is that of the fourth pass and beta is
rho alpha*, so beta / alpha* equals rho exactly.

The noise ratio of the pair is formed from every candidate bin
12 <= \|b\| <= 550, whether or not it passes the weak-tone test. Noise is
equal in every bin, so a ratio over the strong bins alone would come out
low (by about a quarter with the window on, where a bin between two equal
training values keeps 0.0064 of a tone's power). The bins are split by
\|b\| into 8 groups, \|b\| = 12 + 67 j to 78 + 67 j for j = 0 to 6
and 481 to 550 for j = 7. With C_j the sum of R1*(b) R2(b) over group j and
P the sum of (\|R1(b)\|^2 + \|R2(b)\|^2) over all of them,

   q = (P - 2 S) / (2 S),  S = sum of \|C_j\| over j = 0 to 7,

the noise power per bin over the signal power per bin. T2 equals T1 turned
by the offset, so P - 2 S holds only what differs between the two windows:
noise and phase noise. The sample clock moves T2 against T1 by 2,048 r /
2,304 samples (0.036 at 20 ppm), which turns the bins by a ramp. Taken over
all bins at once it would raise q by 1.9 x 10^-4 at 20 ppm, about four
times the noise ratio at 40 dB SNR. The groups are short enough that the
ramp raises q by less than 3 x 10^-6. q is saturated at 0 from below and
carries at least 8 significant bits down to 2^-20.

That precision holds for q formed from the stored bins. The window, the
estimator's transform and the normalization of the bins to 16 bits round
every sample and bin, and T1 and T2 take independent rounding errors
unless they are equal sample by sample. The design's q therefore lies
above that of an exact transform by a floor. Most of that floor came from
rounding the operands of the transform's twiddle multipliers, so the
estimator's transform rounds them to 18 bits, where the data path's rounds
them to 16. The butterflies, the scaling and the saturation points are
those of the data path. With the window on and the channel's noise off the
floor must lie above 0 and at most 2^-22 (2.4 x 10^-7) on every pair. The
test est_q_floor measures it at 1.7 x 10^-8 to 1.5 x 10^-7, on average
7.6 x 10^-8 or 71.2 dB below the signal per bin, which raises q by about
0.13 % at 40 dB SNR. With 16-bit operands the same test measured
2.9 x 10^-7 to 4.5 x 10^-7. What remains comes mainly from the
normalization of the bins and from the roundings of the window and of the
multiplier outputs, which the wider operands leave as they were.

With noise on, the rounding errors also meet the noise in P - 2 S. For a
floor F the design's q then scatters about the model's q plus F with a
standard deviation of about (2 q F / 539)^(1/2), which is 1.3 x 10^-7 or
0.22 % of q at 40 dB SNR. Over the 120 preamble pairs of top_dc_sweep,
seeds 1 to 10 at 40 dB, the design's q less the model's had a mean of
8.8 x 10^-8 and a standard deviation of 1.3 x 10^-7. It lay between
-0.37 % and +0.65 % of the model's q, and no pair lay more than 2^-7 of q
apart.

A q of 0 gives sigma_n^2 = 0. Without smoothing v(k) is then 0 and every
LLR saturates, whatever the noise factor (section 5.8). With smoothing
v(k) = D (section 5.7), and the LLRs of tones with a nonzero D stay
finite. The estimator works on uncorrected samples, so the image of the
noise on the empty mirror tones adds to it, which raises q by
1 + \|beta\|^2 / \|alpha\|^2 (1 dB at 6 dB image rejection). This keeps
the soft bits slightly pessimistic, never confident.

6.4 Corrector coefficients
--------------------------

With D = \|alpha\|^2 - \|beta\|^2 the coefficients are

   c11 = (aR - bR) / D,  c12 = (aI - bI) / D,

   c21 = -(aI + bI) / D,  c22 = (aR + bR) / D,

where a = aR + j aI and b = bR + j bI are the final alpha and beta. The NCO
step is -eps_hat x 2^21, in units of 2^-32 turns per sample.

6.5 Checks
----------

An estimate is rejected when any check in the next table fails. A rejected
estimate keeps the previous coefficients, step and noise ratio and flags
the superframe's symbols.

=================  ====================================================
Check              Fails when
=================  ====================================================
im_beta            \|Im beta\| exceeds im_beta_max
image              \|beta\|^2 exceeds image_max
spread             the spread exceeds spread_max
offset             \|eps_c - eps_hat\| exceeds offset_max
flagged            a capture window held a flagged sample
weak_tones         fewer than 64 tones were used
branch             the band edge of the pair does not lie where eps_c
                   puts it (below)
=================  ====================================================

The bounds im_beta_max, image_max and spread_max are unsigned fractions
with 16 fractional bits, and offset_max is in subcarriers with 12 fractional
bits. An FFT overflow in either capture counts as a flagged window.

The detector's lag-256 phase is exact only modulo 8 subcarriers, so eps_c
can lie a whole branch (8 subcarriers) off the true offset. The offset check
cannot see such an error, because m is taken from eps_c (section 6.3), and
the bins 12 to 550 read for the estimate are populated either way. The
branch check looks instead at the outer edge of the populated half, at
tone 560 + m_c for an upper-half pair and -560 + m_c for a lower-half pair.
Its inner group holds the five bins 2 to 6 bins inside that edge and its
outer group the five bins 2 to 6 bins outside it. G_in and G_out are the
powers \|R(b)\|^2 of each group summed over T1 and T2, and P is the T1
power summed over the 539 candidate bins of the populated half, as for the
weak-tone test. A group fails as follows:

* the inner group when 192 G_in < P and 4 G_in < G_deep;
* the outer group when 192 G_out > P.

192 G > P puts the mean bin power of a group above 539 / 1,920 (-5.5 dB)
of the mean candidate bin. G_deep is the same sum over the five bins 10 to
14 bins inside the edge, which are populated on either branch. It keeps an
inner group that a channel notch has faded, as long as the group holds a
quarter of the power deeper in the band.

Only an eps_c beyond 3.5 subcarriers can lie a branch off an offset inside
the acquisition range, and then on one side only. Above +3.5 the true edge
of an upper-half pair lies 8 bins nearer to DC, which empties the inner
group, and below -3.5 it lies 8 bins further out, which fills the outer
group. The check therefore tests the inner group when eps_c > 3.5 and the
outer group when eps_c < -3.5 on an upper-half pair, the outer group when
eps_c > 3.5 and the inner group when eps_c < -3.5 on a lower-half pair, and
never fails with \|eps_c\| <= 3.5. A coarse offset 8 subcarriers off on
the other side would lie beyond the 12-bit format.

On a single path at 10 dB SNR and 6 dB image rejection the check rejected
all 160 branch errors of ``est_checks`` on seeds 1 to 10 (offsets -4.45,
+4.45, -3.45 and +3.45, both halves, also at 35 dB SNR) and none of its
720 correct estimates
across the range, 480 of them beyond 3.5 subcarriers where the check runs
(``make sim-one TEST=est_checks SEED=n``). A correct estimate fails only
when noise and leakage lift the outer group to -5.5 dB, or when a channel
notch takes the inner group below -5.5 dB and below a quarter of the deep
group. A branch error passes only when a notch takes the true edge group
below -5.5 dB, or when noise lifts an empty inner group to -5.5 dB or to a
quarter of the deep group.

The result is ready within 1,000 cycles of the cycle that holds the last T2
sample. That sample reaches the estimator 15 cycles after the block's input
(section 5.2), and the limit holds from either. A capture start that arrives while an earlier pair is still being
captured or computed abandons the earlier pair. A result of that pair
formed in the cycle of the start still leaves in the next cycle, and none
leaves later.

A midamble's result is therefore lost when it is not formed by the next
capture start. When one data symbol follows the last midamble
(N_data = 64k + 1) that start comes 636 cycles after the last T2 sample at
the estimator's input (637 when the pair starts in lane 0), and 924 cycles
when two follow. The estimator is ready within 570 cycles, so every
midamble's set is used. A result that came later than the start would be
lost, and the data symbols after that midamble would keep the previous set
and the loop delta.

7. Frame control
================

7.1 States
----------

The frame controller has the states given in the next table.

==========  ===============================================================
State       Meaning
==========  ===============================================================
SEARCH      No timing. Every confirmed sync starts an acquisition.
ACQUIRE     A sync was found; its estimate, CE and header are in progress.
TRACK       The superframe timing is locked and the header passed.
HOLDOVER    A predicted sync was not confirmed. Timing is carried forward,
            and the superframe is received on the predicted slots.
LOST        Lock was lost; the controller returns to SEARCH.
==========  ===============================================================

Every sync reported in SEARCH starts an acquisition whose slots are marked
and framed as usual, however long the controller has been in SEARCH and
however often the cycle counter that stamps the slots has wrapped meanwhile.

A first acquisition whose estimate is rejected, with no earlier valid set,
returns to SEARCH. In TRACK the next sync is predicted from N_data. A sync
confirmed within two samples of its prediction keeps the timing, and its
detected position corrects the timing accumulator at the superframe's CE
slot (section 5.10). A sync
further off but within one prefix (256 samples) of its prediction, with a
passing estimate, times its own superframe, while the slots already
scheduled drain on their own descriptors. A sync more than one prefix off
with a passing estimate drops lock at once and starts an acquisition from
it. The old superframe's symbols in flight either leave or are counted as
dropped (section 8). An unconfirmed prediction enters HOLDOVER, which lasts
at most ``holdover_max`` superframes before LOST. From any state, loss of
lock reaches SEARCH within 16 cycles, except for a late header-failure or
EVM-loss verdict after the next sync was confirmed, which enters ACQUIRE in
the next cycle (section 8).

A sync within two samples of its prediction keeps the predicted grid and
window position, not the detector's position, which enters only through the
correction of section 5.10. The confirmation window closes 104 cycles after
the predicted pair start. A re-timed superframe keeps its sequence number
while none of its markers has been issued. Estimator results that arrive
less than 512 cycles after the latest capture start are counted but not
applied. A result that arrives in the cycle of a capture start is judged
against the earlier start. A rejected estimate after an earlier valid one keeps the old set
and the current state. A limit of zero disables the header-failure,
EVM-loss and watchdog rules. A header bit whose copies sum to zero decides
1. The loop-clear pulse is sent when a new set is armed. A result is armed
only while its capture is open, and the capture closes in the cycle after the
controller enters LOST or SEARCH. A later result is not armed and sends no
loop-clear pulse. When lock is lost between a midamble pair and its result,
as at a disable, the DATA slot after the pair therefore keeps the old set
and takes the delta of the last data symbol before the pair.

Slot markers are issued 96 cycles after the slot's nominal start, so a
marker is at most 128 cycles behind its stamp and at most five are
outstanding. At a re-timing, a waiting marker is issued if its stamp is
earlier than the new pair's, and dropped otherwise.

For a midamble the capture uses the last accepted total offset rounded to
the coarse format, so that the estimator's offset check compares like with
like.

A one-sample slip (+1 meaning the symbols arrive one sample late) is
reported by the equalizer in ``eq_status_t`` or by the channel estimator in
``ch_status_t`` for a midamble pair. A report is taken when its symbol's
``epoch`` is the current epoch and its ``sf_seq`` is that of the superframe
still being created, lock is held and no slip waits. The SYNC slot is the
first slot of the next superframe, so from the cycle in which the schedule
creates it, a report of the superframe before is dropped and not counted as
a SLIP event. The equalizer's report wins when both arrive in one cycle.
The slip moves W and A by its sign at the next SYNC, HDR or DATA slot
created, in place of any move of the accumulator at that slot, and the
epoch advances there. Slots created while the slip waits carry ``erase``.
A report from an earlier epoch was measured before the move, so one slip
moves the window once.

7.2 Configuration copies
------------------------

The superframe-boundary pulse for the register shadow comes at the entry to
the sync slot, or at a detection that creates a superframe. Register writes
reach the active copy at the next superframe boundary, or at once while the
receiver is disabled or in SEARCH.

Every superframe keeps its own configuration. N_data, the modulation mask
and the back-off are taken from the active copy in the cycle in which the
schedule creates the superframe's preamble PAIR slot, and are copied into
each of its slot descriptors. N_data of 0 acts as 1, and above 1,024 as
1,024. In the same cycle the fields of the units behind the delay line
(``EQ_EVM``, ``EQ_LOOP``, ``EQ_TIMING`` and ``DMP``) are taken into a copy
kept for the superframe, which the channel estimator, the equalizer and the
demapper select by the ``sf_seq`` of each symbol. Four copies are held,
indexed by the low two bits of ``sf_seq``, which covers every superframe
that still has symbols behind the delay line. A superframe created in
tracking therefore runs under the values staged before the boundary at the
sync slot that precedes it, and the symbols of the previous superframe that
are still behind the delay line keep theirs. A superframe created from a
detection while lock is held takes the values that were active before that
detection's boundary, which then apply from the next superframe on.

The input conditioning, the detector and the estimator use the active copy
as it stands, and so do the frame controller's limits (``LIMITS`` and
``WATCHDOG``) and its sync correction under ``timing_enable`` (section
5.10). A new limit therefore applies to every header verdict, EVM result,
missed sync and idle cycle judged after the boundary, whichever superframe
it belongs to.

7.3 Gain steps
--------------

The frame controller allows gain-step requests in SEARCH and, while lock
is held, only inside DATA slots. A sync report blocks them in any state
from the next cycle for 576 cycles, which covers the capture of the pair
that follows it. A request raised at the end of a DATA slot lands in the
first beats of the next slot, which for a sync slot the DC measurement
leaves out as long as the radio acknowledges within 30 cycles.

In every state a request is also held while the frame detector is armed
(section 5.2). The condition at the ports of the input conditioning is
exact: ``cond_radio_gain_req`` rises only at a clock edge at which
``ctrl_cond_gain_allow`` and ``gain_step_enable`` are high and
``det_cond_armed`` is low. A report needs the detector armed, so every
request raised before the report of an acquisition was raised before the
detector armed on that sync. The step therefore cannot land in the pair of
an acquisition when the radio acknowledges within 30 cycles and the detector
armed at least 30 cycles before the first sample of the pair's prefix. The
detector arms only after ``plateau_min`` beats of plateau inside the sync
slot, and a sync that arms it later than that is not covered.

Every step that lands is compensated by the input conditioning (section
5.1), so the rules above decide only where the gain at the converter
changes. Inside a DATA slot the compensation keeps the level of the
superframe, and the next sync slot returns the exponent to 0 ahead of its
DC window. Outside SEARCH a request is also held while the compensation
exponent is at its bound in the requested direction.

In SEARCH a step can still land anywhere in a sync slot before the
detector arms, because the sync is not known before its report. A report
whose DC window holds the landing keeps the unit's own estimate, scaled at
the step, in place of the estimate it would load (section 5.1). A step that lands in
the training pair of an acquisition from SEARCH is compensated like any
other, so the pair keeps one level.

8. Errors and recovery
======================

Each error has the single action given in the next table. Every action is
counted.

=====================================  =======================================
Event                                  Action
=====================================  =======================================
Estimate rejected                      Previous coefficients and step kept,
                                       superframe flagged. With no earlier
                                       valid set, back to SEARCH.
Saturated sample, uncorrectable word   Every data symbol whose window holds
                                       one is erased. A flagged CE symbol
                                       erases the superframe's data until the
                                       next unflagged CE symbol is stored.
                                       The header is kept (section 3.3).
Correctable word                       Corrected and counted.
Uncorrectable channel-store word       The tone's LLRs erased until the word
                                       is rewritten. Such a pilot is left out
                                       of every pilot statistic.
FFT overflow                           The symbol is erased. On a CE symbol
                                       it acts as a flagged CE symbol.
Flagged or overflowed midamble         The pair does not refresh the channel.
Header failure, dropped CE or HDR      The superframe's data symbols dropped
                                       and counted, timing kept. After
                                       ``hdr_fail_max`` in a row, back to
                                       SEARCH, or to ACQUIRE on the next
                                       superframe when its sync was confirmed
                                       first.
Pilot EVM over the erasure threshold   The symbol is erased.
Pilot EVM over the loss threshold      After ``evm_loss_count`` data symbols
                                       in a row, back to SEARCH, or to
                                       ACQUIRE on the next superframe when
                                       its sync was confirmed first. Symbols
                                       of a superframe whose header failed
                                       are left out of the count.
Sync more than a prefix off            Lock dropped, acquisition from it.
One-sample slip                        Window moved by one sample at the next
                                       SYNC, HDR or DATA slot, symbols
                                       between erased (section 7.1).
Slope past the slip bound that fails   The symbol is erased, the loops held
the slip test                          and no slip reported (section 5.8).
Slope past the slip bound or           Channel given up, the superframe's
quarter-sample residual in the         later symbols erased until the next
header's pilots                        CE symbol (section 5.8).
Output buffer full                     The symbol dropped whole and counted.
FFT window spacing broken              The window dropped whole, counted
                                       and logged, with the action of its
                                       slot type (section 4.3).
Watchdog                               Back to SEARCH.
DATA slot abandoned                    Counted as a dropped symbol.
=====================================  =======================================

The EVM-loss rule counts the data symbols in a row whose pilot EVM exceeds
``evm_loss``, and any data symbol below it restarts the count. While the
header-failure rule is enabled (``hdr_fail_max`` above 0), the data
symbols of a superframe whose header failed neither count nor restart it,
because a failed header drops the superframe but keeps timing (for
example after a slip in the CE window), and its data symbols were equalized
with a channel estimate that the failed header already discredits. Lock is
then given up by the header-failure rule after ``hdr_fail_max`` failed
headers in a row. A data symbol without an EVM of its own (erased before its pilots are
measured, by its descriptor, the slip rule or too few valid pilots) neither
counts nor restarts it either. The first data symbols' EVM results can
reach the frame controller before their header's verdict, so each result
waits until the verdict of its superframe's header is known and is applied
in order.

Late loss-of-lock verdict. The EVM results of the last three or four data
symbols of a superframe reach the frame controller after the next
superframe's sync slot has begun, and with N_data of 5 or less so does the
verdict of its header. The header-failure count or an EVM-loss run can
therefore complete with a verdict or result of superframe f after the
schedule has created the pair of the next superframe f'. When f''s sync was confirmed within two
samples of its prediction, re-timed f' or was taken as a far-off sync
(section 7.1) before the count completes, the controller does not pass
through LOST and SEARCH, which would abandon f'. It gives up the old lock,
counts one LOCK_LOST event and enters ACQUIRE, and f' proceeds as an
acquisition from its own preamble on the slots already created for it. The
holdover, header-failure and EVM-loss counts restart, the watchdog runs on,
and the set of coefficients held stays valid. The estimate of f''s pair is
taken as any estimate in ACQUIRE, and a passing header of f' or a later
superframe enters TRACK (section 7.1). The slots of f' keep their
descriptors, so they carry no ``lock_first`` and the equalizer keeps its
rate. EVM results of superframes before f' that arrive after the verdict
are discarded, so they neither count nor restart the new run. A count that
completes before f''s sync is confirmed, or while the schedule runs in
HOLDOVER on a prediction, returns to SEARCH as usual, and a sync reported
while the state passes through LOST is kept until SEARCH and starts an
acquisition there.

A DATA slot that the schedule has created counts as framed. It either leaves
as a packet, is dropped by the output buffer, or is abandoned, and every
abandoned slot adds one to the dropped count (SYM_DROPPED). A slot is
abandoned when its marker is never issued (lock dropped for a far-off sync,
EVM loss, the watchdog, header failures or a disable, or a rebase that
replaces it), when the delay line drops its marker, when the aligner gives
it no window (section 5.5), or when the FFT output buffer drops its window.
The drops of abandoned slots share the event with the output buffer's and
are spread one a cycle, so the count can lag its cause by a few cycles. With
no symbol in flight, the number of DATA slots framed since ``rst_n`` equals
SYM_DELIVERED plus SYM_DROPPED read over the same interval.

9. Resets
=========

``rst_n`` clears the whole block, registers included. The soft reset bit
clears the data path and the frame controller and keeps the configuration,
the counters and the error log. While any part is in reset its ports accept
no transfer: PREADY and TVALID stay low.

Both resets take effect at once and end on a rising edge of ``clk``. The
edges at which the parts leave reset are given in the next table. They are
counted from the release of ``rst_n``, or from the edge that completes the
write that clears SOFT_RST. A part that leaves reset at edge n takes its
first input at edge n + 1, and PREADY rises one edge after the register
block leaves reset (section 4 of the interface specification). A write
that sets SOFT_RST holds the data path and the frame controller in reset
from the edge that completes it.

===============  ==============================================  ==========
Reset ends       Part                                            Edge
===============  ==============================================  ==========
``rst_n``        Register block, output buffer and the count of  3
                 framed symbols in flight
``rst_n``        Data path and the rest of the frame controller  5
SOFT_RST         Data path and frame controller                  3
===============  ==============================================  ==========

A soft reset that finds a symbol partly sent lets the output buffer finish
it, with every remaining LLR erased and TLAST on its last beat, and counts
the symbol as dropped.

Every DATA slot framed before a soft reset whose symbol has not reached
the output buffer when the reset bit is set is counted as dropped, and so
is every symbol held in the output buffer other than the one being
finished. The count of framed symbols in flight is held on ``rst_n``, so
the equation of section 8 stays exact across soft resets.

The superframe count seen at the ports (TUSER sf_seq and STATUS.SF_SEQ)
restarts at 0 only after ``rst_n``. After a soft reset it continues from
one above the last number given before it, so packets stay in order across
the reset. The descriptors inside the data path count from 0 again, and
the block adds the difference at the ports. A packet keeps the number of
its first beat. A packet cut short by ``rst_n`` is recognized by the
next beat's first-beat bit.
