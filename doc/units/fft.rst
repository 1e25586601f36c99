..
   ===========================================================================
   fft.rst : amr_fft and amr_fft_core microarchitecture
   ===========================================================================

=============================
FFT
=============================

1. Design
=========

``amr_fft_core`` is a streaming 2,048-point transform that takes eight
samples a cycle. Sample n = 8t + l of a window arrives in lane l of beat
t. Each lane runs its own 256-point transform over t, a radix-2\ :sup:`2`
single-path delay-feedback pipeline of eight butterflies. The lane result
is then multiplied by W\ :sub:`2048`\ :sup:`l k1`, and an 8-point
transform across the lanes in each cycle completes the 2,048 points.
Output slot t' carries bin k1 + 256 l in lane l, with k1 = bitrev8(t').
The core does not reorder.

``amr_fft`` feeds the aligner's windows to one core and writes its
results into a double-buffered output buffer. The buffer emits the 1,120
active tones of each symbol at four tones a cycle, in the order of the
functional specification, section 4.3, with a block exponent per symbol.
A result whose buffer still holds an unread symbol is dropped whole. The
IQ estimator contains a second core without the buffer.

The pipeline runs on every cycle and is never stalled. A window may follow
the previous one directly or after any gap, and each stage restarts its
own sample count at the window's first beat. Samples outside a window are
zeroed at the input.

2. Core ports
=============

The core's ports are listed in the next table.

==============  =====  ==========  ============================================
Port            Dir    Width       Description
==============  =====  ==========  ============================================
flush           in     1           Clears the control state (estimator only)
in_valid        in     1           High for the 256 beats of a window
in_first        in     1           First beat of a window
in_sample       in     8 x 32      Samples, lane 0 earliest (``cplx_t``)
out_valid       out    1           High for the 256 beats of a result
out_first       out    1           First beat of a result
out_last        out    1           Last beat of a result
out_bin         out    8 x 48      Bins as DFT/8 (``cplx_wide_t``)
out_k           out    8 x 11      Natural bin index of each lane
out_overflow    out    1           A value saturated, valid with ``out_last``
==============  =====  ==========  ============================================

Windows must be 256 beats long and start at least 256 cycles apart. The
core gives each window's first result beat exactly 287 cycles after its
first input beat. ``flush`` clears every first marker, sample counter and
the output framing in one cycle, as ``rst_n`` does, and leaves the data
registers and delay lines as they are. A result in flight is lost, and a
window whose first beat comes after the flush is transformed as usual.
The data path ties ``flush`` low.

3. Arithmetic
=============

3.1 Pipeline and widths
-----------------------

The core's one parameter is listed in the next table.

==========  =======  ==========================================================
Parameter   Default  Description
==========  =======  ==========================================================
MUL_W       16       Multiplier operand width, 16 to 18. The data path uses
                     16 and the estimator's core 18
==========  =======  ==========================================================

Each twiddle multiply is preceded by a rounding stage that brings the
operand to MUL_W bits. Twiddles are 16-bit with 14 fractional bits. A
complex multiply takes four stages: round, four products, sums, and the
final rounding to the output width. The pipeline is given in the next
table. Widths are per real component, and the step is the weight of one
LSB in units of the input LSB. The last two columns give the step of the
rounded multiplier operand at either width.

===========================  ======  =====  ======  ===========  ===========
Step                         Delay   Bits   Step    Operand, 16  Operand, 18
===========================  ======  =====  ======  ===========  ===========
Input register                       16     1
Butterfly 1, delay 128       129     17     1
Butterfly 2, delay 64, -j    65      18     1
Rotate 1, W256               4       19     1       4            1
Butterfly 3, delay 32        33      20     1
Butterfly 4, delay 16, -j    17      21     1
Rotate 2, W64                4       19     4       16           4
Butterfly 5, delay 8         9       20     4
Butterfly 6, delay 4, -j     5       21     4
Rotate 3, W16                4       19     8       32           8
Butterfly 7, delay 2         3       20     8
Butterfly 8, delay 1, -j     2       21     8
Lane twiddle, W2048^(l k1)   4       20     8       64           16
Lanes l and l + 4            1       21     8
W8 on lanes 1 and 3          4       21     8       128          32
Lanes l and l + 2            1       22     8
Neighbouring lanes           1       23     8
===========================  ======  =====  ======  ===========  ===========

An 18-bit operand carries two more fractional bits than a 16-bit one over
the same range. The widths, steps and delays of the table, and so the
core's latency, are the same at either width, and with MUL_W at 16 the core
is the one of the data path bit for bit.

The final step of 8 makes the output the DFT divided by 2\ :sup:`3`, as
the specification requires. The 23-bit result is sign-extended to the
24-bit ``out_bin``. The trivial -j factors of the second butterflies and
of the 8-point transform are folded into their adders.

3.2 Rounding and overflow
-------------------------

The rounding stages before the multipliers round ties to even. Rounding
ties upward would add a small positive bias to every sample, which the
butterflies after it collect in bin 0. The multiplier outputs are rounded
half up to the step of the table, which leaves a negligible bias. At 16
bits they keep two to four guard bits below the operand step, and at 18
bits none to two.

Each rounding stage saturates at the operand width, at the same value at
either width. Its range is about four times
the peak that a full-scale OFDM symbol reaches at that point, except at
rotate 1, whose range covers every possible value. A saturation sets a
flag that travels with the sample through the delay lines, and
``out_overflow`` is the OR of the flags of a window's results. A
full-scale constant or single tone therefore overflows, and the output
values of such a window are not meaningful.

4. Output buffer
================

4.1 Data-path ports
-------------------

The ports of ``amr_fft`` are those of the top-level port list. Their use is
given in the next table.

=====================  =====  ===============  ================================
Port                   Dir    Type             Description
=====================  =====  ===============  ================================
align_fft_valid        in     1                Window beat
align_fft_beat         in     ``win_beat_t``   Descriptor on the first beat,
                                               flagged bit on the last
fft_ch_valid           out    1                Tone beat, 280 per symbol
fft_ch_beat            out    ``tone_beat_t``  Four tones with index and pilot
                                               bit, symbol information
fft_regs_overflow      out    1                One-cycle pulse per overflowed
                                               symbol
fft_ctrl_sym_dropped   out    1                One-cycle pulse per dropped
                                               DATA window
fft_ctrl_win_dropped   out    1                One-cycle pulse per dropped
                                               window of any slot type
fft_ctrl_drop_desc     out    ``slot_desc_t``  Descriptor of the dropped
                                               window, valid with the pulse
=====================  =====  ===============  ================================

The symbol information (descriptor, exponent, overflow, flagged) is valid
on the first beat and held on every beat of the symbol. Symbols follow
each other with no idle cycle when the next one is ready.

4.2 Block floating point
------------------------

While a symbol is written, the buffer finds the smallest exponent e that
holds every active tone of the symbol. With y a real or imaginary part of
the core output, the mantissa is M = floor(y / 2\ :sup:`e` + 1/2), and e
is the smallest value in 0 to 9 for which every such M of the symbol lies
in -32,768 to 32,767. The tone then is X(k) = M 2\ :sup:`e+3`. Inactive
bins take no part in the exponent.

4.3 Banks and memories
----------------------

Each of the two buffers holds its 1,064 data tones in eight single-port
banks of 141 words of 48 bits (``amr_ram_sp``), and its 56 pilots in a
flop array. With k taken as 0 to 2,047, data tone k is placed in bank
(k + floor(k / 256)) mod 8 at word floor(k / 8), less 115 for k above
1,023. The eight bins that the core gives in one cycle share k1 and differ
by 256, so they fall into eight different banks. The four data tones of a
read beat span at most five consecutive tones, which also fall into
different banks, in both output orders and across DC. Pilot p, at
k = 20p - 550, always comes from the same lane and slot, so each pilot
register has a single source.

The memories are listed in the next table, with the macros that the
wrappers chose in a synthesis run at the slow corner.

========================  ======================  =============================
Memory                    Size                    Macros
========================  ======================  =============================
Core delays 128 and 64    128 x 273, 64 x 289     10 register files (1R1W)
Core delays 32 and 16     32 x 321, 16 x 337      15 register files (1R1W)
Core delays 8 to 1        15 words                flops
Output buffer banks       2 x 8 x 141 x 48        16 single-port RAMs
Output buffer pilots      2 x 56 x 48             flops
Symbol information        2 x 46 queue, 2 x 46    flops
========================  ======================  =============================

Each core delay line writes and reads every cycle, with the read two words
ahead of the write, and holds the data of all eight lanes and the
saturation flag in one word.

5. Timing
=========

5.1 Latency
-----------

The latencies are given in the next table, counted between the clock
edges that sample the two beats.

=============================================  ================================
Path                                           Cycles
=============================================  ================================
Core, first input beat to first output beat    287
amr_fft, first window beat to first tone beat  550, up to 574 after a pair
=============================================  ================================

The buffer starts reading a symbol three cycles after the core's last beat
of it, unless the previous symbol is still being read. Reading takes 280
cycles, so two windows 256 cycles apart (the pair) delay the next reads by
24 cycles, and the delay shrinks by 8 cycles in every 288-cycle slot after
that.

5.2 Window spacing and overwrite guard
--------------------------------------

A buffer can take a new result only after the symbol it held has been
read completely. This holds when the window spacing s(i), the cycles
between the first beats of windows i - 1 and i, satisfies
s(i + 1) + s(i + 2) >= 538 + d(i) for every window i. Here
d(i) = max(0, d(i - 1) + 280 - s(i)) is the read delay of symbol i. The
aligner's schedule (288 between single-slot windows, 320 before T1, 256
from T1 to T2) meets this with 6 cycles to spare at the pair.

A schedule that breaks the rule would overwrite a symbol that is still
being read, so the buffer guards itself. At the first beat of a result it
checks the full flag of the buffer that the result would take. When that
buffer still holds a symbol, the whole result is dropped: no bank or pilot
register is written, the exponent, overflow flag and buffer pointer keep
their values, the entry of the window is taken from the information queue
and discarded, ``fft_ctrl_win_dropped`` pulses once with the window's
descriptor on ``fft_ctrl_drop_desc``, and for a DATA window
``fft_ctrl_sym_dropped`` pulses in the same cycle, so that the frame
controller counts a dropped symbol. The next result tries the same buffer
again. A T2 result that follows a dropped T1 result is dropped in the same
way whatever the buffer state, because the aligner always sends T2 directly
after its T1, and the channel estimator must not see half a pair. The frame
controller decides what a drop of each slot type does. The information queue is popped at the first beat
of every result, kept or dropped, and a kept result copies its descriptor
and flagged bit next to its exponent, so the read side never depends on
the queue.

The decision needs no margin: with T2 and CE windows 282 cycles apart the
CE result is kept, and at 281 it is dropped (fft_path).

6. Reset
========

``rst_n`` clears every control register. Windows in flight, in the core
and in the buffer, are dropped, and ``fft_ch_valid`` is low from the first
cycle of reset. A window whose first beat arrives in the first cycle after
reset is taken. The delay lines and buffers are not cleared, and their
contents are never used before they are written.

7. Verification
===============

7.1 Tests
---------

The tests compare the design with a double-precision radix-2 transform in
the testbench, which is itself checked against a direct DFT sum on
random bins. The tests are listed in the next table.

==============  ===================================================================
Test            Content
==============  ===================================================================
fft_core        45 windows of random samples, full-scale and -12 dBFS OFDM
                symbols, training-like symbols, full-scale constants and tones.
                Back to back, at slot spacing and with random gaps, and a reset
                with two windows in flight followed by a window in the first
                cycle after reset. Every bin is compared, and latency, bin
                indices, framing and overflow are checked.
fft_core_fine   The same with the core built at 18-bit operands (MUL_W of
                18), as the estimator uses it
fft_path        Three superframes as the aligner sends them (sync slot, pair,
                CE, header, 70 data symbols with a pair after every 32), a
                reset in mid-superframe, then a window in the first cycle after
                reset and a further superframe. Every tone's order, index, pilot
                bit and value, and every symbol's descriptor, flagged bit,
                overflow, exponent and latency are checked. Then three
                schedules that test the overwrite guard: a CE window 282 cycles
                after T2 (nothing dropped), 281 cycles after T2 (exactly the CE
                window dropped), ten windows back to back (some dropped), a T1
                window 270 cycles after two DATA windows back to back (T1 and
                its T2 dropped), the same at 282 cycles (T1 kept, T2 dropped),
                a T1 window 260 cycles after a DATA slot (T2 dropped), and a
                header window 273 and 274 cycles after the CE window of a pair
                (dropped and kept), each followed by normal traffic. The
                windows that do not leave must be exactly those that the guard
                dropped, each reported on ``fft_ctrl_drop_desc`` with its
                descriptor and in order, no T1 may be dropped without its T2,
                the DATA windows among them must be exactly those counted by
                ``fft_ctrl_sym_dropped``, and the others must leave intact and
                in order.
==============  ===================================================================

The core tests tie ``flush`` low, as the data path does. Left open, it
takes a random value from the random start state and can hold the core
in flush for the whole run. The three tests start the design from random
state and run on three seeds. The
checkers assert window framing, the information queue, that no buffer is
written while it holds an unread symbol, that a result is kept or dropped
whole, that no result is dropped unless the test breaks the spacing rule
on purpose, that the four data tones of a beat use different banks, that
the eight bins written in a cycle use eight different banks, each through
its own write enable, and that the symbol information is held within a
symbol. The write-bank assertions fire on a copy of the buffer whose lane
rotation adds k1 instead of subtracting it. fft_path fails on
the buffer without the guard, where the checker fires and tones of the
symbols being read are corrupted.

7.2 Measured results
--------------------

A bin passes when both parts are within 96 output LSBs of the model's
DFT/8. A tone passes when M 2\ :sup:`e` is within 96 LSBs plus half a
mantissa step of it, and the exponent passes when it lies between the
exponents that the model values give when moved by 96 LSBs towards and
away from zero. The results of 15 seeds of each test are given in the
next table.

=================================================  ============================
Quantity                                           Result
=================================================  ============================
Largest error of a bin part                        61 to 79 output LSBs
Quantization noise at -12 dBFS RMS, active tones   70.4 to 70.6 dB below signal
Largest error of a bin part, 18-bit operands       19 to 26 output LSBs
Quantization noise at -12 dBFS, 18-bit operands    80.2 to 80.3 dB below signal
Full-scale OFDM symbols without overflow           all, over 2,000 symbols
Full-scale constants and tones                     all flagged as overflow
Latency of amr_fft                                 550 to 574 cycles
=================================================  ============================

On seeds 1 to 3 of fft_path the guard dropped 4 of the 26 windows sent
with the spacing rule broken in the first three schedules (the CE window at
281 cycles and 3 of the 10 back-to-back windows), and in the five schedules
after them exactly the windows listed in the table above. The T1 schedule
at 270 cycles fails on the buffer without the pair rule, where its T2
leaves.

The synthesis figures below predate the overwrite guard and the flush
input and have not been repeated since. Synthesis of ``amr_fft`` at the
slow corner met the 2.22 ns clock by its
estimate of the layout, with about 0.7 ns to spare in a build for speed.
It gives about 151,000 cells, 28,500 of them flip-flops, so layout must
take the unit on its own or at reduced size. Both tests also run in
Verilator, where they reach every one of the 491 line coverage points of
the unit's RTL. Branch coverage, layout, equivalence checking and formal
proofs have not been run on this unit.
