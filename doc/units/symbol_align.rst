..
   ===========================================================================
   symbol_align.rst : amr_symbol_align microarchitecture
   ===========================================================================

=============================
Symbol aligner
=============================

1. Design
=========

``amr_symbol_align`` cuts the corrected stream into FFT windows. From each
slot start it drops the prefix and sends the next 256 beats as one window.
For a training pair it sends T1 and then T2 directly after it. The timing
back-off is already in the slot start, so the aligner only counts beats.
The output lags the input by one cycle, and the beats of a window are the
input beats one for one, so a gap in the valid stream pauses the window.

2. Ports
========

The ports are listed in the next table.

======================  =====  ============  ========================================
Port                    Dir    Type          Description
======================  =====  ============  ========================================
corr_align_valid        in     1             Input beat valid
corr_align_beat         in     slot_beat_t   Corrected beat, slot start, descriptor
align_fft_valid         out    1             Window beat valid
align_fft_beat          out    win_beat_t    Window beat with first, last, flagged
align_ctrl_sym_dropped  out    1             A DATA slot gave no window
======================  =====  ============  ========================================

Every beat of a window carries the window's descriptor, so the FFT may take
it from the first beat. ``flagged`` is only set on the last beat.

3. Windows
==========

The window of each slot type is given in the next table, with beats counted
from the slot start (beat 0).

==========  ============  ===============================================
Slot type   Prefix beats  Windows
==========  ============  ===============================================
CE, HDR     32            Beats 32 to 287
DATA        32            Beats 32 to 287
PAIR        64            T1 on beats 64 to 319, T2 on beats 320 to 575
PAIR2       none          No window, the start is ignored
SYNC, NONE  none          No window
==========  ============  ===============================================

A slot whose descriptor has ``prefix_short`` set was marked one beat
after its first sample, so its prefix is one beat shorter (31 beats) and
its window starts where it would have without the wrap. Only HDR and DATA
slots are marked so by the frame controller.

T2 carries the PAIR descriptor with its type changed to PAIR2. A window is
flagged when any sample in it has ``sat`` or ``unc`` set. The windows of
single-slot symbols are 288 cycles apart and the two pair windows are back
to back.

4. Re-timing
============

The FFT takes one window at a time and must never see a short one. A slot
start at an unexpected place is therefore handled by the rules below. A
PAIR2 start is ignored in every case.

1. A slot start on a beat of an open window does not cut it. The window
   runs to its 256th beat with ``flagged`` set, and a T2 that would follow
   it is not sent. The new slot counts its prefix from its own start.
2. A slot start that arrives while an earlier slot is still in its prefix
   replaces that slot, which gets no window. The beat on which a window
   would open after its prefix still counts as prefix here.
3. A window that would open while another is still running is not sent.

A DATA slot that loses its window by rule 2 or 3 pulses
``align_ctrl_sym_dropped`` once, and the frame controller counts it as
dropped.

With the frame controller's schedule only rule 1 occurs. A one-sample
slip or window move of -1 that wraps the lane is marked one beat late with
a short prefix, so it never lands on the previous window's last beat. A re-timed sync within one prefix of its
prediction is a SYNC start, so it can flag the last data window but never
opens a window of its own. Rules 2 and 3 need a start less than 256 beats
after a single-slot start, or less than 544 after a pair start, and cost
the later window. This shows only in a restart from a new sync that lands inside
an old pair, whose preamble windows are not used downstream.

5. Reset
========

Reset clears the window and prefix state and the output valid. A window
cut by reset is not completed, because the FFT is reset with it.

6. Verification
===============

The test ``align_basic`` runs superframes of every slot type with
midambles, and adds now and then a start 40 to 270 beats early, a start
within a prefix, a one-beat slip either way, an orphan PAIR2 and a short
prefix. It counts the lost-DATA pulses against the model in every epoch
not cut by reset. It also
pauses the valid stream and resets once in mid-traffic, from random
initial state. The model works on the list of input beats and derives the
windows from the rules above, and the test requires that each rule fires.

The checker ``amr_symbol_align_checker`` asserts that a first beat follows
a closed window, every window is exactly 256 beats, ``flagged`` comes only
on a last beat, the descriptor holds within a window, windows exist only
for PAIR, PAIR2, CE, HDR and DATA, and the control outputs are known.
