..
   ===========================================================================
   delay_line.rst : amr_delay_line microarchitecture
   ===========================================================================

=============================
Delay line
=============================

1. Design
=========

``amr_delay_line`` holds 1,152 cycles (four slots) of conditioned samples
with their flags, so that the corrector sees each slot after the estimator
has finished with it. The read side realigns the stream by the lane phase p
of the current slot, so lane 0 of the output cycle that carries a slot start
holds the slot's first sample. The unit never stalls and has no
backpressure.

The beat that enters with stamp c leaves, realigned, exactly 1,152 cycles
later. That output cycle holds input samples 8c + p to 8c + p + 7 with
their ``sat`` and ``unc`` flags. A slot start and its descriptor are placed
on the output cycle for the marker's stamp. The phase p is taken at every
marker and holds until the next. It is 0 after reset.

2. Ports
========

The ports are listed in the next table.

=======================  =====  ==============  ================================
Port                     Dir    Type            Description
=======================  =====  ==============  ================================
cond_dly_valid           in     1               Input beat valid
cond_dly_beat            in     sample_beat_t   Eight samples with flags
ctrl_dly_cycle           in     CYCLE_W         Stamp of the input beat
ctrl_dly_slot_start      in     1               Slot marker
ctrl_dly_slot_cycle      in     CYCLE_W         Stamp c of the slot's first sample
ctrl_dly_phase           in     LANE_W          Lane p of the slot's first sample
ctrl_dly_desc            in     slot_desc_t     Slot descriptor
dly_corr_valid           out    1               Output beat valid
dly_corr_beat            out    slot_beat_t     Realigned beat, slot start, descriptor
dly_regs_corrected       out    1               A beat held a corrected word
dly_regs_uncorrectable   out    1               A beat held an uncorrectable word
dly_ctrl_sym_dropped     out    1               A DATA marker marked no slot
=======================  =====  ==============  ================================

The descriptor field of the output holds the last marked descriptor on the
beats between slot starts.

3. Storage
==========

Each beat is split into four SECDED words of two lanes. A word carries 68
data bits and 76 code bits, with the layout given in the next table.

===========  =============================================
Data bits    Content
===========  =============================================
31:0         Lane 2w sample (real part in 31:16)
32           Lane 2w ``sat``
33           Lane 2w ``unc``
65:34        Lane 2w + 1 sample
66           Lane 2w + 1 ``sat``
67           Lane 2w + 1 ``unc``
===========  =============================================

A beat of four code words (304 bits) is stored in one of two banks, each an
``amr_ram_sp`` of 576 words. Beat addresses run round a ring of 1,152, and
the bank is the lowest address bit. The read address runs five positions
ahead of the write address in the ring, which is an odd distance, so in
every cycle one bank writes and the other reads. The wrapper maps each bank
onto 25 macros of 128 x 64 at the default macro table.

An uncorrectable word sets ``unc`` on both of its lanes. The event outputs
pulse once per beat, however many words of the beat were corrected or
failed, and only for beats written after the line started to fill.

4. Pipeline
===========

The stages are given in the next table. Cycle t is the output cycle of
stamp c, so t is c + 1,152 in stamps.

==============  ==========================================================
Cycle           Operation
==============  ==========================================================
c               Beat at the input
c + 1           Encode and write into the ring
t - 3           Read of beat c + 1, the newer beat of cycle t
t - 2           Decode into the newer-beat register, marker match
t - 1           Realignment of the older and newer beats by p
t               Output register
==============  ==========================================================

The older beat is the newer beat of the previous cycle, so each beat is
read and decoded once.

5. Slot markers
===============

Markers wait in an eight-entry queue in the order they arrived. The head is
compared with the stamp of the beat about to be realigned, taken from
``ctrl_dly_cycle`` less the line delay. The unit relies on the frame
controller's counter advancing by one every cycle, and on the marker rules
of the functional specification, section 5.3. A marker whose beat has
already passed (issued too late or out of order) is dropped, because it
would otherwise hold the queue until the stamps wrap. A full queue ignores
a further marker. Both cases are errors of the frame controller and are
caught by the bound checker.

A marker whose beat falls before the line has filled still sets p, but no
slot start is shown.

A DATA marker lost in any of these three ways pulses
``dly_ctrl_sym_dropped`` once, so the frame controller counts its symbol as
dropped. A marker with ``prefix_short`` set needs nothing special here,
because its stamp already lies one beat after the slot's first sample.

6. Phase change at a slot start
===============================

The output cycle that carries a slot start is the first one realigned with
the new phase. Going from p_old to p_new at stamp c, the beat before the
slot start ends with sample 8c + p_old - 1 and the slot-start beat begins
with sample 8c + p_new. When p_new is larger, samples 8c + p_old to
8c + p_new - 1 never leave. When it is smaller, samples 8c + p_new to
8c + p_old - 1 leave twice. Both cases fall on the boundary between the last
window beat of the previous slot and the prefix of the new one, which no
FFT window uses, so no window loses or repeats a sample.

A one-sample slip that moves the slot start across a cycle boundary
changes the stamp as well. Moving it one sample earlier from p = 0 gives a
slot start 287 cycles after the previous one, on the last beat of the
previous window. The symbol aligner then completes that window and flags
it (see the symbol aligner note). Moving it one sample later from p = 7
gives a gap of 289 cycles and no window is affected.

7. Reset and fill
=================

After reset the output stays invalid until 1,152 cycles after the first
valid input beat. The queue, the phase and the fill count are cleared by
reset. The ring contents and the datapath registers have no reset.

8. Verification
===============

The test ``dly_basic`` drives random beats and flags, with random marker
stamps, phases and descriptors, markers issued from 300 cycles before to
1,100 cycles after their stamps, and stamps that wrap. An independent
history model gives every expected output beat. Single-bit flips and
double-bit flips are injected into the macro models after the write. The
test checks the corrected data, the ``unc`` flags, and the exact number of
event pulses. It resets twice in mid-traffic and starts from random state.

The checker ``amr_delay_line_checker`` asserts that the stamp counter
advances by one, the input stays valid once valid, markers rise in stamp
order and are issued at most 1,100 cycles late, no marker goes stale, the
output stays valid once valid, a slot start only comes with a valid beat,
and the control outputs are known. ``amr_dly_marker_queue_checker`` asserts
no overflow and no underflow.
